// Reference arithmetic of the angle unit, from the interface specification

class aoa_angle_model;

  static const int ALPHA[14] = '{8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1};

  static function int bit_length(longint unsigned value);
    int length = 0;
    while (value != 0) begin
      value >>= 1;
      length++;
    end
    return length;
  endfunction

  static function longint magnitude(longint value);
    return (value < 0) ? -value : value;
  endfunction

  // sigma, x and y of a vector
  static function void normalize(longint re, longint im, output int sigma, output int x,
                                 output int y);
    longint m = (magnitude(re) > magnitude(im)) ? magnitude(re) : magnitude(im);
    sigma = bit_length(m) - 15;
    if (sigma < 0) sigma = 0;
    x = int'(re >>> sigma);
    y = int'(im >>> sigma);
  endfunction

  // the three steps of the vectoring CORDIC, phase in 2^-16 turn
  static function int cordic(int x_in, int y_in);
    longint x = x_in;
    longint y = y_in;
    longint z = 0;
    longint next_x;
    if (x < 0) begin
      x = -x;
      y = -y;
      z = 32768;
    end
    for (int i = 0; i < 14; i++) begin
      if (y >= 0) begin
        next_x = x + (y >>> i);
        y = y - (x >>> i);
        z = z + ALPHA[i];
      end else begin
        next_x = x - (y >>> i);
        y = y + (x >>> i);
        z = z - ALPHA[i];
      end
      x = next_x;
    end
    return int'(z & 16'hFFFF);
  endfunction

  // a 16-bit value read as signed
  static function int to_signed16(int value);
    value = value & 16'hFFFF;
    return (value >= 32768) ? value - 65536 : value;
  endfunction

  // min(65,535, floor(a * 2^e / b)) for b > 0
  static function int scaled_quotient(longint unsigned a, int e, longint unsigned b);
    bit [191:0] numerator = a;
    bit [191:0] denominator = b;
    bit [191:0] quotient;
    if (e >= 0) numerator = numerator << e;
    else denominator = denominator << (-e);
    quotient = numerator / denominator;
    return (quotient > 65535) ? 65535 : int'(quotient);
  endfunction

endclass

// Window sums of one frame, as the product unit holds them
class aoa_frame_sums;
  int window;
  longint p_re[64];
  longint p_im[64];
  longint unsigned e_a[64];
  longint unsigned e_b[64];
  longint unsigned noise;
  bit saturated;

  function new(int window);
    this.window = window;
    clear();
  endfunction

  function void clear();
    for (int k = 0; k < 64; k++) begin
      p_re[k] = 0;
      p_im[k] = 0;
      e_a[k]  = 0;
      e_b[k]  = 0;
    end
    noise = 0;
    saturated = 0;
  endfunction

  function longint unsigned energy(int k);
    return e_a[k] + e_b[k];
  endfunction
endclass

// Settings and frame information that enter an entry
class aoa_frame_info;
  int noise_factor;
  int peak_frac;
  int span_lo;
  int span_hi;
  int offset;
  int table_entry[65];
  int symbols;
  longint unsigned base_time;
  longint unsigned marker_time;
  int drift;
  int slip_start;
endclass

// The fields of an entry, and the entry the specification predicts
class aoa_expected;
  bit found;
  int tap;
  longint unsigned threshold;
  longint unsigned peak;
  int sigma;
  int x;
  int y;
  int raw;
  int psi;
  int clamped;
  bit outside;
  int angle;
  int coherence;
  int ratio;
  int coherence_exp;
  int ratio_exp;
  int status;
  bit [31:0] words[10];

  function void predict(aoa_frame_sums sums, aoa_frame_info info);
    longint unsigned e;
    longint unsigned noise_term;
    longint unsigned peak_term;
    int u;
    int index;
    int fraction;
    int sigma_a;
    int sigma_b;
    longint unsigned e_a;
    longint unsigned e_b;
    longint unsigned path_time;

    // threshold and leading edge
    peak = 0;
    for (int k = 0; k < sums.window; k++) if (sums.energy(k) > peak) peak = sums.energy(k);
    noise_term = (longint'(info.noise_factor) * sums.noise) >> 4;
    peak_term = (longint'(info.peak_frac) * peak) >> 8;
    threshold = (noise_term > peak_term) ? noise_term : peak_term;
    found = 0;
    tap = 0;
    for (int k = 0; k < sums.window; k++) begin
      if (sums.energy(k) > threshold) begin
        found = 1;
        tap   = k;
        break;
      end
    end

    raw = 0;
    psi = 0;
    angle = 0;
    coherence = 0;
    ratio = 0;
    outside = 0;
    x = 0;
    y = 0;
    if (found) begin
      aoa_angle_model::normalize(sums.p_re[tap], sums.p_im[tap], sigma, x, y);
      raw = aoa_angle_model::cordic(x, y);
      psi = aoa_angle_model::to_signed16(raw - info.offset);
      clamped = psi;
      if (psi < aoa_angle_model::to_signed16(info.span_lo)) begin
        clamped = aoa_angle_model::to_signed16(info.span_lo);
        outside = 1;
      end else if (psi > aoa_angle_model::to_signed16(info.span_hi)) begin
        clamped = aoa_angle_model::to_signed16(info.span_hi);
        outside = 1;
      end
      u = clamped + 32768;
      index = u >> 10;
      fraction = u % 1024;
      angle = info.table_entry[index] +
          (((info.table_entry[index+1] - info.table_entry[index]) * fraction) >>> 10);

      sigma_a = aoa_angle_model::bit_length(sums.e_a[tap]) - 16;
      sigma_b = aoa_angle_model::bit_length(sums.e_b[tap]) - 16;
      if (sigma_a < 0) sigma_a = 0;
      if (sigma_b < 0) sigma_b = 0;
      e_a = sums.e_a[tap] >> sigma_a;
      e_b = sums.e_b[tap] >> sigma_b;
      coherence_exp = 2 * sigma - sigma_a - sigma_b + 15;
      ratio_exp = sigma_b - sigma_a + 8;
      if (e_a * e_b == 0) coherence = 0;
      else
        coherence = aoa_angle_model::scaled_quotient(
            longint'(x) * x + longint'(y) * y, coherence_exp, e_a * e_b
        );
      if (e_a == 0) ratio = 65535;
      else ratio = aoa_angle_model::scaled_quotient(e_b, ratio_exp, e_a);
    end

    if (sums.saturated) status = 4;
    else if (!found) status = 1;
    else if (tap == 0) status = 2;
    else if (outside) status = 3;
    else status = 0;

    // words, tag left at 0
    foreach (words[w]) words[w] = 0;
    words[0] = status | (info.symbols << 16);
    words[6] = sums.noise[31:0];
    words[7] = (sums.noise[39:32] << 8) | (info.slip_start << 16);
    words[8] = info.base_time[31:0];
    words[9] = info.base_time[39:32] | ((info.drift & 24'hFFFFFF) << 8);
    if (found) begin
      e = sums.energy(tap);
      path_time = (info.marker_time + 64 * tap) & 40'hFF_FFFF_FFFF;
      words[1] = (angle & 16'hFFFF) | ((psi & 16'hFFFF) << 16);
      words[2] = raw | (tap << 16) | (path_time[39:32] << 24);
      words[3] = path_time[31:0];
      words[4] = coherence | (ratio << 16);
      words[5] = e[31:0];
      words[7] |= e[39:32];
    end
  endfunction

  function void predict_error(int error_status);
    foreach (words[w]) words[w] = 0;
    status   = error_status;
    words[0] = error_status;
  endfunction
endclass
