// Decision-feedback gain and layer pivots

module vol_chol_post
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault,
    parameter type tag_t = logic,
    parameter type deep_tag_t = logic
) (
    input logic clk_i,
    input logic rst_ni,
    input logic deep_valid_i,
    input deep_tag_t deep_tag_i,
    input logic [GW-1:0] deep_d1_i,
    input logic [GW-1:0] deep_d2_i,
    input logic [1:0][LW-1:0] deep_l21_i,
    output logic deep_valid_o,
    output deep_tag_t deep_tag_o,
    output logic [GW-1:0] deep_deff_o,
    input logic in_valid_i,
    input logic [2:0][GW-1:0] d1_i,
    input logic [1:0][GW-1:0] deff_i,
    input logic [1:0][GW-1:0] d2_i,
    input logic [1:0][1:0][LW-1:0] l21_i,
    input logic [1:0][IsqW-1:0] im2_i,
    input logic [1:0][IsqExpW-1:0] ie2_i,
    input logic [GW-1:0] load_i,
    input logic [IsqW-1:0] rm_i,
    input vol_mod_e mod_i,
    input logic [PivotFloorW-1:0] floor_i,
    input logic [2:0] nt_i,
    input vol_mode_e mode_i,
    input tag_t tag_i,
    output logic out_valid_o,
    output logic [1:0][KappaW-1:0] kappa_o,
    output logic [1:0][1:0][DfeW-1:0] dfe_o,
    output logic [1:0][IsqW-1:0] winv_m_o,
    output logic [1:0][IsqExpW-1:0] winv_e_o,
    output logic [MaxLayers-1:0][PivotW-1:0] pivot_o,
    output logic [MaxLayers-1:0] erase_o,
    output logic [2:0] count_o,
    output logic [PivotW-1:0] pivot_min_o,
    output tag_t tag_o
);

  localparam int unsigned Stages = 12;
  localparam int unsigned HalfW = 17;
  localparam int unsigned PivJoinW = GW + IsqW + 1;
  localparam int unsigned PivProdW = PivJoinW + 8;
  localparam int unsigned VHalfW = 12;
  localparam int unsigned VJoinW = LW + IsqW + 1;
  localparam int unsigned VW = 30;
  localparam int unsigned KapJoinW = GW + IsqW + 1;
  localparam int unsigned KapHalfW = 15;
  localparam int unsigned DfeJoinW = VW + KappaW + 1;
  localparam logic [PivotW-1:0] PivotNone = '1;
  localparam logic [KappaW-1:0] KappaMax = KappaW'(32768);
  localparam logic [KappaW-1:0] KappaMin = KappaW'(2048);

  logic [Stages-1:0] valid_q;
  tag_t [Stages-1:0] tag_q;
  logic [8:0] kappa_en_q;

  // Carry the control through the pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q <= {tag_q[Stages-2:0], tag_i};
    kappa_en_q <= {kappa_en_q[7:0], (mode_i == ModeExact) && (nt_i == 3'd2)};
  end

  // ---------------------------------------------------------------------------
  // Pivots at depth 2
  // ---------------------------------------------------------------------------

  localparam int unsigned SqHalfW = 12;
  localparam int unsigned SqPartW = LW + SqHalfW + 1;
  localparam int unsigned SqW = 2 * LW;
  localparam int unsigned SumW = SqW + 2;
  localparam int unsigned DeepStages = 15;
  localparam int unsigned DeepIsqStage = 3;
  localparam int unsigned DeepRootStage = DeepIsqStage + 4;
  localparam int unsigned DeepFracStage = DeepRootStage + 4;
  localparam logic [IsqW-1:0] FracOne = IsqW'(65536);

  typedef struct packed {
    deep_tag_t tag;
    logic [GW-1:0] d1;
    logic [GW-1:0] d2;
  } deep_ctx_t;

  logic [DeepStages-1:0] deep_valid_q;
  deep_ctx_t deep1_q;
  deep_ctx_t deep2_q;
  deep_ctx_t deep3_q;
  typedef logic signed [SqPartW-1:0] sq_part_t;

  sq_part_t sq_part_q[2][2];
  logic [1:0][SqW-1:0] sq_q;
  logic [GW-1:0] s_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deep_valid_q <= '0;
    end else begin
      deep_valid_q <= {deep_valid_q[DeepStages-2:0], deep_valid_i};
    end
  end

  // Square l_21 per part in split products
  always_ff @(posedge clk_i) begin
    deep1_q.tag <= deep_tag_i;
    deep1_q.d1  <= deep_d1_i;
    deep1_q.d2  <= deep_d2_i;
    for (int part = 0; part < 2; part++) begin
      logic signed [LW-1:0] value;
      value = deep_l21_i[part];
      sq_part_q[part][0] <= value * $signed({1'b0, value[SqHalfW-1:0]});
      sq_part_q[part][1] <= value * $signed(value[LW-1:SqHalfW]);
    end
  end

  // Join the halves
  always_ff @(posedge clk_i) begin
    deep2_q <= deep1_q;
    for (int part = 0; part < 2; part++) begin
      sq_q[part] <= SqW'((SqW'(sq_part_q[part][1]) <<< SqHalfW) + SqW'(sq_part_q[part][0]));
    end
  end

  // Form s = d_1 + rnd(|l_21|^2, 10)
  // The sum stays below 2^34 for every positive definite Gram matrix. It is
  // clamped so that a saturated, indefinite one still gives a finite root.
  always_ff @(posedge clk_i) begin
    logic [SumW-1:0] sum;
    sum = ((SumW'(deep2_q.d1) << 10) + SumW'(sq_q[0]) + SumW'(sq_q[1]) + SumW'(512)) >> 10;
    s_q <= (sum > SumW'({GW{1'b1}})) ? '1 : GW'(sum);
    deep3_q <= deep2_q;
  end

  // Invert s
  logic deep_isq_valid;
  logic [IsqW-1:0] yf;
  logic signed [IsqExpW-1:0] kf;
  deep_ctx_t deep_isq_ctx;

  vol_isq #(
      .Cfg  (Cfg),
      .tag_t(deep_ctx_t)
  ) u_isq_deep (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(deep_valid_q[DeepIsqStage-1]),
      .x_i    (s_q),
      .frac_i (4'd10),
      .tag_i  (deep3_q),
      .valid_o(deep_isq_valid),
      .y_o    (yf),
      .k_o    (kf),
      .tag_o  (deep_isq_ctx)
  );

  // Square and round the root to 1/s
  logic [2*IsqW-1:0] rf_square_q;
  logic [IsqW-1:0] rf_q;
  logic signed [1:0][IsqExpW-1:0] kf_q;
  deep_ctx_t [1:0] deep_rf_q;

  always_ff @(posedge clk_i) begin
    rf_square_q <= yf * yf;
    rf_q <= IsqW'((rf_square_q + (2 * IsqW)'(1 << 15)) >> 16);
    kf_q <= {kf_q[0], kf};
    deep_rf_q <= {deep_rf_q[0], deep_isq_ctx};
  end

  // Multiply d_1 by 1/s in halves
  logic [2*HalfW-1:0] f_lo_q;
  logic [GW-HalfW+IsqW-1:0] f_hi_q;
  logic [PivJoinW-1:0] f_join_q;
  logic signed [IsqExpW-1:0] kf2_q[2];
  deep_ctx_t [1:0] deep_f_q;

  always_ff @(posedge clk_i) begin
    f_lo_q   <= deep_rf_q[1].d1[HalfW-1:0] * rf_q;
    f_hi_q   <= deep_rf_q[1].d1[GW-1:HalfW] * rf_q;
    f_join_q <= (PivJoinW'(f_hi_q) << HalfW) + PivJoinW'(f_lo_q);
    kf2_q[0] <= kf_q[1];
    kf2_q[1] <= kf2_q[0];
    deep_f_q <= {deep_f_q[0], deep_rf_q[1]};
  end

  // Round f = d_1 / s to U1.16, at most one
  logic [IsqW-1:0] f_q;
  logic [GW-1:0] fr_d2_q;
  deep_tag_t fr_tag_q;

  always_ff @(posedge clk_i) begin
    logic [PivJoinW-1:0] rounded;
    logic [5:0] shift;
    shift   = 6'(7'sd10 + 7'(2 * kf2_q[1]));
    rounded = (f_join_q + (PivJoinW'(1) << (shift - 1))) >> shift;
    f_q <= (rounded > PivJoinW'(FracOne)) ? FracOne : IsqW'(rounded);
    fr_d2_q <= deep_f_q[1].d2;
    fr_tag_q <= deep_f_q[1].tag;
  end

  // Scale d_2 by f to the effective pivot
  logic [2*HalfW-1:0] e_lo_q;
  logic [GW-HalfW+IsqW-1:0] e_hi_q;
  deep_tag_t e_tag_q;

  always_ff @(posedge clk_i) begin
    e_lo_q  <= fr_d2_q[HalfW-1:0] * f_q;
    e_hi_q  <= fr_d2_q[GW-1:HalfW] * f_q;
    e_tag_q <= fr_tag_q;
  end

  // Round d_eff to S24.10, which it fits because f is at most one
  always_ff @(posedge clk_i) begin
    deep_deff_o <= GW'(((PivJoinW'(e_hi_q) << HalfW) + PivJoinW'(e_lo_q) + PivJoinW'(1 << 15)) >> 16);
    deep_tag_o <= e_tag_q;
  end

  assign deep_valid_o = deep_valid_q[DeepStages-1];

  // ---------------------------------------------------------------------------
  // Layer pivots
  // ---------------------------------------------------------------------------

  localparam int unsigned PivStages = 5;

  logic [MaxLayers-1:0][GW-1:0] piv_src_q;
  logic [PivStages-1:0][MaxLayers-1:0] piv_en_q;
  logic [PivStages-1:0][PivotFloorW-1:0] floor_q;
  logic [2:0][7:0] cqinv_q;
  logic [MaxLayers-1:0][2*HalfW-1:0] piv_lo_q;
  logic [MaxLayers-1:0][GW-HalfW+IsqW-1:0] piv_hi_q;
  logic [MaxLayers-1:0][PivJoinW-1:0] piv_join_q;
  logic [MaxLayers-1:0][PivProdW-1:0] piv_prod_q;
  logic [MaxLayers-1:0][PivotW-1:0] piv_q;
  logic [IsqW-1:0] rm_q;
  logic [MaxLayers-1:0] layer_en;
  logic [MaxLayers-1:0][GW-1:0] layer_src;

  // Take each layer from depth 1 or depth 2 of its ordering
  always_comb begin
    layer_en  = '0;
    layer_src = '0;
    if (nt_i == 3'd1) begin
      layer_en  = 4'b0001;
      layer_src = {{3{GW'(0)}}, d1_i[0]};
    end else begin
      unique case (nt_i)
        3'd2: begin
          layer_en  = 4'b0011;
          layer_src = {GW'(0), GW'(0), d1_i[1], d1_i[0]};
        end
        3'd3: begin
          layer_en  = 4'b0111;
          layer_src = {GW'(0), deff_i[0], d1_i[2], d1_i[0]};
        end
        3'd4: begin
          layer_en  = 4'b1111;
          layer_src = {deff_i[1], d1_i[2], deff_i[0], d1_i[0]};
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    piv_src_q <= layer_src;
    rm_q <= rm_i;
    piv_en_q <= {piv_en_q[PivStages-2:0], layer_en};
    floor_q <= {floor_q[PivStages-2:0], floor_i};
    cqinv_q <= {cqinv_q[1:0], CqInvSqTable[mod_i]};
  end

  // Multiply by 1/m in halves
  always_ff @(posedge clk_i) begin
    for (int t = 0; t < MaxLayers; t++) begin
      piv_lo_q[t] <= piv_src_q[t][HalfW-1:0] * rm_q;
      piv_hi_q[t] <= piv_src_q[t][GW-1:HalfW] * rm_q;
    end
  end

  // Join the halves
  always_ff @(posedge clk_i) begin
    for (int t = 0; t < MaxLayers; t++) begin
      piv_join_q[t] <= (PivJoinW'(piv_hi_q[t]) << HalfW) + PivJoinW'(piv_lo_q[t]);
    end
  end

  // Multiply by 1/c_q^2
  always_ff @(posedge clk_i) begin
    for (int t = 0; t < MaxLayers; t++) begin
      piv_prod_q[t] <= piv_join_q[t] * cqinv_q[2];
    end
  end

  // Round to U16.8
  always_ff @(posedge clk_i) begin
    for (int t = 0; t < MaxLayers; t++) begin
      logic [PivProdW-1:0] rounded;
      rounded = (piv_prod_q[t] + PivProdW'(1 << 17)) >> 18;
      piv_q[t] <= (rounded > PivProdW'(PivotNone)) ? PivotNone : PivotW'(rounded);
    end
  end

  // Compare with the floor and take the least of each pair
  logic [MaxLayers-1:0][PivotW-1:0] pivot_a_q;
  logic [MaxLayers-1:0] erase_a_q;
  logic [1:0][PivotW-1:0] least_a_q;

  always_ff @(posedge clk_i) begin
    logic [MaxLayers-1:0][PivotW-1:0] pivot;
    for (int t = 0; t < MaxLayers; t++) begin
      pivot[t] = piv_en_q[4][t] ? piv_q[t] : PivotNone;
      erase_a_q[t] <= piv_en_q[4][t] && (piv_q[t] < PivotW'(floor_q[4]));
    end
    pivot_a_q <= pivot;
    for (int pair = 0; pair < 2; pair++) begin
      least_a_q[pair] <= (pivot[2*pair+1] < pivot[2*pair]) ? pivot[2*pair+1] : pivot[2*pair];
    end
  end

  // Count the erased layers and take the least pivot
  logic [MaxLayers-1:0][PivotW-1:0] pivot_q;
  logic [MaxLayers-1:0] erase_q;
  logic [2:0] count_q;
  logic [PivotW-1:0] pivot_min_q;

  always_ff @(posedge clk_i) begin
    pivot_q <= pivot_a_q;
    erase_q <= erase_a_q;
    count_q <= 3'(erase_a_q[0]) + 3'(erase_a_q[1]) + 3'(erase_a_q[2]) + 3'(erase_a_q[3]);
    pivot_min_q <= (least_a_q[1] < least_a_q[0]) ? least_a_q[1] : least_a_q[0];
  end

  // ---------------------------------------------------------------------------
  // Decision-feedback gain
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [GW-1:0] d2;
    logic tiny;
  } kappa_tag_t;

  logic [1:0][GW-1:0] w;
  logic [1:0][GW-1:0] w_clamp;
  kappa_tag_t [1:0] isq_tag_in;
  logic [1:0] isq_valid;
  logic [1:0][IsqW-1:0] yw;
  logic signed [1:0][IsqExpW-1:0] kw;
  kappa_tag_t [1:0] isq_tag_out;

  // Remove the loading from the last pivot and clamp it
  // One root serves kappa and the slice weight, because the clamp only acts where kappa is
  // pinned to its maximum. The test 16 w <= d_2 is done as 15 d_2 <= 16 load to keep it
  // beside the subtraction.
  always_comb begin
    for (int t = 0; t < 2; t++) begin
      w[t] = d2_i[t] - load_i;
      isq_tag_in[t].d2 = d2_i[t];
      isq_tag_in[t].tiny = ({d2_i[t], 4'b0} - {4'b0, d2_i[t]} <= {load_i, 4'b0});
      if (!isq_tag_in[t].tiny) begin
        w_clamp[t] = w[t];
      end else if (d2_i[t][GW-1:4] != '0) begin
        w_clamp[t] = GW'(d2_i[t][GW-1:4]);
      end else begin
        w_clamp[t] = GW'(1);
      end
    end
  end

  for (genvar t = 0; t < 2; t++) begin : g_isq
    vol_isq #(
        .Cfg  (Cfg),
        .tag_t(kappa_tag_t)
    ) u_isq (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(in_valid_i),
        .x_i    (w_clamp[t]),
        .frac_i (4'd10),
        .tag_i  (isq_tag_in[t]),
        .valid_o(isq_valid[t]),
        .y_o    (yw[t]),
        .k_o    (kw[t]),
        .tag_o  (isq_tag_out[t])
    );
  end

  // Stage 6: square the inverse root
  logic [1:0][2*IsqW-1:0] rw_square_q;
  logic signed [1:0][IsqExpW-1:0] kw6_q;
  kappa_tag_t [1:0] tag6_q;

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < 2; t++) begin
      rw_square_q[t] <= yw[t] * yw[t];
      kw6_q[t] <= kw[t];
      tag6_q[t] <= isq_tag_out[t];
    end
  end

  // Stage 7: round 1/w
  logic [1:0][IsqW-1:0] rw_q;
  logic signed [1:0][IsqExpW-1:0] kw7_q;
  kappa_tag_t [1:0] tag7_q;

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < 2; t++) begin
      rw_q[t]   <= IsqW'((rw_square_q[t] + (2 * IsqW)'(1 << 15)) >> 16);
      kw7_q[t]  <= kw6_q[t];
      tag7_q[t] <= tag6_q[t];
    end
  end

  // Keep 1/w for the slice thresholds
  logic [1:0][IsqW-1:0] winv_m_q;
  logic [1:0][IsqExpW-1:0] winv_e_q;
  logic [3:0][1:0][IsqW-1:0] winv_m_hold_q;
  logic [3:0][1:0][IsqExpW-1:0] winv_e_hold_q;

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < 2; t++) begin
      winv_m_q[t] <= kappa_en_q[6] ? rw_q[t] : '0;
      winv_e_q[t] <= kappa_en_q[6] ? kw7_q[t] : '0;
    end
    winv_m_hold_q <= {winv_m_hold_q[2:0], winv_m_q};
    winv_e_hold_q <= {winv_e_hold_q[2:0], winv_e_q};
  end

  // Stage 8: multiply d_2 by 1/w in halves
  logic [1:0][2*HalfW-1:0] kap_lo_q;
  logic [1:0][GW-HalfW+IsqW-1:0] kap_hi_q;
  logic signed [1:0][IsqExpW-1:0] kw8_q;
  logic [1:0] small8_q;

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < 2; t++) begin
      kap_lo_q[t] <= tag7_q[t].d2[HalfW-1:0] * rw_q[t];
      kap_hi_q[t] <= tag7_q[t].d2[GW-1:HalfW] * rw_q[t];
      kw8_q[t] <= kw7_q[t];
      small8_q[t] <= tag7_q[t].tiny;
    end
  end

  // Stage 9: join the halves
  logic [1:0][KapJoinW-1:0] kap_join_q;
  logic signed [1:0][IsqExpW-1:0] kw9_q;
  logic [1:0] small9_q;

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < 2; t++) begin
      kap_join_q[t] <= (KapJoinW'(kap_hi_q[t]) << HalfW) + KapJoinW'(kap_lo_q[t]);
      kw9_q[t] <= kw8_q[t];
      small9_q[t] <= small8_q[t];
    end
  end

  // Stage 10: round by 2^(15 + 2 kw) and clamp
  logic [1:0][KappaW-1:0] kappa_q;

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < 2; t++) begin
      logic [KapJoinW-1:0] rounded;
      logic [5:0] shift;
      shift   = 6'(7'sd15 + 7'(2 * kw9_q[t]));
      rounded = (kap_join_q[t] + (KapJoinW'(1) << (shift - 1))) >> shift;
      if (!kappa_en_q[8]) begin
        kappa_q[t] <= '0;
      end else if (small9_q[t] || rounded >= KapJoinW'(KappaMax)) begin
        kappa_q[t] <= KappaMax;
      end else if (rounded < KapJoinW'(KappaMin)) begin
        kappa_q[t] <= KappaMin;
      end else begin
        kappa_q[t] <= KappaW'(rounded);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decision-feedback slope
  // ---------------------------------------------------------------------------

  // Multiply l_21 by 1/l_22 in halves, [ordering][part]
  logic signed [1:0][1:0][VHalfW+IsqW:0] v_lo_q;
  logic signed [1:0][1:0][LW-VHalfW+IsqW:0] v_hi_q;
  logic signed [1:0][IsqExpW-1:0] ie1_q;
  logic signed [1:0][1:0][VJoinW-1:0] v_join_q;
  logic signed [1:0][IsqExpW-1:0] ie2_q;

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < 2; t++) begin
      for (int part = 0; part < 2; part++) begin
        v_lo_q[t][part] <= $signed({1'b0, l21_i[t][part][VHalfW-1:0]}) * $signed({1'b0, im2_i[t]});
        v_hi_q[t][part] <= $signed(l21_i[t][part][LW-1:VHalfW]) * $signed({1'b0, im2_i[t]});
      end
      ie1_q[t] <= ie2_i[t];
    end
  end

  // Join the halves
  always_ff @(posedge clk_i) begin
    for (int t = 0; t < 2; t++) begin
      for (int part = 0; part < 2; part++) begin
        v_join_q[t][part] <= (VJoinW'($signed(v_hi_q[t][part])) <<< VHalfW) +
            VJoinW'($signed(v_lo_q[t][part]));
      end
      ie2_q[t] <= ie1_q[t];
    end
  end

  // Round by 2^(16 + ie) and hold until kappa is known
  logic signed [1:0][1:0][VW-1:0] v_q;
  logic signed [6:0][1:0][1:0][VW-1:0] v_delay_q;

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < 2; t++) begin
      for (int part = 0; part < 2; part++) begin
        logic [5:0] shift;
        shift = 6'(7'sd16 + 7'(ie2_q[t]));
        v_q[t][part] <= VW'(($signed(v_join_q[t][part]) + (VJoinW'(1) <<< (shift - 1))) >>> shift);
      end
    end
    v_delay_q <= {v_delay_q[5:0], v_q};
  end

  // Stage 11: multiply by kappa in halves
  logic signed [1:0][1:0][KapHalfW+KappaW:0] dfe_lo_q;
  logic signed [1:0][1:0][VW-KapHalfW+KappaW:0] dfe_hi_q;

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < 2; t++) begin
      for (int part = 0; part < 2; part++) begin
        dfe_lo_q[t][part] <= $signed(
            {1'b0, v_delay_q[6][t][part][KapHalfW-1:0]}
        ) * $signed(
            {1'b0, kappa_q[t]}
        );
        dfe_hi_q[t][part] <= $signed(
            v_delay_q[6][t][part][VW-1:KapHalfW]
        ) * $signed(
            {1'b0, kappa_q[t]}
        );
      end
    end
  end

  // Stage 12: join, round by 2^11 and saturate
  always_ff @(posedge clk_i) begin
    for (int t = 0; t < 2; t++) begin
      for (int part = 0; part < 2; part++) begin
        logic signed [DfeJoinW-1:0] joined;
        logic signed [DfeJoinW-1:0] rounded;
        joined = (DfeJoinW'($signed(dfe_hi_q[t][part])) <<< KapHalfW) +
            DfeJoinW'($signed(dfe_lo_q[t][part]));
        rounded = (joined + DfeJoinW'(1 << 10)) >>> 11;
        if (rounded > DfeJoinW'((1 << (DfeW - 1)) - 1)) begin
          dfe_o[t][part] <= DfeW'((1 << (DfeW - 1)) - 1);
        end else if (rounded < -DfeJoinW'(1 << (DfeW - 1))) begin
          dfe_o[t][part] <= DfeW'(-(1 << (DfeW - 1)));
        end else begin
          dfe_o[t][part] <= DfeW'(rounded);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  logic [1:0][1:0][KappaW-1:0] kappa_hold_q;
  logic [4:0][MaxLayers-1:0][PivotW-1:0] pivot_hold_q;
  logic [4:0][MaxLayers-1:0] erase_hold_q;
  logic [4:0][2:0] count_hold_q;
  logic [4:0][PivotW-1:0] least_hold_q;

  // Hold the early results until the slope is ready
  always_ff @(posedge clk_i) begin
    kappa_hold_q <= {kappa_hold_q[0], kappa_q};
    pivot_hold_q <= {pivot_hold_q[3:0], pivot_q};
    erase_hold_q <= {erase_hold_q[3:0], erase_q};
    count_hold_q <= {count_hold_q[3:0], count_q};
    least_hold_q <= {least_hold_q[3:0], pivot_min_q};
  end

  assign out_valid_o = valid_q[Stages-1];
  assign tag_o = tag_q[Stages-1];
  assign kappa_o = kappa_hold_q[1];
  assign winv_m_o = winv_m_hold_q[3];
  assign winv_e_o = winv_e_hold_q[3];
  assign pivot_o = pivot_hold_q[4];
  assign erase_o = erase_hold_q[4];
  assign count_o = count_hold_q[4];
  assign pivot_min_o = least_hold_q[4];

`ifndef SYNTHESIS
  // The last pivot never falls below the loading
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && (mode_i == ModeExact) && (nt_i == 3'd2)
                   |-> d2_i[0] >= load_i && d2_i[1] >= load_i)
  else $error("vol_chol_post: pivot below the loading");

  // The root of s runs in step with its pipeline, and the rounding of f
  // shifts by at least one
  assert property (@(posedge clk_i) disable iff (!rst_ni) deep_isq_valid == deep_valid_q[DeepRootStage])
  else $error("vol_chol_post: root of s out of step");
  assert property (@(posedge clk_i) disable iff (!rst_ni) deep_valid_q[DeepFracStage] |-> kf2_q[1] >= -4)
  else $error("vol_chol_post: s below the least loading");

  // Both roots run in step with the pipeline
  assert property (@(posedge clk_i) disable iff (!rst_ni) isq_valid == {2{valid_q[4]}})
  else $error("vol_chol_post: root out of step");
`endif

endmodule
