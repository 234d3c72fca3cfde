// Base of the angle-of-arrival tests

class sfu_aoa_test_base;
  string name;
  sfu_aoa_env env;

  function new(string name, sfu_aoa_env env);
    this.name = name;
    this.env  = env;
  endfunction

  virtual task body();
  endtask

  task run();
    int errors;
    env.start();
    power_on();
    body();
    env.final_checks();
    errors = env.scoreboard.errors;
    $display("%0d entries matched, %0d checked against the channel", env.scoreboard.matched,
             env.scoreboard.truth_checked);
    if (env.scoreboard.false_starts > 0)
      $display("%0d false starts ahead of frames", env.scoreboard.false_starts);
    if (env.scoreboard.truth_checked > 0)
      $display("angle: worst error %0.3f degrees against the channel",
               env.scoreboard.max_angle_error * 180.0 / 32768.0);
    if (env.scoreboard.max_latency >= 0)
      $display("latency: worst %0d cycles from the end of the marker symbol to the FIFO",
               env.scoreboard.max_latency);
    env.coverage.report();
    if (errors == 0) begin
      $display("TEST %s PASS", name);
      $finish;
    end else begin
      $display("TEST %s FAIL (%0d errors)", name, errors);
      $fatal(1, "test %s failed", name);
    end
  endtask

  task power_on();
    env.apply_reset(8);
    env.learn_offset();
  endtask

  function void error(string message);
    env.scoreboard.error(message);
  endfunction

  // A failed draw leaves the item with its old values, so the test stops here rather than
  // checking frames that were never the ones intended.
  function void expect_randomized(bit ok, string what);
    if (ok) return;
    error($sformatf("%s failed to randomize", what));
    $display("TEST %s FAIL (%0d errors)", name, env.scoreboard.errors);
    $fatal(1, "%s failed to randomize", what);
  endfunction

  task check_reg(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask, string what);
    bit [31:0] data;
    bit err;
    env.apb.read(addr, data, err);
    if (err) error($sformatf("%s: read of 0x%03h gave PSLVERR", what, addr));
    else if ((data & mask) != (expected & mask))
      error($sformatf("%s: 0x%03h read 0x%08h, expected 0x%08h under mask 0x%08h", what, addr,
                      data, expected, mask));
  endtask

  // A frame drawn for this build. The preamble must exceed M + K + 3 symbols, and the
  // longest one here stays well inside the marker time-out.
  function sfu_aoa_frame_item new_frame(int min_preamble = 0, int max_preamble = 0);
    sfu_aoa_frame_item frame;
    if (min_preamble == 0) min_preamble = (env.fft_n == 256) ? 40 : 24;
    if (max_preamble == 0) max_preamble = (env.fft_n == 1024) ? 48 : 64;
    frame = new(env.fft_n, env.window, min_preamble, max_preamble);
    expect_randomized(frame.randomize(), "frame");
    frame.fault = AOA_FRAME_CLEAN;
    return frame;
  endfunction

  // OFFSET that removes the frame's chain phase
  function int chain_offset(sfu_aoa_frame_item frame);
    return sfu_aoa_ref_phase_units(frame.chain_phase_rad) & 16'hFFFF;
  endfunction

  // one frame, received and checked
  // checks against the channel: bit 0 the path time and tap, bit 1 the angle, bit 2 the
  // window's placement around the path
  task receive(sfu_aoa_frame_item frame, string what, int status_mask, output sfu_aoa_expect item,
               input int checks = 3);
    sfu_aoa_entry entries[$];
    env.setup_channel(frame);
    if (!env.rx_enabled) env.set_rx_enable(1);
    item = env.schedule(frame, what, status_mask);
    item.check_path = checks[0];
    item.check_angle = checks[1];
    item.check_placement = checks[2];
    env.wait_frame_end(item);
    env.reader.collect(1, 2000, entries);

    // a calibration that ended with this frame has written OFFSET
    env.offset = env.scoreboard.offset;
  endtask

  // calibration state and frames counted
  task check_cal(int state, int count, string what);
    bit [31:0] data;
    env.read_reg(AOA_CAL_STATUS, data);
    env.coverage.sample_cal(data[1:0], -1);
    if (data[1:0] != state || data[16:8] != count)
      error($sformatf("%s: CAL_STATUS state %0d count %0d, expected %0d and %0d", what, data[1:0],
                      data[16:8], state, count));
    env.read_reg(AOA_STATUS, data);
    if (data[6:5] != state)
      error($sformatf("%s: STATUS calibration state %0d, expected %0d", what, data[6:5], state));
  endtask

  // Transfers in chosen cycles: apb_lead is the count from the edge a transfer is started
  // on to its access cycle.
  int apb_lead;

  task calibrate_apb();
    bit [31:0] data;
    longint edge_cycle;
    @(env.vclk.cb);
    edge_cycle = env.vclk.cb.cycle;
    env.read_reg(AOA_ID, data);
    apb_lead = int'(env.apb.last_access_cycle - edge_cycle);
  endtask

  task access_at(longint target, bit write, bit [11:0] addr, bit [31:0] data,
                 output bit [31:0] rdata, output bit err, output longint access_cycle);
    do @(env.vclk.cb); while (env.vclk.cb.cycle + apb_lead < target);
    env.apb.access(write, addr, data, 4'hF, rdata, err);
    access_cycle = env.apb.last_access_cycle;
  endtask

  // A transfer driven straight onto the bus, from the setup phase in the cycle after the
  // last one; waits counts the access cycles with pready low.
  // With now set, the setup phase is driven at once, in the cycle under way.
  task raw_access(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                  output bit err, output int waits, input bit now = 0);
    env.apb.busy = 1;
    if (now) begin
      env.vapb.psel = 1'b1;
      env.vapb.penable = 1'b0;
      env.vapb.pwrite = write;
      env.vapb.paddr = addr;
      env.vapb.pwdata = wdata;
      env.vapb.pstrb = write ? 4'hF : 4'h0;
    end else begin
      env.vapb.cb.psel <= 1'b1;
      env.vapb.cb.penable <= 1'b0;
      env.vapb.cb.pwrite <= write;
      env.vapb.cb.paddr <= addr;
      env.vapb.cb.pwdata <= wdata;
      env.vapb.cb.pstrb <= write ? 4'hF : 4'h0;
    end
    @(env.vapb.cb);
    env.vapb.cb.penable <= 1'b1;
    @(env.vapb.cb);
    waits = 0;
    while (env.vapb.cb.pready !== 1'b1 && waits < 20) begin
      waits++;
      @(env.vapb.cb);
    end
    rdata = env.vapb.cb.prdata;
    err = env.vapb.cb.pslverr;
    env.vapb.cb.psel <= 1'b0;
    env.vapb.cb.penable <= 1'b0;
    env.apb.last_edge = $time;
    env.apb.last_access_cycle = env.vclk.cb.cycle;
    env.apb.busy = 0;
  endtask

  // receive state from STATUS
  task rx_state(output int state, output bit in_flight);
    bit [31:0] data;
    env.read_reg(AOA_STATUS, data);
    state = data[2:0];
    in_flight = data[AOA_STATUS_IN_FLIGHT];
  endtask

  // until STATUS shows the receive state, or the cycle limit passes
  task wait_state(int state, int max_cycles, string what);
    int now;
    bit in_flight;
    longint start;
    start = env.vclk.cycle;
    forever begin
      rx_state(now, in_flight);
      if (now == state) return;
      if (env.vclk.cycle - start > max_cycles) begin
        error($sformatf("%s: receive state %0d, not %0d, after %0d cycles", what, now, state,
                        max_cycles));
        return;
      end
      env.wait_cycles(16);
    end
  endtask

  // statuses of a usable angle
  function int angle_statuses();
    return (1 << AOA_OK) | (1 << AOA_FIRST_TAP) | (1 << AOA_OUTSIDE_SPAN);
  endfunction
endclass
