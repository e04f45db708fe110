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
    input vol_llr_cmd_t wr_i,
    input logic stat_valid_i,
    output logic stat_ready_o,
    input vol_stat_cmd_t stat_i,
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
  localparam int unsigned CmdDepth = 4;
  // Hold one full burst and four more beats, so that the next burst keeps filling while a
  // full burst waits to be issued
  localparam int unsigned BufDepth = 20;
  localparam int unsigned BufCountW = $clog2(BufDepth + 1);
  localparam int unsigned BufPtrW = $clog2(BufDepth);
  localparam int unsigned HeadDepth = 2;
  localparam int unsigned HeadCountW = $clog2(HeadDepth + 1);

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

  typedef struct packed {
    wbeat_t beat;
    logic llr;
    logic [JobSeqW-1:0] jseq;
  } wout_t;

  typedef struct packed {
    logic [JobSeqW-1:0] jseq;
    logic [BeatAddrW-1:0] addr;
    logic [LenW-1:0] beats;
  } llr_cmd_t;

  // Check the bus width of the build
  if (Cfg.axi_addr_w != AddrW || Cfg.axi_data_w != DataW) begin : gen_width_check
    $error("vol_dma_wr: Cfg bus widths must equal AddrW and DataW");
  end

  // ---------------------------------------------------------------------------
  // Command and burst splitter
  // ---------------------------------------------------------------------------

  logic cmd_valid_q;
  logic [JobSeqW-1:0] cmd_jseq_q;
  logic [BeatAddrW-1:0] cmd_addr_q;
  logic [LenW-1:0] cmd_left_q;
  logic len_valid_q;
  logic [BurstW-1:0] len_q;
  logic [BurstW-1:0] len_next;
  logic [PageW:0] page_room;
  logic status_valid_q;
  logic status_pending_q;
  logic [JobSeqW-1:0] status_jseq_q;
  logic [BeatAddrW-1:0] status_addr_q;
  logic [DataW-1:0] status_data_q;
  logic status_sent;

  logic stat_take;
  logic drop;
  logic llr_issue;
  logic status_issue;
  logic issue;
  logic cmd_done;
  logic [BurstW-1:0] tail_wait_q;
  logic tail_complete;
  logic tail_hold;

  logic cq_full;
  logic cq_empty;
  // Only empty and full are used
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(CmdDepth+1)-1:0] cq_count;
  // verilator lint_on UNUSEDSIGNAL
  logic cq_push;
  logic cq_pop;
  llr_cmd_t cq_push_data;
  llr_cmd_t cq_head;

  logic buf_full;
  logic buf_empty;
  logic [BufCountW-1:0] buf_count_q;
  logic buf_push;
  logic buf_pop;
  wbeat_t buf_push_data;
  wbeat_t buf_head;
  logic [BufCountW-1:0] claimed_q;
  logic [BufCountW-1:0] unclaimed;

  logic aw_full;
  logic aw_empty;
  logic [$clog2(AwDepth+1)-1:0] aw_count;
  logic aw_push_valid;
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

  // Take LLR commands into a queue and hold one status beat at a time
  assign wr_ready_o = !cq_full;
  assign cq_push = wr_valid_i && wr_ready_o;
  assign stat_ready_o = !status_valid_q;
  assign stat_take = stat_valid_i && stat_ready_o;
  assign cq_push_data = '{jseq: wr_i.jseq, addr: wr_i.addr[AddrW-1:BeatOffW], beats: wr_i.beats};

  vol_dma_fifo #(
      .Depth (CmdDepth),
      .data_t(llr_cmd_t)
  ) u_cmd_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (cq_push),
      .data_i (cq_push_data),
      .pop_i  (cq_pop),
      .data_o (cq_head),
      .empty_o(cq_empty),
      .full_o (cq_full),
      .count_o(cq_count)
  );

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

  // Buffer LLR beats. A burst is issued only once all of its beats are here, so that a status
  // write never waits behind a burst whose data has not been detected yet.
  assign buf_push_data = '{data: beat_i.data, strb: beat_i.strb, last: beat_i.last};
  assign buf_push = beat_valid_i && beat_ready_o;
  assign beat_ready_o = !buf_full;
  assign buf_full = buf_count_q == BufCountW'(BufDepth);

  // Count beats in the RAM, in its read stage and at the head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_count_q <= '0;
    end else begin
      buf_count_q <= buf_count_q + BufCountW'(buf_push) - BufCountW'(buf_pop);
    end
  end

  logic [BufPtrW-1:0] ram_write_q;
  logic [BufPtrW-1:0] ram_read_q;
  logic [BufCountW-1:0] ram_count_q;
  logic ram_pending_q;
  logic ram_push;
  logic ram_read;
  wbeat_t ram_data;

  logic head_bypass;
  logic head_push;
  logic head_full;
  logic [HeadCountW-1:0] head_count;
  wbeat_t head_push_data;

  // Wrap the RAM pointers at the buffer depth
  function automatic logic [BufPtrW-1:0] next_buf_ptr(logic [BufPtrW-1:0] ptr);
    return (32'(ptr) == BufDepth - 1) ? '0 : ptr + 1'b1;
  endfunction

  // Send a beat straight to the head while no older beat is in the RAM or its read stage
  assign head_bypass = buf_push && ram_count_q == '0 && !ram_pending_q && (!head_full || buf_pop);
  assign ram_push = buf_push && !head_bypass;

  // Read ahead whenever the head has room for the beat in the next cycle
  assign ram_read = ram_count_q != '0
                    && 32'(head_count) + 32'(ram_pending_q) < HeadDepth + 32'(buf_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_write_q   <= '0;
      ram_read_q    <= '0;
      ram_count_q   <= '0;
      ram_pending_q <= 1'b0;
    end else begin
      if (ram_push) begin
        ram_write_q <= next_buf_ptr(ram_write_q);
      end
      if (ram_read) begin
        ram_read_q <= next_buf_ptr(ram_read_q);
      end
      ram_count_q   <= ram_count_q + BufCountW'(ram_push) - BufCountW'(ram_read);
      ram_pending_q <= ram_read;
    end
  end

  // Keep the beats in a register file macro. The RAM never reads the entry
  // being written, because a read needs an entry counted a cycle earlier.
  vol_ram_1r1w #(
      .Width($bits(wbeat_t)),
      .Depth(BufDepth)
  ) u_beat_ram (
      .clk_i  (clk_i),
      .we_i   (ram_push),
      .waddr_i(ram_write_q),
      .wdata_i(buf_push_data),
      .re_i   (ram_read),
      .raddr_i(ram_read_q),
      .rdata_o(ram_data)
  );

  // Hold the next two beats in registers for the W engine
  assign head_push = head_bypass || ram_pending_q;
  assign head_push_data = ram_pending_q ? ram_data : buf_push_data;

  vol_dma_fifo #(
      .Depth (HeadDepth),
      .data_t(wbeat_t)
  ) u_head_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (head_push),
      .data_i (head_push_data),
      .pop_i  (buf_pop),
      .data_o (buf_head),
      .empty_o(buf_empty),
      .full_o (head_full),
      .count_o(head_count)
  );

  assign unclaimed = buf_count_q - claimed_q;

  // Drop LLR bursts of a poisoned job but still send its status write
  assign drop = poison_i[cmd_jseq_q];
  assign status_issue = status_pending_q && !track_full && !aw_full;
  assign llr_issue = cmd_valid_q && len_valid_q && !track_full && (drop || !aw_full) &&
                     (unclaimed >= BufCountW'(len_q)) && !status_issue && !tail_hold;
  assign issue = status_issue || llr_issue;
  assign cmd_done = cmd_left_q == LenW'(len_q);
  assign cq_pop = !cq_empty && (!cmd_valid_q || (llr_issue && cmd_done));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      cmd_jseq_q  <= '0;
      cmd_addr_q  <= '0;
      cmd_left_q  <= '0;
      len_valid_q <= 1'b0;
      len_q       <= '0;
    end else if (cq_pop) begin
      cmd_valid_q <= 1'b1;
      cmd_jseq_q  <= cq_head.jseq;
      cmd_addr_q  <= cq_head.addr;
      cmd_left_q  <= cq_head.beats;
      len_valid_q <= 1'b0;
    end else if (llr_issue) begin
      cmd_valid_q <= !cmd_done;
      cmd_addr_q  <= cmd_addr_q + BeatAddrW'(len_q);
      cmd_left_q  <= cmd_left_q - LenW'(len_q);
      len_valid_q <= 1'b0;
    end else if (cmd_valid_q && !len_valid_q) begin
      len_q       <= len_next;
      len_valid_q <= 1'b1;
    end
  end

  // Hold the last burst of a command for the beats it lacks to a full burst
  // The job's status write follows the response of its last burst, whose length depends on the
  // address of the job's LLRs. The hold puts a job's end a fixed time after its last beat.
  assign tail_complete = cmd_valid_q && len_valid_q && cmd_done && (unclaimed >= BufCountW'(len_q));
  assign tail_hold = tail_complete && (tail_wait_q < BurstW'(MaxBurst) - len_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_wait_q <= '0;
    end else if (!tail_complete) begin
      tail_wait_q <= '0;
    end else if (tail_hold) begin
      tail_wait_q <= tail_wait_q + 1'b1;
    end
  end

  // Count buffered beats that belong to issued bursts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claimed_q <= '0;
    end else begin
      claimed_q <= claimed_q + (llr_issue ? BufCountW'(len_q) : '0) - BufCountW'(buf_pop);
    end
  end

  // Keep the status beat until the W engine sends it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_valid_q   <= 1'b0;
      status_pending_q <= 1'b0;
    end else begin
      if (stat_take) begin
        status_valid_q <= 1'b1;
      end else if (status_sent) begin
        status_valid_q <= 1'b0;
      end
      if (stat_take) begin
        status_pending_q <= 1'b1;
      end else if (status_issue) begin
        status_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stat_take) begin
      status_jseq_q <= stat_i.jseq;
      status_addr_q <= stat_i.addr[AddrW-1:BeatOffW];
      status_data_q <= stat_i.data;
    end
  end

  // Queue the burst for the address, data and response paths
  always_comb begin
    if (status_issue) begin
      aw_push = '{addr: status_addr_q, len: '0};
      wq_push = '{len: '0, drop: 1'b0, status: 1'b1, cmd_last: 1'b1, jseq: status_jseq_q};
      track_push = '{
          jseq: status_jseq_q,
          kind: WrStatus,
          cmd_last: 1'b1,
          phantom: 1'b0,
          addr: status_addr_q
      };
    end else begin
      aw_push = '{addr: cmd_addr_q, len: LenFieldW'(len_q - 1'b1)};
      wq_push = '{
          len: LenFieldW'(len_q - 1'b1),
          drop: drop,
          status: 1'b0,
          cmd_last: cmd_done,
          jseq: cmd_jseq_q
      };
      track_push = '{
          jseq: cmd_jseq_q,
          kind: WrLlr,
          cmd_last: cmd_done,
          phantom: drop,
          addr: cmd_addr_q
      };
    end
  end

  assign aw_push_valid = status_issue || (llr_issue && !drop);

  vol_dma_fifo #(
      .Depth (AwDepth),
      .data_t(aw_t)
  ) u_aw_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (aw_push_valid),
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

  logic eng_valid_q;
  wburst_t eng_q;
  logic [LenFieldW-1:0] eng_beat_q;
  logic eng_step;
  logic eng_end;
  logic eng_load;
  logic [WrCountW-1:0] drop_done_q;
  logic phantom_take;

  logic wout_full;
  logic wout_empty;
  logic [$clog2(WDepth+1)-1:0] wout_count;
  logic wout_push;
  wout_t wout_beat;
  wout_t wout_head;

  always_comb begin
    eng_step = 1'b0;
    if (eng_valid_q) begin
      if (eng_q.drop) begin
        eng_step = !buf_empty;
      end else if (eng_q.status) begin
        eng_step = !wout_full;
      end else begin
        eng_step = !buf_empty && !wout_full;
      end
    end
  end

  assign eng_end = eng_step && eng_beat_q == eng_q.len;
  // Load the next burst as soon as it is queued, without waiting for its AW handshake,
  // because a slave may hold AWREADY low until it sees WVALID
  assign eng_load = !wq_empty && (!eng_valid_q || eng_end);
  assign wq_pop = eng_load;
  assign buf_pop = eng_step && !eng_q.status;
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

  // Count finished drops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_done_q <= '0;
    end else begin
      drop_done_q <= drop_done_q + WrCountW'(eng_end && eng_q.drop) - WrCountW'(phantom_take);
    end
  end

  // Queue W beats with their job
  assign wout_push = eng_step && !eng_q.drop;

  always_comb begin
    wout_beat.llr = !eng_q.status;
    wout_beat.jseq = eng_q.jseq;
    wout_beat.beat.last = eng_beat_q == eng_q.len;
    if (eng_q.status) begin
      wout_beat.beat.data = status_data_q;
      wout_beat.beat.strb = '1;
    end else begin
      wout_beat.beat.data = buf_head.data;
      wout_beat.beat.strb = buf_head.strb;
    end
  end

  vol_dma_fifo #(
      .Depth (WDepth),
      .data_t(wout_t)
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

  // Clear the strobes of an LLR beat whose job has failed when the beat is first presented.
  // A beat that is already presented keeps its strobes until accepted, because W must not
  // change before the handshake.
  logic w_held_q;
  logic w_clear_q;
  logic w_clear;

  assign w_clear = w_held_q ? w_clear_q : wout_head.llr && poison_i[wout_head.jseq];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_held_q  <= 1'b0;
      w_clear_q <= 1'b0;
    end else begin
      w_held_q  <= w_valid_o && !w_ready_i;
      w_clear_q <= w_clear;
    end
  end

  assign w_valid_o = !wout_empty;
  assign w_data_o  = wout_head.beat.data;
  assign w_strb_o  = w_clear ? '0 : wout_head.beat.strb;
  assign w_last_o  = wout_head.beat.last;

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
                   wr_valid_i |-> wr_i.beats != '0 && wr_i.addr[BeatOffW-1:0] == '0)
  else $error("vol_dma_wr: LLR command with a bad length or address");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stat_valid_i |-> stat_i.addr[BeatOffW-1:0] == '0)
  else $error("vol_dma_wr: status command with a bad address");

  // Hold commands and beat until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_valid_i && !wr_ready_o |=> wr_valid_i && $stable(
      wr_i
  ))
  else $error("vol_dma_wr: command changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stat_valid_i && !stat_ready_o |=> stat_valid_i && $stable(
      stat_i
  ))
  else $error("vol_dma_wr: status command changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_valid_i && !beat_ready_o |=> beat_valid_i && $stable(
      beat_i
  ))
  else $error("vol_dma_wr: beat changed before it was taken");

  // End the beat stream with the command
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   buf_pop |-> buf_head.last == (eng_q.cmd_last && eng_end))
  else $error("vol_dma_wr: beat last flag does not match the command length");

  // Issue a burst only over beats already buffered
  assert property (@(posedge clk_i) disable iff (!rst_ni) claimed_q <= buf_count_q)
  else $error("vol_dma_wr: burst issued ahead of its beats");
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_pop |-> claimed_q != '0)
  else $error("vol_dma_wr: beat taken for no issued burst");

  // Check the beat RAM against the buffer count
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(ram_count_q) + 32'(ram_pending_q) + 32'(head_count) == 32'(buf_count_q))
  else $error("vol_dma_wr: beat RAM, read stage and head do not add up to the buffer count");

  // Issue a status burst only with its beat
  assert property (@(posedge clk_i) disable iff (!rst_ni) status_issue |-> status_valid_q)
  else $error("vol_dma_wr: status burst without its beat");

  // Count addresses queued ahead of their data
  logic [WrCountW-1:0] aw_lead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_lead_q <= '0;
    end else begin
      aw_lead_q <= aw_lead_q + WrCountW'(aw_push_valid) - WrCountW'(eng_load && !wq_head.drop);
    end
  end

  // Start a data burst only behind its queued address
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   eng_load && !wq_head.drop |-> aw_lead_q != '0)
  else $error("vol_dma_wr: W burst started before its AW was queued");

  // Never hold data for an address handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wq_empty && !eng_valid_q |-> eng_load)
  else $error("vol_dma_wr: W burst waits with the engine idle");

  // Check queues against the tracker
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wq_count <= track_count && !(wq_full && issue && !wq_pop))
  else $error("vol_dma_wr: W queue ahead of the response tracker");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(aw_count) <= 32'(track_count))
  else $error("vol_dma_wr: address entry without a tracked burst");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(aw_lead_q) <= WrOut)
  else $error("vol_dma_wr: more addresses queued ahead of their data than bursts tracked");

  // Check responses against bursts on the bus
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_q |-> !track_empty)
  else $error("vol_dma_wr: write response with no burst outstanding");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(wout_count) <= WDepth)
  else $error("vol_dma_wr: W FIFO overflow");
`endif

endmodule
