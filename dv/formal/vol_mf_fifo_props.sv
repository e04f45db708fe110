// Matched-filter FIFO properties

module vol_mf_fifo_props #(
    parameter int unsigned Depth  = 8,
    parameter int unsigned Width  = 1,
    parameter int unsigned PtrW   = 1,
    parameter int unsigned CountW = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic push_i,
    input logic [Width-1:0] data_i,
    input logic full_o,
    input logic valid_o,
    input logic pop_i,
    input logic [Width-1:0] data_o,
    input logic [CountW-1:0] stored_q,
    input logic read_pending_q,
    input logic head_valid_q
);

  localparam int unsigned Capacity = Depth + 2;
  localparam int unsigned RefW = $clog2(Capacity + 1);

  // Keep a reference queue with its head at index 0
  logic [Capacity-1:0][Width-1:0] ref_q;
  logic [RefW-1:0] ref_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_count_q <= '0;
    end else begin
      ref_count_q <= ref_count_q + RefW'(push_i) - RefW'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Capacity; i++) begin
      if (push_i && 32'(ref_count_q) - 32'(pop_i) == i) begin
        ref_q[i] <= data_i;
      end else if (pop_i && i + 1 < Capacity) begin
        ref_q[i] <= ref_q[i+1];
      end
    end
  end

  // Take the users' rules as given when the FIFO is proved alone, and check them everywhere else
`ifdef VOL_FORMAL_FIFO
  assume_push_has_room :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !push_i || !full_o);
  assume_pop_has_head :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !pop_i || valid_o);
`else
  assert_push_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !push_i || !full_o);
  assert_pop_has_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pop_i || valid_o);
`endif

  // Check that every entry is held exactly once
  assert_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(ref_count_q) == 32'(stored_q) + 32'(read_pending_q) + 32'(head_valid_q))
  else $error("vol_mf_fifo_props: occupancy differs from the pushes and pops");

  // Check the head, which covers loss, duplication and order. Compare with ===,
  // because fields that a mode leaves unused carry x in simulation.
  assert_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_o || data_o === ref_q[0])
  else $error("vol_mf_fifo_props: head is not the oldest entry");

  // Bound the wait for the head, which the RAM read delays by two cycles
  logic [1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (valid_o || ref_count_q == '0) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  assert_head_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q <= 2'd2)
  else $error("vol_mf_fifo_props: head not presented within three cycles");

  // See a full FIFO with the head taken
  cover_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) full_o && valid_o && pop_i);

`ifndef VOL_FORMAL
  // Report how often the checks fired
  int unsigned heads_checked = 0;
  int unsigned full_turns = 0;

  always_ff @(posedge clk_i) begin
    if (rst_ni && pop_i) begin
      heads_checked <= heads_checked + 1;
    end
    if (rst_ni && full_o && valid_o && pop_i) begin
      full_turns <= full_turns + 1;
    end
  end

  final $display("%m: %0d heads checked, %0d pops while full", heads_checked, full_turns);
`endif

endmodule

bind vol_mf_fifo vol_mf_fifo_props #(
    .Depth (Depth),
    .Width (Width),
    .PtrW  (PtrW),
    .CountW(CountW)
) u_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .push_i        (push_i),
    .data_i        (data_i),
    .full_o        (full_o),
    .valid_o       (valid_o),
    .pop_i         (pop_i),
    .data_o        (data_o),
    .stored_q      (stored_q),
    .read_pending_q(read_pending_q),
    .head_valid_q  (head_valid_q)
);
