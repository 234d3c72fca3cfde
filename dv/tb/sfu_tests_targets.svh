// Latency, launch, first-path, sweep and wrap tests against the customer targets

class sfu_test_targets_base extends sfu_test_rx_base;
  longint level_cycles[$];
  int level_values[$];

  function new(string name, sfu_env env);
    super.new(name, env);
  endfunction

  // first irq cycle, or -1
  task wait_irq(longint max_cycles, output longint cycle);
    longint start;
    start = env.vclk.cycle;
    cycle = -1;
    forever begin
      @(env.vclk.cb);
      if (env.vprobe.irq === 1'b1) begin
        cycle = env.vclk.cb.cycle;
        return;
      end
      if (env.vclk.cycle - start > max_cycles) return;
    end
  endtask

  task clear_irqs();
    env.write_reg(REG_IRQ_STATUS, 32'h7F);
  endtask

  // one FIFO_STATUS sample
  task sample_level();
    bit [31:0] status;
    env.read_reg(REG_FIFO_STATUS, status);
    level_cycles.push_back(env.apb.last_access_cycle);
    level_values.push_back(status[7:0]);
  endtask

  // first sample with count entries
  function longint level_reached(int count);
    foreach (level_values[i]) if (level_values[i] >= count) return level_cycles[i];
    return -1;
  endfunction

  // RX expectation from the true arrival
  function void expect_rx_at(real arrival_phys, real ppm, real shift_units, int kused, string what);
    real true_sys;
    true_sys = arrival_phys - rx_delay + shift_units + real'(env.time_offset);
    if (true_sys >= real'(TIME_MOD)) true_sys = true_sys - real'(TIME_MOD);
    if (true_sys < 0.0) true_sys = true_sys + real'(TIME_MOD);
    env.tlm.expect_rx_ok(true_sys, ppm * 1.0e-6, kused, rx_tolerance, what);
  endfunction

  // remote offset for a wrap
  function longint remote_offset_for(real ppm, longint value, longint cycles);
    real later;
    later = real'(env.phys_now() + cycles * 128) * (1.0 + ppm * 1.0e-6);
    return wrap40(value - longint'(later));
  endfunction
endclass

// detector terms from a CIR packet
function automatic void cir_stats(sfu_cir_packet packet, int fft_n, output real noise_mean,
                                  output real peak, output int peak_index);
  bit signed [15:0] re;
  bit signed [15:0] im;
  real a;
  real b;
  real magnitude;
  int index;
  noise_mean = 0.0;
  peak = -1.0;
  peak_index = 0;
  for (int m = 1; m < packet.beats.size(); m++) begin
    for (int h = 0; h < 2; h++) begin
      re = packet.beats[m][32*h+:16];
      im = packet.beats[m][32*h+16+:16];
      a = (re < 0) ? -re : re;
      b = (im < 0) ? -im : im;
      magnitude = (a > b) ? a + b / 2.0 : b + a / 2.0;
      index = 2 * (m - 1) + h;
      if (index >= 3 * fft_n / 4) noise_mean += magnitude / (fft_n / 4);
      if (magnitude > peak) begin
        peak = magnitude;
        peak_index = index;
      end
    end
  end
endfunction

class sfu_test_rx_latency extends sfu_test_targets_base;
  function new(sfu_env env);
    super.new("rx_latency", env);
  endfunction

  // marker-ended frames
  virtual task body();
    int frames;
    int symbols;
    real ppm;
    real arrival;
    longint irq_cycle;
    longint latency;
    longint worst;
    sfu_result results[$];

    if (!$value$plusargs("FRAMES=%d", frames)) frames = 4;
    acc_symbols = 0;
    setup_anchor(220, 0);
    env.write_reg(REG_IRQ_ENABLE, 1 << IRQ_RX_BIT);
    env.setup_channel(snr_db, 3.0, 0.0, {$urandom(), $urandom()} & TIME_MASK);
    env.set_rx_enable(1);
    worst = 0;
    for (int i = 0; i < frames; i++) begin
      symbols = $urandom_range(28, 48);
      reply_symbols = symbols;
      case (i % 4)
        0: ppm = 0.0;
        1: ppm = 20.0;
        2: ppm = -20.0;
        default: ppm = 7.0;
      endcase
      sfu_model_set_link(snr_db, 0.5 + $urandom_range(0, 900) / 100.0, 0.0, ppm,
                         {$urandom(), $urandom()} & TIME_MASK);
      clear_irqs();

      // The window is circular, so it stops 16 samples short of the peak's trailing edge.
      if (i == frames - 1) begin
        env.set_rx_enable(0);
        env.write_reg(REG_FPD_CFG, ((env.fft_n - 16) << 16) | 32'h2040);
        env.set_rx_enable(1);
      end
      schedule_frame(symbols, 2);
      arrival = sfu_model_arrival_phys();
      wait_irq((symbols + 6) * env.fft_n / 2 + 8000, irq_cycle);
      if (irq_cycle < 0) begin
        error($sformatf("frame %0d: no RX interrupt", i));
        continue;
      end

      // The interrupt follows the push, so it bounds the arrival from above.
      latency = irq_cycle - longint'(arrival / 128.0);
      $display(
          "RX latency frame %0d (%0d symbols, %0.0f ppm): %0d cycles after the last preamble symbol",
          i, symbols, ppm, latency);
      if (latency > 3000)
        error($sformatf("frame %0d: RX result %0d cycles after the last preamble symbol", i, latency
              ));
      if (latency > worst) worst = latency;
      expect_rx_at(arrival, ppm, 0.0, -1, $sformatf("frame %0d", i));
      collect(1, 200, results);
    end
    env.set_rx_enable(0);
    $display("RX LATENCY N=%0d worst %0d cycles over %0d frames (limit 3000)", env.fft_n, worst,
             frames);
  endtask
endclass

class sfu_test_predict_latency extends sfu_test_targets_base;
  longint irq_seen;

  function new(sfu_env env);
    super.new("predict_latency", env);
  endfunction

  // port-level RANGE latency
  virtual task body();
    sfu_exchange ex[3];
    sfu_result results[$];
    int ctrl_of[8];
    int position[8];
    int expected;
    longint tp;
    longint irq_cycle;
    longint worst;
    int gap;

    setup_anchor(100, 100);
    env.setup_channel(snr_db, 3.0, 0.0, 0);
    for (int i = 0; i < 3; i++)
      exchange(i % env.ctrl_count, 0.0, 2.0 + i, {$urandom(), $urandom()} & TIME_MASK, ex[i]);
    env.write_reg(REG_IRQ_ENABLE, 1 << IRQ_TRK_BIT);
    clear_irqs();
    check_reg(REG_FIFO_STATUS, 32'h100, 32'h1FF, "FIFO empty before the burst");

    // eight commands, Tp moved before each
    ctrl_of = '{2, 0, 0, 1, 2, 1, 1, 0};
    if ($test$plusargs("ONE_CTRL")) ctrl_of = '{0, 0, 0, 0, 0, 0, 0, 0};
    tp = wrap40(ex[2].rx2 + 5000 * 128);
    range_write_cycles.delete();
    env.tracker_entries.delete();
    env.tracker_cycles.delete();
    level_cycles.delete();
    level_values.delete();
    expected = 0;
    irq_seen = -2;
    fork
      begin
        longint cycle;
        wait_irq(4000, cycle);
        irq_seen = cycle;
      end
    join_none
    for (int i = 0; i < 8; i++) begin
      tp = wrap40(tp + $urandom_range(1, 9000) * 128);
      env.set_pres_time(tp);
      range_command(ex[i%3], ctrl_of[i] % env.ctrl_count, longint'(i) * 613);
      position[i] = ++expected;
      sample_level();
      if (i % 2 == 1) begin
        env.tlm.predict_command(8'h01, env.sys_now(), "prediction in the burst");
        env.write_reg(REG_PREDICT_REQ, 32'h01);
        expected++;
        sample_level();
      end
    end
    while (level_values[level_values.size()-1] < expected &&
           env.vclk.cycle - range_write_cycles[7] < 1000)
      sample_level();
    while (irq_seen == -2) env.wait_cycles(1);
    irq_cycle = irq_seen;

    port_latency(position, ctrl_of, worst);
    if (irq_cycle < 0) error("no tracker interrupt after the burst");
    else begin
      $display("tracker interrupt %0d cycles after the first RNG_HI access",
               irq_cycle - range_write_cycles[0]);
      if (irq_cycle - range_write_cycles[0] > 200)
        error($sformatf(
              "tracker interrupt %0d cycles after the first RNG_HI access",
              irq_cycle - range_write_cycles[0]
              ));
    end
    $display("PREDICT LATENCY worst %0d cycles at the ports over 8 commands (limit 200)", worst);
    collect(expected, 2000, results);
    check_range_latency();

    // commands issued by RNG_HI alone
    if (!$value$plusargs("HI_GAP=%d", gap)) gap = 10;
    range_write_cycles.delete();
    env.tracker_entries.delete();
    env.tracker_cycles.delete();
    level_cycles.delete();
    level_values.delete();
    for (int i = 0; i < 8; i++) begin
      ctrl_of[i]  = 1 % env.ctrl_count;
      position[i] = i + 1;
    end
    range_command(ex[1], ctrl_of[0]);
    sample_level();
    for (int i = 1; i < 8; i++) begin
      while (env.vclk.cycle - range_write_cycles[i-1] < gap - 2) env.wait_cycles(1);
      void'(env.tlm.range_command(
          ctrl_of[i],
          ex[1].poll_tag,
          ex[1].reply_tag,
          ex[1].final_tag,
          ex[1].rx1r,
          ex[1].tx2r,
          ex[1].rx3r,
          env.sys_now(),
          "command issued by RNG_HI alone"
      ));
      env.write_reg(REG_RNG_HI, {8'h0, ex[1].rx3r[39:32], ex[1].tx2r[39:32], ex[1].rx1r[39:32]});
      range_write_cycles.push_back(env.apb.last_access_cycle);
      sample_level();
    end
    while (level_values[level_values.size()-1] < 8 && env.vclk.cycle - range_write_cycles[7] < 1000)
      sample_level();
    port_latency(position, ctrl_of, worst);
    $display(
        "PREDICT LATENCY worst %0d cycles for commands issued by RNG_HI alone every %0d cycles",
        worst, gap);
    collect(8, 2000, results);
    check_range_latency();
  endtask

  // latency of every command
  task port_latency(int position[8], int ctrl_of[8], output longint worst);
    longint arrival;
    longint latency;
    worst = 0;
    for (int i = 0; i < 8; i++) begin
      arrival = level_reached(position[i]);
      if (arrival < 0) begin
        error($sformatf("command %0d: FIFO never held %0d entries", i, position[i]));
        continue;
      end
      latency = arrival - range_write_cycles[i];
      $display(
          "command %0d (ctrl %0d, RNG_HI %0d cycles after the previous): RANGE in the FIFO at most %0d cycles after its RNG_HI access",
          i, ctrl_of[i] % env.ctrl_count,
          (i == 0) ? 0 : range_write_cycles[i] - range_write_cycles[i-1], latency);
      if (latency > 200)
        error($sformatf(
              "command %0d: RANGE result not in the FIFO %0d cycles after RNG_HI", i, latency));
      if (latency > worst) worst = latency;
    end
  endtask
endclass

class sfu_test_tx_exact extends sfu_test_targets_base;
  function new(sfu_env env);
    super.new("tx_exact", env);
  endfunction

  virtual task body();
    int launches;
    int cells[128];
    int lead;
    int symbols;
    longint launch;
    longint near_wrap;
    bit [7:0] tag;

    if (!$value$plusargs("LAUNCHES=%d", launches)) launches = 128;
    env.load_code(1);
    env.set_antenna_delays(0, $urandom_range(0, 4000));

    // every lane and fine code
    foreach (cells[i]) cells[i] = i;
    cells.shuffle();
    tag = 0;
    for (int i = 0; i < launches; i++) begin
      lead = ($urandom_range(0, 9) == 0) ? $urandom_range(3000, 30000) : $urandom_range(20, 1200);
      symbols = $urandom_range(1, 2);
      launch = launch_time(lead, cells[i%128][6], 6'(cells[i%128]));
      transmit(launch, symbols, tag, $sformatf("launch %0d lead %0d", i, lead));
      tag++;
    end

    // wraps before and within a frame
    for (int i = 0; i < 6; i++) begin
      near_wrap = (i < 4) ? $urandom_range(100, 2000) : $urandom_range(env.fft_n / 2, env.fft_n);
      load_time(TIME_MOD - near_wrap * 128);
      lead   = (i < 4) ? near_wrap + $urandom_range(1, 3000) : near_wrap - env.fft_n / 4;
      launch = launch_time(lead, $urandom_range(0, 1), 6'($urandom_range(0, 63)));
      transmit(launch, 1, tag, $sformatf(
               "launch %0d cycles after a wrap %0d cycles ahead", lead - near_wrap, near_wrap));
      tag++;
    end

    // late requests, then a good one
    load_time(5 * 128);
    late(wrap40(env.sys_now() - 300 * 128), tag, "launch before the wrap just passed");
    tag++;
    late(launch_time(-1, 1, 6'd63), tag, "launch one cycle in the past");
    tag++;
    late(wrap40(env.sys_now() + (TIME_MOD >> 1) + 4000 * 128), tag,
         "launch half the time range ahead");
    tag++;
    launch = launch_time(200, 1, 6'd31);
    transmit(launch, 2, tag, "launch after the late requests");
  endtask

  task late(longint launch, bit [7:0] tag, string what);
    longint req_cycle;
    sfu_launch seen;
    sfu_result results[$];
    env.tlm.expect_tx(launch, 1, tag, ST_TX_LATE, what);
    env.tx_request(launch, 1, tag, req_cycle);
    collect(1, 400, results);
    env.wait_cycles(3 * env.fft_n);
    env.wait_launch(1, seen);
    if (seen != null) error($sformatf("%s: a frame was launched", what));
    if (sfu_shaper_pulse_count() != 0)
      error($sformatf("%s: %0d pulses reached the DAC", what, sfu_shaper_pulse_count()));
  endtask
endclass

class sfu_test_first_path_weak extends sfu_test_targets_base;
  function new(sfu_env env);
    super.new("first_path_weak", env);
  endfunction

  virtual task body();
    int frames;
    real los_db;
    real delay_ns;
    real ppm;
    real arrival;
    bit [7:0] noise_factor;
    bit [7:0] peak_frac;
    real noise_term;
    sfu_result results[$];

    if (!$value$plusargs("FRAMES=%d", frames)) frames = 6;
    if (!$value$plusargs("NOISE_FACTOR=%h", noise_factor)) noise_factor = 8'h80;
    if (!$value$plusargs("PEAK_FRAC=%h", peak_frac)) peak_frac = 8'h10;
    if (!$value$plusargs("SNR_DB=%f", snr_db)) snr_db = 10.0;
    setup_anchor(180, 0);
    env.setup_channel(snr_db, 3.0, 0.0, {$urandom(), $urandom()} & TIME_MASK);
    env.keep_capture = 1;

    // noise term sets the threshold
    env.write_reg(REG_FPD_CFG, ((env.fft_n / 8) << 16) | {peak_frac, noise_factor});
    env.set_rx_enable(1);
    for (int i = 0; i < frames; i++) begin
      los_db = -6.0 - $urandom_range(0, 600) / 100.0;
      delay_ns = 2.0 + $urandom_range(0, 300) / 100.0;
      ppm = (i % 3 == 0) ? 0.0 : (i % 3 == 1) ? 20.0 : -20.0;
      sfu_model_set_link(snr_db, 1.0 + $urandom_range(0, 800) / 100.0, 0.0, ppm,
                         {$urandom(), $urandom()} & TIME_MASK);
      sfu_model_clear_paths();
      sfu_model_set_los(los_db, $urandom_range(0, 628) / 100.0);
      sfu_model_add_path(delay_ns, 0.0, $urandom_range(0, 628) / 100.0);
      schedule_frame(reply_symbols, 2);
      arrival = sfu_model_arrival_phys();
      expect_rx_at(arrival, ppm, 0.0, expected_kused(), $sformatf(
                   "line of sight %0.1f dB under an echo %0.2f ns later", los_db, delay_ns));
      collect(1, (reply_symbols + 10) * env.fft_n / 2 + 4000, results);
      thresholds(noise_factor, peak_frac, los_db, noise_term);
      if (noise_term <= peak_frac / 256.0)
        error($sformatf("noise term %0.3f of the peak is not above the peak term", noise_term));
    end

    // high peak fraction takes the echo
    env.set_rx_enable(0);
    env.write_reg(REG_FPD_CFG, ((env.fft_n / 8) << 16) | 32'hC040);
    env.set_rx_enable(1);
    for (int i = 0; i < 2; i++) begin
      los_db   = -9.0 - $urandom_range(0, 300) / 100.0;
      delay_ns = 3.5 + $urandom_range(0, 150) / 100.0;
      sfu_model_set_link(snr_db, 4.0, 0.0, 0.0, {$urandom(), $urandom()} & TIME_MASK);
      sfu_model_clear_paths();
      sfu_model_set_los(los_db, $urandom_range(0, 628) / 100.0);
      sfu_model_add_path(delay_ns, 0.0, $urandom_range(0, 628) / 100.0);
      schedule_frame(reply_symbols, 2);
      arrival = sfu_model_arrival_phys();
      expect_rx_at(arrival, 0.0, delay_ns * 64.0, expected_kused(), $sformatf(
                   "echo %0.2f ns after a line of sight %0.1f dB under it, high peak fraction",
                   delay_ns,
                   los_db
                   ));
      collect(1, (reply_symbols + 10) * env.fft_n / 2 + 4000, results);
      thresholds(8'h40, 8'hC0, los_db, noise_term);
    end
    no_path();
  endtask

  // threshold terms from the readout
  task thresholds(bit [7:0] noise_factor, bit [7:0] peak_frac, real los_db, output real noise_term);
    sfu_cir_packet packet;
    real noise_mean;
    real peak;
    int peak_index;
    for (int i = 0; i < 4 * env.fft_n && env.axis.packets.size() == 0; i++) @(env.vclk.cb);
    noise_term = 0.0;
    if (env.axis.packets.size() == 0) begin
      error("no CIR packet");
      return;
    end
    packet = env.axis.packets.pop_front();
    cir_stats(packet, env.fft_n, noise_mean, peak, peak_index);
    noise_term = noise_factor * noise_mean / 16.0 / peak;
    $display(
        "CIR peak %0.0f at %0d, noise mean %0.1f: noise term %0.3f, peak term %0.3f, weak path %0.3f of the peak",
        peak, peak_index, noise_mean, noise_factor * noise_mean / 16.0 / peak, peak_frac / 256.0,
        $pow(10.0, los_db / 20.0));
  endtask

  // Echoes 3 dB under the line of sight fill the noise window, the last quarter of the CIR, so
  // with the largest noise factor the threshold is above every sample. They are kept at least
  // two chips apart, because closer ones add up at the chip rate and take the acquisition.
  task no_path();
    real noise_term;
    int echoes;
    int spacing;
    sfu_result results[$];
    env.set_rx_enable(0);
    env.write_reg(REG_FPD_CFG, ((env.fft_n / 8) << 16) | 32'h00FF);
    sfu_model_set_link(30.0, 3.0, 0.0, 0.0, {$urandom(), $urandom()} & TIME_MASK);
    sfu_model_clear_paths();
    echoes  = (env.fft_n <= 256) ? 6 : 15;
    spacing = (env.fft_n <= 256) ? 10 : env.fft_n / 64;
    for (int k = 0; k < echoes; k++)
      sfu_model_add_path(real'(env.fft_n * 5 / 8 + 4 + k * spacing), -3.0, $urandom_range(0, 628
                         ) / 100.0);
    env.set_rx_enable(1);
    env.tlm.expect_rx_error(ST_RX_NO_PATH, "threshold above every sample");
    schedule_frame(reply_symbols, 2);
    collect(1, (reply_symbols + 10) * env.fft_n / 2 + 4000, results);
    thresholds(8'hFF, 8'h00, 0.0, noise_term);
    if (noise_term <= 1.0)
      error($sformatf("the readout puts the threshold at %0.2f of the peak", noise_term));

    // single path again
    env.set_rx_enable(0);
    env.write_reg(REG_FPD_CFG, ((env.fft_n / 8) << 16) | 32'h2040);
    sfu_model_set_link(snr_db, 3.0, 0.0, 0.0, {$urandom(), $urandom()} & TIME_MASK);
    sfu_model_clear_paths();
    env.set_rx_enable(1);
    good_frame("single path after the missed one");
    env.set_rx_enable(0);
  endtask
endclass

class sfu_test_sweep extends sfu_test_targets_base;
  function new(sfu_env env);
    super.new("sweep", env);
  endfunction

  // first and last controller
  virtual task body();
    sfu_exchange ex;
    real amplitude;
    int last;

    void'($value$plusargs("REPLY_SYMBOLS=%d", reply_symbols));
    void'($value$plusargs("ACC_SYMBOLS=%d", acc_symbols));
    if (!$value$plusargs("AMPLITUDE=%f", amplitude)) amplitude = 64.0;
    last = env.ctrl_count - 1;
    setup_anchor(140, 260);
    env.setup_channel(snr_db, 3.0, 0.0, 0, amplitude);
    env.keep_capture = 1;
    for (int i = 0; i < 3; i++) begin
      exchange((i == 1) ? last : 0, (i == 1) ? -20.0 : 20.0, 2.5 + i,
               {$urandom(), $urandom()} & TIME_MASK, ex);
      cir_header(ex);
      env.set_pres_time(wrap40(ex.rx2 + 25000 * 128));
      range_and_check(ex);
      predict(8'hFF, wrap40(ex.rx2 + 40000 * 128));
    end
    $display("SWEEP N=%0d CTRL_COUNT=%0d ACC_WIDTH=%0d Kacc=%0d reply %0d symbols, amplitude %0.0f",
             env.fft_n, env.ctrl_count, env.acc_width, acc_symbols, reply_symbols, amplitude);

    // expected accumulator load
    $display(
        "accumulated pulse peak about %0.0f, accumulator limit %0d%s",
        amplitude * 4.0 * acc_symbols, (1 << (env.acc_width - 1)) - 1,
        (amplitude * 4.0 * acc_symbols >= (1 << (env.acc_width - 1))) ? ", so it saturates" : "");
  endtask

  // CIR header of the reply
  task cir_header(sfu_exchange ex);
    sfu_cir_packet packet;
    bit [63:0] header;
    for (int i = 0; i < 4 * env.fft_n && env.axis.packets.size() == 0; i++) @(env.vclk.cb);
    if (env.axis.packets.size() == 0) begin
      error("no CIR packet for the reply");
      return;
    end
    packet = env.axis.packets.pop_front();
    header = packet.beats[0];
    if (header[7:0] != ex.reply_tag)
      error($sformatf("CIR header tag %0d, reply tag %0d", header[7:0], ex.reply_tag));
    if (packet.truncated || packet.beats.size() != env.fft_n / 2 + 1)
      error($sformatf(
            "CIR packet of %0d beats, truncated %0d", packet.beats.size(), packet.truncated));
    $display("reply of ctrl %0d: CIR scale exponent %0d, engine saturation %0d", ex.ctrl,
             header[20:16], header[24]);
  endtask
endclass

class sfu_test_wrap_exchange extends sfu_test_targets_base;
  function new(sfu_env env);
    super.new("wrap_exchange", env);
  endfunction

  // wrap at each step of an exchange
  virtual task body();
    sfu_exchange ex;
    longint ahead[6];
    longint scale;
    longint offset;
    real ppm;
    string where;

    setup_anchor(150, 210);
    env.setup_channel(snr_db, 3.0, 0.0, 0);
    scale  = env.fft_n / 256;
    ahead  = '{250, 1500, 4500, 6500, 9000, 10800};
    offset = {$urandom(), $urandom()} & TIME_MASK;
    for (int i = 0; i < 7; i++) begin
      ppm = (i % 2 == 0) ? 20.0 : -20.0;

      // A load can make a state's age negative, which lapses it within a few cycles.
      if (i < 6) begin
        load_time(TIME_MOD - ahead[i] * scale * 128);
        env.wait_cycles(env.ctrl_count + 8);
        env.tlm.age(env.sys_now());
      end
      exchange(0, ppm, 3.0 + 0.02 * i, offset, ex);
      where = $sformatf("tx1 0x%010h rx2 0x%010h tx3 0x%010h", ex.tx1, ex.rx2, ex.tx3);
      $display("exchange %0d: %s", i, where);
      env.set_pres_time(wrap40(ex.rx2 + 30000 * 128));
      range_and_check(ex);
      predict(8'h01, wrap40(ex.tx3 + 5000 * 128));
    end

    // remote clock wraps
    for (int i = 0; i < 2; i++) begin
      ppm = (i == 0) ? 20.0 : -20.0;
      offset = remote_offset_for(ppm, TIME_MOD - 128, (i == 0) ? 5000 * scale : 9800 * scale);
      exchange(0, ppm, 3.1, offset, ex);
      where = $sformatf("rx1' 0x%010h tx2' 0x%010h rx3' 0x%010h", ex.rx1r, ex.tx2r, ex.rx3r);
      $display("remote exchange %0d: %s", i, where);
      if ((i == 0 && ex.rx1r < ex.tx2r) || (i == 1 && ex.tx2r < ex.rx3r))
        error($sformatf("remote clock did not wrap where intended: %s", where));
      env.set_pres_time(wrap40(ex.rx2 - 1000 * 128));
      range_and_check(ex);
      predict(8'h01, wrap40(ex.tx3 + 7000 * 128));
    end
    check_range_latency();
  endtask
endclass

class sfu_test_interleaved extends sfu_test_targets_base;
  real ppm[2];
  real distance[2];
  longint offset[2];

  function new(sfu_env env);
    super.new("interleaved", env);
  endfunction

  function void select(int side);
    sfu_model_set_link(snr_db, distance[side], 0.0, ppm[side], offset[side]);
  endfunction

  // two interleaved exchanges
  virtual task body();
    sfu_exchange ex[2];
    sfu_result results[$];
    longint launch;
    longint marker_phys;
    real arrival[2];
    int ctrl[2];

    setup_anchor(120, 160);
    env.write_reg(REG_TRK_ALPHA, 32'h5000);
    env.tlm.trk_alpha = 'h5000;
    ctrl[0] = 0;
    ctrl[1] = (env.ctrl_count > 1) ? env.ctrl_count - 1 : 0;
    distance[0] = 1.8;
    distance[1] = 6.3;
    offset[0] = {$urandom(), $urandom()} & TIME_MASK;
    offset[1] = {$urandom(), $urandom()} & TIME_MASK;
    env.setup_channel(snr_db, distance[0], 0.0, offset[0]);
    for (int round = 0; round < 4; round++) begin
      ppm[0] = (round < 2) ? 20.0 : -15.0;
      ppm[1] = (round < 2) ? -20.0 : -15.0;
      distance[0] += 0.04;
      distance[1] -= 0.03;
      $display("round %0d: offsets %0.0f and %0.0f ppm", round, ppm[0], ppm[1]);

      // two polls
      for (int side = 0; side < 2; side++) begin
        ex[side] = new();
        ex[side].ctrl = ctrl[side];
        ex[side].poll_tag = tx_tag++;
        select(side);
        launch =
            launch_time($urandom_range(60, 200), $urandom_range(0, 1), 6'($urandom_range(0, 63)));
        transmit(launch, poll_symbols, ex[side].poll_tag, $sformatf(
                 "poll %0d of side %0d", round, side));
        ex[side].tx1  = env.tlm.tx_stamp(launch, poll_symbols);
        marker_phys   = env.phys_of_sys(launch) + longint'(poll_symbols) * env.fft_n * 64;
        ex[side].rx1r = sfu_model_remote_rx(marker_phys);
      end

      // back-to-back replies
      marker_phys = env.phys_now() + longint'(reply_symbols + 4) * env.fft_n * 64;
      for (int side = 0; side < 2; side++) begin
        select(side);
        ex[side].tx2r = sfu_model_remote_time(marker_phys);
        sfu_model_remote_tx(ex[side].tx2r, reply_symbols);
        arrival[side] = sfu_model_arrival_phys();
        marker_phys   = longint'(arrival[side]) + longint'(reply_symbols + 2) * env.fft_n * 64;
      end
      env.set_rx_enable(1);
      for (int side = 0; side < 2; side++) begin
        ex[side].reply_tag = env.tlm.rx_tag;
        expect_rx_at(arrival[side], ppm[side], 0.0, expected_kused(), $sformatf(
                     "reply %0d of side %0d", round, side));
      end
      collect(2, (2 * reply_symbols + 12) * env.fft_n / 2 + 6000, results);
      env.set_rx_enable(0);
      for (int side = 0; side < 2; side++) begin
        if (results.size() > side) ex[side].rx2 = results[side].stamp;
      end

      // two finals
      for (int side = 0; side < 2; side++) begin
        ex[side].final_tag = tx_tag++;
        select(side);
        launch =
            launch_time($urandom_range(60, 200), $urandom_range(0, 1), 6'($urandom_range(0, 63)));
        transmit(launch, poll_symbols, ex[side].final_tag, $sformatf(
                 "final %0d of side %0d", round, side));
        ex[side].tx3 = env.tlm.tx_stamp(launch, poll_symbols);
        marker_phys = env.phys_of_sys(launch) + longint'(poll_symbols) * env.fft_n * 64;
        ex[side].rx3r = sfu_model_remote_rx(marker_phys);
        ex[side].true_tof = distance[side] / 299792458.0 * 64.0e9;
      end

      // both commands, then a prediction of both
      env.set_pres_time(wrap40(ex[1].rx2 + 20000 * 128));
      for (int side = 0; side < 2; side++) range_and_check(ex[side]);
      predict(8'(1 << ctrl[0]) | 8'(1 << ctrl[1]), wrap40(ex[1].tx3 + 3000 * 128));
    end
    check_range_latency();
  endtask
endclass
