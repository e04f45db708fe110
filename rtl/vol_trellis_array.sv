// Metric lanes, selection and last depth

module vol_trellis_array
  import vol_pkg::*;
  import vol_trellis_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic mode_trellis_i,
    input logic owner_switch_i,
    input logic owner_trellis_i,
    input logic drive_pass_valid_i,
    input vol_pass_t drive_pass_i,
    input vol_lane_in_t [Cfg.lanes-1:0] drive_lane_i,
    input logic [Cfg.lanes-1:0] drive_absent_i,
    input logic drive_last_depth_i,
    input vol_sel_head_t drive_sel_head_i,
    input vol_last_head_t drive_last_head_i,
    input vol_tr_meta_t drive_meta_i,
    input vol_llr_ctx_t [TrContexts-1:0] llr_ctx_i,
    input logic sweep_pass_valid_i,
    input vol_pass_t sweep_pass_i,
    input vol_lane_in_t [Cfg.lanes-1:0] sweep_lane_i,
    input vol_llr_ctx_t sweep_ctx_i,
    output logic select_valid_o,
    output vol_tr_meta_t select_meta_o,
    output vol_surv_t [TrSlots-1:0] select_surv_o,
    output logic res_valid_o,
    output vol_pass_t res_pass_o,
    output logic [Cfg.lanes-1:0][FinalW-1:0] res_metric_o,
    output logic final_valid_o,
    output vol_pass_t final_pass_o,
    output vol_llr_ctx_t final_ctx_o,
    output logic [Cfg.lanes-1:0][FinalW-1:0] final_metric_o,
    output logic release_o,
    output logic recover_valid_o,
    output logic [JobSeqW-1:0] recover_jseq_o,
    output logic [RecoverW-1:0] recover_count_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned PassBits = $bits(vol_pass_t);
  localparam int unsigned PassOwners = 8;
  localparam int unsigned PassSlice = (PassBits + PassOwners - 1) / PassOwners;

  (* keep *) logic [Lanes-1:0] lane_owner_q;
  (* keep *) logic [PassOwners-1:0] pass_owner_q;

  logic lane_pass_valid;
  vol_pass_t lane_pass;
  vol_lane_in_t [Lanes-1:0] lane_in;
  logic lane_res_valid;
  vol_pass_t lane_res_pass;
  vol_llr_ctx_t lane_res_ctx;
  logic [Lanes-1:0][FinalW-1:0] lane_res_metric;

  logic [LaneLatency-1:0] side_valid_q;
  logic [LaneLatency-1:0] side_last_q;
  vol_sel_head_t [LaneLatency-1:0] side_sel_head_q;
  vol_last_head_t [LaneLatency-1:0] side_last_head_q;
  vol_tr_meta_t [LaneLatency-1:0] side_meta_q;
  logic [LaneLatency-1:0][Lanes-1:0] side_absent_q;
  (* keep *) vol_mod_e [Lanes/16-1:0] side_mod_q;

  logic last_valid;
  logic [MaxPoints/8-1:0] last_take;
  vol_tr_meta_t last_meta;
  logic [MaxPoints-1:0][FinalW-1:0] last_grid;
  logic [7:0] last_recover;

  logic out_valid;
  vol_pass_t out_pass;
  vol_llr_ctx_t out_ctx;
  logic [Lanes-1:0][FinalW-1:0] out_metric;

  // ---------------------------------------------------------------------------
  // Lane ownership
  // ---------------------------------------------------------------------------

  // Copy the owner for each lane and pass slice
  // The copies keep the lane and header multiplexers under a few hundred pins per select. The
  // attribute stops synthesis from joining them again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_owner_q <= '0;
      pass_owner_q <= '0;
    end else if (owner_switch_i) begin
      lane_owner_q <= {Lanes{owner_trellis_i}};
      pass_owner_q <= {PassOwners{owner_trellis_i}};
    end
  end

  // Give the lanes to the sweep or the search
  // Both units drive the lane inputs from logic, so the lane registers behind this select
  // hold the only copy of them.
  assign lane_pass_valid = mode_trellis_i ? drive_pass_valid_i : sweep_pass_valid_i;

  for (genvar slice = 0; slice < PassOwners; slice++) begin : g_pass_owner
    localparam int unsigned Low = slice * PassSlice;
    localparam int unsigned High = (Low + PassSlice < PassBits) ? Low + PassSlice : PassBits;
    assign lane_pass[High-1:Low] = pass_owner_q[slice] ? drive_pass_i[High-1:Low] :
        sweep_pass_i[High-1:Low];
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane_owner
    assign lane_in[lane] = lane_owner_q[lane] ? drive_lane_i[lane] : sweep_lane_i[lane];
    assign final_metric_o[lane] = lane_owner_q[lane] ? out_metric[lane] : lane_res_metric[lane];
  end

  // ---------------------------------------------------------------------------
  // Metric lanes
  // ---------------------------------------------------------------------------

  vol_trellis_lanes #(
      .Cfg(Cfg)
  ) u_lanes (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pass_valid_i(lane_pass_valid),
      .pass_i      (lane_pass),
      .lane_i      (lane_in),
      .ctx_i       (sweep_ctx_i),
      .res_valid_o (lane_res_valid),
      .res_pass_o  (lane_res_pass),
      .res_ctx_o   (lane_res_ctx),
      .res_metric_o(lane_res_metric)
  );

  // Carry the step headers and absent flags beside the lanes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_valid_q <= '0;
    end else begin
      side_valid_q <= {side_valid_q[LaneLatency-2:0], drive_pass_valid_i && mode_trellis_i};
    end
  end

  always_ff @(posedge clk_i) begin
    side_last_q      <= {side_last_q[LaneLatency-2:0], drive_last_depth_i};
    side_sel_head_q  <= {side_sel_head_q[LaneLatency-2:0], drive_sel_head_i};
    side_last_head_q <= {side_last_head_q[LaneLatency-2:0], drive_last_head_i};
    side_meta_q      <= {side_meta_q[LaneLatency-2:0], drive_meta_i};
    side_absent_q    <= {side_absent_q[LaneLatency-2:0], drive_absent_i};
  end

  // Copy the last-depth modulation for every eight lanes, where it picks the first fold
  // The attribute stops synthesis from joining the copies again.
  always_ff @(posedge clk_i) begin
    side_mod_q <= {(Lanes / 16) {side_last_head_q[LaneLatency-2].modulation}};
  end

  // ---------------------------------------------------------------------------
  // Selection and the last depth
  // ---------------------------------------------------------------------------

  vol_trellis_select #(
      .Cfg   (Cfg),
      .meta_t(vol_tr_meta_t)
  ) u_select (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (side_valid_q[LaneLatency-1] && !side_last_q[LaneLatency-1]),
      .in_head_i  (side_sel_head_q[LaneLatency-1]),
      .in_meta_i  (side_meta_q[LaneLatency-1]),
      .in_metric_i(lane_res_metric),
      .in_absent_i(side_absent_q[LaneLatency-1]),
      .out_valid_o(select_valid_o),
      .out_meta_o (select_meta_o),
      .out_surv_o (select_surv_o)
  );

  vol_trellis_last #(
      .Cfg   (Cfg),
      .meta_t(vol_tr_meta_t)
  ) u_last (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (side_valid_q[LaneLatency-1] && side_last_q[LaneLatency-1]),
      .in_head_i    (side_last_head_q[LaneLatency-1]),
      .in_mod_i     (side_mod_q),
      .in_meta_i    (side_meta_q[LaneLatency-1]),
      .in_metric_i  (lane_res_metric),
      .in_absent_i  (side_absent_q[LaneLatency-1]),
      .out_valid_o  (last_valid),
      .out_take_o   (last_take),
      .out_meta_o   (last_meta),
      .out_grid_o   (last_grid),
      .out_recover_o(last_recover)
  );

  vol_trellis_out #(
      .Cfg(Cfg)
  ) u_out (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (last_valid),
      .in_take_i      (last_take),
      .in_meta_i      (last_meta),
      .in_grid_i      (last_grid),
      .in_recover_i   (last_recover),
      .llr_ctx_i      (llr_ctx_i),
      .final_valid_o  (out_valid),
      .final_pass_o   (out_pass),
      .final_ctx_o    (out_ctx),
      .final_metric_o (out_metric),
      .release_o      (release_o),
      .recover_valid_o(recover_valid_o),
      .recover_jseq_o (recover_jseq_o),
      .recover_count_o(recover_count_o)
  );

  // ---------------------------------------------------------------------------
  // Results to the sweep and final passes to the LLR unit
  // ---------------------------------------------------------------------------

  assign res_valid_o = lane_res_valid;
  assign res_pass_o = lane_res_pass;
  assign res_metric_o = lane_res_metric;
  assign final_valid_o = mode_trellis_i ? out_valid : lane_res_valid && lane_res_pass.final_pass;
  assign final_pass_o = mode_trellis_i ? out_pass : lane_res_pass;
  assign final_ctx_o = mode_trellis_i ? out_ctx : lane_res_ctx;

`ifndef SYNTHESIS
  // The old owner has left the lanes and the final passes before the owner changes
  // The drive is idle only after the final pass that releases its last context, and the sweep
  // has no open RE only after the last final pass of every ordering it took.
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mode_trellis_i |-> !out_valid &&
                   !last_valid && !select_valid_o)
  else $error("vol_trellis_array: search result while the sweep owns the lanes");
  assert property (@(posedge clk_i) disable iff (!rst_ni) mode_trellis_i && lane_res_valid |->
                   side_valid_q[LaneLatency-1])
  else $error("vol_trellis_array: sweep result while the search owns the lanes");
  assert property (@(posedge clk_i) disable iff (!rst_ni) owner_switch_i |-> !lane_pass_valid &&
                   side_valid_q == '0 && !lane_res_valid)
  else $error("vol_trellis_array: lane owner changed with passes in the lanes");

  // Every copy of the owner follows the flag
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_owner_q == {Lanes{mode_trellis_i}}
                   && pass_owner_q == {PassOwners{mode_trellis_i}})
  else $error("vol_trellis_array: a copy of the lane owner differs from the flag");

  // Exactly one step in flight per select input
  logic select_open_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_open_q <= 1'b0;
    end else if (side_valid_q[LaneLatency-1] && !side_last_q[LaneLatency-1]) begin
      select_open_q <= !side_sel_head_q[LaneLatency-1].last;
    end
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   side_valid_q[LaneLatency-1] && !side_last_q[LaneLatency-1] |->
                   side_sel_head_q[LaneLatency-1].first == !select_open_q)
  else $error("vol_trellis_array: selection step passes interleaved");
  assert property (@(posedge clk_i) disable iff (!rst_ni) select_open_q |->
                   side_valid_q[LaneLatency-1] && !side_last_q[LaneLatency-1])
  else $error("vol_trellis_array: gap inside a selection step");
`endif

endmodule
