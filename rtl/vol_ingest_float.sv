// Normalization to mantissa and power of four

module vol_ingest_float
  import vol_pkg::*;
#(
    parameter int unsigned InW = 34
) (
    input  logic        [    InW-1:0] value_i,
    input  logic signed [        7:0] frac_i,
    output logic        [N0MantW-1:0] mant_o,
    output logic signed [ N0ExpW-1:0] exp_o,
    output logic                      zero_o
);

  localparam int unsigned PosW = $clog2(InW) + 1;

  // Find the leading one
  logic [PosW-1:0] msb;

  always_comb begin
    msb = '0;
    for (int i = 0; i < int'(InW); i++) begin
      if (value_i[i]) begin
        msb = PosW'(i);
      end
    end
  end

  assign zero_o = (value_i == '0);

  // Place the leading one at bit 14 or 15
  logic signed [8:0] offset;
  logic odd;
  logic signed [8:0] shift;
  logic [InW+15:0] wide;

  assign offset = $signed({1'b0, msb}) - 9'(frac_i);
  assign odd = offset[0];
  assign exp_o = N0ExpW'(offset >>> 1);
  assign shift = 9'sd14 - $signed({1'b0, msb}) + 9'(odd);

  always_comb begin
    if (shift >= 0) begin
      wide = (InW + 16)'(value_i) << shift;
    end else begin
      wide = (InW + 16)'(value_i) >> (-shift);
    end
  end

  assign mant_o = wide[N0MantW-1:0];

`ifndef SYNTHESIS
  // Keep every bit above the mantissa clear
  always_comb begin
    if (!$isunknown(value_i)) begin
      assert (zero_o || wide[InW+15:N0MantW] == '0)
      else $error("vol_ingest_float: mantissa overflow");
    end
  end
`endif

endmodule
