// Matched-filter definitions

package vol_mf_pkg;

  import vol_pkg::*;

  // Substituted orderings are tagged for the factor stores, and every RE
  // takes a result slot
  localparam int unsigned MfThrStoreDepth = 64;
  localparam int unsigned MfTagW = $clog2(MfThrStoreDepth);
  localparam int unsigned MfResultSlotW = $clog2(MfSlots);
  localparam int unsigned MfOffW = MaxLayers * (MaxLayers - 1) / 2;

  // Working set of one ordering, indexed by virtual depth (the last depth is always index 3)
  typedef struct packed {
    logic last;
    logic linear;
    logic [OrderW-1:0] order;
    logic [2:0] nt;
    vol_mod_e modulation;
    logic dfe_en;
    logic [MfTagW-1:0] tag;
    logic [MfResultSlotW-1:0] slot;
    logic [MaxLayers-1:0][1:0][BW-1:0] b;
    logic [MfOffW-1:0][1:0][LW-1:0] l;
    logic [MaxLayers-1:0][IsqW-1:0] im;
    logic [MaxLayers-1:0][IsqExpW-1:0] ie;
    logic [KappaW-1:0] kappa;
    logic [MaxLayers-1:0][1:0][CW-1:0] c;
    logic [MaxLayers-1:0][1:0][ShatW-1:0] sh;
    logic [1:0][ZW-1:0] z0;
  } vol_mf_work_t;

  // Factor fields that substitution and the linear gains use
  typedef struct packed {
    logic [MaxLayers-1:0][LW-1:0] l_diag;
    logic [MfOffW-1:0][1:0][LW-1:0] l_off;
    logic [MaxLayers-1:0][IsqW-1:0] inv_m;
    logic [MaxLayers-1:0][IsqExpW-1:0] inv_e;
    logic [KappaW-1:0] kappa;
  } vol_mf_fac_t;

  // Factors of one RE, held until its orderings are issued
  typedef struct packed {
    vol_mf_fac_t [MaxOrders-1:0] fac;
    logic [MaxLayers-1:0][PivotW-1:0] pivot;
    logic [MaxLayers-1:0] erase;
    logic [Mcq2W-1:0] mcq2;
  } vol_mf_factors_t;

  // Offset of l(row, col) in the packed lower triangle, depths counted from 0
  function automatic int unsigned off_index(int unsigned row, int unsigned col);
    return row * (row - 1) / 2 + col;
  endfunction

endpackage
