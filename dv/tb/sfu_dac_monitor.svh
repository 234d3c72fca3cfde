// DAC port monitor: feeds the shaper model and reports each launch

class sfu_launch;
  longint first_chip_phys;
  longint start_cycle;
  bit lane;
  bit [5:0] fine;
  int length;
  int pulses;
  longint payload_cycle;
  bit aborted;
endclass

class sfu_dac_monitor;
  virtual dac_if vif;
  virtual clk_rst_if vclk;
  sfu_scoreboard scoreboard;
  sfu_launch launches[$];
  int launch_count;
  bit in_frame;

  function new(virtual dac_if vif, virtual clk_rst_if vclk, sfu_scoreboard scoreboard);
    this.vif = vif;
    this.vclk = vclk;
    this.scoreboard = scoreboard;
    launch_count = 0;
    in_frame = 0;
  endfunction

  task run();
    sfu_launch current;
    longint cycle;
    forever begin
      @(vif.cb);
      cycle = vclk.cb.cycle;
      if (vclk.cb.rst_n !== 1'b1) begin
        in_frame = 0;
        continue;
      end

      // frame start
      if (vif.cb.tx_active === 1'b1 && !in_frame) begin
        current = new();
        current.start_cycle = cycle;
        current.lane = vif.cb.pulse_lane;
        current.fine = vif.cb.fine_delay;
        current.first_chip_phys = cycle * 128 + current.lane * 64 + current.fine;
        current.length = 0;
        current.pulses = 0;
        current.aborted = 0;
        in_frame = 1;
      end

      // pulses
      if (vif.cb.pulse_valid === 1'b1) begin
        sfu_shaper_pulse(cycle * 128, vif.cb.pulse_lane, vif.cb.pulse_neg, vif.cb.fine_delay);
        if (in_frame) current.pulses++;
      end
      if (in_frame && vif.cb.tx_active === 1'b1) current.length++;

      // frame end
      if (in_frame && vif.cb.tx_active !== 1'b1) begin
        in_frame = 0;
        current.payload_cycle = cycle;
        current.aborted = (vif.cb.payload_start !== 1'b1);
        launch_count++;
        launches.push_back(current);
      end else if (!in_frame && vif.cb.payload_start === 1'b1) begin
        scoreboard.error($sformatf("DAC: payload start in cycle %0d outside a frame end", cycle));
      end
    end
  endtask
endclass
