/* Accumulated symbols for the correlation engine, made by the channel model */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "sfu_models.h"

#define UNITS_PER_SAMPLE 64
#define UNITS_PER_CYCLE 128
#define FRONT_END_GAIN 4
#define MAX_N 4096
#define DEFAULT_AMPLITUDE 40.0

typedef struct {
  int count;
  double snr_db;
  int two_paths;
  double amplitude;
} case_setup_t;

/* one case per accumulation count and SNR, channels alternating */
static const case_setup_t cases_small[] = {
    {1, 10.0, 0, DEFAULT_AMPLITUDE},    {1, 0.0, 1, DEFAULT_AMPLITUDE},
    {1, 30.0, 0, DEFAULT_AMPLITUDE},    {64, 10.0, 1, DEFAULT_AMPLITUDE},
    {64, 0.0, 0, DEFAULT_AMPLITUDE},    {64, 30.0, 1, DEFAULT_AMPLITUDE},
    {1024, 10.0, 0, DEFAULT_AMPLITUDE}, {1024, 0.0, 1, DEFAULT_AMPLITUDE},
    {1024, 30.0, 1, DEFAULT_AMPLITUDE},
};

static const case_setup_t cases_large[] = {
    {1, 10.0, 0, DEFAULT_AMPLITUDE},
    {64, 0.0, 1, DEFAULT_AMPLITUDE},
    {1024, 30.0, 1, DEFAULT_AMPLITUDE},
};

/* strong signals, every case clipping the accumulator at 16 or 18 bits */
static const case_setup_t cases_saturate[] = {
    {512, 30.0, 0, 120.0},  {400, 10.0, 1, 120.0}, {700, 30.0, 1, 100.0},
    {1000, 0.0, 0, 100.0},  {1024, 30.0, 0, 120.0}, {1024, 10.0, 1, 120.0},
};

static const case_setup_t cases_saturate_large[] = {
    {400, 10.0, 1, 120.0},
    {1024, 30.0, 0, 120.0},
};

static int acc_width = 20;

static unsigned long long rng_state;

static double uniform(void) {
  rng_state = rng_state * 6364136223846793005ULL + 1442695040888963407ULL;
  return (double)(rng_state >> 11) / 9007199254740992.0;
}

static long clipped_updates;

static long saturate(long value) {
  const long top = (1L << (acc_width - 1)) - 1;
  if (value > top) {
    clipped_updates++;
    return top;
  }
  if (value < -top - 1) {
    clipped_updates++;
    return -top - 1;
  }
  return value;
}

/* returns the number of accumulator updates that clipped */
static long make_case(int n, const case_setup_t *setup, int seed) {
  static int chips[MAX_N / 4];
  static long acc_re[MAX_N];
  static long acc_im[MAX_N];
  int chip_count = n / 4;
  int preamble = setup->count + 1;
  double distance;
  double phase;
  long long marker;
  long long start;
  int symbol;
  int k;

  sfu_model_init(seed, n);

  /* random ternary code */
  for (k = 0; k < chip_count; k++) {
    double draw = uniform();
    chips[k] = draw < 0.45 ? -1 : (draw < 0.9 ? 1 : 0);
    sfu_model_set_chip(k, chips[k]);
  }

  /* a distance of a few metres gives a random sub-sample arrival */
  distance = 2.0 + 10.0 * uniform();
  sfu_model_set_link(setup->snr_db, distance, 0.0, 0.0, 0);
  sfu_model_set_adc(0.0, 0.0, setup->amplitude);
  phase = 6.283185307179586 * uniform();
  sfu_model_clear_paths();
  if (setup->two_paths) {
    sfu_model_set_los(-6.0, phase);
    sfu_model_add_path(2.0, 0.0, phase + 6.283185307179586 * uniform());
  } else {
    sfu_model_set_los(0.0, phase);
  }

  /* Schedule the marker after the whole preamble, so chip 0 leaves after phys 0. */
  marker = (long long)(preamble + 2) * n * UNITS_PER_SAMPLE + (long long)(uniform() * 4096.0);
  sfu_model_remote_tx(marker, preamble);

  /* cycle grid point a guard of N/8 samples before chip 0 */
  start = (long long)sfu_model_frame_start_phys() - (long long)(n / 8) * UNITS_PER_SAMPLE;
  start -= start % UNITS_PER_CYCLE;

  for (k = 0; k < n; k++) {
    acc_re[k] = 0;
    acc_im[k] = 0;
  }
  clipped_updates = 0;
  for (symbol = 0; symbol < setup->count; symbol++) {
    long long base = start + (long long)symbol * n * UNITS_PER_SAMPLE;
    for (k = 0; k < n; k += 2) {
      int i0;
      int q0;
      int i1;
      int q1;
      sfu_model_adc_pair(base + (long long)k * UNITS_PER_SAMPLE, &i0, &q0, &i1, &q1);
      acc_re[k] = saturate(acc_re[k] + FRONT_END_GAIN * i0);
      acc_im[k] = saturate(acc_im[k] + FRONT_END_GAIN * q0);
      acc_re[k + 1] = saturate(acc_re[k + 1] + FRONT_END_GAIN * i1);
      acc_im[k + 1] = saturate(acc_im[k + 1] + FRONT_END_GAIN * q1);
    }
  }

  fprintf(stderr,
          "N=%d count=%d SNR %.0f dB paths=%d arrival %.2f samples after start, %ld clipped "
          "accumulator updates, %d clipped ADC samples\n",
          n, setup->count, setup->snr_db, setup->two_paths ? 2 : 1,
          (sfu_model_frame_start_phys() - (double)start) / UNITS_PER_SAMPLE, clipped_updates,
          sfu_model_clip_count());

  printf("%d\n", setup->count);
  for (k = 0; k < chip_count; k++) {
    printf("%d\n", chips[k]);
  }
  for (k = 0; k < n; k++) {
    printf("%ld %ld\n", acc_re[k], acc_im[k]);
  }
  return clipped_updates;
}

int main(int argc, char **argv) {
  const case_setup_t *cases;
  int case_count;
  int saturating;
  int n;
  int seed;
  int index;

  if (argc < 3 || argc > 5 || (argc == 5 && strcmp(argv[4], "saturate") != 0)) {
    fprintf(stderr, "usage: %s N SEED [ACC_WIDTH [saturate]]\n", argv[0]);
    return 2;
  }
  n = atoi(argv[1]);
  seed = atoi(argv[2]);
  if (argc > 3) {
    acc_width = atoi(argv[3]);
  }
  saturating = argc == 5;
  if (n < 16 || n > MAX_N || (n & (n - 1)) != 0) {
    fprintf(stderr, "N must be a power of two from 16 to %d\n", MAX_N);
    return 2;
  }
  if (acc_width < 11 || acc_width > 31) {
    fprintf(stderr, "ACC_WIDTH must be from 11 to 31\n");
    return 2;
  }
  rng_state = (unsigned long long)seed * 0x9E3779B97F4A7C15ULL + 1;

  /* Large builds get fewer cases to keep the case file small. */
  if (saturating) {
    cases = n > 512 ? cases_saturate_large : cases_saturate;
    case_count = n > 512 ? (int)(sizeof(cases_saturate_large) / sizeof(cases_saturate_large[0]))
                         : (int)(sizeof(cases_saturate) / sizeof(cases_saturate[0]));
  } else if (n > 512) {
    cases = cases_large;
    case_count = (int)(sizeof(cases_large) / sizeof(cases_large[0]));
  } else {
    cases = cases_small;
    case_count = (int)(sizeof(cases_small) / sizeof(cases_small[0]));
  }

  printf("# dv/unit/fft/gen_fft_channel_cases.c with arguments");
  for (index = 1; index < argc; index++) {
    printf(" %s", argv[index]);
  }
  printf("\n%d %d %d\n", n, case_count, acc_width);
  for (index = 0; index < case_count; index++) {
    long clipped = make_case(n, &cases[index], seed * 100 + index);
    if (saturating && clipped == 0) {
      fprintf(stderr, "case %d does not saturate the accumulator at %d bits\n", index, acc_width);
      return 1;
    }
  }
  return 0;
}
