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
    input vol_re_sol_t re_i,
    output logic chb_rd_valid_o,
    input logic chb_rd_ready_i,
    output vol_chb_rd_t chb_rd_o,
    input logic chb_rsp_valid_i,
    input vol_chb_fac_t chb_rsp_i,
    input logic prior_valid_i,
    output logic prior_ready_o,
    input vol_rd_rec_t prior_i,
    output logic re_valid_o,
    input logic re_ready_i,
    output vol_re_cost_t re_o,
    input logic final_valid_i,
    input vol_pass_t final_pass_i,
    input vol_llr_ctx_t final_ctx_i,
    input logic [Cfg.lanes-1:0][MetricW-1:0] final_metric_i,
    output logic re_credit_o,
    output logic beat_valid_o,
    input logic beat_ready_i,
    output vol_wr_beat_t beat_o,
    output logic erase_valid_o,
    output logic [JobSeqW-1:0] erase_jseq_o,
    output logic [2:0] erase_count_o
);

  // REs held for the lanes with their a priori bytes
  localparam int unsigned PriorDepth = 16;
  localparam int unsigned LaneCountW = $clog2(PriorDepth + 1);
  localparam int unsigned PriorPtrW = $clog2(PriorDepth);
  localparam int unsigned PriorCountW = $clog2(PriorDepth + 1);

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
    logic [1:0][MaxLevels-1:0][MetricW-1:0] minima;
  } lin_layer_t;

  logic store;
  logic [DataW-1:0] store_data;
  logic prior_pop;
  logic [DataW-1:0] prior_mem_q[PriorDepth];
  logic [PriorPtrW-1:0] prior_write_q;
  logic [PriorPtrW-1:0] prior_read_q;
  logic [PriorCountW-1:0] prior_count_q;
  logic prior_room;
  logic prior_held;

  logic rec_valid;
  logic rec_ready;
  llr_rec_t rec;

  logic cost_valid;
  logic cost_ready;
  vol_re_cost_t cost_re;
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
  // Factor read per RE
  // ---------------------------------------------------------------------------

  localparam int unsigned HoldDepth = 2;
  localparam int unsigned HoldW = $clog2(HoldDepth);

  vol_re_sol_t [HoldDepth-1:0] hold_re_q;
  vol_chb_fac_t [HoldDepth-1:0] hold_factors_q;
  logic [HoldDepth-1:0] hold_full_q;
  logic [HoldDepth-1:0] hold_landed_q;
  logic [HoldW-1:0] hold_wr_q;
  logic [HoldW-1:0] hold_rd_q;
  logic [ChbReadLatency-1:0] pend_valid_q;
  logic [ChbReadLatency-1:0][HoldW-1:0] pend_slot_q;
  logic take;
  logic det_valid;
  logic det_ready;
  vol_re_det_t det_re;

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

  // Follow each read to its response, and free an RE as the cost stage takes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= '0;
      hold_full_q <= '0;
      hold_landed_q <= '0;
      hold_wr_q <= '0;
      hold_rd_q <= '0;
    end else begin
      pend_valid_q <= {pend_valid_q[ChbReadLatency-2:0], take};
      if (take) begin
        hold_full_q[hold_wr_q] <= 1'b1;
        hold_landed_q[hold_wr_q] <= 1'b0;
        hold_wr_q <= hold_wr_q + 1'b1;
      end
      if (chb_rsp_valid_i) begin
        hold_landed_q[pend_slot_q[ChbReadLatency-1]] <= 1'b1;
      end
      if (det_valid && det_ready) begin
        hold_full_q[hold_rd_q] <= 1'b0;
        hold_rd_q <= hold_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pend_slot_q <= {pend_slot_q[ChbReadLatency-2:0], hold_wr_q};
    if (take) begin
      hold_re_q[hold_wr_q] <= re_i;
    end
    if (chb_rsp_valid_i) begin
      hold_factors_q[pend_slot_q[ChbReadLatency-1]] <= chb_rsp_i;
    end
  end

  // Join the factors and constants of the estimate to the RE; the pivots
  // are not needed past the matched filter
  assign det_valid = hold_full_q[hold_rd_q] && hold_landed_q[hold_rd_q];

  always_comb begin
    det_re.re = hold_re_q[hold_rd_q].re;
    det_re.gconst = hold_factors_q[hold_rd_q].gconst;
    det_re.fac = hold_factors_q[hold_rd_q].fac;
    det_re.erase = hold_re_q[hold_rd_q].erase;
    det_re.sol = hold_re_q[hold_rd_q].sol;
    det_re.quad = hold_re_q[hold_rd_q].quad;
    det_re.xlin = hold_re_q[hold_rd_q].xlin;
    det_re.gamma = hold_re_q[hold_rd_q].gamma;
  end

  // ---------------------------------------------------------------------------
  // Cost stage
  // ---------------------------------------------------------------------------

  vol_llr_cost #(
      .Cfg(Cfg)
  ) u_cost (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .re_valid_i   (det_valid),
      .re_ready_o   (det_ready),
      .re_i         (det_re),
      .prior_valid_i(prior_valid_i),
      .prior_ready_o(prior_ready_o),
      .prior_i      (prior_i),
      .room_i       (prior_room),
      .store_o      (store),
      .store_data_o (store_data),
      .re_valid_o   (cost_valid),
      .re_ready_i   (cost_ready),
      .re_o         (cost_re)
  );

  // ---------------------------------------------------------------------------
  // Linear REs bypass the lanes
  // ---------------------------------------------------------------------------

  // A linear RE waits until every earlier RE has left the lanes, and a lane RE
  // waits until the linear unit is empty, so that the output stage sees the
  // REs in the order of the cost stage.
  assign cost_linear = (cost_re.sol.re.tok.job.mode == ModeLinear);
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
  assign prior_held = (prior_count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prior_write_q <= '0;
      prior_read_q  <= '0;
      prior_count_q <= '0;
    end else begin
      if (store) begin
        prior_write_q <= prior_write_q + 1'b1;
      end
      if (prior_pop) begin
        prior_read_q <= prior_read_q + 1'b1;
      end
      prior_count_q <= prior_count_q + PriorCountW'(store) - PriorCountW'(prior_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (store) begin
      prior_mem_q[prior_write_q] <= store_data;
    end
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
      .prior_valid_i (prior_held),
      .prior_i       (prior_mem_q[prior_read_q]),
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) prior_pop |-> prior_held)
  else $error("vol_llr: a priori FIFO read while empty");

  // Lane and linear REs never overlap, and every lane RE that closes was sent
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_send |-> !lin_busy)
  else $error("vol_llr: lane RE sent past a linear RE");
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_close |-> lane_count_q != '0)
  else $error("vol_llr: lane RE closed that was never sent");
  assert property (@(posedge clk_i) disable iff (!rst_ni) lin_valid |-> lane_count_q == '0)
  else $error("vol_llr: linear layer beside a lane RE");

  // Get every factor response at the read latency, into an RE waiting for it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chb_rsp_valid_i == pend_valid_q[ChbReadLatency-1])
  else $error("vol_llr: factor response out of step with its read");
  assert property (@(posedge clk_i) disable iff (!rst_ni) chb_rsp_valid_i |->
                   hold_full_q[pend_slot_q[ChbReadLatency-1]] &&
                   !hold_landed_q[pend_slot_q[ChbReadLatency-1]])
  else $error("vol_llr: factor response for an RE not waiting");
`endif

endmodule
