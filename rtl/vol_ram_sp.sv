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

  // Arrays of up to 4,096 bits stay in flip-flops
`ifdef VOL_RAM_MACROS
  localparam bit UseMacros = Width * Depth > 4096;
`else
  localparam bit UseMacros = 1'b0;
`endif

  // Macro shapes, fakeram7_<depth>x<width>
  localparam int unsigned Shapes = 5;
  localparam int unsigned ShapeDepth[Shapes] = '{64, 256, 128, 256, 2048};
  localparam int unsigned ShapeWidth[Shapes] = '{256, 256, 64, 32, 39};

  // A shape costs its footprint with the 2 um placement halo on every side
  // (0.01 um^2 units). Every instance adds 600 um^2 for its power straps and
  // pin access, so that few, full macros win over many narrow ones.
  localparam int unsigned InstanceCost = 60000;
  localparam int unsigned ShapeCost[Shapes] = '{189230, 327800, 53043, 56856, 415070};

  function automatic int unsigned pick_shape();
    int unsigned cols;
    int unsigned rows;
    longint unsigned cost;
    longint unsigned best_cost;
    int unsigned best;
    best = 0;
    best_cost = '1;
    for (int unsigned shape = 0; shape < Shapes; shape++) begin
      cols = (Width + ShapeWidth[shape] - 1) / ShapeWidth[shape];
      rows = (Depth + ShapeDepth[shape] - 1) / ShapeDepth[shape];
      cost = 64'(cols) * 64'(rows) * 64'(ShapeCost[shape] + InstanceCost);
      if (cost < best_cost) begin
        best = shape;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  // Read data after a write is unknown in the macro build, because the
  // macros do not define it, so users take read data only after a read
  if (UseMacros) begin : g_macro
    localparam int unsigned Shape = pick_shape();
    localparam int unsigned MacroWidth = ShapeWidth[Shape];
    localparam int unsigned MacroDepth = ShapeDepth[Shape];
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadW = Cols * MacroWidth;

    logic [MacroAddrW-1:0] macro_addr;
    logic [RowW-1:0] row;
    logic [PadW-1:0] wdata_pad;
    logic [Rows-1:0][PadW-1:0] rdata_row;

    assign macro_addr = MacroAddrW'(addr_i);
    assign row = (Rows > 1) ? RowW'(addr_i >> MacroAddrW) : '0;
    assign wdata_pad = PadW'(wdata_i);

    // Tile the array in width and depth
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic ce;

      assign ce = req_i && (row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [MacroWidth-1:0] wd;
        logic [MacroWidth-1:0] rd;

        assign wd = wdata_pad[c*MacroWidth+:MacroWidth];
        assign rdata_row[r][c*MacroWidth+:MacroWidth] = rd;

        if (Shape == 0) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (Shape == 1) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (Shape == 2) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (Shape == 3) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
      end
    end

    // Select the row of the last read, the only logic behind the macros
    if (Rows > 1) begin : g_rows
      logic [RowW-1:0] row_q;
      logic [2**RowW-1:0][PadW-1:0] rdata_pad;

      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) begin
          row_q <= row;
        end
      end

      // Pad the rows to the row range, so that the select never passes
      // their end
      assign rdata_pad = (2 ** RowW * PadW)'(rdata_row);
      assign rdata_o   = Width'(rdata_pad[row_q]);
    end else begin : g_one_row
      assign rdata_o = Width'(rdata_row[0]);
    end

  end else begin : g_registers
    logic [Width-1:0] mem[Depth];
    logic [Width-1:0] read_word;

    // Read a depth that is no power of two through zero words up to the
    // address range, so that no read passes the end of the array
    if (Depth == 2 ** AddrW) begin : g_full
      assign read_word = mem[addr_i];
    end else begin : g_padded
      logic [Width-1:0] word[2**AddrW];

      for (genvar a = 0; a < 2 ** AddrW; a++) begin : g_word
        if (a < Depth) begin : g_stored
          assign word[a] = mem[a];
        end else begin : g_zero
          assign word[a] = '0;
        end
      end

      assign read_word = word[addr_i];
    end

    // Whole-word writes, read data one cycle after the request
    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem[addr_i] <= wdata_i;
        end else begin
          rdata_o <= read_word;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Skip the first two edges, at which the logic in front of the RAM can
  // still hold its random start state, because the wrapper sees no reset
  bit [1:0] edges;
  logic started;

  initial begin
    edges = '0;
  end

  always @(posedge clk_i) begin
    edges <= {edges[0], 1'b1};
  end

  assign started = edges[1];

  // Addresses in range
  assert property (@(posedge clk_i) started && req_i |-> 32'(addr_i) < Depth)
  else $error("vol_ram_sp: address out of range");
`endif

endmodule
