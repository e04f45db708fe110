// Decision-feedback slice thresholds

module vol_llr_slice
  import vol_pkg::*;
#(
    // The sizes of the threshold path do not depend on the configuration
    // verilator lint_off UNUSEDPARAM
    parameter vol_cfg_t Cfg = VolCfgDefault,
    // verilator lint_on UNUSEDPARAM
    parameter type tag_t = logic
) (
    input logic clk_i,
    // The reset also gates the assertions, which Verilator takes for a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic start_i,
    output logic ready_o,
    input vol_mod_e modulation_i,
    input logic [1:0][1:0][3:0][LlrW+KinW-9:0] weight_i,
    input logic [1:0][1:0][MaxLevels-1:0][3:0] select_i,
    input logic [1:0][IsqW-1:0] winv_m_i,
    input logic [1:0][IsqExpW-1:0] winv_e_i,
    input tag_t tag_i,
    output logic valid_o,
    output tag_t tag_o,
    output logic order_o,
    output logic axis_o,
    output logic last_o,
    output logic [MaxLevels-2:0][ZW-1:0] threshold_o
);

  localparam int unsigned Items = 4;
  localparam int unsigned Stages = 9;
  localparam int unsigned Pairs = MaxLevels * (MaxLevels - 1) / 2;
  localparam int unsigned Edges = MaxLevels - 1;
  localparam int unsigned Groups = 4;
  localparam int unsigned BitProdW = PriorWeightW + IsqW;
  localparam int unsigned SumW = BitProdW + 2;
  localparam int unsigned QW = SumW - 1;
  localparam int unsigned DiffW = QW + 1;
  localparam int unsigned ClampW = 30;
  localparam int unsigned RkW = 17;
  localparam int unsigned MulW = ClampW + RkW;
  localparam int unsigned EdgeW = ZW + 1;
  localparam int unsigned ShiftW = 6;
  localparam logic signed [EdgeW-1:0] EdgeMax = {1'b0, {(EdgeW - 1) {1'b1}}};
  localparam logic signed [EdgeW-1:0] EdgeMin = {1'b1, {(EdgeW - 1) {1'b0}}};

  // Level pairs i < j, pair index j (j - 1) / 2 + i
  typedef logic [Pairs-1:0][3:0] pair_tab_t;

  function automatic pair_tab_t pair_low_table();
    pair_tab_t tab;
    for (int j = 1; j < MaxLevels; j++) begin
      for (int i = 0; i < j; i++) begin
        tab[j*(j-1)/2+i] = 4'(i);
      end
    end
    return tab;
  endfunction

  function automatic pair_tab_t pair_high_table();
    pair_tab_t tab;
    for (int j = 1; j < MaxLevels; j++) begin
      for (int i = 0; i < j; i++) begin
        tab[j*(j-1)/2+i] = 4'(j);
      end
    end
    return tab;
  endfunction

  localparam pair_tab_t PairLow = pair_low_table();
  localparam pair_tab_t PairHigh = pair_high_table();

  // Non-adjacent signed digits of RK[k] = round(65536 / k), [k][plus, minus]
  typedef logic [MaxLevels-1:0][1:0][RkW-1:0] digit_tab_t;

  function automatic digit_tab_t rk_digit_table();
    digit_tab_t tab;
    int value;
    tab = '0;
    for (int k = 1; k < MaxLevels; k++) begin
      value = (65536 + k / 2) / k;
      for (int p = 0; p < RkW; p++) begin
        if (value % 4 == 1) begin
          tab[k][0][p] = 1'b1;
          value = value - 1;
        end else if (value % 4 == 3) begin
          tab[k][1][p] = 1'b1;
          value = value + 1;
        end
        value = value / 2;
      end
    end
    return tab;
  endfunction

  localparam digit_tab_t RkDigits = rk_digit_table();

  // Multiply a clamped difference by RK[k] and add the rounded midpoint, by shifts and adds
  // The midpoint is taken as (i + j) 1024 on the level index, and the common offset
  // (L - 1) 1024 is removed after the envelope, which does not change under it.
  function automatic logic signed [MulW-1:0] scale_pair(logic signed [ClampW-1:0] diff, int k,
                                                        int level_sum);
    logic signed [MulW-1:0] acc;
    logic signed [MulW-1:0] term;
    term = MulW'(diff);
    acc  = (MulW'(level_sum) <<< 26) + MulW'(32768);
    for (int p = 0; p < RkW; p++) begin
      if (RkDigits[k][0][p]) begin
        acc = acc + (term <<< p);
      end
      if (RkDigits[k][1][p]) begin
        acc = acc - (term <<< p);
      end
    end
    return acc;
  endfunction

  // ---------------------------------------------------------------------------
  // Item sequence
  // ---------------------------------------------------------------------------

  logic busy_q;
  logic [1:0] item_q;
  vol_mod_e modulation_q;
  logic [1:0][1:0][3:0][PriorWeightW-1:0] weight_q;
  logic [1:0][1:0][MaxLevels-1:0][3:0] select_q;
  logic [1:0][IsqW-1:0] winv_m_q;
  logic [1:0][IsqExpW-1:0] winv_e_q;
  tag_t tag_q;

  assign ready_o = !busy_q || (item_q == 2'(Items - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      item_q <= '0;
    end else if (start_i) begin
      busy_q <= 1'b1;
      item_q <= '0;
    end else if (busy_q) begin
      busy_q <= (item_q != 2'(Items - 1));
      item_q <= item_q + 1'b1;
    end
  end

  // Hold the inputs of one RE for its four items
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      modulation_q <= modulation_i;
      weight_q <= weight_i;
      select_q <= select_i;
      winv_m_q <= winv_m_i;
      winv_e_q <= winv_e_i;
      tag_q <= tag_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Control of every stage
  // ---------------------------------------------------------------------------

  typedef struct packed {
    tag_t tag;
    logic order;
    logic axis;
    vol_mod_e modulation;
  } item_t;

  item_t item;
  logic [Stages-1:0] valid_q;
  item_t [Stages-1:0] item_s_q;

  assign item.tag = tag_q;
  assign item.order = item_q[1];
  assign item.axis = item_q[0];
  assign item.modulation = modulation_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], busy_q};
    end
  end

  always_ff @(posedge clk_i) begin
    item_s_q <= {item_s_q[Stages-2:0], item};
  end

  // ---------------------------------------------------------------------------
  // Prior over weight
  // ---------------------------------------------------------------------------

  logic [3:0][BitProdW-1:0] prod_q;
  logic [MaxLevels-1:0][3:0] select1_q;
  logic [ShiftW-1:0] shift1_q;
  logic [ShiftW-1:0] shift2_q;
  logic [MaxLevels-1:0][SumW-1:0] sum_q;
  logic [MaxLevels-1:0][QW-1:0] q_q;

  // Stage 1: weigh each bit by 1/w
  always_ff @(posedge clk_i) begin
    for (int m = 0; m < 4; m++) begin
      prod_q[m] <= BitProdW'(weight_q[item.order][item.axis][m]) * BitProdW'(winv_m_q[item.order]);
    end
    select1_q <= select_q[item.order][item.axis];
    shift1_q  <= ShiftW'(ShiftW'(11) + (ShiftW'($signed(winv_e_q[item.order])) << 1));
  end

  // Stage 2: add the products of every level
  always_ff @(posedge clk_i) begin
    logic [SumW-1:0] sum;
    for (int j = 0; j < MaxLevels; j++) begin
      sum = '0;
      for (int m = 0; m < 4; m++) begin
        if (select1_q[j][m]) begin
          sum = sum + SumW'(prod_q[m]);
        end
      end
      sum_q[j] <= sum;
    end
    shift2_q <= shift1_q;
  end

  // Stage 3: round by 2^(12 + 2 winv_e)
  always_ff @(posedge clk_i) begin
    logic [SumW-1:0] shifted;
    for (int j = 0; j < MaxLevels; j++) begin
      shifted = sum_q[j] >> shift2_q;
      q_q[j] <= QW'((shifted + SumW'(1)) >> 1);
    end
  end

  // ---------------------------------------------------------------------------
  // Pair thresholds
  // ---------------------------------------------------------------------------

  logic signed [Pairs-1:0][ClampW-1:0] diff_q;
  logic signed [Pairs-1:0][ EdgeW-1:0] pair_q;

  // Stage 4: difference of every pair, clamped
  // A clamped difference still drives its threshold past the saturation of T_j, because
  // 2^29 RK[15] / 2^16 exceeds 2^25 plus the largest midpoint.
  always_ff @(posedge clk_i) begin
    logic signed [DiffW-1:0] diff;
    for (int p = 0; p < Pairs; p++) begin
      diff = $signed({1'b0, q_q[PairHigh[p]]}) - $signed({1'b0, q_q[PairLow[p]]});
      if (diff > DiffW'((1 << (ClampW - 1)) - 1)) begin
        diff_q[p] <= ClampW'((1 << (ClampW - 1)) - 1);
      end else if (diff < -DiffW'(1 << (ClampW - 1))) begin
        diff_q[p] <= ClampW'(-(1 << (ClampW - 1)));
      end else begin
        diff_q[p] <= ClampW'(diff);
      end
    end
  end

  // Stage 5: scale by RK and saturate
  for (genvar p = 0; p < Pairs; p++) begin : g_pair
    localparam int Low = int'(PairLow[p]);
    localparam int High = int'(PairHigh[p]);
    logic signed [MulW-17:0] raw;

    assign raw = (MulW - 16)'(scale_pair(diff_q[p], High - Low, Low + High) >>> 16);

    always_ff @(posedge clk_i) begin
      if (raw > (MulW - 16)'(EdgeMax)) begin
        pair_q[p] <= EdgeMax;
      end else if (raw < (MulW - 16)'(EdgeMin)) begin
        pair_q[p] <= EdgeMin;
      end else begin
        pair_q[p] <= EdgeW'(raw);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lower envelope
  // ---------------------------------------------------------------------------

  logic signed [Edges-1:0][Groups-1:0][EdgeW-1:0] part_q;
  logic signed [Edges-1:0][EdgeW-1:0] edge_q;
  logic signed [Edges-1:0][EdgeW-1:0] low4_q;
  logic signed [Edges-1:0][EdgeW-1:0] low_q;

  function automatic logic signed [EdgeW-1:0] larger(logic signed [EdgeW-1:0] a,
                                                     logic signed [EdgeW-1:0] b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic signed [EdgeW-1:0] smaller(logic signed [EdgeW-1:0] a,
                                                      logic signed [EdgeW-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // Stage 6: largest threshold of each group of four lower levels
  always_ff @(posedge clk_i) begin
    logic signed [EdgeW-1:0] most;
    for (int j = 1; j < MaxLevels; j++) begin
      for (int g = 0; g < Groups; g++) begin
        most = EdgeMin;
        for (int i = 4 * g; i < 4 * g + 4; i++) begin
          if (i < j) begin
            most = larger(most, pair_q[j*(j-1)/2+i]);
          end
        end
        part_q[j-1][g] <= most;
      end
    end
  end

  // Stage 7: E_j over every lower level, unused levels at the top
  always_ff @(posedge clk_i) begin
    logic [4:0] levels;
    levels = levels_per_axis(item_s_q[5].modulation);
    for (int j = 1; j < MaxLevels; j++) begin
      if (5'(j) >= levels) begin
        edge_q[j-1] <= EdgeMax;
      end else begin
        edge_q[j-1] <=
            larger(larger(part_q[j-1][0], part_q[j-1][1]), larger(part_q[j-1][2], part_q[j-1][3]));
      end
    end
  end

  // Stage 8: least E_k over k = j .. j + 3
  always_ff @(posedge clk_i) begin
    logic signed [Edges+2:0][EdgeW-1:0] padded;
    padded = {{3{EdgeMax}}, edge_q};
    for (int j = 0; j < Edges; j++) begin
      low4_q[j] <= smaller(smaller(padded[j], padded[j+1]), smaller(padded[j+2], padded[j+3]));
    end
  end

  // Stage 9: least E_k over k = j .. L - 1
  always_ff @(posedge clk_i) begin
    logic signed [Edges+11:0][EdgeW-1:0] padded;
    padded = {{12{EdgeMax}}, low4_q};
    for (int j = 0; j < Edges; j++) begin
      low_q[j] <= smaller(smaller(padded[j], padded[j+4]), smaller(padded[j+8], padded[j+12]));
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------

  item_t item_out;
  logic signed [EdgeW:0] offset;

  assign item_out = item_s_q[Stages-1];
  assign offset   = (EdgeW + 1)'({levels_per_axis(item_out.modulation) - 5'd1, 10'd0});

  // Move to the level grid and saturate
  always_comb begin
    logic signed [EdgeW:0] shifted;
    for (int j = 0; j < Edges; j++) begin
      shifted = (EdgeW + 1)'($signed(low_q[j])) - offset;
      if (shifted > (EdgeW + 1)'((1 << (ZW - 1)) - 1)) begin
        threshold_o[j] = ZW'((1 << (ZW - 1)) - 1);
      end else if (shifted < -(EdgeW + 1)'(1 << (ZW - 1))) begin
        threshold_o[j] = ZW'(-(1 << (ZW - 1)));
      end else begin
        threshold_o[j] = ZW'(shifted);
      end
    end
  end

  assign valid_o = valid_q[Stages-1];
  assign tag_o   = item_out.tag;
  assign order_o = item_out.order;
  assign axis_o  = item_out.axis;
  assign last_o  = item_out.order && item_out.axis;

`ifndef SYNTHESIS
  // Start only when the last item of the RE before is issued
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> ready_o)
  else $error("vol_llr_slice: RE started while busy");

  // The rounding shift stays within 2 .. 34, as the root of a weight of 1 to 2^34 gives
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> $signed(
      winv_e_i[0]
  ) >= -5 && $signed(
      winv_e_i[0]
  ) <= 11 && $signed(
      winv_e_i[1]
  ) >= -5 && $signed(
      winv_e_i[1]
  ) <= 11)
  else $error("vol_llr_slice: weight exponent out of range");
`endif

endmodule
