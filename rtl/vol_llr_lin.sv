// Linear-mode per-PAM minima

module vol_llr_lin
  import vol_pkg::*;
#(
    // The sizes of this stage do not depend on the configuration
    // verilator lint_off UNUSEDPARAM
    parameter vol_cfg_t Cfg = VolCfgDefault,
    // verilator lint_on UNUSEDPARAM
    parameter type lin_t = logic
) (
    input logic clk_i,
    // The reset also gates the assertions, which Verilator takes for a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic re_valid_i,
    output logic re_ready_o,
    // Slots, thresholds and the unused target bits belong to the lanes
    // verilator lint_off UNUSEDSIGNAL
    input vol_re_cost_t re_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic allow_i,
    output logic busy_o,
    output logic out_valid_o,
    output lin_t out_o
);

  localparam int unsigned Stages = 5;
  localparam int unsigned MetricShift = 28;
  localparam int unsigned SquareW = 2 * ShatW;
  localparam int unsigned SquareLowW = 16;
  localparam int unsigned WeightLowW = 16;
  localparam int unsigned PartW = SquareLowW + WeightLowW;
  localparam int unsigned SlopePartW = WeightLowW + ShatW + 1;
  localparam int unsigned SlopeW = LinWeightW + ShatW;
  localparam int unsigned MultW = SlopeW + 4;
  localparam int unsigned ConstW = SquareW + LinWeightW;
  localparam int unsigned LevelSumW = ConstW + 2;
  localparam int unsigned LevelTermW = LevelSumW - MetricShift;
  localparam int unsigned MetricSumW = LevelTermW + 2;
  localparam int unsigned AmpWeightW = LinWeightW + 8;
  localparam int unsigned AmpLowW = 8;
  localparam int unsigned Amps = MaxLevels / 2;
  localparam int unsigned FlightW = $clog2(Stages + 2);
  localparam int unsigned ReFlightW = $clog2(LaneReInFlight + 1);

  // Fields of the RE that the layers need
  typedef struct packed {
    vol_llr_ctx_t ctx;
    vol_mod_e modulation;
    logic [MaxLayers-1:0][1:0][ShatW-1:0] xlin;
    logic [MaxLayers-1:0][LinWeightW-1:0] weight;
    logic [MaxLayers*MaxBits-1:0][LlrW-1:0] prior;
    logic [KinW-1:0] k_in;
  } held_t;

  // Fields of a layer that ride beside the arithmetic
  typedef struct packed {
    vol_llr_ctx_t ctx;
    logic [LayerW-1:0] layer;
    logic last;
    vol_mod_e modulation;
  } side_t;

  // Odd amplitude index (|a| - 1) / 2 and sign of every level, [modulation][level]
  typedef logic [3:0][MaxLevels-1:0][2:0] amp_tab_t;

  function automatic amp_tab_t amp_index_table();
    amp_tab_t tab;
    int levels;
    int amp;
    tab = '0;
    for (int mod = 0; mod < 4; mod++) begin
      levels = 2 << mod;
      for (int j = 0; j < levels; j++) begin
        amp = 2 * j - (levels - 1);
        tab[mod][j] = 3'(((amp < 0 ? -amp : amp) - 1) / 2);
      end
    end
    return tab;
  endfunction

  localparam amp_tab_t AmpIndex = amp_index_table();

  // ---------------------------------------------------------------------------
  // Hold the RE and issue one layer per cycle
  // ---------------------------------------------------------------------------

  logic held_q;
  // The free bits of the linear view are not read
  // verilator lint_off UNUSEDSIGNAL
  vol_llr_linear_t linear;
  // verilator lint_on UNUSEDSIGNAL
  held_t re_q;
  logic [LayerW-1:0] layer_q;
  logic issue;
  logic issue_last;
  logic take;
  logic [FlightW-1:0] flight_q;
  logic [ReFlightW-1:0] re_flight_q;
  logic start;

  // Start an RE only while the output stage would grant it to the lanes,
  // and count the REs under way here as REs in the lanes
  assign start = held_q && (layer_q == '0) && allow_i && (32'(re_flight_q) < LaneReInFlight);
  assign issue = start || (held_q && layer_q != '0);
  assign issue_last = issue && (3'(layer_q) + 3'd1 >= re_q.ctx.tok.job.nt);
  assign re_ready_o = !held_q || issue_last;
  assign take = re_valid_i && re_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q      <= 1'b0;
      layer_q     <= '0;
      flight_q    <= '0;
      re_flight_q <= '0;
    end else begin
      if (take) begin
        held_q <= 1'b1;
      end else if (issue_last) begin
        held_q <= 1'b0;
      end
      if (issue_last) begin
        layer_q <= '0;
      end else if (issue) begin
        layer_q <= layer_q + 1'b1;
      end
      flight_q <= flight_q + FlightW'(issue) - FlightW'(out_valid_o);
      re_flight_q <= re_flight_q + ReFlightW'(start) - ReFlightW'(out_valid_o && out_o.last);
    end
  end

  assign linear = vol_llr_linear_t'(re_i.c);

  always_ff @(posedge clk_i) begin
    if (take) begin
      re_q.ctx.tok <= re_i.re.tok;
      re_q.ctx.clip <= re_i.re.clip;
      re_q.ctx.poisoned <= re_i.re.poisoned;
      re_q.ctx.erase <= re_i.erase;
      re_q.ctx.k_out <= re_i.k_out;
      re_q.modulation <= re_i.re.tok.job.modulation;
      re_q.xlin <= linear.xlin;
      re_q.weight <= linear.gamma;
      re_q.prior <= linear.prior;
      re_q.k_in <= linear.k_in;
    end
  end

  assign busy_o = held_q || (flight_q != '0);

  // ---------------------------------------------------------------------------
  // Layer terms
  // ---------------------------------------------------------------------------

  // The metric of level j is w xt^2 - 2^11 a_j w xt + 2^20 a_j^2 w. The last
  // term is split at bit 28: its low byte joins the rounding half ahead of the
  // shift and the rest is added after it, so the sum equals
  // rnd(w (xt - 1024 a_j)^2, 28) exactly.
  logic  [Stages-1:0] valid_q;
  side_t [Stages-1:0] side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    side_t side;
    side.ctx = re_q.ctx;
    side.layer = layer_q;
    side.last = issue_last;
    side.modulation = re_q.modulation;
    if (issue) begin
      side_q[0] <= side;
    end
    for (int unsigned stage = 1; stage < Stages; stage++) begin
      if (valid_q[stage-1]) begin
        side_q[stage] <= side_q[stage-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // A priori costs, beside stages 1 to 4
  // ---------------------------------------------------------------------------

  // The cost of level j on an axis is the sum of the weights rnd(|la| K_in, 8) of the
  // axis bits whose a priori sign disagrees with the bit of level j. A zero byte has zero
  // weight, so the sign bit alone decides.
  logic [MaxBits-1:0][LlrW-1:0] prior_byte_q;
  logic [KinW-1:0] prior_k_in_q;
  logic [MaxBits-1:0][LlrW-1:0] prior_late_q;
  logic [KinW-1:0] prior_k_late_q;
  logic [MaxBits-1:0][PriorWeightW-1:0] prior_weight_q;
  logic [MaxBits-1:0] prior_negative_q;
  logic [1:0][MaxLevels-1:0][MetricW-1:0] prior_cost_q;

  // Carry a copy of the modulation for these stages
  // The copy halves the load of the modulation decode at stage 4. The attribute stops
  // synthesis from joining it with the side pipeline.
  (* keep *) vol_mod_e prior_mod_q;
  (* keep *) vol_mod_e [1:0] prior_mod_late_q;

  // Stage 1: pick the bytes of the layer
  always_ff @(posedge clk_i) begin
    int unsigned q;
    q = int'(bits_per_sym(re_q.modulation));
    if (issue) begin
      for (int unsigned b = 0; b < MaxBits; b++) begin
        prior_byte_q[b] <= (b < q) ? re_q.prior[int'(layer_q)*q+b] : '0;
      end
      prior_k_in_q <= re_q.k_in;
      prior_mod_q  <= re_q.modulation;
    end
  end

  // Stages 2 to 4 load in every cycle, because their valid travels beside them
  always_ff @(posedge clk_i) begin
    logic [MetricW-1:0] sum;
    int unsigned q;
    prior_late_q <= prior_byte_q;
    prior_k_late_q <= prior_k_in_q;
    prior_mod_late_q <= {prior_mod_late_q[0], prior_mod_q};

    // Stage 3: weigh each byte
    for (int unsigned b = 0; b < MaxBits; b++) begin
      prior_weight_q[b]   <= prior_weight(prior_late_q[b], prior_k_late_q);
      prior_negative_q[b] <= prior_late_q[b][LlrW-1];
    end

    // Stage 4: add the disagreeing weights of every level
    // Four weights of PriorWeightW bits fit the metric width, so the sum needs no ceiling.
    q = int'(bits_per_sym(prior_mod_late_q[1]));
    for (int unsigned axis = 0; axis < 2; axis++) begin
      for (int unsigned j = 0; j < MaxLevels; j++) begin
        sum = '0;
        for (int unsigned m = 0; m < 4; m++) begin
          if (2 * m < q && LevelBits[prior_mod_late_q[1]][j][m] != prior_negative_q[2*m+axis]) begin
            sum = sum + MetricW'(prior_weight_q[2*m+axis]);
          end
        end
        prior_cost_q[axis][j] <= sum;
      end
    end
  end

  // Stage 1: square the estimate and form w xt in halves
  logic [1:0][SquareW-1:0] square_q;
  logic signed [1:0][1:0][SlopePartW-1:0] slope_part_q;  // [axis][hi/lo]
  logic [LinWeightW-1:0] weight_q;

  always_ff @(posedge clk_i) begin
    logic [LinWeightW-1:0] weight;
    logic signed [LinWeightW-WeightLowW:0] weight_high;
    logic signed [WeightLowW:0] weight_low;
    if (issue) begin
      weight = re_q.weight[layer_q];
      weight_high = {1'b0, weight[LinWeightW-1:WeightLowW]};
      weight_low = {1'b0, weight[WeightLowW-1:0]};
      weight_q <= weight;
      for (int unsigned axis = 0; axis < 2; axis++) begin
        logic signed [ShatW-1:0] estimate;
        estimate = re_q.xlin[layer_q][axis];
        square_q[axis] <= SquareW'(estimate * estimate);
        slope_part_q[axis][1] <= SlopePartW'(weight_high * estimate);
        slope_part_q[axis][0] <= SlopePartW'(weight_low * estimate);
      end
    end
  end

  // Stage 2: multiply the square by w in quarters, join w xt, and form a_j^2 w
  logic [1:0][1:0][1:0][PartW-1:0] const_part_q;  // [axis][square hi/lo][weight hi/lo]
  logic signed [1:0][SlopeW-1:0] slope_q;
  logic [Amps-1:0][AmpWeightW-1:0] amp_weight_q;

  always_ff @(posedge clk_i) begin
    logic [SquareW-SquareLowW-1:0] square_high;
    logic [SquareLowW-1:0] square_low;
    logic [LinWeightW-WeightLowW-1:0] weight_high;
    logic [WeightLowW-1:0] weight_low;
    weight_high = weight_q[LinWeightW-1:WeightLowW];
    weight_low  = weight_q[WeightLowW-1:0];
    for (int unsigned axis = 0; axis < 2; axis++) begin
      square_high = square_q[axis][SquareW-1:SquareLowW];
      square_low  = square_q[axis][SquareLowW-1:0];
      const_part_q[axis][1][1] <= PartW'(square_high * weight_high);
      const_part_q[axis][1][0] <= PartW'(square_high * weight_low);
      const_part_q[axis][0][1] <= PartW'(square_low * weight_high);
      const_part_q[axis][0][0] <= PartW'(square_low * weight_low);
      slope_q[axis] <= (SlopeW'($signed(
          slope_part_q[axis][1]
      )) <<< WeightLowW) + SlopeW'($signed(
          slope_part_q[axis][0]
      ));
    end
    for (int unsigned index = 0; index < Amps; index++) begin
      amp_weight_q[index] <= AmpWeightW'(weight_q) * AmpWeightW'((2 * index + 1) ** 2);
    end
  end

  // Stage 3: join the square term, form the odd multiples of w xt, and split
  // a_j^2 w at its low byte
  logic [1:0][ConstW-1:0] const_q;
  logic signed [1:0][Amps-1:0][MultW-1:0] mult_q;
  logic [Amps-1:0][AmpLowW:0] amp_round_q;
  logic [Amps-1:0][AmpWeightW-AmpLowW-1:0] amp_high_q;
  logic [MaxLevels-1:0][2:0] amp_index_q;
  logic [MaxLevels-1:0] amp_negative_q;

  always_ff @(posedge clk_i) begin
    // Decode the amplitude of every level here, so that the modulation does not fan out
    // into every adder of stage 4
    for (int unsigned j = 0; j < MaxLevels; j++) begin
      amp_index_q[j] <= AmpIndex[side_q[1].modulation][j];
      amp_negative_q[j] <= 32'(j) < 32'(levels_per_axis(side_q[1].modulation)) / 2;
    end
    for (int unsigned axis = 0; axis < 2; axis++) begin
      // Concatenate the high and low quarters, because they never overlap
      const_q[axis] <= ConstW'({const_part_q[axis][1][1], const_part_q[axis][0][0]}) +
          (ConstW'(const_part_q[axis][1][0]) << SquareLowW) +
          (ConstW'(const_part_q[axis][0][1]) << WeightLowW);
      for (int unsigned index = 0; index < Amps; index++) begin
        mult_q[axis][index] <= MultW'($signed(slope_q[axis])) * $signed(MultW'(2 * index + 1));
      end
    end
    for (int unsigned index = 0; index < Amps; index++) begin
      amp_round_q[index] <= (AmpLowW + 1)'(amp_weight_q[index][AmpLowW-1:0]) +
          (AmpLowW + 1)'(1 << (AmpLowW - 1));
      amp_high_q[index] <= amp_weight_q[index][AmpWeightW-1:AmpLowW];
    end
  end

  // Stage 4: subtract the slope term of every level and round by 2^28
  logic signed [1:0][MaxLevels-1:0][LevelTermW-1:0] level_q;
  logic [MaxLevels-1:0][AmpWeightW-AmpLowW-1:0] level_weight_q;

  always_ff @(posedge clk_i) begin
    logic signed [LevelSumW-1:0] sum;
    logic signed [MultW-1:0] slope_term;
    logic [LevelSumW-1:0] round_term;
    logic [2:0] index;
    for (int unsigned j = 0; j < MaxLevels; j++) begin
      index = amp_index_q[j];
      level_weight_q[j] <= amp_high_q[index];
      round_term = LevelSumW'(amp_round_q[index]) << (MetricShift - AmpLowW);
      for (int unsigned axis = 0; axis < 2; axis++) begin
        slope_term = mult_q[axis][index];
        if (amp_negative_q[j]) begin
          sum = LevelSumW'(const_q[axis]) + (LevelSumW'(slope_term) <<< 11) + round_term;
        end else begin
          sum = LevelSumW'(const_q[axis]) - (LevelSumW'(slope_term) <<< 11) + round_term;
        end
        level_q[axis][j] <= LevelTermW'(sum >>> MetricShift);
      end
    end
  end

  // Stage 5: add the rest of a_j^2 w, saturate, and add the prior
  logic out_valid_q;
  lin_t out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= valid_q[3];
    end
  end

  // Add the prior both to the distance and to the ceiling, so that the compare of the
  // distance only selects and no adder follows it
  always_ff @(posedge clk_i) begin
    logic signed [MetricSumW-1:0] distance;
    logic [FinalW-1:0] sum;
    logic [FinalW-1:0] capped;
    int unsigned levels;
    if (valid_q[3]) begin
      levels = int'(levels_per_axis(side_q[3].modulation));
      out_q.ctx   <= side_q[3].ctx;
      out_q.layer <= side_q[3].layer;
      out_q.last  <= side_q[3].last;
      for (int unsigned axis = 0; axis < 2; axis++) begin
        for (int unsigned j = 0; j < MaxLevels; j++) begin
          distance = MetricSumW'($signed(level_q[axis][j])) + MetricSumW'(level_weight_q[j]);
          sum = FinalW'(distance) + FinalW'(prior_cost_q[axis][j]);
          capped = FinalW'(MetricMax) + FinalW'(prior_cost_q[axis][j]);
          if (j >= levels) begin
            out_q.minima[axis][j] <= FinalMax;
          end else if (distance > MetricSumW'(MetricMax)) begin
            out_q.minima[axis][j] <= capped;
          end else begin
            out_q.minima[axis][j] <= sum;
          end
        end
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o = out_q;

`ifndef SYNTHESIS
  // Input held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   re_valid_i && !re_ready_o |=> re_valid_i && $stable(
      re_i
  ))
  else $error("vol_llr_lin: RE changed before it was taken");

  // Only linear REs, and the layers of an RE leave in order
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   take |-> re_i.re.tok.job.mode == ModeLinear)
  else $error("vol_llr_lin: RE of another mode");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_o && !out_o.last |=> out_valid_o && out_o.layer == $past(
      out_o.layer
  ) + 1'b1)
  else $error("vol_llr_lin: layers of an RE out of order");

  // A priori bytes only where the job has them
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   take && !re_i.re.tok.job.apriori_en |-> linear.prior == '0)
  else $error("vol_llr_lin: a priori bytes in a job without them");

  // Layers in flight never exceed the pipeline
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(flight_q) <= Stages + 1)
  else $error("vol_llr_lin: layer count out of range");
`endif

endmodule
