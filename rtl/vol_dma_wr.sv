// DMA write channels

module vol_dma_wr
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault,
    localparam int unsigned NumJobSeq = 1 << JobSeqW
) (
    input logic clk_i,
    // The reset also gates the assertions, which Verilator takes for a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic wr_valid_i,
    output logic wr_ready_o,
    input vol_wr_cmd_t wr_i,
    input logic beat_valid_i,
    output logic beat_ready_o,
    input vol_wr_beat_t beat_i,
    input logic [NumJobSeq-1:0] poison_i,
    output logic aw_valid_o,
    input logic aw_ready_i,
    output logic [AddrW-1:0] aw_addr_o,
    output logic [7:0] aw_len_o,
    output logic w_valid_o,
    input logic w_ready_i,
    output logic [DataW-1:0] w_data_o,
    output logic [StrbW-1:0] w_strb_o,
    output logic w_last_o,
    input logic b_valid_i,
    output logic b_ready_o,
    input logic b_err_i,
    input logic evt_room_i,
    output logic done_valid_o,
    output logic [JobSeqW-1:0] done_jseq_o,
    output vol_wr_kind_e done_kind_o,
    output logic done_cmd_o,
    output logic done_err_o,
    output logic [AddrW-1:0] done_addr_o
);

  localparam int unsigned BeatOffW = $clog2(BeatBytes);
  localparam int unsigned BeatAddrW = AddrW - BeatOffW;
  localparam int unsigned BurstW = $clog2(MaxBurst) + 1;
  localparam int unsigned LenFieldW = $clog2(MaxBurst);
  localparam int unsigned PageW = 12 - BeatOffW;
  localparam int unsigned WrOut = 8;
  localparam int unsigned WrCountW = $clog2(WrOut + 1);
  localparam int unsigned AwDepth = 2;
  localparam int unsigned WDepth = 2;

  typedef struct packed {
    logic [BeatAddrW-1:0] addr;
    logic [LenFieldW-1:0] len;
  } aw_t;

  typedef struct packed {
    logic [LenFieldW-1:0] len;
    logic drop;
    logic status;
    logic cmd_last;
    logic [JobSeqW-1:0] jseq;
  } wburst_t;

  typedef struct packed {
    logic [JobSeqW-1:0] jseq;
    vol_wr_kind_e kind;
    logic cmd_last;
    logic phantom;
    logic [BeatAddrW-1:0] addr;
  } track_t;

  typedef struct packed {
    logic [DataW-1:0] data;
    logic [StrbW-1:0] strb;
    logic last;
  } wbeat_t;

  // Check the bus width of the build
  if (Cfg.axi_addr_w != AddrW || Cfg.axi_data_w != DataW) begin : gen_width_check
    $error("vol_dma_wr: Cfg bus widths must equal AddrW and DataW");
  end

  // ---------------------------------------------------------------------------
  // Command and burst splitter
  // ---------------------------------------------------------------------------

  logic cmd_valid_q;
  vol_wr_kind_e cmd_kind_q;
  logic [JobSeqW-1:0] cmd_jseq_q;
  logic [BeatAddrW-1:0] cmd_addr_q;
  logic [LenW-1:0] cmd_left_q;
  logic len_valid_q;
  logic [BurstW-1:0] len_q;
  logic [BurstW-1:0] len_next;
  logic [PageW:0] page_room;
  logic status_valid_q;
  logic [DataW-1:0] status_data_q;
  logic status_sent;

  logic cmd_take;
  logic drop;
  logic issue;
  logic cmd_done;

  logic aw_full;
  logic aw_empty;
  logic [$clog2(AwDepth+1)-1:0] aw_count;
  aw_t aw_push;
  aw_t aw_head;

  logic track_full;
  logic track_empty;
  logic [WrCountW-1:0] track_count;
  logic track_pop;
  track_t track_push;
  track_t track_head;

  logic wq_full;
  logic wq_empty;
  logic [WrCountW-1:0] wq_count;
  logic wq_pop;
  wburst_t wq_push;
  wburst_t wq_head;

  // Hold one status beat at a time
  assign wr_ready_o = !cmd_valid_q && !status_valid_q;
  assign cmd_take   = wr_valid_i && wr_ready_o;

  // Limit burst to 16 beats and the 4 KB page
  always_comb begin
    page_room = (PageW + 1)'(1 << PageW) - (PageW + 1)'(cmd_addr_q[PageW-1:0]);
    len_next  = BurstW'(MaxBurst);
    if (cmd_left_q < LenW'(len_next)) begin
      len_next = BurstW'(cmd_left_q);
    end
    if (page_room < (PageW + 1)'(len_next)) begin
      len_next = BurstW'(page_room);
    end
  end

  // Drop LLR bursts of a poisoned job but still send its status write
  assign drop = poison_i[cmd_jseq_q] && cmd_kind_q == WrLlr;
  assign issue = cmd_valid_q && len_valid_q && !track_full && (drop || !aw_full);
  assign cmd_done = cmd_left_q == LenW'(len_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      cmd_kind_q  <= WrLlr;
      cmd_jseq_q  <= '0;
      cmd_addr_q  <= '0;
      cmd_left_q  <= '0;
      len_valid_q <= 1'b0;
      len_q       <= '0;
    end else if (cmd_take) begin
      cmd_valid_q <= 1'b1;
      cmd_kind_q  <= wr_i.kind;
      cmd_jseq_q  <= wr_i.jseq;
      cmd_addr_q  <= wr_i.addr[AddrW-1:BeatOffW];
      cmd_left_q  <= wr_i.beats;
      len_valid_q <= 1'b0;
    end else if (issue) begin
      cmd_valid_q <= !cmd_done;
      cmd_addr_q  <= cmd_addr_q + BeatAddrW'(len_q);
      cmd_left_q  <= cmd_left_q - LenW'(len_q);
      len_valid_q <= 1'b0;
    end else if (cmd_valid_q && !len_valid_q) begin
      len_q       <= len_next;
      len_valid_q <= 1'b1;
    end
  end

  // Keep the status beat until the W engine sends it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_valid_q <= 1'b0;
    end else if (cmd_take && wr_i.kind == WrStatus) begin
      status_valid_q <= 1'b1;
    end else if (status_sent) begin
      status_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_take && wr_i.kind == WrStatus) begin
      status_data_q <= wr_i.status_data;
    end
  end

  // Queue the burst for the address, data and response paths
  assign aw_push = '{addr: cmd_addr_q, len: LenFieldW'(len_q - 1'b1)};
  assign wq_push = '{
          len: LenFieldW'(len_q - 1'b1),
          drop: drop,
          status: cmd_kind_q == WrStatus,
          cmd_last: cmd_done,
          jseq: cmd_jseq_q
      };
  assign track_push = '{
          jseq: cmd_jseq_q,
          kind: cmd_kind_q,
          cmd_last: cmd_done,
          phantom: drop,
          addr: cmd_addr_q
      };

  vol_dma_fifo #(
      .Depth (AwDepth),
      .data_t(aw_t)
  ) u_aw_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (issue && !drop),
      .data_i (aw_push),
      .pop_i  (aw_valid_o && aw_ready_i),
      .data_o (aw_head),
      .empty_o(aw_empty),
      .full_o (aw_full),
      .count_o(aw_count)
  );

  assign aw_valid_o = !aw_empty;
  assign aw_addr_o  = {aw_head.addr, BeatOffW'(0)};
  assign aw_len_o   = 8'(aw_head.len);

  // A W queue entry always has its tracking entry, so the tracker bounds both
  vol_dma_fifo #(
      .Depth (WrOut),
      .data_t(wburst_t)
  ) u_wq_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (issue),
      .data_i (wq_push),
      .pop_i  (wq_pop),
      .data_o (wq_head),
      .empty_o(wq_empty),
      .full_o (wq_full),
      .count_o(wq_count)
  );

  vol_dma_fifo #(
      .Depth (WrOut),
      .data_t(track_t)
  ) u_track_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (issue),
      .data_i (track_push),
      .pop_i  (track_pop),
      .data_o (track_head),
      .empty_o(track_empty),
      .full_o (track_full),
      .count_o(track_count)
  );

  // ---------------------------------------------------------------------------
  // W engine
  // ---------------------------------------------------------------------------

  localparam int unsigned CreditW = WrCountW + 1;

  logic eng_valid_q;
  wburst_t eng_q;
  logic [LenFieldW-1:0] eng_beat_q;
  logic eng_step;
  logic eng_end;
  logic eng_load;
  logic head_ready;
  logic [CreditW-1:0] aw_credit_q;
  logic [WrCountW-1:0] drop_done_q;
  logic phantom_take;

  logic wout_full;
  logic wout_empty;
  logic [$clog2(WDepth+1)-1:0] wout_count;
  logic wout_push;
  wbeat_t wout_beat;
  wbeat_t wout_head;

  // Start a burst's data only after its address was accepted
  assign head_ready = !wq_empty && (wq_head.drop || aw_credit_q != '0);

  always_comb begin
    eng_step = 1'b0;
    if (eng_valid_q) begin
      if (eng_q.drop) begin
        eng_step = beat_valid_i;
      end else if (eng_q.status) begin
        eng_step = !wout_full;
      end else begin
        eng_step = beat_valid_i && !wout_full;
      end
    end
  end

  assign eng_end = eng_step && eng_beat_q == eng_q.len;
  assign eng_load = head_ready && (!eng_valid_q || eng_end);
  assign wq_pop = eng_load;
  assign beat_ready_o = eng_valid_q && !eng_q.status && (eng_q.drop || !wout_full);
  assign status_sent = eng_step && eng_q.status;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eng_valid_q <= 1'b0;
      eng_q       <= '0;
      eng_beat_q  <= '0;
    end else if (eng_load) begin
      eng_valid_q <= 1'b1;
      eng_q       <= wq_head;
      eng_beat_q  <= '0;
    end else if (eng_end) begin
      eng_valid_q <= 1'b0;
    end else if (eng_step) begin
      eng_beat_q <= eng_beat_q + 1'b1;
    end
  end

  // Count accepted addresses and finished drops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_credit_q <= '0;
      drop_done_q <= '0;
    end else begin
      aw_credit_q <= aw_credit_q + CreditW'(aw_valid_o && aw_ready_i)
                     - CreditW'(eng_load && !wq_head.drop);
      drop_done_q <= drop_done_q + WrCountW'(eng_end && eng_q.drop) - WrCountW'(phantom_take);
    end
  end

  // Clear the strobes of a burst whose job failed after its address went out
  assign wout_push = eng_step && !eng_q.drop;

  always_comb begin
    wout_beat.last = eng_beat_q == eng_q.len;
    if (eng_q.status) begin
      wout_beat.data = status_data_q;
      wout_beat.strb = '1;
    end else begin
      wout_beat.data = beat_i.data;
      wout_beat.strb = poison_i[eng_q.jseq] ? '0 : beat_i.strb;
    end
  end

  vol_dma_fifo #(
      .Depth (WDepth),
      .data_t(wbeat_t)
  ) u_w_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (wout_push),
      .data_i (wout_beat),
      .pop_i  (w_valid_o && w_ready_i),
      .data_o (wout_head),
      .empty_o(wout_empty),
      .full_o (wout_full),
      .count_o(wout_count)
  );

  assign w_valid_o = !wout_empty;
  assign w_data_o  = wout_head.data;
  assign w_strb_o  = wout_head.strb;
  assign w_last_o  = wout_head.last;

  // ---------------------------------------------------------------------------
  // Write responses
  // ---------------------------------------------------------------------------

  logic b_valid_q;
  logic b_err_q;
  logic b_take;

  // Dropped bursts complete in order once their beats are gone
  assign b_take = b_valid_q && !track_empty && !track_head.phantom && evt_room_i;
  assign phantom_take = !track_empty && track_head.phantom && drop_done_q != '0 && evt_room_i;
  assign track_pop = b_take || phantom_take;
  assign b_ready_o = evt_room_i && (!b_valid_q || b_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_err_q   <= 1'b0;
    end else if (b_valid_i && b_ready_o) begin
      b_valid_q <= 1'b1;
      b_err_q   <= b_err_i;
    end else if (b_take) begin
      b_valid_q <= 1'b0;
    end
  end

  assign done_valid_o = track_pop && (track_head.cmd_last || (b_take && b_err_q));
  assign done_jseq_o  = track_head.jseq;
  assign done_kind_o  = track_head.kind;
  assign done_cmd_o   = track_head.cmd_last;
  assign done_err_o   = b_take && b_err_q;
  assign done_addr_o  = {track_head.addr, BeatOffW'(0)};

`ifndef SYNTHESIS
  // Check command fields
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_valid_i |-> wr_i.beats != '0
                   && wr_i.addr[BeatOffW-1:0] == '0
                   && (wr_i.kind == WrLlr || wr_i.beats == LenW'(1)))
  else $error("vol_dma_wr: write command with a bad length or address");

  // Hold command and beat until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_valid_i && !wr_ready_o |=> wr_valid_i && $stable(
      wr_i
  ))
  else $error("vol_dma_wr: command changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_valid_i && !beat_ready_o |=> beat_valid_i && $stable(
      beat_i
  ))
  else $error("vol_dma_wr: beat changed before it was taken");

  // End the beat stream with the command
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_valid_i && beat_ready_o |-> beat_i.last == (eng_q.cmd_last && eng_end))
  else $error("vol_dma_wr: beat last flag does not match the command length");

  // Keep data behind its address
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   eng_load && !wq_head.drop |-> aw_credit_q != '0)
  else $error("vol_dma_wr: W burst started before its AW was accepted");

  // Check queues against the tracker
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wq_count <= track_count && !(wq_full && issue && !wq_pop))
  else $error("vol_dma_wr: W queue ahead of the response tracker");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(aw_count) <= 32'(track_count))
  else $error("vol_dma_wr: address entry without a tracked burst");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(aw_credit_q) <= WrOut)
  else $error("vol_dma_wr: address credit out of range");

  // Check responses against bursts on the bus
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_q |-> !track_empty)
  else $error("vol_dma_wr: write response with no burst outstanding");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(wout_count) <= WDepth)
  else $error("vol_dma_wr: W FIFO overflow");
`endif

endmodule
