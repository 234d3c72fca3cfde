// Calibration sequence

class sfu_aoa_test_calibration extends sfu_aoa_test_base;
  sfu_aoa_frame_item frame;
  int expected;
  real cal_degrees;

  function new(sfu_aoa_env env);
    super.new("aoa_calibration", env);
  endfunction

  virtual task body();
    env.setup_anchor();
    frame = new_frame();
    frame.profile = AOA_PATH_LOS;
    frame.snr_db = 20;
    cal_degrees = 20.0;
    frame.set_angle(cal_degrees);
    expected = sfu_aoa_ref_phase_units(3.14159265358979 * $sin(frame.angle_rad));
    success();
    errors_not_counted();
    abort_and_restart();
    outside_span();
  endtask

  // a frame at the calibration angle, in a fresh channel draw
  task cal_frame(string what, int status_mask);
    sfu_aoa_expect item;
    int chain_phase;
    chain_phase = frame.chain_phase_deg;
    expect_randomized(frame.randomize(), "calibration frame");
    frame.profile = AOA_PATH_LOS;
    frame.snr_db = 20;
    frame.chain_phase_deg = chain_phase;
    frame.chain_gain_tenths_db = 10;
    frame.set_angle(cal_degrees);
    receive(frame, what, status_mask, item);
  endtask

  // OFFSET from the model, and near the chain phase that the channel adds
  task check_offset(int frames, string what);
    bit [31:0] data;
    int chain;
    int error_units;
    real bound;
    sfu_aoa_expect item;
    env.read_reg(AOA_OFFSET, data);
    if (data[15:0] != env.scoreboard.offset[15:0])
      error($sformatf("%s: OFFSET %0d, the model's calibration gives %0d", what, data[15:0],
                      env.scoreboard.offset));
    chain = chain_offset(frame);
    error_units = int'($signed(16'(data[15:0] - chain)));
    item = env.scoreboard.done[$];
    bound = 5.0 * env.scoreboard.phase_sigma(item, frame.preamble - 6) /
        (3.14159265358979 / 32768.0) / $sqrt(frames) + 3.0;
    $display("%s: OFFSET %0d, chain phase %0d units, error %0d of %0.1f allowed", what,
             data[15:0], chain, error_units, bound);
    if (abs_real(error_units) > bound)
      error($sformatf("%s: OFFSET %0d is %0d units from the chain phase %0d", what, data[15:0],
                      error_units, chain));
  endtask

  task success();
    bit [31:0] data;
    env.set_offset(0);
    env.irq_seen = 0;
    env.cal_start(expected, 4);
    env.coverage.sample_cal(AOA_CAL_RUNNING, 0);
    check_cal(AOA_CAL_RUNNING, 0, "calibration started");
    for (int i = 0; i < 4; i++) begin
      cal_frame($sformatf("calibration frame %0d", i), angle_statuses());
      if (i < 3) check_cal(AOA_CAL_RUNNING, i + 1, $sformatf("after calibration frame %0d", i));
    end
    check_cal(AOA_CAL_DONE, 4, "calibration done");
    env.read_reg(AOA_IRQ_STATUS, data);
    if (!data[AOA_IRQ_CAL] && !env.irq_seen[AOA_IRQ_CAL]) error("no calibration interrupt");
    env.write_reg(AOA_IRQ_STATUS, 1 << AOA_IRQ_CAL);
    check_offset(4, "calibration of 4 frames");
    cal_frame("frame after the calibration", 1 << AOA_OK);
  endtask

  // An error frame between good ones leaves the count, and a host write of OFFSET in the
  // sequence gives way to the sequence's result.
  task errors_not_counted();
    sfu_aoa_expect item;
    env.cal_start(expected, 3);
    env.coverage.sample_cal(AOA_CAL_RUNNING, 0);
    cal_frame("counted frame 0", angle_statuses());
    check_cal(AOA_CAL_RUNNING, 1, "after one counted frame");

    // a minimum above the frame's count gives SHORT_PREAMBLE
    env.set_acq('h40, 3, 8, 'h80, 1000);
    cal_frame("short preamble in the calibration", 1 << AOA_SHORT_PREAMBLE);
    env.set_acq('h40, 3, 8, 'h80, 1);
    check_cal(AOA_CAL_RUNNING, 1, "after a SHORT_PREAMBLE frame");

    // receive-path reset in the summing gives ABORTED
    env.setup_channel(frame);
    item = env.schedule(frame, "aborted frame in the calibration", 1 << AOA_ABORTED);
    item.truth = 0;
    while (real'(env.vclk.cycle) * 128.0 < item.marker_end_phys - env.fft_n * 64.0 * 8)
      env.wait_cycles(64);
    env.write_reg(AOA_SOFT_RESET, 1 << AOA_SRST_RX);

    // the search would find the rest of the preamble
    env.set_rx_enable(0);
    env.wait_frame_end(item, 200);
    drain_one();
    check_cal(AOA_CAL_RUNNING, 1, "after an ABORTED frame");

    env.set_offset(12345);
    cal_frame("counted frame 1", angle_statuses());
    cal_frame("counted frame 2", angle_statuses());
    check_cal(AOA_CAL_DONE, 3, "calibration with error frames done");
    check_offset(3, "calibration over error frames");
  endtask

  task drain_one();
    sfu_aoa_entry entries[$];
    env.reader.collect(1, 2000, entries);
  endtask

  task abort_and_restart();
    bit [31:0] offset_before;
    bit [31:0] offset_after;
    env.read_reg(AOA_OFFSET, offset_before);
    env.cal_start(expected, 4);
    cal_frame("frame before the abort", angle_statuses());
    check_cal(AOA_CAL_RUNNING, 1, "before the abort");
    env.cal_abort();
    env.coverage.sample_cal(AOA_CAL_ABORTED, 2);
    check_cal(AOA_CAL_ABORTED, 1, "after the abort");
    cal_frame("frame after the abort", angle_statuses());
    check_cal(AOA_CAL_ABORTED, 1, "frame after the abort");
    env.read_reg(AOA_OFFSET, offset_after);
    if (offset_after != offset_before) error($sformatf("abort changed OFFSET from %0d to %0d", offset_before, offset_after));

    // start while running begins again from zero, and start with abort aborts
    env.cal_start(expected, 2);
    cal_frame("frame before the restart", angle_statuses());
    check_cal(AOA_CAL_RUNNING, 1, "before the restart");
    env.cal_start(expected, 2);
    env.coverage.sample_cal(AOA_CAL_RUNNING, 1);
    check_cal(AOA_CAL_RUNNING, 0, "after the restart");
    env.write_reg(AOA_CAL_CTRL, (1 << AOA_CAL_START) | (1 << AOA_CAL_ABORT));
    sfu_aoa_ref_cal_abort();
    env.scoreboard.cal_running = 0;
    env.coverage.sample_cal(AOA_CAL_ABORTED, 3);
    check_cal(AOA_CAL_ABORTED, 0, "start and abort together");
  endtask

  // A6: boresight phase outside the span at the start; calibration works on the raw P.
  task outside_span();
    cal_degrees = 0.0;
    frame.set_angle(cal_degrees);
    expected = 0;
    env.set_span(-8192, 8192);
    env.set_offset(chain_offset(frame) + 20000);
    env.cal_start(expected, 3);
    for (int i = 0; i < 3; i++) begin
      cal_frame($sformatf("outside the span, calibration frame %0d", i), 1 << AOA_OUTSIDE_SPAN);
    end
    check_cal(AOA_CAL_DONE, 3, "calibration from outside the span");
    check_offset(3, "calibration from outside the span");
    cal_frame("boresight after the calibration", 1 << AOA_OK);
  endtask
endclass
