/* Reference model in one file */

/* Include every source so that a simulator that takes one C file gets the whole model */
#include "vol_fixed.c"
#include "vol_stages.c"
#include "vol_trellis.c"
#include "vol_linear.c"
#include "vol_memory.c"
#include "vol_model.c"
#include "vol_float.c"
#include "vol_model_dpi.c"
