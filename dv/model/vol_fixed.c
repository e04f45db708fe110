/* Fixed-point helpers and constellation */

#include <math.h>

#include "vol_model.h"

int64_t vol_asr(int64_t x, int k)
{
  if (k <= 0) {
    return x;
  }
  if (x >= 0) {
    return x >> k;
  }
  /* Floor the shift explicitly because C leaves >> on negative values to the compiler */
  return -(int64_t)(((uint64_t)(-x) + (((uint64_t)1 << k) - 1)) >> k);
}

int64_t vol_rnd(int64_t x, int k)
{
  if (k > 0) {
    return vol_asr(x + ((int64_t)1 << (k - 1)), k);
  }
  return (int64_t)((uint64_t)x << -k);
}

int64_t vol_sat(int64_t x, int w)
{
  int64_t hi = ((int64_t)1 << (w - 1)) - 1;
  int64_t lo = -((int64_t)1 << (w - 1));
  return x > hi ? hi : (x < lo ? lo : x);
}

int64_t vol_usat(int64_t x, int w)
{
  int64_t hi = ((int64_t)1 << w) - 1;
  return x > hi ? hi : (x < 0 ? 0 : x);
}

static int msb64(uint64_t x)
{
  int n = -1;
  while (x) {
    x >>= 1;
    n++;
  }
  return n;
}

static int floor_div2(int x)
{
  return x >= 0 ? x / 2 : -((-x + 1) / 2);
}

/* Inverse square root table */

int64_t vol_isq_table(int i)
{
  static int64_t table[513];
  static int ready = 0;

  if (i < 128 || i > 512) {
    return 0;
  }
  if (!ready) {
    int k;
    for (k = 128; k <= 512; k++) {
      /* Take n = round(sqrt(2^39 / k)) exactly: (2n-1)^2 k <= 2^41 < (2n+1)^2 k */
      const uint64_t target = (uint64_t)1 << 41;
      uint64_t n = (uint64_t)sqrt((double)((uint64_t)1 << 39) / k);
      while ((2 * n + 1) * (2 * n + 1) * (uint64_t)k <= target) {
        n++;
      }
      while (n > 0 && (2 * n - 1) * (2 * n - 1) * (uint64_t)k > target) {
        n--;
      }
      table[k] = (int64_t)n;
    }
    ready = 1;
  }
  return table[i];
}

void vol_tofloat(uint64_t x, int f, int64_t *mant, int *k)
{
  int kk;
  int s;

  if (x == 0) {
    *mant = 0;
    *k = 0;
    return;
  }
  kk = floor_div2(msb64(x) - f);
  s = 14 - f - 2 * kk;
  *mant = s >= 0 ? (int64_t)(x << s) : (int64_t)(x >> -s);
  *k = kk;
}

void vol_isq(uint64_t x, int f, int64_t *y, int *k)
{
  int64_t mant;
  int64_t i;
  int64_t frac;
  int64_t t0;
  int64_t t1;

  vol_tofloat(x, f, &mant, k);
  if (mant == 0) {
    *y = 0;
    return;
  }
  i = mant >> 7;
  frac = mant & 127;
  t0 = vol_isq_table((int)i);
  t1 = vol_isq_table((int)i + 1);
  *y = t0 + vol_asr((t1 - t0) * frac, 7);
}

/* Constellation */

int vol_levels(int mod)
{
  return 2 << mod;
}

int vol_bits(int mod)
{
  return 2 * (mod + 1);
}

static const int64_t cq_table[4] = {46341, 20724, 10112, 5026};
static const int64_t cq2_table[4] = {32768, 6554, 1560, 386};
static const int64_t cqinv_table[4] = {2, 10, 42, 170};

int64_t vol_cq(int mod)
{
  return cq_table[mod & 3];
}

int64_t vol_cq2(int mod)
{
  return cq2_table[mod & 3];
}

int64_t vol_cqinv(int mod)
{
  return cqinv_table[mod & 3];
}

/* Amplitude of an axis by the nested TS 38.211 formula, first bit in the MSB */
static int axis_amplitude(int mod, unsigned axis_bits)
{
  int n = mod + 1;
  int half = vol_levels(mod) / 2;
  int amp = 0;
  int i;

  for (i = n - 1; i >= 0; i--) {
    int bit = (axis_bits >> (n - 1 - i)) & 1;
    amp = (1 - 2 * bit) * ((half >> i) - amp);
  }
  return amp;
}

int vol_axis_level(int mod, unsigned axis_bits)
{
  return (axis_amplitude(mod, axis_bits) + vol_levels(mod) - 1) / 2;
}

unsigned vol_level_bits(int mod, int level)
{
  unsigned bits;
  for (bits = 0; bits < (unsigned)vol_levels(mod); bits++) {
    if (vol_axis_level(mod, bits) == level) {
      return bits;
    }
  }
  return 0;
}

void vol_map(int mod, unsigned label, int *a_i, int *a_q)
{
  int q = vol_bits(mod);
  int n = q / 2;
  unsigned bits_i = 0;
  unsigned bits_q = 0;
  int i;

  for (i = 0; i < n; i++) {
    unsigned b_even = (label >> (q - 1 - 2 * i)) & 1;
    unsigned b_odd = (label >> (q - 2 - 2 * i)) & 1;
    bits_i = (bits_i << 1) | b_even;
    bits_q = (bits_q << 1) | b_odd;
  }
  *a_i = axis_amplitude(mod, bits_i);
  *a_q = axis_amplitude(mod, bits_q);
}

/* Orderings */

int vol_orders(int mode, int nt, int layer[VOL_MAX_ORDERS][VOL_MAX_LAYERS])
{
  static const int nt3[3][3] = {{0, 1, 2}, {0, 2, 1}, {1, 2, 0}};
  static const int nt4[4][4] = {{0, 1, 2, 3}, {0, 1, 3, 2}, {2, 3, 0, 1}, {2, 3, 1, 0}};
  int t;
  int i;

  if (nt < 1 || nt > 4) {
    return 0;
  }
  if (nt == 1) {
    for (i = 0; i < nt; i++) {
      layer[0][i] = i;
    }
    return 1;
  }
  if (nt == 2) {
    layer[0][0] = 0;
    layer[0][1] = 1;
    layer[1][0] = 1;
    layer[1][1] = 0;
    return 2;
  }
  if (mode == VOL_MODE_EXACT) {
    return 0;
  }
  if (nt == 3) {
    for (t = 0; t < 3; t++) {
      for (i = 0; i < 3; i++) {
        layer[t][i] = nt3[t][i];
      }
    }
    return 3;
  }
  for (t = 0; t < 4; t++) {
    for (i = 0; i < 4; i++) {
      layer[t][i] = nt4[t][i];
    }
  }
  return 4;
}
