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
    output logic [Cfg.lanes-1:0][MetricW-1:0] res_metric_o,
    output logic final_valid_o,
    output vol_pass_t final_pass_o,
    output vol_llr_ctx_t final_ctx_o,
    output logic [Cfg.lanes-1:0][MetricW-1:0] final_metric_o,
    input logic llr_credit_i,
    output logic recover_valid_o,
    output logic [JobSeqW-1:0] recover_jseq_o,
    output logic [RecoverW-1:0] recover_count_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned OpenW = 5;
  localparam int unsigned PassBits = $bits(vol_pass_t);
  localparam int unsigned PassOwners = 8;
  localparam int unsigned PassSlice = (PassBits + PassOwners - 1) / PassOwners;

  logic trellis_re;
  logic mode_trellis_q;
  logic [OpenW-1:0] exact_open_q;
  logic sweep_accept;
  logic exact_done;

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

  logic owner_switch;
  (* keep *) logic [Lanes-1:0] lane_owner_q;
  (* keep *) logic [PassOwners-1:0] pass_owner_q;

  logic lane_pass_valid;
  vol_pass_t lane_pass;
  vol_lane_in_t [Lanes-1:0] lane_in;
  logic lane_res_valid;
  vol_pass_t lane_res_pass;
  vol_llr_ctx_t lane_res_ctx;
  logic [Lanes-1:0][MetricW-1:0] lane_res_metric;

  logic [LaneLatency-1:0] side_valid_q;
  logic [LaneLatency-1:0] side_last_q;
  vol_sel_head_t [LaneLatency-1:0] side_sel_head_q;
  vol_last_head_t [LaneLatency-1:0] side_last_head_q;
  vol_tr_meta_t [LaneLatency-1:0] side_meta_q;
  logic [LaneLatency-1:0][Lanes-1:0] side_absent_q;
  (* keep *) vol_mod_e [Lanes/16-1:0] side_mod_q;

  logic select_valid;
  vol_tr_meta_t select_meta;
  vol_surv_t [TrSlots-1:0] select_surv;
  logic last_valid;
  logic [MaxPoints/8-1:0] last_take;
  vol_tr_meta_t last_meta;
  logic [MaxPoints-1:0][MetricW-1:0] last_grid;
  logic [7:0] last_recover;

  logic set_valid;
  vol_tr_meta_t set_meta;
  vol_tr_lane_set_t set_data;
  logic fac_we;
  logic [TrCtxW+TrPairW-1:0] fac_addr;
  vol_tr_fac_t [1:0] fac_data;

  logic out_valid;
  vol_pass_t out_pass;
  vol_llr_ctx_t out_ctx;
  logic [Lanes-1:0][MetricW-1:0] out_metric;
  logic out_release;

  // ---------------------------------------------------------------------------
  // RE intake and lane ownership
  // ---------------------------------------------------------------------------

  // Switch the lanes only when the other mode has left them
  assign trellis_re = re_i.re.tok.job.mode == ModeTrellis;
  assign sweep_accept = sweep_re_valid_o && sweep_re_ready_i;
  assign exact_done = lane_res_valid && !mode_trellis_q && lane_res_pass.final_pass &&
      lane_res_pass.last_pass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_trellis_q <= 1'b0;
      exact_open_q   <= '0;
    end else begin
      if (re_valid_i && trellis_re != mode_trellis_q &&
          (mode_trellis_q ? drive_idle : exact_open_q == '0)) begin
        mode_trellis_q <= trellis_re;
      end
      exact_open_q <= exact_open_q + (sweep_accept ? OpenW'(re_i.re.tok.job.nt) : '0) -
          OpenW'(exact_done);
    end
  end

  assign sweep_re_valid_o = re_valid_i && !trellis_re && !mode_trellis_q;
  assign sweep_re_o = re_i;
  assign drive_valid = re_valid_i && trellis_re && mode_trellis_q;
  assign re_ready_o = trellis_re ? mode_trellis_q && drive_ready :
      !mode_trellis_q && sweep_re_ready_i;

  // Send table lines to the store of their unit
  // Lines go ahead of their records and need no lane ownership, because every line
  // targets a slot that its unit has freed.
  assign drive_tab_valid = tab_valid_i && (tab_i.dest == TabDrive);
  assign sweep_tab_valid_o = tab_valid_i && (tab_i.dest == TabSweep);
  assign sweep_tab_o = tab_i;
  assign sweep_slc_valid_o = slc_valid_i;
  assign sweep_slc_o = slc_i;
  assign ctx_free_o = out_release;

  // Copy the owner for each lane and pass slice
  // The copies keep the lane and header multiplexers under a few hundred pins per select. The
  // attribute stops synthesis from joining them again.
  assign owner_switch = re_valid_i && trellis_re != mode_trellis_q &&
      (mode_trellis_q ? drive_idle : exact_open_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_owner_q <= '0;
      pass_owner_q <= '0;
    end else if (owner_switch) begin
      lane_owner_q <= {Lanes{trellis_re}};
      pass_owner_q <= {PassOwners{trellis_re}};
    end
  end

  // ---------------------------------------------------------------------------
  // Search contexts and lane drive
  // ---------------------------------------------------------------------------

  vol_trellis_drive #(
      .Cfg(Cfg)
  ) u_drive (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .re_valid_i  (drive_valid),
      .re_ready_o  (drive_ready),
      .re_i        (re_i),
      .tab_valid_i (drive_tab_valid),
      .tab_i       (tab_i),
      .llr_credit_i(llr_credit_i),
      .idle_o      (drive_idle),
      .pass_valid_o(drive_pass_valid),
      .pass_o      (drive_pass),
      .lane_o      (drive_lane),
      .absent_o    (drive_absent),
      .last_depth_o(drive_last_depth),
      .sel_head_o  (drive_sel_head),
      .last_head_o (drive_last_head),
      .meta_o      (drive_meta),
      .set_valid_i (set_valid),
      .set_meta_i  (set_meta),
      .set_i       (set_data),
      .fac_we_o    (fac_we),
      .fac_addr_o  (fac_addr),
      .fac_o       (fac_data),
      .release_i   (out_release),
      .llr_ctx_o   (ctx_llr)
  );

  // Give the lanes to the sweep or the search
  // Both units drive the lane inputs from logic, so the lane registers behind this select
  // hold the only copy of them.
  assign lane_pass_valid = mode_trellis_q ? drive_pass_valid : sweep_pass_valid_i;

  for (genvar slice = 0; slice < PassOwners; slice++) begin : g_pass_owner
    localparam int unsigned Low = slice * PassSlice;
    localparam int unsigned High = (Low + PassSlice < PassBits) ? Low + PassSlice : PassBits;
    assign lane_pass[High-1:Low] = pass_owner_q[slice] ? drive_pass[High-1:Low] :
        sweep_pass_i[High-1:Low];
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane_owner
    assign lane_in[lane] = lane_owner_q[lane] ? drive_lane[lane] : sweep_lane_i[lane];
    assign final_metric_o[lane] = lane_owner_q[lane] ? out_metric[lane] : lane_res_metric[lane];
  end

  vol_trellis_lanes #(
      .Cfg(Cfg)
  ) u_lanes (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pass_valid_i(lane_pass_valid),
      .pass_i      (lane_pass),
      .lane_i      (lane_in),
      .ctx_i       (sweep_ctx_i),
      .res_valid_o (lane_res_valid),
      .res_pass_o  (lane_res_pass),
      .res_ctx_o   (lane_res_ctx),
      .res_metric_o(lane_res_metric)
  );

  // Carry the step headers and absent flags beside the lanes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_valid_q <= '0;
    end else begin
      side_valid_q <= {side_valid_q[LaneLatency-2:0], drive_pass_valid && mode_trellis_q};
    end
  end

  always_ff @(posedge clk_i) begin
    side_last_q      <= {side_last_q[LaneLatency-2:0], drive_last_depth};
    side_sel_head_q  <= {side_sel_head_q[LaneLatency-2:0], drive_sel_head};
    side_last_head_q <= {side_last_head_q[LaneLatency-2:0], drive_last_head};
    side_meta_q      <= {side_meta_q[LaneLatency-2:0], drive_meta};
    side_absent_q    <= {side_absent_q[LaneLatency-2:0], drive_absent};
  end

  // Copy the last-depth modulation for every eight lanes, where it picks the first fold
  // The attribute stops synthesis from joining the copies again.
  always_ff @(posedge clk_i) begin
    side_mod_q <= {(Lanes / 16) {side_last_head_q[LaneLatency-2].modulation}};
  end

  // ---------------------------------------------------------------------------
  // Selection, partial sums and the last depth
  // ---------------------------------------------------------------------------

  vol_trellis_select #(
      .Cfg   (Cfg),
      .meta_t(vol_tr_meta_t)
  ) u_select (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (side_valid_q[LaneLatency-1] && !side_last_q[LaneLatency-1]),
      .in_head_i  (side_sel_head_q[LaneLatency-1]),
      .in_meta_i  (side_meta_q[LaneLatency-1]),
      .in_metric_i(lane_res_metric),
      .in_absent_i(side_absent_q[LaneLatency-1]),
      .out_valid_o(select_valid),
      .out_meta_o (select_meta),
      .out_surv_o (select_surv)
  );

  vol_trellis_mac u_mac (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (select_valid),
      .in_meta_i  (select_meta),
      .in_surv_i  (select_surv),
      .fac_we_i   (fac_we),
      .fac_addr_i (fac_addr),
      .fac_i      (fac_data),
      .set_valid_o(set_valid),
      .set_meta_o (set_meta),
      .set_o      (set_data)
  );

  vol_trellis_last #(
      .Cfg   (Cfg),
      .meta_t(vol_tr_meta_t)
  ) u_last (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (side_valid_q[LaneLatency-1] && side_last_q[LaneLatency-1]),
      .in_head_i    (side_last_head_q[LaneLatency-1]),
      .in_mod_i     (side_mod_q),
      .in_meta_i    (side_meta_q[LaneLatency-1]),
      .in_metric_i  (lane_res_metric),
      .in_absent_i  (side_absent_q[LaneLatency-1]),
      .out_valid_o  (last_valid),
      .out_take_o   (last_take),
      .out_meta_o   (last_meta),
      .out_grid_o   (last_grid),
      .out_recover_o(last_recover)
  );

  vol_trellis_out #(
      .Cfg(Cfg)
  ) u_out (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (last_valid),
      .in_take_i      (last_take),
      .in_meta_i      (last_meta),
      .in_grid_i      (last_grid),
      .in_recover_i   (last_recover),
      .llr_ctx_i      (ctx_llr),
      .final_valid_o  (out_valid),
      .final_pass_o   (out_pass),
      .final_ctx_o    (out_ctx),
      .final_metric_o (out_metric),
      .release_o      (out_release),
      .recover_valid_o(recover_valid_o),
      .recover_jseq_o (recover_jseq_o),
      .recover_count_o(recover_count_o)
  );

  // ---------------------------------------------------------------------------
  // Results to the sweep and final passes to the LLR unit
  // ---------------------------------------------------------------------------

  assign res_valid_o = lane_res_valid && !mode_trellis_q;
  assign res_pass_o = lane_res_pass;
  assign res_metric_o = lane_res_metric;
  assign final_valid_o = mode_trellis_q ? out_valid : lane_res_valid && lane_res_pass.final_pass;
  assign final_pass_o = mode_trellis_q ? out_pass : lane_res_pass;
  assign final_ctx_o = mode_trellis_q ? out_ctx : lane_res_ctx;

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
  // The old owner has left the lanes and the final passes before the owner changes
  // The drive is idle only after the final pass that releases its last context, and the sweep
  // has no open RE only after the last final pass of every ordering it took.
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mode_trellis_q |-> !out_valid &&
                   !last_valid && !select_valid)
  else $error("vol_trellis: search result while the sweep owns the lanes");
  assert property (@(posedge clk_i) disable iff (!rst_ni) mode_trellis_q && lane_res_valid |->
                   side_valid_q[LaneLatency-1])
  else $error("vol_trellis: sweep result while the search owns the lanes");
  assert property (@(posedge clk_i) disable iff (!rst_ni) owner_switch |-> !lane_pass_valid &&
                   side_valid_q == '0 && !lane_res_valid)
  else $error("vol_trellis: lane owner changed with passes in the lanes");
  assert property (@(posedge clk_i) disable iff (!rst_ni) exact_done |-> exact_open_q != '0)
  else $error("vol_trellis: exact result without an open RE");

  // Every copy of the owner follows the flag
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_owner_q == {Lanes{mode_trellis_q}}
                   && pass_owner_q == {PassOwners{mode_trellis_q}})
  else $error("vol_trellis: a copy of the lane owner differs from the flag");

  // Exactly one step in flight per select input
  logic select_open_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_open_q <= 1'b0;
    end else if (side_valid_q[LaneLatency-1] && !side_last_q[LaneLatency-1]) begin
      select_open_q <= !side_sel_head_q[LaneLatency-1].last;
    end
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   side_valid_q[LaneLatency-1] && !side_last_q[LaneLatency-1] |->
                   side_sel_head_q[LaneLatency-1].first == !select_open_q)
  else $error("vol_trellis: selection step passes interleaved");
  assert property (@(posedge clk_i) disable iff (!rst_ni) select_open_q |->
                   side_valid_q[LaneLatency-1] && !side_last_q[LaneLatency-1])
  else $error("vol_trellis: gap inside a selection step");
`endif

endmodule
