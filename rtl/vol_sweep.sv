// Exact-mode sweep

module vol_sweep
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic re_valid_i,
    output logic re_ready_o,
    input vol_re_cost_t re_i,
    output logic pass_valid_o,
    output vol_pass_t pass_o,
    output vol_lane_in_t [Cfg.lanes-1:0] lane_o,
    output logic ctx_valid_o,
    output vol_llr_ctx_t ctx_o,
    input logic res_valid_i,
    input vol_pass_t res_pass_i,
    input logic [Cfg.lanes-1:0][MetricW-1:0] res_metric_i,
    input logic llr_credit_i
);

endmodule
