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
    if (!frame.randomize()) error("frame failed to randomize");
    frame.fault = AOA_FRAME_CLEAN;
    return frame;
  endfunction

  // OFFSET that removes the frame's chain phase
  function int chain_offset(sfu_aoa_frame_item frame);
    return sfu_aoa_ref_phase_units(frame.chain_phase_rad) & 16'hFFFF;
  endfunction

  // one frame, received and checked
  task receive(sfu_aoa_frame_item frame, string what, int status_mask, output sfu_aoa_expect item);
    sfu_aoa_entry entries[$];
    env.setup_channel(frame);
    if (!env.rx_enabled) env.set_rx_enable(1);
    item = env.schedule(frame, what, status_mask);
    env.wait_frame_end(item);
    env.reader.collect(1, 2000, entries);
  endtask

  // statuses of a usable angle
  function int angle_statuses();
    return (1 << AOA_OK) | (1 << AOA_FIRST_TAP) | (1 << AOA_OUTSIDE_SPAN);
  endfunction
endclass
