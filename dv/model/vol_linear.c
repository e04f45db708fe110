/* Linear MMSE mode */

#include <math.h>
#include <string.h>

#include "vol_model.h"

/* Fixed point */

void vol_linear_estimate(int64_t pivot, vol_cplx_t sh, int64_t mcq2, vol_cplx_t *xt, int64_t *w)
{
  int64_t g = pivot - 256 > 1 ? pivot - 256 : 1;
  int64_t yg;
  int kg;
  int64_t rg;
  int64_t q;

  /* Undo the MMSE shrink by pi / gamma */
  vol_isq((uint64_t)g, 8, &yg, &kg);
  rg = vol_rnd(yg * yg, 16);
  q = vol_rnd(pivot * rg, 8 + 2 * kg);
  xt->re = vol_sat(vol_rnd(sh.re * q, 16), 16);
  xt->im = vol_sat(vol_rnd(sh.im * q, 16), 16);

  /* Weight by m c_q^2 gamma */
  *w = vol_usat(vol_rnd(mcq2 * g, 12), 24);
}

void vol_linear_minima(int mod, vol_cplx_t xt, int64_t w, const int64_t prior[2][VOL_MAX_LEVELS],
                       int64_t min[2][VOL_MAX_LEVELS])
{
  int levels = vol_levels(mod);
  int axis;
  int j;

  for (axis = 0; axis < 2; axis++) {
    int64_t x = axis ? xt.im : xt.re;
    for (j = 0; j < VOL_MAX_LEVELS; j++) {
      int64_t d = x - 1024 * (int64_t)(2 * j - (levels - 1));
      int64_t lin;
      if (j >= levels) {
        min[axis][j] = VOL_FINAL_MAX;
        continue;
      }
      lin = vol_usat(vol_rnd(w * d * d, 28), 20);
      min[axis][j] = lin + prior[axis][j];
    }
  }
}

void vol_linear_re(int nt, int mod, const vol_factor_t *f, const vol_cplx_t b[VOL_MAX_LAYERS],
                   const vol_grp_const_t *gc, const vol_costs_t *costs, int apriori_en, const int8_t *la,
                   int clipped, int clip_shift, int8_t *out)
{
  vol_target_t tgt;
  int q = vol_bits(mod);
  int k;

  /* Substitute with the natural ordering, so depth k holds layer k */
  vol_mf_solve(&f->ord[0], VOL_MODE_LINEAR, nt, mod, b, &tgt);

  for (k = 0; k < nt; k++) {
    int64_t min[2][VOL_MAX_LEVELS];
    vol_cplx_t xt;
    int64_t w;
    vol_linear_estimate(f->pivot[k], tgt.sh[k], gc->mcq2, &xt, &w);
    vol_linear_minima(mod, xt, w, (const int64_t(*)[VOL_MAX_LEVELS])costs->prior[k], min);
    vol_llr_minima(mod, (const int64_t(*)[VOL_MAX_LEVELS])min, gc->kout, apriori_en, la ? la + k * q : 0,
                   clipped, clip_shift, f->erased[k], out + k * q);
  }
}

/* Double precision */

typedef struct {
  double re;
  double im;
} lin_cd_t;

static lin_cd_t lin_cd(double re, double im)
{
  lin_cd_t r;
  r.re = re;
  r.im = im;
  return r;
}

static lin_cd_t lin_mul(lin_cd_t a, lin_cd_t b)
{
  return lin_cd(a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re);
}

static lin_cd_t lin_mulc(lin_cd_t a, lin_cd_t b)
{
  return lin_cd(a.re * b.re + a.im * b.im, a.re * b.im - a.im * b.re);
}

static lin_cd_t lin_div(lin_cd_t a, lin_cd_t b)
{
  double den = b.re * b.re + b.im * b.im;
  return lin_cd((a.re * b.re + a.im * b.im) / den, (a.im * b.re - a.re * b.im) / den);
}

/* Invert an n x n Hermitian positive definite matrix by Gauss-Jordan elimination */
static void lin_invert(lin_cd_t a[4][4], int n, lin_cd_t inv[4][4])
{
  int i;
  int j;
  int k;

  for (i = 0; i < n; i++) {
    for (j = 0; j < n; j++) {
      inv[i][j] = lin_cd(i == j ? 1.0 : 0.0, 0.0);
    }
  }
  for (k = 0; k < n; k++) {
    lin_cd_t p = a[k][k];
    for (j = 0; j < n; j++) {
      a[k][j] = lin_div(a[k][j], p);
      inv[k][j] = lin_div(inv[k][j], p);
    }
    for (i = 0; i < n; i++) {
      lin_cd_t f = a[i][k];
      if (i == k) {
        continue;
      }
      for (j = 0; j < n; j++) {
        lin_cd_t x = lin_mul(f, a[k][j]);
        lin_cd_t y = lin_mul(f, inv[k][j]);
        a[i][j] = lin_cd(a[i][j].re - x.re, a[i][j].im - x.im);
        inv[i][j] = lin_cd(inv[i][j].re - y.re, inv[i][j].im - y.im);
      }
    }
  }
}

int vol_linear_float_re(int nt, int nr, int mod, const double *h_re, const double *h_im, const double *y_re,
                        const double *y_im, double n0, int apriori_en, const int8_t *la, int llr_scale,
                        double *llr, double *pivot)
{
  int levels = vol_levels(mod);
  int q = vol_bits(mod);
  int n = q / 2;
  double cq = 1.0 / sqrt(2.0 * (levels * levels - 1) / 3.0);
  lin_cd_t g[4][4];
  lin_cd_t ginv[4][4];
  lin_cd_t b[4];
  int k;
  int l;
  int r;

  if (nt < 1 || nt > 4 || nr < nt || nr > 4 || n0 <= 0.0 || llr_scale <= 0) {
    return -1;
  }

  /* Form H^H H + N0 I and H^H y for unit-energy symbols */
  for (k = 0; k < nt; k++) {
    b[k] = lin_cd(0.0, 0.0);
    for (r = 0; r < nr; r++) {
      lin_cd_t p = lin_mulc(lin_cd(h_re[r * 4 + k], h_im[r * 4 + k]), lin_cd(y_re[r], y_im[r]));
      b[k] = lin_cd(b[k].re + p.re, b[k].im + p.im);
    }
    for (l = 0; l < nt; l++) {
      g[k][l] = lin_cd(k == l ? n0 : 0.0, 0.0);
      for (r = 0; r < nr; r++) {
        lin_cd_t p = lin_mulc(lin_cd(h_re[r * 4 + k], h_im[r * 4 + k]), lin_cd(h_re[r * 4 + l], h_im[r * 4 + l]));
        g[k][l] = lin_cd(g[k][l].re + p.re, g[k][l].im + p.im);
      }
    }
  }
  lin_invert(g, nt, ginv);

  for (k = 0; k < nt; k++) {
    lin_cd_t x = lin_cd(0.0, 0.0);
    double mu = 1.0 - n0 * ginv[k][k].re;
    double gamma;
    double min_bit[8][2];
    int axis;
    int j;
    int bit;

    /* Remove the bias of the MMSE estimate and find its SINR */
    for (l = 0; l < nt; l++) {
      lin_cd_t p = lin_mul(ginv[k][l], b[l]);
      x = lin_cd(x.re + p.re, x.im + p.im);
    }
    if (pivot) {
      pivot[k] = 1.0 / (n0 * ginv[k][k].re);
    }
    if (mu > 1e-12) {
      x = lin_cd(x.re / mu, x.im / mu);
      gamma = mu / (1.0 - mu);
    } else {
      x = lin_cd(0.0, 0.0);
      gamma = 0.0;
    }

    /* Take max-log per bit over the levels of its axis */
    for (bit = 0; bit < q; bit++) {
      min_bit[bit][0] = INFINITY;
      min_bit[bit][1] = INFINITY;
    }
    for (axis = 0; axis < 2; axis++) {
      double v = axis ? x.im : x.re;
      for (j = 0; j < levels; j++) {
        double e = v - cq * (2 * j - (levels - 1));
        double metric = gamma * e * e;
        unsigned bits = vol_level_bits(mod, j);
        int i;
        for (i = 0; apriori_en && la && i < n; i++) {
          int la_b = la[k * q + 2 * i + axis];
          int bit_value = (bits >> (n - 1 - i)) & 1;
          if ((la_b > 0 && bit_value) || (la_b < 0 && !bit_value)) {
            metric += fabs((double)la_b) * 16.0 / llr_scale;
          }
        }
        for (i = 0; i < n; i++) {
          int bit_value = (bits >> (n - 1 - i)) & 1;
          if (metric < min_bit[2 * i + axis][bit_value]) {
            min_bit[2 * i + axis][bit_value] = metric;
          }
        }
      }
    }
    for (bit = 0; bit < q; bit++) {
      double v = llr_scale / 16.0 * (min_bit[bit][1] - min_bit[bit][0]);
      if (apriori_en && la) {
        v -= la[k * q + bit];
      }
      llr[k * q + bit] = v;
    }
  }
  return 0;
}
