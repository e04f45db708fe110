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
    // The trellis search is not built yet, and only the sweep takes credit
    // verilator lint_off UNUSEDSIGNAL
    input logic llr_credit_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic recover_valid_o,
    output logic [JobSeqW-1:0] recover_jseq_o,
    output logic [RecoverW-1:0] recover_count_o
);

  logic exact_mode;
  logic lane_res_valid;
  vol_pass_t lane_res_pass;
  vol_llr_ctx_t lane_res_ctx;
  logic [Cfg.lanes-1:0][MetricW-1:0] lane_res_metric;

  // Forward exact-mode REs to the sweep
  // Only exact mode is built, so an RE of another mode is held here and flagged by an
  // assertion rather than sent down a path that would misread it.
  assign exact_mode       = re_i.sol.re.tok.job.mode == ModeExact;
  assign sweep_re_valid_o = re_valid_i && exact_mode;
  assign sweep_re_o       = re_i;
  assign re_ready_o       = sweep_re_ready_i && exact_mode;

  // Drive the lanes from the sweep
  vol_trellis_lanes #(
      .Cfg(Cfg)
  ) u_lanes (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pass_valid_i(sweep_pass_valid_i),
      .pass_i      (sweep_pass_i),
      .lane_i      (sweep_lane_i),
      .ctx_i       (sweep_ctx_i),
      .res_valid_o (lane_res_valid),
      .res_pass_o  (lane_res_pass),
      .res_ctx_o   (lane_res_ctx),
      .res_metric_o(lane_res_metric)
  );

  // Route results to the driver and final passes to the LLR unit
  assign res_valid_o     = lane_res_valid;
  assign res_pass_o      = lane_res_pass;
  assign res_metric_o    = lane_res_metric;
  assign final_valid_o   = lane_res_valid && lane_res_pass.final_pass;
  assign final_pass_o    = lane_res_pass;
  assign final_ctx_o     = lane_res_ctx;
  assign final_metric_o  = lane_res_metric;

  // Report no recoveries outside trellis mode
  assign recover_valid_o = 1'b0;
  assign recover_jseq_o  = '0;
  assign recover_count_o = '0;

`ifndef SYNTHESIS
  // Only exact mode arrives
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_valid_i |-> exact_mode)
  else $error("vol_trellis: RE of a mode that is not built");

  // Input stream holds until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_valid_i && !re_ready_o |=> re_valid_i &&
                   $stable(
      re_i
  ))
  else $error("vol_trellis: RE changed while waiting");

  // Context travels with every pass
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_ctx_valid_i == sweep_pass_valid_i)
  else $error("vol_trellis: context without a pass");
`endif

endmodule
