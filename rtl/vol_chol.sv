// Ordered Cholesky factors

module vol_chol
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic hdr_valid_i,
    output logic hdr_ready_o,
    input vol_grp_hdr_t hdr_i,
    input logic gram_valid_i,
    output logic gram_ready_o,
    input vol_gram_t gram_i,
    output logic wr_valid_o,
    input logic wr_ready_i,
    output vol_chb_wr_t wr_o,
    output logic const_valid_o,
    input logic const_ready_i,
    output vol_chb_const_t const_o,
    output logic floor_valid_o,
    output logic [JobSeqW-1:0] floor_jseq_o,
    output logic [2:0] floor_count_o,
    output logic [PivotW-1:0] pivot_min_o
);

  // Entries stay allocated from retirement through the 12-cycle gain pipeline
  // until written, so six cover one estimate per 4 cycles with margin
  localparam int unsigned OutDepth = 6;
  localparam int unsigned OutPtrW = $clog2(OutDepth);
  localparam int unsigned OutRange = 2 ** OutPtrW;
  localparam int unsigned RingSlots = 13;
  localparam int unsigned RingSlotW = $clog2(RingSlots);
  localparam int unsigned RingRange = 2 ** RingSlotW;
  localparam int unsigned EntryW = RingSlotW + 1;
  localparam int unsigned Entries = 2 ** EntryW;
  localparam int unsigned RowMaxW = LW * (1 + 2 * (MaxLayers - 1)) + IsqW + IsqExpW;

  // Context fields that ride through the ring untouched
  typedef struct packed {
    logic [JobSeqW-1:0] jseq;
    vol_mod_e modulation;
    logic [IsqW-1:0] rm;
    logic [GW-1:0] load;
    logic [PivotFloorW-1:0] pivot_floor;
    logic poisoned;
  } meta_t;

  // ---------------------------------------------------------------------------
  // Group header and constants
  // ---------------------------------------------------------------------------

  // The next group's constants are formed while the current group's
  // estimates still enter the ring. The group opens once its loading and the
  // inverse of m are known, and K_in and K_out reach the buffer a few cycles
  // later, still well ahead of the group's first factor write.
  logic next_wait_q;
  logic next_send_q;
  logic const_ready_q;
  logic base_ready_q;
  // The clamp flag is counted at ingest, and the estimate count is implied by
  // the last flag of the Gram stream
  // verilator lint_off UNUSEDSIGNAL
  vol_grp_hdr_t next_q;
  vol_grp_hdr_t cur_q;
  // verilator lint_on UNUSEDSIGNAL
  logic cur_open_q;
  logic [GW-1:0] cur_load_q;
  logic [IsqW-1:0] cur_rm_q;
  logic const_start_q;
  logic base_done;
  logic const_done;
  logic [Mcq2W-1:0] mcq2;
  logic [GW-1:0] load;
  logic [IsqW-1:0] rm;
  logic [KinW-1:0] k_in;
  logic [KoutW-1:0] k_out;
  logic hdr_fire;
  logic gram_fire;
  logic promote;

  assign hdr_ready_o = !next_wait_q && !next_send_q;
  assign hdr_fire = hdr_valid_i && hdr_ready_o;
  assign promote = next_wait_q && base_ready_q && (!cur_open_q || (gram_fire && gram_i.last));

  // Track the next group through its constants and its opening
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_wait_q   <= 1'b0;
      next_send_q   <= 1'b0;
      base_ready_q  <= 1'b0;
      const_ready_q <= 1'b0;
      const_start_q <= 1'b0;
      cur_open_q    <= 1'b0;
    end else begin
      const_start_q <= hdr_fire;
      if (hdr_fire) begin
        next_wait_q <= 1'b1;
      end else if (promote) begin
        next_wait_q <= 1'b0;
      end
      if (hdr_fire) begin
        next_send_q <= 1'b1;
      end else if (const_valid_o && const_ready_i) begin
        next_send_q <= 1'b0;
      end
      if (hdr_fire) begin
        base_ready_q <= 1'b0;
      end else if (base_done) begin
        base_ready_q <= 1'b1;
      end
      if (hdr_fire) begin
        const_ready_q <= 1'b0;
      end else if (const_done) begin
        const_ready_q <= 1'b1;
      end
      if (promote) begin
        cur_open_q <= 1'b1;
      end else if (gram_fire && gram_i.last) begin
        cur_open_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (hdr_fire) begin
      next_q <= hdr_i;
    end
    if (promote) begin
      cur_q <= next_q;
      cur_load_q <= load;
      cur_rm_q <= rm;
    end
  end

  vol_chol_const #(
      .Cfg(Cfg)
  ) u_const (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (const_start_q),
      .base_done_o(base_done),
      .m_i        (next_q.n0_m),
      .mod_i      (next_q.job.modulation),
      .scale_i    (next_q.job.llr_scale),
      .done_o     (const_done),
      .mcq2_o     (mcq2),
      .load_o     (load),
      .rm_o       (rm),
      .kin_o      (k_in),
      .kout_o     (k_out)
  );

  // Send the constants ahead of the first entry
  assign const_valid_o = next_send_q && const_ready_q;

  always_comb begin
    const_o.half = next_q.half;
    const_o.gconst.n0_m = next_q.n0_m;
    const_o.gconst.n0_e = next_q.n0_e;
    const_o.gconst.mcq2 = mcq2;
    const_o.gconst.k_in = k_in;
    const_o.gconst.k_out = k_out;
    const_o.gconst.exp_ch = next_q.exp_ch;
    const_o.gconst.exp_sym = next_q.exp_sym;
  end

  // ---------------------------------------------------------------------------
  // Factor ring
  // ---------------------------------------------------------------------------

  meta_t in_meta;
  logic ring_ready;
  logic ret_credit;
  logic ret_valid;
  logic ret_half;
  logic [EstIdxW-1:0] ret_est;
  logic ret_last;
  logic [RingSlotW-1:0] ret_slot;
  logic [1:0][1:0][LW-1:0] ret_l21;
  logic [1:0][IsqW-1:0] ret_im2;
  logic [1:0][IsqExpW-1:0] ret_ie2;
  logic [EntryW-1:0] in_seq;
  logic row_valid;
  logic [EntryW-1:0] row_seq;
  logic [LayerW-1:0] row_t;
  logic [LayerW-1:0] row_r;
  logic [LW-1:0] row_diag;
  logic [2:0][1:0][LW-1:0] row_off;
  logic [IsqW-1:0] row_im;
  logic [IsqExpW-1:0] row_ie;
  logic [2:0][GW-1:0] ret_d1;
  logic [1:0][GW-1:0] ret_d2;
  logic [2:0] ret_nt;
  vol_mode_e ret_mode;
  meta_t ret_meta;
  logic deep_valid;
  logic [RingSlotW-1:0] deep_slot;
  logic deep_lane;
  logic [GW-1:0] deep_d1;
  logic [GW-1:0] deep_d2;
  logic [1:0][LW-1:0] deep_l21;

  assign gram_ready_o = cur_open_q && ring_ready;
  assign gram_fire = gram_valid_i && gram_ready_o;

  always_comb begin
    in_meta.jseq = cur_q.job.jseq;
    in_meta.modulation = cur_q.job.modulation;
    in_meta.rm = cur_rm_q;
    in_meta.load = cur_load_q;
    in_meta.pivot_floor = cur_q.pivot_floor;
    in_meta.poisoned = cur_q.poisoned || gram_i.poisoned;
  end

  vol_chol_ring #(
      .Cfg   (Cfg),
      .meta_t(meta_t),
      .Slots (RingSlots)
  ) u_ring (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (gram_valid_i && cur_open_q),
      .in_ready_o  (ring_ready),
      .gram_i      (gram_i),
      .in_nt_i     (cur_q.job.nt),
      .in_mode_i   (cur_q.job.mode),
      .in_load_i   (cur_load_q),
      .in_meta_i   (in_meta),
      .in_seq_o    (in_seq),
      .row_valid_o (row_valid),
      .row_seq_o   (row_seq),
      .row_t_o     (row_t),
      .row_r_o     (row_r),
      .row_diag_o  (row_diag),
      .row_off_o   (row_off),
      .row_im_o    (row_im),
      .row_ie_o    (row_ie),
      .ret_credit_i(ret_credit),
      .ret_valid_o (ret_valid),
      .ret_half_o  (ret_half),
      .ret_est_o   (ret_est),
      .ret_last_o  (ret_last),
      .ret_slot_o  (ret_slot),
      .ret_l21_o   (ret_l21),
      .ret_im2_o   (ret_im2),
      .ret_ie2_o   (ret_ie2),
      .ret_d1_o    (ret_d1),
      .ret_d2_o    (ret_d2),
      .ret_nt_o    (ret_nt),
      .ret_mode_o  (ret_mode),
      .ret_meta_o  (ret_meta),
      .deep_valid_o(deep_valid),
      .deep_slot_o (deep_slot),
      .deep_lane_o (deep_lane),
      .deep_d1_o   (deep_d1),
      .deep_d2_o   (deep_d2),
      .deep_l21_o  (deep_l21)
  );

  // ---------------------------------------------------------------------------
  // Gain, slope and pivots
  // ---------------------------------------------------------------------------

  logic [OutPtrW-1:0] out_wr_q;
  logic [OutPtrW-1:0] out_rd_q;
  logic [OutPtrW:0] out_alloc_q;
  logic post_valid;
  logic [1:0][KappaW-1:0] post_kappa;
  logic [1:0][1:0][DfeW-1:0] post_dfe;
  logic [1:0][IsqW-1:0] post_winv_m;
  logic [1:0][IsqExpW-1:0] post_winv_e;
  logic [MaxLayers-1:0][PivotW-1:0] post_pivot;
  logic [MaxLayers-1:0] post_erase;
  logic [2:0] post_count;
  logic [PivotW-1:0] post_min;
  logic [OutPtrW-1:0] post_tag;

  // Depth-2 pivots wait per ring slot until the estimate retires
  typedef struct packed {
    logic [RingSlotW-1:0] slot;
    logic lane;
  } deep_tag_t;

  deep_tag_t deep_tag;
  logic deff_valid;
  deep_tag_t deff_tag;
  logic [GW-1:0] deff;
  logic [RingSlots-1:0][1:0][GW-1:0] deff_q;
  logic [RingRange-1:0][1:0][GW-1:0] deff_rd;
  logic [RingSlots-1:0] deep_pending_q;

  assign deep_tag.slot = deep_slot;
  assign deep_tag.lane = deep_lane;

  // Read the pivots through a view padded to the range of a slot index. Slot
  // indices stay below RingSlots, so the zero padding is never read.
  assign deff_rd = $bits(deff_rd)'(deff_q);

  always_ff @(posedge clk_i) begin
    if (deff_valid) begin
      deff_q[deff_tag.slot][deff_tag.lane] <= deff;
    end
  end

  // Track requests without a result, for the assertions only
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deep_pending_q <= '0;
    end else begin
      for (int slot = 0; slot < RingSlots; slot++) begin
        if (deep_valid && deep_slot == RingSlotW'(slot)) begin
          deep_pending_q[slot] <= 1'b1;
        end else if (deff_valid && deff_tag.slot == RingSlotW'(slot)) begin
          deep_pending_q[slot] <= 1'b0;
        end
      end
    end
  end

  vol_chol_post #(
      .Cfg       (Cfg),
      .tag_t     (logic [OutPtrW-1:0]),
      .deep_tag_t(deep_tag_t)
  ) u_post (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .deep_valid_i(deep_valid),
      .deep_tag_i  (deep_tag),
      .deep_d1_i   (deep_d1),
      .deep_d2_i   (deep_d2),
      .deep_l21_i  (deep_l21),
      .deep_valid_o(deff_valid),
      .deep_tag_o  (deff_tag),
      .deep_deff_o (deff),
      .in_valid_i  (ret_valid),
      .d1_i        (ret_d1),
      .deff_i      (deff_rd[ret_slot]),
      .d2_i        (ret_d2),
      .l21_i       (ret_l21),
      .im2_i       (ret_im2),
      .ie2_i       (ret_ie2),
      .load_i      (ret_meta.load),
      .rm_i        (ret_meta.rm),
      .mod_i       (ret_meta.modulation),
      .floor_i     (ret_meta.pivot_floor),
      .nt_i        (ret_nt),
      .mode_i      (ret_mode),
      .tag_i       (out_wr_q),
      .out_valid_o (post_valid),
      .kappa_o     (post_kappa),
      .dfe_o       (post_dfe),
      .winv_m_o    (post_winv_m),
      .winv_e_o    (post_winv_e),
      .pivot_o     (post_pivot),
      .erase_o     (post_erase),
      .count_o     (post_count),
      .pivot_min_o (post_min),
      .tag_o       (post_tag)
  );

  // ---------------------------------------------------------------------------
  // Entry store
  // ---------------------------------------------------------------------------

  // The channel and the factor rows are kept per estimate, at the estimate's
  // place in entry order, from its entry into the ring until its write.
  // Estimates retire in entry order, and the ring and the output queue hold
  // at most 19, so 32 places never wrap onto one in use.
  typedef logic [MaxAnt-1:0][MaxLayers-1:0][1:0][HsW-1:0] hs_t;

  logic [EntryW-1:0] head_seq_q;
  logic [EntryW-1:0] head_next;
  logic out_re;
  logic out_read_q;
  logic wr_fire;
  hs_t head_hs;
  logic [RowMaxW-1:0] row_word;

  assign wr_fire = wr_valid_o && wr_ready_i;
  assign head_next = head_seq_q + EntryW'(wr_fire);
  assign row_word = {row_off, row_diag, row_im, row_ie};

  // Read the channel of the next head every cycle once it has retired
  assign out_re = (out_alloc_q - (OutPtrW + 1)'(wr_fire)) != '0;

  vol_ram_1r1w #(
      .Width($bits(hs_t)),
      .Depth(Entries)
  ) u_hs_ram (
      .clk_i  (clk_i),
      .we_i   (gram_fire),
      .waddr_i(in_seq),
      .wdata_i(gram_i.hs),
      .re_i   (out_re),
      .raddr_i(head_next),
      .rdata_o(head_hs)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_read_q <= 1'b0;
    end else begin
      out_read_q <= out_re;
    end
  end

  // One RAM per depth holds the row of every ordering, the orderings of an
  // estimate at consecutive places. The head reads one ordering per cycle
  // into registers, NT cycles in all, so that a whole entry is never read
  // from the RAMs in one cycle. A new head always reads ordering 0 first, so
  // only the head in place needs its layer count.
  logic [MaxLayers-1:0][RowMaxW-1:0] row_rdata;
  logic [MaxOrders-1:0][MaxLayers-1:0][RowMaxW-1:0] head_row_q;
  logic [2:0] out_nt_q[OutDepth];
  logic [OutRange-1:0][2:0] out_nt_rd;
  logic [2:0] head_nt;
  logic [2:0] fill_t;
  logic [2:0] fill_t_q;
  logic fill_re;
  logic fill_cap_q;
  logic [LayerW-1:0] fill_cap_t_q;
  logic [2:0] fill_cnt_q;

  assign head_nt = out_nt_rd[out_rd_q];
  assign fill_t  = wr_fire ? '0 : fill_t_q;
  assign fill_re = out_re && (wr_fire || fill_t_q < head_nt);

  for (genvar r = 0; r < MaxLayers; r++) begin : g_row
    localparam int unsigned Width = LW * (1 + 2 * r) + IsqW + IsqExpW;

    logic [Width-1:0] rdata;

    vol_ram_1r1w #(
        .Width(Width),
        .Depth(Entries * MaxOrders)
    ) u_row_ram (
        .clk_i  (clk_i),
        .we_i   (row_valid && (row_r == LayerW'(r))),
        .waddr_i({row_seq, row_t}),
        .wdata_i(Width'(row_word)),
        .re_i   (fill_re),
        .raddr_i({head_next, fill_t[LayerW-1:0]}),
        .rdata_o(rdata)
    );

    assign row_rdata[r] = RowMaxW'(rdata);
  end

  // Count the orderings read and taken for the head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_t_q   <= '0;
      fill_cap_q <= 1'b0;
      fill_cnt_q <= '0;
    end else begin
      fill_t_q   <= fill_t + 3'(fill_re);
      fill_cap_q <= fill_re;
      fill_cnt_q <= (wr_fire ? '0 : fill_cnt_q) + 3'(fill_cap_q);
    end
  end

  always_ff @(posedge clk_i) begin
    fill_cap_t_q <= fill_t[LayerW-1:0];
    for (int t = 0; t < MaxOrders; t++) begin
      if (fill_cap_q && fill_cap_t_q == LayerW'(t)) begin
        head_row_q[t] <= row_rdata;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------

  logic [OutRange-1:0] out_done_q;
  logic out_half_q[OutDepth];
  logic [EstIdxW-1:0] out_est_q[OutDepth];
  logic out_last_q[OutDepth];
  logic out_poisoned_q[OutDepth];
  logic [JobSeqW-1:0] out_jseq_q[OutDepth];
  logic [1:0][KappaW-1:0] out_kappa_q[OutDepth];
  logic [1:0][1:0][DfeW-1:0] out_dfe_q[OutDepth];
  logic [1:0][IsqW-1:0] out_winv_m_q[OutDepth];
  logic [1:0][IsqExpW-1:0] out_winv_e_q[OutDepth];
  logic [MaxLayers-1:0][PivotW-1:0] out_pivot_q[OutDepth];
  logic [MaxLayers-1:0] out_erase_q[OutDepth];
  logic [2:0] out_count_q[OutDepth];
  logic [PivotW-1:0] out_min_q[OutDepth];

  // Read the queue through views padded to the range of a pointer. The
  // pointers stay below OutDepth, so the zero padding is never read.
  logic [OutRange-1:0] out_half_rd;
  logic [OutRange-1:0][EstIdxW-1:0] out_est_rd;
  logic [OutRange-1:0] out_last_rd;
  logic [OutRange-1:0] out_poisoned_rd;
  logic [OutRange-1:0][JobSeqW-1:0] out_jseq_rd;
  logic [OutRange-1:0][1:0][KappaW-1:0] out_kappa_rd;
  logic [OutRange-1:0][1:0][1:0][DfeW-1:0] out_dfe_rd;
  logic [OutRange-1:0][1:0][IsqW-1:0] out_winv_m_rd;
  logic [OutRange-1:0][1:0][IsqExpW-1:0] out_winv_e_rd;
  logic [OutRange-1:0][MaxLayers-1:0][PivotW-1:0] out_pivot_rd;
  logic [OutRange-1:0][MaxLayers-1:0] out_erase_rd;
  logic [OutRange-1:0][2:0] out_count_rd;
  logic [OutRange-1:0][PivotW-1:0] out_min_rd;

  always_comb begin
    out_nt_rd = '0;
    out_half_rd = '0;
    out_est_rd = '0;
    out_last_rd = '0;
    out_poisoned_rd = '0;
    out_jseq_rd = '0;
    out_kappa_rd = '0;
    out_dfe_rd = '0;
    out_winv_m_rd = '0;
    out_winv_e_rd = '0;
    out_pivot_rd = '0;
    out_erase_rd = '0;
    out_count_rd = '0;
    out_min_rd = '0;
    for (int entry = 0; entry < OutDepth; entry++) begin
      out_nt_rd[entry] = out_nt_q[entry];
      out_half_rd[entry] = out_half_q[entry];
      out_est_rd[entry] = out_est_q[entry];
      out_last_rd[entry] = out_last_q[entry];
      out_poisoned_rd[entry] = out_poisoned_q[entry];
      out_jseq_rd[entry] = out_jseq_q[entry];
      out_kappa_rd[entry] = out_kappa_q[entry];
      out_dfe_rd[entry] = out_dfe_q[entry];
      out_winv_m_rd[entry] = out_winv_m_q[entry];
      out_winv_e_rd[entry] = out_winv_e_q[entry];
      out_pivot_rd[entry] = out_pivot_q[entry];
      out_erase_rd[entry] = out_erase_q[entry];
      out_count_rd[entry] = out_count_q[entry];
      out_min_rd[entry] = out_min_q[entry];
    end
  end

  // Rows that an ordering computes itself, and rows it shares with the
  // ordering before it
  function automatic logic row_own(logic [2:0] nt, int t, int r);
    unique case (nt)
      3'd2: return t < 2 && r < 2;
      3'd3: return r < 3 && (t != 1 || r > 0) && t < 3;
      3'd4: return t % 2 == 0 || r > 1;
      default: return t == 0 && r == 0;
    endcase
  endfunction

  function automatic logic row_shared(logic [2:0] nt, int t, int r);
    return (nt == 3'd3 && t == 1 && r == 0) || (nt == 3'd4 && t % 2 == 1 && r < 2);
  endfunction

  // Count retirements in flight, so that the ring only retires into a free entry
  assign ret_credit = (out_alloc_q + (OutPtrW + 1)'(ret_valid)) < (OutPtrW + 1)'(OutDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_wr_q <= '0;
      out_rd_q <= '0;
      out_alloc_q <= '0;
      out_done_q <= '0;
      head_seq_q <= '0;
    end else begin
      if (ret_valid) begin
        out_wr_q <= (out_wr_q == OutPtrW'(OutDepth - 1)) ? '0 : out_wr_q + 1'b1;
      end
      if (wr_fire) begin
        out_rd_q <= (out_rd_q == OutPtrW'(OutDepth - 1)) ? '0 : out_rd_q + 1'b1;
        out_done_q[out_rd_q] <= 1'b0;
        head_seq_q <= head_seq_q + 1'b1;
      end
      if (post_valid) begin
        out_done_q[post_tag] <= 1'b1;
      end
      // Hold the padding of the done flags at zero, so that synthesis removes it
      for (int entry = OutDepth; entry < OutRange; entry++) begin
        out_done_q[entry] <= 1'b0;
      end
      out_alloc_q <= out_alloc_q + (OutPtrW + 1)'(ret_valid) - (OutPtrW + 1)'(wr_fire);
    end
  end

  // Store the fields of the retiring estimate and its results
  always_ff @(posedge clk_i) begin
    if (ret_valid) begin
      out_half_q[out_wr_q] <= ret_half;
      out_est_q[out_wr_q] <= ret_est;
      out_last_q[out_wr_q] <= ret_last;
      out_poisoned_q[out_wr_q] <= ret_meta.poisoned;
      out_jseq_q[out_wr_q] <= ret_meta.jseq;
      out_nt_q[out_wr_q] <= ret_nt;
    end
    if (post_valid) begin
      out_kappa_q[post_tag] <= post_kappa;
      out_dfe_q[post_tag] <= post_dfe;
      out_winv_m_q[post_tag] <= post_winv_m;
      out_winv_e_q[post_tag] <= post_winv_e;
      out_pivot_q[post_tag] <= post_pivot;
      out_erase_q[post_tag] <= post_erase;
      out_count_q[post_tag] <= post_count;
      out_min_q[post_tag] <= post_min;
    end
  end

  // Assemble the head entry
  assign wr_valid_o = out_done_q[out_rd_q] && (fill_cnt_q == head_nt);

  always_comb begin
    wr_o.half = out_half_rd[out_rd_q];
    wr_o.est = out_est_rd[out_rd_q];
    wr_o.last = out_last_rd[out_rd_q];
    wr_o.entry.hs = head_hs;
    wr_o.entry.fac = '0;
    for (int t = 0; t < MaxOrders; t++) begin
      for (int r = 0; r < MaxLayers; r++) begin
        logic [RowMaxW-1:0] row;
        row = '0;
        if (row_own(head_nt, t, r)) begin
          row = head_row_q[t][r];
        end else if (row_shared(head_nt, t, r)) begin
          row = head_row_q[t-1][r];
        end
        wr_o.entry.fac[t].inv_e[r]  = row[IsqExpW-1:0];
        wr_o.entry.fac[t].inv_m[r]  = row[IsqExpW+:IsqW];
        wr_o.entry.fac[t].l_diag[r] = row[IsqExpW+IsqW+:LW];
        for (int col = 0; col < r; col++) begin
          for (int part = 0; part < 2; part++) begin
            wr_o.entry.fac[t].l_off[(r*(r-1))/2+col][part] =
                row[IsqExpW+IsqW+LW+(2*col+part)*LW+:LW];
          end
        end
      end
    end
    for (int t = 0; t < 2; t++) begin
      wr_o.entry.fac[t].kappa  = out_kappa_rd[out_rd_q][t];
      wr_o.entry.fac[t].dfe    = out_dfe_rd[out_rd_q][t];
      wr_o.entry.fac[t].winv_m = out_winv_m_rd[out_rd_q][t];
      wr_o.entry.fac[t].winv_e = out_winv_e_rd[out_rd_q][t];
    end
    wr_o.entry.pivot = out_pivot_rd[out_rd_q];
    wr_o.entry.erase = out_erase_rd[out_rd_q];
    wr_o.entry.poisoned = out_poisoned_rd[out_rd_q];
  end

  // Report the pivots of every written estimate
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_valid_o <= 1'b0;
    end else begin
      floor_valid_o <= wr_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_fire) begin
      floor_jseq_o  <= out_jseq_rd[out_rd_q];
      floor_count_o <= out_count_rd[out_rd_q];
      pivot_min_o   <= out_min_rd[out_rd_q];
    end
  end

`ifndef SYNTHESIS
  // Hold the streams until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(
      wr_o
  ))
  else $error("vol_chol: entry dropped");
  assert property (@(posedge clk_i) disable iff (!rst_ni) const_valid_o && !const_ready_i |=> const_valid_o &&
                   $stable(
      const_o
  ))
  else $error("vol_chol: constants dropped");

  // Never retire into an occupied entry
  assert property (@(posedge clk_i) disable iff (!rst_ni) ret_valid |-> out_alloc_q < (OutPtrW + 1)'(OutDepth))
  else $error("vol_chol: output queue overflow");

  // The head was read after its write
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_o |-> out_read_q)
  else $error("vol_chol: head entry not read");
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_re && row_valid |-> row_seq != head_next)
  else $error("vol_chol: row write at the place being read");

  // The head takes no row after it is complete
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_fire |-> !fill_cap_q)
  else $error("vol_chol: row taken for a head being written");
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_re && gram_fire |-> in_seq != head_next)
  else $error("vol_chol: channel write at the place being read");

  // Estimates in flight never wrap the entry store
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (in_seq - head_seq_q) <= EntryW'(RingSlots + OutDepth))
  else $error("vol_chol: entry store overrun");

  // Mark the places that hold an estimate
  logic [Entries-1:0] place_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      place_held_q <= '0;
    end else begin
      if (wr_fire) begin
        place_held_q[head_seq_q] <= 1'b0;
      end
      if (gram_fire) begin
        place_held_q[in_seq] <= 1'b1;
      end
    end
  end

  // A place is taken only when free, and rows and writes find it held
  assert property (@(posedge clk_i) disable iff (!rst_ni) gram_fire |-> !place_held_q[in_seq])
  else $error("vol_chol: place allocated while held");
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_valid |-> place_held_q[row_seq])
  else $error("vol_chol: row written to a free place");
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_fire |-> place_held_q[head_seq_q])
  else $error("vol_chol: entry written from a free place");

  // Results come back in the order of retirement
  assert property (@(posedge clk_i) disable iff (!rst_ni) post_valid |-> !out_done_q[post_tag])
  else $error("vol_chol: result for a finished entry");

  // Depth-2 pivots are ready before their estimate retires
  assert property (@(posedge clk_i) disable iff (!rst_ni) ret_valid |-> !deep_pending_q[ret_slot])
  else $error("vol_chol: depth-2 pivot late for its estimate");

  // Estimates follow the header of their group
  assert property (@(posedge clk_i) disable iff (!rst_ni) gram_fire |-> gram_i.half == cur_q.half)
  else $error("vol_chol: estimate of another half");
`endif

endmodule
