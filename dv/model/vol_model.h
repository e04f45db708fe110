/* Volery-MIMO reference model */

#ifndef VOL_MODEL_H
#define VOL_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Sizes and codes */
#define VOL_MAX_LAYERS 4
#define VOL_MAX_ANT 4
#define VOL_MAX_ORDERS 4
#define VOL_MAX_LEVELS 16
#define VOL_GRID 256
#define VOL_GROUP_SC 48
#define VOL_METRIC_MAX ((1 << 20) - 1)
#define VOL_FINAL_MAX ((1 << 22) - 1)

#define VOL_MODE_EXACT 0
#define VOL_MODE_TRELLIS 1
#define VOL_MODE_LINEAR 2

#define VOL_STATUS_OK 0
#define VOL_STATUS_MALFORMED 1
#define VOL_STATUS_READ_ERR 2
#define VOL_STATUS_WRITE_ERR 3
#define VOL_STATUS_STATUS_ERR 4
/* Returned by vol_model_job for a well-formed job whose mode the model does not cover */
#define VOL_MODEL_UNSUPPORTED (-1)

/* Counter selectors of vol_model_last_count */
#define VOL_COUNT_CLIPS 0
#define VOL_COUNT_CLAMPS 1
#define VOL_COUNT_FLOORS 2
#define VOL_COUNT_ERASURES 3
#define VOL_COUNT_RECOVERIES 4
#define VOL_COUNT_WHITEN 5
#define VOL_COUNT_WORST_PIVOT 6

/* Byte offsets of the status record fields. CLIPS, CLAMPS, FLOORS and WHITEN
   take 16 bits and saturate at 0xFFFF, ERASURES and RECOVERIES take 32 bits. */
#define VOL_REC_CLIPS 6
#define VOL_REC_CLAMPS 8
#define VOL_REC_FLOORS 10
#define VOL_REC_WHITEN 12
#define VOL_REC_ERASURES 16
#define VOL_REC_WORST_PIVOT 20
#define VOL_REC_CYCLES 24
#define VOL_REC_RECOVERIES 28

/* Complex integer, each part holding the stated fixed-point format */
typedef struct {
  int64_t re;
  int64_t im;
} vol_cplx_t;

/* Decoded job descriptor */
typedef struct {
  uint32_t tag;
  int nt;
  int nr;
  int mod;
  int mode;
  int density;
  int apriori_en;
  int purge_en;
  int u;
  int p;
  int nsc;
  int nsym;
  int llr_scale;
  int reserved;
  uint64_t ch_addr;
  uint64_t grp_addr;
  uint64_t y_addr;
  uint64_t la_addr;
  uint64_t llr_addr;
  uint64_t status_addr;
} vol_job_t;

/* Noise level and per-group constants */
typedef struct {
  int64_t n0_mant;  /* m, U2.14 */
  int n0_exp;       /* e, N0 = m 4^e */
  int clamped;      /* noise level clamped to N0_FLOOR */
  int64_t mcq2;     /* U2.16 */
  int64_t load;     /* S24.10 */
  int64_t rm;       /* 1/m, U1.16 */
  int64_t kin;      /* U6.12 */
  int64_t kout;     /* U4.14 */
} vol_grp_const_t;

/* Scaled channel and loaded Gram matrix of one estimate */
typedef struct {
  vol_cplx_t hs[VOL_MAX_ANT][VOL_MAX_LAYERS]; /* [r][l], S11.10 */
  vol_cplx_t g[VOL_MAX_LAYERS][VOL_MAX_LAYERS]; /* [k][l], S24.10, lower half holds conjugates */
} vol_gram_t;

/* Factor of one ordering, indexed by depth (index 0 is depth 1) */
typedef struct {
  int layer[VOL_MAX_LAYERS];                    /* layer searched at each depth */
  vol_cplx_t l[VOL_MAX_LAYERS][VOL_MAX_LAYERS]; /* [row][col], col <= row, S14.10 */
  int64_t d[VOL_MAX_LAYERS];                    /* floored pivot, S24.10 */
  int64_t im[VOL_MAX_LAYERS];                   /* inverse pivot mantissa, U1.16 */
  int ie[VOL_MAX_LAYERS];                       /* inverse pivot exponent */
  int64_t kappa;                                /* exact mode, NT = 2, U5.11 */
  vol_cplx_t dfe;                               /* exact mode, NT = 2, S12.10 */
  int64_t winv_m;                               /* exact mode, NT = 2, 1/w of the sliced layer, U1.16 */
  int winv_e;                                   /* exponent of winv_m */
} vol_order_t;

/* Factors of every ordering of one estimate, with the layer pivots */
typedef struct {
  int norders;
  vol_order_t ord[VOL_MAX_ORDERS];
  int pivots_valid;                /* 0 when the mode has no orderings at this NT */
  int64_t pivot[VOL_MAX_LAYERS];   /* U16.8 */
  int erased[VOL_MAX_LAYERS];
  int nerased;
  int64_t least_pivot;             /* 0xFFFFFF when no pivot is specified */
} vol_factor_t;

/* Targets and unconstrained estimate of one RE and ordering, by depth */
typedef struct {
  vol_cplx_t c[VOL_MAX_LAYERS];   /* S18.10 */
  vol_cplx_t sh[VOL_MAX_LAYERS];  /* S6.10 */
  int ah_i[VOL_MAX_LAYERS];       /* nearest amplitude per axis */
  int ah_q[VOL_MAX_LAYERS];
  vol_cplx_t z0;                  /* exact mode, NT = 2, S16.10 */
} vol_target_t;

/* Cost tables of one RE, U16.4 */
typedef struct {
  int64_t cost[VOL_MAX_LAYERS][2][VOL_MAX_LEVELS];  /* [layer][axis I = 0, Q = 1][level] */
  int64_t prior[VOL_MAX_LAYERS][2][VOL_MAX_LEVELS]; /* a priori part of cost, 0 without a priori input */
} vol_costs_t;

/* Slice thresholds of one exact-mode ordering, S16.10 */
typedef struct {
  int64_t t[2][VOL_MAX_LEVELS]; /* [axis][j], T_j at j = 1 .. L-1, index 0 unused */
} vol_slice_t;

/* ---------------------------------------------------------------- */
/* Memory image and expected image                                    */
/* ---------------------------------------------------------------- */

void vol_mem_clear(void);                                /* forget every byte; unwritten bytes read 0 */
void vol_mem_wr(uint64_t addr, uint8_t data);            /* write one byte of the memory image */
uint8_t vol_mem_rd(uint64_t addr);                       /* read one byte of the memory image */
void vol_mem_wr_block(uint64_t addr, const uint8_t *data, uint64_t n); /* write n bytes */
void vol_mem_rd_block(uint64_t addr, uint8_t *data, uint64_t n);       /* read n bytes */

void vol_exp_clear(void);                                /* forget every expected byte */
int vol_exp_rd(uint64_t addr);                           /* expected byte 0..255, -1 when not written */
void vol_exp_rd_block(uint64_t addr, int16_t *data, uint64_t n);       /* n expected bytes, -1 where not written */

void vol_expf_clear(void);                               /* forget the float image */
double vol_expf_rd(uint64_t addr);                       /* float LLR of the double path, NaN when not written */
void vol_expf_rd_block(uint64_t addr, double *data, uint64_t n);       /* n float LLRs, NaN where not written */

/* ---------------------------------------------------------------- */
/* Job level                                                          */
/* ---------------------------------------------------------------- */

/* Run one job from register words: writes expected LLRs and status record, returns the status code or VOL_MODEL_UNSUPPORTED */
int vol_model_job(uint32_t job_tag, uint32_t job_shape, uint32_t job_trellis, uint32_t job_size, uint32_t job_scale,
                  uint64_t ch_addr, uint64_t grp_addr, uint64_t y_addr, uint64_t la_addr, uint64_t llr_addr,
                  uint64_t status_addr, uint32_t pivot_floor, uint32_t n0_floor, uint32_t cov_load,
                  uint32_t clip_level, uint32_t clip_shift, uint32_t rd_err_mask);
/* Same job in double precision: writes unsaturated float LLRs into the float image, returns as vol_model_job */
int vol_model_job_float(uint32_t job_tag, uint32_t job_shape, uint32_t job_trellis, uint32_t job_size,
                        uint32_t job_scale, uint64_t ch_addr, uint64_t grp_addr, uint64_t y_addr, uint64_t la_addr,
                        uint64_t llr_addr, uint64_t status_addr, uint32_t pivot_floor, uint32_t n0_floor,
                        uint32_t cov_load, uint32_t clip_level, uint32_t clip_shift, uint32_t rd_err_mask);
int vol_model_last_field(void);                          /* field number of the last MALFORMED job, else 0 */
int vol_model_last_count(int which);                     /* per-job counter of the last job, VOL_COUNT_* */

/* Decode register words into a descriptor (addresses as 64-bit values) */
void vol_decode_job(uint32_t job_tag, uint32_t job_shape, uint32_t job_trellis, uint32_t job_size,
                    uint32_t job_scale, uint64_t ch_addr, uint64_t grp_addr, uint64_t y_addr, uint64_t la_addr,
                    uint64_t llr_addr, uint64_t status_addr, vol_job_t *job);
int vol_check_job(const vol_job_t *job);                 /* failed check with the lowest number, 0 when well formed */

/* ---------------------------------------------------------------- */
/* Arithmetic and constellation                                       */
/* ---------------------------------------------------------------- */

int64_t vol_rnd(int64_t x, int k);                       /* round half up by 2^k, or shift left for k <= 0 */
int64_t vol_sat(int64_t x, int w);                       /* clamp to signed w bits */
int64_t vol_usat(int64_t x, int w);                      /* clamp to unsigned w bits */
int64_t vol_asr(int64_t x, int k);                       /* arithmetic (floor) shift right */
int64_t vol_isq_table(int i);                            /* T[i], i = 128..512 */
void vol_tofloat(uint64_t x, int f, int64_t *mant, int *k); /* x 2^-f ~ mant 2^-14 4^k */
void vol_isq(uint64_t x, int f, int64_t *y, int *k);     /* 1/sqrt(x 2^-f) ~ y 2^(-16-k) */
int vol_levels(int mod);                                 /* PAM levels per axis L */
int vol_bits(int mod);                                   /* bits per symbol q */
int vol_axis_level(int mod, unsigned axis_bits);         /* level index of axis bits (first bit in the MSB) */
unsigned vol_level_bits(int mod, int level);             /* axis bits of a level index */
void vol_map(int mod, unsigned label, int *a_i, int *a_q); /* odd-integer amplitudes of a label (b0 in the MSB) */
int64_t vol_cq(int mod);                                 /* CQ, U0.16 */
int64_t vol_cq2(int mod);                                /* CQ2, U0.16 */
int64_t vol_cqinv(int mod);                              /* CQINV */
int vol_orders(int mode, int nt, int layer[VOL_MAX_ORDERS][VOL_MAX_LAYERS]); /* orderings of a mode, returns count */

/* ---------------------------------------------------------------- */
/* Stages                                                             */
/* ---------------------------------------------------------------- */

/* Align one sample component to the channel exponent, *saturated set on saturation */
int64_t vol_align(int64_t v, int d, int *saturated);
/* Align the samples of one RE, returns 1 when the RE is clipped */
int vol_ingest_re(const vol_cplx_t raw[VOL_MAX_ANT], int nr, int e_y, int e_h, uint32_t clip_level,
                  vol_cplx_t y[VOL_MAX_ANT]);
/* Noise level of a group, returns 1 when clamped */
int vol_n0(const uint16_t diag[VOL_MAX_ANT], int nr, int e_h, int e_r, uint32_t n0_floor, int64_t *mant, int *exp);
/* Group constants from the noise level */
void vol_grp_const(int64_t n0_mant, int n0_exp, int clamped, int mod, int llr_scale, vol_grp_const_t *gc);
/* Whitening matrix w[r][s] (S16.14, s <= r < NR, 0 elsewhere) of a group, off[6] = R01 R02 R03 R12 R13 R23,
   *floored set when a pivot was floored */
void vol_whiten(const uint16_t diag[VOL_MAX_ANT], const vol_cplx_t off[6], int nr, int e_h, int e_r, int64_t n0_mant,
                int n0_exp, int clamped, uint32_t delta, vol_cplx_t w[VOL_MAX_ANT][VOL_MAX_ANT], int *floored);
/* Whitened channel hw[r][l] of one estimate, h[r][l] as read */
void vol_whiten_h(const vol_cplx_t w[VOL_MAX_ANT][VOL_MAX_ANT], const vol_cplx_t h[VOL_MAX_ANT][VOL_MAX_LAYERS],
                  int nr, int nt, vol_cplx_t hw[VOL_MAX_ANT][VOL_MAX_LAYERS]);
/* Whitened samples yw[r] of one RE from the aligned samples */
void vol_whiten_y(const vol_cplx_t w[VOL_MAX_ANT][VOL_MAX_ANT], const vol_cplx_t y[VOL_MAX_ANT], int nr,
                  vol_cplx_t yw[VOL_MAX_ANT]);
/* Scaled channel and loaded Gram matrix of one estimate from its channel entries (whitened in a job) */
void vol_gram(const vol_cplx_t h[VOL_MAX_ANT][VOL_MAX_LAYERS], int nr, int nt, int mod, const vol_grp_const_t *gc,
              vol_gram_t *out);
/* Factors of every ordering, inverse pivots, DFE constants and layer pivots of one estimate */
int vol_chol(const vol_cplx_t g[VOL_MAX_LAYERS][VOL_MAX_LAYERS], int mode, int nt, int mod, const vol_grp_const_t *gc,
             uint32_t pivot_floor, vol_factor_t *out);
/* Matched filter of one RE */
void vol_mf_b(const vol_gram_t *gram, const vol_cplx_t y[VOL_MAX_ANT], int nr, int nt, int n0_exp,
              vol_cplx_t b[VOL_MAX_LAYERS]);
/* Targets, unconstrained estimate and DFE target of one RE for one ordering */
void vol_mf_solve(const vol_order_t *ord, int mode, int nt, int mod, const vol_cplx_t b[VOL_MAX_LAYERS],
                  vol_target_t *out);
/* Cost tables of one RE, la holds NT*q a priori bytes or is NULL */
void vol_costs(int nt, int mod, const vol_grp_const_t *gc, int apriori_en, const int8_t *la, vol_costs_t *out);
/* One lane evaluation, ltab from the depth's diagonal entry, the parent outside the ceiling when keep_parent is 1 */
int64_t vol_lane(int64_t parent, int keep_parent, vol_cplx_t part, vol_cplx_t c, int64_t l_diag, int a_i, int a_q,
                 int64_t cost_i, int64_t cost_q);
/* Slice thresholds of one exact-mode ordering at NT = 2, from winv and the sliced layer's a priori costs */
void vol_slice_thresholds(int mod, const vol_order_t *ord, const vol_costs_t *costs, vol_slice_t *out);
/* Slice thresholds of one axis from prior[L] and winv, T_j in th[j] for j = 1 .. L-1 */
void vol_slice_axis(int mod, int64_t winv_m, int winv_e, const int64_t prior[VOL_MAX_LEVELS],
                    int64_t th[VOL_MAX_LEVELS]);
/* Level index that the slice takes for z, the count of thresholds T_j <= z */
int vol_slice_level(int mod, const int64_t th[VOL_MAX_LEVELS], int64_t z);
/* Exact-mode grid metrics of one ordering (index 16 jI + jQ, unused entries VOL_FINAL_MAX), slice unused at NT = 1 */
void vol_sweep_metrics(int nt, int mod, const vol_order_t *ord, const vol_target_t *tgt, const vol_costs_t *costs,
                       const vol_slice_t *slice, int64_t metric[VOL_GRID]);
/* LLR bytes of one layer from its reference ordering's grid metrics */
void vol_llr_layer(int mod, const int64_t metric[VOL_GRID], int64_t kout, int apriori_en, const int8_t *la_layer,
                   int clipped, int clip_shift, int erased, int8_t *out);
/* LLR bytes of one RE in exact mode, metric[l] from the ordering whose reference is layer l */
void vol_llr_re(int nt, int mod, const int64_t metric[VOL_MAX_LAYERS][VOL_GRID], const vol_grp_const_t *gc,
                int apriori_en, const int8_t *la, int clipped, int clip_shift, const int erased[VOL_MAX_LAYERS],
                int8_t *out);

/* Exact-mode LLRs of one RE in double precision, h[r*4+l] and y[r] in channel units, llr[NT*q] unsaturated */
int vol_float_re(int nt, int nr, int mod, const double *h_re, const double *h_im, const double *y_re,
                 const double *y_im, double n0, int apriori_en, const int8_t *la, int llr_scale, double *llr);

/* ---------------------------------------------------------------- */
/* Trellis search                                                     */
/* ---------------------------------------------------------------- */

/* Inputs of one trellis RE, the layer of each depth from the ordering table of trellis mode */
typedef struct {
  int nt, mod, u, p, purge_en;            /* mod 0..3 = QPSK..256-QAM */
  int64_t l_diag[4][4];                   /* [ordering][depth] l_dd, S14.10 */
  int64_t l_off[4][6][2];                 /* [ordering][l21 l31 l32 l41 l42 l43][I,Q] */
  int64_t c[4][4][2];                     /* [ordering][depth][I,Q], S18.10 */
  int nearest[4][4];                      /* [ordering][depth] label of the nearest symbol */
  int64_t quad[4];                        /* [ordering] quadratic part of the threshold */
  int64_t cost[4][2][16];                 /* [layer][axis][level] */
} vol_trellis_re_in_t;

/* Final metrics and recoveries of one trellis RE */
typedef struct {
  int64_t metric[4][256];                 /* [ordering][16*jI+jQ], unused VOL_FINAL_MAX */
  int recoveries;
} vol_trellis_re_out_t;

/* Trellis search of one RE */
void vol_trellis_re(const vol_trellis_re_in_t *in, vol_trellis_re_out_t *out);
/* Least metric per reference symbol over every vector of each ordering, recoveries 0 */
void vol_trellis_re_exhaustive(const vol_trellis_re_in_t *in, vol_trellis_re_out_t *out);
/* Quadratic part of the purge threshold of ordering t from its own rows, targets and nearest labels */
int64_t vol_trellis_quad(const vol_trellis_re_in_t *in, int t);
/* Label of the level pair with amplitudes (a_i, a_q) */
int vol_trellis_label(int mod, int a_i, int a_q);
/* Trellis inputs of one RE from the factors, the targets of every ordering and the cost tables, quad included */
void vol_trellis_prepare(int nt, int mod, int u, int p, int purge_en, const vol_factor_t *factor,
                         const vol_target_t target[VOL_MAX_ORDERS], const vol_costs_t *costs,
                         vol_trellis_re_in_t *in);
/* While on, trellis jobs take their final metrics from the exhaustive reference and count no recovery */
void vol_model_set_exhaustive(int on);
int vol_model_exhaustive(void);                          /* the setting of vol_model_set_exhaustive */

/* ---------------------------------------------------------------- */
/* Linear mode                                                        */
/* ---------------------------------------------------------------- */

/* Unbiased estimate xt (S6.10) and weight w (U16.4) of one layer from its pivot (U16.8) and sh */
void vol_linear_estimate(int64_t pivot, vol_cplx_t sh, int64_t mcq2, vol_cplx_t *xt, int64_t *w);
/* Per-PAM minima [axis][level] of one layer from xt, w and its a priori costs, unused levels VOL_FINAL_MAX */
void vol_linear_minima(int mod, vol_cplx_t xt, int64_t w, const int64_t prior[2][VOL_MAX_LEVELS],
                       int64_t min[2][VOL_MAX_LEVELS]);
/* LLR bytes of one layer from its per-PAM minima, by the rule of vol_llr_layer */
void vol_llr_minima(int mod, const int64_t min[2][VOL_MAX_LEVELS], int64_t kout, int apriori_en,
                    const int8_t *la_layer, int clipped, int clip_shift, int erased, int8_t *out);
/* Linear-mode LLR bytes of one RE from the factors of every trellis ordering and the matched filter */
void vol_linear_re(int nt, int mod, const vol_factor_t *f, const vol_cplx_t b[VOL_MAX_LAYERS],
                   const vol_grp_const_t *gc, const vol_costs_t *costs, int apriori_en, const int8_t *la,
                   int clipped, int clip_shift, int8_t *out);
/* Unbiased linear MMSE LLRs of one RE in double precision, inputs as vol_float_re, pivot[NT] = 1 + SINR or NULL */
int vol_linear_float_re(int nt, int nr, int mod, const double *h_re, const double *h_im, const double *y_re,
                        const double *y_im, double n0, int apriori_en, const int8_t *la, int llr_scale,
                        double *llr, double *pivot);

#ifdef __cplusplus
}
#endif

#endif
