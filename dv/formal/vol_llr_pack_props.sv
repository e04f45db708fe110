// LLR packer properties

module vol_llr_pack_props
  import vol_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic rec_valid_i,
    input logic rec_ready_o,
    input logic [BeatBytes-1:0][7:0] rec_data,
    input logic [5:0] rec_count,
    input logic [4:0] rec_offset,
    input logic rec_first,
    input logic rec_last,
    input logic beat_valid_o,
    input logic beat_ready_i,
    input logic [BeatBytes-1:0][7:0] beat_data,
    input logic [StrbW-1:0] beat_strb,
    input logic beat_last,
    input logic spill_valid_q,
    input logic [BeatBytes-1:0][7:0] spill_data_q,
    input logic [StrbW-1:0] spill_strb_q,
    input logic spill_last_q,
    input logic [BeatBytes-1:0][7:0] cur_data_q,
    input logic [StrbW-1:0] cur_strb_q,
    input logic [4:0] cur_ptr_q,
    input logic in_chunk_q
);

  localparam int unsigned HeldW = $clog2(BeatBytes + 1);

  logic take;
  logic give;

  assign take = rec_valid_i && rec_ready_o;
  assign give = beat_valid_o && beat_ready_i;

  // Find the strobed bytes of a beat from its first and last strobe, which also keeps the
  // solver away from counting ones
  typedef struct packed {
    logic [4:0] low;
    logic [4:0] high;
    logic [HeldW-1:0] bytes;
  } span_t;

  function automatic span_t strobe_span(logic [StrbW-1:0] strb);
    span_t span;
    span.low  = '0;
    span.high = '0;
    for (int i = BeatBytes - 1; i >= 0; i--) begin
      if (strb[i]) begin
        span.low = 5'(i);
      end
    end
    for (int i = 0; i < BeatBytes; i++) begin
      if (strb[i]) begin
        span.high = 5'(i);
      end
    end
    span.bytes = (strb == '0) ? '0 : HeldW'(span.high) - HeldW'(span.low) + 1'b1;
    return span;
  endfunction

  function automatic logic contiguous(logic [StrbW-1:0] strb, span_t span);
    return strb == StrbW'(((StrbW + 1)'(1) << (32'(span.high) + 1)) - ((StrbW + 1)'(1) << span.low));
  endfunction

  span_t give_span;
  logic [4:0] give_low;
  logic [4:0] give_high;
  logic [HeldW-1:0] give_bytes;

  assign give_span  = strobe_span(beat_strb);
  assign give_low   = give_span.low;
  assign give_high  = give_span.high;
  assign give_bytes = give_span.bytes;

  // Number the bytes in and out, and keep the number that ends each chunk
  logic [7:0] in_seq_q;
  logic [7:0] out_seq_q;
  logic [7:0][7:0] chunk_end_q;
  logic [2:0] end_in_q;
  logic [2:0] end_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_seq_q  <= '0;
      out_seq_q <= '0;
      end_in_q  <= '0;
      end_out_q <= '0;
    end else begin
      if (take) begin
        in_seq_q <= in_seq_q + 8'(rec_count);
      end
      if (give) begin
        out_seq_q <= out_seq_q + 8'(give_bytes);
      end
      end_in_q  <= end_in_q + 3'(take && rec_last);
      end_out_q <= end_out_q + 3'(give && beat_last);
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && rec_last) begin
      chunk_end_q[end_in_q] <= in_seq_q + 8'(rec_count);
    end
  end

  // Count the bytes that each packer register holds, in stream order
  logic [7:0] held;
  span_t spill_span;
  span_t cur_span;
  logic [HeldW-1:0] out_held;
  logic [HeldW-1:0] spill_held;
  logic [HeldW-1:0] cur_held;

  assign spill_span = strobe_span(spill_strb_q);
  assign cur_span   = strobe_span(cur_strb_q);
  assign out_held   = beat_valid_o ? give_bytes : '0;
  assign spill_held = spill_valid_q ? spill_span.bytes : '0;
  assign cur_held   = in_chunk_q ? cur_span.bytes : '0;
  assign held       = in_seq_q - out_seq_q;

  // Keep the bytes taken and not yet written. The proof marks one byte of the stream instead,
  // because the packer never looks at the bytes.
  logic [BeatBytes-1:0][7:0] expect_data;
  logic [BeatBytes-1:0][7:0] spill_expect;
  logic [BeatBytes-1:0][7:0] cur_expect;

`ifdef VOL_FORMAL
  logic [7:0] mark_q;

  always_ff @(posedge clk_i) begin
    mark_q <= mark_q;
  end

  always_comb begin
    for (int i = 0; i < BeatBytes; i++) begin
      expect_data[i]  = 8'(out_seq_q + 8'(i) - 8'(give_low) == mark_q);
      spill_expect[i] = 8'(out_seq_q + 8'(out_held) + 8'(i) == mark_q);
      cur_expect[i]   = 8'(in_seq_q - 8'(cur_ptr_q) + 8'(i) == mark_q);
    end
  end
`else
  logic [7:0] ref_q[$];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_q.delete();
    end else begin
      if (give) begin
        for (int i = 0; i < 32'(give_bytes) && ref_q.size() != 0; i++) begin
          void'(ref_q.pop_front());
        end
      end
      if (take) begin
        for (int i = 0; i < 32'(rec_count); i++) begin
          ref_q.push_back(rec_data[i]);
        end
      end
    end
  end

  // Read the queue through a function, because Verilator cannot index a queue
  // inside always_comb
  function automatic logic [7:0] queued_byte(int index);
    return (index >= 0 && index < ref_q.size()) ? ref_q[index] : 8'hxx;
  endfunction

  always_comb begin
    for (int i = 0; i < BeatBytes; i++) begin
      expect_data[i]  = queued_byte(i - 32'(give_low));
      spill_expect[i] = queued_byte(32'(out_held) + i);
      cur_expect[i]   = queued_byte(32'(held) - 32'(cur_ptr_q) + i);
    end
  end
`endif

  // Follow the chunk rules of the LLR output stage
  logic chunk_open_q;
  logic [4:0] cursor_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_open_q <= 1'b0;
      cursor_q <= '0;
    end else if (take) begin
      chunk_open_q <= !rec_last;
      cursor_q <= (rec_first ? rec_offset : cursor_q) + 5'(rec_count);
    end
  end

`ifdef VOL_FORMAL
  logic init_q = 1'b1;
  logic rec_wait_q;
  logic [BeatBytes-1:0][7:0] data_hold_q;
  logic [12:0] fields_hold_q;
  logic marked;

  always_comb begin
    marked = 1'b1;
    for (int i = 0; i < BeatBytes; i++) begin
      if (i < 32'(rec_count) && rec_data[i] != 8'(in_seq_q + 8'(i) == mark_q)) begin
        marked = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    rec_wait_q <= rst_ni && rec_valid_i && !rec_ready_o;
    data_hold_q <= rec_data;
    fields_hold_q <= {rec_count, rec_offset, rec_first, rec_last};
  end

  assume_start_in_reset :
  assume property (@(posedge clk_i) !init_q || !rst_ni);
  assume_record_held :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !rec_wait_q || (rec_valid_i && rec_data == data_hold_q &&
                   {rec_count, rec_offset, rec_first, rec_last} == fields_hold_q));
  assume_chunk_order :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !rec_valid_i || (rec_first == !chunk_open_q &&
                   (rec_first || rec_offset == cursor_q) &&
                   rec_count != '0 && 32'(rec_count) <= BeatBytes));
  assume_marked_byte :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !rec_valid_i || marked);
`endif

  // Check that beats end with their chunk and take no more bytes than are held
  logic strobes_match;
  logic held_match;
  logic beat_match;
  logic data_match;

  assign strobes_match = !beat_valid_o || (beat_strb != '0 &&
      beat_strb == StrbW'(((StrbW + 1)'(1) << (32'(give_high) + 1)) - ((StrbW + 1)'(1) << give_low)));
  assign held_match = held <= 8'(3 * BeatBytes) && 3'(end_in_q - end_out_q) <= 3'd3;

  always_comb begin
    beat_match = 8'(give_bytes) <= held;
    if (end_in_q == end_out_q) begin
      beat_match &= !beat_last;
    end else begin
      beat_match &= (8'(chunk_end_q[end_out_q] - out_seq_q) >= 8'(give_bytes)) &&
          (beat_last == (8'(chunk_end_q[end_out_q] - out_seq_q) == 8'(give_bytes)));
    end
  end

  // Check that every byte of a beat is the next one of the stream
  always_comb begin
    data_match = 1'b1;
    for (int i = 0; i < BeatBytes; i++) begin
      if (beat_strb[i] && beat_data[i] != expect_data[i]) begin
        data_match = 1'b0;
      end
    end
  end

  // Tie the packer registers to the byte count, for the induction
  logic state_match;

  always_comb begin
    state_match = in_chunk_q == chunk_open_q && cur_ptr_q == cursor_q &&
        8'(out_held) + 8'(spill_held) + 8'(cur_held) == held;
    if (spill_valid_q) begin
      state_match &= beat_valid_o && !beat_last && beat_strb[StrbW-1] && spill_last_q &&
          !in_chunk_q && spill_strb_q[0] && !spill_strb_q[StrbW-1] &&
          contiguous(spill_strb_q, spill_span);
    end
    if (beat_valid_o && !beat_last && !spill_valid_q) begin
      state_match &= in_chunk_q && (cur_strb_q == '0 || cur_strb_q[0]);
    end
    if (beat_valid_o && beat_last) begin
      state_match &= !in_chunk_q;
    end
    if (beat_valid_o) begin
      state_match &= beat_strb != '0 && contiguous(beat_strb, give_span);
    end
    if (in_chunk_q) begin
      if (cur_ptr_q == '0) begin
        state_match &= cur_strb_q == '0;
      end else begin
        state_match &= cur_strb_q != '0 && contiguous(cur_strb_q, cur_span) &&
            cur_span.high + 5'd1 == cur_ptr_q;
      end
    end
    state_match &= 3'(end_in_q - end_out_q) == 3'(beat_valid_o && beat_last) + 3'(spill_valid_q);
    if (beat_valid_o && beat_last) begin
      state_match &= chunk_end_q[end_out_q] == out_seq_q + 8'(out_held);
    end
    if (spill_valid_q) begin
      state_match &= chunk_end_q[end_out_q] == out_seq_q + 8'(out_held) + 8'(spill_held);
    end
  end

  // Tie the bytes of the packer registers to the stream, for the induction. Bytes past the
  // open chunk must stay zero, because the next record is merged into them by an OR.
  logic store_match;

  always_comb begin
    store_match = 1'b1;
    for (int i = 0; i < BeatBytes; i++) begin
      if (in_chunk_q && cur_strb_q[i] && cur_data_q[i] != cur_expect[i]) begin
        store_match = 1'b0;
      end
      if (in_chunk_q && (5'(i) >= cur_ptr_q || cur_ptr_q == '0) && cur_data_q[i] != '0) begin
        store_match = 1'b0;
      end
      if (beat_valid_o && beat_strb[i] && beat_data[i] != expect_data[i]) begin
        store_match = 1'b0;
      end
      if (spill_valid_q && spill_strb_q[i] && spill_data_q[i] != spill_expect[i]) begin
        store_match = 1'b0;
      end
    end
  end

  // The byte proof takes the control checks as given, because the control proof proves them
  // in the same harness and the byte induction does not finish while it also proves them
`ifdef VOL_FORMAL_BYTES
  assume_control :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   strobes_match && (!give || beat_match) && held_match && state_match);
`else
  assert_strobes_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni) strobes_match)
  else $error("vol_llr_pack_props: strobes not contiguous");

  assert_chunk_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !give || beat_match)
  else $error("vol_llr_pack_props: beat does not end with its chunk");

  assert_held_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_match)
  else $error("vol_llr_pack_props: packer holds too many bytes");

  assert_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_match)
  else $error("vol_llr_pack_props: packer registers differ from the byte count");
`endif

`ifndef VOL_FORMAL_CONTROL
  assert_bytes_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !give || data_match)
  else $error("vol_llr_pack_props: LLR byte lost, duplicated or out of order");

  assert_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_match)
  else $error("vol_llr_pack_props: packer bytes differ from the stream");
`endif

  // See a chunk spill into a second beat
  cover_spill :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  take && rec_last && !rec_first && 32'(cursor_q) + 32'(rec_count) > BeatBytes);

`ifndef VOL_FORMAL
  // Report how often the checks fired
  int unsigned beats_checked = 0;
  int unsigned chunks_checked = 0;

  always_ff @(posedge clk_i) begin
    if (rst_ni && give) begin
      beats_checked <= beats_checked + 1;
    end
    if (rst_ni && give && beat_last) begin
      chunks_checked <= chunks_checked + 1;
    end
  end

  final $display("%m: %0d beats and %0d chunk ends checked", beats_checked, chunks_checked);
`endif

endmodule

bind vol_llr_pack vol_llr_pack_props u_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .rec_valid_i  (rec_valid_i),
    .rec_ready_o  (rec_ready_o),
    .rec_data     (rec_i.data),
    .rec_count    (rec_i.count),
    .rec_offset   (rec_i.offset),
    .rec_first    (rec_i.first_chunk),
    .rec_last     (rec_i.last_chunk),
    .beat_valid_o (beat_valid_o),
    .beat_ready_i (beat_ready_i),
    .beat_data    (beat_o.data),
    .beat_strb    (beat_o.strb),
    .beat_last    (beat_o.last),
    .spill_valid_q(spill_valid_q),
    .spill_data_q (spill_q.data),
    .spill_strb_q (spill_q.strb),
    .spill_last_q (spill_q.last),
    .cur_data_q   (cur_data_q),
    .cur_strb_q   (cur_strb_q),
    .cur_ptr_q    (cur_ptr_q),
    .in_chunk_q   (in_chunk_q)
);
