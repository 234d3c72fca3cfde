// AXI4-Stream sink for the CIR readout, with random backpressure

class sfu_cir_packet;
  bit [63:0] beats[$];
  bit [1:0] last_user;
  bit truncated;
  longint end_cycle;
endclass

class sfu_axis_sink;
  virtual axis_if vif;
  virtual clk_rst_if vclk;
  sfu_scoreboard scoreboard;
  sfu_cir_packet packets[$];
  int ready_percent;
  bit hold;
  int beat_count;

  function new(virtual axis_if vif, virtual clk_rst_if vclk, sfu_scoreboard scoreboard);
    this.vif = vif;
    this.vclk = vclk;
    this.scoreboard = scoreboard;
    ready_percent = 100;
    hold = 0;
    beat_count = 0;
  endfunction

  task run();
    sfu_cir_packet current;
    bit ready;
    current = new();
    vif.tready = 0;
    forever begin
      @(vif.cb);

      // accept the beat of the cycle that just ended
      if (vclk.cb.rst_n === 1'b1 && vif.cb.tvalid === 1'b1 && ready) begin
        beat_count++;
        if (current.beats.size() == 0 && vif.cb.tuser[0] !== 1'b1)
          scoreboard.error("AXIS: first beat of a packet without TUSER[0]");
        if (current.beats.size() > 0 && vif.cb.tuser[0] === 1'b1)
          scoreboard.error("AXIS: TUSER[0] on a beat after the header");
        if (current.beats.size() == 0 && vif.cb.tuser[0] === 1'b1)
          scoreboard.check_cir_header(vif.cb.tdata);
        current.beats.push_back(vif.cb.tdata);
        if (vif.cb.tlast === 1'b1) begin
          current.last_user = vif.cb.tuser;
          current.truncated = vif.cb.tuser[1];
          current.end_cycle = vclk.cb.cycle;
          packets.push_back(current);
          current = new();
        end
      end
      if (vclk.cb.rst_n !== 1'b1) current = new();

      // ready for the next cycle
      ready = !hold && ($urandom_range(1, 100) <= ready_percent);
      vif.cb.tready <= ready;
    end
  endtask
endclass
