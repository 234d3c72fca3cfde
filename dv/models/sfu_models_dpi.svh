// DPI-C imports of the outside-device models

// setup
import "DPI-C" function void sfu_model_init(
  input int seed,
  input int fft_n
);
import "DPI-C" function void sfu_model_set_chip(
  input int k,
  input int chip
);
import "DPI-C" function void sfu_model_set_link(
  input real snr_db,
  input real distance_m,
  input real velocity_mps,
  input real ppm,
  input longint remote_offset
);
import "DPI-C" function void sfu_model_clear_paths();
import "DPI-C" function void sfu_model_set_los(
  input real gain_db,
  input real phase_rad
);
import "DPI-C" function void sfu_model_add_path(
  input real extra_delay_ns,
  input real gain_db,
  input real phase_rad
);
import "DPI-C" function void sfu_model_set_adc(
  input real dc_i,
  input real dc_q,
  input real amplitude
);
import "DPI-C" function void sfu_model_link_info(
  output real snr_db,
  output real ppm,
  output int path_count,
  output real first_below_db
);
import "DPI-C" function void sfu_model_set_anchor_delays(
  input int rx_units,
  input int tx_units
);

// remote device
import "DPI-C" function longint sfu_model_remote_rx(input longint marker_dac_phys);
import "DPI-C" function void sfu_model_remote_tx(
  input longint marker_remote,
  input int preamble_symbols
);
import "DPI-C" function real sfu_model_arrival_phys();
import "DPI-C" function real sfu_model_frame_start_phys();
import "DPI-C" function real sfu_model_frame_end_phys();
import "DPI-C" function longint sfu_model_remote_time(input longint t_phys);

// ADC stream
import "DPI-C" function void sfu_model_adc_pair(
  input longint t_phys,
  output int i0,
  output int q0,
  output int i1,
  output int q1
);

// DAC pulse shaper
import "DPI-C" function void sfu_shaper_pulse(
  input longint t_phys_cycle,
  input int lane,
  input int neg,
  input int fine
);
import "DPI-C" function int sfu_shaper_check_frame(
  input longint first_chip_phys,
  input int preamble_symbols
);
import "DPI-C" function int sfu_shaper_pulse_count();

// truth and diagnostics
import "DPI-C" function real sfu_model_distance_m(input real t_phys);
import "DPI-C" function real sfu_model_flight_units(input real t_phys);
import "DPI-C" function real sfu_model_noise_power();
import "DPI-C" function real sfu_model_signal_power();
import "DPI-C" function int sfu_model_clip_count();
import "DPI-C" function void sfu_model_signal(
  input  real t_phys,
  output real re,
  output real im
);
import "DPI-C" function real sfu_model_adc_mean(
  input real value,
  input real sigma
);

// second antenna
import "DPI-C" function void sfu_model_set_path_angle(
  input int path,
  input real angle_rad,
  input real rate_rad_per_s
);
import "DPI-C" function void sfu_model_set_antenna_b(
  input real phase_rad,
  input real gain_db,
  input real dc_i,
  input real dc_q
);
import "DPI-C" function void sfu_model_adc_pair_b(
  input longint t_phys,
  output int i0,
  output int q0,
  output int i1,
  output int q1
);
import "DPI-C" function int sfu_model_clip_count_b();
import "DPI-C" function void sfu_model_signal_b(
  input  real t_phys,
  output real re,
  output real im
);
import "DPI-C" function int sfu_model_path_count();
import "DPI-C" function real sfu_model_path_angle(
  input int path,
  input real t_phys
);
import "DPI-C" function real sfu_model_path_phase_b(
  input int path,
  input real t_phys
);
import "DPI-C" function real sfu_model_path_delay_b(
  input int path,
  input real t_phys
);
import "DPI-C" function real sfu_model_marker_end_phys();
