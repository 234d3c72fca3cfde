// Reference model of the ranging and tracking arithmetic, wide integers

class rngtrk_model;
  typedef logic signed [127:0] wide_t;

  int unsigned ctrl_count;
  int unsigned fft_n;
  bit [15:0] alpha;
  bit [15:0] beta;
  bit [31:0] dt_limit;

  bit state_valid[8];
  wide_t state_r[8];
  wide_t state_v[8];
  bit [39:0] state_t[8];

  function new(int unsigned ctrl_count, int unsigned fft_n);
    this.ctrl_count = ctrl_count;
    this.fft_n = fft_n;
    foreach (state_valid[c]) state_valid[c] = 0;
  endfunction

  static function wide_t s40(bit [39:0] x);
    return wide_t'({{88{x[39]}}, x});
  endfunction

  static function wide_t asr(wide_t x, int k);
    return x >>> k;
  endfunction

  static function wide_t saturate(wide_t x, int bits);
    wide_t max_value;
    wide_t min_value;
    max_value = (wide_t'(1) <<< (bits - 1)) - 1;
    min_value = -(wide_t'(1) <<< (bits - 1));
    if (x > max_value) return max_value;
    if (x < min_value) return min_value;
    return x;
  endfunction

  static function bit [127:0] entry(bit [3:0] kind, bit [3:0] status, bit [7:0] tag, bit [2:0] ctrl,
                                    bit [39:0] time_value, bit [23:0] value24, bit [31:0] value32);
    bit [127:0] e;
    e = '0;
    e[3:0] = kind;
    e[7:4] = status;
    e[15:8] = tag;
    e[18:16] = ctrl;
    e[71:32] = time_value;
    e[95:72] = value24;
    e[127:96] = value32;
    return e;
  endfunction

  // time of flight from one exchange, status in the upper word
  function void ranging(input bit hit, input bit [39:0] tx1, input bit [39:0] rx2,
                        input bit [15:0] d2, input bit [39:0] tx3, input bit [39:0] rx1,
                        input bit [39:0] tx2, input bit [39:0] rx3, output bit [3:0] status,
                        output bit [23:0] tof);
    wide_t ra, da, rb, db, den, num, magnitude, quotient, limit;
    status = 0;
    tof = 0;
    if (!hit) begin
      status = 9;
      return;
    end
    ra = s40(rx2 - tx1);
    da = s40(tx3 - rx2);
    rb = s40(rx3 - tx2);
    db = s40(tx2 - rx1);
    limit = wide_t'(1) <<< 32;
    if (ra < 0 || da < 0 || rb < 0 || db < 0 || ra >= limit || da >= limit || rb >= limit || db >= limit)
    begin
      status = 10;
      return;
    end
    den = ra + rb + da + db;
    if (den == 0) begin
      status = 11;
      return;
    end
    num = ra * rb - da * db + wide_t'($signed(d2)) * wide_t'(fft_n * 32) * (ra + da - rb - db);
    magnitude = (num < 0) ? -num : num;
    quotient = (magnitude * 256) / den;
    if (num < 0) quotient = -quotient;
    quotient = saturate(quotient, 24);
    tof = quotient[23:0];
  endfunction

  function wide_t predict_value(int c, bit [39:0] tp);
    return saturate(state_r[c] + asr(state_v[c] * s40(tp - state_t[c]), 32), 32);
  endfunction

  // range command, returns its result entry
  function bit [127:0] range_command(bit [2:0] ctrl, bit [7:0] tag, bit [39:0] tp, bit hit,
                                     bit [39:0] tx1, bit [39:0] rx2, bit [15:0] d2, bit [39:0] tx3,
                                     bit [39:0] rx1, bit [39:0] tx2, bit [39:0] rx3);
    bit [ 3:0] status;
    bit [23:0] tof;
    bit [39:0] tk;
    wide_t z, dt, rp, e, gain, divisor, pr;
    int c;
    ranging(hit, tx1, rx2, d2, tx3, rx1, tx2, rx3, status, tof);
    tk = hit ? rx2 : 40'd0;
    if (status != 0) return entry(3, status, tag, ctrl, tk, 0, 0);
    if (ctrl >= ctrl_count) return entry(3, 12, tag, ctrl, tk, 0, 0);
    c  = ctrl;
    z  = wide_t'($signed(tof));
    dt = s40(tk - state_t[c]);
    if (!state_valid[c] || dt <= 0 || dt > wide_t'(dt_limit) * 128) begin
      state_r[c] = z;
      state_v[c] = 0;
    end else begin
      rp = state_r[c] + asr(state_v[c] * dt, 32);
      e = z - rp;
      state_r[c] = saturate(rp + asr(wide_t'(alpha) * e, 16), 32);
      divisor = (dt > 65536) ? dt : 65536;
      gain = (wide_t'(beta) <<< 40) / divisor;
      state_v[c] = saturate(state_v[c] + asr(gain * e, 24), 32);
    end
    state_t[c] = tk;
    state_valid[c] = 1;
    pr = predict_value(c, tp);
    return entry(3, 0, tag, ctrl, tk, tof, pr[31:0]);
  endfunction

  // predict request, one entry per requested controller
  function void predict_command(bit [7:0] mask, bit [39:0] tp, ref bit [127:0] results[$]);
    wide_t pr;
    for (int c = 0; c < ctrl_count; c++) begin
      if (mask[c]) begin
        if (state_valid[c]) begin
          pr = predict_value(c, tp);
          results.push_back(entry(4, 0, 0, c[2:0], tp, state_v[c][31:8], pr[31:0]));
        end else begin
          results.push_back(entry(4, 12, 0, c[2:0], tp, 0, 0));
        end
      end
    end
  endfunction

  function void clear(int c);
    state_valid[c] = 0;
  endfunction

  // invalidate every state whose age is negative or over the limit
  function void age(bit [39:0] now);
    wide_t age_value;
    for (int c = 0; c < ctrl_count; c++) begin
      age_value = s40(now - state_t[c]);
      if (state_valid[c] && (age_value < 0 || age_value > wide_t'(dt_limit) * 128))
        state_valid[c] = 0;
    end
  endfunction
endclass
