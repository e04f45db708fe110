// Table lines and slice thresholds of the cost stage

module vol_llr_cost_table
  import vol_pkg::*;
  import vol_trellis_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault,
    parameter int unsigned RecW = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [1:0] weigh_i,
    input logic [2:0] hold_load_i,
    input logic commit_i,
    // Only the job fields, labels and quadratic parts of the RE are read
    // verilator lint_off UNUSEDSIGNAL
    input vol_llr_re_t re_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [DataW-1:0] prior_i,
    input logic [RecW-1:0] way_rec_i,
    input vol_tab_dest_e way_dest_i,
    input logic [TabSlotW-1:0] way_slot_i,
    input logic [TabIndexW-1:0] way_lines_i,
    input logic [MaxOrders-1:0][MaxLayers-1:0][LW-1:0] l_diag_i,
    input logic [MaxOrders-1:0][5:0][1:0][LW-1:0] l_off_i,
    input logic [SliceOrders-1:0][1:0][DfeW-1:0] dfe_i,
    input logic [SliceOrders-1:0][IsqW-1:0] winv_m_i,
    input logic [SliceOrders-1:0][IsqExpW-1:0] winv_e_i,
    input logic [KinW-1:0] k_in_i,
    input logic [Mcq2W-1:0] mcq2_i,
    output logic tab_valid_o,
    output vol_tab_line_t tab_o,
    output logic fin_o,
    output logic [RecW-1:0] fin_rec_o,
    output logic fin_exact_o,
    output logic [MaxOrders-1:0][MetricW-1:0] thr_o,
    output logic slc_valid_o,
    output vol_tab_slice_t slc_o,
    output logic slc_last_o,
    output logic [RecW-1:0] slc_rec_o,
    output logic slice_valid_o,
    output logic [RecW-1:0] slice_rec_o
);

  localparam int unsigned Bytes = MaxLayers * MaxBits;
  localparam int unsigned ByteW = $clog2(Bytes);
  localparam int unsigned BiasRawW = Mcq2W + 8;
  localparam int unsigned BiasW = BiasRawW - 12;
  localparam int unsigned SumW = MetricW + 3;
  localparam int unsigned ThrSumW = MetricW + 4;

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

  // Store slot and record of the RE whose tables are written
  typedef struct packed {
    logic [RecW-1:0] rec;
    vol_tab_dest_e dest;
    logic [TabSlotW-1:0] slot;
    logic [TabIndexW-1:0] lines;  // lines less one
  } way_t;

  // Fields that the lines and thresholds read after the response
  typedef struct packed {
    way_t way;
    logic [2:0] nt;
    vol_mod_e modulation;
    logic slice_on;
    logic [MaxOrders-1:0][MaxLayers-1:0][LW-1:0] l_diag;
    logic [MaxOrders-1:0][5:0][1:0][LW-1:0] l_off;
    logic [SliceOrders-1:0][1:0][DfeW-1:0] dfe;
    logic [SliceOrders-1:0][IsqW-1:0] winv_m;
    logic [SliceOrders-1:0][IsqExpW-1:0] winv_e;
    logic [MaxOrders-1:0][MaxLayers-1:0][LabelW-1:0] nearest;
    logic [MaxOrders-1:0][MetricW-1:0] quad;
  } hold_t;

  // Levels of the nearest symbol at which a line's costs enter an ordering's threshold
  typedef struct packed {
    logic valid;
    logic [1:0][LevelW-1:0] levels;
  } thr_pick_t;

  // Record and store slot of a slice item
  typedef struct packed {
    logic [RecW-1:0] rec;
    logic [TabSlotW-1:0] slot;
  } slice_tag_t;

  logic need_prior;
  logic [2:0] re_nt;
  way_t way;

  assign need_prior = re_i.re.tok.job.apriori_en;
  assign re_nt = re_i.re.tok.job.nt;
  assign way = '{rec: way_rec_i, dest: way_dest_i, slot: way_slot_i, lines: way_lines_i};

  // ---------------------------------------------------------------------------
  // Weights, bias and hold
  // ---------------------------------------------------------------------------

  logic [Bytes-1:0][PriorWeightW-1:0] weight_q;
  logic [Bytes-1:0] positive_q;
  logic [Bytes-1:0] negative_q;
  logic [MaxLevels-1:0][BiasW-1:0] bias_q;
  hold_t hold_q;

  // Weigh each a priori byte and each bias level, half of the bytes per copy of the join
  always_ff @(posedge clk_i) begin
    logic signed [LlrW-1:0] la;
    logic [BiasRawW-1:0] bias_product;
    for (int unsigned k = 0; k < Bytes; k++) begin
      if (weigh_i[k/(Bytes/2)]) begin
        la = need_prior ? prior_i[8*k+:8] : '0;
        weight_q[k]   <= prior_weight(la, k_in_i);
        positive_q[k] <= !la[LlrW-1] && (la != '0);
        negative_q[k] <= la[LlrW-1];
      end
    end
    if (weigh_i[0]) begin
      for (int unsigned j = 0; j < MaxLevels; j++) begin
        bias_product = BiasRawW'(mcq2_i) * BiasRawW'(BiasFactor[re_i.re.tok.job.modulation][j]);
        bias_q[j] <= BiasW'((bias_product + BiasRawW'(2048)) >> 12);
      end
    end
  end

  // Keep the factors, labels and quadratic parts for the lines
  always_ff @(posedge clk_i) begin
    for (int t = 0; t < MaxOrders; t++) begin
      if (hold_load_i[t/2]) begin
        hold_q.l_off[t] <= l_off_i[t];
      end
    end
    if (hold_load_i[2]) begin
      hold_q.way <= way;
      hold_q.nt <= re_nt;
      hold_q.modulation <= re_i.re.tok.job.modulation;
      hold_q.slice_on <= (re_i.re.tok.job.mode == ModeExact) && (re_nt == 3'd2);
      hold_q.l_diag <= l_diag_i;
      hold_q.dfe <= dfe_i;
      hold_q.winv_m <= winv_m_i;
      hold_q.winv_e <= winv_e_i;
      hold_q.nearest <= re_i.nearest;
      hold_q.quad <= re_i.quad;
    end
  end

  // ---------------------------------------------------------------------------
  // Table lines, one per cycle after the response
  // ---------------------------------------------------------------------------

  logic line_on_q;
  logic [TabIndexW-1:0] line_index_q;
  logic line_last;
  logic [LayerW-1:0] line_layer;
  logic [1:0][MaxLevels-1:0][MetricW-1:0] line_cost;
  logic [1:0][LW-1:0] line_diag;
  logic [1:0][5:0][1:0][LW-1:0] line_fac;
  logic [1:0][DfeW-1:0] line_dfe;
  thr_pick_t [MaxOrders-1:0] thr_pick;
  thr_pick_t [MaxOrders-1:0] thr_pick_q;
  logic thr_first_q;
  logic [MaxOrders-1:0][MetricW-1:0] thr_quad_q;
  logic [MaxOrders-1:0][ThrSumW-1:0] thr_acc_q;
  logic [MaxOrders-1:0][ThrSumW-1:0] thr_sum;
  logic [MaxOrders-1:0][MetricW-1:0] thr_final;
  logic tab_valid_q;
  vol_tab_line_t tab_q;
  logic fin_q;
  logic [RecW-1:0] fin_rec_q;
  logic fin_exact_q;

  assign line_last  = line_on_q && (line_index_q == hold_q.way.lines);
  assign line_layer = line_index_q[LayerW-1:0];

  // Write no lines for a linear RE, whose record carries its a priori bytes instead
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_on_q    <= 1'b0;
      line_index_q <= '0;
    end else if (commit_i) begin
      line_on_q    <= way.dest != TabLinear;
      line_index_q <= '0;
    end else if (line_last) begin
      line_on_q <= 1'b0;
    end else if (line_on_q) begin
      line_index_q <= line_index_q + 1'b1;
    end
  end

  // Add the disagreeing bit weights of the line's layer to the bias
  always_comb begin
    int unsigned levels;
    int unsigned q;
    int unsigned byte_index;
    logic [ByteW-1:0] byte_select;
    logic [SumW-1:0] sum;
    logic bit_value;
    line_cost = '0;
    levels = int'(levels_per_axis(hold_q.modulation));
    q = int'(bits_per_sym(hold_q.modulation));
    for (int unsigned axis = 0; axis < 2; axis++) begin
      for (int unsigned j = 0; j < MaxLevels; j++) begin
        sum = SumW'(bias_q[j]);
        for (int unsigned m = 0; m < 4; m++) begin
          byte_index  = int'(line_layer) * q + 2 * m + axis;
          byte_select = ByteW'(byte_index);
          bit_value   = LevelBits[hold_q.modulation][j][m];
          if (2 * m < q && byte_index < Bytes) begin
            if ((positive_q[byte_select] && bit_value) || (negative_q[byte_select] && !bit_value)) begin
              sum = sum + SumW'(weight_q[byte_select]);
            end
          end
        end
        if (j < levels) begin
          line_cost[axis][j] = (sum > SumW'(MetricMax)) ? MetricMax : MetricW'(sum);
        end
      end
    end
  end

  // Pick the pivots and factors of the line
  always_comb begin
    // Only the ordering, depth and partial sum fields of a step are read
    // verilator lint_off UNUSEDSIGNAL
    vol_tr_step_t info;
    // verilator lint_on UNUSEDSIGNAL
    logic [5:0][1:0][LW-1:0] l_off;
    logic order;
    info = '0;
    l_off = '0;
    order = 1'b0;
    line_diag = '0;
    line_fac = '0;
    line_dfe = '0;
    if (hold_q.way.dest == TabDrive) begin
      for (int half = 0; half < 2; half++) begin
        info = step_info(hold_q.nt, {line_index_q, 1'(half)});
        line_diag[half] = hold_q.l_diag[info.order][info.depth];
        for (int q = 0; q < TrParts; q++) begin
          l_off = hold_q.l_off[info.out_order[q]];
          if (info.out_valid[q]) begin
            line_fac[half][q] = factor_at(l_off, info.out_row[q], info.depth);
          end
          if (q >= 2 && info.out_rebuild[q]) begin
            line_fac[half][q+2] = factor_at(l_off, info.out_row[q], info.depth - 2'd1);
          end
        end
      end
    end else begin
      order = line_index_q[0];
      line_diag[0] = hold_q.l_diag[order][0];
      line_diag[1] = hold_q.l_diag[order][1];
      line_fac[0][0] = hold_q.l_off[order][0];
      line_dfe = hold_q.dfe[order];
    end
  end

  // Find, per ordering, the depth of the line's layer and the levels of its nearest symbol
  always_comb begin
    for (int t = 0; t < MaxOrders; t++) begin
      thr_pick[t] = '0;
      for (int d = 0; d < MaxLayers; d++) begin
        if (d < int'(hold_q.nt) && 32'(line_index_q) < 32'(hold_q.nt) && order_layer(
                hold_q.nt, OrderW'(t), 2'(d)
            ) == line_layer) begin
          thr_pick[t].valid  = 1'b1;
          thr_pick[t].levels = label_levels(hold_q.nearest[t][d], hold_q.modulation);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_on_q) begin
      thr_pick_q  <= thr_pick;
      thr_first_q <= line_index_q == '0;
      thr_quad_q  <= hold_q.quad;
    end
  end

  // Add the registered line's costs at those levels, a cycle behind the line
  always_comb begin
    for (int t = 0; t < MaxOrders; t++) begin
      thr_sum[t] = thr_first_q ? ThrSumW'(thr_quad_q[t]) : thr_acc_q[t];
      if (thr_pick_q[t].valid) begin
        thr_sum[t] = thr_sum[t] + ThrSumW'(tab_q.cost[0][thr_pick_q[t].levels[0]]) +
            ThrSumW'(tab_q.cost[1][thr_pick_q[t].levels[1]]);
      end
      thr_final[t] = (thr_sum[t] > ThrSumW'(MetricMax)) ? MetricMax : thr_sum[t][MetricW-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (tab_valid_q) begin
      thr_acc_q <= thr_sum;
    end
  end

  // Register every line on its way out
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tab_valid_q <= 1'b0;
      fin_q       <= 1'b0;
    end else begin
      tab_valid_q <= line_on_q;
      fin_q       <= line_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_on_q) begin
      tab_q.dest <= hold_q.way.dest;
      tab_q.slot <= hold_q.way.slot;
      tab_q.index <= line_index_q;
      tab_q.cost_valid <= 32'(line_index_q) < 32'(hold_q.nt);
      tab_q.cost <= line_cost;
      tab_q.diag <= line_diag;
      tab_q.fac <= line_fac;
      tab_q.dfe <= line_dfe;
    end
    if (line_last) begin
      fin_rec_q   <= hold_q.way.rec;
      fin_exact_q <= hold_q.way.dest == TabSweep;
    end
  end

  assign tab_valid_o = tab_valid_q;
  assign tab_o = tab_q;
  assign fin_o = fin_q;
  assign fin_rec_o = fin_rec_q;
  assign fin_exact_o = fin_exact_q;
  assign thr_o = thr_final;

  // ---------------------------------------------------------------------------
  // Slice thresholds
  // ---------------------------------------------------------------------------

  logic slice_start;
  logic [1:0][1:0][3:0][PriorWeightW-1:0] slice_weight;
  logic [1:0][1:0][MaxLevels-1:0][3:0] slice_select;
  logic [1:0][IsqW-1:0] slice_winv_m;
  logic [1:0][IsqExpW-1:0] slice_winv_e;
  logic slice_ready;
  logic slice_valid;
  slice_tag_t slice_tag;
  slice_tag_t slice_tag_in;
  logic slice_order;
  logic slice_axis;
  logic slice_last;
  logic [MaxLevels-2:0][ZW-1:0] slice_threshold;
  logic [MaxLevels-2:0][ZW-1:0] slice_axis0_q;
  logic slc_valid_q;
  logic slc_last_q;
  logic [RecW-1:0] slc_rec_q;
  vol_tab_slice_t slc_q;

  // Start the slice of an exact RE with its first line
  assign slice_start = line_on_q && (line_index_q == '0) && (hold_q.way.dest == TabSweep);
  assign slice_tag_in.rec = hold_q.way.rec;
  assign slice_tag_in.slot = hold_q.way.slot;

  // Pick the prior bits of the layer that each ordering slices
  // Single-layer REs get no prior bits, so their thresholds are the midpoints between levels.
  always_comb begin
    int unsigned levels;
    int unsigned q;
    logic [ByteW-1:0] byte_select;
    logic bit_value;
    slice_weight = '0;
    slice_select = '0;
    levels = int'(levels_per_axis(hold_q.modulation));
    q = int'(bits_per_sym(hold_q.modulation));
    for (int unsigned order = 0; order < 2; order++) begin
      slice_winv_m[order] = hold_q.slice_on ? hold_q.winv_m[order] : '0;
      slice_winv_e[order] = hold_q.slice_on ? hold_q.winv_e[order] : '0;
      for (int unsigned axis = 0; axis < 2; axis++) begin
        for (int unsigned m = 0; m < 4; m++) begin
          byte_select = ByteW'((1 - order) * q + 2 * m + axis);
          bit_value   = 1'b0;
          if (hold_q.slice_on && 2 * m < q) begin
            slice_weight[order][axis][m] = weight_q[byte_select];
            for (int unsigned j = 0; j < MaxLevels; j++) begin
              bit_value = LevelBits[hold_q.modulation][j][m];
              if (j < levels) begin
                slice_select[order][axis][j][m] = (positive_q[byte_select] && bit_value) ||
                    (negative_q[byte_select] && !bit_value);
              end
            end
          end
        end
      end
    end
  end

  vol_llr_slice #(
      .Cfg  (Cfg),
      .tag_t(slice_tag_t)
  ) u_slice (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (slice_start),
      .ready_o     (slice_ready),
      .modulation_i(hold_q.modulation),
      .weight_i    (slice_weight),
      .select_i    (slice_select),
      .winv_m_i    (slice_winv_m),
      .winv_e_i    (slice_winv_e),
      .tag_i       (slice_tag_in),
      .valid_o     (slice_valid),
      .tag_o       (slice_tag),
      .order_o     (slice_order),
      .axis_o      (slice_axis),
      .last_o      (slice_last),
      .threshold_o (slice_threshold)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slc_valid_q <= 1'b0;
      slc_last_q  <= 1'b0;
    end else begin
      slc_valid_q <= slice_valid && slice_axis;
      slc_last_q  <= slice_valid && slice_last;
    end
  end

  always_ff @(posedge clk_i) begin
    // Keep axis I and send an ordering's two axes as one item, so that the sweep store
    // takes one word per ordering
    if (slice_valid && !slice_axis) begin
      slice_axis0_q <= slice_threshold;
    end
    if (slice_valid && slice_axis) begin
      slc_q.slot <= slice_tag.slot;
      slc_q.order <= slice_order;
      slc_q.threshold <= {slice_threshold, slice_axis0_q};
      slc_rec_q <= slice_tag.rec;
    end
  end

  assign slc_valid_o = slc_valid_q;
  assign slc_o = slc_q;
  assign slc_last_o = slc_last_q;
  assign slc_rec_o = slc_rec_q;
  assign slice_valid_o = slice_valid;
  assign slice_rec_o = slice_tag.rec;

`ifndef SYNTHESIS
  // Lines of one RE leave back to back with rising index, and the slice is free at its start
  assert property (@(posedge clk_i) disable iff (!rst_ni) line_on_q && !line_last |=>
                   line_on_q && line_index_q == $past(
      line_index_q
  ) + 1'b1)
  else $error("vol_llr_cost_table: table lines of an RE broken up");
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_i |-> !line_on_q || line_last)
  else $error("vol_llr_cost_table: response while the lines of the RE before are out");
  assert property (@(posedge clk_i) disable iff (!rst_ni) slice_start |-> slice_ready)
  else $error("vol_llr_cost_table: slice started while busy");

  // Linear REs write no lines
  assert property (@(posedge clk_i) disable iff (!rst_ni) line_on_q |-> hold_q.way.dest != TabLinear)
  else $error("vol_llr_cost_table: table line of a linear RE");
`endif

endmodule
