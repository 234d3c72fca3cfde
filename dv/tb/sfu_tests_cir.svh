// Streamed CIR against the correlation of the model's own samples

class sfu_test_cir_model extends sfu_test_rx_base;
  real amplitude;
  real gain_tolerance;
  real min_sqnr_db;

  // front-end gain at reset, Q4.4 0x40
  localparam real FrontEndGain = 4.0;

  // mean ADC codes of one preamble period, from sample period_start on
  longint period_start;
  real period_i[];
  real period_q[];

  // NCO word range up to the RX result; the word is cleared at the end of the frame
  int cfo_low;
  int cfo_high;

  function new(sfu_env env);
    super.new("cir_model", env);
    amplitude = 40.0;
    snr_db = 40.0;
    gain_tolerance = 0.01;
    min_sqnr_db = 30.0;
    void'($value$plusargs("SNR_DB=%f", snr_db));
  endfunction

  virtual task body();
    setup_anchor(0, 0);
    env.set_antenna_delays(96, 0);
    rx_delay = 96;

    // DC removal bypassed, so the front end is exactly 4 times the ADC code
    env.write_reg(REG_FE_CFG, 32'h0000_4000);
    env.setup_channel(snr_db, 3.0, 0.0, {$urandom(), $urandom()} & TIME_MASK, amplitude);
    env.axis.ready_percent = 70;
    env.set_rx_enable(1, 1);

    // single path
    check_frame("single path", 0);

    // line of sight and a weaker reflection 7.3 samples later
    sfu_model_add_path(7.3, -4.0, 1.1);
    check_frame("two paths", 1);
  endtask

  // Mean ADC codes of one preamble symbol in the middle of the frame. The rounding of a
  // noisy sample is biased towards the nearer code, and that bias repeats in every symbol.
  function void record_period();
    real start;
    real re;
    real im;
    real sigma;
    sigma = $sqrt(sfu_model_noise_power() / 2.0);
    start = sfu_model_frame_start_phys() + real'(reply_symbols / 2) * env.fft_n * 64;
    period_start = longint'($ceil(start / 64.0));
    period_i = new[env.fft_n];
    period_q = new[env.fft_n];
    for (int k = 0; k < env.fft_n; k++) begin
      sfu_model_signal(real'((period_start + k) * 64), re, im);
      period_i[k] = sfu_model_adc_mean(re, sigma);
      period_q[k] = sfu_model_adc_mean(im, sigma);
    end
  endfunction

  function int chip_value(int k);
    case (env.code_chips[k])
      CHIP_PLUS: return 1;
      CHIP_MINUS: return -1;
      default: return 0;
    endcase
  endfunction

  task check_frame(string what, bit multipath);
    sfu_result rx;
    sfu_cir_packet packet;
    bit [63:0] header;
    string dump_prefix;
    int kused;
    int drift2;
    int marker_symbol;
    int exponent;
    longint b0_sys;
    longint b0_phys;
    longint residue;
    longint offset;
    real scale;
    real acc_i[];
    real acc_q[];
    real ref_i[];
    real ref_q[];
    real meas_i[];
    real meas_q[];

    schedule_frame(reply_symbols, 2);
    record_period();
    watch_cfo(what, (reply_symbols + 10) * env.fft_n / 2 + 4000);
    receive(0.0, (reply_symbols + 10) * env.fft_n / 2 + 4000, what, rx);
    if (rx == null || rx.status != ST_OK) begin
      error($sformatf("%s: no good RX result", what));
      return;
    end
    wait_packet(packet, 8 * env.fft_n + 4000, what);
    if (packet == null) return;
    if (sfu_model_clip_count() != 0)
      error($sformatf("%s: %0d ADC codes clipped", what, sfu_model_clip_count()));

    // header
    header = packet.beats[0];
    if (packet.truncated || packet.beats.size() != env.fft_n / 2 + 1) begin
      error($sformatf(
            "%s: packet of %0d beats, truncated %0d", what, packet.beats.size(), packet.truncated));
      return;
    end
    if (header[7:0] != rx.tag || header[11:8] != rx.status || header[47:32] != env.fft_n)
      error($sformatf(
            "%s: header tag %0d status %0d N %0d, expected %0d %0d %0d",
            what,
            header[7:0],
            header[11:8],
            header[47:32],
            rx.tag,
            rx.status,
            env.fft_n
            ));
    if (header[24]) error($sformatf("%s: engine saturation flag set", what));
    exponent = $signed(header[20:16]);
    scale = 2.0 ** (exponent + 8);

    // grid sample 0 of the accumulation; no slips at 0 ppm
    kused = rx.value32[15:0];
    drift2 = $signed(rx.value32[31:16]);
    marker_symbol = (drift2 + kused - 1) / 2;
    b0_sys = wrap40(
        rx.stamp + rx_delay - longint'(marker_symbol) * env.fft_n * 64 - longint'(rx.value24));
    b0_phys = env.phys_of_sys(b0_sys);
    residue = b0_phys - 64 * ((b0_phys + 32) >>> 6);
    if (residue != 0) error($sformatf("%s: T(b0) is %0d units off the sample grid", what, residue));
    b0_phys = b0_phys - residue;

    // expected accumulator and its correlation with the zero-stuffed code
    acc_i   = new[env.fft_n];
    acc_q   = new[env.fft_n];
    offset  = (b0_phys / 64 - period_start) % env.fft_n;
    if (offset < 0) offset = offset + env.fft_n;
    for (int n = 0; n < env.fft_n; n++) begin
      acc_i[n] = kused * FrontEndGain * period_i[(offset+n)%env.fft_n];
      acc_q[n] = kused * FrontEndGain * period_q[(offset+n)%env.fft_n];
    end
    ref_i = new[env.fft_n];
    ref_q = new[env.fft_n];
    for (int t = 0; t < env.fft_n; t++) begin
      ref_i[t] = 0.0;
      ref_q[t] = 0.0;
      for (int k = 0; k < env.fft_n / 4; k++) begin
        int chip;
        chip = chip_value(k);
        if (chip != 0) begin
          ref_i[t] += chip * acc_i[(4*k+t)%env.fft_n];
          ref_q[t] += chip * acc_q[(4*k+t)%env.fft_n];
        end
      end
    end

    // streamed samples in CIR units
    meas_i = new[env.fft_n];
    meas_q = new[env.fft_n];
    for (int m = 0; m < env.fft_n / 2; m++) begin
      for (int h = 0; h < 2; h++) begin
        meas_i[2*m+h] = real'($signed(packet.beats[m+1][32*h+:16])) * scale;
        meas_q[2*m+h] = real'($signed(packet.beats[m+1][32*h+16+:16])) * scale;
      end
    end

    // expected and streamed CIR for offline study
    if ($value$plusargs("CIR_DUMP=%s", dump_prefix)) begin
      int fd;
      fd = $fopen($sformatf("%s%0d.txt", dump_prefix, multipath), "w");
      for (int t = 0; t < env.fft_n; t++)
      $fdisplay(fd, "%f %f %f %f", ref_i[t], ref_q[t], meas_i[t], meas_q[t]);
      $fclose(fd);
    end
    compare(what, rx, kused, exponent, ref_i, ref_q, meas_i, meas_q, packet);
  endtask

  // one complex gain fitted, then its magnitude, the residual and the peak checked
  function void compare(string what, sfu_result rx, int kused, int exponent, real ref_i[],
                        real ref_q[], real meas_i[], real meas_q[], sfu_cir_packet packet);
    real dot_i;
    real dot_q;
    real ref_energy;
    real gain_i;
    real gain_q;
    real gain_mag;
    real signal_energy;
    real error_energy;
    real rounding_energy;
    real sqnr_db;
    real bound_db;
    real err_i;
    real err_q;
    real power;
    real peak_power;
    int  peak_index;
    int  path_index;
    int  distance;
    dot_i = 0.0;
    dot_q = 0.0;
    ref_energy = 0.0;
    for (int t = 0; t < env.fft_n; t++) begin
      dot_i += ref_i[t] * meas_i[t] + ref_q[t] * meas_q[t];
      dot_q += ref_i[t] * meas_q[t] - ref_q[t] * meas_i[t];
      ref_energy += ref_i[t] * ref_i[t] + ref_q[t] * ref_q[t];
    end
    gain_i = dot_i / ref_energy;
    gain_q = dot_q / ref_energy;
    gain_mag = $sqrt(gain_i * gain_i + gain_q * gain_q);

    signal_energy = 0.0;
    error_energy = 0.0;
    peak_power = -1.0;
    peak_index = 0;
    for (int t = 0; t < env.fft_n; t++) begin
      err_i = meas_i[t] - (gain_i * ref_i[t] - gain_q * ref_q[t]);
      err_q = meas_q[t] - (gain_i * ref_q[t] + gain_q * ref_i[t]);
      error_energy += err_i * err_i + err_q * err_q;
      power = meas_i[t] * meas_i[t] + meas_q[t] * meas_q[t];
      signal_energy += power;
      if (power > peak_power) begin
        peak_power = power;
        peak_index = t;
      end
    end
    sqnr_db = 10.0 * $log10(signal_energy / ((error_energy > 0.0) ? error_energy : 1.0e-30));

    // the stream's own rounding, 1/12 LSB squared per component, sets the best case
    rounding_energy = env.fft_n / 6.0 * (2.0 ** (2 * (exponent + 8)));
    bound_db = 10.0 * $log10(signal_energy / rounding_energy);
    $display("%s: signal %.1f LSB2, noise %.4f LSB2 per sample", what, sfu_model_signal_power(),
             sfu_model_noise_power());
    $display(
        "%s: Kused %0d, E %0d, gain %.4f at %.3f rad, SQNR %.1f dB (stream rounding alone %.1f dB)",
        what, kused, exponent, gain_mag, $atan2(gain_q, gain_i), sqnr_db, bound_db);

    // Without noise the reference matches the ADC codes exactly, so only the engine's rounding
    // and tiny carrier-loop steps remain, which we allow up to twice the stream's own rounding.
    if (snr_db >= 150.0) begin
      gain_tolerance = 0.005;
      min_sqnr_db = bound_db - 3.0;
    end
    if (gain_mag < 1.0 - gain_tolerance || gain_mag > 1.0 + gain_tolerance)
      error($sformatf(
            "%s: fitted CIR gain %.4f, expected 1 within %.2f", what, gain_mag, gain_tolerance));
    if (sqnr_db < min_sqnr_db) begin
      error($sformatf(
            "%s: CIR SQNR %.1f dB against the model, below %.1f dB", what, sqnr_db, min_sqnr_db));
      report_orders(what, ref_i, ref_q, packet);
    end

    path_index = (rx.value24 + 32) / 64;
    distance   = (peak_index - path_index + env.fft_n) % env.fft_n;
    if (distance > env.fft_n / 2) distance = env.fft_n - distance;
    if (distance > 1)
      error($sformatf(
            "%s: CIR peak at sample %0d, first path at %0d/64", what, peak_index, rx.value24));
  endfunction

  // on a mismatch, name the lane and I/Q order that fits best
  function void report_orders(string what, real ref_i[], real ref_q[], sfu_cir_packet packet);
    real best_sqnr;
    int  best_order;
    for (int order = 0; order < 4; order++) begin
      real dot_i;
      real dot_q;
      real ref_energy;
      real meas_energy;
      real fit_energy;
      real x_i;
      real x_q;
      int  lane;
      int  low;
      dot_i = 0.0;
      dot_q = 0.0;
      ref_energy = 0.0;
      meas_energy = 0.0;
      for (int t = 0; t < env.fft_n; t++) begin
        lane = order[0] ? 1 - t % 2 : t % 2;
        low  = order[1] ? 16 : 0;
        x_i  = real'($signed(packet.beats[t/2+1][32*lane+low+:16]));
        x_q  = real'($signed(packet.beats[t/2+1][32*lane+16-low+:16]));
        dot_i += ref_i[t] * x_i + ref_q[t] * x_q;
        dot_q += ref_i[t] * x_q - ref_q[t] * x_i;
        ref_energy += ref_i[t] * ref_i[t] + ref_q[t] * ref_q[t];
        meas_energy += x_i * x_i + x_q * x_q;
      end
      fit_energy = (dot_i * dot_i + dot_q * dot_q) / ref_energy;
      if (order == 0 || 10.0 * $log10(
              fit_energy / (meas_energy - fit_energy + 1.0e-30)
          ) > best_sqnr) begin
        best_sqnr  = 10.0 * $log10(fit_energy / (meas_energy - fit_energy + 1.0e-30));
        best_order = order;
      end
    end
    $display("%s: best fit with lanes %s and I/Q %s, SQNR %.1f dB", what,
             best_order[0] ? "swapped" : "in order", best_order[1] ? "swapped" : "in order",
             best_sqnr);
  endfunction

  task watch_cfo(string what, int max_cycles);
    bit [31:0] word;
    int results;
    longint start;
    results = env.rx_result_cycles.size();
    start = env.vclk.cycle;
    cfo_low = 0;
    cfo_high = 0;
    while (env.rx_result_cycles.size() == results && env.vclk.cycle - start < max_cycles) begin
      env.read_reg(REG_RX_CFO, word);
      if ($signed(word) < cfo_low) cfo_low = $signed(word);
      if ($signed(word) > cfo_high) cfo_high = $signed(word);
      env.wait_cycles(32);
    end
    $display("%s: RX_CFO from %0d to %0d", what, cfo_low, cfo_high);
  endtask

  task wait_packet(output sfu_cir_packet packet, input int max_cycles, input string what);
    packet = null;
    for (int i = 0; i < max_cycles && env.axis.packets.size() == 0; i++) @(env.vclk.cb);
    if (env.axis.packets.size() == 0) error($sformatf("%s: no CIR packet", what));
    else packet = env.axis.packets.pop_front();
  endtask
endclass
