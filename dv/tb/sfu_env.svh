// Environment: builds the agents, the model and the scoreboard

class sfu_env;
  virtual clk_rst_if vclk;
  virtual apb_if vapb;
  virtual adc_if vadc;
  virtual dac_if vdac;
  virtual axis_if vaxis;
  virtual probe_if vprobe;

  int fft_n;
  int ctrl_count;
  int acc_width;
  int fifo_depth;

  sfu_scoreboard scoreboard;
  sfu_tlm tlm;
  sfu_apb_driver apb;
  sfu_adc_driver adc;
  sfu_dac_monitor dac;
  sfu_axis_sink axis;
  sfu_fifo_reader fifo;

  // sys_time = phys + offset (mod 2^40)
  longint time_offset;

  // cycles of tracker results and of command transfers
  longint tracker_cycles[$];
  longint rx_result_cycles[$];
  bit [127:0] tracker_entries[$];
  longint command_cycles[$];
  longint tx_request_cycles[$];

  bit [1:0] code_chips[];

  function new(virtual clk_rst_if vclk, virtual apb_if vapb, virtual adc_if vadc,
               virtual dac_if vdac, virtual axis_if vaxis, virtual probe_if vprobe, int fft_n,
               int ctrl_count, int acc_width, int fifo_depth);
    this.vclk = vclk;
    this.vapb = vapb;
    this.vadc = vadc;
    this.vdac = vdac;
    this.vaxis = vaxis;
    this.vprobe = vprobe;
    this.fft_n = fft_n;
    this.ctrl_count = ctrl_count;
    this.acc_width = acc_width;
    this.fifo_depth = fifo_depth;
    scoreboard = new();
    tlm = new(fft_n, ctrl_count, fifo_depth, scoreboard);
    tlm.acc_width = acc_width;
    apb = new(vapb, vclk);
    adc = new(vadc, vclk);
    dac = new(vdac, vclk, scoreboard);
    axis = new(vaxis, vclk, scoreboard);
    fifo = new(apb, scoreboard, tlm, vclk);
    code_chips = new[fft_n / 4];
    scoreboard.coverage.configure(fft_n, ctrl_count, fifo_depth, tlm);
    scoreboard.coverage.attach(vclk, vapb, vdac, vaxis, vprobe);
  endfunction

  task start();
    apb.idle();

    // rst_n starts high so that its assertion is an edge, also from a random initial state
    vclk.rst_n = 1'b1;
    fork
      adc.run();
      dac.run();
      axis.run();
      watch_tracker();
      scoreboard.coverage.watch();
    join_none
  endtask

  task watch_tracker();
    forever begin
      @(vprobe.cb);
      if (vprobe.cb.trk_result_valid === 1'b1) begin
        tracker_cycles.push_back(vclk.cb.cycle);
        tracker_entries.push_back(vprobe.cb.trk_result_entry);
      end
      if (vprobe.cb.tsu_rx_result_valid === 1'b1) rx_result_cycles.push_back(vclk.cb.cycle);
      if (vprobe.cb.host_cmd_transfer === 1'b1) command_cycles.push_back(vclk.cb.cycle);
      if (vprobe.cb.host_tx_req === 1'b1) tx_request_cycles.push_back(vclk.cb.cycle);
    end
  endtask

  task wait_cycles(int count);
    repeat (count) @(vclk.cb);
  endtask

  // asynchronous reset, asserted between clock edges
  task apply_reset(int cycles);
    #0.3;
    vclk.rst_n = 1'b0;
    wait_cycles(cycles);
    #0.3;
    vclk.rst_n = 1'b1;
    tlm.reset();
    scoreboard.clear();
  endtask

  // register access
  task write_reg(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit err;
    apb.write(addr, data, err, strb);
    if (err) scoreboard.error($sformatf("write of 0x%08h to 0x%03h gave PSLVERR", data, addr));
  endtask

  task read_reg(bit [11:0] addr, output bit [31:0] data);
    bit err;
    apb.read(addr, data, err);
    if (err) scoreboard.error($sformatf("read of 0x%03h gave PSLVERR", addr));
  endtask

  // system time
  task learn_offset();
    bit [31:0] low;
    bit [31:0] high;
    longint snap;
    longint cycle;
    read_reg(REG_TIME_SNAP_LO, low);
    cycle = apb.last_access_cycle;
    read_reg(REG_TIME_SNAP_HI, high);
    snap = {high[7:0], low};
    if (low[6:0] != 0) scoreboard.error($sformatf("TIME_SNAP_LO bits 6:0 are 0x%02h", low[6:0]));
    time_offset = wrap40(snap - cycle * 128);
    check_offset_probe();
  endtask

  // the snapshot must agree with the system time of its access cycle
  task check_offset_probe();
    longint probe;
    @(vprobe.cb);
    probe = vprobe.cb.sys_time;
    if (probe != wrap40(time_offset + vclk.cb.cycle * 128))
      scoreboard.error($sformatf(
                       "TIME_SNAP disagrees with the system time by %0d units",
                       sdiff40(
                           wrap40(time_offset + vclk.cb.cycle * 128), probe
                       )
                       ));
  endtask

  function longint phys_now();
    return (vclk.cycle) * 128;
  endfunction

  function longint sys_now();
    return wrap40(vclk.cycle * 128 + time_offset);
  endfunction

  function longint sys_of_phys(longint phys);
    return wrap40(phys + time_offset);
  endfunction

  function longint phys_of_sys(longint sys);
    return phys_now() + sdiff40(sys, sys_now());
  endfunction

  // Ternary codes with periodic autocorrelation sidelobes under 7 % of the peak, found by a
  // search. A random code has sidelobes above the detector's default peak fraction of 1/8,
  // which the detector rightly takes for an early path.
  function string low_sidelobe_code();
    case (fft_n)
      256: return "-++++0-+++++-0----+-++--+---+0--+++--+-++-++-+0++++-+-++-+-0-+--";
      512:
      return {
        "+-0++00-+--+0++0++0+0-+++----+-+++0+--0+0--+--++0++0-+--+++---0-",
        "---+-+-0-0--0+++-++-+0+-0+++--++0+0+--+++--++0-0--+-+0+++0-0-++-"
      };
      default:
      return {
        "0--0+---+0---+---+0--++0+-0--+--0+0-0-0++-0--++++++-+-+---0++-++",
        "++0-+--+-++-++0-+0+++000---+0++-+-0--++++00-++--+000+---0--+-+0-",
        "--+-0---+0-00+-0+-++-+000-++-+++---++00+--0-++-0+--++-----+0---0",
        "+-++-0+----+0+++00+-+0--+-+-+0+-+0-+++0+0+-+---0-+--++-00-0++-0+"
      };
    endcase
  endfunction

  // code RAM and the remote's copy, rotated and signed at random
  task load_code(bit random_code = 0);
    bit [31:0] word;
    int chip;
    int shift;
    int sign;
    string chips;
    chips = low_sidelobe_code();
    shift = $urandom_range(0, fft_n / 4 - 1);
    sign  = $urandom_range(0, 1) ? 1 : -1;
    for (int k = 0; k < fft_n / 4; k++) begin
      if (random_code) begin
        chip = ($urandom_range(0, 7) == 0) ? 0 : ($urandom_range(0, 1) ? 1 : -1);
      end else begin
        case (chips[(k+shift)%(fft_n/4)])
          "+": chip = sign;
          "-": chip = -sign;
          default: chip = 0;
        endcase
      end
      code_chips[k] = (chip > 0) ? CHIP_PLUS : (chip < 0) ? CHIP_MINUS : CHIP_ZERO;
      sfu_model_set_chip(k, chip);
    end
    for (int w = 0; w < fft_n / 64; w++) begin
      for (int i = 0; i < 16; i++) word[2*i+:2] = code_chips[16*w+i];
      write_reg(REG_CODE_BASE + 12'(4 * w), word);
    end
    write_reg(REG_CODE_COMMIT, 32'h1);
    wait_status_clear(1 << 5, 20000, "code spectrum");
  endtask

  task wait_status_clear(bit [31:0] bits, int max_cycles, string what);
    bit [31:0] status;
    longint start;
    start = vclk.cycle;
    forever begin
      read_reg(REG_STATUS, status);
      if ((status & bits) == 0) return;
      if (vclk.cycle - start > max_cycles) begin
        scoreboard.error(
            $sformatf("%s still busy after %0d cycles (STATUS 0x%08h)", what, max_cycles, status));
        return;
      end
      wait_cycles(16);
    end
  endtask

  // FIFO_STATUS bits under mask reach a value
  task wait_fifo_status(bit [31:0] expected, bit [31:0] mask, int max_cycles, string what);
    bit [31:0] status;
    longint start;
    start = vclk.cycle;
    forever begin
      read_reg(REG_FIFO_STATUS, status);
      if ((status & mask) == (expected & mask)) return;
      if (vclk.cycle - start > max_cycles) begin
        scoreboard.error($sformatf(
                         "%s: FIFO_STATUS 0x%08h after %0d cycles", what, status, max_cycles));
        return;
      end
      wait_cycles(4);
    end
  endtask

  // receiver settings for short frames
  task configure_rx(int acc_symbols, int min_acc);
    write_reg(REG_ACQ_CFG1, (min_acc << 16) | acc_symbols);
    tlm.acc_symbols = acc_symbols;
  endtask

  task set_antenna_delays(int rx_units, int tx_units);
    write_reg(REG_ANT_DELAY, (tx_units << 16) | rx_units);
    tlm.ant_delay_tx = tx_units;
    sfu_model_set_anchor_delays(rx_units, tx_units);
  endtask

  task set_pres_time(longint tp);
    write_reg(REG_PRES_TIME_LO, tp[31:0]);
    write_reg(REG_PRES_TIME_HI, {24'h0, tp[39:32]});
    tlm.pres_time = wrap40(tp);
  endtask

  // CIR capture stays on for every write while keep_capture is set
  bit keep_capture;

  task set_rx_enable(bit enable, bit capture = 0);
    write_reg(REG_CTRL, {30'h0, capture | keep_capture, enable});
  endtask

  // TX request; returns the access cycle of the TX_REQ write
  task tx_request(longint launch, int symbols, bit [7:0] tag, output longint req_cycle);
    write_reg(REG_TX_TIME_LO, launch[31:0]);
    write_reg(REG_TX_TIME_HI, {24'h0, launch[39:32]});
    write_reg(REG_TX_REQ, {8'h0, tag, 5'h0, 11'(symbols)});
    req_cycle = apb.last_access_cycle;
  endtask

  // wait for the next launch the monitor reports
  task wait_launch(longint max_cycles, output sfu_launch launch);
    longint start;
    start  = vclk.cycle;
    launch = null;
    while (dac.launches.size() == 0) begin
      if (vclk.cycle - start > max_cycles) return;
      @(vclk.cb);
    end
    launch = dac.launches.pop_front();
  endtask

  // exact check of one launch against T and P
  function void check_launch(sfu_launch launch, longint launch_time, int symbols, string what);
    longint expected_phys;
    int count;
    int result;
    count = (symbols == 0) ? 1024 : symbols;
    expected_phys = phys_of_sys(launch_time);
    if (launch == null) begin
      scoreboard.error($sformatf("%s: no launch seen", what));
      return;
    end
    if (launch.first_chip_phys != expected_phys)
      scoreboard.error($sformatf(
                       "%s: first chip at phys %0d (cycle %0d lane %0d fine %0d), expected %0d (off by %0d)",
                       what,
                       launch.first_chip_phys,
                       launch.start_cycle,
                       launch.lane,
                       launch.fine,
                       expected_phys,
                       launch.first_chip_phys - expected_phys
                       ));
    if (launch.length != (count + 1) * fft_n / 2)
      scoreboard.error(
          $sformatf(
          "%s: tx_active for %0d cycles, expected %0d", what, launch.length, (count + 1) * fft_n / 2
          ));
    if (launch.aborted) scoreboard.error($sformatf("%s: no payload start after the frame", what));
    scoreboard.coverage.sample_launch(launch.lane, launch.fine, count);
    result = sfu_shaper_check_frame(expected_phys, count);
    if (result != 0)
      scoreboard.error($sformatf("%s: shaper check failed with code %0d", what, result));
  endfunction

  // remote model with one line-of-sight path
  function void setup_channel(real snr_db, real distance_m, real ppm, longint remote_offset,
                              real amplitude = 64.0);
    sfu_model_set_link(snr_db, distance_m, 0.0, ppm, remote_offset);
    sfu_model_clear_paths();
    sfu_model_set_adc(0.0, 0.0, amplitude);
  endfunction

  // close out: nothing left unpopped or unexpected
  task final_checks();
    int count;
    fifo.drain(count);
    scoreboard.final_check();
  endtask
endclass
