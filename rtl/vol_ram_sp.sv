// Single-port RAM

module vol_ram_sp #(
    parameter  int unsigned Width = 32,
    parameter  int unsigned Depth = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  // Whole-word writes only, read data one cycle after the request
  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        mem[addr_i] <= wdata_i;
      end else begin
        rdata_o <= mem[addr_i];
      end
    end
  end

`ifndef SYNTHESIS
  // Addresses in range
  assert property (@(posedge clk_i) req_i |-> 32'(addr_i) < Depth)
  else $error("vol_ram_sp: address out of range");
`endif

endmodule
