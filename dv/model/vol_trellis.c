/* Trellis search */

#include <stdlib.h>
#include <string.h>

#include "vol_model.h"

#define TRELLIS_MAX_SLOTS 16
#define TRELLIS_MAX_PATHS (TRELLIS_MAX_SLOTS * 256)

typedef struct {
  int64_t metric;
  int present;
  int label[VOL_MAX_LAYERS];
} trellis_slot_t;

typedef struct {
  int absent;
  int64_t metric;
  int slot;
  int sub_node;
} trellis_path_t;

/* Search shape of one RE */
typedef struct {
  const vol_trellis_re_in_t *in;
  int nt;
  int mod;
  int points;
  int levels;
  int states;
  int sub_nodes;
  int survivors;
  int layer[VOL_MAX_ORDERS][VOL_MAX_LAYERS];
  int a_i[256];
  int a_q[256];
} trellis_job_t;

static int trellis_setup(const vol_trellis_re_in_t *in, trellis_job_t *job)
{
  int orders;
  int x;

  memset(job, 0, sizeof(*job));
  if (in->nt < 1 || in->nt > 4 || in->mod < 0 || in->mod > 3) {
    return 0;
  }
  job->in = in;
  job->nt = in->nt;
  job->mod = in->mod;
  job->points = 1 << vol_bits(in->mod);
  job->levels = vol_levels(in->mod);
  if (in->u < 1 || in->u > job->points || (in->u & (in->u - 1)) != 0 || in->p < 1 || in->u * in->p > 16) {
    return 0;
  }
  job->states = in->u;
  job->sub_nodes = job->points / in->u;
  job->survivors = in->p;
  for (x = 0; x < job->points; x++) {
    vol_map(job->mod, (unsigned)x, &job->a_i[x], &job->a_q[x]);
  }
  orders = vol_orders(VOL_MODE_TRELLIS, in->nt, job->layer);
  return orders;
}

static void trellis_empty(vol_trellis_re_out_t *out)
{
  int t;
  int g;
  for (t = 0; t < VOL_MAX_ORDERS; t++) {
    for (g = 0; g < VOL_GRID; g++) {
      out->metric[t][g] = VOL_FINAL_MAX;
    }
  }
  out->recoveries = 0;
}

/* Shared depths */

/* Number of depths that ordering t shares with its partner, with the first ordering of the pair in *first */
static int trellis_shared(int nt, int t, int *first, int *partner)
{
  *first = t;
  *partner = t;
  if (nt == 3 && t < 2) {
    *first = 0;
    *partner = 1 - t;
    return 1;
  }
  if (nt == 4) {
    *first = t & 2;
    *partner = t ^ 1;
    return 2;
  }
  return 0;
}

/* Ordering whose row and target a step of ordering t takes at depth d */
static int trellis_source(int nt, int t, int d)
{
  int first;
  int partner;
  int shared = trellis_shared(nt, t, &first, &partner);
  return d < shared ? first : t;
}

/* Lane arithmetic */

static void trellis_levels(const trellis_job_t *job, int label, int *a_i, int *a_q, int *j_i, int *j_q)
{
  label &= job->points - 1;
  *a_i = job->a_i[label];
  *a_q = job->a_q[label];
  *j_i = (*a_i + job->levels - 1) / 2;
  *j_q = (*a_q + job->levels - 1) / 2;
}

/* Partial sum of depth d over the symbols of the depths above it, from ordering src's row */
static vol_cplx_t trellis_part(const trellis_job_t *job, int src, int d, const int *label)
{
  vol_cplx_t part = {0, 0};
  int j;

  for (j = 0; j < d; j++) {
    const int64_t *l = job->in->l_off[src][d * (d - 1) / 2 + j];
    int a_i;
    int a_q;
    int j_i;
    int j_q;
    trellis_levels(job, label[j], &a_i, &a_q, &j_i, &j_q);
    part.re += l[0] * a_i - l[1] * a_q;
    part.im += l[0] * a_q + l[1] * a_i;
  }
  part.re = vol_sat(part.re, 29);
  part.im = vol_sat(part.im, 29);
  return part;
}

/* Lane metric of a path of ordering t extended by label[d] at depth d, before any ceiling */
static int64_t trellis_extend(const trellis_job_t *job, int t, int d, int64_t parent, const int *label)
{
  const vol_trellis_re_in_t *in = job->in;
  int src = trellis_source(job->nt, t, d);
  int layer = job->layer[t][d];
  vol_cplx_t part = trellis_part(job, src, d, label);
  vol_cplx_t c;
  int a_i;
  int a_q;
  int j_i;
  int j_q;

  c.re = in->c[src][d][0];
  c.im = in->c[src][d][1];
  trellis_levels(job, label[d], &a_i, &a_q, &j_i, &j_q);
  return vol_lane(parent, 0, part, c, in->l_diag[src][d], a_i, a_q, in->cost[layer][0][j_i],
                  in->cost[layer][1][j_q]);
}

/* Thresholds */

int64_t vol_trellis_quad(const vol_trellis_re_in_t *in, int t)
{
  trellis_job_t job;
  int64_t sum = 0;
  int d;

  if (!trellis_setup(in, &job) || t < 0 || t >= VOL_MAX_ORDERS) {
    return 0;
  }
  for (d = 0; d < job.nt; d++) {
    vol_cplx_t part = trellis_part(&job, t, d, in->nearest[t]);
    int a_i;
    int a_q;
    int j_i;
    int j_q;
    int64_t r_i;
    int64_t r_q;
    int64_t e_i;
    int64_t e_q;

    trellis_levels(&job, in->nearest[t][d], &a_i, &a_q, &j_i, &j_q);
    r_i = in->l_diag[t][d] * a_i + part.re - in->c[t][d][0];
    r_q = in->l_diag[t][d] * a_q + part.im - in->c[t][d][1];
    e_i = vol_sat(vol_rnd(r_i, 4), 15);
    e_q = vol_sat(vol_rnd(r_q, 4), 15);
    sum += vol_usat(vol_rnd(e_i * e_i + e_q * e_q, 8), 20);
  }
  return vol_usat(sum, 20);
}

static int64_t trellis_threshold(const trellis_job_t *job, int t)
{
  const vol_trellis_re_in_t *in = job->in;
  int64_t sum = in->quad[t];
  int d;

  for (d = 0; d < job->nt; d++) {
    int layer = job->layer[t][d];
    int a_i;
    int a_q;
    int j_i;
    int j_q;
    trellis_levels(job, in->nearest[t][d], &a_i, &a_q, &j_i, &j_q);
    sum += in->cost[layer][0][j_i] + in->cost[layer][1][j_q];
  }
  return vol_usat(sum, 20);
}

/* Threshold of the step of ordering t at depth d, the larger of the pair at a shared depth */
static int64_t trellis_step_threshold(const trellis_job_t *job, int t, int d)
{
  int first;
  int partner;
  int shared = trellis_shared(job->nt, t, &first, &partner);
  int64_t own = trellis_threshold(job, t);
  int64_t other;

  if (d >= shared) {
    return own;
  }
  other = trellis_threshold(job, partner);
  return other > own ? other : own;
}

/* Search */

static int trellis_rank(const void *x, const void *y)
{
  const trellis_path_t *a = (const trellis_path_t *)x;
  const trellis_path_t *b = (const trellis_path_t *)y;

  if (a->absent != b->absent) {
    return a->absent - b->absent;
  }
  if (a->metric != b->metric) {
    return a->metric < b->metric ? -1 : 1;
  }
  if (a->slot != b->slot) {
    return a->slot - b->slot;
  }
  return a->sub_node - b->sub_node;
}

/* Keep the best paths of every state, returns the slot count of the next depth */
static int trellis_select(const trellis_job_t *job, int t, int d, int purge_en, const trellis_slot_t *slots, int count,
                          trellis_slot_t *next)
{
  static trellis_path_t paths[TRELLIS_MAX_PATHS];
  int64_t threshold = trellis_step_threshold(job, t, d);
  int per_state = count * job->sub_nodes;
  int keep = job->survivors < per_state ? job->survivors : per_state;
  int s;

  for (s = 0; s < job->states; s++) {
    int n = 0;
    int k;
    int v;
    int rank;

    /* Extend every slot by every symbol of the state, saturating the metrics of the next slots */
    for (k = 0; k < count; k++) {
      for (v = 0; v < job->sub_nodes; v++) {
        int label[VOL_MAX_LAYERS];
        memcpy(label, slots[k].label, sizeof(label));
        label[d] = s * job->sub_nodes + v;
        paths[n].absent = !slots[k].present;
        paths[n].metric = vol_usat(trellis_extend(job, t, d, slots[k].metric, label), 20);
        paths[n].slot = k;
        paths[n].sub_node = v;
        n++;
      }
    }

    /* Rank them and keep the best */
    qsort(paths, (size_t)n, sizeof(paths[0]), trellis_rank);
    for (rank = 0; rank < keep; rank++) {
      const trellis_path_t *p = &paths[rank];
      trellis_slot_t *slot = &next[s * keep + rank];
      int purged = purge_en && rank >= 1 && p->metric > threshold;

      memcpy(slot->label, slots[p->slot].label, sizeof(slot->label));
      slot->label[d] = s * job->sub_nodes + p->sub_node;
      slot->metric = p->metric;
      slot->present = !p->absent && !purged;
    }
  }
  return job->states * keep;
}

/* Least metric of every symbol at the last depth, returns the recoveries */
static int trellis_last(const trellis_job_t *job, int t, int purge_en, const trellis_slot_t *slots, int count,
                        int64_t metric[VOL_GRID])
{
  int64_t least[256];
  int64_t threshold = trellis_threshold(job, t);
  int d = job->nt - 1;
  int recoveries = 0;
  int x;
  int k;
  int s;

  for (x = 0; x < job->points; x++) {
    int a_i;
    int a_q;
    int j_i;
    int j_q;

    least[x] = VOL_FINAL_MAX;
    for (k = 0; k < count; k++) {
      int label[VOL_MAX_LAYERS];
      int64_t m;
      if (!slots[k].present) {
        continue;
      }
      memcpy(label, slots[k].label, sizeof(label));
      label[d] = x;
      m = trellis_extend(job, t, d, slots[k].metric, label);
      if (m < least[x]) {
        least[x] = m;
      }
    }
    trellis_levels(job, x, &a_i, &a_q, &j_i, &j_q);
    metric[16 * j_i + j_q] = least[x];
  }

  /* Count the symbols whose saturated metric is above the threshold, less the best of a state with all above */
  if (purge_en) {
    for (s = 0; s < job->states; s++) {
      int above = 0;
      for (x = s * job->sub_nodes; x < (s + 1) * job->sub_nodes; x++) {
        above += vol_usat(least[x], 20) > threshold;
      }
      recoveries += above == job->sub_nodes ? above - 1 : above;
    }
  }
  return recoveries;
}

void vol_trellis_re(const vol_trellis_re_in_t *in, vol_trellis_re_out_t *out)
{
  trellis_job_t job;
  int orders;
  int t;

  trellis_empty(out);
  orders = trellis_setup(in, &job);
  for (t = 0; t < orders; t++) {
    trellis_slot_t slots[2][TRELLIS_MAX_SLOTS];
    int count = 1;
    int cur = 0;
    int d;

    /* Start from the root slot */
    memset(slots, 0, sizeof(slots));
    slots[0][0].present = 1;

    for (d = 0; d < job.nt - 1; d++) {
      count = trellis_select(&job, t, d, in->purge_en, slots[cur], count, slots[1 - cur]);
      cur = 1 - cur;
    }
    out->recoveries += trellis_last(&job, t, in->purge_en, slots[cur], count, out->metric[t]);
  }
}

/* Exhaustive reference */

static void trellis_every(const trellis_job_t *job, int t, int d, int64_t parent, int *label, int64_t *least)
{
  int x;

  for (x = 0; x < job->points; x++) {
    int64_t m;
    label[d] = x;
    m = trellis_extend(job, t, d, parent, label);
    if (d == job->nt - 1) {
      if (m < least[x]) {
        least[x] = m;
      }
    } else {
      trellis_every(job, t, d + 1, vol_usat(m, 20), label, least);
    }
  }
}

void vol_trellis_re_exhaustive(const vol_trellis_re_in_t *in, vol_trellis_re_out_t *out)
{
  trellis_job_t job;
  int orders;
  int t;

  trellis_empty(out);
  orders = trellis_setup(in, &job);
  for (t = 0; t < orders; t++) {
    int64_t least[256];
    int label[VOL_MAX_LAYERS] = {0, 0, 0, 0};
    int x;

    for (x = 0; x < job.points; x++) {
      least[x] = VOL_FINAL_MAX;
    }
    trellis_every(&job, t, 0, 0, label, least);
    for (x = 0; x < job.points; x++) {
      int a_i;
      int a_q;
      int j_i;
      int j_q;
      trellis_levels(&job, x, &a_i, &a_q, &j_i, &j_q);
      out->metric[t][16 * j_i + j_q] = least[x];
    }
  }
}

/* Job level */

static int exhaustive_jobs;

void vol_model_set_exhaustive(int on)
{
  exhaustive_jobs = on != 0;
}

int vol_model_exhaustive(void)
{
  return exhaustive_jobs;
}

int vol_trellis_label(int mod, int a_i, int a_q)
{
  int levels = vol_levels(mod);
  int q = vol_bits(mod);
  int n = q / 2;
  unsigned bits_i = vol_level_bits(mod, (a_i + levels - 1) / 2);
  unsigned bits_q = vol_level_bits(mod, (a_q + levels - 1) / 2);
  int label = 0;
  int i;

  /* Interleave the axes, b0 (I) in the top bit */
  for (i = 0; i < n; i++) {
    label = (label << 1) | (int)((bits_i >> (n - 1 - i)) & 1);
    label = (label << 1) | (int)((bits_q >> (n - 1 - i)) & 1);
  }
  return label;
}

void vol_trellis_prepare(int nt, int mod, int u, int p, int purge_en, const vol_factor_t *factor,
                         const vol_target_t target[VOL_MAX_ORDERS], const vol_costs_t *costs,
                         vol_trellis_re_in_t *in)
{
  int layer[VOL_MAX_ORDERS][VOL_MAX_LAYERS];
  int orders = vol_orders(VOL_MODE_TRELLIS, nt, layer);
  int t;
  int d;
  int j;

  memset(in, 0, sizeof(*in));
  in->nt = nt;
  in->mod = mod;
  in->u = u;
  in->p = p;
  in->purge_en = purge_en;
  memcpy(in->cost, costs->cost, sizeof(in->cost));

  /* Copy every ordering's rows, targets and nearest symbols */
  for (t = 0; t < orders; t++) {
    const vol_order_t *o = &factor->ord[t];
    for (d = 0; d < nt; d++) {
      in->l_diag[t][d] = o->l[d][d].re;
      for (j = 0; j < d; j++) {
        in->l_off[t][d * (d - 1) / 2 + j][0] = o->l[d][j].re;
        in->l_off[t][d * (d - 1) / 2 + j][1] = o->l[d][j].im;
      }
      in->c[t][d][0] = target[t].c[d].re;
      in->c[t][d][1] = target[t].c[d].im;
      in->nearest[t][d] = vol_trellis_label(mod, target[t].ah_i[d], target[t].ah_q[d]);
    }
  }

  /* Form the quadratic part of every threshold */
  for (t = 0; t < orders; t++) {
    in->quad[t] = vol_trellis_quad(in, t);
  }
}
