// Trellis final passes

module vol_trellis_out
  import vol_pkg::*;
  import vol_trellis_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic in_valid_i,
    // The sub-node count of the step is not needed here. The copies of in_valid_i, one per
    // group of grid points, and the grid beyond the first pass are read only when the grid
    // takes more than one pass.
    // verilator lint_off UNUSEDSIGNAL
    input logic [MaxPoints/8-1:0] in_take_i,
    input vol_tr_meta_t in_meta_i,
    input logic [MaxPoints-1:0][FinalW-1:0] in_grid_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [7:0] in_recover_i,
    input vol_llr_ctx_t [TrContexts-1:0] llr_ctx_i,
    output logic final_valid_o,
    output vol_pass_t final_pass_o,
    output vol_llr_ctx_t final_ctx_o,
    output logic [Cfg.lanes-1:0][FinalW-1:0] final_metric_o,
    output logic release_o,
    output logic recover_valid_o,
    output logic [JobSeqW-1:0] recover_jseq_o,
    output logic [RecoverW-1:0] recover_count_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned LanesLog2 = $clog2(Lanes);
  localparam int unsigned GridPasses = MaxPoints / Lanes;
  localparam int unsigned GroupPoints = MaxPoints / $bits(in_take_i);

  // Final passes of one ordering
  function automatic logic [2:0] out_passes(vol_mod_e modulation);
    int shift;
    shift = 4 + int'(modulation) + 1 - LanesLog2;
    return (shift > 0) ? 3'(1 << shift) : 3'd1;
  endfunction

  logic busy_q;
  logic [2:0] pass_q;
  logic [2:0] pass_last_q;
  logic re_end_q;
  logic [TrCtxW-1:0] ctx_q;
  logic [OrderW-1:0] order_q;
  logic [LayerW-1:0] layer_q;
  logic [1:0] depth_q;
  logic [2:0] captured_q;
  logic [RecoverW-1:0] recover_q;
  logic [RecoverW-1:0] recover_sum;
  logic [2:0] in_passes;
  logic pass_end;
  logic re_end;
  // Only the ordering, layer and depth of the step are read
  // verilator lint_off UNUSEDSIGNAL
  vol_tr_step_t in_info;
  // verilator lint_on UNUSEDSIGNAL

  assign in_info = step_info(in_meta_i.nt, in_meta_i.step);
  assign in_passes = out_passes(in_meta_i.modulation);
  assign pass_end = busy_q && pass_q == pass_last_q;
  assign re_end = captured_q + 3'd1 == in_meta_i.nt;
  assign recover_sum = ((captured_q == '0) ? '0 : recover_q) + RecoverW'(in_recover_i);

  // Send the first pass of an ordering as its grid arrives, and hold the rest
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= 1'b0;
      pass_q     <= '0;
      captured_q <= '0;
    end else begin
      if (in_valid_i) begin
        busy_q     <= in_passes != 3'd1;
        pass_q     <= 3'd1;
        captured_q <= re_end ? '0 : captured_q + 3'd1;
      end else if (pass_end) begin
        busy_q <= 1'b0;
      end else if (busy_q) begin
        pass_q <= pass_q + 3'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      ctx_q <= in_meta_i.ctx;
      order_q <= in_info.order;
      layer_q <= in_info.layer;
      depth_q <= in_info.depth;
      pass_last_q <= in_passes - 3'd1;
      re_end_q <= re_end;
      recover_q <= recover_sum;
    end
  end

  // Keep the grid beyond the first pass, for the passes that follow
  // The first pass takes the grid by the copies of the valid, one per group of points, so that
  // no single net selects every metric. At one pass per grid no select is needed.
  if (GridPasses > 1) begin : g_held
    logic [MaxPoints-1:Lanes][FinalW-1:0] held_q;
    logic [Lanes-1:0][FinalW-1:0] later_metric;

    always_ff @(posedge clk_i) begin
      for (int point = Lanes; point < MaxPoints; point++) begin
        if (in_take_i[point/GroupPoints]) begin
          held_q[point] <= in_grid_i[point];
        end
      end
    end

    always_comb begin
      later_metric = '0;
      for (int p = 1; p < GridPasses; p++) begin
        if (32'(pass_q) == p) begin
          later_metric = held_q[p*Lanes+:Lanes];
        end
      end
      for (int lane = 0; lane < Lanes; lane++) begin
        final_metric_o[lane] = in_take_i[lane/GroupPoints] ? in_grid_i[lane] : later_metric[lane];
      end
    end
  end else begin : g_single
    assign final_metric_o = in_grid_i[Lanes-1:0];
  end

  // Send the grid in lane-wide passes
  always_comb begin
    final_pass_o = '0;
    if (in_valid_i) begin
      final_pass_o.slot = 4'(in_meta_i.ctx);
      final_pass_o.order = in_info.order;
      final_pass_o.ref_layer = in_info.layer;
      final_pass_o.depth = in_info.depth;
      final_pass_o.last_pass = in_passes == 3'd1;
    end else begin
      final_pass_o.slot = 4'(ctx_q);
      final_pass_o.order = order_q;
      final_pass_o.ref_layer = layer_q;
      final_pass_o.depth = depth_q;
      final_pass_o.pass = 4'(pass_q);
      final_pass_o.last_pass = pass_q == pass_last_q;
    end
    final_pass_o.final_pass = 1'b1;
  end

  assign final_valid_o = in_valid_i || busy_q;
  assign final_ctx_o = llr_ctx_i[in_valid_i?in_meta_i.ctx : ctx_q];

  // Release the context after its last ordering
  assign release_o = in_valid_i ? in_passes == 3'd1 && re_end : pass_end && re_end_q;
  assign recover_valid_o = release_o;
  assign recover_jseq_o = final_ctx_o.tok.job.jseq;
  assign recover_count_o = in_valid_i ? recover_sum : recover_q;

`ifndef SYNTHESIS
  // A grid never arrives while the last one is sent
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> !busy_q)
  else $error("vol_trellis_out: grid arrived while the last one was sent");

  // Only last-depth steps arrive
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> step_info(
      in_meta_i.nt, in_meta_i.step
  ).last)
  else $error("vol_trellis_out: grid of a step that is not the last");
`endif

endmodule
