/* Model-internal memory access */

#ifndef VOL_MEMORY_H
#define VOL_MEMORY_H

#include "vol_model.h"

void vol_exp_wr(uint64_t addr, uint8_t data);
void vol_expf_wr(uint64_t addr, double value);
int64_t vol_mem_s16(uint64_t addr);
int64_t vol_mem_u16(uint64_t addr);
vol_cplx_t vol_mem_cplx(uint64_t addr);

/* Job walk shared by the fixed-point and double paths */
typedef struct {
  int groups;
  int q;
  int entry_bytes;
} vol_shape_t;

void vol_job_shape(const vol_job_t *job, vol_shape_t *shape);
int vol_group_sc(const vol_job_t *job, int group);
uint64_t vol_ch_addr(const vol_job_t *job, const vol_shape_t *shape, int est, int r, int l);
uint64_t vol_y_addr(const vol_job_t *job, int sym, int sc, int r);
uint64_t vol_llr_offset(const vol_job_t *job, const vol_shape_t *shape, int sym, int sc);
void vol_group_exp(const vol_job_t *job, int group, int *e_h, int *e_r, int e_y[14]);

#endif
