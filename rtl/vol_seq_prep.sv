// Group prep of the sequencer

module vol_seq_prep
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault,
    parameter type ctx_t = logic,
    parameter type pend_t = logic,
    parameter int unsigned SlotW = 12
) (
    input logic clk_i,
    // The reset also gates the assertions, which Verilator takes for a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic start_i,
    input vol_desc_t desc_i,
    input vol_glob_t glob_i,
    input logic [JobSeqW-1:0] jseq_i,
    output logic idle_o,
    output logic prep_valid_o,
    input logic prep_ready_i,
    output vol_prep_cmd_t prep_o,
    output logic grp_rd_valid_o,
    input logic grp_rd_ready_i,
    output vol_rd_cmd_t grp_rd_o,
    input logic pend_pop_i,
    output pend_t pend_o,
    output logic pend_empty_o
);

  localparam int unsigned GroupSize = Cfg.group_sc;
  localparam int unsigned GroupNumW = 7;
  localparam int unsigned ScW = $clog2(GroupSize + 1);
  localparam int unsigned MinSlot = 4;
  localparam int unsigned UpW = 10;
  localparam int unsigned PathW = UpW + 8;
  localparam int unsigned LanesLog2 = $clog2(Cfg.lanes);
  localparam int unsigned PendDepth = 2;
  localparam int unsigned PendPtrW = $clog2(PendDepth);

  typedef enum logic [1:0] {
    PrepIdle,
    PrepSetup,
    PrepWait,
    PrepIssue
  } prep_state_e;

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
  // Group prep
  // ---------------------------------------------------------------------------

  prep_state_e prep_state_q;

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

  logic prep_commit;
  logic prep_done;

  pend_t pend_new;
  logic pend_full;
  logic [PendPtrW:0] pend_count;

  ctx_t grp_new;

  vol_rd_cmd_t rd_grp_q;
  logic rd_grp_valid_q;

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
          if (start_i) begin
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
    if (start_i) begin
      job_q <= desc_i;
      job_glob_q <= glob_i;
      job_jseq_q <= jseq_i;
      job_up_q <= UpW'(desc_i.u) * UpW'(desc_i.p);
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
      if (grp_rd_ready_i) begin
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
      .data_t(pend_t)
  ) u_pend_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (prep_commit),
      .data_i (pend_new),
      .pop_i  (pend_pop_i),
      .data_o (pend_o),
      .empty_o(pend_empty_o),
      .full_o (pend_full),
      .count_o(pend_count)
  );


  assign idle_o = prep_state_q == PrepIdle;
  assign grp_rd_valid_o = rd_grp_valid_q;
  assign grp_rd_o = rd_grp_q;

`ifndef SYNTHESIS
  // Check the group FIFO
  assert property (@(posedge clk_i) disable iff (!rst_ni) pend_count <= (PendPtrW + 1)'(PendDepth));

  // Check that the prep command holds its payload until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prep_valid_o && !prep_ready_i |=> prep_valid_o && $stable(
      prep_o
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> prep_state_q == PrepIdle);
`endif

endmodule
