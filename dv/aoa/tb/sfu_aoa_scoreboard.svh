// Checks every popped entry against the reference model and the channel's truth

class sfu_aoa_scoreboard;
  int fft_n;
  int window;
  sfu_aoa_coverage coverage;

  int errors;
  int matched;
  int truth_checked;
  int false_starts;

  // the last checked entry came from a false start
  bit last_stray;

  // settings mirrored into the model
  int dc_shift;
  int span_lo;
  int span_hi;
  int offset;

  // an irq edge whose IRQ_STATUS the push monitor has not read yet
  bit irq_pending;

  // frames awaiting their push, and pushed frames awaiting their pop
  sfu_aoa_expect awaiting_push[$];
  sfu_aoa_expect awaiting_pop[$];
  sfu_aoa_expect done[$];
  bit [7:0] next_tag;

  // Statuses of entries that may come with no frame expecting them, for tests whose frames
  // may or may not pass detection; 0 allows none.
  int loose_mask;


  // calibration as the model runs it; with DC removal on, the widest raw-phase bound of
  // the frames it counted
  bit cal_running;
  int cal_slack;

  // The code as loaded and antenna A's noiseless samples of frames on air, by phys time
  // over 64, for the expected drift.
  int code_chips[];
  real clean_re[longint];
  real clean_im[longint];
  localparam real DRIFT_SIGMAS = 6.0;

  // worst figures of the run
  int max_latency;
  real max_angle_error;

  function new(int fft_n, int window, sfu_aoa_coverage coverage);
    this.fft_n = fft_n;
    this.window = window;
    this.coverage = coverage;
    errors = 0;
    matched = 0;
    truth_checked = 0;
    false_starts = 0;
    max_latency = -1;
    max_angle_error = 0.0;
    code_chips = new[fft_n / 4];
    reset();
  endfunction

  // state after rst_n
  function void reset();
    awaiting_push.delete();
    awaiting_pop.delete();
    next_tag = 0;
    dc_shift = 10;
    span_lo = -32768;
    span_hi = 32767;
    offset = 0;
    cal_running = 0;
    loose_mask = 0;
  endfunction

  function sfu_aoa_expect loose_item();
    sfu_aoa_expect item;
    item = new("entry of an undetermined frame", loose_mask);
    item.offset = offset;
    return item;
  endfunction

  function void forget(sfu_aoa_expect item);
    foreach (awaiting_push[i])
    if (awaiting_push[i] == item) begin
      awaiting_push.delete(i);
      return;
    end
  endfunction

  function void error(string message);
    errors++;
    $error("%s", message);
  endfunction

  function void add(sfu_aoa_expect item);
    awaiting_push.push_back(item);
    if (item.truth) keep_clean_samples(item);
  endfunction

  // The channel model drops a frame once it has ended, so we take its samples while it is
  // scheduled, over the first symbols of the preamble, which hold detection and the
  // estimate. They replace older ones, which may lack this frame.
  function void keep_clean_samples(sfu_aoa_expect item);
    real symbol_phys;
    longint first;
    longint count;
    int symbols;
    symbol_phys = real'(fft_n) * 64.0 / (1.0 + item.ppm * 1.0e-6);
    symbols = item.det_symbols + item.estimate_symbols + 24;
    if (symbols > item.preamble + 1) symbols = item.preamble + 1;
    first = longint'($floor((item.marker_end_phys - (item.preamble + 1) * symbol_phys) / 64.0)) - 8;
    count = longint'(symbols) * fft_n + 16;
    for (longint n = first; n < first + count; n++) begin
      real re;
      real im;
      sfu_model_signal(64.0 * real'(n), re, im);
      clean_re[n] = 4.0 * re;
      clean_im[n] = 4.0 * im;
    end
  endfunction

  // entries removed by a FIFO flush
  function void flushed();
    while (awaiting_pop.size() > 0) done.push_back(awaiting_pop.pop_front());
  endfunction

  // a flush that kept the entry pushed in its own cycle
  function void flushed_except(sfu_aoa_expect kept);
    sfu_aoa_expect item;
    while (awaiting_pop.size() > 0) begin
      item = awaiting_pop.pop_front();
      if (item == kept) begin
        awaiting_pop.push_front(item);
        return;
      end
      done.push_back(item);
    end
  endfunction

  // frames that never reach the FIFO, such as those cut by a flush or a reset
  function void forget_pending();
    awaiting_push.delete();
    awaiting_pop.delete();
  endfunction

  // Detection can fire on noise, or on a sidelobe of a preamble's first partial symbol, at a
  // chip phase away from the path. Lock is then lost within two symbols and the search starts
  // again on the frame. So a frame that must end without an error may be preceded by one
  // LOST_LOCK, pushed within M + 4 symbols of the frame's start, and it then sums fewer
  // symbols. A loss of lock later in the preamble is still an error.
  function bit false_start_ahead(sfu_aoa_expect frame, longint irq_cycle);
    int errors_mask;
    real push_phys;
    errors_mask = (1 << AOA_LOST_LOCK) | (1 << AOA_MARKER_TIMEOUT) | (1 << AOA_SHORT_PREAMBLE) |
        (1 << AOA_ABORTED);
    if (frame.false_start || frame.marker_end_phys <= 0.0) return 0;
    if ((frame.status_mask & errors_mask) != 0) return 0;
    push_phys = real'(irq_cycle) * 128.0;
    return push_phys < frame.marker_end_phys &&
        push_phys < frame.start_phys + real'((frame.det_symbols + 4) * fft_n) * 64.0;
  endfunction

  function sfu_aoa_expect false_start_item(sfu_aoa_expect frame, longint irq_cycle);
    sfu_aoa_expect item;
    int lost;
    item = new({"false start ahead of ", frame.what}, 1 << AOA_LOST_LOCK);
    item.offset = frame.offset;
    item.stray = 1;
    lost = int'($ceil((real'(irq_cycle) * 128.0 - frame.start_phys) / (real'(fft_n) * 64.0)));
    if (lost < 0) lost = 0;
    frame.lost_symbols += lost + 1;
    frame.false_start = 1;
    false_starts++;
    return item;
  endfunction

  // a push seen at the irq port, kept or dropped
  function void pushed(longint irq_cycle, bit dropped, longint push_time);
    sfu_aoa_expect item;
    int end_cycle;
    if (awaiting_push.size() == 0 && loose_mask != 0) awaiting_push.push_back(loose_item());
    if (awaiting_push.size() > 0 && false_start_ahead(awaiting_push[0], irq_cycle))
      awaiting_push.push_front(false_start_item(awaiting_push[0], irq_cycle));
    if (awaiting_push.size() == 0) begin
      error($sformatf("a result was %s in cycle %0d with no frame on air",
                      dropped ? "dropped" : "pushed", irq_cycle));
      return;
    end
    item = awaiting_push.pop_front();
    $display("[%0t] %s in cycle %0d: %s", $time, dropped ? "dropped" : "pushed", irq_cycle - 1,
             item.what);
    item.push_cycle = irq_cycle;
    item.push_time = push_time;
    item.dropped = dropped;
    item.tag = next_tag;
    next_tag++;
    if (item.marker_end_phys > 0.0) begin
      end_cycle = int'($floor((item.marker_end_phys - 64.0) / 128.0));
      item.latency = int'(irq_cycle - end_cycle);
    end
    if (dropped) done.push_back(item);
    else awaiting_pop.push_back(item);
  endfunction

  function sfu_aoa_expect next_popped();
    sfu_aoa_expect item;
    if (awaiting_pop.size() > 0) return awaiting_pop.pop_front();
    if (awaiting_push.size() == 0 && loose_mask != 0) awaiting_push.push_back(loose_item());
    if (awaiting_push.size() == 0) return null;

    // no push was seen for it, so the tag is assigned here
    item = awaiting_push.pop_front();
    item.tag = next_tag;
    next_tag++;
    return item;
  endfunction

  // one popped entry
  function void check(sfu_aoa_entry entry);
    sfu_aoa_expect item;
    int errors_before;
    errors_before = errors;
    coverage.sample_entry(entry, span_lo, span_hi);
    last_stray = 0;
    item = next_popped();
    if (item == null) begin
      error($sformatf("unexpected entry %s", entry.sprint()));
      return;
    end
    item.entry = entry;
    last_stray = item.stray;
    done.push_back(item);
    if (entry.tag() != item.tag)
      error($sformatf("%s: tag %0d, expected %0d", item.what, entry.tag(), item.tag));
    if (!item.allows(entry.status()))
      error($sformatf("%s: status %s, expected one of 0x%03h: %s", item.what,
                      aoa_status_name(entry.status()), item.status_mask, entry.sprint()));
    for (int w = 0; w < AOA_WORDS; w++)
    if (entry.unused_bits(w) != 0)
      error($sformatf("%s: unused bits of word %0d read 0x%08h", item.what, w, entry.unused_bits(w)
            ));

    if (entry.is_error()) begin
      check_error_entry(item, entry);
      cal_frame(entry.status(), 0, 0);
    end else begin
      check_model(item, entry);
      if (item.truth) check_truth(item, entry);
    end
    if (item.latency >= 0 && !entry.is_error()) check_latency(item);
    if (errors == errors_before) matched++;
  endfunction

  // codes 5 to 8 carry the status and the tag alone
  function void check_error_entry(sfu_aoa_expect item, sfu_aoa_entry entry);
    bit [31:0] rest;
    rest = entry.words[0] & ~32'h0000_FF0F;
    for (int w = 1; w < AOA_WORDS; w++) rest |= entry.words[w];
    if (rest != 0)
      error($sformatf("%s: %s entry carries more than its status and tag: %s", item.what,
                      aoa_status_name(entry.status()), words_text(entry)));
  endfunction

  static function string words_text(sfu_aoa_entry entry);
    string text;
    text = "";
    for (int w = 0; w < AOA_WORDS; w++) text = {text, $sformatf(" %08h", entry.words[w])};
    return text;
  endfunction

  // The model recomputes the frame from its base, S, d and s_e, which acquisition chose.
  function void check_model(sfu_aoa_expect item, sfu_aoa_entry entry);
    int code;
    sfu_aoa_entry want;

    // the DC estimate runs again from this frame's push, for the frames after it
    if (item.push_time >= 0) sfu_aoa_ref_set_push_time(item.push_time);
    sfu_aoa_ref_set_offset(item.offset);
    code = sfu_aoa_ref_frame(entry.base_time(), entry.periods(), entry.drift(), entry.slip_start());
    if (code != AOA_REF_DONE) begin
      error($sformatf("%s: the model could not compute the frame (code %0d): %s", item.what, code,
                      entry.sprint()));
      return;
    end
    want = new();
    for (int w = 0; w < AOA_WORDS; w++) want.words[w] = sfu_aoa_ref_word(w);
    want.words[0][15:8] = entry.tag();

    if (dc_shift == 0) begin
      if (want.words != entry.words)
        error($sformatf("%s: fields%s differ from the model\n  got  %s\n  want %s", item.what,
                        entry.diff(want), entry.sprint(), want.sprint()));
    end else begin
      check_tolerance(item, entry, want);
    end
    cal_frame(entry.status(), int'(sfu_aoa_ref_field(AOA_REF_F_X)),
              int'(sfu_aoa_ref_field(AOA_REF_F_Y)));
  endfunction

  // With DC removal on, each field lies between the model's extremes over the freeze points.
  function void check_tolerance(sfu_aoa_expect item, sfu_aoa_entry entry, sfu_aoa_entry want);
    longint value[AOA_REF_ENTRY_FIELDS];
    longint low;
    longint high;
    string bad;
    int allowed;
    allowed = sfu_aoa_ref_status_mask();
    if (!allowed[entry.status()])
      error($sformatf("%s: status %s outside the model's set 0x%03h (%s)", item.what,
                      aoa_status_name(entry.status()), sfu_aoa_ref_status_mask(), want.sprint()));
    value[AOA_REF_F_ANGLE] = entry.angle();
    value[AOA_REF_F_CAL_PHASE] = entry.cal_phase();
    value[AOA_REF_F_RAW_PHASE] = entry.raw_phase();
    value[AOA_REF_F_TAP] = entry.tap();
    value[AOA_REF_F_PATH_TIME] = entry.path_time();
    value[AOA_REF_F_COHERENCE] = entry.coherence();
    value[AOA_REF_F_RATIO] = entry.ratio();
    value[AOA_REF_F_ENERGY] = entry.energy();
    value[AOA_REF_F_FLOOR] = entry.noise_floor();
    bad = "";
    if (cal_running) cal_bounds();
    for (int f = AOA_REF_F_ANGLE; f <= AOA_REF_F_FLOOR; f++) begin
      low  = sfu_aoa_ref_field_min(f);
      high = sfu_aoa_ref_field_max(f);
      if (f == AOA_REF_F_ANGLE || f == AOA_REF_F_CAL_PHASE || f == AOA_REF_F_RAW_PHASE) begin
        if (!on_arc(value[f], low, high, sfu_aoa_ref_field(f)))
          bad = {bad, $sformatf(" field %0d %0d outside arc [%0d, %0d]", f, value[f], low, high)};
      end else if (f == AOA_REF_F_PATH_TIME) begin
        if (sdiff40(value[f], low) < 0 || sdiff40(high, value[f]) < 0)
          bad = {bad, $sformatf(" path time 0x%010h outside [0x%010h, 0x%010h]", value[f], low, high)};
      end else if (value[f] < low || value[f] > high) begin
        bad = {bad, $sformatf(" field %0d %0d outside [%0d, %0d]", f, value[f], low, high)};
      end
    end
    if (bad != "")
      error($sformatf("%s: with DC removal on,%s\n  got  %s\n  nominal %s", item.what, bad,
                      entry.sprint(), want.sprint()));
  endfunction

  // The sequence's phase lies within the hull of its frames' raw-phase bounds, unwrapped
  // around the first frame's nominal phase; cal_slack is the hull's width.
  int cal_reference;
  int cal_low;
  int cal_high;

  function void cal_bounds();
    int nominal;
    int low;
    int high;
    nominal = int'(sfu_aoa_ref_field(AOA_REF_F_RAW_PHASE));
    if (cal_slack < 0) begin
      cal_reference = nominal;
      cal_low = 0;
      cal_high = 0;
    end
    low = int'($signed(16'(sfu_aoa_ref_field_min(AOA_REF_F_RAW_PHASE) - cal_reference)));
    high = low + int'((sfu_aoa_ref_field_max(AOA_REF_F_RAW_PHASE) -
                       sfu_aoa_ref_field_min(AOA_REF_F_RAW_PHASE)) & 16'hFFFF);
    if (low < cal_low) cal_low = low;
    if (high > cal_high) cal_high = high;
    cal_slack = cal_high - cal_low;
  endfunction

  // value on the 16-bit circle, within the arc from low to high that holds nominal
  static function bit on_arc(longint value, longint low, longint high, longint nominal);
    longint span;
    span = (high - low) & 16'hFFFF;
    if (((nominal - low) & 16'hFFFF) > span) span = 65536 - ((low - high) & 16'hFFFF);
    return ((value - low) & 16'hFFFF) <= span;
  endfunction

  // the calibration model counts frames in push order, which is pop order here
  function void cal_frame(bit [3:0] status, int x, int y);
    int state_before;
    if (!cal_running) return;
    state_before = sfu_aoa_ref_cal_state();
    void'(sfu_aoa_ref_cal_add(x, y, int'(status)));
    if (sfu_aoa_ref_cal_state() == AOA_CAL_DONE && state_before == AOA_CAL_RUNNING) begin
      cal_running = 0;
      offset = sfu_aoa_ref_cal_offset();
      sfu_aoa_ref_set_offset(offset);
      $display("calibration done in the model: OFFSET %0d", offset);
      coverage.sample_cal(AOA_CAL_DONE, 4);
    end
  endfunction

  // acquisition fields and the angle against the channel
  function void check_truth(sfu_aoa_expect item, sfu_aoa_entry entry);
    int low;
    int high;
    real path_error;
    real path_bound;
    real smear;
    real placement;
    real placement_bound;
    real expected_tap;
    truth_checked++;

    // periods summed
    low  = item.preamble - item.det_symbols - 3 - item.lost_symbols;
    high = item.preamble - item.det_symbols + 1;
    if (entry.periods() < low || entry.periods() > high)
      error($sformatf("%s: S = %0d, expected %0d to %0d for a %0d-symbol preamble", item.what,
                      entry.periods(), low, high, item.preamble));

    // s_e follows the estimate over K symbols, within the two symbols that period 0 may lag
    if (entry.slip_start() < item.estimate_symbols - 2 ||
        entry.slip_start() > item.estimate_symbols + 3)
      error($sformatf("%s: s_e = %0d with K = %0d", item.what, entry.slip_start(),
                      item.estimate_symbols));

    // the path time is where the marker's first chip arrives on the first path
    if (entry.energy() != 0 && item.check_path) begin
      path_error = real'(sdiff40(entry.path_time(), longint'(item.arrival_sys))) -
          (item.arrival_sys - real'(longint'(item.arrival_sys)));
      path_error = path_error / 64.0;
      // with two paths the leading edge may be the later one
      path_bound = 2.0 + item.second_delay_samples;
      if (path_error > path_bound || path_error < -path_bound)
        error($sformatf("%s: path time %0.2f samples from the marker's arrival, %0.0f allowed",
                        item.what, path_error, path_bound));
      expected_tap = sfu_aoa_ref_expected_tap(item.arrival_sys, entry.base_time(),
                                              entry.periods(), entry.drift(), entry.slip_start());
      item.tap_error = entry.tap() - expected_tap;
      $display("%s: tap %0d, the path at %0.2f (%0.1f ppm), path time %0.2f samples off", item.what,
               entry.tap(), expected_tap, item.ppm, path_error);

      // The leading edge lies within a sample of a still path. A drifting path sweeps up to
      // half a sample either side of its tap between slips, which smears E by as much.
      smear = abs_real(real'(entry.drift())) * entry.periods() / 16777216.0;
      if (smear > 0.5) smear = 0.5;
      if (item.single_path && (item.tap_error > 1.0 || item.tap_error < -1.0 - smear)) begin
        error($sformatf("%s: first-path tap %0d, the path lies at %0.2f", item.what, entry.tap(),
                        expected_tap));
        print_profile(entry.tap());
      end

      // A lies on the chip grid, so a single path arrives 0 to 3 samples after it and sits
      // 3W/4 to 3W/4 + 3 into the window, give or take the pulse's rounding to a sample
      // (0.75), the slips' half sample and the drift before the slips start (s_e periods,
      // and up to two symbols from detection to period 0). Its tap lies between 3W/4 - 1
      // and 3W/4 + 4.
      placement = expected_tap - 0.75 * window;
      placement_bound = (entry.slip_start() + 2) * abs_real(real'(entry.drift())) / 16777216.0;
      if (item.check_placement && item.single_path &&
          (placement < -1.25 - placement_bound || placement > 4.25 + placement_bound))
        error($sformatf("%s: the path lies %0.2f samples from 3W/4 = %0d into the window, %0.2f to %0.2f allowed",
                        item.what, placement, 3 * window / 4, -1.25 - placement_bound,
                        4.25 + placement_bound));
      if (item.single_path && (entry.tap() < 3 * window / 4 - 1 || entry.tap() > 3 * window / 4 + 4))
        error($sformatf("%s: first-path tap %0d outside 3W/4 - 1 to 3W/4 + 4", item.what,
                        entry.tap()));
    end

    check_drift(item, entry);

    // saturated sums bend the phase, which the model checks exactly
    if (!item.check_angle || entry.status() == AOA_SATURATED) return;
    if (!dithered(item)) begin
      $display("%s: channel noise under the ADC's step, angle compared with the model only",
               item.what);
      return;
    end
    if (item.single_path && entry.has_angle()) check_angle(item, entry);
    else if (entry.has_angle()) report_angle(item, entry);
  endfunction

  // E = E_A + E_B around a tap, from the model's sums of the frame computed last
  function void print_profile(int tap);
    string text;
    longint energy;
    text = "";
    for (int k = tap - 3; k <= tap + 4; k++) begin
      if (k < 0 || k >= window) continue;
      energy = sfu_aoa_ref_sum(AOA_REF_SUM_E_A, k) + sfu_aoa_ref_sum(AOA_REF_SUM_E_B, k);
      text = {text, $sformatf(" E(%0d)=%0d", k, energy)};
    end
    $display("  profile:%s, threshold %0d", text, sfu_aoa_ref_field(AOA_REF_F_THRESHOLD));
  endfunction

  // two paths: the errors are reported, not bounded
  function void report_angle(sfu_aoa_expect item, sfu_aoa_entry entry);
    real unit;
    unit = 3.14159265358979 / 32768.0;
    item.angle_error_units = entry.angle() - item.angle_rad / unit;
    $display("%s: angle %0.2f deg, line of sight at %0.2f, error %0.2f deg, tap %0d (%0.2f from the first path)",
             item.what, entry.angle() * 180.0 / 32768.0, item.angle_rad * 180.0 / 3.14159265358979,
             item.angle_error_units * 180.0 / 32768.0, entry.tap(), item.tap_error);
  endfunction

  // Per-symbol SNR of the leading-edge tap. The first path's sampled pulse keeps at least
  // 9 % of its peak energy there, averaged over the sub-sample phases that the drift
  // sweeps, and the carrier turns by up to 0.84 rad in a symbol at 20 ppm, which costs up
  // to 10 % more. ADC rounding adds 1/6 LSB^2 of noise per complex sample.
  function real tap_snr(sfu_aoa_expect item);
    real noise;
    noise = channel_noise(item) + 1.0 / 6.0;
    return fft_n * (item.signal_power / noise) * 0.09 / 0.951 * 0.9;
  endfunction

  function real channel_noise(sfu_aoa_expect item);
    return item.signal_power / (10.0 ** (item.snr_db / 10.0));
  endfunction

  // Rounding behaves as noise, averaging over the periods, only while the channel noise
  // dithers the ADC: 0.5 LSB rms per component or more. Below that its error repeats with
  // the code and can reach 0.02 rad, so such frames are compared with the model alone.
  function bit dithered(sfu_aoa_expect item);
    return channel_noise(item) / 2.0 >= 0.25;
  endfunction

  // Standard deviation of the phase of P in rad over S periods, with the noise-by-noise
  // term.
  function real phase_sigma(sfu_aoa_expect item, int periods);
    real gamma;
    gamma = tap_snr(item);
    return $sqrt((1.0 / (periods * gamma)) * (1.0 + 1.0 / (2.0 * gamma)));
  endfunction

  // d against the estimate that the frame's noiseless samples give, which holds the
  // multipath term, within 6 sigma of the noise
  function void check_drift(sfu_aoa_expect item, sfu_aoa_entry entry);
    sfu_aoa_drift_t expected;
    real arrival_phys;
    real origin;
    real noise_var;
    real window_re[];
    real window_im[];
    longint arrival_whole;
    longint first;
    longint key;
    bit missing;

    // the base time on the model's clock, in samples
    arrival_phys = item.marker_end_phys - real'(fft_n) * 64.0 / (1.0 + item.ppm * 1.0e-6);
    arrival_whole = longint'(item.arrival_sys);
    origin = arrival_phys + real'(sdiff40(entry.base_time(), arrival_whole)) -
        (item.arrival_sys - real'(arrival_whole));
    first = longint'(origin / 64.0) + 3 * window / 4 +
        sfu_aoa_drift::window_start(fft_n, entry.slip_start(), item.estimate_symbols);

    window_re = new[sfu_aoa_drift::window_length(fft_n, item.estimate_symbols)];
    window_im = new[window_re.size()];
    missing = 0;
    foreach (window_re[n]) begin
      if (!clean_re.exists(first + n)) begin
        missing = 1;
        break;
      end
      window_re[n] = clean_re[first + n];
      window_im[n] = clean_im[first + n];
    end
    if (missing) begin
      error($sformatf("%s: the drift estimate's symbols lie outside the kept samples",
                      item.what));
      return;
    end

    // samples of earlier frames are no longer needed
    while (clean_re.first(key) && key < first) begin
      clean_re.delete(key);
      clean_im.delete(key);
    end

    noise_var = 16.0 * (channel_noise(item) / 2.0 + 1.0 / 12.0);
    expected = sfu_aoa_drift::estimate(window_re, window_im, fft_n, code_chips,
                                       item.estimate_symbols, noise_var, DRIFT_SIGMAS, dc_shift);
    $display("%s: %s, ideal %0.0f", item.what, sfu_aoa_drift::describe(expected, entry.drift()),
             sfu_aoa_ref_ideal_drift(item.ppm));
    if (!sfu_aoa_drift::passes(expected, entry.drift()))
      error($sformatf("%s: %s", item.what, sfu_aoa_drift::describe(expected, entry.drift())));
  endfunction

  // ψ against the chain-corrected truth, then the angle against the table between the
  // phase bound's two ends, which holds for any monotonic table
  function void check_angle(sfu_aoa_expect item, sfu_aoa_entry entry);
    real unit;
    real psi_true;
    real theta_true;
    real sigma_units;
    real phase_bound;
    int low_end;
    int high_end;
    int angle_low;
    int angle_high;
    int swap;
    unit = 3.14159265358979 / 32768.0;
    psi_true = item.raw_phase_rad / unit - item.offset;
    while (psi_true >= 32768.0) psi_true -= 65536.0;
    while (psi_true < -32768.0) psi_true += 65536.0;
    theta_true = item.angle_rad / unit;
    sigma_units = phase_sigma(item, entry.periods()) / unit;

    // five sigma, the CORDIC's last step and rounding of the chain offset
    phase_bound = 5.0 * sigma_units + 3.0;
    item.phase_error_units = entry.cal_phase() - psi_true;
    if (item.phase_error_units > 32768.0) item.phase_error_units -= 65536.0;
    if (item.phase_error_units < -32768.0) item.phase_error_units += 65536.0;
    if (abs_real(item.phase_error_units) > phase_bound)
      error($sformatf("%s: calibrated phase %0d, truth %0.1f, bound %0.1f", item.what,
                      entry.cal_phase(), psi_true, phase_bound));

    // the span clamps ψ, which the model checks exactly
    low_end = clamp_phase(psi_true - phase_bound);
    high_end = clamp_phase(psi_true + phase_bound);
    angle_low = sfu_aoa_ref_interpolate(low_end);
    angle_high = sfu_aoa_ref_interpolate(high_end);
    if (angle_low > angle_high) begin
      swap = angle_low;
      angle_low = angle_high;
      angle_high = swap;
    end
    item.angle_error_units = entry.angle() - theta_true;

    // the worst error counts frames whose OFFSET removes the chain phase
    if (abs_real(psi_true - 32768.0 * $sin(item.angle_rad)) < 2.0 && entry.status() == AOA_OK &&
        abs_real(item.angle_error_units) > max_angle_error)
      max_angle_error = abs_real(item.angle_error_units);
    $display("%s: angle %0.2f deg (true %0.2f, table %0.2f to %0.2f), error %0.3f deg, psi error %0.1f of %0.1f units, S=%0d",
             item.what, entry.angle() * 180.0 / 32768.0, theta_true * 180.0 / 32768.0,
             angle_low * 180.0 / 32768.0, angle_high * 180.0 / 32768.0,
             item.angle_error_units * 180.0 / 32768.0, item.phase_error_units, phase_bound,
             entry.periods());
    if (entry.status() != AOA_OUTSIDE_SPAN &&
        (entry.angle() < angle_low - 2 || entry.angle() > angle_high + 2))
      error($sformatf("%s: angle %0d outside %0d to %0d, the table over the phase bound",
                      item.what, entry.angle(), angle_low, angle_high));
  endfunction

  static function int clamp_phase(real value);
    if (value > 32767.0) return 32767;
    if (value < -32768.0) return -32768;
    return int'(value);
  endfunction

  function void check_latency(sfu_aoa_expect item);
    if (item.latency > max_latency) max_latency = item.latency;
    $display("%s: in the FIFO %0d cycles after the end of the marker symbol", item.what,
             item.latency);
    if (item.latency > 600)
      error($sformatf("%s: result in the FIFO %0d cycles after the marker symbol, 600 allowed",
                      item.what, item.latency));
  endfunction

  function void final_check();
    foreach (awaiting_push[i]) error($sformatf("no result for %s", awaiting_push[i].what));
    foreach (awaiting_pop[i]) error($sformatf("result of %s never popped", awaiting_pop[i].what));
    awaiting_push.delete();
    awaiting_pop.delete();
  endfunction
endclass
