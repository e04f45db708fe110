// Substitution and unconstrained estimate

module vol_mf
  import vol_pkg::*;
  import vol_mf_pkg::*;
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
    input vol_chb_fac_t chb_rsp_i
);

  // Slot count and the label delay
  localparam int unsigned SlotW = $clog2(MfSlots + 1);
  // The label stage and this delay must match the eight stages of vol_mf_thr
  localparam int unsigned QuadStages = 7;
  // Stage of the label delay at which the unbiased estimate starts, so that
  // its three stages end at the join
  localparam int unsigned XtStart = QuadStages - 4;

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
  // Factor entry index
  // ---------------------------------------------------------------------------

  // ---------------------------------------------------------------------------
  // Factor read per RE
  // ---------------------------------------------------------------------------

  logic head_valid;
  vol_re_mf_t head;
  vol_mf_factors_t head_factors;
  logic accept;

  vol_mf_hold u_hold (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .re_valid_i     (re_valid_i),
      .re_ready_o     (re_ready_o),
      .re_i           (re_i),
      .chb_rd_valid_o (chb_rd_valid_o),
      .chb_rd_ready_i (chb_rd_ready_i),
      .chb_rd_o       (chb_rd_o),
      .chb_rsp_valid_i(chb_rsp_valid_i),
      .chb_rsp_i      (chb_rsp_i),
      .head_valid_o   (head_valid),
      .head_o         (head),
      .head_factors_o (head_factors),
      .pop_i          (accept)
  );

  // ---------------------------------------------------------------------------
  // Issue one ordering per cycle
  // ---------------------------------------------------------------------------

  logic [OrderW-1:0] order_q;
  logic [2:0] order_count;
  logic last_order;
  logic linear;
  logic issue;
  logic sub_issue;
  logic [SlotW-1:0] in_use_q;
  logic slot_free;
  logic deliver;
  vol_mf_work_t issue_work;
  logic [MaxLayers-1:0][LW-1:0] issue_ld;
  logic [MfTagW-1:0] tag_q;
  logic [MfResultSlotW-1:0] slot_q;

  // A linear RE takes one cycle per layer for its gains but substitutes with
  // the first ordering only
  assign linear = (head.re.tok.job.mode == ModeLinear);
  assign order_count = head.re.tok.job.nt;
  assign last_order = (3'(order_q) + 3'd1 >= order_count);
  assign slot_free = (32'(in_use_q) < MfSlots);
  assign issue = head_valid && (slot_free || order_q != '0);
  assign sub_issue = issue && (!linear || order_q == '0);
  assign accept = issue && last_order;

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
  // Substitution steps and labels
  // ---------------------------------------------------------------------------

  logic last_valid;
  logic [MfTagW-1:0] last_tag;
  logic [2:0] last_nt;
  vol_mod_e last_modulation;
  logic [MaxLayers-1:0][1:0][CW-1:0] last_c;
  logic [MaxLayers-1:0][1:0][LevelW-1:0] near_level;
  logic sol_valid;
  logic sol_last;
  logic sol_linear;
  logic [OrderW-1:0] sol_order;
  logic [MfResultSlotW-1:0] sol_slot;
  vol_order_sol_t sol;
  logic [MaxLayers-1:0][1:0][ShatW-1:0] sol_shat;

  vol_mf_steps u_steps (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .valid_i          (sub_issue),
      .work_i           (issue_work),
      .last_valid_o     (last_valid),
      .last_tag_o       (last_tag),
      .last_nt_o        (last_nt),
      .last_modulation_o(last_modulation),
      .last_c_o         (last_c),
      .level_o          (near_level),
      .sol_valid_o      (sol_valid),
      .sol_last_o       (sol_last),
      .sol_linear_o     (sol_linear),
      .sol_order_o      (sol_order),
      .sol_slot_o       (sol_slot),
      .sol_o            (sol),
      .sol_shat_o       (sol_shat)
  );

  // ---------------------------------------------------------------------------
  // Quadratic part of the purge threshold, beside the label stage
  // ---------------------------------------------------------------------------

  // The threshold part reads its factor entries here, a cycle ahead. A word
  // is read 33 cycles after its write, inside the depth of the store.
  logic [MfOffW-1:0][1:0][LW-1:0] thr_l;
  logic [MaxLayers-1:0][LW-1:0] thr_ld;
  logic [MetricW-1:0] quad;

  vol_ram_1r1w #(
      .Width($bits(thr_l) + $bits(thr_ld)),
      .Depth(MfThrStoreDepth)
  ) u_thr_store (
      .clk_i  (clk_i),
      .we_i   (sub_issue),
      .waddr_i(tag_q),
      .wdata_i({issue_work.l, issue_ld}),
      .re_i   (last_valid),
      .raddr_i(last_tag),
      .rdata_o({thr_l, thr_ld})
  );

  vol_mf_thr #(
      .Cfg(Cfg)
  ) u_thr (
      .clk_i       (clk_i),
      .nt_i        (last_nt),
      .modulation_i(last_modulation),
      .level_i     (near_level),
      .l_i         (thr_l),
      .ld_i        (thr_ld),
      .c_i         (last_c),
      .quad_o      (quad)
  );

  // Carry the slot and ordering of each label to the join
  typedef struct packed {
    logic [MfResultSlotW-1:0] slot;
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

  assign sol_tag.slot   = sol_slot;
  assign sol_tag.order  = sol_order;
  assign sol_tag.last   = sol_last;
  assign sol_tag.linear = sol_linear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sol_delay_valid_q <= '0;
    end else begin
      sol_delay_valid_q <= {sol_delay_valid_q[QuadStages-2:0], sol_valid};
    end
  end

  always_ff @(posedge clk_i) begin
    join_delay_q <= {join_delay_q[QuadStages-2:0], sol_tag};
    lin_delay_q  <= {lin_delay_q[XtStart-2:0], sol_linear};
    shat_delay_q <= {shat_delay_q[XtStart-1:0], sol_shat};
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
      .row_valid_i  (sol_valid),
      .row_slot_i   (sol_slot),
      .row_order_i  (sol_order),
      .row_i        (sol),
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) last_valid |-> ##(QuadStages + 1) join_valid)
  else $error("vol_mf: threshold part out of step with its labels");

  // Supported layer counts
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   re_valid_i |-> re_i.re.tok.job.nt >= 3'd1 && re_i.re.tok.job.nt <= 3'(MaxLayers))
  else $error("vol_mf: layer count out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> head_valid)
  else $error("vol_mf: ordering issued before its factors");
`endif

endmodule
