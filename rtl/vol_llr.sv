// Cost tables and LLR output

module vol_llr
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault
) (
    input logic clk_i,
    // The reset also gates the assertions, which Verilator takes for a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic re_valid_i,
    output logic re_ready_o,
    // The erase flags come again with the factors, and the unconstrained estimates stay in
    // vol_mf
    // verilator lint_off UNUSEDSIGNAL
    input vol_re_sol_t re_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic prior_valid_i,
    output logic prior_ready_o,
    input vol_rd_rec_t prior_i,
    output logic chb_rd_valid_o,
    input logic chb_rd_ready_i,
    output vol_chb_rd_t chb_rd_o,
    input logic chb_rsp_valid_i,
    input vol_chb_fac_t chb_rsp_i,
    output logic tab_valid_o,
    output vol_tab_line_t tab_o,
    output logic slc_valid_o,
    output vol_tab_slice_t slc_o,
    input logic drive_free_i,
    input logic sweep_free_i,
    output logic re_valid_o,
    input logic re_ready_i,
    output vol_re_cost_t re_o,
    input logic final_valid_i,
    input vol_pass_t final_pass_i,
    input vol_llr_ctx_t final_ctx_i,
    input logic [Cfg.lanes-1:0][FinalW-1:0] final_metric_i,
    output logic re_credit_o,
    output logic beat_valid_o,
    input logic beat_ready_i,
    output vol_wr_beat_t beat_o,
    output logic erase_valid_o,
    output logic [JobSeqW-1:0] erase_jseq_o,
    output logic [2:0] erase_count_o
);

  // REs held for the lanes with their a priori bytes, in two columns
  localparam int unsigned PriorDepth = 16;
  localparam int unsigned LaneCountW = $clog2(PriorDepth + 1);
  localparam int unsigned PriorPtrW = $clog2(PriorDepth);
  localparam int unsigned PriorCountW = $clog2(PriorDepth + 1);
  localparam int unsigned PriorCols = 2;
  localparam int unsigned PriorColW = DataW / PriorCols;

  // One RE of LLR bytes on its way to the packer
  typedef struct packed {
    logic [MaxLayers*MaxBits-1:0][LlrW-1:0] data;
    logic [5:0] count;
    logic [4:0] offset;
    logic first_chunk;
    logic last_chunk;
  } llr_rec_t;

  // One layer of a linear RE with its per-PAM minima
  typedef struct packed {
    vol_llr_ctx_t ctx;
    logic [LayerW-1:0] layer;
    logic last;
    logic [1:0][MaxLevels-1:0][FinalW-1:0] minima;
  } lin_layer_t;

  logic [1:0] in_count_q;
  logic in_head_q;
  (* keep *) logic [1:0] in_tail_q;
  logic in_push;
  vol_llr_re_t in_next;
  vol_llr_re_t [1:0] in_q;
  logic in_pop;
  logic [1:0] pr_count_q;
  logic pr_head_q;
  logic pr_tail_q;
  // Only the payload and, in the assertions, the stream of a prior record are read
  // verilator lint_off UNUSEDSIGNAL
  vol_rd_rec_t [1:0] pr_q;
  // verilator lint_on UNUSEDSIGNAL
  logic pr_pop;

  logic store;
  logic [DataW-1:0] store_data;
  logic prior_pop;
  (* keep *) logic [PriorCols-1:0][PriorPtrW-1:0] prior_write_q;
  (* keep *) logic [PriorCols-1:0][PriorPtrW-1:0] prior_read_q;
  logic [PriorCols-1:0][PriorPtrW-1:0] prior_next;
  logic [PriorCountW-1:0] prior_count_q;
  logic prior_room;
  logic prior_held_q;
  logic [DataW-1:0] prior_head;

  logic rec_valid;
  logic rec_ready;
  llr_rec_t rec;

  logic cost_valid;
  logic cost_ready;
  vol_re_cost_t cost_re;
  logic line_valid;
  vol_tab_line_t line;
  logic cost_linear;
  logic lin_re_valid;
  logic lin_re_ready;
  logic lin_allow;
  logic lin_busy;
  logic lin_valid;
  lin_layer_t lin_layer;
  logic lane_send;
  logic lane_close;
  logic [LaneCountW-1:0] lane_count_q;

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------

  // Hold two REs and two prior records, so that the readiness of the cost stage, which
  // waits on the chbuf port, never reaches the matched filter or the memory master, and
  // the next RE is there when its early chbuf read is due
  assign re_ready_o = (in_count_q != 2'd2);
  assign prior_ready_o = (pr_count_q != 2'd2);
  assign in_push = re_valid_i && re_ready_o;

  // Keep the fields that vol_llr reads, with the exact and linear ones in free target bits
  always_comb begin
    vol_llr_exact_t  exact;
    vol_llr_linear_t linear;
    exact = '0;
    linear = '0;
    in_next.re = re_i.re;
    in_next.quad = re_i.quad;
    for (int t = 0; t < MaxOrders; t++) begin
      in_next.nearest[t] = re_i.sol[t].nearest;
      in_next.c[t] = re_i.sol[t].c;
    end
    for (int t = 0; t < SliceOrders; t++) begin
      exact.c[t]  = re_i.sol[t].c;
      exact.z0[t] = re_i.sol[t].z0;
    end
    linear.xlin  = re_i.xlin;
    linear.gamma = re_i.gamma;
    case (re_i.re.tok.job.mode)
      ModeExact:  in_next.c = vol_llr_targets_t'(exact);
      ModeLinear: in_next.c = vol_llr_targets_t'(linear);
      default:    ;
    endcase
  end

  // Copy the tail pointer for each half of an entry
  // The copies keep each load enable under 1,500 pins. The attribute stops synthesis from
  // joining them again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_count_q <= '0;
      in_head_q  <= 1'b0;
      in_tail_q  <= '0;
      pr_count_q <= '0;
      pr_head_q  <= 1'b0;
      pr_tail_q  <= 1'b0;
    end else begin
      in_count_q <= in_count_q + 2'(in_push) - 2'(in_pop);
      in_tail_q  <= in_tail_q ^ {2{in_push}};
      in_head_q  <= in_head_q ^ in_pop;
      pr_count_q <= pr_count_q + 2'(prior_valid_i && prior_ready_o) - 2'(pr_pop);
      pr_tail_q  <= pr_tail_q ^ (prior_valid_i && prior_ready_o);
      pr_head_q  <= pr_head_q ^ pr_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < 2; k++) begin
      if (in_push && in_tail_q[0] == 1'(k)) begin
        in_q[k].re <= in_next.re;
        in_q[k].nearest <= in_next.nearest;
        in_q[k].quad <= in_next.quad;
        in_q[k].c[1:0] <= in_next.c[1:0];
      end
      if (in_push && in_tail_q[1] == 1'(k)) begin
        in_q[k].c[3:2] <= in_next.c[3:2];
      end
    end
    if (prior_valid_i && prior_ready_o) begin
      pr_q[pr_tail_q] <= prior_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Cost stage
  // ---------------------------------------------------------------------------

  vol_llr_cost #(
      .Cfg(Cfg)
  ) u_cost (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .re_valid_i     (in_count_q != '0),
      .re_pop_o       (in_pop),
      .re_i           (in_q[in_head_q]),
      .prior_valid_i  (pr_count_q != '0),
      .prior_pop_o    (pr_pop),
      .prior_i        (pr_q[pr_head_q].data),
      .chb_rd_valid_o (chb_rd_valid_o),
      .chb_rd_ready_i (chb_rd_ready_i),
      .chb_rd_o       (chb_rd_o),
      .chb_rsp_valid_i(chb_rsp_valid_i),
      .chb_rsp_i      (chb_rsp_i),
      .room_i         (prior_room),
      .store_o        (store),
      .store_data_o   (store_data),
      .drive_free_i   (drive_free_i),
      .sweep_free_i   (sweep_free_i),
      .tab_valid_o    (line_valid),
      .tab_o          (line),
      .slc_valid_o    (slc_valid_o),
      .slc_o          (slc_o),
      .re_valid_o     (cost_valid),
      .re_ready_i     (cost_ready),
      .re_o           (cost_re)
  );

  assign tab_valid_o = line_valid;
  assign tab_o = line;

  // ---------------------------------------------------------------------------
  // Linear REs bypass the lanes
  // ---------------------------------------------------------------------------

  // A linear RE waits until every earlier RE has left the lanes, and a lane RE
  // waits until the linear unit is empty, so that the output stage sees the
  // REs in the order of the cost stage.
  assign cost_linear = (cost_re.re.tok.job.mode == ModeLinear);
  assign re_valid_o = cost_valid && !cost_linear && !lin_busy;
  assign re_o = cost_re;
  assign lin_re_valid = cost_valid && cost_linear;
  assign cost_ready = cost_linear ? lin_re_ready : (re_ready_i && !lin_busy);
  assign lane_send = re_valid_o && re_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_count_q <= '0;
    end else begin
      lane_count_q <= lane_count_q + LaneCountW'(lane_send) - LaneCountW'(lane_close);
    end
  end

  assign lin_allow = (lane_count_q == '0) && re_credit_o;

  vol_llr_lin #(
      .Cfg  (Cfg),
      .lin_t(lin_layer_t)
  ) u_lin (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .re_valid_i (lin_re_valid),
      .re_ready_o (lin_re_ready),
      .re_i       (cost_re),
      .allow_i    (lin_allow),
      .busy_o     (lin_busy),
      .out_valid_o(lin_valid),
      .out_o      (lin_layer)
  );

  // ---------------------------------------------------------------------------
  // A priori bytes of every RE between the two stages
  // ---------------------------------------------------------------------------

  assign prior_room = (32'(prior_count_q) < PriorDepth);

  // Keep a copy of both pointers per column
  // The copies keep the address decode of each column under 1,500 pins. The attribute stops
  // synthesis from joining them again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prior_write_q <= '0;
      prior_read_q  <= '0;
      prior_count_q <= '0;
      prior_held_q  <= 1'b0;
    end else begin
      for (int unsigned col = 0; col < PriorCols; col++) begin
        if (store) begin
          prior_write_q[col] <= prior_write_q[col] + 1'b1;
        end
        prior_read_q[col] <= prior_next[col];
      end
      prior_count_q <= prior_count_q + PriorCountW'(store) - PriorCountW'(prior_pop);
      prior_held_q  <= (prior_count_q - PriorCountW'(prior_pop)) != '0;
    end
  end

  // Read the head entry one cycle ahead
  // An entry becomes visible two cycles after its write, because the store returns the
  // old word for a read in the cycle of the write.
  for (genvar col = 0; col < PriorCols; col++) begin : g_prior_col
    assign prior_next[col] = prior_pop ? prior_read_q[col] + 1'b1 : prior_read_q[col];

    vol_ram_1r1w #(
        .Width(PriorColW),
        .Depth(PriorDepth)
    ) u_prior_ram (
        .clk_i  (clk_i),
        .we_i   (store),
        .waddr_i(prior_write_q[col]),
        .wdata_i(store_data[col*PriorColW+:PriorColW]),
        .re_i   (1'b1),
        .raddr_i(prior_next[col]),
        .rdata_o(prior_head[col*PriorColW+:PriorColW])
    );
  end

  // ---------------------------------------------------------------------------
  // Output stage and packing
  // ---------------------------------------------------------------------------

  vol_llr_out #(
      .Cfg  (Cfg),
      .rec_t(llr_rec_t),
      .lin_t(lin_layer_t)
  ) u_out (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .final_valid_i (final_valid_i),
      .final_pass_i  (final_pass_i),
      .final_ctx_i   (final_ctx_i),
      .final_metric_i(final_metric_i),
      .final_close_o (lane_close),
      .lin_valid_i   (lin_valid),
      .lin_i         (lin_layer),
      .prior_valid_i (prior_held_q),
      .prior_i       (prior_head),
      .prior_pop_o   (prior_pop),
      .rec_valid_o   (rec_valid),
      .rec_ready_i   (rec_ready),
      .rec_o         (rec),
      .re_credit_o   (re_credit_o),
      .erase_valid_o (erase_valid_o),
      .erase_jseq_o  (erase_jseq_o),
      .erase_count_o (erase_count_o)
  );

  vol_llr_pack #(
      .Cfg   (Cfg),
      .rec_t (llr_rec_t),
      .beat_t(vol_wr_beat_t)
  ) u_pack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rec_valid_i (rec_valid),
      .rec_ready_o (rec_ready),
      .rec_i       (rec),
      .beat_valid_o(beat_valid_o),
      .beat_ready_i(beat_ready_i),
      .beat_o      (beat_o)
  );

`ifndef SYNTHESIS
  // The a priori FIFO never overflows or runs dry
  assert property (@(posedge clk_i) disable iff (!rst_ni) store |-> prior_room || prior_pop)
  else $error("vol_llr: a priori FIFO overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) prior_pop |-> prior_held_q)
  else $error("vol_llr: a priori FIFO read while empty");

  // Prior records only for jobs that read them
  assert property (@(posedge clk_i) disable iff (!rst_ni) pr_pop |->
                   pr_count_q != '0 && pr_q[pr_head_q].kind == RdPrior)
  else $error("vol_llr: record of the wrong stream");
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_pop |-> in_count_q != '0)
  else $error("vol_llr: RE taken from an empty input register");

  // Lane and linear REs never overlap, and every lane RE that closes was sent
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_send |-> !lin_busy)
  else $error("vol_llr: lane RE sent past a linear RE");
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_close |-> lane_count_q != '0)
  else $error("vol_llr: lane RE closed that was never sent");
  assert property (@(posedge clk_i) disable iff (!rst_ni) lin_valid |-> lane_count_q == '0)
  else $error("vol_llr: linear layer beside a lane RE");

  // Linear REs write no table lines
  assert property (@(posedge clk_i) disable iff (!rst_ni) line_valid |-> line.dest != TabLinear)
  else $error("vol_llr: table line of a linear RE");

  // Pointer copies agree
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_tail_q[0] == in_tail_q[1])
  else $error("vol_llr: copies of the input tail pointer differ");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   prior_write_q == {PriorCols{prior_write_q[0]}} &&
                   prior_read_q == {PriorCols{prior_read_q[0]}})
  else $error("vol_llr: copies of the a priori pointers differ");
`endif

endmodule
