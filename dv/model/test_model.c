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

/* Run a job with the given search shape and purge flag, returns the status code */
static int run_search_job(const job_args_t *a, int u, int p, int purge_en)
{
  return vol_model_job(a->tag, shape_word(a) | ((uint32_t)purge_en << 21), (uint32_t)u | ((uint32_t)p << 8),
                       size_word(a), (uint32_t)a->llr_scale, CH_BASE, GRP_BASE, Y_BASE, LA_BASE, LLR_BASE,
                       a->status_addr, a->pivot_floor, a->n0_floor, 0x400, a->clip_level, a->clip_shift, 0);
}

static int run_job(const job_args_t *a)
{
  return run_search_job(a, 0, 0, 0);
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

/* Little-endian field of the expected status record */
static long long status_word(int offset, int bytes)
{
  long long v = 0;
  int i;
  for (i = bytes - 1; i >= 0; i--) {
    v = (v << 8) | vol_exp_rd(STATUS_BASE + (uint64_t)(offset + i));
  }
  return v;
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
  check(vol_isq_table(128) == 65536, "T[128] = 65536");
  check(vol_isq_table(512) == 32768, "T[512] = 32768");
  check(vol_isq_table(256) == 46341, "T[256] = round(2^16 / sqrt(2))");
  check(vol_isq_table(127) == 0 && vol_isq_table(513) == 0, "T is 0 outside 128 .. 512");
  for (i = 128; i < 512; i++) {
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
    if (fabs(y - exact) > exact * 6e-6 + 1.5) {
      accurate = 0;
    }
    prev = y;
  }
  check(monotone, "isq non-increasing over every mantissa");
  check(accurate, "isq within 6e-6 of 1/sqrt plus 1.5 LSB of table and interpolation rounding");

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

/* Inverse pivots of the factor */

static void test_factor_isq(void)
{
  vol_grp_const_t gc;
  vol_cplx_t g[VOL_MAX_LAYERS][VOL_MAX_LAYERS];
  vol_factor_t f;
  double worst = 0.0;
  int below = 1;
  int64_t mant;
  int extra;

  printf("inverse pivots of the factor\n");
  vol_grp_const(16384, 5, 0, 0, 16, &gc);
  memset(g, 0, sizeof(g));

  /* Sweep every mantissa, untruncated and with the largest truncation of tofloat */
  for (mant = 1 << 14; mant < 1 << 16; mant++) {
    for (extra = 0; extra < 2; extra++) {
      int64_t d = (mant << 10) + extra * 1023;
      double ratio;
      g[0][0].re = d;
      vol_chol(g, VOL_MODE_EXACT, 1, 0, &gc, 0, &f);
      ratio = ldexp((double)f.ord[0].im[0], -16 - f.ord[0].ie[0]) * sqrt(ldexp((double)f.ord[0].d[0], -10));
      if (f.ord[0].d[0] != d || ratio >= 1.0) {
        below = 0;
      }
      if (1.0 - ratio > worst) {
        worst = 1.0 - ratio;
      }
    }
  }
  printf("  worst shortfall %.3e of 1/sqrt(d)\n", worst);
  check(below, "factor inverse pivot below 1/sqrt(d) for every mantissa");
  check(worst <= 1.33e-4, "factor inverse pivot within 1.33e-4 of 1/sqrt(d)");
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

/* Outer points of 256-QAM at 0.7 times the SNR where the loading bias moves them inward, random phases on
   orthogonal columns and N0 = 4^6 exactly, so the metric step is the coarsest, returns the least LLR on the
   sent sign */
static int outer_edge_case(int nt, unsigned seed, long *bits, long *wrong)
{
  job_args_t a;
  const double rho = 9.8;
  const double n0 = 4096.0;
  const int q = 8;
  double cq = 1.0 / sqrt(170.0);
  double rms;
  int labels[480][2];
  int least = 127;
  int sc;
  int r;
  int l;

  default_args(&a);
  a.mod = 3;
  a.nt = nt;
  a.nr = 2 * nt;
  a.nsc = 480;
  a.llr_scale = 0xF0;
  a.n0_floor = (uint32_t)(n0 * 256.0);
  rms = sqrt(rho * n0 / a.nr);
  srand(seed);
  vol_mem_clear();
  vol_exp_clear();
  for (sc = 0; sc < a.nsc; sc += 48) {
    put_group(sc / 48, 0, 0, 0);
  }

  for (sc = 0; sc < a.nsc; sc++) {
    int h[4][2];
    for (l = 0; l < nt; l++) {
      int c = rand() & 3;
      labels[sc][l] = 0xFF & ~((c & 1) << 7) & ~(((c >> 1) & 1) << 6);
    }
    for (r = 0; r < a.nr; r++) {
      double phase = 2.0 * 3.14159265358979 * rand() / (RAND_MAX + 1.0);
      double y_re = 0.0;
      double y_im = 0.0;
      h[r][0] = (int)floor(rms * cos(phase) + 0.5);
      h[r][1] = (int)floor(rms * sin(phase) + 0.5);
      for (l = 0; l < nt; l++) {
        int sign = (l == 0 || r % 2 == l % 2) ? 1 : -1;
        int a_i;
        int a_q;
        vol_map(3, (unsigned)labels[sc][l], &a_i, &a_q);
        wr_cplx(CH_BASE + (uint64_t)sc * 32 + (uint64_t)(l * a.nr + r) * 4, sign * h[r][0], sign * h[r][1]);
        y_re += sign * cq * (h[r][0] * a_i - h[r][1] * a_q);
        y_im += sign * cq * (h[r][0] * a_q + h[r][1] * a_i);
      }
      wr_cplx(Y_BASE + ((uint64_t)sc * a.nr + r) * 4, (int)floor(y_re + 0.5), (int)floor(y_im + 0.5));
    }
  }

  if (run_job(&a) != VOL_STATUS_OK) {
    *wrong += 1;
    return -128;
  }
  for (sc = 0; sc < a.nsc; sc++) {
    for (l = 0; l < nt; l++) {
      int b;
      for (b = 0; b < q; b++) {
        int x = exp_llr(&a, 0, sc, l, b);
        int sent = (labels[sc][l] >> (q - 1 - b)) & 1 ? -x : x;
        *bits += 1;
        *wrong += sent <= 0;
        least = sent < least ? sent : least;
      }
    }
  }
  return least;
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

  printf("noise-free 256-QAM outer points at |h|^2/N0 = 9.8, LLR_SCALE 15\n");
  {
    int nt;
    unsigned seed;
    for (nt = 1; nt <= 2; nt++) {
      for (seed = 1; seed <= 3; seed++) {
        long bits = 0;
        long wrong = 0;
        int least = outer_edge_case(nt, seed, &bits, &wrong);
        snprintf(what, sizeof(what), "NT=%d seed %u: %ld of %ld LLR signs differ from the bits sent, least %d", nt,
                 seed, wrong, bits, least);
        check(wrong == 0, what);
        printf("  %s\n", what);
      }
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
    check(run_job(&a) == VOL_STATUS_OK, "linear mode at NT=2 runs");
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

  /* Floor a zero column at every layer position of three and four layers */
  {
    vol_grp_const_t gc;
    int nt;
    vol_grp_const(16384, 8, 0, 1, 16, &gc);
    for (nt = 3; nt <= 4; nt++) {
      int zero;
      for (zero = 0; zero < nt; zero++) {
        vol_cplx_t h[VOL_MAX_ANT][VOL_MAX_LAYERS];
        vol_gram_t gram;
        vol_factor_t f;
        char what[96];
        int ok = 1;
        int k;
        memset(h, 0, sizeof(h));
        for (r = 0; r < 4; r++) {
          for (k = 0; k < nt; k++) {
            h[r][k].re = k == zero ? 0 : ((r * 7 + k * 3) % 5 - 2) * 3000 + 500;
            h[r][k].im = k == zero ? 0 : ((r * 5 + k * 11) % 7 - 3) * 2000 - 300;
          }
        }
        vol_gram(h, 4, nt, 1, &gc, &gram);
        vol_chol(gram.g, VOL_MODE_TRELLIS, nt, 1, &gc, 2 * 256, &f);
        for (k = 0; k < nt; k++) {
          ok = ok && f.erased[k] == (k == zero) && (k == zero ? f.pivot[k] >= 240 && f.pivot[k] <= 264 : 1);
        }
        ok = ok && f.nerased == 1 && f.least_pivot == f.pivot[zero];
        snprintf(what, sizeof(what), "NT=%d zero layer %d: only that layer floored, pivot %lld", nt, zero,
                 (long long)f.pivot[zero]);
        check(ok, what);
      }
    }
  }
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

/* Draw the channel entries of one subcarrier with parts of deviation amp / sqrt(2), and write them */
static void put_random_channel(const job_args_t *a, int sc, double amp, double h[4][4][2])
{
  int r;
  int l;
  for (r = 0; r < a->nr; r++) {
    for (l = 0; l < a->nt; l++) {
      h[r][l][0] = floor(gauss() * amp / sqrt(2.0) + 0.5);
      h[r][l][1] = floor(gauss() * amp / sqrt(2.0) + 0.5);
      wr_cplx(CH_BASE + (uint64_t)sc * entry_bytes(a) + (uint64_t)(l * a->nr + r) * 4, (int)h[r][l][0],
              (int)h[r][l][1]);
    }
  }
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
      double worst = 0.0;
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
        worst = fabs(fixed - ref) > worst ? fabs(fixed - ref) : worst;
      }
      snprintf(what, sizeof(what), "mod %d NT=%d a priori %d: %ld of %ld LLRs off by more than 2", mod & 3, nt,
               prior, far, total);
      /* Allow 1 in 400, because no LLR of 20 seeds was off by more than 1.7 */
      check(far * 400 <= total, what);
      printf("  mod %d NT=%d a priori %d: %ld of %ld LLRs off the double path by more than 2, worst %.2f\n", mod & 3,
             nt, prior, far, total, worst);
    }
  }
}

/* Trellis search */

#include "vol_model_dpi.h"

#define TRELLIS_AMP 2048.0

/* One RE through the stages, from a random channel at the given SNR, into the trellis inputs */
static void trellis_random_re(int nt, int nr, int mod, int u, int p, int purge_en, double snr_db, int apriori,
                              vol_trellis_re_in_t *in)
{
  int levels = vol_levels(mod);
  int q = vol_bits(mod);
  double cq = 1.0 / sqrt(2.0 * (levels * levels - 1) / 3.0);
  double n0 = TRELLIS_AMP * TRELLIS_AMP * pow(10.0, -snr_db / 10.0);
  vol_cplx_t h[VOL_MAX_ANT][VOL_MAX_LAYERS];
  vol_cplx_t y[VOL_MAX_ANT];
  vol_cplx_t b[VOL_MAX_LAYERS];
  vol_target_t tgt[VOL_MAX_ORDERS];
  vol_grp_const_t gc;
  vol_gram_t gram;
  vol_factor_t f;
  vol_costs_t costs;
  uint16_t diag[VOL_MAX_ANT];
  int8_t la[32];
  int a_i[VOL_MAX_LAYERS];
  int a_q[VOL_MAX_LAYERS];
  int64_t mant;
  int exp;
  int clamped;
  int r;
  int l;
  int t;

  /* Set the noise level from a flat covariance */
  for (r = 0; r < VOL_MAX_ANT; r++) {
    diag[r] = (uint16_t)(n0 / 256.0 + 0.5);
  }
  clamped = vol_n0(diag, nr, 0, 8, 1024, &mant, &exp);
  vol_grp_const(mant, exp, clamped, mod, 32, &gc);

  /* Draw the channel, the symbols and the samples */
  memset(h, 0, sizeof(h));
  memset(y, 0, sizeof(y));
  for (r = 0; r < nr; r++) {
    for (l = 0; l < nt; l++) {
      h[r][l].re = (int64_t)floor(gauss() * TRELLIS_AMP / sqrt(2.0) + 0.5);
      h[r][l].im = (int64_t)floor(gauss() * TRELLIS_AMP / sqrt(2.0) + 0.5);
    }
  }
  for (l = 0; l < nt; l++) {
    vol_map(mod, (unsigned)(rand() % (1 << q)), &a_i[l], &a_q[l]);
  }
  for (r = 0; r < nr; r++) {
    double y_re = gauss() * sqrt(n0 / 2.0);
    double y_im = gauss() * sqrt(n0 / 2.0);
    for (l = 0; l < nt; l++) {
      y_re += cq * ((double)h[r][l].re * a_i[l] - (double)h[r][l].im * a_q[l]);
      y_im += cq * ((double)h[r][l].re * a_q[l] + (double)h[r][l].im * a_i[l]);
    }
    y[r].re = vol_sat((int64_t)floor(y_re + 0.5), 16);
    y[r].im = vol_sat((int64_t)floor(y_im + 0.5), 16);
  }
  for (l = 0; l < 32; l++) {
    la[l] = (int8_t)(rand() % 121 - 60);
  }

  /* Run the stages that feed the search */
  vol_gram(h, nr, nt, mod, &gc, &gram);
  vol_chol(gram.g, VOL_MODE_TRELLIS, nt, mod, &gc, 0, &f);
  vol_mf_b(&gram, y, nr, nt, gc.n0_exp, b);
  vol_costs(nt, mod, &gc, apriori, la, &costs);
  memset(tgt, 0, sizeof(tgt));
  for (t = 0; t < f.norders; t++) {
    vol_mf_solve(&f.ord[t], VOL_MODE_TRELLIS, nt, mod, b, &tgt[t]);
  }
  vol_trellis_prepare(nt, mod, u, p, purge_en, &f, tgt, &costs, in);
}

/* DR-4: purge off and U*P >= M^(NT-1) give the exhaustive reference's metrics */
static void test_trellis_exhaustive(void)
{
  static const int cases[][4] = {
      /* mod, NT, U, P */
      {0, 2, 1, 4},  {0, 2, 2, 2}, {0, 2, 4, 1}, {0, 2, 4, 4}, {0, 3, 4, 4},
      {0, 3, 2, 8},  {0, 3, 1, 16}, {1, 2, 4, 4}, {1, 2, 2, 8}, {1, 2, 1, 16},
      {1, 2, 16, 1},
  };
  static vol_trellis_re_in_t in;
  static vol_trellis_re_out_t search;
  static vol_trellis_re_out_t every;
  long differ = 0;
  int n;
  int re;
  char what[160];

  printf("trellis search against the exhaustive reference (purge off, U*P >= M^(NT-1))\n");
  srand(11);
  for (n = 0; n < (int)(sizeof(cases) / sizeof(cases[0])); n++) {
    int mod = cases[n][0];
    int nt = cases[n][1];
    long metrics = 0;
    long llrs = 0;
    long llr_differ = 0;

    differ = 0;
    for (re = 0; re < 60; re++) {
      int t;
      trellis_random_re(nt, 4, mod, cases[n][2], cases[n][3], 0, (re % 5) * 5.0, re & 1, &in);
      vol_trellis_re(&in, &search);
      vol_trellis_re_exhaustive(&in, &every);
      for (t = 0; t < nt; t++) {
        int8_t llr_search[8];
        int8_t llr_every[8];
        int g;
        int bit;
        for (g = 0; g < VOL_GRID; g++) {
          metrics++;
          differ += search.metric[t][g] != every.metric[t][g];
        }
        vol_llr_layer(mod, search.metric[t], 1 << 14, 0, 0, 0, 0, 0, llr_search);
        vol_llr_layer(mod, every.metric[t], 1 << 14, 0, 0, 0, 0, 0, llr_every);
        for (bit = 0; bit < vol_bits(mod); bit++) {
          llrs++;
          llr_differ += llr_search[bit] != llr_every[bit];
        }
      }
      differ += search.recoveries != 0;
    }
    snprintf(what, sizeof(what), "mod %d NT=%d U=%d P=%d: %ld of %ld metrics and %ld of %ld LLRs differ", mod, nt,
             cases[n][2], cases[n][3], differ, metrics, llr_differ, llrs);
    check(differ == 0 && llr_differ == 0, what);
    printf("  %s\n", what);
  }

  /* Show that the comparison can fail: one survivor per state must lose paths at NT = 3 */
  differ = 0;
  for (re = 0; re < 60; re++) {
    int t;
    int g;
    trellis_random_re(3, 4, 0, 1, 1, 0, 0.0, 0, &in);
    vol_trellis_re(&in, &search);
    vol_trellis_re_exhaustive(&in, &every);
    for (t = 0; t < 3; t++) {
      for (g = 0; g < VOL_GRID; g++) {
        differ += search.metric[t][g] != every.metric[t][g];
      }
    }
  }
  snprintf(what, sizeof(what), "mod 0 NT=3 U=1 P=1 at 0 dB: %ld metrics differ from the exhaustive reference", differ);
  check(differ > 0, what);
  printf("  %s\n", what);
}

/* Every symbol of every ordering keeps a present path, so no final metric saturates on normal inputs */
static void test_trellis_hypotheses(void)
{
  static const int shapes[][2] = {{1, 1}, {2, 2}, {4, 4}, {1, 16}, {16, 1}, {4, 2}};
  static vol_trellis_re_in_t in;
  static vol_trellis_re_out_t search;
  static vol_trellis_re_out_t every;
  int mod;
  char what[160];

  printf("trellis final metrics below saturation at 10 dB, purge on and off\n");
  srand(12);
  for (mod = 0; mod < 4; mod++) {
    int nt;
    for (nt = 1; nt <= 4; nt++) {
      long saturated = 0;
      long below = 0;
      long metrics = 0;
      long recoveries = 0;
      int points = 1 << vol_bits(mod);
      int exhaustive = pow((double)points, nt) <= 4096.0;
      int n;

      for (n = 0; n < (int)(sizeof(shapes) / sizeof(shapes[0])); n++) {
        int u = shapes[n][0];
        int p = shapes[n][1];
        int re;
        if (u > points) {
          continue;
        }
        for (re = 0; re < (mod == 3 && nt == 4 ? 2 : 6); re++) {
          int purge_en = re & 1;
          int t;
          trellis_random_re(nt, 4, mod, u, p, purge_en, 10.0, re & 2, &in);
          vol_trellis_re(&in, &search);
          if (exhaustive) {
            vol_trellis_re_exhaustive(&in, &every);
          }
          recoveries += search.recoveries;
          for (t = 0; t < nt; t++) {
            int x;
            for (x = 0; x < points; x++) {
              int a_i;
              int a_q;
              int g;
              vol_map(mod, (unsigned)x, &a_i, &a_q);
              g = 16 * ((a_i + vol_levels(mod) - 1) / 2) + (a_q + vol_levels(mod) - 1) / 2;
              metrics++;
              saturated += search.metric[t][g] >= VOL_METRIC_MAX;
              below += exhaustive && search.metric[t][g] < every.metric[t][g];
            }
          }
        }
      }
      snprintf(what, sizeof(what), "mod %d NT=%d: %ld of %ld final metrics saturated, %ld below the exhaustive minimum",
               mod, nt, saturated, metrics, below);
      check(saturated == 0 && below == 0, what);
      printf("  %s, %ld recoveries\n", what, recoveries);
    }
  }
}

/* The nearest vector's metric is the threshold, so no final metric of an ordering without shared rows exceeds it */
static void test_trellis_threshold(void)
{
  static vol_trellis_re_in_t in;
  static vol_trellis_re_out_t search;
  static vol_trellis_re_out_t every;
  int mod;
  char what[160];

  printf("trellis thresholds against the metric of the nearest vector\n");
  srand(16);
  for (mod = 0; mod < 4; mod++) {
    int nt;
    for (nt = 1; nt <= 4; nt++) {
      int points = 1 << vol_bits(mod);
      long compared = 0;
      long above = 0;
      int re;

      if (pow((double)points, nt) > 4096.0) {
        continue;
      }
      for (re = 0; re < 20; re++) {
        int t;
        trellis_random_re(nt, 4, mod, 1, 1, 1, 5.0 + re, re & 1, &in);
        vol_trellis_re(&in, &search);
        vol_trellis_re_exhaustive(&in, &every);

        /* Take the orderings whose rows and targets are their own at every depth */
        for (t = 0; t < nt; t++) {
          int64_t threshold = in.quad[t];
          int a_i;
          int a_q;
          int g = 0;
          int d;
          if (nt >= 3 && (t & 1)) {
            continue;
          }
          for (d = 0; d < nt; d++) {
            int levels = vol_levels(mod);
            int layer = nt == 3 ? (t == 0 ? d : (d + 1) % 3) : (nt == 4 ? (d + t) % 4 : (d + t) % nt);
            vol_map(mod, (unsigned)in.nearest[t][d], &a_i, &a_q);
            g = 16 * ((a_i + levels - 1) / 2) + (a_q + levels - 1) / 2;
            threshold += in.cost[layer][0][g >> 4] + in.cost[layer][1][g & 15];
          }
          threshold = vol_usat(threshold, 20);
          compared++;
          above += every.metric[t][g] > threshold || (nt == 1 && search.metric[t][g] != threshold);
        }
      }
      snprintf(what, sizeof(what), "mod %d NT=%d: %ld of %ld nearest-symbol metrics above the threshold", mod, nt,
               above, compared);
      check(above == 0 && compared > 0, what);
      printf("  %s\n", what);
    }
  }
}

/* DPI words against the struct call */
static void test_trellis_dpi(void)
{
  static vol_trellis_re_in_t in;
  static vol_trellis_re_out_t out;
  static long long words[249];
  static long long result[1025];
  int exhaustive;
  int differ = 0;
  int t;
  int i;
  int j;
  int n = 0;

  printf("trellis DPI words\n");
  srand(13);
  trellis_random_re(3, 4, 1, 4, 2, 1, 5.0, 1, &in);
  words[n++] = in.nt;
  words[n++] = in.mod;
  words[n++] = in.u;
  words[n++] = in.p;
  words[n++] = in.purge_en;
  for (t = 0; t < 4; t++) {
    for (i = 0; i < 4; i++) {
      words[n++] = in.l_diag[t][i];
    }
  }
  for (t = 0; t < 4; t++) {
    for (i = 0; i < 12; i++) {
      words[n++] = in.l_off[t][i / 2][i % 2];
    }
  }
  for (t = 0; t < 4; t++) {
    for (i = 0; i < 8; i++) {
      words[n++] = in.c[t][i / 2][i % 2];
    }
  }
  for (t = 0; t < 4; t++) {
    for (i = 0; i < 4; i++) {
      words[n++] = in.nearest[t][i];
    }
  }
  for (t = 0; t < 4; t++) {
    words[n++] = in.quad[t];
  }
  for (t = 0; t < 4; t++) {
    for (i = 0; i < 32; i++) {
      words[n++] = in.cost[t][i / 16][i % 16];
    }
  }
  check(n == 249, "249 input words");

  for (exhaustive = 0; exhaustive < 2; exhaustive++) {
    if (exhaustive) {
      vol_trellis_re_exhaustive(&in, &out);
    } else {
      vol_trellis_re(&in, &out);
    }
    vol_dpi_trellis_re(exhaustive, words, result);
    for (t = 0; t < 4; t++) {
      for (j = 0; j < VOL_GRID; j++) {
        differ += result[t * VOL_GRID + j] != out.metric[t][j];
      }
    }
    differ += result[1024] != out.recoveries;
  }
  check(differ == 0, "vol_dpi_trellis_re equals vol_trellis_re and the exhaustive reference");
  printf("  %d of 2050 output words differ\n", differ);
}

/* Trellis job with random channels, returns the status code; h and y keep what was written */
static int trellis_job(const job_args_t *a, int u, int p, int purge_en, double snr_db, double h[48][4][4][2],
                       double y[2][48][4][2])
{
  int levels = vol_levels(a->mod);
  int q = vol_bits(a->mod);
  double cq = 1.0 / sqrt(2.0 * (levels * levels - 1) / 3.0);
  double n0 = TRELLIS_AMP * TRELLIS_AMP * pow(10.0, -snr_db / 10.0);
  int sc;
  int sym;
  int r;
  int l;

  vol_mem_clear();
  vol_exp_clear();
  put_group(0, (int)(n0 / 256.0 + 0.5), 0, 8);
  vol_mem_wr(GRP_BASE + 33, 0);
  for (sc = 0; sc < a->nsc; sc++) {
    put_random_channel(a, sc, TRELLIS_AMP, h[sc]);
    for (sym = 0; sym < a->nsym; sym++) {
      int a_i[4];
      int a_q[4];
      for (l = 0; l < a->nt; l++) {
        vol_map(a->mod, (unsigned)(rand() % (1 << q)), &a_i[l], &a_q[l]);
      }
      for (r = 0; r < a->nr; r++) {
        double y_re = gauss() * sqrt(n0 / 2.0);
        double y_im = gauss() * sqrt(n0 / 2.0);
        for (l = 0; l < a->nt; l++) {
          y_re += cq * (h[sc][r][l][0] * a_i[l] - h[sc][r][l][1] * a_q[l]);
          y_im += cq * (h[sc][r][l][0] * a_q[l] + h[sc][r][l][1] * a_i[l]);
        }
        y[sym][sc][r][0] = (double)vol_sat((int64_t)floor(y_re + 0.5), 16);
        y[sym][sc][r][1] = (double)vol_sat((int64_t)floor(y_im + 0.5), 16);
        wr_cplx(Y_BASE + (((uint64_t)sym * a->nsc + sc) * a->nr + r) * 4, (int)y[sym][sc][r][0],
                (int)y[sym][sc][r][1]);
      }
    }
  }
  return run_search_job(a, u, p, purge_en);
}

/* Max-log LLRs of one RE in double precision over every vector, llr[NT*q] */
static void trellis_maxlog(const job_args_t *a, double n0, double h[4][4][2], double y[4][2], double *llr)
{
  int levels = vol_levels(a->mod);
  int q = vol_bits(a->mod);
  int points = 1 << q;
  double cq = 1.0 / sqrt(2.0 * (levels * levels - 1) / 3.0);
  double least[32][2];
  long vectors = 1;
  long v;
  int i;

  for (i = 0; i < a->nt; i++) {
    vectors *= points;
  }
  for (i = 0; i < a->nt * q; i++) {
    least[i][0] = HUGE_VAL;
    least[i][1] = HUGE_VAL;
  }
  for (v = 0; v < vectors; v++) {
    int label[4];
    int a_i[4];
    int a_q[4];
    double d = 0.0;
    int r;
    int l;
    int b;

    for (l = 0; l < a->nt; l++) {
      label[l] = (int)((v >> (q * l)) & (points - 1));
      vol_map(a->mod, (unsigned)label[l], &a_i[l], &a_q[l]);
    }
    for (r = 0; r < a->nr; r++) {
      double e_re = y[r][0];
      double e_im = y[r][1];
      for (l = 0; l < a->nt; l++) {
        e_re -= cq * (h[r][l][0] * a_i[l] - h[r][l][1] * a_q[l]);
        e_im -= cq * (h[r][l][0] * a_q[l] + h[r][l][1] * a_i[l]);
      }
      d += e_re * e_re + e_im * e_im;
    }
    for (l = 0; l < a->nt; l++) {
      for (b = 0; b < q; b++) {
        int bit = (label[l] >> (q - 1 - b)) & 1;
        if (d < least[l * q + b][bit]) {
          least[l * q + b][bit] = d;
        }
      }
    }
  }

  for (i = 0; i < a->nt * q; i++) {
    llr[i] = (least[i][1] - least[i][0]) / n0 * a->llr_scale / 16.0;
  }
}

/* LLR signs of trellis jobs at high SNR against double-precision exhaustive max-log */
static void test_trellis_signs(void)
{
  static const int cases[][5] = {
      /* mod, NT, U, P, purge */
      {1, 1, 4, 1, 1}, {0, 4, 2, 2, 1}, {1, 4, 4, 4, 1}, {1, 4, 4, 4, 0}, {1, 3, 4, 2, 1},
      {2, 2, 4, 4, 1}, {3, 2, 16, 1, 1}, {2, 3, 4, 4, 1},
  };
  static double h[48][4][4][2];
  static double y[2][48][4][2];
  job_args_t a;
  int n;
  char what[160];

  printf("trellis LLR signs at 20 to 35 dB (QPSK to 256-QAM) against double-precision exhaustive max-log where it\n"
         "exceeds 1\n");
  srand(14);
  for (n = 0; n < (int)(sizeof(cases) / sizeof(cases[0])); n++) {
    long compared = 0;
    long differ = 0;
    double snr_db;
    double n0;
    int code;
    int q;
    int sc;
    int sym;
    int i;

    default_args(&a);
    a.mod = cases[n][0];
    a.nt = cases[n][1];
    a.nr = 4;
    a.mode = VOL_MODE_TRELLIS;
    a.nsc = 12;
    a.nsym = 2;
    q = vol_bits(a.mod);
    snr_db = 20.0 + 5.0 * a.mod;
    code = trellis_job(&a, cases[n][2], cases[n][3], cases[n][4], snr_db, h, y);

    /* Take the noise level that the job's covariance gives */
    n0 = floor(TRELLIS_AMP * TRELLIS_AMP * pow(10.0, -snr_db / 10.0) / 256.0 + 0.5) * 256.0;
    for (sym = 0; sym < a.nsym; sym++) {
      for (sc = 0; sc < a.nsc; sc++) {
        double ref[32];
        trellis_maxlog(&a, n0, h[sc], y[sym][sc], ref);
        for (i = 0; i < a.nt * q; i++) {
          int fixed = exp_llr(&a, sym, sc, i / q, i % q);
          if (fabs(ref[i]) > 1.0) {
            compared++;
            differ += (fixed > 0) != (ref[i] > 0);
          }
        }
      }
    }
    snprintf(what, sizeof(what), "mod %d NT=%d U=%d P=%d purge %d at %.0f dB: code %d, %ld of %ld signs differ", a.mod,
             a.nt, cases[n][2], cases[n][3], cases[n][4], snr_db, code, differ, compared);
    check(code == VOL_STATUS_OK && differ == 0 && compared > 0, what);
    printf("  %s\n", what);
  }
}

/* Job-level search against the exhaustive reference, and the recovery count in the status record */
static void test_trellis_job(void)
{
  static const int cases[][4] = {
      /* mod, NT, U, P */
      {0, 3, 4, 4},
      {1, 2, 2, 8},
  };
  static double h[48][4][4][2];
  static double y[2][48][4][2];
  static int16_t search[48 * 2 * 32];
  job_args_t a;
  int n;
  char what[160];

  printf("trellis jobs against the exhaustive reference and the status record\n");
  srand(15);
  for (n = 0; n < (int)(sizeof(cases) / sizeof(cases[0])); n++) {
    long differ = 0;
    long total;
    int code;
    int code_every;
    long i;

    default_args(&a);
    a.mod = cases[n][0];
    a.nt = cases[n][1];
    a.nr = 4;
    a.mode = VOL_MODE_TRELLIS;
    a.nsc = 48;
    a.nsym = 2;
    total = (long)a.nsc * a.nsym * a.nt * vol_bits(a.mod);
    code = trellis_job(&a, cases[n][2], cases[n][3], 0, 8.0, h, y);
    vol_exp_rd_block(LLR_BASE, search, (uint64_t)total);
    vol_exp_clear();
    vol_model_set_exhaustive(1);
    code_every = run_search_job(&a, cases[n][2], cases[n][3], 0);
    vol_model_set_exhaustive(0);
    for (i = 0; i < total; i++) {
      differ += vol_exp_rd(LLR_BASE + (uint64_t)i) != search[i];
    }
    snprintf(what, sizeof(what), "mod %d NT=%d U=%d P=%d purge 0: %ld of %ld LLR bytes differ", a.mod, a.nt,
             cases[n][2], cases[n][3], differ, total);
    check(code == VOL_STATUS_OK && code_every == VOL_STATUS_OK && differ == 0, what);
    printf("  %s\n", what);
  }

  /* Read the recoveries back from the status record */
  default_args(&a);
  a.mod = 1;
  a.nt = 4;
  a.nr = 4;
  a.mode = VOL_MODE_TRELLIS;
  a.nsc = 12;
  a.nsym = 1;
  {
    int code = trellis_job(&a, 4, 1, 1, 8.0, h, y);
    int recoveries = status_word(VOL_REC_RECOVERIES, 4);
    int events = vol_exp_rd(STATUS_BASE + 4);
    snprintf(what, sizeof(what), "4x4 16-QAM U=4 P=1 purge 1: code %d, RECOVERIES %d, events 0x%02x", code,
             recoveries, events);
    check(code == VOL_STATUS_OK && recoveries > 0 && recoveries == vol_model_last_count(VOL_COUNT_RECOVERIES) &&
              (events & 0x10) != 0,
          what);
    printf("  %s\n", what);
  }

  /* Count recoveries past 16 bits, where the 16-bit fields saturate */
  a.mod = 3;
  a.nsc = 48;
  a.nsym = 2;
  {
    int code = trellis_job(&a, 1, 1, 1, 20.0, h, y);
    long long recoveries = status_word(VOL_REC_RECOVERIES, 4);
    snprintf(what, sizeof(what), "4x4 256-QAM U=1 P=1 purge 1, 96 REs: RECOVERIES %lld, bytes 14-15 %02x %02x", recoveries,
             vol_exp_rd(STATUS_BASE + 14), vol_exp_rd(STATUS_BASE + 15));
    check(code == VOL_STATUS_OK && recoveries > 0xFFFF && recoveries == vol_model_last_count(VOL_COUNT_RECOVERIES) &&
              vol_exp_rd(STATUS_BASE + 14) == 0 && vol_exp_rd(STATUS_BASE + 15) == 0 &&
              (vol_exp_rd(STATUS_BASE + 4) & 0x10) != 0,
          what);
    printf("  %s\n", what);
  }
}

static void test_trellis(void)
{
  test_trellis_exhaustive();
  test_trellis_hypotheses();
  test_trellis_threshold();
  test_trellis_dpi();
  test_trellis_signs();
  test_trellis_job();
}

/* Linear mode */

#define LINEAR_SC 48

/* Memory image of a one-group linear or exact job, keeping the channel and samples as written */
typedef struct {
  double n0;                          /* noise level as the covariance gives it, squared channel LSBs */
  double h[LINEAR_SC][4][4][2];       /* [estimate][r][l][I,Q] */
  double y[2][LINEAR_SC][4][2];       /* [sym][sc][r][I,Q] */
  int8_t la[2][LINEAR_SC][32];
} linear_job_t;

/* Write a job at noise level n0 with channel entries of RMS amp per part. Orthogonal columns come in pairs
   (h0, h1) = ((u, v), (-conj(v), conj(u))) per antenna pair, so that H^H H is diagonal in integers. */
static void linear_fill(const job_args_t *a, double n0, double amp, int orthogonal, linear_job_t *job)
{
  int levels = vol_levels(a->mod);
  int q = vol_bits(a->mod);
  double cq = 1.0 / sqrt(2.0 * (levels * levels - 1) / 3.0);
  int ests = a->nsc >> a->density;
  int e_r = 0;
  int cov;
  int est;
  int sc;
  int sym;
  int r;
  int l;
  int i;

  vol_mem_clear();
  vol_exp_clear();
  memset(job, 0, sizeof(*job));

  /* Set the covariance to the nearest value of the noise level */
  while (n0 / (double)(1 << e_r) > 65535.0) {
    e_r++;
  }
  cov = (int)floor(n0 / (double)(1 << e_r) + 0.5);
  job->n0 = (double)cov * (double)(1 << e_r);
  put_group(0, cov, 0, e_r);

  for (est = 0; est < ests; est++) {
    for (r = 0; r < a->nr; r++) {
      for (l = 0; l < a->nt; l++) {
        job->h[est][r][l][0] = floor(gauss() * amp + 0.5);
        job->h[est][r][l][1] = floor(gauss() * amp + 0.5);
      }
    }
    for (r = 0; orthogonal && r < a->nr; r++) {
      for (l = 1; l < a->nt; l += 2) {
        double sign = (r & 1) ? 1.0 : -1.0;
        job->h[est][r][l][0] = sign * job->h[est][r ^ 1][l - 1][0];
        job->h[est][r][l][1] = -sign * job->h[est][r ^ 1][l - 1][1];
      }
    }
    for (r = 0; r < a->nr; r++) {
      for (l = 0; l < a->nt; l++) {
        wr_cplx(CH_BASE + (uint64_t)est * entry_bytes(a) + (uint64_t)(l * a->nr + r) * 4, (int)job->h[est][r][l][0],
                (int)job->h[est][r][l][1]);
      }
    }
  }

  for (sym = 0; sym < a->nsym; sym++) {
    for (sc = 0; sc < a->nsc; sc++) {
      int a_i[4];
      int a_q[4];
      est = sc >> a->density;
      for (l = 0; l < a->nt; l++) {
        vol_map(a->mod, (unsigned)(rand() % (1 << q)), &a_i[l], &a_q[l]);
      }
      for (r = 0; r < a->nr; r++) {
        double y_re = gauss() * sqrt(n0 / 2.0);
        double y_im = gauss() * sqrt(n0 / 2.0);
        for (l = 0; l < a->nt; l++) {
          y_re += cq * (job->h[est][r][l][0] * a_i[l] - job->h[est][r][l][1] * a_q[l]);
          y_im += cq * (job->h[est][r][l][0] * a_q[l] + job->h[est][r][l][1] * a_i[l]);
        }
        job->y[sym][sc][r][0] = (double)vol_sat((int64_t)floor(y_re + 0.5), 16);
        job->y[sym][sc][r][1] = (double)vol_sat((int64_t)floor(y_im + 0.5), 16);
        wr_cplx(Y_BASE + (((uint64_t)sym * a->nsc + sc) * a->nr + r) * 4, (int)job->y[sym][sc][r][0],
                (int)job->y[sym][sc][r][1]);
      }
      for (i = 0; a->apriori && i < a->nt * q; i++) {
        job->la[sym][sc][i] = (int8_t)(rand() % 121 - 60);
        vol_mem_wr(LA_BASE + ((uint64_t)sym * a->nsc + sc) * a->nt * q + i, (uint8_t)job->la[sym][sc][i]);
      }
    }
  }
}

/* Read the expected LLRs of a job, n = NSYM * NSC * NT * q */
static void linear_read(const job_args_t *a, int8_t *llr)
{
  int n = a->nsym * a->nsc * a->nt * vol_bits(a->mod);
  int i;
  for (i = 0; i < n; i++) {
    llr[i] = (int8_t)vol_exp_rd(LLR_BASE + i);
  }
}

/* Double-precision linear MMSE LLRs of every RE of a job, saturated to the output range */
static void linear_reference(const job_args_t *a, const linear_job_t *job, double *ref)
{
  int q = vol_bits(a->mod);
  int sym;
  int sc;
  int r;
  int l;

  for (sym = 0; sym < a->nsym; sym++) {
    for (sc = 0; sc < a->nsc; sc++) {
      double h_re[16];
      double h_im[16];
      double y_re[4];
      double y_im[4];
      double llr[32];
      double *out = ref + ((size_t)sym * a->nsc + sc) * a->nt * q;
      int est = sc >> a->density;
      int i;

      memset(h_re, 0, sizeof(h_re));
      memset(h_im, 0, sizeof(h_im));
      for (r = 0; r < a->nr; r++) {
        for (l = 0; l < a->nt; l++) {
          h_re[r * 4 + l] = job->h[est][r][l][0];
          h_im[r * 4 + l] = job->h[est][r][l][1];
        }
        y_re[r] = job->y[sym][sc][r][0];
        y_im[r] = job->y[sym][sc][r][1];
      }
      vol_linear_float_re(a->nt, a->nr, a->mod, h_re, h_im, y_re, y_im, job->n0, a->apriori, job->la[sym][sc],
                          a->llr_scale, llr, 0);
      for (i = 0; i < a->nt * q; i++) {
        out[i] = llr[i] > 127.0 ? 127.0 : (llr[i] < -127.0 ? -127.0 : llr[i]);
      }
    }
  }
}

/* DR-3: linear and exact mode agree on orthogonal channels, and the LLRs hold still as N0 crosses powers of four.
   The channel grows with the square root of N0, so every point has the same SNR and the same drawn symbols. */
#define DR3_TOL 2
#define DR3_DRIFT 3

static void test_linear_dr3(void)
{
  static const double mant[3] = {1.02, 2.0, 3.95};
  static linear_job_t job;
  static int8_t first[2 * LINEAR_SC * 32];
  static int8_t exact[2 * LINEAR_SC * 32];
  static int8_t linear[2 * LINEAR_SC * 32];
  job_args_t a;
  int nt;
  int mod;
  int prior;
  char what[160];

  printf("DR-3: linear against exact mode, orthogonal channels, N0 from 4^5 to 4^12\n");
  for (nt = 1; nt <= 2; nt++) {
    for (mod = 0; mod < 4; mod++) {
      for (prior = 0; prior < 2; prior++) {
        long total = 0;
        long off = 0;
        long drift = 0;
        int worst = 0;
        int worst_drift = 0;
        int points = 0;
        int e;
        int k;

        default_args(&a);
        a.nt = nt;
        a.nr = nt == 1 ? 2 : 4;
        a.mod = mod;
        a.apriori = prior;
        a.nsc = LINEAR_SC;
        a.llr_scale = 16 << mod;

        for (e = 5; e <= 12; e++) {
          for (k = 0; k < 3 && !(e == 12 && k > 0); k++) {
            double n0 = mant[k] * pow(4.0, e);
            double snr = nt == 1 ? 2.0 : 1.0;
            int n = a.nsc * nt * vol_bits(mod);
            int i;

            srand(300 + 10 * nt + 2 * mod + prior);
            linear_fill(&a, n0, sqrt(n0 * snr / 2.0), nt == 2, &job);
            a.mode = VOL_MODE_EXACT;
            run_job(&a);
            linear_read(&a, exact);
            a.mode = VOL_MODE_LINEAR;
            run_job(&a);
            linear_read(&a, linear);
            if (points == 0) {
              memcpy(first, linear, (size_t)n);
            }
            for (i = 0; i < n; i++) {
              int d = abs(linear[i] - exact[i]);
              int g = abs(linear[i] - first[i]);
              total++;
              off += d > DR3_TOL;
              drift += g > DR3_DRIFT;
              worst = d > worst ? d : worst;
              worst_drift = g > worst_drift ? g : worst_drift;
            }
            points++;
          }
        }
        snprintf(what, sizeof(what),
                 "NT=%d mod %d a priori %d: %d N0 points, %ld of %ld LLRs off exact mode by more than %d (largest %d)",
                 nt, mod, prior, points, off, total, DR3_TOL, worst);
        printf("  %s\n", what);
        check(off * 100 <= total, what);
        snprintf(what, sizeof(what), "NT=%d mod %d a priori %d: %ld LLRs move more than %d across N0 (largest %d)", nt,
                 mod, prior, drift, DR3_DRIFT, worst_drift);
        printf("  %s\n", what);
        check(drift * 100 <= total, what);
      }
    }
  }
}

/* Fixed-point linear LLRs against the double-precision linear MMSE detector on random channels */
#define LINEAR_FLOAT_TOL 2.0

static void test_linear_float(void)
{
  static linear_job_t job;
  static int8_t fixed[2 * LINEAR_SC * 32];
  static double ref[2 * LINEAR_SC * 32];
  job_args_t a;
  int nt;
  int mod;
  int prior;
  char what[160];

  printf("linear mode against double-precision linear MMSE\n");
  srand(11);
  for (nt = 1; nt <= 4; nt++) {
    for (mod = 0; mod < 4; mod++) {
      for (prior = 0; prior < 2; prior++) {
        const double amp = 2048.0;
        int n;
        long far = 0;
        double worst = 0.0;
        int i;

        default_args(&a);
        a.nt = nt;
        a.nr = 4;
        a.mod = mod;
        a.apriori = prior;
        a.nsc = LINEAR_SC;
        a.nsym = 2;
        a.llr_scale = 32;
        a.mode = VOL_MODE_LINEAR;
        n = a.nsym * a.nsc * nt * vol_bits(mod);
        linear_fill(&a, amp * amp * 2.0 * pow(10.0, -(6.0 + 6.0 * mod) / 10.0), amp / sqrt(2.0), 0, &job);
        check(run_job(&a) == VOL_STATUS_OK, "linear job ends OK");
        linear_read(&a, fixed);
        linear_reference(&a, &job, ref);
        for (i = 0; i < n; i++) {
          double d = fabs(fixed[i] - ref[i]);
          far += d > LINEAR_FLOAT_TOL;
          worst = d > worst ? d : worst;
        }
        snprintf(what, sizeof(what), "NT=%d mod %d a priori %d: %ld of %d LLRs off by more than %.0f (largest %.1f)",
                 nt, mod, prior, far, n, LINEAR_FLOAT_TOL, worst);
        printf("  %s\n", what);
        check(far * 100 <= n, what);
      }
    }
  }
}

/* Single-layer signs of linear mode equal those of exact mode wherever exact mode is firm */
#define LINEAR_FIRM 4

static void test_linear_signs(void)
{
  static linear_job_t job;
  static int8_t exact[2 * LINEAR_SC * 32];
  static int8_t linear[2 * LINEAR_SC * 32];
  job_args_t a;
  int nr;
  int mod;
  int prior;
  char what[160];

  printf("single-layer signs, linear against exact mode\n");
  srand(23);
  for (nr = 2; nr <= 4; nr += 2) {
    for (mod = 0; mod < 4; mod++) {
      for (prior = 0; prior < 2; prior++) {
        const double amp = 2048.0;
        long firm = 0;
        long wrong = 0;
        int n;
        int i;

        default_args(&a);
        a.nt = 1;
        a.nr = nr;
        a.mod = mod;
        a.apriori = prior;
        a.nsc = LINEAR_SC;
        a.nsym = 2;
        a.density = 1;
        a.llr_scale = 32;
        n = a.nsym * a.nsc * vol_bits(mod);
        linear_fill(&a, amp * amp * pow(10.0, -(3.0 + 6.0 * mod) / 10.0), amp / sqrt(2.0), 0, &job);
        a.mode = VOL_MODE_EXACT;
        run_job(&a);
        linear_read(&a, exact);
        a.mode = VOL_MODE_LINEAR;
        run_job(&a);
        linear_read(&a, linear);
        for (i = 0; i < n; i++) {
          if (abs(exact[i]) >= LINEAR_FIRM) {
            firm++;
            wrong += (exact[i] > 0) != (linear[i] > 0);
          }
        }
        snprintf(what, sizeof(what), "NR=%d mod %d a priori %d: %ld of %ld firm signs differ", nr, mod, prior, wrong,
                 firm);
        printf("  %s\n", what);
        check(wrong == 0 && firm > n / 4, what);
      }
    }
  }
}

/* Erasure, counters and worst pivot of linear jobs, including layers whose pivot comes from depth 2 */
static void test_linear_events(void)
{
  static linear_job_t job;
  job_args_t a;
  int nt;
  char what[160];

  printf("linear mode erasure and counters\n");
  srand(31);
  for (nt = 1; nt <= 4; nt++) {
    int zero = nt - 1;
    int zero_ok = 1;
    int live = 0;
    int sc;
    int r;
    int l;
    int b;
    int q;

    default_args(&a);
    a.nt = nt;
    a.nr = 4;
    a.mod = 1;
    a.mode = VOL_MODE_LINEAR;
    a.nsc = 24;
    a.nsym = 2;
    a.pivot_floor = 2 * 256;
    q = vol_bits(a.mod);

    /* Zero the last layer's column, so its pivot is about 1.0 */
    linear_fill(&a, 2048.0 * 2048.0 * 0.05, 2048.0 / sqrt(2.0), 0, &job);
    for (sc = 0; sc < a.nsc; sc++) {
      for (r = 0; r < a.nr; r++) {
        wr_cplx(CH_BASE + (uint64_t)sc * entry_bytes(&a) + (uint64_t)(zero * a.nr + r) * 4, 0, 0);
      }
    }
    check(run_job(&a) == VOL_STATUS_OK, "linear job ends OK");
    snprintf(what, sizeof(what), "NT=%d: FLOORS %d, ERASURES %d, WORST_PIVOT %d", nt,
             vol_model_last_count(VOL_COUNT_FLOORS), vol_model_last_count(VOL_COUNT_ERASURES),
             vol_model_last_count(VOL_COUNT_WORST_PIVOT));
    printf("  %s\n", what);
    check(vol_model_last_count(VOL_COUNT_FLOORS) == a.nsc && vol_model_last_count(VOL_COUNT_ERASURES) == 2 * a.nsc &&
              vol_model_last_count(VOL_COUNT_WORST_PIVOT) >= 240 &&
              vol_model_last_count(VOL_COUNT_WORST_PIVOT) <= 260 && vol_model_last_count(VOL_COUNT_RECOVERIES) == 0 &&
              vol_exp_rd(STATUS_BASE + 4) == 0x0C,
          what);
    for (sc = 0; sc < a.nsc; sc++) {
      for (l = 0; l < nt; l++) {
        for (b = 0; b < q; b++) {
          int8_t x = exp_llr(&a, 1, sc, l, b);
          if (l == zero && x != 0) {
            zero_ok = 0;
          }
          live += l != zero && x != 0;
        }
      }
    }
    snprintf(what, sizeof(what), "NT=%d: the erased layer's LLRs are zero, %d of %d others are not", nt, live,
             a.nsc * (nt - 1) * q);
    printf("  %s\n", what);
    check(zero_ok && 2 * live >= a.nsc * (nt - 1) * q, what);
  }
}

static void test_linear(void)
{
  test_linear_dr3();
  test_linear_float();
  test_linear_signs();
  test_linear_events();
}

/* Noise whitening */

#define WHITEN_ONE 16384.0

/* Group covariance as the group record holds it */
typedef struct {
  int nr;
  int e_h;
  int e_r;
  uint16_t diag[VOL_MAX_ANT];
  vol_cplx_t off[6];
} cov_record_t;

static int cov_index(int r, int s)
{
  return r * (7 - r) / 2 + s - r - 1;
}

/* Entry R[r][s] of a record in squared channel LSBs */
static void cov_entry(const cov_record_t *c, int r, int s, double out[2])
{
  double scale = ldexp(1.0, c->e_r - 2 * c->e_h);
  if (r == s) {
    out[0] = scale * c->diag[r];
    out[1] = 0.0;
  } else if (r < s) {
    out[0] = scale * (double)c->off[cov_index(r, s)].re;
    out[1] = scale * (double)c->off[cov_index(r, s)].im;
  } else {
    out[0] = scale * (double)c->off[cov_index(s, r)].re;
    out[1] = -scale * (double)c->off[cov_index(s, r)].im;
  }
}

/* Round a Hermitian matrix (squared channel LSBs) into a record whose largest mantissa is about max_mant */
static void cov_from_matrix(double m[4][4][2], int nr, int e_h, double max_mant, cov_record_t *c)
{
  double largest = 0.0;
  double scale;
  int r;
  int s;

  memset(c, 0, sizeof(*c));
  c->nr = nr;
  c->e_h = e_h;
  for (r = 0; r < nr; r++) {
    for (s = 0; s < nr; s++) {
      double x = fabs(m[r][s][0]) > fabs(m[r][s][1]) ? fabs(m[r][s][0]) : fabs(m[r][s][1]);
      largest = x > largest ? x : largest;
    }
  }
  c->e_r = 0;
  while (c->e_r < 15 && largest * ldexp(1.0, 2 * e_h - c->e_r) > max_mant) {
    c->e_r++;
  }
  scale = ldexp(1.0, 2 * e_h - c->e_r);
  for (r = 0; r < nr; r++) {
    double d = floor(m[r][r][0] * scale + 0.5);
    c->diag[r] = (uint16_t)(d > 65535.0 ? 65535.0 : (d < 0.0 ? 0.0 : d));
    for (s = r + 1; s < nr; s++) {
      c->off[cov_index(r, s)].re = vol_sat((int64_t)floor(m[r][s][0] * scale + 0.5), 16);
      c->off[cov_index(r, s)].im = vol_sat((int64_t)floor(m[r][s][1] * scale + 0.5), 16);
    }
  }
}

/* Random Hermitian matrix Q diag(lambda) Q^H times n0, with lambda uniform in [lo, hi] */
static void cov_random(int nr, double n0, double lo, double hi, double m[4][4][2])
{
  double q[4][4][2];
  double lambda[4];
  int i;
  int j;
  int k;

  /* Orthonormalize random complex columns */
  for (j = 0; j < nr; j++) {
    for (i = 0; i < nr; i++) {
      q[i][j][0] = gauss();
      q[i][j][1] = gauss();
    }
    for (k = 0; k < j; k++) {
      double dot[2] = {0.0, 0.0};
      for (i = 0; i < nr; i++) {
        dot[0] += q[i][k][0] * q[i][j][0] + q[i][k][1] * q[i][j][1];
        dot[1] += q[i][k][0] * q[i][j][1] - q[i][k][1] * q[i][j][0];
      }
      for (i = 0; i < nr; i++) {
        q[i][j][0] -= dot[0] * q[i][k][0] - dot[1] * q[i][k][1];
        q[i][j][1] -= dot[0] * q[i][k][1] + dot[1] * q[i][k][0];
      }
    }
    {
      double norm = 0.0;
      for (i = 0; i < nr; i++) {
        norm += q[i][j][0] * q[i][j][0] + q[i][j][1] * q[i][j][1];
      }
      norm = sqrt(norm);
      for (i = 0; i < nr; i++) {
        q[i][j][0] /= norm;
        q[i][j][1] /= norm;
      }
    }
    lambda[j] = lo + (hi - lo) * rand() / (double)RAND_MAX;
  }

  for (i = 0; i < nr; i++) {
    for (j = 0; j < nr; j++) {
      m[i][j][0] = 0.0;
      m[i][j][1] = 0.0;
      for (k = 0; k < nr; k++) {
        m[i][j][0] += n0 * lambda[k] * (q[i][k][0] * q[j][k][0] + q[i][k][1] * q[j][k][1]);
        m[i][j][1] += n0 * lambda[k] * (q[i][k][1] * q[j][k][0] - q[i][k][0] * q[j][k][1]);
      }
    }
  }
}

/* Noise level and whitening matrix of a record, returns the floored flag */
static int whiten_record(const cov_record_t *c, uint32_t n0_floor, uint32_t delta, vol_cplx_t w[4][4], double *n0,
                         int *clamped)
{
  int64_t mant;
  int exp;
  int floored;
  *clamped = vol_n0(c->diag, c->nr, c->e_h, c->e_r, n0_floor, &mant, &exp);
  *n0 = ldexp((double)mant, 2 * exp - 14);
  vol_whiten(c->diag, c->off, c->nr, c->e_h, c->e_r, mant, exp, *clamped, delta, w, &floored);
  return floored;
}

/* Largest deviation of W from the identity in LSBs */
static int64_t whiten_from_identity(const vol_cplx_t w[4][4], int nr)
{
  int64_t worst = 0;
  int r;
  int s;
  for (r = 0; r < nr; r++) {
    for (s = 0; s <= r; s++) {
      int64_t re = w[r][s].re - (r == s ? 16384 : 0);
      int64_t im = w[r][s].im;
      re = re < 0 ? -re : re;
      im = im < 0 ? -im : im;
      worst = re > worst ? re : worst;
      worst = im > worst ? im : worst;
    }
  }
  return worst;
}

/* Exact whitening matrix of a record in double precision at the noise level n0, NaN entries when not PD */
static void whiten_exact(const cov_record_t *c, double n0, double delta, double w[4][4][2])
{
  double l[4][4][2];
  int i;
  int j;
  int k;

  memset(l, 0, sizeof(l));
  memset(w, 0, sizeof(double) * 32);
  for (j = 0; j < c->nr; j++) {
    double d[2];
    cov_entry(c, j, j, d);
    d[0] = d[0] / n0 + delta;
    for (k = 0; k < j; k++) {
      d[0] -= l[j][k][0] * l[j][k][0] + l[j][k][1] * l[j][k][1];
    }
    l[j][j][0] = sqrt(d[0]);
    for (i = j + 1; i < c->nr; i++) {
      double a[2];
      cov_entry(c, i, j, a);
      a[0] /= n0;
      a[1] /= n0;
      for (k = 0; k < j; k++) {
        a[0] -= l[i][k][0] * l[j][k][0] + l[i][k][1] * l[j][k][1];
        a[1] -= l[i][k][1] * l[j][k][0] - l[i][k][0] * l[j][k][1];
      }
      l[i][j][0] = a[0] / l[j][j][0];
      l[i][j][1] = a[1] / l[j][j][0];
    }
  }
  for (j = 0; j < c->nr; j++) {
    w[j][j][0] = 1.0 / l[j][j][0];
    for (i = j + 1; i < c->nr; i++) {
      double acc[2] = {0.0, 0.0};
      for (k = j; k < i; k++) {
        acc[0] += l[i][k][0] * w[k][j][0] - l[i][k][1] * w[k][j][1];
        acc[1] += l[i][k][0] * w[k][j][1] + l[i][k][1] * w[k][j][0];
      }
      w[i][j][0] = -acc[0] / l[i][i][0];
      w[i][j][1] = -acc[1] / l[i][i][0];
    }
  }
  for (i = 0; i < c->nr; i++) {
    for (j = 0; j <= i; j++) {
      w[i][j][0] *= sqrt(1.0 + delta);
      w[i][j][1] *= sqrt(1.0 + delta);
    }
  }
}

/* Largest entry of |W R W^H / n0 - I| with the fixed-point W */
static double whiten_residual(const cov_record_t *c, const vol_cplx_t w[4][4], double n0)
{
  double worst = 0.0;
  int i;
  int j;
  int r;
  int s;

  for (i = 0; i < c->nr; i++) {
    for (j = 0; j < c->nr; j++) {
      double acc[2] = {0.0, 0.0};
      double dev;
      for (r = 0; r <= i; r++) {
        for (s = 0; s <= j; s++) {
          double rs[2];
          double a[2];
          double wr = w[i][r].re / WHITEN_ONE;
          double wi = w[i][r].im / WHITEN_ONE;
          double vr = w[j][s].re / WHITEN_ONE;
          double vi = -w[j][s].im / WHITEN_ONE;
          cov_entry(c, r, s, rs);
          a[0] = wr * rs[0] - wi * rs[1];
          a[1] = wr * rs[1] + wi * rs[0];
          acc[0] += a[0] * vr - a[1] * vi;
          acc[1] += a[0] * vi + a[1] * vr;
        }
      }
      dev = hypot(acc[0] / n0 - (i == j ? 1.0 : 0.0), acc[1] / n0);
      worst = dev > worst ? dev : worst;
    }
  }
  return worst;
}

/* White and zero covariances give the identity */
static void test_whiten_identity(void)
{
  static const int diag_values[] = {1024, 3000, 16384, 40000, 65535, 1};
  static const uint32_t deltas[] = {16, 0x400, 0x4000, 0xFFFF};
  int64_t worst_white = 0;
  int64_t worst_zero = 0;
  int white_floored = 0;
  int zero_floored = 0;
  int cases = 0;
  int nr;
  int e_h;
  int e_r;
  int i;
  int d;
  char what[128];

  printf("whitening of white and zero covariances\n");
  for (nr = 2; nr <= 4; nr++) {
    for (d = 0; d < 4; d++) {
      cov_record_t c;
      vol_cplx_t w[4][4];
      double n0;
      int clamped;

      for (e_h = 0; e_h <= 3; e_h++) {
        for (e_r = 0; e_r <= 15; e_r += 3) {
          for (i = 0; i < 6; i++) {
            int r;
            memset(&c, 0, sizeof(c));
            c.nr = nr;
            c.e_h = e_h;
            c.e_r = e_r;
            for (r = 0; r < 4; r++) {
              c.diag[r] = (uint16_t)(r < nr ? diag_values[i] : 12345);
            }
            white_floored += whiten_record(&c, 0x40000, deltas[d], w, &n0, &clamped);
            if (whiten_from_identity(w, nr) > worst_white) {
              worst_white = whiten_from_identity(w, nr);
            }
            cases++;
          }
        }
      }

      /* Zero covariance, which the clamp always catches */
      memset(&c, 0, sizeof(c));
      c.nr = nr;
      zero_floored += whiten_record(&c, 0x40000 + 0x1234 * d, deltas[d], w, &n0, &clamped);
      zero_floored += !clamped;
      if (whiten_from_identity(w, nr) > worst_zero) {
        worst_zero = whiten_from_identity(w, nr);
      }
    }
  }
  snprintf(what, sizeof(what), "white covariance: W = I within %lld LSB over %d cases, %d floored",
           (long long)worst_white, cases, white_floored);
  check(worst_white <= 1 && white_floored == 0, what);
  printf("  %s\n", what);
  snprintf(what, sizeof(what), "zero covariance with the clamp (R2-2): W = I within %lld LSB, %d floored or unclamped",
           (long long)worst_zero, zero_floored);
  check(worst_zero <= 1 && zero_floored == 0, what);
  printf("  %s\n", what);
}

/* Least distance of a pivot of rho + delta I from delta in double, with pivots floored as the model does */
static double whiten_pivot_margin(const cov_record_t *c, double n0, double delta, int *below)
{
  double l[4][4][2];
  double nearest = 1e300;
  int i;
  int j;
  int k;

  memset(l, 0, sizeof(l));
  *below = 0;
  for (j = 0; j < c->nr; j++) {
    double d[2];
    cov_entry(c, j, j, d);
    d[0] = d[0] / n0 + delta;
    for (k = 0; k < j; k++) {
      d[0] -= l[j][k][0] * l[j][k][0] + l[j][k][1] * l[j][k][1];
    }
    nearest = fabs(d[0] - delta) < nearest ? fabs(d[0] - delta) : nearest;
    if (d[0] < delta) {
      d[0] = delta;
      *below = 1;
    }
    l[j][j][0] = sqrt(d[0]);
    for (i = j + 1; i < c->nr; i++) {
      double a[2];
      cov_entry(c, i, j, a);
      a[0] /= n0;
      a[1] /= n0;
      for (k = 0; k < j; k++) {
        a[0] -= l[i][k][0] * l[j][k][0] + l[i][k][1] * l[j][k][1];
        a[1] -= l[i][k][1] * l[j][k][0] - l[i][k][0] * l[j][k][1];
      }
      l[i][j][0] = a[0] / l[j][j][0];
      l[i][j][1] = a[1] / l[j][j][0];
    }
  }
  return nearest;
}

/* Covariances that are not positive definite once rounded into the record */
static void test_whiten_indefinite(void)
{
  static const uint32_t deltas[] = {0x400, 16};
  const double margin = 1.0 / 256;
  char what[192];
  int d;

  printf("whitening of covariances that are not positive definite\n");
  srand(41);
  for (d = 0; d < 2; d++) {
    double dv = deltas[d] / 65536.0;
    double bound = sqrt(1.0 + 1.0 / dv);
    int expected_floor = 0;
    int expected_clean = 0;
    int wrong = 0;
    int saturated = 0;
    double worst_diag = 0.0;
    int n;

    /* Take rank-one covariances with coarse mantissas, so that the rounding decides the sign of the last pivots */
    for (n = 0; n < 4000; n++) {
      int nr = 2 + n % 3;
      double m[4][4][2];
      double v[4][2];
      cov_record_t c;
      vol_cplx_t w[4][4];
      double n0;
      double nearest;
      int clamped;
      int floored;
      int below;
      int r;
      int s;

      for (r = 0; r < nr; r++) {
        v[r][0] = gauss() * 300.0;
        v[r][1] = gauss() * 300.0;
      }
      for (r = 0; r < nr; r++) {
        for (s = 0; s < nr; s++) {
          m[r][s][0] = v[r][0] * v[s][0] + v[r][1] * v[s][1];
          m[r][s][1] = v[r][1] * v[s][0] - v[r][0] * v[s][1];
        }
      }
      cov_from_matrix(m, nr, n % 2, 40.0 + 400.0 * (n % 5), &c);
      floored = whiten_record(&c, 0x40000, deltas[d], w, &n0, &clamped);
      if (clamped) {
        continue;
      }

      /* Classify in double, skipping records with a pivot within the margin of the loading */
      nearest = whiten_pivot_margin(&c, n0, dv, &below);
      if (nearest < margin) {
        continue;
      }
      if (below) {
        expected_floor++;
        wrong += !floored;
      } else {
        expected_clean++;
        wrong += floored;
      }

      /* Bound the matrix by the gain of a pivot at the loading */
      for (r = 0; r < nr; r++) {
        double gain = w[r][r].re / WHITEN_ONE;
        worst_diag = gain > worst_diag ? gain : worst_diag;
        for (s = 0; s <= r; s++) {
          if (llabs(w[r][s].re) >= ((int64_t)1 << 29) - 1 || llabs(w[r][s].im) >= ((int64_t)1 << 29) - 1) {
            saturated++;
          }
        }
      }
    }

    snprintf(what, sizeof(what), "DELTA %u: %d rank-one rounded records must floor and %d must not, %d wrong flags",
             deltas[d], expected_floor, expected_clean, wrong);
    check(expected_floor >= 100 && expected_clean >= 50 && wrong == 0, what);
    printf("  %s\n", what);
    snprintf(what, sizeof(what), "DELTA %u: largest diagonal gain %.2f against sqrt(1 + 1/delta) = %.2f, %d entries "
             "saturated", deltas[d], worst_diag, bound, saturated);
    printf("  %s\n", what);

    check(worst_diag <= bound + 1e-3, what);
  }

  /* Add a plainly indefinite pair, |R01| above the diagonal */
  {
    cov_record_t c;
    vol_cplx_t w[4][4];
    double n0;
    int clamped;
    memset(&c, 0, sizeof(c));
    c.nr = 2;
    c.diag[0] = 20000;
    c.diag[1] = 20000;
    c.off[0].re = 24000;
    check(whiten_record(&c, 0x40000, 0x400, w, &n0, &clamped) == 1, "|R01| = 1.2 R00: floored");
    check(w[1][1].re <= (int64_t)(WHITEN_ONE * sqrt(65.0)) + 2 && w[1][1].re > 0,
          "|R01| = 1.2 R00: W11 within the gain bound");
  }
}

/* Random correlated covariances against the double-precision whitening */
static void test_whiten_random(void)
{
  static const uint32_t deltas[] = {16, 0x400};
  char what[160];
  int d;

  printf("whitening of random correlated covariances\n");
  srand(43);
  for (d = 0; d < 2; d++) {
    double worst_residual = 0.0;
    double worst_entry = 0.0;
    int floored_count = 0;
    int tested = 0;
    int n;

    for (n = 0; n < 2000; n++) {
      int nr = 2 + n % 3;
      double m[4][4][2];
      double exact[4][4][2];
      cov_record_t c;
      vol_cplx_t w[4][4];
      double n0;
      int clamped;
      int r;
      int s;

      /* Keep every eigenvalue at least 1/4 of N0, so that the loading moves W R W^H by at most 4 delta */
      cov_random(nr, ldexp(1.0, 10 + n % 12), 0.25, 1.75, m);
      cov_from_matrix(m, nr, n % 3, 60000.0, &c);
      floored_count += whiten_record(&c, 0x40000, deltas[d], w, &n0, &clamped);
      if (clamped) {
        continue;
      }
      tested++;
      whiten_exact(&c, n0, deltas[d] / 65536.0, exact);
      for (r = 0; r < nr; r++) {
        for (s = 0; s <= r; s++) {
          double e = hypot(w[r][s].re / WHITEN_ONE - exact[r][s][0], w[r][s].im / WHITEN_ONE - exact[r][s][1]);
          worst_entry = e > worst_entry ? e : worst_entry;
        }
      }
      if (deltas[d] == 16) {
        double res = whiten_residual(&c, w, n0);
        worst_residual = res > worst_residual ? res : worst_residual;
      }
    }
    snprintf(what, sizeof(what), "DELTA %u, %d unclamped covariances: W within %.2e of the exact whitening (limit 1e-3), "
             "%d floored", deltas[d], tested, worst_entry, floored_count);
    check(worst_entry <= 1e-3 && floored_count == 0 && tested >= 1500, what);
    printf("  %s\n", what);
    if (deltas[d] == 16) {
      snprintf(what, sizeof(what), "DELTA %u: |W R W^H / N0 - I| at most %.2e (limit 2e-3)", deltas[d],
               worst_residual);
      check(worst_residual <= 2e-3, what);
      printf("  %s\n", what);
    }
  }
}

/* The DPI entry packs and unpacks in the documented order */
static void test_whiten_dpi(void)
{
  long long in_words[23];
  long long out_words[21];
  cov_record_t c;
  vol_cplx_t w[4][4];
  double m[4][4][2];
  double n0;
  int64_t mant;
  int exp;
  int clamped;
  int floored;
  int same = 1;
  int i;
  int r;
  int s;

  printf("whitening DPI entry\n");
  srand(47);
  cov_random(4, 5000.0, 0.3, 1.7, m);
  cov_from_matrix(m, 4, 1, 30000.0, &c);
  clamped = vol_n0(c.diag, 4, c.e_h, c.e_r, 0x40000, &mant, &exp);
  floored = whiten_record(&c, 0x40000, 0x400, w, &n0, &clamped);
  for (i = 0; i < 4; i++) {
    in_words[i] = c.diag[i];
  }
  for (i = 0; i < 6; i++) {
    in_words[4 + 2 * i] = c.off[i].re;
    in_words[5 + 2 * i] = c.off[i].im;
  }
  in_words[16] = 4;
  in_words[17] = c.e_h;
  in_words[18] = c.e_r;
  in_words[19] = mant;
  in_words[20] = exp;
  in_words[21] = clamped;
  in_words[22] = 0x400;
  vol_dpi_whiten(in_words, out_words);
  i = 0;
  for (r = 0; r < 4; r++) {
    for (s = 0; s <= r; s++) {
      same = same && out_words[i] == w[r][s].re && out_words[i + 1] == w[r][s].im;
      i += 2;
    }
  }
  same = same && out_words[20] == floored;
  check(same, "vol_dpi_whiten equals vol_whiten");
}

/* One-group job with the noise drawn from the covariance m, whose off-diagonal entries the record leaves 0
   when diagonal_only is set */
static void whiten_job_fill(const job_args_t *a, double amp, double m[4][4][2], int diagonal_only, int *labels)
{
  int levels = vol_levels(a->mod);
  int q = vol_bits(a->mod);
  double cq = 1.0 / sqrt(2.0 * (levels * levels - 1) / 3.0);
  double chol[4][4][2];
  cov_record_t c;
  uint64_t base = GRP_BASE;
  int sc;
  int sym;
  int r;
  int s;
  int l;
  int k;

  vol_mem_clear();
  vol_exp_clear();
  vol_expf_clear();

  /* Write the record, the covariance at channel exponent 0 */
  cov_from_matrix(m, a->nr, 0, 60000.0, &c);
  for (r = 0; r < 4; r++) {
    wr16(base + 2 * r, c.diag[r]);
  }
  for (k = 0; k < 6 && !diagonal_only; k++) {
    wr_cplx(base + 8 + 4 * k, (int)c.off[k].re, (int)c.off[k].im);
  }
  vol_mem_wr(base + 32, (uint8_t)(c.e_r << 4));

  /* Factor the covariance to colour the noise */
  memset(chol, 0, sizeof(chol));
  for (s = 0; s < a->nr; s++) {
    double d = m[s][s][0];
    for (k = 0; k < s; k++) {
      d -= chol[s][k][0] * chol[s][k][0] + chol[s][k][1] * chol[s][k][1];
    }
    chol[s][s][0] = sqrt(d);
    for (r = s + 1; r < a->nr; r++) {
      double x[2] = {m[r][s][0], m[r][s][1]};
      for (k = 0; k < s; k++) {
        x[0] -= chol[r][k][0] * chol[s][k][0] + chol[r][k][1] * chol[s][k][1];
        x[1] -= chol[r][k][1] * chol[s][k][0] - chol[r][k][0] * chol[s][k][1];
      }
      chol[r][s][0] = x[0] / chol[s][s][0];
      chol[r][s][1] = x[1] / chol[s][s][0];
    }
  }

  for (sc = 0; sc < a->nsc; sc++) {
    double h[4][4][2];
    put_random_channel(a, sc, amp, h);
    for (sym = 0; sym < a->nsym; sym++) {
      double z[4][2];
      int a_i[4];
      int a_q[4];
      for (l = 0; l < a->nt; l++) {
        int label = rand() % (1 << q);
        labels[(sym * a->nsc + sc) * a->nt + l] = label;
        vol_map(a->mod, (unsigned)label, &a_i[l], &a_q[l]);
      }
      for (r = 0; r < a->nr; r++) {
        z[r][0] = gauss() / sqrt(2.0);
        z[r][1] = gauss() / sqrt(2.0);
      }
      for (r = 0; r < a->nr; r++) {
        double y_re = 0.0;
        double y_im = 0.0;
        for (k = 0; k <= r; k++) {
          y_re += chol[r][k][0] * z[k][0] - chol[r][k][1] * z[k][1];
          y_im += chol[r][k][0] * z[k][1] + chol[r][k][1] * z[k][0];
        }
        for (l = 0; l < a->nt; l++) {
          y_re += cq * (h[r][l][0] * a_i[l] - h[r][l][1] * a_q[l]);
          y_im += cq * (h[r][l][0] * a_q[l] + h[r][l][1] * a_i[l]);
        }
        wr_cplx(Y_BASE + (((uint64_t)sym * a->nsc + sc) * a->nr + r) * 4, (int)vol_sat((int64_t)floor(y_re + 0.5), 16),
                (int)vol_sat((int64_t)floor(y_im + 0.5), 16));
      }
    }
  }
}

/* LLR bytes whose sign disagrees with the sent bit, zeros counted as wrong */
static int whiten_sign_errors(const job_args_t *a, const int *labels)
{
  int q = vol_bits(a->mod);
  int wrong = 0;
  int sym;
  int sc;
  int l;
  int b;

  for (sym = 0; sym < a->nsym; sym++) {
    for (sc = 0; sc < a->nsc; sc++) {
      for (l = 0; l < a->nt; l++) {
        int label = labels[(sym * a->nsc + sc) * a->nt + l];
        for (b = 0; b < q; b++) {
          int bit = (label >> (q - 1 - b)) & 1;
          int8_t x = exp_llr(a, sym, sc, l, b);
          wrong += bit ? x >= 0 : x <= 0;
        }
      }
    }
  }
  return wrong;
}

/* Equicorrelated noise: correlation rho between every pair of antennas, per-antenna power n0 */
static void cov_equicorrelated(int nr, double n0, double rho, double m[4][4][2])
{
  int r;
  int s;
  memset(m, 0, sizeof(double) * 32);
  for (r = 0; r < nr; r++) {
    for (s = 0; s < nr; s++) {
      m[r][s][0] = r == s ? n0 : rho * n0;
    }
  }
}

/* Job-level effect of whitening: signs at high SNR, counters, the zero covariance and the double path */
static void test_whiten_job(void)
{
  static const int shapes[][4] = {
      /* NT, NR, mod, mode */
      {1, 2, 1, VOL_MODE_EXACT}, {2, 4, 1, VOL_MODE_EXACT}, {2, 4, 0, VOL_MODE_LINEAR}, {3, 4, 0, VOL_MODE_TRELLIS}};
  static int labels[14 * 48 * 4];
  const double amp = 2048.0;
  char what[160];
  job_args_t a;
  int i;

  printf("whitening in jobs\n");
  srand(53);

  /* Compare LLR signs with and without the off-diagonal entries of an equicorrelated covariance */
  for (i = 0; i < 4; i++) {
    double m[4][4][2];
    int wrong_white;
    int wrong_plain;
    int whiten;
    int status;

    default_args(&a);
    a.nt = shapes[i][0];
    a.nr = shapes[i][1];
    a.mod = shapes[i][2];
    a.mode = shapes[i][3];
    a.nsc = 48;
    a.nsym = 2;
    a.llr_scale = 8;
    a.n0_floor = 0x40000;
    cov_equicorrelated(a.nr, amp * amp * 0.5, 0.995, m);
    whiten_job_fill(&a, amp, m, 0, labels);
    if (a.mode == VOL_MODE_TRELLIS) {
      status = vol_model_job(a.tag, shape_word(&a), 4 | (4 << 8), size_word(&a), (uint32_t)a.llr_scale, CH_BASE,
                             GRP_BASE, Y_BASE, LA_BASE, LLR_BASE, a.status_addr, 0, a.n0_floor, 16, a.clip_level,
                             a.clip_shift, 0);
    } else {
      status = vol_model_job(a.tag, shape_word(&a), 0, size_word(&a), (uint32_t)a.llr_scale, CH_BASE, GRP_BASE,
                             Y_BASE, LA_BASE, LLR_BASE, a.status_addr, 0, a.n0_floor, 16, a.clip_level,
                             a.clip_shift, 0);
    }
    wrong_white = whiten_sign_errors(&a, labels);
    whiten = vol_model_last_count(VOL_COUNT_WHITEN);

    /* Run the same samples with the off-diagonal entries cleared */
    for (int k = 0; k < 24; k++) {
      vol_mem_wr(GRP_BASE + 8 + k, 0);
    }
    vol_exp_clear();
    if (a.mode == VOL_MODE_TRELLIS) {
      vol_model_job(a.tag, shape_word(&a), 4 | (4 << 8), size_word(&a), (uint32_t)a.llr_scale, CH_BASE, GRP_BASE,
                    Y_BASE, LA_BASE, LLR_BASE, a.status_addr, 0, a.n0_floor, 16, a.clip_level, a.clip_shift, 0);
    } else {
      vol_model_job(a.tag, shape_word(&a), 0, size_word(&a), (uint32_t)a.llr_scale, CH_BASE, GRP_BASE, Y_BASE,
                    LA_BASE, LLR_BASE, a.status_addr, 0, a.n0_floor, 16, a.clip_level, a.clip_shift, 0);
    }
    wrong_plain = whiten_sign_errors(&a, labels);
    snprintf(what, sizeof(what),
             "mode %d NT=%d NR=%d mod %d, correlation 0.995: %d wrong LLR signs whitened, %d with the diagonal only",
             a.mode, a.nt, a.nr, a.mod, wrong_white, wrong_plain);
    check(status == VOL_STATUS_OK && wrong_white == 0 && wrong_plain > 0 && whiten == 0, what);
    printf("  %s\n", what);
  }

  /* Zero covariance with the clamp against a white covariance at the floor (R2-2) */
  {
    double m[4][4][2];
    int differ = 0;
    int far = 0;
    int clamps;
    int n = 48 * 2 * 2 * 4;
    int8_t white[48 * 2 * 2 * 4];

    default_args(&a);
    a.nt = 2;
    a.nr = 2;
    a.mod = 1;
    a.nsc = 48;
    a.nsym = 2;
    a.n0_floor = 0x100000;
    cov_equicorrelated(2, 4096.0, 0.0, m);
    whiten_job_fill(&a, amp, m, 0, labels);
    vol_model_job(a.tag, shape_word(&a), 0, size_word(&a), (uint32_t)a.llr_scale, CH_BASE, GRP_BASE, Y_BASE, LA_BASE,
                  LLR_BASE, a.status_addr, 0, a.n0_floor, 0x400, a.clip_level, a.clip_shift, 0);
    clamps = vol_model_last_count(VOL_COUNT_CLAMPS);
    for (i = 0; i < n; i++) {
      white[i] = (int8_t)vol_exp_rd(LLR_BASE + i);
    }
    for (i = 0; i < 8; i++) {
      vol_mem_wr(GRP_BASE + i, 0);
    }
    vol_exp_clear();
    vol_model_job(a.tag, shape_word(&a), 0, size_word(&a), (uint32_t)a.llr_scale, CH_BASE, GRP_BASE, Y_BASE, LA_BASE,
                  LLR_BASE, a.status_addr, 0, a.n0_floor, 0x400, a.clip_level, a.clip_shift, 0);
    for (i = 0; i < n; i++) {
      int x = (int8_t)vol_exp_rd(LLR_BASE + i);
      differ += x != white[i];
      far += abs(x - white[i]) > 1;
    }
    snprintf(what, sizeof(what),
             "zero covariance with the clamp (R2-2): %d of %d LLRs differ from white noise at the floor, %d by more "
             "than 1, CLAMPS %d then %d, WHITEN %d",
             differ, n, far, clamps, vol_model_last_count(VOL_COUNT_CLAMPS), vol_model_last_count(VOL_COUNT_WHITEN));
    check(far == 0 && clamps == 0 && vol_model_last_count(VOL_COUNT_CLAMPS) == 1 &&
              vol_model_last_count(VOL_COUNT_WHITEN) == 0,
          what);
    printf("  %s\n", what);
  }

  /* Two groups, the second not positive definite: one group counted with its event flag */
  {
    double m[4][4][2];
    default_args(&a);
    a.nt = 1;
    a.nr = 3;
    a.nsc = 96;
    a.n0_floor = 0x40000;
    cov_equicorrelated(3, 20000.0, 0.3, m);
    whiten_job_fill(&a, amp, m, 0, labels);
    for (i = 0; i < 64; i++) {
      vol_mem_wr(GRP_BASE + 64 + i, vol_mem_rd(GRP_BASE + i));
    }
    wr_cplx(GRP_BASE + 64 + 8 + 4 * 3, 30000, 30000);
    vol_model_job(a.tag, shape_word(&a), 0, size_word(&a), (uint32_t)a.llr_scale, CH_BASE, GRP_BASE, Y_BASE, LA_BASE,
                  LLR_BASE, a.status_addr, 0, a.n0_floor, 0x400, a.clip_level, a.clip_shift, 0);
    snprintf(what, sizeof(what), "indefinite second group: WHITEN %d, EVENTS %02x, status bytes 12-13 %02x %02x",
             vol_model_last_count(VOL_COUNT_WHITEN), vol_exp_rd(STATUS_BASE + 4),
             vol_exp_rd(STATUS_BASE + VOL_REC_WHITEN), vol_exp_rd(STATUS_BASE + VOL_REC_WHITEN + 1));
    check(vol_model_last_count(VOL_COUNT_WHITEN) == 1 && (vol_exp_rd(STATUS_BASE + 4) & 0x40) &&
              status_word(VOL_REC_WHITEN, 2) == 1,
          what);
    printf("  %s\n", what);
  }

  /* Fixed point against the double path under correlated noise */
  for (i = 0; i < 4; i++) {
    double m[4][4][2];
    long total = 0;
    long far = 0;
    double worst = 0.0;
    int q;
    int k;

    default_args(&a);
    a.nt = 1 + (i & 1);
    a.nr = 4;
    a.mod = 1 + (i >> 1);
    a.nsc = 48;
    a.nsym = 2;
    a.llr_scale = 32;
    a.n0_floor = 0x40000;
    q = vol_bits(a.mod);
    cov_random(4, amp * amp * 0.03, 0.1, 1.9, m);
    whiten_job_fill(&a, amp, m, 0, labels);
    vol_model_job(a.tag, shape_word(&a), 0, size_word(&a), (uint32_t)a.llr_scale, CH_BASE, GRP_BASE, Y_BASE, LA_BASE,
                  LLR_BASE, a.status_addr, 0, a.n0_floor, 0x400, a.clip_level, a.clip_shift, 0);
    vol_model_job_float(a.tag, shape_word(&a), 0, size_word(&a), (uint32_t)a.llr_scale, CH_BASE, GRP_BASE, Y_BASE,
                        LA_BASE, LLR_BASE, a.status_addr, 0, a.n0_floor, 0x400, a.clip_level, a.clip_shift, 0);
    for (k = 0; k < a.nsc * a.nsym * a.nt * q; k++) {
      int fixed = (int8_t)vol_exp_rd(LLR_BASE + k);
      double x = vol_expf_rd(LLR_BASE + k);
      double ref = x > 127.0 ? 127.0 : (x < -127.0 ? -127.0 : x);
      total++;
      far += fabs(fixed - ref) > 2.0;
      worst = fabs(fixed - ref) > worst ? fabs(fixed - ref) : worst;
    }
    snprintf(what, sizeof(what), "correlated noise, mod %d NT=%d: %ld of %ld LLRs off the double path by more than 2, "
             "worst %.2f", a.mod, a.nt, far, total, worst);
    check(far * 400 <= total, what);
    printf("  %s\n", what);
  }
}

static void test_whiten(void)
{
  test_whiten_identity();
  test_whiten_indefinite();
  test_whiten_random();
  test_whiten_dpi();
  test_whiten_job();
}

/* A priori input against saturated distances */

#define PRIOR_SC 12
#define PRIOR_SYM 2
#define PRIOR_RES (PRIOR_SC * PRIOR_SYM)
#define PRIOR_FLOOR 0x040000u

enum { PRIOR_NEAR, PRIOR_FAR, PRIOR_CLAMPED, PRIOR_KINDS };

/* Write a one-group job of the given input class, leaving the a priori bytes to prior_run */
static void prior_fill(const job_args_t *a, int kind)
{
  int levels = vol_levels(a->mod);
  int q = vol_bits(a->mod);
  double cq = 1.0 / sqrt(2.0 * (levels * levels - 1) / 3.0);
  double amp = kind == PRIOR_NEAR ? TRELLIS_AMP : 300.0;
  double n0 = TRELLIS_AMP * TRELLIS_AMP * 0.25;
  double h[PRIOR_SC][4][4][2];
  int sc;
  int sym;
  int r;
  int l;

  vol_mem_clear();
  vol_exp_clear();

  /* Set the covariance: 6 dB, a small white level, or zero for the clamp */
  if (kind == PRIOR_NEAR) {
    put_group(0, (int)(n0 / 256.0 + 0.5), 0, 8);
  } else {
    put_group(0, kind == PRIOR_FAR ? 4000 : 0, 0, 0);
  }

  for (sc = 0; sc < a->nsc; sc++) {
    put_random_channel(a, sc, amp, h[sc]);
  }

  for (sym = 0; sym < a->nsym; sym++) {
    for (sc = 0; sc < a->nsc; sc++) {
      int a_i[4];
      int a_q[4];
      for (l = 0; l < a->nt; l++) {
        vol_map(a->mod, (unsigned)(rand() % (1 << q)), &a_i[l], &a_q[l]);
      }
      for (r = 0; r < a->nr; r++) {
        double y_re = 8000.0 * gauss();
        double y_im = 8000.0 * gauss();
        if (kind == PRIOR_NEAR) {
          y_re = gauss() * sqrt(n0 / 2.0);
          y_im = gauss() * sqrt(n0 / 2.0);
          for (l = 0; l < a->nt; l++) {
            y_re += cq * (h[sc][r][l][0] * a_i[l] - h[sc][r][l][1] * a_q[l]);
            y_im += cq * (h[sc][r][l][0] * a_q[l] + h[sc][r][l][1] * a_i[l]);
          }
        }
        wr_cplx(Y_BASE + (((uint64_t)sym * a->nsc + sc) * a->nr + r) * 4, (int)vol_sat((int64_t)floor(y_re + 0.5), 16),
                (int)vol_sat((int64_t)floor(y_im + 0.5), 16));
      }
    }
  }
}

/* Run the job with the given a priori bytes and read its LLRs, returns the status code */
static int prior_run(const job_args_t *a, int u, int p, int purge_en, const int8_t *la, int8_t *llr)
{
  int n = a->nsym * a->nsc * a->nt * vol_bits(a->mod);
  int code;
  int i;

  for (i = 0; i < n; i++) {
    vol_mem_wr(LA_BASE + (uint64_t)i, (uint8_t)la[i]);
  }
  vol_exp_clear();
  code = run_search_job(a, u, p, purge_en);
  linear_read(a, llr);
  return code;
}

static int prior_gap(int x, int y)
{
  return x > y ? x - y : y - x;
}

typedef struct {
  long runs;
  long failed_runs;
  long bits;
  long own_moved;
  int own_worst;
  long other_moved;
  long outputs;
  long zero;
} prior_count_t;

/* Give every RE one nonzero byte per run, at most eight runs that reach every bit, and compare them with the run
   where every byte is 0 */
static void prior_compare(const job_args_t *a, int u, int p, int purge_en, prior_count_t *c)
{
  static const int extremes[4] = {-128, 127, -1, 1};
  static int8_t la[PRIOR_RES * 32];
  static int8_t base[PRIOR_RES * 32];
  static int8_t out[PRIOR_RES * 32];
  int per_re = a->nt * vol_bits(a->mod);
  int res = a->nsym * a->nsc;
  int rounds = per_re < 8 ? per_re : 8;
  int round;
  int re;
  int i;

  /* Run every byte at 0 */
  memset(la, 0, sizeof(la));
  c->runs++;
  c->failed_runs += prior_run(a, u, p, purge_en, la, base) != VOL_STATUS_OK;
  for (i = 0; i < res * per_re; i++) {
    c->outputs++;
    c->zero += base[i] == 0;
  }

  for (round = 0; round < rounds; round++) {
    memset(la, 0, sizeof(la));
    for (re = 0; re < res; re++) {
      int value = re % 3 == 0 ? extremes[(re / 3 + round) % 4] : rand() % 255 - 127;
      la[re * per_re + (re * rounds + round) % per_re] = (int8_t)(value == 0 ? -128 : value);
    }
    c->runs++;
    c->failed_runs += prior_run(a, u, p, purge_en, la, out) != VOL_STATUS_OK;

    /* Hold the bit with the byte to its plain output, and look for other bits that its prior moves */
    for (re = 0; re < res; re++) {
      int own = re * per_re + (re * rounds + round) % per_re;
      int gap = prior_gap(out[own], base[own]);
      int moved = 0;
      c->bits++;
      c->own_moved += gap > 1;
      c->own_worst = gap > c->own_worst ? gap : c->own_worst;
      for (i = re * per_re; i < (re + 1) * per_re; i++) {
        moved |= i != own && prior_gap(out[i], base[i]) > 1;
      }
      c->other_moved += moved;
    }
  }
}

/* One QPSK layer whose samples no candidate explains, at a clamped noise level */
static void test_prior_filed(void)
{
  static const int bytes[5][2] = {{0, 0}, {0, 100}, {0, -100}, {60, 0}, {100, 0}};
  static const char *const names[3] = {"exact", "trellis", "linear"};
  int8_t llr[PRIOR_SC * 2];
  job_args_t a;
  int mode;
  char what[200];

  printf("a priori input, NT=1 NR=2 QPSK, channel (-10, 210) (0, 470), samples (20900, 12500) (3700, -5600)\n");
  for (mode = 0; mode < 3; mode++) {
    int worst = 0;
    int code;
    int sc;

    default_args(&a);
    a.mode = mode;
    a.apriori = 1;
    a.llr_scale = 0x80;
    a.n0_floor = PRIOR_FLOOR;
    vol_mem_clear();
    vol_exp_clear();
    put_group(0, 1000, 0, 0);
    for (sc = 0; sc < a.nsc; sc++) {
      wr_cplx(CH_BASE + (uint64_t)sc * 32, -10, 210);
      wr_cplx(CH_BASE + (uint64_t)sc * 32 + 4, 0, 470);
      wr_cplx(Y_BASE + (uint64_t)sc * 8, 20900, 12500);
      wr_cplx(Y_BASE + (uint64_t)sc * 8 + 4, 3700, -5600);
      vol_mem_wr(LA_BASE + (uint64_t)sc * 2, (uint8_t)bytes[sc % 5][0]);
      vol_mem_wr(LA_BASE + (uint64_t)sc * 2 + 1, (uint8_t)bytes[sc % 5][1]);
    }
    code = run_search_job(&a, 4, 1, 0);
    linear_read(&a, llr);

    /* Compare the bit that carries each nonzero byte with RE 0, whose bytes are 0 */
    printf("  %s: bytes (0, 0) give (%d, %d)", names[mode], llr[0], llr[1]);
    for (sc = 1; sc < 5; sc++) {
      int bit = bytes[sc][0] != 0 ? 0 : 1;
      int gap = prior_gap(llr[2 * sc + bit], llr[bit]);
      worst = gap > worst ? gap : worst;
      printf(", (%d, %d) give (%d, %d)", bytes[sc][0], bytes[sc][1], llr[2 * sc], llr[2 * sc + 1]);
    }
    printf("\n");
    snprintf(what, sizeof(what), "%s: the bit with the nonzero byte moves by %d from the run without a priori input",
             names[mode], worst);
    check(code == VOL_STATUS_OK && vol_model_last_count(VOL_COUNT_CLAMPS) == 1 && worst <= 1, what);
    printf("  %s, N0 clamped in %d group\n", what, vol_model_last_count(VOL_COUNT_CLAMPS));
  }
}

/* One bit's own byte against every byte 0 on random and hostile REs of every mode */
static void test_prior_own(void)
{
  static const int scales[4] = {0x10, 0x80, 0x01, 0xFF};
  static const char *const names[3] = {"exact", "trellis", "linear"};
  job_args_t a;
  int mode;
  int config = 0;
  char what[200];

  printf("a priori input of one bit against none, every mode, kind and bit, purge off\n");
  srand(21);
  for (mode = 0; mode < 3; mode++) {
    int nt;
    for (nt = 1; nt <= (mode == VOL_MODE_EXACT ? 2 : 4); nt++) {
      int mod;
      for (mod = 0; mod < 4; mod++) {
        prior_count_t count;
        prior_count_t purged;
        int kind;
        int crossed = mod > 0 || (nt > 1 && mode != VOL_MODE_LINEAR);

        memset(&count, 0, sizeof(count));
        memset(&purged, 0, sizeof(purged));
        for (kind = 0; kind < PRIOR_KINDS; kind++) {
          default_args(&a);
          a.mode = mode;
          a.nt = nt;
          a.nr = 4;
          a.mod = mod;
          a.apriori = 1;
          a.nsc = PRIOR_SC;
          a.nsym = PRIOR_SYM;
          a.n0_floor = PRIOR_FLOOR;
          a.llr_scale = scales[config++ % 4];
          prior_fill(&a, kind);
          prior_compare(&a, 4, 4, 0, &count);
          if (mode == VOL_MODE_TRELLIS && nt > 1) {
            prior_compare(&a, 4, 4, 1, &purged);
          }
        }
        snprintf(what, sizeof(what),
                 "%s NT=%d mod %d: %ld of %ld bits move by more than 1 with their own byte (worst %d), %ld runs failed",
                 names[mode], nt, mod, count.own_moved, count.bits, count.own_worst, count.failed_runs);
        check(count.failed_runs == 0 && count.own_moved == 0, what);
        printf("  %s\n", what);
        if (crossed) {
          snprintf(what, sizeof(what), "%s NT=%d mod %d: another bit's byte moves an output in %ld of %ld REs",
                   names[mode], nt, mod, count.other_moved, count.bits);
          check(count.other_moved > 0, what);
          printf("  %s, %ld of %ld plain outputs 0\n", what, count.zero, count.outputs);
        }

        /* Measure the purge apart, because its threshold holds the reference layer's own prior costs */
        if (purged.runs > 0) {
          printf("  %s NT=%d mod %d, purge on (not checked): %ld of %ld bits move by more than 1 (worst %d), "
                 "%ld runs failed\n",
                 names[mode], nt, mod, purged.own_moved, purged.bits, purged.own_worst, purged.failed_runs);
          check(purged.failed_runs == 0, "trellis jobs with the purge end OK");
        }
      }
    }
  }
}

/* Cost entries at the largest K_in hold the whole prior of every bit */
static void test_prior_costs(void)
{
  static const int64_t mants[4] = {16384, 32768, 49152, 65535};
  static const int scales[5] = {1, 2, 3, 16, 255};
  long entries = 0;
  long cut = 0;
  int64_t largest = 0;
  int64_t kin_max = 0;
  int mod;
  char what[160];

  printf("cost entries at the largest K_in\n");
  srand(22);
  for (mod = 0; mod < 4; mod++) {
    int levels = vol_levels(mod);
    int m;
    int s;
    for (m = 0; m < 4; m++) {
      for (s = 0; s < 5; s++) {
        vol_grp_const_t gc;
        int pattern;
        vol_grp_const(mants[m], 5, 0, mod, scales[s], &gc);
        kin_max = gc.kin > kin_max ? gc.kin : kin_max;
        for (pattern = 0; pattern < 4; pattern++) {
          vol_costs_t costs;
          int8_t la[32];
          int l;
          int axis;
          int j;

          /* Disfavour the value 0 of every bit, then the value 1, then mixed signs */
          for (j = 0; j < 32; j++) {
            int negative = pattern == 0 || (pattern == 2 && (j & 2)) || (pattern == 3 && (rand() & 1));
            la[j] = (int8_t)(negative ? -128 : 127);
          }
          vol_costs(4, mod, &gc, 1, la, &costs);
          for (l = 0; l < 4; l++) {
            for (axis = 0; axis < 2; axis++) {
              for (j = 0; j < levels; j++) {
                int a_j = 2 * j - (levels - 1);
                int64_t bias = vol_rnd(gc.mcq2 * ((levels - 1) * (levels - 1) - a_j * a_j), 12);
                int64_t cost = costs.cost[l][axis][j];
                entries++;
                cut += cost != bias + costs.prior[l][axis][j] || costs.prior[l][axis][j] > (1 << 19) ||
                       cost >= VOL_METRIC_MAX;
                largest = cost > largest ? cost : largest;
              }
            }
          }
        }
      }
    }
  }
  snprintf(what, sizeof(what), "%ld of %ld cost entries cut at K_in up to %lld / 4096, largest %lld", cut, entries,
           (long long)kin_max, (long long)largest);
  check(cut == 0 && kin_max >= (1 << 18) - 8, what);
  printf("  %s\n", what);
}

/* Largest final metric of the used grid entries of one ordering. Counts the used entries at or above the metric
   ceiling and the unused entries that do not read 2^22 - 1. */
static int64_t prior_grid_largest(int mod, const int64_t metric[VOL_GRID], long *ceiling, long *idle)
{
  int levels = vol_levels(mod);
  int64_t largest = 0;
  int j_i;
  int j_q;

  for (j_i = 0; j_i < 16; j_i++) {
    for (j_q = 0; j_q < 16; j_q++) {
      int64_t m = metric[16 * j_i + j_q];
      if (j_i >= levels || j_q >= levels) {
        *idle += m != VOL_FINAL_MAX;
        continue;
      }
      largest = m > largest ? m : largest;
      *ceiling += m >= VOL_METRIC_MAX;
    }
  }
  return largest;
}

/* Final metrics of present paths under saturated distances and the largest priors stay below 2^22 - 1 */
static void test_prior_metrics(void)
{
  static const int shapes[3][2] = {{4, 4}, {1, 16}, {16, 1}};
  static vol_trellis_re_in_t in;
  static vol_trellis_re_out_t search;
  static vol_trellis_re_out_t every;
  const int64_t lane_bound = 3 * (int64_t)VOL_METRIC_MAX;
  const int64_t linear_bound = (1 << 20) + (1 << 19);
  int64_t largest[3] = {0, 0, 0};
  long ceiling[3] = {0, 0, 0};
  long grids[2] = {0, 0};
  long minima = 0;
  long over[3] = {0, 0, 0};
  long idle = 0;
  long compared = 0;
  long differ = 0;
  int mod;
  char what[200];

  printf("final metrics under saturated distances and the largest priors\n");
  srand(23);
  for (mod = 0; mod < 4; mod++) {
    int nt;
    for (nt = 1; nt <= 4; nt++) {
      int re;
      for (re = 0; re < 8; re++) {
        vol_cplx_t h[VOL_MAX_ANT][VOL_MAX_LAYERS];
        vol_cplx_t y[VOL_MAX_ANT];
        vol_cplx_t b[VOL_MAX_LAYERS];
        vol_target_t tgt[VOL_MAX_ORDERS];
        vol_grp_const_t gc;
        vol_gram_t gram;
        vol_factor_t f;
        vol_costs_t costs;
        uint16_t diag[VOL_MAX_ANT] = {0, 0, 0, 0};
        int8_t la[32];
        int64_t mant;
        int exp;
        int clamped;
        int r;
        int l;
        int t;

        /* Clamp a zero covariance to a floor of 3.98 * 4^5, so that K_in is near its largest at LLR_SCALE 1/16 */
        clamped = vol_n0(diag, 4, 0, 0, 0x0FF000, &mant, &exp);
        vol_grp_const(mant, exp, clamped, mod, 1, &gc);
        memset(h, 0, sizeof(h));
        for (r = 0; r < 4; r++) {
          for (l = 0; l < nt; l++) {
            h[r][l].re = (int64_t)floor(gauss() * 300.0 + 0.5);
            h[r][l].im = (int64_t)floor(gauss() * 300.0 + 0.5);
          }
          y[r].re = re & 1 ? (rand() & 1 ? 32767 : -32768) : vol_sat((int64_t)floor(gauss() * 8000.0 + 0.5), 16);
          y[r].im = re & 1 ? (rand() & 1 ? 32767 : -32768) : vol_sat((int64_t)floor(gauss() * 8000.0 + 0.5), 16);
        }
        for (l = 0; l < 32; l++) {
          la[l] = (int8_t)(re & 2 ? -128 : (rand() & 1 ? -128 : 127));
        }
        vol_gram(h, 4, nt, mod, &gc, &gram);
        vol_mf_b(&gram, y, 4, nt, gc.n0_exp, b);
        vol_costs(nt, mod, &gc, 1, la, &costs);

        /* Check exact mode */
        if (nt <= 2) {
          vol_chol(gram.g, VOL_MODE_EXACT, nt, mod, &gc, 0, &f);
          for (t = 0; t < f.norders; t++) {
            int64_t metric[VOL_GRID];
            vol_slice_t slice;
            int64_t m;
            memset(&slice, 0, sizeof(slice));
            if (nt == 2) {
              vol_slice_thresholds(mod, &f.ord[t], &costs, &slice);
            }
            vol_mf_solve(&f.ord[t], VOL_MODE_EXACT, nt, mod, b, &tgt[t]);
            vol_sweep_metrics(nt, mod, &f.ord[t], &tgt[t], &costs, &slice, metric);
            m = prior_grid_largest(mod, metric, &ceiling[0], &idle);
            grids[0]++;
            over[0] += m >= VOL_FINAL_MAX || (nt == 1 && m > lane_bound);
            largest[0] = m > largest[0] ? m : largest[0];
          }
        }

        /* Check trellis mode on every shape that fits the modulation */
        vol_chol(gram.g, VOL_MODE_TRELLIS, nt, mod, &gc, 0, &f);
        memset(tgt, 0, sizeof(tgt));
        for (t = 0; t < f.norders; t++) {
          vol_mf_solve(&f.ord[t], VOL_MODE_TRELLIS, nt, mod, b, &tgt[t]);
        }
        for (r = 0; r < 3; r++) {
          if (shapes[r][0] > (1 << vol_bits(mod))) {
            continue;
          }
          vol_trellis_prepare(nt, mod, shapes[r][0], shapes[r][1], re & 1, &f, tgt, &costs, &in);
          vol_trellis_re(&in, &search);
          for (t = 0; t < nt; t++) {
            int64_t m = prior_grid_largest(mod, search.metric[t], &ceiling[1], &idle);
            grids[1]++;
            over[1] += m > lane_bound;
            largest[1] = m > largest[1] ? m : largest[1];
          }

          /* Compare with the exhaustive reference where the search keeps every path */
          if (!(re & 1) && shapes[r][0] * shapes[r][1] >= pow((double)(1 << vol_bits(mod)), nt - 1)) {
            int g;
            vol_trellis_re_exhaustive(&in, &every);
            for (t = 0; t < nt; t++) {
              for (g = 0; g < VOL_GRID; g++) {
                compared++;
                differ += search.metric[t][g] != every.metric[t][g];
              }
            }
          }
        }

        /* Check linear mode */
        vol_mf_solve(&f.ord[0], VOL_MODE_LINEAR, nt, mod, b, &tgt[0]);
        for (l = 0; l < nt; l++) {
          int64_t min[2][VOL_MAX_LEVELS];
          vol_cplx_t xt;
          int64_t w;
          int axis;
          int j;
          vol_linear_estimate(f.pivot[l], tgt[0].sh[l], gc.mcq2, &xt, &w);
          vol_linear_minima(mod, xt, w, (const int64_t(*)[VOL_MAX_LEVELS])costs.prior[l], min);
          for (axis = 0; axis < 2; axis++) {
            for (j = 0; j < vol_levels(mod); j++) {
              minima++;
              ceiling[2] += min[axis][j] >= VOL_METRIC_MAX;
              over[2] += min[axis][j] >= linear_bound;
              largest[2] = min[axis][j] > largest[2] ? min[axis][j] : largest[2];
            }
          }
        }
      }
    }
  }

  snprintf(what, sizeof(what),
           "exact: %ld of %ld grids above their bound, largest %lld, %ld metrics at or above 2^20 - 1", over[0],
           grids[0], (long long)largest[0], ceiling[0]);
  check(over[0] == 0 && ceiling[0] > 0, what);
  printf("  %s\n", what);
  snprintf(what, sizeof(what),
           "trellis: %ld of %ld grids above 3 (2^20 - 1), largest %lld, %ld metrics at or above 2^20 - 1", over[1],
           grids[1], (long long)largest[1], ceiling[1]);
  check(over[1] == 0 && ceiling[1] > 0, what);
  printf("  %s\n", what);
  snprintf(what, sizeof(what),
           "linear: %ld of %ld minima at or above 2^20 + 2^19, largest %lld, %ld at or above 2^20 - 1", over[2],
           minima, (long long)largest[2], ceiling[2]);
  check(over[2] == 0 && ceiling[2] > 0, what);
  printf("  %s\n", what);
  snprintf(what, sizeof(what), "%ld unused grid entries differ from 2^22 - 1", idle);
  check(idle == 0, what);
  printf("  %s\n", what);
  snprintf(what, sizeof(what), "trellis search against the exhaustive reference: %ld of %ld grid entries differ",
           differ, compared);
  check(differ == 0 && compared > 0, what);
  printf("  %s\n", what);
}

static void test_prior(void)
{
  test_prior_costs();
  test_prior_metrics();
  test_prior_filed();
  test_prior_own();
}

int main(void)
{
  test_isq();
  test_factor_isq();
  test_mapping();
  test_outer_points();
  test_descriptor();
  test_events();
  test_slice();
  test_float_agreement();
  test_trellis();
  test_linear();
  test_whiten();
  test_prior();
  printf("test_model: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
