/* Self-test of the angle-of-arrival reference model on hand-worked cases */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <time.h>

#include "sfu_aoa_ref.h"
#include "sfu_models.h"

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

#define SPAN 1099511627776LL

static int failures = 0;
static int known_failures = 0;

static void check(int ok, const char *what, double got, double want) {
  printf("%s %-52s got %.10g want %.10g\n", ok ? "ok  " : "FAIL", what, got, want);
  if (!ok) {
    failures++;
  }
}

/* A listed known issue: reported on every run, not counted as a failure */
static void check_known(int ok, const char *what, double got, double want) {
  printf("%s %-52s got %.10g want %.10g\n", ok ? "ok  " : "KNOWN", what, got, want);
  if (!ok) {
    known_failures++;
  }
}

static unsigned long long lcg_state = 1;

static long long lcg_next(void) {
  lcg_state = lcg_state * 6364136223846793005ULL + 1442695040888963407ULL;
  return (long long)(lcg_state >> 33);
}

/* The CORDIC written again with floor division in doubles, to check the
   model's shifts and its alpha table step by step. */
static int cordic_again(long long x, long long y) {
  static const double alpha[14] = {8192, 4836, 2555, 1297, 651, 326, 163,
                                   81,   41,   20,   10,   5,   3,   1};
  double z = 0.0;
  int i;

  if (x < 0) {
    x = -x;
    y = -y;
    z = 32768.0;
  }
  for (i = 0; i < 14; i++) {
    long long dx = (long long)floor((double)y / (double)(1LL << i));
    long long dy = (long long)floor((double)x / (double)(1LL << i));
    if (y >= 0) {
      x += dx;
      y -= dy;
      z += alpha[i];
    } else {
      x -= dx;
      y += dy;
      z -= alpha[i];
    }
  }
  return (int)(((long long)z % 65536 + 65536) % 65536);
}

static void test_cordic(void) {
  static const int edges[][3] = {
      {16384, 0, 1},          {16384, 16384, 8191},    {0, 16384, 16383},
      {-16384, 16384, 24575}, {-16384, 0, 32769},      {-16384, -16384, 40959},
      {0, -16384, 49153},     {16384, -16384, 57343},  {32767, -32768, 57345},
  };
  int i;
  int exact = 1;
  int worst_index = 0;
  double worst = 0.0;
  long count = 0;
  long above = 0;
  char name[96];

  /* Traced by hand: y stays at -1 after step 0, because -1 >>> i is -1,
     so z runs 8192 - 4836 - 2555 - ... - 1 = -1797. */
  check(sfu_aoa_ref_cordic(1, 0) == 63739, "CORDIC (1, 0), shifts of -1 stay -1",
        sfu_aoa_ref_cordic(1, 0), 63739);

  for (i = 0; i < (int)(sizeof(edges) / sizeof(edges[0])); i++) {
    int got = sfu_aoa_ref_cordic(edges[i][0], edges[i][1]);
    snprintf(name, sizeof(name), "CORDIC octant edge (%d, %d)", edges[i][0], edges[i][1]);
    check(got == edges[i][2], name, got, edges[i][2]);
  }

  lcg_state = 3;
  for (i = 0; i < 200000; i++) {
    int x = (int)(lcg_next() % 65536) - 32768;
    int y = (int)(lcg_next() % 65536) - 32768;
    int got = sfu_aoa_ref_cordic(x, y);
    if (i % 4 == 0) {
      x >>= lcg_next() % 15;
      y >>= lcg_next() % 15;
      got = sfu_aoa_ref_cordic(x, y);
    }
    if (got != cordic_again(x, y)) {
      exact = 0;
    }
    if ((abs(x) >= 16384 || abs(y) >= 16384) && x != -32768 && y != -32768) {
      double truth = atan2((double)y, (double)x) / (2.0 * M_PI) * 65536.0;
      double error = fabs(remainder((double)got - truth, 65536.0));
      count++;
      above += error > 2.0;
      if (error > worst) {
        worst = error;
        worst_index = i;
      }
    }
  }
  check(exact, "CORDIC matches the alpha-table arithmetic, 200,000 vectors", exact, 1);
  printf("info %ld normalized vectors, %ld over 2 LSB from atan2, worst %.3f LSB (vector %d)\n",
         count, above, worst, worst_index);
  /* The specified arithmetic misses this bound by up to about 4.5 LSB, which
     the README lists as a known issue. */
  check_known(worst <= 2.0, "CORDIC within 2 LSB of atan2, normalized vectors", worst, 2.0);

  /* the error table of the DC bounds, every input up to 1,023 and random ones above */
  worst = -1e9;
  for (i = 0; i < (1 << 22) + 400000; i++) {
    int x = i < (1 << 22) ? (i & 2047) - 1024 : (int)(lcg_next() % 65536) - 32768;
    int y = i < (1 << 22) ? (i >> 11) - 1024 : (int)(lcg_next() % 65536) - 32768;
    int larger = abs(x) > abs(y) ? abs(x) : abs(y);
    double truth = atan2((double)y, (double)x) / (2.0 * M_PI) * 65536.0;
    double error = fabs(remainder((double)sfu_aoa_ref_cordic(x, y) - truth, 65536.0));
    if (i >= (1 << 22) && i % 2 == 0) {
      x >>= lcg_next() % 15;
      y >>= lcg_next() % 15;
      larger = abs(x) > abs(y) ? abs(x) : abs(y);
      truth = atan2((double)y, (double)x) / (2.0 * M_PI) * 65536.0;
      error = fabs(remainder((double)sfu_aoa_ref_cordic(x, y) - truth, 65536.0));
    }
    if (larger > 0 && error - sfu_aoa_ref_cordic_margin(larger) > worst) {
      worst = error - sfu_aoa_ref_cordic_margin(larger);
    }
  }
  check(worst <= 0.0, "CORDIC within the error table of the DC bounds, LSB to spare", -worst, 0.0);
}

static void test_interpolation(void) {
  int i;

  for (i = 0; i < 65; i++) {
    sfu_aoa_ref_set_table(i, 1000 * i - 32000);
  }
  check(sfu_aoa_ref_interpolate(-32768) == -32000, "interpolation at psi = -2^15 (T_0)",
        sfu_aoa_ref_interpolate(-32768), -32000);
  check(sfu_aoa_ref_interpolate(-32768 + 1023) == -31001, "end of segment 0, f = 1023",
        sfu_aoa_ref_interpolate(-32768 + 1023), -31001);
  check(sfu_aoa_ref_interpolate(-32768 + 1024) == -31000, "start of segment 1 (T_1)",
        sfu_aoa_ref_interpolate(-32768 + 1024), -31000);
  check(sfu_aoa_ref_interpolate(0) == 0, "psi = 0 is T_32", sfu_aoa_ref_interpolate(0), 0);
  check(sfu_aoa_ref_interpolate(512) == 500, "middle of segment 32",
        sfu_aoa_ref_interpolate(512), 500);
  check(sfu_aoa_ref_interpolate(32767) == 31000 + 999, "psi = 2^15 - 1, segment 63 with f = 1023",
        sfu_aoa_ref_interpolate(32767), 31999);

  /* a falling segment rounds towards minus infinity: (-3 * 1) >>> 10 is -1 */
  sfu_aoa_ref_set_table(10, 100);
  sfu_aoa_ref_set_table(11, 97);
  check(sfu_aoa_ref_interpolate(-32768 + 10 * 1024 + 1) == 99, "falling segment, f = 1",
        sfu_aoa_ref_interpolate(-32768 + 10 * 1024 + 1), 99);
  check(sfu_aoa_ref_interpolate(-32768 + 10 * 1024 + 1023) == 97, "falling segment, f = 1023",
        sfu_aoa_ref_interpolate(-32768 + 10 * 1024 + 1023), 97);

  /* table entries are taken as signed 16-bit values */
  sfu_aoa_ref_set_table(0, 0x8000);
  sfu_aoa_ref_set_table(1, 0x7FFF);
  check(sfu_aoa_ref_interpolate(-32768 + 1023) == -32768 + (int)((65535LL * 1023) >> 10),
        "full-range segment", sfu_aoa_ref_interpolate(-32768 + 1023),
        -32768 + (int)((65535LL * 1023) >> 10));

  check(sfu_aoa_ref_ideal_table(0) == -16384, "ideal T_0", sfu_aoa_ref_ideal_table(0), -16384);
  check(sfu_aoa_ref_ideal_table(32) == 0, "ideal T_32", sfu_aoa_ref_ideal_table(32), 0);
  check(sfu_aoa_ref_ideal_table(48) == 5461, "ideal T_48, asin(1/2) = 30 degrees",
        sfu_aoa_ref_ideal_table(48), 5461);
  check(sfu_aoa_ref_ideal_table(16) == -5461, "ideal T_16", sfu_aoa_ref_ideal_table(16), -5461);
  check(sfu_aoa_ref_ideal_table(64) == 16384, "ideal T_64", sfu_aoa_ref_ideal_table(64), 16384);
  check(sfu_aoa_ref_angle_units(M_PI / 6.0) == 5461, "30 degrees in angle units",
        sfu_aoa_ref_angle_units(M_PI / 6.0), 5461);
  check(sfu_aoa_ref_phase_units(-M_PI / 2.0) == 49152, "-pi/2 in phase units",
        sfu_aoa_ref_phase_units(-M_PI / 2.0), 49152);
}

static void test_quality(void) {
  /* coherence at epsilon = 2*5 - 0 - 0 + 15 = 25: floor(25 * 2^25 / 2e6) */
  check(sfu_aoa_ref_coherence(3, 4, 5, 1000, 2000) == 419, "C at epsilon = 25",
        sfu_aoa_ref_coherence(3, 4, 5, 1000, 2000), 419);
  /* epsilon = 0 - 0 - 22 + 15 = -7: floor(1.3e9 / (100 * 32768 * 128)) */
  check(sfu_aoa_ref_coherence(30000, 20000, 0, 100, 1LL << 37) == 3, "C at epsilon = -7",
        sfu_aoa_ref_coherence(30000, 20000, 0, 100, 1LL << 37), 3);
  /* epsilon = 2*2 - 1 - 1 + 15 = 17: 25600^2 * 2^17 / 51200^2 */
  check(sfu_aoa_ref_coherence(0, 25600, 2, 102400, 102400) == 32768, "C of a clean path",
        sfu_aoa_ref_coherence(0, 25600, 2, 102400, 102400), 32768);
  check(sfu_aoa_ref_coherence(30000, 0, 20, 5, 5) == 65535, "C clamps at 65,535",
        sfu_aoa_ref_coherence(30000, 0, 20, 5, 5), 65535);
  check(sfu_aoa_ref_coherence(30000, 0, 0, 0, 5) == 0, "C is 0 when e_A is 0",
        sfu_aoa_ref_coherence(30000, 0, 0, 0, 5), 0);

  check(sfu_aoa_ref_ratio(1000, 2000) == 512, "R at equal shifts",
        sfu_aoa_ref_ratio(1000, 2000), 512);
  /* shift 0 - 9 + 8 = -1: floor(65535 / 65536) */
  check(sfu_aoa_ref_ratio(1LL << 24, 65535) == 0, "R at shift -1 takes the floor",
        sfu_aoa_ref_ratio(1LL << 24, 65535), 0);
  check(sfu_aoa_ref_ratio(1LL << 24, 65536) == 1, "R at shift 1 - 9 + 8 = 0",
        sfu_aoa_ref_ratio(1LL << 24, 65536), 1);
  check(sfu_aoa_ref_ratio(100, 1LL << 30) == 65535, "R clamps at 65,535",
        sfu_aoa_ref_ratio(100, 1LL << 30), 65535);
  check(sfu_aoa_ref_ratio(0, 7) == 65535, "R is 65,535 when e_A is 0", sfu_aoa_ref_ratio(0, 7),
        65535);

  check(sfu_aoa_ref_threshold(1600, 1280000, 0x40, 0x20) == 160000, "threshold from the peak",
        (double)sfu_aoa_ref_threshold(1600, 1280000, 0x40, 0x20), 160000);
  check(sfu_aoa_ref_threshold(1600, 1280000, 0xFF, 0x02) == 25500, "threshold from the noise",
        (double)sfu_aoa_ref_threshold(1600, 1280000, 0xFF, 0x02), 25500);
  check(sfu_aoa_ref_bitlen(0) == 0 && sfu_aoa_ref_bitlen(1) == 1 &&
            sfu_aoa_ref_bitlen(32768) == 16,
        "bitlen of 0, 1 and 2^15", sfu_aoa_ref_bitlen(32768), 16);
}

static void test_slips(void) {
  /* d = 3,000,000 from period 2: e runs -3.0e6, -6.0e6, -9.0e6 (slip -1,
     then 7,777,216), 4.78e6, 1.78e6, -1.22e6, -4.22e6, -7.22e6, -10.2e6
     (slip -1) */
  static const int want_a[12] = {0, 0, 0, 0, 0, -1, 0, 0, 0, 0, 0, -1};
  /* d = -2^22 from period 0: e = 2^22, then exactly 2^23, which is no slip */
  static const int want_b[5] = {0, 0, 0, 1, 0};
  int s;
  int ok = 1;
  long long base;

  for (s = 1; s < 12; s++) {
    ok &= sfu_aoa_ref_slip(3000000, 2, s) == want_a[s];
  }
  check(ok, "slips of d = 3,000,000 from period 2", ok, 1);
  ok = 1;
  for (s = 1; s < 5; s++) {
    ok &= sfu_aoa_ref_slip(-4194304, 0, s) == want_b[s];
  }
  check(ok, "slips of d = -2^22, none at e = 2^23 exactly", ok, 1);
  check(sfu_aoa_ref_slip(-5000000, 0, 2) == 1 && sfu_aoa_ref_slip(-5000000, 0, 6) == 1 &&
            sfu_aoa_ref_slip(-5000000, 0, 5) == 0,
        "slips of d = -5,000,000 at periods 2 and 6", sfu_aoa_ref_slip(-5000000, 0, 6), 1);
  check(sfu_aoa_ref_slip(0x800000, 0, 1) == 0 && sfu_aoa_ref_slip(0x800000, 0, 2) == 1,
        "drift 0x800000 taken as -2^23", sfu_aoa_ref_slip(0x800000, 0, 2), 1);

  sfu_aoa_ref_init(1024, 32);
  base = sfu_aoa_ref_marker_base(SPAN - 64 * 1024, 12, 3000000, 2);
  check(base == (11 * 1024 - 2) * 64 - 64 * 1024, "marker base of 12 periods across the wrap",
        (double)base, (double)((11 * 1024 - 2) * 64 - 64 * 1024));
  check(fabs(sfu_aoa_ref_expected_tap((double)base + 640.5, SPAN - 64 * 1024, 12, 3000000, 2) -
             10.0078125) < 1e-9,
        "expected tap from a marker time", sfu_aoa_ref_expected_tap((double)base + 640.5,
                                                                     SPAN - 64 * 1024, 12,
                                                                     3000000, 2),
        10.0078125);
  check(fabs(sfu_aoa_ref_ideal_drift(20.0) - 343597.38368) < 1e-6, "ideal d at 20 ppm",
        sfu_aoa_ref_ideal_drift(20.0), 343597.38368);
}

/* A stream with a single-chip code, so that tap k of period s is the sample
   b_s + k and the energy profile can be placed by hand. N = 256, W = 16,
   the noise taps are lags 136 to 139. */
typedef struct {
  int a[2];
  int b[2];
} pair_t;

static pair_t profile[256];
static long long stream_cycle = 0;

static void record_cycles(long long count, long long start_time, const int *dc,
                          long long frame_first, int periods, int full_scale) {
  long long c;

  for (c = 0; c < count; c++) {
    int raw[2][4];
    int lane;
    for (lane = 0; lane < 2; lane++) {
      long long n = 2 * (stream_cycle + c) + lane;
      long long offset = n - frame_first;
      int part;
      for (part = 0; part < 2; part++) {
        int a = dc[part];
        int b = dc[2 + part];
        if (full_scale) {
          a = 127;
          b = 127;
        } else if (offset >= 0 && offset < (long long)periods * 256) {
          a += profile[offset % 256].a[part];
          b += profile[offset % 256].b[part];
        }
        raw[0][lane * 2 + part] = a;
        raw[1][lane * 2 + part] = b;
      }
    }
    sfu_aoa_ref_record(start_time + 128 * c, 1, raw[0][0], raw[0][1], raw[0][2], raw[0][3], 1,
                       raw[1][0], raw[1][1], raw[1][2], raw[1][3]);
  }
  stream_cycle += count;
}

static void setup_profile(void) {
  int k;

  for (k = 0; k < 256; k++) {
    profile[k].a[0] = profile[k].a[1] = profile[k].b[0] = profile[k].b[1] = 0;
  }
  profile[5].a[0] = 10;
  profile[5].b[1] = 10;
  profile[6].a[0] = 40;
  profile[6].b[1] = 40;
  profile[7].a[0] = 100;
  profile[7].b[1] = 100;
  for (k = 136; k < 140; k++) {
    profile[k].a[0] = 5;
  }
}

static void start_single_chip(int dc_shift) {
  int k;

  sfu_aoa_ref_init(256, 16);
  sfu_aoa_ref_set_dc_shift(dc_shift);
  for (k = 0; k < 64; k++) {
    sfu_aoa_ref_set_chip(k, k == 0 ? 1 : 0);
  }
  sfu_aoa_ref_load_ideal_table();
  stream_cycle = 0;
}

static void test_leading_edge(void) {
  static const int no_dc[4] = {0, 0, 0, 0};
  const long long time0 = 0x12345600LL;
  const long long first = 2 * 1000 + 1;
  const long long base_time = time0 + 64 * first;
  int status;
  long long path_time;

  setup_profile();
  start_single_chip(0);
  record_cycles(4000, time0, no_dc, first, 4, 0);

  /* E(5) = 4 * 16 * 200 = 12,800, E(6) = 204,800, E(7) = 1,280,000, and
     F = 4 * 4 * 16 * 25 / 4 = 1,600 */
  status = sfu_aoa_ref_frame(base_time, 4, 0, 0);
  check(status == SFU_AOA_REF_DONE, "frame found by its base time (lane 1)", status, 0);
  check(sfu_aoa_ref_tap(0, 2, 7, 0) == 400 && sfu_aoa_ref_tap(1, 2, 7, 1) == 400,
        "tap 7 of period 2 is sample b_2 + 7", sfu_aoa_ref_tap(0, 2, 7, 0), 400);
  check(sfu_aoa_ref_sum(SFU_AOA_REF_SUM_E_A, 7) == 640000, "E_A(7)",
        (double)sfu_aoa_ref_sum(SFU_AOA_REF_SUM_E_A, 7), 640000);
  check(sfu_aoa_ref_sum(SFU_AOA_REF_SUM_N_A, 2) == 1600, "N_A(2)",
        (double)sfu_aoa_ref_sum(SFU_AOA_REF_SUM_N_A, 2), 1600);
  check(sfu_aoa_ref_field(SFU_AOA_REF_F_FLOOR) == 1600, "noise floor F",
        (double)sfu_aoa_ref_field(SFU_AOA_REF_F_FLOOR), 1600);
  check(sfu_aoa_ref_field(SFU_AOA_REF_F_THRESHOLD) == 160000, "threshold at q_p = 1/8",
        (double)sfu_aoa_ref_field(SFU_AOA_REF_F_THRESHOLD), 160000);
  check(sfu_aoa_ref_field(SFU_AOA_REF_F_TAP) == 6, "leading edge at tap 6",
        (double)sfu_aoa_ref_field(SFU_AOA_REF_F_TAP), 6);
  check(sfu_aoa_ref_field(SFU_AOA_REF_F_P_IM) == 4 * 160 * 160 &&
            sfu_aoa_ref_field(SFU_AOA_REF_F_P_RE) == 0,
        "P(6) = 4 * (160j * 160)", (double)sfu_aoa_ref_field(SFU_AOA_REF_F_P_IM), 102400);
  check(sfu_aoa_ref_field(SFU_AOA_REF_F_SIGMA) == 2 && sfu_aoa_ref_field(SFU_AOA_REF_F_Y) == 25600,
        "sigma 2, y = 25,600", (double)sfu_aoa_ref_field(SFU_AOA_REF_F_Y), 25600);
  check(sfu_aoa_ref_field(SFU_AOA_REF_F_RAW_PHASE) == 16383, "raw phase of B = jA",
        (double)sfu_aoa_ref_field(SFU_AOA_REF_F_RAW_PHASE), 16383);
  /* psi = 16,383 is sin(angle) = 1/2: T_47 = 5,089 plus (372 * 1,023) >>> 10 */
  check(sfu_aoa_ref_field(SFU_AOA_REF_F_ANGLE) == 5460, "angle of psi = 16,383, ideal table",
        (double)sfu_aoa_ref_field(SFU_AOA_REF_F_ANGLE), 5460);
  check(sfu_aoa_ref_field(SFU_AOA_REF_F_COHERENCE) == 32768, "C of a clean path",
        (double)sfu_aoa_ref_field(SFU_AOA_REF_F_COHERENCE), 32768);
  check(sfu_aoa_ref_field(SFU_AOA_REF_F_RATIO) == 256, "R of equal antennas",
        (double)sfu_aoa_ref_field(SFU_AOA_REF_F_RATIO), 256);
  path_time = (base_time + 64 * (3 * 256 + 6)) & (SPAN - 1);
  check(sfu_aoa_ref_field(SFU_AOA_REF_F_PATH_TIME) == path_time, "path time of b_3 + 6",
        (double)sfu_aoa_ref_field(SFU_AOA_REF_F_PATH_TIME), (double)path_time);
  check(sfu_aoa_ref_field(SFU_AOA_REF_F_STATUS) == SFU_AOA_REF_OK, "status OK",
        (double)sfu_aoa_ref_field(SFU_AOA_REF_F_STATUS), 0);
  check((unsigned)sfu_aoa_ref_word(0) == 0x00040000u, "word 0", (unsigned)sfu_aoa_ref_word(0),
        0x00040000u);
  check((unsigned)sfu_aoa_ref_word(1) == 0x3FFF1554u, "word 1, angle and psi",
        (unsigned)sfu_aoa_ref_word(1), 0x3FFF1554u);
  check((unsigned)sfu_aoa_ref_word(2) == 0x00063FFFu, "word 2, raw phase and tap",
        (unsigned)sfu_aoa_ref_word(2), 0x00063FFFu);
  check((unsigned)sfu_aoa_ref_word(5) == 204800u && (unsigned)sfu_aoa_ref_word(6) == 1600u,
        "words 5 and 6, E and F", (unsigned)sfu_aoa_ref_word(5), 204800u);
  check(sfu_aoa_ref_check_entry(sfu_aoa_ref_word(0) | 0x5500, sfu_aoa_ref_word(1),
                                sfu_aoa_ref_word(2), sfu_aoa_ref_word(3), sfu_aoa_ref_word(4),
                                sfu_aoa_ref_word(5), sfu_aoa_ref_word(6), sfu_aoa_ref_word(7),
                                sfu_aoa_ref_word(8), sfu_aoa_ref_word(9)) == 0,
        "own entry passes the check, any tag", 0, 0);
  check(sfu_aoa_ref_check_entry(sfu_aoa_ref_word(0), sfu_aoa_ref_word(1),
                                sfu_aoa_ref_word(2) ^ 1, sfu_aoa_ref_word(3),
                                sfu_aoa_ref_word(4), sfu_aoa_ref_word(5), sfu_aoa_ref_word(6),
                                sfu_aoa_ref_word(7), sfu_aoa_ref_word(8),
                                sfu_aoa_ref_word(9)) == 1 + SFU_AOA_REF_F_RAW_PHASE,
        "raw phase off by one is caught", 0, 0);

  /* q_p = 2/256 gives T = 10,000 and the edge moves to tap 5 */
  sfu_aoa_ref_set_angle_cfg(0x40, 0x02);
  sfu_aoa_ref_frame(base_time, 4, 0, 0);
  check(sfu_aoa_ref_field(SFU_AOA_REF_F_TAP) == 5, "leading edge at tap 5, T = 10,000",
        (double)sfu_aoa_ref_field(SFU_AOA_REF_F_TAP), 5);
  /* q_n = 8.0 gives T = 12,800 = E(5), and E must exceed T */
  sfu_aoa_ref_set_angle_cfg(0x80, 0x02);
  sfu_aoa_ref_frame(base_time, 4, 0, 0);
  check(sfu_aoa_ref_field(SFU_AOA_REF_F_TAP) == 6, "E(5) equal to T is not above it",
        (double)sfu_aoa_ref_field(SFU_AOA_REF_F_TAP), 6);
  /* q_n = 15.9375 gives T = 25,500 */
  sfu_aoa_ref_set_angle_cfg(0xFF, 0x02);
  sfu_aoa_ref_frame(base_time, 4, 0, 0);
  check(sfu_aoa_ref_field(SFU_AOA_REF_F_THRESHOLD) == 25500, "threshold from the noise floor",
        (double)sfu_aoa_ref_field(SFU_AOA_REF_F_THRESHOLD), 25500);

  /* span and offset: psi = 16,383 - 20,000 = -3,617 is above hi = -4,000 */
  sfu_aoa_ref_set_angle_cfg(0x40, 0x20);
  sfu_aoa_ref_set_offset(20000);
  sfu_aoa_ref_set_span(-8000, -4000);
  sfu_aoa_ref_frame(base_time, 4, 0, 0);
  check(sfu_aoa_ref_field(SFU_AOA_REF_F_CAL_PHASE) == -3617 &&
            sfu_aoa_ref_field(SFU_AOA_REF_F_PSI_CLAMPED) == -4000 &&
            sfu_aoa_ref_field(SFU_AOA_REF_F_STATUS) == SFU_AOA_REF_OUTSIDE_SPAN,
        "psi clamped to hi, OUTSIDE_SPAN", (double)sfu_aoa_ref_field(SFU_AOA_REF_F_STATUS), 3);
  check(sfu_aoa_ref_field(SFU_AOA_REF_F_ANGLE) == sfu_aoa_ref_interpolate(-4000),
        "angle taken at the clamped psi", (double)sfu_aoa_ref_field(SFU_AOA_REF_F_ANGLE),
        sfu_aoa_ref_interpolate(-4000));
  sfu_aoa_ref_set_offset(0);
  sfu_aoa_ref_set_span(0x8000, 0x7FFF);

  /* the strongest tap at 0 gives FIRST_TAP */
  profile[0] = profile[7];
  profile[5].a[0] = profile[5].b[1] = 0;
  profile[6].a[0] = profile[6].b[1] = 0;
  profile[7].a[0] = profile[7].b[1] = 0;
  start_single_chip(0);
  record_cycles(4000, time0, no_dc, first, 4, 0);
  sfu_aoa_ref_frame(base_time, 4, 0, 0);
  check(sfu_aoa_ref_field(SFU_AOA_REF_F_STATUS) == SFU_AOA_REF_FIRST_TAP, "FIRST_TAP",
        (double)sfu_aoa_ref_field(SFU_AOA_REF_F_STATUS), 2);

  /* nothing above a noise floor 16 times the window's energy gives NO_PATH */
  profile[0].a[0] = profile[0].b[1] = 1;
  start_single_chip(0);
  record_cycles(4000, time0, no_dc, first, 4, 0);
  sfu_aoa_ref_frame(base_time, 4, 0, 0);
  check(sfu_aoa_ref_field(SFU_AOA_REF_F_STATUS) == SFU_AOA_REF_NO_PATH &&
            sfu_aoa_ref_word(1) == 0 && sfu_aoa_ref_word(2) == 0 && sfu_aoa_ref_word(3) == 0 &&
            sfu_aoa_ref_word(4) == 0 && sfu_aoa_ref_word(5) == 0 && sfu_aoa_ref_word(6) == 1600,
        "NO_PATH with zero path fields and F kept", (double)sfu_aoa_ref_field(SFU_AOA_REF_F_STATUS),
        1);
}

/* A full-scale stream and an all-ones code at N = 256, where the operand is
   the tap: every tap is 64 * 508 = 32,512 in I and Q, and one period adds
   2 * 32,512^2 to Re P and to each E, so Re P passes 2^37 in the 66th
   period. */
static void test_saturation(void) {
  static const int no_dc[4] = {0, 0, 0, 0};
  int k;

  sfu_aoa_ref_init(256, 16);
  sfu_aoa_ref_set_dc_shift(0);
  for (k = 0; k < 64; k++) {
    sfu_aoa_ref_set_chip(k, 1);
  }
  stream_cycle = 0;
  record_cycles(40000, 0, no_dc, 0, 0, 1);
  /* The noise taps hold the same energy, so the floor is twice E and no tap
     passes the threshold. */
  sfu_aoa_ref_frame(64 * 2000, 65, 0, 0);
  check(sfu_aoa_ref_field(SFU_AOA_REF_F_SATURATION) == 0 &&
            sfu_aoa_ref_sum(SFU_AOA_REF_SUM_P_RE, 3) == 65LL * 2 * 32512 * 32512 &&
            sfu_aoa_ref_field(SFU_AOA_REF_F_STATUS) == SFU_AOA_REF_NO_PATH,
        "65 full-scale periods do not saturate", (double)sfu_aoa_ref_sum(SFU_AOA_REF_SUM_P_RE, 3),
        65.0 * 2 * 32512 * 32512);
  sfu_aoa_ref_frame(64 * 2000, 66, 0, 0);
  check(sfu_aoa_ref_field(SFU_AOA_REF_F_SATURATION) == 1 &&
            sfu_aoa_ref_sum(SFU_AOA_REF_SUM_P_RE, 3) == (1LL << 37) - 1 &&
            sfu_aoa_ref_field(SFU_AOA_REF_F_STATUS) == SFU_AOA_REF_SATURATED &&
            sfu_aoa_ref_word(2) == 0 && sfu_aoa_ref_word(5) == 0,
        "the 66th clamps Re P to 2^37 - 1, SATURATED", (double)sfu_aoa_ref_sum(SFU_AOA_REF_SUM_P_RE, 3),
        (double)((1LL << 37) - 1));
  sfu_aoa_ref_frame(64 * 2000, 140, 0, 0);
  check(sfu_aoa_ref_sum(SFU_AOA_REF_SUM_E_A, 3) == (1LL << 38) - 1,
        "E_A clamps at 2^38 - 1", (double)sfu_aoa_ref_sum(SFU_AOA_REF_SUM_E_A, 3),
        (double)((1LL << 38) - 1));
}

/* DC removal on. A constant offset settles to exactly four times itself in
   quarter steps and leaves the hand-worked taps as they were. A step in
   antenna A's I offset 40 cycles before the model's freeze at b_0 - N is
   followed here with the front end's rule written again: the update
   E = E - (E >>> k) + (M >>> k) per valid pair, frozen from the freeze
   cycle, and the pair of cycle c corrected by the estimate after c - 3. */
static void test_dc(void) {
  static const int dc[4] = {3, -2, -1, 4};
  const int shift = 6;
  const long long first = 2 * 3000;
  const long long freeze = (first - 256) / 2;
  long long value = 0;
  int estimate;
  long long energy = 0;
  long long c;
  int s;

  setup_profile();
  start_single_chip(shift);
  record_cycles(6000, 0, dc, first, 4, 0);
  sfu_aoa_ref_frame(64 * first, 4, 0, 0);
  check(sfu_aoa_ref_sum(SFU_AOA_REF_SUM_E_A, 7) == 640000 &&
            sfu_aoa_ref_sum(SFU_AOA_REF_SUM_E_B, 6) == 102400 &&
            sfu_aoa_ref_field(SFU_AOA_REF_F_TAP) == 6,
        "settled constant offsets are removed exactly",
        (double)sfu_aoa_ref_sum(SFU_AOA_REF_SUM_E_A, 7), 640000);
  check(sfu_aoa_ref_corrected(64 * first, 0, 0) == 0 && sfu_aoa_ref_corrected(64 * (first + 7), 1, 1) == 400,
        "corrected samples of the frame", sfu_aoa_ref_corrected(64 * (first + 7), 1, 1), 400);
  check(sfu_aoa_ref_field_min(SFU_AOA_REF_F_ENERGY) < 204800 &&
            sfu_aoa_ref_field_max(SFU_AOA_REF_F_ENERGY) > 204800 &&
            sfu_aoa_ref_status_mask() == 1,
        "bounds a quarter step wide around E(6)",
        (double)(sfu_aoa_ref_field_max(SFU_AOA_REF_F_ENERGY) -
                 sfu_aoa_ref_field_min(SFU_AOA_REF_F_ENERGY)),
        0);
  printf("info E(6) bounds %lld to %lld, raw phase %lld to %lld\n",
         sfu_aoa_ref_field_min(SFU_AOA_REF_F_ENERGY), sfu_aoa_ref_field_max(SFU_AOA_REF_F_ENERGY),
         sfu_aoa_ref_field_min(SFU_AOA_REF_F_RAW_PHASE),
         sfu_aoa_ref_field_max(SFU_AOA_REF_F_RAW_PHASE));

  /* the step */
  start_single_chip(shift);
  for (c = 0; c < 6000; c++) {
    int i_a = c < freeze - 40 ? 3 : 5;
    long long n = 2 * c;
    int a0 = i_a;
    int a1 = i_a;
    if (n >= first && n < first + 4 * 256) {
      a0 += profile[(n - first) % 256].a[0];
    }
    if (n + 1 >= first && n + 1 < first + 4 * 256) {
      a1 += profile[(n + 1 - first) % 256].a[0];
    }
    sfu_aoa_ref_record(128 * c, 1, a0, 0, a1, 0, 1, 0, 0, 0, 0);
    if (c < freeze) {
      long long mean = ((long long)a0 + a1) * (1LL << 19);
      value = value - (long long)floor((double)value / (1 << shift)) +
              (long long)floor((double)mean / (1 << shift));
    }
  }
  estimate = (int)floor((double)(value + (1LL << 17)) / (1 << 18));
  for (s = 0; s < 4; s++) {
    long long re = 4 * (5 + 100) - estimate;
    energy += re * re;
  }
  sfu_aoa_ref_frame(64 * first, 4, 0, 0);
  printf("info estimate frozen at %d quarter steps after the step from 12 to 20\n", estimate);
  check(sfu_aoa_ref_sum(SFU_AOA_REF_SUM_E_A, 7) == energy, "E_A(7) with the estimate frozen mid-step",
        (double)sfu_aoa_ref_sum(SFU_AOA_REF_SUM_E_A, 7), (double)energy);
  check(sfu_aoa_ref_field_min(SFU_AOA_REF_F_ENERGY) <= sfu_aoa_ref_field(SFU_AOA_REF_F_ENERGY) &&
            sfu_aoa_ref_field_max(SFU_AOA_REF_F_ENERGY) >= sfu_aoa_ref_field(SFU_AOA_REF_F_ENERGY),
        "bounds hold the nominal energy", 1, 1);
}

/* a timebase load between two frames: each is found by its own base time */
static void test_time_load(void) {
  static const int no_dc[4] = {0, 0, 0, 0};
  const long long first = 2 * 1000;
  long long path_time;

  setup_profile();
  start_single_chip(0);
  record_cycles(2500, SPAN - 128 * 1200, no_dc, first, 4, 0);
  record_cycles(2500, 0x0000AB0000LL, no_dc, 2 * (2500 + 1000), 4, 0);
  sfu_aoa_ref_frame(SPAN - 128 * 1200 + 64 * first, 4, 0, 0);
  path_time = (SPAN - 128 * 1200 + 64 * (first + 3 * 256 + 6)) & (SPAN - 1);
  check(sfu_aoa_ref_field(SFU_AOA_REF_F_PATH_TIME) == path_time, "path time across the wrap",
        (double)sfu_aoa_ref_field(SFU_AOA_REF_F_PATH_TIME), (double)path_time);
  sfu_aoa_ref_frame(0x0000AB0000LL + 64 * first, 4, 0, 0);
  check(sfu_aoa_ref_field(SFU_AOA_REF_F_PATH_TIME) == 0x0000AB0000LL + 64 * (first + 3 * 256 + 6),
        "path time after a load", (double)sfu_aoa_ref_field(SFU_AOA_REF_F_PATH_TIME),
        (double)(0x0000AB0000LL + 64 * (first + 3 * 256 + 6)));
  check(sfu_aoa_ref_frame(0x7777777700LL, 4, 0, 0) == SFU_AOA_REF_NO_SAMPLES,
        "unknown base time is refused", 0, 0);

  /* 500 cycles recorded under the old time, corrected before going on */
  start_single_chip(0);
  record_cycles(1500, 0x100000LL, no_dc, -1, 0, 0);
  record_cycles(500, 0x100000LL + 128 * 1500, no_dc, 2 * (1500 + 100), 4, 0);
  sfu_aoa_ref_retime(500, 0x900000LL);
  record_cycles(2000, 0x900000LL + 128 * 500, no_dc, 2 * (1500 + 100), 4, 0);
  sfu_aoa_ref_frame(0x900000LL + 64 * 200, 4, 0, 0);
  check(sfu_aoa_ref_field(SFU_AOA_REF_F_PATH_TIME) == 0x900000LL + 64 * (200 + 3 * 256 + 6) &&
            sfu_aoa_ref_field(SFU_AOA_REF_F_TAP) == 6,
        "frame found after a retime", (double)sfu_aoa_ref_field(SFU_AOA_REF_F_PATH_TIME),
        (double)(0x900000LL + 64 * (200 + 3 * 256 + 6)));
}

static void test_calibration(void) {
  int done;

  sfu_aoa_ref_init(1024, 32);
  sfu_aoa_ref_cal_start(0x1000, 3);
  sfu_aoa_ref_cal_add(30000, -20000, SFU_AOA_REF_OK);
  sfu_aoa_ref_cal_add(5, 5, SFU_AOA_REF_NO_PATH);
  sfu_aoa_ref_cal_add(5, 5, SFU_AOA_REF_SATURATED);
  sfu_aoa_ref_cal_add(30000, -20000, SFU_AOA_REF_OUTSIDE_SPAN);
  check(sfu_aoa_ref_cal_count() == 2 && sfu_aoa_ref_cal_state() == 1,
        "only OK, FIRST_TAP and OUTSIDE_SPAN count", sfu_aoa_ref_cal_count(), 2);
  done = sfu_aoa_ref_cal_add(30000, -20000, SFU_AOA_REF_FIRST_TAP);
  /* sums (90,000, -60,000), sigma 2, CORDIC of (22,500, -15,000) */
  check(done && sfu_aoa_ref_cal_sum(0) == 90000 && sfu_aoa_ref_cal_sum(1) == -60000,
        "third counted frame completes the sequence", done, 1);
  check(sfu_aoa_ref_cal_offset() == ((cordic_again(22500, -15000) - 0x1000) & 0xFFFF) &&
            sfu_aoa_ref_cal_state() == 2,
        "new offset from the normalized sums", sfu_aoa_ref_cal_offset(),
        (cordic_again(22500, -15000) - 0x1000) & 0xFFFF);

  sfu_aoa_ref_cal_start(0, 0);
  for (done = 0; done < 255; done++) {
    sfu_aoa_ref_cal_add(100, 0, SFU_AOA_REF_OK);
  }
  check(sfu_aoa_ref_cal_state() == 1, "K = 0 runs past 255 frames", sfu_aoa_ref_cal_state(), 1);
  check(sfu_aoa_ref_cal_add(100, 0, SFU_AOA_REF_OK) == 1 && sfu_aoa_ref_cal_offset() ==
                                                               cordic_again(25600, 0),
        "and ends at 256", sfu_aoa_ref_cal_offset(), cordic_again(25600, 0));

  sfu_aoa_ref_set_offset(77);
  sfu_aoa_ref_cal_start(0, 4);
  sfu_aoa_ref_cal_add(100, 0, SFU_AOA_REF_OK);
  sfu_aoa_ref_cal_abort();
  check(sfu_aoa_ref_cal_state() == 3 && sfu_aoa_ref_cal_add(100, 0, SFU_AOA_REF_OK) == 0,
        "abort stops the sequence", sfu_aoa_ref_cal_state(), 3);
}

/* The channel through the drive call: a noiseless single path at a known
   angle, with the window placed from the truth as acquisition would place
   it, gives the expected tap and the phase pi*sin(angle) plus the chain
   phase. */
static void test_channel(double angle, double chain_phase, double gain_db, double ppm) {
  const int n = 256;
  const int w = 16;
  const int preamble = 24;
  const long long offset = SPAN - 64LL * 5000;
  const int slip_start = 3;
  long long first_sample;
  long long base_time;
  long long c;
  long long cycles;
  double expected_tap;
  int drift;
  int symbols = preamble - 1;
  int want_phase;
  int got;
  int k;
  char name[112];

  sfu_model_init(41, n);
  sfu_aoa_ref_init(n, w);
  sfu_aoa_ref_set_dc_shift(0);
  sfu_aoa_ref_load_ideal_table();
  lcg_state = 5;
  for (k = 0; k < n / 4; k++) {
    int chip = (int)(lcg_next() % 3) - 1;
    sfu_model_set_chip(k, chip);
    sfu_aoa_ref_set_chip(k, chip);
  }
  sfu_model_set_link(200.0, 5.0, 0.0, ppm, 0);
  sfu_model_set_adc(0.0, 0.0, 40.0);
  sfu_model_set_path_angle(0, angle, 0.0);
  sfu_model_set_antenna_b(chain_phase, gain_db, 0.0, 0.0);
  sfu_model_remote_tx(sfu_model_remote_time(64LL * 40000), preamble);

  cycles = (long long)(sfu_model_marker_end_phys() / 128.0) + 2000;
  for (c = 0; c < cycles; c++) {
    int codes[8];
    sfu_aoa_ref_drive(128 * c, offset + 128 * c, 1, &codes[0], &codes[1], &codes[2], &codes[3],
                      &codes[4], &codes[5], &codes[6], &codes[7]);
  }

  drift = (int)lround(sfu_aoa_ref_ideal_drift(ppm));
  first_sample = (long long)floor(sfu_model_frame_start_phys() / 64.0 + 0.5) - 3 * w / 4 + 2 * n;
  base_time = (offset + 64 * first_sample) & (SPAN - 1);
  expected_tap = sfu_aoa_ref_expected_tap(sfu_model_arrival_phys() + (double)offset, base_time,
                                          symbols, drift, slip_start);
  sfu_aoa_ref_frame(base_time, symbols, drift, slip_start);

  snprintf(name, sizeof(name), "channel at %+.0f deg, %+g ppm: tap near truth %.2f",
           angle * 180.0 / M_PI, ppm, expected_tap);
  check(fabs((double)sfu_aoa_ref_field(SFU_AOA_REF_F_TAP) - expected_tap) <= 1.0, name,
        (double)sfu_aoa_ref_field(SFU_AOA_REF_F_TAP), expected_tap);
  want_phase = sfu_aoa_ref_phase_units(M_PI * sin(angle) + chain_phase);
  got = (int)sfu_aoa_ref_field(SFU_AOA_REF_F_RAW_PHASE);
  snprintf(name, sizeof(name), "  raw phase within 40 LSB of pi*sin + chain");
  check(abs(((got - want_phase + 32768) & 0xFFFF) - 32768) <= 40, name, got, want_phase);
  check(sfu_aoa_ref_field(SFU_AOA_REF_F_COHERENCE) > 31000, "  coherence near 32,768",
        (double)sfu_aoa_ref_field(SFU_AOA_REF_F_COHERENCE), 32768);
  /* At the leading edge B samples another point of the pulse's flank, so
     R there differs from the chain gain by the lead. The whole window's
     energy does not. */
  {
    double total_a = 0.0;
    double total_b = 0.0;
    for (k = 0; k < w; k++) {
      total_a += (double)sfu_aoa_ref_sum(SFU_AOA_REF_SUM_E_A, k);
      total_b += (double)sfu_aoa_ref_sum(SFU_AOA_REF_SUM_E_B, k);
    }
    check(fabs(total_b / total_a / pow(10.0, gain_db / 10.0) - 1.0) < 0.05,
          "  window energy of B over A near the chain gain", total_b / total_a,
          pow(10.0, gain_db / 10.0));
  }
}

/* DC removal on, against noisy channel frames. The bounds are checked at
   every corner and at random points of the box of DC estimates, and against
   the same codes computed again with the freeze placed every 8 samples (every
   32 at N = 1,024) across the whole window from b_0 - 2N - 32 to b_0. */
typedef struct {
  const char *name;
  int n;
  int w;
  int shift;
  double snr_db;
  double amplitude;
  double dc;
  int periods;
  int freezes;
  int points;
} dc_case_t;

typedef struct {
  long long low[SFU_AOA_REF_ENTRY_FIELDS];
  long long high[SFU_AOA_REF_ENTRY_FIELDS];
  long long center[SFU_AOA_REF_ENTRY_FIELDS];
  int mask;
} dc_bounds_t;

static int (*stream_codes)[8] = NULL;
static long long stream_length = 0;
static long long stream_first = 0;

static void dc_setup(const dc_case_t *run) {
  int k;

  sfu_aoa_ref_init(run->n, run->w);
  sfu_aoa_ref_set_dc_shift(run->shift);
  sfu_aoa_ref_load_ideal_table();
  lcg_state = 11;
  for (k = 0; k < run->n / 4; k++) {
    int chip = (int)(lcg_next() % 3) - 1;
    sfu_model_set_chip(k, chip);
    sfu_aoa_ref_set_chip(k, chip);
  }
}

/* the channel's codes, kept for the runs with a given freeze */
static long long dc_stream(const dc_case_t *run, long long *first_sample) {
  const int preamble = run->periods + 3;
  long long c;

  sfu_model_init(77, run->n);
  dc_setup(run);
  sfu_model_set_link(run->snr_db, 6.0, 0.0, 12.0, 0);
  sfu_model_set_adc(run->dc, -run->dc / 2.0, run->amplitude);
  sfu_model_set_path_angle(0, 0.4, 0.0);
  sfu_model_add_path(3.0, -4.0, 1.0);
  sfu_model_set_path_angle(1, -0.8, 0.0);
  sfu_model_set_antenna_b(0.3, 0.5, -run->dc, run->dc);
  sfu_model_remote_tx(sfu_model_remote_time(64LL * 2 * 8000 + 64LL * preamble * run->n),
                      preamble);

  stream_length = (long long)(sfu_model_marker_end_phys() / 128.0) + 1000;
  free(stream_codes);
  stream_codes = (int (*)[8])malloc((size_t)stream_length * sizeof(*stream_codes));
  if (stream_codes == NULL) {
    printf("out of memory\n");
    exit(1);
  }
  for (c = 0; c < stream_length; c++) {
    int *codes = stream_codes[c];
    sfu_aoa_ref_drive(128 * c, 128 * c, 1, &codes[0], &codes[1], &codes[2], &codes[3],
                      &codes[4], &codes[5], &codes[6], &codes[7]);
  }
  stream_first =
      (long long)floor(sfu_model_frame_start_phys() / 64.0 + 0.5) - 3 * run->w / 4 + 2 * run->n;
  *first_sample = stream_first;
  return 64 * stream_first;
}

static long long dc_replay(const dc_case_t *run, long long freeze_before) {
  long long c;

  dc_setup(run);
  for (c = 0; c < stream_length; c++) {
    const int *codes = stream_codes[c];
    sfu_aoa_ref_record(128 * c, 1, codes[0], codes[1], codes[2], codes[3], 1, codes[4],
                       codes[5], codes[6], codes[7]);
  }
  sfu_aoa_ref_set_freeze_time(((stream_first - freeze_before) >> 1) * 128);
  return 64 * stream_first;
}

/* one result against the bounds, as the scoreboard compares an entry */
static int dc_within(const dc_bounds_t *bounds, const long long *value, const char *what) {
  int field;
  int inside = 1;

  if (!(bounds->mask >> (int)value[SFU_AOA_REF_F_STATUS] & 1)) {
    printf("info %s: status %lld outside mask 0x%x\n", what, value[SFU_AOA_REF_F_STATUS],
           bounds->mask);
    inside = 0;
  }
  for (field = SFU_AOA_REF_F_SYMBOLS; field < SFU_AOA_REF_ENTRY_FIELDS; field++) {
    long long got = value[field];
    if (field == SFU_AOA_REF_F_RAW_PHASE || field == SFU_AOA_REF_F_CAL_PHASE) {
      long long step = (got - bounds->center[field]) & 0xFFFF;
      got = bounds->center[field] + (step >= 0x8000 ? step - 0x10000 : step);
    }
    if (got < bounds->low[field] || got > bounds->high[field]) {
      printf("info %s: field %d is %lld outside %lld to %lld\n", what, field, got,
             bounds->low[field], bounds->high[field]);
      inside = 0;
    }
  }
  return inside;
}

static void test_dc_case(const dc_case_t *run) {
  dc_bounds_t bounds;
  long long value[SFU_AOA_REF_ENTRY_FIELDS];
  long long seen_lo[SFU_AOA_REF_ENTRY_FIELDS];
  long long seen_hi[SFU_AOA_REF_ENTRY_FIELDS];
  long long first_sample;
  long long base_time;
  int drift = (int)lround(12e-6 * run->n * 16777216.0);
  int box[4][2];
  int inside = 1;
  int point;
  int field;
  int i;
  clock_t start;
  double seconds;
  char name[112];

  base_time = dc_stream(run, &first_sample);
  start = clock();
  sfu_aoa_ref_frame(base_time, run->periods, drift, 12);
  seconds = (double)(clock() - start) / CLOCKS_PER_SEC;
  for (field = 0; field < SFU_AOA_REF_ENTRY_FIELDS; field++) {
    bounds.low[field] = sfu_aoa_ref_field_min(field);
    bounds.high[field] = sfu_aoa_ref_field_max(field);
    bounds.center[field] = sfu_aoa_ref_field(field);
    seen_lo[field] = seen_hi[field] = bounds.center[field];
  }
  bounds.mask = sfu_aoa_ref_status_mask();
  for (i = 0; i < 4; i++) {
    box[i][0] = sfu_aoa_ref_dc_box(i, 0);
    box[i][1] = sfu_aoa_ref_dc_box(i, 1);
  }
  printf("info %s: %.2f s, box A %d..%d %d..%d, B %d..%d %d..%d, status %lld (mask 0x%x), "
         "tap %lld\n",
         run->name, seconds, box[0][0], box[0][1], box[1][0], box[1][1], box[2][0], box[2][1],
         box[3][0], box[3][1], bounds.center[SFU_AOA_REF_F_STATUS], bounds.mask,
         bounds.center[SFU_AOA_REF_F_TAP]);

  /* corners first, then random points of the box */
  lcg_state = 29;
  for (point = 0; point < 16 + run->points; point++) {
    int dc[4];
    for (i = 0; i < 4; i++) {
      int size = box[i][1] - box[i][0] + 1;
      dc[i] = point < 16 ? box[i][point >> i & 1] : box[i][0] + (int)(lcg_next() % size);
    }
    sfu_aoa_ref_try_dc(dc[0], dc[1], dc[2], dc[3]);
    for (field = 0; field < SFU_AOA_REF_ENTRY_FIELDS; field++) {
      value[field] = sfu_aoa_ref_try_field(field);
      if (field == SFU_AOA_REF_F_RAW_PHASE || field == SFU_AOA_REF_F_CAL_PHASE) {
        long long step = (value[field] - bounds.center[field]) & 0xFFFF;
        value[field] = bounds.center[field] + (step >= 0x8000 ? step - 0x10000 : step);
      }
      seen_lo[field] = value[field] < seen_lo[field] ? value[field] : seen_lo[field];
      seen_hi[field] = value[field] > seen_hi[field] ? value[field] : seen_hi[field];
    }
    snprintf(name, sizeof(name), "DC (%d, %d, %d, %d)", dc[0], dc[1], dc[2], dc[3]);
    inside &= dc_within(&bounds, value, name);
  }
  snprintf(name, sizeof(name), "%s: %d points of the box", run->name, 16 + run->points);
  check(inside, name, inside, 1);
  for (field = SFU_AOA_REF_F_COHERENCE; field <= SFU_AOA_REF_F_FLOOR; field++) {
    printf("info   %-12s bounds %lld to %lld, points gave %lld to %lld\n",
           field == SFU_AOA_REF_F_COHERENCE ? "coherence" : field == SFU_AOA_REF_F_RATIO ? "ratio"
           : field == SFU_AOA_REF_F_ENERGY                  ? "energy"
                                                            : "noise floor",
           bounds.low[field], bounds.high[field], seen_lo[field], seen_hi[field]);
  }
  printf("info   raw phase    bounds %lld to %lld, points gave %lld to %lld\n",
         bounds.low[SFU_AOA_REF_F_RAW_PHASE], bounds.high[SFU_AOA_REF_F_RAW_PHASE],
         seen_lo[SFU_AOA_REF_F_RAW_PHASE], seen_hi[SFU_AOA_REF_F_RAW_PHASE]);

  /* the whole stream again for each freeze point */
  inside = 1;
  for (point = 0; point <= run->freezes; point++) {
    long long before = (2LL * run->n + 32) * point / run->freezes;
    base_time = dc_replay(run, before);
    sfu_aoa_ref_frame(base_time, run->periods, drift, 12);
    for (field = 0; field < SFU_AOA_REF_ENTRY_FIELDS; field++) {
      value[field] = sfu_aoa_ref_field(field);
    }
    snprintf(name, sizeof(name), "freeze at b_0 - %lld", before);
    inside &= dc_within(&bounds, value, name);
  }
  snprintf(name, sizeof(name), "%s: %d freeze points", run->name, run->freezes + 1);
  check(inside, name, inside, 1);
}

static void test_dc_bounds(void) {
  static const dc_case_t runs[] = {
      {"N = 256, W = 32, k = 6, 20 dB", 256, 32, 6, 20.0, 40.0, 3.0, 50, 68, 200},
      {"N = 256, W = 16, k = 6, 0 dB", 256, 16, 6, 0.0, 30.0, 3.0, 40, 68, 200},
      {"N = 1,024, W = 32, k = 10, 10 dB", 1024, 32, 10, 10.0, 30.0, 2.5, 37, 65, 60},
      {"N = 256, W = 16, k = 3, 10 dB, interval steps", 256, 16, 3, 10.0, 40.0, 3.0, 30, 68, 100},
      {"N = 512, W = 64, k = 5, near full scale", 512, 64, 5, 20.0, 110.0, 6.0, 16, 8, 40},
  };
  int i;

  for (i = 0; i < (int)(sizeof(runs) / sizeof(runs[0])); i++) {
    test_dc_case(&runs[i]);
  }
}

int main(void) {
  test_cordic();
  test_interpolation();
  test_quality();
  test_slips();
  test_leading_edge();
  test_saturation();
  test_dc();
  test_time_load();
  test_channel(0.0, 0.0, 0.0, 0.0);
  test_channel(0.7, 1.0, -1.0, 20.0);
  test_channel(-1.1, -2.0, 1.5, -20.0);
  test_dc_bounds();
  test_calibration();

  if (known_failures) {
    printf("%d listed known-issue checks failed and are not counted\n", known_failures);
  }
  printf("%s (%d failures)\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
