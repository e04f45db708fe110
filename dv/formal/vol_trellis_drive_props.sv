// Trellis context properties

module vol_trellis_drive_props
  import vol_pkg::*;
  import vol_trellis_pkg::*;
#(
    parameter int unsigned InfoW = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic re_valid_i,
    input logic re_ready_o,
    input logic [2:0] re_nt,
    input vol_mode_e re_mode,
    input logic [4:0] re_u,
    input logic [4:0] re_p,
    input logic [TabSlotW-1:0] re_slot,
    input logic tab_valid_i,
    input logic [TabSlotW-1:0] tab_slot,
    input logic [TabIndexW-1:0] tab_index,
    input logic tab_cost_valid,
    input logic pass_valid_o,
    input logic [TrCtxW-1:0] meta_ctx,
    input logic [TrStepW-1:0] meta_step,
    input logic [2:0] meta_nt,
    input logic last_depth_o,
    input logic pass_first,
    input logic pass_last,
    input logic set_valid_i,
    input logic [TrCtxW-1:0] set_ctx,
    input logic [TrStepW-1:0] set_step,
    input logic [2:0] set_nt,
    input logic release_i,
    input logic [TrContexts-1:0] ctx_valid_q,
    input logic [TrContexts-1:0] ctx_info_ok_q,
    input logic shape_q,
    input logic [TrCtxW-1:0] shape_ctx_q,
    input logic [2:0] shape_nt,
    input logic [TrContexts-1:0][InfoW-1:0] ctx_info_q,
    input logic [TrContexts-1:0][TrSteps-1:0] ready_q,
    input logic [TrContexts-1:0][TrSteps-1:0] issued_q,
    input logic [TrCtxW-1:0] head_q,
    input logic [TrCtxW-1:0] tail_q,
    input logic [$clog2(TrContexts+1)-1:0] count_q,
    input logic [TrCtxW-1:0] last_ptr_q,
    input logic [2:0] last_count_q,
    input logic take,
    input logic cand_valid_q,
    input logic cand_last,
    input logic [TrCtxW-1:0] take_ctx,
    input logic [TrStepW-1:0] take_step,
    input logic a_valid_q,
    input logic [TrCtxW-1:0] a_ctx,
    input logic [TrStepW-1:0] a_step,
    input logic a_first,
    input logic a_final,
    input logic [2:0] a_nt,
    input logic a_last,
    input logic [TrPassW-1:0] a_pass,
    input logic [TrPassW-1:0] a_pass_last_q
);

  localparam int unsigned CountW = $clog2(TrContexts + 1);

  // Cycles from a step's issue to its first pass at the lane ports
  localparam int unsigned IssueDelay = 4;

  logic start;

  assign start = re_valid_i && re_ready_o;

  // Keep the reference ring of contexts
  logic [TrCtxW-1:0] ref_head_q;
  logic [TrCtxW-1:0] ref_tail_q;
  logic [CountW-1:0] ref_count_q;
  logic [TrContexts-1:0] live_q;
  logic [TrContexts-1:0][2:0] nt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_head_q  <= '0;
      ref_tail_q  <= '0;
      ref_count_q <= '0;
      live_q      <= '0;
    end else begin
      if (start) begin
        live_q[ref_head_q] <= 1'b1;
        ref_head_q <= ref_head_q + 1'b1;
      end
      if (release_i) begin
        live_q[ref_tail_q] <= 1'b0;
        ref_tail_q <= ref_tail_q + 1'b1;
      end
      ref_count_q <= ref_count_q + CountW'(start) - CountW'(release_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      nt_q[ref_head_q] <= re_nt;
    end
  end

  // Record the table lines and cost layers written into each context
  logic [TrContexts-1:0][7:0] lines_q;
  logic [TrContexts-1:0][MaxLayers-1:0] costs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lines_q <= '0;
      costs_q <= '0;
    end else begin
      if (tab_valid_i) begin
        lines_q[TrCtxW'(tab_slot)][tab_index] <= 1'b1;
        if (tab_cost_valid) begin
          costs_q[TrCtxW'(tab_slot)][LayerW'(tab_index)] <= 1'b1;
        end
      end
      if (start) begin
        lines_q[ref_head_q] <= '0;
        costs_q[ref_head_q] <= '0;
      end
    end
  end

  function automatic logic [7:0] line_mask(logic [2:0] nt);
    return 8'((1 << ((32'(step_count(nt)) + 1) / 2)) - 1);
  endfunction

  function automatic logic [MaxLayers-1:0] layer_mask(logic [2:0] nt);
    return MaxLayers'((1 << nt) - 1);
  endfunction

  logic [7:0] record_lines;
  logic [MaxLayers-1:0] record_costs;

  assign record_lines = line_mask(re_nt);
  assign record_costs = layer_mask(re_nt);

  // Delay every issue by the drive pipeline, and remember the last one
  logic [IssueDelay-1:0] issue_valid_q;
  logic [IssueDelay-1:0][TrCtxW-1:0] issue_ctx_q;
  logic [IssueDelay-1:0][TrStepW-1:0] issue_step_q;
  logic [TrCtxW-1:0] last_take_ctx_q;
  logic [TrStepW-1:0] last_take_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= '0;
    end else begin
      issue_valid_q <= {issue_valid_q[IssueDelay-2:0], take};
    end
  end

  always_ff @(posedge clk_i) begin
    issue_ctx_q  <= {issue_ctx_q[IssueDelay-2:0], take_ctx};
    issue_step_q <= {issue_step_q[IssueDelay-2:0], take_step};
    if (take) begin
      last_take_ctx_q  <= take_ctx;
      last_take_step_q <= take_step;
    end
  end

  // Follow the steps at the lane ports: first pass out, last pass out, survivors stored
  logic [TrContexts-1:0][TrSteps-1:0] left_q;
  logic [TrContexts-1:0][TrSteps-1:0] done_q;
  logic [TrContexts-1:0][TrSteps-1:0] set_q;
  logic out_open_q;
  logic [TrCtxW-1:0] out_ctx_q;
  logic [TrStepW-1:0] out_step_q;
  logic [TrCtxW-1:0] fin_ptr_q;
  logic [2:0] fin_count_q;
  logic [CountW-1:0] fin_live_q;
  logic fin_advance;
  logic pass_start;
  logic pass_end;

  assign pass_start = pass_valid_o && pass_first;
  assign pass_end   = pass_valid_o && pass_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q      <= '0;
      done_q      <= '0;
      set_q       <= '0;
      out_open_q  <= 1'b0;
      fin_ptr_q   <= '0;
      fin_count_q <= '0;
      fin_live_q  <= '0;
    end else begin
      if (start) begin
        left_q[ref_head_q] <= '0;
        done_q[ref_head_q] <= '0;
        set_q[ref_head_q]  <= '0;
      end
      if (pass_start) begin
        left_q[meta_ctx][meta_step] <= 1'b1;
      end
      if (pass_end) begin
        done_q[meta_ctx][meta_step] <= 1'b1;
      end
      if (set_valid_i) begin
        set_q[set_ctx][set_step] <= 1'b1;
      end
      if (pass_valid_o) begin
        out_open_q <= !pass_last;
      end
      if (pass_start && last_depth_o) begin
        if (fin_advance) begin
          fin_count_q <= '0;
          fin_ptr_q   <= fin_ptr_q + 1'b1;
        end else begin
          fin_count_q <= fin_count_q + 3'd1;
        end
      end
      fin_live_q <= fin_live_q + CountW'(pass_start && last_depth_o && fin_advance) -
          CountW'(release_i);
    end
  end

  // Count the live contexts whose final steps have all left, since a full ring of them
  // brings the final pointer back to the oldest context
  assign fin_advance = fin_count_q + 3'd1 == nt_q[meta_ctx];

  always_ff @(posedge clk_i) begin
    if (pass_start) begin
      out_ctx_q  <= meta_ctx;
      out_step_q <= meta_step;
    end
  end

  // Tabulate the step table once per layer count, so that no lookup below calls it
  typedef logic [TrSteps-1:0] step_set_t;
  typedef struct packed {
    step_set_t exists;
    step_set_t lasts;
    step_set_t roots;
    step_set_t [TrSteps-1:0] children;
    logic [TrSteps-1:0][TrStepW-1:0] parent;
    logic [TrSteps-1:0][1:0] depth;
  } shape_t;

  function automatic shape_t shape_of(logic [2:0] nt);
    shape_t shape;
    shape.roots = step_roots(nt);
    shape.lasts = step_lasts(nt);
    for (int s = 0; s < TrSteps; s++) begin
      shape.exists[s] = step_info(nt, TrStepW'(s)).exists;
      shape.parent[s] = step_info(nt, TrStepW'(s)).parent;
      shape.depth[s] = step_info(nt, TrStepW'(s)).depth;
      shape.children[s] = step_children(nt, TrStepW'(s));
    end
    return shape;
  endfunction

  localparam shape_t Shape1 = shape_of(3'd1);
  localparam shape_t Shape2 = shape_of(3'd2);
  localparam shape_t Shape3 = shape_of(3'd3);
  localparam shape_t Shape4 = shape_of(3'd4);

  function automatic shape_t shape_at(logic [2:0] nt);
    case (nt)
      3'd2: return Shape2;
      3'd3: return Shape3;
      3'd4: return Shape4;
      default: return Shape1;
    endcase
  endfunction

  // Steps 12 to 15 exist at no layer count, and an index past the table reads x
  function automatic logic step_exists(shape_t shape, logic [TrStepW-1:0] step);
    return 32'(step) < TrSteps && shape.exists[step];
  endfunction

  // Find the steps made ready by the stored survivors of an RE
  function automatic step_set_t ready_from(shape_t shape, step_set_t sets);
    step_set_t ready;
    ready = shape.roots;
    for (int s = 0; s < TrSteps; s++) begin
      if (sets[s]) begin
        ready |= shape.children[s];
      end
    end
    return ready;
  endfunction

  shape_t out_shape;
  shape_t set_shape;

  assign out_shape = shape_at(nt_q[meta_ctx]);
  assign set_shape = shape_at(nt_q[set_ctx]);

`ifdef VOL_FORMAL
  logic init_q = 1'b1;
  logic [TrSteps-1:0] release_lasts;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign release_lasts = shape_at(nt_q[ref_tail_q]).lasts;

  assume_start_in_reset :
  assume property (@(posedge clk_i) !init_q || !rst_ni);
  assume_re_shape :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !re_valid_i || (re_mode == ModeTrellis && re_nt >= 3'd1 && re_nt <= 3'd4 &&
                   re_u != '0 && re_p != '0 && 32'(re_u) * 32'(re_p) <= TrSlots));
  assume_set_after_step :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !set_valid_i || (live_q[set_ctx] && set_nt == nt_q[set_ctx] &&
                   step_exists(
      set_shape, set_step
  ) && done_q[set_ctx][set_step] && !set_q[set_ctx][set_step] && !set_shape.lasts[set_step]));
  assume_release_after_lasts :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !release_i || (ref_count_q != '0 &&
                   (done_q[ref_tail_q] & release_lasts) == release_lasts));
`endif

  // Check that table lines go only into free contexts
  assert_line_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !tab_valid_i || (32'(tab_slot) < TrContexts && !live_q[TrCtxW'(tab_slot)] &&
                   (!tab_cost_valid || 32'(tab_index) < MaxLayers)))
  else $error("vol_trellis_drive_props: table line into a live context");

  // Check that an RE starts in the context of its lines, with every line and cost layer there
  assert_record_lines :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !start || (32'(re_slot) == 32'(ref_head_q) &&
                   lines_q[ref_head_q] == record_lines && costs_q[ref_head_q] == record_costs))
  else $error("vol_trellis_drive_props: RE started without the lines of its context");

  // Check that a context holds one RE from its start to its release
  assert_context_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !start || (!live_q[ref_head_q] && 32'(ref_count_q) < TrContexts))
  else $error("vol_trellis_drive_props: RE started in a live context");

  assert_pass_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !pass_valid_o || (live_q[meta_ctx] && meta_nt == nt_q[meta_ctx] &&
                   step_exists(
      out_shape, meta_step
  ) && last_depth_o == out_shape.lasts[meta_step]))
  else $error("vol_trellis_drive_props: pass of a released context or of no step");

  // Check that a step leaves once, after the survivors of its parent
  assert_step_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !pass_start || (!left_q[meta_ctx][meta_step] &&
                   (out_shape.depth[meta_step] == 2'd0 ||
                   set_q[meta_ctx][out_shape.parent[meta_step]])))
  else $error("vol_trellis_drive_props: step issued twice or before its parent");

  // Check that the passes of a step leave together
  assert_passes_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (out_open_q ? pass_valid_o && !pass_first && meta_ctx == out_ctx_q &&
                   meta_step == out_step_q : !pass_valid_o || pass_first))
  else $error("vol_trellis_drive_props: passes of a step broken up");

  // Check that final passes leave in context order
  assert_final_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(pass_start && last_depth_o) || meta_ctx == fin_ptr_q)
  else $error("vol_trellis_drive_props: final passes out of context order");

  // Check that every issued step reaches the lanes, and nothing else does
  assert_issue_returns :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_valid_q[IssueDelay-1] == pass_start && (!pass_start ||
                   (meta_ctx == issue_ctx_q[IssueDelay-1] &&
                   meta_step == issue_step_q[IssueDelay-1])))
  else $error("vol_trellis_drive_props: issued step lost or pass without an issue");

  // Tie the contexts to the reference, for the induction
  logic ring_match;
  logic final_match;
  logic [TrContexts-1:0] step_match;
  logic stage_match;
  logic state_match;
  logic [TrCtxW-1:0] fin_ptr;
  logic [2:0] fin_count;
  logic [TrContexts-1:0][TrSteps-1:0] in_flight;

  always_comb begin
    ring_match = head_q == ref_head_q && tail_q == ref_tail_q && count_q == ref_count_q &&
        ctx_valid_q == live_q && 32'(ref_count_q) <= TrContexts &&
        ref_head_q == ref_tail_q + TrCtxW'(ref_count_q);
    for (int c = 0; c < TrContexts; c++) begin
      ring_match &= live_q[c] == (TrCtxW'(TrCtxW'(c) - ref_tail_q) < TrCtxW'(ref_count_q) ||
                                  32'(ref_count_q) == TrContexts);
    end
  end

  // Replay the final steps still in the pipeline onto the count at the lane ports
  always_comb begin
    shape_t issue_shape;
    in_flight = '0;
    fin_ptr   = fin_ptr_q;
    fin_count = fin_count_q;
    for (int i = IssueDelay - 1; i >= 0; i--) begin
      if (issue_valid_q[i]) begin
        in_flight[issue_ctx_q[i]][issue_step_q[i]] = 1'b1;
        issue_shape = shape_at(nt_q[issue_ctx_q[i]]);
        if (issue_shape.lasts[issue_step_q[i]]) begin
          if (fin_count + 3'd1 == nt_q[fin_ptr]) begin
            fin_count = '0;
            fin_ptr   = fin_ptr + 1'b1;
          end else begin
            fin_count = fin_count + 3'd1;
          end
        end
      end
    end
    final_match = last_ptr_q == fin_ptr && last_count_q == fin_count &&
        (fin_count_q == '0 || (live_q[fin_ptr_q] && fin_count_q < nt_q[fin_ptr_q])) &&
        fin_ptr_q == ref_tail_q + TrCtxW'(fin_live_q) && fin_live_q <= ref_count_q &&
        (fin_count_q == '0 || fin_live_q < ref_count_q);
  end

  always_comb begin
    shape_t shape;
    logic [2:0] finals_left;
    for (int c = 0; c < TrContexts; c++) begin
      shape = shape_at(nt_q[c]);
      step_match[c] = 1'b1;
      if (live_q[c]) begin
        step_match[c] = nt_q[c] >= 3'd1 && nt_q[c] <= 3'd4 &&
            issued_q[c] == (left_q[c] | in_flight[c]) && (left_q[c] & in_flight[c]) == '0 &&
            ready_q[c] == ready_from(shape, set_q[c]) && (issued_q[c] & ~ready_q[c]) == '0 &&
            (issued_q[c] & ~shape.exists) == '0 && (set_q[c] & ~done_q[c]) == '0 &&
            (done_q[c] & ~left_q[c]) == '0 && (set_q[c] & shape.lasts) == '0 && lines_q[c] == '0 &&
            costs_q[c] == '0;
        if (shape_q && TrCtxW'(c) == shape_ctx_q) begin
          step_match[c] &= !ctx_info_ok_q[c] && issued_q[c] == '0 && shape_nt == nt_q[c] &&
              shape_ctx_q + 1'b1 == ref_head_q;
        end else begin
          step_match[c] &= ctx_info_ok_q[c] && ctx_info_q[c][InfoW-1-:3] == nt_q[c];
        end
        finals_left = '0;
        for (int s = 0; s < TrSteps; s++) begin
          finals_left += 3'(left_q[c][s] && shape.lasts[s]);
        end
        if (CountW'(TrCtxW'(TrCtxW'(c) - ref_tail_q)) < fin_live_q) begin
          step_match[c] &= (left_q[c] & shape.lasts) == shape.lasts;
        end else if (CountW'(TrCtxW'(TrCtxW'(c) - ref_tail_q)) == fin_live_q) begin
          step_match[c] &= finals_left == fin_count_q;
        end else begin
          step_match[c] &= finals_left == '0;
        end
      end
    end
  end

  always_comb begin
    shape_t take_shape;
    shape_t a_shape;
    take_shape  = shape_at(nt_q[take_ctx]);
    a_shape     = shape_at(nt_q[a_ctx]);
    stage_match = !shape_q || live_q[shape_ctx_q];
    for (int i = 0; i < IssueDelay; i++) begin
      if (issue_valid_q[i]) begin
        stage_match &= live_q[issue_ctx_q[i]] &&
            step_exists(shape_at(nt_q[issue_ctx_q[i]]), issue_step_q[i]);
      end
    end
    if (cand_valid_q) begin
      stage_match &= live_q[take_ctx] && step_exists(take_shape, take_step) && ctx_info_ok_q[
          take_ctx] && ready_q[take_ctx][take_step] && !issued_q[take_ctx][take_step] &&
          cand_last == take_shape.lasts[take_step] && (!cand_last || take_ctx == last_ptr_q);
    end
    if (out_open_q) begin
      stage_match &= live_q[out_ctx_q] && step_exists(shape_at(nt_q[out_ctx_q]), out_step_q) &&
          left_q[out_ctx_q][out_step_q] && !done_q[out_ctx_q][out_step_q];
    end
    if (a_valid_q) begin
      stage_match &= a_ctx == last_take_ctx_q && a_step == last_take_step_q &&
          issued_q[a_ctx][a_step] && !done_q[a_ctx][a_step] && live_q[a_ctx] &&
          step_exists(a_shape, a_step) && a_nt == nt_q[a_ctx] && a_final == a_shape.lasts[a_step] &&
          a_pass <= a_pass_last_q && a_first == (a_pass == '0) &&
          a_last == (a_pass == a_pass_last_q);
    end
  end

  assign state_match = ring_match && final_match && (&step_match) && stage_match;

  assert_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_match)
  else $error("vol_trellis_drive_props: context state differs from the reference");

  // See a final step of the second RE leave after the first RE was released
  cover_final_after_release :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  pass_start && last_depth_o && ref_tail_q == TrCtxW'(1) && meta_ctx == TrCtxW'(1));

`ifndef VOL_FORMAL
  // Report how often the checks fired
  int unsigned steps_checked = 0;
  int unsigned finals_checked = 0;
  int unsigned records_checked = 0;

  always_ff @(posedge clk_i) begin
    if (rst_ni && start) begin
      records_checked <= records_checked + 1;
    end
    if (rst_ni && pass_start) begin
      steps_checked <= steps_checked + 1;
    end
    if (rst_ni && pass_start && last_depth_o) begin
      finals_checked <= finals_checked + 1;
    end
  end

  final
    $display(
        "%m: %0d records, %0d steps and %0d final steps checked",
        records_checked,
        steps_checked,
        finals_checked
    );
`endif

endmodule

bind vol_trellis_drive vol_trellis_drive_props #(
    .InfoW($bits(ctx_info_q[0]))
) u_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .re_valid_i    (re_valid_i),
    .re_ready_o    (re_ready_o),
    .re_nt         (re_i.re.tok.job.nt),
    .re_mode       (re_i.re.tok.job.mode),
    .re_u          (re_i.re.tok.job.u),
    .re_p          (re_i.re.tok.job.p),
    .re_slot       (re_i.slot),
    .tab_valid_i   (tab_valid_i),
    .tab_slot      (tab_i.slot),
    .tab_index     (tab_i.index),
    .tab_cost_valid(tab_i.cost_valid),
    .pass_valid_o  (pass_valid_o),
    .meta_ctx      (meta_o.ctx),
    .meta_step     (meta_o.step),
    .meta_nt       (meta_o.nt),
    .last_depth_o  (last_depth_o),
    .pass_first    (sel_head_o.first),
    .pass_last     (sel_head_o.last),
    .set_valid_i   (set_valid_i),
    .set_ctx       (set_meta_i.ctx),
    .set_step      (set_meta_i.step),
    .set_nt        (set_meta_i.nt),
    .release_i     (release_i),
    .ctx_valid_q   (ctx_valid_q),
    .ctx_info_ok_q (ctx_info_ok_q),
    .shape_q       (shape_q),
    .shape_ctx_q   (shape_ctx_q),
    .shape_nt      (shape_job_q.nt),
    .ctx_info_q    (ctx_info_q),
    .ready_q       (ready_q),
    .issued_q      (issued_q),
    .head_q        (head_q),
    .tail_q        (tail_q),
    .count_q       (count_q),
    .last_ptr_q    (last_ptr_q),
    .last_count_q  (last_count_q),
    .take          (take),
    .cand_valid_q  (cand_valid_q),
    .cand_last     (cand_q.last),
    .take_ctx      (cand_q.ctx),
    .take_step     (cand_q.step),
    .a_valid_q     (a_valid_q),
    .a_ctx         (a_q.meta.ctx),
    .a_step        (a_q.meta.step),
    .a_first       (a_q.first),
    .a_final       (a_q.info.last),
    .a_nt          (a_q.meta.nt),
    .a_last        (a_q.last),
    .a_pass        (a_q.pass),
    .a_pass_last_q (a_pass_last_q)
);
