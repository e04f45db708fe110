/* Double-precision exact-mode path */

#include <math.h>
#include <string.h>

#include "vol_memory.h"

/* Plain struct arithmetic keeps this file valid C and C++ for the simulators' compilers */
typedef struct {
  double re;
  double im;
} cd_t;

static cd_t cd(double re, double im)
{
  cd_t r;
  r.re = re;
  r.im = im;
  return r;
}

static cd_t fadd(cd_t a, cd_t b)
{
  return cd(a.re + b.re, a.im + b.im);
}

static cd_t fsub(cd_t a, cd_t b)
{
  return cd(a.re - b.re, a.im - b.im);
}

static cd_t fmul(cd_t a, cd_t b)
{
  return cd(a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re);
}

static cd_t fmulc(cd_t a, cd_t b)
{
  return cd(a.re * b.re + a.im * b.im, a.re * b.im - a.im * b.re);
}

static cd_t fscale(cd_t a, double k)
{
  return cd(a.re * k, a.im * k);
}

static double cq_real(int mod)
{
  return 1.0 / sqrt(2.0 * (vol_levels(mod) * vol_levels(mod) - 1) / 3.0);
}

static double sqr_abs(cd_t x)
{
  return x.re * x.re + x.im * x.im;
}

/* Axis cost in D units: bias plus the a priori term of the axis bits */
static double axis_cost(int mod, double cq2, int level, int axis, int apriori_en, const int8_t *la_layer,
                        int llr_scale)
{
  int levels = vol_levels(mod);
  int n = vol_bits(mod) / 2;
  int a = 2 * level - (levels - 1);
  double cost = cq2 * ((levels - 1) * (levels - 1) - a * a);
  unsigned bits = vol_level_bits(mod, level);
  int i;

  for (i = 0; apriori_en && la_layer && i < n; i++) {
    int la_b = la_layer[2 * i + axis];
    int bit = (bits >> (n - 1 - i)) & 1;
    if ((la_b > 0 && bit) || (la_b < 0 && !bit)) {
      cost += fabs((double)la_b) * 16.0 / llr_scale;
    }
  }
  return cost;
}

/* Least depth-2 cost of one axis over every level of the sliced layer, r the residual target of the axis */
static double slice_min(int mod, double cq2, double l22, double r, double n0, int axis, int apriori_en,
                        const int8_t *la_layer, int llr_scale)
{
  int levels = vol_levels(mod);
  double best = INFINITY;
  int j;

  for (j = 0; j < levels; j++) {
    double e = l22 * (2 * j - (levels - 1)) - r;
    double cost = e * e / n0 + axis_cost(mod, cq2, j, axis, apriori_en, la_layer, llr_scale);
    best = cost < best ? cost : best;
  }
  return best;
}

/* Factor of one ordering in double precision, from the last depth up */
static void factor(cd_t g[4][4], const int *layer, int n, cd_t l[4][4])
{
  cd_t a[4][4];
  int i;
  int j;
  int x;
  int y;

  memset(l, 0, sizeof(cd_t) * 16);
  memset(a, 0, sizeof(a));
  for (i = 0; i < n; i++) {
    for (j = 0; j < n; j++) {
      a[i][j] = g[layer[i]][layer[j]];
    }
  }
  for (j = n - 1; j >= 0; j--) {
    double ljj = sqrt(a[j][j].re);
    l[j][j] = cd(ljj, 0.0);
    for (i = 0; i < j; i++) {
      l[j][i] = fscale(a[j][i], 1.0 / ljj);
    }
    for (x = 0; x < j; x++) {
      for (y = 0; y < j; y++) {
        a[x][y] = fsub(a[x][y], fmulc(l[j][x], l[j][y]));
      }
    }
  }
}

int vol_float_re(int nt, int nr, int mod, const double *h_re, const double *h_im, const double *y_re,
                 const double *y_im, double n0, int apriori_en, const int8_t *la, int llr_scale, double *llr)
{
  int layers[VOL_MAX_ORDERS][VOL_MAX_LAYERS];
  int levels = vol_levels(mod);
  int q = vol_bits(mod);
  int n = q / 2;
  double cq = cq_real(mod);
  double cq2 = cq * cq;
  cd_t g[4][4];
  cd_t b[4];
  int norders = vol_orders(VOL_MODE_EXACT, nt, layers);
  int t;
  int k;
  int l;
  int r;

  if (norders == 0) {
    return -1;
  }

  /* Form the loaded Gram matrix and matched filter */
  for (k = 0; k < nt; k++) {
    b[k] = cd(0.0, 0.0);
    for (r = 0; r < nr; r++) {
      b[k] = fadd(b[k], fmulc(cd(cq * h_re[r * 4 + k], cq * h_im[r * 4 + k]), cd(y_re[r], y_im[r])));
    }
    for (l = 0; l < nt; l++) {
      g[k][l] = cd(k == l ? n0 * cq2 : 0.0, 0.0);
      for (r = 0; r < nr; r++) {
        g[k][l] = fadd(g[k][l], fmulc(cd(cq * h_re[r * 4 + k], cq * h_im[r * 4 + k]),
                                      cd(cq * h_re[r * 4 + l], cq * h_im[r * 4 + l])));
      }
    }
  }

  for (t = 0; t < norders; t++) {
    cd_t lf[4][4];
    cd_t c[4];
    double min_bit[8][2];
    int ref = layers[t][0];
    int other = nt > 1 ? layers[t][1] : 0;
    const int8_t *la_ref = la ? la + ref * q : 0;
    const int8_t *la_other = la ? la + other * q : 0;
    int j_i;
    int j_q;
    int bit;

    factor(g, layers[t], nt, lf);

    /* Solve the targets */
    for (k = nt - 1; k >= 0; k--) {
      cd_t acc = b[layers[t][k]];
      for (l = k + 1; l < nt; l++) {
        acc = fsub(acc, fmulc(lf[l][k], c[l]));
      }
      c[k] = fscale(acc, 1.0 / lf[k][k].re);
    }

    /* Sweep the reference layer */
    for (bit = 0; bit < q; bit++) {
      min_bit[bit][0] = INFINITY;
      min_bit[bit][1] = INFINITY;
    }
    for (j_i = 0; j_i < levels; j_i++) {
      for (j_q = 0; j_q < levels; j_q++) {
        cd_t s = cd(2.0 * j_i - (levels - 1), 2.0 * j_q - (levels - 1));
        double metric = sqr_abs(fsub(fmul(lf[0][0], s), c[0])) / n0 +
                        axis_cost(mod, cq2, j_i, 0, apriori_en, la_ref, llr_scale) +
                        axis_cost(mod, cq2, j_q, 1, apriori_en, la_ref, llr_scale);
        unsigned bits_i = vol_level_bits(mod, j_i);
        unsigned bits_q = vol_level_bits(mod, j_q);
        int i;

        /* Take the exact minimum over the other layer */
        if (nt == 2) {
          cd_t r2 = fsub(c[1], fmul(lf[1][0], s));
          metric += slice_min(mod, cq2, lf[1][1].re, r2.re, n0, 0, apriori_en, la_other, llr_scale) +
                    slice_min(mod, cq2, lf[1][1].re, r2.im, n0, 1, apriori_en, la_other, llr_scale);
        }
        for (i = 0; i < n; i++) {
          int bi = (bits_i >> (n - 1 - i)) & 1;
          int bq = (bits_q >> (n - 1 - i)) & 1;
          if (metric < min_bit[2 * i][bi]) {
            min_bit[2 * i][bi] = metric;
          }
          if (metric < min_bit[2 * i + 1][bq]) {
            min_bit[2 * i + 1][bq] = metric;
          }
        }
      }
    }
    for (bit = 0; bit < q; bit++) {
      double x = llr_scale / 16.0 * (min_bit[bit][1] - min_bit[bit][0]);
      if (apriori_en && la_ref) {
        x -= la_ref[bit];
      }
      llr[ref * q + bit] = x;
    }
  }
  return 0;
}

/* Exact whitening matrix of a group in channel units, with the clamp shortfall and pivots floored at delta */
static void whiten_float(const vol_job_t *job, int group, int e_h, int e_r, double n0, int clamped, double delta,
                         cd_t w[4][4])
{
  uint64_t base = job->grp_addr + (uint64_t)group * 64;
  double scale = ldexp(1.0, e_r - 2 * e_h) / n0;
  cd_t a[4][4];
  cd_t lf[4][4];
  int nr = job->nr;
  int i;
  int j;
  int k;

  memset(a, 0, sizeof(a));
  memset(lf, 0, sizeof(lf));
  memset(w, 0, sizeof(cd_t) * 16);

  /* Normalize the covariance, lower triangle */
  for (i = 0; i < nr; i++) {
    a[i][i] = cd(scale * (double)vol_mem_u16(base + 2 * i), 0.0);
    for (j = 0; j < i; j++) {
      int index = j * (7 - j) / 2 + i - j - 1;
      vol_cplx_t r = vol_mem_cplx(base + 8 + 4 * index);
      a[i][j] = cd(scale * (double)r.re, -scale * (double)r.im);
    }
  }
  if (clamped) {
    double shortfall = 1.0;
    for (i = 0; i < nr; i++) {
      shortfall -= a[i][i].re / nr;
    }
    for (i = 0; i < nr && shortfall > 0.0; i++) {
      a[i][i].re += shortfall;
    }
  }

  /* Factor the loaded matrix */
  for (j = 0; j < nr; j++) {
    double d = a[j][j].re + delta;
    for (k = 0; k < j; k++) {
      d -= sqr_abs(lf[j][k]);
    }
    lf[j][j] = cd(sqrt(d > delta ? d : delta), 0.0);
    for (i = j + 1; i < nr; i++) {
      cd_t acc = a[i][j];
      for (k = 0; k < j; k++) {
        acc = fsub(acc, fmulc(lf[j][k], lf[i][k]));
      }
      lf[i][j] = fscale(acc, 1.0 / lf[j][j].re);
    }
  }

  /* Invert and scale by sqrt(1 + delta) */
  for (j = 0; j < nr; j++) {
    w[j][j] = cd(1.0 / lf[j][j].re, 0.0);
    for (i = j + 1; i < nr; i++) {
      cd_t acc = cd(0.0, 0.0);
      for (k = j; k < i; k++) {
        acc = fadd(acc, fmul(lf[i][k], w[k][j]));
      }
      w[i][j] = fscale(acc, -1.0 / lf[i][i].re);
    }
  }
  for (i = 0; i < nr; i++) {
    for (j = 0; j <= i; j++) {
      w[i][j] = fscale(w[i][j], sqrt(1.0 + delta));
    }
  }
}

/* Multiply the rows of a [r*stride + col] array by the lower-triangular w */
static void whiten_rows(cd_t w[4][4], int nr, int cols, int stride, double *re, double *im)
{
  int r;
  int s;
  int c;

  for (c = 0; c < cols; c++) {
    cd_t out[4];
    for (r = 0; r < nr; r++) {
      out[r] = cd(0.0, 0.0);
      for (s = 0; s <= r; s++) {
        out[r] = fadd(out[r], fmul(w[r][s], cd(re[s * stride + c], im[s * stride + c])));
      }
    }
    for (r = 0; r < nr; r++) {
      re[r * stride + c] = out[r].re;
      im[r * stride + c] = out[r].im;
    }
  }
}

int vol_model_job_float(uint32_t job_tag, uint32_t job_shape, uint32_t job_trellis, uint32_t job_size,
                        uint32_t job_scale, uint64_t ch_addr, uint64_t grp_addr, uint64_t y_addr, uint64_t la_addr,
                        uint64_t llr_addr, uint64_t status_addr, uint32_t pivot_floor, uint32_t n0_floor,
                        uint32_t cov_load, uint32_t clip_level, uint32_t clip_shift, uint32_t rd_err_mask)
{
  vol_job_t job;
  vol_shape_t shape;
  int group;

  (void)rd_err_mask;
  cov_load &= 0xFFFF;
  if (cov_load < 16) {
    cov_load = 16;
  }
  vol_decode_job(job_tag, job_shape, job_trellis, job_size, job_scale, ch_addr, grp_addr, y_addr, la_addr, llr_addr,
                 status_addr, &job);
  if (vol_check_job(&job)) {
    return VOL_STATUS_MALFORMED;
  }
  if (job.mode != VOL_MODE_EXACT) {
    return VOL_MODEL_UNSUPPORTED;
  }

  vol_job_shape(&job, &shape);
  clip_shift &= 7;
  for (group = 0; group < shape.groups; group++) {
    double n0 = 0.0;
    double floor_n0 = n0_floor / 256.0;
    double cq2 = cq_real(job.mod) * cq_real(job.mod);
    cd_t w[4][4];
    int clamped;
    int e_h;
    int e_r;
    int e_y[14];
    int first_sc = group * VOL_GROUP_SC;
    int group_sc = vol_group_sc(&job, group);
    int sym;
    int sc;
    int r;
    int l;

    /* Set the noise level */
    vol_group_exp(&job, group, &e_h, &e_r, e_y);
    for (r = 0; r < job.nr; r++) {
      n0 += (double)vol_mem_u16(job.grp_addr + (uint64_t)group * 64 + 2 * r);
    }
    n0 = n0 / job.nr * ldexp(1.0, e_r - 2 * e_h);
    clamped = n0 < floor_n0;
    if (clamped) {
      n0 = floor_n0;
    }
    whiten_float(&job, group, e_h, e_r, n0, clamped, cov_load / 65536.0, w);

    for (sym = 0; sym < job.nsym; sym++) {
      for (sc = first_sc; sc < first_sc + group_sc; sc++) {
        int est = sc >> job.density;
        double h_re[16];
        double h_im[16];
        double y_re[4];
        double y_im[4];
        double llr[32];
        vol_cplx_t raw[VOL_MAX_ANT];
        vol_cplx_t aligned[VOL_MAX_ANT];
        int8_t la[32];
        int erased[VOL_MAX_LAYERS];
        uint64_t offset = vol_llr_offset(&job, &shape, sym, sc);
        int n = job.nt * shape.q;
        int clipped;
        int i;

        memset(h_re, 0, sizeof(h_re));
        memset(h_im, 0, sizeof(h_im));
        memset(raw, 0, sizeof(raw));
        memset(la, 0, sizeof(la));
        for (r = 0; r < job.nr; r++) {
          for (l = 0; l < job.nt; l++) {
            vol_cplx_t h = vol_mem_cplx(vol_ch_addr(&job, &shape, est, r, l));
            h_re[r * 4 + l] = (double)h.re;
            h_im[r * 4 + l] = (double)h.im;
          }
          raw[r] = vol_mem_cplx(vol_y_addr(&job, sym, sc, r));
          y_re[r] = ldexp((double)raw[r].re, e_y[sym] - e_h);
          y_im[r] = ldexp((double)raw[r].im, e_y[sym] - e_h);
        }
        clipped = vol_ingest_re(raw, job.nr, e_y[sym], e_h, clip_level, aligned);
        whiten_rows(w, job.nr, job.nt, 4, h_re, h_im);
        whiten_rows(w, job.nr, 1, 1, y_re, y_im);
        if (job.apriori_en) {
          for (i = 0; i < n; i++) {
            la[i] = (int8_t)vol_mem_rd(job.la_addr + offset + i);
          }
        }

        /* Find the layer pivots from the Schur complements */
        for (l = 0; l < job.nt; l++) {
          double gkk = 0.0;
          double pivot;
          for (r = 0; r < job.nr; r++) {
            gkk += cq2 * (h_re[r * 4 + l] * h_re[r * 4 + l] + h_im[r * 4 + l] * h_im[r * 4 + l]);
          }
          gkk += n0 * cq2;
          if (job.nt == 2) {
            cd_t gkl = cd(0.0, 0.0);
            double goo = n0 * cq2;
            int o = 1 - l;
            for (r = 0; r < job.nr; r++) {
              gkl = fadd(gkl, fscale(fmulc(cd(h_re[r * 4 + l], h_im[r * 4 + l]), cd(h_re[r * 4 + o], h_im[r * 4 + o])),
                                     cq2));
              goo += cq2 * (h_re[r * 4 + o] * h_re[r * 4 + o] + h_im[r * 4 + o] * h_im[r * 4 + o]);
            }
            gkk -= sqr_abs(gkl) / goo;
          }
          pivot = gkk / (n0 * cq2);
          erased[l] = pivot < pivot_floor / 256.0;
        }

        vol_float_re(job.nt, job.nr, job.mod, h_re, h_im, y_re, y_im, n0, job.apriori_en, la, job.llr_scale, llr);
        for (i = 0; i < n; i++) {
          double x = llr[i];
          if (clipped) {
            x = ldexp(x, -(int)clip_shift);
          }
          if (erased[i / shape.q]) {
            x = 0.0;
          }
          vol_expf_wr(job.llr_addr + offset + i, x);
        }
      }
    }
  }
  return VOL_STATUS_OK;
}
