// Soft and asynchronous resets in mid-traffic, the code guard and FIFO corners

class sfu_test_reset_base extends sfu_test_rx_base;
  // configuration kept by soft resets
  bit [11:0] config_addr[$];
  bit [31:0] config_value[$];

  // mid-cycle port samples
  longint irq_rises[$];
  bit irq_level;
  longint dac_quiet_from;
  longint dac_quiet_until;
  int reset_cycles;

  // edge to access cycle
  longint apb_lead;

  // prediction result latency
  longint predict_latency;

  function new(string name, sfu_env env);
    super.new(name, env);
    dac_quiet_from = 0;
    dac_quiet_until = 0;
    reset_cycles = 0;
    irq_level = 0;
    apb_lead = -1;
    predict_latency = -1;
  endfunction

  // We sample in mid-cycle, so the ports are seen after the edge has settled.
  task watch_ports();
    bit dac_busy;
    forever begin
      @(env.vclk.cb);
      #0.5;
      if (env.vprobe.irq === 1'b1 && !irq_level) irq_rises.push_back(env.vclk.cycle);
      irq_level = (env.vprobe.irq === 1'b1);
      dac_busy = env.vdac.pulse_valid !== 1'b0 || env.vdac.tx_active !== 1'b0 ||
          env.vdac.payload_start !== 1'b0 || env.vdac.pulse_neg !== 1'b0 ||
          env.vdac.pulse_lane !== 1'b0 || env.vdac.fine_delay !== 6'd0;
      if (env.vclk.rst_n !== 1'b1) begin
        reset_cycles++;
        if (dac_busy) error($sformatf("DAC outputs active in reset, cycle %0d", env.vclk.cycle));
        if (env.vaxis.tvalid !== 1'b0)
          error($sformatf("TVALID not low in reset, cycle %0d", env.vclk.cycle));
        if (env.vapb.pready !== 1'b0)
          error($sformatf("PREADY not low in reset, cycle %0d", env.vclk.cycle));
      end else if (env.vclk.cycle >= dac_quiet_from && env.vclk.cycle < dac_quiet_until && dac_busy) begin
        error($sformatf("DAC outputs active in cycle %0d after the TX abort", env.vclk.cycle));
      end
    end
  endtask

  task start_watch();
    fork
      watch_ports();
    join_none
  endtask

  // configuration snapshot
  task snapshot_config();
    bit [11:0] list [$];
    bit [31:0] data;
    list = '{
        REG_IRQ_ENABLE,
        REG_FE_CFG,
        REG_ACQ_CFG0,
        REG_ACQ_CFG1,
        REG_ACQ_CFG2,
        REG_FPD_CFG,
        REG_ANT_DELAY,
        REG_TX_CFG,
        REG_RX_TAG,
        REG_TIME_LOAD_LO,
        REG_TIME_LOAD_HI,
        REG_TX_TIME_LO,
        REG_TX_TIME_HI,
        REG_TRK_ALPHA,
        REG_TRK_BETA,
        REG_TRK_DT_LIMIT,
        REG_PRES_TIME_LO,
        REG_PRES_TIME_HI,
        REG_RNG_CMD,
        REG_RNG_RX1,
        REG_RNG_TX2,
        REG_RNG_RX3,
        REG_RNG_HI
    };
    config_addr.delete();
    config_value.delete();
    foreach (list[i]) begin
      env.read_reg(list[i], data);
      config_addr.push_back(list[i]);
      config_value.push_back(data);
    end
  endtask

  task check_config(string what);
    foreach (config_addr[i])
      check_reg(config_addr[i], config_value[i], '1, $sformatf(
                "%s, register 0x%03h kept", what, config_addr[i]));
  endtask

  task check_code(string what);
    bit [31:0] word;
    for (int w = 0; w < env.fft_n / 64; w++) begin
      for (int i = 0; i < 16; i++) word[2*i+:2] = env.code_chips[16*w+i];
      check_reg(REG_CODE_BASE + 12'(4 * w), word, '1, $sformatf("%s, code word %0d", what, w));
    end
  endtask

  // system time unchanged
  task check_time(string what);
    bit [31:0] low;
    bit [31:0] high;
    longint cycle;
    longint expected;
    env.read_reg(REG_TIME_SNAP_LO, low);
    cycle = env.apb.last_access_cycle;
    env.read_reg(REG_TIME_SNAP_HI, high);
    expected = env.sys_of_phys(cycle * 128);
    if ({high[7:0], low} != expected)
      error($sformatf("%s: system time 0x%010h, expected 0x%010h", what, {high[7:0], low}, expected
            ));
  endtask

  task check_kept(string what);
    check_config(what);
    check_code(what);
    check_time(what);
  endtask

  // FIFO level and overflow flag
  task check_fifo(int level, bit overflow, string what);
    check_reg(REG_FIFO_STATUS, {
              15'h0, overflow, 6'h0, 1'(level == env.fifo_depth), 1'(level == 0), 8'(level)},
              32'h0001_03FF, what);
  endtask

  // poll for a STATUS bit
  task wait_status_set(int bit_index, int max_cycles, string what, output bit seen);
    bit [31:0] status;
    longint start;
    start = env.vclk.cycle;
    seen  = 0;
    while (env.vclk.cycle - start < max_cycles) begin
      env.read_reg(REG_STATUS, status);
      if (status[bit_index]) begin
        seen = 1;
        return;
      end
    end
    error($sformatf("%s: STATUS bit %0d not seen within %0d cycles", what, bit_index, max_cycles));
  endtask

  // transfer timing
  task calibrate_apb();
    bit [31:0] data;
    longint edge_cycle;
    @(env.vclk.cb);
    edge_cycle = env.vclk.cb.cycle;
    env.read_reg(REG_ID, data);
    apb_lead = env.apb.last_access_cycle - edge_cycle;
  endtask

  // transfer in a chosen access cycle
  task access_at(longint target, bit write, bit [11:0] addr, bit [31:0] data,
                 output bit [31:0] rdata, output bit err, output bit on_time);
    do @(env.vclk.cb); while (env.vclk.cb.cycle + apb_lead < target);
    on_time = (env.vclk.cb.cycle + apb_lead == target);
    env.apb.access(write, addr, data, 4'hF, rdata, err);
    if (env.apb.last_access_cycle != target) on_time = 0;
  endtask

  // prediction latency
  task measure_predict_latency();
    sfu_result results[$];
    longint access_cycle;
    env.tracker_cycles.delete();
    env.tracker_entries.delete();
    env.tlm.predict_command(8'h01, env.sys_now(), "prediction that times the tracker");
    env.write_reg(REG_PREDICT_REQ, 32'h1);
    access_cycle = env.apb.last_access_cycle;
    env.wait_cycles(200);
    if (env.tracker_cycles.size() != 1)
      error($sformatf("%0d tracker results for one prediction", env.tracker_cycles.size()));
    else predict_latency = env.tracker_cycles[0] - access_cycle;
    $display("a prediction of one controller enters the FIFO %0d cycles after its access",
             predict_latency);
    collect(1, 100, results);
  endtask

  // fill with predictions
  task fill_fifo(int count);
    for (int i = 0; i < count; i++) begin
      env.tlm.predict_command(8'(1 << (env.ctrl_count - 1)), env.sys_now(), $sformatf(
                              "filler %0d", i));
      env.write_reg(REG_PREDICT_REQ, 32'(1 << (env.ctrl_count - 1)));
    end
    env.wait_cycles(100);
  endtask

  // prediction at the current Tp
  task predict_now(bit [7:0] mask, string what);
    sfu_result results[$];
    int count;
    count = 0;
    for (int c = 0; c < env.ctrl_count; c++) if (mask[c]) count++;
    env.tlm.predict_command(mask, env.sys_now(), what);
    env.write_reg(REG_PREDICT_REQ, {24'h0, mask});
    collect(count, 400, results);
  endtask

  // reset values
  task check_reset_values(string what);
    int log2n;
    bit [31:0] index_mask;
    log2n = $clog2(env.fft_n);
    index_mask = (env.fft_n - 1) << 16;
    check_reg(REG_ID, SFU_ID_VALUE, '1, {what, ", ID"});
    check_reg(REG_CONFIG_INFO, {8'(env.fifo_depth), 8'(env.acc_width), 8'(env.ctrl_count), 8'(log2n)
              }, '1, {what, ", CONFIG_INFO"});
    check_reg(REG_CTRL, 0, '1, {what, ", CTRL"});
    check_reg(REG_STATUS, 0, 32'h0000_0FF8, {what, ", STATUS"});
    check_reg(REG_IRQ_STATUS, 0, '1, {what, ", IRQ_STATUS"});
    check_reg(REG_IRQ_ENABLE, 0, '1, {what, ", IRQ_ENABLE"});
    check_reg(REG_FE_CFG, 32'h0000_400A, 32'h0000_FF0F, {what, ", FE_CFG"});
    check_reg(REG_ACQ_CFG0, {16'd10082, 4'd8, 4'd3, 8'h40}, '1, {what, ", ACQ_CFG0"});
    check_reg(REG_ACQ_CFG1, {5'd0, 11'd1, 5'd0, 11'd64}, 32'h07FF_07FF, {what, ", ACQ_CFG1"});
    check_reg(REG_ACQ_CFG2, ((env.fft_n / 8) << 16) | 32'h80, index_mask | 32'hFF, {
              what, ", ACQ_CFG2"});
    check_reg(REG_FPD_CFG, ((env.fft_n / 8) << 16) | 32'h2040, index_mask | 32'hFFFF, {
              what, ", FPD_CFG"});
    check_reg(REG_ANT_DELAY, 0, '1, {what, ", ANT_DELAY"});
    check_reg(REG_TX_CFG, 64, 32'hFFFF, {what, ", TX_CFG"});
    check_reg(REG_RX_TAG, 0, 32'hFF, {what, ", RX_TAG"});
    check_reg(REG_TIME_LOAD_LO, 0, '1, {what, ", TIME_LOAD_LO"});
    check_reg(REG_TIME_LOAD_HI, 0, 32'hFF, {what, ", TIME_LOAD_HI"});
    check_reg(REG_TX_TIME_LO, 0, '1, {what, ", TX_TIME_LO"});
    check_reg(REG_TX_TIME_HI, 0, 32'hFF, {what, ", TX_TIME_HI"});
    check_reg(REG_TRK_ALPHA, 32'h4000, 32'hFFFF, {what, ", TRK_ALPHA"});
    check_reg(REG_TRK_BETA, 32'h0800, 32'hFFFF, {what, ", TRK_BETA"});
    check_reg(REG_TRK_DT_LIMIT, 50_000_000, '1, {what, ", TRK_DT_LIMIT"});
    check_reg(REG_PRES_TIME_LO, 0, '1, {what, ", PRES_TIME_LO"});
    check_reg(REG_PRES_TIME_HI, 0, 32'hFF, {what, ", PRES_TIME_HI"});
    check_reg(REG_RNG_CMD, 0, '1, {what, ", RNG_CMD"});
    check_reg(REG_RNG_RX1, 0, '1, {what, ", RNG_RX1"});
    check_reg(REG_RNG_TX2, 0, '1, {what, ", RNG_TX2"});
    check_reg(REG_RNG_RX3, 0, '1, {what, ", RNG_RX3"});
    check_reg(REG_RNG_HI, 0, '1, {what, ", RNG_HI"});
    check_reg(REG_FIFO_STATUS, 32'h100, 32'h0001_03FF, {what, ", FIFO_STATUS"});
    check_reg(REG_FIFO_DATA0, 0, '1, {what, ", FIFO_DATA0"});
    check_reg(REG_RX_CFO, 0, '1, {what, ", RX_CFO"});
    check_reg(REG_RX_PEAK, 0, '1, {what, ", RX_PEAK"});
  endtask
endclass

class sfu_test_soft_resets extends sfu_test_reset_base;
  sfu_result results_unused[$];

  function new(sfu_env env);
    super.new("soft_resets", env);
  endfunction

  virtual task body();
    sfu_exchange ex[3];
    sfu_result results[$];
    int other;

    start_watch();
    other = (env.ctrl_count > 1) ? 1 : 0;
    setup_anchor(120, 90);
    env.setup_channel(snr_db, 3.0, 0.0, {$urandom(), $urandom()} & TIME_MASK);

    // tracker and buffer contents
    exchange(0, 0.0, 3.0, {$urandom(), $urandom()} & TIME_MASK, ex[0]);
    env.set_pres_time(wrap40(ex[0].rx2 + 20000 * 128));
    range_and_check(ex[0]);
    exchange(other, 0.0, 4.0, {$urandom(), $urandom()} & TIME_MASK, ex[1]);
    range_and_check(ex[1]);

    // nondefault configuration
    env.write_reg(REG_IRQ_ENABLE, 32'h55);
    env.write_reg(REG_TX_CFG, 32'd80);
    env.write_reg(REG_TIME_LOAD_LO, 32'h1234_5680);
    env.write_reg(REG_TIME_LOAD_HI, 32'h5A);
    env.write_reg(REG_FE_CFG, 32'h0000_400B);
    snapshot_config();
    calibrate_apb();
    measure_predict_latency();

    idle_resets();
    rx_reset_accumulation();
    rx_reset_busy(STATUS_FFT_BUSY_BIT, "engine");
    rx_reset_busy(STATUS_FPD_BUSY_BIT, "detector");
    tx_abort_pending();
    tx_abort_in_flight();
    exchange(0, 0.0, 3.1, {$urandom(), $urandom()} & TIME_MASK, ex[2]);
    snapshot_config();
    tracker_clear_burst(ex);
    fifo_flush();

    // buffers and tracker kept
    check_kept("end of the test");
    range_command(ex[0], 0, 333);
    collect(1, 400, results);
    predict(8'(1 | (1 << other)), wrap40(ex[0].rx2 + 70000 * 128));
  endtask

  // idle soft resets
  task idle_resets();
    sfu_result results[$];
    bit [31:0] bits[$];
    string names[$];
    int level;
    bits  = '{1 << SRST_RX_BIT, 1 << SRST_TX_ABORT_BIT, 1 << SRST_FIFO_FLUSH_BIT};
    names = '{"idle receive-path reset", "idle TX abort", "idle FIFO flush"};
    if (env.ctrl_count > 2) begin
      bits.push_back(1 << (SRST_TRK_CLEAR_LSB + env.ctrl_count - 1));
      names.push_back("idle tracker clear");
    end
    foreach (bits[i]) begin
      env.tlm.predict_command(8'h01, env.sys_now(), $sformatf("result kept by the %s", names[i]));
      env.write_reg(REG_PREDICT_REQ, 32'h1);
      env.wait_fifo_status(1, 32'hFF, 300, names[i]);
      env.write_reg(REG_SOFT_RESET, bits[i]);
      if (bits[i] == 1 << SRST_FIFO_FLUSH_BIT) begin
        env.tlm.flush();
        level = 0;
      end else level = 1;
      check_fifo(level, 0, {names[i], ", access in the first cycle after it"});
      env.wait_cycles(300);
      check_fifo(level, 0, {names[i], ", FIFO later"});
      check_kept(names[i]);
      collect(level, 100, results);
      predict_now(8'h01, {"tracker after the ", names[i]});
    end

    // receive-path reset in the search
    env.set_rx_enable(1);
    env.wait_cycles(600);
    env.write_reg(REG_SOFT_RESET, 1 << SRST_RX_BIT);
    check_reg(REG_CTRL, 1, 32'h3, "CTRL right after a receive-path reset in the search");
    env.wait_cycles(300);
    check_fifo(0, 0, "FIFO after a receive-path reset in the search");
    good_frame("frame after a receive-path reset in the search");
    env.set_rx_enable(0);
  endtask

  // receive-path reset in the accumulation
  task rx_reset_accumulation();
    sfu_result results[$];
    sfu_launch seen;
    longint launch;
    longint req_cycle;
    bit [31:0] status;
    env.set_rx_enable(1);
    env.tlm.predict_command(8'h01, env.sys_now(), "result waiting through the receive-path reset");
    env.write_reg(REG_PREDICT_REQ, 32'h1);
    schedule_frame(reply_symbols, 2);
    launch = launch_time((reply_symbols + 14) * env.fft_n / 2, 1, 6'd13);
    env.tx_request(launch, 2, 8'h68, req_cycle);
    snapshot_config();
    env.wait_cycles(cycles_to_symbol(reply_symbols, 20));
    env.tlm.expect_rx_error(ST_RX_ABORTED, "receive-path reset in the accumulation");
    env.write_reg(REG_SOFT_RESET, 1 << SRST_RX_BIT);

    // The restarted search would find the rest of this preamble, so we stop it.
    env.set_rx_enable(0);
    env.wait_cycles(100);
    check_fifo(2, 0, "FIFO after the receive-path reset in the accumulation");
    env.read_reg(REG_STATUS, status);
    if (!status[STATUS_TX_PENDING_BIT])
      error($sformatf("STATUS 0x%08h: the pending TX did not survive the receive-path reset", status
            ));
    check_kept("receive-path reset in the accumulation");
    env.tlm.expect_tx(launch, 2, 8'h68, ST_OK, "TX pending through the receive-path reset");
    env.wait_launch(longint'(sdiff40(launch, env.sys_now()) / 128) + 3 * env.fft_n, seen);
    env.check_launch(seen, launch, 2, "TX pending through the receive-path reset");
    collect(3, 400, results);
    env.wait_cycles(cycles_to_symbol(reply_symbols, reply_symbols + 3));
    env.set_rx_enable(1);
    good_frame("frame after the receive-path reset in the accumulation");
    env.set_rx_enable(0);
  endtask

  // receive-path reset in the engine or detector
  task rx_reset_busy(int bit_index, string where);
    sfu_result results[$];
    bit [31:0] status;
    bit seen;
    env.set_rx_enable(1);
    schedule_frame(reply_symbols, 2);
    wait_status_set(bit_index, (reply_symbols + 10) * env.fft_n / 2 + 4000, where, seen);
    if (!seen) return;
    env.tlm.expect_rx_error(ST_RX_ABORTED, {"receive-path reset in the ", where});
    env.write_reg(REG_SOFT_RESET, 1 << SRST_RX_BIT);
    env.read_reg(REG_STATUS, status);
    $display("STATUS 0x%08h in the first access after the receive-path reset in the %s", status,
             where);
    env.wait_cycles(20);
    check_reg(REG_STATUS, 0, 32'h0000_00D8, {"STATUS after the receive-path reset in the ", where});
    collect(1, 400, results);
    check_kept({"receive-path reset in the ", where});

    // search restarted
    good_frame({"frame after the receive-path reset in the ", where});
    env.set_rx_enable(0);
  endtask

  // TX abort while pending
  task tx_abort_pending();
    sfu_result results[$];
    sfu_result rx;
    sfu_launch seen;
    longint launch;
    longint req_cycle;
    bit [31:0] status;
    env.set_rx_enable(1);
    schedule_frame(reply_symbols, 2);
    launch = launch_time((reply_symbols + 20) * env.fft_n / 2, 0, 6'd50);
    env.tx_request(launch, 3, 8'h69, req_cycle);
    snapshot_config();
    env.wait_cycles(cycles_to_symbol(reply_symbols, 20));
    env.tlm.expect_tx(launch, 3, 8'h69, ST_TX_ABORTED, "TX aborted while pending");
    env.write_reg(REG_SOFT_RESET, 1 << SRST_TX_ABORT_BIT);
    env.read_reg(REG_STATUS, status);
    if (status[STATUS_TX_PENDING_BIT] || status[STATUS_TX_ACTIVE_BIT])
      error($sformatf("STATUS 0x%08h in the first access after the TX abort", status));
    collect(1, 400, results);
    receive(0.0, (reply_symbols + 10) * env.fft_n / 2 + 4000, "frame received across a TX abort",
            rx);
    env.set_rx_enable(0);

    // nothing sent
    env.wait_cycles(sdiff40(launch, env.sys_now()) / 128 + 5 * env.fft_n / 2);
    env.wait_launch(1, seen);
    if (seen != null || sfu_shaper_pulse_count() != 0) error("the aborted pending TX was sent");
    check_kept("TX abort while pending");
  endtask

  // TX abort in flight
  task tx_abort_in_flight();
    sfu_result results[$];
    sfu_launch seen;
    longint launch;
    longint req_cycle;
    longint abort_cycle;
    bit [31:0] status;
    launch = launch_time(300, 1, 6'd22);
    env.tlm.expect_tx(launch, 3, 8'h6A, ST_TX_ABORTED, "TX aborted in flight");
    env.tx_request(launch, 3, 8'h6A, req_cycle);
    snapshot_config();
    while (env.vdac.tx_active !== 1'b1) @(env.vclk.cb);
    env.wait_cycles(env.fft_n + 37);
    env.write_reg(REG_SOFT_RESET, 1 << SRST_TX_ABORT_BIT);
    abort_cycle = env.apb.last_access_cycle;
    dac_quiet_from = abort_cycle + 2;
    dac_quiet_until = abort_cycle + 4 * env.fft_n;
    env.read_reg(REG_STATUS, status);
    if (status[STATUS_TX_PENDING_BIT] || status[STATUS_TX_ACTIVE_BIT])
      error($sformatf("STATUS 0x%08h in the first access after the TX abort in flight", status));
    collect(1, 400, results);
    env.wait_launch(100, seen);
    if (seen == null || !seen.aborted) error("the frame aborted in flight was not cut short");
    else if (seen.start_cycle + seen.length > abort_cycle + 2)
      error($sformatf(
            "TX active until cycle %0d, abort written in cycle %0d",
            seen.start_cycle + seen.length - 1,
            abort_cycle
            ));
    void'(sfu_shaper_check_frame(env.phys_of_sys(launch), 3));
    env.wait_cycles(4 * env.fft_n);
    check_kept("TX abort in flight");
    transmit(launch_time(200, 0, 6'd3), 2, 8'h6B, "TX after an abort in flight");
    snapshot_config();
  endtask

  // tracker clear in a burst
  task tracker_clear_burst(sfu_exchange ex[3]);
    int other;
    other = (env.ctrl_count > 1) ? 1 : 0;

    // The later exchange filters a controller with state, so a reinitialization shows. With
    // one controller the clear also meets the first command in flight.
    if (other == 0) env.tlm.tracker_clear(8'h01);
    range_command(ex[2], 0, 100);
    env.tlm.tracker_clear(8'(1 << other));
    range_command(ex[2], other, 200);
    env.write_reg(REG_SOFT_RESET, 1 << (SRST_TRK_CLEAR_LSB + other));
    range_command(ex[2], 0, 300);
    collect(3, 1000, results_unused);
    predict_now(8'(1 | (1 << other)), "prediction after the clear in a burst");

    // clear with nothing in flight
    range_command(ex[1], other, 400);
    collect(1, 400, results_unused);
    env.write_reg(REG_SOFT_RESET, 1 << (SRST_TRK_CLEAR_LSB + other));
    env.tlm.tracker_clear(8'(1 << other));
    predict_now(8'(1 | (1 << other)), "prediction after a clear with nothing in flight");
    range_command(ex[2], other, 500);
    collect(1, 400, results_unused);
    predict_now(8'(1 | (1 << other)), "prediction after the update that follows the clear");
    snapshot_config();
  endtask

  // FIFO flush
  task fifo_flush();
    sfu_result results[$];
    bit [31:0] data;
    bit err;
    bit on_time;
    longint request_cycle;
    fill_fifo(3);
    env.write_reg(REG_SOFT_RESET, 1 << SRST_FIFO_FLUSH_BIT);
    env.tlm.flush();
    check_fifo(0, 0, "FIFO in the first access after a flush");
    fill_fifo(env.fifo_depth + 2);
    check_fifo(env.fifo_depth, 1, "FIFO overflowed before the flush");
    env.write_reg(REG_SOFT_RESET, 1 << SRST_FIFO_FLUSH_BIT);
    env.tlm.flush();
    check_fifo(0, 0, "FIFO after the flush of an overflow");
    check_reg(REG_IRQ_STATUS, 1 << IRQ_OVERFLOW_BIT, 1 << IRQ_OVERFLOW_BIT,
              "overflow interrupt kept by the flush");
    env.write_reg(REG_IRQ_STATUS, 1 << IRQ_OVERFLOW_BIT);

    // push in the flush cycle
    if (predict_latency < 3) begin
      error($sformatf(
            "a prediction latency of %0d cycles leaves no room for the flush", predict_latency));
      return;
    end
    fill_fifo(env.fifo_depth + 1);
    env.tracker_cycles.delete();
    env.write_reg(REG_PREDICT_REQ, 32'(1 << (env.ctrl_count - 1)));
    request_cycle = env.apb.last_access_cycle;
    access_at(request_cycle + predict_latency - 1, 1, REG_SOFT_RESET, 1 << SRST_FIFO_FLUSH_BIT,
              data, err, on_time);
    env.wait_cycles(50);
    if (!on_time || env.tracker_cycles.size() != 1 ||
        env.tracker_cycles[0] != env.apb.last_access_cycle + 1) begin
      error($sformatf(
            "flush and push not in one cycle (flush write %0d, tracker results %p)",
            env.apb.last_access_cycle,
            env.tracker_cycles
            ));
      return;
    end
    $display("flush pulse and prediction push both in cycle %0d", env.tracker_cycles[0]);
    env.tlm.flush();
    env.tlm.predict_command(8'(1 << (env.ctrl_count - 1)), env.sys_now(),
                            "result pushed in the flush cycle");
    check_fifo(1, 0, "FIFO after a flush with a push in its cycle");
    collect(1, 100, results);
  endtask
endclass

class sfu_test_async_reset extends sfu_test_reset_base;
  // An access whose setup phase is in the release cycle waits two cycles.
  int allowed_waits;

  function new(sfu_env env);
    super.new("async_reset", env);
    if (!$value$plusargs("RESET_WAITS=%d", allowed_waits)) allowed_waits = 2;
  endfunction

  virtual task body();
    start_watch();
    setup_anchor(150, 60);
    env.setup_channel(snr_db, 3.5, 0.0, {$urandom(), $urandom()} & TIME_MASK);
    reset_in_tx();
    reset_in_acquisition();
    reset_in_burst();
    reset_in_packet();
  endtask

  // reset and first access
  task reset_now(int cycles, string what);
    bit [31:0] data;
    int waits;
    int reset_count_before;
    reset_count_before = reset_cycles;
    #0.3;
    env.vclk.rst_n = 1'b0;
    env.wait_cycles(cycles);
    env.scoreboard.clear();
    env.tlm.reset();
    env.apb.busy = 1;

    // setup phase at the release
    @(env.vclk.cb);
    #0.3;
    env.vclk.rst_n = 1'b1;
    env.vapb.psel = 1'b1;
    env.vapb.penable = 1'b0;
    env.vapb.pwrite = 1'b0;
    env.vapb.paddr = REG_ID;
    env.vapb.pstrb = 4'h0;
    @(env.vapb.cb);
    env.vapb.cb.penable <= 1'b1;
    @(env.vapb.cb);
    waits = 0;
    while (env.vapb.cb.pready !== 1'b1 && waits < 20) begin
      waits++;
      @(env.vapb.cb);
    end
    data = env.vapb.cb.prdata;
    if (env.vapb.cb.pslverr !== 1'b0 || data != SFU_ID_VALUE)
      error($sformatf(
            "%s: first read after the release gave 0x%08h, PSLVERR %0b",
            what,
            data,
            env.vapb.cb.pslverr
            ));
    if (waits > allowed_waits)
      error($sformatf(
            "%s: first access after the release took %0d wait states, %0d allowed",
            what,
            waits,
            allowed_waits
            ));
    $display("%s: first access after the release completed with %0d wait states", what, waits);
    env.vapb.cb.psel <= 1'b0;
    env.vapb.cb.penable <= 1'b0;
    env.apb.last_edge = $time;
    env.apb.last_access_cycle = env.vclk.cb.cycle;
    env.apb.busy = 0;
    if (reset_cycles - reset_count_before < cycles) error($sformatf("%s: reset not seen", what));
    check_reset_values({"after reset ", what});
    env.learn_offset();
  endtask

  // exchange after a reset
  task exchange_after(string what);
    sfu_exchange ex;
    int beats;
    beats = env.axis.beat_count;
    setup_anchor(150, 60);
    exchange(0, 0.0, 3.5, {$urandom(), $urandom()} & TIME_MASK, ex);
    env.set_pres_time(wrap40(ex.rx2 + 10000 * 128));
    range_and_check(ex);
    if (env.axis.beat_count != beats) error($sformatf("%s: stream beats after the reset", what));
  endtask

  task reset_in_tx();
    longint launch;
    longint req_cycle;
    longint first_chip;
    int pulses;
    launch = launch_time(300, 1, 6'd44);
    env.tx_request(launch, 4, 8'h21, req_cycle);
    first_chip = env.phys_of_sys(launch);
    while (env.vdac.tx_active !== 1'b1) @(env.vclk.cb);
    env.wait_cycles(env.fft_n + 11);
    dac_quiet_from  = env.vclk.cycle;
    dac_quiet_until = env.vclk.cycle + 6 * env.fft_n;
    reset_now(6, "in a TX frame");
    void'(sfu_shaper_check_frame(first_chip, 4));
    while (env.vclk.cycle < dac_quiet_until) @(env.vclk.cb);
    pulses = sfu_shaper_pulse_count();
    if (pulses != 0 || env.dac.launches.size() != 0)
      error(
          $sformatf(
          "%0d pulses and %0d frames after the reset in a TX frame", pulses, env.dac.launches.size()
          ));
    env.dac.launches.delete();
    exchange_after("in a TX frame");
  endtask

  task reset_in_acquisition();
    env.set_rx_enable(1);
    schedule_frame(reply_symbols, 2);
    env.wait_cycles(cycles_to_symbol(reply_symbols, 18));
    reset_now(3, "in the acquisition");
    env.wait_cycles(cycles_to_symbol(reply_symbols, reply_symbols + 2) + 2000);
    check_fifo(0, 0, "FIFO after the frame cut by the reset");
    exchange_after("in the acquisition");
  endtask

  task reset_in_burst();
    sfu_exchange ex;
    exchange(0, 0.0, 3.5, {$urandom(), $urandom()} & TIME_MASK, ex);
    env.tracker_cycles.delete();
    range_command(ex, 0, 10);
    range_command(ex, 0, 20);
    env.write_reg(REG_PREDICT_REQ, 32'h1);
    range_command(ex, 0, 30);
    reset_now(4, "in a ranging burst");
    env.tracker_cycles.delete();
    env.wait_cycles(1000);
    if (env.tracker_cycles.size() != 0)
      error($sformatf("%0d tracker results after the reset in a burst", env.tracker_cycles.size()));
    check_fifo(0, 0, "FIFO after the reset in a ranging burst");
    exchange_after("in a ranging burst");
  endtask

  task reset_in_packet();
    sfu_result rx;
    int beats;
    env.axis.hold = 1;
    env.set_rx_enable(1, 1);
    schedule_frame(reply_symbols, 2);
    receive(0.0, (reply_symbols + 10) * env.fft_n / 2 + 4000, "frame with a stalled packet", rx);
    env.set_rx_enable(0);
    while (env.vaxis.tvalid !== 1'b1) @(env.vclk.cb);
    env.wait_cycles(30);
    beats = env.axis.beat_count;
    reset_now(5, "in a stalled CIR packet");
    env.axis.hold = 0;
    env.wait_cycles(2000);
    if (env.axis.beat_count != beats || env.axis.packets.size() != 0)
      error($sformatf("%0d beats after the reset in a stalled packet", env.axis.beat_count - beats
            ));
    exchange_after("in a stalled CIR packet");
  endtask
endclass

class sfu_test_code_guard extends sfu_test_reset_base;
  bit [31:0] original;

  function new(sfu_env env);
    super.new("code_guard", env);
  endfunction

  virtual task body();
    sfu_result results[$];
    sfu_launch seen;
    longint launch;
    longint req_cycle;
    bit seen_bit;

    setup_anchor(0, 0);
    env.setup_channel(snr_db, 2.5, 0.0, {$urandom(), $urandom()} & TIME_MASK);
    env.read_reg(REG_CODE_BASE + 12'(4 * (env.fft_n / 64 - 1)), original);
    guard_clear("guard clear at the start");

    // receiver searching
    env.set_rx_enable(1);
    env.wait_cycles(200);
    refused(1 << CTRL_RX_ENABLE_BIT, 0, "receiver searching");

    // frame in acquisition
    env.axis.hold = 1;
    env.set_rx_enable(1, 1);
    schedule_frame(reply_symbols, 2);
    env.wait_cycles(cycles_to_symbol(reply_symbols, 20));
    refused(1 << STATUS_ACQ_BUSY_BIT, 1, "frame in acquisition");
    env.tlm.expect_rx_ok(frame_truth(), 0.0, expected_kused(), rx_tolerance,
                         "frame under the code guard");
    wait_status_set(STATUS_FFT_BUSY_BIT, (reply_symbols + 10) * env.fft_n / 2, "engine", seen_bit);

    // The frame has left acquisition, so clearing RX_ENABLE must not abort it.
    env.set_rx_enable(0, 1);
    refused(1 << STATUS_FFT_BUSY_BIT, 1, "frame in the engine");
    wait_status_set(STATUS_FPD_BUSY_BIT, 4000, "detector", seen_bit);
    refused(1 << STATUS_FPD_BUSY_BIT, 1, "frame in the detector");
    wait_status_set(STATUS_READOUT_BUSY_BIT, 2000, "CIR readout", seen_bit);

    // STATUS[7] rises with the detector's run, so we wait for the detector to
    // finish and the held packet to start before the readout case
    env.wait_status_clear(1 << STATUS_FPD_BUSY_BIT, 4000, "detector");
    env.wait_cycles(20);
    refused(1 << STATUS_READOUT_BUSY_BIT, 1, "CIR packet stalled");
    collect(1, 2000, results);
    env.axis.hold = 0;
    env.wait_cycles(4 * env.fft_n);
    env.set_rx_enable(0, 0);
    guard_clear("guard clear after the readout");

    // code spectrum
    env.write_reg(REG_CODE_COMMIT, 32'h1);
    refused(1 << STATUS_SPECTRUM_BUSY_BIT, 1, "code spectrum");
    env.wait_status_clear(1 << STATUS_SPECTRUM_BUSY_BIT, 20000, "code spectrum");

    // TX pending and in flight
    launch = launch_time(600, 0, 6'd9);
    env.tlm.expect_tx(launch, 2, 8'h31, ST_OK, "TX under the code guard");
    env.tx_request(launch, 2, 8'h31, req_cycle);
    refused(1 << STATUS_TX_PENDING_BIT, 1, "TX pending");
    while (env.vdac.tx_active !== 1'b1) @(env.vclk.cb);
    env.wait_cycles(20);
    refused(1 << STATUS_TX_ACTIVE_BIT, 1, "TX in flight");
    env.wait_launch(4 * env.fft_n, seen);
    env.check_launch(seen, launch, 2, "TX under the code guard");
    collect(1, 400, results);

    // old code still used
    env.set_rx_enable(1);
    good_frame("frame after the refused writes");
    env.set_rx_enable(0);
    transmit(launch_time(300, 1, 6'd60), 1, 8'h32, "TX after the refused writes");
    guard_clear("guard clear at the end");
  endtask

  function real frame_truth();
    real true_sys;
    true_sys = sfu_model_arrival_phys() - rx_delay + real'(env.time_offset);
    if (true_sys >= real'(TIME_MOD)) true_sys = true_sys - real'(TIME_MOD);
    return true_sys;
  endfunction

  // refused code write and commit
  task refused(bit [31:0] state_bits, bit from_status, string what);
    bit [31:0] status_before;
    bit [31:0] after;
    bit err;
    bit [11:0] addr;
    addr = REG_CODE_BASE + 12'(4 * (env.fft_n / 64 - 1));
    if (from_status) env.read_reg(REG_STATUS, status_before);
    else env.read_reg(REG_CTRL, status_before);
    env.apb.write(addr, ~original, err);
    if (!err) error($sformatf("%s: code write gave no PSLVERR", what));
    env.apb.write(REG_CODE_COMMIT, 32'h1, err);
    if (!err) error($sformatf("%s: code commit gave no PSLVERR", what));
    if (from_status) env.read_reg(REG_STATUS, after);
    else env.read_reg(REG_CTRL, after);
    if ((status_before & state_bits) != state_bits || (after & state_bits) != state_bits)
      error($sformatf(
            "%s: state 0x%08h not held around the writes (0x%08h, then 0x%08h)",
            what,
            state_bits,
            status_before,
            after
            ));
    env.read_reg(REG_STATUS, after);
    if (!after[STATUS_CODE_GUARD_BIT]) error($sformatf("%s: STATUS code guard bit low", what));
    check_reg(addr, original, '1, {what, ": code after the refused write"});
    if (state_bits != 1 << STATUS_SPECTRUM_BUSY_BIT)
      check_reg(REG_STATUS, 0, 1 << STATUS_SPECTRUM_BUSY_BIT, {
                what, ": no spectrum started by the refused commit"});
  endtask

  // accepted code write and commit
  task guard_clear(string what);
    bit [31:0] status;
    bit [11:0] addr;
    bit err;
    addr = REG_CODE_BASE + 12'(4 * (env.fft_n / 64 - 1));
    env.read_reg(REG_STATUS, status);
    if (status[STATUS_CODE_GUARD_BIT]) error($sformatf("%s: STATUS 0x%08h", what, status));
    env.apb.write(addr, ~original, err);
    if (err) error($sformatf("%s: code write gave PSLVERR", what));
    check_reg(addr, ~original, '1, {what, ": code written"});
    env.apb.write(addr, original, err);
    if (err) error($sformatf("%s: code restore gave PSLVERR", what));
    env.apb.write(REG_CODE_COMMIT, 32'h1, err);
    if (err) error($sformatf("%s: code commit gave PSLVERR", what));
    env.wait_status_clear(1 << STATUS_SPECTRUM_BUSY_BIT, 20000, "code spectrum");
  endtask
endclass

class sfu_test_fifo_corners extends sfu_test_reset_base;
  longint rx_latency;
  longint tx_latency;

  function new(sfu_env env);
    super.new("fifo_corners", env);
  endfunction

  virtual task body();
    bit aligned;
    start_watch();
    setup_anchor(0, 0);
    env.setup_channel(snr_db, 2.0, 0.0, {$urandom(), $urandom()} & TIME_MASK);
    calibrate_apb();
    measure_predict_latency();
    measure_result_latencies();
    // three pushes in one cycle
    aligned = 0;
    for (int attempt = 0; attempt < 4 && !aligned; attempt++) three_pushes(attempt, 3, aligned);
    if (!aligned) $display("three results in one cycle: not reached in 4 attempts");
    else begin
      aligned = 0;
      for (int attempt = 4; attempt < 8 && !aligned; attempt++) three_pushes(attempt, 1, aligned);
      if (!aligned) $display("three results in one cycle with one free slot: not reached");
    end
    pop_and_push_when_full();
    overflow_interrupt();
    truncate_packet();
    irq_bits();
  endtask

  // An RX or TX push shows on irq one cycle later, with only its bit enabled.
  task measure_result_latencies();
    sfu_result rx;
    sfu_launch seen;
    longint launch;
    longint arrival_cycle;
    env.write_reg(REG_IRQ_STATUS, 32'h7F);
    env.write_reg(REG_IRQ_ENABLE, 1 << IRQ_TX_BIT);
    env.wait_cycles(4);
    irq_rises.delete();
    launch = launch_time(300, 0, 6'd0);
    transmit_seen(launch, 1, 8'h50, "launch that times the TX result", seen);
    if (seen == null || irq_rises.size() != 1) begin
      error($sformatf("TX result timing: %0d interrupt edges", irq_rises.size()));
      return;
    end
    tx_latency = irq_rises[0] - 1 - seen.start_cycle;
    $display("the TX result enters the FIFO %0d cycles after the first frame cycle", tx_latency);

    env.write_reg(REG_IRQ_STATUS, 32'h7F);
    env.write_reg(REG_IRQ_ENABLE, 1 << IRQ_RX_BIT);
    env.wait_cycles(4);
    irq_rises.delete();
    env.set_rx_enable(1);
    schedule_frame(reply_symbols, 2);
    arrival_cycle = longint'(sfu_model_arrival_phys() / 128.0);
    receive(0.0, (reply_symbols + 10) * env.fft_n / 2 + 4000, "frame that times the RX result", rx);
    env.set_rx_enable(0);
    if (irq_rises.size() != 1) begin
      error($sformatf("RX result timing: %0d interrupt edges", irq_rises.size()));
      return;
    end
    rx_latency = irq_rises[0] - 1 - arrival_cycle;
    $display("the RX result enters the FIFO %0d cycles after the marker arrives", rx_latency);
    env.write_reg(REG_IRQ_ENABLE, 0);
  endtask

  task transmit_seen(longint launch, int symbols, bit [7:0] tag, string what,
                     output sfu_launch seen);
    longint req_cycle;
    sfu_result results[$];
    env.tlm.expect_tx(launch, symbols, tag, ST_OK, what);
    env.tx_request(launch, symbols, tag, req_cycle);
    env.wait_launch(longint'(sdiff40(launch, env.sys_now()) / 128) + (symbols + 2) * env.fft_n,
                    seen);
    env.check_launch(seen, launch, symbols, what);
    collect(1, 400, results);
  endtask

  // RX, TX and tracker aimed at one cycle
  task three_pushes(int attempt, int free_slots, output bit aligned);
    sfu_result results[$];
    sfu_launch seen;
    longint arrival_cycle;
    longint target;
    longint launch;
    longint req_cycle;
    longint rx_cycle;
    longint tx_cycle;
    longint trk_cycle;
    longint cycles[3];
    int order[3];
    int swap;
    real true_sys;
    bit [31:0] data;
    bit err;
    bit on_time;
    bit [7:0] tag;
    aligned = 0;
    tag = 8'h70 + 8'(attempt);

    fill_fifo(env.fifo_depth - free_slots);
    env.write_reg(REG_IRQ_STATUS, 32'h7F);
    env.write_reg(REG_IRQ_ENABLE, 1 << IRQ_RX_BIT);
    env.set_rx_enable(1);
    env.wait_cycles(4);
    irq_rises.delete();
    env.tracker_cycles.delete();
    env.rx_result_cycles.delete();

    schedule_frame(reply_symbols, 2);
    true_sys = sfu_model_arrival_phys() - rx_delay + real'(env.time_offset);
    if (true_sys >= real'(TIME_MOD)) true_sys = true_sys - real'(TIME_MOD);
    arrival_cycle = longint'(sfu_model_arrival_phys() / 128.0);
    target = arrival_cycle + rx_latency;
    launch = env.sys_of_phys((target - tx_latency) * 128);
    env.tx_request(launch, 1, tag, req_cycle);
    access_at(target - predict_latency, 1, REG_PREDICT_REQ, 32'(1 << (env.ctrl_count - 1)), data,
              err, on_time);
    env.wait_cycles(200);
    env.set_rx_enable(0);

    env.wait_launch(100, seen);
    rx_cycle  = (env.rx_result_cycles.size() > 0) ? env.rx_result_cycles[0] : -1;
    tx_cycle  = (seen != null) ? seen.start_cycle + tx_latency : -1;
    trk_cycle = (env.tracker_cycles.size() > 0) ? env.tracker_cycles[0] : -1;
    $display(
        "attempt %0d with %0d free slots: RX result in cycle %0d, TX %0d, tracker %0d (aimed at %0d)",
        attempt, free_slots, rx_cycle, tx_cycle, trk_cycle, target);
    if (seen != null) void'(sfu_shaper_check_frame(env.phys_of_sys(launch), 1));

    // expectations in push order
    cycles = '{rx_cycle, tx_cycle, trk_cycle};
    order  = '{0, 1, 2};
    for (int i = 0; i < 3; i++)
      for (int j = 0; j < 2 - i; j++)
        if (cycles[order[j]] > cycles[order[j+1]]) begin
          swap = order[j];
          order[j] = order[j+1];
          order[j+1] = swap;
        end
    foreach (order[i]) begin
      case (order[i])
        0:
        env.tlm.expect_rx_ok(true_sys, 0.0, expected_kused(), rx_tolerance, $sformatf(
                             "RX result of attempt %0d", attempt));
        1: env.tlm.expect_tx(launch, 1, tag, ST_OK, $sformatf("TX result of attempt %0d", attempt));
        default:
        env.tlm.predict_command(8'(1 << (env.ctrl_count - 1)), env.sys_now(), $sformatf(
                                "tracker result of attempt %0d", attempt));
      endcase
    end
    check_fifo(env.tlm.fifo_level, env.tlm.fifo_overflow, $sformatf(
               "FIFO after attempt %0d", attempt));
    collect(env.tlm.fifo_level, 200, results);
    env.write_reg(REG_FIFO_STATUS, 1 << 16);
    env.tlm.fifo_overflow = 0;
    aligned = (rx_cycle == tx_cycle && tx_cycle == trk_cycle && rx_cycle >= 0);
    if (rx_cycle >= 0) rx_latency = rx_latency + (rx_cycle - target);
    if (aligned) $display("three results aimed at cycle %0d met there", target);
  endtask

  // pop and push when full
  task pop_and_push_when_full();
    sfu_result head;
    sfu_result results[$];
    bit [127:0] entry;
    bit [31:0] word;
    bit err;
    bit on_time;
    longint request_cycle;
    fill_fifo(env.fifo_depth);
    check_fifo(env.fifo_depth, 0, "FIFO full before the pop and push");
    env.read_reg(REG_FIFO_DATA0, entry[31:0]);
    env.read_reg(REG_FIFO_DATA1, entry[63:32]);
    env.read_reg(REG_FIFO_DATA2, entry[95:64]);
    env.tracker_cycles.delete();
    env.write_reg(REG_PREDICT_REQ, 32'(1 << (env.ctrl_count - 1)));
    request_cycle = env.apb.last_access_cycle;
    access_at(request_cycle + predict_latency, 0, REG_FIFO_DATA3, 0, word, err, on_time);
    entry[127:96] = word;
    env.wait_cycles(20);
    head = new();
    head.unpack(entry);
    env.scoreboard.check(head);
    env.tlm.popped();
    env.tlm.predict_command(8'(1 << (env.ctrl_count - 1)), env.sys_now(),
                            "result pushed in the cycle of a pop");
    if (!on_time || env.tracker_cycles.size() != 1 ||
        env.tracker_cycles[0] != env.apb.last_access_cycle)
      error($sformatf(
            "pop and push not in one cycle (pop %0d, tracker results %p)",
            env.apb.last_access_cycle,
            env.tracker_cycles
            ));
    check_fifo(env.fifo_depth, 0, "FIFO after a pop and a push in one cycle");
    collect(env.fifo_depth, 400, results);
  endtask

  // overflow and its interrupt
  task overflow_interrupt();
    sfu_result results[$];
    env.write_reg(REG_IRQ_STATUS, 32'h7F);
    env.write_reg(REG_IRQ_ENABLE, 1 << IRQ_OVERFLOW_BIT);
    check_irq(0, "irq before the overflow");
    fill_fifo(env.fifo_depth + 1);
    check_fifo(env.fifo_depth, 1, "FIFO overflowed");
    check_irq(1, "irq on the overflow");
    collect(3, 100, results);
    check_fifo(env.fifo_depth - 3, 1, "overflow flag after pops");
    env.write_reg(REG_FIFO_STATUS, 1 << 16);
    check_fifo(env.fifo_depth - 3, 0, "overflow flag after its clear");
    check_irq(1, "overflow interrupt after the flag's clear");
    env.write_reg(REG_IRQ_STATUS, 1 << IRQ_OVERFLOW_BIT);
    check_irq(0, "irq after the overflow interrupt's clear");
    env.tlm.fifo_overflow = 0;
    collect(env.fifo_depth - 3, 400, results);
    env.write_reg(REG_IRQ_ENABLE, 0);
  endtask

  // truncated CIR packet
  task truncate_packet();
    sfu_cir_packet packet;
    env.axis.hold = 1;
    env.set_rx_enable(1, 1);
    good_frame("frame with a packet to cut");
    env.set_rx_enable(0, 1);
    env.wait_cycles(30);
    env.write_reg(REG_SOFT_RESET, 1 << SRST_RX_BIT);
    env.wait_cycles(10);
    env.axis.hold = 0;
    env.wait_cycles(200);
    env.set_rx_enable(0, 0);
    if (env.axis.packets.size() == 0) error("no packet after the cut");
    else begin
      packet = env.axis.packets.pop_back();
      if (!packet.truncated) error("the cut packet is not marked truncated");
    end
    env.axis.packets.delete();
  endtask

  // interrupt bits on irq
  task irq_bits();
    sfu_result results[$];
    bit [31:0] data;
    bit err;
    bit on_time;
    longint request_cycle;
    bit [6:0] remaining;

    // set every bit
    transmit(launch_time(200, 0, 6'd1), 1, 8'h58, "TX for the interrupt bits");
    fill_fifo(env.fifo_depth + 1);
    env.write_reg(REG_CODE_COMMIT, 32'h1);
    env.wait_status_clear(1 << STATUS_SPECTRUM_BUSY_BIT, 20000, "code spectrum");
    check_reg(REG_IRQ_STATUS, 32'h7F, 32'h7F, "every interrupt bit set");
    for (int b = 0; b < IRQ_W; b++) begin
      env.write_reg(REG_IRQ_ENABLE, 1 << b);
      check_irq(1, $sformatf("irq with only bit %0d enabled", b));
    end
    env.write_reg(REG_IRQ_ENABLE, 0);
    check_irq(0, "irq with every bit masked");

    // clear one at a time
    remaining = 7'h7F;
    for (int b = 0; b < IRQ_W; b++) begin
      env.write_reg(REG_IRQ_STATUS, 1 << b);
      remaining[b] = 0;
      check_reg(REG_IRQ_STATUS, 32'(remaining), 32'h7F, $sformatf(
                "IRQ_STATUS after clearing bit %0d", b));
      env.write_reg(REG_IRQ_ENABLE, 1 << b);
      check_irq(0, $sformatf("irq with the cleared bit %0d enabled", b));
      env.write_reg(REG_IRQ_ENABLE, 32'h7F);
      check_irq(remaining != 0, $sformatf("irq with every bit enabled after clearing bit %0d", b));
    end
    env.write_reg(REG_FIFO_STATUS, 1 << 16);
    env.tlm.fifo_overflow = 0;
    collect(env.fifo_depth, 400, results);

    // set against clear
    env.tracker_cycles.delete();
    env.tlm.predict_command(8'(1 << (env.ctrl_count - 1)), env.sys_now(),
                            "result set against a clear");
    env.write_reg(REG_PREDICT_REQ, 32'(1 << (env.ctrl_count - 1)));
    request_cycle = env.apb.last_access_cycle;
    access_at(request_cycle + predict_latency, 1, REG_IRQ_STATUS, 1 << IRQ_TRK_BIT, data, err,
              on_time);
    env.wait_cycles(10);
    if (!on_time || env.tracker_cycles.size() != 1 ||
        env.tracker_cycles[0] != env.apb.last_access_cycle)
      error($sformatf(
            "clear and set not in one cycle (clear %0d, tracker results %p)",
            env.apb.last_access_cycle,
            env.tracker_cycles
            ));
    check_reg(REG_IRQ_STATUS, 1 << IRQ_TRK_BIT, 1 << IRQ_TRK_BIT,
              "tracker bit set and cleared in one cycle");
    check_irq(1, "irq after a set against a clear");
    env.write_reg(REG_IRQ_STATUS, 32'h7F);
    check_irq(0, "irq after the last clear");
    collect(1, 100, results);
    env.write_reg(REG_IRQ_ENABLE, 0);
  endtask

  // irq level
  task check_irq(bit expected, string what);
    env.wait_cycles(2);
    #0.5;
    if (env.vprobe.irq !== expected) error($sformatf("%s: irq is %0b", what, env.vprobe.irq));
  endtask
endclass
