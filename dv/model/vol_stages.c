/* Fixed-point stages of one group, estimate and RE */

#include <string.h>

#include "vol_model.h"

static vol_cplx_t cmul(vol_cplx_t x, vol_cplx_t y)
{
  vol_cplx_t r;
  r.re = x.re * y.re - x.im * y.im;
  r.im = x.re * y.im + x.im * y.re;
  return r;
}

static vol_cplx_t cmul_conj(vol_cplx_t x, vol_cplx_t y)
{
  vol_cplx_t r;
  r.re = x.re * y.re + x.im * y.im;
  r.im = x.re * y.im - x.im * y.re;
  return r;
}

static vol_cplx_t cconj(vol_cplx_t x)
{
  x.im = -x.im;
  return x;
}

static vol_cplx_t crnd_sat(vol_cplx_t x, int k, int w)
{
  x.re = vol_sat(vol_rnd(x.re, k), w);
  x.im = vol_sat(vol_rnd(x.im, k), w);
  return x;
}

static int level_of(int64_t sh, int levels)
{
  int64_t a = 2 * vol_asr(sh, 11) + 1;
  if (a > levels - 1) {
    a = levels - 1;
  }
  if (a < -(levels - 1)) {
    a = -(levels - 1);
  }
  return (int)a;
}

/* Ingest */

int64_t vol_align(int64_t v, int d, int *saturated)
{
  int64_t r;
  if (d >= 0) {
    r = vol_sat(v * ((int64_t)1 << d), 16);
    if (r != v * ((int64_t)1 << d)) {
      *saturated = 1;
    }
    return r;
  }
  return vol_asr(v, -d);
}

int vol_ingest_re(const vol_cplx_t raw[VOL_MAX_ANT], int nr, int e_y, int e_h, uint32_t clip_level,
                  vol_cplx_t y[VOL_MAX_ANT])
{
  int clipped = 0;
  int d = e_y - e_h;
  int r;

  for (r = 0; r < VOL_MAX_ANT; r++) {
    y[r].re = 0;
    y[r].im = 0;
  }
  for (r = 0; r < nr; r++) {
    int64_t mag_re = raw[r].re < 0 ? -raw[r].re : raw[r].re;
    int64_t mag_im = raw[r].im < 0 ? -raw[r].im : raw[r].im;
    if (mag_re >= (int64_t)clip_level || mag_im >= (int64_t)clip_level) {
      clipped = 1;
    }
    y[r].re = vol_align(raw[r].re, d, &clipped);
    y[r].im = vol_align(raw[r].im, d, &clipped);
  }
  return clipped;
}

int vol_n0(const uint16_t diag[VOL_MAX_ANT], int nr, int e_h, int e_r, uint32_t n0_floor, int64_t *mant, int *exp)
{
  static const int64_t rcp[5] = {0, 0, 32768, 21845, 16384};
  int64_t t = 0;
  int64_t p;
  int64_t m_n;
  int64_t m_f;
  int e_n;
  int e_f;
  int r;

  for (r = 0; r < nr; r++) {
    t += diag[r];
  }
  p = t * rcp[nr];
  vol_tofloat((uint64_t)p, 16 + 2 * e_h - e_r, &m_n, &e_n);
  vol_tofloat(n0_floor, 8, &m_f, &e_f);

  if (p == 0 || e_n < e_f || (e_n == e_f && m_n < m_f)) {
    *mant = m_f;
    *exp = e_f;
    return 1;
  }
  *mant = m_n;
  *exp = e_n;
  return 0;
}

void vol_grp_const(int64_t n0_mant, int n0_exp, int clamped, int mod, int llr_scale, vol_grp_const_t *gc)
{
  int64_t ym;
  int64_t ys;
  int km;
  int ks;
  int64_t rs;

  gc->n0_mant = n0_mant;
  gc->n0_exp = n0_exp;
  gc->clamped = clamped;
  gc->mcq2 = vol_rnd(n0_mant * vol_cq2(mod), 14);
  gc->load = vol_rnd(gc->mcq2, 6);

  vol_isq((uint64_t)n0_mant, 14, &ym, &km);
  gc->rm = vol_rnd(ym * ym, 16);

  /* LLR_SCALE = 0 is malformed, so only a stage test can ask for it */
  if (llr_scale <= 0) {
    gc->kin = 0;
    gc->kout = 0;
    return;
  }
  vol_isq((uint64_t)llr_scale, 4, &ys, &ks);
  rs = vol_rnd(ys * ys, 16);
  gc->kin = vol_usat(vol_rnd(n0_mant * rs, 18 + 2 * ks), 18);
  gc->kout = vol_usat(vol_rnd((int64_t)llr_scale * gc->rm, 6), 18);
}

/* Noise whitening */

static int off_index(int r, int s)
{
  return r * (7 - r) / 2 + s - r - 1;
}

void vol_whiten(const uint16_t diag[VOL_MAX_ANT], const vol_cplx_t off[6], int nr, int e_h, int e_r, int64_t n0_mant,
                int n0_exp, int clamped, uint32_t delta, vol_cplx_t w[VOL_MAX_ANT][VOL_MAX_ANT], int *floored)
{
  static const int64_t rcp[5] = {0, 0, 32768, 21845, 16384};
  vol_cplx_t a[VOL_MAX_ANT][VOL_MAX_ANT];
  vol_cplx_t lf[VOL_MAX_ANT][VOL_MAX_ANT];
  vol_cplx_t v[VOL_MAX_ANT][VOL_MAX_ANT];
  int64_t y[VOL_MAX_ANT];
  int k[VOL_MAX_ANT];
  int shift = 2 + 2 * e_h + 2 * n0_exp - e_r;
  int64_t load;
  int64_t ym;
  int64_t rm;
  int64_t yd;
  int64_t cd;
  int km;
  int kd;
  int i;
  int j;
  int x;

  memset(a, 0, sizeof(a));
  memset(lf, 0, sizeof(lf));
  memset(v, 0, sizeof(v));
  memset(w, 0, sizeof(vol_cplx_t) * VOL_MAX_ANT * VOL_MAX_ANT);
  *floored = 0;

  /* Apply the register minimum, so that a caller passing the written value gets the stored one */
  delta &= 0xFFFF;
  if (delta < 16) {
    delta = 16;
  }
  load = vol_rnd((int64_t)delta, 2);

  /* Normalize the covariance, lower triangle */
  vol_isq((uint64_t)n0_mant, 14, &ym, &km);
  rm = vol_rnd(ym * ym, 16);
  for (i = 0; i < nr; i++) {
    a[i][i].re = vol_sat(vol_rnd((int64_t)diag[i] * rm, shift), 18);
    for (j = 0; j < i; j++) {
      vol_cplx_t r = off[off_index(j, i)];
      a[i][j].re = vol_sat(vol_rnd(r.re * rm, shift), 18);
      a[i][j].im = -vol_sat(vol_rnd(r.im * rm, shift), 18);
    }
  }

  /* Raise the diagonal by the shortfall of a clamped noise level */
  if (clamped) {
    int64_t sum = 0;
    int64_t shortfall;
    for (i = 0; i < nr; i++) {
      sum += a[i][i].re;
    }
    shortfall = 16384 - vol_rnd(sum * rcp[nr], 16);
    for (i = 0; i < nr && shortfall > 0; i++) {
      a[i][i].re = vol_sat(a[i][i].re + shortfall, 18);
    }
  }

  /* Load and factor from the first antenna on */
  for (j = 0; j < nr; j++) {
    int64_t d = a[j][j].re + load;
    for (x = 0; x < j; x++) {
      d -= vol_rnd(lf[j][x].re * lf[j][x].re + lf[j][x].im * lf[j][x].im, 14);
    }
    if (d < load) {
      d = load;
      *floored = 1;
    }
    vol_isq((uint64_t)d, 14, &y[j], &k[j]);
    lf[j][j].re = vol_rnd(d * y[j], 16 + k[j]);
    for (i = j + 1; i < nr; i++) {
      vol_cplx_t acc = a[i][j];
      for (x = 0; x < j; x++) {
        vol_cplx_t p = cmul_conj(lf[j][x], lf[i][x]);
        acc.re -= vol_rnd(p.re, 14);
        acc.im -= vol_rnd(p.im, 14);
      }
      lf[i][j].re = vol_sat(vol_rnd(acc.re * y[j], 16 + k[j]), 26);
      lf[i][j].im = vol_sat(vol_rnd(acc.im * y[j], 16 + k[j]), 26);
    }
  }

  /* Invert the factor column by column */
  for (j = 0; j < nr; j++) {
    v[j][j].re = vol_rnd(y[j], 2 + k[j]);
    for (i = j + 1; i < nr; i++) {
      vol_cplx_t acc = {0, 0};
      for (x = j; x < i; x++) {
        vol_cplx_t p = cmul(lf[i][x], v[x][j]);
        acc.re += vol_rnd(p.re, 14);
        acc.im += vol_rnd(p.im, 14);
      }
      v[i][j].re = vol_sat(vol_rnd(-acc.re * y[i], 16 + k[i]), 30);
      v[i][j].im = vol_sat(vol_rnd(-acc.im * y[i], 16 + k[i]), 30);
    }
  }

  /* Scale by sqrt(1 + delta) */
  vol_isq(65536 + (uint64_t)delta, 16, &yd, &kd);
  cd = vol_rnd((65536 + (int64_t)delta) * yd, 16 + kd);
  for (i = 0; i < nr; i++) {
    for (j = 0; j <= i; j++) {
      w[i][j].re = vol_sat(vol_rnd(v[i][j].re * cd, 16), 30);
      w[i][j].im = vol_sat(vol_rnd(v[i][j].im * cd, 16), 30);
    }
  }
}

void vol_whiten_h(const vol_cplx_t w[VOL_MAX_ANT][VOL_MAX_ANT], const vol_cplx_t h[VOL_MAX_ANT][VOL_MAX_LAYERS],
                  int nr, int nt, vol_cplx_t hw[VOL_MAX_ANT][VOL_MAX_LAYERS])
{
  int r;
  int s;
  int l;

  memset(hw, 0, sizeof(vol_cplx_t) * VOL_MAX_ANT * VOL_MAX_LAYERS);
  for (r = 0; r < nr; r++) {
    for (l = 0; l < nt; l++) {
      vol_cplx_t acc = {0, 0};
      for (s = 0; s <= r; s++) {
        vol_cplx_t p = cmul(w[r][s], h[s][l]);
        acc.re += p.re;
        acc.im += p.im;
      }
      hw[r][l] = crnd_sat(acc, 14, 24);
    }
  }
}

void vol_whiten_y(const vol_cplx_t w[VOL_MAX_ANT][VOL_MAX_ANT], const vol_cplx_t y[VOL_MAX_ANT], int nr,
                  vol_cplx_t yw[VOL_MAX_ANT])
{
  int r;
  int s;

  for (r = 0; r < VOL_MAX_ANT; r++) {
    vol_cplx_t acc = {0, 0};
    for (s = 0; s <= r && r < nr; s++) {
      vol_cplx_t p = cmul(w[r][s], y[s]);
      acc.re += p.re;
      acc.im += p.im;
    }
    yw[r] = crnd_sat(acc, 14, 24);
  }
}

/* Gram */

void vol_gram(const vol_cplx_t h[VOL_MAX_ANT][VOL_MAX_LAYERS], int nr, int nt, int mod, const vol_grp_const_t *gc,
              vol_gram_t *out)
{
  int64_t cq = vol_cq(mod);
  int shift = 6 + gc->n0_exp;
  int r;
  int k;
  int l;

  memset(out, 0, sizeof(*out));

  /* Scale the channel */
  for (r = 0; r < nr; r++) {
    for (l = 0; l < nt; l++) {
      out->hs[r][l].re = vol_sat(vol_rnd(h[r][l].re * cq, shift), 21);
      out->hs[r][l].im = vol_sat(vol_rnd(h[r][l].im * cq, shift), 21);
    }
  }

  /* Form the loaded Gram matrix */
  for (k = 0; k < nt; k++) {
    for (l = k; l < nt; l++) {
      vol_cplx_t acc = {0, 0};
      for (r = 0; r < nr; r++) {
        vol_cplx_t p = cmul_conj(out->hs[r][k], out->hs[r][l]);
        acc.re += p.re;
        acc.im += p.im;
      }
      if (k == l) {
        out->g[k][k].re = vol_sat(vol_rnd(acc.re, 10) + gc->load, 34);
        out->g[k][k].im = 0;
      } else {
        out->g[k][l] = crnd_sat(acc, 10, 34);
        out->g[l][k] = cconj(out->g[k][l]);
      }
    }
  }
}

/* Factors */

static void factor_order(const vol_cplx_t g[VOL_MAX_LAYERS][VOL_MAX_LAYERS], const int *layer, int n, int64_t load,
                         vol_order_t *o)
{
  vol_cplx_t a[VOL_MAX_LAYERS][VOL_MAX_LAYERS];
  int i;
  int j;
  int x;
  int y;

  memset(o->l, 0, sizeof(o->l));
  for (i = 0; i < n; i++) {
    o->layer[i] = layer[i];
    for (j = 0; j < n; j++) {
      int k = layer[i];
      int l = layer[j];
      a[i][j] = k <= l ? g[k][l] : cconj(g[l][k]);
    }
  }

  /* Eliminate from the last depth up */
  for (j = n - 1; j >= 0; j--) {
    int64_t d = a[j][j].re > load ? a[j][j].re : load;
    int64_t im;
    int ie;

    /* Lower the inverse pivot by 3 so that it always lies below 1/sqrt(d). Its error then raises the later
       pivots of nearly collinear layers instead of cancelling them below the loading. */
    vol_isq((uint64_t)d, 10, &im, &ie);
    im -= 3;
    o->d[j] = d;
    o->im[j] = im;
    o->ie[j] = ie;
    o->l[j][j].re = vol_sat(vol_rnd(d * im, 16 + ie), 24);
    o->l[j][j].im = 0;
    for (i = 0; i < j; i++) {
      o->l[j][i].re = vol_sat(vol_rnd(a[j][i].re * im, 16 + ie), 24);
      o->l[j][i].im = vol_sat(vol_rnd(a[j][i].im * im, 16 + ie), 24);
    }
    for (x = 0; x < j; x++) {
      for (y = 0; y <= x; y++) {
        vol_cplx_t p = cmul_conj(o->l[j][x], o->l[j][y]);
        a[x][y].re = vol_sat(a[x][y].re - vol_rnd(p.re, 10), 34);
        a[x][y].im = vol_sat(a[x][y].im - vol_rnd(p.im, 10), 34);
      }
    }
  }
}

static void share_rows(vol_order_t *dst, const vol_order_t *src, int depths)
{
  int i;
  int j;
  for (i = 0; i < depths; i++) {
    for (j = 0; j <= i; j++) {
      dst->l[i][j] = src->l[i][j];
    }
    dst->d[i] = src->d[i];
    dst->im[i] = src->im[i];
    dst->ie[i] = src->ie[i];
  }
}

static void dfe_consts(vol_order_t *o, int64_t load)
{
  int64_t d2 = o->d[1];
  int64_t w = d2 - load;
  int64_t wc = w > (d2 >> 4) ? w : d2 >> 4;
  int64_t yc;
  int kc;
  int64_t v_re;
  int64_t v_im;

  if (16 * w <= d2) {
    o->kappa = 32768;
  } else {
    int64_t yw;
    int kw;
    int64_t rw;
    int64_t kappa;
    vol_isq((uint64_t)w, 10, &yw, &kw);
    rw = vol_rnd(yw * yw, 16);
    kappa = vol_rnd(d2 * rw, 15 + 2 * kw);
    kappa = kappa < 2048 ? 2048 : kappa;
    o->kappa = kappa > 32768 ? 32768 : kappa;
  }

  /* Keep 1/w for the slice thresholds */
  wc = wc > 1 ? wc : 1;
  vol_isq((uint64_t)wc, 10, &yc, &kc);
  o->winv_m = vol_rnd(yc * yc, 16);
  o->winv_e = kc;

  v_re = vol_rnd(o->l[1][0].re * o->im[1], 16 + o->ie[1]);
  v_im = vol_rnd(o->l[1][0].im * o->im[1], 16 + o->ie[1]);
  o->dfe.re = vol_sat(vol_rnd(v_re * o->kappa, 11), 22);
  o->dfe.im = vol_sat(vol_rnd(v_im * o->kappa, 11), 22);
}

/* Ordering and depth (1 or 2) that give the pivot of each layer, per NT */
static const int pivot_source[5][VOL_MAX_LAYERS][2] = {
    {{0, 1}, {0, 1}, {0, 1}, {0, 1}},
    {{0, 1}, {0, 1}, {0, 1}, {0, 1}},
    {{0, 1}, {1, 1}, {0, 1}, {0, 1}},
    {{0, 1}, {2, 1}, {1, 2}, {0, 1}},
    {{0, 1}, {0, 2}, {2, 1}, {2, 2}},
};

int vol_chol(const vol_cplx_t g[VOL_MAX_LAYERS][VOL_MAX_LAYERS], int mode, int nt, int mod, const vol_grp_const_t *gc,
             uint32_t pivot_floor, vol_factor_t *out)
{
  int layer[VOL_MAX_ORDERS][VOL_MAX_LAYERS];
  int t;
  int k;

  memset(out, 0, sizeof(*out));
  out->norders = vol_orders(mode, nt, layer);
  for (t = 0; t < out->norders; t++) {
    factor_order(g, layer[t], nt, gc->load, &out->ord[t]);
  }

  /* Share prefix rows */
  if (mode != VOL_MODE_EXACT && nt == 3) {
    share_rows(&out->ord[1], &out->ord[0], 1);
  }
  if (mode != VOL_MODE_EXACT && nt == 4) {
    share_rows(&out->ord[1], &out->ord[0], 2);
    share_rows(&out->ord[3], &out->ord[2], 2);
  }

  /* Add the DFE constants */
  if (mode == VOL_MODE_EXACT && nt == 2) {
    for (t = 0; t < 2; t++) {
      dfe_consts(&out->ord[t], gc->load);
    }
  }

  /* Find the layer pivots */
  out->least_pivot = 0xFFFFFF;
  for (k = 0; k < VOL_MAX_LAYERS; k++) {
    out->pivot[k] = 0xFFFFFF;
  }
  if (out->norders != nt) {
    return out->norders;
  }
  out->pivots_valid = 1;
  for (k = 0; k < nt; k++) {
    const vol_order_t *o = &out->ord[pivot_source[nt][k][0]];
    int64_t d = o->d[0];
    int64_t pivot;

    /* Scale d_2 by d_1 / (d_1 + |l_21|^2) for a layer taken at depth 2 */
    if (pivot_source[nt][k][1] == 2) {
      int64_t s = vol_usat(o->d[0] + vol_rnd(o->l[1][0].re * o->l[1][0].re + o->l[1][0].im * o->l[1][0].im, 10),
                           34);
      int64_t yf;
      int kf;
      int64_t f;
      vol_isq((uint64_t)s, 10, &yf, &kf);
      f = vol_rnd(o->d[0] * vol_rnd(yf * yf, 16), 10 + 2 * kf);
      f = f < 65536 ? f : 65536;
      d = vol_rnd(o->d[1] * f, 16);
    }

    pivot = vol_usat(vol_rnd(d * gc->rm * vol_cqinv(mod), 18), 24);
    out->pivot[k] = pivot;
    out->erased[k] = pivot < (int64_t)pivot_floor;
    out->nerased += out->erased[k];
    if (pivot < out->least_pivot) {
      out->least_pivot = pivot;
    }
  }
  return out->norders;
}

/* Matched filter and substitution */

void vol_mf_b(const vol_gram_t *gram, const vol_cplx_t y[VOL_MAX_ANT], int nr, int nt, int n0_exp,
              vol_cplx_t b[VOL_MAX_LAYERS])
{
  int l;
  int r;
  for (l = 0; l < VOL_MAX_LAYERS; l++) {
    vol_cplx_t acc = {0, 0};
    if (l < nt) {
      for (r = 0; r < nr; r++) {
        vol_cplx_t p = cmul_conj(gram->hs[r][l], y[r]);
        acc.re += p.re;
        acc.im += p.im;
      }
    }
    b[l] = crnd_sat(acc, n0_exp, 34);
  }
}

void vol_mf_solve(const vol_order_t *ord, int mode, int nt, int mod, const vol_cplx_t b[VOL_MAX_LAYERS],
                  vol_target_t *out)
{
  int levels = vol_levels(mod);
  int i;
  int k;

  memset(out, 0, sizeof(*out));

  /* Solve the targets from the last depth up */
  for (i = nt - 1; i >= 0; i--) {
    vol_cplx_t t;
    t.re = b[ord->layer[i]].re * 1024;
    t.im = b[ord->layer[i]].im * 1024;
    if (i < nt - 1) {
      for (k = i + 1; k < nt; k++) {
        vol_cplx_t p = cmul_conj(ord->l[k][i], out->c[k]);
        t.re -= p.re;
        t.im -= p.im;
      }
      t = crnd_sat(t, 10, 34);
    } else {
      t = b[ord->layer[i]];
    }
    out->c[i].re = vol_sat(vol_rnd(t.re * ord->im[i], 16 + ord->ie[i]), 28);
    out->c[i].im = vol_sat(vol_rnd(t.im * ord->im[i], 16 + ord->ie[i]), 28);
  }

  /* Estimate from depth 1 down */
  for (i = 0; i < nt; i++) {
    vol_cplx_t u;
    if (i > 0) {
      u.re = out->c[i].re * 1024;
      u.im = out->c[i].im * 1024;
      for (k = 0; k < i; k++) {
        vol_cplx_t p = cmul(ord->l[i][k], out->sh[k]);
        u.re -= p.re;
        u.im -= p.im;
      }
      u = crnd_sat(u, 10, 34);
    } else {
      u = out->c[0];
    }
    out->sh[i].re = vol_sat(vol_rnd(u.re * ord->im[i], 16 + ord->ie[i]), 16);
    out->sh[i].im = vol_sat(vol_rnd(u.im * ord->im[i], 16 + ord->ie[i]), 16);
    out->ah_i[i] = level_of(out->sh[i].re, levels);
    out->ah_q[i] = level_of(out->sh[i].im, levels);
  }

  /* Form the DFE target */
  if (mode == VOL_MODE_EXACT && nt == 2) {
    vol_cplx_t u;
    u.re = vol_sat(vol_rnd(out->c[1].re * ord->im[1], 16 + ord->ie[1]), 26);
    u.im = vol_sat(vol_rnd(out->c[1].im * ord->im[1], 16 + ord->ie[1]), 26);
    out->z0.re = vol_sat(vol_rnd(u.re * ord->kappa, 11), 26);
    out->z0.im = vol_sat(vol_rnd(u.im * ord->kappa, 11), 26);
  }
}

/* Cost tables */

void vol_costs(int nt, int mod, const vol_grp_const_t *gc, int apriori_en, const int8_t *la, vol_costs_t *out)
{
  int levels = vol_levels(mod);
  int q = vol_bits(mod);
  int n = q / 2;
  int l;
  int axis;
  int j;
  int i;

  memset(out, 0, sizeof(*out));
  for (l = 0; l < nt; l++) {
    for (axis = 0; axis < 2; axis++) {
      for (j = 0; j < levels; j++) {
        int a = 2 * j - (levels - 1);
        int64_t bias = vol_rnd(gc->mcq2 * ((levels - 1) * (levels - 1) - a * a), 12);
        int64_t prior = 0;
        unsigned bits = vol_level_bits(mod, j);
        for (i = 0; i < n && apriori_en && la; i++) {
          int b = 2 * i + axis;
          int la_b = la[l * q + b];
          int bit = (bits >> (n - 1 - i)) & 1;
          int64_t w = vol_rnd((int64_t)(la_b < 0 ? -la_b : la_b) * gc->kin, 8);
          if ((la_b > 0 && bit) || (la_b < 0 && !bit)) {
            prior += w;
          }
        }
        out->cost[l][axis][j] = vol_usat(bias + prior, 20);
        out->prior[l][axis][j] = prior;
      }
    }
  }
}

/* Lanes and exact mode */

int64_t vol_lane(int64_t parent, int keep_parent, vol_cplx_t part, vol_cplx_t c, int64_t l_diag, int a_i, int a_q,
                 int64_t cost_i, int64_t cost_q)
{
  int64_t r_i = l_diag * a_i + part.re - c.re;
  int64_t r_q = l_diag * a_q + part.im - c.im;
  int64_t e_i = vol_sat(vol_rnd(r_i, 4), 15);
  int64_t e_q = vol_sat(vol_rnd(r_q, 4), 15);
  int64_t dist = vol_usat(vol_rnd(e_i * e_i + e_q * e_q, 8), 20);
  int64_t cost = cost_i + cost_q;

  /* Keep the reference layer's costs out of the ceiling */
  if (keep_parent) {
    return parent + vol_usat(dist + cost, 20);
  }
  return vol_usat(parent + dist, 20) + cost;
}

void vol_slice_axis(int mod, int64_t winv_m, int winv_e, const int64_t prior[VOL_MAX_LEVELS],
                    int64_t th[VOL_MAX_LEVELS])
{
  int levels = vol_levels(mod);
  int64_t q[VOL_MAX_LEVELS];
  int64_t edge[VOL_MAX_LEVELS];
  int64_t low;
  int i;
  int j;

  for (j = 0; j < levels; j++) {
    q[j] = vol_rnd(prior[j] * winv_m, 12 + 2 * winv_e);
  }

  /* Find where each level first beats every level below it */
  for (j = 1; j < levels; j++) {
    for (i = 0; i < j; i++) {
      int64_t rk = (65536 + (j - i) / 2) / (j - i); /* RK[j - i], round(65536 / k) */
      int64_t th_ij = (int64_t)(2 * i + 2 * j - 2 * (levels - 1)) * 512 + vol_rnd((q[j] - q[i]) * rk, 16);
      if (i == 0 || th_ij > edge[j]) {
        edge[j] = th_ij;
      }
    }
  }

  /* Take the running minimum from the top level down */
  for (j = 0; j < VOL_MAX_LEVELS; j++) {
    th[j] = ((int64_t)1 << 25) - 1;
  }
  low = edge[levels - 1];
  for (j = levels - 1; j >= 1; j--) {
    low = edge[j] < low ? edge[j] : low;
    th[j] = vol_sat(low, 26);
  }
}

void vol_slice_thresholds(int mod, const vol_order_t *ord, const vol_costs_t *costs, vol_slice_t *out)
{
  int axis;
  for (axis = 0; axis < 2; axis++) {
    vol_slice_axis(mod, ord->winv_m, ord->winv_e, costs->prior[ord->layer[1]][axis], out->t[axis]);
  }
}

int vol_slice_level(int mod, const int64_t th[VOL_MAX_LEVELS], int64_t z)
{
  int levels = vol_levels(mod);
  int count = 0;
  int j;
  for (j = 1; j < levels; j++) {
    count += th[j] <= z;
  }
  return count;
}

void vol_sweep_metrics(int nt, int mod, const vol_order_t *ord, const vol_target_t *tgt, const vol_costs_t *costs,
                       const vol_slice_t *slice, int64_t metric[VOL_GRID])
{
  int levels = vol_levels(mod);
  int ref = ord->layer[0];
  int other = nt > 1 ? ord->layer[1] : 0;
  vol_cplx_t zero = {0, 0};
  int j_i;
  int j_q;

  for (j_i = 0; j_i < 16; j_i++) {
    for (j_q = 0; j_q < 16; j_q++) {
      int g = 16 * j_i + j_q;
      int a_i = 2 * j_i - (levels - 1);
      int a_q = 2 * j_q - (levels - 1);
      int64_t m1;
      vol_cplx_t s;
      vol_cplx_t z;
      vol_cplx_t p;
      vol_cplx_t part;
      int j2_i;
      int j2_q;

      if (j_i >= levels || j_q >= levels) {
        metric[g] = VOL_FINAL_MAX;
        continue;
      }
      m1 = vol_lane(0, 0, zero, tgt->c[0], ord->l[0][0].re, a_i, a_q, costs->cost[ref][0][j_i],
                    costs->cost[ref][1][j_q]);
      if (nt == 1) {
        metric[g] = m1;
        continue;
      }

      /* Slice the other layer by decision feedback */
      s.re = a_i;
      s.im = a_q;
      p = cmul(ord->dfe, s);
      z.re = tgt->z0.re - p.re;
      z.im = tgt->z0.im - p.im;
      j2_i = vol_slice_level(mod, slice->t[0], z.re);
      j2_q = vol_slice_level(mod, slice->t[1], z.im);
      part = cmul(ord->l[1][0], s);
      metric[g] = vol_lane(m1, 1, part, tgt->c[1], ord->l[1][1].re, 2 * j2_i - (levels - 1),
                           2 * j2_q - (levels - 1), costs->cost[other][0][j2_i], costs->cost[other][1][j2_q]);
    }
  }
}

/* LLR output */

void vol_llr_minima(int mod, const int64_t min[2][VOL_MAX_LEVELS], int64_t kout, int apriori_en,
                    const int8_t *la_layer, int clipped, int clip_shift, int erased, int8_t *out)
{
  int levels = vol_levels(mod);
  int q = vol_bits(mod);
  int n = q / 2;
  int b;

  for (b = 0; b < q; b++) {
    int axis = b & 1;
    int i = b / 2;
    int64_t min1 = VOL_FINAL_MAX;
    int64_t min0 = VOL_FINAL_MAX;
    int64_t x;
    int j;

    for (j = 0; j < levels; j++) {
      int bit = (vol_level_bits(mod, j) >> (n - 1 - i)) & 1;
      if (bit) {
        min1 = min[axis][j] < min1 ? min[axis][j] : min1;
      } else {
        min0 = min[axis][j] < min0 ? min[axis][j] : min0;
      }
    }
    x = vol_rnd((min1 - min0) * kout, 18);
    if (apriori_en && la_layer) {
      x -= la_layer[b];
    }
    if (clipped) {
      x = x < 0 ? -((-x) >> clip_shift) : x >> clip_shift;
    }
    if (erased) {
      x = 0;
    }
    out[b] = (int8_t)(x > 127 ? 127 : (x < -127 ? -127 : x));
  }
}

void vol_llr_layer(int mod, const int64_t metric[VOL_GRID], int64_t kout, int apriori_en, const int8_t *la_layer,
                   int clipped, int clip_shift, int erased, int8_t *out)
{
  int levels = vol_levels(mod);
  int64_t min_axis[2][VOL_MAX_LEVELS];
  int j_i;
  int j_q;

  /* Reduce to per-PAM minima */
  for (j_i = 0; j_i < VOL_MAX_LEVELS; j_i++) {
    min_axis[0][j_i] = VOL_FINAL_MAX;
    min_axis[1][j_i] = VOL_FINAL_MAX;
  }
  for (j_i = 0; j_i < levels; j_i++) {
    for (j_q = 0; j_q < levels; j_q++) {
      int64_t m = metric[16 * j_i + j_q];
      if (m < min_axis[0][j_i]) {
        min_axis[0][j_i] = m;
      }
      if (m < min_axis[1][j_q]) {
        min_axis[1][j_q] = m;
      }
    }
  }

  vol_llr_minima(mod, (const int64_t(*)[VOL_MAX_LEVELS])min_axis, kout, apriori_en, la_layer, clipped, clip_shift,
                 erased, out);
}

void vol_llr_re(int nt, int mod, const int64_t metric[VOL_MAX_LAYERS][VOL_GRID], const vol_grp_const_t *gc,
                int apriori_en, const int8_t *la, int clipped, int clip_shift, const int erased[VOL_MAX_LAYERS],
                int8_t *out)
{
  int q = vol_bits(mod);
  int l;
  for (l = 0; l < nt; l++) {
    vol_llr_layer(mod, metric[l], gc->kout, apriori_en, la ? la + l * q : 0, clipped, clip_shift, erased[l],
                  out + l * q);
  }
}
