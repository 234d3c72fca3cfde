/* Remote device, moving multipath channel, ADC and DAC pulse shaper models */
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

#include "sfu_models.h"

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

/* physical constants */
#define LIGHT_SPEED 299792458.0
#define UNIT_SECONDS 15.625e-12
#define UNITS_PER_SAMPLE 64
#define UNITS_PER_NS 64.0
#define UNITS_PER_CHIP 256
#define CARRIER_HZ 6.5e9
#define TIME_MASK ((1ULL << 40) - 1)
#define TIME_SPAN 1099511627776.0

/* pulse shape */
#define PULSE_SIGMA_NS 0.5367
#define PULSE_HALF_UNITS 192
#define PULSE_STEPS 8
#define PULSE_TABLE_SIZE (2 * PULSE_HALF_UNITS * PULSE_STEPS + 2)

/* sizes */
#define MAX_FFT_N 4096
#define MAX_CHIPS (MAX_FFT_N / 4)
#define MAX_PATHS 16
#define MAX_FRAMES 8
#define NOISE_OFF_DB 150.0
#define LATE_WARN_UNITS 64000000000.0

/* second antenna, half a wavelength of the anchor's carrier away */
#define HALF_WAVE_UNITS (0.5 / CARRIER_HZ / UNIT_SECONDS)
#define B_SEED_MIX 0x6a09e667f3bcc909ULL

typedef struct {
  double delay_units;
  double gain_re;
  double gain_im;
  double angle;
  double angle_rate;
} path_t;

typedef struct {
  int active;
  double first_chip;
  double spacing;
  int chip_count;
  int marker_chip;
  double end_time;
  double start_phase;
  double omega;
  double phase_ref;
  int path_count;
  path_t path[MAX_PATHS];
  signed char code[MAX_CHIPS];
} frame_t;

typedef struct {
  long long position;
  int lane;
  int neg;
  int fine;
} pulse_t;

/* configuration */
static int fft_n = 1024;
static int chip_count = 256;
static signed char code[MAX_CHIPS];

static double snr_db = NOISE_OFF_DB;
static double distance_m = 3.0;
static double velocity_mps = 0.0;
static double ppm = 0.0;
static long long remote_offset = 0;

static int path_count = 1;
static double path_delay_ns[MAX_PATHS];
static double path_gain_db[MAX_PATHS];
static double path_phase[MAX_PATHS];
static double path_angle[MAX_PATHS];
static double path_angle_rate[MAX_PATHS];

static double dc_i = 0.0;
static double dc_q = 0.0;
static double amplitude = 40.0;

static int rx_delay = 0;
static int tx_delay = 0;

static double b_phase = 0.0;
static double b_gain = 1.0;
static double b_dc_i = 0.0;
static double b_dc_q = 0.0;

/* state */
static uint64_t rng_state[4];
static double now_phys = 0.0;
static double last_arrival = 0.0;
static double last_start = 0.0;
static double last_end = 0.0;
static frame_t frames[MAX_FRAMES];
static int noise_dirty = 1;
static double signal_power = 0.0;
static double mean_power = 0.0;
static double frame_power_ratio = 1.0;
static double power_table[UNITS_PER_SAMPLE + 1];
static double noise_power = 0.0;
static double noise_sigma = 0.0;
static double pulse_table[PULSE_TABLE_SIZE];
static int pulse_table_ready = 0;
static long clip_count = 0;
static uint64_t rng_b_state[4];
static long clip_count_b = 0;

static pulse_t *pulses = NULL;
static long pulse_count = 0;
static long pulse_capacity = 0;
static unsigned char *chip_seen = NULL;
static long chip_seen_capacity = 0;

/* xoshiro256** */
static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

static uint64_t rng_next(uint64_t *state) {
  uint64_t result = rotl(state[1] * 5, 7) * 9;
  uint64_t t = state[1] << 17;

  state[2] ^= state[0];
  state[3] ^= state[1];
  state[1] ^= state[2];
  state[0] ^= state[3];
  state[2] ^= t;
  state[3] = rotl(state[3], 45);
  return result;
}

static void rng_seed(uint64_t *state, uint64_t seed) {
  int i;

  for (i = 0; i < 4; i++) {
    uint64_t z;
    seed += 0x9e3779b97f4a7c15ULL;
    z = seed;
    z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
    z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
    state[i] = z ^ (z >> 31);
  }
}

/* uniform in (0, 1] */
static double rng_uniform(uint64_t *state) {
  return ((double)(rng_next(state) >> 11) + 1.0) * (1.0 / 9007199254740992.0);
}

static void rng_complex_normal(uint64_t *state, double *re, double *im) {
  double radius = sqrt(-2.0 * log(rng_uniform(state)));
  double angle = 2.0 * M_PI * rng_uniform(state);

  *re = radius * cos(angle);
  *im = radius * sin(angle);
}

/* pulse */
static void build_pulse_table(void) {
  double sigma_units = PULSE_SIGMA_NS * UNITS_PER_NS;
  int i;

  for (i = 0; i < PULSE_TABLE_SIZE; i++) {
    double u = (double)i / PULSE_STEPS - PULSE_HALF_UNITS;
    pulse_table[i] = exp(-0.5 * (u / sigma_units) * (u / sigma_units));
  }
  pulse_table_ready = 1;
}

static double pulse_at(double offset_units) {
  double position;
  int index;
  double fraction;

  if (offset_units <= -PULSE_HALF_UNITS || offset_units >= PULSE_HALF_UNITS) {
    return 0.0;
  }
  position = (offset_units + PULSE_HALF_UNITS) * PULSE_STEPS;
  index = (int)position;
  fraction = position - index;
  return pulse_table[index] + fraction * (pulse_table[index + 1] - pulse_table[index]);
}

/* clock and geometry */
static double clock_error(void) { return ppm * 1e-6; }

static double beta(void) { return velocity_mps / LIGHT_SPEED; }

static double flight_at_origin(void) {
  return distance_m / LIGHT_SPEED / UNIT_SECONDS;
}

static long long wrap_time(long long value) {
  return (long long)((unsigned long long)value & TIME_MASK);
}

/* The remote clock is offset + t + e*t. The integer and fractional parts
   are kept apart so that large offsets keep sub-unit precision. */
static long long remote_clock(double t_phys) {
  double whole = floor(t_phys);
  double rest = t_phys - whole + clock_error() * t_phys;

  return wrap_time(remote_offset + (long long)whole + (long long)floor(rest + 0.5));
}

static void update_now(double t_phys) {
  if (t_phys > now_phys) {
    now_phys = t_phys;
  }
}

/* strongest path peaks at the set amplitude */
static double path_amplitude(int p) {
  double strongest = path_gain_db[0];
  int i;

  for (i = 1; i < path_count; i++) {
    if (path_gain_db[i] > strongest) {
      strongest = path_gain_db[i];
    }
  }
  return amplitude * pow(10.0, (path_gain_db[p] - strongest) / 20.0);
}

/* Mean power of one code period against the sub-sample phase of the
   chips. The pulse is not band-limited to the sample rate, so the power of
   the samples swings by about 12 % with the phase. */
static void update_power_table(void) {
  double gain_re[MAX_PATHS];
  double gain_im[MAX_PATHS];
  int phase;
  double sum = 0.0;
  int i;

  for (i = 0; i < path_count; i++) {
    double a = path_amplitude(i);
    gain_re[i] = a * cos(path_phase[i]);
    gain_im[i] = a * sin(path_phase[i]);
  }

  for (phase = 0; phase < UNITS_PER_SAMPLE; phase++) {
    double power = 0.0;
    int n;
    for (n = 0; n < fft_n; n++) {
      double t = (double)n * UNITS_PER_SAMPLE - phase;
      double re = 0.0;
      double im = 0.0;
      int p;
      for (p = 0; p < path_count; p++) {
        double tau = t - path_delay_ns[p] * UNITS_PER_NS;
        long j_lo = (long)ceil((tau - PULSE_HALF_UNITS) / UNITS_PER_CHIP);
        long j_hi = (long)floor((tau + PULSE_HALF_UNITS) / UNITS_PER_CHIP);
        double acc = 0.0;
        long j;
        for (j = j_lo; j <= j_hi; j++) {
          int k = (int)(((j % chip_count) + chip_count) % chip_count);
          if (code[k] != 0) {
            acc += code[k] * pulse_at(tau - (double)j * UNITS_PER_CHIP);
          }
        }
        re += gain_re[p] * acc;
        im += gain_im[p] * acc;
      }
      power += re * re + im * im;
    }
    power_table[phase] = power / fft_n;
    sum += power_table[phase];
  }
  power_table[UNITS_PER_SAMPLE] = power_table[0];
  mean_power = sum / UNITS_PER_SAMPLE;
}

static double power_at_phase(double first_chip) {
  double phase = first_chip - UNITS_PER_SAMPLE * floor(first_chip / UNITS_PER_SAMPLE);
  int index = (int)phase;
  double fraction = phase - index;

  if (index >= UNITS_PER_SAMPLE) {
    index = UNITS_PER_SAMPLE - 1;
    fraction = 1.0;
  }
  return power_table[index] + fraction * (power_table[index + 1] - power_table[index]);
}

static void update_noise(void) {
  if (!noise_dirty) {
    return;
  }
  update_power_table();
  signal_power = mean_power * frame_power_ratio;
  if (snr_db >= NOISE_OFF_DB) {
    noise_power = 0.0;
  } else {
    noise_power = signal_power / pow(10.0, snr_db / 10.0);
  }
  noise_sigma = sqrt(noise_power / 2.0);
  noise_dirty = 0;
}

/* The noise follows the mean sample power of the last scheduled frame, so
   that every frame has exactly the set per-sample SNR. */
static void set_frame_power(const frame_t *fr) {
  double sum = 0.0;
  long symbols = fr->chip_count / chip_count;
  long s;

  update_noise();
  for (s = 0; s < symbols; s++) {
    sum += power_at_phase(fr->first_chip + (double)s * chip_count * fr->spacing);
  }
  frame_power_ratio = mean_power > 0.0 ? sum / symbols / mean_power : 1.0;
  signal_power = mean_power * frame_power_ratio;
  noise_power = snr_db >= NOISE_OFF_DB ? 0.0 : signal_power / pow(10.0, snr_db / 10.0);
  noise_sigma = sqrt(noise_power / 2.0);
}

/* noiseless baseband of every scheduled frame */
static void channel_signal(double t, double *re_out, double *im_out) {
  double re = 0.0;
  double im = 0.0;
  int f;

  for (f = 0; f < MAX_FRAMES; f++) {
    frame_t *fr = &frames[f];
    double frame_re = 0.0;
    double frame_im = 0.0;
    double theta;
    int p;

    if (!fr->active) {
      continue;
    }
    if (t < fr->first_chip - PULSE_HALF_UNITS || t > fr->end_time) {
      continue;
    }

    for (p = 0; p < fr->path_count; p++) {
      double tau = t - fr->first_chip - fr->path[p].delay_units;
      long j_lo = (long)ceil((tau - PULSE_HALF_UNITS) / fr->spacing);
      long j_hi = (long)floor((tau + PULSE_HALF_UNITS) / fr->spacing);
      double acc = 0.0;
      long j;

      if (j_lo < 0) {
        j_lo = 0;
      }
      if (j_hi >= fr->chip_count) {
        j_hi = fr->chip_count - 1;
      }
      for (j = j_lo; j <= j_hi; j++) {
        int chip = fr->code[j & (chip_count - 1)];
        if (chip != 0) {
          if (j >= fr->marker_chip) {
            chip = -chip;
          }
          acc += chip * pulse_at(tau - (double)j * fr->spacing);
        }
      }
      frame_re += fr->path[p].gain_re * acc;
      frame_im += fr->path[p].gain_im * acc;
    }

    theta = fr->start_phase + fr->omega * (t - fr->phase_ref);
    re += frame_re * cos(theta) - frame_im * sin(theta);
    im += frame_re * sin(theta) + frame_im * cos(theta);
  }

  *re_out = re;
  *im_out = im;
}

/* noiseless baseband at antenna B. Every path arrives earlier than at A by
   its own delay difference, which also shifts the frame's carrier offset,
   and turns by pi*sin(angle); the chain then adds its phase and gain. */
static double path_angle_at(const path_t *path, double t) {
  return path->angle + path->angle_rate * t * UNIT_SECONDS;
}

static void channel_signal_b(double t, double *re_out, double *im_out) {
  double re = 0.0;
  double im = 0.0;
  double chain_re = b_gain * cos(b_phase);
  double chain_im = b_gain * sin(b_phase);
  int f;

  for (f = 0; f < MAX_FRAMES; f++) {
    frame_t *fr = &frames[f];
    int p;

    if (!fr->active) {
      continue;
    }
    if (t + HALF_WAVE_UNITS < fr->first_chip - PULSE_HALF_UNITS ||
        t - HALF_WAVE_UNITS > fr->end_time) {
      continue;
    }

    for (p = 0; p < fr->path_count; p++) {
      double lead = HALF_WAVE_UNITS * sin(path_angle_at(&fr->path[p], t));
      double shifted = t + lead;
      double tau = shifted - fr->first_chip - fr->path[p].delay_units;
      long j_lo = (long)ceil((tau - PULSE_HALF_UNITS) / fr->spacing);
      long j_hi = (long)floor((tau + PULSE_HALF_UNITS) / fr->spacing);
      double acc = 0.0;
      double theta;
      double path_re;
      double path_im;
      long j;

      if (j_lo < 0) {
        j_lo = 0;
      }
      if (j_hi >= fr->chip_count) {
        j_hi = fr->chip_count - 1;
      }
      for (j = j_lo; j <= j_hi; j++) {
        int chip = fr->code[j & (chip_count - 1)];
        if (chip != 0) {
          if (j >= fr->marker_chip) {
            chip = -chip;
          }
          acc += chip * pulse_at(tau - (double)j * fr->spacing);
        }
      }
      if (acc == 0.0) {
        continue;
      }

      theta = fr->start_phase + fr->omega * (shifted - fr->phase_ref) +
              M_PI * lead / HALF_WAVE_UNITS;
      path_re = fr->path[p].gain_re * acc;
      path_im = fr->path[p].gain_im * acc;
      re += path_re * cos(theta) - path_im * sin(theta);
      im += path_re * sin(theta) + path_im * cos(theta);
    }
  }

  *re_out = re * chain_re - im * chain_im;
  *im_out = re * chain_im + im * chain_re;
}

static int adc_code(double value, long *clips) {
  double rounded = floor(value + 0.5);

  if (rounded > 127.0) {
    (*clips)++;
    return 127;
  }
  if (rounded < -128.0) {
    (*clips)++;
    return -128;
  }
  return (int)rounded;
}

static void adc_sample(double t, int *i_code, int *q_code) {
  double re;
  double im;

  channel_signal(t, &re, &im);
  if (noise_sigma > 0.0) {
    double n_re;
    double n_im;
    rng_complex_normal(rng_state, &n_re, &n_im);
    re += noise_sigma * n_re;
    im += noise_sigma * n_im;
  }
  *i_code = adc_code(re + dc_i, &clip_count);
  *q_code = adc_code(im + dc_q, &clip_count);
}

/* B's noise has A's level before the chain gain and its own generator, so
   that A's stream is the same with or without antenna B */
static void adc_sample_b(double t, int *i_code, int *q_code) {
  double re;
  double im;

  channel_signal_b(t, &re, &im);
  if (noise_sigma > 0.0) {
    double n_re;
    double n_im;
    rng_complex_normal(rng_b_state, &n_re, &n_im);
    re += b_gain * noise_sigma * n_re;
    im += b_gain * noise_sigma * n_im;
  }
  *i_code = adc_code(re + b_dc_i, &clip_count_b);
  *q_code = adc_code(im + b_dc_q, &clip_count_b);
}

/* setup */
void sfu_model_init(int seed, int n) {
  int i;

  if (!pulse_table_ready) {
    build_pulse_table();
  }

  if (n < 16 || n > MAX_FFT_N || (n & (n - 1)) != 0) {
    printf("sfu_model_init: FFT size %d not supported, using 1024\n", n);
    n = 1024;
  }
  fft_n = n;
  chip_count = n / 4;
  memset(code, 0, sizeof(code));

  snr_db = NOISE_OFF_DB;
  distance_m = 3.0;
  velocity_mps = 0.0;
  ppm = 0.0;
  remote_offset = 0;

  sfu_model_clear_paths();

  dc_i = 0.0;
  dc_q = 0.0;
  amplitude = 40.0;
  rx_delay = 0;
  tx_delay = 0;

  rng_seed(rng_state, (uint64_t)(unsigned int)seed);
  rng_seed(rng_b_state, (uint64_t)(unsigned int)seed ^ B_SEED_MIX);
  b_phase = 0.0;
  b_gain = 1.0;
  b_dc_i = 0.0;
  b_dc_q = 0.0;
  clip_count_b = 0;
  now_phys = 0.0;
  last_arrival = 0.0;
  last_start = 0.0;
  last_end = 0.0;
  for (i = 0; i < MAX_FRAMES; i++) {
    frames[i].active = 0;
  }
  pulse_count = 0;
  clip_count = 0;
  frame_power_ratio = 1.0;
  noise_dirty = 1;
}

void sfu_model_set_chip(int k, int chip) {
  if (k < 0 || k >= chip_count || chip < -1 || chip > 1) {
    printf("sfu_model_set_chip: chip %d = %d out of range\n", k, chip);
    return;
  }
  code[k] = (signed char)chip;
  noise_dirty = 1;
}

void sfu_model_set_link(double snr, double distance, double velocity,
                        double offset_ppm, long long offset) {
  snr_db = snr;
  distance_m = distance;
  velocity_mps = velocity;
  ppm = offset_ppm;
  remote_offset = offset;
  noise_dirty = 1;
}

void sfu_model_clear_paths(void) {
  path_count = 1;
  path_delay_ns[0] = 0.0;
  path_gain_db[0] = 0.0;
  path_phase[0] = 0.0;
  path_angle[0] = 0.0;
  path_angle_rate[0] = 0.0;
  noise_dirty = 1;
}

void sfu_model_set_los(double gain_db, double phase_rad) {
  path_gain_db[0] = gain_db;
  path_phase[0] = phase_rad;
  noise_dirty = 1;
}

void sfu_model_add_path(double extra_delay_ns, double gain_db,
                        double phase_rad) {
  if (path_count >= MAX_PATHS) {
    printf("sfu_model_add_path: at most %d paths\n", MAX_PATHS);
    return;
  }
  if (extra_delay_ns < 0.0) {
    printf("sfu_model_add_path: negative delay %g ns taken as 0\n", extra_delay_ns);
    extra_delay_ns = 0.0;
  }
  path_delay_ns[path_count] = extra_delay_ns;
  path_gain_db[path_count] = gain_db;
  path_phase[path_count] = phase_rad;
  path_angle[path_count] = 0.0;
  path_angle_rate[path_count] = 0.0;
  path_count++;
  noise_dirty = 1;
}

void sfu_model_link_info(double *snr, double *offset_ppm, int *paths,
                         double *first_below_db) {
  double strongest = path_gain_db[0];
  int i;

  for (i = 1; i < path_count; i++) {
    if (path_gain_db[i] > strongest) {
      strongest = path_gain_db[i];
    }
  }
  *snr = snr_db;
  *offset_ppm = ppm;
  *paths = path_count;
  *first_below_db = strongest - path_gain_db[0];
}

void sfu_model_set_adc(double offset_i, double offset_q, double peak) {
  dc_i = offset_i;
  dc_q = offset_q;
  amplitude = peak;
  noise_dirty = 1;
}

void sfu_model_set_anchor_delays(int rx_units, int tx_units) {
  rx_delay = rx_units;
  tx_delay = tx_units;
}

/* The remote sits at distance d0 + v*t from a fixed anchor. A signal that
   reaches the remote at t has flown d(t)/c, and one that leaves it at t
   flies d(t)/c. */
long long sfu_model_remote_rx(long long marker_dac_phys) {
  double leave = (double)marker_dac_phys + tx_delay;
  double reach = (leave + flight_at_origin()) / (1.0 - beta());

  update_now(reach);
  return remote_clock(reach);
}

void sfu_model_remote_tx(long long marker_remote, int preamble_symbols) {
  double e = clock_error();
  double remote_whole = floor(e * now_phys);
  double remote_fraction = e * now_phys - remote_whole;
  long long ahead_whole;
  double ahead;
  double leave_marker;
  double remote_spacing;
  double leave_first;
  double longest;
  frame_t *fr;
  int slot;
  int i;

  if (preamble_symbols < 0) {
    printf("sfu_model_remote_tx: negative preamble length\n");
    return;
  }
  update_noise();

  /* next remote time that reads marker_remote */
  ahead_whole = wrap_time(marker_remote - remote_offset - (long long)now_phys -
                          (long long)remote_whole);
  ahead = (double)ahead_whole - (now_phys - floor(now_phys)) - remote_fraction;
  if (ahead < 0.0) {
    ahead += TIME_SPAN;
  }
  if (ahead > LATE_WARN_UNITS) {
    printf("sfu_model_remote_tx: marker %lld is %.3g s ahead, request probably late\n",
           marker_remote, ahead * UNIT_SECONDS);
  }
  leave_marker = now_phys + ahead / (1.0 + e);

  /* free slot, else the frame that ends first */
  slot = 0;
  for (i = 0; i < MAX_FRAMES; i++) {
    if (!frames[i].active) {
      slot = i;
      break;
    }
    if (frames[i].end_time < frames[slot].end_time) {
      slot = i;
    }
  }
  fr = &frames[slot];
  if (fr->active && fr->end_time > now_phys) {
    printf("sfu_model_remote_tx: more than %d frames in flight, dropping one\n", MAX_FRAMES);
  }

  remote_spacing = UNITS_PER_CHIP / (1.0 + e);
  leave_first = leave_marker - (double)preamble_symbols * chip_count * remote_spacing;

  fr->active = 1;
  fr->spacing = remote_spacing * (1.0 + beta());
  fr->first_chip = leave_first * (1.0 + beta()) + flight_at_origin() + rx_delay;
  fr->chip_count = (preamble_symbols + 1) * chip_count;
  fr->marker_chip = preamble_symbols * chip_count;
  memcpy(fr->code, code, sizeof(code));

  longest = 0.0;
  fr->path_count = path_count;
  for (i = 0; i < path_count; i++) {
    double a = path_amplitude(i);
    fr->path[i].delay_units = path_delay_ns[i] * UNITS_PER_NS;
    fr->path[i].gain_re = a * cos(path_phase[i]);
    fr->path[i].gain_im = a * sin(path_phase[i]);
    fr->path[i].angle = path_angle[i];
    fr->path[i].angle_rate = path_angle_rate[i];
    if (fr->path[i].delay_units > longest) {
      longest = fr->path[i].delay_units;
    }
  }
  fr->end_time = fr->first_chip + (double)fr->chip_count * fr->spacing + longest +
                 PULSE_HALF_UNITS;

  /* carrier offset seen at the anchor, Doppler included */
  fr->omega = 2.0 * M_PI * CARRIER_HZ * UNIT_SECONDS * ((1.0 + e) / (1.0 + beta()) - 1.0);
  fr->start_phase = 2.0 * M_PI * rng_uniform(rng_state);
  fr->phase_ref = fr->first_chip + (double)fr->marker_chip * fr->spacing;

  last_arrival = fr->phase_ref;
  last_start = fr->first_chip;
  last_end = fr->first_chip + (double)fr->chip_count * fr->spacing;
  set_frame_power(fr);
}

double sfu_model_arrival_phys(void) { return last_arrival; }

double sfu_model_frame_start_phys(void) { return last_start; }

double sfu_model_frame_end_phys(void) { return last_end; }

long long sfu_model_remote_time(long long t_phys) {
  return remote_clock((double)t_phys);
}

/* ADC stream */
void sfu_model_adc_pair(long long t_phys, int *i0, int *q0, int *i1,
                        int *q1) {
  double t = (double)t_phys;
  int f;

  update_now(t);
  update_noise();

  for (f = 0; f < MAX_FRAMES; f++) {
    if (frames[f].active && frames[f].end_time < t - UNITS_PER_CHIP) {
      frames[f].active = 0;
    }
  }

  adc_sample(t, i0, q0);
  adc_sample(t + UNITS_PER_SAMPLE, i1, q1);
}

void sfu_model_adc_pair_b(long long t_phys, int *i0, int *q0, int *i1,
                          int *q1) {
  double t = (double)t_phys;
  int f;

  update_now(t);
  update_noise();

  for (f = 0; f < MAX_FRAMES; f++) {
    if (frames[f].active && frames[f].end_time < t - UNITS_PER_CHIP) {
      frames[f].active = 0;
    }
  }

  adc_sample_b(t, i0, q0);
  adc_sample_b(t + UNITS_PER_SAMPLE, i1, q1);
}

/* DAC pulse shaper */
void sfu_shaper_pulse(long long t_phys_cycle, int lane, int neg, int fine) {
  if (pulse_count >= pulse_capacity) {
    long capacity = pulse_capacity ? 2 * pulse_capacity : 65536;
    pulse_t *grown = (pulse_t *)realloc(pulses, (size_t)capacity * sizeof(pulse_t));
    if (grown == NULL) {
      printf("sfu_shaper_pulse: out of memory\n");
      return;
    }
    pulses = grown;
    pulse_capacity = capacity;
  }
  pulses[pulse_count].position = t_phys_cycle + (long long)lane * UNITS_PER_SAMPLE + fine;
  pulses[pulse_count].lane = lane;
  pulses[pulse_count].neg = neg;
  pulses[pulse_count].fine = fine;
  pulse_count++;
}

int sfu_shaper_pulse_count(void) { return (int)pulse_count; }

static int shaper_fail(int result, long index, const char *what,
                       long long position, long long chip) {
  printf("sfu_shaper_check_frame: pulse %ld at phys %lld, chip %lld: %s\n",
         index, position, chip, what);
  return result;
}

int sfu_shaper_check_frame(long long first_chip_phys, int preamble_symbols) {
  long total;
  long k;
  long i;
  int result = SFU_SHAPER_OK;

  if (preamble_symbols < 0) {
    pulse_count = 0;
    printf("sfu_shaper_check_frame: negative preamble length\n");
    return SFU_SHAPER_BAD_ARGS;
  }
  total = (long)(preamble_symbols + 1) * chip_count;
  if (total > chip_seen_capacity) {
    unsigned char *grown = (unsigned char *)realloc(chip_seen, (size_t)total);
    if (grown == NULL) {
      pulse_count = 0;
      printf("sfu_shaper_check_frame: out of memory\n");
      return SFU_SHAPER_BAD_ARGS;
    }
    chip_seen = grown;
    chip_seen_capacity = total;
  }
  memset(chip_seen, 0, (size_t)total);

  for (i = 0; i < pulse_count && result == SFU_SHAPER_OK; i++) {
    pulse_t *pl = &pulses[i];
    long long offset = pl->position - first_chip_phys;
    int chip;

    if (pl->lane != pulses[0].lane || pl->fine != pulses[0].fine) {
      result = shaper_fail(SFU_SHAPER_LANE_FINE, i, "lane or fine delay changed",
                           pl->position, -1);
      break;
    }
    if (offset < 0 || offset % UNITS_PER_CHIP != 0 || offset / UNITS_PER_CHIP >= total) {
      result = shaper_fail(SFU_SHAPER_OFF_GRID, i, "not on the frame's chip grid",
                           pl->position, offset >= 0 ? offset / UNITS_PER_CHIP : -1);
      break;
    }
    k = (long)(offset / UNITS_PER_CHIP);
    chip = code[k % chip_count];
    if (k >= (long)preamble_symbols * chip_count) {
      chip = -chip;
    }
    if (chip == 0) {
      result = shaper_fail(SFU_SHAPER_ZERO_CHIP, i, "pulse on a zero chip", pl->position, k);
    } else if ((chip < 0) != (pl->neg != 0)) {
      result = shaper_fail(SFU_SHAPER_WRONG_SIGN, i, "wrong sign", pl->position, k);
    } else if (chip_seen[k]) {
      result = shaper_fail(SFU_SHAPER_DUPLICATE, i, "second pulse on one chip", pl->position, k);
    }
    chip_seen[k] = 1;
  }

  for (k = 0; k < total && result == SFU_SHAPER_OK; k++) {
    if (code[k % chip_count] != 0 && !chip_seen[k]) {
      printf("sfu_shaper_check_frame: no pulse at phys %lld, chip %ld\n",
             first_chip_phys + (long long)k * UNITS_PER_CHIP, k);
      result = SFU_SHAPER_MISSING;
    }
  }

  pulse_count = 0;
  return result;
}

/* truth and diagnostics */
double sfu_model_distance_m(double t_phys) {
  return distance_m + velocity_mps * t_phys * UNIT_SECONDS;
}

double sfu_model_flight_units(double t_phys) {
  return sfu_model_distance_m(t_phys) / LIGHT_SPEED / UNIT_SECONDS;
}

double sfu_model_noise_power(void) {
  update_noise();
  return noise_power;
}

double sfu_model_signal_power(void) {
  update_noise();
  return signal_power;
}

int sfu_model_clip_count(void) { return (int)clip_count; }

void sfu_model_signal(double t_phys, double *re, double *im) {
  channel_signal(t_phys, re, im);
}

/* mean ADC code of a value under Gaussian noise of deviation sigma, with clipping */
double sfu_model_adc_mean(double value, double sigma) {
  double mean = 0.0;
  double spread;
  int code;

  if (sigma <= 0.0) {
    code = (int)lround(value);
    return code > 127 ? 127.0 : code < -128 ? -128.0 : (double)code;
  }
  spread = sigma * sqrt(2.0);
  for (code = -128; code <= 127; code++) {
    double low = code == -128 ? -INFINITY : code - 0.5;
    double high = code == 127 ? INFINITY : code + 0.5;
    double weight = 0.5 * (erfc((low - value) / spread) - erfc((high - value) / spread));
    mean += code * weight;
  }
  return mean;
}

/* second antenna */
void sfu_model_set_path_angle(int path, double angle_rad, double rate_rad_per_s) {
  if (path < 0 || path >= path_count) {
    printf("sfu_model_set_path_angle: no path %d\n", path);
    return;
  }
  path_angle[path] = angle_rad;
  path_angle_rate[path] = rate_rad_per_s;
}

void sfu_model_set_antenna_b(double phase_rad, double gain_db, double dc_i_b,
                             double dc_q_b) {
  b_phase = phase_rad;
  b_gain = pow(10.0, gain_db / 20.0);
  b_dc_i = dc_i_b;
  b_dc_q = dc_q_b;
}

int sfu_model_clip_count_b(void) { return (int)clip_count_b; }

void sfu_model_signal_b(double t_phys, double *re, double *im) {
  channel_signal_b(t_phys, re, im);
}

int sfu_model_path_count(void) { return path_count; }

double sfu_model_path_angle(int path, double t_phys) {
  if (path < 0 || path >= path_count) {
    return 0.0;
  }
  return path_angle[path] + path_angle_rate[path] * t_phys * UNIT_SECONDS;
}

double sfu_model_path_phase_b(int path, double t_phys) {
  return remainder(M_PI * sin(sfu_model_path_angle(path, t_phys)), 2.0 * M_PI);
}

double sfu_model_path_delay_b(int path, double t_phys) {
  return -HALF_WAVE_UNITS * sin(sfu_model_path_angle(path, t_phys));
}

double sfu_model_marker_end_phys(void) { return last_end; }
