// Job and group sequencer

module vol_seq
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault
) (
    input logic clk_i,
    // The reset also gates the assertions, which Verilator takes for a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic job_valid_i,
    output logic job_ready_o,
    input vol_job_t job_i,
    output logic [3:0] rd_valid_o,
    input logic [3:0] rd_ready_i,
    output vol_rd_cmd_t [3:0] rd_o,
    output logic wr_valid_o,
    input logic wr_ready_i,
    output vol_llr_cmd_t wr_o,
    output logic stat_valid_o,
    input logic stat_ready_i,
    output vol_stat_cmd_t stat_o,
    input logic evt_valid_i,
    input vol_dma_evt_t evt_i,
    output logic prep_valid_o,
    input logic prep_ready_i,
    output vol_prep_cmd_t prep_o,
    output logic tok_valid_o,
    input logic tok_ready_i,
    output vol_re_tok_t tok_o,
    input logic release_valid_i,
    input logic release_half_i,
    output logic job_start_valid_o,
    output vol_job_start_t job_start_o,
    output logic job_end_valid_o,
    output vol_job_end_t job_end_o,
    output logic [JobSeqW-1:0] rec_jseq_o,
    input vol_status_rec_t rec_i,
    input logic llr_last_i,
    output logic stop_valid_o,
    output logic [JobSeqW-1:0] stop_jseq_o,
    output logic busy_o
);

  localparam int unsigned GroupSize = Cfg.group_sc;
  localparam int unsigned ScW = $clog2(GroupSize + 1);
  localparam int unsigned SlotW = 12;
  localparam int unsigned GrpDepth = 4;
  localparam int unsigned GrpPtrW = $clog2(GrpDepth) + 1;
  localparam int unsigned ReadAheadRe = 96;
  localparam int unsigned AheadW = 8;
  localparam int unsigned OffW = 22;
  localparam int unsigned ChunkBytesW = 11;
  localparam int unsigned BeatAddrLsb = $clog2(BeatBytes);
  localparam int unsigned HalfLoadW = 2;
  localparam int unsigned LlrDepth = 4;

  typedef enum logic [1:0] {
    ChunkIdle,
    ChunkOffset,
    ChunkAddr,
    ChunkIssue
  } chunk_state_e;

  // Keep what detection needs of a prepared group
  typedef struct packed {
    vol_jobinfo_t job;
    logic half;
    logic [NscW-1:0] sc_first;
    logic [ScW-1:0] n_sc;
    logic last;
    logic [NscW-1:0] nsc;
    logic [SymW-1:0] nsym;
    logic [1:0] density;
    logic [SlotW-1:0] slot;
    logic [4:0] sample_bytes;
    logic [5:0] llr_bytes;
    logic [AddrW-1:0] y_addr;
    logic [AddrW-1:0] la_addr;
    logic [AddrW-1:0] llr_addr;
  } grp_ctx_t;

  // A group whose prep has been issued and whose channel read waits for its half
  typedef struct packed {
    grp_ctx_t ctx;
    logic [AddrW-1:0] ch_addr;
    logic [LenW-1:0] ch_bytes;
  } pend_grp_t;

  // ---------------------------------------------------------------------------
  // Job acceptance
  // ---------------------------------------------------------------------------

  logic prep_idle;
  logic job_malformed;
  logic alloc_valid;
  logic alloc_ready;
  logic [JobSeqW-1:0] alloc_jseq;
  logic job_take;

  // Take malformed jobs at once, good ones when prep is free. Ready depends on the job's code,
  // so the queue must not derive its valid or payload from ready.
  assign job_malformed = job_i.code != StatusOk;
  assign alloc_valid = job_valid_i && (job_malformed || prep_idle);
  assign job_ready_o = alloc_ready && (job_malformed || prep_idle);
  assign job_take = job_valid_i && job_ready_o;

  assign job_start_valid_o = job_take;
  assign job_start_o.jseq = alloc_jseq;

  // ---------------------------------------------------------------------------
  // Group prep
  // ---------------------------------------------------------------------------

  logic [1:0][HalfLoadW-1:0] half_load_q;
  logic [1:0] half_last_q;
  logic half_free;
  logic ch_commit;
  logic ch_done;

  pend_grp_t pend_head;
  logic pend_empty;

  logic [GrpPtrW-1:0] grp_wr_q;
  logic [GrpPtrW-1:0] grp_ck_q;
  logic [GrpPtrW-1:0] grp_tok_q;
  logic grp_full;
  grp_ctx_t grp_q[GrpDepth];

  vol_rd_cmd_t rd_grp;
  vol_rd_cmd_t rd_ch_q;
  logic rd_grp_valid;
  logic rd_ch_valid_q;

  // Issue prep and group record up to two groups ahead of the channel read
  vol_seq_prep #(
      .Cfg   (Cfg),
      .ctx_t (grp_ctx_t),
      .pend_t(pend_grp_t),
      .SlotW (SlotW)
  ) u_prep (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (job_take && !job_malformed),
      .desc_i        (job_i.desc),
      .glob_i        (job_i.glob),
      .jseq_i        (alloc_jseq),
      .idle_o        (prep_idle),
      .prep_valid_o  (prep_valid_o),
      .prep_ready_i  (prep_ready_i),
      .prep_o        (prep_o),
      .grp_rd_valid_o(rd_grp_valid),
      .grp_rd_ready_i(rd_ready_i[RdGroup]),
      .grp_rd_o      (rd_grp),
      .pend_pop_i    (ch_commit),
      .pend_o        (pend_head),
      .pend_empty_o  (pend_empty)
  );

  // ---------------------------------------------------------------------------
  // Channel read, once the group's half is free
  // ---------------------------------------------------------------------------

  // Let a half take a new group when empty, or in the last symbol of its only group
  assign half_free = (half_load_q[pend_head.ctx.half] == '0) ||
      ((half_load_q[pend_head.ctx.half] == HalfLoadW'(1)) && half_last_q[pend_head.ctx.half]);
  assign grp_full = (grp_wr_q - grp_tok_q) == GrpPtrW'(GrpDepth);
  assign ch_commit = !pend_empty && !rd_ch_valid_q && half_free && !grp_full;
  assign ch_done = rd_ch_valid_q && rd_ready_i[RdChannel];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ch_valid_q <= 1'b0;
    end else if (ch_commit) begin
      rd_ch_valid_q <= 1'b1;
    end else if (ch_done) begin
      rd_ch_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ch_commit) begin
      rd_ch_q.kind <= RdChannel;
      rd_ch_q.jseq <= pend_head.ctx.job.jseq;
      rd_ch_q.addr <= pend_head.ch_addr;
      rd_ch_q.bytes <= pend_head.ch_bytes;
      rd_ch_q.rec_bytes <= 6'd32;
      grp_q[grp_wr_q[GrpPtrW-2:0]] <= pend_head.ctx;
    end
  end

  // ---------------------------------------------------------------------------
  // Chunk commands: sample and a priori reads, LLR write
  // ---------------------------------------------------------------------------

  chunk_state_e chunk_state_q;
  // Each walker reads only its own fields of the shared group context.
  // verilator lint_off UNUSEDSIGNAL
  grp_ctx_t ck_ctx;
  // verilator lint_on UNUSEDSIGNAL
  logic ck_avail;
  logic ck_room;
  logic ck_done;
  logic ck_last_sym;
  logic [SymW-1:0] ck_sym_q;
  logic [ReIdxW-1:0] ck_re_sym_q;
  logic [ReIdxW-1:0] ck_re_first_q;
  logic [ChunkBytesW-1:0] ck_y_bytes_q;
  logic [ChunkBytesW-1:0] ck_la_bytes_q;
  logic [OffW-1:0] ck_y_off_q;
  logic [OffW-1:0] ck_la_off_q;
  logic [OffW-BeatAddrLsb-1:0] ck_la_last_beat;
  logic [AheadW-1:0] ahead_q;
  logic tok_load;

  vol_rd_cmd_t rd_y_q;
  vol_rd_cmd_t rd_la_q;
  logic rd_y_valid_q;
  logic rd_la_valid_q;
  vol_llr_cmd_t llr_cmd_q;
  logic llr_req_q;
  logic llr_push;

  assign ck_ctx = grp_q[grp_ck_q[GrpPtrW-2:0]];
  assign ck_avail = grp_ck_q != grp_wr_q;
  assign ck_room = (ahead_q + AheadW'(ck_ctx.n_sc)) <= AheadW'(ReadAheadRe);
  assign ck_done = (chunk_state_q == ChunkIssue) && !rd_y_valid_q && !rd_la_valid_q && !llr_req_q;
  assign ck_last_sym = ck_sym_q == (ck_ctx.nsym - 1'b1);
  assign ck_la_last_beat = (OffW - BeatAddrLsb)'((ck_la_off_q + OffW'(ck_la_bytes_q) - 1'b1) >>
                                                  BeatAddrLsb);

  // Walk groups and symbols ahead of the tokens
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_state_q <= ChunkIdle;
      grp_ck_q <= '0;
      ck_sym_q <= '0;
      ck_re_sym_q <= '0;
    end else begin
      unique case (chunk_state_q)
        ChunkIdle: begin
          if (ck_avail && ck_room) begin
            chunk_state_q <= ChunkOffset;
          end
        end
        ChunkOffset: chunk_state_q <= ChunkAddr;
        ChunkAddr: chunk_state_q <= ChunkIssue;
        ChunkIssue: begin
          if (ck_done) begin
            chunk_state_q <= ChunkIdle;
            if (ck_last_sym) begin
              grp_ck_q <= grp_ck_q + 1'b1;
              ck_sym_q <= '0;
              ck_re_sym_q <= '0;
            end else begin
              ck_sym_q <= ck_sym_q + 1'b1;
              ck_re_sym_q <= ck_re_sym_q + ReIdxW'(ck_ctx.nsc);
            end
          end
        end
        default: chunk_state_q <= ChunkIdle;
      endcase
    end
  end

  // Form offsets, then addresses and the LLR beat count
  always_ff @(posedge clk_i) begin
    unique case (chunk_state_q)
      ChunkIdle: begin
        ck_re_first_q <= ck_re_sym_q + ReIdxW'(ck_ctx.sc_first);
        ck_y_bytes_q  <= ChunkBytesW'(ck_ctx.n_sc) * ChunkBytesW'(ck_ctx.sample_bytes);
        ck_la_bytes_q <= ChunkBytesW'(ck_ctx.n_sc) * ChunkBytesW'(ck_ctx.llr_bytes);
      end
      ChunkOffset: begin
        ck_y_off_q  <= OffW'(ck_re_first_q) * OffW'(ck_ctx.sample_bytes);
        ck_la_off_q <= OffW'(ck_re_first_q) * OffW'(ck_ctx.llr_bytes);
      end
      ChunkAddr: begin
        rd_y_q.kind <= RdSample;
        rd_y_q.jseq <= ck_ctx.job.jseq;
        rd_y_q.addr <= ck_ctx.y_addr + AddrW'(ck_y_off_q);
        rd_y_q.bytes <= LenW'(ck_y_bytes_q);
        rd_y_q.rec_bytes <= 6'(ck_ctx.sample_bytes);

        rd_la_q.kind <= RdPrior;
        rd_la_q.jseq <= ck_ctx.job.jseq;
        rd_la_q.addr <= ck_ctx.la_addr + AddrW'(ck_la_off_q);
        rd_la_q.bytes <= LenW'(ck_la_bytes_q);
        rd_la_q.rec_bytes <= ck_ctx.llr_bytes;

        llr_cmd_q.jseq <= ck_ctx.job.jseq;
        llr_cmd_q.addr <= ck_ctx.llr_addr + AddrW'({ck_la_off_q[OffW-1:BeatAddrLsb],
                                                    BeatAddrLsb'(0)});
        llr_cmd_q.beats <= LenW'(ck_la_last_beat - ck_la_off_q[OffW-1:BeatAddrLsb] + 1'b1);
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_y_valid_q <= 1'b0;
      rd_la_valid_q <= 1'b0;
      llr_req_q <= 1'b0;
    end else if (chunk_state_q == ChunkAddr) begin
      rd_y_valid_q <= 1'b1;
      rd_la_valid_q <= ck_ctx.job.apriori_en;
      llr_req_q <= 1'b1;
    end else begin
      if (rd_ready_i[RdSample]) begin
        rd_y_valid_q <= 1'b0;
      end
      if (rd_ready_i[RdPrior]) begin
        rd_la_valid_q <= 1'b0;
      end
      if (llr_push) begin
        llr_req_q <= 1'b0;
      end
    end
  end

  // Count REs whose reads are out ahead of their tokens
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q <= '0;
    end else begin
      ahead_q <= ahead_q + (ck_done ? AheadW'(ck_ctx.n_sc) : '0) - AheadW'(tok_load);
    end
  end

  // ---------------------------------------------------------------------------
  // RE tokens
  // ---------------------------------------------------------------------------

  // Each walker reads only its own fields of the shared group context.
  // verilator lint_off UNUSEDSIGNAL
  grp_ctx_t tk_ctx;
  // verilator lint_on UNUSEDSIGNAL
  logic [ScW-1:0] tk_sc_q;
  logic [SymW-1:0] tk_sym_q;
  logic [ReIdxW-1:0] tk_re_sym_q;
  logic tk_last_chunk;
  logic tk_last_sym;
  logic tok_fire;
  logic tok_full_q;
  logic [SlotW-1:0] tok_slot_q;
  logic [SlotW-1:0] slot_wait_q;
  vol_re_tok_t tok_next;

  assign tk_ctx = grp_q[grp_tok_q[GrpPtrW-2:0]];
  assign tk_last_chunk = tk_sc_q == (tk_ctx.n_sc - 1'b1);
  assign tk_last_sym = tk_sym_q == (tk_ctx.nsym - 1'b1);

  // Issue at most one token per slot
  assign tok_valid_o = tok_full_q && (slot_wait_q == '0);
  assign tok_fire = tok_valid_o && tok_ready_i;
  assign tok_load = (!tok_full_q || tok_fire) && (ahead_q != '0);

  always_comb begin
    tok_next.job = tk_ctx.job;
    tok_next.half = tk_ctx.half;
    tok_next.est = EstIdxW'(tk_sc_q >> tk_ctx.density);
    tok_next.sym = tk_sym_q;
    tok_next.re_idx = tk_re_sym_q + ReIdxW'(tk_ctx.sc_first) + ReIdxW'(tk_sc_q);
    tok_next.first_chunk = tk_sc_q == '0;
    tok_next.last_chunk = tk_last_chunk;
    tok_next.last_group = tk_last_chunk && tk_last_sym;
    tok_next.last_sym = tk_last_sym;
    tok_next.last_job = tk_last_chunk && tk_last_sym && tk_ctx.last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tok_full_q <= 1'b0;
      slot_wait_q <= '0;
      tk_sc_q <= '0;
      tk_sym_q <= '0;
      tk_re_sym_q <= '0;
      grp_tok_q <= '0;
    end else begin
      if (tok_fire) begin
        slot_wait_q <= tok_slot_q - 1'b1;
      end else if (slot_wait_q != '0) begin
        slot_wait_q <= slot_wait_q - 1'b1;
      end
      if (tok_load) begin
        tok_full_q <= 1'b1;
      end else if (tok_fire) begin
        tok_full_q <= 1'b0;
      end
      if (tok_load) begin
        if (!tk_last_chunk) begin
          tk_sc_q <= tk_sc_q + 1'b1;
        end else if (!tk_last_sym) begin
          tk_sc_q <= '0;
          tk_sym_q <= tk_sym_q + 1'b1;
          tk_re_sym_q <= tk_re_sym_q + ReIdxW'(tk_ctx.nsc);
        end else begin
          tk_sc_q <= '0;
          tk_sym_q <= '0;
          tk_re_sym_q <= '0;
          grp_tok_q <= grp_tok_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tok_load) begin
      tok_o <= tok_next;
      tok_slot_q <= tk_ctx.slot;
    end
  end

  // ---------------------------------------------------------------------------
  // Group FIFO and half occupancy
  // ---------------------------------------------------------------------------

  logic tok_opens_last_sym;

  assign tok_opens_last_sym = tok_load && tk_last_sym && (tk_sc_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grp_wr_q <= '0;
      half_load_q <= '0;
      half_last_q <= '0;
    end else begin
      if (ch_done) begin
        grp_wr_q <= grp_wr_q + 1'b1;
      end
      for (int h = 0; h < 2; h++) begin
        half_load_q[h] <= half_load_q[h] +
            HalfLoadW'(ch_commit && (pend_head.ctx.half == 1'(h))) -
            HalfLoadW'(release_valid_i && (release_half_i == 1'(h)));
        if (ch_commit && (pend_head.ctx.half == 1'(h))) begin
          half_last_q[h] <= 1'b0;
        end else if (tok_opens_last_sym && (tk_ctx.half == 1'(h))) begin
          half_last_q[h] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write commands and job end
  // ---------------------------------------------------------------------------

  logic wr_load;
  logic llr_empty;
  logic llr_full;
  logic llr_pop;
  vol_llr_cmd_t llr_head;
  // Only empty and full are used
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(LlrDepth+1)-1:0] llr_count;
  // verilator lint_on UNUSEDSIGNAL

  // Queue LLR commands
  assign llr_push = llr_req_q && !llr_full;

  vol_dma_fifo #(
      .Depth (LlrDepth),
      .data_t(vol_llr_cmd_t)
  ) u_llr_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (llr_push),
      .data_i (llr_cmd_q),
      .pop_i  (llr_pop),
      .data_o (llr_head),
      .empty_o(llr_empty),
      .full_o (llr_full),
      .count_o(llr_count)
  );

  // Send LLR commands from the queue. Status writes leave on their own channel, so that a finished
  // job's status write never waits behind an LLR command of a later job.
  assign wr_load = !wr_valid_o || wr_ready_i;
  assign llr_pop = wr_load && !llr_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_o <= 1'b0;
    end else if (wr_load) begin
      wr_valid_o <= !llr_empty;
    end
  end

  always_ff @(posedge clk_i) begin
    if (llr_pop) begin
      wr_o <= llr_head;
    end
  end

  vol_seq_end #(
      .Cfg(Cfg)
  ) u_end (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .alloc_valid_i      (alloc_valid),
      .alloc_ready_o      (alloc_ready),
      .alloc_tag_i        (job_i.desc.tag),
      .alloc_status_addr_i(job_i.desc.status_addr),
      .alloc_code_i       (job_i.code),
      .alloc_field_i      (job_i.field),
      .alloc_jseq_o       (alloc_jseq),
      .llr_issue_valid_i  (llr_push),
      .llr_issue_jseq_i   (llr_cmd_q.jseq),
      .tok_done_valid_i   (tok_fire && tok_o.last_job),
      .tok_done_jseq_i    (tok_o.job.jseq),
      .llr_last_valid_i   (llr_last_i),
      .stop_valid_o       (stop_valid_o),
      .stop_jseq_o        (stop_jseq_o),
      .evt_valid_i        (evt_valid_i),
      .evt_i              (evt_i),
      .stat_valid_o       (stat_valid_o),
      .stat_ready_i       (stat_ready_i),
      .stat_o             (stat_o),
      .rec_jseq_o         (rec_jseq_o),
      .rec_i              (rec_i),
      .job_end_valid_o    (job_end_valid_o),
      .job_end_o          (job_end_o),
      .busy_o             (busy_o)
  );

  // Collect the read streams
  always_comb begin
    rd_o = '0;
    rd_o[RdGroup] = rd_grp;
    rd_o[RdChannel] = rd_ch_q;
    rd_o[RdSample] = rd_y_q;
    rd_o[RdPrior] = rd_la_q;
    rd_valid_o = '0;
    rd_valid_o[RdGroup] = rd_grp_valid;
    rd_valid_o[RdChannel] = rd_ch_valid_q;
    rd_valid_o[RdSample] = rd_y_valid_q;
    rd_valid_o[RdPrior] = rd_la_valid_q;
  end

`ifndef SYNTHESIS
  // Check the half rule and the group FIFO
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ch_commit |-> (half_load_q[pend_head.ctx.half] == '0) ||
      ((half_load_q[pend_head.ctx.half] == HalfLoadW'(1)) && half_last_q[pend_head.ctx.half]));

  for (genvar h = 0; h < 2; h++) begin : gen_half_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) half_load_q[h] <= HalfLoadW'(2));

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        release_valid_i && (release_half_i == 1'(h)) |-> half_load_q[h] != '0);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (grp_wr_q - grp_tok_q) <= GrpPtrW'(GrpDepth));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (grp_ck_q - grp_tok_q) <= (grp_wr_q - grp_tok_q));

  assert property (@(posedge clk_i) disable iff (!rst_ni) ahead_q != '0 |-> grp_tok_q != grp_wr_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) ahead_q <= AheadW'(ReadAheadRe));

  // Check token fields
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tok_load |-> (tk_sc_q < tk_ctx.n_sc) && (tk_sym_q < tk_ctx.nsym) &&
      (32'(tok_next.est) < (GroupSize >> tk_ctx.density)));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tok_load |-> 32'(tok_next.re_idx) < (32'(tk_ctx.nsc) * 32'(tk_ctx.nsym)));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tok_load |-> !tok_next.last_job || tok_next.last_group);

  // Check that every stream holds its payload until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tok_valid_o && !tok_ready_i |=> tok_valid_o && $stable(
      tok_o
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(
      wr_o
  ));

  for (genvar k = 0; k < 4; k++) begin : gen_rd_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_valid_o[k] && !rd_ready_i[k] |=> rd_valid_o[k] && $stable(
        rd_o[k]
    ));
  end
`endif

endmodule
