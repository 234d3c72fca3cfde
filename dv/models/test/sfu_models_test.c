/* Self-test of the outside-device models against physical facts */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <time.h>

#include "../sfu_models.h"

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

#define LIGHT_SPEED 299792458.0
#define UNIT_SECONDS 15.625e-12
#define CARRIER_HZ 6.5e9
#define PULSE_SIGMA_NS 0.5367
#define SPAN 1099511627776LL

static int failures = 0;

static void check(int ok, const char *what, double got, double want) {
  printf("%s %-46s got %.6g want %.6g\n", ok ? "ok  " : "FAIL", what, got, want);
  if (!ok) {
    failures++;
  }
}

static long long signed40(long long value) {
  value &= SPAN - 1;
  return value >= SPAN / 2 ? value - SPAN : value;
}

/* small deterministic generator for codes */
static unsigned long long lcg_state = 1;

static int random_chip(void) {
  lcg_state = lcg_state * 6364136223846793005ULL + 1442695040888963407ULL;
  return (int)((lcg_state >> 33) % 3) - 1;
}

static signed char code[1024];

static void load_random_code(int chips) {
  int k;

  for (k = 0; k < chips; k++) {
    code[k] = (signed char)random_chip();
    sfu_model_set_chip(k, code[k]);
  }
}

/* complex samples of the stream, one per sample time from phys start */
static void capture(long long start, long samples, double *re, double *im) {
  long n;

  for (n = 0; n < samples; n += 2) {
    int i0;
    int q0;
    int i1;
    int q1;
    sfu_model_adc_pair(start + (long long)n * 64, &i0, &q0, &i1, &q1);
    re[n] = i0;
    im[n] = q0;
    if (n + 1 < samples) {
      re[n + 1] = i1;
      im[n + 1] = q1;
    }
  }
}

/* A clean Gaussian pulse has a parabolic log-magnitude, so three samples
   around the largest one give its peak exactly, up to ADC rounding. */
static double pulse_peak(long long start, const double *re, const double *im,
                         long from, long to) {
  long best = from;
  long n;
  double left;
  double mid;
  double right;

  for (n = from; n <= to; n++) {
    if (re[n] * re[n] + im[n] * im[n] > re[best] * re[best] + im[best] * im[best]) {
      best = n;
    }
  }
  left = 0.5 * log(re[best - 1] * re[best - 1] + im[best - 1] * im[best - 1]);
  mid = 0.5 * log(re[best] * re[best] + im[best] * im[best]);
  right = 0.5 * log(re[best + 1] * re[best + 1] + im[best + 1] * im[best + 1]);
  return start + 64.0 * (best + 0.5 * (left - right) / (left - 2.0 * mid + right));
}

static void test_arrival(double ppm, long long offset, int fine_step) {
  const int n = 1024;
  const int preamble = 2;
  const int rx_delay = 300;
  const long samples = 8192;
  static double re[8192];
  static double im[8192];
  double distance = 4.5;
  long long marker_remote;
  double arrival;
  double leave;
  long long start;
  long index;
  double peak;
  long long error;
  char name[96];

  sfu_model_init(11, n);
  sfu_model_set_chip(0, 1);
  sfu_model_set_link(200.0, distance, 0.0, ppm, offset);
  sfu_model_set_adc(0.0, 0.0, 100.0);
  sfu_model_set_anchor_delays(rx_delay, 500);

  marker_remote = (sfu_model_remote_time(3000000) + fine_step * 9) & (SPAN - 1);
  sfu_model_remote_tx(marker_remote, preamble);
  arrival = sfu_model_arrival_phys();

  start = ((long long)arrival / 128) * 128 - 4096 * 64;
  capture(start, samples, re, im);
  index = (long)((arrival - start) / 64.0);
  peak = pulse_peak(start, re, im, index - 3, index + 3);
  snprintf(name, sizeof(name), "arrival peak, %+g ppm, step %d (units)", ppm, fine_step);
  check(fabs(peak - arrival) < 1.0, name, peak - arrival, 0.0);

  /* marker leaves the remote when its clock reads marker_remote */
  leave = arrival - rx_delay - distance / LIGHT_SPEED / UNIT_SECONDS;
  snprintf(name, sizeof(name), "remote clock at marker launch, %+g ppm", ppm);
  error = signed40(sfu_model_remote_time((long long)floor(leave + 0.5)) - marker_remote);
  check(llabs(error) <= 1, name, (double)error, 0.0);

  /* marker symbol carries the negated code */
  if (ppm == 0.0) {
    long previous = index - n;
    double dot = re[index] * re[previous] + im[index] * im[previous];
    double power = re[previous] * re[previous] + im[previous] * im[previous];
    long nearest;
    double offset;
    double magnitude;
    check(dot < -0.9 * power, "marker pulse negated", dot / power, -1.0);
    nearest = (long)floor((arrival - start) / 64.0 + 0.5);
    offset = (start + 64.0 * nearest - arrival) / (PULSE_SIGMA_NS * 64.0);
    magnitude = sqrt(re[nearest] * re[nearest] + im[nearest] * im[nearest]);
    check(fabs(magnitude - 100.0 * exp(-0.5 * offset * offset)) < 1.5,
          "pulse amplitude and shape (LSB)", magnitude, 100.0 * exp(-0.5 * offset * offset));
  }
}

static void test_snr(double snr_db) {
  const int n = 1024;
  const int preamble = 15;
  const long noise_samples = 40000;
  long frame_samples;
  double *re;
  double *im;
  double first;
  double spacing;
  double mean_re = 0.0;
  double mean_im = 0.0;
  double noise = 0.0;
  double total = 0.0;
  double measured;
  long long start;
  long first_index;
  long samples;
  long i;
  char name[96];

  sfu_model_init(21, n);
  lcg_state = 5;
  load_random_code(n / 4);
  sfu_model_set_link(snr_db, 3.0, 0.0, 10.0, 987654321LL);
  sfu_model_set_adc(2.5, -1.5, 30.0);
  sfu_model_add_path(3.0, -4.0, 1.0);
  sfu_model_add_path(9.5, -10.0, -2.0);

  spacing = 256.0 / (1.0 + 10e-6);
  sfu_model_remote_tx(sfu_model_remote_time((long long)(noise_samples + 2048 + preamble * n) * 64),
                      preamble);
  first = sfu_model_arrival_phys() - preamble * (n / 4) * spacing;
  frame_samples = (long)((preamble + 1) * (n / 4) * spacing / 64.0);

  start = 0;
  first_index = (long)ceil(first / 64.0);
  samples = first_index + frame_samples + 64;
  re = (double *)malloc((size_t)samples * sizeof(double));
  im = (double *)malloc((size_t)samples * sizeof(double));
  capture(start, samples, re, im);

  for (i = 0; i < noise_samples; i++) {
    mean_re += re[i];
    mean_im += im[i];
  }
  mean_re /= noise_samples;
  mean_im /= noise_samples;
  for (i = 0; i < noise_samples; i++) {
    noise += (re[i] - mean_re) * (re[i] - mean_re) + (im[i] - mean_im) * (im[i] - mean_im);
  }
  noise /= noise_samples;
  for (i = first_index; i < first_index + frame_samples; i++) {
    total += (re[i] - mean_re) * (re[i] - mean_re) + (im[i] - mean_im) * (im[i] - mean_im);
  }
  total /= frame_samples;
  measured = 10.0 * log10((total - noise) / noise);
  printf("info noise %.4f set %.4f, signal %.4f set %.4f\n", noise, sfu_model_noise_power(),
         total - noise, sfu_model_signal_power());

  snprintf(name, sizeof(name), "per-sample SNR at %g dB (dB)", snr_db);
  check(fabs(measured - snr_db) < 0.5, name, measured, snr_db);
  snprintf(name, sizeof(name), "DC offset I at %g dB (LSB)", snr_db);
  check(fabs(mean_re - 2.5) < 0.1, name, mean_re, 2.5);
  free(re);
  free(im);
}

static void test_carrier(double ppm) {
  const int n = 1024;
  const int chips = n / 4;
  const int preamble = 16;
  double e = ppm * 1e-6;
  double spacing = 256.0 / (1.0 + e);
  double *re;
  double *im;
  double first;
  double sum_re = 0.0;
  double sum_im = 0.0;
  double previous_re = 0.0;
  double previous_im = 0.0;
  double measured;
  double expected;
  long long start;
  long samples;
  int s;
  char name[96];

  sfu_model_init(31, n);
  lcg_state = 9;
  load_random_code(chips);
  sfu_model_set_link(10.0, 2.0, 0.0, ppm, 55555LL);
  sfu_model_set_adc(0.0, 0.0, 30.0);

  sfu_model_remote_tx(sfu_model_remote_time((long long)(4096 + preamble * n) * 64), preamble);
  first = sfu_model_arrival_phys() - (double)preamble * chips * spacing;
  start = 0;
  samples = (long)(sfu_model_arrival_phys() / 64.0) + n + 64;
  re = (double *)malloc((size_t)samples * sizeof(double));
  im = (double *)malloc((size_t)samples * sizeof(double));
  capture(start, samples, re, im);

  /* despread each symbol at the chip arrival times */
  for (s = 0; s < preamble; s++) {
    double c_re = 0.0;
    double c_im = 0.0;
    int k;
    for (k = 0; k < chips; k++) {
      long index = (long)floor((first + ((double)s * chips + k) * spacing) / 64.0 + 0.5);
      c_re += code[k] * re[index];
      c_im += code[k] * im[index];
    }
    if (s > 0) {
      sum_re += c_re * previous_re + c_im * previous_im;
      sum_im += c_im * previous_re - c_re * previous_im;
    }
    previous_re = c_re;
    previous_im = c_im;
  }
  measured = atan2(sum_im, sum_re);
  expected = 2.0 * M_PI * CARRIER_HZ * e * (n * 64.0 / (1.0 + e)) * UNIT_SECONDS;
  expected = atan2(sin(expected), cos(expected));

  snprintf(name, sizeof(name), "carrier rotation per symbol, %+g ppm (rad)", ppm);
  check(fabs(measured - expected) < 0.02, name, measured, expected);
  free(re);
  free(im);
}

static void test_two_way(double ppm, long long offset, int reply_units, int final_units) {
  const int rx_delay = 1000;
  const int tx_delay = 700;
  double distance = 7.25;
  double truth = distance / LIGHT_SPEED / UNIT_SECONDS;
  long long poll_dac = 1000000;
  long long tx1;
  long long rx1_remote;
  long long tx2_remote;
  double rx2;
  long long final_dac;
  long long tx3;
  long long rx3_remote;
  long double ra;
  long double da;
  long double rb;
  long double db;
  long double tof;
  double single;
  double single_expected;
  long long error;
  char name[96];

  sfu_model_init(41, 1024);
  sfu_model_set_chip(0, 1);
  sfu_model_set_link(30.0, distance, 0.0, ppm, offset);
  sfu_model_set_anchor_delays(rx_delay, tx_delay);

  tx1 = poll_dac + tx_delay;
  rx1_remote = sfu_model_remote_rx(poll_dac);
  tx2_remote = (rx1_remote + reply_units) & (SPAN - 1);
  sfu_model_remote_tx(tx2_remote, 64);
  rx2 = sfu_model_arrival_phys() - rx_delay;
  final_dac = (long long)floor(rx2) + final_units - tx_delay;
  tx3 = final_dac + tx_delay;
  rx3_remote = sfu_model_remote_rx(final_dac);

  ra = (long double)rx2 - tx1;
  da = (long double)tx3 - rx2;
  rb = (long double)signed40(rx3_remote - tx2_remote);
  db = (long double)signed40(tx2_remote - rx1_remote);
  tof = (ra * rb - da * db) / (ra + rb + da + db);

  snprintf(name, sizeof(name), "DS-TWR flight, %+g ppm (units)", ppm);
  check(fabsl(tof - truth) < 0.5L, name, (double)tof, truth);

  /* single-sided ranging keeps the clock-offset bias */
  single = (double)((ra - db) / 2.0L);
  single_expected = truth - (ppm * 1e-6) * (double)db / (2.0 * (1.0 + ppm * 1e-6));
  snprintf(name, sizeof(name), "SS-TWR bias, %+g ppm (units)", ppm);
  check(fabs(single - single_expected) < 1.0, name, single - truth, single_expected - truth);

  snprintf(name, sizeof(name), "poll reception stamp, %+g ppm (units)", ppm);
  error = signed40(sfu_model_remote_time(tx1 + (long long)floor(truth + 0.5)) - rx1_remote);
  check(llabs(error) <= 1, name, (double)error, 0.0);
}

static void test_paths(void) {
  const int n = 256;
  const long samples = 4096;
  static double re[4096];
  static double im[4096];
  double arrival;
  double los_peak;
  double echo_peak;
  double turn;
  long long start;
  long index;
  long echo;

  sfu_model_init(81, n);
  sfu_model_set_chip(0, 1);
  sfu_model_set_link(200.0, 3.0, 0.0, 0.0, 0);
  sfu_model_set_adc(0.0, 0.0, 80.0);
  sfu_model_set_los(-6.0, 0.0);
  sfu_model_add_path(8.0, 0.0, M_PI / 2.0);
  sfu_model_remote_tx(sfu_model_remote_time(64LL * 20000), 3);
  arrival = sfu_model_arrival_phys();

  start = ((long long)arrival / 128) * 128 - 2048 * 64;
  capture(start, samples, re, im);
  index = (long)floor((arrival - start) / 64.0 + 0.5);
  echo = index + 8;
  los_peak = pulse_peak(start, re, im, index - 2, index + 2);
  echo_peak = pulse_peak(start, re, im, echo - 2, echo + 2);
  check(fabs(los_peak - arrival) < 1.0, "line-of-sight peak at arrival (units)", los_peak - arrival,
        0.0);
  check(fabs(echo_peak - arrival - 512.0) < 1.0, "reflection peak 8 ns later (units)",
        echo_peak - arrival, 512.0);
  check(fabs(sqrt(re[echo] * re[echo] + im[echo] * im[echo]) /
                 sqrt(re[index] * re[index] + im[index] * im[index]) - 2.0) < 0.1,
        "reflection 6 dB above line of sight (ratio)",
        sqrt(re[echo] * re[echo] + im[echo] * im[echo]) /
            sqrt(re[index] * re[index] + im[index] * im[index]),
        2.0);
  turn = atan2(im[echo] * re[index] - re[echo] * im[index],
               re[echo] * re[index] + im[echo] * im[index]);
  check(fabs(turn - M_PI / 2.0) < 0.05, "reflection phase (rad)", turn, M_PI / 2.0);
}

static void test_motion(void) {
  const int rx_delay = 100;
  const int tx_delay = 200;
  const double velocity = 10.0;
  long long late = 64000000000LL;
  long long stamp;
  double flight;
  double leave;
  double truth;

  sfu_model_init(91, 1024);
  sfu_model_set_chip(0, 1);
  sfu_model_set_link(200.0, 2.0, velocity, 0.0, 0);
  sfu_model_set_anchor_delays(rx_delay, tx_delay);

  /* one second later the remote is 10 m further away */
  stamp = sfu_model_remote_rx(late);
  flight = (double)stamp - (double)(late + tx_delay);
  truth = sfu_model_flight_units((double)stamp);
  check(fabs(flight - truth) < 1.0, "flight at reception, moving remote (units)", flight, truth);
  check(fabs(sfu_model_distance_m((double)stamp) - 12.0) < 0.01, "distance after 1 s (m)",
        sfu_model_distance_m((double)stamp), 12.0);

  sfu_model_remote_tx(stamp + 1000000, 64);
  leave = (double)(stamp + 1000000);
  flight = sfu_model_arrival_phys() - rx_delay - leave;
  check(fabs(flight - sfu_model_flight_units(leave)) < 0.01,
        "flight at launch, moving remote (units)", flight, sfu_model_flight_units(leave));
}

static void emit_frame(const signed char *chips, int count, int preamble, long long first,
                       int shift, int fine_error, int marker_sign) {
  long total = (long)(preamble + 1) * count;
  long k;

  for (k = 0; k < total; k++) {
    int chip = chips[k % count];
    long long position;
    int lane;
    int fine;
    if (chip == 0) {
      continue;
    }
    if (k >= (long)preamble * count) {
      chip *= marker_sign;
    }
    position = first + k * 256 + shift;
    fine = (int)(position & 63) + fine_error;
    lane = (int)((position >> 6) & 1);
    sfu_shaper_pulse(position - (position & 127), lane, chip < 0, fine);
  }
}

static void test_shaper(void) {
  const int n = 256;
  const int count = n / 4;
  const int preamble = 3;
  signed char chips[64];
  long long first = 128LL * 5000 + 64 + 17;
  int expected_pulses = 0;
  int k;
  int result;

  sfu_model_init(51, n);
  lcg_state = 77;
  for (k = 0; k < count; k++) {
    chips[k] = (signed char)random_chip();
    sfu_model_set_chip(k, chips[k]);
    expected_pulses += chips[k] != 0;
  }
  expected_pulses *= preamble + 1;

  emit_frame(chips, count, preamble, first, 0, 0, -1);
  check(sfu_shaper_pulse_count() == expected_pulses, "shaper pulse count", sfu_shaper_pulse_count(),
        expected_pulses);
  result = sfu_shaper_check_frame(first, preamble);
  check(result == 0, "shaper accepts a correct frame", result, 0);
  check(sfu_shaper_pulse_count() == 0, "shaper record cleared", sfu_shaper_pulse_count(), 0);

  emit_frame(chips, count, preamble, first, 64, 0, -1);
  result = sfu_shaper_check_frame(first, preamble);
  check(result != 0, "shaper rejects a one-sample shift", result, 1);

  emit_frame(chips, count, preamble, first, 0, 1, -1);
  result = sfu_shaper_check_frame(first, preamble);
  check(result != 0, "shaper rejects a wrong fine delay", result, 1);

  emit_frame(chips, count, preamble, first, 0, 0, 1);
  result = sfu_shaper_check_frame(first, preamble);
  check(result == 3, "shaper rejects a wrong marker sign", result, 3);

  emit_frame(chips, count, preamble - 1, first, 0, 0, 1);
  result = sfu_shaper_check_frame(first, preamble);
  check(result == 4, "shaper rejects a missing marker", result, 4);

  emit_frame(chips, count, preamble, first, 0, 0, -1);
  sfu_shaper_pulse(first - 17 - 64 + 128LL * 2 * count * (preamble + 2), 1, 0, 17);
  result = sfu_shaper_check_frame(first, preamble);
  check(result == 1, "shaper rejects a pulse after the frame", result, 1);
}

static void test_rate(void) {
  const int n = 1024;
  const long cycles = 300000;
  double start_time;
  double seconds;
  long c;
  long sum = 0;

  sfu_model_init(61, n);
  lcg_state = 3;
  load_random_code(n / 4);
  sfu_model_set_link(10.0, 5.0, 1.5, -20.0, 0);
  sfu_model_add_path(2.0, 0.0, 0.5);
  sfu_model_set_los(-6.0, 0.0);
  sfu_model_remote_tx(sfu_model_remote_time(64LL * 4096 + 64LL * 64 * 1024), 64);

  start_time = (double)clock();
  for (c = 0; c < cycles; c++) {
    int i0;
    int q0;
    int i1;
    int q1;
    sfu_model_adc_pair(c * 128, &i0, &q0, &i1, &q1);
    sum += i0 + q1;
  }
  seconds = ((double)clock() - start_time) / CLOCKS_PER_SEC;
  printf("info %ld cycles in %.3f s (%.0f ns per call, checksum %ld)\n", cycles, seconds,
         1e9 * seconds / cycles, sum);
  check(seconds / cycles < 5e-6, "ADC pair call time (us)", 1e6 * seconds / cycles, 5.0);
}

static void test_repeatable(void) {
  int run;
  unsigned long sums[2];

  for (run = 0; run < 2; run++) {
    long c;
    sfu_model_init(71, 512);
    lcg_state = 4;
    load_random_code(128);
    sfu_model_set_link(5.0, 1.0, 0.0, 3.0, 0);
    sfu_model_remote_tx(sfu_model_remote_time(64LL * 1000), 4);
    sums[run] = 0;
    for (c = 0; c < 4000; c++) {
      int i0;
      int q0;
      int i1;
      int q1;
      sfu_model_adc_pair(c * 128, &i0, &q0, &i1, &q1);
      sums[run] = sums[run] * 31 + (unsigned long)(i0 * 7 + q0 * 5 + i1 * 3 + q1);
    }
  }
  check(sums[0] == sums[1], "same seed gives the same stream", (double)sums[0], (double)sums[1]);
}

/* second antenna */
static void capture_b(long long start, long samples, double *re, double *im) {
  long n;

  for (n = 0; n < samples; n += 2) {
    int i0;
    int q0;
    int i1;
    int q1;
    sfu_model_adc_pair_b(start + (long long)n * 64, &i0, &q0, &i1, &q1);
    re[n] = i0;
    im[n] = q0;
    if (n + 1 < samples) {
      re[n + 1] = i1;
      im[n + 1] = q1;
    }
  }
}

/* B against A over one noiseless frame, from the ADC codes and from the
   channel before the ADC: the phase of sum(B * conj(A)) and the amplitude
   ratio */
static void frame_cross(long long start, long samples, double *phase, double *ratio,
                        double *exact_phase, double *exact_ratio) {
  double *a_re = (double *)malloc((size_t)samples * sizeof(double));
  double *a_im = (double *)malloc((size_t)samples * sizeof(double));
  double *b_re = (double *)malloc((size_t)samples * sizeof(double));
  double *b_im = (double *)malloc((size_t)samples * sizeof(double));
  double sums[2][4] = {{0.0, 0.0, 0.0, 0.0}, {0.0, 0.0, 0.0, 0.0}};
  long n;

  /* A, B and the channel cycle by cycle, because a frame is dropped once
     the stream has passed its end */
  for (n = 0; n + 1 < samples; n++) {
    double codes[4];
    double exact[4];
    int kind;
    if (n % 2 == 0) {
      capture(start + (long long)n * 64, 2, a_re + n, a_im + n);
      capture_b(start + (long long)n * 64, 2, b_re + n, b_im + n);
    }
    codes[0] = a_re[n];
    codes[1] = a_im[n];
    codes[2] = b_re[n];
    codes[3] = b_im[n];
    sfu_model_signal((double)(start + (long long)n * 64), &exact[0], &exact[1]);
    sfu_model_signal_b((double)(start + (long long)n * 64), &exact[2], &exact[3]);
    for (kind = 0; kind < 2; kind++) {
      const double *v = kind ? exact : codes;
      sums[kind][0] += v[2] * v[0] + v[3] * v[1];
      sums[kind][1] += v[3] * v[0] - v[2] * v[1];
      sums[kind][2] += v[0] * v[0] + v[1] * v[1];
      sums[kind][3] += v[2] * v[2] + v[3] * v[3];
    }
  }
  *phase = atan2(sums[0][1], sums[0][0]);
  *ratio = sums[0][2] > 0.0 ? sqrt(sums[0][3] / sums[0][2]) : 0.0;
  *exact_phase = atan2(sums[1][1], sums[1][0]);
  *exact_ratio = sums[1][2] > 0.0 ? sqrt(sums[1][3] / sums[1][2]) : 0.0;
  free(a_re);
  free(a_im);
  free(b_re);
  free(b_im);
}

static double wrap_phase(double value) { return remainder(value, 2.0 * M_PI); }

static void test_antenna_b_phase(double angle, double chain_phase, double gain_db, double ppm) {
  const int n = 256;
  const int preamble = 8;
  double phase;
  double ratio;
  double exact_phase;
  double exact_ratio;
  double expected;
  double gain = pow(10.0, gain_db / 20.0);
  long long start;
  long samples;
  char name[96];

  sfu_model_init(101, n);
  lcg_state = 17;
  load_random_code(n / 4);
  sfu_model_set_link(200.0, 4.0, 0.0, ppm, 777LL);
  sfu_model_set_adc(0.0, 0.0, 90.0);
  sfu_model_set_path_angle(0, angle, 0.0);
  sfu_model_set_antenna_b(chain_phase, gain_db, 0.0, 0.0);
  sfu_model_remote_tx(sfu_model_remote_time(64LL * 20000), preamble);

  start = ((long long)sfu_model_frame_start_phys() / 128) * 128 - 128 * 8;
  samples = (long)((sfu_model_marker_end_phys() - (double)start) / 64.0) + 32;
  frame_cross(start, samples, &phase, &ratio, &exact_phase, &exact_ratio);
  expected = wrap_phase(M_PI * sin(angle) + chain_phase);

  /* The ADC codes carry a rounding error that repeats with the code, so
     they meet the phase to 0.02 rad only. The B samples sit at another
     sub-sample phase of the pulse, which moves their power by a few
     percent. */
  snprintf(name, sizeof(name), "B phase at %+.0f deg, chain %+.2f, %+g ppm (rad)",
           angle * 180.0 / M_PI, chain_phase, ppm);
  check(fabs(wrap_phase(exact_phase - expected)) < 1e-4, name, exact_phase, expected);
  check(fabs(wrap_phase(phase - expected)) < 0.02, "  same from the ADC codes (rad)", phase,
        expected);
  snprintf(name, sizeof(name), "B amplitude at %+g dB (ratio)", gain_db);
  check(fabs(exact_ratio / gain - 1.0) < 0.05, name, exact_ratio, gain);
  check(fabs(ratio / gain - 1.0) < 0.05, "  same from the ADC codes (ratio)", ratio, gain);
  check(fabs(sfu_model_path_phase_b(0, 0.0) - wrap_phase(M_PI * sin(angle))) < 1e-12,
        "ideal B phase from the truth call (rad)", sfu_model_path_phase_b(0, 0.0),
        wrap_phase(M_PI * sin(angle)));
}

/* B's pulse peaks earlier by half a wavelength times sin(angle) */
static void test_antenna_b_delay(double angle) {
  double arrival;
  double peak_a = 0.0;
  double peak_b = 0.0;
  double best_a = -1.0;
  double best_b = -1.0;
  double expected = -0.5 / CARRIER_HZ / UNIT_SECONDS * sin(angle);
  double t;
  char name[96];

  sfu_model_init(103, 256);
  sfu_model_set_chip(0, 1);
  sfu_model_set_link(200.0, 3.0, 0.0, 0.0, 0);
  sfu_model_set_path_angle(0, angle, 0.0);
  sfu_model_remote_tx(sfu_model_remote_time(64LL * 20000), 2);
  arrival = sfu_model_frame_start_phys();

  for (t = arrival - 32.0; t <= arrival + 32.0; t += 0.0625) {
    double re;
    double im;
    sfu_model_signal(t, &re, &im);
    if (re * re + im * im > best_a) {
      best_a = re * re + im * im;
      peak_a = t;
    }
    sfu_model_signal_b(t, &re, &im);
    if (re * re + im * im > best_b) {
      best_b = re * re + im * im;
      peak_b = t;
    }
  }
  snprintf(name, sizeof(name), "B pulse lead at %+.0f deg (units)", angle * 180.0 / M_PI);
  check(fabs(peak_b - peak_a - expected) < 0.2, name, peak_b - peak_a, expected);
  check(fabs(sfu_model_path_delay_b(0, 0.0) - expected) < 1e-9, "B delay from the truth call (units)",
        sfu_model_path_delay_b(0, 0.0), expected);
}

/* a reflection at its own angle, and a line of sight that turns at 0.5 rad/s */
static void test_antenna_b_moving(void) {
  const int n = 256;
  const int preamble = 4;
  const double rate = 0.5;
  long long marker;
  long long start;
  long samples;
  double phase;
  double ratio;
  double exact_phase;
  double exact_ratio;
  double middle;
  double expected;
  int frame;

  sfu_model_init(107, n);
  lcg_state = 23;
  load_random_code(n / 4);
  sfu_model_set_link(200.0, 4.0, 1.0, 10.0, 0);
  sfu_model_set_path_angle(0, -0.4, rate);

  for (frame = 0; frame < 3; frame++) {
    marker = sfu_model_remote_time(32000000000LL * frame + 64LL * 20000);
    sfu_model_remote_tx(marker, preamble);
    start = ((long long)sfu_model_frame_start_phys() / 128) * 128 - 128 * 8;
    samples = (long)((sfu_model_marker_end_phys() - (double)start) / 64.0) + 32;
    frame_cross(start, samples, &phase, &ratio, &exact_phase, &exact_ratio);
    middle = 0.5 * (sfu_model_frame_start_phys() + sfu_model_marker_end_phys());
    expected = sfu_model_path_phase_b(0, middle);
    check(fabs(wrap_phase(exact_phase - expected)) < 1e-3, "B phase of a turning path (rad)",
          exact_phase, expected);
  }
  check(fabs(sfu_model_path_angle(0, 64e9) - (-0.4 + rate)) < 1e-12,
        "path angle after 1 s (rad)", sfu_model_path_angle(0, 64e9), -0.4 + rate);

  sfu_model_init(109, n);
  sfu_model_set_chip(0, 1);
  sfu_model_set_link(200.0, 3.0, 0.0, 0.0, 0);
  sfu_model_set_adc(0.0, 0.0, 80.0);
  sfu_model_set_los(0.0, 0.0);
  sfu_model_set_path_angle(0, 0.1, 0.0);
  sfu_model_add_path(10.0, 0.0, 1.0);
  sfu_model_set_path_angle(1, -0.9, 0.0);
  sfu_model_remote_tx(sfu_model_remote_time(64LL * 20000), 2);
  {
    double t_los = sfu_model_frame_start_phys();
    double t_echo = t_los + 640.0;
    double a_re;
    double a_im;
    double b_re;
    double b_im;
    double los;
    double echo;
    sfu_model_signal(t_los, &a_re, &a_im);
    sfu_model_signal_b(t_los, &b_re, &b_im);
    los = atan2(b_im * a_re - b_re * a_im, b_re * a_re + b_im * a_im);
    sfu_model_signal(t_echo, &a_re, &a_im);
    sfu_model_signal_b(t_echo, &b_re, &b_im);
    echo = atan2(b_im * a_re - b_re * a_im, b_re * a_re + b_im * a_im);
    check(fabs(wrap_phase(los - M_PI * sin(0.1))) < 0.01, "B phase of line of sight (rad)", los,
          M_PI * sin(0.1));
    check(fabs(wrap_phase(echo - M_PI * sin(-0.9))) < 0.01, "B phase of reflection (rad)", echo,
          M_PI * sin(-0.9));
  }
}

/* B's noise is independent of A's, at A's level times the chain gain */
static void test_antenna_b_noise(void) {
  const long samples = 200000;
  double *a_re = (double *)malloc((size_t)samples * sizeof(double));
  double *a_im = (double *)malloc((size_t)samples * sizeof(double));
  double *b_re = (double *)malloc((size_t)samples * sizeof(double));
  double *b_im = (double *)malloc((size_t)samples * sizeof(double));
  double power_a = 0.0;
  double power_b = 0.0;
  double cross = 0.0;
  double gain_db = 3.0;
  long n;

  sfu_model_init(113, 256);
  lcg_state = 29;
  load_random_code(64);
  sfu_model_set_link(0.0, 3.0, 0.0, 0.0, 0);
  sfu_model_set_adc(0.0, 0.0, 40.0);
  sfu_model_set_antenna_b(0.5, gain_db, 0.0, 0.0);
  capture(0, samples, a_re, a_im);
  capture_b(0, samples, b_re, b_im);
  for (n = 0; n < samples; n++) {
    power_a += a_re[n] * a_re[n] + a_im[n] * a_im[n];
    power_b += b_re[n] * b_re[n] + b_im[n] * b_im[n];
    cross += a_re[n] * b_re[n] + a_im[n] * b_im[n];
  }
  check(fabs(10.0 * log10(power_b / power_a) - gain_db) < 0.1, "B noise over A noise (dB)",
        10.0 * log10(power_b / power_a), gain_db);
  check(fabs(cross / sqrt(power_a * power_b)) < 0.01, "A and B noise correlation",
        cross / sqrt(power_a * power_b), 0.0);
  free(a_re);
  free(a_im);
  free(b_re);
  free(b_im);
}

/* Antenna A's stream must stay what it was before antenna B existed, with B
   used or not. The hashes were taken from the models before the second
   antenna was added. */
static void test_antenna_a_unchanged(void) {
  static const unsigned long long want[2] = {0x60307a96496bb4adULL, 0xe8306f08a046b865ULL};
  int scenario;

  for (scenario = 0; scenario < 2; scenario++) {
    unsigned long long hash = 1469598103934665603ULL;
    int n = scenario ? 256 : 1024;
    long c;
    int k;
    char name[96];

    sfu_model_init(scenario ? 12345 : 5, n);
    lcg_state = 9;
    for (k = 0; k < n / 4; k++) {
      sfu_model_set_chip(k, random_chip());
    }
    sfu_model_set_link(scenario ? 3.0 : 12.0, 7.25, 1.5, scenario ? -20.0 : 20.0, 1234567LL);
    sfu_model_set_los(-3.0, 0.4);
    sfu_model_add_path(2.5, 0.0, 1.1);
    sfu_model_add_path(9.0, -6.0, -2.0);
    sfu_model_set_adc(1.5, -2.25, 45.0);
    sfu_model_set_anchor_delays(300, 200);
    sfu_model_set_path_angle(0, 0.3, 0.5);
    sfu_model_set_path_angle(2, -1.0, 0.0);
    sfu_model_set_antenna_b(1.0, -2.0, 3.0, 0.5);
    sfu_model_remote_tx(sfu_model_remote_time(128LL * 2000), 12);
    for (c = 0; c < 60000; c++) {
      int code_a[4];
      int code_b[4];
      int i;
      if (c == 30000) {
        sfu_model_remote_tx(sfu_model_remote_time(128LL * 40000), 6);
      }
      if (c % 3 == 0) {
        sfu_model_adc_pair_b(c * 128, &code_b[0], &code_b[1], &code_b[2], &code_b[3]);
      }
      sfu_model_adc_pair(c * 128, &code_a[0], &code_a[1], &code_a[2], &code_a[3]);
      if (c % 3 != 0) {
        sfu_model_adc_pair_b(c * 128, &code_b[0], &code_b[1], &code_b[2], &code_b[3]);
      }
      for (i = 0; i < 4; i++) {
        hash = (hash ^ (unsigned)(code_a[i] & 255)) * 1099511628211ULL;
      }
    }
    snprintf(name, sizeof(name), "antenna A stream unchanged, case %d (hash)", scenario);
    check(hash == want[scenario], name, (double)hash, (double)want[scenario]);
  }
}

int main(void) {
  int step;

  for (step = 0; step < 8; step++) {
    test_arrival(0.0, 0, step);
  }
  test_arrival(20.0, SPAN - 5000000LL, 3);
  test_arrival(-20.0, 123456789LL, 5);

  test_snr(0.0);
  test_snr(10.0);
  test_snr(20.0);

  test_carrier(20.0);
  test_carrier(-20.0);
  test_carrier(7.0);

  test_two_way(20.0, SPAN - 3000000000LL, 300000000, 250000000);
  test_two_way(-20.0, 42LL, 120000000, 400000000);
  test_two_way(0.0, 0, 64000000, 64000000);

  test_paths();
  test_motion();

  test_shaper();
  test_repeatable();
  test_rate();

  test_antenna_b_phase(0.0, 0.0, 0.0, 0.0);
  test_antenna_b_phase(0.5, 0.0, 0.0, 20.0);
  test_antenna_b_phase(-1.2, 0.0, 0.0, -20.0);
  test_antenna_b_phase(1.4, 2.5, -1.5, 7.0);
  test_antenna_b_phase(-0.3, -2.9, 2.0, 0.0);
  test_antenna_b_delay(1.0);
  test_antenna_b_delay(-0.6);
  test_antenna_b_moving();
  test_antenna_b_noise();
  test_antenna_a_unchanged();

  printf("%s (%d failures)\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
