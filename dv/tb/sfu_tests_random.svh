// Mixed constrained-random traffic against the model

class sfu_test_random extends sfu_test_reset_base;
  localparam bit [2:0] StateAccumulating = 3'd3;
  localparam real LoudAmplitude = 110.0;

  int items;
  int forced_profile;
  int amplitude;
  int rx_antenna_delay;
  int tx_antenna_delay;
  longint alpha;
  longint beta;
  bit settings_drawn;
  sfu_settings_item settings;
  int frames_checked;
  sfu_exchange records[$];
  int record_epochs[$];

  // A time load or rst_n starts a new epoch. A command on an older exchange can write a state
  // whose age is already out of range, which the tracker drops within CTRL_COUNT + 5 cycles.
  // The model drops it at once, and nothing else is issued until that time has passed.
  int epoch;
  bit aging_pending;
  int tally[string];

  function new(sfu_env env);
    super.new("random", env);
    if (!$value$plusargs("ITEMS=%d", items)) items = 40;
    if (!$value$plusargs("PROFILE=%d", forced_profile)) forced_profile = -1;
  endfunction

  virtual task body();
    sfu_traffic_slot slot;
    sfu_exchange_item first;
    start_watch();
    configure();
    slot = new();

    // two exchanges give the commands something to work on
    for (int i = 0; i < 2; i++) begin
      first = new_exchange_item();
      exchange_item(first);
    end

    for (int i = 0; i < items; i++) begin
      if (!slot.randomize()) error("traffic slot failed to randomize");
      $display("[%0t] item %0d: %s", $time, i, slot.kind.name());
      case (slot.kind)
        ITEM_EXCHANGE: exchange_item(new_exchange_item());
        ITEM_COMMAND: command_item();
        ITEM_TX: tx_item();
        ITEM_REGISTER: register_item();
        ITEM_RESET: reset_item();
      endcase
      if (env.axis.packets.size() > 4) env.axis.packets.delete();
      check_irqs(slot.kind.name());
    end

    foreach (tally[name]) $display("RANDOM %s %0d", name, tally[name]);
    $display("RANDOM CIR headers checked %0d", env.scoreboard.cir_headers_checked);
  endtask

  // Every result of an item has been popped, so the pushes it made are all visible. A dropped
  // result may or may not have set its type and error bits, so an overflow leaves them open.
  task check_irqs(string what);
    bit [31:0] mask;
    mask = env.tlm.irq_events[IRQ_OVERFLOW_BIT] ? 32'h10 : 32'h1F;
    check_reg(REG_IRQ_STATUS, 32'(env.tlm.irq_events), mask, {"IRQ_STATUS after ", what});
    env.write_reg(REG_IRQ_STATUS, 32'h7F);
    env.tlm.irq_events = 0;
  endtask

  function void count(string name);
    if (tally.exists(name)) tally[name]++;
    else tally[name] = 1;
  endfunction

  // Register state is drawn once and restored after every rst_n.
  task configure();
    if (!settings_drawn) begin
      settings_drawn = 1;
      rx_antenna_delay = $urandom_range(0, 600);
      tx_antenna_delay = $urandom_range(0, 600);
      alpha = $urandom_range(16'h1000, 16'hC000);
      beta = $urandom_range(16'h0200, 16'h2000);
      amplitude = $urandom_range(40, 80);
      env.axis.ready_percent = $urandom_range(50, 100);
      settings = new(env.fft_n);
      if (!settings.randomize()) error("settings failed to randomize");
      $display("settings: gain 0x%02h, M %0d, K %0d, guard %0d, noise factor 0x%02h, peak fraction 0x%02h, search-back %0d, turnaround %0d",
               settings.gain, settings.detect_symbols, settings.estimate_symbols, settings.guard,
               settings.noise_factor, settings.peak_fraction, settings.search_back,
               settings.turnaround);
    end
    setup_anchor(rx_antenna_delay, tx_antenna_delay);
    env.write_reg(REG_FE_CFG, (settings.gain << 8) | 10);
    env.write_reg(REG_ACQ_CFG0, (10082 << 16) | (settings.estimate_symbols << 12) |
                  (settings.detect_symbols << 8) | 8'h40);
    env.write_reg(REG_ACQ_CFG2, (settings.guard << 16) | 8'h80);
    env.write_reg(REG_FPD_CFG, (settings.search_back << 16) | (settings.peak_fraction << 8) |
                  settings.noise_factor);
    env.write_reg(REG_TX_CFG, settings.turnaround);
    env.write_reg(REG_TRK_ALPHA, alpha);
    env.tlm.trk_alpha = alpha;
    env.write_reg(REG_TRK_BETA, beta);
    env.tlm.trk_beta = beta;
    env.keep_capture = 1;
    env.set_rx_enable(0);
    sfu_model_set_adc(0.0, 0.0, amplitude);
  endtask

  function sfu_exchange_item new_exchange_item();
    sfu_exchange_item item;
    item = new(env.ctrl_count, env.fft_n);
    if (forced_profile < 0) begin
      if (!item.randomize()) error("exchange failed to randomize");
    end else begin
      // a loud reply is a single path, so it is drawn again
      do begin
        if (!item.randomize() with {profile == sfu_path_profile_e'(forced_profile);})
          error("exchange failed to randomize");
      end while (item.loud);
    end
    return item;
  endfunction

  // channel of one exchange, the distance taken as the one at the current time
  function void set_channel(sfu_exchange_item item);
    real now_s;
    real start_m;
    now_s = real'(env.phys_now()) * 15.625e-12;
    start_m = item.distance_m - item.velocity_mps * now_s;
    if (start_m < 0.1) start_m = 0.1;
    sfu_model_set_link(item.snr_db, start_m, item.velocity_mps, item.ppm, item.remote_offset);
    sfu_model_clear_paths();
    case (item.profile)
      PATH_ECHO: begin
        sfu_model_set_los(0.0, item.los_phase);
        sfu_model_add_path(item.echo_delay_tenths_ns / 10.0, -real'(item.weaker_db),
                           item.echo_phase);
      end
      PATH_WEAK_FIRST: begin
        sfu_model_set_los(-real'(item.weaker_db), item.los_phase);
        sfu_model_add_path(item.echo_delay_tenths_ns / 10.0, 0.0, item.echo_phase);
      end
      default: sfu_model_set_los(0.0, item.los_phase);
    endcase
  endfunction

  // wait until the last remote frame has passed the antenna
  task wait_air_clear();
    while (real'(env.phys_now()) < sfu_model_frame_end_phys() + 4.0 * env.fft_n * 64) @(env.vclk.cb);
  endtask

  task exchange_item(sfu_exchange_item item);
    sfu_exchange ex;
    sfu_result rx;
    longint launch;
    longint marker_phys;
    string what;
    wait_air_clear();
    what = item.sprint();
    $display("%s", what);
    count({"exchange ", item.profile.name()});
    count({"reply ", item.fault.name()});
    if (item.marker_ends && !item.loud) count("exchange ended by the marker");
    set_channel(item);
    snr_db = item.snr_db;
    poll_symbols = item.poll_symbols;
    reply_symbols = item.reply_symbols;
    acc_symbols = item.acc_symbols;
    if (item.loud) plan_loud_reply();
    if (acc_symbols != env.tlm.acc_symbols) env.configure_rx(acc_symbols, 1);

    // With two paths the detector may take a sidelobe of the stronger one anywhere in its
    // search-back window, which its own check below covers, so the truth bound is the window.
    rx_tolerance = (item.profile == PATH_LOS) ? 64 : (settings.search_back + 2) * 64;
    ex = new();
    ex.ctrl = item.ctrl;

    // poll
    ex.poll_tag = item.poll_tag;
    launch = launch_time(item.poll_lead, $urandom_range(0, 1), 6'($urandom_range(0, 63)));
    transmit(launch, poll_symbols, ex.poll_tag, $sformatf("poll of ctrl %0d", ex.ctrl));
    ex.tx1 = env.tlm.tx_stamp(launch, poll_symbols);
    marker_phys = env.phys_of_sys(launch) + longint'(poll_symbols) * env.fft_n * 64;
    ex.rx1r = sfu_model_remote_rx(marker_phys);

    // reply after the remote's own delay
    ex.tx2r = wrap40(ex.rx1r + longint'(reply_symbols + item.reply_delay_symbols) * env.fft_n * 64);
    ex.reply_tag = env.tlm.rx_tag;
    if (item.loud) sfu_model_set_adc(0.0, 0.0, LoudAmplitude);
    if (item.fault != REPLY_MISSING) sfu_model_remote_tx(ex.tx2r, reply_symbols);
    if (item.loud) begin
      sfu_model_set_adc(0.0, 0.0, amplitude);
      expect_loud_reply();
    end
    if (item.fault == REPLY_CLEAN) clean_reply(item, ex);
    else faulty_reply(item);

    // final
    ex.final_tag = item.final_tag;
    launch = launch_time(item.final_lead, $urandom_range(0, 1), 6'($urandom_range(0, 63)));
    transmit(launch, poll_symbols, ex.final_tag, $sformatf("final of ctrl %0d", ex.ctrl));
    ex.tx3 = env.tlm.tx_stamp(launch, poll_symbols);
    marker_phys = env.phys_of_sys(launch) + longint'(poll_symbols) * env.fft_n * 64;
    ex.rx3r = sfu_model_remote_rx(marker_phys);
    ex.true_tof = sfu_model_flight_units(real'(marker_phys));

    records.push_back(ex);
    record_epochs.push_back(epoch);
    if (records.size() > 24) begin
      void'(records.pop_front());
      void'(record_epochs.pop_front());
    end
    env.tlm.coherent_peak = 0.0;
    if (item.range_now && ex.rx_ok) range_item(ex);
  endtask

  // A loud reply is long enough to clip wherever the width allows it, within the longest
  // preamble of 1,024 symbols. Its peak component is at least 0.46 of the amplitude
  // (sub-sample and carrier phase at their worst).
  function void plan_loud_reply();
    real top;
    real per_symbol;
    int symbols;
    top = real'(longint'(1) << (env.acc_width - 1));
    per_symbol = 0.8 * 0.46 * LoudAmplitude * settings.gain / 16.0;
    symbols = int'($ceil(1.6 * top / per_symbol));
    if (symbols > 995) symbols = 995;
    acc_symbols = symbols;
    reply_symbols = symbols + 25;
  endfunction

  // the model's own bound on the coherent peak of the reply just scheduled
  function void expect_loud_reply();
    real peak;
    int flag;
    peak = model_peak_code(reply_symbols, env.fft_n);
    env.tlm.coherent_peak = 0.8 * settings.gain / 16.0 * (peak - 0.5);
    flag = env.tlm.acc_sat_reckon(acc_symbols, acc_symbols);
    count($sformatf("loud reply with saturation %0d", flag));
  endfunction

  // A burst may run while the reply is in the air. Its results all come before the RX result,
  // because the reply's preamble starts several symbols after the burst.
  task clean_reply(sfu_exchange_item item, sfu_exchange ex);
    sfu_result results[$];
    sfu_result rx;
    int expected;
    int max_cycles;
    max_cycles = (reply_symbols + item.reply_delay_symbols + 10) * env.fft_n / 2 + 4000;
    env.set_rx_enable(1);
    expected = 0;
    if (item.commands_in_reply && records.size() > 0) begin
      count("commands during a reply");
      issue_burst(env.fifo_depth - 1, expected);
      expect_reply(item.ppm, $sformatf("reply of ctrl %0d", ex.ctrl));
      collect(expected + 1, max_cycles, results);
      check_range_latency();
      settle_aging();
      rx = null;
      foreach (results[i]) if (results[i].kind == RES_TYPE_RX) rx = results[i];
    end else begin
      receive(item.ppm, max_cycles, $sformatf("reply of ctrl %0d", ex.ctrl), rx);
    end
    env.set_rx_enable(0);
    ex.rx_ok = (rx != null && rx.status == ST_OK);
    ex.rx2 = (rx != null) ? rx.stamp : 0;
    if (ex.rx_ok) check_detector(rx);
  endtask

  // streamed CIR for offline study, one file per checked frame
  function void dump_packet(sfu_cir_packet packet);
    string prefix;
    int fd;
    bit [63:0] beat;
    if (!$value$plusargs("CIR_DUMP=%s", prefix)) return;
    fd = $fopen($sformatf("%s%0d_tag%0d.txt", prefix, frames_checked, packet.beats[0][7:0]), "w");
    for (int m = 1; m < packet.beats.size(); m++) begin
      beat = packet.beats[m];
      $fdisplay(fd, "%0d %0d\n%0d %0d", $signed(beat[15:0]), $signed(beat[31:16]),
                $signed(beat[47:32]), $signed(beat[63:48]));
    end
    $fclose(fd);
  endfunction

  // The detector's edge against the rule applied to the streamed CIR. The stream keeps the top
  // 16 of 24 bits, so samples within a few percent of the threshold are left undecided.
  task check_detector(sfu_result rx);
    sfu_cir_packet packet;
    bit [31:0] peak_reg;
    bit signed [15:0] part_i;
    bit signed [15:0] part_q;
    real magnitude[];
    real a;
    real b;
    real noise_mean;
    real threshold;
    int peak_index;
    int window;
    int earliest;
    int latest;
    int edge_low;
    int edge_high;
    int index;
    bit found;

    packet = null;
    for (int i = 0; i < 8 * env.fft_n && packet == null; i++) begin
      if (env.axis.packets.size() > 0) begin
        packet = env.axis.packets.pop_front();
        if (packet.beats[0][7:0] != rx.tag || packet.truncated ||
            packet.beats.size() != env.fft_n / 2 + 1)
          packet = null;
      end else @(env.vclk.cb);
    end
    if (packet == null) begin
      error($sformatf("no complete CIR packet for RX tag %0d", rx.tag));
      return;
    end
    env.read_reg(REG_RX_PEAK, peak_reg);
    count("detector checked");
    frames_checked++;
    dump_packet(packet);

    // magnitudes, peak and noise mean as the detector forms them
    magnitude = new[env.fft_n];
    peak_index = 0;
    noise_mean = 0.0;
    for (int m = 1; m <= env.fft_n / 2; m++) begin
      for (int h = 0; h < 2; h++) begin
        part_i = packet.beats[m][32*h+:16];
        part_q = packet.beats[m][32*h+16+:16];
        a = (part_i < 0) ? -real'(part_i) : real'(part_i);
        b = (part_q < 0) ? -real'(part_q) : real'(part_q);
        index = 2 * (m - 1) + h;
        magnitude[index] = (a > b) ? a + b / 2.0 : b + a / 2.0;
        if (magnitude[index] > magnitude[peak_index]) peak_index = index;
        if (index >= 3 * env.fft_n / 4) noise_mean += magnitude[index] / (env.fft_n / 4);
      end
    end
    threshold = settings.noise_factor * noise_mean / 16.0;
    if (settings.peak_fraction * magnitude[peak_index] / 256.0 > threshold)
      threshold = settings.peak_fraction * magnitude[peak_index] / 256.0;
    if (peak_reg[16+:12] != peak_index && magnitude[peak_reg[16+:12]] < 0.98 * magnitude[peak_index])
      error($sformatf(
            "RX tag %0d: RX_PEAK index %0d, strongest streamed sample %0d",
            rx.tag,
            peak_reg[16+:12],
            peak_index
            ));

    // edge range by the rule, in samples after the window start
    window = settings.search_back;
    earliest = -1;
    latest = -1;
    for (int k = 0; k <= window; k++) begin
      index = (peak_index - window + k + env.fft_n) % env.fft_n;
      if (earliest < 0 && magnitude[index] > 0.97 * threshold - 2.0) earliest = k;
      if (latest < 0 && magnitude[index] > 1.03 * threshold + 2.0) latest = k;
    end

    // edges the reported position allows, from 28 to 244 units after (e - 1) x 64
    edge_low = ((rx.value24 - 244 + 64 * env.fft_n) / 64 + 1) % env.fft_n;
    edge_high = ((rx.value24 - 28 + 64 * env.fft_n) / 64 + 1) % env.fft_n;
    found = 0;
    for (int e = edge_low; e != (edge_high + 1) % env.fft_n; e = (e + 1) % env.fft_n) begin
      index = (e - (peak_index - window) + 2 * env.fft_n) % env.fft_n;
      if (index >= earliest && index <= latest) found = 1;
    end
    if (!found)
      error($sformatf(
            "RX tag %0d: first path %0d/64 gives an edge of %0d to %0d, the rule on the streamed CIR gives %0d to %0d (peak %0d at %0d, threshold %0.1f)",
            rx.tag,
            rx.value24,
            edge_low,
            edge_high,
            (peak_index - window + earliest + env.fft_n) % env.fft_n,
            (peak_index - window + latest + env.fft_n) % env.fft_n,
            int'(magnitude[peak_index]),
            peak_index,
            threshold
            ));
  endtask

  // RX expectation of the frame the model scheduled last
  function void expect_reply(real ppm, string what);
    real true_sys;
    true_sys = sfu_model_arrival_phys() - rx_delay + real'(env.time_offset);
    if (true_sys >= real'(TIME_MOD)) true_sys = true_sys - real'(TIME_MOD);
    env.tlm.expect_rx_ok(true_sys, ppm * 1.0e-6, expected_kused(), rx_tolerance, what);
  endfunction

  // A reply that never comes, or ends in an error result
  task faulty_reply(sfu_exchange_item item);
    sfu_result results[$];
    longint launch;
    longint req_cycle;
    int tag;
    int frame_cycles;
    bit seen;
    frame_cycles = (reply_symbols + item.reply_delay_symbols + 10) * env.fft_n / 2;
    case (item.fault)
      REPLY_MISSING: begin
        env.set_rx_enable(1);
        env.wait_cycles(frame_cycles);
        env.set_rx_enable(0);
      end
      REPLY_SHORT_PREAMBLE: begin
        env.configure_rx(acc_symbols, acc_symbols + 1);
        env.tlm.expect_rx_error(ST_RX_SHORT_PREAMBLE, "reply below the minimum count");
        env.set_rx_enable(1);
        collect(1, frame_cycles + 4000, results);
        env.set_rx_enable(0);
        env.configure_rx(acc_symbols, 1);
      end
      REPLY_RX_DISABLED: begin
        env.set_rx_enable(1);
        wait_accumulation(frame_cycles, seen);
        if (!seen) return;
        env.wait_cycles(item.fault_delay % (acc_symbols * env.fft_n / 4));
        env.tlm.expect_rx_error(ST_RX_ABORTED, "reply cut by RX_ENABLE");
        env.set_rx_enable(0);
        collect(1, 2000, results);
      end
      REPLY_TX_SUSPENDS: begin
        // The receiver stays enabled until the abort is popped, so the suspension, not
        // RX_ENABLE, ends the frame.
        env.set_rx_enable(1);
        wait_accumulation(frame_cycles, seen);
        if (!seen) return;
        tag = $urandom_range(0, 255);
        launch = launch_time(100 + $urandom_range(0, 200), $urandom_range(0, 1),
                             6'($urandom_range(0, 63)));
        env.tlm.expect_rx_error(ST_RX_ABORTED, "reply cut by a TX");
        env.tx_request(launch, 4, 8'(tag), req_cycle);
        collect(1, 2000, results);
        env.set_rx_enable(0);
        env.tlm.expect_tx(launch, 4, 8'(tag), ST_OK, "TX that suspended the receiver");
        env.wait_launch(2000 + 5 * env.fft_n, seen_launch);
        env.check_launch(seen_launch, launch, 4, "TX that suspended the receiver");
        collect(1, 400, results);
      end
      default: ;
    endcase
  endtask

  sfu_launch seen_launch;

  // poll STATUS until the frame accumulates
  task wait_accumulation(int max_cycles, output bit seen);
    bit [31:0] status;
    longint start;
    start = env.vclk.cycle;
    seen  = 0;
    do begin
      env.read_reg(REG_STATUS, status);
      if (env.vclk.cycle - start > max_cycles) begin
        error($sformatf("no accumulation seen, STATUS 0x%08h", status));
        return;
      end
    end while (status[2:0] != StateAccumulating);
    seen = 1;
  endtask

  // RANGE of a fresh exchange, the flight time against the truth
  task range_item(sfu_exchange ex);
    sfu_result results[$];
    real tof_units;
    env.set_pres_time(wrap40(ex.rx2 + longint'($urandom_range(0, 100000)) * 128));
    range_command(ex, ex.ctrl);
    collect(1, 400, results);
    if (results.size() == 0 || results[0].status != ST_OK) return;
    tof_units = real'($signed(results[0].value24)) / 256.0;
    $display("ctrl %0d flight time %0.2f units, truth %0.2f", ex.ctrl, tof_units, ex.true_tof);
    if (tof_units - ex.true_tof > 2.0 * rx_tolerance || ex.true_tof - tof_units > 2.0 * rx_tolerance)
      error($sformatf(
            "ctrl %0d flight time %0.2f units, truth %0.2f", ex.ctrl, tof_units, ex.true_tof));
  endtask

  task command_item();
    sfu_result results[$];
    int expected;
    if (records.size() == 0) return;
    issue_burst(env.fifo_depth, expected);
    collect(expected, 400 + 40 * expected, results);
    check_range_latency();
    settle_aging();
  endtask

  // Commands and predictions issued back to back, stopping short of a full FIFO because
  // nothing is popped while they are written
  task issue_burst(input int room, output int expected);
    sfu_command_burst burst;
    sfu_command_item cmd;
    sfu_exchange ex;
    longint shift;
    int results_of;
    burst = new(env.ctrl_count, records.size(), env.fifo_depth);
    if (!burst.randomize()) error("command burst failed to randomize");
    expected = 0;
    range_write_cycles.delete();
    env.tracker_entries.delete();
    env.tracker_cycles.delete();
    foreach (burst.commands[b]) begin
      cmd = burst.commands[b];
      results_of = 1;
      if (cmd.kind == COMMAND_PREDICT) begin
        results_of = 0;
        for (int c = 0; c < env.ctrl_count; c++) if (cmd.mask[c]) results_of++;
      end
      if (expected + results_of > room) break;
      expected += results_of;
      count({"command ", cmd.kind.name()});
      ex = copy_exchange(records[cmd.pick]);
      if (cmd.kind != COMMAND_PREDICT && record_epochs[cmd.pick] != epoch) aging_pending = 1;
      shift = $urandom_range(0, 2000);
      case (cmd.kind)
        COMMAND_PREDICT: begin
          env.tlm.predict_command(cmd.mask, env.sys_now(), "prediction in a burst");
          env.write_reg(REG_PREDICT_REQ, {24'h0, cmd.mask});
        end
        COMMAND_STALE_POLL: ex.poll_tag = ex.poll_tag + 8'(16 * cmd.stale_step);
        COMMAND_STALE_REPLY: ex.reply_tag = ex.reply_tag + 8'(16 * cmd.stale_step);
        COMMAND_STALE_FINAL: ex.final_tag = ex.final_tag + 8'(16 * cmd.stale_step);
        COMMAND_BAD_INTERVAL: shift = cmd.rx3_shift - sdiff40(ex.rx3r, ex.tx2r);
        default: ;
      endcase
      if (cmd.kind != COMMAND_PREDICT) range_command(ex, cmd.ctrl, shift);

      // the state just written may already be out of the age window
      if (aging_pending) env.tlm.age(env.sys_now());

      // a new Tp while the command is in flight
      if (cmd.move_tp) begin
        count("Tp moved in flight");
        env.set_pres_time(wrap40(ex.rx2 + cmd.tp_ahead_units));
      end
      if (aging_pending) begin
        count("command on an older epoch");
        break;
      end
    end
  endtask

  task settle_aging();
    if (!aging_pending) return;
    env.wait_cycles(2 * (env.ctrl_count + 5));
    aging_pending = 0;
  endtask

  function sfu_exchange copy_exchange(sfu_exchange ex);
    sfu_exchange copy;
    copy = new();
    copy.ctrl = ex.ctrl;
    copy.poll_tag = ex.poll_tag;
    copy.reply_tag = ex.reply_tag;
    copy.final_tag = ex.final_tag;
    copy.tx1 = ex.tx1;
    copy.rx2 = ex.rx2;
    copy.tx3 = ex.tx3;
    copy.rx1r = ex.rx1r;
    copy.tx2r = ex.tx2r;
    copy.rx3r = ex.rx3r;
    copy.true_tof = ex.true_tof;
    copy.rx_ok = ex.rx_ok;
    return copy;
  endfunction

  // TX requests: on time, late, refused while busy, aborted pending or in flight
  task tx_item();
    sfu_tx_item tx;
    sfu_result results[$];
    sfu_launch seen;
    longint launch;
    longint second;
    longint req_cycle;
    int frame_cycles;
    tx = new();
    if (!tx.randomize()) error("TX request failed to randomize");
    count({"tx ", tx.kind.name()});
    launch = launch_time(tx.lead_cycles, tx.lane, tx.fine);
    frame_cycles = (tx.symbols + 1) * env.fft_n / 2;
    case (tx.kind)
      TX_ON_TIME: begin
        env.tlm.expect_tx(launch, tx.symbols, tx.tag, ST_OK, "TX on time");
        env.tx_request(launch, tx.symbols, tx.tag, req_cycle);
        if (tx.code_write) refused_code_write("TX pending", $urandom_range(0, env.fft_n / 64 - 1));
        env.wait_launch(tx.lead_cycles + 2000 + frame_cycles, seen);
        env.check_launch(seen, launch, tx.symbols, "TX on time");
        collect(1, 400, results);
      end
      TX_LATE: begin
        if (tx.far_ahead) launch = wrap40(env.sys_now() + (longint'(1) << 39) + 100000 + tx.fine);
        env.tlm.expect_tx(launch, tx.symbols, tx.tag, ST_TX_LATE, "late TX");
        env.tx_request(launch, tx.symbols, tx.tag, req_cycle);
        collect(1, 400, results);
        env.wait_cycles(frame_cycles + 200);
        if (env.dac.launches.size() != 0 || sfu_shaper_pulse_count() != 0)
          error("a late TX request sent pulses");
        env.dac.launches.delete();
      end
      TX_WHILE_BUSY: begin
        env.tx_request(launch, tx.symbols, tx.tag, req_cycle);
        if (tx.abort_in_flight) while (env.vdac.tx_active !== 1'b1) @(env.vclk.cb);
        second = launch_time(tx.lead_cycles + 50, !tx.lane, tx.fine);
        env.tlm.expect_tx(second, tx.symbols, tx.second_tag, ST_TX_BUSY, "TX while busy");
        env.tx_request(second, tx.symbols, tx.second_tag, req_cycle);
        env.tlm.expect_tx(launch, tx.symbols, tx.tag, ST_OK, "TX that was busy");
        env.wait_launch(tx.lead_cycles + 2000 + frame_cycles, seen);
        env.check_launch(seen, launch, tx.symbols, "TX that was busy");
        collect(2, 400, results);
      end
      TX_ABORTED: tx_abort(tx.abort_in_flight, tx.lead_cycles + 300, tx.lane, tx.fine, tx.symbols,
                           tx.tag, tx.abort_delay);
    endcase
  endtask

  // TX abort while pending or at a point of the frame
  task tx_abort(bit in_flight, int lead, bit lane, bit [5:0] fine, int symbols, bit [7:0] tag,
                int delay);
    sfu_result results[$];
    sfu_launch seen;
    longint launch;
    longint req_cycle;
    longint abort_cycle;
    int frame_cycles;
    frame_cycles = (symbols + 1) * env.fft_n / 2;
    launch = launch_time(lead, lane, fine);
    env.tlm.expect_tx(launch, symbols, tag, ST_TX_ABORTED, "TX aborted");
    env.tx_request(launch, symbols, tag, req_cycle);
    if (in_flight) begin
      while (env.vdac.tx_active !== 1'b1) @(env.vclk.cb);
      env.wait_cycles(delay % (frame_cycles - 16));
    end
    env.write_reg(REG_SOFT_RESET, 1 << SRST_TX_ABORT_BIT);
    abort_cycle = env.apb.last_access_cycle;
    dac_quiet_from = abort_cycle + 2;
    dac_quiet_until = abort_cycle + frame_cycles + 4 * env.fft_n;
    collect(1, 400, results);
    if (in_flight) begin
      env.wait_launch(100, seen);
      if (seen == null || !seen.aborted) error("the TX aborted in flight was not cut short");
      void'(sfu_shaper_check_frame(env.phys_of_sys(launch), symbols));
    end
    while (env.vclk.cycle < dac_quiet_until) @(env.vclk.cb);
    if (env.dac.launches.size() != 0 || sfu_shaper_pulse_count() != 0)
      error("pulses after a TX abort");
    env.dac.launches.delete();
  endtask

  // CODE and CODE_COMMIT under the code guard leave the code alone
  task refused_code_write(string what, int w);
    bit [31:0] word;
    bit err;
    count("refused code write");
    for (int i = 0; i < 16; i++) word[2*i+:2] = env.code_chips[16*w+i];
    env.apb.write(REG_CODE_BASE + 12'(4 * w), ~word, err);
    if (!err) error($sformatf("%s: CODE write under the guard without PSLVERR", what));
    env.apb.write(REG_CODE_COMMIT, 32'h1, err);
    if (!err) error($sformatf("%s: CODE_COMMIT under the guard without PSLVERR", what));
    check_reg(REG_CODE_BASE + 12'(4 * w), word, '1, {what, ", code after a refused write"});
  endtask

  task register_item();
    sfu_reg_item item;
    bit [11:0] rw_addr[] = '{
        REG_IRQ_ENABLE,
        REG_TIME_LOAD_LO,
        REG_TIME_LOAD_HI,
        REG_TX_TIME_LO,
        REG_TX_TIME_HI,
        REG_RNG_CMD,
        REG_RNG_RX1,
        REG_RNG_TX2,
        REG_RNG_RX3,
        REG_PRES_TIME_LO,
        REG_RX_TAG
    };
    bit [31:0] rw_mask[] = '{
        32'h7F,
        32'hFFFF_FF80,
        32'hFF,
        32'hFFFF_FFFF,
        32'hFF,
        32'hFFFF_FF07,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFF
    };
    bit [11:0] read_only[] = '{
        REG_ID, REG_CONFIG_INFO, REG_STATUS, REG_TIME_SNAP_LO, REG_TIME_SNAP_HI, REG_RX_CFO, REG_RX_PEAK
    };
    bit [11:0] unmapped[] = '{12'h01C, 12'h044, 12'h064, 12'h07C, 12'h098, 12'h0B4, 12'h0D4, 12'h0E8};
    bit [31:0] previous;
    bit [31:0] merged;
    bit [31:0] bytes;
    bit [31:0] data;
    bit err;
    int index;
    item = new(env.fft_n / 64);
    if (!item.randomize()) error("register access failed to randomize");
    count({"register ", item.kind.name()});
    case (item.kind)
      ACCESS_WRITE_READ: begin
        index = item.index % rw_addr.size();
        data  = item.data;
        if (rw_addr[index] == REG_RX_TAG) begin
          env.write_reg(REG_RX_TAG, data);
          env.tlm.rx_tag = data[7:0];
          check_reg(REG_RX_TAG, data, 32'hFF, "RX_TAG after a write");
        end else begin
          env.read_reg(rw_addr[index], previous);
          env.write_reg(rw_addr[index], data, item.strobes);
          for (int i = 0; i < 4; i++) bytes[8*i+:8] = {8{item.strobes[i]}};
          merged = ((previous & ~bytes) | (data & bytes)) & rw_mask[index];
          check_reg(rw_addr[index], merged, rw_mask[index], $sformatf(
                    "register 0x%03h after a write with strobes %b", rw_addr[index], item.strobes));
        end
      end
      ACCESS_READ_ONLY: begin
        index = item.index % read_only.size();
        env.apb.write(read_only[index], item.data, err);
        if (!err)
          error($sformatf("write to read-only register 0x%03h without PSLVERR", read_only[index]));
        check_reg(REG_ID, SFU_ID_VALUE, '1, "ID after a refused write");
      end
      ACCESS_UNMAPPED: begin
        index = item.index % unmapped.size();
        if (item.data[0]) env.apb.write(unmapped[index], item.data, err);
        else env.apb.read(unmapped[index], data, err);
        if (!err) error($sformatf("access to unmapped 0x%03h without PSLVERR", unmapped[index]));
      end
      ACCESS_CODE_REFUSED: begin
        env.set_rx_enable(1);
        check_reg(REG_STATUS, 32'h800, 32'h800, "code guard with the receiver enabled");
        refused_code_write("receiver enabled", item.code_word);
        env.set_rx_enable(0);
      end
      ACCESS_TIME_LOAD: begin
        if (item.near_wrap) load_time(TIME_MOD - longint'(item.wrap_cycles) * 128);
        else load_time({item.data, 8'h00} & TIME_MASK);
        $display("system time loaded, now 0x%010h", env.sys_now());

        // A load can make an age negative only for a while, so the model ages at the load.
        env.tlm.age(env.sys_now());
        epoch++;
        aging_pending = 1;
        settle_aging();
      end
      ACCESS_CODE_RELOAD: begin
        env.wait_status_clear(1 << STATUS_CODE_GUARD_BIT, 20000, "code guard");
        env.load_code();
      end
      ACCESS_TRACKER_GAINS: begin
        alpha = item.data[15:0];
        beta  = item.data[31:16];
        env.write_reg(REG_TRK_ALPHA, alpha);
        env.tlm.trk_alpha = alpha;
        env.write_reg(REG_TRK_BETA, beta);
        env.tlm.trk_beta = beta;
      end
      ACCESS_CONFIG_READ: begin
        check_reg(REG_CONFIG_INFO, {
                  8'(env.fifo_depth), 8'(env.acc_width), 8'(env.ctrl_count), 8'($clog2(env.fft_n))
                  }, '1, "CONFIG_INFO");
      end
    endcase
  endtask

  task reset_item();
    sfu_reset_item item;
    item = new(env.ctrl_count);
    if (!item.randomize()) error("reset failed to randomize");
    count({"reset ", item.kind.name(), " ", item.point.name()});
    case (item.kind)
      RESET_RX_PATH: rx_path_reset(item);
      RESET_TX_ABORT: begin
        if (item.point == DURING_TX)
          tx_abort($urandom_range(0, 1), 400, $urandom_range(0, 1), 6'($urandom_range(0, 63)),
                   $urandom_range(2, 24), 8'($urandom()), item.delay_cycles);
        else env.write_reg(REG_SOFT_RESET, 1 << SRST_TX_ABORT_BIT);
      end
      RESET_FIFO_FLUSH: fifo_flush(item);
      RESET_TRACKER: tracker_clear(item);
      RESET_PIN: pin_reset(item);
    endcase
    check_fifo(0, 0, "FIFO after the reset");
  endtask

  // a frame in the air whose accumulation has started
  task frame_in_accumulation();
    bit seen;
    wait_air_clear();
    acc_symbols = env.tlm.acc_count();
    reply_symbols = acc_symbols + 20;
    set_channel(new_exchange_item());
    schedule_frame(reply_symbols, 2);
    env.set_rx_enable(1);
    wait_accumulation((reply_symbols + 4) * env.fft_n / 2, seen);
  endtask

  task rx_path_reset(sfu_reset_item item);
    sfu_result results[$];
    bit seen;
    if (item.point == DURING_IDLE) begin
      env.write_reg(REG_SOFT_RESET, 1 << SRST_RX_BIT);
      return;
    end
    frame_in_accumulation();
    if (item.point == DURING_ACCUMULATION) env.wait_cycles(item.delay_cycles % (acc_symbols * env.fft_n / 4));
    else wait_status_set(4, (acc_symbols + 20) * env.fft_n, "engine busy", seen);
    env.tlm.expect_rx_error(ST_RX_ABORTED, $sformatf("receive-path reset %s", item.point.name()));
    env.write_reg(REG_SOFT_RESET, 1 << SRST_RX_BIT);
    env.set_rx_enable(0);
    collect(1, 2000, results);
    wait_air_clear();
    env.wait_cycles(2000);
  endtask

  // flush of results that have all arrived
  task fifo_flush(sfu_reset_item item);
    if (item.point == DURING_BURST) begin
      for (int i = 0; i < 3; i++) begin
        env.tlm.predict_command(item.clear_mask, env.sys_now(), "prediction flushed");
        env.write_reg(REG_PREDICT_REQ, {24'h0, item.clear_mask});
      end
      env.wait_cycles(400);
    end
    env.write_reg(REG_SOFT_RESET, 1 << SRST_FIFO_FLUSH_BIT);
    env.tlm.flush();
  endtask

  // A clear right after a command for one of its controllers reinitializes that controller.
  task tracker_clear(sfu_reset_item item);
    sfu_result results[$];
    sfu_exchange ex;
    bit [7:0] mask;
    mask = item.clear_mask;
    if (item.point == DURING_BURST && records.size() > 0) begin
      ex = records[records.size()-1];
      if (record_epochs[records.size()-1] != epoch) aging_pending = 1;
      mask[ex.ctrl] = 1'b1;
      env.tlm.tracker_clear(mask);
      range_command(ex, ex.ctrl, $urandom_range(0, 500));
      if (aging_pending) env.tlm.age(env.sys_now());
      env.write_reg(REG_SOFT_RESET, 32'(mask) << SRST_TRK_CLEAR_LSB);
      collect(1, 400, results);
      settle_aging();
    end else begin
      env.tlm.tracker_clear(mask);
      env.write_reg(REG_SOFT_RESET, 32'(mask) << SRST_TRK_CLEAR_LSB);
    end
    // every controller the FIFO can take at once
    predict_now(8'((1 << ((env.fifo_depth < 8) ? env.fifo_depth : 8)) - 1),
                "prediction after a tracker clear");
  endtask

  // rst_n in the accumulation, in a TX frame or in a command burst
  task pin_reset(sfu_reset_item item);
    longint launch;
    longint req_cycle;
    case (item.point)
      DURING_ACCUMULATION: begin
        frame_in_accumulation();
        env.wait_cycles(item.delay_cycles % (acc_symbols * env.fft_n / 4));
      end
      DURING_TX: begin
        launch = launch_time(300, $urandom_range(0, 1), 6'($urandom_range(0, 63)));
        env.tx_request(launch, 8, 8'($urandom()), req_cycle);
        while (env.vdac.tx_active !== 1'b1) @(env.vclk.cb);
        env.wait_cycles(item.delay_cycles % (8 * env.fft_n / 2));
      end
      default: begin
        if (records.size() > 0) begin
          range_command(records[records.size()-1], records[records.size()-1].ctrl, 0);
          env.write_reg(REG_PREDICT_REQ, 32'hFF);
        end
        env.wait_cycles(item.delay_cycles % 100);
      end
    endcase
    env.apply_reset(item.pin_cycles);
    env.learn_offset();
    epoch++;
    env.dac.launches.delete();
    if (sfu_shaper_pulse_count() != 0) void'(sfu_shaper_check_frame(0, 1));
    env.axis.packets.delete();
    wait_air_clear();
    configure();
  endtask
endclass
