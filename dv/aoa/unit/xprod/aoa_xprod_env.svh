// Frame plans, reference and checks of the tap and cross-product testbench

// one frame as acquisition would drive it
class aoa_frame;
  longint start_cycle;
  int lane;
  int periods;
  int marker;
  int slips[];
  longint bases[];
  int judge_delay[];
  bit failed;
  int fail_status;
  longint fail_cycle;
  longint stop_cycle;
  int loud;
  int path_lag;
  int sign_i;
  int sign_q;
  bit stress_slips;
  bit fail_after_marker;

  // Bases follow the rule b(s+1) = b(s) + N + slip(s+1).
  function new(longint start, int first_lane, int count, int slip_mode, int judge_mode, int kind);
    start_cycle = start;
    lane = first_lane;
    periods = count;
    marker = count - 1;
    loud = kind;
    path_lag = (kind == 3) ? AOA_NOISE_LAG : $urandom_range(0, WINDOW - 4);
    sign_i = $urandom_range(0, 1) ? 1 : -1;
    sign_q = $urandom_range(0, 1) ? 1 : -1;
    fail_after_marker = 0;
    stress_slips = $urandom_range(0, 1);
    slips = new[count + 4];
    bases = new[count + 4];
    judge_delay = new[count + 4];
    slips[0] = 0;
    bases[0] = 2 * start + first_lane;
    for (int s = 1; s < count + 4; s++) begin
      case (slip_mode)
        0: slips[s] = 0;
        1: slips[s] = 1;
        2: slips[s] = -1;
        default: slips[s] = int'($urandom_range(0, 3)) - 1;
      endcase
      if (slips[s] > 1) slips[s] = 0;
      bases[s] = bases[s-1] + FFT_N + slips[s];
    end
    for (int s = 0; s < count + 4; s++) begin
      int roll = $urandom_range(0, 99);
      case (judge_mode)
        0: judge_delay[s] = $urandom_range(0, AOA_JUDGE_DELAY - 1);
        default: begin
          if (roll < 70) judge_delay[s] = $urandom_range(0, AOA_JUDGE_DELAY - 1);
          else if (roll < 78) judge_delay[s] = 0;
          else if (roll < 86) judge_delay[s] = AOA_JUDGE_DELAY - 1;
          else if (roll < 93) judge_delay[s] = AOA_JUDGE_DELAY + $urandom_range(0, 4);
          else judge_delay[s] = -1;
        end
      endcase
      if (s >= count) judge_delay[s] = -1;
    end
    judge_delay[marker] = $urandom_range(0, AOA_JUDGE_DELAY - 1);
    failed = 0;
    // stop somewhere before the last sample of the period after the marker,
    // or one period later
    begin
      int extra = $urandom_range(0, 1);
      longint after = last_sample(marker + extra) / 2;
      longint limit = last_sample(marker + extra + 1) / 2;
      stop_cycle = after + 1 + $urandom_range(0, int'(limit - after - 1));
    end
  endfunction

  function longint last_sample(int s);
    longint end_sample = bases[s] + FFT_N;
    if (bases[s+1] < end_sample) end_sample = bases[s+1];
    return end_sample - 1;
  endfunction

  function bit judged(int s);
    return judge_delay[s] >= 0 && judge_delay[s] < AOA_JUDGE_DELAY;
  endfunction

  // end the frame with an error at a random point
  function void fail_at(longint cycle, int status);
    failed = 1;
    fail_status = status;
    fail_cycle = cycle;
    if (stop_cycle > cycle) stop_cycle = cycle + $urandom_range(0, 3);
  endfunction

  // period holding sample n, or -1
  function int period_of(longint n);
    for (int s = 0; s < periods + 3; s++) begin
      if (n >= bases[s] && n <= last_sample(s)) return s;
    end
    return -1;
  endfunction
endclass

// the specification's arithmetic on the recorded samples
class aoa_reference;
  int chip[];
  int record[4][];
  longint p_re[];
  longint p_im[];
  longint e_a[];
  longint e_b[];
  longint n_a[AOA_NOISE_TAPS];
  longint n_b[AOA_NOISE_TAPS];
  bit sat;
  bit first;
  int taps_over;

  function new(int samples);
    for (int c = 0; c < 4; c++) record[c] = new[samples];
    chip = new[FFT_N / 4];
    p_re = new[WINDOW];
    p_im = new[WINDOW];
    e_a = new[WINDOW];
    e_b = new[WINDOW];
    sat = 0;
    first = 1;
    taps_over = 0;
  endfunction

  // codes 01 and 11 are +1 and -1, 00 and 10 count as zero
  function void load_code(logic [CODE_W-1:0] code);
    for (int k = 0; k < FFT_N / 4; k++) begin
      case (code[2*k+:2])
        2'b01:   chip[k] = 1;
        2'b11:   chip[k] = -1;
        default: chip[k] = 0;
      endcase
    end
  endfunction

  // h_X(s, k) over the samples of the period with n - b - k a multiple of 4
  function void tap(longint base, longint last, int lag, output longint value[4]);
    for (int c = 0; c < 4; c++) value[c] = 0;
    for (longint n = base; n <= last; n++) begin
      longint u = ((n - base - lag) % FFT_N + FFT_N) % FFT_N;
      if (u % 4 == 0) begin
        for (int c = 0; c < 4; c++) value[c] += longint'(record[c][n]) * chip[u/4];
      end
    end
    for (int c = 0; c < 4; c++) begin
      if (value[c] >= (longint'(1) << (AOA_TAP_W - 1)) || value[c] < -(longint'(1) << (AOA_TAP_W - 1)))
        taps_over++;
    end
  endfunction

  function longint clamp(longint value, longint low, longint high, inout bit flag);
    if (value > high) begin
      flag = 1;
      return high;
    end
    if (value < low) begin
      flag = 1;
      return low;
    end
    return value;
  endfunction

  // one judged period into the sums, with a = h >>> (log2 N - 8)
  function void add_period(longint base, longint last);
    longint p_max = (longint'(1) << 37) - 1;
    longint p_min = -(longint'(1) << 37);
    longint e_max = (longint'(1) << 38) - 1;
    if (first) begin
      foreach (p_re[k]) begin
        p_re[k] = 0;
        p_im[k] = 0;
        e_a[k]  = 0;
        e_b[k]  = 0;
      end
      foreach (n_a[i]) begin
        n_a[i] = 0;
        n_b[i] = 0;
      end
      sat   = 0;
      first = 0;
    end
    for (int k = 0; k < WINDOW + AOA_NOISE_TAPS; k++) begin
      longint h[4];
      longint a[4];
      int lag = (k < WINDOW) ? k : AOA_NOISE_LAG + k - WINDOW;
      tap(base, last, lag, h);
      for (int c = 0; c < 4; c++) a[c] = h[c] >>> (LOG2N - 8);
      // a[0], a[1] are I and Q of antenna A, a[2], a[3] of antenna B
      if (k < WINDOW) begin
        p_re[k] = clamp(p_re[k] + a[2] * a[0] + a[3] * a[1], p_min, p_max, sat);
        p_im[k] = clamp(p_im[k] + a[3] * a[0] - a[2] * a[1], p_min, p_max, sat);
        e_a[k]  = clamp(e_a[k] + a[0] * a[0] + a[1] * a[1], 0, e_max, sat);
        e_b[k]  = clamp(e_b[k] + a[2] * a[2] + a[3] * a[3], 0, e_max, sat);
      end else begin
        n_a[k-WINDOW] = clamp(n_a[k-WINDOW] + a[0] * a[0] + a[1] * a[1], 0, e_max, sat);
        n_b[k-WINDOW] = clamp(n_b[k-WINDOW] + a[2] * a[2] + a[3] * a[3], 0, e_max, sat);
      end
    end
  endfunction

  function longint floor_value();
    longint total = 0;
    foreach (n_a[i]) total += n_a[i] + n_b[i];
    return total >> 2;
  endfunction
endclass

// one read of the sums and what it must return
class aoa_read;
  longint cycle;
  int tap;
  longint value[4];
endclass

// drives the units as the front end and acquisition would, and checks them
class aoa_env;
  aoa_reference reference;
  aoa_frame frame;
  aoa_read reads[$];
  aoa_read issued[$];
  longint judge_cycle[$];
  int judge_period[$];
  bit judge_last[$];
  longint end_cycle;
  int next_period;
  int close_count;
  int latency_min;
  int latency_max;
  bit done_expected;
  longint marker_close;
  longint done_latency;
  int done_count;
  bit frame_over;
  int errors;
  int reads_checked;
  int sat_frames;
  int clean_frames;
  int periods_summed;
  int slip_pointer;
  int taps_checked;

  function new(int samples);
    reference = new(samples);
    errors = 0;
    latency_min = 1 << 30;
    latency_max = 0;
    end_cycle = -1;
    done_latency = -1;
    reads_checked = 0;
    taps_checked = 0;
    sat_frames = 0;
    clean_frames = 0;
    periods_summed = 0;
  endfunction

  function void fail(string text);
    errors++;
    if (errors <= 20) $error("%s", text);
  endfunction

  function void begin_frame(aoa_frame plan);
    frame = plan;
    next_period = 0;
    close_count = 0;
    done_expected = 0;
    done_count = 0;
    frame_over = 0;
    slip_pointer = 1;
    judge_cycle.delete();
    judge_period.delete();
    judge_last.delete();
    reads.delete();
    issued.delete();
    end_cycle = -1;
  endfunction

  // sample n of component c (I and Q of A, then of B)
  // A loud path is a full-scale copy of the code at one lag of every
  // period, four samples a chip (kinds 1 and 3, on the window and on the
  // noise taps) or one (kind 2). Antenna A is (v, -v) and antenna B
  // (sign_i v, sign_q v), which puts 2 h^2 a period into Re P or Im P.
  function int make_sample(longint n, int c);
    if (frame != null && frame.loud != 0) begin
      int s = frame.period_of(n);
      if (s >= 0) begin
        longint u = ((n - frame.bases[s] - frame.path_lag) % FFT_N + FFT_N) % FFT_N;
        int value = 511 * reference.chip[u/4];
        if (frame.loud == 2 && u % 4 != 0) value = 0;
        case (c)
          0: return value;
          1: return -value;
          2: return frame.sign_i * value;
          default: return frame.sign_q * value;
        endcase
      end
      return 0;
    end
    return int'($urandom_range(0, 1023)) - 512;
  endfunction

  // the judgment of a closed period, given in the cycle of the close
  function bit judge_with_close(int period);
    if (frame == null || frame_over || period >= frame.periods + 3) return 0;
    return frame.judge_delay[period] == 0;
  endfunction

  function bit marker_with_close(int period);
    return judge_with_close(period) && period == frame.marker;
  endfunction

  // inputs for cycle c
  function void drive(longint c, output logic [4*2*SAMPLE_W-1:0] samples, output logic start,
                      output logic lane, output logic [1:0] slip, output logic stop,
                      output logic judge, output logic [SYM_COUNT_W-1:0] period, output logic last,
                      output logic finish, output logic [RES_STATUS_W-1:0] status,
                      output logic [AOA_TAP_INDEX_W-1:0] rd_tap);
    samples = '0;
    for (int lane_index = 0; lane_index < 2; lane_index++) begin
      longint n = 2 * c + lane_index;
      for (int comp = 0; comp < 4; comp++) begin
        int value = make_sample(n, comp);
        reference.record[comp][n] = value;
        samples[(4*lane_index+comp)*SAMPLE_W+:SAMPLE_W] = value[SAMPLE_W-1:0];
      end
    end
    start  = 0;
    lane   = 0;
    stop   = 0;
    slip   = AOA_SLIP_NONE;
    judge  = 0;
    period = '0;
    last   = 0;
    finish = 0;
    status = AOA_ST_OK;
    rd_tap = $urandom_range(0, WINDOW - 1);
    if (frame != null) begin
      start = c == frame.start_cycle;
      lane  = start ? frame.lane : $urandom_range(0, 1);
      stop  = c == frame.stop_cycle;

      // The slip of the next boundary is true from eight cycles before the
      // cycle of its base until that cycle, and may be anything otherwise.
      while (slip_pointer < frame.periods + 3 && frame.bases[slip_pointer] / 2 < c) slip_pointer++;
      begin
        int value = frame.slips[slip_pointer];
        if (frame.stress_slips && c < frame.bases[slip_pointer] / 2 - 8)
          value = int'($urandom_range(0, 2)) - 1;
        slip = (value > 0) ? AOA_SLIP_LATER : ((value < 0) ? AOA_SLIP_EARLIER : AOA_SLIP_NONE);
      end

      if (judge_cycle.size() > 0 && judge_cycle[0] == c) begin
        judge  = 1;
        period = judge_period[0][SYM_COUNT_W-1:0];
        last   = judge_last[0];
        void'(judge_cycle.pop_front());
        void'(judge_period.pop_front());
        void'(judge_last.pop_front());
        if (last) marker_judged(c);
      end
      if (frame.failed && c == frame.fail_cycle) begin
        finish = 1;
        status = frame.fail_status[RES_STATUS_W-1:0];
        reads.delete();
        issued.delete();
        judge_cycle.delete();
        judge_period.delete();
        judge_last.delete();
        frame_over = 1;
      end
      if (!frame.failed && c == end_cycle) finish = 1;
    end
    if (reads.size() > 0 && reads[0].cycle <= c) begin
      aoa_read r = reads.pop_front();
      r.cycle = c;
      rd_tap  = r.tap[AOA_TAP_INDEX_W-1:0];
      issued.push_back(r);
    end
  endfunction

  // outputs of cycle c
  function void observe(longint c, logic close, logic [SYM_COUNT_W-1:0] closed,
                        logic [AOA_HOLD_W-1:0] hold_a, logic [AOA_HOLD_W-1:0] hold_b,
                        logic [AOA_NOISE_HOLD_W-1:0] noise_a, logic [AOA_NOISE_HOLD_W-1:0] noise_b,
                        logic done, logic sat, logic [AOA_FLOOR_W-1:0] floor_value,
                        logic [4*AOA_SUM_W-1:0] read_data);
    // sums read in the cycle before
    if (issued.size() > 0 && issued[0].cycle == c - 1) begin
      aoa_read r = issued.pop_front();
      longint got[4];
      got[0] = longint'($signed(read_data[0+:AOA_SUM_W]));
      got[1] = longint'($signed(read_data[AOA_SUM_W+:AOA_SUM_W]));
      got[2] = longint'(read_data[2*AOA_SUM_W+:AOA_SUM_W]);
      got[3] = longint'(read_data[3*AOA_SUM_W+:AOA_SUM_W]);
      reads_checked++;
      for (int q = 0; q < 4; q++) begin
        if (got[q] != r.value[q]) begin
          fail($sformatf(
               "cycle %0d tap %0d sum %0d: got %0d expected %0d", c, r.tap, q, got[q], r.value[q]));
        end
      end
    end

    if (close) begin
      if (frame == null || closed != next_period[SYM_COUNT_W-1:0]) begin
        fail($sformatf("cycle %0d: close of period %0d, expected %0d", c, closed, next_period));
      end else begin
        int s = next_period;
        longint last_cycle = frame.last_sample(s) / 2;
        int latency = int'(c - last_cycle);
        if (latency < latency_min) latency_min = latency;
        if (latency > latency_max) latency_max = latency;
        if (latency < 1 || latency > 8 || last_cycle >= frame.stop_cycle) begin
          fail($sformatf("period %0d closed %0d cycles after its last sample", s, latency));
        end
        check_taps(s, hold_a, hold_b, noise_a, noise_b);
        close_count++;
        next_period++;
        if (s == 0 && !frame_over) reference.first = 1;
        if (!frame_over && s == frame.marker && frame.judge_delay[s] == 0) marker_judged(c);
        if (!frame_over && frame.judged(s) && frame.judge_delay[s] > 0) begin
          judge_cycle.push_back(c + frame.judge_delay[s]);
          judge_period.push_back(s);
          judge_last.push_back(s == frame.marker);
        end else if (!frame_over && frame.judge_delay[s] >= AOA_JUDGE_DELAY) begin
          judge_cycle.push_back(c + frame.judge_delay[s]);
          judge_period.push_back(s);
          judge_last.push_back(0);
        end
        if (!frame_over && frame.judged(
                s
            ) && !frame.fail_after_marker &&
                !(frame.failed && frame.fail_cycle <= c + AOA_JUDGE_DELAY)) begin
          reference.add_period(frame.bases[s], frame.last_sample(s));
          periods_summed++;
          if (s == frame.marker) begin
            done_expected = 1;
            marker_close  = c;
            queue_reads(c + AOA_JUDGE_DELAY + AOA_PROD_BUDGET + AOA_PROD_PIPE + 1, WINDOW, 0);
          end else begin
            queue_reads(c + AOA_PROD_SPAN + 1, AOA_JUDGE_DELAY + FFT_N / 2 - AOA_PROD_SPAN - 4,
                        $urandom_range(0, WINDOW - 1));
          end
        end
      end
    end

    if (done) begin
      done_count++;
      // A done may come up to the cycle of an error end, not after it.
      if (!done_expected || done_count > 1 || (frame.failed && c > frame.fail_cycle)) begin
        fail($sformatf("cycle %0d: done without a judged marker period", c));
      end else begin
        done_latency = c - marker_close;
        if (done_latency > AOA_PROD_SPAN) begin
          fail($sformatf(
               "done %0d cycles after the marker's close, over %0d", done_latency, AOA_PROD_SPAN));
        end
        if (sat != reference.sat)
          fail($sformatf("saturation flag %0d, expected %0d", sat, reference.sat));
        if (longint'(floor_value) != reference.floor_value()) begin
          fail($sformatf("noise floor %0d, expected %0d", floor_value, reference.floor_value()));
        end
        if (reference.sat) sat_frames++;
        else clean_frames++;
      end
    end
  endfunction

  // The frame ends OK up to ten cycles after the marker's judgment, or with
  // an error within 40 cycles of it. The marker's products take at least
  // 68 cycles from the judgment at every build, so that error must drop them.
  function void marker_judged(longint c);
    if (frame.fail_after_marker) begin
      frame.fail_at(c + $urandom_range(1, 40), AOA_ST_ABORTED);
    end else if (!frame.failed) begin
      end_cycle = c + $urandom_range(0, 10);
    end
  endfunction

  // reads of up to count taps from a starting tap, from cycle c on
  function void queue_reads(longint c, int count, int first_tap);
    if (count > WINDOW) count = WINDOW;
    for (int j = 0; j < count; j++) begin
      aoa_read r = new;
      r.cycle = c;
      r.tap = (first_tap + j) % WINDOW;
      r.value[0] = reference.p_re[r.tap];
      r.value[1] = reference.p_im[r.tap];
      r.value[2] = reference.e_a[r.tap];
      r.value[3] = reference.e_b[r.tap];
      reads.push_back(r);
    end
  endfunction

  function void check_taps(int s, logic [AOA_HOLD_W-1:0] hold_a, logic [AOA_HOLD_W-1:0] hold_b,
                           logic [AOA_NOISE_HOLD_W-1:0] noise_a,
                           logic [AOA_NOISE_HOLD_W-1:0] noise_b);
    int wrong = 0;
    for (int k = 0; k < WINDOW + AOA_NOISE_TAPS; k++) begin
      longint h[4];
      longint got[4];
      int lag = (k < WINDOW) ? k : AOA_NOISE_LAG + k - WINDOW;
      reference.tap(frame.bases[s], frame.last_sample(s), lag, h);
      if (k < WINDOW) begin
        got[0] = longint'($signed(hold_a[AOA_TAP_PAIR_W*k+:AOA_TAP_W]));
        got[1] = longint'($signed(hold_a[AOA_TAP_PAIR_W*k+AOA_TAP_W+:AOA_TAP_W]));
        got[2] = longint'($signed(hold_b[AOA_TAP_PAIR_W*k+:AOA_TAP_W]));
        got[3] = longint'($signed(hold_b[AOA_TAP_PAIR_W*k+AOA_TAP_W+:AOA_TAP_W]));
      end else begin
        got[0] = longint'($signed(noise_a[AOA_TAP_PAIR_W*(k-WINDOW)+:AOA_TAP_W]));
        got[1] = longint'($signed(noise_a[AOA_TAP_PAIR_W*(k-WINDOW)+AOA_TAP_W+:AOA_TAP_W]));
        got[2] = longint'($signed(noise_b[AOA_TAP_PAIR_W*(k-WINDOW)+:AOA_TAP_W]));
        got[3] = longint'($signed(noise_b[AOA_TAP_PAIR_W*(k-WINDOW)+AOA_TAP_W+:AOA_TAP_W]));
      end
      for (int q = 0; q < 4; q++) begin
        taps_checked++;
        if (got[q] != h[q]) begin
          wrong++;
          if (wrong <= 4) begin
            fail($sformatf(
                 "period %0d lag %0d component %0d: got %0d expected %0d", s, lag, q, got[q], h[q]
                 ));
          end
        end
      end
    end
  endfunction

  // every period that ended before the stop closed
  function void finish_frame();
    int expected = 0;
    for (int s = 0; s < frame.periods + 3; s++) begin
      if (frame.last_sample(s) / 2 < frame.stop_cycle) expected++;
    end
    if (close_count != expected) begin
      fail($sformatf("%0d closes, expected %0d", close_count, expected));
    end
    if (done_expected && !frame.failed && done_count != 1) fail("no done for the marker period");
    if (!done_expected && done_count != 0) fail("done in a frame without a marker");
    if (reads.size() + issued.size() != 0) begin
      fail($sformatf("%0d reads of the sums not made", reads.size() + issued.size()));
    end
    if (reference.taps_over != 0) begin
      fail($sformatf("%0d taps outside the %0d-bit range", reference.taps_over, AOA_TAP_W));
    end
  endfunction
endclass
