// Factor row of a pivot step

module vol_chol_row
  import vol_pkg::*;
#(
    // The word sizes follow the pivot loop, not the configuration
    // verilator lint_off UNUSEDPARAM
    parameter vol_cfg_t Cfg = VolCfgDefault,
    // verilator lint_on UNUSEDPARAM
    parameter int unsigned SlotW = 4,
    localparam int unsigned MatW = GW + 1,
    localparam int unsigned NumCol = 3,
    localparam int unsigned NumVal = 1 + 2 * NumCol
) (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input logic [SlotW-1:0] slot_i,
    input logic [LayerW-1:0] t_i,
    input logic [LayerW-1:0] row_i,
    input logic signed [MatW-1:0] pivot_i,
    input logic signed [NumCol-1:0][1:0][MatW-1:0] col_i,
    input logic [GW-1:0] load_i,
    output logic valid_o,
    output logic [SlotW-1:0] slot_o,
    output logic [LayerW-1:0] t_o,
    output logic [LayerW-1:0] row_o,
    output logic [GW-1:0] d_o,
    output logic signed [NumVal-1:0][LW-1:0] l_o,
    output logic [IsqW-1:0] im_o,
    output logic signed [IsqExpW-1:0] ie_o
);

  localparam int unsigned HalfW = 17;
  localparam int unsigned FullW = MatW + IsqW + 1;

  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [LayerW-1:0] t;
    logic [LayerW-1:0] row;
    logic signed [MatW-1:0] d;
    logic signed [NumCol-1:0][1:0][MatW-1:0] col;
  } isq_tag_t;

  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [LayerW-1:0] t;
    logic [LayerW-1:0] row;
    logic signed [MatW-1:0] d;
  } row_tag_t;

  // ---------------------------------------------------------------------------
  // Inverse pivot
  // ---------------------------------------------------------------------------

  logic signed [MatW-1:0] s1_d;
  isq_tag_t s1_tag;
  logic isq_valid;
  logic [IsqW-1:0] isq_y;
  logic signed [IsqExpW-1:0] isq_k;
  isq_tag_t isq_tag;

  // Floor the pivot at the loading
  always_comb begin
    s1_d = (pivot_i > $signed({1'b0, load_i})) ? pivot_i : $signed({1'b0, load_i});
    s1_tag.slot = slot_i;
    s1_tag.t = t_i;
    s1_tag.row = row_i;
    s1_tag.d = s1_d;
    s1_tag.col = col_i;
  end

  // Lower the inverse pivot below its exact value, so that its error only
  // raises the later pivots and the small pivot of nearly collinear layers
  // does not cancel below the floor. Row rounding can still move a pivot
  // either way.
  vol_isq #(
      .Cfg  (Cfg),
      .tag_t(isq_tag_t),
      .Bias (3)
  ) u_isq (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .x_i    (GW'(s1_d)),
      .frac_i (4'd10),
      .tag_i  (s1_tag),
      .valid_o(isq_valid),
      .y_o    (isq_y),
      .k_o    (isq_k),
      .tag_o  (isq_tag)
  );

  // ---------------------------------------------------------------------------
  // Row of the factor
  // ---------------------------------------------------------------------------

  // Stage 6: split products, pivot first then the column
  logic s7_valid_q;
  row_tag_t s7_tag_q;
  logic [IsqW-1:0] s7_im_q;
  logic signed [IsqExpW-1:0] s7_ie_q;
  logic [NumVal-1:0][2*HalfW-1:0] s7_lo_q;
  logic signed [NumVal-1:0][MatW:0] s7_hi_q;
  logic signed [NumVal-1:0][MatW-1:0] s6_val;

  always_comb begin
    s6_val[0] = isq_tag.d;
    for (int col = 0; col < NumCol; col++) begin
      s6_val[1+2*col] = isq_tag.col[col][0];
      s6_val[2+2*col] = isq_tag.col[col][1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s7_valid_q <= 1'b0;
    end else begin
      s7_valid_q <= isq_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (isq_valid) begin
      s7_tag_q.slot <= isq_tag.slot;
      s7_tag_q.t <= isq_tag.t;
      s7_tag_q.row <= isq_tag.row;
      s7_tag_q.d <= isq_tag.d;
      s7_im_q <= isq_y;
      s7_ie_q <= isq_k;
      for (int index = 0; index < NumVal; index++) begin
        s7_lo_q[index] <= s6_val[index][HalfW-1:0] * isq_y;
        s7_hi_q[index] <= $signed(s6_val[index][MatW-1:HalfW]) * $signed({1'b0, isq_y});
      end
    end
  end

  // Stage 7: join the halves
  logic s8_valid_q;
  row_tag_t s8_tag_q;
  logic [IsqW-1:0] s8_im_q;
  logic signed [IsqExpW-1:0] s8_ie_q;
  logic signed [NumVal-1:0][FullW-1:0] s8_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s8_valid_q <= 1'b0;
    end else begin
      s8_valid_q <= s7_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s7_valid_q) begin
      s8_tag_q <= s7_tag_q;
      s8_im_q  <= s7_im_q;
      s8_ie_q  <= s7_ie_q;
      for (int index = 0; index < NumVal; index++) begin
        s8_full_q[index] <= (FullW'($signed(s7_hi_q[index])) <<< HalfW) +
            FullW'({1'b0, s7_lo_q[index]});
      end
    end
  end

  // Stage 8: round by 2^(16 + ie) and saturate
  function automatic logic signed [LW-1:0] factor_round(logic signed [FullW-1:0] value,
                                                        logic signed [IsqExpW-1:0] exponent);
    logic signed [FullW-1:0] rounded;
    logic [5:0] shift;
    shift   = 6'(7'sd16 + 7'(exponent));
    rounded = (value + (FullW'(1) <<< (shift - 1))) >>> shift;
    if (rounded > FullW'((1 << (LW - 1)) - 1)) begin
      return LW'((1 << (LW - 1)) - 1);
    end else if (rounded < -FullW'(1 << (LW - 1))) begin
      return LW'(-(1 << (LW - 1)));
    end
    return LW'(rounded);
  endfunction

  always_comb begin
    for (int index = 0; index < NumVal; index++) begin
      l_o[index] = factor_round(s8_full_q[index], s8_ie_q);
    end
  end

  assign valid_o = s8_valid_q;
  assign slot_o  = s8_tag_q.slot;
  assign t_o     = s8_tag_q.t;
  assign row_o   = s8_tag_q.row;
  assign d_o     = GW'(s8_tag_q.d);
  assign im_o    = s8_im_q;
  assign ie_o    = s8_ie_q;

endmodule
