// Gram matrix and matched filter

module vol_gram
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic hdr_valid_i,
    output logic hdr_ready_o,
    input vol_grp_hdr_t hdr_i,
    input logic est_valid_i,
    output logic est_ready_o,
    input vol_est_raw_t est_i,
    output logic hdr_valid_o,
    input logic hdr_ready_i,
    output vol_grp_hdr_t hdr_o,
    output logic gram_valid_o,
    input logic gram_ready_i,
    output vol_gram_t gram_o,
    input logic re_valid_i,
    output logic re_ready_o,
    input vol_re_est_t re_i,
    output logic re_valid_o,
    input logic re_ready_i,
    output vol_re_mf_t re_o
);

endmodule
