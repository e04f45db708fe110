// Trellis purge thresholds

module vol_trellis_thr
  import vol_pkg::*;
  import vol_trellis_pkg::*;
#(
    parameter type tag_t = logic
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input tag_t tag_i,
    // Only the costs, nearest labels and quadratic parts are read
    // verilator lint_off UNUSEDSIGNAL
    input vol_re_cost_t re_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic done_o,
    output tag_t tag_o,
    output logic [MaxOrders-1:0][MetricW-1:0] threshold_o
);

  localparam int unsigned SumW = MetricW + 4;
  localparam int unsigned Terms = 2 * MaxLayers + 1;
  localparam int unsigned Groups = 3;

  logic [TrThrLatency-1:0] valid_q;
  tag_t [TrThrLatency-1:0] tag_q;
  logic [MaxOrders-1:0][Terms-1:0][MetricW-1:0] term_q;
  logic [MaxOrders-1:0][Groups-1:0][SumW-1:0] group_q;
  logic [MaxOrders-1:0][SumW-1:0] total_q;
  logic [MaxOrders-1:0][MetricW-1:0] threshold_q;

  // Look up the costs of every nearest symbol
  always_ff @(posedge clk_i) begin
    vol_mod_e modulation;
    logic [2:0] nt;
    logic [LayerW-1:0] layer;
    logic [1:0][LevelW-1:0] levels;
    modulation = re_i.sol.re.tok.job.modulation;
    nt = re_i.sol.re.tok.job.nt;
    if (start_i) begin
      for (int t = 0; t < MaxOrders; t++) begin
        term_q[t][Terms-1] <= re_i.sol.quad[t];
        for (int d = 0; d < MaxLayers; d++) begin
          layer  = order_layer(nt, OrderW'(t), 2'(d));
          levels = label_levels(re_i.sol.sol[t].nearest[d], modulation);
          for (int axis = 0; axis < 2; axis++) begin
            term_q[t][2*d+axis] <= (d < int'(nt)) ? re_i.cost[layer][axis][levels[axis]] : '0;
          end
        end
      end
    end
  end

  // Add in groups of three, then the groups
  always_ff @(posedge clk_i) begin
    for (int t = 0; t < MaxOrders; t++) begin
      for (int g = 0; g < Groups; g++) begin
        group_q[t][g] <= SumW'(term_q[t][3*g]) + SumW'(term_q[t][3*g+1]) + SumW'(term_q[t][3*g+2]);
      end
      total_q[t] <= group_q[t][0] + group_q[t][1] + group_q[t][2];
    end
  end

  // Saturate to the metric range
  always_ff @(posedge clk_i) begin
    for (int t = 0; t < MaxOrders; t++) begin
      threshold_q[t] <= (total_q[t] > SumW'(MetricMax)) ? MetricMax : total_q[t][MetricW-1:0];
    end
  end

  // Follow the RE tag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[TrThrLatency-2:0], start_i};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q <= {tag_q[TrThrLatency-2:0], tag_i};
  end

  assign done_o = valid_q[TrThrLatency-1];
  assign tag_o = tag_q[TrThrLatency-1];
  assign threshold_o = threshold_q;

`ifndef SYNTHESIS
  // The pipeline holds every start
  if (TrThrLatency != 4) begin : g_latency_check
    $error("vol_trellis_thr: TrThrLatency must equal the pipeline depth");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> ##TrThrLatency done_o)
  else $error("vol_trellis_thr: threshold lost");
`endif

endmodule
