// Whitening of channel columns and sample vectors

module vol_ingest_apply
  import vol_pkg::*;
#(
    parameter int unsigned Cols = 1,
    parameter int unsigned Lanes = 1,
    parameter type tag_t = logic
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 in_valid_i,
    output logic                                                 in_ready_o,
    input  vol_whiten_t                                          coef_i,
    input  logic        [MaxAnt-1:0][Cols-1:0][1:0][SampleW-1:0] x_i,
    input  logic        [       2:0]                             cols_i,
    input  tag_t                                                 tag_i,
    output logic                                                 out_valid_o,
    input  logic                                                 out_ready_i,
    output logic        [MaxAnt-1:0][Cols-1:0][1:0][WhitenW-1:0] x_o,
    output tag_t                                                 tag_o
);

  localparam int unsigned Depth = 4;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned StepW = $clog2(MaxAnt * Cols + 1);
  localparam int unsigned ColW = (Cols > 1) ? $clog2(Cols) : 1;
  localparam int unsigned MulProdW = WhitenCoefW + SampleW;
  localparam int unsigned TermW = MulProdW + 1;
  localparam int unsigned SumW = MulProdW + 3;
  localparam int unsigned Latency = 5;

  typedef logic [MaxAnt-1:0][Cols-1:0][1:0][WhitenW-1:0] out_t;

  // Entry e of an item is row e mod 4 of column e / 4. A single column takes
  // no index bits, because its entries are 0 to 3.
  function automatic logic [ColW-1:0] entry_col(logic [StepW-1:0] entry);
    return (Cols > 1) ? ColW'(entry >> 2) : '0;
  endfunction

  function automatic logic signed [WhitenW-1:0] round_sat(logic signed [SumW-1:0] value);
    logic signed [SumW-1:0] rounded;
    logic signed [SumW-1:0] limit;
    rounded = (value + SumW'(1 << (WhitenFrac - 1))) >>> WhitenFrac;
    limit   = SumW'((1 << (WhitenW - 1)) - 1);
    if (rounded > limit) begin
      return {1'b0, {(WhitenW - 1) {1'b1}}};
    end else if (rounded < -limit - 1) begin
      return {1'b1, {(WhitenW - 1) {1'b0}}};
    end
    return WhitenW'(rounded);
  endfunction

  // ---------------------------------------------------------------------------
  // Item under work, one step per cycle
  // ---------------------------------------------------------------------------

  logic busy_q;
  logic [StepW-1:0] step_q;
  logic [StepW-1:0] steps_q;
  logic [2:0] cols_q;
  vol_whiten_t coef_q;
  logic [MaxAnt-1:0][Cols-1:0][1:0][SampleW-1:0] x_q;
  logic [PtrW-1:0] slot_q;
  logic [PtrW:0] used_q;
  logic [PtrW-1:0] alloc_q;
  logic in_fire;
  logic out_fire;
  logic step_last;

  assign step_last = busy_q && (step_q == steps_q - 1'b1);
  assign in_ready_o = (!busy_q || step_last) && (used_q < (PtrW + 1)'(Depth));
  assign in_fire = in_valid_i && in_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      step_q  <= '0;
      steps_q <= '0;
      alloc_q <= '0;
      used_q  <= '0;
    end else begin
      if (in_fire) begin
        busy_q  <= 1'b1;
        step_q  <= '0;
        steps_q <= StepW'((MaxAnt * 32'(cols_i) + Lanes - 1) / Lanes);
        alloc_q <= alloc_q + 1'b1;
      end else if (step_last) begin
        busy_q <= 1'b0;
      end else if (busy_q) begin
        step_q <= step_q + 1'b1;
      end
      used_q <= used_q + (PtrW + 1)'(in_fire) - (PtrW + 1)'(out_fire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_fire) begin
      coef_q <= coef_i;
      x_q <= x_i;
      cols_q <= cols_i;
      slot_q <= alloc_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Lanes: one output entry each per step
  // ---------------------------------------------------------------------------

  logic [Latency-1:0] pipe_valid_q;
  logic [Latency-1:0] pipe_last_q;
  logic [Latency-1:0][PtrW-1:0] pipe_slot_q;
  logic [Latency-1:0][Lanes-1:0][StepW-1:0] pipe_entry_q;
  logic [Lanes-1:0] lane_active;
  logic [Lanes-1:0][StepW-1:0] lane_entry;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_entry[lane]  = StepW'(step_q * StepW'(Lanes) + StepW'(lane));
      lane_active[lane] = busy_q && (32'(entry_col(lane_entry[lane])) < 32'(cols_q));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[Latency-2:0], busy_q};
    end
  end

  always_ff @(posedge clk_i) begin
    pipe_last_q  <= {pipe_last_q[Latency-2:0], step_last};
    pipe_slot_q  <= {pipe_slot_q[Latency-2:0], slot_q};
    pipe_entry_q <= {pipe_entry_q[Latency-2:0], lane_entry};
  end

  logic signed [Lanes-1:0][WhitenW-1:0] result_i;
  logic signed [Lanes-1:0][WhitenW-1:0] result_q;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    logic signed [MaxAnt-1:0][1:0][WhitenCoefW-1:0] coef_op_q;
    logic signed [MaxAnt-1:0][1:0][SampleW-1:0] x_op_q;
    logic signed [MaxAnt-1:0][3:0][MulProdW-1:0] prod;
    logic signed [MaxAnt-1:0][1:0][TermW-1:0] term_q;
    logic signed [1:0][SumW-1:0] sum_q;

    // Select row r of W and column l of x, with W(r,s) = 0 for s > r
    always_ff @(posedge clk_i) begin
      logic [1:0] row;
      logic [ColW-1:0] col;
      row = lane_entry[lane][1:0];
      col = entry_col(lane_entry[lane]);
      for (int s = 0; s < MaxAnt; s++) begin
        coef_op_q[s] <= '0;
        for (int r = s; r < MaxAnt; r++) begin
          if (lane_active[lane] && r == int'(row)) begin
            coef_op_q[s] <= coef_q[(r*(r+1))/2+s];
          end
        end
        x_op_q[s] <= x_q[s][col];
      end
    end

    for (genvar s = 0; s < MaxAnt; s++) begin : g_term
      vol_ingest_mul #(
          .AW(WhitenCoefW),
          .BW(SampleW)
      ) u_ii (
          .clk_i(clk_i),
          .a_i  (coef_op_q[s][0]),
          .b_i  (x_op_q[s][0]),
          .p_o  (prod[s][0])
      );

      vol_ingest_mul #(
          .AW(WhitenCoefW),
          .BW(SampleW)
      ) u_qq (
          .clk_i(clk_i),
          .a_i  (coef_op_q[s][1]),
          .b_i  (x_op_q[s][1]),
          .p_o  (prod[s][1])
      );

      vol_ingest_mul #(
          .AW(WhitenCoefW),
          .BW(SampleW)
      ) u_iq (
          .clk_i(clk_i),
          .a_i  (coef_op_q[s][0]),
          .b_i  (x_op_q[s][1]),
          .p_o  (prod[s][2])
      );

      vol_ingest_mul #(
          .AW(WhitenCoefW),
          .BW(SampleW)
      ) u_qi (
          .clk_i(clk_i),
          .a_i  (coef_op_q[s][1]),
          .b_i  (x_op_q[s][0]),
          .p_o  (prod[s][3])
      );

      // Form the complex product of each term
      always_ff @(posedge clk_i) begin
        term_q[s][0] <= TermW'($signed(prod[s][0])) - TermW'($signed(prod[s][1]));
        term_q[s][1] <= TermW'($signed(prod[s][2])) + TermW'($signed(prod[s][3]));
      end
    end

    // Sum the terms exactly, then round and saturate once
    always_ff @(posedge clk_i) begin
      for (int part = 0; part < 2; part++) begin
        sum_q[part] <= (SumW'($signed(term_q[0][part])) + SumW'($signed(term_q[1][part]))) +
            (SumW'($signed(term_q[2][part])) + SumW'($signed(term_q[3][part])));
      end
    end

    assign result_i[lane] = round_sat(sum_q[0]);
    assign result_q[lane] = round_sat(sum_q[1]);
  end

  // ---------------------------------------------------------------------------
  // Output slots, filled in order and read in order
  // ---------------------------------------------------------------------------

  out_t [Depth-1:0] slot_data_q;
  tag_t [Depth-1:0] slot_tag_q;
  logic [PtrW-1:0] rd_q;
  logic [PtrW:0] done_q;

  assign out_fire = out_valid_o && out_ready_i;
  assign out_valid_o = (done_q != '0);
  assign x_o = slot_data_q[rd_q];
  assign tag_o = slot_tag_q[rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q   <= '0;
      done_q <= '0;
    end else begin
      if (out_fire) begin
        rd_q <= rd_q + 1'b1;
      end
      done_q <= done_q + (PtrW + 1)'(pipe_valid_q[Latency-1] && pipe_last_q[Latency-1]) -
          (PtrW + 1)'(out_fire);
    end
  end

  // Clear a slot as it is taken and write each entry as it leaves the lanes
  always_ff @(posedge clk_i) begin
    if (in_fire) begin
      slot_data_q[alloc_q] <= '0;
      slot_tag_q[alloc_q]  <= tag_i;
    end
    if (pipe_valid_q[Latency-1]) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        logic [StepW-1:0] entry;
        entry = pipe_entry_q[Latency-1][lane];
        if (32'(entry) < MaxAnt * Cols) begin
          slot_data_q[pipe_slot_q[Latency-1]][entry[1:0]][entry_col(entry)][0] <= result_i[lane];
          slot_data_q[pipe_slot_q[Latency-1]][entry[1:0]][entry_col(entry)][1] <= result_q[lane];
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Keep the slots within their depth
  assert property (@(posedge clk_i) disable iff (!rst_ni) used_q <= (PtrW + 1)'(Depth))
  else $error("vol_ingest_apply: slot overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_q <= used_q)
  else $error("vol_ingest_apply: more items done than taken");

  // Hold the output until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      x_o
  ) && $stable(
      tag_o
  ))
  else $error("vol_ingest_apply: output changed while stalled");

  // Take only items of at least one column
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_fire |-> cols_i != '0 && 32'(cols_i) <= Cols)
  else $error("vol_ingest_apply: column count out of range");
`endif

endmodule
