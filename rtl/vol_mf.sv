// Substitution and unconstrained estimate

module vol_mf
  import vol_pkg::*;
#(
    // The sizes of this unit do not depend on the configuration
    // verilator lint_off UNUSEDPARAM
    parameter vol_cfg_t Cfg = VolCfgDefault
    // verilator lint_on UNUSEDPARAM
) (
    input logic clk_i,
    // The reset also gates the assertions, which Verilator takes for a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic re_valid_i,
    output logic re_ready_o,
    input vol_re_mf_t re_i,
    output logic re_valid_o,
    input logic re_ready_i,
    output vol_re_sol_t re_o,
    output logic chb_rd_valid_o,
    input logic chb_rd_ready_i,
    output vol_chb_rd_t chb_rd_o,
    input logic chb_rsp_valid_i,
    // Only the factors, pivots, erase flags and mcq2 are used here
    // verilator lint_off UNUSEDSIGNAL
    input vol_chb_fac_t chb_rsp_i
    // verilator lint_on UNUSEDSIGNAL
);

  // Sizes of the substitution pipeline
  localparam int unsigned Steps = 2 * MaxLayers;
  localparam int unsigned SlotW = $clog2(MfSlots + 1);
  localparam int unsigned OffW = 6;
  localparam int unsigned HalfW = 17;
  localparam int unsigned CHalfW = 14;
  localparam int unsigned TW = 34;
  localparam int unsigned AccW = 57;
  localparam int unsigned CPartW = LW + CHalfW;
  localparam int unsigned SPartW = LW + ShatW;
  localparam int unsigned ScaleProdW = TW + IsqW + 1;
  localparam int unsigned ScaleW = ScaleProdW + 17;
  localparam int unsigned ZHalfW = 13;
  localparam int unsigned ZPartW = ZHalfW + KappaW + 1;
  localparam int unsigned ZProdW = ZW + KappaW + 1;
  // The label stage and this delay must match the eight stages of vol_mf_thr
  localparam int unsigned QuadStages = 7;
  // Stage of the label delay at which the unbiased estimate starts, so that
  // its three stages end at the join
  localparam int unsigned XtStart = QuadStages - 4;
  localparam int unsigned ResultSlotW = $clog2(MfSlots);

  // Factor stores
  localparam int unsigned RowStoreDepth = 32;
  localparam int unsigned ThrStoreDepth = 64;
  localparam int unsigned StoreTagW = $clog2(ThrStoreDepth);
  localparam int unsigned RowAddrW = $clog2(RowStoreDepth);
  localparam int unsigned RowStep = MaxLayers + 1;

  // Per-ordering working set, indexed by virtual depth (the last depth is always index 3)
  typedef struct packed {
    logic last;
    logic linear;
    logic [OrderW-1:0] order;
    logic [2:0] nt;
    vol_mod_e modulation;
    logic dfe_en;
    logic [StoreTagW-1:0] tag;
    logic [ResultSlotW-1:0] slot;
    logic [MaxLayers-1:0][1:0][BW-1:0] b;
    logic [OffW-1:0][1:0][LW-1:0] l;
    logic [MaxLayers-1:0][IsqW-1:0] im;
    logic [MaxLayers-1:0][IsqExpW-1:0] ie;
    logic [KappaW-1:0] kappa;
    logic [MaxLayers-1:0][1:0][CW-1:0] c;
    logic [MaxLayers-1:0][1:0][ShatW-1:0] sh;
    logic [1:0][ZW-1:0] z0;
  } work_t;

  // REs waiting for their factors, or being issued
  localparam int unsigned HoldDepth = 2;
  localparam int unsigned HoldW = $clog2(HoldDepth);

  // Factor fields that substitution and the linear gains use
  typedef struct packed {
    logic [MaxLayers-1:0][LW-1:0] l_diag;
    logic [5:0][1:0][LW-1:0] l_off;
    logic [MaxLayers-1:0][IsqW-1:0] inv_m;
    logic [MaxLayers-1:0][IsqExpW-1:0] inv_e;
    logic [KappaW-1:0] kappa;
  } sub_factor_t;

  typedef struct packed {
    sub_factor_t [MaxOrders-1:0] fac;
    logic [MaxLayers-1:0][PivotW-1:0] pivot;
    logic [MaxLayers-1:0] erase;
    logic [Mcq2W-1:0] mcq2;
  } held_factors_t;

  // Fields that bypass the pipeline
  typedef struct packed {
    vol_re_hdr_t re;
    logic [MaxLayers-1:0] erase;
  } side_t;

  // ---------------------------------------------------------------------------
  // Constant tables
  // ---------------------------------------------------------------------------

  // Layer at each depth of each ordering, [nt-1][order][depth]
  typedef logic [MaxLayers-1:0][MaxOrders-1:0][MaxLayers-1:0][LayerW-1:0] perm_tab_t;

  function automatic perm_tab_t perm_table();
    perm_tab_t tab;
    tab = '0;
    tab[1][1][0] = 2'd1;
    tab[1][0][1] = 2'd1;
    tab[2][0] = {2'd0, 2'd2, 2'd1, 2'd0};
    tab[2][1] = {2'd0, 2'd1, 2'd2, 2'd0};
    tab[2][2] = {2'd0, 2'd0, 2'd2, 2'd1};
    tab[3][0] = {2'd3, 2'd2, 2'd1, 2'd0};
    tab[3][1] = {2'd2, 2'd3, 2'd1, 2'd0};
    tab[3][2] = {2'd1, 2'd0, 2'd3, 2'd2};
    tab[3][3] = {2'd0, 2'd1, 2'd3, 2'd2};
    return tab;
  endfunction

  localparam perm_tab_t Perm = perm_table();

  // ---------------------------------------------------------------------------
  // Arithmetic helpers
  // ---------------------------------------------------------------------------

  // Offset of l(row, col) in the packed lower triangle, depths counted from 0
  function automatic int unsigned off_index(int unsigned row, int unsigned col);
    return row * (row - 1) / 2 + col;
  endfunction

  function automatic logic signed [ScaleW-1:0] sat_signed(logic signed [ScaleW-1:0] value,
                                                          int unsigned width);
    logic signed [ScaleW-1:0] top;
    logic signed [ScaleW-1:0] bottom;
    top = (ScaleW'(1) <<< (width - 1)) - ScaleW'(1);
    bottom = -(ScaleW'(1) <<< (width - 1));
    if (value > top) begin
      return top;
    end else if (value < bottom) begin
      return bottom;
    end
    return value;
  endfunction

  // rnd(value, 16 + exponent) for any signed exponent
  function automatic logic signed [ScaleW-1:0] round_scale(logic signed [ScaleProdW-1:0] value,
                                                           logic signed [IsqExpW-1:0] exponent);
    logic signed [ScaleW-1:0] wide;
    logic [6:0] shift;
    wide  = ScaleW'(value) <<< 16;
    shift = 7'(32 + int'(exponent));
    if (int'(exponent) >= -15) begin
      wide = wide + (ScaleW'(1) <<< (shift - 7'd1));
    end
    return wide >>> shift;
  endfunction

  // Split products of a 34-bit value by a 17-bit mantissa, summed
  function automatic logic signed [ScaleProdW-1:0] join_halves(logic signed [HalfW+IsqW:0] high,
                                                               logic signed [HalfW+IsqW:0] low);
    return (ScaleProdW'(high) <<< HalfW) + ScaleProdW'(low);
  endfunction

  // ---------------------------------------------------------------------------
  // Factor read per RE
  // ---------------------------------------------------------------------------

  vol_re_mf_t [HoldDepth-1:0] hold_re_q;
  held_factors_t [HoldDepth-1:0] hold_fac_q;
  logic [HoldDepth-1:0] hold_full_q;
  logic [HoldDepth-1:0] hold_landed_q;
  logic [HoldW-1:0] hold_wr_q;
  logic [HoldW-1:0] hold_rd_q;
  logic [ChbReadLatency-1:0] pend_valid_q;
  logic [ChbReadLatency-1:0][HoldW-1:0] pend_slot_q;
  // One load enable per ordering and per slot, plus one for the shared fields
  (* keep *) logic [HoldDepth-1:0][MaxOrders:0] land_copy_q;
  logic take;
  logic head_valid;
  vol_re_mf_t head;
  held_factors_t head_factors;
  held_factors_t rsp_factors;

  // Take an RE only with its factor read
  assign chb_rd_valid_o = re_valid_i && !hold_full_q[hold_wr_q];
  assign re_ready_o = !hold_full_q[hold_wr_q] && chb_rd_ready_i;
  assign take = re_valid_i && re_ready_o;

  always_comb begin
    chb_rd_o.half = re_i.re.tok.half;
    chb_rd_o.est = re_i.re.tok.est;
    chb_rd_o.last_sym = re_i.re.tok.last_sym;
    chb_rd_o.last_group = re_i.re.tok.last_group;
  end

  // Keep the fields of the response that this unit uses
  always_comb begin
    for (int t = 0; t < MaxOrders; t++) begin
      rsp_factors.fac[t].l_diag = chb_rsp_i.fac[t].l_diag;
      rsp_factors.fac[t].l_off  = chb_rsp_i.fac[t].l_off;
      rsp_factors.fac[t].inv_m  = chb_rsp_i.fac[t].inv_m;
      rsp_factors.fac[t].inv_e  = chb_rsp_i.fac[t].inv_e;
      rsp_factors.fac[t].kappa  = chb_rsp_i.fac[t].kappa;
    end
    rsp_factors.pivot = chb_rsp_i.pivot;
    rsp_factors.erase = chb_rsp_i.erase;
    rsp_factors.mcq2  = chb_rsp_i.gconst.mcq2;
  end

  // Follow each read to its response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= '0;
    end else begin
      pend_valid_q <= {pend_valid_q[ChbReadLatency-2:0], take};
    end
  end

  // Decode the slot of each response a cycle early, into copies that each
  // load a part of the held factors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_copy_q <= '0;
    end else begin
      for (int h = 0; h < HoldDepth; h++) begin
        land_copy_q[h] <= {(MaxOrders + 1){
          pend_valid_q[ChbReadLatency-2] && (pend_slot_q[ChbReadLatency-2] == HoldW'(h))
        }};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pend_slot_q <= {pend_slot_q[ChbReadLatency-2:0], hold_wr_q};
    if (take) begin
      hold_re_q[hold_wr_q] <= re_i;
    end
    for (int h = 0; h < HoldDepth; h++) begin
      for (int t = 0; t < MaxOrders; t++) begin
        if (land_copy_q[h][t]) begin
          hold_fac_q[h].fac[t] <= rsp_factors.fac[t];
        end
      end
      if (land_copy_q[h][MaxOrders]) begin
        hold_fac_q[h].pivot <= rsp_factors.pivot;
        hold_fac_q[h].erase <= rsp_factors.erase;
        hold_fac_q[h].mcq2  <= rsp_factors.mcq2;
      end
    end
  end

  assign head_valid = hold_full_q[hold_rd_q] && hold_landed_q[hold_rd_q];
  assign head = hold_re_q[hold_rd_q];
  assign head_factors = hold_fac_q[hold_rd_q];

  // ---------------------------------------------------------------------------
  // Issue one ordering per cycle
  // ---------------------------------------------------------------------------

  logic [OrderW-1:0] order_q;
  logic [2:0] order_count;
  logic last_order;
  logic linear;
  logic issue;
  logic sub_issue;
  logic accept;
  logic [SlotW-1:0] in_use_q;
  logic slot_free;
  logic deliver;
  work_t issue_work;
  logic [MaxLayers-1:0][LW-1:0] issue_ld;
  logic [StoreTagW-1:0] tag_q;
  logic [ResultSlotW-1:0] slot_q;
  work_t step_work[Steps+1];
  logic step_valid[Steps+1];

  // A linear RE takes one cycle per layer for its gains but substitutes with
  // the first ordering only
  assign linear = (head.re.tok.job.mode == ModeLinear);
  assign order_count = head.re.tok.job.nt;
  assign last_order = (3'(order_q) + 3'd1 >= order_count);
  assign slot_free = (32'(in_use_q) < MfSlots);
  assign issue = head_valid && (slot_free || order_q != '0);
  assign sub_issue = issue && (!linear || order_q == '0);
  assign accept = issue && last_order;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_full_q <= '0;
      hold_landed_q <= '0;
      hold_wr_q <= '0;
      hold_rd_q <= '0;
    end else begin
      if (take) begin
        hold_full_q[hold_wr_q] <= 1'b1;
        hold_landed_q[hold_wr_q] <= 1'b0;
        hold_wr_q <= hold_wr_q + 1'b1;
      end
      if (chb_rsp_valid_i) begin
        hold_landed_q[pend_slot_q[ChbReadLatency-1]] <= 1'b1;
      end
      if (accept) begin
        hold_full_q[hold_rd_q] <= 1'b0;
        hold_rd_q <= hold_rd_q + 1'b1;
      end
    end
  end

  // Build the working set of the ordering at virtual depths
  always_comb begin
    int unsigned nt;
    int unsigned shift;
    issue_work = '0;
    issue_ld = '0;
    nt = int'(head.re.tok.job.nt);
    if (nt < 1 || nt > MaxLayers) begin
      nt = 1;
    end
    shift = MaxLayers - nt;
    issue_work.last = last_order || linear;
    issue_work.linear = linear;
    issue_work.order = order_q;
    issue_work.nt = 3'(nt);
    issue_work.modulation = head.re.tok.job.modulation;
    issue_work.dfe_en = (head.re.tok.job.mode == ModeExact) && (nt == 2);
    issue_work.tag = tag_q;
    issue_work.slot = slot_q;
    issue_work.kappa = head_factors.fac[order_q].kappa;
    for (int unsigned d = 0; d < MaxLayers; d++) begin
      if (d < nt) begin
        issue_work.b[2'(d+shift)] = head.b[Perm[2'(nt-1)][order_q][d]];
        issue_work.im[2'(d+shift)] = head_factors.fac[order_q].inv_m[d];
        issue_work.ie[2'(d+shift)] = head_factors.fac[order_q].inv_e[d];
        issue_ld[2'(d+shift)] = head_factors.fac[order_q].l_diag[d];
        for (int unsigned k = 0; k < d; k++) begin
          issue_work.l[off_index(d+shift, k+shift)] =
              head_factors.fac[order_q].l_off[off_index(d, k)];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q <= '0;
    end else if (accept) begin
      order_q <= '0;
    end else if (issue) begin
      order_q <= order_q + 1'b1;
    end
  end

  // Number the substituted orderings for the factor stores
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else if (sub_issue) begin
      tag_q <= tag_q + 1'b1;
    end
  end

  // Give each accepted RE the next result slot, in the order of delivery
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else if (accept) begin
      slot_q <= (32'(slot_q) == MfSlots - 1) ? '0 : slot_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Factor stores
  // ---------------------------------------------------------------------------

  // The estimate steps and the threshold read their factor entries here, a cycle
  // ahead, instead of from every stage. A word is read 20 or 33 cycles after its
  // write, inside the depth of its store.
  logic [OffW-1:0][1:0][LW-1:0] row_l;
  logic [OffW-1:0][1:0][LW-1:0] thr_l;
  logic [MaxLayers-1:0][LW-1:0] thr_ld;
  logic row_read;
  logic [RowAddrW-1:0] row_tag;

  vol_ram_1r1w #(
      .Width($bits(row_l)),
      .Depth(RowStoreDepth)
  ) u_row_store (
      .clk_i  (clk_i),
      .we_i   (sub_issue),
      .waddr_i(RowAddrW'(tag_q)),
      .wdata_i(issue_work.l),
      .re_i   (row_read),
      .raddr_i(row_tag),
      .rdata_o(row_l)
  );

  vol_ram_1r1w #(
      .Width($bits(thr_l) + $bits(thr_ld)),
      .Depth(ThrStoreDepth)
  ) u_thr_store (
      .clk_i  (clk_i),
      .we_i   (sub_issue),
      .waddr_i(tag_q),
      .wdata_i({issue_work.l, issue_ld}),
      .re_i   (step_valid[Steps]),
      .raddr_i(step_work[Steps].tag),
      .rdata_o({thr_l, thr_ld})
  );

  // ---------------------------------------------------------------------------
  // Substitution steps: targets c from the last depth up, then the estimate
  // from depth 1 down, four stages each
  // ---------------------------------------------------------------------------

  logic signed [1:0][ZW-1:0] z0_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid[0] <= 1'b0;
    end else begin
      step_valid[0] <= sub_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sub_issue) begin
      step_work[0] <= issue_work;
    end
  end

  for (genvar s = 0; s < Steps; s++) begin : gen_step
    localparam bit IsSh = (s >= MaxLayers);
    localparam int unsigned Depth = IsSh ? s - MaxLayers : MaxLayers - 1 - s;
    localparam int unsigned Terms = IsSh ? Depth : MaxLayers - 1 - Depth;

    work_t work_a;
    work_t work_b;
    work_t work_c;
    logic valid_a;
    logic valid_b;
    logic valid_c;
    logic signed [1:0][TW-1:0] t_q;
    logic signed [1:0][1:0][HalfW+IsqW:0] scale_q;  // [re/im][hi/lo]

    // Advance the valid bits
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_a <= 1'b0;
        valid_b <= 1'b0;
        valid_c <= 1'b0;
        step_valid[s+1] <= 1'b0;
      end else begin
        valid_a <= step_valid[s];
        valid_b <= valid_a;
        valid_c <= valid_b;
        step_valid[s+1] <= valid_c;
      end
    end

    if (!IsSh) begin : gen_target
      logic signed [Terms:0][1:0][1:0][1:0][CPartW-1:0] part_q;  // [term][hi/lo][re/im][pair]

      // Multiply conj(l) by the later targets, each target split in halves
      always_ff @(posedge clk_i) begin
        work_a <= step_work[s];
        part_q <= '0;
        for (int term = 0; term < int'(Terms); term++) begin
          logic signed [LW-1:0] l_re;
          logic signed [LW-1:0] l_im;
          logic signed [CW-1:0] c_re;
          logic signed [CW-1:0] c_im;
          l_re = step_work[s].l[off_index(Depth+1+term, Depth)][0];
          l_im = step_work[s].l[off_index(Depth+1+term, Depth)][1];
          c_re = step_work[s].c[Depth+1+term][0];
          c_im = step_work[s].c[Depth+1+term][1];
          part_q[term][1][0][0] <= l_re * $signed(c_re[CW-1:CHalfW]);
          part_q[term][1][0][1] <= l_im * $signed(c_im[CW-1:CHalfW]);
          part_q[term][1][1][0] <= l_re * $signed(c_im[CW-1:CHalfW]);
          part_q[term][1][1][1] <= l_im * $signed(c_re[CW-1:CHalfW]);
          part_q[term][0][0][0] <= l_re * $signed({1'b0, c_re[CHalfW-1:0]});
          part_q[term][0][0][1] <= l_im * $signed({1'b0, c_im[CHalfW-1:0]});
          part_q[term][0][1][0] <= l_re * $signed({1'b0, c_im[CHalfW-1:0]});
          part_q[term][0][1][1] <= l_im * $signed({1'b0, c_re[CHalfW-1:0]});
        end
      end

      // Subtract from b and round to S24.10
      always_ff @(posedge clk_i) begin
        logic signed [AccW-1:0] acc;
        work_b <= work_a;
        for (int unsigned part = 0; part < 2; part++) begin
          acc = (AccW'($signed(work_a.b[Depth][part])) <<< 10) + AccW'(512);
          for (int term = 0; term < int'(Terms); term++) begin
            if (part == 0) begin
              acc = acc - ((AccW'($signed(part_q[term][1][0][0])) +
                            AccW'($signed(part_q[term][1][0][1]))) <<< CHalfW) -
                  AccW'($signed(part_q[term][0][0][0])) - AccW'($signed(part_q[term][0][0][1]));
            end else begin
              acc = acc - ((AccW'($signed(part_q[term][1][1][0])) -
                            AccW'($signed(part_q[term][1][1][1]))) <<< CHalfW) -
                  AccW'($signed(part_q[term][0][1][0])) + AccW'($signed(part_q[term][0][1][1]));
            end
          end
          t_q[part] <= TW'(sat_signed(ScaleW'(acc >>> 10), TW));
        end
      end
    end else begin : gen_estimate
      logic signed [Terms:0][1:0][1:0][SPartW-1:0] part_q;  // [term][re/im][pair]
      logic [OffW-1:0][1:0][LW-1:0] step_l;

      // Take the factor entries from the row store in the first step that reads them
      if (s == RowStep) begin : gen_row_read
        assign step_l = row_l;
      end else begin : gen_row_carry
        assign step_l = step_work[s].l;
      end

      // Multiply l by the earlier estimates
      always_ff @(posedge clk_i) begin
        work_a   <= step_work[s];
        work_a.l <= step_l;
        part_q   <= '0;
        for (int term = 0; term < int'(Terms); term++) begin
          logic signed [LW-1:0] l_re;
          logic signed [LW-1:0] l_im;
          logic signed [ShatW-1:0] sh_re;
          logic signed [ShatW-1:0] sh_im;
          l_re  = step_l[off_index(Depth, term)][0];
          l_im  = step_l[off_index(Depth, term)][1];
          sh_re = step_work[s].sh[term][0];
          sh_im = step_work[s].sh[term][1];
          part_q[term][0][0] <= l_re * sh_re;
          part_q[term][0][1] <= l_im * sh_im;
          part_q[term][1][0] <= l_re * sh_im;
          part_q[term][1][1] <= l_im * sh_re;
        end
      end

      // Subtract from c and round to S24.10
      always_ff @(posedge clk_i) begin
        logic signed [AccW-1:0] acc;
        work_b <= work_a;
        for (int unsigned part = 0; part < 2; part++) begin
          acc = (AccW'($signed(work_a.c[Depth][part])) <<< 10) + AccW'(512);
          for (int term = 0; term < int'(Terms); term++) begin
            if (part == 0) begin
              acc = acc - AccW'($signed(part_q[term][0][0])) + AccW'($signed(part_q[term][0][1]));
            end else begin
              acc = acc - AccW'($signed(part_q[term][1][0])) - AccW'($signed(part_q[term][1][1]));
            end
          end
          t_q[part] <= TW'(sat_signed(ScaleW'(acc >>> 10), TW));
        end
      end
    end

    // Multiply by the inverse pivot in two halves
    always_ff @(posedge clk_i) begin
      work_c <= work_b;
      for (int unsigned part = 0; part < 2; part++) begin
        scale_q[part][1] <= $signed(t_q[part][TW-1:HalfW]) * $signed({1'b0, work_b.im[Depth]});
        scale_q[part][0] <= $signed(
            {1'b0, t_q[part][HalfW-1:0]}
        ) * $signed(
            {1'b0, work_b.im[Depth]}
        );
      end
    end

    // Round by the pivot exponent and saturate
    always_ff @(posedge clk_i) begin
      step_work[s+1] <= work_c;
      for (int unsigned part = 0; part < 2; part++) begin
        if (!IsSh) begin
          step_work[s+1].c[Depth][part] <=
              CW'(sat_signed(round_scale(join_halves(scale_q[part][1], scale_q[part][0]),
                                         work_c.ie[Depth]), CW));
        end else begin
          step_work[s+1].sh[Depth][part] <=
              ShatW'(sat_signed(round_scale(join_halves(scale_q[part][1], scale_q[part][0]),
                                            work_c.ie[Depth]), ShatW));
        end
      end
      if (s == 1) begin
        step_work[s+1].z0 <= z0_next;
      end
      // Drop the factor entries where a store takes over
      if (s == MaxLayers - 1 || s == Steps - 1) begin
        step_work[s+1].l <= '0;
      end
    end

    // Read the row store for the next step
    if (s == RowStep - 1) begin : gen_row_request
      assign row_read = valid_c;
      assign row_tag  = RowAddrW'(work_c.tag);
    end
  end

  // ---------------------------------------------------------------------------
  // Decision-feedback target from the last-depth target, beside step 1
  // ---------------------------------------------------------------------------

  logic signed [1:0][1:0][HalfW+IsqW:0] zscale_q;
  logic signed [1:0][ZW-1:0] zu_q;
  logic signed [1:0][1:0][ZPartW-1:0] zgain_q;
  logic [KappaW-1:0] zkappa_q;
  logic [KappaW-1:0] zkappa_b_q;
  logic [IsqExpW-1:0] zexp_q;
  logic [2:0] zdfe_q;

  // Multiply c by the inverse pivot of the last depth
  always_ff @(posedge clk_i) begin
    logic signed [TW-1:0] target;
    for (int unsigned part = 0; part < 2; part++) begin
      target = TW'($signed(step_work[1].c[MaxLayers-1][part]));
      zscale_q[part][1] <= $signed(
          target[TW-1:HalfW]
      ) * $signed(
          {1'b0, step_work[1].im[MaxLayers-1]}
      );
      zscale_q[part][0] <= $signed(
          {1'b0, target[HalfW-1:0]}
      ) * $signed(
          {1'b0, step_work[1].im[MaxLayers-1]}
      );
    end
    zexp_q   <= step_work[1].ie[MaxLayers-1];
    zkappa_q <= step_work[1].kappa;
    zdfe_q   <= {zdfe_q[1:0], step_work[1].dfe_en};
  end

  // Round to the S16.10 slice value
  always_ff @(posedge clk_i) begin
    for (int unsigned part = 0; part < 2; part++) begin
      zu_q[part] <= ZW
          '(sat_signed(round_scale(join_halves(zscale_q[part][1], zscale_q[part][0]), zexp_q), ZW));
    end
    zkappa_b_q <= zkappa_q;
  end

  // Apply the gain in two halves
  always_ff @(posedge clk_i) begin
    for (int unsigned part = 0; part < 2; part++) begin
      zgain_q[part][1] <= $signed(zu_q[part][ZW-1:ZHalfW]) * $signed({1'b0, zkappa_b_q});
      zgain_q[part][0] <= $signed({1'b0, zu_q[part][ZHalfW-1:0]}) * $signed({1'b0, zkappa_b_q});
    end
  end

  // Round by 11 bits, only in exact mode with two layers
  always_comb begin
    logic signed [ZProdW-1:0] product;
    for (int unsigned part = 0; part < 2; part++) begin
      product = (ZProdW'($signed(zgain_q[part][1])) <<< ZHalfW) +
          ZProdW'($signed(zgain_q[part][0])) + ZProdW'(1024);
      z0_next[part] = ZW'(sat_signed(ScaleW'(product >>> 11), ZW));
      if (!zdfe_q[2]) begin
        z0_next[part] = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Nearest levels and labels, back to real depths
  // ---------------------------------------------------------------------------

  logic sol_valid_q;
  logic sol_last_q;
  logic sol_linear_q;
  logic [OrderW-1:0] sol_order_q;
  logic [ResultSlotW-1:0] sol_slot_q;
  vol_order_sol_t sol_q;
  logic [MaxLayers-1:0][1:0][ShatW-1:0] sol_shat_q;

  function automatic logic [LevelW-1:0] nearest_level(logic signed [ShatW-1:0] estimate,
                                                      vol_mod_e modulation);
    int level;
    int half;
    half  = int'(levels_per_axis(modulation)) / 2;
    level = (int'(estimate) >>> 11) + half;
    if (level < 0) begin
      level = 0;
    end else if (level > 2 * half - 1) begin
      level = 2 * half - 1;
    end
    return LevelW'(level);
  endfunction

  logic [MaxLayers-1:0][1:0][LevelW-1:0] near_level;

  // Find the nearest level of every virtual depth
  always_comb begin
    for (int unsigned d = 0; d < MaxLayers; d++) begin
      for (int unsigned part = 0; part < 2; part++) begin
        near_level[d][part] =
            nearest_level(step_work[Steps].sh[d][part], step_work[Steps].modulation);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sol_valid_q <= 1'b0;
    end else begin
      sol_valid_q <= step_valid[Steps];
    end
  end

  always_ff @(posedge clk_i) begin
    int unsigned shift;
    int unsigned q;
    logic [1:0][3:0] axis_bits;
    shift = MaxLayers - int'(step_work[Steps].nt);
    q = int'(bits_per_sym(step_work[Steps].modulation));
    sol_last_q <= step_work[Steps].last;
    sol_linear_q <= step_work[Steps].linear;
    sol_order_q <= step_work[Steps].order;
    sol_slot_q <= step_work[Steps].slot;
    sol_q <= '0;
    sol_shat_q <= '0;
    sol_q.z0 <= step_work[Steps].z0;
    for (int unsigned d = 0; d < MaxLayers; d++) begin
      if (d < int'(step_work[Steps].nt)) begin
        sol_q.c[d] <= step_work[Steps].c[2'(d+shift)];
        sol_shat_q[d] <= step_work[Steps].sh[2'(d+shift)];
        for (int unsigned part = 0; part < 2; part++) begin
          axis_bits[part] = LevelBits[step_work[Steps].modulation][near_level[2'(d+shift)][part]];
        end
        for (int unsigned m = 0; m < 4; m++) begin
          if (2 * m < q) begin
            sol_q.nearest[d][q-1-2*m] <= axis_bits[0][m];
            sol_q.nearest[d][q-2-2*m] <= axis_bits[1][m];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Quadratic part of the purge threshold, beside the label stage
  // ---------------------------------------------------------------------------

  logic [MetricW-1:0] quad;

  vol_mf_thr #(
      .Cfg(Cfg)
  ) u_thr (
      .clk_i       (clk_i),
      .nt_i        (step_work[Steps].nt),
      .modulation_i(step_work[Steps].modulation),
      .level_i     (near_level),
      .l_i         (thr_l),
      .ld_i        (thr_ld),
      .c_i         (step_work[Steps].c),
      .quad_o      (quad)
  );

  // Carry the slot and ordering of each label to the join
  typedef struct packed {
    logic [ResultSlotW-1:0] slot;
    logic [OrderW-1:0] order;
    logic last;
    logic linear;
  } join_tag_t;

  logic [QuadStages-1:0] sol_delay_valid_q;
  join_tag_t [QuadStages-1:0] join_delay_q;
  logic [XtStart-1:0] lin_delay_q;
  logic [XtStart:0][MaxLayers-1:0][1:0][ShatW-1:0] shat_delay_q;
  join_tag_t sol_tag;
  join_tag_t join_tag;
  logic join_valid;

  assign sol_tag.slot   = sol_slot_q;
  assign sol_tag.order  = sol_order_q;
  assign sol_tag.last   = sol_last_q;
  assign sol_tag.linear = sol_linear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sol_delay_valid_q <= '0;
    end else begin
      sol_delay_valid_q <= {sol_delay_valid_q[QuadStages-2:0], sol_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    join_delay_q <= {join_delay_q[QuadStages-2:0], sol_tag};
    lin_delay_q  <= {lin_delay_q[XtStart-2:0], sol_linear_q};
    shat_delay_q <= {shat_delay_q[XtStart-1:0], sol_shat_q};
  end

  assign join_valid = sol_delay_valid_q[QuadStages-1];
  assign join_tag   = join_delay_q[QuadStages-1];

  // ---------------------------------------------------------------------------
  // Linear gains, and the unbiased estimate beside the label delay
  // ---------------------------------------------------------------------------

  logic lin_read;
  logic [MaxLayers-1:0][1:0][ShatW-1:0] xlin;
  logic [MaxLayers-1:0][LinWeightW-1:0] xlin_weight;

  // Read the gains one stage ahead of their use, because linear REs can
  // reach the estimate in consecutive cycles
  assign lin_read = sol_delay_valid_q[XtStart-1] && lin_delay_q[XtStart-1];

  vol_mf_lin #(
      .Cfg(Cfg)
  ) u_lin (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .layer_valid_i(issue && linear),
      .layer_i      (LayerW'(order_q)),
      .layer_last_i (last_order),
      .pivot_i      (head_factors.pivot[order_q]),
      .mcq2_i       (head_factors.mcq2),
      .read_i       (lin_read),
      .shat_i       (shat_delay_q[XtStart]),
      .xlin_o       (xlin),
      .weight_o     (xlin_weight)
  );

  // ---------------------------------------------------------------------------
  // Results by slot, delivered in order
  // ---------------------------------------------------------------------------

  logic result_valid;
  logic side_valid;
  vol_order_sol_t [MaxOrders-1:0] result_sol;
  logic [MaxOrders-1:0][MetricW-1:0] result_quad;
  logic [MaxLayers-1:0][1:0][ShatW-1:0] result_xlin;
  logic [MaxLayers-1:0][LinWeightW-1:0] result_weight;
  side_t side_head;
  side_t side_in;
  logic side_full;

  // Write each label row at once, and the threshold part at the join
  vol_mf_result u_result (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .row_valid_i  (sol_valid_q),
      .row_slot_i   (sol_slot_q),
      .row_order_i  (sol_order_q),
      .row_i        (sol_q),
      .join_valid_i (join_valid),
      .join_slot_i  (join_tag.slot),
      .join_order_i (join_tag.order),
      .join_last_i  (join_tag.last),
      .join_linear_i(join_tag.linear),
      .quad_i       (quad),
      .xlin_i       (xlin),
      .weight_i     (xlin_weight),
      .valid_o      (result_valid),
      .pop_i        (deliver),
      .sol_o        (result_sol),
      .quad_o       (result_quad),
      .xlin_o       (result_xlin),
      .weight_o     (result_weight)
  );

  assign side_in.re = head.re;
  assign side_in.erase = head_factors.erase;

  vol_mf_fifo #(
      .Depth (MfSlots),
      .data_t(side_t)
  ) u_side_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (accept),
      .data_i (side_in),
      .full_o (side_full),
      .valid_o(side_valid),
      .pop_i  (deliver),
      .data_o (side_head)
  );

  // Count REs accepted and not yet delivered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_use_q <= '0;
    end else begin
      in_use_q <= in_use_q + SlotW'(accept) - SlotW'(deliver);
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------

  assign re_valid_o = result_valid && side_valid;
  assign deliver = re_valid_o && re_ready_i;

  always_comb begin
    re_o = '0;
    re_o.re = side_head.re;
    re_o.erase = side_head.erase;
    re_o.sol = result_sol;
    re_o.quad = result_quad;
    re_o.xlin = result_xlin;
    re_o.gamma = result_weight;
  end

`ifndef SYNTHESIS
  // Input held until accepted
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   re_valid_i && !re_ready_o |=> re_valid_i && $stable(
      re_i
  ))
  else $error("vol_mf: input changed before it was accepted");

  // Output held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   re_valid_o && !re_ready_i |=> re_valid_o && $stable(
      re_o
  ))
  else $error("vol_mf: output changed before it was taken");

  // Never more REs than slots
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(in_use_q) <= MfSlots)
  else $error("vol_mf: slot count overrun");
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> !side_full)
  else $error("vol_mf: side FIFO overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) join_valid && join_tag.last |->
                   in_use_q != '0)
  else $error("vol_mf: result for an RE that holds no slot");

  // Both FIFOs deliver together
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid |-> side_valid)
  else $error("vol_mf: result without its side fields");

  // The threshold part of an ordering meets its labels
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_valid[Steps] |-> ##(QuadStages + 1) join_valid)
  else $error("vol_mf: threshold part out of step with its labels");

  // Only the first ordering of a linear RE is substituted
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_valid[0] && step_work[0].linear |->
                   step_work[0].order == '0 && step_work[0].last)
  else $error("vol_mf: linear RE substituted with a later ordering");

  // Supported layer counts
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   re_valid_i |-> re_i.re.tok.job.nt >= 3'd1 && re_i.re.tok.job.nt <= 3'(MaxLayers))
  else $error("vol_mf: layer count out of range");

  // Get every factor response at the read latency, into an RE waiting for it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chb_rsp_valid_i == pend_valid_q[ChbReadLatency-1])
  else $error("vol_mf: factor response out of step with its read");
  assert property (@(posedge clk_i) disable iff (!rst_ni) chb_rsp_valid_i |->
                   hold_full_q[pend_slot_q[ChbReadLatency-1]] &&
                   !hold_landed_q[pend_slot_q[ChbReadLatency-1]])
  else $error("vol_mf: factor response for an RE not waiting");
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> head_valid)
  else $error("vol_mf: ordering issued before its factors");

  // Every copy of a load enable follows the response
  for (genvar h = 0; h < HoldDepth; h++) begin : g_land_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) land_copy_q[h] ==
                     {(MaxOrders + 1){chb_rsp_valid_i && pend_slot_q[ChbReadLatency-1] == HoldW'(h)}})
    else $error("vol_mf: a copy of the factor load enable differs from the response");
  end
`endif

endmodule
