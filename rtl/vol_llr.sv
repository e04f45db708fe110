// Cost tables and LLR output

module vol_llr
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic re_valid_i,
    output logic re_ready_o,
    input vol_re_sol_t re_i,
    input logic prior_valid_i,
    output logic prior_ready_o,
    input vol_rd_rec_t prior_i,
    output logic re_valid_o,
    input logic re_ready_i,
    output vol_re_cost_t re_o,
    input logic final_valid_i,
    input vol_pass_t final_pass_i,
    input vol_llr_ctx_t final_ctx_i,
    input logic [Cfg.lanes-1:0][MetricW-1:0] final_metric_i,
    output logic re_credit_o,
    output logic beat_valid_o,
    input logic beat_ready_i,
    output vol_wr_beat_t beat_o,
    output logic erase_valid_o,
    output logic [JobSeqW-1:0] erase_jseq_o,
    output logic [2:0] erase_count_o
);

endmodule
