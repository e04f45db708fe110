// Linear-mode gain and estimate

module vol_mf_lin
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault
) (
    input logic clk_i,
    // The reset also gates the assertions, which Verilator takes for a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic layer_valid_i,
    input logic [LayerW-1:0] layer_i,
    input logic layer_last_i,
    input logic [PivotW-1:0] pivot_i,
    input logic [Mcq2W-1:0] mcq2_i,
    input logic read_i,
    input logic [MaxLayers-1:0][1:0][ShatW-1:0] shat_i,
    output logic [MaxLayers-1:0][1:0][ShatW-1:0] xlin_o,
    output logic [MaxLayers-1:0][LinWeightW-1:0] weight_o
);

  // The queue holds one entry per RE slot of vol_mf, which bounds the linear
  // REs in flight
  localparam int unsigned LinPtrW = $clog2(MfSlots);
  localparam int unsigned LinCountW = $clog2(MfSlots + 1);
  localparam int unsigned HalfW = 17;
  localparam int unsigned PivotOne = 256;
  localparam int unsigned RecipW = IsqW;
  localparam int unsigned GainW = IsqW + 8;
  localparam int unsigned GainJoinW = PivotW + RecipW;
  localparam int unsigned WeightJoinW = PivotW + Mcq2W;
  localparam int unsigned GainLowW = 13;
  localparam int unsigned XtPartW = ShatW + GainLowW + 1;
  localparam int unsigned XtJoinW = ShatW + GainW + 1;
  localparam logic [LinWeightW-1:0] LinWeightMax = '1;

  // Gain and weight of every layer of a linear RE
  typedef struct packed {
    logic [MaxLayers-1:0][GainW-1:0] gain;
    logic [MaxLayers-1:0][LinWeightW-1:0] weight;
  } lin_t;

  typedef struct packed {
    logic [LayerW-1:0] layer;
    logic last;
    logic [PivotW-1:0] pivot;
    logic [Mcq2W-1:0] mcq2;
    logic [PivotW-1:0] g;
  } gain_tag_t;

  function automatic logic signed [XtJoinW-1:0] sat_signed(logic signed [XtJoinW-1:0] value,
                                                           int unsigned width);
    logic signed [XtJoinW-1:0] top;
    logic signed [XtJoinW-1:0] bottom;
    top = (XtJoinW'(1) <<< (width - 1)) - XtJoinW'(1);
    bottom = -(XtJoinW'(1) <<< (width - 1));
    if (value > top) begin
      return top;
    end else if (value < bottom) begin
      return bottom;
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Gain and weight per layer, one layer per cycle
  // ---------------------------------------------------------------------------

  logic gain_start_q;
  gain_tag_t gain_start_tag_q;
  logic gain_isq_valid;
  logic [IsqW-1:0] gain_y;
  logic signed [IsqExpW-1:0] gain_k;
  gain_tag_t gain_isq_tag;

  // Form g = max(pi - 1, 2^-8) of the layer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_start_q <= 1'b0;
    end else begin
      gain_start_q <= layer_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (layer_valid_i) begin
      gain_start_tag_q.layer <= layer_i;
      gain_start_tag_q.last <= layer_last_i;
      gain_start_tag_q.pivot <= pivot_i;
      gain_start_tag_q.mcq2 <= mcq2_i;
      gain_start_tag_q.g <= (pivot_i > PivotW'(PivotOne)) ? pivot_i - PivotW'(PivotOne) : PivotW'(1);
    end
  end

  vol_isq #(
      .Cfg  (Cfg),
      .tag_t(gain_tag_t)
  ) u_gain_isq (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(gain_start_q),
      .x_i    (GW'(gain_start_tag_q.g)),
      .frac_i (4'd8),
      .tag_i  (gain_start_tag_q),
      .valid_o(gain_isq_valid),
      .y_o    (gain_y),
      .k_o    (gain_k),
      .tag_o  (gain_isq_tag)
  );

  // Square the root, and multiply g by m c_q^2 in halves
  logic [3:0] gain_valid_q;
  gain_tag_t [3:0] gain_tag_q;
  logic signed [3:0][IsqExpW-1:0] gain_k_q;
  logic [2*IsqW-1:0] recip_square_q;
  logic [HalfW+Mcq2W-1:0] weight_lo_q;
  logic [PivotW-HalfW+Mcq2W-1:0] weight_hi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_valid_q <= '0;
    end else begin
      gain_valid_q <= {gain_valid_q[2:0], gain_isq_valid};
    end
  end

  always_ff @(posedge clk_i) begin
    gain_tag_q <= {gain_tag_q[2:0], gain_isq_tag};
    gain_k_q <= {gain_k_q[2:0], gain_k};
    recip_square_q <= gain_y * gain_y;
    weight_lo_q <= gain_isq_tag.g[HalfW-1:0] * gain_isq_tag.mcq2;
    weight_hi_q <= gain_isq_tag.g[PivotW-1:HalfW] * gain_isq_tag.mcq2;
  end

  // Round 1/g to U1.16 and join the weight halves
  logic [RecipW-1:0] recip_q;
  logic [WeightJoinW-1:0] weight_join_q;

  always_ff @(posedge clk_i) begin
    recip_q <= RecipW'((recip_square_q + (2 * IsqW)'(1 << 15)) >> 16);
    weight_join_q <= (WeightJoinW'(weight_hi_q) << HalfW) + WeightJoinW'(weight_lo_q);
  end

  // Multiply pi by 1/g in halves, and round the weight to U12.12
  logic [HalfW+RecipW-1:0] gain_lo_q;
  logic [PivotW-HalfW+RecipW-1:0] gain_hi_q;
  logic [1:0][LinWeightW-1:0] weight_q;

  always_ff @(posedge clk_i) begin
    logic [WeightJoinW-1:0] rounded;
    gain_lo_q <= gain_tag_q[1].pivot[HalfW-1:0] * recip_q;
    gain_hi_q <= gain_tag_q[1].pivot[PivotW-1:HalfW] * recip_q;
    rounded = (weight_join_q + WeightJoinW'(1 << 11)) >> 12;
    weight_q[0] <= (rounded > WeightJoinW'(LinWeightMax)) ? LinWeightMax : LinWeightW'(rounded);
    weight_q[1] <= weight_q[0];
  end

  // Join the gain halves
  logic [GainJoinW-1:0] gain_join_q;

  always_ff @(posedge clk_i) begin
    gain_join_q <= (GainJoinW'(gain_hi_q) << HalfW) + GainJoinW'(gain_lo_q);
  end

  // Round the gain pi / g to U9.16 by 2^(8 + 2k), which is never below one
  logic gain_done_q;
  logic [LayerW-1:0] gain_layer_q;
  logic gain_last_q;
  logic [GainW-1:0] gain_q;
  logic [LinWeightW-1:0] gain_weight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_done_q <= 1'b0;
    end else begin
      gain_done_q <= gain_valid_q[3];
    end
  end

  always_ff @(posedge clk_i) begin
    // The gain stays below 2^9, so the top bits of the rounded word are zero
    // verilator lint_off UNUSEDSIGNAL
    logic [GainJoinW-1:0] rounded;
    // verilator lint_on UNUSEDSIGNAL
    logic [4:0] shift;
    shift   = 5'(8 + 2 * int'(gain_k_q[3]));
    rounded = gain_join_q;
    if (shift != '0) begin
      rounded = (gain_join_q + (GainJoinW'(1) << (shift - 5'd1))) >> shift;
    end
    gain_q <= GainW'(rounded);
    gain_layer_q <= gain_tag_q[3].layer;
    gain_last_q <= gain_tag_q[3].last;
    gain_weight_q <= weight_q[1];
  end

  // ---------------------------------------------------------------------------
  // Queue of the gains of every RE
  // ---------------------------------------------------------------------------

  lin_t lin_asm_q;
  lin_t lin_next;
  logic lin_push;
  logic lin_use_q;
  logic [LinPtrW-1:0] lin_write_q;
  logic [LinPtrW-1:0] lin_read_q;
  logic [LinCountW-1:0] lin_count_q;
  logic [$bits(lin_t)-1:0] lin_rdata;
  lin_t lin_head;

  function automatic logic [LinPtrW-1:0] next_lin(logic [LinPtrW-1:0] ptr);
    return (32'(ptr) == MfSlots - 1) ? '0 : ptr + 1'b1;
  endfunction

  // Collect the layers of the RE
  always_comb begin
    lin_next = lin_asm_q;
    lin_next.gain[gain_layer_q] = gain_q;
    lin_next.weight[gain_layer_q] = gain_weight_q;
  end

  assign lin_push = gain_done_q && gain_last_q;

  always_ff @(posedge clk_i) begin
    if (gain_done_q) begin
      lin_asm_q <= lin_push ? '0 : lin_next;
    end
  end

  // Advance the pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lin_write_q <= '0;
      lin_read_q  <= '0;
      lin_count_q <= '0;
      lin_use_q   <= 1'b0;
    end else begin
      if (lin_push) begin
        lin_write_q <= next_lin(lin_write_q);
      end
      if (read_i) begin
        lin_read_q <= next_lin(lin_read_q);
      end
      lin_count_q <= lin_count_q + LinCountW'(lin_push) - LinCountW'(read_i);
      lin_use_q   <= read_i;
    end
  end

  vol_ram_1r1w #(
      .Width($bits(lin_t)),
      .Depth(MfSlots)
  ) u_lin_ram (
      .clk_i  (clk_i),
      .we_i   (lin_push),
      .waddr_i(lin_write_q),
      .wdata_i(lin_next),
      .re_i   (read_i),
      .raddr_i(lin_read_q),
      .rdata_o(lin_rdata)
  );

  assign lin_head = lin_t'(lin_rdata);

  // ---------------------------------------------------------------------------
  // Unbiased estimate
  // ---------------------------------------------------------------------------

  logic signed [MaxLayers-1:0][1:0][1:0][XtPartW-1:0] xt_part_q;  // [layer][re/im][hi/lo]
  logic [MaxLayers-1:0][LinWeightW-1:0] xt_weight_q[3];
  logic signed [MaxLayers-1:0][1:0][XtJoinW-1:0] xt_join_q;
  logic signed [MaxLayers-1:0][1:0][ShatW-1:0] xt_q;

  // Multiply sh by the gain in halves
  always_ff @(posedge clk_i) begin
    xt_weight_q[0] <= lin_use_q ? lin_head.weight : '0;
    for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
      logic [GainW-1:0] gain;
      gain = lin_use_q ? lin_head.gain[layer] : '0;
      for (int unsigned part = 0; part < 2; part++) begin
        logic signed [ShatW-1:0] estimate;
        estimate = shat_i[layer][part];
        xt_part_q[layer][part][1] <= XtPartW'(estimate * $signed({1'b0, gain[GainW-1:GainLowW]}));
        xt_part_q[layer][part][0] <= XtPartW'(estimate * $signed({1'b0, gain[GainLowW-1:0]}));
      end
    end
  end

  // Join the halves with the rounding half
  always_ff @(posedge clk_i) begin
    xt_weight_q[1] <= xt_weight_q[0];
    for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
      for (int unsigned part = 0; part < 2; part++) begin
        xt_join_q[layer][part] <= (XtJoinW'($signed(xt_part_q[layer][part][1])) <<< GainLowW) +
            XtJoinW'($signed(xt_part_q[layer][part][0])) + XtJoinW'(1 << 15);
      end
    end
  end

  // Round to S6.10 and saturate
  always_ff @(posedge clk_i) begin
    xt_weight_q[2] <= xt_weight_q[1];
    for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
      for (int unsigned part = 0; part < 2; part++) begin
        xt_q[layer][part] <= ShatW'(sat_signed($signed(xt_join_q[layer][part]) >>> 16, ShatW));
      end
    end
  end

  assign xlin_o   = xt_q;
  assign weight_o = xt_weight_q[2];

`ifndef SYNTHESIS
  // Gains reach the estimate before their RE, and never overflow their queue
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i |-> lin_count_q != '0)
  else $error("vol_mf_lin: linear gains late for their RE");
  assert property (@(posedge clk_i) disable iff (!rst_ni) lin_push |-> 32'(lin_count_q) < MfSlots)
  else $error("vol_mf_lin: linear gain queue overflow");

  // The gain pipeline runs in step with its root
  assert property (@(posedge clk_i) disable iff (!rst_ni) gain_start_q |-> ##5 gain_isq_valid)
  else $error("vol_mf_lin: gain root out of step");
`endif

endmodule
