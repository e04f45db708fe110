// Matched-filter FIFO harness

module vol_mf_fifo_harness (
    input logic clk_i,
    input logic rst_ni,
    input logic push_i,
    input logic [2:0] data_i,
    input logic pop_i
);

  logic [2:0] data;
  logic full;
  logic valid;

  // Start in reset
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assume property (@(posedge clk_i) !init_q || !rst_ni);

  vol_mf_fifo #(
      .Depth (4),
      .data_t(logic [2:0])
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .data_i (data_i),
      .full_o (full),
      .valid_o(valid),
      .pop_i  (pop_i),
      .data_o (data)
  );

endmodule
