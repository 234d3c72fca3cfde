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

  function new(sfu_env env, string name = "cir_model");
    super.new(name, env);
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
    check_packet_model(what, rx, packet, multipath);
  endtask

  // A whole packet against the correlation of the period that record_period() took from the
  // model for the frame of the RX result rx.
  task check_packet_model(string what, sfu_result rx, sfu_cir_packet packet, bit multipath);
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

// The code guard across the hand-overs of a captured frame after RX_ENABLE is cleared. A
// CODE_COMMIT, and in other frames a CODE word write, is placed one per frame with its access
// phase in each cycle around the engine's hand-over to the detector, from before the detector's
// end to after the first beat of the CIR packet, and at the packet's last beat. Each must be
// refused with PSLVERR, the packet must be whole and equal to the model's CIR, and the code and
// its spectrum must be unchanged.
//
// The window is found once per run from the ports. A is the cycle in which the frame's marker
// reaches the ADC port, which the channel model gives before the frame, and V the cycle in which
// the packet's header beat is first offered, which the stream port shows. A first frame polls
// STATUS back to back from A (a read every other cycle) to find the engine, and every later frame
// clears RX_ENABLE at the same cycle after A, in the engine. Further frames poll STATUS back to
// back from there on alternate cycles, and their reads, counted from each frame's own V, give
// STATUS in every cycle: the engine's end E (the first cycle after STATUS[4] with it low), the
// detector's run from S to its end D (the first cycle after STATUS[6] with it low) and the
// readout (STATUS[7]); the stream port gives the last beat L with TREADY held high.
//
// The acquisition's alignment, and with it every later hand-over, moves by a cycle with the
// phase of the frame against the cycle count modulo one symbol, so every frame is started at
// the same phase (+FRAME_PERIOD, N/2 cycles by default). A placement is aimed from A with the V
// of the first frame and then counted from its own frame's V; one that lands elsewhere is
// counted there and repeated with a V seen before, up to eight frames, until each cycle of the
// window has been covered by each of the two writes.
class sfu_test_code_guard_handover extends sfu_test_cir_model;
  bit [31:0] original;
  bit [11:0] guard_addr;
  int margin;
  int frame_period;

  // edge to access cycle of a transfer started by access_in()
  longint apb_lead;

  // from A: the cycle of the CTRL write, the first beats seen
  longint ctrl_offset;
  longint beat_offsets[$];

  // from V: STATUS in each cycle and the hand-overs
  bit [31:0] status_at[longint];
  longint eng_end;
  longint det_start;
  longint det_end;
  longint readout_rise;
  longint readout_last;
  longint last_beat;
  bit calibrated;

  // cycles in which a header beat is first offered
  longint header_cycles[$];

  // cycles from V covered by a refused or accepted placement, per kind (0 write, 1 commit)
  bit covered[2][longint];
  int placements;
  int refusals;

  function new(sfu_env env);
    super.new(env, "code_guard_handover");
    acc_symbols = 2;
    reply_symbols = 24;
    calibrated = 0;
    placements = 0;
    refusals = 0;
    if (!$value$plusargs("WINDOW_MARGIN=%d", margin)) margin = 4;
    if (!$value$plusargs("FRAME_PERIOD=%d", frame_period)) frame_period = env.fft_n / 2;
  endfunction

  virtual task body();
    bit in_window[longint];
    longint first_lo;
    longint first_hi;
    longint second_hi;
    longint guess;
    int ready;
    int attempts;
    setup_anchor(0, 0);
    env.set_antenna_delays(96, 0);
    rx_delay = 96;

    // DC removal bypassed, so the front end is exactly 4 times the ADC code
    env.write_reg(REG_FE_CFG, 32'h0000_4000);
    env.setup_channel(snr_db, 3.0, 0.0, {$urandom(), $urandom()} & TIME_MASK, amplitude);
    guard_addr = REG_CODE_BASE + 12'(4 * (env.fft_n / 64 - 1));
    env.read_reg(guard_addr, original);
    fork
      watch_headers();
    join_none
    calibrate_apb();
    calibrate();
    if (!calibrated) return;

    // engine to detector, detector to readout and first beat, last beat
    first_lo  = min(eng_end, det_start) - margin;
    first_hi  = max(eng_end, det_start) + margin;
    second_hi = max(readout_rise, 0) + margin;
    for (longint t = first_lo; t <= first_hi; t++) in_window[t] = 1;
    for (longint t = det_end - margin; t <= second_hi; t++) in_window[t] = 1;
    for (longint t = last_beat - 2; t <= last_beat; t++) in_window[t] = 1;
    $display("placements at E%s to E%s, D%s to D%s and L-2 to L+0", off(first_lo - eng_end), off(
             first_hi - eng_end), off(-margin), off(second_hi - det_end));

    foreach (in_window[t]) begin
      for (int kind = 1; kind >= 0; kind--) begin
        ready = (t > last_beat - 3) ? 100 : 70;
        for (attempts = 0; attempts < 8; attempts++) begin
          if (is_covered(kind, t)) break;
          guess = (attempts == 0) ? beat_offsets[0] :
              beat_offsets[$urandom_range(0, beat_offsets.size()-1)];
          place(t, kind, ready, guess);
        end
        if (!is_covered(kind, t)) not_placed(kind, t, attempts);
      end
    end
    $display("%0d placements, %0d refused with PSLVERR", placements, refusals);

    // both accepted once the guard clears, and the old code still gives the frame's CIR
    env.axis.ready_percent = 70;
    guard_clear("guard clear after the placements");
    plain_frame("frame after the placements");
  endtask

  function bit is_covered(int kind, longint rel);
    return covered[kind].exists(rel);
  endfunction

  function void not_placed(int kind, longint rel, int attempts);
    string at;
    at = where(rel);
    error($sformatf(
          "%s with its access in %s: not placed in %0d frames",
          kind ? "CODE_COMMIT" : "CODE write",
          at,
          attempts
          ));
  endfunction

  function longint min(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  function longint max(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  // a signed offset with its sign
  function string off(longint value);
    return (value < 0) ? $sformatf("%0d", value) : $sformatf("+%0d", value);
  endfunction

  // a cycle counted from V, named after the nearest hand-over
  function string where(longint rel);
    if (rel >= last_beat - 8) return $sformatf("L%s", off(rel - last_beat));
    if (rel >= det_end - 2 * margin) return $sformatf("D%s", off(rel - det_end));
    return $sformatf("E%s", off(rel - eng_end));
  endfunction

  // ----------------------------------------------------------------------------------------
  // timing

  task calibrate_apb();
    bit [31:0] data;
    longint edge_cycle;
    @(env.vclk.cb);
    edge_cycle = env.vclk.cb.cycle;
    env.read_reg(REG_ID, data);
    apb_lead = env.apb.last_access_cycle - edge_cycle;
  endtask

  // a transfer whose access phase is in cycle target, its setup phase in target - 1
  task access_in(longint target, bit write, bit [11:0] addr, bit [31:0] data,
                 output bit [31:0] rdata, output bit err, output bit on_time);
    do @(env.vclk.cb); while (env.vclk.cb.cycle + apb_lead < target);
    on_time = (env.vclk.cb.cycle + apb_lead == target);
    env.apb.access(write, addr, data, 4'hF, rdata, err);
    if (env.apb.last_access_cycle != target) on_time = 0;
  endtask

  task watch_headers();
    bit offered;
    offered = 0;
    forever begin
      @(env.vaxis.cb);
      if (env.vclk.cb.rst_n === 1'b1 && env.vaxis.cb.tvalid === 1'b1 &&
          env.vaxis.cb.tuser[0] === 1'b1) begin
        if (!offered) header_cycles.push_back(env.vclk.cb.cycle);
        offered = 1;
      end else offered = 0;
    end
  endtask

  // a captured frame with the receiver on; returns A
  task start_frame(output longint arrival);
    if (env.axis.packets.size() != 0) begin
      error($sformatf("%0d CIR packets left over from the last frame", env.axis.packets.size()));
      env.axis.packets.delete();
    end
    env.write_reg(REG_IRQ_STATUS, 1 << IRQ_SPECTRUM_BIT);
    env.set_rx_enable(1, 1);
    if (frame_period > 0) while (env.vclk.cycle % frame_period != 0) @(env.vclk.cb);
    schedule_frame(reply_symbols, 2);
    record_period();
    arrival = longint'($floor(sfu_model_arrival_phys() / 128.0));
  endtask

  // RX result and packet of a frame, the packet against the model; returns V and L from A
  task finish_frame(string what, longint arrival, int headers, output longint first,
                    output longint last);
    sfu_result rx;
    sfu_cir_packet packet;
    first = -1;
    last  = -1;
    receive(0.0, (reply_symbols + 10) * env.fft_n / 2 + 4000, what, rx);
    if (rx == null || rx.status != ST_OK) begin
      error($sformatf("%s: no good RX result", what));

      // a packet that comes all the same is dropped, so that the next frame finds its own
      for (int i = 0; i < 8 * env.fft_n + 4000 && env.axis.packets.size() == 0; i++) @(env.vclk.cb);
      env.axis.packets.delete();
      return;
    end
    wait_packet(packet, 8 * env.fft_n + 4000, what);
    if (packet == null) return;
    if (header_cycles.size() != headers + 1)
      error($sformatf("%s: %0d header beats offered", what, header_cycles.size() - headers));
    else first = header_cycles[headers] - arrival;
    last = packet.end_cycle - arrival;
    check_packet_model(what, rx, packet, 0);
  endtask

  function void note_beat(longint first);
    foreach (beat_offsets[i]) if (beat_offsets[i] == first) return;
    beat_offsets.push_back(first);
  endfunction

  // ----------------------------------------------------------------------------------------
  // calibration

  task calibrate();
    longint arrival;
    longint samples[$];
    bit [31:0] values[$];
    longint engine_first;
    longint first;
    longint last;
    longint key;
    longint lo;
    longint hi;
    bit [31:0] data;
    bit [31:0] last_value;
    string at;
    string from_arrival;
    bit err;
    bit on_time;
    bit seen_engine;
    bit parities[2];
    int headers;
    int frames;

    // coarse: STATUS every other cycle from A, RX_ENABLE cleared once the engine shows
    env.axis.ready_percent = 70;
    headers = header_cycles.size();
    start_frame(arrival);
    access_in(arrival, 0, REG_STATUS, 0, data, err, on_time);
    seen_engine = data[STATUS_FFT_BUSY_BIT];
    while (!seen_engine && env.vclk.cycle - arrival < 8 * env.fft_n + 4000) begin
      env.read_reg(REG_STATUS, data);
      seen_engine = data[STATUS_FFT_BUSY_BIT];
    end
    if (!seen_engine) begin
      error("calibration: the engine never showed in STATUS[4]");
      return;
    end
    engine_first = env.apb.last_access_cycle - arrival;
    env.set_rx_enable(0, 1);
    poll_readout(arrival, samples, values);
    finish_frame("calibration frame polled from A", arrival, headers, first, last);
    if (first < 0) return;
    note_beat(first);
    ctrl_offset = engine_first + 4;
    $display("calibration: engine first seen at A%s, first beat at A%s", off(engine_first), off(
             first));

    // fine: RX_ENABLE cleared at A + ctrl_offset, STATUS on alternate cycles, TREADY high
    env.axis.ready_percent = 100;
    last_beat = -1;
    parities = '{0, 0};
    frames = 0;
    while (!(parities[0] && parities[1]) && frames < 8) begin
      samples.delete();
      values.delete();
      headers = header_cycles.size();
      start_frame(arrival);
      access_in(arrival + ctrl_offset, 1, REG_CTRL, 32'h2, data, err, on_time);
      if (err || !on_time) error($sformatf("calibration: CTRL write not at A%s", off(ctrl_offset)));
      access_in(arrival + ctrl_offset + 4 + frames % 2, 0, REG_STATUS, 0, data, err, on_time);
      if (!on_time) error("calibration: first STATUS read not in its cycle");
      samples.push_back(env.apb.last_access_cycle - arrival);
      values.push_back(data);
      poll_readout(arrival, samples, values);
      finish_frame($sformatf("calibration frame %0d", frames), arrival, headers, first, last);
      frames++;
      if (first < 0) return;
      note_beat(first);
      if (last_beat >= 0 && last - first != last_beat)
        error($sformatf(
              "calibration: last beat %0d cycles after the first, %0d in an earlier frame",
              last - first,
              last_beat
              ));
      last_beat = last - first;
      parities[(samples[0]-first)&1] = 1;
      foreach (samples[i]) begin
        key = samples[i] - first;
        at  = off(key);
        if (status_at.exists(key) && status_at[key] != values[i])
          error($sformatf(
                "calibration: STATUS 0x%03h at V%s, 0x%03h in an earlier frame",
                values[i][11:0],
                at,
                status_at[key][11:0]
                ));
        status_at[key] = values[i];
      end
    end
    if (!(parities[0] && parities[1])) begin
      error($sformatf("calibration: STATUS not seen in every cycle after %0d frames", frames));
      return;
    end

    // the hand-overs, counted from V
    eng_end = -1000000;
    det_start = 1000000;
    det_end = -1000000;
    readout_rise = 1000000;
    readout_last = -1000000;
    foreach (status_at[t]) begin
      if (status_at[t][STATUS_FFT_BUSY_BIT]) eng_end = t + 1;
      if (status_at[t][STATUS_FPD_BUSY_BIT]) begin
        if (t < det_start) det_start = t;
        det_end = t + 1;
      end
      if (status_at[t][STATUS_READOUT_BUSY_BIT]) begin
        if (t < readout_rise) readout_rise = t;
        readout_last = t;
      end
    end
    if (eng_end < -100000 || det_end < -100000 || readout_last < -100000) begin
      error("calibration: the engine, the detector or the readout not seen in STATUS");
      return;
    end
    lo = eng_end - 2 * margin;
    hi = readout_last + 1;
    for (longint t = lo; t <= hi; t++)
      if (!status_at.exists(t)) begin
        error($sformatf("calibration: no STATUS read at V%s", off(t)));
        return;
      end
    last_value = '1;
    foreach (status_at[t]) begin
      at = off(t);
      from_arrival = off(t + beat_offsets[0]);
      if (status_at[t][11:0] != last_value[11:0])
        $display("calibration: STATUS 0x%03h from A%s (V%s)", status_at[t][11:0], from_arrival, at);
      last_value = status_at[t];
    end
    $display("calibration: RX_ENABLE cleared at A%s, first beat at A%s (V)", off(ctrl_offset), off(
             beat_offsets[0]));
    $display("calibration: E = V%s, S = V%s, D = V%s, STATUS[7] from V%s to V%s, L = V%s", off(
             eng_end), off(det_start), off(det_end), off(readout_rise), off(readout_last), off(
             last_beat));

    // the code guard bit from the engine to the readout's end
    foreach (status_at[t]) begin
      at = where(t);
      if (t >= lo && t <= readout_last && !status_at[t][STATUS_CODE_GUARD_BIT])
        error($sformatf(
              "STATUS 0x%03h in %s (V%s): code guard bit low with the frame in the block",
              status_at[t][11:0],
              at,
              off(
                  t
              )
              ));
    end
    if (min(eng_end, det_start) - margin + beat_offsets[0] < ctrl_offset + 4) begin
      error($sformatf(
            "calibration: the engine ends at V%s, too close to its start at A%s",
            off(
                eng_end
            ),
            off(
                engine_first
            )
            ));
      return;
    end
    calibrated = 1;
  endtask

  // STATUS back to back until the readout has been seen and has ended
  task poll_readout(longint arrival, ref longint samples[$], ref bit [31:0] values[$]);
    bit [31:0] data;
    bit seen;
    seen = 0;
    while (env.vclk.cycle - arrival < 16 * env.fft_n + 8000) begin
      env.read_reg(REG_STATUS, data);
      samples.push_back(env.apb.last_access_cycle - arrival);
      values.push_back(data);
      if (data[STATUS_READOUT_BUSY_BIT]) seen = 1;
      else if (seen) return;
    end
    error("calibration: the readout was not seen to end");
  endtask

  // ----------------------------------------------------------------------------------------
  // placements

  // one placement aimed at cycle rel from V, with V guessed at A + guess
  task place(longint rel, bit commit, int ready_percent, longint guess);
    longint arrival;
    longint access;
    longint first;
    longint last;
    longint hit;
    int headers;
    bit [31:0] data;
    bit err;
    bit on_time;
    string kind;
    string what;
    string setup_at;
    string access_at;
    kind = commit ? "CODE_COMMIT" : "CODE write";
    env.axis.ready_percent = ready_percent;
    headers = header_cycles.size();
    start_frame(arrival);
    access_in(arrival + ctrl_offset, 1, REG_CTRL, 32'h2, data, err, on_time);
    if (err || !on_time) error($sformatf("%s: CTRL write not at A%s", kind, off(ctrl_offset)));
    if (commit) access_in(arrival + guess + rel, 1, REG_CODE_COMMIT, 32'h1, data, err, on_time);
    else access_in(arrival + guess + rel, 1, guard_addr, ~original, data, err, on_time);
    access = env.apb.last_access_cycle - arrival;
    if (!on_time)
      error($sformatf("%s aimed at A%s came at A%s", kind, off(guess + rel), off(access)));
    placements++;
    what = $sformatf("%s at A%s", kind, off(access));
    finish_frame(what, arrival, headers, first, last);
    if (first < 0) begin
      access_at = where(rel);
      error($sformatf("%s: no header beat to place it by, counted at %s", what, access_at));
      if (!err) error($sformatf("%s: completed without PSLVERR", what));
      covered[commit][rel] = 1;
      check_unchanged(what);
      return;
    end
    note_beat(first);
    hit = access - first;
    setup_at = where(hit - 1);
    access_at = where(hit);
    what = $sformatf(
        "%s with setup in %s and access in %s (A%s, first beat at A%s)",
        kind,
        setup_at,
        access_at,
        off(
            access
        ),
        off(
            first
        )
    );
    if (!err) error($sformatf("%s: completed without PSLVERR", what));
    else refusals++;
    $display("%s: %s", what, err ? "refused" : "accepted");
    covered[commit][hit] = 1;
    if (ready_percent == 100 && last - first != last_beat)
      error($sformatf(
            "%s: last beat at V%s, calibrated at V%s", what, off(last - first), off(last_beat)));
    check_unchanged(what);
  endtask

  // no spectrum started and the code as loaded; anything changed is put back
  task check_unchanged(string what);
    bit [31:0] status;
    bit [31:0] irq_status;
    bit [31:0] word;
    bit [31:0] expected;
    bit changed;
    bit spectrum;
    env.read_reg(REG_STATUS, status);
    env.read_reg(REG_IRQ_STATUS, irq_status);
    spectrum = status[STATUS_SPECTRUM_BUSY_BIT] || irq_status[IRQ_SPECTRUM_BIT];
    if (spectrum)
      error($sformatf(
            "%s: code spectrum started (STATUS 0x%03h, IRQ_STATUS 0x%02h)",
            what,
            status[11:0],
            irq_status[6:0]
            ));
    changed = 0;
    for (int w = 0; w < env.fft_n / 64; w++) begin
      for (int i = 0; i < 16; i++) expected[2*i+:2] = env.code_chips[16*w+i];
      env.read_reg(REG_CODE_BASE + 12'(4 * w), word);
      if (word != expected) begin
        error($sformatf("%s: code word %0d reads 0x%08h, loaded 0x%08h", what, w, word, expected));
        changed = 1;
      end
    end
    if (changed) begin
      env.wait_status_clear(1 << STATUS_CODE_GUARD_BIT, 20000, "code guard");
      env.write_reg(guard_addr, original);
      env.write_reg(REG_CODE_COMMIT, 32'h1);
    end
    if (changed || spectrum) begin
      env.wait_status_clear(1 << STATUS_SPECTRUM_BUSY_BIT, 20000, "code spectrum");
      env.write_reg(REG_IRQ_STATUS, 1 << IRQ_SPECTRUM_BIT);
    end
  endtask

  // accepted code write and commit
  task guard_clear(string what);
    bit err;
    env.set_rx_enable(0, 0);
    env.wait_status_clear(1 << STATUS_CODE_GUARD_BIT, 20000, what);
    env.apb.write(guard_addr, ~original, err);
    if (err) error($sformatf("%s: code write gave PSLVERR", what));
    check_reg(guard_addr, ~original, '1, {what, ": code written"});
    env.apb.write(guard_addr, original, err);
    if (err) error($sformatf("%s: code restore gave PSLVERR", what));
    env.write_reg(REG_IRQ_STATUS, 1 << IRQ_SPECTRUM_BIT);
    env.apb.write(REG_CODE_COMMIT, 32'h1, err);
    if (err) error($sformatf("%s: code commit gave PSLVERR", what));
    env.wait_status_clear(1 << STATUS_SPECTRUM_BUSY_BIT, 20000, "code spectrum");
    check_reg(REG_IRQ_STATUS, 1 << IRQ_SPECTRUM_BIT, 1 << IRQ_SPECTRUM_BIT, {
              what, ": spectrum-ready interrupt after the commit"});
    env.write_reg(REG_IRQ_STATUS, 1 << IRQ_SPECTRUM_BIT);
  endtask

  task plain_frame(string what);
    longint arrival;
    longint first;
    longint last;
    int headers;
    headers = header_cycles.size();
    start_frame(arrival);
    finish_frame(what, arrival, headers, first, last);
    env.set_rx_enable(0, 0);
  endtask
endclass
