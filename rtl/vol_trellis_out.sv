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
    // Copies of in_valid_i, one per group of grid points
    input logic [MaxPoints/8-1:0] in_take_i,
    // The sub-node count of the step is not needed here
    // verilator lint_off UNUSEDSIGNAL
    input vol_tr_meta_t in_meta_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [MaxPoints-1:0][MetricW-1:0] in_grid_i,
    input logic [7:0] in_recover_i,
    input vol_llr_ctx_t [TrContexts-1:0] llr_ctx_i,
    output logic final_valid_o,
    output vol_pass_t final_pass_o,
    output vol_llr_ctx_t final_ctx_o,
    output logic [Cfg.lanes-1:0][MetricW-1:0] final_metric_o,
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
  logic [MaxPoints-1:0][MetricW-1:0] grid_q;
  logic [2:0] captured_q;
  logic [RecoverW-1:0] recover_q;
  logic pass_end;
  logic re_end;

  assign pass_end = busy_q && pass_q == pass_last_q;
  assign re_end   = captured_q + 3'd1 == in_meta_i.nt;

  // Take the grid of an ordering
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= 1'b0;
      pass_q     <= '0;
      captured_q <= '0;
    end else begin
      if (in_valid_i) begin
        busy_q     <= 1'b1;
        pass_q     <= '0;
        captured_q <= re_end ? '0 : captured_q + 3'd1;
      end else if (pass_end) begin
        busy_q <= 1'b0;
      end else if (busy_q) begin
        pass_q <= pass_q + 3'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int point = 0; point < MaxPoints; point++) begin
      if (in_take_i[point/GroupPoints]) begin
        grid_q[point] <= in_grid_i[point];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      ctx_q <= in_meta_i.ctx;
      order_q <= step_info(in_meta_i.nt, in_meta_i.step).order;
      layer_q <= step_info(in_meta_i.nt, in_meta_i.step).layer;
      depth_q <= step_info(in_meta_i.nt, in_meta_i.step).depth;
      pass_last_q <= out_passes(in_meta_i.modulation) - 3'd1;
      re_end_q <= re_end;
      recover_q <= ((captured_q == '0) ? '0 : recover_q) + RecoverW'(in_recover_i);
    end
  end

  // Send the grid in lane-wide passes
  always_comb begin
    final_pass_o = '0;
    final_pass_o.slot = 4'(ctx_q);
    final_pass_o.order = order_q;
    final_pass_o.ref_layer = layer_q;
    final_pass_o.depth = depth_q;
    final_pass_o.pass = 4'(pass_q);
    final_pass_o.final_pass = 1'b1;
    final_pass_o.last_pass = pass_q == pass_last_q;
    final_metric_o = '0;
    for (int p = 0; p < GridPasses; p++) begin
      if (32'(pass_q) == p) begin
        final_metric_o = grid_q[p*Lanes+:Lanes];
      end
    end
  end

  assign final_valid_o = busy_q;
  assign final_ctx_o = llr_ctx_i[ctx_q];

  // Release the context after its last ordering
  assign release_o = pass_end && re_end_q;
  assign recover_valid_o = release_o;
  assign recover_jseq_o = final_ctx_o.tok.job.jseq;
  assign recover_count_o = recover_q;

`ifndef SYNTHESIS
  // A grid never overwrites one still being sent
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> !busy_q || pass_end)
  else $error("vol_trellis_out: grid arrived while the last one was sent");

  // Only last-depth steps arrive
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> step_info(
      in_meta_i.nt, in_meta_i.step
  ).last)
  else $error("vol_trellis_out: grid of a step that is not the last");
`endif

endmodule
