// Register file with one read and one write port

module vol_ram_1r1w #(
    parameter  int unsigned Width = 32,
    parameter  int unsigned Depth = 16,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  // Read data one cycle after the request; a read of the word written in the
  // same cycle returns the old word
  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem[waddr_i] <= wdata_i;
    end
    if (re_i) begin
      rdata_o <= mem[raddr_i];
    end
  end

`ifndef SYNTHESIS
  // Addresses in range
  assert property (@(posedge clk_i) we_i |-> 32'(waddr_i) < Depth)
  else $error("vol_ram_1r1w: write address out of range");
  assert property (@(posedge clk_i) re_i |-> 32'(raddr_i) < Depth)
  else $error("vol_ram_1r1w: read address out of range");
`endif

endmodule
