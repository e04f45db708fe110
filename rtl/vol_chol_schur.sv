// Schur update of the working block

module vol_chol_schur
  import vol_pkg::*;
#(
    parameter  int unsigned SlotW  = 4,
    localparam int unsigned MatW   = GW + 1,
    localparam int unsigned NumCol = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input logic [SlotW-1:0] slot_i,
    input logic [LayerW-1:0] row_i,
    input logic signed [NumCol-1:0][1:0][LW-1:0] l_i,
    input logic signed [NumCol-1:0][MatW-1:0] diag_i,
    input logic signed [NumCol-1:0][1:0][MatW-1:0] off_i,
    output logic valid_o,
    output logic [SlotW-1:0] slot_o,
    output logic signed [NumCol-1:0][MatW-1:0] diag_o,
    output logic signed [NumCol-1:0][1:0][MatW-1:0] off_o
);

  localparam int unsigned SchurHalfW = 12;
  localparam int unsigned SchurPartW = LW + SchurHalfW + 1;
  localparam int unsigned SchurW = 2 * LW + 2;
  localparam int unsigned SubW = SchurW - LFrac + 1;

  // Index of entry (row, col), row > col, in the lower triangle
  function automatic logic [2:0] lower_index(int row, int col);
    return 3'((row * (row - 1)) / 2 + col);
  endfunction

  // Update order: (0,0) (1,1) (2,2) (1,0) (2,0) (2,1)
  localparam int unsigned NumUpd = 6;
  localparam logic [1:0] UpdA[NumUpd] = '{2'd0, 2'd1, 2'd2, 2'd1, 2'd2, 2'd2};
  localparam logic [1:0] UpdB[NumUpd] = '{2'd0, 2'd1, 2'd2, 2'd0, 2'd0, 2'd1};

  // Stage 9: split products of conj(l_a) l_b, [update][term][hi/lo]
  logic s10_valid_q;
  logic [SlotW-1:0] s10_slot_q;
  logic [LayerW-1:0] s10_row_q;
  logic signed [NumUpd-1:0][3:0][1:0][SchurPartW-1:0] s10_part_q;

  function automatic logic signed [SchurPartW-1:0] part_lo(logic signed [LW-1:0] a,
                                                           logic [SchurHalfW-1:0] low);
    return SchurPartW'(a * $signed({1'b0, low}));
  endfunction

  function automatic logic signed [SchurPartW-1:0] part_hi(logic signed [LW-1:0] a,
                                                           logic signed [LW-SchurHalfW-1:0] high);
    return SchurPartW'(a * high);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s10_valid_q <= 1'b0;
    end else begin
      s10_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s10_slot_q <= slot_i;
    s10_row_q  <= row_i;
    for (int upd = 0; upd < NumUpd; upd++) begin
      logic signed [LW-1:0] a_re;
      logic signed [LW-1:0] a_im;
      logic signed [LW-1:0] b_re;
      logic signed [LW-1:0] b_im;
      a_re = l_i[UpdA[upd]][0];
      a_im = l_i[UpdA[upd]][1];
      b_re = l_i[UpdB[upd]][0];
      b_im = l_i[UpdB[upd]][1];
      s10_part_q[upd][0][0] <= part_lo(a_re, b_re[SchurHalfW-1:0]);
      s10_part_q[upd][0][1] <= part_hi(a_re, b_re[LW-1:SchurHalfW]);
      s10_part_q[upd][1][0] <= part_lo(a_im, b_im[SchurHalfW-1:0]);
      s10_part_q[upd][1][1] <= part_hi(a_im, b_im[LW-1:SchurHalfW]);
      s10_part_q[upd][2][0] <= part_lo(a_re, b_im[SchurHalfW-1:0]);
      s10_part_q[upd][2][1] <= part_hi(a_re, b_im[LW-1:SchurHalfW]);
      s10_part_q[upd][3][0] <= part_lo(a_im, b_re[SchurHalfW-1:0]);
      s10_part_q[upd][3][1] <= part_hi(a_im, b_re[LW-1:SchurHalfW]);
    end
  end

  // Stage 10: join, sum and round by 2^10
  logic s11_valid_q;
  logic [SlotW-1:0] s11_slot_q;
  logic [LayerW-1:0] s11_row_q;
  logic signed [NumUpd-1:0][1:0][SchurW-LFrac-1:0] s11_upd_q;

  function automatic logic signed [SchurW-1:0] join_part(logic signed [SchurPartW-1:0] lo,
                                                         logic signed [SchurPartW-1:0] hi);
    return (SchurW'(hi) <<< SchurHalfW) + SchurW'(lo);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s11_valid_q <= 1'b0;
    end else begin
      s11_valid_q <= s10_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s11_slot_q <= s10_slot_q;
    s11_row_q  <= s10_row_q;
    for (int upd = 0; upd < NumUpd; upd++) begin
      logic signed [SchurW-1:0] sum_re;
      logic signed [SchurW-1:0] sum_im;
      sum_re = join_part(s10_part_q[upd][0][0], s10_part_q[upd][0][1]) +
          join_part(s10_part_q[upd][1][0], s10_part_q[upd][1][1]) + SchurW'(1 << (LFrac - 1));
      sum_im = join_part(s10_part_q[upd][2][0], s10_part_q[upd][2][1]) -
          join_part(s10_part_q[upd][3][0], s10_part_q[upd][3][1]) + SchurW'(1 << (LFrac - 1));
      s11_upd_q[upd][0] <= (SchurW - LFrac)'(sum_re >>> LFrac);
      s11_upd_q[upd][1] <= (SchurW - LFrac)'(sum_im >>> LFrac);
    end
  end

  // Stage 11: subtract and saturate
  function automatic logic signed [MatW-1:0] schur_sub(logic signed [MatW-1:0] value,
                                                       logic signed [SchurW-LFrac-1:0] update);
    logic signed [SubW-1:0] diff;
    logic signed [SubW-1:0] limit;
    diff  = SubW'(value) - SubW'(update);
    limit = (SubW'(1) <<< (GW - 1)) - 1;
    if (diff > limit) begin
      return MatW'(limit);
    end else if (diff < -limit - 1) begin
      return MatW'(-limit - 1);
    end
    return MatW'(diff);
  endfunction

  always_comb begin
    diag_o = diag_i;
    off_o  = off_i;
    for (int upd = 0; upd < NumUpd; upd++) begin
      if (UpdA[upd] < s11_row_q) begin
        if (UpdA[upd] == UpdB[upd]) begin
          diag_o[UpdA[upd]] = schur_sub(diag_i[UpdA[upd]], s11_upd_q[upd][0]);
        end else begin
          for (int part = 0; part < 2; part++) begin
            off_o[lower_index(int'(UpdA[upd]), int'(UpdB[upd]))][part] = schur_sub(
                off_i[lower_index(int'(UpdA[upd]), int'(UpdB[upd]))][part], s11_upd_q[upd][part]);
          end
        end
      end
    end
  end

  assign valid_o = s11_valid_q;
  assign slot_o  = s11_slot_q;

endmodule
