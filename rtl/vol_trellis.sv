// Metric lanes and trellis search

module vol_trellis
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic re_valid_i,
    output logic re_ready_o,
    input vol_re_cost_t re_i,
    output logic sweep_re_valid_o,
    input logic sweep_re_ready_i,
    output vol_re_cost_t sweep_re_o,
    input logic sweep_pass_valid_i,
    input vol_pass_t sweep_pass_i,
    input vol_lane_in_t [Cfg.lanes-1:0] sweep_lane_i,
    input logic sweep_ctx_valid_i,
    input vol_llr_ctx_t sweep_ctx_i,
    output logic res_valid_o,
    output vol_pass_t res_pass_o,
    output logic [Cfg.lanes-1:0][MetricW-1:0] res_metric_o,
    output logic final_valid_o,
    output vol_pass_t final_pass_o,
    output vol_llr_ctx_t final_ctx_o,
    output logic [Cfg.lanes-1:0][MetricW-1:0] final_metric_o,
    input logic llr_credit_i,
    output logic recover_valid_o,
    output logic [JobSeqW-1:0] recover_jseq_o,
    output logic [2:0] recover_count_o
);

endmodule
