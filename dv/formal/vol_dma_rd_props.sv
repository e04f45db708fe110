// DMA read path properties

module vol_dma_rd_props
  import vol_pkg::*;
#(
    parameter int unsigned NumStreams = 4,
    parameter int unsigned MaxOut = 16,
    parameter int unsigned StreamW = 2,
    parameter int unsigned SlotW = 5,
    parameter int unsigned BurstW = 5,
    parameter int unsigned LenFieldW = 4,
    parameter int unsigned BeatAddrW = 59,
    parameter int unsigned OutCountW = 5,
    parameter int unsigned OutPtrW = 4,
    parameter int unsigned BurstBits = 76,
    parameter int unsigned ArBits = 63
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ar_valid_o,
    input logic ar_ready_i,
    input logic [AddrW-1:0] ar_addr_o,
    input logic [7:0] ar_len_o,
    input logic r_valid_i,
    input logic r_ready_o,
    input logic r_last_i,
    input logic [NumStreams-1:0] req_valid,
    input logic [NumStreams-1:0][BeatAddrW-1:0] req_addr,
    input logic [NumStreams-1:0][BurstW-1:0] req_beats,
    input logic [NumStreams-1:0][SlotW-1:0] req_slot,
    input logic [NumStreams-1:0] req_grant,
    input logic [NumStreams-1:0] fill_valid,
    input logic [SlotW-1:0] fill_slot,
    input logic issue,
    input logic [StreamW-1:0] pick,
    input logic [StreamW-1:0] rr_q,
    input logic [LenFieldW-1:0] beat_q,
    input logic r_valid_q,
    input logic r_last_q,
    input logic [OutCountW-1:0] out_count,
    input logic [OutPtrW-1:0] out_read_ptr,
    input logic [BurstBits-1:0] out_mem[MaxOut],
    input logic [1:0] ar_count,
    input logic ar_read_ptr,
    input logic [ArBits-1:0] ar_mem[2]
);

  localparam int unsigned QueueW = $clog2(MaxOut) + 1;
  localparam int unsigned Queue = 1 << QueueW;
  localparam int unsigned KeyW = 12;

  typedef struct packed {
    logic [StreamW-1:0] stream;
    logic [SlotW-1:0] slot;
    logic [LenFieldW-1:0] len;
    logic [KeyW-1:0] addr;
  } burst_t;

  logic ar_fire;
  logic r_fire;
  logic fill;

  assign ar_fire = ar_valid_o && ar_ready_i;
  assign r_fire  = r_valid_i && r_ready_o;
  assign fill    = fill_valid != '0;

  // Keep every issued burst until its last beat is stored
  burst_t [Queue-1:0] issued_q;
  logic [QueueW-1:0] issue_count_q;
  logic [QueueW-1:0] ar_count_q;
  logic [QueueW-1:0] r_done_q;
  logic [QueueW-1:0] fill_done_q;
  logic [LenFieldW-1:0] r_beat_q;
  logic [LenFieldW-1:0] fill_beat_q;
  burst_t ar_burst;
  burst_t r_burst;
  burst_t fill_burst;

  assign ar_burst   = issued_q[ar_count_q];
  assign r_burst    = issued_q[r_done_q];
  assign fill_burst = issued_q[fill_done_q];

  always_ff @(posedge clk_i) begin
    if (issue) begin
      issued_q[issue_count_q] <= '{
          stream: pick,
          slot: req_slot[pick],
          len: LenFieldW'(req_beats[pick] - 1'b1),
          addr: req_addr[pick][KeyW-1:0]
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_count_q <= '0;
      ar_count_q    <= '0;
      r_done_q      <= '0;
      fill_done_q   <= '0;
      r_beat_q      <= '0;
      fill_beat_q   <= '0;
    end else begin
      issue_count_q <= issue_count_q + QueueW'(issue);
      ar_count_q    <= ar_count_q + QueueW'(ar_fire);
      if (r_fire) begin
        r_beat_q <= r_last_i ? '0 : r_beat_q + 1'b1;
        r_done_q <= r_done_q + QueueW'(r_last_i);
      end
      if (fill) begin
        fill_beat_q <= (fill_beat_q == fill_burst.len) ? '0 : fill_beat_q + 1'b1;
        fill_done_q <= fill_done_q + QueueW'(fill_beat_q == fill_burst.len);
      end
    end
  end

  // Follow the AXI slave rules with ID 0, and the request rules of the streams
`ifdef VOL_FORMAL
  logic init_q = 1'b1;
  logic r_wait_q;
  logic r_last_hold_q;
  logic [NumStreams-1:0] req_wait_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    r_wait_q <= rst_ni && r_valid_i && !r_ready_o;
    r_last_hold_q <= r_last_i;
    req_wait_q <= rst_ni ? req_valid & ~req_grant : '0;
  end

  assume_start_in_reset :
  assume property (@(posedge clk_i) !init_q || !rst_ni);
  assume_data_after_address :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !r_valid_i || (ar_count_q != r_done_q &&
                   r_last_i == (r_beat_q == r_burst.len)));
  assume_data_held :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !r_wait_q || (r_valid_i && r_last_i == r_last_hold_q));
  assume_request_held :
  assume property (@(posedge clk_i) disable iff (!rst_ni) (req_wait_q & ~req_valid) == '0);
  assume_request_length :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !issue || (req_beats[pick] != '0 && 32'(req_beats[pick]) <= MaxBurst));
`endif

  // Check that addresses leave in issue order, and the count on the bus
  assert_address_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !ar_fire || (ar_count_q != issue_count_q &&
                   ar_addr_o[KeyW+4:5] == ar_burst.addr && ar_len_o == 8'(ar_burst.len)))
  else $error("vol_dma_rd_props: read address out of issue order");
  assert_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (issue_count_q - fill_done_q) <= QueueW'(MaxOut) &&
                   (ar_count_q - r_done_q) <= (issue_count_q - fill_done_q))
  else $error("vol_dma_rd_props: more reads outstanding than allowed");

  // Check that every beat lands once, in the stream and slot reserved for it
  assert_beat_steering :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !fill || (fill_done_q != issue_count_q &&
                   fill_valid == NumStreams'(1) << fill_burst.stream &&
                   fill_slot == fill_burst.slot + SlotW'(fill_beat_q)))
  else $error("vol_dma_rd_props: read beat stored in the wrong slot");

  // Tie the tracking queues and the beat counters to the reference, for the induction
  logic [QueueW-1:0] r_done_next;
  logic [LenFieldW-1:0] r_beat_next;
  logic track_match;
  logic [BurstBits-1:0] out_entry;
  logic [ArBits-1:0] ar_entry;
  burst_t out_issued;
  burst_t ar_issued;

  always_comb begin
    out_entry = '0;
    ar_entry = '0;
    out_issued = '0;
    ar_issued = '0;
    r_done_next = fill_done_q;
    r_beat_next = fill_beat_q;
    if (r_valid_q) begin
      r_done_next = fill_done_q + QueueW'(fill_beat_q == fill_burst.len);
      r_beat_next = (fill_beat_q == fill_burst.len) ? '0 : fill_beat_q + 1'b1;
    end
    track_match = 32'(out_count) <= MaxOut && ar_count <= 2'd2 &&
        32'(out_count) == 32'(QueueW'(issue_count_q - fill_done_q)) &&
        32'(ar_count) == 32'(QueueW'(issue_count_q - ar_count_q)) &&
        (ar_count_q - fill_done_q) <= (issue_count_q - fill_done_q) &&
        (r_done_q - fill_done_q) <= (ar_count_q - fill_done_q) &&
        r_done_q == r_done_next && r_beat_q == r_beat_next && beat_q == fill_beat_q &&
        (!r_valid_q || r_last_q == (fill_beat_q == fill_burst.len)) &&
        (fill_done_q == issue_count_q ? fill_beat_q == '0 : fill_beat_q <= fill_burst.len);
    for (int i = 0; i < MaxOut; i++) begin
      out_entry  = out_mem[(32'(out_read_ptr)+i)%MaxOut];
      out_issued = issued_q[fill_done_q+QueueW'(i)];
      if (i < 32'(out_count)) begin
        track_match &= out_entry[BeatAddrW+:LenFieldW] == out_issued.len &&
            out_entry[KeyW-1:0] == out_issued.addr &&
            out_entry[BeatAddrW+LenFieldW+:SlotW] == out_issued.slot &&
            out_entry[BurstBits-1-:StreamW] == out_issued.stream;
      end
    end
    for (int i = 0; i < 2; i++) begin
      ar_entry  = ar_mem[(32'(ar_read_ptr)+i)%2];
      ar_issued = issued_q[ar_count_q+QueueW'(i)];
      if (i < 32'(ar_count)) begin
        track_match &= ar_entry[LenFieldW-1:0] == ar_issued.len &&
            ar_entry[LenFieldW+:KeyW] == ar_issued.addr;
      end
    end
  end

  assert_tracking :
  assert property (@(posedge clk_i) disable iff (!rst_ni) track_match)
  else $error("vol_dma_rd_props: tracking queues differ from the issued bursts");

  // Grant a waiting stream within one round of the others
  logic [NumStreams-1:0][2:0] passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      for (int k = 0; k < NumStreams; k++) begin
        if (!req_valid[k] || req_grant[k]) begin
          passed_q[k] <= '0;
        end else if (issue && passed_q[k] != '1) begin
          passed_q[k] <= passed_q[k] + 1'b1;
        end
      end
    end
  end

  logic round_match;

  always_comb begin
    round_match = 1'b1;
    for (int k = 0; k < NumStreams; k++) begin
      if (req_valid[k] && 32'(passed_q[k]) + 32'(StreamW'(k - 32'(rr_q))) >= NumStreams) begin
        round_match = 1'b0;
      end
    end
  end

  assert_round_robin :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!issue || req_grant[pick]) && round_match)
  else $error("vol_dma_rd_props: a stream waited more than a round");

  // See the outstanding limit reached
  cover_limit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (issue_count_q - fill_done_q) == QueueW'(MaxOut));

`ifndef VOL_FORMAL
  // Report how often the checks fired
  int unsigned bursts_checked = 0;
  int unsigned beats_checked = 0;
  int unsigned limit_reached = 0;

  always_ff @(posedge clk_i) begin
    if (rst_ni && ar_fire) begin
      bursts_checked <= bursts_checked + 1;
    end
    if (rst_ni && fill) begin
      beats_checked <= beats_checked + 1;
    end
    if (rst_ni && (issue_count_q - fill_done_q) == QueueW'(MaxOut)) begin
      limit_reached <= limit_reached + 1;
    end
  end

  final
    $display(
        "%m: %0d read bursts and %0d beats checked, %0d cycles at the outstanding limit",
        bursts_checked,
        beats_checked,
        limit_reached
    );
`endif

endmodule

bind vol_dma_rd vol_dma_rd_props #(
    .NumStreams(NumStreams),
    .MaxOut    (MaxOut),
    .StreamW   (StreamW),
    .SlotW     (SlotW),
    .BurstW    (BurstW),
    .LenFieldW (LenFieldW),
    .BeatAddrW (BeatAddrW),
    .OutCountW (OutCountW),
    .OutPtrW   ($clog2(MaxOut)),
    .BurstBits ($bits(burst_t)),
    .ArBits    ($bits(ar_t))
) u_props (
    .out_read_ptr(u_out_fifo.read_ptr_q),
    .out_mem     (u_out_fifo.mem_q),
    .ar_read_ptr (u_ar_fifo.read_ptr_q),
    .ar_mem      (u_ar_fifo.mem_q),
    .*
);
