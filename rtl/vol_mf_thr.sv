// Purge threshold quadratic part

module vol_mf_thr
  import vol_pkg::*;
  import vol_mf_pkg::*;
#(
    // The sizes of this unit do not depend on the configuration
    // verilator lint_off UNUSEDPARAM
    parameter vol_cfg_t Cfg = VolCfgDefault
    // verilator lint_on UNUSEDPARAM
) (
    input logic clk_i,
    input logic [2:0] nt_i,
    input vol_mod_e modulation_i,
    input logic [MaxLayers-1:0][1:0][LevelW-1:0] level_i,
    // The factor entries arrive a cycle after the levels
    input logic [MaxLayers*(MaxLayers-1)/2-1:0][1:0][LW-1:0] l_i,
    input logic [MaxLayers-1:0][LW-1:0] ld_i,
    input logic [MaxLayers-1:0][1:0][CW-1:0] c_i,
    output logic [MetricW-1:0] quad_o
);

  localparam int unsigned OffW = $size(l_i);
  localparam int unsigned AmpW = 5;
  localparam int unsigned AmpProdW = LW + AmpW;
  localparam int unsigned TermW = AmpProdW + 1;
  localparam int unsigned PartSumW = TermW + 2;
  localparam int unsigned RoundW = TermW + 2;
  localparam int unsigned ResSumW = RoundW + 1;
  localparam int unsigned SquareW = 2 * ResW;
  localparam int unsigned QuadSumW = MetricW + 2;

  function automatic logic signed [ResSumW-1:0] sat_signed(logic signed [ResSumW-1:0] value,
                                                           int unsigned width);
    logic signed [ResSumW-1:0] top;
    logic signed [ResSumW-1:0] bottom;
    top = (ResSumW'(1) <<< (width - 1)) - ResSumW'(1);
    bottom = -(ResSumW'(1) <<< (width - 1));
    if (value > top) begin
      return top;
    end else if (value < bottom) begin
      return bottom;
    end
    return value;
  endfunction

  // Take the nearest amplitude of every depth
  logic [MaxLayers-1:0] near_used_q;
  logic signed [MaxLayers-1:0][1:0][AmpW-1:0] near_amp_q;
  logic [MaxLayers-1:0][1:0][CW-1:0] near_c_q;

  always_ff @(posedge clk_i) begin
    int unsigned shift;
    int levels;
    shift  = MaxLayers - int'(nt_i);
    levels = int'(levels_per_axis(modulation_i));
    for (int unsigned d = 0; d < MaxLayers; d++) begin
      near_used_q[d] <= (d >= shift);
      for (int unsigned part = 0; part < 2; part++) begin
        near_amp_q[d][part] <= AmpW'(2 * int'(level_i[d][part]) - (levels - 1));
      end
    end
    near_c_q <= c_i;
  end

  // Multiply the rows by the amplitudes, [re/im][term] of each complex product
  typedef logic signed [AmpProdW-1:0] amp_prod_t;

  amp_prod_t prod_off_q[OffW][2][2];
  logic signed [MaxLayers-1:0][1:0][AmpProdW-1:0] prod_diag_q;
  logic [MaxLayers-1:0] prod_used_q;
  logic [MaxLayers-1:0][1:0][CW-1:0] prod_c_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned d = 1; d < MaxLayers; d++) begin
      for (int unsigned j = 0; j < d; j++) begin
        logic signed [  LW-1:0] l_re;
        logic signed [  LW-1:0] l_im;
        logic signed [AmpW-1:0] x_re;
        logic signed [AmpW-1:0] x_im;
        l_re = l_i[off_index(d, j)][0];
        l_im = l_i[off_index(d, j)][1];
        x_re = near_amp_q[j][0];
        x_im = near_amp_q[j][1];
        prod_off_q[off_index(d, j)][0][0] <= l_re * x_re;
        prod_off_q[off_index(d, j)][0][1] <= l_im * x_im;
        prod_off_q[off_index(d, j)][1][0] <= l_re * x_im;
        prod_off_q[off_index(d, j)][1][1] <= l_im * x_re;
      end
    end
    for (int unsigned d = 0; d < MaxLayers; d++) begin
      for (int unsigned part = 0; part < 2; part++) begin
        prod_diag_q[d][part] <= $signed(ld_i[d]) * $signed(near_amp_q[d][part]);
      end
    end
    prod_used_q <= near_used_q;
    prod_c_q <= near_c_q;
  end

  // Sum each complex product, and form l_dd x_d - c_d with the rounding half
  logic signed [OffW-1:0][1:0][TermW-1:0] term_q;
  logic signed [MaxLayers-1:0][1:0][RoundW-1:0] lead_q;
  logic [MaxLayers-1:0] term_used_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < OffW; index++) begin
      term_q[index][0] <= TermW'(prod_off_q[index][0][0]) - TermW'(prod_off_q[index][0][1]);
      term_q[index][1] <= TermW'(prod_off_q[index][1][0]) + TermW'(prod_off_q[index][1][1]);
    end
    for (int unsigned d = 0; d < MaxLayers; d++) begin
      for (int unsigned part = 0; part < 2; part++) begin
        lead_q[d][part] <= RoundW'($signed(prod_diag_q[d][part])) -
            RoundW'($signed(prod_c_q[d][part])) + RoundW'(8);
      end
    end
    term_used_q <= prod_used_q;
  end

  // Add the earlier depths into part_d and saturate it to S19.10
  logic signed [MaxLayers-1:0][1:0][ProdW-1:0] partial_q;
  logic signed [MaxLayers-1:0][1:0][RoundW-1:0] partial_lead_q;
  logic [MaxLayers-1:0] partial_used_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned d = 0; d < MaxLayers; d++) begin
      for (int unsigned part = 0; part < 2; part++) begin
        logic signed [PartSumW-1:0] sum;
        sum = '0;
        for (int unsigned j = 0; j < d; j++) begin
          sum = sum + PartSumW'($signed(term_q[off_index(d, j)][part]));
        end
        partial_q[d][part] <= ProdW'(sat_signed(ResSumW'(sum), ProdW));
      end
    end
    partial_lead_q <= lead_q;
    partial_used_q <= term_used_q;
  end

  // Round the residual to S9.6 and saturate it
  logic signed [MaxLayers-1:0][1:0][ResW-1:0] residual_q;
  logic [MaxLayers-1:0] residual_used_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned d = 0; d < MaxLayers; d++) begin
      for (int unsigned part = 0; part < 2; part++) begin
        logic signed [ResSumW-1:0] sum;
        sum = ResSumW'($signed(partial_lead_q[d][part])) + ResSumW'($signed(partial_q[d][part]));
        residual_q[d][part] <= ResW'(sat_signed(sum >>> 4, ResW));
      end
    end
    residual_used_q <= partial_used_q;
  end

  // Square each part
  logic [MaxLayers-1:0][1:0][SquareW-1:0] square_q;
  logic [MaxLayers-1:0] square_used_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned d = 0; d < MaxLayers; d++) begin
      for (int unsigned part = 0; part < 2; part++) begin
        square_q[d][part] <= SquareW'($signed(residual_q[d][part]) * $signed(residual_q[d][part]));
      end
    end
    square_used_q <= residual_used_q;
  end

  // Round each depth to U16.4 and saturate it
  logic [MaxLayers-1:0][MetricW-1:0] depth_quad_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned d = 0; d < MaxLayers; d++) begin
      logic [SquareW:0] sum;
      sum = ((SquareW + 1)'(square_q[d][0]) + (SquareW + 1)'(square_q[d][1]) +
             (SquareW + 1)'(128)) >> 8;
      if (!square_used_q[d]) begin
        depth_quad_q[d] <= '0;
      end else if (sum > (SquareW + 1)'(MetricMax)) begin
        depth_quad_q[d] <= MetricMax;
      end else begin
        depth_quad_q[d] <= MetricW'(sum);
      end
    end
  end

  // Add the depths
  logic [MetricW-1:0] quad_q;

  always_ff @(posedge clk_i) begin
    logic [QuadSumW-1:0] sum;
    sum = (QuadSumW'(depth_quad_q[0]) + QuadSumW'(depth_quad_q[1])) +
        (QuadSumW'(depth_quad_q[2]) + QuadSumW'(depth_quad_q[3]));
    quad_q <= (sum > QuadSumW'(MetricMax)) ? MetricMax : MetricW'(sum);
  end

  assign quad_o = quad_q;

endmodule
