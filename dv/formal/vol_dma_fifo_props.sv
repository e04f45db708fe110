// DMA FIFO properties

module vol_dma_fifo_props #(
    parameter int unsigned Depth  = 2,
    parameter int unsigned Width  = 1,
    parameter int unsigned PtrW   = 1,
    parameter int unsigned CountW = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic push_i,
    input logic [Width-1:0] data_i,
    input logic pop_i,
    input logic [Width-1:0] data_o,
    input logic empty_o,
    input logic full_o,
    input logic [CountW-1:0] count_o,
    input logic [Width-1:0] mem_q[Depth],
    input logic [PtrW-1:0] write_ptr_q,
    input logic [PtrW-1:0] read_ptr_q
);

  // Keep a reference queue with its head at index 0
  logic [Depth-1:0][Width-1:0] ref_q;
  logic [CountW-1:0] ref_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_count_q <= '0;
    end else begin
      ref_count_q <= ref_count_q + CountW'(push_i) - CountW'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Depth; i++) begin
      if (push_i && 32'(ref_count_q) - 32'(pop_i) == i) begin
        ref_q[i] <= data_i;
      end else if (pop_i && i + 1 < Depth) begin
        ref_q[i] <= ref_q[i+1];
      end
    end
  end

  // Take the users' rules as given when the FIFO is proved alone, and check them everywhere else
`ifdef VOL_FORMAL_FIFO
  assume_push_has_room :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !push_i || !full_o || pop_i);
  assume_pop_has_entry :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !pop_i || !empty_o);
`else
  // A full FIFO takes a push only together with a pop. Only the head FIFO of the write path
  // does that, so the other users keep the stricter rule in their own push conditions.
  assert_push_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !push_i || !full_o || pop_i);
  assert_pop_has_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pop_i || !empty_o);
`endif

  // Check occupancy against the reference
  assert_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   count_o == ref_count_q && 32'(count_o) <= Depth)
  else $error("vol_dma_fifo_props: occupancy differs from the pushes and pops");

  // Check the head, which covers loss, duplication and order. Compare with ===,
  // because fields that a mode leaves unused carry x in simulation.
  assert_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) empty_o || data_o === ref_q[0])
  else $error("vol_dma_fifo_props: head is not the oldest entry");

  // Tie the storage to the reference, for the induction
  logic store_match;

  always_comb begin
    store_match = (32'(write_ptr_q) == (32'(read_ptr_q) + 32'(ref_count_q)) % Depth);
    for (int i = 0; i < Depth; i++) begin
      if (i < 32'(ref_count_q) && mem_q[(32'(read_ptr_q)+i)%Depth] != ref_q[i]) begin
        store_match = 1'b0;
      end
    end
  end

  assert_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_match)
  else $error("vol_dma_fifo_props: storage differs from the reference");

  // See the FIFO fill and drain at once, which only the FIFO proof allows
`ifdef VOL_FORMAL_FIFO
  cover_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) full_o && push_i && pop_i);
`endif

`ifndef VOL_FORMAL
  // Report how often the checks fired
  int unsigned heads_checked = 0;

  always_ff @(posedge clk_i) begin
    if (rst_ni && pop_i) begin
      heads_checked <= heads_checked + 1;
    end
  end

  final $display("%m: %0d heads checked", heads_checked);
`endif

endmodule

bind vol_dma_fifo vol_dma_fifo_props #(
    .Depth (Depth),
    .Width ($bits(data_t)),
    .PtrW  (PtrW),
    .CountW(CountW)
) u_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (push_i),
    .data_i     (data_i),
    .pop_i      (pop_i),
    .data_o     (data_o),
    .empty_o    (empty_o),
    .full_o     (full_o),
    .count_o    (count_o),
    .mem_q      (mem_q),
    .write_ptr_q(write_ptr_q),
    .read_ptr_q (read_ptr_q)
);
