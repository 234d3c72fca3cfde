// Long launches, ranging limits, soft resets in every receive state and a mix of frames

class sfu_test_tx_long extends sfu_test_base;
  function new(sfu_env env);
    super.new("tx_long", env);
  endfunction

  virtual task body();
    int lengths[3];
    env.load_code();
    env.set_antenna_delays(0, 120);

    // 64 symbols, a random longer one and P = 0, which means 1,024
    lengths = '{64, $urandom_range(65, 300), 0};
    foreach (lengths[i]) long_launch(lengths[i], 8'(8'h60 + i));

    // We aim T ten cycles ahead of the first of the three writes, so that at TX_REQ it is ahead
    // of the system time but under the minimum lead of eight cycles.
    late_request(launch_time(10, 1, 6'd5), 8'h6A);
    long_launch(64, 8'h6B);
  endtask

  task late_request(longint launch, bit [7:0] tag);
    longint req_cycle;
    sfu_launch seen;
    sfu_result results[$];
    env.tlm.expect_tx(launch, 64, tag, ST_TX_LATE, "request under the minimum lead");
    env.tx_request(launch, 64, tag, req_cycle);
    if (sdiff40(launch, env.sys_of_phys(req_cycle * 128)) < 0)
      error("the late request was not ahead of its own cycle");
    collect(1, 400, results);
    env.wait_launch(200, seen);
    if (seen != null) error("a refused request sent a frame");
  endtask

  // transmit() waits for a frame of P + 1 symbols only when P is nonzero
  task long_launch(int symbols, bit [7:0] tag);
    longint launch;
    longint req_cycle;
    int count;
    string what;
    sfu_launch seen;
    sfu_result results[$];
    count  = (symbols == 0) ? 1024 : symbols;
    what   = $sformatf("launch of %0d symbols", count);
    launch = launch_time($urandom_range(20, 400), $urandom_range(0, 1), 6'($urandom_range(0, 63)));
    env.tlm.expect_tx(launch, symbols, tag, ST_OK, what);
    env.tx_request(launch, symbols, tag, req_cycle);
    env.wait_launch(longint'(sdiff40(launch, env.sys_now()) / 128) + 2000 + (count + 1) * env.fft_n,
                    seen);
    env.check_launch(seen, launch, symbols, what);
    collect(1, 400, results);
  endtask
endclass

class sfu_test_ranging_limits extends sfu_test_rx_base;
  longint rx2;
  longint rx2_later;
  bit [7:0] reply_tag;
  bit [7:0] later_tag;

  function new(sfu_env env);
    super.new("ranging_limits", env);
    poll_symbols = 2;
  endfunction

  virtual task body();
    longint limit;
    longint remote;
    longint lead;
    int limit_cycles;
    setup_anchor(90, 140);
    env.setup_channel(snr_db, 3.0, 0.0, {$urandom(), $urandom()} & TIME_MASK);
    limit = longint'(1) << 32;

    // two replies just after the wrap, so that a poll before them sits before the wrap
    load_time(TIME_MOD - longint'(reply_symbols - 4) * env.fft_n * 64);
    env.set_rx_enable(1);
    reply(rx2, reply_tag, "first reply");
    reply(rx2_later, later_tag, "second reply");
    env.set_rx_enable(0);
    if (rx2 > rx2_later || rx2 >= (1 << 24))
      error("the replies did not both land just after the wrap");

    // local transmissions stamped where the intervals need them
    stamped_tx(rx2, 8'h80, "poll at the reply");
    stamped_tx(rx2, 8'h81, "final at the reply");
    stamped_tx(wrap40(rx2 + 100), 8'h82, "final 100 units after the reply");
    stamped_tx(wrap40(rx2 - 100), 8'h83, "poll 100 units before the reply");
    stamped_tx(wrap40(rx2 - (limit - 1)), 8'h84, "poll 2^32 - 1 units before the reply");
    stamped_tx(wrap40(rx2 + (limit - 1)), 8'h85, "final 2^32 - 1 units after the reply");
    stamped_tx(wrap40(rx2 - limit), 8'h86, "poll 2^32 units before the reply");
    stamped_tx(wrap40(rx2 + limit), 8'h87, "final 2^32 units after the reply");
    stamped_tx(wrap40(rx2 - (1 << 24)), 8'h88, "poll 2^24 units before the reply");
    remote = {$urandom(), $urandom()} & TIME_MASK;

    // time just after the replies, so that no state ages
    load_time(wrap40(rx2 + 64 * 128));

    // four zero intervals
    command(0, 8'h80, reply_tag, 8'h81, remote, remote, remote, "four zero intervals");

    // intervals near zero
    command(0, 8'h80, reply_tag, 8'h82, remote, wrap40(remote + 50), wrap40(remote + 150),
            "intervals near zero");
    command(0, 8'h83, reply_tag, 8'h81, remote, wrap40(remote + 1), wrap40(remote + 101),
            "Da of zero");

    // intervals near the 2^32 limit, and at it or below zero
    command(0, 8'h84, reply_tag, 8'h85, remote, wrap40(remote + limit - (1 << 20)), wrap40(
            remote + 2 * limit - (1 << 20) - 1), "intervals just under 2^32");
    command(0, 8'h86, reply_tag, 8'h82, remote, wrap40(remote + 10), wrap40(remote + 20),
            "Ra of 2^32");
    command(0, 8'h83, reply_tag, 8'h82, remote, wrap40(remote + 10), wrap40(remote + 10 + limit),
            "Rb of 2^32");
    command(0, 8'h83, reply_tag, 8'h82, remote, wrap40(remote - 10), wrap40(remote + 10),
            "negative Db");
    command(0, 8'h83, reply_tag, 8'h82, remote, wrap40(remote + 10), wrap40(remote + 5),
            "negative Rb");
    command(0, 8'h82, reply_tag, 8'h82, remote, wrap40(remote + 10), wrap40(remote + 20),
            "negative Ra");
    command(0, 8'h83, reply_tag, 8'h83, remote, wrap40(remote + 10), wrap40(remote + 20),
            "negative Da");
    command(0, 8'h83, reply_tag, 8'h87, remote, wrap40(remote + 10), wrap40(remote + 20),
            "Da of 2^32");
    command(0, 8'h83, reply_tag, 8'h82, remote, wrap40(remote + limit), wrap40(remote + limit + 10),
            "Db of 2^32");

    // equal intervals give a zero numerator
    command(0, 8'h83, reply_tag, 8'h82, remote, wrap40(remote + 100), wrap40(remote + 200),
            "four intervals of 100 units");

    // The replies land after the wrap, closer to it than 2^24 units, so a poll 2^24 units
    // earlier is before it.
    command(0, 8'h88, reply_tag, 8'h82, TIME_MOD - 300, TIME_MOD - 200, 100,
            "local and remote wrap");

    // tags that were never written
    command(0, 8'h9A, reply_tag, 8'h82, remote, wrap40(remote + 10), wrap40(remote + 20),
            "stale poll tag");
    command(0, 8'h83, reply_tag, 8'h9B, remote, wrap40(remote + 10), wrap40(remote + 20),
            "stale final tag");
    command(0, 8'h9A, reply_tag, 8'h9B, remote, wrap40(remote + 10), wrap40(remote + 20),
            "stale poll and final tags");

    // presentation time before, at and after the last update
    predict(8'h01, wrap40(rx2 - 5000));
    predict(8'h01, rx2);
    predict(8'h01, wrap40(rx2 + 5000000));

    bursts();

    // The later reply's stamp is ahead of the system time after a load back, so the state is
    // not aged while dt exceeds the limit.
    if (env.ctrl_count > 1) begin
      lead = sdiff40(rx2_later, rx2) / 128;
      limit_cycles = int'(lead / 2);
      if (limit_cycles < 2000) error($sformatf("replies only %0d cycles apart", lead));
      env.write_reg(REG_TRK_DT_LIMIT, limit_cycles);
      env.tlm.trk_dt_limit = limit_cycles;
      load_time(wrap40(rx2 + 64 * 128));
      command(1, 8'h83, reply_tag, 8'h82, remote, wrap40(remote + 10), wrap40(remote + 20),
              "first update of ctrl 1");
      command(1, 8'h83, later_tag, 8'h85, remote, wrap40(remote + 10), wrap40(remote + 20),
              "update of ctrl 1 past the dt limit");
      env.write_reg(REG_TRK_DT_LIMIT, 50_000_000);
      env.tlm.trk_dt_limit = 50_000_000;
    end
  endtask

  // Back-to-back commands: a burst over every controller that fills the FIFO and is flushed,
  // and one on controller 0 alone that keeps eight commands in flight and overflows the FIFO.
  // The second is read out with FIFO_STATUS after each pop.
  task bursts();
    sfu_result results[$];
    bit [31:0] status;
    longint rx1r;
    longint tx2r;
    longint rx3r;
    int ctrl;
    string what;
    rx1r = {$urandom(), $urandom()} & TIME_MASK;
    tx2r = wrap40(rx1r + 100);
    rx3r = wrap40(rx1r + 300);
    env.write_reg(REG_RNG_RX1, rx1r[31:0]);
    env.write_reg(REG_RNG_TX2, tx2r[31:0]);
    env.write_reg(REG_RNG_RX3, rx3r[31:0]);
    for (int round = 0; round < 2; round++) begin
      for (int i = 0; i < env.fifo_depth + 2 * round; i++) begin
        ctrl = (round == 0) ? i % env.ctrl_count : 0;
        what = $sformatf("burst %0d command %0d", round, i);
        void'(env.tlm.range_command(
            ctrl, 8'h83, reply_tag, 8'h82, rx1r, tx2r, rx3r, env.sys_now(), what
        ));
        env.write_reg(REG_RNG_CMD, {8'h82, reply_tag, 8'h83, 5'h0, 3'(ctrl)});
        env.write_reg(REG_RNG_HI, {8'h0, rx3r[39:32], tx2r[39:32], rx1r[39:32]});
      end
      env.wait_cycles(400);
      check_reg(REG_FIFO_STATUS, {15'h0, round[0], 6'h0, 1'b1, 1'b0, 8'(env.fifo_depth)},
                32'h0001_03FF, $sformatf("FIFO after burst %0d", round));
      if (round == 0) begin
        env.write_reg(REG_SOFT_RESET, 1 << SRST_FIFO_FLUSH_BIT);
        env.tlm.flush();
        continue;
      end
      for (int i = 0; i < env.fifo_depth; i++) begin
        collect(1, 100, results);
        env.read_reg(REG_FIFO_STATUS, status);
      end
      env.write_reg(REG_FIFO_STATUS, 1 << 16);
      env.tlm.fifo_overflow = 0;
    end
  endtask

  // one received reply and its stamp and tag
  task reply(output longint stamp, output bit [7:0] tag, input string what);
    sfu_result rx;
    tag = env.tlm.rx_tag;
    schedule_frame(reply_symbols, 2);
    receive(0.0, (reply_symbols + 10) * env.fft_n / 2 + 4000, what, rx);
    stamp = (rx != null) ? rx.stamp : 0;
    if (rx == null || rx.status != ST_OK) error($sformatf("%s: no timestamp", what));
  endtask

  // a launch whose TX timestamp is exactly stamp, after loading the time to just before it
  task stamped_tx(longint stamp, bit [7:0] tag, string what);
    longint launch;
    launch = wrap40(stamp - longint'(poll_symbols) * env.fft_n * 64 - tx_delay);
    load_time(wrap40(launch - 600 * 128));
    transmit(launch, poll_symbols, tag, what);
  endtask

  task command(int ctrl, bit [7:0] poll_id, bit [7:0] reply_id, bit [7:0] final_id, longint rx1r,
               longint tx2r, longint rx3r, string what);
    sfu_result results[$];
    void'(env.tlm.range_command(
        ctrl, poll_id, reply_id, final_id, rx1r, tx2r, rx3r, env.sys_now(), what
    ));
    env.write_reg(REG_RNG_CMD, {final_id, reply_id, poll_id, 5'h0, 3'(ctrl)});
    env.write_reg(REG_RNG_RX1, rx1r[31:0]);
    env.write_reg(REG_RNG_TX2, tx2r[31:0]);
    env.write_reg(REG_RNG_RX3, rx3r[31:0]);
    env.write_reg(REG_RNG_HI, {8'h0, rx3r[39:32], tx2r[39:32], rx1r[39:32]});
    collect(1, 400, results);
  endtask
endclass

class sfu_test_reset_states extends sfu_test_reset_base;
  string state_names[7];
  string kind_names[4];
  bit [31:0] kind_bits[4];

  function new(sfu_env env);
    super.new("reset_states", env);
    state_names = '{"idle", "search", "estimate", "accumulation", "engine", "detector", "readout"};
    kind_names = '{"receive-path reset", "TX abort", "FIFO flush", "tracker clear"};
    kind_bits = '{
        1 << SRST_RX_BIT,
        1 << SRST_TX_ABORT_BIT,
        1 << SRST_FIFO_FLUSH_BIT,
        1 << SRST_TRK_CLEAR_LSB
    };
  endfunction

  virtual task body();
    setup_anchor(0, 0);
    env.setup_channel(snr_db, 3.0, 0.0, {$urandom(), $urandom()} & TIME_MASK);

    // every frame streams its CIR, with a few stalls
    env.axis.ready_percent = 97;
    for (int state = 0; state < 7; state++)
      for (int kind = 0; kind < 4; kind++) reset_in_state(state, kind);
    for (int kind = 0; kind < 4; kind++) begin
      if (kind == 1) continue;
      reset_during_tx(kind, 0);
      reset_during_tx(kind, 1);
    end
  endtask

  // receive state as STATUS shows it; the readout bit is also high in the
  // detector's run of a frame with capture, so the detector bit goes first
  function int state_of(bit [31:0] status);
    bit [2:0] acq_state;
    acq_state = status[STATUS_ACQ_STATE_LSB+:STATUS_ACQ_STATE_W];
    if (status[STATUS_FPD_BUSY_BIT]) return 5;
    if (status[STATUS_READOUT_BUSY_BIT]) return 6;
    if (status[STATUS_FFT_BUSY_BIT] || acq_state == 3'd4) return 4;
    if (acq_state >= 3'd1 && acq_state <= 3'd3) return int'(acq_state);
    return 0;
  endfunction

  task wait_state(int state, output bit seen);
    bit [31:0] status;
    longint start;
    start = env.vclk.cycle;
    seen  = 0;
    while (env.vclk.cycle - start < (reply_symbols + 10) * env.fft_n / 2 + 4000) begin
      env.read_reg(REG_STATUS, status);
      if (state_of(status) == state) begin
        seen = 1;
        return;
      end
    end
  endtask

  task reset_in_state(int state, int kind);
    sfu_result rx;
    sfu_result results[$];
    bit [31:0] fifo_status;
    bit seen;
    string what;
    what = $sformatf("%s in %s", kind_names[kind], state_names[state]);

    // a frame brought to the state, with its packet held for the readout
    env.axis.hold = (state == 6);
    env.set_rx_enable(state != 0, 1);
    if (state != 0) schedule_frame(reply_symbols, (state == 1) ? 6 : 2);
    if (state == 6)
      receive(0.0, (reply_symbols + 10) * env.fft_n / 2 + 4000, {what, ", frame"}, rx);
    wait_state(state, seen);
    if (!seen) begin
      error($sformatf("%s: state never seen", what));
      env.axis.hold = 0;
      env.set_rx_enable(0);
      env.wait_cycles((reply_symbols + 10) * env.fft_n / 2);
      return;
    end
    env.write_reg(REG_SOFT_RESET, kind_bits[kind]);
    if (kind == 3) env.tlm.tracker_clear(8'h01);

    // The receive-path reset ends a frame past detection. The restarted search would find the
    // rest of the preamble, so we stop it.
    if (kind == 0 && state >= 2 && state <= 5) begin
      env.set_rx_enable(0);
      env.tlm.expect_rx_error(ST_RX_ABORTED, what);
      collect(1, 2000, results);
    end else if (kind == 2 && state == 5) begin
      // The detector can push its result just before the flush acts, which drops it legally.
      env.wait_status_clear((1 << STATUS_FPD_BUSY_BIT) | (1 << STATUS_FFT_BUSY_BIT), 4000, {
                            what, ", detector"});
      env.read_reg(REG_FIFO_STATUS, fifo_status);
      if (fifo_status[7:0] == 1) receive(0.0, 400, what, rx);
      else begin
        $display("%s: the RX result was pushed before the flush", what);
        env.tlm.rx_tag = (env.tlm.rx_tag + 1) & 255;
      end
    end else if (state >= 1 && state <= 5) begin
      receive(0.0, (reply_symbols + 10) * env.fft_n / 2 + 4000, what, rx);
    end
    env.set_rx_enable(0);

    // the held packet is cut by the receive-path reset and complete otherwise
    if (state == 6) begin
      env.axis.hold = 0;
      for (int i = 0; i < 4 * env.fft_n + 2000 && env.axis.packets.size() == 0; i++) @(env.vclk.cb);
      if (env.axis.packets.size() == 0) error($sformatf("%s: no CIR packet", what));
      else if (env.axis.packets.pop_front().truncated != (kind == 0))
        error($sformatf("%s: packet truncated %0d, expected %0d", what, !(kind == 0), kind == 0));
    end
    if (state != 0) env.wait_cycles(cycles_to_symbol(reply_symbols, reply_symbols + 3));
    env.wait_cycles(100);
    env.axis.packets.delete();
  endtask

  // a soft reset that must leave a pending or sent TX alone
  task reset_during_tx(int kind, bit in_flight);
    sfu_launch seen;
    sfu_result results[$];
    bit [31:0] status;
    longint launch;
    longint req_cycle;
    string what;
    what   = $sformatf("%s with a TX %s", kind_names[kind], in_flight ? "in flight" : "pending");
    launch = launch_time(in_flight ? 100 : 1500, $urandom_range(0, 1), 6'($urandom_range(0, 63)));
    env.tlm.expect_tx(launch, 4, 8'(8'hA0 + 2 * kind + in_flight), ST_OK, what);
    env.tx_request(launch, 4, 8'(8'hA0 + 2 * kind + in_flight), req_cycle);
    if (in_flight) for (int i = 0; i < 2000 && env.vdac.tx_active !== 1'b1; i++) @(env.vclk.cb);
    env.read_reg(REG_STATUS, status);
    if (!status[in_flight?STATUS_TX_ACTIVE_BIT : STATUS_TX_PENDING_BIT])
      error($sformatf("%s: STATUS 0x%08h", what, status));
    env.write_reg(REG_SOFT_RESET, kind_bits[kind]);
    if (kind == 3) env.tlm.tracker_clear(8'h01);
    env.wait_launch(longint'(sdiff40(launch, env.sys_now()) / 128) + 6 * env.fft_n, seen);
    env.check_launch(seen, launch, 4, what);
    collect(1, 400, results);
  endtask
endclass

class sfu_test_rx_mix extends sfu_test_rx_base;
  function new(sfu_env env);
    super.new("rx_mix", env);
  endfunction

  virtual task body();
    real offsets[3];
    setup_anchor(60, 0);

    // short accumulations at both offset signs and at zero
    offsets = '{-12.0, 0.0, 12.0};
    foreach (offsets[i]) begin
      frame(1, offsets[i], 20.0, 0, "one accumulated symbol");
      frame($urandom_range(2, 15), offsets[i], 20.0, 0, "a few accumulated symbols");
    end

    // offsets of a few ppm and past 20 ppm
    frame(16, 3.0, 20.0, 0, "3 ppm");
    frame(16, -30.0, 20.0, 0, "-30 ppm");

    // a long accumulation at zero offset
    reply_symbols = 280;
    frame(256, 0.0, 20.0, 0, "256 accumulated symbols");
    reply_symbols = 40;

    // an echo 6 dB under the first path, and a first path 6 dB under an echo
    frame(16, 0.0, 10.0, 1, "first path strongest at 10 dB");
    frame(16, 0.0, 20.0, 1, "first path strongest at 20 dB");
    frame(16, 0.0, 20.0, 2, "first path weak at 20 dB");
    frame(16, 0.0, 30.0, 2, "first path weak at 30 dB");
    frame(16, 0.0, 150.0, 2, "first path weak without noise");
    env.set_rx_enable(0);
  endtask

  // Multipath has no bound in the specification, so the accuracy test's 128 units is used.
  task frame(int symbols, real ppm, real snr, int profile, string what);
    sfu_result rx;
    acc_symbols = symbols;

    // We change the channel with the receiver off, so that the search takes its noise floor at
    // the new SNR. A step from 20 to 10 dB during the search gave a false detection and then
    // RX_LOST_LOCK.
    env.set_rx_enable(0);
    env.configure_rx(acc_symbols, 1);
    sfu_model_set_link(snr, 3.0, 0.0, ppm, {$urandom(), $urandom()} & TIME_MASK);
    sfu_model_clear_paths();
    if (profile == 1) sfu_model_add_path(4.0, -6.0, $urandom_range(0, 628) / 100.0);
    if (profile == 2) begin
      sfu_model_set_los(-6.0, $urandom_range(0, 628) / 100.0);
      sfu_model_add_path(2.0, 0.0, $urandom_range(0, 628) / 100.0);
    end
    rx_tolerance = (profile == 0) ? 64 : 128;
    env.wait_cycles(4 * env.fft_n / 2);
    env.set_rx_enable(1);
    schedule_frame(reply_symbols, 4);
    receive(ppm, (reply_symbols + 10) * env.fft_n / 2 + 4000, $sformatf(
            "%s, Kacc %0d, %0.1f ppm, %0.0f dB", what, symbols, ppm, snr), rx);
  endtask
endclass
