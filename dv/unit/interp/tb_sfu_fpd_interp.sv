// Unit testbench of the first-path interpolation core

module tb_sfu_fpd_interp;

  parameter int FFT_N = 1024;

  localparam int ACC_WIDTH = 20;
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_fpd_interp.vh"

  localparam real PULSE_SIGMA = 0.5367;
  localparam real PI = 3.14159265358979;
  localparam int UNITS = 64;
  localparam longint POS_MOD = longint'(FFT_N) * UNITS;

  // pass limits in 1/64 sample, from the range budget
  localparam real SINGLE_BIAS_LIMIT = 2.0;
  localparam real SINGLE_RMS_LIMIT = 3.0;
  localparam longint SINGLE_MAX_LIMIT = 8;
  localparam real TWO_BIAS_LIMIT = 3.0;
  localparam real TWO_RMS_LIMIT = 8.0;
  localparam longint TWO_MAX_LIMIT = 24;
  localparam real NOISE_RMS_LIMIT = 9.0;
  localparam longint NOISE_MAX_LIMIT = 32;
  localparam longint NARROW_LIMIT = 8;

  // complex noise 40 dB below the reflection, per component
  localparam real NOISE_LEVEL = 0.01 / 1.41421356;

  typedef longint sample_t[INTERP_TAPS];
  typedef longint row_t[INTERP_TAPS];

  // ------------------------------------------------------------------
  // One request and its truth
  // ------------------------------------------------------------------

  class fpd_interp_case;
    string family;
    int edge_index;
    longint re[INTERP_TAPS];
    longint im[INTERP_TAPS];
    bit has_truth;
    longint truth;

    function logic [INTERP_TAPS*CIR_WORD_W-1:0] packed_samples();
      logic [INTERP_TAPS*CIR_WORD_W-1:0] word;
      for (int k = 0; k < INTERP_TAPS; k++) begin
        word[k*CIR_WORD_W+:CIR_W] = CIR_W'(re[k]);
        word[k*CIR_WORD_W+CIR_W+:CIR_W] = CIR_W'(im[k]);
      end
      return word;
    endfunction
  endclass

  // ------------------------------------------------------------------
  // CIR synthesis from the channel model's pulse
  // ------------------------------------------------------------------

  class cir_builder;
    // path list, positions in samples from a reference sample
    real path_position[$];
    real path_gain[$];
    real path_phase[$];
    real amplitude;
    real noise_level;
    real noise_re[int];
    real noise_im[int];

    function void clear();
      path_position.delete();
      path_gain.delete();
      path_phase.delete();
      noise_re.delete();
      noise_im.delete();
      noise_level = 0.0;
    endfunction

    static function real uniform_open();
      return (real'($urandom) + 0.5) / 4294967296.0;
    endfunction

    // complex Gaussian noise, noise_level RMS per component relative to amplitude
    function void draw_noise(int first, int last);
      for (int index = first; index <= last; index++) begin
        real radius = $sqrt(-2.0 * $ln(uniform_open()));
        real angle = 2.0 * PI * uniform_open();
        noise_re[index] = noise_level * amplitude * radius * $cos(angle);
        noise_im[index] = noise_level * amplitude * radius * $sin(angle);
      end
    endfunction

    function void add_path(real position, real gain, real phase);
      path_position.push_back(position);
      path_gain.push_back(gain);
      path_phase.push_back(phase);
    endfunction

    static function real pulse(real t);
      return $exp(-(t * t) / (2.0 * PULSE_SIGMA * PULSE_SIGMA));
    endfunction

    function void sample_at(int index, output longint re, output longint im);
      real sum_re = 0.0;
      real sum_im = 0.0;
      for (int p = 0; p < path_position.size(); p++) begin
        real g = amplitude * path_gain[p] * pulse(real'(index) - path_position[p]);
        sum_re += g * $cos(path_phase[p]);
        sum_im += g * $sin(path_phase[p]);
      end
      if (noise_re.exists(index)) begin
        sum_re += noise_re[index];
        sum_im += noise_im[index];
      end
      re = longint'($floor(sum_re + 0.5));
      im = longint'($floor(sum_im + 0.5));
    endfunction

    // Edge as the detector finds it: the first sample at or above a fraction
    // of the peak magnitude in a window around the paths.
    function fpd_interp_case make(string family, int location, real fraction, real first_position);
      fpd_interp_case item = new();
      real magnitude[int];
      real peak = 0.0;
      int edge_offset = 0;
      longint sample_re;
      longint sample_im;
      if (noise_level > 0.0) draw_noise(-6, 12);
      for (int index = -6; index <= 12; index++) begin
        sample_at(index, sample_re, sample_im);
        magnitude[index] = $sqrt(real'(sample_re) ** 2 + real'(sample_im) ** 2);
        if (magnitude[index] > peak) peak = magnitude[index];
      end
      for (int index = 12; index >= -6; index--) begin
        if (magnitude[index] >= fraction * peak) edge_offset = index;
      end
      for (int k = 0; k < INTERP_TAPS; k++) begin
        sample_at(edge_offset - 1 + k, item.re[k], item.im[k]);
      end
      item.family = family;
      item.edge_index = (location + edge_offset + FFT_N) % FFT_N;
      item.has_truth = 1'b1;
      item.truth = (longint'(location) * UNITS + longint'($floor(first_position * UNITS + 0.5)) +
                    POS_MOD) % POS_MOD;
      return item;
    endfunction
  endclass

  // ------------------------------------------------------------------
  // Fixed-point reference, from the algorithm as documented
  // ------------------------------------------------------------------

  class fpd_interp_model;
    row_t table_rows[INTERP_POINTS];
    int no_peak_count;
    int edge_fraction_count;
    int full_scale_count;
    int weak_peak_count;

    static function longint floor_div(longint value, longint divisor);
      longint quotient = value / divisor;
      if ((value % divisor != 0) && ((value < 0) != (divisor < 0))) quotient -= 1;
      return quotient;
    endfunction

    function longint position(fpd_interp_case item);
      longint span = 0;
      int top = -1;
      int shift;
      longint v_re[INTERP_TAPS];
      longint v_im[INTERP_TAPS];
      longint mag[INTERP_POINTS];
      int pick;
      longint fraction = 0;
      bit found = 1'b0;

      // common scale from the largest component
      for (int k = 0; k < INTERP_TAPS; k++) begin
        span |= (item.re[k] < 0) ? -item.re[k] : item.re[k];
        span |= (item.im[k] < 0) ? -item.im[k] : item.im[k];
      end
      for (int b = 0; b < 24; b++) if (span[b]) top = b;
      if (top < 0) shift = 22;
      else if (top >= 22) shift = 0;
      else shift = 22 - top;
      if (top >= 22) full_scale_count++;
      for (int k = 0; k < INTERP_TAPS; k++) begin
        v_re[k] = floor_div(item.re[k] * (longint'(1) << shift), 256);
        v_im[k] = floor_div(item.im[k] * (longint'(1) << shift), 256);
      end

      // fine grid
      for (int j = 0; j < INTERP_POINTS; j++) begin
        longint y_re = 0;
        longint y_im = 0;
        longint w_re;
        longint w_im;
        for (int k = 0; k < INTERP_TAPS; k++) begin
          y_re += floor_div(v_re[k] * table_rows[j][k], 1 << INTERP_COEF_FRAC);
          y_im += floor_div(v_im[k] * table_rows[j][k], 1 << INTERP_COEF_FRAC);
        end
        w_re   = floor_div(y_re, 4);
        w_im   = floor_div(y_im, 4);
        mag[j] = (w_re * w_re + w_im * w_im) >> INTERP_MAG_SHIFT;
      end

      // first local maximum no weaker than the edge point, else the largest candidate
      pick = INTERP_FIRST;
      for (int j = INTERP_FIRST; j <= INTERP_LAST; j++) begin
        bit peak = (mag[j] > mag[j-1]) && (mag[j] >= mag[j+1]);
        if (!found && peak && mag[j] < mag[8]) begin
          weak_peak_count++;
        end else if (!found && peak) begin
          found = 1'b1;
          pick  = j;
        end
      end
      if (found) begin
        longint n = mag[pick+1] - mag[pick-1];
        longint d = 2 * mag[pick] - mag[pick-1] - mag[pick+1];
        longint n_abs = (n < 0) ? -n : n;
        fraction = (8 * n_abs + d) / (2 * d);
        if (n < 0) fraction = -fraction;
        if (fraction == 4 || fraction == -4) edge_fraction_count++;
      end else begin
        no_peak_count++;
        for (int j = INTERP_FIRST + 1; j <= INTERP_LAST; j++) if (mag[j] > mag[pick]) pick = j;
      end

      return ((longint'(item.edge_index) - 1) * UNITS + 8 * pick + fraction + 2 * POS_MOD) %
          POS_MOD;
    endfunction
  endclass

  // ------------------------------------------------------------------
  // Error statistics per family
  // ------------------------------------------------------------------

  class error_stats;
    string name;
    int count;
    real sum;
    real sum_square;
    longint worst;

    function new(string label);
      name = label;
    endfunction

    function void add(longint error);
      count++;
      sum += real'(error);
      sum_square += real'(error) * real'(error);
      if ((error < 0 ? -error : error) > worst) worst = (error < 0) ? -error : error;
    endfunction

    function real bias();
      return (count == 0) ? 0.0 : sum / count;
    endfunction

    function real rms();
      return (count == 0) ? 0.0 : $sqrt(sum_square / count);
    endfunction

    function bit check(real bias_limit, real rms_limit, longint max_limit);
      bit pass = (count > 0) && ((bias() < 0 ? -bias() : bias()) <= bias_limit) &&
          (rms() <= rms_limit) && (worst <= max_limit);
      $display("%s: runs %4d  bias %6.2f  rms %6.2f  max %4d  (limits %.1f, %.1f, %0d)  %s", name,
               count, bias(), rms(), worst, bias_limit, rms_limit, max_limit, pass ? "ok" : "FAIL");
      return pass;
    endfunction
  endclass

  // ------------------------------------------------------------------
  // DUT
  // ------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic fpd_interp_start = 1'b0;
  logic [LOG2N-1:0] fpd_interp_edge_index = '0;
  logic [INTERP_TAPS*CIR_WORD_W-1:0] fpd_interp_samples = '0;
  logic fpd_interp_busy;
  logic fpd_interp_done;
  logic [POS_W-1:0] fpd_interp_first_path;

  always #1 clk = ~clk;

  sfu_fpd_interp_core #(
      .FFT_N(FFT_N)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .fpd_interp_start(fpd_interp_start),
      .fpd_interp_edge_index(fpd_interp_edge_index),
      .fpd_interp_samples(fpd_interp_samples),
      .fpd_interp_busy(fpd_interp_busy),
      .fpd_interp_done(fpd_interp_done),
      .fpd_interp_first_path(fpd_interp_first_path)
  );

  // second copy of the table for the reference
  logic [INTERP_POINT_W-1:0] table_point = '0;
  logic [INTERP_TAPS*INTERP_COEF_W-1:0] table_row;

  sfu_fpd_interp_coef u_table (
      .clk(clk),
      .fpd_interp_coef_point(table_point),
      .fpd_interp_coef_row(table_row)
  );

  // ------------------------------------------------------------------
  // Test
  // ------------------------------------------------------------------

  fpd_interp_model model;
  cir_builder builder;
  int errors;
  int mismatches;
  int runs;
  int done_count;

  always @(posedge clk) if (fpd_interp_done) done_count++;

  task automatic load_table();
    for (int j = 0; j < INTERP_POINTS; j++) begin
      @(negedge clk);
      table_point = j[INTERP_POINT_W-1:0];
      @(negedge clk);
      for (int k = 0; k < INTERP_TAPS; k++) begin
        model.table_rows[j][k] = longint'($signed(table_row[k*INTERP_COEF_W+:INTERP_COEF_W]));
      end
    end
  endtask

  // Drive one request from a falling edge and check it against the
  // reference. It starts in the first cycle that busy allows.
  task automatic run_case(fpd_interp_case item, output longint result);
    longint expected;
    int cycles = 0;
    while (fpd_interp_busy) @(negedge clk);
    fpd_interp_start = 1'b1;
    fpd_interp_edge_index = item.edge_index[LOG2N-1:0];
    fpd_interp_samples = item.packed_samples();
    @(negedge clk);
    fpd_interp_start = 1'b0;
    fpd_interp_samples = {(INTERP_TAPS * CIR_WORD_W) {1'bx}};
    cycles = 1;
    while (!fpd_interp_done) begin
      @(negedge clk);
      cycles++;
    end
    result   = longint'(fpd_interp_first_path);
    expected = model.position(item);
    runs++;
    if (result != expected) begin
      errors++;
      mismatches++;
      if (errors < 10) begin
        $error("%s edge %0d: got %0d, reference %0d", item.family, item.edge_index, result,
               expected);
      end
    end
    if (cycles != INTERP_LATENCY) begin
      errors++;
      if (errors < 10) $error("latency %0d, expected %0d", cycles, INTERP_LATENCY);
    end
  endtask

  function automatic longint wrap_error(longint result, longint truth);
    longint error = (result - truth + 2 * POS_MOD) % POS_MOD;
    if (error > POS_MOD / 2) error -= POS_MOD;
    return error;
  endfunction

  function automatic real uniform();
    return real'($urandom) / 4294967296.0;
  endfunction

  function automatic real random_amplitude();
    return 2.0 ** (16.0 + 6.0 * uniform());
  endfunction

  // single path at every 1/64 offset with random phases
  task automatic single_family(error_stats stats);
    longint result;
    for (int offset = 0; offset < UNITS; offset++) begin
      for (int repeat_index = 0; repeat_index < 4; repeat_index++) begin
        fpd_interp_case item;
        int location = $urandom_range(FFT_N - 1);
        real position = real'(offset) / UNITS;
        builder.clear();
        builder.amplitude = random_amplitude();
        builder.add_path(position, 1.0, 2.0 * PI * uniform());
        item = builder.make("single", location, 0.25, position);
        run_case(item, result);
        stats.add(wrap_error(result, item.truth));
      end
    end
  endtask

  // first path 6 dB below a reflection 2 ns later
  task automatic two_path_family(error_stats stats, real fraction, bit random_phase,
                                 real noise_level);
    real phases[5] = '{0.0, 0.5 * PI, PI, 1.5 * PI, 0.0};
    longint result;
    for (int offset = 0; offset < UNITS; offset++) begin
      for (int phase_index = 0; phase_index < 5; phase_index++) begin
        fpd_interp_case item;
        int location = $urandom_range(FFT_N - 1);
        real position = real'(offset) / UNITS;
        real first_phase = 2.0 * PI * uniform();
        real relative = (phase_index == 4 || random_phase) ? 2.0 * PI * uniform() :
            phases[phase_index];
        real used_fraction = (fraction > 0.0) ? fraction : 0.1 + 0.2 * uniform();
        builder.clear();
        builder.amplitude   = random_amplitude();
        builder.noise_level = noise_level;
        builder.add_path(position, 0.5, first_phase);
        builder.add_path(position + 2.0, 1.0, first_phase + relative);
        item = builder.make("two_path", location, used_fraction, position);
        run_case(item, result);
        stats.add(wrap_error(result, item.truth));
      end
    end
  endtask

  // random words, random scales and edges for the exact comparison
  task automatic random_family(int count);
    longint result;
    for (int run_index = 0; run_index < count; run_index++) begin
      fpd_interp_case item = new();
      int scale = $urandom_range(23);
      item.family = "random";
      item.edge_index = (run_index < 4) ? run_index % 2 * (FFT_N - 1) : $urandom_range(FFT_N - 1);
      for (int k = 0; k < INTERP_TAPS; k++) begin
        case (run_index)
          0: begin
            item.re[k] = 0;
            item.im[k] = 0;
          end
          1: begin
            item.re[k] = -(longint'(1) << 23);
            item.im[k] = -(longint'(1) << 23);
          end
          2: begin
            item.re[k] = (k % 2 == 1) ? (longint'(1) << 23) - 1 : -(longint'(1) << 23);
            item.im[k] = (k % 2 == 1) ? -(longint'(1) << 23) : (longint'(1) << 23) - 1;
          end
          // rising and falling ramps, which have no peak on the grid
          4: begin
            item.re[k] = longint'(1000) << (2 * k);
            item.im[k] = 0;
          end
          5: begin
            item.re[k] = 0;
            item.im[k] = -(longint'(1000) << (2 * (INTERP_TAPS - 1 - k)));
          end
          default: begin
            item.re[k] = longint'($signed(24'($urandom))) >>> (23 - scale);
            item.im[k] = longint'($signed(24'($urandom))) >>> (23 - scale);
          end
        endcase
      end
      run_case(item, result);
    end
  endtask

  // A narrow pulse one sample after the edge, as the correlation engine
  // gives for a single path. The FIR rings ahead of the edge into a small
  // maximum, which must not be taken for the path near 34.0.
  task automatic narrow_pulse();
    fpd_interp_case item = new();
    longint result;
    longint error;
    longint pulse_re[INTERP_TAPS] = '{-3458, 150639, 898526, 161100, 335, -7781};
    longint pulse_im[INTERP_TAPS] = '{903, 63918, 359540, 65641, 388, -2339};
    item.family = "narrow pulse";
    item.edge_index = 33;
    item.re = pulse_re;
    item.im = pulse_im;
    item.has_truth = 1'b1;
    item.truth = 34 * UNITS;
    run_case(item, result);
    error = wrap_error(result, item.truth);
    if (error > NARROW_LIMIT || error < -NARROW_LIMIT) begin
      errors++;
      $error("narrow pulse taken at %0d, expected %0d within %0d", result, item.truth,
             NARROW_LIMIT);
    end
    $display("narrow pulse: %0d (%0.3f samples)", result, real'(result) / UNITS);
  endtask

  // A reset in mid-operation drops the request. The next request starts in
  // the first cycle after the reset and is the only one to finish.
  task automatic reset_in_flight();
    fpd_interp_case item;
    longint result;
    int done_before;
    builder.clear();
    builder.amplitude = random_amplitude();
    builder.add_path(0.3, 1.0, 0.0);
    item = builder.make("reset", 17, 0.25, 0.3);
    @(negedge clk);
    fpd_interp_start = 1'b1;
    fpd_interp_edge_index = item.edge_index[LOG2N-1:0];
    fpd_interp_samples = item.packed_samples();
    @(negedge clk);
    fpd_interp_start = 1'b0;
    repeat ($urandom_range(INTERP_LATENCY - 2, 1)) @(negedge clk);
    done_before = done_count;
    rst_n = 1'b0;
    @(negedge clk);
    if (fpd_interp_busy || fpd_interp_done) begin
      errors++;
      $error("busy or done while in reset");
    end
    rst_n = 1'b1;
    run_case(item, result);
    repeat (INTERP_LATENCY + 4) @(negedge clk);
    if (done_count != done_before + 1) begin
      errors++;
      $error("%0d done pulses after a reset, expected one", done_count - done_before);
    end
  endtask

  initial begin
    error_stats single_stats;
    error_stats two_stats;
    error_stats two_random_stats;
    error_stats two_threshold_stats;
    error_stats two_noise_stats;
    bit pass;

    model = new();
    builder = new();
    single_stats = new("single path");
    two_stats = new("two path, fixed phases");
    two_random_stats = new("two path, random phases");
    two_threshold_stats = new("two path, threshold 0.1-0.3");
    two_noise_stats = new("two path, noise at -40 dB");

    load_table();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // first request right after reset
    random_family(400);
    single_family(single_stats);
    two_path_family(two_stats, 0.25, 1'b0, 0.0);
    two_path_family(two_random_stats, 0.25, 1'b1, 0.0);
    two_path_family(two_threshold_stats, 0.0, 1'b1, 0.0);
    two_path_family(two_noise_stats, 0.25, 1'b1, NOISE_LEVEL);
    narrow_pulse();
    reset_in_flight();

    pass = (errors == 0);
    $display("exact comparison: %0d runs, %0d mismatches, %0d errors in all", runs, mismatches,
             errors);
    $display("reference paths: %0d without a peak, %0d with a fraction of 4, %0d at full scale",
             model.no_peak_count, model.edge_fraction_count, model.full_scale_count);
    $display("reference paths: %0d maxima below the edge passed over", model.weak_peak_count);
    if (model.no_peak_count == 0 || model.edge_fraction_count == 0 ||
        model.weak_peak_count == 0) begin
      errors++;
      $error("a reference path was never taken");
    end
    pass = (errors == 0);
    pass &= single_stats.check(SINGLE_BIAS_LIMIT, SINGLE_RMS_LIMIT, SINGLE_MAX_LIMIT);
    pass &= two_stats.check(TWO_BIAS_LIMIT, TWO_RMS_LIMIT, TWO_MAX_LIMIT);
    pass &= two_random_stats.check(TWO_BIAS_LIMIT, TWO_RMS_LIMIT, TWO_MAX_LIMIT);
    pass &= two_threshold_stats.check(TWO_BIAS_LIMIT, TWO_RMS_LIMIT, TWO_MAX_LIMIT);
    pass &= two_noise_stats.check(TWO_BIAS_LIMIT, NOISE_RMS_LIMIT, NOISE_MAX_LIMIT);
    if (pass) begin
      $display("PASS");
    end else begin
      $error("FAIL");
    end
    $finish;
  end

  initial begin
    #2000000;
    $error("FAIL: timeout");
    $finish;
  end

endmodule
