// Pivot step ring of the factorization

module vol_chol_ring
  import vol_pkg::*;
#(
    // Context sizes follow the pivot loop, not the configuration
    // verilator lint_off UNUSEDPARAM
    parameter vol_cfg_t Cfg = VolCfgDefault,
    // verilator lint_on UNUSEDPARAM
    parameter type meta_t = logic,
    // One slot longer than the loop, and odd so that estimates arriving every
    // 4 or 12 cycles land on distinct slots
    parameter int unsigned Slots = 13,
    localparam int unsigned SlotW = $clog2(Slots),
    localparam int unsigned SeqW = SlotW + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic in_valid_i,
    output logic in_ready_o,
    // The poisoned flag of the estimate rides in the context instead
    // verilator lint_off UNUSEDSIGNAL
    input vol_gram_t gram_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [2:0] in_nt_i,
    input vol_mode_e in_mode_i,
    input logic [GW-1:0] in_load_i,
    input meta_t in_meta_i,
    output logic [SeqW-1:0] in_seq_o,
    output logic row_valid_o,
    output logic [SeqW-1:0] row_seq_o,
    output logic [LayerW-1:0] row_t_o,
    output logic [LayerW-1:0] row_r_o,
    output logic [LW-1:0] row_diag_o,
    output logic [2:0][1:0][LW-1:0] row_off_o,
    output logic [IsqW-1:0] row_im_o,
    output logic [IsqExpW-1:0] row_ie_o,
    input logic ret_credit_i,
    output logic ret_valid_o,
    output logic ret_half_o,
    output logic [EstIdxW-1:0] ret_est_o,
    output logic ret_last_o,
    output logic [SlotW-1:0] ret_slot_o,
    output logic [1:0][1:0][LW-1:0] ret_l21_o,
    output logic [1:0][IsqW-1:0] ret_im2_o,
    output logic [1:0][IsqExpW-1:0] ret_ie2_o,
    output logic [2:0][GW-1:0] ret_d1_o,
    output logic [1:0][GW-1:0] ret_d2_o,
    output logic [2:0] ret_nt_o,
    output vol_mode_e ret_mode_o,
    output meta_t ret_meta_o,
    output logic deep_valid_o,
    output logic [SlotW-1:0] deep_slot_o,
    output logic deep_lane_o,
    output logic [GW-1:0] deep_d1_o,
    output logic [GW-1:0] deep_d2_o,
    output logic [1:0][LW-1:0] deep_l21_o
);

  localparam int unsigned StepW = 4;
  localparam int unsigned MatW = GW + 1;
  localparam int unsigned NumOff = 6;
  localparam int unsigned NumCol = 3;
  localparam int unsigned NumVal = 1 + 2 * NumCol;
  localparam int unsigned WriteStage = 11;
  localparam int unsigned SlotRange = 2 ** SlotW;

  // Gram matrix as it arrives, upper triangle (g01 g02 g03 g12 g13 g23)
  typedef struct packed {
    logic [MaxLayers-1:0][GW-1:0]   diag;
    logic [NumOff-1:0][1:0][GW-1:0] off;
  } gram_t;

  // Top-left 3x3 block of the working matrix, the part that a step after the
  // first of an ordering reads or updates
  typedef struct packed {
    logic signed [NumCol-1:0][MatW-1:0]      diag;
    logic signed [NumCol-1:0][1:0][MatW-1:0] off;
  } block_t;

  // ---------------------------------------------------------------------------
  // Steps per estimate
  // ---------------------------------------------------------------------------

  function automatic logic [StepW-1:0] step_count(logic [2:0] nt);
    unique case (nt)
      3'd2: return StepW'(4);
      3'd3: return StepW'(8);
      3'd4: return StepW'(12);
      default: return StepW'(1);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Context slots
  // ---------------------------------------------------------------------------

  // Keep every per-slot array packed, so synthesis builds registers and no
  // memory. The ring writes several slots in one cycle.
  logic [Slots-1:0] busy_q;
  logic [Slots-1:0][StepW-1:0] step_q;
  logic [Slots-1:0][StepW-1:0] nsteps_q;
  logic [Slots-1:0][SeqW-1:0] seq_q;
  logic [Slots-1:0][2:0] nt_q;
  vol_mode_e [Slots-1:0] mode_q;
  logic [Slots-1:0][GW-1:0] load_q;
  logic [Slots-1:0] half_q;
  logic [Slots-1:0][EstIdxW-1:0] est_q;
  logic [Slots-1:0] last_q;
  meta_t [Slots-1:0] meta_q;
  gram_t [Slots-1:0] gram_q;
  logic [Slots-1:0][2:0][1:0][GW-1:0] dsave_q;
  logic [Slots-1:0][1:0][1:0][LW-1:0] l21_q;
  logic [Slots-1:0][1:0][IsqW-1:0] im2_q;
  logic [Slots-1:0][1:0][IsqExpW-1:0] ie2_q;

  // Read the slots through views padded to the range of a slot index. Slot
  // indices stay below Slots, so the zero padding is never read.
  logic [SlotRange-1:0] busy_rd;
  logic [SlotRange-1:0][StepW-1:0] step_rd;
  logic [SlotRange-1:0][StepW-1:0] nsteps_rd;
  logic [SlotRange-1:0][SeqW-1:0] seq_rd;
  logic [SlotRange-1:0][2:0] nt_rd;
  vol_mode_e [SlotRange-1:0] mode_rd;
  logic [SlotRange-1:0][GW-1:0] load_rd;
  logic [SlotRange-1:0] half_rd;
  logic [SlotRange-1:0][EstIdxW-1:0] est_rd;
  logic [SlotRange-1:0] last_rd;
  meta_t [SlotRange-1:0] meta_rd;
  gram_t [SlotRange-1:0] gram_rd;
  logic [SlotRange-1:0][3:0][1:0][GW-1:0] dsave_rd;
  logic [SlotRange-1:0][1:0][1:0][LW-1:0] l21_rd;
  logic [SlotRange-1:0][1:0][IsqW-1:0] im2_rd;
  logic [SlotRange-1:0][1:0][IsqExpW-1:0] ie2_rd;

  assign busy_rd = $bits(busy_rd)'(busy_q);
  assign step_rd = $bits(step_rd)'(step_q);
  assign nsteps_rd = $bits(nsteps_rd)'(nsteps_q);
  assign seq_rd = $bits(seq_rd)'(seq_q);
  assign nt_rd = $bits(nt_rd)'(nt_q);
  assign mode_rd = $bits(mode_rd)'(mode_q);
  assign load_rd = $bits(load_rd)'(load_q);
  assign half_rd = $bits(half_rd)'(half_q);
  assign est_rd = $bits(est_rd)'(est_q);
  assign last_rd = $bits(last_rd)'(last_q);
  assign meta_rd = $bits(meta_rd)'(meta_q);
  assign gram_rd = $bits(gram_rd)'(gram_q);
  assign l21_rd = $bits(l21_rd)'(l21_q);
  assign im2_rd = $bits(im2_rd)'(im2_q);
  assign ie2_rd = $bits(ie2_rd)'(ie2_q);

  // Pad the saved d values to four orderings as well
  always_comb begin
    dsave_rd = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      dsave_rd[slot][2:0] = dsave_q[slot];
    end
  end

  logic [SlotW-1:0] ptr_q;
  logic [SlotW-1:0] ptr_next;
  logic [SlotW-1:0] ptr_ahead;
  logic [ SeqW-1:0] enter_seq_q;
  logic [ SeqW-1:0] retire_seq_q;

  assign ptr_next  = (ptr_q == SlotW'(Slots - 1)) ? '0 : ptr_q + 1'b1;
  assign ptr_ahead = (ptr_next == SlotW'(Slots - 1)) ? '0 : ptr_next + 1'b1;
  assign in_seq_o  = enter_seq_q;

  // ---------------------------------------------------------------------------
  // Next slot
  // ---------------------------------------------------------------------------

  // Read the context of the slot visited next into registers, so that the
  // issue starts from registers and never selects among the slots. Only the
  // slot under the pointer is written, so the copy stays current.
  logic nxt_busy_q;
  logic [StepW-1:0] nxt_step_q;
  logic [StepW-1:0] nxt_nsteps_q;
  logic [SeqW-1:0] nxt_seq_q;
  logic [2:0] nxt_nt_q;
  logic [GW-1:0] nxt_load_q;
  gram_t nxt_gram_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nxt_busy_q <= 1'b0;
    end else begin
      nxt_busy_q <= busy_rd[ptr_next];
    end
  end

  always_ff @(posedge clk_i) begin
    nxt_step_q   <= step_rd[ptr_next];
    nxt_nsteps_q <= nsteps_rd[ptr_next];
    nxt_seq_q    <= seq_rd[ptr_next];
    nxt_nt_q     <= nt_rd[ptr_next];
    nxt_load_q   <= load_rd[ptr_next];
    nxt_gram_q   <= gram_rd[ptr_next];
  end

  // ---------------------------------------------------------------------------
  // Issue stage
  // ---------------------------------------------------------------------------

  logic cur_busy;
  logic cur_done;
  logic retire;
  logic load_new;
  logic issue;
  logic [2:0] step_nt;
  logic [StepW-1:0] step_index;
  logic step_reload;
  gram_t gram_in;
  gram_t gram_src;
  block_t work_back;
  block_t work_issued;
  logic [GW-1:0] step_load;

  assign cur_busy = nxt_busy_q;
  assign cur_done = cur_busy && (nxt_step_q == nxt_nsteps_q);
  assign retire = cur_done && (nxt_seq_q == retire_seq_q) && ret_credit_i;
  assign in_ready_o = !cur_busy || retire;
  assign load_new = in_valid_i && in_ready_o;
  assign issue = load_new || (cur_busy && !cur_done);

  // Start the step from a new estimate or from the copy of the next slot
  always_comb begin
    step_nt = load_new ? in_nt_i : nxt_nt_q;
    step_index = load_new ? '0 : nxt_step_q;
    step_load = load_new ? in_load_i : nxt_load_q;
    gram_in.diag = gram_i.g_diag;
    gram_in.off = gram_i.g_off;
    gram_src = load_new ? gram_in : nxt_gram_q;
  end

  // Turn the ring
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
      busy_q <= '0;
      enter_seq_q <= '0;
      retire_seq_q <= '0;
    end else begin
      ptr_q <= ptr_next;
      if (load_new) begin
        busy_q[ptr_q] <= 1'b1;
        enter_seq_q   <= enter_seq_q + 1'b1;
      end else if (retire) begin
        busy_q[ptr_q] <= 1'b0;
      end
      if (retire) begin
        retire_seq_q <= retire_seq_q + 1'b1;
      end
    end
  end

  // Load a new context
  always_ff @(posedge clk_i) begin
    if (load_new) begin
      nsteps_q[ptr_q] <= step_count(in_nt_i);
      seq_q[ptr_q] <= enter_seq_q;
      nt_q[ptr_q] <= in_nt_i;
      mode_q[ptr_q] <= in_mode_i;
      load_q[ptr_q] <= in_load_i;
      half_q[ptr_q] <= gram_i.half;
      est_q[ptr_q] <= gram_i.est;
      last_q[ptr_q] <= gram_i.last;
      meta_q[ptr_q] <= in_meta_i;
      gram_q[ptr_q] <= gram_src;
    end
    if (issue) begin
      step_q[ptr_q] <= step_index + 1'b1;
    end
  end

  // Permute the Gram matrix or take the write-back, and register the pivot
  // and column of the step
  logic s1_valid;
  logic [SlotW-1:0] s1_slot;
  logic [LayerW-1:0] s1_t;
  logic [LayerW-1:0] s1_row;
  logic signed [MatW-1:0] s1_pivot;
  logic signed [NumCol-1:0][1:0][MatW-1:0] s1_col;
  logic [GW-1:0] s1_load;
  logic signed [NumCol-1:0][MatW-1:0] issued_diag;
  logic signed [NumCol-1:0][1:0][MatW-1:0] issued_off;

  vol_chol_issue #(
      .SlotW(SlotW)
  ) u_issue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .issue_i      (issue),
      .slot_i       (ptr_q),
      .nt_i         (step_nt),
      .step_i       (step_index),
      .load_i       (step_load),
      .gram_diag_i  (gram_src.diag),
      .gram_off_i   (gram_src.off),
      .back_diag_i  (work_back.diag),
      .back_off_i   (work_back.off),
      .reload_o     (step_reload),
      .block_diag_o (issued_diag),
      .block_off_o  (issued_off),
      .pivot_valid_o(s1_valid),
      .pivot_slot_o (s1_slot),
      .pivot_t_o    (s1_t),
      .pivot_row_o  (s1_row),
      .pivot_o      (s1_pivot),
      .pivot_col_o  (s1_col),
      .pivot_load_o (s1_load)
  );

  assign work_issued.diag = issued_diag;
  assign work_issued.off  = issued_off;

  // ---------------------------------------------------------------------------
  // Row of the factor
  // ---------------------------------------------------------------------------

  logic s8_valid;
  logic [SlotW-1:0] s8_slot;
  logic [LayerW-1:0] s8_t;
  logic [LayerW-1:0] s8_row;
  logic [GW-1:0] s8_d;
  logic signed [NumVal-1:0][LW-1:0] s8_l;
  logic [IsqW-1:0] s8_im;
  logic signed [IsqExpW-1:0] s8_ie;
  logic [2:0] s8_nt;
  logic s9_valid_q;
  logic [SlotW-1:0] s9_slot_q;
  logic [LayerW-1:0] s9_row_q;
  logic signed [NumCol-1:0][1:0][LW-1:0] s9_l_q;

  // Floor the pivot, take its inverse square root and scale the column by it
  vol_chol_row #(
      .Cfg  (Cfg),
      .SlotW(SlotW)
  ) u_row (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(s1_valid),
      .slot_i (s1_slot),
      .t_i    (s1_t),
      .row_i  (s1_row),
      .pivot_i(s1_pivot),
      .col_i  (s1_col),
      .load_i (s1_load),
      .valid_o(s8_valid),
      .slot_o (s8_slot),
      .t_o    (s8_t),
      .row_o  (s8_row),
      .d_o    (s8_d),
      .l_o    (s8_l),
      .im_o   (s8_im),
      .ie_o   (s8_ie)
  );

  assign s8_nt = nt_rd[s8_slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s9_valid_q <= 1'b0;
    end else begin
      s9_valid_q <= s8_valid;
    end
  end

  // Data stages from here on load every cycle and the valid travels beside
  // them, which keeps the valid off the data enables
  always_ff @(posedge clk_i) begin
    s9_slot_q <= s8_slot;
    s9_row_q  <= s8_row;
    for (int col = 0; col < NumCol; col++) begin
      s9_l_q[col][0] <= s8_l[1+2*col];
      s9_l_q[col][1] <= s8_l[2+2*col];
    end
  end

  // Hand every row to the entry store
  assign row_valid_o = s9_valid_q;
  assign row_off_o   = s9_l_q;

  always_ff @(posedge clk_i) begin
    row_seq_o  <= seq_rd[s8_slot];
    row_t_o    <= s8_t;
    row_r_o    <= s8_row;
    row_diag_o <= s8_l[0];
    row_im_o   <= s8_im;
    row_ie_o   <= s8_ie;
  end

  // Keep the pivots, l_21 and the inverse pivot of depth 2 that the gain and
  // the layer pivots read. Orderings 2 and 3 share the place of 0 and 1,
  // because only the depth-2 pivots at four layers read them, and those come
  // right after the row that wrote them.
  always_ff @(posedge clk_i) begin
    if (load_new) begin
      l21_q[ptr_q] <= '0;
      im2_q[ptr_q] <= '0;
      ie2_q[ptr_q] <= '0;
    end
    if (s8_valid) begin
      if (s8_t < 2'd3 && s8_row < 2'd2) begin
        dsave_q[s8_slot][s8_t][s8_row[0]] <= s8_d;
      end
      if (s8_row == 2'd1) begin
        l21_q[s8_slot][s8_t[0]] <= {s8_l[2], s8_l[1]};
        im2_q[s8_slot][s8_t[0]] <= s8_im;
        ie2_q[s8_slot][s8_t[0]] <= s8_ie;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Schur update of the rows above
  // ---------------------------------------------------------------------------

  // The block as issued waits in a RAM for the subtraction. The updated
  // block goes back to the issue through two register stages, because the
  // slot comes round again two cycles after stage 11.
  block_t work_in_rdata;
  block_t work_head_q;
  block_t work_next;
  block_t wb_q;
  block_t nxt_work_q;
  logic wb_valid_q;
  logic nxt_work_valid_q;
  logic s11_valid;
  logic [SlotW-1:0] s11_slot;
  logic signed [NumCol-1:0][MatW-1:0] next_diag;
  logic signed [NumCol-1:0][1:0][MatW-1:0] next_off;

  // Read the block as issued at stage 9 and hold it for the subtraction. The
  // RAM spans every value of a slot index, 16 words, which puts it into a
  // macro; 13 words would be 4,095 bits of flip-flops.
  vol_ram_1r1w #(
      .Width($bits(block_t)),
      .Depth(SlotRange)
  ) u_work_ram (
      .clk_i  (clk_i),
      .we_i   (issue),
      .waddr_i(ptr_q),
      .wdata_i(work_issued),
      .re_i   (s9_valid_q),
      .raddr_i(s9_slot_q),
      .rdata_o(work_in_rdata)
  );

  always_ff @(posedge clk_i) begin
    work_head_q <= work_in_rdata;
  end

  // Subtract the products of the new row from the rows above it
  vol_chol_schur #(
      .SlotW(SlotW)
  ) u_schur (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(s9_valid_q),
      .slot_i (s9_slot_q),
      .row_i  (s9_row_q),
      .l_i    (s9_l_q),
      .diag_i (work_head_q.diag),
      .off_i  (work_head_q.off),
      .valid_o(s11_valid),
      .slot_o (s11_slot),
      .diag_o (next_diag),
      .off_o  (next_off)
  );

  assign work_next.diag = next_diag;
  assign work_next.off  = next_off;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
      nxt_work_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= s11_valid;
      nxt_work_valid_q <= wb_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    wb_q <= work_next;
    nxt_work_q <= wb_q;
  end

  assign work_back = nxt_work_q;

  // ---------------------------------------------------------------------------
  // Operands of the layer pivots at depth 2
  // ---------------------------------------------------------------------------

  // A layer that is never at depth 1 takes its pivot from depth 2 of one
  // ordering. Its operands are sent as soon as the step that completes them
  // writes its row, so that the pivot is ready before the estimate retires.
  logic deep_fire;
  logic deep_lane;

  // Pick the step that closes each depth-2 pivot
  always_comb begin
    deep_fire = 1'b0;
    deep_lane = 1'b0;
    if (s8_valid) begin
      if (s8_nt == 3'd3 && s8_t == 2'd1 && s8_row == 2'd1) begin
        deep_fire = 1'b1;
      end
      if (s8_nt == 3'd4 && s8_row == 2'd0 && (s8_t == 2'd0 || s8_t == 2'd2)) begin
        deep_fire = 1'b1;
        deep_lane = s8_t[1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deep_valid_o <= 1'b0;
    end else begin
      deep_valid_o <= deep_fire;
    end
  end

  // At NT 3 the step is depth 2 of ordering 1, and d_1 is the shared one of
  // ordering 0. At NT 4 it is depth 1 of ordering 0 or 2, whose l_21 the
  // step before saved.
  always_ff @(posedge clk_i) begin
    if (deep_fire) begin
      deep_slot_o <= s8_slot;
      deep_lane_o <= deep_lane;
      if (s8_row == 2'd1) begin
        deep_d1_o  <= dsave_rd[s8_slot][0][0];
        deep_d2_o  <= s8_d;
        deep_l21_o <= {s8_l[2], s8_l[1]};
      end else begin
        deep_d1_o  <= s8_d;
        deep_d2_o  <= dsave_rd[s8_slot][s8_t][1];
        deep_l21_o <= l21_rd[s8_slot][0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Retirement
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_valid_o <= 1'b0;
    end else begin
      ret_valid_o <= retire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (retire) begin
      ret_half_o <= half_rd[ptr_q];
      ret_est_o  <= est_rd[ptr_q];
      ret_last_o <= last_rd[ptr_q];
      ret_slot_o <= ptr_q;
      for (int t = 0; t < 3; t++) begin
        ret_d1_o[t] <= dsave_rd[ptr_q][t][0];
      end
      for (int t = 0; t < 2; t++) begin
        ret_d2_o[t] <= dsave_rd[ptr_q][t][1];
      end
      ret_l21_o  <= l21_rd[ptr_q];
      ret_im2_o  <= im2_rd[ptr_q];
      ret_ie2_o  <= ie2_rd[ptr_q];
      ret_nt_o   <= nt_rd[ptr_q];
      ret_mode_o <= mode_rd[ptr_q];
      ret_meta_o <= meta_rd[ptr_q];
    end
  end

`ifndef SYNTHESIS
  // The write-back reaches the issue exactly when the slot comes round
  initial assert (WriteStage + 2 == Slots);

  // Retire in entry order and never past the contexts in flight
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire |-> busy_q[ptr_q])
  else $error("vol_chol_ring: retire of an idle slot");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (enter_seq_q - retire_seq_q) <= SeqW'(Slots))
  else $error("vol_chol_ring: context count out of range");

  // The copy of the next slot matches the slot when it is visited
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   nxt_busy_q == busy_q[ptr_q] && (!nxt_busy_q || nxt_step_q == step_q[ptr_q]))
  else $error("vol_chol_ring: copy of the next slot is stale");

  // Row writes and write-backs never land on the slot being issued, and a
  // write-back belongs to the slot two ahead
  assert property (@(posedge clk_i) disable iff (!rst_ni) s11_valid && issue |-> s11_slot != ptr_q)
  else $error("vol_chol_ring: write-back collides with issue");
  assert property (@(posedge clk_i) disable iff (!rst_ni) s11_valid |-> s11_slot == ptr_ahead)
  else $error("vol_chol_ring: write-back off its slot");
  assert property (@(posedge clk_i) disable iff (!rst_ni) s8_valid && load_new |-> s8_slot != ptr_q)
  else $error("vol_chol_ring: row write collides with a new context");

  // A step after the first of an ordering finds the write-back of its slot
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue && !step_reload |-> nxt_work_valid_q)
  else $error("vol_chol_ring: step issued without the updated block");

  // The block RAM is never read at the slot being written
  assert property (@(posedge clk_i) disable iff (!rst_ni) s9_valid_q && issue |-> s9_slot_q != ptr_q)
  else $error("vol_chol_ring: issued block read at the slot being issued");

  // Depth-2 pivots exist only at three and four layers
  assert property (@(posedge clk_i) disable iff (!rst_ni) deep_fire |-> s8_nt > 3'd2)
  else $error("vol_chol_ring: depth-2 pivot request at two layers or fewer");

  // Hold the input until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && !in_ready_o |=> in_valid_i)
  else $error("vol_chol_ring: input withdrawn");

  // Count the rows written per slot since its estimate entered
  logic [Slots-1:0][StepW-1:0] rows_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_done_q <= '0;
    end else begin
      if (s8_valid) begin
        rows_done_q[s8_slot] <= rows_done_q[s8_slot] + 1'b1;
      end
      if (load_new) begin
        rows_done_q[ptr_q] <= '0;
      end
    end
  end

  // A busy slot takes a new estimate only in the visit that retires the old one
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_new |-> !busy_q[ptr_q] || retire)
  else $error("vol_chol_ring: new estimate over one that has not retired");

  // An estimate retires only after its last row, and its slot takes no row,
  // saved pivot or l_21 between that row and the retirement
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   retire |-> rows_done_q[ptr_q] == nsteps_q[ptr_q])
  else $error("vol_chol_ring: retire before the last row");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s8_valid |-> busy_q[s8_slot] &&
                   rows_done_q[s8_slot] != nsteps_q[s8_slot])
  else $error("vol_chol_ring: dsave_q written while its estimate waits to retire");
`endif

endmodule
