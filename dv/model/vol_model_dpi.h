/* DPI entry points of the reference model */

#ifndef VOL_MODEL_DPI_H
#define VOL_MODEL_DPI_H

#include "vol_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/*
 * Every array is a sized SystemVerilog array (int or longint) passed as a pointer to its first element.
 * Complex entries are (re, im) pairs, matrices are row-major with four columns, and orderings are by depth.
 * The memory, expected-image and job functions of vol_model.h take DPI types as they are.
 */

/* isq(x, f): y U1.16 and exponent k */
int vol_dpi_isq(long long x, int f, long long *y, int *k);
/* Noise level from diag[4]: returns 1 when clamped, m U2.14 in *mant, e in *exp */
int vol_dpi_n0(const int *diag, int nr, int e_h, int e_r, int n0_floor, int *mant, int *exp);
/* Group constants out[5]: mcq2, load, rm, kin, kout */
void vol_dpi_grp_const(int mant, int exp, int mod, int llr_scale, long long *out);
/* h[4][4][2] as read ([r][l]) to hs[4][4][2] ([r][l], S11.7) and loaded Gram g[4][4][2] ([k][l], S24.10) */
void vol_dpi_gram(const int *h, int nr, int nt, int mod, int mant, int exp, long long *hs, long long *g);
/* g[4][4][2] (upper half used) to l[4][4][4][2] ([order][row][col]), inv[4][4][3] ([order][depth]: d, im, ie),
   dfe[4][3] ([order]: kappa, re, im), layer[4][4] ([order][depth]), pivot[4] and erased[4] by layer; returns orderings */
int vol_dpi_chol(int mode, int nt, int mod, int mant, int exp, int pivot_floor, const long long *g, long long *l,
                 long long *inv, long long *dfe, int *layer, long long *pivot, int *erased);
/* hs[4][4][2] and aligned samples y[4][2] to b[4][2] (S24.10) */
void vol_dpi_mf_b(const long long *hs, const int *y, int nr, int nt, int exp, long long *b);
/* One ordering (l[4][4][2], inv[4][3], kappa, layer[4]) and b[4][2] to c[4][2], sh[4][2], ah[4][2] and z0[2] by depth */
void vol_dpi_mf_solve(int mode, int nt, int mod, const long long *l, const long long *inv, long long kappa,
                      const int *layer, const long long *b, long long *c, long long *sh, int *ah, long long *z0);
/* A priori bytes la[32] (NT*q used) to cost[4][2][16] ([layer][axis][level], U16.4) */
void vol_dpi_costs(int nt, int mod, int mant, int exp, int llr_scale, int apriori_en, const int *la, long long *cost);
/* g[4][4][2] (upper half used) to winv[4][2] ([order]: winv_m, winv_e), 0 outside exact mode at NT = 2 */
void vol_dpi_winv(int mode, int nt, int mod, int mant, int exp, const long long *g, long long *winv);
/* As vol_dpi_costs, with the a priori part of every entry in prior[4][2][16] */
void vol_dpi_costs_prior(int nt, int mod, int mant, int exp, int llr_scale, int apriori_en, const int *la,
                         long long *cost, long long *prior);
/* prior[4][2][16] and winv[2][2] of the orderings (0,1) and (1,0) to th[2][2][15] ([order][axis][j - 1], S16.10),
   entries j >= L read 2^25 - 1 */
void vol_dpi_slice_thresholds(int mod, const long long *prior, const long long *winv, long long *th);
/* One ordering (l[4][4][2], dfe[2], layer[4]), c[4][2], z0[2], cost[4][2][16] and its thresholds th[2][15]
   ([axis][j - 1]) to metric[256] (16 jI + jQ) */
void vol_dpi_sweep_metrics_slice(int nt, int mod, const long long *l, const long long *dfe, const int *layer,
                                 const long long *c, const long long *z0, const long long *cost, const long long *th,
                                 long long *metric);
/* As vol_dpi_sweep_metrics_slice with the thresholds of APRIORI_EN = 0 (the midpoints between levels) */
void vol_dpi_sweep_metrics(int nt, int mod, const long long *l, const long long *dfe, const int *layer,
                           const long long *c, const long long *z0, const long long *cost, long long *metric);
/* metric[256] of a reference ordering to llr[8] of its layer (q used) */
void vol_dpi_llr_layer(int mod, const long long *metric, long long kout, int apriori_en, const int *la, int clipped,
                       int clip_shift, int erased, int *llr);
/* in_words[249] (nt, mod, u, p, purge_en, then l_diag, l_off, c, nearest, quad and cost of vol_trellis_re_in_t,
   last index fastest) to out_words[1025] (metric[4][256], recoveries), by the exhaustive reference when exhaustive is 1 */
void vol_dpi_trellis_re(int exhaustive, const long long *in_words, long long *out_words);
/* in_words[23] (diag R00 .. R33, off-diagonal R01 R02 R03 R12 R13 R23 as (re, im), NR, e_h, e_R, m, e, clamped,
   DELTA) to out_words[21] (W00 W10 W11 W20 W21 W22 W30 W31 W32 W33 as (re, im), S16.14, then the floored flag);
   entries of rows at or above NR read 0 */
void vol_dpi_whiten(const long long *in_words, long long *out_words);
/* vol_model_set_exhaustive */
void vol_dpi_set_exhaustive(int on);

#ifdef __cplusplus
}
#endif

#endif
