// Double-sided two-way ranging exchanges, tracking and command bursts

class sfu_exchange;
  int ctrl;
  bit [7:0] poll_tag;
  bit [7:0] reply_tag;
  bit [7:0] final_tag;
  longint tx1;
  longint rx2;
  longint tx3;
  longint rx1r;
  longint tx2r;
  longint rx3r;
  real true_tof;
  bit rx_ok;
endclass

class sfu_test_exchange_base extends sfu_test_base;
  int poll_symbols;
  int reply_symbols;
  int acc_symbols;
  real snr_db;
  bit [7:0] tx_tag;
  int rx_delay;
  int tx_delay;
  int rx_tolerance;
  longint range_write_cycles[$];

  function new(string name, sfu_env env);
    super.new(name, env);
    poll_symbols = 16;
    reply_symbols = (env.fft_n >= 1024) ? 100 : 40;
    acc_symbols = (env.fft_n >= 1024) ? 64 : 16;
    snr_db = 20.0;
    tx_tag = 8'h40;
    rx_tolerance = 64;
  endfunction

  // The marker ends an accumulation longer than the preamble allows, after an overhead that
  // only the design knows, so Kused is then left unchecked.
  function int expected_kused();
    int count;
    count = (acc_symbols == 0) ? 1024 : acc_symbols;
    return (count + 20 > reply_symbols) ? -1 : count;
  endfunction

  // code, receiver and antenna delays
  task setup_anchor(int rx_units, int tx_units);
    env.load_code();
    env.configure_rx(acc_symbols, 1);
    rx_delay = rx_units;
    tx_delay = tx_units;
    env.set_antenna_delays(rx_units, tx_units);
  endtask

  // RX of a frame already scheduled in the model
  task receive(real ppm, int max_cycles, string what, output sfu_result rx);
    real arrival;
    real true_sys;
    sfu_result results[$];
    int drift2;
    int kused;
    arrival  = sfu_model_arrival_phys();
    true_sys = arrival - rx_delay + real'(env.time_offset);
    if (true_sys >= real'(TIME_MOD)) true_sys = true_sys - real'(TIME_MOD);
    env.tlm.expect_rx_ok(true_sys, ppm * 1.0e-6, expected_kused(), rx_tolerance, what);
    collect(1, max_cycles, results);
    rx = (results.size() > 0) ? results[0] : null;
    if (rx == null || rx.status != ST_OK) return;
    drift2 = $signed(rx.value32[31:16]);
    kused  = rx.value32[15:0];
    if (((drift2 + kused - 1) % 2) != 0 || (drift2 + kused - 1) / 2 < kused)
      error($sformatf(
            "%s: 2D=%0d and Kused=%0d give no marker symbol after the accumulation",
            what,
            drift2,
            kused
            ));
  endtask

  // poll, reply and final of one exchange with the current channel
  task exchange(int ctrl, real ppm, real distance, longint remote_offset, output sfu_exchange ex);
    longint launch;
    longint marker_phys;
    sfu_result rx;
    ex = new();
    ex.ctrl = ctrl;
    sfu_model_set_link(snr_db, distance, 0.0, ppm, remote_offset);

    // poll
    ex.poll_tag = tx_tag;
    tx_tag++;
    launch = launch_time($urandom_range(150, 400), $urandom_range(0, 1), 6'($urandom_range(0, 63)));
    transmit(launch, poll_symbols, ex.poll_tag, $sformatf("poll of ctrl %0d", ctrl));
    ex.tx1 = env.tlm.tx_stamp(launch, poll_symbols);
    marker_phys = env.phys_of_sys(launch) + longint'(poll_symbols) * env.fft_n * 64;
    ex.rx1r = sfu_model_remote_rx(marker_phys);

    // reply, leaving the anchor its turnaround and acquisition time
    ex.tx2r = wrap40(ex.rx1r + longint'(reply_symbols + 6) * env.fft_n * 64);
    sfu_model_remote_tx(ex.tx2r, reply_symbols);
    ex.reply_tag = env.tlm.rx_tag;
    env.set_rx_enable(1);
    receive(ppm, (reply_symbols + 10) * env.fft_n / 2 + 4000, $sformatf("reply of ctrl %0d", ctrl),
            rx);
    env.set_rx_enable(0);
    ex.rx_ok = (rx != null && rx.status == ST_OK);
    ex.rx2 = (rx != null) ? rx.stamp : 0;

    // final
    ex.final_tag = tx_tag;
    tx_tag++;
    launch = launch_time($urandom_range(150, 400), $urandom_range(0, 1), 6'($urandom_range(0, 63)));
    transmit(launch, poll_symbols, ex.final_tag, $sformatf("final of ctrl %0d", ctrl));
    ex.tx3 = env.tlm.tx_stamp(launch, poll_symbols);
    marker_phys = env.phys_of_sys(launch) + longint'(poll_symbols) * env.fft_n * 64;
    ex.rx3r = sfu_model_remote_rx(marker_phys);
    ex.true_tof = distance / 299792458.0 * 64.0e9;
  endtask

  // the five writes of a ranging command; the model sees it first
  task range_command(sfu_exchange ex, int ctrl, longint rx3r_shift = 0);
    longint rx3r;
    rx3r = wrap40(ex.rx3r + rx3r_shift);
    void'(env.tlm.range_command(
        ctrl,
        ex.poll_tag,
        ex.reply_tag,
        ex.final_tag,
        ex.rx1r,
        ex.tx2r,
        rx3r,
        env.sys_now(),
        $sformatf(
            "range of ctrl %0d", ctrl)
    ));
    env.write_reg(REG_RNG_CMD, {ex.final_tag, ex.reply_tag, ex.poll_tag, 5'h0, 3'(ctrl)});
    env.write_reg(REG_RNG_RX1, ex.rx1r[31:0]);
    env.write_reg(REG_RNG_TX2, ex.tx2r[31:0]);
    env.write_reg(REG_RNG_RX3, rx3r[31:0]);
    env.write_reg(REG_RNG_HI, {8'h0, rx3r[39:32], ex.tx2r[39:32], ex.rx1r[39:32]});
    range_write_cycles.push_back(env.apb.last_access_cycle);
  endtask

  // RANGE result against the model and the flight time against the truth
  task range_and_check(sfu_exchange ex);
    sfu_result results[$];
    real tof_units;
    range_command(ex, ex.ctrl);
    collect(1, 400, results);
    if (results.size() == 0 || results[0].status != ST_OK) return;
    tof_units = real'($signed(results[0].value24)) / 256.0;
    $display("ctrl %0d flight time %0.2f units, truth %0.2f (error %0.2f units, %0.1f mm)",
             ex.ctrl, tof_units, ex.true_tof, tof_units - ex.true_tof,
             (tof_units - ex.true_tof) * 299792458.0 / 64.0e9 * 1000.0);
    if (tof_units - ex.true_tof > 64.0 || tof_units - ex.true_tof < -64.0)
      error($sformatf(
            "ctrl %0d flight time %0.2f units, truth %0.2f", ex.ctrl, tof_units, ex.true_tof));
  endtask

  // load the system time and learn the new offset
  task load_time(longint value);
    env.write_reg(REG_TIME_LOAD_LO, value[31:0]);
    env.write_reg(REG_TIME_LOAD_HI, {24'h0, value[39:32]});
    env.write_reg(REG_TIME_LOAD, 32'h1);
    env.wait_cycles(4);
    env.learn_offset();
  endtask

  task predict(bit [7:0] mask, longint tp);
    sfu_result results[$];
    int count;
    env.set_pres_time(tp);
    count = 0;
    for (int c = 0; c < env.ctrl_count; c++) if (mask[c]) count++;
    env.tlm.predict_command(mask, env.sys_now(), "prediction");
    env.write_reg(REG_PREDICT_REQ, {24'h0, mask});
    collect(count, 400, results);
  endtask

  // latency of every RANGE result from its last APB write
  function void check_range_latency();
    int index;
    bit [3:0] kind;
    index = 0;
    foreach (env.tracker_entries[i]) begin
      kind = env.tracker_entries[i][3:0];
      if (kind != RES_TYPE_RANGE) continue;
      if (index >= range_write_cycles.size()) break;
      if (env.tracker_cycles[i] + 1 - range_write_cycles[index] > 200)
        error($sformatf(
              "RANGE result %0d in the FIFO %0d cycles after its RNG_HI write",
              index,
              env.tracker_cycles[i] + 1 - range_write_cycles[index]
              ));
      else
        $display(
            "RANGE result %0d: %0d cycles after its RNG_HI write",
            index,
            env.tracker_cycles[i] + 1 - range_write_cycles[index]
        );
      index++;
    end
    if (index != range_write_cycles.size())
      error($sformatf(
            "%0d RANGE results seen on the tracker output, %0d commands",
            index,
            range_write_cycles.size()
            ));
  endfunction
endclass

class sfu_test_exchange_basic extends sfu_test_exchange_base;
  function new(sfu_env env);
    super.new("exchange_basic", env);
  endfunction

  virtual task body();
    sfu_exchange ex;
    longint age_cycles;
    setup_anchor(250, 180);
    env.setup_channel(snr_db, 4.5, 0.0, {$urandom(), $urandom()} & TIME_MASK);
    exchange(0, 0.0, 4.5, {$urandom(), $urandom()} & TIME_MASK, ex);
    env.set_pres_time(wrap40(ex.rx2 + 40000 * 128));
    range_and_check(ex);
    check_reg(REG_IRQ_STATUS, 32'h7, 32'h7, "RX, TX and tracker interrupts after the exchange");
    env.write_reg(REG_IRQ_STATUS, 32'h7F);
    check_reg(REG_IRQ_STATUS, 0, 32'h7F, "IRQ_STATUS after clearing every bit");
    predict(8'h01, wrap40(ex.rx2 + 90000 * 128));
    predict(8'hFF, wrap40(ex.rx2 - 5000 * 128));

    // an empty mask pushes nothing
    env.write_reg(REG_PREDICT_REQ, 32'h0);
    env.wait_cycles(200);
    check_reg(REG_FIFO_STATUS, 32'h100, 32'h0001_03FF, "FIFO after an empty prediction mask");

    // aging: the state lapses once its age passes the interval limit
    age_cycles = sdiff40(env.sys_now(), ex.rx2) / 128;
    env.write_reg(REG_TRK_DT_LIMIT, age_cycles + 1000);
    env.tlm.trk_dt_limit = age_cycles + 1000;
    predict(8'h01, ex.rx2);
    env.wait_cycles(1000 + env.ctrl_count + 100);
    predict(8'h01, ex.rx2);
    env.write_reg(REG_TRK_DT_LIMIT, 50_000_000);
    env.tlm.trk_dt_limit = 50_000_000;
    check_range_latency();
  endtask
endclass

class sfu_test_exchange_ppm extends sfu_test_exchange_base;
  function new(sfu_env env);
    super.new("exchange_ppm", env);
  endfunction

  virtual task body();
    sfu_exchange ex;
    real ppm[2];
    longint offset[2];
    real distance[2];
    int ctrl;
    int other;

    other = (env.ctrl_count > 1) ? 1 : 0;

    // long accumulations
    void'($value$plusargs("REPLY_SYMBOLS=%d", reply_symbols));
    void'($value$plusargs("ACC_SYMBOLS=%d", acc_symbols));
    setup_anchor(200, 350);
    env.write_reg(REG_TRK_ALPHA, 32'h6000);
    env.tlm.trk_alpha = 'h6000;
    env.write_reg(REG_TRK_BETA, 32'h1000);
    env.tlm.trk_beta = 'h1000;
    ppm[0] = 20.0;
    ppm[1] = -20.0;
    distance[0] = 2.0;
    distance[1] = 7.5;
    offset[0] = {$urandom(), $urandom()} & TIME_MASK;
    offset[1] = {$urandom(), $urandom()} & TIME_MASK;
    env.setup_channel(snr_db, distance[0], ppm[0], offset[0]);

    // one controller, several exchanges in a row
    for (int i = 0; i < 3; i++) begin
      distance[0] = distance[0] + 0.05;
      exchange(0, ppm[0], distance[0], offset[0], ex);
      env.set_pres_time(wrap40(ex.rx2 + 20000 * 128));
      range_and_check(ex);
    end

    // two controllers interleaved with opposite offsets, then equal ones
    for (int i = 0; i < 4; i++) begin
      if (i == 2) ppm[1] = 20.0;
      ctrl = (i % 2 == 0) ? other : 0;
      distance[ctrl==0?0 : 1] = distance[ctrl==0?0 : 1] + 0.03;
      exchange(ctrl, ppm[ctrl==0?0 : 1], distance[ctrl==0?0 : 1], offset[ctrl==0?0 : 1], ex);
      env.set_pres_time(wrap40(ex.rx2 + 30000 * 128));
      range_and_check(ex);
      predict(8'h03, wrap40(ex.rx2 + 50000 * 128));
    end

    // tracker clear of one controller
    env.write_reg(REG_SOFT_RESET, 1 << (SRST_TRK_CLEAR_LSB + other));
    env.tlm.tracker_clear(8'(1 << other));
    predict(8'h03, wrap40(ex.rx2 + 60000 * 128));

    // the system time wraps between the poll and the final
    load_time(TIME_MOD - longint'(450 + 20 * env.fft_n / 2) * 128);
    exchange(0, ppm[0], distance[0], offset[0], ex);
    if (ex.tx3 > ex.tx1) error("the exchange did not straddle the wrap");
    env.set_pres_time(wrap40(ex.rx2 + 20000 * 128));
    range_and_check(ex);
    predict(8'h03, wrap40(ex.rx2 + 30000 * 128));
    check_range_latency();
  endtask
endclass

class sfu_test_ranging_burst extends sfu_test_exchange_base;
  function new(sfu_env env);
    super.new("ranging_burst", env);
  endfunction

  virtual task body();
    sfu_exchange ex[3];
    sfu_result results[$];
    int ctrl_of[8];
    int expected;
    longint tp;

    setup_anchor(100, 100);
    env.setup_channel(snr_db, 3.0, 0.0, 0);
    for (int i = 0; i < 3; i++)
      exchange(i % env.ctrl_count, 0.0, 3.0 + i, {$urandom(), $urandom()} & TIME_MASK, ex[i]);

    // eight commands ten cycles apart, predictions and Tp changes between them
    ctrl_of = '{0, 0, 1, 2, 0, 3, 1, 1};
    tp = wrap40(ex[2].rx2 + 10000 * 128);
    env.set_pres_time(tp);
    range_write_cycles.delete();
    env.tracker_entries.delete();
    env.tracker_cycles.delete();
    expected = 0;
    for (int i = 0; i < 8; i++) begin
      range_command(ex[i%3], ctrl_of[i] % env.ctrl_count, longint'(i) * 977);
      expected++;
      if (i % 3 == 1) begin
        tp = wrap40(tp + 3333 * 128);
        env.set_pres_time(tp);
        env.tlm.predict_command(8'h01, env.sys_now(), "prediction in the burst");
        env.write_reg(REG_PREDICT_REQ, 32'h01);
        expected++;
      end
    end
    collect(expected, 2000, results);
    check_range_latency();

    // the remote's reception of the final before its reply gives an interval error
    range_command(ex[1], 0, -sdiff40(ex[1].rx3r, ex[1].tx2r) - 128);
    collect(1, 400, results);

    // a tracker clear while the command for that controller is in flight reinitializes it
    env.tlm.tracker_clear(8'h01);
    range_command(ex[2], 0, 555);
    env.write_reg(REG_SOFT_RESET, 1 << SRST_TRK_CLEAR_LSB);
    collect(1, 400, results);

    // stale tags: a reply tag never received
    ex[0].reply_tag = ex[0].reply_tag + 8'd100;
    range_command(ex[0], 0);
    collect(1, 400, results);
  endtask
endclass

class sfu_test_accuracy extends sfu_test_exchange_base;
  function new(sfu_env env);
    super.new("accuracy", env);
  endfunction

  // range error over many exchanges at the target's channel
  virtual task body();
    sfu_exchange ex;
    sfu_result results[$];
    int exchanges;
    int multipath;
    real ppm;
    real distance;
    real error_cm;
    real sum_square;
    real tof_units;
    real target_cm;
    real rms_cm;
    int count;
    int dropped;

    if (!$value$plusargs("EXCHANGES=%d", exchanges)) exchanges = 4;
    if (!$value$plusargs("MULTIPATH=%d", multipath)) multipath = 1;
    snr_db = 10.0;
    acc_symbols = 64;
    reply_symbols = 64 + 20;
    setup_anchor(300, 300);

    // the single-path bound does not apply to the two-path channel
    if (multipath) rx_tolerance = 128;
    sum_square = 0.0;
    count = 0;
    dropped = 0;
    for (int i = 0; i < exchanges; i++) begin
      ppm = (i % 2 == 0) ? 20.0 : -20.0;
      distance = 0.5 + $urandom_range(0, 1000) / 100.0;
      sfu_model_clear_paths();
      if (multipath) begin
        sfu_model_set_los(-6.0, $urandom_range(0, 628) / 100.0);
        sfu_model_add_path(2.0, 0.0, $urandom_range(0, 628) / 100.0);
      end
      exchange(0, ppm, distance, {$urandom(), $urandom()} & TIME_MASK, ex);
      if (!ex.rx_ok) begin
        error($sformatf("exchange %0d: the reply gave no OK RX result", i));
        dropped++;
        continue;
      end
      env.set_pres_time(ex.rx2);
      range_command(ex, 0);
      collect(1, 400, results);
      if (results.size() == 0 || results[0].status != ST_OK) begin
        error($sformatf("exchange %0d: no OK RANGE result", i));
        dropped++;
        continue;
      end
      tof_units = real'($signed(results[0].value24)) / 256.0;
      error_cm  = (tof_units - ex.true_tof) * 299792458.0 / 64.0e9 * 100.0;
      $display("exchange %0d at %0.0f ppm, %0.2f m: range error %0.2f cm", i, ppm, distance,
               error_cm);
      sum_square += error_cm * error_cm;
      count++;
    end
    // a dropped exchange is already an error, and none at all is one too
    if (count == 0) begin
      error($sformatf("none of %0d exchanges gave a range", exchanges));
      return;
    end
    rms_cm = $sqrt(sum_square / count);
    $display("ACCURACY exchanges=%0d sum_square_cm2=%0.4f rms_cm=%0.3f dropped=%0d", count,
             sum_square, rms_cm, dropped);

    // Every seed within the target keeps the pooled RMS within it too.
    if ($value$plusargs("TARGET_RMS_CM=%f", target_cm) && rms_cm > target_cm)
      error($sformatf(
            "RMS range error %0.3f cm over %0d exchanges, target %0.1f cm", rms_cm, count, target_cm
            ));
  endtask
endclass
