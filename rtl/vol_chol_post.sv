// Decision-feedback gain and layer pivots

module vol_chol_post
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault,
    parameter type tag_t = logic
) (
    input logic clk_i,
    input logic rst_ni,
    input logic in_valid_i,
    input logic [1:0][GW-1:0] d1_i,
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
  logic [3:0][1:0] pivot_en_q;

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
    pivot_en_q <= {
      pivot_en_q[2:0],
      {
        (nt_i == 3'd2) && (mode_i != ModeLinear),
        (nt_i == 3'd1) || ((nt_i == 3'd2) && (mode_i != ModeLinear))
      }
    };
  end

  // ---------------------------------------------------------------------------
  // Layer pivots
  // ---------------------------------------------------------------------------

  logic [1:0][2*HalfW-1:0] piv_lo_q;
  logic [1:0][GW-HalfW+IsqW-1:0] piv_hi_q;
  logic [7:0] cqinv_q;
  logic [7:0] cqinv2_q;
  logic [PivotFloorW-1:0] floor1_q;
  logic [PivotFloorW-1:0] floor2_q;
  logic [PivotFloorW-1:0] floor3_q;
  logic [PivotFloorW-1:0] floor4_q;
  logic [1:0][PivJoinW-1:0] piv_join_q;
  logic [1:0][PivProdW-1:0] piv_prod_q;
  logic [1:0][PivotW-1:0] piv_q;

  // Multiply d_1 by 1/m in halves
  always_ff @(posedge clk_i) begin
    for (int t = 0; t < 2; t++) begin
      piv_lo_q[t] <= d1_i[t][HalfW-1:0] * rm_i;
      piv_hi_q[t] <= d1_i[t][GW-1:HalfW] * rm_i;
    end
    cqinv_q  <= CqInvSqTable[mod_i];
    floor1_q <= floor_i;
  end

  // Join the halves
  always_ff @(posedge clk_i) begin
    for (int t = 0; t < 2; t++) begin
      piv_join_q[t] <= (PivJoinW'(piv_hi_q[t]) << HalfW) + PivJoinW'(piv_lo_q[t]);
    end
    cqinv2_q <= cqinv_q;
    floor2_q <= floor1_q;
  end

  // Multiply by 1/c_q^2
  always_ff @(posedge clk_i) begin
    for (int t = 0; t < 2; t++) begin
      piv_prod_q[t] <= piv_join_q[t] * cqinv2_q;
    end
    floor3_q <= floor2_q;
  end

  // Round to U16.8
  always_ff @(posedge clk_i) begin
    for (int t = 0; t < 2; t++) begin
      logic [PivProdW-1:0] rounded;
      rounded = (piv_prod_q[t] + PivProdW'(1 << 17)) >> 18;
      piv_q[t] <= (rounded > PivProdW'(PivotNone)) ? PivotNone : PivotW'(rounded);
    end
    floor4_q <= floor3_q;
  end

  // Compare with the floor
  logic [MaxLayers-1:0][PivotW-1:0] pivot_q;
  logic [MaxLayers-1:0] erase_q;
  logic [2:0] count_q;
  logic [PivotW-1:0] pivot_min_q;

  always_ff @(posedge clk_i) begin
    logic [MaxLayers-1:0][PivotW-1:0] pivot;
    logic [MaxLayers-1:0] erase;
    logic [PivotW-1:0] least;
    pivot = {MaxLayers{PivotNone}};
    erase = '0;
    least = PivotNone;
    for (int t = 0; t < 2; t++) begin
      if (pivot_en_q[3][t]) begin
        pivot[t] = piv_q[t];
        erase[t] = (piv_q[t] < PivotW'(floor4_q));
        if (piv_q[t] < least) begin
          least = piv_q[t];
        end
      end
    end
    pivot_q <= pivot;
    erase_q <= erase;
    count_q <= 3'(erase[0]) + 3'(erase[1]);
    pivot_min_q <= least;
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
  logic [6:0][MaxLayers-1:0][PivotW-1:0] pivot_hold_q;
  logic [6:0][MaxLayers-1:0] erase_hold_q;
  logic [6:0][2:0] count_hold_q;
  logic [6:0][PivotW-1:0] least_hold_q;

  // Hold the early results until the slope is ready
  always_ff @(posedge clk_i) begin
    kappa_hold_q <= {kappa_hold_q[0], kappa_q};
    pivot_hold_q <= {pivot_hold_q[5:0], pivot_q};
    erase_hold_q <= {erase_hold_q[5:0], erase_q};
    count_hold_q <= {count_hold_q[5:0], count_q};
    least_hold_q <= {least_hold_q[5:0], pivot_min_q};
  end

  assign out_valid_o = valid_q[Stages-1];
  assign tag_o = tag_q[Stages-1];
  assign kappa_o = kappa_hold_q[1];
  assign winv_m_o = winv_m_hold_q[3];
  assign winv_e_o = winv_e_hold_q[3];
  assign pivot_o = pivot_hold_q[6];
  assign erase_o = erase_hold_q[6];
  assign count_o = count_hold_q[6];
  assign pivot_min_o = least_hold_q[6];

`ifndef SYNTHESIS
  // The last pivot never falls below the loading
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && (mode_i == ModeExact) && (nt_i == 3'd2)
                   |-> d2_i[0] >= load_i && d2_i[1] >= load_i)
  else $error("vol_chol_post: pivot below the loading");

  // Both roots run in step with the pipeline
  assert property (@(posedge clk_i) disable iff (!rst_ni) isq_valid == {2{valid_q[4]}})
  else $error("vol_chol_post: root out of step");
`endif

endmodule
