/* Reference model of the angle-of-arrival block's results */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#if defined(__has_include)
#if __has_include("svdpi.h")
#include "svdpi.h"
#endif
#endif

#include "sfu_aoa_ref.h"
#include "../../models/sfu_models.h"

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

__extension__ typedef unsigned __int128 wide_t;

/* time */
#define TIME_MASK ((1LL << 40) - 1)
#define UNITS_PER_SAMPLE 64

/* sizes */
#define MAX_N 1024
#define MAX_W 64
#define NOISE_TAPS 4
#define MAX_LAGS (MAX_W + NOISE_TAPS)
#define MAX_PERIODS 2047
#define RING_BITS 20
#define RING_CYCLES (1L << RING_BITS)
#define RING_MASK (RING_CYCLES - 1)
#define RING_KEEP (RING_CYCLES - 65536)
#define TABLE_ENTRIES 65

/* arithmetic */
#define SUM_MAX ((1LL << 37) - 1)
#define SUM_MIN (-(1LL << 37))
#define ENERGY_MAX ((1LL << 38) - 1)
#define SLIP_HALF (1LL << 23)
#define SLIP_ONE (1LL << 24)
#define CORDIC_STEPS 14
#define QUALITY_MAX 65535

/* DC bounds */
#define PUSH_GUESS_CYCLES 300
#define WINDOW_MARGIN_SAMPLES 32
#define PAIR_BUDGET (1LL << 18)
#define PAIR_TABLE 4096
#define POINT_BUDGET (1LL << 20)
#define PHASE_PAIRS 4096
#define TURN 65536

typedef struct {
  long long time;
  signed char raw[2][4];
  short estimate[2][2];
  unsigned char valid;
  unsigned char shift;
  unsigned char clear;
} cycle_t;

typedef struct {
  long long value[2][2];
  long long history[4][2][2];
  long long cursor;
} dc_state_t;

typedef struct {
  long long field[SFU_AOA_REF_FIELDS];
  long long p_re[MAX_W];
  long long p_im[MAX_W];
  long long e_a[MAX_W];
  long long e_b[MAX_W];
  long long n_a[NOISE_TAPS];
  long long n_b[NOISE_TAPS];
} result_t;

/* configuration */
static int fft_n = 1024;
static int log2_n = 10;
static int window = 32;
static signed char code[MAX_N / 4];
static int dc_shift = 10;
static int noise_factor = 0x40;
static int peak_frac = 0x20;
static int span_lo = -32768;
static int span_hi = 32767;
static int offset = 0;
static int table[TABLE_ENTRIES];

/* record */
static cycle_t *ring = NULL;
static long long recorded = 0;
static int pending_clear = 0;

/* DC track */
static dc_state_t track;
static long long hold_from = -1;
static long long hold_until = -1;
static long long push_hint = -1;
static long long freeze_hint = -1;

/* last frame */
static result_t nominal;
static long long field_min[SFU_AOA_REF_FIELDS];
static long long field_max[SFU_AOA_REF_FIELDS];
static int status_mask = 0;
static int frame_periods = 0;
static long long frame_first_sample = 0;
static long long frame_base_time = 0;
static int frame_drift = 0;
static int frame_slip_start = 0;
static result_t trial;
static long long period_start[MAX_PERIODS + 1];
static int (*taps)[2][MAX_LAGS][2] = NULL;
static int (*raw_taps)[2][MAX_LAGS][2] = NULL;
static int (*code_sums)[2][MAX_LAGS] = NULL;
static int (*operands)[2][MAX_LAGS][2] = NULL;

/* calibration */
static int cal_state = 0;
static int cal_count = 0;
static int cal_frames = 256;
static int cal_expected = 0;
static int cal_new_offset = 0;
static long long cal_sum[2];

/* helpers */
static long long wrap_time(long long value) { return value & TIME_MASK; }

static long long signed_time(long long value) {
  value = wrap_time(value);
  return value >= (1LL << 39) ? value - (1LL << 40) : value;
}

static int signed16(long long value) {
  value &= 0xFFFF;
  return (int)(value >= 0x8000 ? value - 0x10000 : value);
}

static long long sign_extend(long long value, int bits) {
  long long mask = (1LL << bits) - 1;
  value &= mask;
  return value >= (1LL << (bits - 1)) ? value - (1LL << bits) : value;
}

/* floor shift of a signed value */
static long long shift_down(long long value, int shift) {
  if (shift <= 0) {
    return value;
  }
  return value >= 0 ? value >> shift : -((-value + (1LL << shift) - 1) >> shift);
}

static int saturate10(int value) { return value > 511 ? 511 : value < -512 ? -512 : value; }

static cycle_t *cycle_at(long long index) { return &ring[index & RING_MASK]; }

static long long sample_time(long long sample) {
  return wrap_time(cycle_at(sample >> 1)->time + (sample & 1) * UNITS_PER_SAMPLE);
}

static int chip_at(long long offset_samples) {
  int chips = fft_n / 4;
  long long j = offset_samples / 4;
  return code[(int)(((j % chips) + chips) % chips)];
}

/* DC track, one cycle at a time. The pair of cycle c is corrected with the
   estimate after the update of cycle c - 3, as in the baseband's front end. */
static int round_estimate(long long value) { return (int)shift_down(value + (1LL << 17), 18); }

static void dc_reset(dc_state_t *state) {
  long long cursor = state->cursor;

  memset(state, 0, sizeof(*state));
  state->cursor = cursor;
}

static void dc_step(dc_state_t *state, int frozen, int store, int *used) {
  long long c = state->cursor;
  cycle_t *cy = cycle_at(c);
  int k = cy->shift;
  int antenna;
  int part;

  if (cy->clear) {
    dc_reset(state);
  }

  for (antenna = 0; antenna < 2; antenna++) {
    for (part = 0; part < 2; part++) {
      long long *value = &state->value[antenna][part];
      int estimate = c >= 3 ? round_estimate(state->history[(c - 3) & 3][antenna][part]) : 0;

      if (k == 0) {
        *value = 0;
        estimate = 0;
      } else if (!frozen && (cy->valid >> antenna & 1)) {
        long long mean = ((long long)cy->raw[antenna][part] + cy->raw[antenna][part + 2]) * (1LL << 19);
        *value = *value - shift_down(*value, k) + shift_down(mean, k);
      }
      state->history[c & 3][antenna][part] = *value;
      if (store) {
        cy->estimate[antenna][part] = (short)estimate;
      }
      if (used != NULL) {
        used[antenna * 2 + part] = estimate;
      }
    }
  }
  state->cursor = c + 1;
}

static int track_frozen(long long c) {
  return hold_from >= 0 && c >= hold_from && (hold_until < 0 || c < hold_until);
}

static void track_advance(long long target) {
  if (target > recorded) {
    target = recorded;
  }
  while (track.cursor < target) {
    dc_step(&track, track_frozen(track.cursor), 1, NULL);
  }
}

/* setup */
void sfu_aoa_ref_init(int n, int taps_window) {
  int i;

  if (n != 256 && n != 512 && n != 1024) {
    printf("sfu_aoa_ref_init: FFT size %d not supported, using 1024\n", n);
    n = 1024;
  }
  if (taps_window < 16 || taps_window > MAX_W || taps_window % 4 != 0) {
    printf("sfu_aoa_ref_init: window %d not supported, using 32\n", taps_window);
    taps_window = 32;
  }
  fft_n = n;
  for (log2_n = 0; (1 << log2_n) < n; log2_n++) {
  }
  window = taps_window;

  if (ring == NULL) {
    ring = (cycle_t *)calloc((size_t)RING_CYCLES, sizeof(cycle_t));
    taps = (int (*)[2][MAX_LAGS][2])calloc((size_t)MAX_PERIODS, sizeof(*taps));
    raw_taps = (int (*)[2][MAX_LAGS][2])calloc((size_t)MAX_PERIODS, sizeof(*raw_taps));
    code_sums = (int (*)[2][MAX_LAGS])calloc((size_t)MAX_PERIODS, sizeof(*code_sums));
    operands = (int (*)[2][MAX_LAGS][2])calloc((size_t)MAX_PERIODS, sizeof(*operands));
    if (ring == NULL || taps == NULL || raw_taps == NULL || code_sums == NULL ||
        operands == NULL) {
      printf("sfu_aoa_ref_init: out of memory\n");
      exit(1);
    }
  }

  memset(code, 0, sizeof(code));
  dc_shift = 10;
  noise_factor = 0x40;
  peak_frac = 0x20;
  span_lo = -32768;
  span_hi = 32767;
  offset = 0;
  for (i = 0; i < TABLE_ENTRIES; i++) {
    table[i] = 0;
  }

  recorded = 0;
  pending_clear = 0;
  memset(&track, 0, sizeof(track));
  hold_from = -1;
  hold_until = -1;
  push_hint = -1;
  freeze_hint = -1;

  memset(&nominal, 0, sizeof(nominal));
  memset(field_min, 0, sizeof(field_min));
  memset(field_max, 0, sizeof(field_max));
  status_mask = 0;
  frame_periods = 0;

  cal_state = 0;
  cal_count = 0;
  cal_frames = 256;
  cal_expected = 0;
  cal_new_offset = 0;
  cal_sum[0] = 0;
  cal_sum[1] = 0;
}

void sfu_aoa_ref_set_chip(int k, int chip) {
  if (k < 0 || k >= fft_n / 4 || chip < -1 || chip > 1) {
    printf("sfu_aoa_ref_set_chip: chip %d = %d out of range\n", k, chip);
    return;
  }
  code[k] = (signed char)chip;
}

void sfu_aoa_ref_set_dc_shift(int shift) { dc_shift = shift & 15; }

void sfu_aoa_ref_set_angle_cfg(int factor, int fraction) {
  noise_factor = factor & 0xFF;
  peak_frac = fraction & 0xFF;
}

void sfu_aoa_ref_set_span(int lo, int hi) {
  span_lo = signed16(lo);
  span_hi = signed16(hi);
}

void sfu_aoa_ref_set_offset(int value) { offset = value & 0xFFFF; }

void sfu_aoa_ref_set_table(int i, int value) {
  if (i < 0 || i >= TABLE_ENTRIES) {
    printf("sfu_aoa_ref_set_table: no entry %d\n", i);
    return;
  }
  table[i] = signed16(value);
}

void sfu_aoa_ref_load_ideal_table(void) {
  int i;

  for (i = 0; i < TABLE_ENTRIES; i++) {
    table[i] = sfu_aoa_ref_ideal_table(i);
  }
}

/* samples */
void sfu_aoa_ref_record(long long sys_time, int valid_a, int a_i0, int a_q0,
                        int a_i1, int a_q1, int valid_b, int b_i0, int b_q0,
                        int b_i1, int b_q1) {
  cycle_t *cy;

  if (ring == NULL) {
    sfu_aoa_ref_init(1024, 32);
  }

  /* The oldest cycle still needed by the DC track is about to be
     overwritten, so the track runs on as it stands. */
  if (recorded - track.cursor >= RING_KEEP) {
    track_advance(recorded - RING_KEEP + 1);
  }

  cy = cycle_at(recorded);
  cy->time = wrap_time(sys_time);
  cy->raw[0][0] = (signed char)a_i0;
  cy->raw[0][1] = (signed char)a_q0;
  cy->raw[0][2] = (signed char)a_i1;
  cy->raw[0][3] = (signed char)a_q1;
  cy->raw[1][0] = (signed char)b_i0;
  cy->raw[1][1] = (signed char)b_q0;
  cy->raw[1][2] = (signed char)b_i1;
  cy->raw[1][3] = (signed char)b_q1;
  cy->valid = (unsigned char)((valid_a ? 1 : 0) | (valid_b ? 2 : 0));
  cy->shift = (unsigned char)dc_shift;
  cy->clear = (unsigned char)pending_clear;
  memset(cy->estimate, 0, sizeof(cy->estimate));
  pending_clear = 0;
  recorded++;
}

void sfu_aoa_ref_drive(long long t_phys, long long sys_time, int valid,
                       int *a_i0, int *a_q0, int *a_i1, int *a_q1, int *b_i0,
                       int *b_q0, int *b_i1, int *b_q1) {
  sfu_model_adc_pair(t_phys, a_i0, a_q0, a_i1, a_q1);
  sfu_model_adc_pair_b(t_phys, b_i0, b_q0, b_i1, b_q1);
  sfu_aoa_ref_record(sys_time, valid, *a_i0, *a_q0, *a_i1, *a_q1, valid, *b_i0, *b_q0,
                     *b_i1, *b_q1);
}

void sfu_aoa_ref_dc_clear(void) { pending_clear = 1; }

void sfu_aoa_ref_retime(int cycles, long long sys_time) {
  long long c;

  if (cycles < 0 || cycles > recorded || cycles > RING_CYCLES) {
    printf("sfu_aoa_ref_retime: %d cycles not held\n", cycles);
    return;
  }
  for (c = 0; c < cycles; c++) {
    cycle_at(recorded - cycles + c)->time = wrap_time(sys_time + 128 * c);
  }
}

void sfu_aoa_ref_set_push_time(long long sys_time) { push_hint = wrap_time(sys_time); }

void sfu_aoa_ref_set_freeze_time(long long sys_time) { freeze_hint = wrap_time(sys_time); }

/* slips and times */
int sfu_aoa_ref_slip(int drift, int slip_start, int period) {
  long long d = sign_extend(drift, 24);
  long long residual = 0;
  int slip = 0;
  int s;

  slip_start &= 0xFF;
  for (s = slip_start + 1; s <= period; s++) {
    residual -= d;
    if (residual > SLIP_HALF) {
      slip = 1;
      residual -= SLIP_ONE;
    } else if (residual < -SLIP_HALF) {
      slip = -1;
      residual += SLIP_ONE;
    } else {
      slip = 0;
    }
  }
  return period > slip_start ? slip : 0;
}

/* sample offsets of the period bases from b_0 */
static void period_offsets(int drift, int slip_start, int periods, long long *base) {
  long long d = sign_extend(drift, 24);
  long long residual = 0;
  int s;

  slip_start &= 0xFF;
  base[0] = 0;
  for (s = 1; s <= periods; s++) {
    int slip = 0;
    if (s > slip_start) {
      residual -= d;
      if (residual > SLIP_HALF) {
        slip = 1;
        residual -= SLIP_ONE;
      } else if (residual < -SLIP_HALF) {
        slip = -1;
        residual += SLIP_ONE;
      }
    }
    base[s] = base[s - 1] + fft_n + slip;
  }
}

long long sfu_aoa_ref_period_base(long long base_time, int drift, int slip_start,
                                  int period) {
  long long *base;
  long long result;

  if (period < 0) {
    return wrap_time(base_time);
  }
  base = (long long *)malloc(((size_t)period + 1) * sizeof(long long));
  if (base == NULL) {
    return wrap_time(base_time);
  }
  period_offsets(drift, slip_start, period, base);
  result = wrap_time(base_time + base[period] * UNITS_PER_SAMPLE);
  free(base);
  return result;
}

long long sfu_aoa_ref_marker_base(long long base_time, int symbols, int drift,
                                  int slip_start) {
  return sfu_aoa_ref_period_base(base_time, drift, slip_start, symbols - 1);
}

/* arithmetic steps */
int sfu_aoa_ref_bitlen(long long value) {
  int bits = 0;
  unsigned long long magnitude = (unsigned long long)value;

  while (magnitude != 0) {
    bits++;
    magnitude >>= 1;
  }
  return bits;
}

static const int cordic_alpha[CORDIC_STEPS] = {8192, 4836, 2555, 1297, 651, 326, 163,
                                               81,   41,   20,   10,   5,   3,   1};

int sfu_aoa_ref_cordic(int x_in, int y_in) {
  long long x = x_in;
  long long y = y_in;
  long long z = 0;
  int i;

  if (x < 0) {
    x = -x;
    y = -y;
    z = 32768;
  }
  for (i = 0; i < CORDIC_STEPS; i++) {
    long long x_shift = shift_down(x, i);
    long long y_shift = shift_down(y, i);
    if (y >= 0) {
      x = x + y_shift;
      y = y - x_shift;
      z = z + cordic_alpha[i];
    } else {
      x = x - y_shift;
      y = y + x_shift;
      z = z - cordic_alpha[i];
    }
  }
  return (int)(z & 0xFFFF);
}

int sfu_aoa_ref_interpolate(int psi) {
  int u = signed16(psi) + 32768;
  int i = u >> 10;
  int f = u & 1023;

  return table[i] + (int)shift_down((long long)(table[i + 1] - table[i]) * f, 10);
}

long long sfu_aoa_ref_threshold(long long noise_floor, long long peak, int factor,
                                int fraction) {
  long long from_noise = ((factor & 0xFF) * noise_floor) >> 4;
  long long from_peak = ((fraction & 0xFF) * peak) >> 8;

  return from_noise > from_peak ? from_noise : from_peak;
}

static void normalize_energy(long long energy, long long *value, int *shift) {
  int bits = sfu_aoa_ref_bitlen(energy) - 16;

  *shift = bits > 0 ? bits : 0;
  *value = energy >> *shift;
}

/* floor(numerator * 2^power / denominator), clamped to the quality range */
static int scaled_quotient(long long numerator, int power, long long denominator) {
  wide_t top = (wide_t)(unsigned long long)numerator;
  wide_t bottom = (wide_t)(unsigned long long)denominator;
  wide_t quotient;

  if (power >= 0) {
    top <<= power;
  } else {
    bottom <<= -power;
  }
  quotient = top / bottom;
  return quotient > QUALITY_MAX ? QUALITY_MAX : (int)quotient;
}

int sfu_aoa_ref_coherence(long long x, long long y, int sigma, long long e_a,
                          long long e_b) {
  long long value_a;
  long long value_b;
  int shift_a;
  int shift_b;

  normalize_energy(e_a, &value_a, &shift_a);
  normalize_energy(e_b, &value_b, &shift_b);
  if (value_a == 0 || value_b == 0) {
    return 0;
  }
  return scaled_quotient(x * x + y * y, 2 * sigma - shift_a - shift_b + 15, value_a * value_b);
}

int sfu_aoa_ref_ratio(long long e_a, long long e_b) {
  long long value_a;
  long long value_b;
  int shift_a;
  int shift_b;

  normalize_energy(e_a, &value_a, &shift_a);
  normalize_energy(e_b, &value_b, &shift_b);
  if (value_a == 0) {
    return QUALITY_MAX;
  }
  return scaled_quotient(value_b, shift_b - shift_a + 8, value_a);
}

/* sigma, x and y of a signed pair, 15 bits of magnitude kept */
static void normalize_pair(long long re, long long im, int *sigma, long long *x, long long *y) {
  long long m_re = re < 0 ? -re : re;
  long long m_im = im < 0 ? -im : im;
  int bits = sfu_aoa_ref_bitlen(m_re > m_im ? m_re : m_im) - 15;

  *sigma = bits > 0 ? bits : 0;
  *x = shift_down(re, *sigma);
  *y = shift_down(im, *sigma);
}

/* taps */
static void compute_taps(long long first_sample, const long long *base, int periods,
                         int use_track, const int *dc, int with_raw) {
  int lags = window + NOISE_TAPS;
  int s;

  for (s = 0; s < periods; s++) {
    long long first = first_sample + base[s];
    long long end = first_sample + (base[s + 1] < base[s] + fft_n ? base[s + 1] : base[s] + fft_n);
    int lag_index;

    for (lag_index = 0; lag_index < lags; lag_index++) {
      int lag = lag_index < window ? lag_index : window / 2 + fft_n / 2 + (lag_index - window);
      int antenna;

      for (antenna = 0; antenna < 2; antenna++) {
        long long sum[2] = {0, 0};
        long long raw_sum[2] = {0, 0};
        long long chips = 0;
        long long n = first + (((lag % 4) + 4) % 4);

        for (; n < end; n += 4) {
          cycle_t *cy = cycle_at(n >> 1);
          int lane = (int)(n & 1);
          int chip = chip_at(n - first - lag);
          int part;

          if (chip == 0 || !(cy->valid >> antenna & 1)) {
            continue;
          }
          chips += chip;
          for (part = 0; part < 2; part++) {
            int raw = 4 * cy->raw[antenna][lane * 2 + part];
            int estimate = use_track ? cy->estimate[antenna][part] : dc[antenna * 2 + part];
            sum[part] += chip * saturate10(raw - estimate);
            raw_sum[part] += chip * raw;
          }
        }
        taps[s][antenna][lag_index][0] = (int)sum[0];
        taps[s][antenna][lag_index][1] = (int)sum[1];
        if (with_raw) {
          raw_taps[s][antenna][lag_index][0] = (int)raw_sum[0];
          raw_taps[s][antenna][lag_index][1] = (int)raw_sum[1];
          code_sums[s][antenna][lag_index] = (int)chips;
        }
      }
    }
  }
}

static void taps_to_operands(int periods, const int *dc, int linear) {
  int lags = window + NOISE_TAPS;
  int shift = log2_n - 8;
  int s;

  for (s = 0; s < periods; s++) {
    int antenna;
    for (antenna = 0; antenna < 2; antenna++) {
      int lag;
      for (lag = 0; lag < lags; lag++) {
        int part;
        for (part = 0; part < 2; part++) {
          long long tap = linear ? (long long)raw_taps[s][antenna][lag][part] -
                                       (long long)dc[antenna * 2 + part] *
                                           code_sums[s][antenna][lag]
                                 : taps[s][antenna][lag][part];
          operands[s][antenna][lag][part] = (int)shift_down(tap, shift);
        }
      }
    }
  }
}

static long long add_signed(long long sum, long long term, int *saturated) {
  long long total = sum + term;

  if (total > SUM_MAX) {
    *saturated = 1;
    return SUM_MAX;
  }
  if (total < SUM_MIN) {
    *saturated = 1;
    return SUM_MIN;
  }
  return total;
}

static long long add_energy(long long sum, long long term, int *saturated) {
  long long total = sum + term;

  if (total > ENERGY_MAX) {
    *saturated = 1;
    return ENERGY_MAX;
  }
  return total;
}

static void finish(int periods, long long base_time, int drift, int slip_start,
                   const long long *base, long long first_sample, int saturated, result_t *out);

/* sums over the periods, threshold, path and the entry fields */
static void evaluate(int periods, long long base_time, int drift, int slip_start,
                     const long long *base, long long first_sample, result_t *out) {
  int saturated = 0;
  int s;
  int k;
  int i;

  memset(out, 0, sizeof(*out));
  for (s = 0; s < periods; s++) {
    for (k = 0; k < window; k++) {
      long long a_re = operands[s][0][k][0];
      long long a_im = operands[s][0][k][1];
      long long b_re = operands[s][1][k][0];
      long long b_im = operands[s][1][k][1];
      out->p_re[k] = add_signed(out->p_re[k], b_re * a_re + b_im * a_im, &saturated);
      out->p_im[k] = add_signed(out->p_im[k], b_im * a_re - b_re * a_im, &saturated);
      out->e_a[k] = add_energy(out->e_a[k], a_re * a_re + a_im * a_im, &saturated);
      out->e_b[k] = add_energy(out->e_b[k], b_re * b_re + b_im * b_im, &saturated);
    }
    for (i = 0; i < NOISE_TAPS; i++) {
      long long a_re = operands[s][0][window + i][0];
      long long a_im = operands[s][0][window + i][1];
      long long b_re = operands[s][1][window + i][0];
      long long b_im = operands[s][1][window + i][1];
      out->n_a[i] = add_energy(out->n_a[i], a_re * a_re + a_im * a_im, &saturated);
      out->n_b[i] = add_energy(out->n_b[i], b_re * b_re + b_im * b_im, &saturated);
    }
  }

  finish(periods, base_time, drift, slip_start, base, first_sample, saturated, out);
}

/* threshold, path and the entry fields from the sums */
static void finish(int periods, long long base_time, int drift, int slip_start,
                   const long long *base, long long first_sample, int saturated, result_t *out) {
  long long *f = out->field;
  long long peak = 0;
  long long noise_floor;
  long long threshold;
  int path = -1;
  int k;
  int i;

  memset(f, 0, sizeof(out->field));
  noise_floor = 0;
  for (i = 0; i < NOISE_TAPS; i++) {
    noise_floor += out->n_a[i] + out->n_b[i];
  }
  noise_floor >>= 2;
  for (k = 0; k < window; k++) {
    long long energy = out->e_a[k] + out->e_b[k];
    if (energy > peak) {
      peak = energy;
    }
  }
  threshold = sfu_aoa_ref_threshold(noise_floor, peak, noise_factor, peak_frac);
  for (k = 0; k < window && path < 0; k++) {
    if (out->e_a[k] + out->e_b[k] > threshold) {
      path = k;
    }
  }

  f[SFU_AOA_REF_F_SYMBOLS] = periods;
  f[SFU_AOA_REF_F_FLOOR] = noise_floor;
  f[SFU_AOA_REF_F_SLIP_START] = slip_start & 0xFF;
  f[SFU_AOA_REF_F_BASE_TIME] = wrap_time(base_time);
  f[SFU_AOA_REF_F_DRIFT] = sign_extend(drift, 24);
  f[SFU_AOA_REF_F_MARKER_BASE] = sample_time(first_sample + base[periods - 1]);
  f[SFU_AOA_REF_F_SATURATION] = saturated;
  f[SFU_AOA_REF_F_THRESHOLD] = threshold;
  f[SFU_AOA_REF_F_PEAK] = peak;
  f[SFU_AOA_REF_F_HAS_PATH] = path >= 0;

  if (path >= 0) {
    long long x;
    long long y;
    int sigma;
    int raw;
    int psi;
    int clamped;
    int outside = 0;

    normalize_pair(out->p_re[path], out->p_im[path], &sigma, &x, &y);
    raw = sfu_aoa_ref_cordic((int)x, (int)y);
    psi = signed16(raw - offset);
    clamped = psi;
    if (psi < span_lo) {
      clamped = span_lo;
      outside = 1;
    } else if (psi > span_hi) {
      clamped = span_hi;
      outside = 1;
    }

    f[SFU_AOA_REF_F_ANGLE] = sfu_aoa_ref_interpolate(clamped);
    f[SFU_AOA_REF_F_CAL_PHASE] = psi;
    f[SFU_AOA_REF_F_RAW_PHASE] = raw;
    f[SFU_AOA_REF_F_TAP] = path;
    f[SFU_AOA_REF_F_PATH_TIME] = sample_time(first_sample + base[periods - 1] + path);
    f[SFU_AOA_REF_F_COHERENCE] =
        sfu_aoa_ref_coherence(x, y, sigma, out->e_a[path], out->e_b[path]);
    f[SFU_AOA_REF_F_RATIO] = sfu_aoa_ref_ratio(out->e_a[path], out->e_b[path]);
    f[SFU_AOA_REF_F_ENERGY] = out->e_a[path] + out->e_b[path];
    f[SFU_AOA_REF_F_X] = x;
    f[SFU_AOA_REF_F_Y] = y;
    f[SFU_AOA_REF_F_SIGMA] = sigma;
    f[SFU_AOA_REF_F_P_RE] = out->p_re[path];
    f[SFU_AOA_REF_F_P_IM] = out->p_im[path];
    f[SFU_AOA_REF_F_E_A] = out->e_a[path];
    f[SFU_AOA_REF_F_E_B] = out->e_b[path];
    f[SFU_AOA_REF_F_PSI_CLAMPED] = clamped;

    if (saturated) {
      f[SFU_AOA_REF_F_STATUS] = SFU_AOA_REF_SATURATED;
    } else if (path == 0) {
      f[SFU_AOA_REF_F_STATUS] = SFU_AOA_REF_FIRST_TAP;
    } else if (outside) {
      f[SFU_AOA_REF_F_STATUS] = SFU_AOA_REF_OUTSIDE_SPAN;
    } else {
      f[SFU_AOA_REF_F_STATUS] = SFU_AOA_REF_OK;
    }
  } else {
    f[SFU_AOA_REF_F_STATUS] = saturated ? SFU_AOA_REF_SATURATED : SFU_AOA_REF_NO_PATH;
  }
}

static int circular_field(int field) {
  return field == SFU_AOA_REF_F_RAW_PHASE || field == SFU_AOA_REF_F_CAL_PHASE;
}

/* DC bounds */
typedef struct {
  long long lo;
  long long hi;
} range_t;

static int box_lo[4];
static int box_count[4];
static int *box_operand[4];
static size_t box_size[4];
static int box_lags = 0;
static int box_periods = 0;
static long long energy_min[4][MAX_LAGS];
static long long energy_max[4][MAX_LAGS];
static long long noise_min[4];
static long long noise_max[4];
static long long *energy_table[4];
static size_t energy_size[4];
static long long *pair_table[4];
static size_t pair_size[4];
static int pair_store = 0;

/* pairs of components in Re P = (B I, A I) + (B Q, A Q) and Im P = (B Q, A I) - (B I, A Q) */
static const int pair_b[4] = {2, 3, 3, 2};
static const int pair_a[4] = {0, 1, 0, 1};

static void *grow(void *block, size_t *size, size_t need) {
  if (need > *size) {
    free(block);
    block = malloc(need);
    *size = need;
    if (block == NULL) {
      printf("sfu_aoa_ref_frame: out of memory\n");
      exit(1);
    }
  }
  return block;
}

/* Worst distance in LSB of the CORDIC from atan2 over every input whose
   larger magnitude has at least b bits, from an exhaustive sweep of the
   16-bit inputs. */
static const double cordic_error[17] = {6633.03, 6633.03, 6633.03, 4352.23, 1797.01, 1274.73,
                                        804.83,  495.01,  255.86,  145.58,  80.45,   47.12,
                                        24.00,   11.72,   7.50,    4.94,    3.92};

static int *operand_row(int component, int j, int lag) {
  return box_operand[component] + ((size_t)j * box_lags + lag) * box_periods;
}

static long long larger(long long a, long long b) { return a > b ? a : b; }

static long long smaller(long long a, long long b) { return a < b ? a : b; }

static long long magnitude_min(range_t r) { return r.lo > 0 ? r.lo : r.hi < 0 ? -r.hi : 0; }

static long long magnitude_max(range_t r) { return -r.lo > r.hi ? -r.lo : r.hi; }

static int sigma_of(long long magnitude) {
  int bits = sfu_aoa_ref_bitlen(magnitude) - 15;

  return bits > 0 ? bits : 0;
}

static long long truncated(long long energy) {
  long long value;
  int shift;

  normalize_energy(energy, &value, &shift);
  return value << shift;
}

static void widen(int field, long long lo, long long hi) {
  if (lo < field_min[field]) {
    field_min[field] = lo;
  }
  if (hi > field_max[field]) {
    field_max[field] = hi;
  }
}

/* an arc of phase, placed on the circle around the nominal value */
static void widen_arc(int field, long long lo, long long hi, int whole) {
  long long center = nominal.field[field];

  if (!whole && hi - lo < TURN) {
    long long start = center + signed16(lo - center);
    if (start + (hi - lo) < center + TURN / 2) {
      widen(field, start, start + (hi - lo));
      return;
    }
  }
  widen(field, center - TURN / 2, center + TURN / 2 - 1);
}

/* operands of every lag and period for each value of each DC component */
static void build_operands(long long first_sample, int periods, int linear) {
  int shift = log2_n - 8;
  int most = 0;
  int component;
  int j;

  box_lags = window + NOISE_TAPS;
  box_periods = periods;
  for (component = 0; component < 4; component++) {
    box_operand[component] =
        (int *)grow(box_operand[component], &box_size[component],
                    (size_t)box_count[component] * box_lags * periods * sizeof(int));
    if (box_count[component] > most) {
      most = box_count[component];
    }
  }

  for (j = 0; j < most; j++) {
    int dc[4];
    for (component = 0; component < 4; component++) {
      int step = j < box_count[component] ? j : box_count[component] - 1;
      dc[component] = box_lo[component] + step;
    }
    if (!linear) {
      compute_taps(first_sample, period_start, periods, 0, dc, 0);
    }
    for (component = 0; component < 4; component++) {
      int antenna = component >> 1;
      int part = component & 1;
      int lag;
      if (j >= box_count[component]) {
        continue;
      }
      for (lag = 0; lag < box_lags; lag++) {
        int *row = operand_row(component, j, lag);
        int s;
        for (s = 0; s < periods; s++) {
          long long tap = linear ? (long long)raw_taps[s][antenna][lag][part] -
                                       (long long)dc[component] * code_sums[s][antenna][lag]
                                 : taps[s][antenna][lag][part];
          row[s] = (int)shift_down(tap, shift);
        }
      }
    }
  }
}

/* each component's share of every energy sum, lowest and highest over its values */
static void component_energies(void) {
  int component;

  for (component = 0; component < 4; component++) {
    int j;
    energy_table[component] =
        (long long *)grow(energy_table[component], &energy_size[component],
                          (size_t)box_count[component] * box_lags * sizeof(long long));
    for (j = 0; j < box_count[component]; j++) {
      long long noise = 0;
      int lag;
      for (lag = 0; lag < box_lags; lag++) {
        const int *row = operand_row(component, j, lag);
        long long energy = 0;
        int s;
        for (s = 0; s < box_periods; s++) {
          energy += (long long)row[s] * row[s];
        }
        energy_table[component][(size_t)j * box_lags + lag] = energy;
        if (j == 0 || energy < energy_min[component][lag]) {
          energy_min[component][lag] = energy;
        }
        if (j == 0 || energy > energy_max[component][lag]) {
          energy_max[component][lag] = energy;
        }
        if (lag >= window) {
          noise += energy;
        }
      }
      if (j == 0 || noise < noise_min[component]) {
        noise_min[component] = noise;
      }
      if (j == 0 || noise > noise_max[component]) {
        noise_max[component] = noise;
      }
    }
  }
}

/* Range of sum_s o_b o_a at one lag over the pairs of DC values of b and a.
   Every pair is tried within the budget, and kept for the point by point
   bounds when they run, and beyond it each period's product range is
   added. magnitude bounds sum_s |o_b o_a|, for the
   saturation test. */
static range_t cross_range(int pair, int lag, long long *magnitude) {
  int b = pair_b[pair];
  int a = pair_a[pair];
  int exact = pair_store || (long long)box_count[b] * box_count[a] * box_periods <= PAIR_BUDGET;
  range_t result = {0, 0};
  int s;

  *magnitude = 0;
  for (s = 0; s < box_periods; s++) {
    long long low[2];
    long long high[2];
    long long product[4];
    long long top;
    long long bottom;
    long long size = 0;
    int side;
    int i;

    for (side = 0; side < 2; side++) {
      int component = side == 0 ? b : a;
      int j;
      low[side] = high[side] = operand_row(component, 0, lag)[s];
      for (j = 1; j < box_count[component]; j++) {
        long long value = operand_row(component, j, lag)[s];
        low[side] = value < low[side] ? value : low[side];
        high[side] = value > high[side] ? value : high[side];
      }
    }
    product[0] = low[0] * low[1];
    product[1] = low[0] * high[1];
    product[2] = high[0] * low[1];
    product[3] = high[0] * high[1];
    top = bottom = product[0];
    for (i = 0; i < 4; i++) {
      long long absolute = product[i] < 0 ? -product[i] : product[i];
      top = product[i] > top ? product[i] : top;
      bottom = product[i] < bottom ? product[i] : bottom;
      size = absolute > size ? absolute : size;
    }
    *magnitude += size;
    result.lo += bottom;
    result.hi += top;
  }

  if (exact) {
    int jb;
    for (jb = 0; jb < box_count[b]; jb++) {
      const int *row_b = operand_row(b, jb, lag);
      int ja;
      for (ja = 0; ja < box_count[a]; ja++) {
        const int *row_a = operand_row(a, ja, lag);
        long long sum = 0;
        for (s = 0; s < box_periods; s++) {
          sum += (long long)row_b[s] * row_a[s];
        }
        if (pair_store) {
          pair_table[pair][((size_t)lag * box_count[b] + jb) * box_count[a] + ja] = sum;
        }
        if ((jb == 0 && ja == 0) || sum < result.lo) {
          result.lo = sum;
        }
        if ((jb == 0 && ja == 0) || sum > result.hi) {
          result.hi = sum;
        }
      }
    }
  }
  return result;
}

double sfu_aoa_ref_cordic_margin(long long least) {
  int bits = sfu_aoa_ref_bitlen(least);

  return cordic_error[bits > 16 ? 16 : bits];
}

/* Unwrapped arc of the raw phase over a box of P. A small box is run
   through the CORDIC point by point, a larger one is taken from the angles
   of its corners with the CORDIC's worst error and the normalization's
   rounding added. Returns 0 for the whole turn. */
static int phase_arc(range_t re, range_t im, long long *lo, long long *hi) {
  long long least = larger(magnitude_min(re), magnitude_min(im));
  long long most = larger(magnitude_max(re), magnitude_max(im));
  int sigma_lo = sigma_of(least);
  int sigma_hi = sigma_of(most);
  double pairs = 0.0;
  int sigma;

  if (re.lo <= 0 && re.hi >= 0 && im.lo <= 0 && im.hi >= 0) {
    return 0;
  }
  for (sigma = sigma_lo; sigma <= sigma_hi; sigma++) {
    pairs += (double)(shift_down(re.hi, sigma) - shift_down(re.lo, sigma) + 1) *
             (double)(shift_down(im.hi, sigma) - shift_down(im.lo, sigma) + 1);
  }

  if (pairs <= PHASE_PAIRS) {
    long long reference = -1;
    for (sigma = sigma_lo; sigma <= sigma_hi; sigma++) {
      long long x;
      for (x = shift_down(re.lo, sigma); x <= shift_down(re.hi, sigma); x++) {
        long long y;
        for (y = shift_down(im.lo, sigma); y <= shift_down(im.hi, sigma); y++) {
          long long value = sfu_aoa_ref_cordic((int)x, (int)y);
          if (reference < 0) {
            reference = *lo = *hi = value;
          } else {
            value = reference + signed16(value - reference);
            *lo = value < *lo ? value : *lo;
            *hi = value > *hi ? value : *hi;
          }
        }
      }
    }
    return 1;
  }

  {
    double units = TURN / (2.0 * M_PI);
    double center = atan2(0.5 * ((double)im.lo + (double)im.hi),
                          0.5 * ((double)re.lo + (double)re.hi)) * units;
    double low = center;
    double high = center;
    double margin;
    long long shortest = (least >> sigma_hi) - 1;
    int corner;

    if (shortest < 16) {
      return 0;
    }
    for (corner = 0; corner < 4; corner++) {
      double x = (double)(corner & 1 ? re.hi : re.lo);
      double y = (double)(corner & 2 ? im.hi : im.lo);
      double angle = center + remainder(atan2(y, x) * units - center, (double)TURN);
      low = angle < low ? angle : low;
      high = angle > high ? angle : high;
    }
    margin = sfu_aoa_ref_cordic_margin(shortest) + asin(sqrt(2.0) / (double)shortest) * units + 1.0;
    *lo = (long long)floor(low - margin);
    *hi = (long long)ceil(high + margin);
  }
  return 1;
}

/* table angles over clamped calibrated phases from lo to hi */
static void angle_over(int lo, int hi, long long *angle_lo, long long *angle_hi) {
  int psi = lo;

  while (psi <= hi) {
    int next = ((psi + 32768) / 1024 + 1) * 1024 - 32768;
    int end = next - 1 < hi ? next - 1 : hi;
    int first = sfu_aoa_ref_interpolate(psi);
    int last = sfu_aoa_ref_interpolate(end);
    long long low = first < last ? first : last;
    long long high = first > last ? first : last;
    *angle_lo = low < *angle_lo ? low : *angle_lo;
    *angle_hi = high > *angle_hi ? high : *angle_hi;
    psi = next;
  }
}

/* Calibrated phase, clamp and angle of a raw-phase arc, with the flags of a
   phase inside and outside the span. */
static void span_bounds(long long raw_lo, long long raw_hi, int whole, int *inside,
                        int *outside) {
  int piece_lo[2];
  int piece_hi[2];
  int pieces = 1;
  long long angle_lo = 1LL << 40;
  long long angle_hi = -(1LL << 40);
  long long clamp_lo = 1LL << 40;
  long long clamp_hi = -(1LL << 40);
  int i;

  widen_arc(SFU_AOA_REF_F_CAL_PHASE, raw_lo - offset, raw_hi - offset, whole);
  if (whole || raw_hi - raw_lo >= TURN - 1) {
    piece_lo[0] = -TURN / 2;
    piece_hi[0] = TURN / 2 - 1;
  } else {
    long long start = signed16(raw_lo - offset);
    long long end = start + (raw_hi - raw_lo);
    piece_lo[0] = (int)start;
    piece_hi[0] = (int)(end < TURN / 2 ? end : TURN / 2 - 1);
    if (end >= TURN / 2) {
      piece_lo[1] = -TURN / 2;
      piece_hi[1] = (int)(end - TURN);
      pieces = 2;
    }
  }

  for (i = 0; i < pieces; i++) {
    int above = span_lo > span_hi + 1 ? span_lo : span_hi + 1;
    int middle_lo = piece_lo[i] > span_lo ? piece_lo[i] : span_lo;
    int middle_hi = piece_hi[i] < span_hi ? piece_hi[i] : span_hi;
    if (piece_lo[i] < span_lo) {
      *outside = 1;
      angle_over(span_lo, span_lo, &angle_lo, &angle_hi);
      clamp_lo = span_lo < clamp_lo ? span_lo : clamp_lo;
      clamp_hi = span_lo > clamp_hi ? span_lo : clamp_hi;
    }
    if (piece_hi[i] >= above) {
      *outside = 1;
      angle_over(span_hi, span_hi, &angle_lo, &angle_hi);
      clamp_lo = span_hi < clamp_lo ? span_hi : clamp_lo;
      clamp_hi = span_hi > clamp_hi ? span_hi : clamp_hi;
    }
    if (middle_lo <= middle_hi) {
      *inside = 1;
      angle_over(middle_lo, middle_hi, &angle_lo, &angle_hi);
      clamp_lo = middle_lo < clamp_lo ? middle_lo : clamp_lo;
      clamp_hi = middle_hi > clamp_hi ? middle_hi : clamp_hi;
    }
  }
  widen(SFU_AOA_REF_F_ANGLE, angle_lo, angle_hi);
  widen(SFU_AOA_REF_F_PSI_CLAMPED, clamp_lo, clamp_hi);
}

/* coherence over a box of P and ranges of E_A and E_B */
static void coherence_bounds(range_t re, range_t im, range_t e_a, range_t e_b) {
  long long grain = 1LL << sigma_of(larger(magnitude_max(re), magnitude_max(im)));
  long long re_lo = magnitude_min(re) > grain ? magnitude_min(re) - grain : 0;
  long long im_lo = magnitude_min(im) > grain ? magnitude_min(im) - grain : 0;
  long long re_hi = magnitude_max(re) + grain;
  long long im_hi = magnitude_max(im) + grain;
  wide_t top_lo = (wide_t)re_lo * (wide_t)re_lo + (wide_t)im_lo * (wide_t)im_lo;
  wide_t top_hi = (wide_t)re_hi * (wide_t)re_hi + (wide_t)im_hi * (wide_t)im_hi;
  wide_t bottom;
  wide_t quotient;
  long long lo = 0;
  long long hi = 0;

  if (e_a.hi > 0 && e_b.hi > 0) {
    bottom = (wide_t)truncated(larger(e_a.lo, 1)) * (wide_t)truncated(larger(e_b.lo, 1));
    quotient = (top_hi << 15) / bottom;
    hi = quotient > QUALITY_MAX ? QUALITY_MAX : (long long)quotient;
    if (e_a.lo > 0 && e_b.lo > 0) {
      bottom = (wide_t)truncated(e_a.hi) * (wide_t)truncated(e_b.hi);
      quotient = (top_lo << 15) / bottom;
      lo = quotient > QUALITY_MAX ? QUALITY_MAX : (long long)quotient;
    }
  }
  widen(SFU_AOA_REF_F_COHERENCE, lo, hi);
}

static void widen_sigma(int field, range_t part, int sigma_lo, int sigma_hi) {
  int sigma;

  for (sigma = sigma_lo; sigma <= sigma_hi; sigma++) {
    widen(field, shift_down(part.lo, sigma), shift_down(part.hi, sigma));
  }
}

static void widen_result(const result_t *point) {
  int field;

  for (field = 0; field < SFU_AOA_REF_FIELDS; field++) {
    long long value = point->field[field];
    if (circular_field(field)) {
      widen_arc(field, value, value, 0);
    } else {
      widen(field, value, value);
    }
  }
  status_mask |= 1 << (int)point->field[SFU_AOA_REF_F_STATUS];
}

static long long clamp_energy(long long sum, int *saturated) {
  if (sum > ENERGY_MAX) {
    *saturated = 1;
    return ENERGY_MAX;
  }
  return sum;
}

/* Every point of the box through the sums, threshold, path and entry
   fields, from each component's energies and each pair's products. Only
   the taps that can lead get their P. */
static void point_bounds(int periods, long long first_sample, const int *candidate) {
  static result_t point;
  long long a_sum[MAX_LAGS];
  int j[4];

  memset(&point, 0, sizeof(point));
  for (j[0] = 0; j[0] < box_count[0]; j[0]++) {
    for (j[1] = 0; j[1] < box_count[1]; j[1]++) {
      int lag;
      for (lag = 0; lag < box_lags; lag++) {
        a_sum[lag] = energy_table[0][(size_t)j[0] * box_lags + lag] +
                     energy_table[1][(size_t)j[1] * box_lags + lag];
      }
      for (j[2] = 0; j[2] < box_count[2]; j[2]++) {
        for (j[3] = 0; j[3] < box_count[3]; j[3]++) {
          int saturated = 0;
          int k;
          for (lag = 0; lag < box_lags; lag++) {
            long long a = clamp_energy(a_sum[lag], &saturated);
            long long b = clamp_energy(energy_table[2][(size_t)j[2] * box_lags + lag] +
                                           energy_table[3][(size_t)j[3] * box_lags + lag],
                                       &saturated);
            if (lag < window) {
              point.e_a[lag] = a;
              point.e_b[lag] = b;
            } else {
              point.n_a[lag - window] = a;
              point.n_b[lag - window] = b;
            }
          }
          for (k = 0; k < window; k++) {
            if (!candidate[k]) {
              continue;
            }
            point.p_re[k] =
                pair_table[0][((size_t)k * box_count[2] + j[2]) * box_count[0] + j[0]] +
                pair_table[1][((size_t)k * box_count[3] + j[3]) * box_count[1] + j[1]];
            point.p_im[k] =
                pair_table[2][((size_t)k * box_count[3] + j[3]) * box_count[0] + j[0]] -
                pair_table[3][((size_t)k * box_count[2] + j[2]) * box_count[1] + j[1]];
          }
          finish(periods, frame_base_time, frame_drift, frame_slip_start, period_start,
                 first_sample, saturated, &point);
          widen_result(&point);
        }
      }
    }
  }
}

/* The bounds of every field over the box of DC estimates lo to hi. The
   energies and the noise floor are exact over the box, because each is a
   sum of one-component terms, and each half of Re P and Im P is exact over
   its two components. A box of up to 2^20 points then goes through the
   rest point by point. A larger one, or one where P could saturate, takes
   path, threshold, phase, C and the angle by interval steps. */
static int dc_bounds(long long first_sample, long long last_cycle, int periods, const int *lo,
                      const int *hi) {
  range_t e_a[MAX_W];
  range_t e_b[MAX_W];
  range_t energy[MAX_W];
  range_t re[MAX_W];
  range_t im[MAX_W];
  range_t floor_range;
  range_t peak;
  range_t threshold;
  int raw_min[4];
  int raw_max[4];
  int linear = 1;
  int saturation = 0;
  int saturation_certain = 0;
  int sum_saturation = 0;
  int candidate[MAX_W];
  long long points;
  int certain = 0;
  long long c;
  int noise_linear = 1;
  int k;
  int i;

  for (i = 0; i < 4; i++) {
    box_lo[i] = lo[i];
    box_count[i] = hi[i] - lo[i] + 1;
    raw_min[i] = 1 << 20;
    raw_max[i] = -(1 << 20);
  }
  for (c = first_sample >> 1; c <= last_cycle; c++) {
    cycle_t *cy = cycle_at(c);
    int antenna;
    for (antenna = 0; antenna < 2; antenna++) {
      int j;
      if (!(cy->valid >> antenna & 1)) {
        continue;
      }
      for (j = 0; j < 4; j++) {
        int value = 4 * cy->raw[antenna][j];
        int slot = antenna * 2 + (j & 1);
        raw_min[slot] = value < raw_min[slot] ? value : raw_min[slot];
        raw_max[slot] = value > raw_max[slot] ? value : raw_max[slot];
      }
    }
  }
  for (i = 0; i < 4; i++) {
    if (raw_max[i] - lo[i] > 511 || raw_min[i] - hi[i] < -512) {
      linear = 0;
    }
  }

  /* operands and energies */
  build_operands(first_sample, periods, linear);
  component_energies();
  for (k = 0; k < window; k++) {
    long long a_lo = energy_min[0][k] + energy_min[1][k];
    long long a_hi = energy_max[0][k] + energy_max[1][k];
    long long b_lo = energy_min[2][k] + energy_min[3][k];
    long long b_hi = energy_max[2][k] + energy_max[3][k];
    saturation |= a_hi > ENERGY_MAX || b_hi > ENERGY_MAX;
    saturation_certain |= a_lo > ENERGY_MAX || b_lo > ENERGY_MAX;
    e_a[k].lo = smaller(a_lo, ENERGY_MAX);
    e_a[k].hi = smaller(a_hi, ENERGY_MAX);
    e_b[k].lo = smaller(b_lo, ENERGY_MAX);
    e_b[k].hi = smaller(b_hi, ENERGY_MAX);
    energy[k].lo = e_a[k].lo + e_b[k].lo;
    energy[k].hi = e_a[k].hi + e_b[k].hi;
  }

  /* noise floor */
  floor_range.lo = 0;
  floor_range.hi = 0;
  for (i = window; i < box_lags; i++) {
    long long a_lo = energy_min[0][i] + energy_min[1][i];
    long long a_hi = energy_max[0][i] + energy_max[1][i];
    long long b_lo = energy_min[2][i] + energy_min[3][i];
    long long b_hi = energy_max[2][i] + energy_max[3][i];
    if (a_hi > ENERGY_MAX || b_hi > ENERGY_MAX) {
      noise_linear = 0;
      saturation = 1;
    }
    saturation_certain |= a_lo > ENERGY_MAX || b_lo > ENERGY_MAX;
    floor_range.lo += smaller(a_lo, ENERGY_MAX) + smaller(b_lo, ENERGY_MAX);
    floor_range.hi += smaller(a_hi, ENERGY_MAX) + smaller(b_hi, ENERGY_MAX);
  }
  if (noise_linear) {
    floor_range.lo = noise_min[0] + noise_min[1] + noise_min[2] + noise_min[3];
    floor_range.hi = noise_max[0] + noise_max[1] + noise_max[2] + noise_max[3];
  }
  floor_range.lo >>= 2;
  floor_range.hi >>= 2;
  widen(SFU_AOA_REF_F_FLOOR, floor_range.lo, floor_range.hi);

  /* Re P and Im P */
  points = (long long)box_count[0] * box_count[1] * box_count[2] * box_count[3];
  pair_store = points <= POINT_BUDGET;
  for (i = 0; i < 4; i++) {
    long long size = (long long)box_count[pair_b[i]] * box_count[pair_a[i]];
    pair_store &= size <= PAIR_TABLE && size * periods <= PAIR_BUDGET;
  }
  for (i = 0; i < 4 && pair_store; i++) {
    size_t size = (size_t)box_count[pair_b[i]] * box_count[pair_a[i]];
    pair_table[i] = (long long *)grow(pair_table[i], &pair_size[i],
                                      (size_t)window * size * sizeof(long long));
  }
  for (k = 0; k < window; k++) {
    long long size[4];
    range_t re_a = cross_range(0, k, &size[0]);
    range_t re_b = cross_range(1, k, &size[1]);
    range_t im_a = cross_range(2, k, &size[2]);
    range_t im_b = cross_range(3, k, &size[3]);
    re[k].lo = re_a.lo + re_b.lo;
    re[k].hi = re_a.hi + re_b.hi;
    im[k].lo = im_a.lo - im_b.hi;
    im[k].hi = im_a.hi - im_b.lo;
    if (size[0] + size[1] > SUM_MAX) {
      re[k].lo = SUM_MIN;
      re[k].hi = SUM_MAX;
      saturation = 1;
      sum_saturation = 1;
    }
    if (size[2] + size[3] > SUM_MAX) {
      im[k].lo = SUM_MIN;
      im[k].hi = SUM_MAX;
      saturation = 1;
      sum_saturation = 1;
    }
  }

  /* threshold and the taps that can lead */
  peak.lo = 0;
  peak.hi = 0;
  for (k = 0; k < window; k++) {
    peak.lo = larger(energy[k].lo, peak.lo);
    peak.hi = larger(energy[k].hi, peak.hi);
  }
  threshold.lo = sfu_aoa_ref_threshold(floor_range.lo, peak.lo, noise_factor, peak_frac);
  threshold.hi = sfu_aoa_ref_threshold(floor_range.hi, peak.hi, noise_factor, peak_frac);
  for (k = 0; k < window; k++) {
    candidate[k] = !certain && energy[k].hi > threshold.lo;
    certain |= energy[k].lo > threshold.hi;
  }
  if (pair_store && !sum_saturation) {
    point_bounds(periods, first_sample, candidate);
    return linear;
  }

  widen(SFU_AOA_REF_F_PEAK, peak.lo, peak.hi);
  widen(SFU_AOA_REF_F_THRESHOLD, threshold.lo, threshold.hi);
  if (saturation) {
    widen(SFU_AOA_REF_F_SATURATION, 0, 1);
    status_mask |= 1 << SFU_AOA_REF_SATURATED;
  }

  for (k = 0; k < window; k++) {
    long long time;
    int inside = 0;
    int outside = 0;
    int whole;
    long long raw_lo = 0;
    long long raw_hi = 0;
    int sigma_lo;
    int sigma_hi;

    if (!candidate[k]) {
      continue;
    }

    /* tap k can be the path */
    widen(SFU_AOA_REF_F_HAS_PATH, 1, 1);
    widen(SFU_AOA_REF_F_TAP, k, k);
    time = sample_time(first_sample + period_start[periods - 1] + k);
    widen(SFU_AOA_REF_F_PATH_TIME, time, time);
    widen(SFU_AOA_REF_F_ENERGY, energy[k].lo, energy[k].hi);
    widen(SFU_AOA_REF_F_E_A, e_a[k].lo, e_a[k].hi);
    widen(SFU_AOA_REF_F_E_B, e_b[k].lo, e_b[k].hi);
    widen(SFU_AOA_REF_F_P_RE, re[k].lo, re[k].hi);
    widen(SFU_AOA_REF_F_P_IM, im[k].lo, im[k].hi);
    widen(SFU_AOA_REF_F_RATIO, sfu_aoa_ref_ratio(e_a[k].hi, e_b[k].lo),
          sfu_aoa_ref_ratio(e_a[k].lo, e_b[k].hi));
    coherence_bounds(re[k], im[k], e_a[k], e_b[k]);

    sigma_lo = sigma_of(larger(magnitude_min(re[k]), magnitude_min(im[k])));
    sigma_hi = sigma_of(larger(magnitude_max(re[k]), magnitude_max(im[k])));
    widen(SFU_AOA_REF_F_SIGMA, sigma_lo, sigma_hi);
    widen_sigma(SFU_AOA_REF_F_X, re[k], sigma_lo, sigma_hi);
    widen_sigma(SFU_AOA_REF_F_Y, im[k], sigma_lo, sigma_hi);

    whole = !phase_arc(re[k], im[k], &raw_lo, &raw_hi);
    widen_arc(SFU_AOA_REF_F_RAW_PHASE, raw_lo, raw_hi, whole);
    span_bounds(raw_lo, raw_hi, whole, &inside, &outside);
    if (!saturation_certain) {
      if (k == 0) {
        status_mask |= 1 << SFU_AOA_REF_FIRST_TAP;
      } else {
        status_mask |= inside ? 1 << SFU_AOA_REF_OK : 0;
        status_mask |= outside ? 1 << SFU_AOA_REF_OUTSIDE_SPAN : 0;
      }
    }
  }

  /* no tap over the threshold leaves the path fields at zero */
  if (!certain) {
    int field;
    for (field = SFU_AOA_REF_F_ANGLE; field < SFU_AOA_REF_FIELDS; field++) {
      if (circular_field(field)) {
        widen_arc(field, 0, 0, 0);
      } else if (field != SFU_AOA_REF_F_FLOOR && field != SFU_AOA_REF_F_SLIP_START &&
                 field != SFU_AOA_REF_F_BASE_TIME && field != SFU_AOA_REF_F_DRIFT &&
                 field != SFU_AOA_REF_F_MARKER_BASE && field != SFU_AOA_REF_F_SATURATION &&
                 field != SFU_AOA_REF_F_THRESHOLD && field != SFU_AOA_REF_F_PEAK) {
        widen(field, 0, 0);
      }
    }
    if (!saturation_certain) {
      status_mask |= 1 << SFU_AOA_REF_NO_PATH;
    }
  }
  if (saturation_certain) {
    status_mask = 1 << SFU_AOA_REF_SATURATED;
  }
  return linear;
}

static long long find_sample(long long time) {
  long long c;
  long long oldest = recorded > RING_CYCLES ? recorded - RING_CYCLES : 0;

  time = wrap_time(time);
  for (c = recorded - 1; c >= oldest; c--) {
    long long t = cycle_at(c)->time;
    if (t == time) {
      return 2 * c;
    }
    if (wrap_time(t + UNITS_PER_SAMPLE) == time) {
      return 2 * c + 1;
    }
  }
  return -1;
}

/* one frame's result */
int sfu_aoa_ref_frame(long long base_time, int symbols, int drift, int slip_start) {
  long long first_sample;
  long long last_cycle;
  long long window_start;
  long long freeze_cycle;
  long long push_cycle;
  long long c;
  int lo[4];
  int hi[4];
  int dc_on = 0;
  int field;
  int i;

  if (ring == NULL || symbols < 1 || symbols > MAX_PERIODS) {
    printf("sfu_aoa_ref_frame: %d periods not supported\n", symbols);
    return SFU_AOA_REF_BAD_ARGS;
  }
  first_sample = find_sample(base_time);
  if (first_sample < 0) {
    printf("sfu_aoa_ref_frame: no sample recorded at base time 0x%010llx\n",
           (unsigned long long)wrap_time(base_time));
    return SFU_AOA_REF_NO_SAMPLES;
  }
  period_offsets(drift, slip_start, symbols, period_start);
  last_cycle = (first_sample + period_start[symbols - 1] + fft_n - 1) >> 1;
  if (last_cycle >= recorded) {
    printf("sfu_aoa_ref_frame: marker period not recorded yet\n");
    return SFU_AOA_REF_NO_SAMPLES;
  }
  frame_periods = symbols;

  /* DC track: window of possible freezes, nominal freeze, hold to the push */
  window_start = (first_sample - 2 * fft_n - WINDOW_MARGIN_SAMPLES) >> 1;
  freeze_cycle = (first_sample - fft_n) >> 1;
  if (freeze_hint >= 0) {
    for (c = window_start > 0 ? window_start : 0; c <= first_sample >> 1; c++) {
      if (cycle_at(c)->time == freeze_hint) {
        freeze_cycle = c;
        break;
      }
    }
    freeze_hint = -1;
  }
  for (c = window_start > 0 ? window_start : 0; c <= last_cycle; c++) {
    if (cycle_at(c)->shift != 0) {
      dc_on = 1;
    }
  }
  if (dc_on && track.cursor > freeze_cycle) {
    printf("sfu_aoa_ref_frame: DC estimate already past the freeze of this frame, "
           "bounds may be too narrow\n");
  }
  track_advance(window_start);
  {
    dc_state_t probe = track;
    int used[4];
    for (i = 0; i < 4; i++) {
      lo[i] = 1 << 20;
      hi[i] = -(1 << 20);
    }
    while (probe.cursor <= (first_sample >> 1) + 3 && probe.cursor < recorded) {
      int frozen = track_frozen(probe.cursor);
      dc_step(&probe, frozen, 0, used);
      if (probe.cursor - 1 >= window_start + 3) {
        for (i = 0; i < 4; i++) {
          lo[i] = used[i] < lo[i] ? used[i] : lo[i];
          hi[i] = used[i] > hi[i] ? used[i] : hi[i];
        }
      }
    }
  }
  track_advance(freeze_cycle);
  hold_from = track.cursor;
  push_cycle = -1;
  if (push_hint >= 0) {
    for (c = last_cycle + 1; c < recorded; c++) {
      if (cycle_at(c)->time == push_hint) {
        push_cycle = c;
        break;
      }
    }
    push_hint = -1;
  }
  hold_until = push_cycle >= 0 ? push_cycle : last_cycle + PUSH_GUESS_CYCLES;
  track_advance(last_cycle + 1);
  track_advance(hold_until);

  /* nominal result */
  compute_taps(first_sample, period_start, symbols, 1, NULL, dc_on);
  taps_to_operands(symbols, NULL, 0);
  evaluate(symbols, base_time, drift, slip_start, period_start, first_sample, &nominal);
  for (field = 0; field < SFU_AOA_REF_FIELDS; field++) {
    field_min[field] = nominal.field[field];
    field_max[field] = nominal.field[field];
  }
  status_mask = 1 << (int)nominal.field[SFU_AOA_REF_F_STATUS];
  frame_first_sample = first_sample;
  frame_base_time = base_time;
  frame_drift = drift;
  frame_slip_start = slip_start;
  for (i = 0; i < 4; i++) {
    box_lo[i] = 0;
    box_count[i] = 1;
  }
  if (!dc_on) {
    return SFU_AOA_REF_DONE;
  }

  /* bounds over the possible freezes, a quarter step wider each way */
  for (i = 0; i < 4; i++) {
    if (lo[i] > hi[i]) {
      lo[i] = hi[i] = 0;
    }
    lo[i] -= 1;
    hi[i] += 1;
  }
  if (!dc_bounds(first_sample, last_cycle, symbols, lo, hi)) {
    compute_taps(first_sample, period_start, symbols, 1, NULL, 0);
  }
  return SFU_AOA_REF_DONE;
}

static long long entry_word(const long long *f, int w) {
  int has_path = f[SFU_AOA_REF_F_HAS_PATH] != 0;
  long long path_time = has_path ? f[SFU_AOA_REF_F_PATH_TIME] : 0;
  long long energy = has_path ? f[SFU_AOA_REF_F_ENERGY] : 0;
  long long value = 0;

  switch (w) {
  case 0:
    value = (f[SFU_AOA_REF_F_STATUS] & 0xF) | (f[SFU_AOA_REF_F_TAG] & 0xFF) << 8 |
            (f[SFU_AOA_REF_F_SYMBOLS] & 0x7FF) << 16;
    break;
  case 1:
    value = (f[SFU_AOA_REF_F_ANGLE] & 0xFFFF) | (f[SFU_AOA_REF_F_CAL_PHASE] & 0xFFFF) << 16;
    break;
  case 2:
    value = (f[SFU_AOA_REF_F_RAW_PHASE] & 0xFFFF) | (f[SFU_AOA_REF_F_TAP] & 0x3F) << 16 |
            (path_time >> 32 & 0xFF) << 24;
    break;
  case 3:
    value = path_time & 0xFFFFFFFFLL;
    break;
  case 4:
    value = (f[SFU_AOA_REF_F_COHERENCE] & 0xFFFF) | (f[SFU_AOA_REF_F_RATIO] & 0xFFFF) << 16;
    break;
  case 5:
    value = energy & 0xFFFFFFFFLL;
    break;
  case 6:
    value = f[SFU_AOA_REF_F_FLOOR] & 0xFFFFFFFFLL;
    break;
  case 7:
    value = (energy >> 32 & 0xFF) | (f[SFU_AOA_REF_F_FLOOR] >> 32 & 0xFF) << 8 |
            (f[SFU_AOA_REF_F_SLIP_START] & 0xFF) << 16;
    break;
  case 8:
    value = f[SFU_AOA_REF_F_BASE_TIME] & 0xFFFFFFFFLL;
    break;
  case 9:
    value = (f[SFU_AOA_REF_F_BASE_TIME] >> 32 & 0xFF) | (f[SFU_AOA_REF_F_DRIFT] & 0xFFFFFF) << 8;
    break;
  default:
    break;
  }
  return value;
}

int sfu_aoa_ref_word(int w) {
  if (w < 0 || w > 9) {
    return 0;
  }
  return (int)(unsigned int)entry_word(nominal.field, w);
}

long long sfu_aoa_ref_field(int field) {
  return field >= 0 && field < SFU_AOA_REF_FIELDS ? nominal.field[field] : 0;
}

long long sfu_aoa_ref_field_min(int field) {
  return field >= 0 && field < SFU_AOA_REF_FIELDS ? field_min[field] : 0;
}

long long sfu_aoa_ref_field_max(int field) {
  return field >= 0 && field < SFU_AOA_REF_FIELDS ? field_max[field] : 0;
}

int sfu_aoa_ref_status_mask(void) { return status_mask; }

/* sweeps of the bounds */
int sfu_aoa_ref_dc_box(int component, int end) {
  if (component < 0 || component > 3) {
    return 0;
  }
  return box_lo[component] + (end ? box_count[component] - 1 : 0);
}

void sfu_aoa_ref_try_dc(int a_i, int a_q, int b_i, int b_q) {
  int dc[4];

  if (frame_periods < 1) {
    return;
  }
  dc[0] = a_i;
  dc[1] = a_q;
  dc[2] = b_i;
  dc[3] = b_q;
  compute_taps(frame_first_sample, period_start, frame_periods, 0, dc, 0);
  taps_to_operands(frame_periods, NULL, 0);
  evaluate(frame_periods, frame_base_time, frame_drift, frame_slip_start, period_start,
           frame_first_sample, &trial);
}

long long sfu_aoa_ref_try_field(int field) {
  return field >= 0 && field < SFU_AOA_REF_FIELDS ? trial.field[field] : 0;
}

static const char *const field_names[SFU_AOA_REF_ENTRY_FIELDS] = {
    "status",   "tag",   "periods", "angle", "calibrated phase", "raw phase", "tap",
    "path time", "coherence", "power ratio", "energy", "noise floor", "slip start",
    "base time", "drift"};

int sfu_aoa_ref_check_entry(int w0, int w1, int w2, int w3, int w4, int w5, int w6,
                            int w7, int w8, int w9) {
  unsigned int w[10];
  long long got[SFU_AOA_REF_ENTRY_FIELDS];
  int field;

  w[0] = (unsigned int)w0;
  w[1] = (unsigned int)w1;
  w[2] = (unsigned int)w2;
  w[3] = (unsigned int)w3;
  w[4] = (unsigned int)w4;
  w[5] = (unsigned int)w5;
  w[6] = (unsigned int)w6;
  w[7] = (unsigned int)w7;
  w[8] = (unsigned int)w8;
  w[9] = (unsigned int)w9;

  got[SFU_AOA_REF_F_STATUS] = w[0] & 0xF;
  got[SFU_AOA_REF_F_TAG] = w[0] >> 8 & 0xFF;
  got[SFU_AOA_REF_F_SYMBOLS] = w[0] >> 16 & 0x7FF;
  got[SFU_AOA_REF_F_ANGLE] = signed16(w[1]);
  got[SFU_AOA_REF_F_CAL_PHASE] = signed16(w[1] >> 16);
  got[SFU_AOA_REF_F_RAW_PHASE] = w[2] & 0xFFFF;
  got[SFU_AOA_REF_F_TAP] = w[2] >> 16 & 0x3F;
  got[SFU_AOA_REF_F_PATH_TIME] = (long long)(w[2] >> 24) << 32 | w[3];
  got[SFU_AOA_REF_F_COHERENCE] = w[4] & 0xFFFF;
  got[SFU_AOA_REF_F_RATIO] = w[4] >> 16;
  got[SFU_AOA_REF_F_ENERGY] = (long long)(w[7] & 0xFF) << 32 | w[5];
  got[SFU_AOA_REF_F_FLOOR] = (long long)(w[7] >> 8 & 0xFF) << 32 | w[6];
  got[SFU_AOA_REF_F_SLIP_START] = w[7] >> 16 & 0xFF;
  got[SFU_AOA_REF_F_BASE_TIME] = (long long)(w[9] & 0xFF) << 32 | w[8];
  got[SFU_AOA_REF_F_DRIFT] = sign_extend(w[9] >> 8, 24);

  if (!(status_mask >> (int)got[SFU_AOA_REF_F_STATUS] & 1)) {
    printf("sfu_aoa_ref_check_entry: status %lld, model allows mask 0x%x\n",
           got[SFU_AOA_REF_F_STATUS], status_mask);
    return 1 + SFU_AOA_REF_F_STATUS;
  }
  if (((w[0] >> 4) & 0xF) || ((w[0] >> 27) & 0x1F) || ((w[2] >> 22) & 0x3) ||
      ((w[7] >> 24) & 0xFF)) {
    printf("sfu_aoa_ref_check_entry: unused bits set\n");
    return 1 + SFU_AOA_REF_ENTRY_FIELDS;
  }
  for (field = 0; field < SFU_AOA_REF_ENTRY_FIELDS; field++) {
    long long value = got[field];
    long long lo = field_min[field];
    long long hi = field_max[field];

    if (field == SFU_AOA_REF_F_TAG) {
      continue;
    }
    if (circular_field(field)) {
      value = nominal.field[field] + signed16(value - nominal.field[field]);
    }
    if (value < lo || value > hi) {
      printf("sfu_aoa_ref_check_entry: %s is %lld, model gives %lld", field_names[field],
             got[field], nominal.field[field]);
      if (lo != hi) {
        printf(" within %lld to %lld", lo, hi);
      }
      printf("\n");
      return 1 + field;
    }
  }
  return 0;
}

/* intermediate values of the last frame */
int sfu_aoa_ref_tap(int antenna, int period, int lag, int part) {
  if (antenna < 0 || antenna > 1 || period < 0 || period >= frame_periods || lag < 0 ||
      lag >= window + NOISE_TAPS || part < 0 || part > 1) {
    return 0;
  }
  return taps[period][antenna][lag][part];
}

long long sfu_aoa_ref_sum(int kind, int k) {
  int noise = kind == SFU_AOA_REF_SUM_N_A || kind == SFU_AOA_REF_SUM_N_B;

  if (k < 0 || k >= (noise ? NOISE_TAPS : window)) {
    return 0;
  }
  switch (kind) {
  case SFU_AOA_REF_SUM_P_RE:
    return nominal.p_re[k];
  case SFU_AOA_REF_SUM_P_IM:
    return nominal.p_im[k];
  case SFU_AOA_REF_SUM_E_A:
    return nominal.e_a[k];
  case SFU_AOA_REF_SUM_E_B:
    return nominal.e_b[k];
  case SFU_AOA_REF_SUM_N_A:
    return nominal.n_a[k];
  case SFU_AOA_REF_SUM_N_B:
    return nominal.n_b[k];
  default:
    return 0;
  }
}

/* The corrected sample of the DC track. A sample the track has not reached
   reads -1024, unless DC removal was off for it. */
int sfu_aoa_ref_corrected(long long time, int antenna, int part) {
  long long sample = find_sample(time);
  cycle_t *cy;
  int lane;

  if (sample < 0 || antenna < 0 || antenna > 1 || part < 0 || part > 1) {
    return -1024;
  }
  cy = cycle_at(sample >> 1);
  lane = (int)(sample & 1);
  if (!(cy->valid >> antenna & 1)) {
    return 0;
  }
  if (cy->shift == 0) {
    return saturate10(4 * cy->raw[antenna][lane * 2 + part]);
  }
  if ((sample >> 1) >= track.cursor) {
    return -1024;
  }
  return saturate10(4 * cy->raw[antenna][lane * 2 + part] - cy->estimate[antenna][part]);
}

/* calibration sequence */
void sfu_aoa_ref_cal_start(int expected, int frames) {
  cal_expected = expected & 0xFFFF;
  cal_frames = (frames & 0xFF) == 0 ? 256 : frames & 0xFF;
  cal_count = 0;
  cal_sum[0] = 0;
  cal_sum[1] = 0;
  cal_state = 1;
}

void sfu_aoa_ref_cal_abort(void) {
  if (cal_state == 1) {
    cal_state = 3;
  }
}

int sfu_aoa_ref_cal_add(int x, int y, int status) {
  long long sx;
  long long sy;
  int sigma;

  if (cal_state != 1 || (status != SFU_AOA_REF_OK && status != SFU_AOA_REF_FIRST_TAP &&
                         status != SFU_AOA_REF_OUTSIDE_SPAN)) {
    return 0;
  }
  cal_sum[0] += x;
  cal_sum[1] += y;
  cal_count++;
  if (cal_count < cal_frames) {
    return 0;
  }
  normalize_pair(cal_sum[0], cal_sum[1], &sigma, &sx, &sy);
  cal_new_offset = (sfu_aoa_ref_cordic((int)sx, (int)sy) - cal_expected) & 0xFFFF;
  offset = cal_new_offset;
  cal_state = 2;
  return 1;
}

int sfu_aoa_ref_cal_frame(void) {
  return sfu_aoa_ref_cal_add((int)nominal.field[SFU_AOA_REF_F_X],
                             (int)nominal.field[SFU_AOA_REF_F_Y],
                             (int)nominal.field[SFU_AOA_REF_F_STATUS]);
}

int sfu_aoa_ref_cal_state(void) { return cal_state; }

int sfu_aoa_ref_cal_count(void) { return cal_count; }

int sfu_aoa_ref_cal_offset(void) { return cal_new_offset; }

long long sfu_aoa_ref_cal_sum(int part) { return part == 0 ? cal_sum[0] : part == 1 ? cal_sum[1] : 0; }

/* truth */
int sfu_aoa_ref_ideal_table(int i) {
  if (i < 0 || i >= TABLE_ENTRIES) {
    return 0;
  }
  return (int)lround(32768.0 / M_PI * asin((i - 32) / 32.0));
}

int sfu_aoa_ref_phase_units(double phase_rad) {
  long long value = llround(phase_rad / (2.0 * M_PI) * 65536.0);

  return (int)(value & 0xFFFF);
}

int sfu_aoa_ref_angle_units(double angle_rad) {
  long long value = llround(angle_rad * 32768.0 / M_PI);

  return value > 32767 ? 32767 : value < -32768 ? -32768 : (int)value;
}

double sfu_aoa_ref_expected_tap(double marker_time, long long base_time, int symbols,
                                int drift, int slip_start) {
  long long marker_base = sfu_aoa_ref_marker_base(base_time, symbols, drift, slip_start);
  double whole = floor(marker_time);
  double difference = (double)signed_time((long long)whole - marker_base) + (marker_time - whole);

  return difference / UNITS_PER_SAMPLE;
}

double sfu_aoa_ref_ideal_drift(double ppm) { return ppm * 1e-6 * fft_n * 16777216.0; }
