// Metric lane array

module vol_trellis_lanes
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic pass_valid_i,
    input vol_pass_t pass_i,
    input vol_lane_in_t [Cfg.lanes-1:0] lane_i,
    input vol_llr_ctx_t ctx_i,
    output logic res_valid_o,
    output vol_pass_t res_pass_o,
    output vol_llr_ctx_t res_ctx_o,
    output logic [Cfg.lanes-1:0][FinalW-1:0] res_metric_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned LaneStages = 3;
  localparam int unsigned GroupLanes = (Lanes < 64) ? Lanes : 64;
  localparam int unsigned Groups = Lanes / GroupLanes;
  localparam int unsigned KeepLanes = (Lanes < 16) ? Lanes : 16;
  localparam int unsigned KeepCopies = Lanes / KeepLanes;

  typedef struct packed {
    logic [3:0] slot;
    logic [OrderW-1:0] order;
    logic [LayerW-1:0] ref_layer;
    logic [1:0] depth;
    logic [3:0] pass;
    logic final_pass;
    logic last_pass;
  } pass_head_t;

  // Pass tables, read by every lane of a group
  typedef struct packed {
    logic [1:0][CW-1:0] c;
    logic [MaxLevels-1:0][ProdW-1:0] ltab;
    logic [1:0][MaxLevels-1:0][MetricW-1:0] cost;
  } lane_tab_t;

  // Keep one copy of the tables per group, so that no table bit drives more than the lanes of a
  // group. The attribute stops synthesis from joining the equal copies again.
  (* keep *) lane_tab_t tab_q[Groups];

  // Keep one copy of the keep flag per 16 lanes, because it selects every bit of each lane's
  // ceiling and a copy per group of 64 lanes would drive over 3,000 pins
  (* keep *) logic [KeepCopies-1:0] keep_parent_q;

  logic [LaneLatency-1:0] valid_q;
  pass_head_t head_q[LaneLatency];
  vol_llr_ctx_t ctx_q[LaneLatency];
  pass_head_t head_in;

  if (LaneLatency != LaneStages) begin : g_latency_check
    $error("vol_trellis_lanes: LaneLatency must equal the lane pipeline depth");
  end

  // Register the tables beside the lane inputs
  always_ff @(posedge clk_i) begin
    for (int group = 0; group < Groups; group++) begin
      tab_q[group] <= '{c: pass_i.c, ltab: pass_i.ltab, cost: pass_i.cost};
    end
    keep_parent_q <= {KeepCopies{pass_i.keep_parent}};
  end

  // Evaluate every lane
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    vol_trellis_lane u_lane (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .lane_i       (lane_i[lane]),
        .c_i          (tab_q[lane/GroupLanes].c),
        .ltab_i       (tab_q[lane/GroupLanes].ltab),
        .cost_i       (tab_q[lane/GroupLanes].cost),
        .keep_parent_i(keep_parent_q[lane/KeepLanes]),
        .metric_o     (res_metric_o[lane])
    );
  end

  // Keep the pass header beside the lanes
  assign head_in = '{
          slot: pass_i.slot,
          order: pass_i.order,
          ref_layer: pass_i.ref_layer,
          depth: pass_i.depth,
          pass: pass_i.pass,
          final_pass: pass_i.final_pass,
          last_pass: pass_i.last_pass
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LaneLatency-2:0], pass_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    head_q[0] <= head_in;
    ctx_q[0]  <= ctx_i;
    for (int stage = 1; stage < LaneLatency; stage++) begin
      head_q[stage] <= head_q[stage-1];
      ctx_q[stage]  <= ctx_q[stage-1];
    end
  end

  // Return the header without its tables
  always_comb begin
    res_pass_o            = '0;
    res_pass_o.slot       = head_q[LaneLatency-1].slot;
    res_pass_o.order      = head_q[LaneLatency-1].order;
    res_pass_o.ref_layer  = head_q[LaneLatency-1].ref_layer;
    res_pass_o.depth      = head_q[LaneLatency-1].depth;
    res_pass_o.pass       = head_q[LaneLatency-1].pass;
    res_pass_o.final_pass = head_q[LaneLatency-1].final_pass;
    res_pass_o.last_pass  = head_q[LaneLatency-1].last_pass;
  end

  assign res_valid_o = valid_q[LaneLatency-1];
  assign res_ctx_o   = ctx_q[LaneLatency-1];

`ifndef SYNTHESIS
  // Copies of the keep flag agree
  assert property (@(posedge clk_i) disable iff (!rst_ni) keep_parent_q == {KeepCopies{keep_parent_q[0]}})
  else $error("vol_trellis_lanes: copies of the keep flag differ");

  // Parents stay in the range of their pass, so that every present lane stays below FinalMax
  // A kept parent is a depth-1 metric of exact mode, at most MetricMax plus two costs.
  logic parent_in_range;

  always_comb begin
    parent_in_range = 1'b1;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (lane_i[lane].valid && lane_i[lane].parent >
          (pass_i.keep_parent ? 3 * FinalW'(MetricMax) : FinalW'(MetricMax))) begin
        parent_in_range = 1'b0;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_valid_i |-> parent_in_range)
  else $error("vol_trellis_lanes: lane parent above the range of its pass");

  // Results follow passes at the fixed latency
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_valid_i |-> ##LaneLatency res_valid_o)
  else $error("vol_trellis_lanes: pass lost in the lanes");
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_valid_o |-> $past(
      pass_valid_i, LaneLatency
  ))
  else $error("vol_trellis_lanes: result without a pass");
`endif

endmodule
