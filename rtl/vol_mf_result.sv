// Result store of the matched-filter unit

module vol_mf_result
  import vol_pkg::*;
#(
    parameter  int unsigned Slots = MfSlots,
    localparam int unsigned SlotW = $clog2(Slots)
) (
    input logic clk_i,
    // The reset also gates the assertions, which Verilator takes for a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic row_valid_i,
    input logic [SlotW-1:0] row_slot_i,
    input logic [OrderW-1:0] row_order_i,
    input vol_order_sol_t row_i,
    input logic join_valid_i,
    input logic [SlotW-1:0] join_slot_i,
    input logic [OrderW-1:0] join_order_i,
    input logic join_last_i,
    input logic join_linear_i,
    input logic [MetricW-1:0] quad_i,
    input logic [MaxLayers-1:0][1:0][ShatW-1:0] xlin_i,
    input logic [MaxLayers-1:0][LinWeightW-1:0] weight_i,
    output logic valid_o,
    input logic pop_i,
    output vol_order_sol_t [MaxOrders-1:0] sol_o,
    output logic [MaxOrders-1:0][MetricW-1:0] quad_o,
    output logic [MaxLayers-1:0][1:0][ShatW-1:0] xlin_o,
    output logic [MaxLayers-1:0][LinWeightW-1:0] weight_o
);

  localparam int unsigned Rows = Slots * MaxOrders;
  localparam int unsigned CountW = $clog2(Slots + 1);
  localparam int unsigned SlotRange = 2 ** SlotW;

  typedef struct packed {
    logic [MaxLayers-1:0][1:0][ShatW-1:0] xlin;
    logic [MaxLayers-1:0][LinWeightW-1:0] weight;
  } lin_t;

  function automatic logic [SlotW-1:0] next_slot(logic [SlotW-1:0] slot);
    return (32'(slot) == Slots - 1) ? '0 : slot + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Completed REs
  // ---------------------------------------------------------------------------

  logic [Slots-1:0][OrderW-1:0] last_order_q;
  logic [Slots-1:0] linear_q;
  logic [SlotRange-1:0][OrderW-1:0] last_order_rd;
  logic [SlotRange-1:0] linear_rd;
  logic [CountW-1:0] done_q;
  logic done;
  logic start;

  assign done = join_valid_i && join_last_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else begin
      done_q <= done_q + CountW'(done) - CountW'(start);
    end
  end

  // Note the ordering count of each completed RE
  always_ff @(posedge clk_i) begin
    if (done) begin
      last_order_q[join_slot_i] <= join_order_i;
      linear_q[join_slot_i] <= join_linear_i;
    end
  end

  // Read the flags through views padded to the range of a slot index. Slot
  // indices stay below Slots, so the zero padding is never read.
  assign last_order_rd = $bits(last_order_rd)'(last_order_q);
  assign linear_rd = $bits(linear_rd)'(linear_q);

  // ---------------------------------------------------------------------------
  // Stores
  // ---------------------------------------------------------------------------

  logic read_en;
  logic [OrderW-1:0] read_order;
  logic [SlotW-1:0] read_slot_q;
  vol_order_sol_t row_rdata;
  logic [MetricW-1:0] quad_rdata;
  lin_t lin_wdata;
  lin_t lin_rdata;

  assign lin_wdata.xlin   = xlin_i;
  assign lin_wdata.weight = weight_i;

  // Write each ordering's row at its label stage
  vol_ram_1r1w #(
      .Width($bits(vol_order_sol_t)),
      .Depth(Rows)
  ) u_row_ram (
      .clk_i  (clk_i),
      .we_i   (row_valid_i),
      .waddr_i({row_slot_i, row_order_i}),
      .wdata_i(row_i),
      .re_i   (read_en),
      .raddr_i({read_slot_q, read_order}),
      .rdata_o(row_rdata)
  );

  // Write the threshold part and the linear estimate at the join
  vol_ram_1r1w #(
      .Width(MetricW),
      .Depth(Rows)
  ) u_quad_ram (
      .clk_i  (clk_i),
      .we_i   (join_valid_i),
      .waddr_i({join_slot_i, join_order_i}),
      .wdata_i(quad_i),
      .re_i   (read_en),
      .raddr_i({read_slot_q, read_order}),
      .rdata_o(quad_rdata)
  );

  vol_ram_1r1w #(
      .Width($bits(lin_t)),
      .Depth(Slots)
  ) u_lin_ram (
      .clk_i  (clk_i),
      .we_i   (join_valid_i && join_linear_i),
      .waddr_i(join_slot_i),
      .wdata_i(lin_wdata),
      .re_i   (start),
      .raddr_i(read_slot_q),
      .rdata_o(lin_rdata)
  );

  // ---------------------------------------------------------------------------
  // Head: one row per cycle into the section of its ordering
  // ---------------------------------------------------------------------------

  logic filling_q;
  logic more_q;
  logic [OrderW-1:0] read_order_q;
  logic [OrderW-1:0] seq_last_q;
  logic read_final;
  logic [MaxOrders-1:0] land_q;
  logic land_final_q;
  logic head_valid_q;
  logic [OrderW-1:0] head_last_q;
  logic head_linear_q;
  vol_order_sol_t [MaxOrders-1:0] head_sol_q;
  logic [MaxOrders-1:0][MetricW-1:0] head_quad_q;
  lin_t head_lin_q;

  // Start an RE when the head is free or leaves in this cycle
  assign start = (done_q != '0) && !filling_q && (!head_valid_q || pop_i);
  assign read_en = start || (filling_q && more_q);
  assign read_order = start ? '0 : read_order_q;
  assign read_final = start ? (last_order_rd[read_slot_q] == '0) : (read_order_q == seq_last_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filling_q <= 1'b0;
      more_q <= 1'b0;
      read_order_q <= '0;
      read_slot_q <= '0;
      land_q <= '0;
      land_final_q <= 1'b0;
      head_valid_q <= 1'b0;
    end else begin
      if (start) begin
        filling_q <= 1'b1;
        more_q <= !read_final;
        read_order_q <= OrderW'(1);
      end else if (read_en) begin
        more_q <= !read_final;
        read_order_q <= read_order_q + 1'b1;
      end
      if (read_en && read_final) begin
        read_slot_q <= next_slot(read_slot_q);
      end
      for (int k = 0; k < MaxOrders; k++) begin
        land_q[k] <= read_en && (read_order == OrderW'(k));
      end
      land_final_q <= read_en && read_final;
      if (land_final_q) begin
        filling_q <= 1'b0;
        head_valid_q <= 1'b1;
      end else if (pop_i) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      seq_last_q <= last_order_rd[read_slot_q];
      head_last_q <= last_order_rd[read_slot_q];
      head_linear_q <= linear_rd[read_slot_q];
    end
  end

  // Load each section straight from the store outputs
  for (genvar k = 0; k < MaxOrders; k++) begin : g_head
    always_ff @(posedge clk_i) begin
      if (land_q[k]) begin
        head_sol_q[k]  <= row_rdata;
        head_quad_q[k] <= quad_rdata;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (land_q[0]) begin
      head_lin_q <= lin_rdata;
    end
  end

  // Clear the orderings the RE does not have
  always_comb begin
    for (int k = 0; k < MaxOrders; k++) begin
      sol_o[k]  = (OrderW'(k) <= head_last_q) ? head_sol_q[k] : '0;
      quad_o[k] = (OrderW'(k) <= head_last_q) ? head_quad_q[k] : '0;
    end
    xlin_o   = head_linear_q ? head_lin_q.xlin : '0;
    weight_o = head_linear_q ? head_lin_q.weight : '0;
  end

  assign valid_o = head_valid_q;

`ifndef SYNTHESIS
  // Never more completed REs than slots, and no pop while empty
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(done_q) <= Slots)
  else $error("vol_mf_result: completion count overrun");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_q)
  else $error("vol_mf_result: pop while empty");

  // The head is never reloaded while it holds an RE
  assert property (@(posedge clk_i) disable iff (!rst_ni) |land_q |-> !head_valid_q)
  else $error("vol_mf_result: head overwritten");

  // Slots in range, and one ordering per linear RE
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_valid_i |-> 32'(row_slot_i) < Slots)
  else $error("vol_mf_result: row slot out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) join_valid_i && join_linear_i |->
                   join_order_i == '0 && join_last_i)
  else $error("vol_mf_result: linear RE with a later ordering");
`endif

endmodule
