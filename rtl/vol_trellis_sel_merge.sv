// Merge of two sorted survivor lists

module vol_trellis_sel_merge
  import vol_pkg::*;
#(
    parameter int unsigned InLen  = 16,
    parameter int unsigned IdxW   = 4,
    parameter int unsigned OutLen = (2 * InLen < 16) ? 2 * InLen : 16
) (
    input logic merge_i,
    input logic [16:0] cut_i,
    input logic [InLen-1:0][IdxW+MetricW:0] lower_i,
    input logic [InLen-1:0][IdxW+MetricW:0] upper_i,
    output logic [OutLen-1:0][IdxW+MetricW+1:0] out_o
);

  localparam int unsigned KeyW = MetricW + 1;
  localparam int unsigned OutW = IdxW + KeyW + 1;
  localparam int unsigned MaxCut = 16;

  logic [InLen-1:0][InLen-1:0] upper_first;
  logic [OutLen-1:0][InLen-1:0] take_lower;
  logic [OutLen-1:0][InLen-1:0] take_upper;
  logic [OutLen-1:0] keep_lower;

  // Compare along the anti-diagonals that reach the output
  // An upper entry goes first only on a strictly lower key, so ties keep the lower list first.
  always_comb begin
    upper_first = '0;
    for (int i = 0; i < InLen; i++) begin
      for (int j = 0; j < InLen; j++) begin
        if (i + j < OutLen) begin
          upper_first[i][j] = upper_i[j][KeyW-1:0] < lower_i[i][KeyW-1:0];
        end
      end
    end
  end

  // Keep the lower list up to the cut when concatenating
  always_comb begin
    keep_lower = '0;
    for (int k = 0; k < OutLen; k++) begin
      for (int n = k + 1; n <= MaxCut; n++) begin
        keep_lower[k] |= cut_i[n];
      end
    end
  end

  // Place each entry at its rank
  // Lower entry i lands at i plus the upper entries ahead of it, and upper entry j at j plus
  // the lower entries ahead of it. The compare rows are monotonic, so one edge marks the rank.
  always_comb begin
    logic rank_low;
    logic rank_high;
    take_lower = '0;
    take_upper = '0;
    for (int k = 0; k < OutLen; k++) begin
      for (int i = 0; i < InLen; i++) begin
        if (i <= k && k - i <= InLen) begin
          rank_low = (k == i) ? 1'b1 : upper_first[i][k-i-1];
          rank_high = (k - i == InLen) ? 1'b1 : !upper_first[i][k-i];
          take_lower[k][i] = merge_i ? rank_low && rank_high : (k == i) && keep_lower[k];
        end
      end
      for (int j = 0; j < InLen; j++) begin
        if (j <= k && k - j <= InLen) begin
          rank_low = (k == j) ? 1'b1 : !upper_first[k-j-1][j];
          rank_high = (k - j == InLen) ? 1'b1 : upper_first[k-j][j];
          take_upper[k][j] = merge_i ? rank_low && rank_high : cut_i[k-j];
        end
      end
    end
  end

  // Select with the side bit on top of the index
  always_comb begin
    for (int k = 0; k < OutLen; k++) begin
      out_o[k] = '0;
      for (int i = 0; i < InLen; i++) begin
        out_o[k] |= {OutW{take_lower[k][i]}} & {1'b0, lower_i[i]};
        out_o[k] |= {OutW{take_upper[k][i]}} & {1'b1, upper_i[i]};
      end
    end
  end

endmodule
