// Per-group noise constants

module vol_chol_const
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic [N0MantW-1:0] m_i,
    input vol_mod_e mod_i,
    input logic [LlrScaleW-1:0] scale_i,
    output logic base_done_o,
    output logic done_o,
    output logic [Mcq2W-1:0] mcq2_o,
    output logic [GW-1:0] load_o,
    output logic [IsqW-1:0] rm_o,
    output logic [KinW-1:0] kin_o,
    output logic [KoutW-1:0] kout_o
);

  localparam int unsigned Stages = 10;
  localparam int unsigned SquareW = 2 * IsqW;
  localparam int unsigned KinProdW = N0MantW + IsqW;
  localparam int unsigned KoutProdW = LlrScaleW + IsqW;

  logic [Stages-1:0] valid_q;
  logic isq_valid;
  logic [IsqW-1:0] isq_y;
  logic signed [IsqExpW-1:0] isq_k;
  logic isq_scale;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], start_i};
    end
  end

  // Form m c_q^2 and the loading
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      mcq2_o <= Mcq2W'((32'(m_i) * 32'(Cq2Table[mod_i]) + 32'(1 << 13)) >> 14);
    end
    if (valid_q[0]) begin
      load_o <= GW'(Mcq2W'(mcq2_o + Mcq2W'(32)) >> 6);
    end
  end

  // Invert m, then the LLR scale one cycle later
  vol_isq #(
      .Cfg  (Cfg),
      .tag_t(logic)
  ) u_isq (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(start_i || valid_q[0]),
      .x_i    (valid_q[0] ? GW'(scale_i) : GW'(m_i)),
      .frac_i (valid_q[0] ? 4'd4 : 4'd14),
      .tag_i  (valid_q[0]),
      .valid_o(isq_valid),
      .y_o    (isq_y),
      .k_o    (isq_k),
      .tag_o  (isq_scale)
  );

  // Square the inverse roots
  logic [SquareW-1:0] rm_square_q;
  logic [SquareW-1:0] rs_square_q;
  logic signed [IsqExpW-1:0] ks_q;
  logic [IsqW-1:0] rs_q;
  logic [KinProdW-1:0] kin_prod_q;
  logic [KoutProdW-1:0] kout_prod_q;
  logic signed [IsqExpW-1:0] ks2_q;
  logic signed [IsqExpW-1:0] ks3_q;

  always_ff @(posedge clk_i) begin
    if (isq_valid && !isq_scale) begin
      rm_square_q <= isq_y * isq_y;
    end
    if (isq_valid && isq_scale) begin
      rs_square_q <= isq_y * isq_y;
      ks_q <= isq_k;
    end
  end

  // Round the reciprocals
  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      rm_o <= IsqW'((rm_square_q + SquareW'(1 << 15)) >> 16);
    end
    if (valid_q[6]) begin
      rs_q  <= IsqW'((rs_square_q + SquareW'(1 << 15)) >> 16);
      ks2_q <= ks_q;
    end
  end

  // Scale them
  always_ff @(posedge clk_i) begin
    if (valid_q[7]) begin
      kin_prod_q <= m_i * rs_q;
      kout_prod_q <= scale_i * rm_o;
      ks3_q <= ks2_q;
    end
  end

  // Round and saturate K_in and K_out
  function automatic logic [KinW-1:0] kin_round(logic [KinProdW-1:0] value,
                                                logic signed [IsqExpW-1:0] exponent);
    logic [KinProdW:0] rounded;
    logic [5:0] shift;
    shift   = 6'(7'sd18 + 7'(2 * exponent));
    rounded = ((KinProdW + 1)'(value) + ((KinProdW + 1)'(1) << (shift - 1))) >> shift;
    if (rounded > (KinProdW + 1)'((1 << KinW) - 1)) begin
      return '1;
    end
    return KinW'(rounded);
  endfunction

  always_ff @(posedge clk_i) begin
    if (valid_q[8]) begin
      if (scale_i == '0) begin
        kin_o  <= '0;
        kout_o <= '0;
      end else begin
        logic [KoutProdW:0] kout_round;
        kout_round = ((KoutProdW + 1)'(kout_prod_q) + (KoutProdW + 1)'(32)) >> 6;
        kin_o  <= kin_round(kin_prod_q, ks3_q);
        kout_o <= (kout_round > (KoutProdW + 1)'((1 << KoutW) - 1)) ? '1 : KoutW'(kout_round);
      end
    end
  end

  // The loading and the inverse of m are ready ahead of K_in and K_out
  assign base_done_o = valid_q[6];
  assign done_o = valid_q[9];

`ifndef SYNTHESIS
  // Every group fits 1 <= m < 4 and the root of m has no exponent
  assert property (@(posedge clk_i) disable iff (!rst_ni) isq_valid && !isq_scale |-> isq_k == '0 || isq_y == '0)
  else $error("vol_chol_const: noise mantissa out of range");

  // One group at a time
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> valid_q == '0)
  else $error("vol_chol_const: restarted while busy");
`endif

endmodule
