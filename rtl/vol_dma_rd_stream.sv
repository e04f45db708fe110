// DMA read stream

module vol_dma_rd_stream
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault,
    // Two 16-beat bursts per stream keep one in flight while the other drains. At the sample
    // rate of 1/8 beat per cycle a burst lasts 128 cycles, longer than the 100-cycle read latency.
    localparam int unsigned BufBeats = 32,
    localparam int unsigned SlotW = $clog2(BufBeats),
    localparam int unsigned BeatOffW = $clog2(BeatBytes),
    localparam int unsigned BeatAddrW = AddrW - BeatOffW,
    localparam int unsigned BurstW = $clog2(MaxBurst) + 1,
    localparam int unsigned NumJobSeq = 1 << JobSeqW
) (
    input  logic                        clk_i,
    // The reset also gates the assertions, which Verilator takes for a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                        cmd_valid_i,
    output logic                        cmd_ready_o,
    input  vol_rd_cmd_t                 cmd_i,
    input  logic        [NumJobSeq-1:0] poison_i,
    output logic                        req_valid_o,
    output logic        [BeatAddrW-1:0] req_addr_o,
    output logic        [   BurstW-1:0] req_beats_o,
    output logic        [  JobSeqW-1:0] req_jseq_o,
    output logic        [    SlotW-1:0] req_slot_o,
    input  logic                        req_grant_i,
    input  logic                        fill_valid_i,
    input  logic        [    SlotW-1:0] fill_slot_i,
    output logic                        load_valid_o,
    output logic        [    SlotW-1:0] load_slot_o,
    input  logic                        load_grant_i,
    input  logic        [    DataW-1:0] load_data_i,
    output logic                        rec_valid_o,
    input  logic                        rec_ready_i,
    output vol_rd_rec_t                 rec_o
);

  localparam int unsigned CreditW = SlotW + 1;
  localparam int unsigned CmdBeatW = LenW - BeatOffW + 1;
  localparam int unsigned PageW = 12 - BeatOffW;
  localparam int unsigned WinDepth = 4;
  localparam int unsigned WinPtrW = 2;
  localparam int unsigned WinCountW = 3;
  localparam int unsigned CmdDepth = 4;
  localparam int unsigned CmdCountW = $clog2(CmdDepth + 1);
  localparam int unsigned RecLenW = 6;
  localparam int unsigned EndPosW = BeatOffW + 2;
  localparam int unsigned MinBurst = 4;

  // Check the bus width of the build
  if (Cfg.axi_data_w != DataW) begin : gen_width_check
    $error("vol_dma_rd_stream: Cfg.axi_data_w must equal DataW");
  end

  typedef struct packed {
    vol_rd_kind_e kind;
    logic [JobSeqW-1:0] jseq;
    logic [BeatOffW-1:0] offset;
    logic [LenW-1:0] bytes;
    logic [RecLenW-1:0] rec_bytes;
    logic single;
  } unpack_cmd_t;

  // ---------------------------------------------------------------------------
  // Burst splitter
  // ---------------------------------------------------------------------------

  logic split_valid_q;
  logic [JobSeqW-1:0] split_jseq_q;
  logic [BeatAddrW-1:0] split_addr_q;
  logic [CmdBeatW-1:0] split_left_q;
  logic len_valid_q;
  logic [BurstW-1:0] len_q;
  logic [BurstW-1:0] len_next;
  logic [PageW:0] page_room;
  logic [CmdBeatW-1:0] cmd_beats;
  logic [BurstW-1:0] len_floor;
  logic len_room;

  logic [SlotW-1:0] alloc_slot_q;
  logic [CreditW-1:0] credit_q;
  logic [CreditW-1:0] alloc_beats;

  logic cmd_take;
  logic split_poisoned;
  logic phantom_take;
  logic burst_take;
  logic load;

  logic unpack_full;
  logic unpack_empty;
  logic unpack_pop;
  unpack_cmd_t unpack_push_cmd;
  unpack_cmd_t unpack_cmd;
  logic [CmdCountW-1:0] unpack_count;

  assign cmd_ready_o = !split_valid_q && !unpack_full;
  assign cmd_take = cmd_valid_i && cmd_ready_o;
  assign cmd_beats = CmdBeatW'((32'(cmd_i.addr[BeatOffW-1:0]) + 32'(cmd_i.bytes) + BeatBytes - 1)
                               >> BeatOffW);

  // Limit burst to 16 beats and the 4 KB page
  always_comb begin
    page_room = (PageW + 1)'(1 << PageW) - (PageW + 1)'(split_addr_q[PageW-1:0]);
    len_next  = BurstW'(MaxBurst);
    if (split_left_q < CmdBeatW'(len_next)) begin
      len_next = BurstW'(split_left_q);
    end
    if (page_room < (PageW + 1)'(len_next)) begin
      len_next = BurstW'(page_room);
    end
  end

  // Cut a burst down to the free slots once at least four are free. Waiting for sixteen would
  // leave only sixteen beats of lead, which a stream read at one beat per four cycles drains
  // before a burst returns from a 100-cycle memory.
  assign len_floor = (len_next < BurstW'(MinBurst)) ? len_next : BurstW'(MinBurst);
  assign len_room = credit_q >= CreditW'(len_floor);

  // Skip the bus once the job is poisoned
  assign split_poisoned = poison_i[split_jseq_q];
  assign phantom_take = split_valid_q && split_poisoned && (credit_q != '0);
  assign req_valid_o = split_valid_q && len_valid_q && !split_poisoned
                       && (credit_q >= CreditW'(len_q));
  assign burst_take = req_valid_o && req_grant_i;

  assign req_addr_o = split_addr_q;
  assign req_beats_o = len_q;
  assign req_jseq_o = split_jseq_q;
  assign req_slot_o = alloc_slot_q;

  // Track the split position
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_valid_q <= 1'b0;
      split_jseq_q  <= '0;
      split_addr_q  <= '0;
      split_left_q  <= '0;
      len_valid_q   <= 1'b0;
      len_q         <= '0;
    end else if (cmd_take) begin
      split_valid_q <= 1'b1;
      split_jseq_q  <= cmd_i.jseq;
      split_addr_q  <= cmd_i.addr[AddrW-1:BeatOffW];
      split_left_q  <= cmd_beats;
      len_valid_q   <= 1'b0;
    end else if (burst_take) begin
      split_valid_q <= split_left_q != CmdBeatW'(len_q);
      split_addr_q  <= split_addr_q + BeatAddrW'(len_q);
      split_left_q  <= split_left_q - CmdBeatW'(len_q);
      len_valid_q   <= 1'b0;
    end else if (phantom_take) begin
      split_valid_q <= split_left_q != CmdBeatW'(1);
      split_addr_q  <= split_addr_q + 1'b1;
      split_left_q  <= split_left_q - 1'b1;
      len_valid_q   <= 1'b0;
    end else if (split_valid_q && !len_valid_q && len_room) begin
      len_q       <= (credit_q < CreditW'(len_next)) ? BurstW'(credit_q) : len_next;
      len_valid_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat buffer
  // ---------------------------------------------------------------------------

  logic [BufBeats-1:0] full_q;
  logic [BufBeats-1:0] full_d;
  logic [SlotW-1:0] read_slot_q;
  logic inflight_q;

  logic [DataW-1:0] window_q[WinDepth];
  logic [WinPtrW-1:0] win_head_q;
  logic [WinCountW-1:0] win_count_q;
  logic [WinPtrW-1:0] win_fill_ptr;
  logic [1:0] pop_beats;

  assign alloc_beats = burst_take ? CreditW'(len_q) : CreditW'(phantom_take);

  // Reserve slots at issue and free them at read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_slot_q <= '0;
      credit_q     <= CreditW'(BufBeats);
      read_slot_q  <= '0;
      inflight_q   <= 1'b0;
      full_q       <= '0;
    end else begin
      alloc_slot_q <= alloc_slot_q + SlotW'(alloc_beats);
      credit_q     <= credit_q - alloc_beats + CreditW'(load);
      read_slot_q  <= read_slot_q + SlotW'(load);
      inflight_q   <= load;
      full_q       <= full_d;
    end
  end

  // Mark filled slots, phantom beats of a poisoned job included
  always_comb begin
    full_d = full_q;
    if (load) begin
      full_d[read_slot_q] = 1'b0;
    end
    if (fill_valid_i) begin
      full_d[fill_slot_i] = 1'b1;
    end
    if (phantom_take) begin
      full_d[alloc_slot_q] = 1'b1;
    end
  end

  // Ask for a read of the buffer while the window has room
  assign load_valid_o = full_q[read_slot_q] && (32'(win_count_q) + 32'(inflight_q) < WinDepth);
  assign load_slot_o = read_slot_q;
  assign load = load_valid_o && load_grant_i;

  // ---------------------------------------------------------------------------
  // Unpacker
  // ---------------------------------------------------------------------------

  assign unpack_push_cmd = '{
          kind: cmd_i.kind,
          jseq: cmd_i.jseq,
          offset: cmd_i.addr[BeatOffW-1:0],
          bytes: cmd_i.bytes,
          rec_bytes: cmd_i.rec_bytes,
          single: cmd_i.bytes <= LenW'(cmd_i.rec_bytes)
      };

  vol_dma_fifo #(
      .Depth (CmdDepth),
      .data_t(unpack_cmd_t)
  ) u_unpack_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (cmd_take),
      .data_i (unpack_push_cmd),
      .pop_i  (unpack_pop),
      .data_o (unpack_cmd),
      .empty_o(unpack_empty),
      .full_o (unpack_full),
      .count_o(unpack_count)
  );

  logic started_q;
  logic [BeatOffW-1:0] offset_q;
  logic [LenW-1:0] left_q;
  logic last_next_q;
  logic [LenW-1:0] left_next;
  logic [BeatOffW-1:0] cur_offset;
  logic [LenW-1:0] cur_left;
  logic [RecLenW-1:0] rec_len;
  logic rec_last;
  logic [EndPosW-1:0] end_pos;
  logic two_beats;
  logic out_free;
  logic fire;
  logic [2*DataW-1:0] window;
  logic [2*DataW-1:0] shifted;
  logic [DataW-1:0] rec_data;
  logic rec_poisoned;
  logic rec_valid_q;
  vol_rd_rec_t rec_q;

  // Size the next record
  assign cur_offset = started_q ? offset_q : unpack_cmd.offset;
  assign cur_left = started_q ? left_q : unpack_cmd.bytes;
  // Decide the last record a cycle early to keep the compare off the data path
  assign rec_last = started_q ? last_next_q : unpack_cmd.single;
  assign rec_len = rec_last ? RecLenW'(cur_left) : unpack_cmd.rec_bytes;
  assign end_pos = EndPosW'(cur_offset) + EndPosW'(rec_len);
  assign two_beats = end_pos > EndPosW'(BeatBytes);
  assign left_next = cur_left - LenW'(rec_len);

  assign out_free = !rec_valid_q || rec_ready_i;
  assign fire = !unpack_empty && out_free && (win_count_q >= (two_beats ? 3'd2 : 3'd1));
  assign unpack_pop = fire && rec_last;

  // Drop the beats behind the record, and the whole tail after the last one
  always_comb begin
    pop_beats = 2'd0;
    if (fire) begin
      if (rec_last) begin
        pop_beats = two_beats ? 2'd2 : 2'd1;
      end else if (end_pos >= EndPosW'(BeatBytes)) begin
        pop_beats = 2'd1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q   <= 1'b0;
      offset_q    <= '0;
      left_q      <= '0;
      last_next_q <= 1'b0;
    end else if (fire) begin
      started_q   <= !rec_last;
      offset_q    <= end_pos[BeatOffW-1:0];
      left_q      <= left_next;
      last_next_q <= left_next <= LenW'(unpack_cmd.rec_bytes);
    end
  end

  // Move beats through the window
  assign win_fill_ptr = win_head_q + win_count_q[WinPtrW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_head_q  <= '0;
      win_count_q <= '0;
    end else begin
      win_head_q  <= win_head_q + WinPtrW'(pop_beats);
      win_count_q <= win_count_q + WinCountW'(inflight_q) - WinCountW'(pop_beats);
    end
  end

  always_ff @(posedge clk_i) begin
    if (inflight_q) begin
      window_q[win_fill_ptr] <= load_data_i;
    end
  end

  // Align the record to byte 0 and clear bytes past its end
  assign window = {window_q[win_head_q+1'b1], window_q[win_head_q]};
  assign shifted = window >> {cur_offset, 3'b000};
  assign rec_poisoned = poison_i[unpack_cmd.jseq];

  always_comb begin
    for (int i = 0; i < BeatBytes; i++) begin
      rec_data[8*i+:8] = (RecLenW'(i) < rec_len && !rec_poisoned) ? shifted[8*i+:8] : 8'h00;
    end
  end

  // Register the record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
    end else if (fire) begin
      rec_valid_q <= 1'b1;
    end else if (rec_ready_i) begin
      rec_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire) begin
      rec_q.kind     <= unpack_cmd.kind;
      rec_q.jseq     <= unpack_cmd.jseq;
      rec_q.poisoned <= rec_poisoned;
      rec_q.last     <= rec_last;
      rec_q.data     <= rec_data;
    end
  end

  assign rec_valid_o = rec_valid_q;
  assign rec_o = rec_q;

`ifndef SYNTHESIS
  // Check command fields
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cmd_valid_i |-> cmd_i.bytes != '0
                   && cmd_i.rec_bytes != '0 && 32'(cmd_i.rec_bytes) <= BeatBytes)
  else $error("vol_dma_rd_stream: empty command or record size out of range");

  // Hold command until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable(
      cmd_i
  ))
  else $error("vol_dma_rd_stream: command changed before it was taken");

  // Hold record until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(
      rec_o
  ))
  else $error("vol_dma_rd_stream: record changed before it was taken");

  // Check buffer occupancy
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(unpack_count) <= CmdDepth)
  else $error("vol_dma_rd_stream: command FIFO overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(credit_q) <= BufBeats)
  else $error("vol_dma_rd_stream: buffer overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_beats <= credit_q)
  else $error("vol_dma_rd_stream: slots allocated without credit");

  // Read only a slot that was asked for
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_grant_i |-> load_valid_o)
  else $error("vol_dma_rd_stream: buffer read granted without a request");

  // Fill only empty slots
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_valid_i |-> !full_q[fill_slot_i])
  else $error("vol_dma_rd_stream: fill of a slot already full");

  // Check window occupancy
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(win_count_q) <= WinDepth)
  else $error("vol_dma_rd_stream: window overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(pop_beats) <= 32'(win_count_q))
  else $error("vol_dma_rd_stream: window underflow");

  // Check burst lengths
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid_o |-> req_beats_o != '0 && 32'(req_beats_o) <= MaxBurst)
  else $error("vol_dma_rd_stream: burst length out of range");
`endif

endmodule
