// Split signed multiplier

module vol_ingest_mul #(
    parameter int unsigned AW = 16,
    parameter int unsigned BW = 16
) (
    input  logic                    clk_i,
    input  logic signed [   AW-1:0] a_i,
    input  logic signed [   BW-1:0] b_i,
    output logic signed [AW+BW-1:0] p_o
);

  localparam int unsigned LowA = AW / 2;
  localparam int unsigned LowB = BW / 2;
  localparam int unsigned HighA = AW - LowA;
  localparam int unsigned HighB = BW - LowB;

  logic signed [HighA+HighB-1:0] high_high_q;
  logic signed [HighA+LowB:0] high_low_q;
  logic signed [LowA+HighB:0] low_high_q;
  logic [LowA+LowB-1:0] low_low_q;

  // Form the four partial products
  always_ff @(posedge clk_i) begin
    high_high_q <= $signed(a_i[AW-1:LowA]) * $signed(b_i[BW-1:LowB]);
    high_low_q  <= $signed(a_i[AW-1:LowA]) * $signed({1'b0, b_i[LowB-1:0]});
    low_high_q  <= $signed({1'b0, a_i[LowA-1:0]}) * $signed(b_i[BW-1:LowB]);
    low_low_q   <= a_i[LowA-1:0] * b_i[LowB-1:0];
  end

  // Add them at their weights
  always_ff @(posedge clk_i) begin
    p_o <= ((AW + BW)'(high_high_q) <<< (LowA + LowB)) + ((AW + BW)'(high_low_q) <<< LowA) +
        ((AW + BW)'(low_high_q) <<< LowB) + (AW + BW)'($signed({1'b0, low_low_q}));
  end

endmodule
