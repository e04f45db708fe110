// Scaled channel and loaded Gram matrix

module vol_gram_prep
  import vol_pkg::*;
#(
    // The multiplier count is set by the estimate rate, not by the configuration
    // verilator lint_off UNUSEDPARAM
    parameter vol_cfg_t Cfg = VolCfgDefault
    // verilator lint_on UNUSEDPARAM
) (
    input logic clk_i,
    input logic rst_ni,
    input logic hdr_valid_i,
    output logic hdr_ready_o,
    input vol_grp_hdr_t hdr_i,
    input logic est_valid_i,
    output logic est_ready_o,
    // Routing fields of the raw estimate are checked by the assertions only
    // verilator lint_off UNUSEDSIGNAL
    input vol_est_raw_t est_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic hdr_valid_o,
    input logic hdr_ready_i,
    output vol_grp_hdr_t hdr_o,
    output logic gram_valid_o,
    input logic gram_ready_i,
    output vol_gram_t gram_o
);

  localparam int unsigned CqW = 16;
  localparam int unsigned ScaleProdW = WhitenW + CqW + 1;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned PairShift = 2 * HsFrac - GFrac;
  localparam int unsigned LowW = 11;
  localparam int unsigned HighW = HsW - LowW;
  localparam int unsigned PartLowW = HsW + LowW + 1;
  localparam int unsigned PartHighW = HsW + HighW;
  localparam int unsigned PairProdW = 2 * HsW;
  localparam int unsigned AntSumW = PairProdW + 1;
  localparam int unsigned PairSumW = PairProdW + 3;
  localparam longint AntSumMin = (longint'(1) <<< (HsW - 1)) - (longint'(1) <<< (2 * HsW - 1));
  localparam longint GramSumMin = longint'(MaxAnt) * AntSumMin;
  localparam int unsigned SlotCntW = 4;
  localparam int unsigned PairIdxW = 4;
  localparam int unsigned OutDepth = 8;
  localparam int unsigned OutPtrW = $clog2(OutDepth);
  localparam int unsigned SlotShort = 4;
  localparam int unsigned SlotLong = 12;
  localparam int unsigned PairSlots = 2 ** PairIdxW;

  // Pair order keeps the later column non-decreasing, so a pair only needs
  // columns that are already scaled. The zeros after the last pair fill the
  // range of the pair index, which passes the last pair when a sequence ends.
  localparam logic [1:0] PairK[PairSlots] = '{
      2'd0,
      2'd0,
      2'd1,
      2'd0,
      2'd1,
      2'd2,
      2'd0,
      2'd1,
      2'd2,
      2'd3,
      2'd0,
      2'd0,
      2'd0,
      2'd0,
      2'd0,
      2'd0
  };
  localparam logic [1:0] PairL[PairSlots] = '{
      2'd0,
      2'd1,
      2'd1,
      2'd2,
      2'd2,
      2'd2,
      2'd3,
      2'd3,
      2'd3,
      2'd3,
      2'd0,
      2'd0,
      2'd0,
      2'd0,
      2'd0,
      2'd0
  };
  localparam logic [2:0] PairOff[PairSlots] = '{
      3'd0,
      3'd0,
      3'd0,
      3'd1,
      3'd3,
      3'd0,
      3'd2,
      3'd4,
      3'd5,
      3'd0,
      3'd0,
      3'd0,
      3'd0,
      3'd0,
      3'd0,
      3'd0
  };

  typedef logic signed [HsW-1:0] hs_part_t;
  typedef logic [MaxAnt-1:0][MaxLayers-1:0][1:0][HsW-1:0] hs_arr_t;

  function automatic logic signed [HsW-1:0] scale_round(logic signed [ScaleProdW-1:0] value,
                                                        logic [ShiftW-1:0] shift);
    logic signed [ScaleProdW:0] rounded;
    logic signed [ScaleProdW:0] limit;
    rounded = ($signed({value[ScaleProdW-1], value}) + ((ScaleProdW + 1)'(1) << (shift - 1))) >>>
        shift;
    limit = (ScaleProdW + 1)'((1 << (HsW - 1)) - 1);
    if (rounded > limit) begin
      return hs_part_t'((1 << (HsW - 1)) - 1);
    end else if (rounded < -limit - 1) begin
      return hs_part_t'(-(1 << (HsW - 1)));
    end
    return hs_part_t'(rounded);
  endfunction

  function automatic logic signed [GW-1:0] gram_round(logic signed [PairSumW-1:0] value,
                                                      logic [GW-1:0] load);
    logic signed [PairSumW:0] rounded;
    logic signed [PairSumW:0] limit;
    rounded = (($signed({value[PairSumW-1], value}) + (PairSumW + 1)'(1 << (PairShift - 1))) >>>
               PairShift) + $signed({{(PairSumW - GW + 1) {1'b0}}, load});
    limit = (PairSumW + 1)'((64'd1 << (GW - 1)) - 1);
    if (rounded > limit) begin
      return {1'b0, {(GW - 1) {1'b1}}};
    end else if (rounded < -limit - 1) begin
      return {1'b1, {(GW - 1) {1'b0}}};
    end
    return GW'(rounded);
  endfunction

  // Widen nt through an unsigned variable. Verilator -O2 inlines int'(nt) * (int'(nt) + 1)
  // as a 3-bit signed multiply, which gives 10 pairs at NT = 3 and 6 at NT = 4.
  function automatic logic [PairIdxW-1:0] pair_count(logic [2:0] nt);
    int unsigned layers;
    layers = 32'(nt);
    return PairIdxW'((layers * (layers + 1)) >> 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Group header
  // ---------------------------------------------------------------------------

  // The next group's header is taken and its loading formed while the current
  // group's estimates still arrive, so a group switch costs no estimate slot
  logic next_valid_q;
  logic [1:0] next_stage_q;
  logic [N0MantW-1:0] next_m_q;
  logic signed [N0ExpW-1:0] next_e_q;
  vol_mod_e next_mod_q;
  logic [2:0] next_nt_q;
  logic [2:0] next_nr_q;
  logic next_half_q;
  logic [Mcq2W-1:0] next_mcq2_q;
  logic [GW-1:0] next_load_q;
  logic cur_open_q;
  logic cur_half_q;
  logic signed [N0ExpW-1:0] grp_e_q;
  vol_mod_e grp_mod_q;
  logic [2:0] grp_nt_q;
  logic [2:0] grp_nr_q;
  logic [GW-1:0] grp_load_q;
  logic hdr_out_valid_q;
  vol_grp_hdr_t hdr_out_q;
  logic hdr_fire;
  logic est_fire;
  logic promote;

  assign hdr_ready_o = !next_valid_q && !hdr_out_valid_q;
  assign hdr_fire = hdr_valid_i && hdr_ready_o;
  assign promote = next_valid_q && next_stage_q[1] && (!cur_open_q || (est_fire && est_i.last));

  // Track the next group and open it after the last estimate of the current one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q <= 1'b0;
      next_stage_q <= '0;
      cur_open_q   <= 1'b0;
    end else begin
      if (hdr_fire) begin
        next_valid_q <= 1'b1;
      end else if (promote) begin
        next_valid_q <= 1'b0;
      end
      next_stage_q <= hdr_fire ? 2'b00 : {next_stage_q[0], next_valid_q};
      if (promote) begin
        cur_open_q <= 1'b1;
      end else if (est_fire && est_i.last) begin
        cur_open_q <= 1'b0;
      end
    end
  end

  // Capture the next group and form its loading
  always_ff @(posedge clk_i) begin
    if (hdr_fire) begin
      next_m_q    <= hdr_i.n0_m;
      next_e_q    <= hdr_i.n0_e;
      next_mod_q  <= hdr_i.job.modulation;
      next_nt_q   <= hdr_i.job.nt;
      next_nr_q   <= hdr_i.job.nr;
      next_half_q <= hdr_i.half;
    end
    if (next_valid_q && !next_stage_q[0]) begin
      next_mcq2_q <= Mcq2W'((32'(next_m_q) * 32'(Cq2Table[next_mod_q]) + 32'(1 << 13)) >> 14);
    end
    if (next_stage_q[0] && !next_stage_q[1]) begin
      next_load_q <= GW'(Mcq2W'(next_mcq2_q + Mcq2W'(32)) >> 6);
    end
  end

  // Move the next group into the open one
  always_ff @(posedge clk_i) begin
    if (promote) begin
      grp_e_q    <= next_e_q;
      grp_mod_q  <= next_mod_q;
      grp_nt_q   <= next_nt_q;
      grp_nr_q   <= next_nr_q;
      grp_load_q <= next_load_q;
      cur_half_q <= next_half_q;
    end
  end

  // Forward the header
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_out_valid_q <= 1'b0;
    end else if (hdr_fire) begin
      hdr_out_valid_q <= 1'b1;
    end else if (hdr_ready_i) begin
      hdr_out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hdr_fire) begin
      hdr_out_q <= hdr_i;
    end
  end

  assign hdr_valid_o = hdr_out_valid_q;
  assign hdr_o = hdr_out_q;

  // ---------------------------------------------------------------------------
  // Estimate slot
  // ---------------------------------------------------------------------------

  logic slot_busy_q;
  logic [SlotCntW-1:0] cyc_q;
  logic [SlotCntW-1:0] slot_len_q;
  logic [MaxAnt-1:0][MaxLayers-1:0][1:0][WhitenW-1:0] raw_q;
  logic [CqW-1:0] slot_cq_q;
  logic [ShiftW-1:0] slot_shift_q;
  logic [2:0] slot_nt_q;
  logic [2:0] slot_nr_q;
  logic [GW-1:0] slot_load_q;
  logic slot_half_q;
  logic [EstIdxW-1:0] slot_est_q;
  logic slot_last_q;
  logic slot_poisoned_q;
  logic [OutPtrW:0] used_q;
  logic out_fire;

  assign est_ready_o = cur_open_q && (!slot_busy_q || cyc_q == slot_len_q - 1) &&
                       (used_q < (OutPtrW + 1)'(OutDepth));
  assign est_fire = est_valid_i && est_ready_o;

  // Run the slot counter
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q <= 1'b0;
      cyc_q <= '0;
      slot_len_q <= SlotCntW'(SlotShort);
    end else if (est_fire) begin
      slot_busy_q <= 1'b1;
      cyc_q <= '0;
      slot_len_q <= (grp_nt_q <= 3'd2) ? SlotCntW'(SlotShort) : SlotCntW'(SlotLong);
    end else if (slot_busy_q) begin
      if (cyc_q == slot_len_q - 1) begin
        slot_busy_q <= 1'b0;
      end
      cyc_q <= cyc_q + 1'b1;
    end
  end

  // Capture the estimate
  always_ff @(posedge clk_i) begin
    if (est_fire) begin
      raw_q <= est_i.h;
      slot_cq_q <= CqTable[grp_mod_q];
      slot_shift_q <= ShiftW'(CqW - HsFrac + int'(grp_e_q));
      slot_nt_q <= grp_nt_q;
      slot_nr_q <= grp_nr_q;
      slot_load_q <= grp_load_q;
      slot_half_q <= est_i.half;
      slot_est_q <= est_i.est;
      slot_last_q <= est_i.last;
      slot_poisoned_q <= est_i.poisoned;
    end
  end

  // ---------------------------------------------------------------------------
  // Channel scaling, one layer column per cycle
  // ---------------------------------------------------------------------------

  logic scale_valid_q;
  logic [1:0] scale_col_q;
  logic scale_last_q;
  logic [ShiftW-1:0] scale_shift_q;
  logic signed [MaxAnt-1:0][1:0][ScaleProdW-1:0] scale_prod_q;
  hs_arr_t hs_q;
  logic scale_issue;

  assign scale_issue = slot_busy_q && (cyc_q < SlotCntW'(slot_nt_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_valid_q <= 1'b0;
    end else begin
      scale_valid_q <= scale_issue;
    end
  end

  // Multiply one column by c_q
  always_ff @(posedge clk_i) begin
    if (scale_issue) begin
      scale_col_q   <= cyc_q[1:0];
      scale_last_q  <= (cyc_q == SlotCntW'(slot_nt_q) - 1);
      scale_shift_q <= slot_shift_q;
      for (int r = 0; r < MaxAnt; r++) begin
        for (int part = 0; part < 2; part++) begin
          if (r < int'(slot_nr_q)) begin
            scale_prod_q[r][part] <=
                ScaleProdW'($signed(raw_q[r][cyc_q[1:0]][part]) * $signed({1'b0, slot_cq_q}));
          end else begin
            scale_prod_q[r][part] <= '0;
          end
        end
      end
    end
  end

  // Round the column and clear the unused ones
  always_ff @(posedge clk_i) begin
    if (scale_valid_q) begin
      for (int r = 0; r < MaxAnt; r++) begin
        for (int part = 0; part < 2; part++) begin
          hs_q[r][scale_col_q][part] <= scale_round(scale_prod_q[r][part], scale_shift_q);
        end
        for (int col = 0; col < MaxLayers; col++) begin
          if (scale_last_q && col > int'(scale_col_q)) begin
            hs_q[r][col] <= '0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Gram pairs, one entry per cycle
  // ---------------------------------------------------------------------------

  logic pair_busy_q;
  logic [PairIdxW-1:0] pair_idx_q;
  logic [PairIdxW-1:0] pair_last_q;
  logic [GW-1:0] pair_load_q;
  logic pair_half_q;
  logic [EstIdxW-1:0] pair_est_q;
  logic pair_grp_last_q;
  logic pair_poisoned_q;
  logic pair_start;

  // Pairs start once column 0 is scaled and may run into the next slot,
  // because a column is only overwritten two cycles after its slot starts
  assign pair_start = slot_busy_q && (cyc_q == SlotCntW'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_busy_q <= 1'b0;
      pair_idx_q  <= '0;
    end else if (pair_start) begin
      pair_busy_q <= 1'b1;
      pair_idx_q  <= '0;
    end else if (pair_busy_q) begin
      if (pair_idx_q == pair_last_q) begin
        pair_busy_q <= 1'b0;
      end
      pair_idx_q <= pair_idx_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_start) begin
      pair_last_q <= pair_count(slot_nt_q) - 1'b1;
      pair_load_q <= slot_load_q;
      pair_half_q <= slot_half_q;
      pair_est_q <= slot_est_q;
      pair_grp_last_q <= slot_last_q;
      pair_poisoned_q <= slot_poisoned_q;
    end
  end

  // Stage A: operands
  typedef struct packed {
    logic first;
    logic last;
    logic diag;
    logic [1:0] k;
    logic [2:0] off;
    logic [GW-1:0] load;
  } pair_meta_t;

  logic opa_valid_q;
  pair_meta_t opa_meta_q;
  logic signed [MaxAnt-1:0][1:0][HsW-1:0] opa_a_q;
  logic signed [MaxAnt-1:0][1:0][HsW-1:0] opa_b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opa_valid_q <= 1'b0;
    end else begin
      opa_valid_q <= pair_busy_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_busy_q) begin
      opa_meta_q.first <= (pair_idx_q == '0);
      opa_meta_q.last <= (pair_idx_q == pair_last_q);
      opa_meta_q.diag <= (PairK[pair_idx_q] == PairL[pair_idx_q]);
      opa_meta_q.k <= PairK[pair_idx_q];
      opa_meta_q.off <= PairOff[pair_idx_q];
      opa_meta_q.load <= pair_load_q;
      for (int r = 0; r < MaxAnt; r++) begin
        opa_a_q[r] <= hs_q[r][PairK[pair_idx_q]];
        opa_b_q[r] <= hs_q[r][PairL[pair_idx_q]];
      end
    end
  end

  // The channel goes to the output queue with the last pair
  logic snapshot;

  assign snapshot = pair_busy_q && (pair_idx_q == pair_last_q);

  // Stage B: partial products. The second operand is split at bit 11, so no
  // multiplier is wider than 21 x 12 at the slow corner.
  logic opb_valid_q;
  pair_meta_t opb_meta_q;
  logic signed [MaxAnt-1:0][3:0][PartLowW-1:0] opb_low_q;
  logic signed [MaxAnt-1:0][3:0][PartHighW-1:0] opb_high_q;
  logic signed [MaxAnt-1:0][3:0][PartLowW-1:0] opb_low;
  logic signed [MaxAnt-1:0][3:0][PartHighW-1:0] opb_high;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opb_valid_q <= 1'b0;
    end else begin
      opb_valid_q <= opa_valid_q;
    end
  end

  // The partial products load in every cycle and count only beside their
  // valid bit, which keeps the valid register off their enables
  always_ff @(posedge clk_i) begin
    if (opa_valid_q) begin
      opb_meta_q <= opa_meta_q;
    end
    opb_low_q  <= opb_low;
    opb_high_q <= opb_high;
  end

  // Stage C: per-antenna sums
  logic opc_valid_q;
  pair_meta_t opc_meta_q;
  logic signed [MaxAnt-1:0][AntSumW-1:0] opc_re_q;
  logic signed [MaxAnt-1:0][AntSumW-1:0] opc_im_q;
  logic signed [MaxAnt-1:0][AntSumW-1:0] opc_re;
  logic signed [MaxAnt-1:0][AntSumW-1:0] opc_im;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opc_valid_q <= 1'b0;
    end else begin
      opc_valid_q <= opb_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (opb_valid_q) begin
      opc_meta_q <= opb_meta_q;
      opc_re_q   <= opc_re;
      opc_im_q   <= opc_im;
    end
  end

  // Stage D: sums over the antennas
  logic opd_valid_q;
  pair_meta_t opd_meta_q;
  logic signed [PairSumW-1:0] opd_re_q;
  logic signed [PairSumW-1:0] opd_im_q;
  logic signed [PairSumW-1:0] opd_re;
  logic signed [PairSumW-1:0] opd_im;

  // Form the products, the antenna terms and their sum for stages B to D
  vol_split_product #(
      .WholeW   (HsW),
      .SplitW   (HsW),
      .LowW     (LowW),
      .ConjSplit(1'b0)
  ) u_product (
      .whole_i  (opa_a_q),
      .split_i  (opa_b_q),
      .low_o    (opb_low),
      .high_o   (opb_high),
      .low_i    (opb_low_q),
      .high_i   (opb_high_q),
      .term_re_o(opc_re),
      .term_im_o(opc_im),
      .term_re_i(opc_re_q),
      .term_im_i(opc_im_q),
      .sum_re_o (opd_re),
      .sum_im_o (opd_im)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opd_valid_q <= 1'b0;
    end else begin
      opd_valid_q <= opc_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (opc_valid_q) begin
      opd_meta_q <= opc_meta_q;
      opd_re_q   <= opd_re;
      opd_im_q   <= opd_im;
    end
  end

  // Stage E: round, load the diagonal and assemble
  logic [MaxLayers-1:0][GW-1:0] asm_diag_q;
  logic [5:0][1:0][GW-1:0] asm_off_q;
  logic [MaxLayers-1:0][GW-1:0] asm_diag_d;
  logic [5:0][1:0][GW-1:0] asm_off_d;
  logic push;

  always_comb begin
    asm_diag_d = opd_meta_q.first ? '0 : asm_diag_q;
    asm_off_d  = opd_meta_q.first ? '0 : asm_off_q;
    if (opd_meta_q.diag) begin
      asm_diag_d[opd_meta_q.k] = gram_round(opd_re_q, opd_meta_q.load);
    end else begin
      asm_off_d[opd_meta_q.off][0] = gram_round(opd_re_q, '0);
      asm_off_d[opd_meta_q.off][1] = gram_round(opd_im_q, '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (opd_valid_q) begin
      asm_diag_q <= asm_diag_d;
      asm_off_q  <= asm_off_d;
    end
  end

  assign push = opd_valid_q && opd_meta_q.last;

  // ---------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------

  vol_gram_t [OutDepth-1:0] out_mem_q;
  logic [OutPtrW-1:0] out_snap_q;
  logic [OutPtrW-1:0] out_wr_q;
  logic [OutPtrW-1:0] out_rd_q;
  logic [OutPtrW:0] out_count_q;

  assign out_fire = gram_valid_o && gram_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_snap_q <= '0;
      out_wr_q <= '0;
      out_rd_q <= '0;
      out_count_q <= '0;
      used_q <= '0;
    end else begin
      if (snapshot) begin
        out_snap_q <= out_snap_q + 1'b1;
      end
      if (push) begin
        out_wr_q <= out_wr_q + 1'b1;
      end
      if (out_fire) begin
        out_rd_q <= out_rd_q + 1'b1;
      end
      out_count_q <= out_count_q + (OutPtrW + 1)'(push) - (OutPtrW + 1)'(out_fire);
      used_q <= used_q + (OutPtrW + 1)'(est_fire) - (OutPtrW + 1)'(out_fire);
    end
  end

  // Write the channel of an entry with its last pair and the Gram matrix four
  // cycles later. A short estimate that follows a two-layer one can reach its
  // last pair before the earlier push, so the two halves of an entry are
  // written at their own pointers.
  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < OutDepth; entry++) begin
      if (snapshot && out_snap_q == OutPtrW'(entry)) begin
        out_mem_q[entry].half <= pair_half_q;
        out_mem_q[entry].est <= pair_est_q;
        out_mem_q[entry].last <= pair_grp_last_q;
        out_mem_q[entry].poisoned <= pair_poisoned_q;
        out_mem_q[entry].hs <= hs_q;
      end
      if (push && out_wr_q == OutPtrW'(entry)) begin
        out_mem_q[entry].g_diag <= asm_diag_d;
        out_mem_q[entry].g_off  <= asm_off_d;
      end
    end
  end

  assign gram_valid_o = (out_count_q != '0);
  assign gram_o = out_mem_q[out_rd_q];

`ifndef SYNTHESIS
  // Hold the header and the Gram output until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni) hdr_valid_o && !hdr_ready_i |=> hdr_valid_o && $stable(
      hdr_o
  ))
  else $error("vol_gram_prep: header dropped");
  assert property (@(posedge clk_i) disable iff (!rst_ni) gram_valid_o && !gram_ready_i |=> gram_valid_o && $stable(
      gram_o
  ))
  else $error("vol_gram_prep: Gram output dropped");

  // Never push into a full queue
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> out_count_q < (OutPtrW + 1)'(OutDepth) ||
                   out_fire)
  else $error("vol_gram_prep: output queue overflow");

  // Pairs of two estimates never overlap
  assert property (@(posedge clk_i) disable iff (!rst_ni) pair_start |-> !pair_busy_q ||
                   pair_idx_q == pair_last_q)
  else $error("vol_gram_prep: pair sequences overlap");

  // Push only entries whose channel is written, and write no channel over a
  // queued entry
  logic [OutPtrW:0] snap_ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_ahead_q <= '0;
    end else begin
      snap_ahead_q <= snap_ahead_q + (OutPtrW + 1)'(snapshot) - (OutPtrW + 1)'(push);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> snap_ahead_q != '0)
  else $error("vol_gram_prep: Gram entry pushed without its channel");
  assert property (@(posedge clk_i) disable iff (!rst_ni) snapshot |-> snap_ahead_q + out_count_q <
                   (OutPtrW + 1)'(OutDepth))
  else $error("vol_gram_prep: channel written over a queued entry");

  // No product of two Hs parts is below -2^40, so a Gram sum stays above -2^43
  // and never reaches the negative saturation of gram_round. The same property
  // is proved in dv/formal.
  assert property (@(posedge clk_i) disable iff (!rst_ni) opd_valid_q |-> opd_re_q >= PairSumW'(GramSumMin) &&
                   opd_im_q >= PairSumW'(GramSumMin))
  else $error("vol_gram_prep: Gram sum below its bound");

  // Estimates carry the half of their header
  assert property (@(posedge clk_i) disable iff (!rst_ni) est_fire |-> est_i.half == cur_half_q)
  else $error("vol_gram_prep: estimate of another half");
`endif

endmodule
