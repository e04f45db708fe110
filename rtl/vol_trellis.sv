// Metric lanes and trellis search

module vol_trellis
  import vol_pkg::*;
  import vol_trellis_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic re_valid_i,
    output logic re_ready_o,
    input vol_re_cost_t re_i,
    input logic tab_valid_i,
    input vol_tab_line_t tab_i,
    input logic slc_valid_i,
    input vol_tab_slice_t slc_i,
    output logic ctx_free_o,
    output logic sweep_re_valid_o,
    input logic sweep_re_ready_i,
    output vol_re_cost_t sweep_re_o,
    output logic sweep_tab_valid_o,
    output vol_tab_line_t sweep_tab_o,
    output logic sweep_slc_valid_o,
    output vol_tab_slice_t sweep_slc_o,
    input logic sweep_pass_valid_i,
    input vol_pass_t sweep_pass_i,
    input vol_lane_in_t [Cfg.lanes-1:0] sweep_lane_i,
    input logic sweep_ctx_valid_i,
    input vol_llr_ctx_t sweep_ctx_i,
    output logic res_valid_o,
    output vol_pass_t res_pass_o,
    output logic [Cfg.lanes-1:0][FinalW-1:0] res_metric_o,
    output logic final_valid_o,
    output vol_pass_t final_pass_o,
    output vol_llr_ctx_t final_ctx_o,
    output logic [Cfg.lanes-1:0][FinalW-1:0] final_metric_o,
    input logic llr_credit_i,
    output logic recover_valid_o,
    output logic [JobSeqW-1:0] recover_jseq_o,
    output logic [RecoverW-1:0] recover_count_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned OpenW = 5;

  logic trellis_re;
  logic mode_trellis_q;
  logic [OpenW-1:0] exact_open_q;
  logic sweep_accept;
  logic exact_done;
  logic owner_switch;
  logic sweep_turn;
  logic search_turn;

  logic drive_valid;
  logic drive_ready;
  logic drive_tab_valid;
  logic drive_idle;
  logic drive_pass_valid;
  vol_pass_t drive_pass;
  vol_lane_in_t [Lanes-1:0] drive_lane;
  logic [Lanes-1:0] drive_absent;
  logic drive_last_depth;
  vol_sel_head_t drive_sel_head;
  vol_last_head_t drive_last_head;
  vol_tr_meta_t drive_meta;
  vol_llr_ctx_t [TrContexts-1:0] ctx_llr;

  logic select_valid;
  vol_tr_meta_t select_meta;
  vol_surv_t [TrSlots-1:0] select_surv;

  logic lane_res_valid;
  logic out_release;

  // ---------------------------------------------------------------------------
  // RE intake and lane ownership
  // ---------------------------------------------------------------------------

  // Switch the lanes only when the other mode has left them
  assign trellis_re = re_i.re.tok.job.mode == ModeTrellis;
  assign sweep_accept = sweep_re_valid_o && sweep_re_ready_i;
  assign exact_done = lane_res_valid && !mode_trellis_q && res_pass_o.final_pass &&
      res_pass_o.last_pass;
  assign owner_switch = re_valid_i && trellis_re != mode_trellis_q &&
      (mode_trellis_q ? drive_idle : exact_open_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_trellis_q <= 1'b0;
      exact_open_q   <= '0;
    end else begin
      if (owner_switch) begin
        mode_trellis_q <= trellis_re;
      end
      exact_open_q <= exact_open_q + (sweep_accept ? OpenW'(re_i.re.tok.job.nt) : '0) -
          OpenW'(exact_done);
    end
  end

  // Offer the RE to its unit while that unit holds the lanes or takes them in this cycle
  // The copies of the owner load at the end of the switch cycle, and an empty unit issues no
  // pass in the cycle it is offered an RE, so the copies hold the new owner before its first
  // pass.
  assign sweep_turn = !mode_trellis_q || drive_idle;
  assign search_turn = mode_trellis_q || exact_open_q == '0;
  assign sweep_re_valid_o = re_valid_i && !trellis_re && sweep_turn;
  assign sweep_re_o = re_i;
  assign drive_valid = re_valid_i && trellis_re && search_turn;
  assign re_ready_o = trellis_re ? search_turn && drive_ready : sweep_turn && sweep_re_ready_i;

  // Send table lines to the store of their unit
  // Lines go ahead of their records and need no lane ownership, because every line
  // targets a slot that its unit has freed.
  assign drive_tab_valid = tab_valid_i && (tab_i.dest == TabDrive);
  assign sweep_tab_valid_o = tab_valid_i && (tab_i.dest == TabSweep);
  assign sweep_tab_o = tab_i;
  assign sweep_slc_valid_o = slc_valid_i;
  assign sweep_slc_o = slc_i;
  assign ctx_free_o = out_release;

  // ---------------------------------------------------------------------------
  // Search contexts, lane drive and partial sums
  // ---------------------------------------------------------------------------

  vol_trellis_search #(
      .Cfg(Cfg)
  ) u_search (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .re_valid_i    (drive_valid),
      .re_ready_o    (drive_ready),
      .re_i          (re_i),
      .tab_valid_i   (drive_tab_valid),
      .tab_i         (tab_i),
      .llr_credit_i  (llr_credit_i),
      .idle_o        (drive_idle),
      .pass_valid_o  (drive_pass_valid),
      .pass_o        (drive_pass),
      .lane_o        (drive_lane),
      .absent_o      (drive_absent),
      .last_depth_o  (drive_last_depth),
      .sel_head_o    (drive_sel_head),
      .last_head_o   (drive_last_head),
      .meta_o        (drive_meta),
      .select_valid_i(select_valid),
      .select_meta_i (select_meta),
      .select_surv_i (select_surv),
      .release_i     (out_release),
      .llr_ctx_o     (ctx_llr)
  );

  // ---------------------------------------------------------------------------
  // Lanes, selection and the last depth
  // ---------------------------------------------------------------------------

  vol_trellis_array #(
      .Cfg(Cfg)
  ) u_array (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .mode_trellis_i    (mode_trellis_q),
      .owner_switch_i    (owner_switch),
      .owner_trellis_i   (trellis_re),
      .drive_pass_valid_i(drive_pass_valid),
      .drive_pass_i      (drive_pass),
      .drive_lane_i      (drive_lane),
      .drive_absent_i    (drive_absent),
      .drive_last_depth_i(drive_last_depth),
      .drive_sel_head_i  (drive_sel_head),
      .drive_last_head_i (drive_last_head),
      .drive_meta_i      (drive_meta),
      .llr_ctx_i         (ctx_llr),
      .sweep_pass_valid_i(sweep_pass_valid_i),
      .sweep_pass_i      (sweep_pass_i),
      .sweep_lane_i      (sweep_lane_i),
      .sweep_ctx_i       (sweep_ctx_i),
      .select_valid_o    (select_valid),
      .select_meta_o     (select_meta),
      .select_surv_o     (select_surv),
      .res_valid_o       (lane_res_valid),
      .res_pass_o        (res_pass_o),
      .res_metric_o      (res_metric_o),
      .final_valid_o     (final_valid_o),
      .final_pass_o      (final_pass_o),
      .final_ctx_o       (final_ctx_o),
      .final_metric_o    (final_metric_o),
      .release_o         (out_release),
      .recover_valid_o   (recover_valid_o),
      .recover_jseq_o    (recover_jseq_o),
      .recover_count_o   (recover_count_o)
  );

  // Hold sweep results back while the search owns the lanes
  assign res_valid_o = lane_res_valid && !mode_trellis_q;

`ifndef SYNTHESIS
  // Input stream holds until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_valid_i && !re_ready_o |=> re_valid_i &&
                   $stable(
      re_i
  ))
  else $error("vol_trellis: RE changed while waiting");

  // Linear lines stay in the LLR unit
  assert property (@(posedge clk_i) disable iff (!rst_ni) tab_valid_i |-> tab_i.dest != TabLinear)
  else $error("vol_trellis: linear table line");

  // Context travels with every pass
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_ctx_valid_i == sweep_pass_valid_i)
  else $error("vol_trellis: context without a pass");

  // The lanes serve one mode at a time
  assert property (@(posedge clk_i) disable iff (!rst_ni) mode_trellis_q |-> !sweep_pass_valid_i)
  else $error("vol_trellis: sweep pass while the search owns the lanes");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mode_trellis_q |-> !drive_pass_valid &&
                   drive_idle)
  else $error("vol_trellis: search pass while the sweep owns the lanes");
  assert property (@(posedge clk_i) disable iff (!rst_ni) exact_done |-> exact_open_q != '0)
  else $error("vol_trellis: exact result without an open RE");

  // An RE goes to the lane owner or to the unit that takes the lanes in the same cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) drive_valid |-> mode_trellis_q ||
                   owner_switch)
  else $error("vol_trellis: trellis RE offered while the sweep keeps the lanes");
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_re_valid_o |-> !mode_trellis_q ||
                   owner_switch)
  else $error("vol_trellis: exact RE offered while the search keeps the lanes");
`endif

endmodule
