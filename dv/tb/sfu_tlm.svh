// Transaction-level model of the block's results

// The ranging numerator and the tracker products need up to about 100 bits, so every exact
// value is kept in 128 bits.
typedef logic signed [127:0] wide_t;

class sfu_tlm;
  int fft_n;
  int ctrl_count;
  int fifo_depth;
  int acc_width;
  sfu_scoreboard scoreboard;

  // What the test knows of the next frame's samples at the accumulator input: the largest
  // component magnitude any sample can have, and the smallest peak component that one
  // accumulated symbol is sure to add coherently (0 when the test makes no such claim).
  int sample_bound;
  real coherent_peak;

  // configuration mirror
  int ant_delay_tx;
  longint trk_alpha;
  longint trk_beta;
  longint trk_dt_limit;
  longint pres_time;
  int rx_tag;
  int acc_symbols;

  // timestamp buffers
  bit tx_valid[16];
  bit [7:0] tx_tag[16];
  longint tx_time[16];
  bit rx_valid[16];
  bit [7:0] rx_tag_buf[16];
  longint rx_time[16];
  int rx_drift2[16];

  // tracker state
  bit trk_valid[8];
  wide_t trk_r[8];
  wide_t trk_v[8];
  longint trk_t[8];

  // result FIFO occupancy
  int fifo_level;
  bit fifo_overflow;
  int fifo_dropped;

  // IRQ_STATUS bits 4:0 that the results since the last clear must have set
  bit [4:0] irq_events;

  function new(int fft_n, int ctrl_count, int fifo_depth, sfu_scoreboard scoreboard);
    this.fft_n = fft_n;
    this.ctrl_count = ctrl_count;
    this.fifo_depth = fifo_depth;
    this.scoreboard = scoreboard;
    acc_width = 20;
    sample_bound = 512;
    coherent_peak = 0.0;
    reset();
  endfunction

  // state after rst_n
  function void reset();
    ant_delay_tx = 0;
    trk_alpha = 'h4000;
    trk_beta = 'h0800;
    trk_dt_limit = 50_000_000;
    pres_time = 0;
    rx_tag = 0;
    acc_symbols = 64;
    for (int i = 0; i < 16; i++) begin
      tx_valid[i] = 0;
      rx_valid[i] = 0;
    end
    for (int c = 0; c < 8; c++) trk_valid[c] = 0;
    scoreboard.coverage.note_tracker_reset();
    fifo_level = 0;
    fifo_overflow = 0;
    fifo_dropped = 0;
    irq_events = 0;
  endfunction

  // exact integer helpers
  static function wide_t s40(longint x);
    bit [39:0] bits;
    bits = x[39:0];
    return wide_t'($signed({{88{bits[39]}}, bits}));
  endfunction

  static function wide_t asr(wide_t x, int k);
    return x >>> k;
  endfunction

  static function wide_t sat(wide_t x, int width);
    wide_t top;
    wide_t bottom;
    top = (wide_t'(1) <<< (width - 1)) - 1;
    bottom = -(wide_t'(1) <<< (width - 1));
    if (x > top) return top;
    if (x < bottom) return bottom;
    return x;
  endfunction

  // result FIFO
  function void push(sfu_expect item);
    if (fifo_level < fifo_depth) begin
      fifo_level++;
      scoreboard.add(item);
      case (item.result.kind)
        RES_TYPE_RX: irq_events[IRQ_RX_BIT] = 1;
        RES_TYPE_TX: irq_events[IRQ_TX_BIT] = 1;
        default: irq_events[IRQ_TRK_BIT] = 1;
      endcase
      if (item.result.status != ST_OK) irq_events[IRQ_ERROR_BIT] = 1;
    end else begin
      fifo_overflow = 1;
      fifo_dropped++;
      irq_events[IRQ_OVERFLOW_BIT] = 1;
      scoreboard.coverage.sample_drop(item.result.kind);
    end
  endfunction

  function void popped();
    if (fifo_level > 0) fifo_level--;
  endfunction

  function void flush();
    fifo_level = 0;
    fifo_overflow = 0;
    scoreboard.clear();
  endfunction

  // TX results
  function longint tx_stamp(longint launch, int symbols);
    longint count;
    count = (symbols == 0) ? 1024 : symbols;
    return wrap40(launch + count * fft_n * 64 + ant_delay_tx);
  endfunction

  function void expect_tx(longint launch, int symbols, bit [7:0] tag, bit [3:0] status,
                          string what);
    sfu_result result;
    sfu_expect item;
    result = new();
    result.kind = RES_TYPE_TX;
    result.status = status;
    result.tag = tag;
    result.ctrl = 0;
    result.stamp = (status == ST_OK) ? tx_stamp(launch, symbols) : wrap40(launch);
    result.value24 = 0;
    result.value32 = 0;
    item = new(result, what);
    push(item);
    if (status == ST_OK) scoreboard.coverage.sample_tx_stamp(launch, result.stamp);
    if (status == ST_OK) begin
      tx_valid[tag[3:0]] = 1;
      tx_tag[tag[3:0]]   = tag;
      tx_time[tag[3:0]]  = result.stamp;
    end
  endfunction

  // Accumulator saturation of a frame with kused_low to kused_high accumulated symbols:
  // 0 clean, 1 clipped, -1 too close to call. A front-end sample component lies in
  // -512..511, so every add is clean while the count times the bound stays in range. A clip
  // is only claimed with a margin of half the range, because noise and the carrier loop
  // take a little off the coherent sum.
  function int acc_sat_reckon(int kused_low, int kused_high);
    longint top;
    longint positive;
    longint negative;
    top = longint'(1) << (acc_width - 1);
    positive = (sample_bound < 511) ? sample_bound : 511;
    negative = (sample_bound < 512) ? sample_bound : 512;
    if (longint'(kused_high) * positive <= top - 1 && longint'(kused_high) * negative <= top)
      return 0;
    if (coherent_peak > 0.0 && real'(kused_low) * coherent_peak >= 1.5 * real'(top)) return 1;
    return -1;
  endfunction

  function int acc_count();
    return (acc_symbols == 0 || acc_symbols > 1024) ? 1024 : acc_symbols;
  endfunction

  // saturation bit of an RX entry and of its CIR header
  function void expect_acc_sat(sfu_expect item, int kused);
    int flag;
    flag = (kused < 0) ? acc_sat_reckon(1, acc_count()) : acc_sat_reckon(kused, kused);
    if (flag < 0) item.ignore(ENTRY_ACC_SAT_BIT, 1);
    else item.result.acc_sat = flag[0];
    scoreboard.expect_cir_acc_sat(item.result.tag, flag);
  endfunction

  // RX results
  function void expect_rx_ok(real true_time, real delta, int kused, longint tolerance, string what);
    sfu_result result;
    sfu_expect item;
    result = new();
    result.kind = RES_TYPE_RX;
    result.status = ST_OK;
    result.tag = rx_tag[7:0];
    result.ctrl = 0;
    result.stamp = 0;
    result.value24 = 0;
    result.value32 = kused;
    item = new(result, what);
    item.ignore(ENTRY_TIME_LSB, TIME_W);
    item.ignore(ENTRY_VALUE24_LSB, 24);
    item.ignore(ENTRY_VALUE32_LSB + 16, 16);
    if (kused < 0) item.ignore(ENTRY_VALUE32_LSB, 16);
    item.rx_bound = 1;
    item.rx_true_time = true_time;
    item.rx_delta = delta;
    item.rx_fft_n = fft_n;
    item.rx_tolerance = tolerance;
    expect_acc_sat(item, kused);
    push(item);
    rx_tag = (rx_tag + 1) & 255;
  endfunction

  function void expect_rx_error(bit [3:0] status, string what);
    sfu_result result;
    sfu_expect item;
    result = new();
    result.kind = RES_TYPE_RX;
    result.status = status;
    result.tag = rx_tag[7:0];
    result.ctrl = 0;
    result.stamp = 0;
    result.value24 = 0;
    result.value32 = 0;
    item = new(result, what);
    item.ignore(ENTRY_VALUE24_LSB, 24);
    item.ignore(ENTRY_VALUE32_LSB, 32);
    if (status == ST_RX_NO_PATH) expect_acc_sat(item, -1);
    push(item);
    rx_tag = (rx_tag + 1) & 255;
  endfunction

  // the DUT's own RX timestamp goes into the buffer model
  function void record_rx(sfu_result actual);
    if (actual.kind != RES_TYPE_RX || actual.status != ST_OK) return;
    rx_valid[actual.tag[3:0]] = 1;
    rx_tag_buf[actual.tag[3:0]] = actual.tag;
    rx_time[actual.tag[3:0]] = actual.stamp;
    rx_drift2[actual.tag[3:0]] = $signed(actual.value32[31:16]);
  endfunction

  // ranging arithmetic
  function void ranging(longint tx1, longint rx2, int drift2, longint tx3, longint rx1r,
                        longint tx2r, longint rx3r, output bit [3:0] status, output wide_t tof);
    wide_t ra;
    wide_t da;
    wide_t rb;
    wide_t db;
    wide_t den;
    wide_t num;
    wide_t magnitude;
    wide_t limit;
    ra = s40(rx2 - tx1);
    da = s40(tx3 - rx2);
    rb = s40(rx3r - tx2r);
    db = s40(tx2r - rx1r);
    limit = wide_t'(1) <<< 32;
    tof = 0;
    if (ra < 0 || da < 0 || rb < 0 || db < 0 || ra >= limit || da >= limit || rb >= limit || db >= limit) begin
      status = ST_RNG_INTERVAL;
      return;
    end
    den = ra + rb + da + db;
    if (den == 0) begin
      status = ST_RNG_DENOM;
      return;
    end
    num = ra * rb - da * db + wide_t'(drift2) * wide_t'(fft_n * 32) * (ra + da - rb - db);
    magnitude = (num < 0) ? -num : num;
    magnitude = (magnitude * 256) / den;
    tof = (num < 0) ? -magnitude : magnitude;
    tof = sat(tof, TOF_W);
    status = ST_OK;
  endfunction

  // aging, as seen at a system time
  function void age(longint now_sys);
    longint age_units;
    for (int c = 0; c < ctrl_count; c++) begin
      if (!trk_valid[c]) continue;
      age_units = sdiff40(now_sys, trk_t[c]);
      if (age_units < 0 || age_units > trk_dt_limit * 128) begin
        trk_valid[c] = 0;
        scoreboard.coverage.sample_aging(c, age_units < 0);
      end
    end
  endfunction

  function wide_t predict_range(int c, longint tp);
    return sat(trk_r[c] + asr(trk_v[c] * s40(tp - trk_t[c]), 32), 32);
  endfunction

  function void tracker_update(int c, wide_t z, longint tk);
    wide_t dt;
    wide_t rp;
    wide_t e;
    wide_t gain;
    wide_t dt_floor;
    dt = s40(tk - trk_t[c]);
    scoreboard.coverage.sample_update(c, trk_valid[c], sdiff40(tk, trk_t[c]), trk_dt_limit * 128);
    if (!trk_valid[c] || dt <= 0 || dt > wide_t'(trk_dt_limit) * 128) begin
      trk_r[c] = z;
      trk_v[c] = 0;
      trk_t[c] = wrap40(tk);
      trk_valid[c] = 1;
      return;
    end
    rp = trk_r[c] + asr(trk_v[c] * dt, 32);
    e = z - rp;
    trk_r[c] = sat(rp + asr(wide_t'(trk_alpha) * e, 16), 32);
    dt_floor = (dt > RATE_GAIN_DT_MIN) ? dt : wide_t'(RATE_GAIN_DT_MIN);
    gain = (wide_t'(trk_beta) <<< 40) / dt_floor;
    trk_v[c] = sat(trk_v[c] + asr(gain * e, 24), 32);
    trk_t[c] = wrap40(tk);
  endfunction

  // a ranging command, issued with the current presentation time
  function wide_t range_command(int c, bit [7:0] poll_tag, bit [7:0] reply_tag, bit [7:0] final_tag,
                                longint rx1r, longint tx2r, longint rx3r, longint now_sys,
                                string what);
    sfu_result result;
    sfu_expect item;
    bit [3:0] status;
    wide_t tof;
    wide_t pr;
    longint tk;
    age(now_sys);
    scoreboard.coverage.sample_tags(
        tx_valid[poll_tag[3:0]] && tx_tag[poll_tag[3:0]] == poll_tag,
        rx_valid[reply_tag[3:0]] && rx_tag_buf[reply_tag[3:0]] == reply_tag,
        tx_valid[final_tag[3:0]] && tx_tag[final_tag[3:0]] == final_tag);
    result = new();
    result.kind = RES_TYPE_RANGE;
    result.tag = reply_tag;
    result.ctrl = c;
    result.value24 = 0;
    result.value32 = 0;
    tof = 0;
    if (!tx_valid[poll_tag[3:0]] || tx_tag[poll_tag[3:0]] != poll_tag ||
        !rx_valid[reply_tag[3:0]] || rx_tag_buf[reply_tag[3:0]] != reply_tag ||
        !tx_valid[final_tag[3:0]] || tx_tag[final_tag[3:0]] != final_tag) begin
      result.status = ST_RNG_STALE_TAG;
      result.stamp  = 0;
    end else begin
      tk = rx_time[reply_tag[3:0]];
      result.stamp = tk;
      ranging(tx_time[poll_tag[3:0]], tk, rx_drift2[reply_tag[3:0]], tx_time[final_tag[3:0]], rx1r,
              tx2r, rx3r, status, tof);
      result.status = status;
      scoreboard.coverage.sample_range(status, tx_time[poll_tag[3:0]], tk, tx_time[final_tag[3:0]],
                                       rx1r, tx2r, rx3r, rx_drift2[reply_tag[3:0]], tof);
      if (status == ST_OK) begin
        tracker_update(c, tof, tk);
        pr = predict_range(c, pres_time);
        scoreboard.coverage.sample_prediction(0, sdiff40(pres_time, trk_t[c]));
        result.value24 = tof[23:0];
        result.value32 = pr[31:0];
      end
    end
    item = new(result, what);
    push(item);
    return tof;
  endfunction

  // a prediction request at the current presentation time
  function void predict_command(bit [7:0] mask, longint now_sys, string what);
    sfu_result result;
    sfu_expect item;
    wide_t pr;
    age(now_sys);
    for (int c = 0; c < ctrl_count; c++) begin
      if (!mask[c]) continue;
      result = new();
      result.kind = RES_TYPE_PREDICT;
      result.tag = 0;
      result.ctrl = c;
      result.stamp = wrap40(pres_time);
      if (trk_valid[c]) begin
        scoreboard.coverage.sample_prediction(1, sdiff40(pres_time, trk_t[c]));
        pr = predict_range(c, pres_time);
        result.status = ST_OK;
        result.value32 = pr[31:0];
        result.value24 = trk_v[c][31:8];
      end else begin
        result.status  = ST_TRK_NO_STATE;
        result.value32 = 0;
        result.value24 = 0;
      end
      item = new(result, $sformatf("%s ctrl %0d", what, c));
      push(item);
    end
  endfunction

  function void tracker_clear(bit [7:0] mask);
    for (int c = 0; c < 8; c++) if (mask[c]) trk_valid[c] = 0;
    scoreboard.coverage.sample_clear(mask);
  endfunction
endclass
