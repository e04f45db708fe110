// Step issue of the factor ring

module vol_chol_issue
  import vol_pkg::*;
#(
    parameter  int unsigned SlotW  = 4,
    localparam int unsigned StepW  = 4,
    localparam int unsigned MatW   = GW + 1,
    localparam int unsigned NumOff = 6,
    localparam int unsigned NumCol = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic issue_i,
    input logic [SlotW-1:0] slot_i,
    input logic [2:0] nt_i,
    input logic [StepW-1:0] step_i,
    input logic [GW-1:0] load_i,
    input logic [MaxLayers-1:0][GW-1:0] gram_diag_i,
    input logic [NumOff-1:0][1:0][GW-1:0] gram_off_i,
    input logic signed [NumCol-1:0][MatW-1:0] back_diag_i,
    input logic signed [NumCol-1:0][1:0][MatW-1:0] back_off_i,
    output logic reload_o,
    output logic signed [NumCol-1:0][MatW-1:0] block_diag_o,
    output logic signed [NumCol-1:0][1:0][MatW-1:0] block_off_o,
    output logic pivot_valid_o,
    output logic [SlotW-1:0] pivot_slot_o,
    output logic [LayerW-1:0] pivot_t_o,
    output logic [LayerW-1:0] pivot_row_o,
    output logic signed [MatW-1:0] pivot_o,
    output logic signed [NumCol-1:0][1:0][MatW-1:0] pivot_col_o,
    output logic [GW-1:0] pivot_load_o
);

  // Gram matrix as it arrives, upper triangle (g01 g02 g03 g12 g13 g23)
  typedef struct packed {
    logic [MaxLayers-1:0][GW-1:0]   diag;
    logic [NumOff-1:0][1:0][GW-1:0] off;
  } gram_t;

  // Working matrix, lower triangle in depth order (l21 l31 l32 l41 l42 l43)
  typedef struct packed {
    logic signed [MaxLayers-1:0][MatW-1:0]   diag;
    logic signed [NumOff-1:0][1:0][MatW-1:0] off;
  } mat_t;

  typedef struct packed {
    logic [LayerW-1:0] t;
    logic [LayerW-1:0] row;
    logic reload;
  } step_t;

  // ---------------------------------------------------------------------------
  // Orderings and step lists
  // ---------------------------------------------------------------------------

  // Shared prefix rows are skipped, the orderings that own them supply them
  function automatic step_t step_info(logic [2:0] nt, logic [StepW-1:0] index);
    localparam step_t Nt3Steps[8] = '{5'h05, 5'h02, 5'h00, 5'h0D, 5'h0A, 5'h15, 5'h12, 5'h10};
    // Twelve steps at NT 4, padded with zeros to the range of the step index
    localparam step_t Nt4Steps[16] = '{
        5'h07,
        5'h04,
        5'h02,
        5'h00,
        5'h0F,
        5'h0C,
        5'h17,
        5'h14,
        5'h12,
        5'h10,
        5'h1F,
        5'h1C,
        5'h00,
        5'h00,
        5'h00,
        5'h00
    };
    step_t info;
    if (nt == 3'd1) begin
      info.t = '0;
      info.row = LayerW'(nt - 3'd1 - 3'(index));
      info.reload = (index == '0);
      return info;
    end
    unique case (nt)
      3'd3: info = Nt3Steps[index[2:0]];
      3'd4: info = Nt4Steps[index];
      default: info = {1'b0, index[1], 1'b0, ~index[0], ~index[0]};
    endcase
    return info;
  endfunction

  // Layer searched at each depth of an ordering
  function automatic logic [MaxLayers-1:0][LayerW-1:0] order_layers(logic [2:0] nt,
                                                                    logic [LayerW-1:0] t);
    logic [MaxLayers-1:0][LayerW-1:0] layers;
    layers = {2'd3, 2'd2, 2'd1, 2'd0};
    if (nt == 3'd1) begin
      return layers;
    end
    unique case (nt)
      3'd2: if (t == 2'd1) layers = {2'd3, 2'd2, 2'd0, 2'd1};
      3'd3:
      unique case (t)
        2'd1: layers = {2'd3, 2'd1, 2'd2, 2'd0};
        2'd2: layers = {2'd3, 2'd0, 2'd2, 2'd1};
        default: ;
      endcase
      default:
      unique case (t)
        2'd1: layers = {2'd2, 2'd3, 2'd1, 2'd0};
        2'd2: layers = {2'd1, 2'd0, 2'd3, 2'd2};
        2'd3: layers = {2'd0, 2'd1, 2'd3, 2'd2};
        default: ;
      endcase
    endcase
    return layers;
  endfunction

  // Index of g_kl, k < l, in the Gram record
  function automatic logic [2:0] upper_index(logic [LayerW-1:0] k, logic [LayerW-1:0] l);
    unique case ({
      k, l
    })
      4'b0001: return 3'd0;
      4'b0010: return 3'd1;
      4'b0011: return 3'd2;
      4'b0110: return 3'd3;
      4'b0111: return 3'd4;
      default: return 3'd5;
    endcase
  endfunction

  // Index of entry (row, col), row > col, in the lower triangle
  function automatic logic [2:0] lower_index(int row, int col);
    return 3'((row * (row - 1)) / 2 + col);
  endfunction

  // Permute the Gram matrix into depth order
  function automatic mat_t permute(mat_t gram, logic [MaxLayers-1:0][LayerW-1:0] layers);
    mat_t work;
    for (int row = 0; row < MaxLayers; row++) begin
      work.diag[row] = gram.diag[layers[row]];
      for (int col = 0; col < row; col++) begin
        logic [LayerW-1:0] row_layer;
        logic [LayerW-1:0] col_layer;
        row_layer = layers[row];
        col_layer = layers[col];
        if (row_layer < col_layer) begin
          work.off[lower_index(row, col)] = gram.off[upper_index(row_layer, col_layer)];
        end else begin
          work.off[lower_index(row, col)][0] = gram.off[upper_index(col_layer, row_layer)][0];
          work.off[lower_index(row, col)][1] = -gram.off[upper_index(col_layer, row_layer)][1];
        end
      end
    end
    return work;
  endfunction

  function automatic mat_t widen(gram_t gram);
    mat_t wide;
    for (int k = 0; k < MaxLayers; k++) begin
      wide.diag[k] = MatW'($signed(gram.diag[k]));
    end
    for (int index = 0; index < NumOff; index++) begin
      for (int part = 0; part < 2; part++) begin
        wide.off[index][part] = MatW'($signed(gram.off[index][part]));
      end
    end
    return wide;
  endfunction

  // ---------------------------------------------------------------------------
  // Working block of the step
  // ---------------------------------------------------------------------------

  gram_t gram;
  step_t info;
  mat_t  work_src;

  assign gram.diag = gram_diag_i;
  assign gram.off  = gram_off_i;

  // A step after the first of an ordering takes the block that the previous
  // step of the slot wrote back two cycles ago
  always_comb begin
    info = step_info(nt_i, step_i);
    work_src = permute(widen(gram), order_layers(nt_i, info.t));
    if (!info.reload) begin
      work_src = '0;
      for (int k = 0; k < NumCol; k++) begin
        work_src.diag[k] = back_diag_i[k];
        work_src.off[k]  = back_off_i[k];
      end
    end
    for (int k = 0; k < NumCol; k++) begin
      block_diag_o[k] = work_src.diag[k];
      block_off_o[k]  = work_src.off[k];
    end
  end

  assign reload_o = info.reload;

  // ---------------------------------------------------------------------------
  // Stage 1: pivot and column of the step
  // ---------------------------------------------------------------------------

  logic s1_valid_q;
  logic [SlotW-1:0] s1_slot_q;
  logic [LayerW-1:0] s1_t_q;
  logic [LayerW-1:0] s1_row_q;
  logic signed [MatW-1:0] s1_pivot_q;
  logic signed [NumCol-1:0][1:0][MatW-1:0] s1_col_q;
  logic [GW-1:0] s1_load_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      s1_slot_q  <= slot_i;
      s1_t_q     <= info.t;
      s1_row_q   <= info.row;
      s1_load_q  <= load_i;
      s1_pivot_q <= work_src.diag[info.row];
      for (int col = 0; col < NumCol; col++) begin
        s1_col_q[col] <= '0;
        for (int row = 1; row < MaxLayers; row++) begin
          if (col < row && info.row == LayerW'(row)) begin
            s1_col_q[col] <= work_src.off[lower_index(row, col)];
          end
        end
      end
    end
  end

  assign pivot_valid_o = s1_valid_q;
  assign pivot_slot_o  = s1_slot_q;
  assign pivot_t_o     = s1_t_q;
  assign pivot_row_o   = s1_row_q;
  assign pivot_o       = s1_pivot_q;
  assign pivot_col_o   = s1_col_q;
  assign pivot_load_o  = s1_load_q;

`ifndef SYNTHESIS
  // Every step of a listed ordering names a row of the working matrix
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> 3'(info.row) < nt_i)
  else $error("vol_chol_issue: step row outside the layer count");
`endif

endmodule
