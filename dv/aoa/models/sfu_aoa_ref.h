/* Reference model of the angle-of-arrival block's results */
#ifndef SFU_AOA_REF_H
#define SFU_AOA_REF_H

#ifdef __cplusplus
extern "C" {
#endif

/*
 * Times are 40-bit system times in 1/64-sample units. Phases are in 2^-16
 * turn, calibrated phases and angles are signed 16-bit values. Antenna 0 is
 * A and 1 is B, part 0 is I (or Re) and 1 is Q (or Im). Lags 0 to W - 1 are
 * the window taps and W to W + 3 the noise taps.
 *
 * With FE_CFG = 0 every field is exact. With DC removal on, the block
 * freezes its estimate at detection, which the ports do not show. The
 * model takes its nominal fields from a freeze at sample b_0 - N, and
 * its bounds from the box of estimates that any freeze from
 * b_0 - 2N - 32 to b_0 could leave, with one quarter step of margin on
 * each DC component. Every integer point of the box is covered. A field v
 * of the block must then lie within sfu_aoa_ref_field_min and _max, and
 * its status must be in sfu_aoa_ref_status_mask. For the raw and
 * calibrated phases the bounds are unwrapped around the nominal value c,
 * so v passes when c + ((v - c) mod 2^16, read as signed) lies within
 * them. The bounds hold when every frame of status 0 to 4 goes through
 * sfu_aoa_ref_frame in order and at least 16 * 2^k cycles of valid pairs
 * (k the DC shift) separate a push from the next frame's b_0 - 2N, because
 * the model does not see the freeze of a frame that ends with an error.
 */

/* setup, all mirrors of the block's registers */
void sfu_aoa_ref_init(int fft_n, int window);
void sfu_aoa_ref_set_chip(int k, int chip);
void sfu_aoa_ref_set_dc_shift(int shift);
void sfu_aoa_ref_set_angle_cfg(int noise_factor, int peak_frac);
void sfu_aoa_ref_set_span(int lo, int hi);
void sfu_aoa_ref_set_offset(int offset);
void sfu_aoa_ref_set_table(int i, int value);
void sfu_aoa_ref_load_ideal_table(void);

/* samples, one call per clock cycle in order, with that cycle's system time.
   The model keeps the last 2^20 cycles. drive runs the channel models for
   both antennas at t_phys, records the codes and returns them. retime gives
   the last cycles recorded new times, sys_time for the oldest of them and
   128 more for each later one, for a testbench that learns the time of a
   load late. set_push_time and set_freeze_time are optional.
   They give the push of the next frame computed, from which the DC
   estimate runs again, and its detection, where the estimate freezes in
   place of b_0 - N (it must lie within the bounds' window). */
void sfu_aoa_ref_record(long long sys_time, int valid_a, int a_i0, int a_q0,
                        int a_i1, int a_q1, int valid_b, int b_i0, int b_q0,
                        int b_i1, int b_q1);
void sfu_aoa_ref_drive(long long t_phys, long long sys_time, int valid,
                       int *a_i0, int *a_q0, int *a_i1, int *a_q1, int *b_i0,
                       int *b_q0, int *b_i1, int *b_q1);
void sfu_aoa_ref_dc_clear(void);
void sfu_aoa_ref_retime(int cycles, long long sys_time);
void sfu_aoa_ref_set_push_time(long long sys_time);
void sfu_aoa_ref_set_freeze_time(long long sys_time);

/* one frame's result, from the frame fields of the block's entry (drift
   sign-extended). The words carry tag 0. check_entry compares every field
   but the tag and returns 0, 1 + the first field that differs, or
   1 + SFU_AOA_REF_ENTRY_FIELDS when an unused bit is set. Bit s of the
   status mask is set for each status the bounds allow. */
int sfu_aoa_ref_frame(long long base_time, int symbols, int drift,
                      int slip_start);
int sfu_aoa_ref_word(int w);
long long sfu_aoa_ref_field(int field);
long long sfu_aoa_ref_field_min(int field);
long long sfu_aoa_ref_field_max(int field);
int sfu_aoa_ref_status_mask(void);
int sfu_aoa_ref_check_entry(int w0, int w1, int w2, int w3, int w4, int w5,
                            int w6, int w7, int w8, int w9);

/* sweeps of the bounds. dc_box gives the last frame's box, its lowest (end
   0) or highest (end 1) estimate of component A I, A Q, B I or B Q.
   try_dc computes that frame again with the estimates held at the given
   values, and try_field reads the result. sfu_aoa_ref_tap then gives the
   taps of the last try. */
int sfu_aoa_ref_dc_box(int component, int end);
void sfu_aoa_ref_try_dc(int a_i, int a_q, int b_i, int b_q);
long long sfu_aoa_ref_try_field(int field);

/* intermediate values of the last frame */
int sfu_aoa_ref_tap(int antenna, int period, int lag, int part);
long long sfu_aoa_ref_sum(int kind, int k);
int sfu_aoa_ref_corrected(long long sys_time, int antenna, int part);

/* slips and times */
int sfu_aoa_ref_slip(int drift, int slip_start, int period);
long long sfu_aoa_ref_period_base(long long base_time, int drift,
                                  int slip_start, int period);
long long sfu_aoa_ref_marker_base(long long base_time, int symbols, int drift,
                                  int slip_start);

/* arithmetic steps. cordic_margin is the largest distance in LSB from
   atan2 that the bounds allow the CORDIC for inputs whose larger magnitude
   is at least the given value. */
int sfu_aoa_ref_bitlen(long long value);
int sfu_aoa_ref_cordic(int x, int y);
double sfu_aoa_ref_cordic_margin(long long least);
int sfu_aoa_ref_interpolate(int psi);
long long sfu_aoa_ref_threshold(long long noise_floor, long long peak,
                                int noise_factor, int peak_frac);
int sfu_aoa_ref_coherence(long long x, long long y, int sigma,
                          long long e_a, long long e_b);
int sfu_aoa_ref_ratio(long long e_a, long long e_b);

/* calibration sequence. cal_frame offers the last frame computed, cal_add
   offers given values, and both return 1 when the sequence completes, which
   also sets the model's offset. */
void sfu_aoa_ref_cal_start(int expected, int frames);
void sfu_aoa_ref_cal_abort(void);
int sfu_aoa_ref_cal_frame(void);
int sfu_aoa_ref_cal_add(int x, int y, int status);
int sfu_aoa_ref_cal_state(void);
int sfu_aoa_ref_cal_count(void);
int sfu_aoa_ref_cal_offset(void);
long long sfu_aoa_ref_cal_sum(int part);

/* truth. marker_time is the system time of the marker's first chip on the
   first path at antenna A's ADC port, and ideal_drift gives d for a remote
   clock error in ppm. */
int sfu_aoa_ref_ideal_table(int i);
int sfu_aoa_ref_phase_units(double phase_rad);
int sfu_aoa_ref_angle_units(double angle_rad);
double sfu_aoa_ref_expected_tap(double marker_time, long long base_time,
                                int symbols, int drift, int slip_start);
double sfu_aoa_ref_ideal_drift(double ppm);

/* status codes */
#define SFU_AOA_REF_OK 0
#define SFU_AOA_REF_NO_PATH 1
#define SFU_AOA_REF_FIRST_TAP 2
#define SFU_AOA_REF_OUTSIDE_SPAN 3
#define SFU_AOA_REF_SATURATED 4
#define SFU_AOA_REF_LOST_LOCK 5
#define SFU_AOA_REF_MARKER_TIMEOUT 6
#define SFU_AOA_REF_SHORT_PREAMBLE 7
#define SFU_AOA_REF_ABORTED 8

/* fields of sfu_aoa_ref_field, in entry order */
#define SFU_AOA_REF_F_STATUS 0
#define SFU_AOA_REF_F_TAG 1
#define SFU_AOA_REF_F_SYMBOLS 2
#define SFU_AOA_REF_F_ANGLE 3
#define SFU_AOA_REF_F_CAL_PHASE 4
#define SFU_AOA_REF_F_RAW_PHASE 5
#define SFU_AOA_REF_F_TAP 6
#define SFU_AOA_REF_F_PATH_TIME 7
#define SFU_AOA_REF_F_COHERENCE 8
#define SFU_AOA_REF_F_RATIO 9
#define SFU_AOA_REF_F_ENERGY 10
#define SFU_AOA_REF_F_FLOOR 11
#define SFU_AOA_REF_F_SLIP_START 12
#define SFU_AOA_REF_F_BASE_TIME 13
#define SFU_AOA_REF_F_DRIFT 14
#define SFU_AOA_REF_ENTRY_FIELDS 15
/* not in the entry */
#define SFU_AOA_REF_F_MARKER_BASE 15
#define SFU_AOA_REF_F_SATURATION 16
#define SFU_AOA_REF_F_HAS_PATH 17
#define SFU_AOA_REF_F_X 18
#define SFU_AOA_REF_F_Y 19
#define SFU_AOA_REF_F_SIGMA 20
#define SFU_AOA_REF_F_P_RE 21
#define SFU_AOA_REF_F_P_IM 22
#define SFU_AOA_REF_F_E_A 23
#define SFU_AOA_REF_F_E_B 24
#define SFU_AOA_REF_F_THRESHOLD 25
#define SFU_AOA_REF_F_PEAK 26
#define SFU_AOA_REF_F_PSI_CLAMPED 27
#define SFU_AOA_REF_FIELDS 28

/* kinds of sfu_aoa_ref_sum: window tap k, or noise tap k for the last two */
#define SFU_AOA_REF_SUM_P_RE 0
#define SFU_AOA_REF_SUM_P_IM 1
#define SFU_AOA_REF_SUM_E_A 2
#define SFU_AOA_REF_SUM_E_B 3
#define SFU_AOA_REF_SUM_N_A 4
#define SFU_AOA_REF_SUM_N_B 5

/* return codes of sfu_aoa_ref_frame */
#define SFU_AOA_REF_DONE 0
#define SFU_AOA_REF_BAD_ARGS 1
#define SFU_AOA_REF_NO_SAMPLES 2

#ifdef __cplusplus
}
#endif

#endif
