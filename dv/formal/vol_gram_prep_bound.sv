// Gram sum bound

module vol_gram_prep_bound
  import vol_pkg::*;
#(
    parameter int unsigned LowW = 11
) (
    input logic clk_i,
    input logic rst_ni,
    input logic opb_valid_q,
    input logic signed [MaxAnt-1:0][3:0][HsW+LowW:0] opb_low_q,
    input logic signed [MaxAnt-1:0][3:0][2*HsW-LowW-1:0] opb_high_q,
    input logic opc_valid_q,
    input logic signed [MaxAnt-1:0][2*HsW:0] opc_re_q,
    input logic signed [MaxAnt-1:0][2*HsW:0] opc_im_q,
    input logic opd_valid_q,
    input logic signed [2*HsW+2:0] opd_re_q,
    input logic signed [2*HsW+2:0] opd_im_q
);

  localparam int unsigned ProdW = 2 * HsW;
  localparam int unsigned AntW = ProdW + 1;
  localparam int unsigned SumW = ProdW + 3;

  // A product of two Hs parts lies in [-2^(2 HsW - 2) + 2^(HsW - 1), 2^(2 HsW - 2)]
  localparam longint ProdMax = longint'(1) <<< (2 * HsW - 2);
  localparam longint ProdMin = (longint'(1) <<< (HsW - 1)) - ProdMax;
  localparam longint AntMin = ProdMin - ProdMax;
  localparam longint SumMin = longint'(MaxAnt) * AntMin;

  function automatic logic products_in_range(logic [MaxAnt-1:0][3:0][HsW+LowW:0] low,
                                             logic [MaxAnt-1:0][3:0][2*HsW-LowW-1:0] high);
    logic in_range;
    in_range = 1'b1;
    for (int r = 0; r < MaxAnt; r++) begin
      for (int prod = 0; prod < 4; prod++) begin
        logic signed [ProdW-1:0] value;
        value = (ProdW'($signed(high[r][prod])) <<< LowW) + ProdW'($signed(low[r][prod]));
        in_range &= (value >= ProdW'(ProdMin)) && (value <= ProdW'(ProdMax));
      end
    end
    return in_range;
  endfunction

  function automatic logic antennas_in_range(logic [MaxAnt-1:0][AntW-1:0] re,
                                             logic [MaxAnt-1:0][AntW-1:0] im);
    logic in_range;
    in_range = 1'b1;
    for (int r = 0; r < MaxAnt; r++) begin
      in_range &= ($signed(re[r]) >= AntW'(2 * ProdMin)) && ($signed(im[r]) >= AntW'(AntMin));
    end
    return in_range;
  endfunction

  // Start in reset
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assume property (@(posedge clk_i) !init_q || !rst_ni);

  // Bound the products and the per-antenna sums first, so the induction
  // never has to reason about more than one multiplier at a time
  assert property (@(posedge clk_i) disable iff (!rst_ni) !opb_valid_q || products_in_range(
      opb_low_q, opb_high_q
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !opc_valid_q || antennas_in_range(
      opc_re_q, opc_im_q
  ));

  // Check the bound of the Gram sums
  assert property (@(posedge clk_i) disable iff (!rst_ni) !opd_valid_q ||
                   (opd_re_q >= SumW'(SumMin) && opd_im_q >= SumW'(SumMin)));

endmodule

bind vol_gram_prep vol_gram_prep_bound u_bound (.*);
