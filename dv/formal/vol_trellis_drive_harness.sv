// Trellis drive harness

module vol_trellis_drive_harness
  import vol_pkg::*;
  import vol_trellis_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic re_want_i,
    input vol_re_cost_t re_data_i,
    input logic line_want_i,
    input logic [1:0] line_layers_i,
    input vol_tab_line_t line_data_i,
    input logic llr_credit_i,
    input logic set_valid_i,
    input vol_tr_meta_t set_meta_i,
    input vol_tr_lane_set_t set_i,
    input logic release_i
);

  // Drive 64 lanes, the lane count of the layout build
  localparam vol_cfg_t Cfg = VolCfgLayout;
  localparam int unsigned CountW = $clog2(TrContexts + 1);

  function automatic logic [TabIndexW:0] pair_count(logic [2:0] nt);
    return (TabIndexW + 1)'((32'(step_count(nt)) + 1) / 2);
  endfunction

  logic re_valid;
  logic re_ready;
  vol_re_cost_t re;
  logic tab_valid;
  vol_tab_line_t tab;
  logic idle;
  logic pass_valid;
  vol_pass_t pass;
  vol_lane_in_t [Cfg.lanes-1:0] lane;
  logic [Cfg.lanes-1:0] absent;
  logic last_depth;
  vol_sel_head_t sel_head;
  vol_last_head_t last_head;
  vol_tr_meta_t meta;
  logic fac_we;
  logic [TrCtxW+TrPairW-1:0] fac_addr;
  vol_tr_fac_t [1:0] fac;
  vol_llr_ctx_t [TrContexts-1:0] llr_ctx;

  // Claim contexts, write their lines and send their records, as the LLR unit does
  logic [CountW-1:0] used_q;
  logic [CountW-1:0] waiting_q;
  logic [TrCtxW-1:0] claim_ptr_q;
  logic [TrCtxW-1:0] record_ptr_q;
  logic writing_q;
  logic [2:0] write_nt_q;
  logic [TabIndexW-1:0] write_index_q;
  logic [TrContexts-1:0][2:0] ctx_nt_q;

  logic claim;
  logic [TrCtxW-1:0] line_ctx;
  logic [2:0] line_nt;
  logic [TabIndexW-1:0] line_index;
  logic line_done;
  logic start;

  // Claim a context only while the drive has one free, counting its frees
  assign claim = !writing_q && line_want_i && 32'(used_q) < TrContexts;
  assign tab_valid = claim || (writing_q && line_want_i);
  assign line_ctx = claim ? claim_ptr_q : claim_ptr_q - 1'b1;
  assign line_nt = claim ? 3'(line_layers_i) + 3'd1 : write_nt_q;
  assign line_index = claim ? '0 : write_index_q;
  assign line_done = tab_valid && (TabIndexW + 1)'(line_index) + 1'b1 == pair_count(line_nt);

  always_comb begin
    tab = line_data_i;
    tab.dest = TabDrive;
    tab.slot = TabSlotW'(line_ctx);
    tab.index = line_index;
    tab.cost_valid = 32'(line_index) < 32'(line_nt);
  end

  // Send a record only after the last line of its context
  assign re_valid = re_want_i && waiting_q != '0;
  assign start = re_valid && re_ready;

  always_comb begin
    re = re_data_i;
    re.slot = TabSlotW'(record_ptr_q);
    re.re.tok.job.nt = ctx_nt_q[record_ptr_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q        <= '0;
      waiting_q     <= '0;
      claim_ptr_q   <= '0;
      record_ptr_q  <= '0;
      writing_q     <= 1'b0;
      write_nt_q    <= 3'd1;
      write_index_q <= '0;
    end else begin
      used_q <= used_q + CountW'(claim) - CountW'(release_i);
      waiting_q <= waiting_q + CountW'(line_done) - CountW'(start);
      if (claim) begin
        claim_ptr_q <= claim_ptr_q + 1'b1;
      end
      if (start) begin
        record_ptr_q <= record_ptr_q + 1'b1;
      end
      if (tab_valid) begin
        writing_q     <= !line_done;
        write_nt_q    <= line_nt;
        write_index_q <= line_index + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (claim) begin
      ctx_nt_q[claim_ptr_q] <= line_nt;
    end
  end

  vol_trellis_drive #(
      .Cfg(Cfg)
  ) u_drive (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .re_valid_i  (re_valid),
      .re_ready_o  (re_ready),
      .re_i        (re),
      .tab_valid_i (tab_valid),
      .tab_i       (tab),
      .llr_credit_i(llr_credit_i),
      .idle_o      (idle),
      .pass_valid_o(pass_valid),
      .pass_o      (pass),
      .lane_o      (lane),
      .absent_o    (absent),
      .last_depth_o(last_depth),
      .sel_head_o  (sel_head),
      .last_head_o (last_head),
      .meta_o      (meta),
      .set_valid_i (set_valid_i),
      .set_meta_i  (set_meta_i),
      .set_i       (set_i),
      .fac_we_o    (fac_we),
      .fac_addr_o  (fac_addr),
      .fac_o       (fac),
      .release_i   (release_i),
      .llr_ctx_o   (llr_ctx)
  );

  // Tie the LLR side to the reference contexts of the bound checks, for the induction
  // Contexts ahead of the ring head are, in order: records waiting for their start, the
  // context being written, and free contexts with no lines.
  logic llr_match;

  always_comb begin
    logic [TrCtxW-1:0] offset;
    logic [2:0] nt;
    logic [TabIndexW:0] costs_written;
    llr_match = 32'(used_q) <= TrContexts &&
        32'(used_q) == 32'(u_drive.u_props.ref_count_q) + 32'(waiting_q) + 32'(writing_q) &&
        record_ptr_q == u_drive.u_props.ref_head_q &&
        claim_ptr_q == u_drive.u_props.ref_head_q + TrCtxW'(waiting_q) + TrCtxW'(writing_q) &&
        (!writing_q || (write_index_q != '0 && write_nt_q >= 3'd1 && write_nt_q <= 3'd4 &&
        (TabIndexW + 1)'(write_index_q) < pair_count(write_nt_q) &&
        ctx_nt_q[claim_ptr_q-1'b1] == write_nt_q));
    costs_written = ((TabIndexW + 1)'(write_index_q) < (TabIndexW + 1)'(write_nt_q)) ?
        (TabIndexW + 1)'(write_index_q) : (TabIndexW + 1)'(write_nt_q);
    for (int c = 0; c < TrContexts; c++) begin
      offset = TrCtxW'(c) - u_drive.u_props.ref_head_q;
      nt = ctx_nt_q[c];
      if (!u_drive.u_props.live_q[c]) begin
        if (CountW'(offset) < waiting_q) begin
          llr_match &= nt >= 3'd1 && nt <= 3'd4 &&
              u_drive.u_props.lines_q[c] == 8'((1 << pair_count(nt)) - 1) &&
              u_drive.u_props.costs_q[c] == MaxLayers'((1 << nt) - 1);
        end else if (writing_q && CountW'(offset) == waiting_q) begin
          llr_match &= u_drive.u_props.lines_q[c] == 8'((1 << write_index_q) - 1) &&
              u_drive.u_props.costs_q[c] == MaxLayers'((1 << costs_written) - 1);
        end else begin
          llr_match &= u_drive.u_props.lines_q[c] == '0 && u_drive.u_props.costs_q[c] == '0;
        end
      end
    end
  end

  assert_llr_side :
  assert property (@(posedge clk_i) disable iff (!rst_ni) llr_match);

endmodule
