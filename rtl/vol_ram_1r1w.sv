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

  // Arrays of up to 4,096 bits stay in flip-flops
`ifdef VOL_RAM_MACROS
  localparam bit UseMacros = Width * Depth > 4096;
`else
  localparam bit UseMacros = 1'b0;
`endif

  // Macro shapes, fakeregfile_<depth>x<width>
  localparam int unsigned Shapes = 3;
  localparam int unsigned ShapeDepth[Shapes] = '{32, 64, 128};
  localparam int unsigned ShapeWidth[Shapes] = '{46, 64, 64};

  // A shape costs its footprint with the 2 um placement halo on every side
  // (0.01 um^2 units). Every instance adds 600 um^2 for its power straps and
  // pin access, so that few, full macros win over many narrow ones.
  localparam int unsigned InstanceCost = 60000;
  localparam int unsigned ShapeCost[Shapes] = '{20966, 39552, 46474};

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

  if (UseMacros) begin : g_macro
    localparam int unsigned Shape = pick_shape();
    localparam int unsigned MacroWidth = ShapeWidth[Shape];
    localparam int unsigned MacroDepth = ShapeDepth[Shape];
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadW = Cols * MacroWidth;

    // Every write covers the whole word, and the padding bits stay unwritten
    localparam logic [PadW-1:0] WriteMask = PadW'({Width{1'b1}});

    logic [MacroAddrW-1:0] macro_waddr;
    logic [MacroAddrW-1:0] macro_raddr;
    logic [RowW-1:0] write_row;
    logic [RowW-1:0] read_row;
    logic [PadW-1:0] wdata_pad;
    logic [Rows-1:0][PadW-1:0] rdata_row;

    assign macro_waddr = MacroAddrW'(waddr_i);
    assign macro_raddr = MacroAddrW'(raddr_i);
    assign write_row = (Rows > 1) ? RowW'(waddr_i >> MacroAddrW) : '0;
    assign read_row = (Rows > 1) ? RowW'(raddr_i >> MacroAddrW) : '0;
    assign wdata_pad = PadW'(wdata_i);

    // Tile the array in width and depth
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic wen;
      logic ren;

      assign wen = we_i && (write_row == RowW'(r));
      assign ren = re_i && (read_row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [MacroWidth-1:0] wd;
        logic [MacroWidth-1:0] wmask;
        logic [MacroWidth-1:0] rd;

        assign wd = wdata_pad[c*MacroWidth+:MacroWidth];
        assign wmask = WriteMask[c*MacroWidth+:MacroWidth];
        assign rdata_row[r][c*MacroWidth+:MacroWidth] = rd;

        if (Shape == 0) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (clk_i),
              .wen_in   (wen),
              .waddr_in (macro_waddr),
              .wdata_in (wd),
              .wmask_in (wmask),
              .rclk     (clk_i),
              .ren_in   (ren),
              .raddr_in (macro_raddr),
              .rdata_out(rd)
          );
        end else if (Shape == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (wen),
              .waddr_in (macro_waddr),
              .wdata_in (wd),
              .wmask_in (wmask),
              .rclk     (clk_i),
              .ren_in   (ren),
              .raddr_in (macro_raddr),
              .rdata_out(rd)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (wen),
              .waddr_in (macro_waddr),
              .wdata_in (wd),
              .wmask_in (wmask),
              .rclk     (clk_i),
              .ren_in   (ren),
              .raddr_in (macro_raddr),
              .rdata_out(rd)
          );
        end
      end
    end

    // Select the row of the last read, the only logic behind the macros
    if (Rows > 1) begin : g_rows
      logic [RowW-1:0] read_row_q;
      logic [2**RowW-1:0][PadW-1:0] rdata_pad;

      always_ff @(posedge clk_i) begin
        if (re_i) begin
          read_row_q <= read_row;
        end
      end

      // Pad the rows to the row range, so that the select never passes
      // their end
      assign rdata_pad = (2 ** RowW * PadW)'(rdata_row);
      assign rdata_o   = Width'(rdata_pad[read_row_q]);
    end else begin : g_one_row
      assign rdata_o = Width'(rdata_row[0]);
    end

  end else begin : g_registers
    logic [Width-1:0] mem[Depth];
    logic [Width-1:0] read_word;

    // Read a depth that is no power of two through zero words up to the
    // address range, so that no read passes the end of the array
    if (Depth == 2 ** AddrW) begin : g_full
      assign read_word = mem[raddr_i];
    end else begin : g_padded
      logic [Width-1:0] word[2**AddrW];

      for (genvar a = 0; a < 2 ** AddrW; a++) begin : g_word
        if (a < Depth) begin : g_stored
          assign word[a] = mem[a];
        end else begin : g_zero
          assign word[a] = '0;
        end
      end

      assign read_word = word[raddr_i];
    end

    // Read data one cycle after the request; a read of the word written in
    // the same cycle returns the old word
    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_o <= read_word;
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
  assert property (@(posedge clk_i) started && we_i |-> 32'(waddr_i) < Depth)
  else $error("vol_ram_1r1w: write address out of range");
  assert property (@(posedge clk_i) started && re_i |-> 32'(raddr_i) < Depth)
  else $error("vol_ram_1r1w: read address out of range");
`endif

endmodule
