// What a test expects of one frame that passes detection

class sfu_aoa_expect;
  string what;

  // allowed status codes, one bit each
  int status_mask;

  // channel truth, for frames the test checks against it
  bit truth;
  bit check_path;
  bit check_angle;
  bit check_placement;
  bit single_path;
  real snr_db;
  real ppm;
  int preamble;
  real second_delay_samples;
  real arrival_sys;
  real marker_end_phys;
  real angle_rad;
  real raw_phase_rad;
  real signal_power;

  // symbols a back-to-back frame may lose while the previous result is computed, or to a
  // false start just ahead of it
  int lost_symbols;
  bit false_start;

  // the entry of a false start, which no step of a test waits for
  bit stray;

  // phys time at which the remote clock read the first chip's launch
  real start_phys;

  // settings in force for the frame
  int det_symbols;
  int estimate_symbols;
  int offset;

  // filled by the push monitor and the scoreboard
  longint push_cycle;
  longint push_time;
  bit dropped;
  bit [7:0] tag;
  int latency;
  sfu_aoa_entry entry;
  real angle_error_units;
  real phase_error_units;
  real tap_error;

  function new(string what, int status_mask);
    this.what = what;
    this.status_mask = status_mask;
    truth = 0;
    check_path = 1;
    check_angle = 1;
    check_placement = 0;
    single_path = 1;
    lost_symbols = 0;
    false_start = 0;
    stray = 0;
    push_cycle = -1;
    push_time = -1;
    dropped = 0;
    latency = -1;
    offset = 0;
    det_symbols = 3;
    estimate_symbols = 8;
  endfunction

  static function int mask_of(bit [3:0] status);
    return 1 << status;
  endfunction

  function bit allows(bit [3:0] status);
    return status_mask[status];
  endfunction
endclass
