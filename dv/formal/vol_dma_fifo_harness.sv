// DMA FIFO harness

module vol_dma_fifo_harness (
    input logic clk_i,
    input logic rst_ni,
    input logic push_i,
    input logic [2:0] data_i,
    input logic pop_i
);

  logic [2:0] data;
  logic empty;
  logic full;
  logic [2:0] count;

  // Start in reset
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assume property (@(posedge clk_i) !init_q || !rst_ni);

  vol_dma_fifo #(
      .Depth (4),
      .data_t(logic [2:0])
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .data_i (data_i),
      .pop_i  (pop_i),
      .data_o (data),
      .empty_o(empty),
      .full_o (full),
      .count_o(count)
  );

endmodule
