// Sweep harness

module vol_sweep_harness
  import vol_pkg::*;
#(
    parameter int unsigned Lanes = 64
) (
    input logic clk_i,
    input logic rst_ni,
    input logic re_valid_i,
    input vol_re_cost_t re_i,
    input logic tab_valid_i,
    input vol_tab_line_t tab_i,
    input logic slc_valid_i,
    input vol_tab_slice_t slc_i,
    input logic [Lanes-1:0][FinalW-1:0] res_metric_i,
    input logic llr_credit_i
);

  localparam vol_cfg_t Cfg = (Lanes == VolCfgDefault.lanes) ? VolCfgDefault : VolCfgLayout;

  if (Lanes != Cfg.lanes) begin : g_lanes_check
    $error("vol_sweep_harness: lane count of neither build");
  end

  logic re_ready;
  logic free;
  logic pass_valid;
  vol_pass_t pass;
  vol_lane_in_t [Lanes-1:0] lane;
  logic ctx_valid;
  vol_llr_ctx_t ctx;
  logic res_valid;
  vol_pass_t res_pass;

  // Start in reset
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assume property (@(posedge clk_i) !init_q || !rst_ni);

  vol_sweep #(
      .Cfg(Cfg)
  ) u_sweep (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .re_valid_i  (re_valid_i),
      .re_ready_o  (re_ready),
      .re_i        (re_i),
      .tab_valid_i (tab_valid_i),
      .tab_i       (tab_i),
      .slc_valid_i (slc_valid_i),
      .slc_i       (slc_i),
      .free_o      (free),
      .pass_valid_o(pass_valid),
      .pass_o      (pass),
      .lane_o      (lane),
      .ctx_valid_o (ctx_valid),
      .ctx_o       (ctx),
      .res_valid_i (res_valid),
      .res_pass_i  (res_pass),
      .res_metric_i(res_metric_i),
      .llr_credit_i(llr_credit_i)
  );

  // Return every pass header after the lane latency, as the lanes do while the sweep owns them
  logic [LaneLatency-1:0] valid_q;
  vol_pass_t head_q[LaneLatency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LaneLatency-2:0], pass_valid};
    end
  end

  always_ff @(posedge clk_i) begin
    head_q[0] <= '{
        slot: pass.slot,
        order: pass.order,
        ref_layer: pass.ref_layer,
        depth: pass.depth,
        pass: pass.pass,
        final_pass: pass.final_pass,
        last_pass: pass.last_pass,
        default: '0
    };
    for (int stage = 1; stage < LaneLatency; stage++) begin
      head_q[stage] <= head_q[stage-1];
    end
  end

  assign res_valid = valid_q[LaneLatency-1];
  assign res_pass  = head_q[LaneLatency-1];

endmodule
