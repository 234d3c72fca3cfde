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
#define GRID_VALUES 5
#define PUSH_GUESS_CYCLES 300
#define WINDOW_MARGIN_SAMPLES 32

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

/* sums over the periods, threshold, path and the entry fields */
static void evaluate(int periods, long long base_time, int drift, int slip_start,
                     const long long *base, long long first_sample, result_t *out) {
  long long *f = out->field;
  int saturated = 0;
  long long peak = 0;
  long long noise_floor;
  long long threshold;
  int path = -1;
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

static void widen_bounds(const result_t *candidate) {
  int field;

  for (field = 0; field < SFU_AOA_REF_FIELDS; field++) {
    long long value = candidate->field[field];
    if (circular_field(field)) {
      value = nominal.field[field] + signed16(value - nominal.field[field]);
    }
    if (value < field_min[field]) {
      field_min[field] = value;
    }
    if (value > field_max[field]) {
      field_max[field] = value;
    }
  }
  status_mask |= 1 << (int)candidate->field[SFU_AOA_REF_F_STATUS];
}

/* values of one DC component on the bounds grid */
static int grid_values(int lo, int hi, int *values) {
  int count = hi - lo + 1;
  int i;

  if (count <= GRID_VALUES) {
    for (i = 0; i < count; i++) {
      values[i] = lo + i;
    }
    return count;
  }
  for (i = 0; i < GRID_VALUES; i++) {
    values[i] = lo + (int)(((long long)(hi - lo) * i + (GRID_VALUES - 1) / 2) / (GRID_VALUES - 1));
  }
  return GRID_VALUES;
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
  result_t candidate;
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
  if (!dc_on) {
    return SFU_AOA_REF_DONE;
  }

  /* bounds over the possible freezes, a quarter step wider each way */
  {
    int values[4][GRID_VALUES];
    int counts[4];
    int linear = 1;
    int raw_min[4];
    int raw_max[4];
    int index[4];
    int restore_taps = 0;

    for (i = 0; i < 4; i++) {
      if (lo[i] > hi[i]) {
        lo[i] = hi[i] = 0;
      }
      lo[i] -= 1;
      hi[i] += 1;
      counts[i] = grid_values(lo[i], hi[i], values[i]);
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

    /* With saturation in play the taps are no longer linear in the DC, so
       only the corners of the grid are computed, sample by sample. */
    if (!linear) {
      for (i = 0; i < 4; i++) {
        values[i][1] = hi[i];
        values[i][0] = lo[i];
        counts[i] = lo[i] == hi[i] ? 1 : 2;
      }
      restore_taps = 1;
    }

    for (index[0] = 0; index[0] < counts[0]; index[0]++) {
      for (index[1] = 0; index[1] < counts[1]; index[1]++) {
        for (index[2] = 0; index[2] < counts[2]; index[2]++) {
          for (index[3] = 0; index[3] < counts[3]; index[3]++) {
            int dc[4];
            for (i = 0; i < 4; i++) {
              dc[i] = values[i][index[i]];
            }
            if (linear) {
              taps_to_operands(symbols, dc, 1);
            } else {
              compute_taps(first_sample, period_start, symbols, 0, dc, 0);
              taps_to_operands(symbols, NULL, 0);
            }
            evaluate(symbols, base_time, drift, slip_start, period_start, first_sample,
                     &candidate);
            widen_bounds(&candidate);
          }
        }
      }
    }

    /* the taps of the nominal result stay readable */
    if (restore_taps) {
      compute_taps(first_sample, period_start, symbols, 1, NULL, 0);
    }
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
