// Expected drift estimate of a frame, from its noiseless samples at antenna A

// d in units of 2^-24 sample
typedef struct {
  bit valid;
  real low;
  real high;
  real nominal;
  real sigma;
  real sigmas;
  real truncation;
  real dc;
  real bound;
  real snr;
  int runs;
} sfu_aoa_drift_t;

// Only static functions, because constructing an object would take a draw from the
// calling thread's generator and change the stimulus that follows.
class sfu_aoa_drift;
  localparam real TWO_PI = 6.28318530717959;
  localparam real RATIO = 10082.0 / 65536.0;
  localparam int PHASES = 5;

  // The CORDIC's 20 micro-rotations with rounded angles (up to 16 LSB of 2^-20 turn), the
  // shift of the step at N = 1,024 (3 LSB) and the floor of d, in units of d.
  localparam real QUANTIZATION = 64.0;

  // The estimate ends with symbol s_e - 2 or s_e - 3 and holds K products, so the
  // samples run from symbol s_e - 3 - K of the aligned position, less two chips, to the
  // end of symbol s_e - 2, plus two chips.
  static function longint window_start(int fft_n, int slip_start, int products);
    return longint'(slip_start - 3 - products) * fft_n - 8;
  endfunction

  static function int window_length(int fft_n, int products);
    return (products + 2) * fft_n + 16;
  endfunction

  static function real magnitude(real re, real im);
    real a;
    real b;
    a = (re < 0.0) ? -re : re;
    b = (im < 0.0) ? -im : im;
    return (a > b) ? a + b / 2.0 : b + a / 2.0;
  endfunction

  static function real wrap_angle(real angle, real reference);
    while (angle - reference > TWO_PI / 2.0) angle -= TWO_PI;
    while (angle - reference < -TWO_PI / 2.0) angle += TWO_PI;
    return angle;
  endfunction

  static function real to_drift(real step_rad);
    return step_rad / TWO_PI * RATIO * 16777216.0;
  endfunction

  // Samples re, im start at window_start() from the aligned position. Symbol j at chip
  // phase offset i (-2 to 2) starts 4i + jN after it. A phase counts at a symbol when its
  // magnitude lies within the noise margin of the strongest one's.
  static function sfu_aoa_drift_t estimate(real re[], real im[], int fft_n, int code[],
                                           int products, real noise_var, real n_sigma,
                                           int dc_shift = 0);
    sfu_aoa_drift_t result;
    int chip_count;
    int nonzero;
    int symbols;
    real chip_re[];
    real chip_im[];
    real corr_re[][PHASES];
    real corr_im[][PHASES];
    real mag[][PHASES];
    bit usable[][PHASES];
    real sigma_corr;
    real margin;
    real reference;
    bit have_reference;
    real step;
    real weakest;
    real sigma_rad;
    real lsb;
    real residual;
    int code_sum;
    int changes;
    int best;
    int pick[];

    result.valid = 0;
    result.sigmas = n_sigma;
    chip_count = fft_n / 4;
    symbols = products + 2;
    nonzero = 0;
    code_sum = 0;
    foreach (code[m]) begin
      if (code[m] != 0) nonzero++;
      code_sum += code[m];
    end
    if (re.size() < window_length(fft_n, products)) return result;

    // chip sums on the correlator's chip grid
    chip_re = new[symbols * chip_count + 4];
    chip_im = new[symbols * chip_count + 4];
    foreach (chip_re[q]) begin
      chip_re[q] = re[4*q] + re[4*q+1] + re[4*q+2] + re[4*q+3];
      chip_im[q] = im[4*q] + im[4*q+1] + im[4*q+2] + im[4*q+3];
    end

    // correlations at five chip phases around the aligned one
    corr_re = new[symbols];
    corr_im = new[symbols];
    mag = new[symbols];
    usable = new[symbols];
    for (int j = 0; j < symbols; j++) begin
      for (int i = 0; i < PHASES; i++) begin
        real sum_re;
        real sum_im;
        sum_re = 0.0;
        sum_im = 0.0;
        for (int m = 0; m < chip_count; m++) begin
          if (code[m] == 0) continue;
          sum_re += code[m] * chip_re[j*chip_count+i+m];
          sum_im += code[m] * chip_im[j*chip_count+i+m];
        end
        corr_re[j][i] = sum_re;
        corr_im[j][i] = sum_im;
        mag[j][i] = magnitude(sum_re, sum_im);
      end
    end

    // The magnitude max + min/2 moves by at most 1.118 times the noise of the correlation,
    // so the difference of two phases has at most 1.58 times its deviation.
    sigma_corr = $sqrt(4.0 * nonzero * noise_var);
    margin = n_sigma * 1.58 * sigma_corr;
    changes = 0;
    for (int j = 0; j < symbols; j++) begin
      real strongest;
      int count;
      strongest = 0.0;
      for (int i = 0; i < PHASES; i++) if (mag[j][i] > strongest) strongest = mag[j][i];
      count = 0;
      for (int i = 0; i < PHASES; i++) begin
        usable[j][i] = (strongest > 0.0 && mag[j][i] >= strongest - margin);
        if (usable[j][i]) count++;
      end
      if (count > 1 && j > 0 && j < symbols - 1) changes++;
    end

    // The tracker follows the strongest phase. A clean move from one phase to the next
    // between two symbols leaves no phase usable over the whole window, so that pick is
    // counted as a change and its own window is added below.
    pick = new[symbols];
    for (int j = 0; j < symbols; j++) begin
      pick[j] = 0;
      for (int i = 1; i < PHASES; i++) if (mag[j][i] > mag[j][pick[j]]) pick[j] = i;
      if (j > 0 && j < symbols - 1 && pick[j] != pick[j-1]) changes++;
    end
    if (changes > products - 1) changes = products - 1;
    result.runs = 1 + changes;

    // Each fixed window on one phase gives a step. Where the pick may move between
    // phases, the step is a weighted mean of single products, so their range holds it.
    best = 0;
    for (int i = 1; i < PHASES; i++) if (mag[symbols-1][i] > mag[symbols-1][best]) best = i;
    result.low = 1.0e30;
    result.high = -1.0e30;
    result.nominal = 1.0e30;
    have_reference = 0;
    reference = 0.0;
    weakest = 1.0e30;
    for (int w = 0; w < 2; w++) begin
      for (int i = 0; i < PHASES; i++) begin
        real sum_re;
        real sum_im;
        bit whole;
        sum_re = 0.0;
        sum_im = 0.0;
        whole = 1;
        for (int j = w + 1; j <= w + products; j++) begin
          real product_re;
          real product_im;
          if (!usable[j][i] || !usable[j-1][i]) begin
            whole = 0;
            continue;
          end
          product_re = corr_re[j][i] * corr_re[j-1][i] + corr_im[j][i] * corr_im[j-1][i];
          product_im = corr_im[j][i] * corr_re[j-1][i] - corr_re[j][i] * corr_im[j-1][i];
          sum_re += product_re;
          sum_im += product_im;
          for (int k = j - 1; k <= j; k++) begin
            real amplitude;
            amplitude = $sqrt(corr_re[k][i] * corr_re[k][i] + corr_im[k][i] * corr_im[k][i]);
            if (amplitude < weakest) weakest = amplitude;
          end
          if (changes > 0) begin
            step = $atan2(product_im, product_re);
            if (!have_reference) reference = step;
            have_reference = 1;
            step = wrap_angle(step, reference);
            if (step < result.low) result.low = step;
            if (step > result.high) result.high = step;
          end
        end
        if (!whole) continue;
        step = $atan2(sum_im, sum_re);
        if (!have_reference) reference = step;
        have_reference = 1;
        step = wrap_angle(step, reference);
        if (step < result.low) result.low = step;
        if (step > result.high) result.high = step;
        if (w == 1 && i == best) result.nominal = step;
      end

      // the strongest phase of every symbol, as the tracker picks it
      begin
        real sum_re;
        real sum_im;
        sum_re = 0.0;
        sum_im = 0.0;
        for (int j = w + 1; j <= w + products; j++) begin
          sum_re += corr_re[j][pick[j]] * corr_re[j-1][pick[j-1]] +
              corr_im[j][pick[j]] * corr_im[j-1][pick[j-1]];
          sum_im += corr_im[j][pick[j]] * corr_re[j-1][pick[j-1]] -
              corr_re[j][pick[j]] * corr_im[j-1][pick[j-1]];
          for (int k = j - 1; k <= j; k++) begin
            real amplitude;
            amplitude = $sqrt(corr_re[k][pick[k]] * corr_re[k][pick[k]] +
                              corr_im[k][pick[k]] * corr_im[k][pick[k]]);
            if (amplitude < weakest) weakest = amplitude;
          end
        end
        step = $atan2(sum_im, sum_re);
        if (!have_reference) reference = step;
        have_reference = 1;
        step = wrap_angle(step, reference);
        if (step < result.low) result.low = step;
        if (step > result.high) result.high = step;
      end
    end
    if (!have_reference || weakest <= 0.0 || weakest >= 1.0e30) return result;
    if (result.nominal < result.low || result.nominal > result.high)
      result.nominal = (result.low + result.high) / 2.0;

    // Noise: the first-order terms of adjacent products cancel but at the ends of each run
    // on one phase, and the noise-by-noise terms add over the K products.
    if (noise_var > 0.0) begin
      result.snr = weakest * weakest / (2.0 * sigma_corr * sigma_corr);
      sigma_rad = $sqrt(result.runs / (result.snr * products * products) +
                        1.0 / (2.0 * products * result.snr * result.snr));
    end else begin
      result.snr = 0.0;
      sigma_rad = 0.0;
    end

    // Only the top 15 bits of a correlation enter the products. The cut is an offset of
    // less than one LSB per component, which also cancels within a run.
    lsb = 2.0 ** ($clog2(fft_n) - 5);
    result.truncation = to_drift(2.0 * 1.4143 * lsb * result.runs / (products * weakest));

    // A DC estimate frozen at detection leaves a residual that enters every correlation
    // as a fixed offset of 4 r times the code's sum. The estimate follows the signal's own
    // mean, at most that of a symbol, and the noise averaged over 2^(k+1) samples.
    result.dc = 0.0;
    if (dc_shift > 0) begin
      residual = 0.0;
      for (int j = 0; j < symbols; j++) begin
        real mean_re;
        real mean_im;
        mean_re = 0.0;
        mean_im = 0.0;
        for (int n = 0; n < fft_n; n++) begin
          mean_re += re[8+j*fft_n+n];
          mean_im += im[8+j*fft_n+n];
        end
        mean_re = mean_re / fft_n;
        mean_im = mean_im / fft_n;
        if ($sqrt(mean_re * mean_re + mean_im * mean_im) > residual)
          residual = $sqrt(mean_re * mean_re + mean_im * mean_im);
      end
      residual += n_sigma * $sqrt(2.0 * noise_var / (2.0 ** (dc_shift + 1)));
      if (code_sum < 0) code_sum = -code_sum;
      result.dc = to_drift(2.0 * 4.0 * residual * code_sum * result.runs / (products * weakest));
    end

    result.low = to_drift(result.low);
    result.high = to_drift(result.high);
    result.nominal = to_drift(result.nominal);
    result.sigma = to_drift(sigma_rad);
    result.bound = n_sigma * result.sigma + result.truncation + result.dc + QUANTIZATION;
    result.valid = 1;
    return result;
  endfunction

  static function bit passes(sfu_aoa_drift_t result, int drift);
    return result.valid && real'(drift) >= result.low - result.bound &&
        real'(drift) <= result.high + result.bound;
  endfunction

  static function string describe(sfu_aoa_drift_t result, int drift);
    return $sformatf(
        "drift %0d, expected %0.0f (%0.0f to %0.0f), bound %0.0f = %0.0f x sigma %0.0f + %0.0f + %0.0f + %0.0f, SNR %0.1f dB, %0d run(s) on one phase",
        drift, result.nominal, result.low, result.high, result.bound, result.sigmas,
        result.sigma, result.truncation, result.dc, QUANTIZATION,
        (result.snr > 0.0) ? 10.0 * $log10(result.snr) : 0.0, result.runs);
  endfunction
endclass
