// Substitution and unconstrained estimate

module vol_mf
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic re_valid_i,
    output logic re_ready_o,
    input vol_re_mf_t re_i,
    output logic re_valid_o,
    input logic re_ready_i,
    output vol_re_sol_t re_o
);

endmodule
