// Sample and group record ingest

module vol_ingest
  import vol_pkg::*;
#(
    // The sizes of this unit do not depend on the configuration
    // verilator lint_off UNUSEDPARAM
    parameter vol_cfg_t Cfg = VolCfgDefault
    // verilator lint_on UNUSEDPARAM
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        prep_valid_i,
    output logic                        prep_ready_o,
    input  vol_prep_cmd_t               prep_i,
    input  logic                        grp_valid_i,
    output logic                        grp_ready_o,
    // Records carry routing fields that only the assertions read
    // verilator lint_off UNUSEDSIGNAL
    input  vol_rd_rec_t                 grp_i,
    input  logic                        ch_valid_i,
    output logic                        ch_ready_o,
    input  vol_rd_rec_t                 ch_i,
    output logic                        hdr_valid_o,
    input  logic                        hdr_ready_i,
    output vol_grp_hdr_t                hdr_o,
    output logic                        est_valid_o,
    input  logic                        est_ready_i,
    output vol_est_raw_t                est_o,
    input  logic                        tok_valid_i,
    output logic                        tok_ready_o,
    input  vol_re_tok_t                 tok_i,
    input  logic                        y_valid_i,
    output logic                        y_ready_o,
    input  vol_rd_rec_t                 y_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                        re_valid_o,
    input  logic                        re_ready_i,
    output vol_re_t                     re_o,
    output logic                        clip_valid_o,
    output logic          [JobSeqW-1:0] clip_jseq_o,
    output logic                        clamp_valid_o,
    output logic          [JobSeqW-1:0] clamp_jseq_o,
    output logic                        whiten_valid_o,
    output logic          [JobSeqW-1:0] whiten_jseq_o
);

  localparam int unsigned TraceW = CovDiagW + 2;
  localparam int unsigned NoiseW = TraceW + 16;
  localparam int unsigned CtxDepth = 4;
  localparam int unsigned CtxPtrW = $clog2(CtxDepth);

  // Exponents and clip level of one group, kept until its first RE
  typedef struct packed {
    logic [ExpW-1:0] exp_ch;
    logic [MaxSym-1:0][ExpW-1:0] exp_sym;
    logic [14:0] clip_level;
    vol_whiten_t coef;
  } group_ctx_t;

  // Fields that pass the whitening beside an estimate or an RE
  typedef struct packed {
    logic half;
    logic [EstIdxW-1:0] est;
    logic last;
    logic poisoned;
  } est_tag_t;

  typedef struct packed {
    vol_re_tok_t tok;
    logic clip;
    logic poisoned;
  } re_tag_t;

  typedef enum logic [2:0] {
    PrepIdle,
    PrepRecord,
    PrepNoise,
    PrepNormalize,
    PrepWhiten,
    PrepHand
  } prep_state_e;

  // A prepared group waiting for its header, flags and values
  typedef struct packed {
    vol_prep_cmd_t cmd;
    logic clamp;
    logic poisoned;
    logic floored;
  } ready_flags_t;

  typedef struct packed {
    logic [N0MantW-1:0] n0_m;
    logic signed [N0ExpW-1:0] n0_e;
    logic [ExpW-1:0] exp_ch;
    logic [MaxSym-1:0][ExpW-1:0] exp_sym;
    vol_whiten_t coef;
  } ready_grp_t;

  // ---------------------------------------------------------------------------
  // Preparation: group record and noise level
  // ---------------------------------------------------------------------------

  prep_state_e prep_state_q;
  // The covariance loading and the clip shift are read by later units
  // verilator lint_off UNUSEDSIGNAL
  vol_prep_cmd_t cmd_q;
  // verilator lint_on UNUSEDSIGNAL
  logic rec_half_q;
  logic [DataW-1:0] rec_low_q;
  logic rec_poisoned_q;
  vol_grp_rec_t rec_q;
  logic [NoiseW-1:0] noise_q;
  logic signed [7:0] noise_frac_q;
  logic [N0MantW-1:0] n0_m_q;
  logic signed [N0ExpW-1:0] n0_e_q;
  logic clamp_q;
  logic est_busy_q;
  logic est_half_q;
  logic [EstIdxW-1:0] est_n_q;
  logic [2:0] est_nt_q;
  logic [2:0] est_nr_q;
  logic [EstIdxW-1:0] est_count_q;
  logic ch_second_q;
  logic [DataW-1:0] ch_low_q;
  logic ch_poisoned_q;

  // Parse the two halves of the record
  vol_grp_rec_t rec_parsed;
  logic [2*DataW-1:0] rec_bytes;

  assign rec_bytes = {grp_i.data, rec_low_q};

  always_comb begin
    rec_parsed = '0;
    for (int r = 0; r < MaxAnt; r++) begin
      rec_parsed.cov_diag[r] = rec_bytes[16*r+:16];
    end
    for (int o = 0; o < 6; o++) begin
      rec_parsed.cov_off[o][0] = rec_bytes[64+32*o+:16];
      rec_parsed.cov_off[o][1] = rec_bytes[64+32*o+16+:16];
    end
    rec_parsed.exp_ch  = rec_bytes[256+:4];
    rec_parsed.exp_cov = rec_bytes[260+:4];
    for (int s = 0; s < MaxSym; s++) begin
      rec_parsed.exp_sym[s] = rec_bytes[264+4*s+:4];
    end
  end

  // Sum the active diagonal
  logic [TraceW-1:0] trace;

  always_comb begin
    trace = '0;
    for (int r = 0; r < MaxAnt; r++) begin
      if (r < int'(cmd_q.job.nr)) begin
        trace = trace + TraceW'(rec_q.cov_diag[r]);
      end
    end
  end

  // Reciprocal of the antenna count
  logic [15:0] nr_recip;

  always_comb begin
    unique case (cmd_q.job.nr)
      3'd2: nr_recip = 16'd32768;
      3'd3: nr_recip = 16'd21845;
      default: nr_recip = 16'd16384;
    endcase
  end

  // Normalize noise and floor to m 4^e
  logic [N0MantW-1:0] noise_m;
  logic signed [N0ExpW-1:0] noise_e;
  logic noise_zero;
  logic [N0MantW-1:0] floor_m;
  logic signed [N0ExpW-1:0] floor_e;
  logic floor_zero;

  vol_ingest_float #(
      .InW(NoiseW)
  ) u_noise_float (
      .value_i(noise_q),
      .frac_i (noise_frac_q),
      .mant_o (noise_m),
      .exp_o  (noise_e),
      .zero_o (noise_zero)
  );

  vol_ingest_float #(
      .InW(NoiseW)
  ) u_floor_float (
      .value_i(NoiseW'(cmd_q.glob.n0_floor)),
      .frac_i (8'sd8),
      .mant_o (floor_m),
      .exp_o  (floor_e),
      .zero_o (floor_zero)
  );

  logic below_floor;

  assign below_floor = noise_zero || (noise_e < floor_e) || ((noise_e == floor_e) && (noise_m < floor_m));

  // Step the group preparation. A group's record and whitening matrix are worked out while the
  // group before it waits for its header, so the whitening latency stays off the prep path as
  // long as the record is read early enough.
  logic ctx_push;
  logic ctx_full;
  logic hdr_fire;
  logic est_fire;
  logic est_end;
  logic est_raw_valid;
  logic est_raw_ready;
  logic whiten_start_ready;
  logic whiten_done;
  logic hand_fire;
  logic ready_valid_q;

  assign prep_ready_o = (prep_state_q == PrepIdle) && !ctx_full;
  assign grp_ready_o  = (prep_state_q == PrepRecord);
  assign hdr_fire     = hdr_valid_o && hdr_ready_i;
  assign ctx_push     = hdr_fire;
  assign hand_fire    = (prep_state_q == PrepHand) && whiten_done && (!ready_valid_q || hdr_fire);
  assign est_fire     = est_raw_valid && est_raw_ready;
  assign est_end      = est_fire && (est_count_q == est_n_q - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_state_q <= PrepIdle;
      cmd_q <= '0;
      rec_half_q <= 1'b0;
      rec_poisoned_q <= 1'b0;
      clamp_q <= 1'b0;
    end else begin
      unique case (prep_state_q)
        PrepIdle: begin
          if (prep_valid_i && prep_ready_o) begin
            cmd_q <= prep_i;
            rec_half_q <= 1'b0;
            rec_poisoned_q <= 1'b0;
            prep_state_q <= PrepRecord;
          end
        end
        PrepRecord: begin
          if (grp_valid_i) begin
            rec_poisoned_q <= rec_poisoned_q | grp_i.poisoned;
            rec_half_q <= 1'b1;
            if (rec_half_q) begin
              prep_state_q <= PrepNoise;
            end
          end
        end
        PrepNoise: begin
          prep_state_q <= PrepNormalize;
        end
        PrepNormalize: begin
          clamp_q <= below_floor;
          prep_state_q <= PrepWhiten;
        end
        PrepWhiten: begin
          if (whiten_start_ready) begin
            prep_state_q <= PrepHand;
          end
        end
        PrepHand: begin
          if (hand_fire) begin
            prep_state_q <= PrepIdle;
          end
        end
        default: prep_state_q <= PrepIdle;
      endcase
    end
  end

  // Hold the record and the noise datapath
  always_ff @(posedge clk_i) begin
    if (prep_state_q == PrepRecord && grp_valid_i) begin
      if (!rec_half_q) begin
        rec_low_q <= grp_i.data;
      end else begin
        rec_q <= rec_parsed;
      end
    end
    if (prep_state_q == PrepNoise) begin
      noise_q <= NoiseW'(trace) * NoiseW'(nr_recip);
      noise_frac_q <= 8'sd16 + 8'(signed'({1'b0, rec_q.exp_ch, 1'b0})) - 8'(signed'({1'b0, rec_q.exp_cov}));
    end
    if (prep_state_q == PrepNormalize) begin
      n0_m_q <= below_floor ? floor_m : noise_m;
      n0_e_q <= below_floor ? floor_e : noise_e;
    end
  end

  // ---------------------------------------------------------------------------
  // Preparation: whitening matrix
  // ---------------------------------------------------------------------------

  logic whiten_floored;
  vol_whiten_t whiten_coef;
  vol_whiten_t est_coef_q;

  vol_ingest_whiten #(
      .Cfg(Cfg)
  ) u_whiten (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_valid_i(prep_state_q == PrepWhiten),
      .start_ready_o(whiten_start_ready),
      .cov_diag_i   (rec_q.cov_diag),
      .cov_off_i    (rec_q.cov_off),
      .exp_ch_i     (rec_q.exp_ch),
      .exp_cov_i    (rec_q.exp_cov),
      .nr_i         (cmd_q.job.nr),
      .n0_m_i       (n0_m_q),
      .n0_e_i       (n0_e_q),
      .clamp_i      (clamp_q),
      .delta_i      (cmd_q.glob.delta),
      .done_valid_o (whiten_done),
      .done_ready_i (hand_fire),
      .w_o          (whiten_coef),
      .floored_o    (whiten_floored)
  );

  // ---------------------------------------------------------------------------
  // Prepared group and header
  // ---------------------------------------------------------------------------

  // Only the header fields and the clip level are read
  // verilator lint_off UNUSEDSIGNAL
  ready_flags_t ready_flags_q;
  // verilator lint_on UNUSEDSIGNAL
  ready_grp_t   ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_valid_q <= 1'b0;
      ready_flags_q <= '0;
    end else if (hand_fire) begin
      ready_valid_q <= 1'b1;
      ready_flags_q <= '{
          cmd: cmd_q,
          clamp: clamp_q,
          poisoned: rec_poisoned_q,
          floored: whiten_floored
      };
    end else if (hdr_fire) begin
      ready_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hand_fire) begin
      ready_q <= '{
          n0_m: n0_m_q,
          n0_e: n0_e_q,
          exp_ch: rec_q.exp_ch,
          exp_sym: rec_q.exp_sym,
          coef: whiten_coef
      };
    end
  end

  // Keep the matrix of the group whose estimates stream
  always_ff @(posedge clk_i) begin
    if (hdr_fire) begin
      est_coef_q <= ready_q.coef;
    end
  end

  // Emit the header once the group's first channel record is in. The prep command and record
  // run ahead of the channel read, which alone waits for the free half, so the header must not
  // reach the factor unit before that read.
  assign hdr_valid_o = ready_valid_q && !est_busy_q && ch_valid_i;

  always_comb begin
    hdr_o = '0;
    hdr_o.job = ready_flags_q.cmd.job;
    hdr_o.half = ready_flags_q.cmd.half;
    hdr_o.n_est = ready_flags_q.cmd.n_est;
    hdr_o.n0_m = ready_q.n0_m;
    hdr_o.n0_e = ready_q.n0_e;
    hdr_o.clamp = ready_flags_q.clamp;
    hdr_o.exp_ch = ready_q.exp_ch;
    hdr_o.exp_sym = ready_q.exp_sym;
    hdr_o.pivot_floor = ready_flags_q.cmd.glob.pivot_floor;
    hdr_o.poisoned = ready_flags_q.poisoned;
  end

  // Report a clamped group
  assign clamp_valid_o  = hdr_fire && ready_flags_q.clamp;
  assign clamp_jseq_o   = ready_flags_q.cmd.job.jseq;
  assign whiten_valid_o = hdr_fire && ready_flags_q.floored;
  assign whiten_jseq_o  = ready_flags_q.cmd.job.jseq;

  // ---------------------------------------------------------------------------
  // Preparation: channel estimates
  // ---------------------------------------------------------------------------

  logic wide_entry;
  logic est_ready_slot;
  logic [2*DataW-1:0] entry_bytes;
  est_tag_t est_raw_tag;
  logic [MaxAnt-1:0][MaxLayers-1:0][1:0][SampleW-1:0] est_raw_h;

  // Take over the estimate count of a group at its header
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      est_busy_q  <= 1'b0;
      est_half_q  <= 1'b0;
      est_n_q     <= '0;
      est_nt_q    <= '0;
      est_nr_q    <= '0;
      est_count_q <= '0;
    end else if (hdr_fire) begin
      est_busy_q  <= ready_flags_q.cmd.n_est != '0;
      est_half_q  <= ready_flags_q.cmd.half;
      est_n_q     <= ready_flags_q.cmd.n_est;
      est_nt_q    <= ready_flags_q.cmd.job.nt;
      est_nr_q    <= ready_flags_q.cmd.job.nr;
      est_count_q <= '0;
    end else if (est_fire) begin
      est_busy_q  <= !est_end;
      est_count_q <= est_count_q + 1'b1;
    end
  end

  assign wide_entry = (32'(est_nr_q) * 32'(est_nt_q)) > 32'd8;
  assign est_ready_slot = est_busy_q;
  assign entry_bytes = wide_entry ? {ch_i.data, ch_low_q} : {{DataW{1'b0}}, ch_i.data};

  // Take the first half of a wide entry, pass the last through
  assign ch_ready_o = est_ready_slot && ((wide_entry && !ch_second_q) || est_raw_ready);
  assign est_raw_valid = est_ready_slot && ch_valid_i && (!wide_entry || ch_second_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ch_second_q   <= 1'b0;
      ch_poisoned_q <= 1'b0;
    end else if (ch_valid_i && ch_ready_o) begin
      if (wide_entry && !ch_second_q) begin
        ch_second_q   <= 1'b1;
        ch_poisoned_q <= ch_i.poisoned;
      end else begin
        ch_second_q   <= 1'b0;
        ch_poisoned_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ch_valid_i && ch_ready_o && wide_entry && !ch_second_q) begin
      ch_low_q <= ch_i.data;
    end
  end

  // Place h(r,l) from byte (l NR + r) 4
  always_comb begin
    logic [3:0] word;
    est_raw_tag = '0;
    est_raw_tag.half = est_half_q;
    est_raw_tag.est = est_count_q;
    est_raw_tag.last = (est_count_q == est_n_q - 1'b1);
    est_raw_tag.poisoned = ch_i.poisoned | ch_poisoned_q;
    est_raw_h = '0;
    for (int l = 0; l < MaxLayers; l++) begin
      for (int r = 0; r < MaxAnt; r++) begin
        word = 4'(l * int'(est_nr_q) + r);
        if (l < int'(est_nt_q) && r < int'(est_nr_q)) begin
          est_raw_h[r][l][0] = entry_bytes[32*word+:16];
          est_raw_h[r][l][1] = entry_bytes[32*word+16+:16];
        end
      end
    end
  end

  // Whiten each channel column
  est_tag_t est_out_tag;

  vol_ingest_apply #(
      .Cols (MaxLayers),
      .Lanes(2),
      .tag_t(est_tag_t)
  ) u_apply_est (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (est_raw_valid),
      .in_ready_o (est_raw_ready),
      .coef_i     (est_coef_q),
      .x_i        (est_raw_h),
      .cols_i     (est_nt_q),
      .tag_i      (est_raw_tag),
      .out_valid_o(est_valid_o),
      .out_ready_i(est_ready_i),
      .x_o        (est_o.h),
      .tag_o      (est_out_tag)
  );

  assign est_o.half = est_out_tag.half;
  assign est_o.est = est_out_tag.est;
  assign est_o.last = est_out_tag.last;
  assign est_o.poisoned = est_out_tag.poisoned;

  // ---------------------------------------------------------------------------
  // Group contexts, pushed at preparation and taken by the first RE
  // ---------------------------------------------------------------------------

  group_ctx_t ctx_new;
  group_ctx_t ctx_head;
  logic ctx_empty;
  logic [CtxPtrW:0] ctx_count;
  logic ctx_pop;
  group_ctx_t ctx_active_q;

  assign ctx_new = '{
          exp_ch: ready_q.exp_ch,
          exp_sym: ready_q.exp_sym,
          clip_level: ready_flags_q.cmd.glob.clip_level,
          coef: ready_q.coef
      };

  vol_dma_fifo #(
      .Depth (CtxDepth),
      .data_t(group_ctx_t)
  ) u_ctx_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (ctx_push),
      .data_i (ctx_new),
      .pop_i  (ctx_pop),
      .data_o (ctx_head),
      .empty_o(ctx_empty),
      .full_o (ctx_full),
      .count_o(ctx_count)
  );

  // ---------------------------------------------------------------------------
  // Detection: align samples and detect clipping
  // ---------------------------------------------------------------------------

  logic group_start;
  logic join_valid;
  logic stage_ready;
  group_ctx_t ctx_now;

  // A token opens a new group at its first RE
  assign group_start = tok_i.first_chunk && (tok_i.sym == '0);
  assign ctx_now = group_start ? ctx_head : ctx_active_q;
  assign join_valid = tok_valid_i && y_valid_i && (!group_start || !ctx_empty);
  assign tok_ready_o = join_valid && stage_ready;
  assign y_ready_o = join_valid && stage_ready;
  assign ctx_pop = tok_valid_i && tok_ready_o && group_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_active_q <= '0;
    end else if (ctx_pop) begin
      ctx_active_q <= ctx_head;
    end
  end

  // Shift each component by the exponent difference
  logic signed [ExpW:0] shift;
  logic [2**SymW-1:0][ExpW-1:0] exp_sym_padded;
  re_tag_t re_next;
  logic [MaxAnt-1:0][0:0][1:0][SampleW-1:0] aligned;
  logic clip_next;

  // Pad the symbol exponents to the index range. Symbols stop below MaxSym, so
  // the zero padding is never read.
  assign exp_sym_padded = (2 ** SymW * ExpW)'(ctx_now.exp_sym);
  assign shift = $signed({1'b0, exp_sym_padded[tok_i.sym]}) - $signed({1'b0, ctx_now.exp_ch});

  always_comb begin
    re_next = '0;
    re_next.tok = tok_i;
    re_next.poisoned = y_i.poisoned;
    aligned = '0;
    clip_next = 1'b0;
    for (int r = 0; r < MaxAnt; r++) begin
      for (int c = 0; c < 2; c++) begin
        logic signed [SampleW-1:0] raw;
        logic signed [SampleW+15:0] wide;
        logic [SampleW:0] magnitude;
        raw = y_i.data[32*r+16*c+:16];
        magnitude = raw[SampleW-1] ?
            (SampleW + 1)'(-$signed({raw[SampleW-1], raw})) : (SampleW + 1)'(raw);
        if (shift >= 0) begin
          wide = (SampleW + 16)'(raw) <<< shift;
        end else begin
          wide = (SampleW + 16)'(raw) >>> (-shift);
        end
        if (r < int'(tok_i.job.nr)) begin
          if (wide > (SampleW + 16)'(32767)) begin
            aligned[r][0][c] = 16'sh7fff;
            clip_next = 1'b1;
          end else if (wide < -(SampleW + 16)'(32768)) begin
            aligned[r][0][c] = 16'sh8000;
            clip_next = 1'b1;
          end else begin
            aligned[r][0][c] = wide[SampleW-1:0];
          end
          if (magnitude >= (SampleW + 1)'(ctx_now.clip_level)) begin
            clip_next = 1'b1;
          end
        end
      end
    end
    re_next.clip = clip_next;
  end

  // Whiten the aligned samples with the matrix of the RE's group
  re_tag_t re_out_tag;
  logic [MaxAnt-1:0][0:0][1:0][WhitenW-1:0] whitened;

  vol_ingest_apply #(
      .Cols (1),
      .Lanes(1),
      .tag_t(re_tag_t)
  ) u_apply_re (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (join_valid),
      .in_ready_o (stage_ready),
      .coef_i     (ctx_now.coef),
      .x_i        (aligned),
      .cols_i     (3'd1),
      .tag_i      (re_next),
      .out_valid_o(re_valid_o),
      .out_ready_i(re_ready_i),
      .x_o        (whitened),
      .tag_o      (re_out_tag)
  );

  always_comb begin
    re_o.tok = re_out_tag.tok;
    re_o.clip = re_out_tag.clip;
    re_o.poisoned = re_out_tag.poisoned;
    for (int r = 0; r < MaxAnt; r++) begin
      re_o.y[r] = whitened[r][0];
    end
  end

  // Report clipped REs
  assign clip_valid_o = re_valid_o && re_ready_i && re_o.clip;
  assign clip_jseq_o  = re_o.tok.job.jseq;

`ifndef SYNTHESIS
  // Hold streams stable while stalled
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    re_valid_o && !re_ready_i |=> re_valid_o && $stable(
      re_o
  ))
  else $error("vol_ingest: RE changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hdr_valid_o && !hdr_ready_i |=> hdr_valid_o && $stable(
      hdr_o
  ))
  else $error("vol_ingest: header changed while stalled");

  // Keep the floor above zero
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    prep_state_q == PrepNormalize |-> !floor_zero)
  else $error("vol_ingest: noise floor of zero");

  // Send a header only after every estimate of the group before it
  assert property (@(posedge clk_i) disable iff (!rst_ni) hdr_fire |-> !est_busy_q)
  else $error("vol_ingest: header sent while estimates of the group before it are pending");

  // Keep the group contexts within their depth
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctx_count <= (CtxPtrW + 1)'(CtxDepth))
  else $error("vol_ingest: group context overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctx_pop |-> !ctx_empty)
  else $error("vol_ingest: RE of a group without context");

  // Match records to their commands
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grp_valid_i && grp_ready_o |-> grp_i.kind == RdGroup)
  else $error("vol_ingest: wrong record kind on the group stream");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tok_valid_i && tok_ready_o |-> tok_i.job.jseq == y_i.jseq)
  else $error("vol_ingest: sample record of another job");
`endif

endmodule
