// Trellis contexts and lane drive

module vol_trellis_drive
  import vol_pkg::*;
  import vol_trellis_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic re_valid_i,
    output logic re_ready_o,
    // The linear-mode fields and the sweep's targets are not read
    // verilator lint_off UNUSEDSIGNAL
    input vol_re_cost_t re_i,
    input logic tab_valid_i,
    input vol_tab_line_t tab_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic llr_credit_i,
    output logic idle_o,
    output logic pass_valid_o,
    output vol_pass_t pass_o,
    output vol_lane_in_t [Cfg.lanes-1:0] lane_o,
    output logic [Cfg.lanes-1:0] absent_o,
    output logic last_depth_o,
    output vol_sel_head_t sel_head_o,
    output vol_last_head_t last_head_o,
    output vol_tr_meta_t meta_o,
    input logic set_valid_i,
    // Only the context, step and layer count of a stored set are read
    // verilator lint_off UNUSEDSIGNAL
    input vol_tr_meta_t set_meta_i,
    // verilator lint_on UNUSEDSIGNAL
    input vol_tr_lane_set_t set_i,
    output logic fac_we_o,
    output logic [TrCtxW+TrPairW-1:0] fac_addr_o,
    output vol_tr_fac_t [1:0] fac_o,
    input logic release_i,
    output vol_llr_ctx_t [TrContexts-1:0] llr_ctx_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned LanesLog2 = $clog2(Lanes);
  localparam int unsigned CountW = $clog2(TrContexts + 1);
  localparam int unsigned Flight = (LaneReInFlight < TrContexts) ? LaneReInFlight : TrContexts;
  localparam int unsigned PairCountW = $clog2(TrSteps / 2 + 1);

  // Job fields of a started RE, for its search shape
  typedef struct packed {
    logic [2:0] nt;
    vol_mod_e modulation;
    logic purge_en;
    logic [4:0] u;
    logic [4:0] p;
  } job_t;

  // Search shape of one depth
  typedef struct packed {
    logic [2:0] slots_log2;   // log2 of the padded slots slots_before the step
    logic [4:0] pd;
    logic [2:0] passes_log2;
  } depth_shape_t;

  // Context fields fixed at the start of an RE
  typedef struct packed {
    logic [2:0] nt;
    vol_mod_e modulation;
    logic [2:0] ulog2;
    logic purge_en;
    depth_shape_t [MaxLayers-1:0] shape;
  } ctx_info_t;

  // Step found for the next issue slot
  typedef struct packed {
    logic [TrCtxW-1:0] ctx;
    logic [TrStepW-1:0] step;
    logic [2:0] nt;
    vol_mod_e modulation;
    logic last;
    logic [TrPassW-1:0] pass_last;
  } cand_t;

  // ---------------------------------------------------------------------------
  // Shape helpers
  // ---------------------------------------------------------------------------

  function automatic logic [2:0] log2_ceil(logic [4:0] value);
    logic [2:0] result;
    result = 3'd4;
    for (int n = 3; n >= 0; n--) begin
      if (32'(value) <= (1 << n)) result = 3'(n);
    end
    return result;
  endfunction

  function automatic logic [3:0] mod_log2(vol_mod_e modulation);
    return 4'(2 * (int'(modulation) + 1));
  endfunction

  function automatic ctx_info_t build_info(logic [2:0] nt, vol_mod_e modulation, logic purge_en,
                                           logic [4:0] u, logic [4:0] p);
    ctx_info_t info;
    int unsigned points;
    int unsigned sub_nodes;
    int unsigned product;
    int unsigned slots_before;
    logic [4:0] pd;
    int passes_log2;
    info.nt = nt;
    info.modulation = modulation;
    info.purge_en = purge_en;
    info.ulog2 = 3'd0;
    for (int n = 1; n <= 4; n++) begin
      if (u == 5'(1 << n)) info.ulog2 = 3'(n);
    end
    points = 1 << mod_log2(modulation);
    sub_nodes = points >> info.ulog2;
    product = int'(u) * int'(p);
    if (product > TrSlots) product = TrSlots;
    for (int d = 0; d < MaxLayers; d++) begin
      slots_before = (d == 0) ? 1 : (d == 1) ? ((product < points) ? product : points) : product;
      pd = (int'(p) < slots_before * sub_nodes) ? p : 5'(slots_before * sub_nodes);
      info.shape[d].slots_log2 = log2_ceil(5'(slots_before));
      info.shape[d].pd = pd;
      passes_log2 = int'(info.shape[d].slots_log2) + int'(mod_log2(modulation)) - LanesLog2;
      info.shape[d].passes_log2 = (passes_log2 > 0) ? 3'(passes_log2) : 3'd0;
    end
    return info;
  endfunction

  // Final passes of one ordering
  function automatic logic [2:0] out_passes(vol_mod_e modulation);
    int shift;
    shift = 4 + int'(modulation) + 1 - LanesLog2;
    return (shift > 0) ? 3'(1 << shift) : 3'd1;
  endfunction

  // ---------------------------------------------------------------------------
  // Contexts
  // ---------------------------------------------------------------------------

  logic [TrContexts-1:0] ctx_valid_q;
  logic [TrContexts-1:0] ctx_info_ok_q;
  ctx_info_t [TrContexts-1:0] ctx_info_q;
  logic [TrContexts-1:0][MaxOrders-1:0][MetricW-1:0] ctx_thr_q;
  vol_llr_ctx_t [TrContexts-1:0] ctx_llr_q;
  logic [TrContexts-1:0][TrSteps-1:0] ready_q;
  logic [TrContexts-1:0][TrSteps-1:0] issued_q;
  logic [TrCtxW-1:0] head_q;
  logic [TrCtxW-1:0] tail_q;
  logic [CountW-1:0] count_q;
  logic [TrCtxW-1:0] last_ptr_q;
  logic [2:0] last_count_q;

  logic start;
  logic [2:0] re_nt;
  logic [PairCountW-1:0] target_pairs;
  logic shape_q;
  logic [TrCtxW-1:0] shape_ctx_q;
  job_t shape_job_q;

  assign re_nt = re_i.re.tok.job.nt;

  // Take an RE with credit and a free context
  // Its step pivots, factors and costs are already in the context's memories, written
  // by the table lines that went ahead of it. It waits while more than the last target
  // pair of the RE before is left to write.
  assign start = re_valid_i && llr_credit_i && (32'(count_q) < Flight) &&
      target_pairs <= PairCountW'(1);
  assign re_ready_o = start;
  assign idle_o = (count_q == '0);

  // Keep the job fields for the search shape, derived one cycle later off the input path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shape_q <= 1'b0;
    end else begin
      shape_q <= start;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      shape_ctx_q <= head_q;
      shape_job_q.nt <= re_nt;
      shape_job_q.modulation <= re_i.re.tok.job.modulation;
      shape_job_q.purge_en <= re_i.re.tok.job.purge_en;
      shape_job_q.u <= re_i.re.tok.job.u;
      shape_job_q.p <= re_i.re.tok.job.p;
    end
  end

  // Pass the partial sum factors of the lines to the update
  assign fac_we_o   = tab_valid_i;
  assign fac_addr_o = {TrCtxW'(tab_i.slot), TrPairW'(tab_i.index)};
  assign fac_o      = tab_i.fac;

  // ---------------------------------------------------------------------------
  // Step choice
  // ---------------------------------------------------------------------------

  logic a_valid_q;
  vol_tr_token_t a_q;
  logic [TrPassW-1:0] a_pass_last_q;
  logic a_pass_end;
  logic choose;
  logic [TrContexts-1:0][TrSteps-1:0] eligible;
  logic [TrContexts-1:0] ctx_eligible;
  logic [MaxLayers-1:0][TrContexts-1:0] depth_eligible;
  logic found;
  logic [TrCtxW-1:0] pick_ctx;
  logic [TrStepW-1:0] pick_step;
  logic [2:0] space_q;
  logic [2:0] space;
  cand_t pick;
  logic cand_valid_q;
  cand_t cand_q;
  vol_tr_token_t cand_token;
  logic take;
  logic next_last_end;
  vol_mod_e next_modulation;
  logic [2:0] space_next;
  logic part2_wait;
  logic part2_read;
  logic part2_busy;
  logic [2**TrStepW-1:0] cand_part2;

  assign a_pass_end = a_valid_q && (a_q.pass == a_pass_last_q);
  assign choose = !a_valid_q || a_pass_end;

  // Take the step chosen in the cycle before
  // The choice is registered to keep the context search off the issue path. A step found
  // one cycle early stays eligible, except a last-depth step that the spacing now holds back.
  assign take = choose && cand_valid_q && (!cand_q.last || cand_q.pass_last >= TrPassW'(space));

  // Hold last-depth steps apart by the final passes of the one before
  assign space = (a_pass_end && a_q.info.last) ? out_passes(a_q.meta.modulation) - 3'd1 : space_q;

  // Predict the spacing of the next cycle, when the step found now is taken
  assign next_last_end = choose ? take && cand_q.last && cand_q.pass_last == '0 :
      a_q.info.last && (a_q.pass + 1'b1) == a_pass_last_q;
  assign next_modulation = choose ? cand_q.modulation : a_q.meta.modulation;
  assign space_next = next_last_end ? out_passes(
      next_modulation
  ) - 3'd1 : (space != '0) ? space - 3'd1 : '0;

  // Pad the part 2 readers to the step index range, so that no read passes their end
  assign cand_part2 = (2 ** TrStepW)'(step_part2(cand_q.nt));

  // Hold back part 2 readers while the part 2 store is taken
  // The arriving sets stay out of the choice, because they come late in the cycle. The
  // take of a part 2 reader is stood for by its registered terms, which cover it, to keep
  // the take off this path.
  assign part2_busy = part2_wait || part2_read ||
      (cand_valid_q && (!a_valid_q || a_q.last) && cand_part2[cand_q.step]);

  always_comb begin
    logic [2:0] nt;
    logic [2:0] last_passes_log2;
    for (int c = 0; c < TrContexts; c++) begin
      nt = ctx_info_q[c].nt;
      last_passes_log2 = ctx_info_q[c].shape[2'(nt-3'd1)].passes_log2;
      eligible[c] = ready_q[c] & ~issued_q[c];
      if (take && cand_q.ctx == TrCtxW'(c)) begin
        eligible[c][cand_q.step] = 1'b0;
      end
      if (!(ctx_valid_q[c] && ctx_info_ok_q[c])) begin
        eligible[c] = '0;
      end
      if (part2_busy) begin
        eligible[c] = eligible[c] & ~step_part2(nt);
      end
      if (!(TrCtxW'(c) == last_ptr_q && (32'(1) << last_passes_log2) > 32'(space_next))) begin
        eligible[c] = eligible[c] & ~step_lasts(nt);
      end
      for (int d = 0; d < MaxLayers; d++) begin
        depth_eligible[d][c] = |(eligible[c] & step_depths(nt, 2'(d)));
      end
    end
  end

  // Take the lowest depth, then the oldest context, then its lowest step
  // Earlier depths go first, so every depth but the last issues at a fixed time after its RE
  // starts. At the slot of 12 no cycle is spare, and a root step that slips is never made up.
  always_comb begin
    logic [TrContexts-1:0] younger;
    logic [TrContexts-1:0] order_mask;
    ctx_eligible = '0;
    for (int d = MaxLayers - 1; d >= 0; d--) begin
      if (depth_eligible[d] != '0) ctx_eligible = depth_eligible[d];
    end
    younger = ctx_eligible & ~((TrContexts'(1) << tail_q) - 1'b1);
    order_mask = (younger != '0) ? younger : ctx_eligible;
    found = ctx_eligible != '0;
    pick_ctx = '0;
    for (int c = TrContexts - 1; c >= 0; c--) begin
      if (order_mask[c]) pick_ctx = TrCtxW'(c);
    end
    pick_step = '0;
    for (int s = TrSteps - 1; s >= 0; s--) begin
      if (eligible[pick_ctx][s]) pick_step = TrStepW'(s);
    end
  end

  always_comb begin
    logic [1:0] depth;
    pick.ctx = pick_ctx;
    pick.step = pick_step;
    pick.nt = ctx_info_q[pick_ctx].nt;
    pick.modulation = ctx_info_q[pick_ctx].modulation;
    depth = step_info(pick.nt, pick_step).depth;
    pick.last = step_info(pick.nt, pick_step).last;
    pick.pass_last = TrPassW'((1 << ctx_info_q[pick_ctx].shape[depth].passes_log2) - 1);
  end

  // Build the first pass of the step taken
  always_comb begin
    ctx_info_t info;
    logic [OrderW-1:0] order;
    logic [MetricW-1:0] first_thr;
    logic [MetricW-1:0] second_thr;
    info = ctx_info_q[cand_q.ctx];
    cand_token = '0;
    cand_token.first = 1'b1;
    cand_token.info = step_info(info.nt, cand_q.step);
    cand_token.meta.ctx = cand_q.ctx;
    cand_token.meta.step = cand_q.step;
    cand_token.meta.nt = info.nt;
    cand_token.meta.modulation = info.modulation;
    cand_token.meta.ulog2 = info.ulog2;
    cand_token.slots_log2 = info.shape[cand_token.info.depth].slots_log2;
    cand_token.pd = info.shape[cand_token.info.depth].pd;
    cand_token.purge_en = info.purge_en;
    order = cand_token.info.order;
    first_thr = ctx_thr_q[cand_q.ctx][order];
    second_thr = ctx_thr_q[cand_q.ctx][order|OrderW'(1)];
    cand_token.threshold = (cand_token.info.shared && second_thr > first_thr) ? second_thr :
        first_thr;
    cand_token.last = cand_q.pass_last == '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q    <= 1'b0;
      cand_valid_q <= 1'b0;
      space_q      <= '0;
    end else begin
      if (choose) begin
        a_valid_q <= take;
      end
      cand_valid_q <= found;
      space_q <= (space != '0) ? space - 3'd1 : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    cand_q <= pick;
    if (choose) begin
      a_q <= cand_token;
      a_pass_last_q <= cand_q.pass_last;
    end else begin
      a_q.pass  <= a_q.pass + 1'b1;
      a_q.first <= 1'b0;
      a_q.last  <= (a_q.pass + 1'b1) == a_pass_last_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Context bookkeeping
  // ---------------------------------------------------------------------------

  logic pick_last;
  logic [TrSteps-1:0] set_children;

  assign pick_last = take && cand_q.last;
  assign set_children = step_children(set_meta_i.nt, set_meta_i.step);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_valid_q   <= '0;
      ctx_info_ok_q <= '0;
      ready_q       <= '0;
      issued_q      <= '0;
      head_q        <= '0;
      tail_q        <= '0;
      count_q       <= '0;
      last_ptr_q    <= '0;
      last_count_q  <= '0;
    end else begin
      if (start) begin
        ctx_valid_q[head_q]   <= 1'b1;
        ctx_info_ok_q[head_q] <= 1'b0;
        ready_q[head_q]       <= step_roots(re_nt);
        issued_q[head_q]      <= '0;
        head_q                <= head_q + 1'b1;
      end
      if (shape_q) begin
        ctx_info_ok_q[shape_ctx_q] <= 1'b1;
      end
      if (take) begin
        issued_q[cand_q.ctx][cand_q.step] <= 1'b1;
      end
      if (set_valid_i) begin
        ready_q[set_meta_i.ctx] <= ready_q[set_meta_i.ctx] | set_children;
      end
      if (pick_last) begin
        if (last_count_q + 3'd1 == cand_q.nt) begin
          last_count_q <= '0;
          last_ptr_q   <= last_ptr_q + 1'b1;
        end else begin
          last_count_q <= last_count_q + 3'd1;
        end
      end
      if (release_i) begin
        ctx_valid_q[tail_q] <= 1'b0;
        tail_q <= tail_q + 1'b1;
      end
      count_q <= count_q + CountW'(start) - CountW'(release_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (shape_q) begin
      ctx_info_q[shape_ctx_q] <= build_info(shape_job_q.nt, shape_job_q.modulation,
                                            shape_job_q.purge_en, shape_job_q.u, shape_job_q.p);
    end
    if (start) begin
      ctx_llr_q[head_q].tok <= re_i.re.tok;
      ctx_llr_q[head_q].clip <= re_i.re.clip;
      ctx_llr_q[head_q].poisoned <= re_i.re.poisoned;
      ctx_llr_q[head_q].erase <= re_i.erase;
      ctx_llr_q[head_q].k_out <= re_i.k_out;
      ctx_thr_q[head_q] <= re_i.threshold;
    end
  end

  assign llr_ctx_o = ctx_llr_q;

  // ---------------------------------------------------------------------------
  // Stores and pass stages
  // ---------------------------------------------------------------------------

  logic [1:0][LW-1:0] head_word;
  logic [1:0][1:0][CW-1:0] target_word;
  logic [1:0][MaxLevels-1:0][MetricW-1:0] cost_word;
  vol_tr_lane_set_t set_word;

  vol_trellis_drive_store u_store (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start),
      .start_ctx_i   (head_q),
      .start_nt_i    (re_nt),
      .start_c_i     (re_i.c),
      .target_pairs_o(target_pairs),
      .tab_valid_i   (tab_valid_i),
      .tab_i         (tab_i),
      .set_valid_i   (set_valid_i),
      .set_meta_i    (set_meta_i),
      .set_i         (set_i),
      .issue_i       (take),
      .issue_info_i  (cand_token.info),
      .read_meta_i   (a_q.meta),
      .read_info_i   (a_q.info),
      .part2_wait_o  (part2_wait),
      .part2_read_o  (part2_read),
      .head_o        (head_word),
      .target_o      (target_word),
      .cost_o        (cost_word),
      .set_o         (set_word)
  );

  vol_trellis_drive_pass #(
      .Cfg(Cfg)
  ) u_pass (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .step_valid_i     (a_valid_q),
      .step_first_i     (a_q.first),
      .step_last_i      (a_q.last),
      .step_pass_i      (a_q.pass),
      .step_info_i      (a_q.info),
      .step_meta_i      (a_q.meta),
      .step_slots_log2_i(a_q.slots_log2),
      .step_pd_i        (a_q.pd),
      .step_purge_en_i  (a_q.purge_en),
      .step_threshold_i (a_q.threshold),
      .head_i           (head_word),
      .target_i         (target_word),
      .cost_i           (cost_word),
      .set_i            (set_word),
      .pass_valid_o     (pass_valid_o),
      .pass_o           (pass_o),
      .lane_o           (lane_o),
      .absent_o         (absent_o),
      .last_depth_o     (last_depth_o),
      .sel_head_o       (sel_head_o),
      .last_head_o      (last_head_o),
      .meta_o           (meta_o)
  );

`ifndef SYNTHESIS
  // Input stream holds until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_valid_i && !re_ready_o |=> re_valid_i &&
                   $stable(
      re_i
  ))
  else $error("vol_trellis_drive: RE changed while waiting");

  // Only trellis REs of a legal shape
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> re_i.re.tok.job.mode ==
                   ModeTrellis && re_nt >= 3'd1 && re_nt <= 3'd4 && re_i.re.tok.job.u != '0 &&
                   re_i.re.tok.job.p != '0 &&
                   32'(re_i.re.tok.job.u) * 32'(re_i.re.tok.job.p) <= TrSlots)
  else $error("vol_trellis_drive: RE outside the trellis shapes");

  // Table lines go only into free contexts, and an RE finds every line of its context
  logic [TrContexts-1:0][7:0] ctx_lines_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_lines_q <= '0;
    end else begin
      if (tab_valid_i) begin
        ctx_lines_q[tab_i.slot[TrCtxW-1:0]][tab_i.index] <= 1'b1;
      end
      if (start) begin
        ctx_lines_q[head_q] <= '0;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) tab_valid_i |->
                   !ctx_valid_q[tab_i.slot[TrCtxW-1:0]] && 32'(tab_i.index) < 8)
  else $error("vol_trellis_drive: table line into a live context");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> TrCtxW'(re_i.slot) == head_q &&
                   ctx_lines_q[head_q] ==
                   8'((1 << ((32'(step_count(
      re_nt
  )) + 1) >> 1)) - 1))
  else $error("vol_trellis_drive: RE started before the lines of its context");

  // Contexts never overflow and start with credit
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= Flight)
  else $error("vol_trellis_drive: context overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !ctx_valid_q[head_q])
  else $error("vol_trellis_drive: context reused while live");
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_i |-> ctx_valid_q[tail_q] &&
                   count_q != '0)
  else $error("vol_trellis_drive: release without a context");

  // A step is issued once, after its parent's survivors are stored
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |->
                   !issued_q[cand_q.ctx][cand_q.step] && ready_q[cand_q.ctx][cand_q.step] &&
                   ctx_valid_q[cand_q.ctx])
  else $error("vol_trellis_drive: step issued twice");
  assert property (@(posedge clk_i) disable iff (!rst_ni) set_valid_i |->
                   ctx_valid_q[set_meta_i.ctx] && (ready_q[set_meta_i.ctx] & set_children) == '0)
  else $error("vol_trellis_drive: survivors stored twice");

  // Targets written only while their context holds root steps alone
  logic [TrCtxW-1:0] target_ctx;

  assign target_ctx = head_q - 1'b1;

  assert property (@(posedge clk_i) disable iff (!rst_ni) target_pairs != '0 |->
                   ctx_valid_q[target_ctx] && issued_q[target_ctx] ==
                   (issued_q[target_ctx] & step_roots(
      ctx_info_q[target_ctx].nt
  )))
  else $error("vol_trellis_drive: target row written after a step below depth 0");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> target_pairs <= PairCountW'(1))
  else $error("vol_trellis_drive: targets of an RE left unwritten");

  // Part 2 takes, and the last pass flag that holds them back
  assert property (@(posedge clk_i) disable iff (!rst_ni) a_valid_q |-> a_q.last == (a_q.pass ==
                   a_pass_last_q))
  else $error("vol_trellis_drive: last pass flag off its count");
  assert property (@(posedge clk_i) disable iff (!rst_ni) take && cand_part2[cand_q.step] |->
                   part2_busy)
  else $error("vol_trellis_drive: part 2 take not held against the next read");

  // Passes of a step leave on consecutive cycles
  assert property (@(posedge clk_i) disable iff (!rst_ni) a_valid_q && !a_pass_end |=> a_valid_q &&
                   !a_q.first && $stable(
      a_q.meta
  ) && a_q.pass == $past(
      a_q.pass
  ) + 1'b1)
  else $error("vol_trellis_drive: step passes broken up");
`endif

endmodule
