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
    output vol_wr_cmd_t wr_o,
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
  localparam int unsigned GroupNumW = 7;
  localparam int unsigned ScW = $clog2(GroupSize + 1);
  localparam int unsigned SlotW = 12;
  localparam int unsigned MinSlot = 4;
  localparam int unsigned UpW = 10;
  localparam int unsigned PathW = UpW + 8;
  localparam int unsigned LanesLog2 = $clog2(Cfg.lanes);
  localparam int unsigned GrpDepth = 4;
  localparam int unsigned GrpPtrW = $clog2(GrpDepth) + 1;
  localparam int unsigned ReadAheadRe = 96;
  localparam int unsigned AheadW = 8;
  localparam int unsigned OffW = 22;
  localparam int unsigned ChunkBytesW = 11;
  localparam int unsigned BeatAddrLsb = $clog2(BeatBytes);
  localparam int unsigned HalfLoadW = 2;
  localparam int unsigned LlrDepth = 4;
  localparam int unsigned PendDepth = 2;
  localparam int unsigned PendPtrW = $clog2(PendDepth);

  typedef enum logic [1:0] {
    PrepIdle,
    PrepSetup,
    PrepWait,
    PrepIssue
  } prep_state_e;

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

  typedef struct packed {
    logic [JobSeqW-1:0] jseq;
    logic [AddrW-1:0] addr;
    logic [LenW-1:0] beats;
  } llr_cmd_t;

  // A group whose prep has been issued and whose channel read waits for its half
  typedef struct packed {
    grp_ctx_t ctx;
    logic [AddrW-1:0] ch_addr;
    logic [LenW-1:0] ch_bytes;
  } pend_grp_t;

  // Count distinct search prefixes per depth
  function automatic logic [2:0] prefixes(logic [2:0] nt, int unsigned depth);
    case (nt)
      3'd2: return 3'd2;
      3'd3: return (depth == 1) ? 3'd2 : 3'd3;
      3'd4: return (depth <= 2) ? 3'd2 : 3'd4;
      default: return 3'd1;
    endcase
  endfunction

  // Round up to a power of two
  function automatic logic [PathW-1:0] pow2_ceil(logic [PathW-1:0] value);
    logic [PathW-1:0] below;
    logic [PathW-1:0] result;
    below  = value - 1'b1;
    result = PathW'(1);
    for (int unsigned bit_index = 0; bit_index < PathW; bit_index++) begin
      if (below[bit_index]) begin
        result = PathW'(1) << (bit_index + 1);
      end
    end
    return result;
  endfunction

  // Size the RE slot. Each distinct prefix of depth i takes ceil(pow2(S) * M / lanes) passes,
  // where S = min(u*p, M^(i-1)) survivors padded to a power of two so that the paths of a state
  // fill an aligned block of lanes, and the slot is never shorter than four cycles.
  function automatic logic [SlotW-1:0] slot_cycles(vol_mode_e mode, logic [2:0] nt,
                                                   vol_mod_e modulation, logic [UpW-1:0] up);
    logic [PathW-1:0] survivors;
    logic [PathW-1:0] paths;
    logic [PathW-1:0] padded;
    logic [SlotW-1:0] passes;
    logic [SlotW-1:0] depth_passes;
    survivors = PathW'(1);
    passes = '0;
    for (int unsigned depth = 1; depth <= MaxLayers; depth++) begin
      if (depth <= 32'(nt)) begin
        paths = survivors << (2 * (32'(modulation) + 1));
        padded = pow2_ceil(survivors) << (2 * (32'(modulation) + 1));
        depth_passes = SlotW'((padded + PathW'(Cfg.lanes - 1)) >> LanesLog2);
        passes = passes + SlotW'(depth_passes * prefixes(nt, depth));
        survivors = (paths < PathW'(up)) ? paths : PathW'(up);
      end
    end
    if ((mode != ModeTrellis) || (passes < SlotW'(MinSlot))) begin
      return SlotW'(MinSlot);
    end
    return passes;
  endfunction

  // ---------------------------------------------------------------------------
  // Job acceptance
  // ---------------------------------------------------------------------------

  prep_state_e prep_state_q;
  logic job_malformed;
  logic alloc_valid;
  logic alloc_ready;
  logic [JobSeqW-1:0] alloc_jseq;
  logic job_take;

  // Take malformed jobs at once, good ones when prep is free. Ready depends on the job's code,
  // so the queue must not derive its valid or payload from ready.
  assign job_malformed = job_i.code != StatusOk;
  assign alloc_valid = job_valid_i && (job_malformed || (prep_state_q == PrepIdle));
  assign job_ready_o = alloc_ready && (job_malformed || (prep_state_q == PrepIdle));
  assign job_take = job_valid_i && job_ready_o;

  assign job_start_valid_o = job_take;
  assign job_start_o.jseq = alloc_jseq;

  // ---------------------------------------------------------------------------
  // Group prep
  // ---------------------------------------------------------------------------

  // Tag and status address live in the job-end FIFO, so prep leaves them unread.
  // verilator lint_off UNUSEDSIGNAL
  vol_desc_t job_q;
  // verilator lint_on UNUSEDSIGNAL
  vol_glob_t job_glob_q;
  logic [JobSeqW-1:0] job_jseq_q;
  logic [UpW-1:0] job_up_q;
  logic [SlotW-1:0] job_slot_q;
  logic job_ch_wide_q;
  vol_jobinfo_t job_info;

  logic [GroupNumW-1:0] grp_num_q;
  logic [NscW-1:0] grp_sc_first_q;
  logic [NscW-1:0] grp_sc_left_q;
  logic next_half_q;
  logic grp_last;
  logic [ScW-1:0] grp_n;
  logic [NscW-1:0] grp_est_first;
  logic [EstIdxW-1:0] grp_n_est;

  logic [1:0][HalfLoadW-1:0] half_load_q;
  logic [1:0] half_last_q;
  logic half_free;
  logic prep_commit;
  logic prep_done;
  logic ch_commit;
  logic ch_done;

  pend_grp_t pend_new;
  pend_grp_t pend_head;
  logic pend_empty;
  logic pend_full;
  logic [PendPtrW:0] pend_count;

  logic [GrpPtrW-1:0] grp_wr_q;
  logic [GrpPtrW-1:0] grp_ck_q;
  logic [GrpPtrW-1:0] grp_tok_q;
  logic grp_full;
  grp_ctx_t grp_q[GrpDepth];
  grp_ctx_t grp_new;

  vol_rd_cmd_t rd_grp_q;
  vol_rd_cmd_t rd_ch_q;
  logic rd_grp_valid_q;
  logic rd_ch_valid_q;

  always_comb begin
    job_info.jseq = job_jseq_q;
    job_info.nt = job_q.nt;
    job_info.nr = job_q.nr;
    job_info.modulation = job_q.modulation;
    job_info.mode = job_q.mode;
    job_info.apriori_en = job_q.apriori_en;
    job_info.purge_en = job_q.purge_en;
    job_info.u = job_q.u;
    job_info.p = job_q.p;
    job_info.llr_scale = job_q.llr_scale;
    job_info.clip_shift = job_glob_q.clip_shift;
  end

  // Size the current group
  assign grp_last = grp_sc_left_q <= NscW'(GroupSize);
  assign grp_n = grp_last ? ScW'(grp_sc_left_q) : ScW'(GroupSize);
  assign grp_est_first = grp_sc_first_q >> job_q.density;
  assign grp_n_est = EstIdxW'(grp_n >> job_q.density);

  // Issue prep and group record up to two groups ahead of the channel read, so that the
  // whitening matrix is ready before the group's half frees up
  assign prep_commit = (prep_state_q == PrepWait) && !pend_full;
  assign prep_done = (prep_state_q == PrepIssue) && !prep_valid_o && !rd_grp_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_state_q <= PrepIdle;
      grp_num_q <= '0;
      grp_sc_first_q <= '0;
      grp_sc_left_q <= '0;
      next_half_q <= 1'b0;
    end else begin
      unique case (prep_state_q)
        PrepIdle: begin
          if (job_take && !job_malformed) begin
            prep_state_q <= PrepSetup;
          end
        end
        PrepSetup: begin
          grp_num_q <= '0;
          grp_sc_first_q <= '0;
          grp_sc_left_q <= job_q.nsc;
          prep_state_q <= PrepWait;
        end
        PrepWait: begin
          if (prep_commit) begin
            prep_state_q <= PrepIssue;
          end
        end
        PrepIssue: begin
          if (prep_done) begin
            next_half_q <= !next_half_q;
            grp_num_q <= grp_num_q + 1'b1;
            grp_sc_first_q <= grp_sc_first_q + NscW'(GroupSize);
            grp_sc_left_q <= grp_sc_left_q - NscW'(GroupSize);
            prep_state_q <= grp_last ? PrepIdle : PrepWait;
          end
        end
        default: prep_state_q <= PrepIdle;
      endcase
    end
  end

  // Hold the job fields during its prep
  always_ff @(posedge clk_i) begin
    if (job_take && !job_malformed) begin
      job_q <= job_i.desc;
      job_glob_q <= job_i.glob;
      job_jseq_q <= alloc_jseq;
      job_up_q <= UpW'(job_i.desc.u) * UpW'(job_i.desc.p);
    end
    if (prep_state_q == PrepSetup) begin
      job_slot_q <= slot_cycles(job_q.mode, job_q.nt, job_q.modulation, job_up_q);
      job_ch_wide_q <= (job_q.nr * job_q.nt) > 6'd8;
    end
  end

  // Issue the prep command and the group record read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_valid_o   <= 1'b0;
      rd_grp_valid_q <= 1'b0;
    end else if (prep_commit) begin
      prep_valid_o   <= 1'b1;
      rd_grp_valid_q <= 1'b1;
    end else begin
      if (prep_ready_i) begin
        prep_valid_o <= 1'b0;
      end
      if (rd_ready_i[RdGroup]) begin
        rd_grp_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (prep_commit) begin
      prep_o.job <= job_info;
      prep_o.half <= next_half_q;
      prep_o.n_est <= grp_n_est;
      prep_o.est_first <= grp_est_first;
      prep_o.last_group <= grp_last;
      prep_o.glob <= job_glob_q;

      rd_grp_q.kind <= RdGroup;
      rd_grp_q.jseq <= job_jseq_q;
      rd_grp_q.addr <= job_q.grp_addr + AddrW'({grp_num_q, 6'd0});
      rd_grp_q.bytes <= LenW'(64);
      rd_grp_q.rec_bytes <= 6'd32;
    end
  end

  // Describe the group for detection
  always_comb begin
    grp_new.job = job_info;
    grp_new.half = next_half_q;
    grp_new.sc_first = grp_sc_first_q;
    grp_new.n_sc = grp_n;
    grp_new.last = grp_last;
    grp_new.nsc = job_q.nsc;
    grp_new.nsym = job_q.nsym;
    grp_new.density = job_q.density;
    grp_new.slot = job_slot_q;
    grp_new.sample_bytes = {job_q.nr, 2'b00};
    grp_new.llr_bytes = 6'(job_q.nt) * 6'(bits_per_sym(job_q.modulation));
    grp_new.y_addr = job_q.y_addr;
    grp_new.la_addr = job_q.la_addr;
    grp_new.llr_addr = job_q.llr_addr;
  end

  // Queue the group for its channel read
  logic [AddrW-1:0] grp_ch_addr;
  logic [ LenW-1:0] grp_ch_bytes;

  assign grp_ch_addr = job_q.ch_addr +
      (job_ch_wide_q ? AddrW'({grp_est_first, 6'd0}) : AddrW'({grp_est_first, 5'd0}));
  assign grp_ch_bytes = job_ch_wide_q ? LenW'({grp_n_est, 6'd0}) : LenW'({grp_n_est, 5'd0});

  assign pend_new = '{ctx: grp_new, ch_addr: grp_ch_addr, ch_bytes: grp_ch_bytes};

  vol_dma_fifo #(
      .Depth (PendDepth),
      .data_t(pend_grp_t)
  ) u_pend_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (prep_commit),
      .data_i (pend_new),
      .pop_i  (ch_commit),
      .data_o (pend_head),
      .empty_o(pend_empty),
      .full_o (pend_full),
      .count_o(pend_count)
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
  llr_cmd_t llr_cmd_q;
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

  logic stat_valid;
  logic stat_ready;
  logic stat_take;
  vol_wr_cmd_t stat_cmd;
  logic wr_load;
  logic llr_empty;
  logic llr_full;
  logic llr_pop;
  llr_cmd_t llr_head;
  // Only empty and full are used
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(LlrDepth+1)-1:0] llr_count;
  // verilator lint_on UNUSEDSIGNAL

  // Queue LLR commands
  assign llr_push = llr_req_q && !llr_full;

  vol_dma_fifo #(
      .Depth (LlrDepth),
      .data_t(llr_cmd_t)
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

  // Send a status write ahead of queued LLR commands, and only into an empty register while the
  // memory master is ready. The master queues LLR commands and issues the status write ahead of
  // every LLR burst whose beats are not all buffered yet.
  assign wr_load = !wr_valid_o || wr_ready_i;
  assign stat_ready = !wr_valid_o && wr_ready_i;
  assign stat_take = stat_valid && stat_ready;
  assign llr_pop = wr_load && !llr_empty && !stat_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_o <= 1'b0;
    end else if (wr_load) begin
      wr_valid_o <= stat_take || !llr_empty;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stat_take) begin
      wr_o <= stat_cmd;
    end else if (llr_pop) begin
      wr_o.kind <= WrLlr;
      wr_o.jseq <= llr_head.jseq;
      wr_o.addr <= llr_head.addr;
      wr_o.beats <= llr_head.beats;
      wr_o.status_data <= '0;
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
      .stat_valid_o       (stat_valid),
      .stat_ready_i       (stat_ready),
      .stat_o             (stat_cmd),
      .rec_jseq_o         (rec_jseq_o),
      .rec_i              (rec_i),
      .job_end_valid_o    (job_end_valid_o),
      .job_end_o          (job_end_o),
      .busy_o             (busy_o)
  );

  // Collect the read streams
  always_comb begin
    rd_o = '0;
    rd_o[RdGroup] = rd_grp_q;
    rd_o[RdChannel] = rd_ch_q;
    rd_o[RdSample] = rd_y_q;
    rd_o[RdPrior] = rd_la_q;
    rd_valid_o = '0;
    rd_valid_o[RdGroup] = rd_grp_valid_q;
    rd_valid_o[RdChannel] = rd_ch_valid_q;
    rd_valid_o[RdSample] = rd_y_valid_q;
    rd_valid_o[RdPrior] = rd_la_valid_q;
  end

`ifndef SYNTHESIS
  // Check the half rule and the group FIFO
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ch_commit |-> (half_load_q[pend_head.ctx.half] == '0) ||
      ((half_load_q[pend_head.ctx.half] == HalfLoadW'(1)) && half_last_q[pend_head.ctx.half]));

  assert property (@(posedge clk_i) disable iff (!rst_ni) pend_count <= (PendPtrW + 1)'(PendDepth));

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
      prep_valid_o && !prep_ready_i |=> prep_valid_o && $stable(
      prep_o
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

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_take && !job_malformed |-> prep_state_q == PrepIdle);
`endif

endmodule
