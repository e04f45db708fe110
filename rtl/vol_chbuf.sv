// Factor buffer

module vol_chbuf
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic wr_valid_i,
    output logic wr_ready_o,
    input vol_chb_wr_t wr_i,
    input logic const_valid_i,
    output logic const_ready_o,
    input vol_chb_const_t const_i,
    input logic re_valid_i,
    output logic re_ready_o,
    input vol_re_t re_i,
    output logic re_valid_o,
    input logic re_ready_i,
    output vol_re_est_t re_o,
    output logic release_valid_o,
    output logic release_half_o
);

  localparam int unsigned Halves = 2;
  localparam int unsigned Entries = Cfg.group_sc;
  localparam int unsigned WordW = 256;
  localparam int unsigned EntryW = $bits(vol_est_t);
  localparam int unsigned Banks = (EntryW + WordW - 1) / WordW;
  localparam int unsigned PadW = Banks * WordW;
  localparam int unsigned RamAddrW = $clog2(Entries);
  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutCntW = $clog2(OutDepth + 1);

  // ---------------------------------------------------------------------------
  // Current and next group of each half
  // ---------------------------------------------------------------------------

  logic [Halves-1:0] cur_const_valid_q;
  logic [Halves-1:0] cur_filled_q;
  logic [Halves-1:0][Entries-1:0] cur_written_q;
  logic [Halves-1:0] next_const_valid_q;
  logic [Halves-1:0] next_filled_q;
  logic [Halves-1:0][Entries-1:0] next_written_q;
  logic [Halves-1:0][EstIdxW-1:0] free_below_q;
  vol_grp_const_t cur_const_q[Halves];
  vol_grp_const_t next_const_q[Halves];

  logic [Halves-1:0] cur_const_valid_d;
  logic [Halves-1:0] cur_filled_d;
  logic [Halves-1:0][Entries-1:0] cur_written_d;
  logic [Halves-1:0] next_const_valid_d;
  logic [Halves-1:0] next_filled_d;
  logic [Halves-1:0][Entries-1:0] next_written_d;
  logic [Halves-1:0][EstIdxW-1:0] free_below_d;

  logic wr_fire;
  logic wr_to_next;
  logic wr_free;
  logic const_fire;
  logic rd_issue;
  logic rd_half;
  logic [EstIdxW-1:0] rd_est;
  logic rd_release;
  logic [Halves-1:0] half_released;
  logic [Halves-1:0] const_to_next;

  assign const_ready_o = 1'b1;
  assign const_fire = const_valid_i;

  // Route constants past a release
  for (genvar h = 0; h < Halves; h++) begin : g_slot
    assign half_released[h] = rd_release && (rd_half == 1'(h));
    assign const_to_next[h] = half_released[h] ? next_const_valid_q[h] : cur_const_valid_q[h];
  end

  // Send writes after a filled group to the next one
  assign wr_to_next = cur_filled_q[wr_i.half];

  // Hold a next-group entry until the older group has read it in its last
  // symbol. Reads take the bank first, so a held write never stalls them.
  assign wr_free = !wr_to_next || (wr_i.est < free_below_q[wr_i.half]);
  assign wr_ready_o = wr_free && !(rd_issue && (rd_half == wr_i.half));
  assign wr_fire = wr_valid_i && wr_ready_o;

  always_comb begin
    cur_const_valid_d = cur_const_valid_q;
    cur_filled_d = cur_filled_q;
    cur_written_d = cur_written_q;
    next_const_valid_d = next_const_valid_q;
    next_filled_d = next_filled_q;
    next_written_d = next_written_q;
    free_below_d = free_below_q;

    for (int h = 0; h < Halves; h++) begin
      // Promote the next group at release
      if (half_released[h]) begin
        cur_const_valid_d[h] = next_const_valid_q[h];
        cur_filled_d[h] = next_filled_q[h];
        cur_written_d[h] = next_written_q[h];
        next_const_valid_d[h] = 1'b0;
        next_filled_d[h] = 1'b0;
        next_written_d[h] = '0;
        free_below_d[h] = '0;
      end else if (rd_issue && (rd_half == 1'(h)) && re_i.tok.last_sym) begin
        free_below_d[h] = rd_est;
      end

      // Take the constants of a new group
      if (const_fire && (const_i.half == 1'(h))) begin
        if (const_to_next[h]) begin
          next_const_valid_d[h] = 1'b1;
        end else begin
          cur_const_valid_d[h] = 1'b1;
        end
      end

      // Mark the written entry
      if (wr_fire && (wr_i.half == 1'(h))) begin
        if (wr_to_next && !half_released[h]) begin
          next_written_d[h][wr_i.est] = 1'b1;
          next_filled_d[h] = next_filled_d[h] || wr_i.last;
        end else begin
          cur_written_d[h][wr_i.est] = 1'b1;
          cur_filled_d[h] = cur_filled_d[h] || wr_i.last;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_const_valid_q <= '0;
      cur_filled_q <= '0;
      cur_written_q <= '0;
      next_const_valid_q <= '0;
      next_filled_q <= '0;
      next_written_q <= '0;
      free_below_q <= '0;
    end else begin
      cur_const_valid_q <= cur_const_valid_d;
      cur_filled_q <= cur_filled_d;
      cur_written_q <= cur_written_d;
      next_const_valid_q <= next_const_valid_d;
      next_filled_q <= next_filled_d;
      next_written_q <= next_written_d;
      free_below_q <= free_below_d;
    end
  end

  // Store the group constants
  always_ff @(posedge clk_i) begin
    for (int h = 0; h < Halves; h++) begin
      if (const_fire && (const_i.half == 1'(h)) && const_to_next[h]) begin
        next_const_q[h] <= const_i.gconst;
      end
      if (const_fire && (const_i.half == 1'(h)) && !const_to_next[h]) begin
        cur_const_q[h] <= const_i.gconst;
      end else if (half_released[h]) begin
        cur_const_q[h] <= next_const_q[h];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Banked entry memory, one macro set per half
  // ---------------------------------------------------------------------------

  logic [PadW-1:0] wr_word;
  logic [Halves-1:0][PadW-1:0] rd_word;

  assign wr_word = PadW'(wr_i.entry);

  for (genvar half = 0; half < Halves; half++) begin : g_half
    logic req;
    logic we;
    logic [RamAddrW-1:0] addr;

    assign we   = wr_fire && (wr_i.half == 1'(half));
    assign req  = we || (rd_issue && (rd_half == 1'(half)));
    assign addr = we ? RamAddrW'(wr_i.est) : RamAddrW'(rd_est);

    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      vol_ram_sp #(
          .Width(WordW),
          .Depth(Entries)
      ) u_ram (
          .clk_i  (clk_i),
          .req_i  (req),
          .we_i   (we),
          .addr_i (addr),
          .wdata_i(wr_word[bank*WordW+:WordW]),
          .rdata_o(rd_word[half][bank*WordW+:WordW])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Read of one entry per RE
  // ---------------------------------------------------------------------------

  logic s1_valid_q;
  logic s1_half_q;
  vol_re_t s1_re_q;
  vol_grp_const_t s1_gconst_q;
  vol_re_est_t [OutDepth-1:0] out_q;
  logic [OutCntW-1:0] out_count_q;
  logic out_wr_q;
  logic out_rd_q;
  logic out_fire;
  logic room;

  assign rd_half = re_i.tok.half;
  assign rd_est = re_i.tok.est;

  // Count the read in flight against the output queue, so that no ready
  // path runs from the output back to the input
  assign room = (OutCntW'(s1_valid_q) + out_count_q) < OutCntW'(OutDepth);

  // Wait for the entry and for room
  assign re_ready_o = cur_written_q[rd_half][rd_est] && room;
  assign rd_issue = re_valid_i && re_ready_o;
  assign rd_release = rd_issue && re_i.tok.last_group;
  assign out_fire = re_valid_o && re_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      out_count_q <= '0;
      out_wr_q <= 1'b0;
      out_rd_q <= 1'b0;
      release_valid_o <= 1'b0;
      release_half_o <= 1'b0;
    end else begin
      s1_valid_q  <= rd_issue;
      out_count_q <= out_count_q + OutCntW'(s1_valid_q) - OutCntW'(out_fire);
      if (s1_valid_q) begin
        out_wr_q <= !out_wr_q;
      end
      if (out_fire) begin
        out_rd_q <= !out_rd_q;
      end
      release_valid_o <= rd_release;
      if (rd_release) begin
        release_half_o <= rd_half;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_issue) begin
      s1_half_q <= rd_half;
      s1_re_q <= re_i;
      s1_gconst_q <= cur_const_q[rd_half];
    end
  end

  // Register the macro output with only the half select in front, whose
  // select is itself a register
  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      out_q[out_wr_q].re <= s1_re_q;
      out_q[out_wr_q].gconst <= s1_gconst_q;
      out_q[out_wr_q].entry <= EntryW'(rd_word[s1_half_q]);
    end
  end

  assign re_valid_o = (out_count_q != '0);
  assign re_o = out_q[out_rd_q];

`ifndef SYNTHESIS
  // Hold the output until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_valid_o && !re_ready_i |=> re_valid_o && $stable(
      re_o
  ))
  else $error("vol_chbuf: RE dropped");

  // Keep at most two groups per half
  assert property (@(posedge clk_i) disable iff (!rst_ni) const_fire |->
                   !next_const_valid_q[const_i.half] ||
                   (rd_release && (rd_half == const_i.half)))
  else $error("vol_chbuf: constants of a third group");
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_fire && wr_to_next |->
                   !next_filled_q[wr_i.half] && next_const_valid_q[wr_i.half])
  else $error("vol_chbuf: write of a third group or without constants");
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_fire && !wr_to_next |->
                   cur_const_valid_q[wr_i.half] && !cur_written_q[wr_i.half][wr_i.est])
  else $error("vol_chbuf: entry written twice or without constants");
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_fire && wr_to_next |->
                   !next_written_q[wr_i.half][wr_i.est])
  else $error("vol_chbuf: next-group entry written twice");

  // Write the next group only below the last final read of the older group
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_fire && wr_to_next |->
                   wr_i.est < free_below_q[wr_i.half])
  else $error("vol_chbuf: entry overwritten before its last read");
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_fire && rd_issue |->
                   wr_i.half != rd_half)
  else $error("vol_chbuf: write and read on one bank");

  // Read only entries written by their own group
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_issue |->
                   cur_written_q[rd_half][rd_est] && cur_const_valid_q[rd_half])
  else $error("vol_chbuf: read of an unwritten entry");

  // Release a half only at the read of its last entry
  int unsigned cur_entries;

  assign cur_entries = $countones(cur_written_q[rd_half]);

  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_release |->
                   cur_filled_q[rd_half] && (32'(rd_est) + 1 == cur_entries))
  else $error("vol_chbuf: release before the last entry");
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_fire && !wr_to_next |->
                   !half_released[wr_i.half])
  else $error("vol_chbuf: write into a half being released");

  // Keep the output queue inside its depth
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(out_count_q) <= OutDepth)
  else $error("vol_chbuf: output queue overflow");

  // Entries stay inside the group size
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_i |-> 32'(wr_i.est) < Entries)
  else $error("vol_chbuf: write index out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_valid_i |-> 32'(re_i.tok.est) < Entries)
  else $error("vol_chbuf: read index out of range");
`endif

endmodule
