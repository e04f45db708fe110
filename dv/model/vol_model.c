/* Volery-MIMO job model */

#include <string.h>

#include "vol_memory.h"

static int last_field;
static int64_t last_count[7];

/* Descriptor */

void vol_decode_job(uint32_t job_tag, uint32_t job_shape, uint32_t job_trellis, uint32_t job_size,
                    uint32_t job_scale, uint64_t ch_addr, uint64_t grp_addr, uint64_t y_addr, uint64_t la_addr,
                    uint64_t llr_addr, uint64_t status_addr, vol_job_t *job)
{
  const uint32_t shape_used = 0x7u | (0x7u << 4) | (0x3u << 8) | (0x3u << 12) | (0x3u << 16) | (1u << 20) | (1u << 21);
  const uint32_t trellis_used = 0x1Fu | (0x1Fu << 8);
  const uint32_t size_used = 0xFFFu | (0xFu << 16);

  memset(job, 0, sizeof(*job));
  job->tag = job_tag & 0xFFFF;
  job->nt = job_shape & 7;
  job->nr = (job_shape >> 4) & 7;
  job->mod = (job_shape >> 8) & 3;
  job->mode = (job_shape >> 12) & 3;
  job->density = (job_shape >> 16) & 3;
  job->apriori_en = (job_shape >> 20) & 1;
  job->purge_en = (job_shape >> 21) & 1;
  job->u = job_trellis & 0x1F;
  job->p = (job_trellis >> 8) & 0x1F;
  job->nsc = job_size & 0xFFF;
  job->nsym = (job_size >> 16) & 0xF;
  job->llr_scale = job_scale & 0xFF;
  job->reserved = (job_tag >> 16) != 0 || (job_shape & ~shape_used) != 0 || (job_trellis & ~trellis_used) != 0 ||
                  (job_size & ~size_used) != 0 || (job_scale >> 8) != 0;
  job->ch_addr = ch_addr;
  job->grp_addr = grp_addr;
  job->y_addr = y_addr;
  job->la_addr = la_addr;
  job->llr_addr = llr_addr;
  job->status_addr = status_addr;
}

int vol_check_job(const vol_job_t *job)
{
  int points = 4 << (2 * job->mod);
  int trellis = job->mode == VOL_MODE_TRELLIS;

  if (job->nt < 1 || job->nt > 4) {
    return 1;
  }
  if (job->nr < 2 || job->nr > 4) {
    return 2;
  }
  if (job->mode == 3) {
    return 3;
  }
  if (job->density == 3) {
    return 4;
  }
  if (trellis && (job->u == 0 || (job->u & (job->u - 1)) != 0 || job->u > points)) {
    return 5;
  }
  if (trellis && (job->p == 0 || job->u * job->p > 16)) {
    return 6;
  }
  if (job->nsc == 0 || job->nsc > 3276 || job->nsc % 12 != 0) {
    return 7;
  }
  if (job->nsym < 1 || job->nsym > 14) {
    return 8;
  }
  if (job->llr_scale == 0) {
    return 9;
  }
  if (job->ch_addr & 31) {
    return 10;
  }
  if (job->grp_addr & 31) {
    return 11;
  }
  if (job->y_addr & 31) {
    return 12;
  }
  if (job->apriori_en && (job->la_addr & 31)) {
    return 13;
  }
  if (job->llr_addr & 31) {
    return 14;
  }
  if (job->status_addr & 31) {
    return 15;
  }
  if (job->reserved) {
    return 16;
  }
  if (job->nt > job->nr) {
    return 17;
  }
  if (job->mode == VOL_MODE_EXACT && job->nt > 2) {
    return 18;
  }
  return 0;
}

/* Job walk */

void vol_job_shape(const vol_job_t *job, vol_shape_t *shape)
{
  shape->groups = (job->nsc + VOL_GROUP_SC - 1) / VOL_GROUP_SC;
  shape->q = vol_bits(job->mod);
  shape->entry_bytes = job->nr * job->nt <= 8 ? 32 : 64;
}

int vol_group_sc(const vol_job_t *job, int group)
{
  int rest = job->nsc - group * VOL_GROUP_SC;
  return rest < VOL_GROUP_SC ? rest : VOL_GROUP_SC;
}

uint64_t vol_ch_addr(const vol_job_t *job, const vol_shape_t *shape, int est, int r, int l)
{
  return job->ch_addr + (uint64_t)est * shape->entry_bytes + (uint64_t)(l * job->nr + r) * 4;
}

uint64_t vol_y_addr(const vol_job_t *job, int sym, int sc, int r)
{
  return job->y_addr + (((uint64_t)sym * job->nsc + sc) * job->nr + r) * 4;
}

uint64_t vol_llr_offset(const vol_job_t *job, const vol_shape_t *shape, int sym, int sc)
{
  return ((uint64_t)sym * job->nsc + sc) * job->nt * shape->q;
}

void vol_group_exp(const vol_job_t *job, int group, int *e_h, int *e_r, int e_y[14])
{
  uint64_t base = job->grp_addr + (uint64_t)group * 64;
  uint8_t b = vol_mem_rd(base + 32);
  int s;

  *e_h = b & 15;
  *e_r = b >> 4;
  for (s = 0; s < 14; s++) {
    uint8_t y = vol_mem_rd(base + 33 + s / 2);
    e_y[s] = (s & 1) ? y >> 4 : y & 15;
  }
}

/* Status record */

static void put16(uint8_t *rec, int at, int64_t v)
{
  rec[at] = (uint8_t)(v & 0xFF);
  rec[at + 1] = (uint8_t)((v >> 8) & 0xFF);
}

static void put32(uint8_t *rec, int at, int64_t v)
{
  put16(rec, at, v & 0xFFFF);
  put16(rec, at + 2, (v >> 16) & 0xFFFF);
}

static void write_status(const vol_job_t *job, int code, int field)
{
  uint8_t rec[32];
  int64_t events = 0;
  int i;

  if (job->status_addr & 31) {
    return;
  }
  memset(rec, 0, sizeof(rec));
  for (i = 0; i < 5; i++) {
    if (last_count[i]) {
      events |= 1 << i;
    }
  }
  if (last_count[VOL_COUNT_WHITEN]) {
    events |= 1 << 6;
  }
  put16(rec, 0, job->tag);
  rec[2] = (uint8_t)code;
  rec[3] = (uint8_t)field;
  put16(rec, 4, events);
  put16(rec, VOL_REC_CLIPS, last_count[VOL_COUNT_CLIPS]);
  put16(rec, VOL_REC_CLAMPS, last_count[VOL_COUNT_CLAMPS]);
  put16(rec, VOL_REC_FLOORS, last_count[VOL_COUNT_FLOORS]);
  put16(rec, VOL_REC_WHITEN, last_count[VOL_COUNT_WHITEN]);
  put32(rec, VOL_REC_ERASURES, last_count[VOL_COUNT_ERASURES]);
  put32(rec, VOL_REC_WORST_PIVOT, last_count[VOL_COUNT_WORST_PIVOT]);
  put32(rec, VOL_REC_RECOVERIES, last_count[VOL_COUNT_RECOVERIES]);

  /* Leave the cycle count out, because it comes from the design's schedule */
  for (i = 0; i < 32; i++) {
    if (i < VOL_REC_CYCLES || i >= VOL_REC_CYCLES + 4) {
      vol_exp_wr(job->status_addr + i, rec[i]);
    }
  }
}

static void count(int which, int64_t n)
{
  int64_t limit = (which == VOL_COUNT_ERASURES || which == VOL_COUNT_RECOVERIES) ? 0xFFFFFFFFLL : 0xFFFF;

  last_count[which] += n;
  if (last_count[which] > limit) {
    last_count[which] = limit;
  }
}

static void reset_counts(void)
{
  memset(last_count, 0, sizeof(last_count));
  last_count[VOL_COUNT_WORST_PIVOT] = 0xFFFFFF;
  last_field = 0;
}

/* Trellis RE, returns the recoveries */
static int trellis_re(const vol_job_t *job, const vol_factor_t *f, const vol_cplx_t b[VOL_MAX_LAYERS],
                      const vol_costs_t *costs, int64_t metric[VOL_MAX_LAYERS][VOL_GRID])
{
  vol_target_t tgt[VOL_MAX_ORDERS];
  vol_trellis_re_in_t in;
  vol_trellis_re_out_t out;
  int t;

  memset(tgt, 0, sizeof(tgt));
  for (t = 0; t < f->norders; t++) {
    vol_mf_solve(&f->ord[t], job->mode, job->nt, job->mod, b, &tgt[t]);
  }
  vol_trellis_prepare(job->nt, job->mod, job->u, job->p, job->purge_en, f, tgt, costs, &in);
  if (vol_model_exhaustive()) {
    vol_trellis_re_exhaustive(&in, &out);
  } else {
    vol_trellis_re(&in, &out);
  }

  /* File each ordering's metrics under its reference layer, the one at its last depth */
  for (t = 0; t < f->norders; t++) {
    memcpy(metric[f->ord[t].layer[job->nt - 1]], out.metric[t], sizeof(out.metric[t]));
  }
  return out.recoveries;
}

/* Per-job entry point */

int vol_model_job(uint32_t job_tag, uint32_t job_shape, uint32_t job_trellis, uint32_t job_size, uint32_t job_scale,
                  uint64_t ch_addr, uint64_t grp_addr, uint64_t y_addr, uint64_t la_addr, uint64_t llr_addr,
                  uint64_t status_addr, uint32_t pivot_floor, uint32_t n0_floor, uint32_t cov_load,
                  uint32_t clip_level, uint32_t clip_shift, uint32_t rd_err_mask)
{
  static vol_factor_t factor[VOL_GROUP_SC];
  static vol_gram_t gram[VOL_GROUP_SC];
  vol_job_t job;
  vol_shape_t shape;
  int field;
  int group;

  (void)rd_err_mask;
  reset_counts();
  vol_decode_job(job_tag, job_shape, job_trellis, job_size, job_scale, ch_addr, grp_addr, y_addr, la_addr, llr_addr,
                 status_addr, &job);

  /* Check the descriptor */
  field = vol_check_job(&job);
  if (field) {
    last_field = field;
    write_status(&job, VOL_STATUS_MALFORMED, field);
    return VOL_STATUS_MALFORMED;
  }
  vol_job_shape(&job, &shape);
  clip_shift &= 7;
  for (group = 0; group < shape.groups; group++) {
    uint16_t diag[VOL_MAX_ANT];
    vol_cplx_t off[6];
    vol_cplx_t w[VOL_MAX_ANT][VOL_MAX_ANT];
    vol_grp_const_t gc;
    int e_h;
    int e_r;
    int e_y[14];
    int first_sc = group * VOL_GROUP_SC;
    int group_sc = vol_group_sc(&job, group);
    int first_est = first_sc >> job.density;
    int ests = group_sc >> job.density;
    int clamped;
    int floored;
    int64_t mant;
    int exp;
    int est;
    int sym;
    int sc;
    int r;
    int l;
    int i;

    /* Read the group record */
    for (r = 0; r < VOL_MAX_ANT; r++) {
      diag[r] = (uint16_t)vol_mem_u16(job.grp_addr + (uint64_t)group * 64 + 2 * r);
    }
    for (i = 0; i < 6; i++) {
      off[i] = vol_mem_cplx(job.grp_addr + (uint64_t)group * 64 + 8 + 4 * i);
    }
    vol_group_exp(&job, group, &e_h, &e_r, e_y);

    /* Set the noise level and group constants */
    clamped = vol_n0(diag, job.nr, e_h, e_r, n0_floor, &mant, &exp);
    vol_grp_const(mant, exp, clamped, job.mod, job.llr_scale, &gc);
    count(VOL_COUNT_CLAMPS, clamped);

    /* Form the whitening matrix */
    vol_whiten(diag, off, job.nr, e_h, e_r, mant, exp, clamped, cov_load, w, &floored);
    count(VOL_COUNT_WHITEN, floored);

    /* Prepare every estimate of the group */
    for (est = 0; est < ests; est++) {
      vol_cplx_t h[VOL_MAX_ANT][VOL_MAX_LAYERS];
      vol_cplx_t hw[VOL_MAX_ANT][VOL_MAX_LAYERS];
      memset(h, 0, sizeof(h));
      for (r = 0; r < job.nr; r++) {
        for (l = 0; l < job.nt; l++) {
          h[r][l] = vol_mem_cplx(vol_ch_addr(&job, &shape, first_est + est, r, l));
        }
      }
      vol_whiten_h(w, h, job.nr, job.nt, hw);
      vol_gram(hw, job.nr, job.nt, job.mod, &gc, &gram[est]);
      vol_chol(gram[est].g, job.mode, job.nt, job.mod, &gc, pivot_floor, &factor[est]);
      count(VOL_COUNT_FLOORS, factor[est].nerased);
      if (factor[est].least_pivot < last_count[VOL_COUNT_WORST_PIVOT]) {
        last_count[VOL_COUNT_WORST_PIVOT] = factor[est].least_pivot;
      }
    }

    /* Detect every RE of the group */
    for (sym = 0; sym < job.nsym; sym++) {
      for (sc = first_sc; sc < first_sc + group_sc; sc++) {
        int est_local = (sc >> job.density) - first_est;
        const vol_factor_t *f = &factor[est_local];
        vol_cplx_t raw[VOL_MAX_ANT];
        vol_cplx_t y[VOL_MAX_ANT];
        vol_cplx_t yw[VOL_MAX_ANT];
        vol_cplx_t b[VOL_MAX_LAYERS];
        int64_t metric[VOL_MAX_LAYERS][VOL_GRID];
        int8_t la[32];
        int8_t out[32];
        vol_costs_t costs;
        uint64_t offset = vol_llr_offset(&job, &shape, sym, sc);
        int n = job.nt * shape.q;
        int clipped;
        int t;

        memset(raw, 0, sizeof(raw));
        for (r = 0; r < job.nr; r++) {
          raw[r] = vol_mem_cplx(vol_y_addr(&job, sym, sc, r));
        }
        clipped = vol_ingest_re(raw, job.nr, e_y[sym], e_h, clip_level, y);
        count(VOL_COUNT_CLIPS, clipped);

        memset(la, 0, sizeof(la));
        if (job.apriori_en) {
          for (i = 0; i < n; i++) {
            la[i] = (int8_t)vol_mem_rd(job.la_addr + offset + i);
          }
        }

        vol_whiten_y(w, y, job.nr, yw);
        vol_mf_b(&gram[est_local], yw, job.nr, job.nt, gc.n0_exp, b);
        vol_costs(job.nt, job.mod, &gc, job.apriori_en, la, &costs);
        if (job.mode == VOL_MODE_TRELLIS) {
          count(VOL_COUNT_RECOVERIES, trellis_re(&job, f, b, &costs, metric));
        }
        for (t = 0; t < f->norders && job.mode == VOL_MODE_EXACT; t++) {
          vol_target_t tgt;
          vol_slice_t slice;
          memset(&slice, 0, sizeof(slice));
          if (job.nt == 2) {
            vol_slice_thresholds(job.mod, &f->ord[t], &costs, &slice);
          }
          vol_mf_solve(&f->ord[t], job.mode, job.nt, job.mod, b, &tgt);
          vol_sweep_metrics(job.nt, job.mod, &f->ord[t], &tgt, &costs, &slice, metric[f->ord[t].layer[0]]);
        }
        if (job.mode == VOL_MODE_LINEAR) {
          vol_linear_re(job.nt, job.mod, f, b, &gc, &costs, job.apriori_en, la, clipped, (int)clip_shift, out);
        } else {
          vol_llr_re(job.nt, job.mod, (const int64_t(*)[VOL_GRID])metric, &gc, job.apriori_en, la, clipped,
                     (int)clip_shift, f->erased, out);
        }
        count(VOL_COUNT_ERASURES, f->nerased);

        for (i = 0; i < n; i++) {
          vol_exp_wr(job.llr_addr + offset + i, (uint8_t)out[i]);
        }
      }
    }
  }

  write_status(&job, VOL_STATUS_OK, 0);
  return VOL_STATUS_OK;
}

int vol_model_last_field(void)
{
  return last_field;
}

int vol_model_last_count(int which)
{
  if (which < 0 || which > 6) {
    return 0;
  }
  return (int)last_count[which];
}
