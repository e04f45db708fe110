/* DPI entry points of the reference model */

#include <string.h>

#include "vol_model_dpi.h"

static void make_const(int mant, int exp, int mod, int llr_scale, vol_grp_const_t *gc)
{
  vol_grp_const(mant, exp, 0, mod, llr_scale, gc);
}

static void unpack_g(const long long *g, vol_cplx_t out[VOL_MAX_LAYERS][VOL_MAX_LAYERS])
{
  int k;
  int l;
  for (k = 0; k < VOL_MAX_LAYERS; k++) {
    for (l = 0; l < VOL_MAX_LAYERS; l++) {
      out[k][l].re = g[(k * 4 + l) * 2];
      out[k][l].im = g[(k * 4 + l) * 2 + 1];
    }
  }
}

static void unpack_order(const long long *l, const long long *inv, const int *layer, vol_order_t *o)
{
  int i;
  int j;
  memset(o, 0, sizeof(*o));
  for (i = 0; i < VOL_MAX_LAYERS; i++) {
    o->layer[i] = layer[i];
    o->d[i] = inv[i * 3];
    o->im[i] = inv[i * 3 + 1];
    o->ie[i] = (int)inv[i * 3 + 2];
    for (j = 0; j < VOL_MAX_LAYERS; j++) {
      o->l[i][j].re = l[(i * 4 + j) * 2];
      o->l[i][j].im = l[(i * 4 + j) * 2 + 1];
    }
  }
}

int vol_dpi_isq(long long x, int f, long long *y, int *k)
{
  int64_t yy;
  vol_isq((uint64_t)x, f, &yy, k);
  *y = yy;
  return 0;
}

int vol_dpi_n0(const int *diag, int nr, int e_h, int e_r, int n0_floor, int *mant, int *exp)
{
  uint16_t d[VOL_MAX_ANT];
  int64_t m;
  int r;
  int clamped;
  for (r = 0; r < VOL_MAX_ANT; r++) {
    d[r] = (uint16_t)diag[r];
  }
  clamped = vol_n0(d, nr, e_h, e_r, (uint32_t)n0_floor, &m, exp);
  *mant = (int)m;
  return clamped;
}

void vol_dpi_grp_const(int mant, int exp, int mod, int llr_scale, long long *out)
{
  vol_grp_const_t gc;
  make_const(mant, exp, mod, llr_scale, &gc);
  out[0] = gc.mcq2;
  out[1] = gc.load;
  out[2] = gc.rm;
  out[3] = gc.kin;
  out[4] = gc.kout;
}

void vol_dpi_gram(const int *h, int nr, int nt, int mod, int mant, int exp, long long *hs, long long *g)
{
  vol_cplx_t hc[VOL_MAX_ANT][VOL_MAX_LAYERS];
  vol_grp_const_t gc;
  vol_gram_t gram;
  int r;
  int l;

  for (r = 0; r < VOL_MAX_ANT; r++) {
    for (l = 0; l < VOL_MAX_LAYERS; l++) {
      hc[r][l].re = h[(r * 4 + l) * 2];
      hc[r][l].im = h[(r * 4 + l) * 2 + 1];
    }
  }
  make_const(mant, exp, mod, 16, &gc);
  vol_gram(hc, nr, nt, mod, &gc, &gram);
  for (r = 0; r < VOL_MAX_ANT; r++) {
    for (l = 0; l < VOL_MAX_LAYERS; l++) {
      hs[(r * 4 + l) * 2] = gram.hs[r][l].re;
      hs[(r * 4 + l) * 2 + 1] = gram.hs[r][l].im;
      g[(r * 4 + l) * 2] = gram.g[r][l].re;
      g[(r * 4 + l) * 2 + 1] = gram.g[r][l].im;
    }
  }
}

int vol_dpi_chol(int mode, int nt, int mod, int mant, int exp, int pivot_floor, const long long *g, long long *l,
                 long long *inv, long long *dfe, int *layer, long long *pivot, int *erased)
{
  vol_cplx_t gc_in[VOL_MAX_LAYERS][VOL_MAX_LAYERS];
  vol_grp_const_t gc;
  vol_factor_t f;
  int t;
  int i;
  int j;

  unpack_g(g, gc_in);
  make_const(mant, exp, mod, 16, &gc);
  vol_chol(gc_in, mode, nt, mod, &gc, (uint32_t)pivot_floor, &f);
  for (t = 0; t < VOL_MAX_ORDERS; t++) {
    const vol_order_t *o = &f.ord[t];
    for (i = 0; i < VOL_MAX_LAYERS; i++) {
      layer[t * 4 + i] = t < f.norders && i < nt ? o->layer[i] : 0;
      inv[(t * 4 + i) * 3] = o->d[i];
      inv[(t * 4 + i) * 3 + 1] = o->im[i];
      inv[(t * 4 + i) * 3 + 2] = o->ie[i];
      for (j = 0; j < VOL_MAX_LAYERS; j++) {
        l[((t * 4 + i) * 4 + j) * 2] = o->l[i][j].re;
        l[((t * 4 + i) * 4 + j) * 2 + 1] = o->l[i][j].im;
      }
    }
    dfe[t * 3] = o->kappa;
    dfe[t * 3 + 1] = o->dfe.re;
    dfe[t * 3 + 2] = o->dfe.im;
  }
  for (i = 0; i < VOL_MAX_LAYERS; i++) {
    pivot[i] = f.pivot[i];
    erased[i] = f.erased[i];
  }
  return f.norders;
}

void vol_dpi_mf_b(const long long *hs, const int *y, int nr, int nt, int exp, long long *b)
{
  vol_gram_t gram;
  vol_cplx_t yc[VOL_MAX_ANT];
  vol_cplx_t bc[VOL_MAX_LAYERS];
  int r;
  int l;

  memset(&gram, 0, sizeof(gram));
  for (r = 0; r < VOL_MAX_ANT; r++) {
    yc[r].re = y[r * 2];
    yc[r].im = y[r * 2 + 1];
    for (l = 0; l < VOL_MAX_LAYERS; l++) {
      gram.hs[r][l].re = hs[(r * 4 + l) * 2];
      gram.hs[r][l].im = hs[(r * 4 + l) * 2 + 1];
    }
  }
  vol_mf_b(&gram, yc, nr, nt, exp, bc);
  for (l = 0; l < VOL_MAX_LAYERS; l++) {
    b[l * 2] = bc[l].re;
    b[l * 2 + 1] = bc[l].im;
  }
}

void vol_dpi_mf_solve(int mode, int nt, int mod, const long long *l, const long long *inv, long long kappa,
                      const int *layer, const long long *b, long long *c, long long *sh, int *ah, long long *z0)
{
  vol_order_t o;
  vol_cplx_t bc[VOL_MAX_LAYERS];
  vol_target_t tgt;
  int i;

  unpack_order(l, inv, layer, &o);
  o.kappa = kappa;
  for (i = 0; i < VOL_MAX_LAYERS; i++) {
    bc[i].re = b[i * 2];
    bc[i].im = b[i * 2 + 1];
  }
  vol_mf_solve(&o, mode, nt, mod, bc, &tgt);
  for (i = 0; i < VOL_MAX_LAYERS; i++) {
    c[i * 2] = tgt.c[i].re;
    c[i * 2 + 1] = tgt.c[i].im;
    sh[i * 2] = tgt.sh[i].re;
    sh[i * 2 + 1] = tgt.sh[i].im;
    ah[i * 2] = tgt.ah_i[i];
    ah[i * 2 + 1] = tgt.ah_q[i];
  }
  z0[0] = tgt.z0.re;
  z0[1] = tgt.z0.im;
}

void vol_dpi_costs(int nt, int mod, int mant, int exp, int llr_scale, int apriori_en, const int *la, long long *cost)
{
  vol_grp_const_t gc;
  vol_costs_t costs;
  int8_t la_bytes[32];
  int i;
  int axis;
  int j;

  make_const(mant, exp, mod, llr_scale, &gc);
  for (i = 0; i < 32; i++) {
    la_bytes[i] = (int8_t)la[i];
  }
  vol_costs(nt, mod, &gc, apriori_en, la_bytes, &costs);
  for (i = 0; i < VOL_MAX_LAYERS; i++) {
    for (axis = 0; axis < 2; axis++) {
      for (j = 0; j < VOL_MAX_LEVELS; j++) {
        cost[(i * 2 + axis) * 16 + j] = costs.cost[i][axis][j];
      }
    }
  }
}

void vol_dpi_winv(int mode, int nt, int mod, int mant, int exp, const long long *g, long long *winv)
{
  vol_cplx_t gc_in[VOL_MAX_LAYERS][VOL_MAX_LAYERS];
  vol_grp_const_t gc;
  vol_factor_t f;
  int t;

  unpack_g(g, gc_in);
  make_const(mant, exp, mod, 16, &gc);
  vol_chol(gc_in, mode, nt, mod, &gc, 0, &f);
  for (t = 0; t < VOL_MAX_ORDERS; t++) {
    winv[t * 2] = f.ord[t].winv_m;
    winv[t * 2 + 1] = f.ord[t].winv_e;
  }
}

void vol_dpi_costs_prior(int nt, int mod, int mant, int exp, int llr_scale, int apriori_en, const int *la,
                         long long *cost, long long *prior)
{
  vol_grp_const_t gc;
  vol_costs_t costs;
  int8_t la_bytes[32];
  int i;
  int axis;
  int j;

  make_const(mant, exp, mod, llr_scale, &gc);
  for (i = 0; i < 32; i++) {
    la_bytes[i] = (int8_t)la[i];
  }
  vol_costs(nt, mod, &gc, apriori_en, la_bytes, &costs);
  for (i = 0; i < VOL_MAX_LAYERS; i++) {
    for (axis = 0; axis < 2; axis++) {
      for (j = 0; j < VOL_MAX_LEVELS; j++) {
        cost[(i * 2 + axis) * 16 + j] = costs.cost[i][axis][j];
        prior[(i * 2 + axis) * 16 + j] = costs.prior[i][axis][j];
      }
    }
  }
}

void vol_dpi_slice_thresholds(int mod, const long long *prior, const long long *winv, long long *th)
{
  int t;
  int axis;
  int j;

  for (t = 0; t < 2; t++) {
    for (axis = 0; axis < 2; axis++) {
      int64_t p[VOL_MAX_LEVELS];
      int64_t out[VOL_MAX_LEVELS];
      for (j = 0; j < VOL_MAX_LEVELS; j++) {
        p[j] = prior[((1 - t) * 2 + axis) * 16 + j];
      }
      vol_slice_axis(mod, winv[t * 2], (int)winv[t * 2 + 1], p, out);
      for (j = 1; j < VOL_MAX_LEVELS; j++) {
        th[(t * 2 + axis) * 15 + j - 1] = out[j];
      }
    }
  }
}

void vol_dpi_sweep_metrics_slice(int nt, int mod, const long long *l, const long long *dfe, const int *layer,
                                 const long long *c, const long long *z0, const long long *cost, const long long *th,
                                 long long *metric)
{
  vol_order_t o;
  vol_target_t tgt;
  vol_costs_t costs;
  vol_slice_t slice;
  int64_t m[VOL_GRID];
  long long inv[12];
  int i;
  int axis;
  int j;

  memset(inv, 0, sizeof(inv));
  unpack_order(l, inv, layer, &o);
  o.dfe.re = dfe[0];
  o.dfe.im = dfe[1];
  memset(&tgt, 0, sizeof(tgt));
  memset(&costs, 0, sizeof(costs));
  memset(&slice, 0, sizeof(slice));
  for (i = 0; i < VOL_MAX_LAYERS; i++) {
    tgt.c[i].re = c[i * 2];
    tgt.c[i].im = c[i * 2 + 1];
    for (axis = 0; axis < 2; axis++) {
      for (j = 0; j < VOL_MAX_LEVELS; j++) {
        costs.cost[i][axis][j] = cost[(i * 2 + axis) * 16 + j];
      }
    }
  }
  for (axis = 0; axis < 2; axis++) {
    for (j = 1; j < VOL_MAX_LEVELS; j++) {
      slice.t[axis][j] = th[axis * 15 + j - 1];
    }
  }
  tgt.z0.re = z0[0];
  tgt.z0.im = z0[1];
  vol_sweep_metrics(nt, mod, &o, &tgt, &costs, &slice, m);
  for (i = 0; i < VOL_GRID; i++) {
    metric[i] = m[i];
  }
}

void vol_dpi_sweep_metrics(int nt, int mod, const long long *l, const long long *dfe, const int *layer,
                           const long long *c, const long long *z0, const long long *cost, long long *metric)
{
  static const int64_t no_prior[VOL_MAX_LEVELS] = {0};
  int64_t mid[VOL_MAX_LEVELS];
  long long th[30];
  int axis;
  int j;

  /* Take the midpoints, as without a priori input */
  vol_slice_axis(mod, 65536, 0, no_prior, mid);
  for (axis = 0; axis < 2; axis++) {
    for (j = 1; j < VOL_MAX_LEVELS; j++) {
      th[axis * 15 + j - 1] = mid[j];
    }
  }
  vol_dpi_sweep_metrics_slice(nt, mod, l, dfe, layer, c, z0, cost, th, metric);
}

void vol_dpi_llr_layer(int mod, const long long *metric, long long kout, int apriori_en, const int *la, int clipped,
                       int clip_shift, int erased, int *llr)
{
  int64_t m[VOL_GRID];
  int8_t la_bytes[8];
  int8_t out[8];
  int i;

  for (i = 0; i < VOL_GRID; i++) {
    m[i] = metric[i];
  }
  for (i = 0; i < 8; i++) {
    la_bytes[i] = (int8_t)la[i];
  }
  vol_llr_layer(mod, m, kout, apriori_en, la_bytes, clipped, clip_shift, erased, out);
  for (i = 0; i < 8; i++) {
    llr[i] = i < vol_bits(mod) ? out[i] : 0;
  }
}

void vol_dpi_trellis_re(int exhaustive, const long long *in_words, long long *out_words)
{
  vol_trellis_re_in_t in;
  vol_trellis_re_out_t out;
  const long long *w = in_words;
  int t;
  int i;
  int j;

  /* Unpack in field order, last index fastest */
  in.nt = (int)*w++;
  in.mod = (int)*w++;
  in.u = (int)*w++;
  in.p = (int)*w++;
  in.purge_en = (int)*w++;
  for (t = 0; t < 4; t++) {
    for (i = 0; i < 4; i++) {
      in.l_diag[t][i] = *w++;
    }
  }
  for (t = 0; t < 4; t++) {
    for (i = 0; i < 6; i++) {
      for (j = 0; j < 2; j++) {
        in.l_off[t][i][j] = *w++;
      }
    }
  }
  for (t = 0; t < 4; t++) {
    for (i = 0; i < 4; i++) {
      for (j = 0; j < 2; j++) {
        in.c[t][i][j] = *w++;
      }
    }
  }
  for (t = 0; t < 4; t++) {
    for (i = 0; i < 4; i++) {
      in.nearest[t][i] = (int)*w++;
    }
  }
  for (t = 0; t < 4; t++) {
    in.quad[t] = *w++;
  }
  for (t = 0; t < 4; t++) {
    for (i = 0; i < 2; i++) {
      for (j = 0; j < 16; j++) {
        in.cost[t][i][j] = *w++;
      }
    }
  }

  if (exhaustive) {
    vol_trellis_re_exhaustive(&in, &out);
  } else {
    vol_trellis_re(&in, &out);
  }
  for (t = 0; t < 4; t++) {
    for (i = 0; i < VOL_GRID; i++) {
      out_words[t * VOL_GRID + i] = out.metric[t][i];
    }
  }
  out_words[4 * VOL_GRID] = out.recoveries;
}

void vol_dpi_whiten(const long long *in_words, long long *out_words)
{
  uint16_t diag[VOL_MAX_ANT];
  vol_cplx_t off[6];
  vol_cplx_t w[VOL_MAX_ANT][VOL_MAX_ANT];
  const long long *in = in_words;
  int floored;
  int nr;
  int e_h;
  int e_r;
  int64_t mant;
  int exp;
  int clamped;
  uint32_t delta;
  int i;
  int j;

  /* Unpack in the documented order */
  for (i = 0; i < VOL_MAX_ANT; i++) {
    diag[i] = (uint16_t)*in++;
  }
  for (i = 0; i < 6; i++) {
    off[i].re = *in++;
    off[i].im = *in++;
  }
  nr = (int)*in++;
  e_h = (int)*in++;
  e_r = (int)*in++;
  mant = *in++;
  exp = (int)*in++;
  clamped = (int)*in++;
  delta = (uint32_t)*in++;

  vol_whiten(diag, off, nr, e_h, e_r, mant, exp, clamped, delta, w, &floored);
  for (i = 0; i < VOL_MAX_ANT; i++) {
    for (j = 0; j <= i; j++) {
      *out_words++ = w[i][j].re;
      *out_words++ = w[i][j].im;
    }
  }
  *out_words = floored;
}

void vol_dpi_set_exhaustive(int on)
{
  vol_model_set_exhaustive(on);
}
