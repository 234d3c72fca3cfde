// Functional cover points of the angle-of-arrival tests

class sfu_aoa_coverage;
  int fft_n;
  int window;
  int fifo_depth;

  // entry
  bit [3:0] status;
  int drift_sign;
  int slips;
  int segment;
  int span_edge;

  // calibration
  int cal_state;
  int cal_event;

  // result FIFO
  int fifo_level_kind;
  bit fifo_drops;
  int push_event;

  // code guard and resets
  int guard_source;
  int reset_kind;
  int reset_state;

  covergroup cg_build;
    cp_n: coverpoint fft_n {bins n256 = {256}; bins n512 = {512}; bins n1024 = {1024};}
    cp_w: coverpoint window {bins w16 = {16}; bins w32 = {32}; bins w64 = {64};}
    x_n_w: cross cp_n, cp_w;
  endgroup

  covergroup cg_entry;
    cp_status: coverpoint status {
      bins ok = {AOA_OK};
      bins no_path = {AOA_NO_PATH};
      bins first_tap = {AOA_FIRST_TAP};
      bins outside_span = {AOA_OUTSIDE_SPAN};
      bins saturated = {AOA_SATURATED};
      bins lost_lock = {AOA_LOST_LOCK};
      bins marker_timeout = {AOA_MARKER_TIMEOUT};
      bins short_preamble = {AOA_SHORT_PREAMBLE};
      bins aborted = {AOA_ABORTED};
    }
  endgroup

  // Slips are counted from d over the periods after s_e, as the residual rule takes them.
  covergroup cg_drift;
    cp_sign: coverpoint drift_sign {bins negative = {-1}; bins zero = {0}; bins positive = {1};}
    cp_slips: coverpoint slips {bins none = {0}; bins one = {1}; bins several = {[2 : 1000]};}
    x_sign_slips: cross cp_sign, cp_slips;
  endgroup

  // Segment i of the table holds the clamped phase, so the two outer segments need a phase
  // near plus or minus pi.
  covergroup cg_table;
    cp_segment: coverpoint segment {
      bins first = {0};
      bins low = {[1 : 15]};
      bins mid_low = {[16 : 31]};
      bins mid_high = {[32 : 47]};
      bins high = {[48 : 62]};
      bins last = {63};
    }
    cp_span: coverpoint span_edge {
      bins in_span = {0};
      bins at_lo = {1};
      bins at_hi = {2};
      bins below_lo = {3};
      bins above_hi = {4};
    }
  endgroup

  covergroup cg_calibration;
    cp_state: coverpoint cal_state {
      bins idle = {AOA_CAL_IDLE};
      bins running = {AOA_CAL_RUNNING};
      bins done = {AOA_CAL_DONE};
      bins aborted = {AOA_CAL_ABORTED};
    }
    cp_event: coverpoint cal_event {
      bins started = {0};
      bins restart = {1};
      bins abort = {2};
      bins start_and_abort = {3};
      bins done = {4};
    }
  endgroup

  covergroup cg_fifo;
    cp_level: coverpoint fifo_level_kind {
      bins empty = {0}; bins partial = {1}; bins one_free = {2}; bins full = {3};
    }
    cp_drops: coverpoint fifo_drops {bins none = {0}; bins dropped = {1};}
    x_level_drops: cross cp_level, cp_drops;
  endgroup

  covergroup cg_push;
    cp_event: coverpoint push_event {
      bins push_full_dropped = {1};
      bins push_full_with_pop = {2};
      bins push_at_flush = {3};
    }
  endgroup

  covergroup cg_code_guard;
    cp_source: coverpoint guard_source {bins rx_enable = {1}; bins frame_in_flight = {2};}
  endgroup

  covergroup cg_reset;
    cp_kind: coverpoint reset_kind {
      bins pin = {0}; bins rx_path = {1}; bins fifo_flush = {2}; bins suspend = {3};
    }
    cp_state: coverpoint reset_state {
      bins idle = {AOA_RX_IDLE};
      bins search = {AOA_RX_SEARCH};
      bins estimate = {AOA_RX_ESTIMATE};
      bins summing = {AOA_RX_SUMMING};
      bins result = {AOA_RX_RESULT};
    }
    x_kind_state: cross cp_kind, cp_state;
  endgroup

  // Every bin by covergroup, point and bin, named as in the coverage simulator's data, and
  // whether this run hit it, so that the runs of a regression can be pooled from their logs
  bit hit[string];

  function void declare(string point, string names);
    int start;
    string key;
    start = 0;
    for (int i = 0; i <= names.len(); i++) begin
      if (i < names.len() && names[i] != " ") continue;
      key = {"aoa.", point, ".", names.substr(start, i - 1)};
      if (i > start && !hit.exists(key)) hit[key] = 0;
      start = i + 1;
    end
  endfunction

  function void declare_cross(string point, string first, string second);
    string left[$];
    string right[$];
    split(first, left);
    split(second, right);
    foreach (left[i])
      foreach (right[j]) declare(point, {left[i], "_x_", right[j]});
  endfunction

  static function void split(string names, ref string words[$]);
    int start;
    start = 0;
    for (int i = 0; i <= names.len(); i++) begin
      if (i < names.len() && names[i] != " ") continue;
      if (i > start) words.push_back(names.substr(start, i - 1));
      start = i + 1;
    end
  endfunction

  function void note(string point, string name);
    string key;
    key = {"aoa.", point, ".", name};
    if (!hit.exists(key)) $fatal(1, "coverage: %s is no declared bin", key);
    hit[key] = 1;
  endfunction

  localparam string NS = "n256 n512 n1024";
  localparam string WS = "w16 w32 w64";
  localparam string SIGNS = "negative zero positive";
  localparam string SLIPS = "none one several";
  localparam string LEVELS = "empty partial one_free full";
  localparam string DROPS = "none dropped";
  localparam string KINDS = "pin rx_path fifo_flush suspend";
  localparam string STATES = "idle search estimate summing result";

  function new(int fft_n, int window, int fifo_depth);
    this.fft_n = fft_n;
    this.window = window;
    this.fifo_depth = fifo_depth;
    cg_build = new();
    cg_entry = new();
    cg_drift = new();
    cg_table = new();
    cg_calibration = new();
    cg_fifo = new();
    cg_push = new();
    cg_code_guard = new();
    cg_reset = new();

    declare("cg_build.cp_n", NS);
    declare("cg_build.cp_w", WS);
    declare_cross("cg_build.x_n_w", NS, WS);
    declare("cg_entry.cp_status", {"ok no_path first_tap outside_span saturated lost_lock ",
                                   "marker_timeout short_preamble aborted"});
    declare("cg_drift.cp_sign", SIGNS);
    declare("cg_drift.cp_slips", SLIPS);
    declare_cross("cg_drift.x_sign_slips", SIGNS, SLIPS);
    declare("cg_table.cp_segment", "first low mid_low mid_high high last");
    declare("cg_table.cp_span", "in_span at_lo at_hi below_lo above_hi");
    declare("cg_calibration.cp_state", "idle running done aborted");
    declare("cg_calibration.cp_event", "started restart abort start_and_abort done");
    declare("cg_fifo.cp_level", LEVELS);
    declare("cg_fifo.cp_drops", DROPS);
    declare_cross("cg_fifo.x_level_drops", LEVELS, DROPS);
    declare("cg_push.cp_event", "push_full_dropped push_full_with_pop push_at_flush");
    declare("cg_code_guard.cp_source", "rx_enable frame_in_flight");
    declare("cg_reset.cp_kind", KINDS);
    declare("cg_reset.cp_state", STATES);
    declare_cross("cg_reset.x_kind_state", KINDS, STATES);

    cg_build.sample();
    note("cg_build.cp_n", $sformatf("n%0d", fft_n));
    note("cg_build.cp_w", $sformatf("w%0d", window));
    note("cg_build.x_n_w", $sformatf("n%0d_x_w%0d", fft_n, window));
  endfunction

  // bin name of a value, from a list in bin order
  static function string pick(string names, int index);
    string words[$];
    split(names, words);
    return words[index];
  endfunction

  // popped entries, with the span in force
  function void sample_entry(sfu_aoa_entry entry, int span_lo, int span_hi);
    int psi;
    int clamped;
    status = entry.status();
    cg_entry.sample();
    note("cg_entry.cp_status", aoa_status_name(status).tolower());
    if (entry.is_error()) return;

    drift_sign = (entry.drift() > 0) ? 1 : (entry.drift() < 0) ? -1 : 0;
    slips = slip_count(entry.drift(), entry.periods() - entry.slip_start());
    cg_drift.sample();
    note("cg_drift.cp_sign", pick(SIGNS, drift_sign + 1));
    note("cg_drift.cp_slips", pick(SLIPS, (slips > 2) ? 2 : slips));
    note("cg_drift.x_sign_slips", {pick(SIGNS, drift_sign + 1), "_x_",
                                   pick(SLIPS, (slips > 2) ? 2 : slips)});

    if (!entry.has_angle()) return;
    psi = entry.cal_phase();
    clamped = (psi < span_lo) ? span_lo : (psi > span_hi) ? span_hi : psi;
    segment = (clamped + 32768) >> 10;
    if (psi < span_lo) span_edge = 3;
    else if (psi > span_hi) span_edge = 4;
    else if (psi == span_lo) span_edge = 1;
    else if (psi == span_hi) span_edge = 2;
    else span_edge = 0;
    cg_table.sample();
    note("cg_table.cp_segment", (segment == 0) ? "first" : (segment < 16) ? "low" :
         (segment < 32) ? "mid_low" : (segment < 48) ? "mid_high" : (segment < 63) ? "high" : "last");
    note("cg_table.cp_span", pick("in_span at_lo at_hi below_lo above_hi", span_edge));
  endfunction

  // slips over the periods after s_e, by the residual rule
  static function int slip_count(int drift, int boundaries);
    longint residual;
    int count;
    residual = 0;
    count = 0;
    for (int i = 0; i < boundaries; i++) begin
      residual -= drift;
      if (residual > (longint'(1) << 23)) begin
        count++;
        residual -= longint'(1) << 24;
      end else if (residual < -(longint'(1) << 23)) begin
        count++;
        residual += longint'(1) << 24;
      end
    end
    return count;
  endfunction

  function void sample_cal(int state, int event_kind);
    cal_state = state;
    cal_event = event_kind;
    cg_calibration.sample();
    note("cg_calibration.cp_state", pick("idle running done aborted", state));
    if (event_kind >= 0)
      note("cg_calibration.cp_event", pick("started restart abort start_and_abort done", event_kind));
  endfunction

  function void sample_fifo_status(bit [31:0] data);
    int level;
    level = data[7:0];
    if (level == 0) fifo_level_kind = 0;
    else if (level >= fifo_depth) fifo_level_kind = 3;
    else if (level == fifo_depth - 1) fifo_level_kind = 2;
    else fifo_level_kind = 1;
    fifo_drops = (data[31:16] != 0);
    cg_fifo.sample();
    note("cg_fifo.cp_level", pick(LEVELS, fifo_level_kind));
    note("cg_fifo.cp_drops", pick(DROPS, fifo_drops));
    note("cg_fifo.x_level_drops", {pick(LEVELS, fifo_level_kind), "_x_", pick(DROPS, fifo_drops)});
  endfunction

  function void sample_push(int kind);
    push_event = kind;
    cg_push.sample();
    note("cg_push.cp_event", pick("push_full_dropped push_full_with_pop push_at_flush", kind - 1));
  endfunction

  function void sample_guard(int source);
    guard_source = source;
    cg_code_guard.sample();
    note("cg_code_guard.cp_source", pick("rx_enable frame_in_flight", source - 1));
  endfunction

  function void sample_reset(int kind, int state);
    reset_kind = kind;
    reset_state = state;
    cg_reset.sample();
    note("cg_reset.cp_kind", pick(KINDS, kind));
    note("cg_reset.cp_state", pick(STATES, state));
    note("cg_reset.x_kind_state", {pick(KINDS, kind), "_x_", pick(STATES, state)});
  endfunction

  function void report();
    int count;
    $display("coverage: build %0.1f %%, status %0.1f %%, drift %0.1f %%, table %0.1f %%",
             cg_build.get_coverage(), cg_entry.get_coverage(), cg_drift.get_coverage(),
             cg_table.get_coverage());
    $display("coverage: calibration %0.1f %%, FIFO %0.1f %%, pushes %0.1f %%, guard %0.1f %%, resets %0.1f %%",
             cg_calibration.get_coverage(), cg_fifo.get_coverage(), cg_push.get_coverage(),
             cg_code_guard.get_coverage(), cg_reset.get_coverage());
    count = 0;
    foreach (hit[name]) count += hit[name];
    $display("coverage: %0d of %0d bins hit", count, hit.num());
    foreach (hit[name])
      if (hit[name]) $display("coverage hit: %s", name);
      else $display("coverage miss: %s", name);
  endfunction
endclass
