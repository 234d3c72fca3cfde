// DPI-C imports of the angle-of-arrival reference model

// setup
import "DPI-C" function void sfu_aoa_ref_init(
  input int fft_n,
  input int window
);
import "DPI-C" function void sfu_aoa_ref_set_chip(
  input int k,
  input int chip
);
import "DPI-C" function void sfu_aoa_ref_set_dc_shift(input int shift);
import "DPI-C" function void sfu_aoa_ref_set_angle_cfg(
  input int noise_factor,
  input int peak_frac
);
import "DPI-C" function void sfu_aoa_ref_set_span(
  input int lo,
  input int hi
);
import "DPI-C" function void sfu_aoa_ref_set_offset(input int offset);
import "DPI-C" function void sfu_aoa_ref_set_table(
  input int i,
  input int value
);
import "DPI-C" function void sfu_aoa_ref_load_ideal_table();

// samples
import "DPI-C" function void sfu_aoa_ref_record(
  input longint sys_time,
  input int valid_a,
  input int a_i0,
  input int a_q0,
  input int a_i1,
  input int a_q1,
  input int valid_b,
  input int b_i0,
  input int b_q0,
  input int b_i1,
  input int b_q1
);
import "DPI-C" function void sfu_aoa_ref_drive(
  input longint t_phys,
  input longint sys_time,
  input int valid,
  output int a_i0,
  output int a_q0,
  output int a_i1,
  output int a_q1,
  output int b_i0,
  output int b_q0,
  output int b_i1,
  output int b_q1
);
import "DPI-C" function void sfu_aoa_ref_dc_clear();
import "DPI-C" function void sfu_aoa_ref_retime(
  input int cycles,
  input longint sys_time
);
import "DPI-C" function void sfu_aoa_ref_set_push_time(input longint sys_time);
import "DPI-C" function void sfu_aoa_ref_set_freeze_time(input longint sys_time);

// one frame's result
import "DPI-C" function int sfu_aoa_ref_frame(
  input longint base_time,
  input int symbols,
  input int drift,
  input int slip_start
);
import "DPI-C" function int sfu_aoa_ref_word(input int w);
import "DPI-C" function longint sfu_aoa_ref_field(input int field);
import "DPI-C" function longint sfu_aoa_ref_field_min(input int field);
import "DPI-C" function longint sfu_aoa_ref_field_max(input int field);
import "DPI-C" function int sfu_aoa_ref_status_mask();
import "DPI-C" function int sfu_aoa_ref_check_entry(
  input int w0,
  input int w1,
  input int w2,
  input int w3,
  input int w4,
  input int w5,
  input int w6,
  input int w7,
  input int w8,
  input int w9
);

// intermediate values of the last frame
import "DPI-C" function int sfu_aoa_ref_tap(
  input int antenna,
  input int period,
  input int lag,
  input int part
);
import "DPI-C" function longint sfu_aoa_ref_sum(
  input int kind,
  input int k
);
import "DPI-C" function int sfu_aoa_ref_corrected(
  input longint sys_time,
  input int antenna,
  input int part
);

// slips and times
import "DPI-C" function int sfu_aoa_ref_slip(
  input int drift,
  input int slip_start,
  input int period
);
import "DPI-C" function longint sfu_aoa_ref_period_base(
  input longint base_time,
  input int drift,
  input int slip_start,
  input int period
);
import "DPI-C" function longint sfu_aoa_ref_marker_base(
  input longint base_time,
  input int symbols,
  input int drift,
  input int slip_start
);

// arithmetic steps
import "DPI-C" function int sfu_aoa_ref_bitlen(input longint value);
import "DPI-C" function int sfu_aoa_ref_cordic(
  input int x,
  input int y
);
import "DPI-C" function int sfu_aoa_ref_interpolate(input int psi);
import "DPI-C" function longint sfu_aoa_ref_threshold(
  input longint noise_floor,
  input longint peak,
  input int noise_factor,
  input int peak_frac
);
import "DPI-C" function int sfu_aoa_ref_coherence(
  input longint x,
  input longint y,
  input int sigma,
  input longint e_a,
  input longint e_b
);
import "DPI-C" function int sfu_aoa_ref_ratio(
  input longint e_a,
  input longint e_b
);

// calibration sequence
import "DPI-C" function void sfu_aoa_ref_cal_start(
  input int expected,
  input int frames
);
import "DPI-C" function void sfu_aoa_ref_cal_abort();
import "DPI-C" function int sfu_aoa_ref_cal_frame();
import "DPI-C" function int sfu_aoa_ref_cal_add(
  input int x,
  input int y,
  input int status
);
import "DPI-C" function int sfu_aoa_ref_cal_state();
import "DPI-C" function int sfu_aoa_ref_cal_count();
import "DPI-C" function int sfu_aoa_ref_cal_offset();
import "DPI-C" function longint sfu_aoa_ref_cal_sum(input int part);

// truth
import "DPI-C" function int sfu_aoa_ref_ideal_table(input int i);
import "DPI-C" function int sfu_aoa_ref_phase_units(input real phase_rad);
import "DPI-C" function int sfu_aoa_ref_angle_units(input real angle_rad);
import "DPI-C" function real sfu_aoa_ref_expected_tap(
  input real marker_time,
  input longint base_time,
  input int symbols,
  input int drift,
  input int slip_start
);
import "DPI-C" function real sfu_aoa_ref_ideal_drift(input real ppm);
