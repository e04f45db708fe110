// AXI4 memory master

module vol_dma
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault,
    parameter type axi_req_t = vol_axi_req_t,
    parameter type axi_rsp_t = vol_axi_rsp_t
) (
    input logic clk_i,
    // The reset also gates the assertions, which Verilator takes for a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    output axi_req_t axi_req_o,
    input axi_rsp_t axi_rsp_i,
    input logic [3:0] rd_valid_i,
    output logic [3:0] rd_ready_o,
    input vol_rd_cmd_t [3:0] rd_i,
    input logic wr_valid_i,
    output logic wr_ready_o,
    input vol_llr_cmd_t wr_i,
    input logic stat_valid_i,
    output logic stat_ready_o,
    input vol_stat_cmd_t stat_i,
    input logic beat_valid_i,
    output logic beat_ready_o,
    input vol_wr_beat_t beat_i,
    output logic [3:0] rec_valid_o,
    input logic [3:0] rec_ready_i,
    output vol_rd_rec_t [3:0] rec_o,
    output logic evt_valid_o,
    output vol_dma_evt_t evt_o
);

  localparam int unsigned NumJobSeq = 1 << JobSeqW;
  localparam int unsigned EvtDepth = 8;
  localparam int unsigned EvtPtrW = $clog2(EvtDepth);
  localparam int unsigned EvtCountW = $clog2(EvtDepth + 1);
  localparam int unsigned EvtSources = 2;
  localparam logic [2:0] AxiSizeBeat = 3'($clog2(BeatBytes));

  logic [NumJobSeq-1:0] poison_q;
  logic evt_room;

  logic ar_valid;
  logic [AddrW-1:0] ar_addr;
  logic [7:0] ar_len;
  logic r_ready;
  logic rd_err_valid;
  logic [JobSeqW-1:0] rd_err_jseq;
  logic [AddrW-1:0] rd_err_addr;

  logic aw_valid;
  logic [AddrW-1:0] aw_addr;
  logic [7:0] aw_len;
  logic w_valid;
  logic [DataW-1:0] w_data;
  logic [StrbW-1:0] w_strb;
  logic w_last;
  logic b_ready;
  logic done_valid;
  logic [JobSeqW-1:0] done_jseq;
  vol_wr_kind_e done_kind;
  logic done_cmd;
  logic done_err;
  logic [AddrW-1:0] done_addr;

  // ---------------------------------------------------------------------------
  // Read and write sides
  // ---------------------------------------------------------------------------

  vol_dma_rd #(
      .Cfg(Cfg)
  ) u_rd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rd_valid_i (rd_valid_i),
      .rd_ready_o (rd_ready_o),
      .rd_i       (rd_i),
      .rec_valid_o(rec_valid_o),
      .rec_ready_i(rec_ready_i),
      .rec_o      (rec_o),
      .poison_i   (poison_q),
      .ar_valid_o (ar_valid),
      .ar_ready_i (axi_rsp_i.ar_ready),
      .ar_addr_o  (ar_addr),
      .ar_len_o   (ar_len),
      .r_valid_i  (axi_rsp_i.r_valid),
      .r_ready_o  (r_ready),
      .r_data_i   (axi_rsp_i.r_data),
      .r_err_i    (axi_rsp_i.r_resp[1]),
      .r_last_i   (axi_rsp_i.r_last),
      .evt_room_i (evt_room),
      .err_valid_o(rd_err_valid),
      .err_jseq_o (rd_err_jseq),
      .err_addr_o (rd_err_addr)
  );

  vol_dma_wr #(
      .Cfg(Cfg)
  ) u_wr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_valid_i  (wr_valid_i),
      .wr_ready_o  (wr_ready_o),
      .wr_i        (wr_i),
      .stat_valid_i(stat_valid_i),
      .stat_ready_o(stat_ready_o),
      .stat_i      (stat_i),
      .beat_valid_i(beat_valid_i),
      .beat_ready_o(beat_ready_o),
      .beat_i      (beat_i),
      .poison_i    (poison_q),
      .aw_valid_o  (aw_valid),
      .aw_ready_i  (axi_rsp_i.aw_ready),
      .aw_addr_o   (aw_addr),
      .aw_len_o    (aw_len),
      .w_valid_o   (w_valid),
      .w_ready_i   (axi_rsp_i.w_ready),
      .w_data_o    (w_data),
      .w_strb_o    (w_strb),
      .w_last_o    (w_last),
      .b_valid_i   (axi_rsp_i.b_valid),
      .b_ready_o   (b_ready),
      .b_err_i     (axi_rsp_i.b_resp[1]),
      .evt_room_i  (evt_room),
      .done_valid_o(done_valid),
      .done_jseq_o (done_jseq),
      .done_kind_o (done_kind),
      .done_cmd_o  (done_cmd),
      .done_err_o  (done_err),
      .done_addr_o (done_addr)
  );

  // Hold the response readies low until the first cycle out of reset
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Drive the bus with one ID, full beats and INCR bursts
  always_comb begin
    axi_req_o          = '0;
    axi_req_o.aw_valid = aw_valid;
    axi_req_o.aw_addr  = aw_addr;
    axi_req_o.aw_len   = aw_len;
    axi_req_o.aw_size  = AxiSizeBeat;
    axi_req_o.aw_burst = AxiBurstIncr;
    axi_req_o.w_valid  = w_valid;
    axi_req_o.w_data   = w_data;
    axi_req_o.w_strb   = w_strb;
    axi_req_o.w_last   = w_last;
    axi_req_o.b_ready  = b_ready && active_q;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.ar_addr  = ar_addr;
    axi_req_o.ar_len   = ar_len;
    axi_req_o.ar_size  = AxiSizeBeat;
    axi_req_o.ar_burst = AxiBurstIncr;
    axi_req_o.r_ready  = r_ready && active_q;
  end

  // ---------------------------------------------------------------------------
  // Poisoned jobs
  // ---------------------------------------------------------------------------

  logic rd_report;
  logic wr_report;
  logic wr_evt_valid;
  logic [NumJobSeq-1:0] poison_d;

  // Report the first bus error of a job. A status write error is always reported
  // because it ends the job with a code of its own.
  assign rd_report = rd_err_valid && !poison_q[rd_err_jseq];
  assign wr_report = done_err && (done_kind == WrStatus
                     || (!poison_q[done_jseq] && !(rd_report && rd_err_jseq == done_jseq)));
  assign wr_evt_valid = done_valid && (done_cmd || wr_report);

  // Clear a job's flag when its status write completes, which ends the job
  always_comb begin
    poison_d = poison_q;
    if (rd_err_valid) begin
      poison_d[rd_err_jseq] = 1'b1;
    end
    if (done_err && done_kind == WrLlr) begin
      poison_d[done_jseq] = 1'b1;
    end
    if (done_valid && done_cmd && done_kind == WrStatus) begin
      poison_d[done_jseq] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poison_q <= '0;
    end else begin
      poison_q <= poison_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Event queue
  // ---------------------------------------------------------------------------

  vol_dma_evt_t evt_q[EvtDepth];
  logic [EvtPtrW-1:0] evt_write_q;
  logic [EvtPtrW-1:0] evt_read_q;
  logic [EvtCountW-1:0] evt_count_q;
  vol_dma_evt_t rd_evt;
  vol_dma_evt_t wr_evt;
  logic [EvtSources-1:0] evt_push;
  logic evt_pop;

  assign rd_evt = '{
          jseq: rd_err_jseq,
          rd_err: 1'b1,
          wr_err: 1'b0,
          wr_done: 1'b0,
          wr_kind: WrLlr,
          addr: rd_err_addr
      };
  assign wr_evt = '{
          jseq: done_jseq,
          rd_err: 1'b0,
          wr_err: wr_report,
          wr_done: done_cmd,
          wr_kind: done_kind,
          addr: done_addr
      };
  assign evt_push = {wr_evt_valid, rd_report};
  assign evt_pop = evt_count_q != '0;

  // Throttle R and B while fewer than four entries are free, which covers the beats already taken
  assign evt_room = 32'(evt_count_q) + 4 <= EvtDepth;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_write_q <= '0;
      evt_read_q  <= '0;
      evt_count_q <= '0;
    end else begin
      evt_write_q <= evt_write_q + EvtPtrW'(evt_push[0]) + EvtPtrW'(evt_push[1]);
      evt_read_q <= evt_read_q + EvtPtrW'(evt_pop);
      evt_count_q <= evt_count_q + EvtCountW'(evt_push[0]) + EvtCountW'(evt_push[1])
                     - EvtCountW'(evt_pop);
    end
  end

  // Write the read event first when both arrive
  always_ff @(posedge clk_i) begin
    if (evt_push[0]) begin
      evt_q[evt_write_q] <= rd_evt;
    end
    if (evt_push[1]) begin
      evt_q[evt_write_q+EvtPtrW'(evt_push[0])] <= wr_evt;
    end
  end

  assign evt_valid_o = evt_pop;
  assign evt_o = evt_q[evt_read_q];

`ifndef SYNTHESIS
  // Expect no response in the first cycle out of reset, while the readies are held low
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !active_q |-> !axi_rsp_i.r_valid && !axi_rsp_i.b_valid)
  else $error("vol_dma: response in the first cycle out of reset");

  // Hold AXI valid and payload until ready
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ar_valid && !axi_rsp_i.ar_ready |=> ar_valid && $stable(
      ar_addr
  ) && $stable(
      ar_len
  ))
  else $error("vol_dma: AR changed before it was accepted");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aw_valid && !axi_rsp_i.aw_ready |=> aw_valid && $stable(
      aw_addr
  ) && $stable(
      aw_len
  ))
  else $error("vol_dma: AW changed before it was accepted");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   w_valid && !axi_rsp_i.w_ready
                   |=> w_valid && $stable(
      w_data
  ) && $stable(
      w_strb
  ) && $stable(
      w_last
  ))
  else $error("vol_dma: W changed before it was accepted");

  // Check burst lengths and 4 KB pages
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ar_valid |-> ar_len <= 8'(MaxBurst - 1)
                   && 32'(ar_addr[11:0]) + (32'(ar_len) + 1) * BeatBytes <= 4096)
  else $error("vol_dma: AR burst too long or across a 4 KB boundary");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aw_valid |-> aw_len <= 8'(MaxBurst - 1)
                   && 32'(aw_addr[11:0]) + (32'(aw_len) + 1) * BeatBytes <= 4096)
  else $error("vol_dma: AW burst too long or across a 4 KB boundary");

  // Expect the one ID and no EXOKAY
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_rsp_i.r_valid |-> axi_rsp_i.r_id == '0 && axi_rsp_i.r_resp != AxiRespExokay)
  else $error("vol_dma: unexpected read response ID or EXOKAY");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_rsp_i.b_valid |-> axi_rsp_i.b_id == '0 && axi_rsp_i.b_resp != AxiRespExokay)
  else $error("vol_dma: unexpected write response ID or EXOKAY");

  // Check event queue occupancy
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(evt_count_q) <= EvtDepth)
  else $error("vol_dma: event queue overflow");

  // Match each W burst against its AW length, whichever handshake comes first
  localparam int unsigned ShadowDepth = 32;
  localparam int unsigned ShadowPtrW = $clog2(ShadowDepth);
  logic [7:0] aw_shadow_q[ShadowDepth];
  logic [7:0] w_shadow_q[ShadowDepth];
  int unsigned aw_shadow_wr_q;
  int unsigned w_burst_q;
  int unsigned w_beat_q;
  logic aw_fire;
  logic w_fire;

  assign aw_fire = aw_valid && axi_rsp_i.aw_ready;
  assign w_fire  = w_valid && axi_rsp_i.w_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_shadow_wr_q <= 0;
      w_burst_q <= 0;
      w_beat_q <= 0;
    end else begin
      if (aw_fire) begin
        aw_shadow_q[ShadowPtrW'(aw_shadow_wr_q)] <= aw_len;
        aw_shadow_wr_q <= aw_shadow_wr_q + 1;
      end
      if (w_fire) begin
        w_beat_q <= w_last ? 0 : w_beat_q + 1;
        if (w_last) begin
          w_shadow_q[ShadowPtrW'(w_burst_q)] <= 8'(w_beat_q);
          w_burst_q <= w_burst_q + 1;
        end
      end
    end
  end

  // Keep W at most two bursts ahead of the AW handshakes
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   w_valid |-> w_burst_q <= aw_shadow_wr_q + 1)
  else $error("vol_dma: W beat more than two bursts ahead of AW");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   w_valid && w_burst_q < aw_shadow_wr_q
                   |-> w_last == (w_beat_q == 32'(aw_shadow_q[ShadowPtrW'(w_burst_q)])))
  else $error("vol_dma: WLAST does not match AWLEN");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aw_fire && aw_shadow_wr_q < w_burst_q
                   |-> aw_len == w_shadow_q[ShadowPtrW'(aw_shadow_wr_q)])
  else $error("vol_dma: AWLEN does not match the W burst sent ahead of it");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aw_fire && aw_shadow_wr_q == w_burst_q
                   |-> 32'(aw_len) >= w_beat_q && (!w_fire || w_last == (w_beat_q == 32'(aw_len))))
  else $error("vol_dma: AWLEN does not match the W beats sent ahead of it");

  // Complete every write command once, LLR commands in order and status
  // writes in order. A status write may overtake queued LLR commands.
  logic [JobSeqW:0] cmd_shadow_q[2][ShadowDepth];
  int unsigned cmd_shadow_wr_q[2];
  int unsigned cmd_shadow_rd_q[2];
  logic cmd_kind_out;

  assign cmd_kind_out = done_kind == WrStatus;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_shadow_wr_q <= '{0, 0};
      cmd_shadow_rd_q <= '{0, 0};
    end else begin
      if (wr_valid_i && wr_ready_o) begin
        cmd_shadow_q[0][ShadowPtrW'(cmd_shadow_wr_q[0])] <= {1'b0, wr_i.jseq};
        cmd_shadow_wr_q[0] <= cmd_shadow_wr_q[0] + 1;
      end
      if (stat_valid_i && stat_ready_o) begin
        cmd_shadow_q[1][ShadowPtrW'(cmd_shadow_wr_q[1])] <= {1'b1, stat_i.jseq};
        cmd_shadow_wr_q[1] <= cmd_shadow_wr_q[1] + 1;
      end
      if (wr_evt_valid && done_cmd) begin
        cmd_shadow_rd_q[cmd_kind_out] <= cmd_shadow_rd_q[cmd_kind_out] + 1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_evt_valid && done_cmd |-> cmd_shadow_rd_q[cmd_kind_out] <
                   cmd_shadow_wr_q[cmd_kind_out]
                   && cmd_shadow_q[cmd_kind_out][ShadowPtrW'(cmd_shadow_rd_q[cmd_kind_out])]
                   == {cmd_kind_out, done_jseq})
  else $error("vol_dma: write completion does not match the oldest open command");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cmd_shadow_wr_q[0] - cmd_shadow_rd_q[0] <= ShadowDepth
                   && cmd_shadow_wr_q[1] - cmd_shadow_rd_q[1] <= ShadowDepth)
  else $error("vol_dma: write command shadow overflow");

  // Find an open LLR command of a job
  function automatic bit llr_open(input logic [JobSeqW-1:0] jseq);
    for (int unsigned i = cmd_shadow_rd_q[0]; i < cmd_shadow_wr_q[0]; i++) begin
      if (cmd_shadow_q[0][ShadowPtrW'(i)] == {1'b0, jseq}) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Take a status write only after every LLR command of its job has completed
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stat_valid_i && stat_ready_o |-> !llr_open(
      stat_i.jseq
  ))
  else $error("vol_dma: status write taken while an LLR command of its job is open");
`endif

endmodule
