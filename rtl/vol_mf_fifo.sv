// RAM FIFO with registered head

module vol_mf_fifo #(
    parameter int unsigned Depth = 8,
    parameter type data_t = logic
) (
    input  logic  clk_i,
    // The reset also gates the assertions, which Verilator takes for a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic  rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic  push_i,
    input  data_t data_i,
    output logic  full_o,
    output logic  valid_o,
    input  logic  pop_i,
    output data_t data_o
);

  localparam int unsigned Width = $bits(data_t);
  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountW = $clog2(Depth + 1);

  logic [PtrW-1:0] write_ptr_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [CountW-1:0] stored_q;
  logic read_pending_q;
  logic head_valid_q;
  data_t head_q;
  logic [Width-1:0] ram_rdata;
  logic read_en;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (32'(ptr) == Depth - 1) ? '0 : ptr + 1'b1;
  endfunction

  // Read the RAM when the head register will be free
  assign read_en = (stored_q != '0) && !read_pending_q && (!head_valid_q || pop_i);

  vol_ram_1r1w #(
      .Width(Width),
      .Depth(Depth)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (push_i),
      .waddr_i(write_ptr_q),
      .wdata_i(data_i),
      .re_i   (read_en),
      .raddr_i(read_ptr_q),
      .rdata_o(ram_rdata)
  );

  // Track pointers and occupancy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q    <= '0;
      read_ptr_q     <= '0;
      stored_q       <= '0;
      read_pending_q <= 1'b0;
      head_valid_q   <= 1'b0;
    end else begin
      if (push_i) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (read_en) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      stored_q <= stored_q + CountW'(push_i) - CountW'(read_en);
      read_pending_q <= read_en;
      if (read_pending_q) begin
        head_valid_q <= 1'b1;
      end else if (pop_i) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  // Load the head register straight from the RAM output
  always_ff @(posedge clk_i) begin
    if (read_pending_q) begin
      head_q <= data_t'(ram_rdata);
    end
  end

  assign full_o  = (32'(stored_q) == Depth);
  assign valid_o = head_valid_q;
  assign data_o  = head_q;

`ifndef SYNTHESIS
  // Never overflow or underflow
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o)
  else $error("vol_mf_fifo: push while full");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_q)
  else $error("vol_mf_fifo: pop while empty");

  // Head must be free when a read lands
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_pending_q |-> !head_valid_q || pop_i)
  else $error("vol_mf_fifo: head overwritten");
`endif

endmodule
