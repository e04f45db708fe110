// Ordered Cholesky factors

module vol_chol
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic hdr_valid_i,
    output logic hdr_ready_o,
    input vol_grp_hdr_t hdr_i,
    input logic gram_valid_i,
    output logic gram_ready_o,
    input vol_gram_t gram_i,
    output logic wr_valid_o,
    input logic wr_ready_i,
    output vol_chb_wr_t wr_o,
    output logic const_valid_o,
    input logic const_ready_i,
    output vol_chb_const_t const_o,
    output logic floor_valid_o,
    output logic [JobSeqW-1:0] floor_jseq_o,
    output logic [2:0] floor_count_o,
    output logic [PivotW-1:0] pivot_min_o
);

endmodule
