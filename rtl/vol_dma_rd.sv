// DMA read channels

module vol_dma_rd
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault,
    localparam int unsigned NumStreams = 4,
    localparam int unsigned NumJobSeq = 1 << JobSeqW
) (
    input logic clk_i,
    // The reset also gates the assertions, which Verilator takes for a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic [NumStreams-1:0] rd_valid_i,
    output logic [NumStreams-1:0] rd_ready_o,
    input vol_rd_cmd_t [NumStreams-1:0] rd_i,
    output logic [NumStreams-1:0] rec_valid_o,
    input logic [NumStreams-1:0] rec_ready_i,
    output vol_rd_rec_t [NumStreams-1:0] rec_o,
    input logic [NumJobSeq-1:0] poison_i,
    output logic ar_valid_o,
    input logic ar_ready_i,
    output logic [AddrW-1:0] ar_addr_o,
    output logic [7:0] ar_len_o,
    input logic r_valid_i,
    output logic r_ready_o,
    input logic [DataW-1:0] r_data_i,
    input logic r_err_i,
    input logic r_last_i,
    input logic evt_room_i,
    output logic err_valid_o,
    output logic [JobSeqW-1:0] err_jseq_o,
    output logic [AddrW-1:0] err_addr_o
);

  localparam int unsigned BufBeats = 32;
  localparam int unsigned SlotW = $clog2(BufBeats);
  localparam int unsigned BeatOffW = $clog2(BeatBytes);
  localparam int unsigned BeatAddrW = AddrW - BeatOffW;
  localparam int unsigned BurstW = $clog2(MaxBurst) + 1;
  localparam int unsigned LenFieldW = $clog2(MaxBurst);
  localparam int unsigned StreamW = $clog2(NumStreams);
  localparam int unsigned MaxOut = Cfg.max_outstanding;
  localparam int unsigned OutCountW = $clog2(MaxOut + 1);
  localparam int unsigned ArDepth = 2;

  typedef struct packed {
    logic [StreamW-1:0] stream;
    logic [JobSeqW-1:0] jseq;
    logic [SlotW-1:0] slot;
    logic [LenFieldW-1:0] len;
    logic [BeatAddrW-1:0] addr;
  } burst_t;

  typedef struct packed {
    logic [BeatAddrW-1:0] addr;
    logic [LenFieldW-1:0] len;
  } ar_t;

  // Check the bus width of the build
  if (Cfg.axi_addr_w != AddrW || Cfg.axi_data_w != DataW) begin : gen_width_check
    $error("vol_dma_rd: Cfg bus widths must equal AddrW and DataW");
  end

  // ---------------------------------------------------------------------------
  // Streams
  // ---------------------------------------------------------------------------

  logic [NumStreams-1:0] req_valid;
  logic [NumStreams-1:0][BeatAddrW-1:0] req_addr;
  logic [NumStreams-1:0][BurstW-1:0] req_beats;
  logic [NumStreams-1:0][JobSeqW-1:0] req_jseq;
  logic [NumStreams-1:0][SlotW-1:0] req_slot;
  logic [NumStreams-1:0] req_grant;
  logic [NumStreams-1:0] fill_valid;
  logic [SlotW-1:0] fill_slot;
  logic [NumStreams-1:0] load_valid;
  logic [NumStreams-1:0][SlotW-1:0] load_slot;
  logic [NumStreams-1:0] load_grant;
  logic [DataW-1:0] load_data;

  for (genvar k = 0; k < NumStreams; k++) begin : gen_stream
    vol_dma_rd_stream #(
        .Cfg(Cfg)
    ) u_stream (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .cmd_valid_i (rd_valid_i[k]),
        .cmd_ready_o (rd_ready_o[k]),
        .cmd_i       (rd_i[k]),
        .poison_i    (poison_i),
        .req_valid_o (req_valid[k]),
        .req_addr_o  (req_addr[k]),
        .req_beats_o (req_beats[k]),
        .req_jseq_o  (req_jseq[k]),
        .req_slot_o  (req_slot[k]),
        .req_grant_i (req_grant[k]),
        .fill_valid_i(fill_valid[k]),
        .fill_slot_i (fill_slot),
        .load_valid_o(load_valid[k]),
        .load_slot_o (load_slot[k]),
        .load_grant_i(load_grant[k]),
        .load_data_i (load_data),
        .rec_valid_o (rec_valid_o[k]),
        .rec_ready_i (rec_ready_i[k]),
        .rec_o       (rec_o[k])
    );
  end

  // ---------------------------------------------------------------------------
  // Address channel
  // ---------------------------------------------------------------------------

  logic [StreamW-1:0] rr_q;
  logic [StreamW-1:0] pick;
  logic pick_valid;
  logic issue;
  burst_t issue_burst;
  ar_t issue_ar;
  ar_t ar_head;
  logic ar_full;
  logic ar_empty;
  logic [$clog2(ArDepth+1)-1:0] ar_count;
  logic ar_pop;

  logic out_full;
  logic out_empty;
  logic out_pop;
  logic [OutCountW-1:0] out_count;
  burst_t out_head;

  // Find the first valid stream at or after a start, and whether there is one
  function automatic logic [StreamW:0] round_robin(logic [NumStreams-1:0] valid,
                                                   logic [StreamW-1:0] first);
    logic found;
    logic [StreamW-1:0] index;
    found = 1'b0;
    index = first;
    for (int i = 0; i < NumStreams; i++) begin
      if (!found && valid[StreamW'(32'(first)+i)]) begin
        found = 1'b1;
        index = StreamW'(32'(first) + i);
      end
    end
    return {found, index};
  endfunction

  // Pick a stream round robin
  assign {pick_valid, pick} = round_robin(req_valid, rr_q);

  // Issue only with a free tracking entry
  assign issue = pick_valid && !ar_full && !out_full;

  always_comb begin
    req_grant = '0;
    req_grant[pick] = issue;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= '0;
    end else if (issue) begin
      rr_q <= pick + 1'b1;
    end
  end

  assign issue_burst = '{
          stream: pick,
          jseq: req_jseq[pick],
          slot: req_slot[pick],
          len: LenFieldW'(req_beats[pick] - 1'b1),
          addr: req_addr[pick]
      };
  assign issue_ar = '{addr: req_addr[pick], len: LenFieldW'(req_beats[pick] - 1'b1)};

  vol_dma_fifo #(
      .Depth (ArDepth),
      .data_t(ar_t)
  ) u_ar_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (issue),
      .data_i (issue_ar),
      .pop_i  (ar_pop),
      .data_o (ar_head),
      .empty_o(ar_empty),
      .full_o (ar_full),
      .count_o(ar_count)
  );

  assign ar_valid_o = !ar_empty;
  assign ar_pop = ar_valid_o && ar_ready_i;
  assign ar_addr_o = {ar_head.addr, BeatOffW'(0)};
  assign ar_len_o = 8'(ar_head.len);

  // Track bursts from issue to their last beat
  vol_dma_fifo #(
      .Depth (MaxOut),
      .data_t(burst_t)
  ) u_out_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (issue),
      .data_i (issue_burst),
      .pop_i  (out_pop),
      .data_o (out_head),
      .empty_o(out_empty),
      .full_o (out_full),
      .count_o(out_count)
  );

  // ---------------------------------------------------------------------------
  // Data channel
  // ---------------------------------------------------------------------------

  logic r_valid_q;
  logic [DataW-1:0] r_data_q;
  logic r_err_q;
  logic r_last_q;
  logic [LenFieldW-1:0] beat_q;
  logic burst_end;

  // Register every beat. Buffer space was reserved at issue, so only the event queue can hold R back.
  assign r_ready_o = evt_room_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= r_valid_i && r_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_i && r_ready_o) begin
      r_data_q <= r_data_i;
      r_err_q  <= r_err_i;
      r_last_q <= r_last_i;
    end
  end

  // Steer the beat into the slot reserved for it
  assign burst_end = r_valid_q && beat_q == out_head.len;
  assign out_pop   = burst_end;
  assign fill_slot = out_head.slot + SlotW'(beat_q);

  always_comb begin
    fill_valid = '0;
    fill_valid[out_head.stream] = r_valid_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (burst_end) begin
      beat_q <= '0;
    end else if (r_valid_q) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  // Report every SLVERR or DECERR beat with its burst address
  assign err_valid_o = r_valid_q && r_err_q;
  assign err_jseq_o  = out_head.jseq;
  assign err_addr_o  = {out_head.addr, BeatOffW'(0)};

  // ---------------------------------------------------------------------------
  // Beat buffer
  // ---------------------------------------------------------------------------

  logic [StreamW-1:0] load_rr_q;
  logic [StreamW-1:0] load_pick;
  logic load_any;

  // Grant the buffer read port round robin
  assign {load_any, load_pick} = round_robin(load_valid, load_rr_q);

  always_comb begin
    load_grant = '0;
    load_grant[load_pick] = load_any;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_rr_q <= '0;
    end else if (load_any) begin
      load_rr_q <= load_pick + 1'b1;
    end
  end

  // Keep the slots of every stream in one register file, addressed by stream
  // and slot. A stream asks for a slot only after it has registered the slot's
  // fill, so a read never meets the write of the same word, and the read data
  // is taken only in the cycle after the read.
  vol_ram_1r1w #(
      .Width(DataW),
      .Depth(NumStreams * BufBeats)
  ) u_buffer (
      .clk_i  (clk_i),
      .we_i   (r_valid_q),
      .waddr_i({out_head.stream, fill_slot}),
      .wdata_i(r_data_q),
      .re_i   (load_any),
      .raddr_i({load_pick, load_slot[load_pick]}),
      .rdata_o(load_data)
  );

`ifndef SYNTHESIS
  // Check the outstanding limit
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(out_count) <= MaxOut)
  else $error("vol_dma_rd: more than Cfg.max_outstanding reads outstanding");

  // Check address queue against tracking
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(ar_count) <= 32'(out_count))
  else $error("vol_dma_rd: address entry without a tracked burst");

  // Check read data against tracked bursts
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_q |-> !out_empty)
  else $error("vol_dma_rd: read data with no burst outstanding");
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_q |-> r_last_q == burst_end)
  else $error("vol_dma_rd: RLAST does not match ARLEN");

  // Grant one stream at most
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(req_grant))
  else $error("vol_dma_rd: more than one stream granted");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(load_grant))
  else $error("vol_dma_rd: more than one buffer read granted");
`endif

endmodule
