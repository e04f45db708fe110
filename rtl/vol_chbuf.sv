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

  // ---------------------------------------------------------------------------
  // Group constants and written entries
  // ---------------------------------------------------------------------------

  vol_grp_const_t gconst_q[Halves];
  logic [Halves-1:0] open_q;
  logic [Halves-1:0][Entries-1:0] written_q;
  logic [Halves-1:0] filled_q;
  logic wr_fire;
  logic const_fire;
  logic rd_issue;
  logic rd_half;
  logic [EstIdxW-1:0] rd_est;
  logic rd_release;

  assign const_ready_o = 1'b1;
  assign const_fire = const_valid_i;

  // A write waits only for a read of the same half in the same cycle, which
  // the sequencer never starts but a reuse of a half entry by entry would
  assign wr_ready_o = !(rd_issue && rd_half == wr_i.half);
  assign wr_fire = wr_valid_i && wr_ready_o;

  always_ff @(posedge clk_i) begin
    if (const_fire) begin
      gconst_q[const_i.half] <= const_i.gconst;
    end
  end

  // Track the group of each half
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      written_q <= '0;
      filled_q <= '0;
    end else begin
      if (rd_release) begin
        open_q[rd_half] <= 1'b0;
        written_q[rd_half] <= '0;
        filled_q[rd_half] <= 1'b0;
      end
      if (const_fire) begin
        open_q[const_i.half] <= 1'b1;
      end
      if (wr_fire) begin
        written_q[wr_i.half][wr_i.est] <= 1'b1;
        filled_q[wr_i.half] <= filled_q[wr_i.half] || wr_i.last;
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
  logic out_valid_q;
  vol_re_est_t out_q;
  logic out_fire;

  assign rd_half = re_i.tok.half;
  assign rd_est = re_i.tok.est;

  // Wait for the entry to be written and for room at the output
  assign re_ready_o = written_q[rd_half][rd_est] && !s1_valid_q && !out_valid_q;
  assign rd_issue = re_valid_i && re_ready_o;
  assign rd_release = rd_issue && re_i.tok.last_group;
  assign out_fire = out_valid_q && re_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      out_valid_q <= 1'b0;
      release_valid_o <= 1'b0;
      release_half_o <= 1'b0;
    end else begin
      s1_valid_q <= rd_issue;
      if (s1_valid_q) begin
        out_valid_q <= 1'b1;
      end else if (out_fire) begin
        out_valid_q <= 1'b0;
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
      s1_gconst_q <= gconst_q[rd_half];
    end
  end

  // Register the macro output with only the half select in front, whose
  // select is itself a register
  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      out_q.re <= s1_re_q;
      out_q.gconst <= s1_gconst_q;
      out_q.entry <= EntryW'(rd_word[s1_half_q]);
    end
  end

  assign re_valid_o = out_valid_q;
  assign re_o = out_q;

`ifndef SYNTHESIS
  // Hold the output until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_valid_o && !re_ready_i |=> re_valid_o && $stable(
      re_o
  ))
  else $error("vol_chbuf: RE dropped");

  // Prep writes only into a half that holds no older group
  assert property (@(posedge clk_i) disable iff (!rst_ni) const_fire |-> !open_q[const_i.half])
  else $error("vol_chbuf: constants for a busy half");
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_fire |-> open_q[wr_i.half] &&
                   !written_q[wr_i.half][wr_i.est])
  else $error("vol_chbuf: entry written twice or without constants");
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_fire |-> !filled_q[wr_i.half])
  else $error("vol_chbuf: write after the last entry of the group");
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_fire && rd_release |-> wr_i.half != rd_half)
  else $error("vol_chbuf: write into a half being released");

  // Entries stay inside the group size
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_i |-> 32'(wr_i.est) < Entries)
  else $error("vol_chbuf: write index out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_valid_i |-> 32'(re_i.tok.est) < Entries)
  else $error("vol_chbuf: read index out of range");
`endif

endmodule
