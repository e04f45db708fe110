// Trellis search definitions

package vol_trellis_pkg;

  import vol_pkg::*;

  // Context sizes
  localparam int unsigned TrContexts = 16;
  localparam int unsigned TrCtxW = $clog2(TrContexts);

  // Steps of an RE at the most layers. The two orderings of a pair share all
  // but their last two depths, so NT orderings take NT^2/2 + NT steps, and every
  // step but the NT last-depth steps leaves a survivor set.
  localparam int unsigned TrSteps = MaxLayers * MaxLayers / 2 + MaxLayers;
  localparam int unsigned TrStepW = $clog2(TrSteps);
  localparam int unsigned TrPairW = $clog2((TrSteps + 1) / 2);  // steps are stored two to a word
  localparam int unsigned TrSets = TrSteps - MaxLayers;
  localparam int unsigned TrSetW = $clog2(TrSets);

  localparam int unsigned TrSlots = 16;
  localparam int unsigned TrParts = 4;
  localparam int unsigned TrPassW = 6;

  // Exact partial sum, three products of a factor and an amplitude
  localparam int unsigned TrPartW = ProdW + 2;

  // Cycles from a step's survivors to its partial sums in memory
  localparam int unsigned TrMacLatency = 6;

  // Step of one RE, fixed per layer count
  typedef struct packed {
    logic exists;
    logic last;  // last depth of its ordering
    logic shared;  // depth searched once for an ordering pair
    logic [OrderW-1:0] order;  // ordering of the rows, target and pivot
    logic [1:0] depth;  // depth less one
    logic [LayerW-1:0] layer;
    logic [TrStepW-1:0] parent;
    logic part_src;  // lane part from part 0 or part 2 of the parent
    logic [TrParts-1:0] out_valid;
    logic [TrParts-1:0][OrderW-1:0] out_order;
    logic [TrParts-1:0][1:0] out_row;  // depth of the row less one
    logic [TrParts-1:0] out_base;  // add the parent's part out_base_src
    logic [TrParts-1:0][1:0] out_base_src;
    logic [TrParts-1:0] out_rebuild;  // add the row's factor of the previous depth times its symbol
  } vol_tr_step_t;

  // Opaque tag of a step through the selection and the last depth
  typedef struct packed {
    logic [TrCtxW-1:0] ctx;
    logic [TrStepW-1:0] step;
    logic [2:0] nt;
    vol_mod_e modulation;
    logic [2:0] ulog2;
  } vol_tr_meta_t;

  // Step header in memory
  typedef struct packed {
    logic [1:0][CW-1:0] c;
    logic [LW-1:0] l_diag;
  } vol_tr_head_t;

  // Factors of the partial sum update: parts 0 to 3, then the rebuild of parts 2 and 3
  typedef logic [5:0][1:0][LW-1:0] vol_tr_fac_t;

  // Survivor slot as the lanes read it
  typedef struct packed {
    logic present;
    logic [MetricW-1:0] metric;
    logic [1:0][1:0][ProdW-1:0] part;  // parts 0 and 2, saturated
  } vol_tr_lane_slot_t;

  typedef vol_tr_lane_slot_t [TrSlots-1:0] vol_tr_lane_set_t;

  // Survivor slot without part 2, as the set store keeps it and a pass reads it
  typedef struct packed {
    logic present;
    logic [MetricW-1:0] metric;
    logic [1:0][ProdW-1:0] part;
  } vol_tr_slot_t;

  // Pass of a step through the stages of the drive
  typedef struct packed {
    logic first;
    logic last;
    logic [TrPassW-1:0] pass;
    vol_tr_step_t info;
    vol_tr_meta_t meta;
    logic [2:0] slots_log2;
    logic [4:0] pd;
    logic purge_en;
    logic [MetricW-1:0] threshold;
  } vol_tr_token_t;

  // Layer at a depth of an ordering
  function automatic logic [LayerW-1:0] order_layer(logic [2:0] nt, logic [OrderW-1:0] order,
                                                    logic [1:0] depth);
    logic [3:0][1:0] layers;
    case (nt)
      3'd2: layers = (order == 2'd0) ? {2'd3, 2'd2, 2'd1, 2'd0} : {2'd3, 2'd2, 2'd0, 2'd1};
      3'd3: begin
        case (order)
          2'd0: layers = {2'd3, 2'd2, 2'd1, 2'd0};
          2'd1: layers = {2'd3, 2'd1, 2'd2, 2'd0};
          default: layers = {2'd3, 2'd0, 2'd2, 2'd1};
        endcase
      end
      3'd4: begin
        case (order)
          2'd0: layers = {2'd3, 2'd2, 2'd1, 2'd0};
          2'd1: layers = {2'd2, 2'd3, 2'd1, 2'd0};
          2'd2: layers = {2'd1, 2'd0, 2'd3, 2'd2};
          default: layers = {2'd0, 2'd1, 2'd3, 2'd2};
        endcase
      end
      default: layers = {2'd3, 2'd2, 2'd1, 2'd0};
    endcase
    return layers[depth];
  endfunction

  // Steps of an RE
  function automatic logic [TrStepW-1:0] step_count(logic [2:0] nt);
    case (nt)
      3'd2: return 4'd4;
      3'd3: return 4'd8;
      3'd4: return 4'd12;
      default: return 4'd1;
    endcase
  endfunction

  // The table helpers take int arguments and keep their low bits
  // verilator lint_off UNUSEDSIGNAL

  // Fill the common fields of a step
  function automatic vol_tr_step_t make_step(logic [2:0] nt, int order, int depth, int parent,
                                             int part_src, logic shared);
    vol_tr_step_t step;
    step = '0;
    step.exists = 1'b1;
    step.last = (depth + 1 == int'(nt));
    step.shared = shared;
    step.order = OrderW'(order);
    step.depth = 2'(depth);
    step.layer = order_layer(nt, OrderW'(order), 2'(depth));
    step.parent = TrStepW'(parent);
    step.part_src = part_src != 0;
    return step;
  endfunction

  // Add one partial sum that the survivors of a step keep
  function automatic vol_tr_step_t add_part(vol_tr_step_t step_in, int part, int order, int row,
                                            int base_src, logic rebuild);
    vol_tr_step_t step;
    step = step_in;
    step.out_valid[part] = 1'b1;
    step.out_order[part] = OrderW'(order);
    step.out_row[part] = 2'(row);
    step.out_base[part] = base_src > 0;
    step.out_base_src[part] = 2'(base_src);
    step.out_rebuild[part] = rebuild;
    return step;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  // Step table: ordering, depth, parent and the partial sums kept after the step
  // Part 0 and part 2 of a survivor set feed the lanes of its children, parts 1 to 3 the
  // update of its children. A branch after a shared depth rebuilds the second ordering's
  // parts from the parent's symbol.
  function automatic vol_tr_step_t step_info(logic [2:0] nt, logic [TrStepW-1:0] index);
    vol_tr_step_t s;
    s = '0;
    case (nt)
      3'd1: begin
        if (index == 4'd0) s = make_step(nt, 0, 0, 0, 0, 1'b0);
      end
      3'd2: begin
        case (index)
          4'd0: s = add_part(make_step(nt, 0, 0, 0, 0, 1'b0), 0, 0, 1, 0, 1'b0);
          4'd1: s = add_part(make_step(nt, 1, 0, 0, 0, 1'b0), 0, 1, 1, 0, 1'b0);
          4'd2: s = make_step(nt, 0, 1, 0, 0, 1'b0);
          4'd3: s = make_step(nt, 1, 1, 1, 0, 1'b0);
          default: s = '0;
        endcase
      end
      3'd3: begin
        case (index)
          4'd0: begin
            s = make_step(nt, 0, 0, 0, 0, 1'b1);
            s = add_part(s, 0, 0, 1, 0, 1'b0);
            s = add_part(s, 1, 0, 2, 0, 1'b0);
            s = add_part(s, 2, 1, 1, 0, 1'b0);
            s = add_part(s, 3, 1, 2, 0, 1'b0);
          end
          4'd1: begin
            s = make_step(nt, 2, 0, 0, 0, 1'b0);
            s = add_part(s, 0, 2, 1, 0, 1'b0);
            s = add_part(s, 1, 2, 2, 0, 1'b0);
          end
          4'd2: s = add_part(make_step(nt, 0, 1, 0, 0, 1'b0), 0, 0, 2, 1, 1'b0);
          4'd3: s = add_part(make_step(nt, 1, 1, 0, 1, 1'b0), 0, 1, 2, 3, 1'b0);
          4'd4: s = add_part(make_step(nt, 2, 1, 1, 0, 1'b0), 0, 2, 2, 1, 1'b0);
          4'd5: s = make_step(nt, 0, 2, 2, 0, 1'b0);
          4'd6: s = make_step(nt, 1, 2, 3, 0, 1'b0);
          4'd7: s = make_step(nt, 2, 2, 4, 0, 1'b0);
          default: s = '0;
        endcase
      end
      3'd4: begin
        case (index)
          4'd0, 4'd1: begin
            s = make_step(nt, 2 * int'(index), 0, 0, 0, 1'b1);
            s = add_part(s, 0, 2 * int'(index), 1, 0, 1'b0);
            s = add_part(s, 1, 2 * int'(index), 2, 0, 1'b0);
            s = add_part(s, 2, 2 * int'(index), 3, 0, 1'b0);
          end
          4'd2, 4'd3: begin
            s = make_step(nt, 2 * (int'(index) - 2), 1, int'(index) - 2, 0, 1'b1);
            s = add_part(s, 0, 2 * (int'(index) - 2), 2, 1, 1'b0);
            s = add_part(s, 1, 2 * (int'(index) - 2), 3, 2, 1'b0);
            s = add_part(s, 2, 2 * (int'(index) - 2) + 1, 2, 0, 1'b1);
            s = add_part(s, 3, 2 * (int'(index) - 2) + 1, 3, 0, 1'b1);
          end
          4'd4, 4'd5, 4'd6, 4'd7: begin
            s = make_step(nt, int'(index) - 4, 2, (int'(index) - 4) / 2 + 2, (int'(index) % 2) * 2,
                          1'b0);
            s = add_part(s, 0, int'(index) - 4, 3, (int'(index) % 2 == 0) ? 1 : 3, 1'b0);
          end
          4'd8, 4'd9, 4'd10, 4'd11: s = make_step(nt, int'(index) - 8, 3, int'(index) - 4, 0, 1'b0);
          default: s = '0;
        endcase
      end
      default: s = '0;
    endcase
    return s;
  endfunction

  // Steps that start from the survivors of a step
  function automatic logic [TrSteps-1:0] step_children(logic [2:0] nt, logic [TrStepW-1:0] index);
    logic [TrSteps-1:0] children;
    children = '0;
    for (int child = 0; child < TrSteps; child++) begin
      if (step_info(
              nt, TrStepW'(child)
          ).exists && step_info(
              nt, TrStepW'(child)
          ).depth != 2'd0 && step_info(
              nt, TrStepW'(child)
          ).parent == index) begin
        children[child] = 1'b1;
      end
    end
    return children;
  endfunction

  // Steps with a child that reads part 2
  function automatic logic step_splits(logic [2:0] nt, logic [TrStepW-1:0] index);
    logic splits;
    logic [TrSteps-1:0] children;
    splits   = 1'b0;
    children = step_children(nt, index);
    for (int child = 0; child < TrSteps; child++) begin
      if (children[child] && step_info(nt, TrStepW'(child)).part_src) begin
        splits = 1'b1;
      end
    end
    return splits;
  endfunction

  // Steps that read part 2
  function automatic logic [TrSteps-1:0] step_part2(logic [2:0] nt);
    logic [TrSteps-1:0] steps;
    for (int index = 0; index < TrSteps; index++) begin
      steps[index] = step_info(nt, TrStepW'(index)).exists &&
          step_info(nt, TrStepW'(index)).depth != 2'd0 && step_info(nt, TrStepW'(index)).part_src;
    end
    return steps;
  endfunction

  // Steps at depth one
  function automatic logic [TrSteps-1:0] step_roots(logic [2:0] nt);
    return (nt == 3'd1) ? TrSteps'(1) : TrSteps'(3);
  endfunction

  // Last-depth steps
  function automatic logic [TrSteps-1:0] step_lasts(logic [2:0] nt);
    logic [TrSteps-1:0] lasts;
    for (int index = 0; index < TrSteps; index++) begin
      lasts[index] = step_info(nt, TrStepW'(index)).last;
    end
    return lasts;
  endfunction

  // Steps at one depth
  function automatic logic [TrSteps-1:0] step_depths(logic [2:0] nt, logic [1:0] depth);
    logic [TrSteps-1:0] steps;
    for (int index = 0; index < TrSteps; index++) begin
      steps[index] = step_info(nt, TrStepW'(index)).exists &&
          step_info(nt, TrStepW'(index)).depth == depth;
    end
    return steps;
  endfunction

  // Amplitude of a level, 2j - (L - 1)
  function automatic logic signed [4:0] level_amp(logic [LevelW-1:0] level, vol_mod_e modulation);
    return 5'(2 * int'(level)) - 5'(int'(levels_per_axis(modulation)) - 1);
  endfunction

  // Level of the axis bits of a label, [modulation][axis bits]
  typedef logic [3:0][15:0][LevelW-1:0] axis_tab_t;

  function automatic axis_tab_t axis_table();
    axis_tab_t table_out;
    for (int m = 0; m < 4; m++) begin
      for (int bits = 0; bits < 16; bits++) begin
        table_out[m][bits] = axis_level(4'(bits), vol_mod_e'(m));
      end
    end
    return table_out;
  endfunction

  localparam axis_tab_t AxisLevel = axis_table();

  // Level pair of a label. The label is first shifted to the top of its
  // word, so that every axis bit sits at a fixed place and the unused places
  // read as zero.
  function automatic logic [1:0][LevelW-1:0] label_levels(logic [LabelW-1:0] label,
                                                          vol_mod_e modulation);
    logic [1:0][LevelW-1:0] levels;
    logic [LabelW-1:0] top;
    logic [3:0] bits;
    top = label << (LabelW - 2 * (int'(modulation) + 1));
    for (int axis = 0; axis < 2; axis++) begin
      for (int i = 0; i < 4; i++) begin
        bits[i] = top[LabelW-1-2*i-axis];
      end
      levels[axis] = AxisLevel[modulation][bits];
    end
    return levels;
  endfunction

  // Factor l(row, col) of an ordering, row below col. The factors are padded
  // to the index range, so that an index past them reads zero.
  function automatic logic [1:0][LW-1:0] factor_at(logic [5:0][1:0][LW-1:0] l_off, logic [1:0] row,
                                                   logic [1:0] col);
    logic [2:0] index;
    logic [7:0][1:0][LW-1:0] padded;
    index  = 3'((int'(row) * (int'(row) - 1)) / 2 + int'(col));
    padded = (8 * 2 * LW)'(l_off);
    return padded[index];
  endfunction

endpackage
