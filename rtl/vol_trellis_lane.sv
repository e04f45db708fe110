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
    output logic [MetricW-1:0] metric_o
);

  localparam int unsigned ResidW = ProdW + 2;
  localparam int unsigned ShiftW = ResidW - 4;
  localparam int unsigned BaseW = MetricW + 2;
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
  logic [BaseW-1:0] base_q;
  logic idle_q;
  // The low byte of the sum only carries into the rounded metric
  // verilator lint_off UNUSEDSIGNAL
  logic [TotalW-1:0] total;
  // verilator lint_on UNUSEDSIGNAL
  logic [MetricW-1:0] metric_q;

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

  // Stage 2: errors and base metric
  always_ff @(posedge clk_i) begin
    error_q <= error;
    base_q  <= BaseW'(lane_q.parent) + BaseW'(cost_i[0][level[0]]) + BaseW'(cost_i[1][level[1]]);
    idle_q  <= !lane_q.valid;
  end

  // Square the errors
  always_comb begin
    for (int axis = 0; axis < 2; axis++) begin
      square[axis] = error_q[axis] * error_q[axis];
    end
  end

  // Stage 3: round the distance and add
  // The distance is rounded inside the sum, which gives the same value as rounding and
  // saturating it first, because every term is non-negative.
  assign total = {base_q, 8'd0} + TotalW'(square[0][SquareW-1:0]) + TotalW'(square[1][SquareW-1:0]) +
      TotalW'(128);

  always_ff @(posedge clk_i) begin
    if (idle_q || total[TotalW-1:8] > (TotalW - 8)'(MetricMax)) begin
      metric_q <= MetricMax;
    end else begin
      metric_q <= total[MetricW+7:8];
    end
  end

  assign metric_o = metric_q;

`ifndef SYNTHESIS
  // Idle lanes saturate
  assert property (@(posedge clk_i) disable iff (!rst_ni) !lane_i.valid |-> ##LaneLatency metric_o ==
                   MetricMax)
  else $error("vol_trellis_lane: idle lane gave an unsaturated metric");
`endif

endmodule
