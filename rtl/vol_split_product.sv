// Conjugate products over the antennas

module vol_split_product
  import vol_pkg::*;
#(
    parameter int unsigned WholeW = 24,
    parameter int unsigned SplitW = 21,
    parameter int unsigned LowW = 11,
    // 1: conj(split) * whole, 0: conj(whole) * split
    parameter bit ConjSplit = 1'b1,
    localparam int unsigned HighW = SplitW - LowW,
    localparam int unsigned PartLowW = WholeW + LowW + 1,
    localparam int unsigned PartHighW = WholeW + HighW,
    localparam int unsigned TermW = WholeW + SplitW + 1,
    localparam int unsigned SumW = TermW + 2
) (
    input  logic        [MaxAnt-1:0][      1:0][   WholeW-1:0] whole_i,
    input  logic        [MaxAnt-1:0][      1:0][   SplitW-1:0] split_i,
    output logic signed [MaxAnt-1:0][      3:0][ PartLowW-1:0] low_o,
    output logic signed [MaxAnt-1:0][      3:0][PartHighW-1:0] high_o,
    input  logic        [MaxAnt-1:0][      3:0][ PartLowW-1:0] low_i,
    input  logic        [MaxAnt-1:0][      3:0][PartHighW-1:0] high_i,
    output logic signed [MaxAnt-1:0][TermW-1:0]                term_re_o,
    output logic signed [MaxAnt-1:0][TermW-1:0]                term_im_o,
    input  logic        [MaxAnt-1:0][TermW-1:0]                term_re_i,
    input  logic        [MaxAnt-1:0][TermW-1:0]                term_im_i,
    output logic signed [  SumW-1:0]                           sum_re_o,
    output logic signed [  SumW-1:0]                           sum_im_o
);

  // Parts of the split and whole operands in each product. Products 0 and 1
  // form the real part, product 2 less product 3 the imaginary part.
  localparam bit [3:0] SplitPart = ConjSplit ? 4'b1010 : 4'b0110;
  localparam bit [3:0] WholePart = ConjSplit ? 4'b0110 : 4'b1010;

  // Join the partial products of two terms, the second added or subtracted
  function automatic logic signed [TermW-1:0] join_terms(
      logic [PartHighW-1:0] high_first, logic [PartLowW-1:0] low_first,
      logic [PartHighW-1:0] high_second, logic [PartLowW-1:0] low_second, logic subtract);
    logic signed [TermW-1:0] high;
    logic signed [TermW-1:0] low;
    if (subtract) begin
      high = TermW'($signed(high_first)) - TermW'($signed(high_second));
      low  = TermW'($signed(low_first)) - TermW'($signed(low_second));
    end else begin
      high = TermW'($signed(high_first)) + TermW'($signed(high_second));
      low  = TermW'($signed(low_first)) + TermW'($signed(low_second));
    end
    return (high <<< LowW) + low;
  endfunction

  // Add the antennas as two pairs
  function automatic logic signed [SumW-1:0] add_antennas(logic [MaxAnt-1:0][TermW-1:0] value);
    logic signed [SumW-1:0] first;
    logic signed [SumW-1:0] second;
    first  = SumW'($signed(value[0])) + SumW'($signed(value[1]));
    second = SumW'($signed(value[2])) + SumW'($signed(value[3]));
    return first + second;
  endfunction

  // Multiply the whole operand by the low and high parts of the split one
  always_comb begin
    for (int r = 0; r < MaxAnt; r++) begin
      for (int prod = 0; prod < 4; prod++) begin
        logic [SplitW-1:0] split;
        logic [WholeW-1:0] whole;
        split = split_i[r][SplitPart[prod]];
        whole = whole_i[r][WholePart[prod]];
        low_o[r][prod] = PartLowW'($signed({1'b0, split[LowW-1:0]}) * $signed(whole));
        high_o[r][prod] = PartHighW'($signed(split[SplitW-1:LowW]) * $signed(whole));
      end
    end
  end

  // Sum the products of each antenna
  always_comb begin
    for (int r = 0; r < MaxAnt; r++) begin
      term_re_o[r] = join_terms(high_i[r][0], low_i[r][0], high_i[r][1], low_i[r][1], 1'b0);
      term_im_o[r] = join_terms(high_i[r][2], low_i[r][2], high_i[r][3], low_i[r][3], 1'b1);
    end
  end

  assign sum_re_o = add_antennas(term_re_i);
  assign sum_im_o = add_antennas(term_im_i);

endmodule
