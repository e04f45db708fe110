// Metric lane

module vol_trellis_lane
  import vol_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input vol_lane_in_t lane_i,
    // The pass tables come from registers of the lane group, one cycle after lane_i
    input logic [1:0][CW-1:0] c_i,
    input logic [MaxLevels-1:0][ProdW-1:0] ltab_i,
    input logic [1:0][MaxLevels-1:0][MetricW-1:0] cost_i,
    input logic keep_parent_i,
    output logic [FinalW-1:0] metric_o
);

  localparam int unsigned ResidW = ProdW + 2;
  localparam int unsigned ShiftW = ResidW - 4;
  localparam int unsigned CostW = MetricW + 1;
  localparam int unsigned BaseW = FinalW + 1;
  localparam int unsigned SquareW = 2 * ResW - 1;
  localparam int unsigned TotalW = BaseW + 9;
  localparam logic signed [ShiftW-1:0] ResMaxWide = ShiftW'(2 ** (ResW - 1) - 1);
  localparam logic signed [ShiftW-1:0] ResMinWide = -ShiftW'(2 ** (ResW - 1));

  vol_lane_in_t lane_q;
  logic [1:0][LevelW-1:0] level;
  logic signed [ResidW-1:0] resid[2];
  logic signed [ShiftW-1:0] shifted[2];
  logic signed [ResW-1:0] error[2];
  logic signed [ResW-1:0] error_q[2];
  logic signed [SquareW:0] square[2];
  logic [CostW-1:0] cost;
  logic [BaseW-1:0] ceiling;
  logic [BaseW-1:0] base_q;
  logic [FinalW-1:0] ceiling_q;
  logic idle_q;
  // The low byte of the sum only carries into the rounded metric
  // verilator lint_off UNUSEDSIGNAL
  logic [TotalW-1:0] total;
  // verilator lint_on UNUSEDSIGNAL
  logic [FinalW-1:0] metric_q;

  // Stage 1: lane input
  always_ff @(posedge clk_i) begin
    lane_q <= lane_i;
  end

  assign level[0] = lane_q.lev_i;
  assign level[1] = lane_q.lev_q;

  // Form residuals with the rounding half folded in
  always_comb begin
    for (int axis = 0; axis < 2; axis++) begin
      resid[axis] = ResidW'($signed(ltab_i[level[axis]])) + ResidW'($signed(lane_q.part[axis])) -
          ResidW'($signed(c_i[axis])) + ResidW'(8);
      shifted[axis] = resid[axis][ResidW-1:4];
    end
  end

  // Saturate residuals
  always_comb begin
    for (int axis = 0; axis < 2; axis++) begin
      if (shifted[axis] > ResMaxWide) begin
        error[axis] = ResW'(ResMaxWide);
      end else if (shifted[axis] < ResMinWide) begin
        error[axis] = ResW'(ResMinWide);
      end else begin
        error[axis] = ResW'(shifted[axis]);
      end
    end
  end

  // Place the ceiling above the term that the pass keeps whole
  assign cost = CostW'(cost_i[0][level[0]]) + CostW'(cost_i[1][level[1]]);
  assign ceiling = BaseW'(MetricMax) + BaseW'(keep_parent_i ? lane_q.parent : FinalW'(cost));

  // Stage 2: errors, parent plus costs and the ceiling
  // Give an idle lane FinalMax as its ceiling. Clip a ceiling above FinalMax as well, which
  // only a parent out of its range can give, so that the metric always fits FinalW.
  always_ff @(posedge clk_i) begin
    error_q <= error;
    base_q  <= BaseW'(lane_q.parent) + BaseW'(cost);
    idle_q  <= !lane_q.valid;
    if (!lane_q.valid || ceiling > BaseW'(FinalMax)) begin
      ceiling_q <= FinalMax;
    end else begin
      ceiling_q <= ceiling[FinalW-1:0];
    end
  end

  // Square the errors
  always_comb begin
    for (int axis = 0; axis < 2; axis++) begin
      square[axis] = error_q[axis] * error_q[axis];
    end
  end

  // Stage 3: round the distance, add and cut at the ceiling
  // The distance is rounded inside the sum and needs no saturation of its own, because the
  // ceiling cuts a sum that holds it and every term is non-negative.
  assign total = {base_q, 8'd0} + TotalW'(square[0][SquareW-1:0]) + TotalW'(square[1][SquareW-1:0]) +
      TotalW'(128);

  always_ff @(posedge clk_i) begin
    if (idle_q || total[TotalW-1:8] > (TotalW - 8)'(ceiling_q)) begin
      metric_q <= ceiling_q;
    end else begin
      metric_q <= total[FinalW+7:8];
    end
  end

  assign metric_o = metric_q;

`ifndef SYNTHESIS
  // Idle lanes read FinalMax
  assert property (@(posedge clk_i) disable iff (!rst_ni) !lane_i.valid |-> ##LaneLatency metric_o ==
                   FinalMax)
  else $error("vol_trellis_lane: idle lane gave a metric below FinalMax");
`endif

endmodule
