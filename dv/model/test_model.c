/* Reference model self-test */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "vol_model.h"

static int passed;
static int failed;

static void check(int ok, const char *what)
{
  if (ok) {
    passed++;
  } else {
    failed++;
    printf("  FAIL: %s\n", what);
  }
}

/* Job builder */

#define CH_BASE 0x10000ull
#define GRP_BASE 0x80000ull
#define Y_BASE 0x100000ull
#define LA_BASE 0x400000ull
#define LLR_BASE 0x800000ull
#define STATUS_BASE 0xC00000ull

typedef struct {
  uint32_t tag;
  int nt;
  int nr;
  int mod;
  int mode;
  int density;
  int apriori;
  int nsc;
  int nsym;
  int llr_scale;
  uint32_t pivot_floor;
  uint32_t n0_floor;
  uint32_t clip_level;
  uint32_t clip_shift;
  uint64_t status_addr;
} job_args_t;

static void default_args(job_args_t *a)
{
  memset(a, 0, sizeof(*a));
  a->tag = 0x1234;
  a->nt = 1;
  a->nr = 2;
  a->nsc = 12;
  a->nsym = 1;
  a->llr_scale = 16;
  a->n0_floor = 1;
  a->clip_level = 0x7FFF;
  a->clip_shift = 1;
  a->status_addr = STATUS_BASE;
}

static uint32_t shape_word(const job_args_t *a)
{
  return (uint32_t)a->nt | ((uint32_t)a->nr << 4) | ((uint32_t)a->mod << 8) | ((uint32_t)a->mode << 12) |
         ((uint32_t)a->density << 16) | ((uint32_t)a->apriori << 20);
}

static uint32_t size_word(const job_args_t *a)
{
  return (uint32_t)a->nsc | ((uint32_t)a->nsym << 16);
}

static int run_job(const job_args_t *a)
{
  return vol_model_job(a->tag, shape_word(a), 0, size_word(a), (uint32_t)a->llr_scale, CH_BASE, GRP_BASE, Y_BASE,
                       LA_BASE, LLR_BASE, a->status_addr, a->pivot_floor, a->n0_floor, 0x400, a->clip_level,
                       a->clip_shift, 0);
}

static void wr16(uint64_t addr, int v)
{
  vol_mem_wr(addr, (uint8_t)(v & 0xFF));
  vol_mem_wr(addr + 1, (uint8_t)((v >> 8) & 0xFF));
}

static void wr_cplx(uint64_t addr, int re, int im)
{
  wr16(addr, re);
  wr16(addr + 2, im);
}

/* Group record with one covariance value on every antenna and zero exponents except e_r */
static void put_group(int group, int cov, int e_h, int e_r)
{
  uint64_t base = GRP_BASE + (uint64_t)group * 64;
  int r;
  for (r = 0; r < 4; r++) {
    wr16(base + 2 * r, cov);
  }
  vol_mem_wr(base + 32, (uint8_t)(e_h | (e_r << 4)));
}

static int entry_bytes(const job_args_t *a)
{
  return a->nr * a->nt <= 8 ? 32 : 64;
}

static int8_t exp_llr(const job_args_t *a, int sym, int sc, int layer, int bit)
{
  int q = vol_bits(a->mod);
  return (int8_t)vol_exp_rd(LLR_BASE + ((uint64_t)sym * a->nsc + sc) * a->nt * q + layer * q + bit);
}

/* Arithmetic */

static void test_isq(void)
{
  int64_t prev = 1 << 30;
  int64_t mant;
  int64_t y;
  int k;
  int monotone = 1;
  int accurate = 1;
  int64_t m;
  int i;

  printf("isq table and interpolation\n");
  check(vol_isq_table(32) == 65536, "T[32] = 65536");
  check(vol_isq_table(128) == 32768, "T[128] = 32768");
  check(vol_isq_table(64) == 46341, "T[64] = round(2^16 / sqrt(2))");
  for (i = 32; i < 128; i++) {
    if (vol_isq_table(i + 1) >= vol_isq_table(i)) {
      monotone = 0;
    }
  }
  check(monotone, "table strictly decreasing");

  monotone = 1;
  for (m = 1 << 14; m < 1 << 16; m++) {
    double exact = 65536.0 / sqrt(m / 16384.0);
    vol_isq((uint64_t)m, 14, &y, &k);
    if (k != 0 || y > prev) {
      monotone = 0;
    }
    if (fabs(y - exact) > exact * 1.2e-4 + 1.0) {
      accurate = 0;
    }
    prev = y;
  }
  check(monotone, "isq non-increasing over every mantissa");
  check(accurate, "isq within 1.2e-4 of 1/sqrt");

  printf("tofloat\n");
  vol_tofloat(1, 8, &mant, &k);
  check(mant == 16384 && k == -4, "tofloat(1, 8) = (2^14, -4)");
  vol_tofloat(1 << 14, 14, &mant, &k);
  check(mant == 16384 && k == 0, "tofloat(2^14, 14) = (2^14, 0)");
  vol_tofloat(4 << 14, 14, &mant, &k);
  check(mant == 16384 && k == 1, "tofloat(2^16, 14) = (2^14, 1)");
  vol_tofloat(3, 10, &mant, &k);
  check(mant == 49152 && k == -5, "tofloat(3, 10) = (49152, -5)");
  vol_tofloat(0x12345678, 0, &mant, &k);
  check(mant == (0x12345678 >> 14) && k == 14, "tofloat truncates");
  vol_tofloat(5, 0, &mant, &k);
  check(mant == 20480 && k == 1, "tofloat(5, 0) = (20480, 1)");

  printf("rounding helpers\n");
  check(vol_rnd(3, 1) == 2 && vol_rnd(-3, 1) == -1 && vol_rnd(-5, 2) == -1, "rnd rounds halves up");
  check(vol_rnd(5, -2) == 20, "rnd shifts left for k <= 0");
  check(vol_sat(1 << 20, 16) == 32767 && vol_sat(-(1 << 20), 16) == -32768, "sat");
  check(vol_usat(-4, 8) == 0 && vol_usat(300, 8) == 255, "usat");
  check(vol_asr(-1, 4) == -1 && vol_asr(-16, 4) == -1 && vol_asr(-17, 4) == -2, "asr floors");
}

static void test_mapping(void)
{
  int mod;
  printf("constellation labels\n");
  for (mod = 0; mod < 4; mod++) {
    int levels = vol_levels(mod);
    int seen[16] = {0};
    int ok = 1;
    int j;
    for (j = 0; j < levels; j++) {
      int level = vol_axis_level(mod, (unsigned)j);
      if (level < 0 || level >= levels || seen[level]) {
        ok = 0;
      } else {
        seen[level] = 1;
      }
      if (vol_level_bits(mod, level) != (unsigned)j) {
        ok = 0;
      }
    }
    /* Gray order: adjacent levels differ in one bit */
    for (j = 0; j + 1 < levels; j++) {
      unsigned x = vol_level_bits(mod, j) ^ vol_level_bits(mod, j + 1);
      if (x == 0 || (x & (x - 1)) != 0) {
        ok = 0;
      }
    }
    check(ok, "axis levels are a Gray bijection");
  }
  {
    int a_i;
    int a_q;
    vol_map(1, 0, &a_i, &a_q);
    check(a_i == 1 && a_q == 1, "16-QAM label 0 maps to (1, 1)");
    vol_map(1, 0xF, &a_i, &a_q);
    check(a_i == -3 && a_q == -3, "16-QAM label 15 maps to (-3, -3)");
    vol_map(3, 0xAA, &a_i, &a_q);
    check(a_i == -15 && a_q == 5, "256-QAM label 0xAA maps to (-15, 5)");
  }
}

/* Noise-free outer points */

static int outer_point_case(int mod, int nt, double snr, int llr_scale, int corner)
{
  job_args_t a;
  int levels = vol_levels(mod);
  int q = vol_bits(mod);
  double cq = 1.0 / sqrt(2.0 * (levels * levels - 1) / 3.0);
  const double amp = 4096.0;
  int labels[2];
  int ok = 1;
  int r;
  int l;
  int e_r = 6;
  double n0 = amp * amp / snr;
  int cov = (int)floor(n0 / 64.0 + 0.5);

  default_args(&a);
  a.mod = mod;
  a.nt = nt;
  a.nr = nt == 1 ? 2 : 4;
  a.llr_scale = llr_scale;
  vol_mem_clear();
  vol_exp_clear();
  put_group(0, cov, 0, e_r);

  /* Send one outer corner on layer 0 and the next corner on layer 1 */
  for (l = 0; l < 2; l++) {
    int c = (corner + l) & 3;
    labels[l] = ((1 << q) - 1) & ~((c & 1) << (q - 1)) & ~(((c >> 1) & 1) << (q - 2));
  }
  for (l = 0; l < nt; l++) {
    int a_i;
    int a_q;
    vol_map(mod, (unsigned)labels[l], &a_i, &a_q);
    if (abs(a_i) != levels - 1 || abs(a_q) != levels - 1) {
      ok = 0;
    }
  }

  for (r = 0; r < a.nr; r++) {
    double y_re = 0.0;
    double y_im = 0.0;
    int sc;
    for (l = 0; l < nt; l++) {
      double h_re = (r == l) ? amp : 0.0;
      int a_i;
      int a_q;
      vol_map(mod, (unsigned)labels[l], &a_i, &a_q);
      for (sc = 0; sc < 12; sc++) {
        wr_cplx(CH_BASE + (uint64_t)sc * entry_bytes(&a) + (uint64_t)(l * a.nr + r) * 4, (int)h_re, 0);
      }
      y_re += h_re * cq * a_i;
      y_im += h_re * cq * a_q;
    }
    for (sc = 0; sc < 12; sc++) {
      wr_cplx(Y_BASE + ((uint64_t)sc * a.nr + r) * 4, (int)floor(y_re + 0.5), (int)floor(y_im + 0.5));
    }
  }

  if (run_job(&a) != VOL_STATUS_OK) {
    return 0;
  }
  for (l = 0; l < nt; l++) {
    int b;
    for (b = 0; b < q; b++) {
      int bit = (labels[l] >> (q - 1 - b)) & 1;
      int8_t x = exp_llr(&a, 0, 5, l, b);
      if ((bit && x >= 0) || (!bit && x <= 0)) {
        ok = 0;
      }
    }
  }
  return ok;
}

static void test_outer_points(void)
{
  static const char *names[4] = {"QPSK", "16-QAM", "64-QAM", "256-QAM"};
  int mod;
  char what[96];

  printf("noise-free outer points\n");
  for (mod = 0; mod < 4; mod++) {
    int corner;
    for (corner = 0; corner < 4; corner++) {
      snprintf(what, sizeof(what), "%s NT=1 corner %d, SNR 10 dB per unit energy", names[mod], corner);
      check(outer_point_case(mod, 1, 10.0, 255, corner), what);
      snprintf(what, sizeof(what), "%s NT=1 corner %d, SNR 40 dB", names[mod], corner);
      check(outer_point_case(mod, 1, 1e4, 16, corner), what);
      snprintf(what, sizeof(what), "%s NT=2 corner %d, SNR 30 dB", names[mod], corner);
      check(outer_point_case(mod, 2, 1e3, 16, corner), what);
    }
  }
}

/* Descriptor checks */

static void test_descriptor(void)
{
  static const struct {
    int field;
    uint32_t tag;
    uint32_t shape;
    uint32_t trellis;
    uint32_t size;
    uint32_t scale;
    uint64_t addr_or;
    int addr_index;
  } cases[] = {
      {1, 0, 0x0020, 0, 0x1000C, 16, 0, -1},
      {1, 0, 0x0025, 0, 0x1000C, 16, 0, -1},
      {2, 0, 0x0011, 0, 0x1000C, 16, 0, -1},
      {2, 0, 0x0051, 0, 0x1000C, 16, 0, -1},
      {3, 0, 0x3021, 0, 0x1000C, 16, 0, -1},
      {4, 0, 0x30021, 0, 0x1000C, 16, 0, -1},
      {5, 0, 0x1021, 0x0103, 0x1000C, 16, 0, -1},
      {5, 0, 0x1021, 0x0100, 0x1000C, 16, 0, -1},
      {5, 0, 0x1021, 0x0108, 0x1000C, 16, 0, -1},
      {6, 0, 0x1021, 0x0004, 0x1000C, 16, 0, -1},
      {6, 0, 0x1121, 0x0504, 0x1000C, 16, 0, -1},
      {7, 0, 0x0021, 0, 0x10000, 16, 0, -1},
      {7, 0, 0x0021, 0, 0x1000D, 16, 0, -1},
      {7, 0, 0x0021, 0, 0x10CD8, 16, 0, -1},
      {8, 0, 0x0021, 0, 0x0000C, 16, 0, -1},
      {8, 0, 0x0021, 0, 0xF000C, 16, 0, -1},
      {9, 0, 0x0021, 0, 0x1000C, 0, 0, -1},
      {10, 0, 0x0021, 0, 0x1000C, 16, 4, 0},
      {11, 0, 0x0021, 0, 0x1000C, 16, 8, 1},
      {12, 0, 0x0021, 0, 0x1000C, 16, 16, 2},
      {13, 0, 0x100021, 0, 0x1000C, 16, 1, 3},
      {0, 0, 0x0021, 0, 0x1000C, 16, 1, 3},
      {14, 0, 0x0021, 0, 0x1000C, 16, 2, 4},
      {15, 0, 0x0021, 0, 0x1000C, 16, 31, 5},
      {16, 0x10000, 0x0021, 0, 0x1000C, 16, 0, -1},
      {16, 0, 0x0821, 0, 0x1000C, 16, 0, -1},
      {16, 0, 0x400021, 0, 0x1000C, 16, 0, -1},
      {16, 0, 0x0021, 0x2000, 0x1000C, 16, 0, -1},
      {16, 0, 0x0021, 0, 0x1100C, 16, 0, -1},
      {16, 0, 0x0021, 0, 0x1000C, 0x110, 0, -1},
      {17, 0, 0x0023, 0, 0x1000C, 16, 0, -1},
      {18, 0, 0x0043, 0, 0x1000C, 16, 0, -1},
      {17, 0, 0x0024, 0, 0x1000C, 16, 0, -1},
      {1, 0x10000, 0x3030, 0, 0, 0, 3, 0},
      {0, 0, 0x1143, 0x0404, 0x1000C, 16, 0, -1},
      {0, 0, 0x2044, 0, 0x1000C, 16, 0, -1},
  };
  unsigned i;
  char what[96];

  printf("descriptor checks\n");
  for (i = 0; i < sizeof(cases) / sizeof(cases[0]); i++) {
    uint64_t addr[6] = {CH_BASE, GRP_BASE, Y_BASE, LA_BASE, LLR_BASE, STATUS_BASE};
    vol_job_t job;
    int field;
    if (cases[i].addr_index >= 0) {
      addr[cases[i].addr_index] |= cases[i].addr_or;
    }
    vol_decode_job(cases[i].tag, cases[i].shape, cases[i].trellis, cases[i].size, cases[i].scale, addr[0], addr[1],
                   addr[2], addr[3], addr[4], addr[5], &job);
    field = vol_check_job(&job);
    snprintf(what, sizeof(what), "case %u reports field %d (got %d)", i, cases[i].field, field);
    check(field == cases[i].field, what);
  }

  /* Status record of a malformed job and nothing else */
  {
    job_args_t a;
    int code;
    int none = 1;
    int b;
    default_args(&a);
    a.tag = 0xBEEF;
    a.nt = 3;
    a.nr = 4;
    vol_mem_clear();
    vol_exp_clear();
    code = run_job(&a);
    check(code == VOL_STATUS_MALFORMED && vol_model_last_field() == 18, "exact NT=3 ends MALFORMED field 18");
    check(vol_exp_rd(STATUS_BASE) == 0xEF && vol_exp_rd(STATUS_BASE + 1) == 0xBE, "status record tag");
    check(vol_exp_rd(STATUS_BASE + 2) == 1 && vol_exp_rd(STATUS_BASE + 3) == 18, "status record code and field");
    check(vol_exp_rd(STATUS_BASE + 20) == 0xFF && vol_exp_rd(STATUS_BASE + 22) == 0xFF &&
              vol_exp_rd(STATUS_BASE + 23) == 0,
          "malformed job reports no worst pivot");
    check(vol_exp_rd(STATUS_BASE + 24) == -1 && vol_exp_rd(STATUS_BASE + 28) == 0, "cycle count left out");
    for (b = 0; b < 256; b++) {
      if (vol_exp_rd(LLR_BASE + b) != -1) {
        none = 0;
      }
    }
    check(none, "malformed job writes no LLR");

    vol_exp_clear();
    a.status_addr = STATUS_BASE + 8;
    code = run_job(&a);
    check(code == VOL_STATUS_MALFORMED && vol_model_last_field() == 15, "misaligned STATUS_ADDR reports field 15");
    none = 1;
    for (b = 0; b < 64; b++) {
      if (vol_exp_rd(STATUS_BASE + b) != -1) {
        none = 0;
      }
    }
    check(none, "misaligned STATUS_ADDR writes no status record");

    a.status_addr = STATUS_BASE;
    a.nt = 2;
    a.mode = VOL_MODE_LINEAR;
    check(run_job(&a) == VOL_MODEL_UNSUPPORTED, "linear mode is reported as not supported");
  }
}

/* Robustness paths */

static void test_events(void)
{
  job_args_t a;
  int r;
  int sc;
  int zero_ok = 1;
  int live_ok = 1;

  printf("clip, clamp and pivot floor\n");
  default_args(&a);
  a.nt = 2;
  a.nr = 2;
  a.mod = 1;
  a.pivot_floor = 2 * 256;
  a.clip_level = 1600;
  a.n0_floor = 0x10000;
  vol_mem_clear();
  vol_exp_clear();

  /* Zero covariance and a zero second channel column */
  put_group(0, 0, 0, 0);
  for (sc = 0; sc < 12; sc++) {
    wr_cplx(CH_BASE + (uint64_t)sc * 32 + 0, 3000, 500);
    wr_cplx(CH_BASE + (uint64_t)sc * 32 + 4, -800, 2500);
    for (r = 0; r < 2; r++) {
      wr_cplx(Y_BASE + ((uint64_t)sc * 2 + r) * 4, sc == 3 ? 1600 : 1500, -900);
    }
  }
  check(run_job(&a) == VOL_STATUS_OK, "job runs");
  check(vol_model_last_count(VOL_COUNT_CLAMPS) == 1, "one clamped group");
  check(vol_model_last_count(VOL_COUNT_CLIPS) == 1, "one clipped RE");
  check(vol_model_last_count(VOL_COUNT_FLOORS) == 12, "twelve floored estimate layers");
  check(vol_model_last_count(VOL_COUNT_ERASURES) == 12, "twelve erased RE layers");
  check(vol_model_last_count(VOL_COUNT_WORST_PIVOT) >= 240 && vol_model_last_count(VOL_COUNT_WORST_PIVOT) <= 256,
        "worst pivot is about 1.0");
  check(vol_exp_rd(STATUS_BASE + 4) == 0x0F, "event flags clip, clamp, floor and erase");
  for (sc = 0; sc < 12; sc++) {
    int b;
    for (b = 0; b < 4; b++) {
      if (exp_llr(&a, 0, sc, 1, b) != 0) {
        zero_ok = 0;
      }
      if (exp_llr(&a, 0, sc, 0, b) == 0) {
        live_ok = 0;
      }
    }
  }
  check(zero_ok, "erased layer LLRs are zero");
  check(live_ok, "other layer keeps its LLRs");
}

/* Slice thresholds */

static void test_slice(void)
{
  static const int64_t no_prior[VOL_MAX_LEVELS] = {0};
  int mid_ok = 1;
  int min_ok = 1;
  int mod;
  int n;
  int j;

  printf("slice thresholds\n");
  srand(3);
  for (mod = 0; mod < 4; mod++) {
    int levels = vol_levels(mod);
    int64_t th[VOL_MAX_LEVELS];
    int64_t wc;

    /* Check the midpoints without a priori input */
    for (wc = 1; wc < ((int64_t)1 << 34); wc = wc * 3 + 1) {
      int64_t yc;
      int kc;
      vol_isq((uint64_t)wc, 10, &yc, &kc);
      vol_slice_axis(mod, vol_rnd(yc * yc, 16), kc, no_prior, th);
      for (j = 1; j < levels; j++) {
        if (th[j] != (int64_t)(2 * j - levels) * 1024) {
          mid_ok = 0;
        }
      }
    }

    /* Compare the level taken with the least cost in double precision */
    for (n = 0; n < 20000; n++) {
      int64_t prior[VOL_MAX_LEVELS];
      int64_t yc;
      int kc;
      double w;
      double best = 1e300;
      double taken;
      int64_t z;
      int level;

      wc = 1 + (int64_t)rand() % (1 << (rand() % 20 + 1));
      vol_isq((uint64_t)wc, 10, &yc, &kc);
      w = 1.0 / ldexp((double)vol_rnd(yc * yc, 16), -16 - 2 * kc);
      for (j = 0; j < VOL_MAX_LEVELS; j++) {
        prior[j] = rand() % 3 ? (int64_t)(rand() % (1 << (rand() % 16 + 1))) : 0;
      }
      vol_slice_axis(mod, vol_rnd(yc * yc, 16), kc, prior, th);
      z = (int64_t)(rand() % (2 * levels * 1024 + 1)) - levels * 1024;
      level = vol_slice_level(mod, th, z);
      for (j = 0; j < levels; j++) {
        double e = 2 * j - (levels - 1) - z / 1024.0;
        double cost = w * e * e + prior[j] / 16.0;
        best = cost < best ? cost : best;
      }
      taken = w * pow(2 * level - (levels - 1) - z / 1024.0, 2) + prior[level] / 16.0;

      /* Allow the rounding of Q_j and of the 1/k factors, about 2^-10 in z */
      if (taken > best + w * 4.0 * levels / 1024.0 + 1.0 / 16) {
        min_ok = 0;
      }
    }
  }
  check(mid_ok, "thresholds without a priori input are the midpoints");
  check(min_ok, "slice takes the least cost over the sliced layer");
}

/* Fixed-point path against the double path */

static double gauss(void)
{
  double u1 = (rand() + 1.0) / (RAND_MAX + 2.0);
  double u2 = (rand() + 1.0) / (RAND_MAX + 2.0);
  return sqrt(-2.0 * log(u1)) * cos(2.0 * 3.14159265358979 * u2);
}

static void test_float_agreement(void)
{
  job_args_t a;
  int mod;
  char what[96];

  printf("fixed-point against double precision\n");
  srand(7);
  for (mod = 0; mod < 8; mod++) {
    int nt;
    int prior = mod >> 2;
    for (nt = 1; nt <= 2; nt++) {
      int levels = vol_levels(mod & 3);
      int q = vol_bits(mod & 3);
      double cq = 1.0 / sqrt(2.0 * (levels * levels - 1) / 3.0);
      const double amp = 2048.0;
      double n0 = amp * amp * 0.02;
      long total = 0;
      long far = 0;
      int sc;
      int sym;
      int r;
      int l;
      int i;

      default_args(&a);
      a.mod = mod & 3;
      a.apriori = prior;
      a.nt = nt;
      a.nr = 4;
      a.nsc = 48;
      a.nsym = 2;
      a.llr_scale = 32;
      vol_mem_clear();
      vol_exp_clear();
      vol_expf_clear();
      put_group(0, (int)(n0 / 64.0), 0, 6);
      vol_mem_wr(GRP_BASE + 33, 0);
      for (i = 0; prior && i < a.nsc * a.nsym * nt * q; i++) {
        vol_mem_wr(LA_BASE + i, (uint8_t)(rand() % 121 - 60));
      }

      for (sc = 0; sc < a.nsc; sc++) {
        double h[4][2][2];
        for (r = 0; r < 4; r++) {
          for (l = 0; l < nt; l++) {
            h[r][l][0] = gauss() * amp / sqrt(2.0);
            h[r][l][1] = gauss() * amp / sqrt(2.0);
            wr_cplx(CH_BASE + (uint64_t)sc * 32 + (uint64_t)(l * 4 + r) * 4, (int)h[r][l][0], (int)h[r][l][1]);
          }
        }
        for (sym = 0; sym < a.nsym; sym++) {
          int a_i[2];
          int a_q[2];
          for (l = 0; l < nt; l++) {
            vol_map(mod & 3, (unsigned)(rand() % (1 << q)), &a_i[l], &a_q[l]);
          }
          for (r = 0; r < 4; r++) {
            double y_re = gauss() * sqrt(n0 / 2.0);
            double y_im = gauss() * sqrt(n0 / 2.0);
            for (l = 0; l < nt; l++) {
              double hr = (int)h[r][l][0];
              double hi = (int)h[r][l][1];
              y_re += cq * (hr * a_i[l] - hi * a_q[l]);
              y_im += cq * (hr * a_q[l] + hi * a_i[l]);
            }
            wr_cplx(Y_BASE + (((uint64_t)sym * a.nsc + sc) * 4 + r) * 4, (int)floor(y_re + 0.5),
                    (int)floor(y_im + 0.5));
          }
        }
      }

      run_job(&a);
      vol_model_job_float(a.tag, shape_word(&a), 0, size_word(&a), (uint32_t)a.llr_scale, CH_BASE, GRP_BASE, Y_BASE,
                          LA_BASE, LLR_BASE, a.status_addr, a.pivot_floor, a.n0_floor, 0x400, a.clip_level,
                          a.clip_shift, 0);
      for (i = 0; i < a.nsc * a.nsym * nt * q; i++) {
        int fixed = (int8_t)vol_exp_rd(LLR_BASE + i);
        double x = vol_expf_rd(LLR_BASE + i);
        double ref = x > 127.0 ? 127.0 : (x < -127.0 ? -127.0 : x);
        total++;
        if (fabs(fixed - ref) > 2.0) {
          far++;
        }
      }
      snprintf(what, sizeof(what), "mod %d NT=%d a priori %d: %ld of %ld LLRs off by more than 2", mod & 3, nt,
               prior, far, total);
      /* Allow 4% with a priori input at NT = 2, because a prior can pull the best path of a bit far from y,
         where the rounding of the scaled channel (S11.7) moves the metric by more than an LLR unit */
      check(far * (prior && nt == 2 ? 25 : 100) <= total, what);
      printf("  mod %d NT=%d a priori %d: %ld of %ld LLRs off the double path by more than 2\n", mod & 3, nt, prior,
             far, total);
    }
  }
}

int main(void)
{
  test_isq();
  test_mapping();
  test_outer_points();
  test_descriptor();
  test_events();
  test_slice();
  test_float_agreement();
  printf("test_model: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
