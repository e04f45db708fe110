// Factor read and hold per RE

module vol_mf_hold
  import vol_pkg::*;
  import vol_mf_pkg::*;
(
    input logic clk_i,
    // The reset also gates the assertions, which Verilator takes for a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic re_valid_i,
    output logic re_ready_o,
    input vol_re_mf_t re_i,
    output logic chb_rd_valid_o,
    input logic chb_rd_ready_i,
    output vol_chb_rd_t chb_rd_o,
    input logic chb_rsp_valid_i,
    // Only the factors, pivots, erase flags and mcq2 are used here
    // verilator lint_off UNUSEDSIGNAL
    input vol_chb_fac_t chb_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic head_valid_o,
    output vol_re_mf_t head_o,
    output vol_mf_factors_t head_factors_o,
    input logic pop_i
);

  // REs waiting for their factors, or being issued
  localparam int unsigned HoldDepth = 2;
  localparam int unsigned HoldW = $clog2(HoldDepth);

  vol_re_mf_t [HoldDepth-1:0] hold_re_q;
  vol_mf_factors_t [HoldDepth-1:0] hold_fac_q;
  logic [HoldDepth-1:0] hold_full_q;
  logic [HoldDepth-1:0] hold_landed_q;
  logic [HoldW-1:0] hold_wr_q;
  logic [HoldW-1:0] hold_rd_q;
  logic [ChbReadLatency-1:0] pend_valid_q;
  logic [ChbReadLatency-1:0][HoldW-1:0] pend_slot_q;
  // One load enable per ordering and per slot, plus one for the shared fields
  (* keep *) logic [HoldDepth-1:0][MaxOrders:0] land_copy_q;
  logic take;
  vol_mf_factors_t rsp_factors;

  // Take an RE only with its factor read
  assign chb_rd_valid_o = re_valid_i && !hold_full_q[hold_wr_q];
  assign re_ready_o = !hold_full_q[hold_wr_q] && chb_rd_ready_i;
  assign take = re_valid_i && re_ready_o;

  always_comb begin
    chb_rd_o.half = re_i.re.tok.half;
    chb_rd_o.est = re_i.re.tok.est;
    chb_rd_o.last_sym = re_i.re.tok.last_sym;
    chb_rd_o.last_group = re_i.re.tok.last_group;
  end

  // Keep the fields of the response that this unit uses
  always_comb begin
    for (int t = 0; t < MaxOrders; t++) begin
      rsp_factors.fac[t].l_diag = chb_rsp_i.fac[t].l_diag;
      rsp_factors.fac[t].l_off  = chb_rsp_i.fac[t].l_off;
      rsp_factors.fac[t].inv_m  = chb_rsp_i.fac[t].inv_m;
      rsp_factors.fac[t].inv_e  = chb_rsp_i.fac[t].inv_e;
      rsp_factors.fac[t].kappa  = chb_rsp_i.fac[t].kappa;
    end
    rsp_factors.pivot = chb_rsp_i.pivot;
    rsp_factors.erase = chb_rsp_i.erase;
    rsp_factors.mcq2  = chb_rsp_i.gconst.mcq2;
  end

  // Follow each read to its response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= '0;
    end else begin
      pend_valid_q <= {pend_valid_q[ChbReadLatency-2:0], take};
    end
  end

  // Decode the slot of each response a cycle early, into copies that each
  // load a part of the held factors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_copy_q <= '0;
    end else begin
      for (int h = 0; h < HoldDepth; h++) begin
        land_copy_q[h] <= {(MaxOrders + 1){
          pend_valid_q[ChbReadLatency-2] && (pend_slot_q[ChbReadLatency-2] == HoldW'(h))
        }};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pend_slot_q <= {pend_slot_q[ChbReadLatency-2:0], hold_wr_q};
    if (take) begin
      hold_re_q[hold_wr_q] <= re_i;
    end
    for (int h = 0; h < HoldDepth; h++) begin
      for (int t = 0; t < MaxOrders; t++) begin
        if (land_copy_q[h][t]) begin
          hold_fac_q[h].fac[t] <= rsp_factors.fac[t];
        end
      end
      if (land_copy_q[h][MaxOrders]) begin
        hold_fac_q[h].pivot <= rsp_factors.pivot;
        hold_fac_q[h].erase <= rsp_factors.erase;
        hold_fac_q[h].mcq2  <= rsp_factors.mcq2;
      end
    end
  end

  // Mark each RE full when taken, landed with its response, and free once
  // its last ordering is issued
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_full_q <= '0;
      hold_landed_q <= '0;
      hold_wr_q <= '0;
      hold_rd_q <= '0;
    end else begin
      if (take) begin
        hold_full_q[hold_wr_q] <= 1'b1;
        hold_landed_q[hold_wr_q] <= 1'b0;
        hold_wr_q <= hold_wr_q + 1'b1;
      end
      if (chb_rsp_valid_i) begin
        hold_landed_q[pend_slot_q[ChbReadLatency-1]] <= 1'b1;
      end
      if (pop_i) begin
        hold_full_q[hold_rd_q] <= 1'b0;
        hold_rd_q <= hold_rd_q + 1'b1;
      end
    end
  end

  assign head_valid_o = hold_full_q[hold_rd_q] && hold_landed_q[hold_rd_q];
  assign head_o = hold_re_q[hold_rd_q];
  assign head_factors_o = hold_fac_q[hold_rd_q];

`ifndef SYNTHESIS
  // Input held until accepted
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   re_valid_i && !re_ready_o |=> re_valid_i && $stable(
      re_i
  ))
  else $error("vol_mf_hold: input changed before it was accepted");

  // Get every factor response at the read latency, into an RE waiting for it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chb_rsp_valid_i == pend_valid_q[ChbReadLatency-1])
  else $error("vol_mf_hold: factor response out of step with its read");
  assert property (@(posedge clk_i) disable iff (!rst_ni) chb_rsp_valid_i |->
                   hold_full_q[pend_slot_q[ChbReadLatency-1]] &&
                   !hold_landed_q[pend_slot_q[ChbReadLatency-1]])
  else $error("vol_mf_hold: factor response for an RE not waiting");

  // Every copy of a load enable follows the response
  for (genvar h = 0; h < HoldDepth; h++) begin : g_land_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) land_copy_q[h] ==
                     {(MaxOrders + 1){chb_rsp_valid_i && pend_slot_q[ChbReadLatency-1] == HoldW'(h)}})
    else $error("vol_mf_hold: a copy of the factor load enable differs from the response");
  end
`endif

endmodule
