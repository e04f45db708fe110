/* Reference values of the channel preparation path for tb_chol */

#include <string.h>

#include "../../model/vol_model.h"

/* Some simulators compile C sources as C++ */
#ifdef __cplusplus
extern "C" {
#endif

static vol_grp_const_t group;
static vol_cplx_t raw[VOL_MAX_ANT][VOL_MAX_LAYERS];
static vol_gram_t gram;
static vol_factor_t factor;

/* Group constants from the noise level */
void tbc_group(int n0_mant, int n0_exp, int mod, int llr_scale)
{
  vol_grp_const(n0_mant, n0_exp, 0, mod, llr_scale, &group);
}

long long tbc_const(int which)
{
  switch (which) {
  case 0:
    return group.mcq2;
  case 1:
    return group.kin;
  case 2:
    return group.kout;
  default:
    return group.load;
  }
}

/* One channel coefficient of the next estimate */
void tbc_h(int r, int l, int re, int im)
{
  raw[r][l].re = re;
  raw[r][l].im = im;
}

/* Gram matrix and factors of the estimate set by tbc_h */
int tbc_estimate(int nt, int nr, int mode, int mod, int pivot_floor)
{
  vol_gram(raw, nr, nt, mod, &group, &gram);
  memset(raw, 0, sizeof(raw));
  return vol_chol(gram.g, mode, nt, mod, &group, (uint32_t)pivot_floor, &factor);
}

long long tbc_hs(int r, int l, int part)
{
  return part ? gram.hs[r][l].im : gram.hs[r][l].re;
}

long long tbc_g(int k, int l, int part)
{
  return part ? gram.g[k][l].im : gram.g[k][l].re;
}

long long tbc_l(int t, int row, int col, int part)
{
  return part ? factor.ord[t].l[row][col].im : factor.ord[t].l[row][col].re;
}

long long tbc_inv(int t, int row, int which)
{
  return which ? factor.ord[t].ie[row] : factor.ord[t].im[row];
}

long long tbc_dfe(int t, int which)
{
  switch (which) {
  case 0:
    return factor.ord[t].kappa;
  case 1:
    return factor.ord[t].dfe.re;
  default:
    return factor.ord[t].dfe.im;
  }
}

long long tbc_pivot(int k, int which)
{
  switch (which) {
  case 0:
    return factor.pivot[k];
  case 1:
    return factor.erased[k];
  case 2:
    return factor.nerased;
  default:
    return factor.least_pivot;
  }
}

/* Inverse square root of the model, for the sweep of its input range */
long long tbc_isq(long long x, int f, int which)
{
  int64_t y;
  int k;
  vol_isq((uint64_t)x, f, &y, &k);
  return which ? k : y;
}

/* Reciprocal weight of the sliced layer */
long long tbc_winv(int t, int which)
{
  return which ? factor.ord[t].winv_e : factor.ord[t].winv_m;
}

#ifdef __cplusplus
}
#endif
