// DMA register FIFO

module vol_dma_fifo #(
    parameter int unsigned Depth = 2,
    parameter type data_t = logic,
    localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic               clk_i,
    // The reset also gates the assertions, which Verilator takes for a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic               rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic               push_i,
    input  data_t              data_i,
    input  logic               pop_i,
    output data_t              data_o,
    output logic               empty_o,
    output logic               full_o,
    output logic  [CountW-1:0] count_o
);

  data_t mem_q[Depth];
  logic [PtrW-1:0] write_ptr_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [CountW-1:0] count_q;

  // Advance pointers
  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (32'(ptr) == Depth - 1) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push_i) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (pop_i) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      count_q <= count_q + CountW'(push_i) - CountW'(pop_i);
    end
  end

  // Store entries
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      mem_q[write_ptr_q] <= data_i;
    end
  end

  assign data_o  = mem_q[read_ptr_q];
  assign empty_o = count_q == '0;
  assign full_o  = 32'(count_q) == Depth;
  assign count_o = count_q;

`ifndef SYNTHESIS
  // Check overflow and underflow
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o || pop_i)
  else $error("vol_dma_fifo: push into a full FIFO");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> !empty_o)
  else $error("vol_dma_fifo: pop from an empty FIFO");
`endif

endmodule
