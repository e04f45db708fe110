// Sample and group record ingest

module vol_ingest
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic prep_valid_i,
    output logic prep_ready_o,
    input vol_prep_cmd_t prep_i,
    input logic grp_valid_i,
    output logic grp_ready_o,
    input vol_rd_rec_t grp_i,
    input logic ch_valid_i,
    output logic ch_ready_o,
    input vol_rd_rec_t ch_i,
    output logic hdr_valid_o,
    input logic hdr_ready_i,
    output vol_grp_hdr_t hdr_o,
    output logic est_valid_o,
    input logic est_ready_i,
    output vol_est_raw_t est_o,
    input logic tok_valid_i,
    output logic tok_ready_o,
    input vol_re_tok_t tok_i,
    input logic y_valid_i,
    output logic y_ready_o,
    input vol_rd_rec_t y_i,
    output logic re_valid_o,
    input logic re_ready_i,
    output vol_re_t re_o,
    output logic clip_valid_o,
    output logic [JobSeqW-1:0] clip_jseq_o,
    output logic clamp_valid_o,
    output logic [JobSeqW-1:0] clamp_jseq_o,
    output logic whiten_valid_o,
    output logic [JobSeqW-1:0] whiten_jseq_o
);

endmodule
