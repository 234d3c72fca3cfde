/* Outside-device models (remote device, channel, ADC and DAC pulse shaper) */
#ifndef SFU_MODELS_H
#define SFU_MODELS_H

#ifdef __cplusplus
extern "C" {
#endif

/* setup */
void sfu_model_init(int seed, int fft_n);
void sfu_model_set_chip(int k, int chip);
void sfu_model_set_link(double snr_db, double distance_m, double velocity_mps,
                        double ppm, long long remote_offset);
void sfu_model_clear_paths(void);
void sfu_model_set_los(double gain_db, double phase_rad);
void sfu_model_add_path(double extra_delay_ns, double gain_db,
                        double phase_rad);
void sfu_model_set_adc(double dc_i, double dc_q, double amplitude);
void sfu_model_link_info(double *snr_db, double *ppm, int *path_count,
                         double *first_below_db);
void sfu_model_set_anchor_delays(int rx_units, int tx_units);

/* remote device */
long long sfu_model_remote_rx(long long marker_dac_phys);
void sfu_model_remote_tx(long long marker_remote, int preamble_symbols);
double sfu_model_arrival_phys(void);
double sfu_model_frame_start_phys(void);
double sfu_model_frame_end_phys(void);
long long sfu_model_remote_time(long long t_phys);

/* ADC stream */
void sfu_model_adc_pair(long long t_phys, int *i0, int *q0, int *i1,
                        int *q1);

/* DAC pulse shaper */
void sfu_shaper_pulse(long long t_phys_cycle, int lane, int neg, int fine);
int sfu_shaper_check_frame(long long first_chip_phys, int preamble_symbols);
int sfu_shaper_pulse_count(void);

/* truth and diagnostics */
double sfu_model_distance_m(double t_phys);
double sfu_model_flight_units(double t_phys);
double sfu_model_noise_power(void);
double sfu_model_signal_power(void);
int sfu_model_clip_count(void);
void sfu_model_signal(double t_phys, double *re, double *im);
double sfu_model_adc_mean(double value, double sigma);

/* second antenna, half a wavelength from the first. A path at angle theta
   reaches B sooner than A by half a wavelength times sin(theta), so B leads
   A by pi*sin(theta), and the angle block's raw phase (B against A) grows
   with theta. Path 0 is the line of sight and reflections follow in the
   order they were added. */
void sfu_model_set_path_angle(int path, double angle_rad, double rate_rad_per_s);
void sfu_model_set_antenna_b(double phase_rad, double gain_db, double dc_i,
                             double dc_q);
void sfu_model_adc_pair_b(long long t_phys, int *i0, int *q0, int *i1,
                          int *q1);
int sfu_model_clip_count_b(void);
void sfu_model_signal_b(double t_phys, double *re, double *im);
int sfu_model_path_count(void);
double sfu_model_path_angle(int path, double t_phys);
double sfu_model_path_phase_b(int path, double t_phys);
double sfu_model_path_delay_b(int path, double t_phys);
double sfu_model_marker_end_phys(void);

/* check result codes */
#define SFU_SHAPER_OK 0
#define SFU_SHAPER_OFF_GRID 1
#define SFU_SHAPER_ZERO_CHIP 2
#define SFU_SHAPER_WRONG_SIGN 3
#define SFU_SHAPER_MISSING 4
#define SFU_SHAPER_DUPLICATE 5
#define SFU_SHAPER_LANE_FINE 6
#define SFU_SHAPER_BAD_ARGS 7

#ifdef __cplusplus
}
#endif

#endif
