// Per-RE cost tables

module vol_llr_cost
  import vol_pkg::*;
#(
    // The sizes of this stage do not depend on the configuration
    // verilator lint_off UNUSEDPARAM
    parameter vol_cfg_t Cfg = VolCfgDefault
    // verilator lint_on UNUSEDPARAM
) (
    input logic clk_i,
    // The reset also gates the assertions, which Verilator takes for a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic re_valid_i,
    output logic re_ready_o,
    input vol_re_det_t re_i,
    input logic prior_valid_i,
    output logic prior_ready_o,
    // Only the payload of a prior record is used
    // verilator lint_off UNUSEDSIGNAL
    input vol_rd_rec_t prior_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic room_i,
    output logic store_o,
    output logic [DataW-1:0] store_data_o,
    output logic re_valid_o,
    input logic re_ready_i,
    output vol_re_cost_t re_o
);

  localparam int unsigned Bytes = MaxLayers * MaxBits;
  localparam int unsigned WeightRawW = LlrW + KinW;
  localparam int unsigned WeightW = WeightRawW - 8;
  localparam int unsigned BiasRawW = Mcq2W + 8;
  localparam int unsigned BiasW = BiasRawW - 12;
  localparam int unsigned SumW = MetricW + 3;

  // Axis bits of every level, [modulation][level], inverse of axis_level
  typedef logic [3:0][MaxLevels-1:0][3:0] level_tab_t;

  function automatic level_tab_t level_bits_table();
    level_tab_t tab;
    tab = '0;
    for (int mod = 0; mod < 4; mod++) begin
      for (int bits = 0; bits < (1 << (mod + 1)); bits++) begin
        tab[mod][axis_level(4'(bits), vol_mod_e'(mod))] = 4'(bits);
      end
    end
    return tab;
  endfunction

  localparam level_tab_t LevelBits = level_bits_table();

  // Bias factor (L-1)^2 - a_j^2 = 4 j (L-1-j), [modulation][level]
  typedef logic [3:0][MaxLevels-1:0][7:0] bias_tab_t;

  function automatic bias_tab_t bias_factor_table();
    bias_tab_t tab;
    int levels;
    tab = '0;
    for (int mod = 0; mod < 4; mod++) begin
      levels = 2 << mod;
      for (int j = 0; j < levels; j++) begin
        tab[mod][j] = 8'(4 * j * (levels - 1 - j));
      end
    end
    return tab;
  endfunction

  localparam bias_tab_t BiasFactor = bias_factor_table();

  // REs between the take and the output, enough to cover the threshold latency at one RE per
  // four cycles
  localparam int unsigned Slots = 4;
  localparam int unsigned SlotW = $clog2(Slots);

  typedef struct packed {
    vol_re_det_t   sol;
    vol_cost_tab_t cost;
  } held_t;

  logic need_prior;
  logic inputs_ok;
  logic take;
  logic pop;
  logic slot_free;
  logic slice_ready;
  logic prod_valid_q;

  logic [Bytes-1:0][WeightW-1:0] weight_q;
  logic [Bytes-1:0] positive_q;
  logic [Bytes-1:0] negative_q;
  logic [MaxLevels-1:0][BiasW-1:0] bias_q;
  vol_cost_tab_t cost;

  logic [SlotW:0] count_q;
  logic [SlotW-1:0] head_q;
  logic [SlotW-1:0] tail_q;
  logic [Slots-1:0] done_q;
  held_t [Slots-1:0] held_q;
  vol_slice_tab_t [Slots-1:0] slice_q;

  assign need_prior = re_i.re.tok.job.apriori_en;
  assign inputs_ok = re_valid_i && (!need_prior || prior_valid_i);
  assign slot_free = (count_q < (SlotW + 1)'(Slots));

  // Take the RE once its weights are ready and every output has room
  assign take = prod_valid_q && inputs_ok && slot_free && slice_ready && room_i;
  assign re_ready_o = take;
  assign prior_ready_o = take && need_prior;
  assign store_o = take;
  assign store_data_o = need_prior ? prior_i.data : '0;
  assign pop = re_valid_o && re_ready_i;

  function automatic logic [SlotW-1:0] next_slot(logic [SlotW-1:0] slot);
    return (32'(slot) == Slots - 1) ? '0 : slot + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_valid_q <= 1'b0;
    end else begin
      prod_valid_q <= inputs_ok && !take;
    end
  end

  // Weigh each a priori byte and each bias level
  always_ff @(posedge clk_i) begin
    logic signed [LlrW-1:0] la;
    logic [LlrW-1:0] magnitude;
    logic [WeightRawW-1:0] product;
    logic [BiasRawW-1:0] bias_product;
    for (int unsigned k = 0; k < Bytes; k++) begin
      la = need_prior ? prior_i.data[8*k+:8] : '0;
      magnitude = la[LlrW-1] ? LlrW'(-la) : LlrW'(la);
      product = WeightRawW'(magnitude) * WeightRawW'(re_i.gconst.k_in);
      weight_q[k]   <= WeightW'((product + WeightRawW'(128)) >> 8);
      positive_q[k] <= !la[LlrW-1] && (la != '0);
      negative_q[k] <= la[LlrW-1];
    end
    // Leave the bias out in linear mode, whose estimate is already unbiased
    for (int unsigned j = 0; j < MaxLevels; j++) begin
      bias_product = BiasRawW'(re_i.gconst.mcq2) *
          BiasRawW'(BiasFactor[re_i.re.tok.job.modulation][j]);
      bias_q[j] <= (re_i.re.tok.job.mode == ModeLinear) ? '0 :
          BiasW'((bias_product + BiasRawW'(2048)) >> 12);
    end
  end

  // Add the disagreeing bit weights to the bias
  always_comb begin
    int unsigned levels;
    int unsigned q;
    int unsigned byte_index;
    logic [SumW-1:0] sum;
    logic bit_value;
    cost = '0;
    levels = int'(levels_per_axis(re_i.re.tok.job.modulation));
    q = int'(bits_per_sym(re_i.re.tok.job.modulation));
    for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
      for (int unsigned axis = 0; axis < 2; axis++) begin
        for (int unsigned j = 0; j < MaxLevels; j++) begin
          sum = SumW'(bias_q[j]);
          for (int unsigned m = 0; m < 4; m++) begin
            byte_index = layer * q + 2 * m + axis;
            bit_value  = LevelBits[re_i.re.tok.job.modulation][j][m];
            if (2 * m < q && byte_index < Bytes) begin
              if ((positive_q[byte_index] && bit_value) || (negative_q[byte_index] && !bit_value)) begin
                sum = sum + SumW'(weight_q[byte_index]);
              end
            end
          end
          if (layer < int'(re_i.re.tok.job.nt) && j < levels) begin
            cost[layer][axis][j] = (sum > SumW'(MetricMax)) ? MetricMax : MetricW'(sum);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slice thresholds
  // ---------------------------------------------------------------------------

  logic slice_on;
  logic [1:0][1:0][3:0][WeightW-1:0] slice_weight;
  logic [1:0][1:0][MaxLevels-1:0][3:0] slice_select;
  logic [1:0][IsqW-1:0] slice_winv_m;
  logic [1:0][IsqExpW-1:0] slice_winv_e;
  logic slice_valid;
  logic [SlotW-1:0] slice_tag;
  logic slice_order;
  logic slice_axis;
  logic slice_last;
  logic [MaxLevels-2:0][ZW-1:0] slice_threshold;

  assign slice_on = (re_i.re.tok.job.mode == ModeExact) && (re_i.re.tok.job.nt == 3'd2);

  // Pick the prior bits of the layer that each ordering slices
  // Other modes and single-layer REs get no prior bits, so their thresholds are the midpoints
  // between levels.
  always_comb begin
    int unsigned levels;
    int unsigned q;
    int unsigned byte_index;
    logic bit_value;
    slice_weight = '0;
    slice_select = '0;
    levels = int'(levels_per_axis(re_i.re.tok.job.modulation));
    q = int'(bits_per_sym(re_i.re.tok.job.modulation));
    for (int unsigned order = 0; order < 2; order++) begin
      slice_winv_m[order] = slice_on ? re_i.fac[order].winv_m : '0;
      slice_winv_e[order] = slice_on ? re_i.fac[order].winv_e : '0;
      for (int unsigned axis = 0; axis < 2; axis++) begin
        for (int unsigned m = 0; m < 4; m++) begin
          byte_index = (1 - order) * q + 2 * m + axis;
          bit_value  = 1'b0;
          if (slice_on && 2 * m < q) begin
            slice_weight[order][axis][m] = weight_q[byte_index];
            for (int unsigned j = 0; j < MaxLevels; j++) begin
              bit_value = LevelBits[re_i.re.tok.job.modulation][j][m];
              if (j < levels) begin
                slice_select[order][axis][j][m] = (positive_q[byte_index] && bit_value) ||
                    (negative_q[byte_index] && !bit_value);
              end
            end
          end
        end
      end
    end
  end

  vol_llr_slice #(
      .Cfg  (Cfg),
      .tag_t(logic [SlotW-1:0])
  ) u_slice (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (take),
      .ready_o     (slice_ready),
      .modulation_i(re_i.re.tok.job.modulation),
      .weight_i    (slice_weight),
      .select_i    (slice_select),
      .winv_m_i    (slice_winv_m),
      .winv_e_i    (slice_winv_e),
      .tag_i       (tail_q),
      .valid_o     (slice_valid),
      .tag_o       (slice_tag),
      .order_o     (slice_order),
      .axis_o      (slice_axis),
      .last_o      (slice_last),
      .threshold_o (slice_threshold)
  );

  // ---------------------------------------------------------------------------
  // RE slots
  // ---------------------------------------------------------------------------

  // Track the slots in order of take
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      done_q  <= '0;
    end else begin
      count_q <= count_q + (SlotW + 1)'(take) - (SlotW + 1)'(pop);
      if (take) begin
        tail_q <= next_slot(tail_q);
      end
      if (pop) begin
        head_q <= next_slot(head_q);
        done_q[head_q] <= 1'b0;
      end
      if (slice_valid && slice_last) begin
        done_q[slice_tag] <= 1'b1;
      end
    end
  end

  // Hold the RE and its tables, oldest first, so that the lanes see a register
  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < Slots; k++) begin
      if (pop && k + 1 < Slots) begin
        held_q[k] <= held_q[k+1];
      end
      if (take && (SlotW + 1)'(k) == count_q - (SlotW + 1)'(pop)) begin
        held_q[k].sol  <= re_i;
        held_q[k].cost <= cost;
      end
    end
  end

  // Collect the thresholds of every ordering and axis
  always_ff @(posedge clk_i) begin
    if (slice_valid) begin
      slice_q[slice_tag][slice_order][slice_axis] <= slice_threshold;
    end
  end

  assign re_valid_o = done_q[head_q];
  assign re_o.sol   = held_q[0].sol;
  assign re_o.cost  = held_q[0].cost;
  assign re_o.slice = slice_q[head_q];

`ifndef SYNTHESIS
  // Inputs held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   re_valid_i && !re_ready_o |=> re_valid_i && $stable(
      re_i
  ))
  else $error("vol_llr_cost: RE changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   prior_valid_i && !prior_ready_o |=> prior_valid_i && $stable(
      prior_i
  ))
  else $error("vol_llr_cost: prior record changed before it was taken");

  // Output held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   re_valid_o && !re_ready_i |=> re_valid_o && $stable(
      re_o
  ))
  else $error("vol_llr_cost: output changed before it was taken");

  // Thresholds only for slots that wait for them
  assert property (@(posedge clk_i) disable iff (!rst_ni) slice_valid |-> !done_q[slice_tag])
  else $error("vol_llr_cost: thresholds for a finished slot");
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= (SlotW + 1)'(Slots))
  else $error("vol_llr_cost: slot overflow");

  // Linear REs take the prior alone
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   take && re_i.re.tok.job.mode == ModeLinear |-> bias_q == '0)
  else $error("vol_llr_cost: bias in a linear-mode table");

  // Prior records only for jobs that read them
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   take && need_prior |-> prior_i.kind == RdPrior)
  else $error("vol_llr_cost: record of the wrong stream");
`endif

endmodule
