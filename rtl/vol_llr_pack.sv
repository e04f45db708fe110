// LLR packing into write beats

module vol_llr_pack
  import vol_pkg::*;
#(
    // The sizes of this stage do not depend on the configuration
    // verilator lint_off UNUSEDPARAM
    parameter vol_cfg_t Cfg = VolCfgDefault,
    // verilator lint_on UNUSEDPARAM
    parameter type rec_t = logic,
    parameter type beat_t = vol_wr_beat_t
) (
    input  logic  clk_i,
    // The reset also gates the assertions, which Verilator takes for a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic  rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic  rec_valid_i,
    output logic  rec_ready_o,
    input  rec_t  rec_i,
    output logic  beat_valid_o,
    input  logic  beat_ready_i,
    output beat_t beat_o
);

  localparam int unsigned WindowBytes = 2 * BeatBytes;
  localparam int unsigned EndW = $clog2(WindowBytes);

  logic [BeatBytes-1:0][7:0] cur_data_q;
  logic [StrbW-1:0] cur_strb_q;
  logic [4:0] cur_ptr_q;
  logic in_chunk_q;
  logic out_valid_q;
  beat_t out_q;
  logic spill_valid_q;
  beat_t spill_q;
  logic out_free;
  logic take;

  // Merge the RE bytes into the current beat and the next one
  logic [WindowBytes-1:0][7:0] window;
  logic [WindowBytes-1:0] window_strb;
  logic [4:0] base_ptr;
  logic [EndW-1:0] end_ptr;
  logic [BeatBytes-1:0][7:0] low_data;
  logic [StrbW-1:0] low_strb;

  assign base_ptr = rec_i.first_chunk ? rec_i.offset : cur_ptr_q;
  assign end_ptr  = EndW'(base_ptr) + EndW'(rec_i.count);

  // Clear the bytes past the RE's count, which the assembly leaves undefined
  logic [BeatBytes-1:0][7:0] rec_data;

  always_comb begin
    for (int unsigned b = 0; b < BeatBytes; b++) begin
      rec_data[b] = (b < 32'(rec_i.count)) ? rec_i.data[b] : 8'h00;
    end
  end

  always_comb begin
    window = (8 * WindowBytes)'(rec_data) << (8 * base_ptr);
    window_strb = ((WindowBytes'(1) << rec_i.count) - WindowBytes'(1)) << base_ptr;
    low_data = window[BeatBytes-1:0];
    low_strb = window_strb[BeatBytes-1:0];
    if (!rec_i.first_chunk) begin
      low_data = low_data | cur_data_q;
      low_strb = low_strb | cur_strb_q;
    end
  end

  // Take a record when the output register is free and no spill waits
  assign out_free = !out_valid_q || beat_ready_i;
  assign take = rec_valid_i && out_free && !spill_valid_q;
  assign rec_ready_o = take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q   <= 1'b0;
      spill_valid_q <= 1'b0;
      in_chunk_q    <= 1'b0;
      cur_ptr_q     <= '0;
    end else begin
      if (out_free) begin
        out_valid_q <= spill_valid_q || (take && (end_ptr >= EndW'(BeatBytes) || rec_i.last_chunk));
      end
      if (out_free && spill_valid_q) begin
        spill_valid_q <= 1'b0;
      end else if (take) begin
        spill_valid_q <= rec_i.last_chunk && end_ptr > EndW'(BeatBytes);
      end
      if (take) begin
        in_chunk_q <= !rec_i.last_chunk;
        cur_ptr_q  <= 5'(end_ptr);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free && spill_valid_q) begin
      out_q <= spill_q;
    end else if (take) begin
      out_q.data <= low_data;
      out_q.strb <= low_strb;
      out_q.last <= rec_i.last_chunk && end_ptr <= EndW'(BeatBytes);
    end
    if (take) begin
      spill_q.data <= window[WindowBytes-1:BeatBytes];
      spill_q.strb <= window_strb[WindowBytes-1:BeatBytes];
      spill_q.last <= 1'b1;
      if (end_ptr >= EndW'(BeatBytes)) begin
        cur_data_q <= window[WindowBytes-1:BeatBytes];
        cur_strb_q <= window_strb[WindowBytes-1:BeatBytes];
      end else begin
        cur_data_q <= low_data;
        cur_strb_q <= low_strb;
      end
    end
  end

  assign beat_valid_o = out_valid_q;
  assign beat_o = out_q;

`ifndef SYNTHESIS
  // Chunks open and close in turn
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> rec_i.first_chunk == !in_chunk_q)
  else $error("vol_llr_pack: chunk boundary out of order");

  // An RE lands where the last one ended
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   take && !rec_i.first_chunk |-> rec_i.offset == cur_ptr_q)
  else $error("vol_llr_pack: RE not aligned to its byte offset");

  // Between one and 32 bytes per RE
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   take |-> rec_i.count != '0 && 32'(rec_i.count) <= BeatBytes)
  else $error("vol_llr_pack: RE byte count out of range");

  // Strobes contiguous, inner beats full
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_valid_o |-> beat_o.strb != '0 &&
                   ((beat_o.strb + (beat_o.strb & (~beat_o.strb + 1'b1))) & beat_o.strb) == '0)
  else $error("vol_llr_pack: strobes not contiguous");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_valid_o && !beat_o.last |-> beat_o.strb[StrbW-1])
  else $error("vol_llr_pack: beat ends early inside a chunk");

  // Output held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(
      beat_o
  ))
  else $error("vol_llr_pack: beat changed before it was taken");
`endif

endmodule
