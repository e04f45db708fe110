// Trellis last-depth reduction

module vol_trellis_last
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault,
    parameter type meta_t = logic
) (
    input logic clk_i,
    input logic rst_ni,
    input logic in_valid_i,
    input vol_last_head_t in_head_i,
    // Copies of in_head_i.modulation, one per eight of the first half of the lanes
    input vol_mod_e [Cfg.lanes/16-1:0] in_mod_i,
    input meta_t in_meta_i,
    input logic [Cfg.lanes-1:0][FinalW-1:0] in_metric_i,
    input logic [Cfg.lanes-1:0] in_absent_i,
    output logic out_valid_o,
    output logic [MaxPoints/8-1:0] out_take_o,
    output meta_t out_meta_o,
    output logic [MaxPoints-1:0][FinalW-1:0] out_grid_o,
    output logic [7:0] out_recover_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned LanesLog2 = $clog2(Lanes);
  localparam int unsigned KeyW = FinalW;
  localparam int unsigned Mods = 4;
  localparam int unsigned Groups = 16;
  localparam int unsigned Latency = 3;
  localparam int unsigned GroupPoints = 8;
  localparam int unsigned PointGroups = MaxPoints / GroupPoints;

  // Passes that one slot of 256-QAM spans, and the pass bits that pick its segment
  localparam int unsigned Segments = (MaxPoints > Lanes) ? MaxPoints / Lanes : 1;
  localparam int unsigned SegW = (Segments > 1) ? $clog2(Segments) : 1;

  // A step holds at most 16 slots, so QPSK reads the first 64 lanes on a chain of its own
  localparam bit QpskChain = Lanes > 64;
  localparam int unsigned MainLen1 = Lanes / 4;
  localparam int unsigned QpskLen1 = QpskChain ? 16 : MainLen1;

  if (Lanes != 64 && Lanes != 256) begin : g_lanes_check
    $error("vol_trellis_last: the folds are laid out for 64 or 256 lanes");
  end

  typedef struct packed {
    logic first;
    logic last;
    logic [Mods-1:0] mod_sel;
    logic [4:0] states;
    logic purge_en;
  } step_t;

  typedef logic [Lanes-1:0][KeyW-1:0] key_list_t;

  // Lane order of each grid entry and its segment, with the entries that a modulation uses
  typedef struct packed {
    logic [Mods-1:0] used;
    logic [Mods-1:0][LanesLog2-1:0] lane;
    logic [Mods-1:0][SegW-1:0] segment;
    logic [Mods-1:0][3:0] group;
  } grid_map_t;

  function automatic logic [Mods-1:0][2:0] fold_depths();
    logic [Mods-1:0][2:0] depths;
    int unsigned points;
    for (int unsigned mod = 0; mod < Mods; mod++) begin
      points = 4 << (2 * mod);
      depths[mod] = '0;
      if (QpskChain && mod == 0) begin
        depths[mod] = 3'd4;
      end else begin
        for (int unsigned depth = 1; depth <= 4; depth++) begin
          if ((points << depth) <= Lanes) begin
            depths[mod] = 3'(depth);
          end
        end
      end
    end
    return depths;
  endfunction

  // Folding levels per modulation, down to one entry per symbol
  localparam logic [Mods-1:0][2:0] FoldDepth = fold_depths();

  function automatic logic [Mods-1:0] deep_folds();
    logic [Mods-1:0] deep;
    for (int mod = 0; mod < Mods; mod++) begin
      deep[mod] = FoldDepth[mod] > 3'd2;
    end
    return deep;
  endfunction

  localparam logic [Mods-1:0] DeepFolds = deep_folds();

  // First two axis bits of a level, inverting the level mapping
  function automatic logic [1:0] level_top_bits(int unsigned level, int unsigned mod);
    logic [1:0] bits;
    bits = '0;
    for (int unsigned value = 0; value < (2 << mod); value++) begin
      if (32'(axis_level(4'(value), vol_mod_e'(mod))) == level) begin
        bits = 2'(value);
      end
    end
    return bits;
  endfunction

  // Pass bits that select the segment of a symbol
  function automatic logic [SegW-1:0] segment_mask(int unsigned mod);
    int unsigned points;
    points = 4 << (2 * mod);
    return (points > Lanes) ? SegW'(points / Lanes - 1) : '0;
  endfunction

  function automatic grid_map_t grid_entry(int unsigned grid);
    grid_map_t entry;
    int unsigned level_i;
    int unsigned level_q;
    int unsigned levels;
    int unsigned symbol;
    logic [1:0] bits_i;
    logic [1:0] bits_q;
    entry   = '0;
    level_i = grid / 16;
    level_q = grid % 16;
    for (int unsigned mod = 0; mod < Mods; mod++) begin
      levels = 2 << mod;
      if (level_i < levels && level_q < levels) begin
        symbol = level_i * levels + level_q;
        bits_i = level_top_bits(level_i, mod);
        bits_q = level_top_bits(level_q, mod);
        entry.used[mod] = 1'b1;
        entry.lane[mod] = LanesLog2'(symbol % Lanes);
        entry.segment[mod] = SegW'(symbol / Lanes);
        entry.group[mod] = {bits_i[0], bits_q[0], bits_i[1], bits_q[1]};
      end
    end
    return entry;
  endfunction

  function automatic grid_map_t [MaxPoints-1:0] grid_map();
    grid_map_t [MaxPoints-1:0] entries;
    for (int unsigned grid = 0; grid < MaxPoints; grid++) begin
      entries[grid] = grid_entry(grid);
    end
    return entries;
  endfunction

  localparam grid_map_t [MaxPoints-1:0] GridMap = grid_map();

  // Least key of two, keeping the first on a tie
  function automatic logic [KeyW-1:0] least(logic [KeyW-1:0] first, logic [KeyW-1:0] second);
    return (second < first) ? second : first;
  endfunction

  typedef struct packed {
    key_list_t key;
    logic [Lanes-1:0] above;
  } fold_t;

  // Fold two levels from the first width lanes into the first quarter
  function automatic fold_t fold_two(key_list_t key, logic [Lanes-1:0] above, int unsigned width);
    fold_t fold;
    int unsigned half;
    fold.key = key;
    fold.above = above;
    half = width;
    for (int level = 0; level < 2; level++) begin
      half = half / 2;
      for (int lane = 0; lane < Lanes / 2; lane++) begin
        if (lane < half) begin
          fold.key[lane]   = least(fold.key[lane], fold.key[lane+half]);
          fold.above[lane] = fold.above[lane] && fold.above[lane+half];
        end
      end
    end
    return fold;
  endfunction

  // ---------------------------------------------------------------------------
  // Step header and lane keys
  // ---------------------------------------------------------------------------

  logic in_step_q;
  logic [SegW-1:0] segment_q;
  logic [SegW-1:0] in_pass_segment;
  logic [SegW-1:0] in_segment_mask;
  logic [Segments-1:0] in_segment_sel;
  meta_t meta_hold_q;
  step_t in_step;
  meta_t in_meta_step;
  key_list_t in_key;
  logic [Lanes-1:0][MetricW-1:0] in_saturated;
  logic [Lanes-1:0] in_above;

  // Decode the modulation and segment here, ahead of the wide grid stage
  assign in_pass_segment = in_head_i.first ? '0 : segment_q;

  assign in_segment_mask = segment_mask(int'(in_head_i.modulation));
  assign in_segment_sel = Segments'(1) << (in_pass_segment & in_segment_mask);

  assign in_step = '{
          first: in_head_i.first,
          last: in_head_i.last,
          mod_sel: Mods'(1) << in_head_i.modulation,
          states: in_head_i.states,
          purge_en: in_head_i.purge_en
      };
  assign in_meta_step = in_head_i.first ? in_meta_i : meta_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_step_q <= 1'b0;
      segment_q <= '0;
    end else if (in_valid_i) begin
      in_step_q <= !in_head_i.last;
      segment_q <= in_pass_segment + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_head_i.first) begin
      meta_hold_q <= in_meta_i;
    end
  end

  // Key absent paths above every present one, and flag the paths above the threshold
  // The threshold is compared with the metric saturated at MetricMax, as at the other depths,
  // so a metric beyond MetricMax is not above a threshold of MetricMax.
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_key
    assign in_saturated[lane] = (in_metric_i[lane] > FinalW'(MetricMax)) ? MetricMax :
        in_metric_i[lane][MetricW-1:0];
    assign in_key[lane] = in_absent_i[lane] ? FinalMax : in_metric_i[lane];
    assign in_above[lane] = in_absent_i[lane] || in_saturated[lane] > in_head_i.threshold;
  end

  // ---------------------------------------------------------------------------
  // Fold the slots of a pass, two levels per stage
  // ---------------------------------------------------------------------------

  fold_t main_fold1;
  fold_t qpsk_fold1;
  fold_t fold1;

  // Fold the main chain from every lane and the QPSK chain from the first 64
  assign main_fold1 = fold_two(in_key, in_above, Lanes);
  assign qpsk_fold1 = fold_two(in_key, in_above, 64);

  // Pick the fold of each lane by the copy of the modulation of its eight lanes. The fold leaves
  // the second half of the lanes as they are.
  always_comb begin
    vol_mod_e modulation;
    fold1 = '{key: in_key, above: in_above};
    for (int lane = 0; lane < Lanes / 2; lane++) begin
      modulation = in_mod_i[lane/8];
      if (FoldDepth[modulation] != 0 && QpskChain && modulation == ModQpsk) begin
        fold1.key[lane]   = qpsk_fold1.key[lane];
        fold1.above[lane] = qpsk_fold1.above[lane];
      end else if (FoldDepth[modulation] != 0) begin
        fold1.key[lane]   = main_fold1.key[lane];
        fold1.above[lane] = main_fold1.above[lane];
      end
    end
  end

  logic stage1_valid_q;
  step_t stage1_step_q;
  logic [Segments-1:0] stage1_segment_sel_q;
  meta_t stage1_meta_q;
  key_list_t stage1_key_q;
  logic [Lanes-1:0] stage1_above_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= in_valid_i;
    end
  end

  // Load stages 1 and 2 every cycle, because each is read only in the cycle after its valid
  always_ff @(posedge clk_i) begin
    stage1_step_q <= in_step;
    stage1_segment_sel_q <= in_segment_sel;
    stage1_meta_q <= in_meta_step;
    stage1_key_q <= fold1.key;
    stage1_above_q <= fold1.above;
  end

  fold_t main_fold2;
  fold_t qpsk_fold2;
  fold_t fold2;

  assign main_fold2 = fold_two(stage1_key_q, stage1_above_q, MainLen1);
  assign qpsk_fold2 = fold_two(stage1_key_q, stage1_above_q, QpskLen1);

  always_comb begin
    fold2 = '{key: stage1_key_q, above: stage1_above_q};
    if ((stage1_step_q.mod_sel & DeepFolds) != '0) begin
      fold2 = (QpskChain && stage1_step_q.mod_sel[ModQpsk]) ? qpsk_fold2 : main_fold2;
    end
  end

  // Point groups of stage 2
  typedef struct packed {
    logic first;
    logic [Mods-1:0] mod_sel;
  } point_group_t;

  logic stage2_valid_q;
  // The first flag is read from the copies of the point groups
  // verilator lint_off UNUSEDSIGNAL
  step_t stage2_step_q;
  // verilator lint_on UNUSEDSIGNAL
  meta_t stage2_meta_q;
  key_list_t stage2_key_q;
  logic [MaxPoints-1:0] stage2_grid_above_q;

  // Keep a copy of the valid and step fields per group of points, and the write flag of every
  // point, so that none drives more than a few hundred pins. The attribute stops synthesis from
  // joining the equal registers again.
  (* keep *) logic [MaxPoints-1:0] stage2_write_q;
  (* keep *) logic [PointGroups-1:0] stage2_take_q;
  (* keep *) point_group_t [PointGroups-1:0] stage2_group_q;
  logic [MaxPoints-1:0] grid_above_next;
  logic [MaxPoints-1:0] grid_write_next;

  // Put the flags in grid order here, so the last stage counts them without routing
  always_comb begin
    for (int grid = 0; grid < MaxPoints; grid++) begin
      grid_above_next[grid] = 1'b1;
      grid_write_next[grid] = 1'b0;
      for (int mod = 0; mod < Mods; mod++) begin
        if (GridMap[grid].used[mod] && stage1_step_q.mod_sel[mod]) begin
          grid_above_next[grid] = fold2.above[GridMap[grid].lane[mod]];
          grid_write_next[grid] = stage1_segment_sel_q[GridMap[grid].segment[mod]];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage2_valid_q <= 1'b0;
      stage2_take_q  <= '0;
    end else begin
      stage2_valid_q <= stage1_valid_q;
      stage2_take_q  <= {PointGroups{stage1_valid_q}};
    end
  end

  always_ff @(posedge clk_i) begin
    stage2_step_q <= stage1_step_q;
    stage2_meta_q <= stage1_meta_q;
    stage2_key_q <= fold2.key;
    stage2_grid_above_q <= grid_above_next;
    stage2_write_q <= grid_write_next;
    for (int group = 0; group < PointGroups; group++) begin
      stage2_group_q[group].first   <= stage1_step_q.first;
      stage2_group_q[group].mod_sel <= stage1_step_q.mod_sel;
    end
  end

  // ---------------------------------------------------------------------------
  // Least metric per symbol over the passes
  // ---------------------------------------------------------------------------

  logic [MaxPoints-1:0][KeyW-1:0] grid_q;
  logic [MaxPoints-1:0] grid_above_q;
  logic [MaxPoints-1:0][KeyW-1:0] grid_d;
  logic [MaxPoints-1:0] grid_above_d;
  logic [MaxPoints-1:0] grid_used;

  // Route each grid entry from its lane and fold it in when its segment is in the pass
  for (genvar grid = 0; grid < MaxPoints; grid++) begin : g_grid
    point_group_t point_group;
    logic [KeyW-1:0] held;
    logic held_above;
    logic [KeyW-1:0] candidate;

    assign point_group = stage2_group_q[grid/GroupPoints];

    always_comb begin
      candidate = '1;
      for (int mod = 0; mod < Mods; mod++) begin
        if (GridMap[grid].used[mod] && point_group.mod_sel[mod]) begin
          candidate = stage2_key_q[GridMap[grid].lane[mod]];
        end
      end
    end

    assign grid_used[grid] = (point_group.mod_sel & GridMap[grid].used) != '0;
    assign held = point_group.first ? '1 : grid_q[grid];
    assign held_above = point_group.first || grid_above_q[grid];
    assign grid_d[grid] = stage2_write_q[grid] ? least(held, candidate) : held;
    assign grid_above_d[grid] = held_above && (!stage2_write_q[grid] || stage2_grid_above_q[grid]);
  end

  always_ff @(posedge clk_i) begin
    for (int grid = 0; grid < MaxPoints; grid++) begin
      if (stage2_take_q[grid/GroupPoints]) begin
        grid_q[grid]       <= grid_d[grid];
        grid_above_q[grid] <= grid_above_d[grid];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Recovery count
  // ---------------------------------------------------------------------------

  // Symbols above the threshold less one per state that has all of them above
  logic [8:0] above_count;
  logic [Groups-1:0] group_above;
  logic [4:0] full_states;
  logic [7:0] recover;

  always_comb begin
    logic [Groups-1:0] mod_groups;
    above_count = '0;
    for (int grid = 0; grid < MaxPoints; grid++) begin
      above_count += 9'(grid_above_d[grid] && grid_used[grid]);
    end
    group_above = '0;
    for (int mod = 0; mod < Mods; mod++) begin
      mod_groups = '1;
      for (int grid = 0; grid < MaxPoints; grid++) begin
        if (GridMap[grid].used[mod] && !grid_above_d[grid]) begin
          mod_groups[GridMap[grid].group[mod]] = 1'b0;
        end
      end
      if (stage2_step_q.mod_sel[mod]) begin
        group_above = mod_groups;
      end
    end
  end

  // Merge groups into states by halving, then count the states of the step
  always_comb begin
    logic [4:0][Groups-1:0] state_above;
    state_above = '0;
    state_above[4] = group_above;
    for (int state_log2 = 3; state_log2 >= 0; state_log2--) begin
      for (int state = 0; state < (1 << state_log2); state++) begin
        state_above[state_log2][state] = state_above[state_log2+1][2*state]
            && state_above[state_log2+1][2*state+1];
      end
    end
    full_states = '0;
    for (int state_log2 = 0; state_log2 <= 4; state_log2++) begin
      if (stage2_step_q.states[state_log2]) begin
        for (int state = 0; state < (1 << state_log2); state++) begin
          full_states += 5'(state_above[state_log2][state]);
        end
      end
    end
  end

  assign recover = stage2_step_q.purge_en ? 8'(above_count - 9'(full_states)) : '0;

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------

  logic out_valid_q;
  meta_t out_meta_q;
  logic [7:0] out_recover_q;

  // Copy the valid per group of points, for the grid register of the reader
  (* keep *) logic [PointGroups-1:0] out_take_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_take_q  <= '0;
    end else begin
      out_valid_q <= stage2_valid_q && stage2_step_q.last;
      out_take_q  <= {PointGroups{stage2_valid_q && stage2_step_q.last}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage2_valid_q && stage2_step_q.last) begin
      out_meta_q    <= stage2_meta_q;
      out_recover_q <= recover;
    end
  end

  assign out_grid_o = grid_q;

  assign out_valid_o   = out_valid_q;
  assign out_take_o    = out_take_q;
  assign out_meta_o    = out_meta_q;
  assign out_recover_o = out_recover_q;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  logic [7:0] open_steps_q;
  logic [7:0] pass_count_q;
  vol_mod_e step_modulation_q;
  logic [4:0] step_states_q;
  logic step_purge_en_q;
  logic [MetricW-1:0] step_threshold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_steps_q <= '0;
      pass_count_q <= '0;
    end else begin
      open_steps_q <= open_steps_q + 8'(in_valid_i && in_head_i.last) - 8'(out_valid_o);
      if (in_valid_i) begin
        pass_count_q <= in_head_i.last ? '0 : pass_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_head_i.first) begin
      step_modulation_q <= in_head_i.modulation;
      step_states_q     <= in_head_i.states;
      step_purge_en_q   <= in_head_i.purge_en;
      step_threshold_q  <= in_head_i.threshold;
    end
  end

  // Passes start a step, follow on consecutive cycles and end it
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> in_head_i.first == !in_step_q)
  else $error("vol_trellis_last: pass outside its step");
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_step_q |-> in_valid_i)
  else $error("vol_trellis_last: gap between the passes of a step");
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && !in_head_i.first |->
      in_head_i.modulation == step_modulation_q && in_head_i.states == step_states_q
      && in_head_i.purge_en == step_purge_en_q && in_head_i.threshold == step_threshold_q)
  else $error("vol_trellis_last: header changed within a step");

  // States split the constellation, and a step holds whole slots of at most 16
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> $onehot(
      in_head_i.states
  ) && 32'(in_head_i.states) <= (4 << (2 * int'(in_head_i.modulation))))
  else $error("vol_trellis_last: state count out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && in_head_i.last |->
      (32'(pass_count_q) + 1) * Lanes % (4 << (2 * int'(in_head_i.modulation))) == 0
      && 32'(pass_count_q) * Lanes < 16 * (4 << (2 * int'(in_head_i.modulation))))
  else $error("vol_trellis_last: pass count does not hold whole slots");
  if (QpskChain) begin : g_qpsk_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        in_valid_i && in_head_i.modulation == ModQpsk |-> &in_absent_i[Lanes-1:64])
    else $error("vol_trellis_last: QPSK path beyond the 16th slot");
  end

  // Copies follow their source
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |->
                   in_mod_i == {(Lanes / 16) {in_head_i.modulation}})
  else $error("vol_trellis_last: a copy of the modulation differs from the header");
  for (genvar group = 0; group < PointGroups; group++) begin : g_copy_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) out_take_q[group] == out_valid_q &&
                     stage2_take_q[group] == stage2_valid_q)
    else $error("vol_trellis_last: a copied valid differs from its source");
  end

  // One result per step at the fixed latency
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && in_head_i.last |->
      ##Latency out_valid_o)
  else $error("vol_trellis_last: step result missing");
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> open_steps_q != 0)
  else $error("vol_trellis_last: result without a step");
`endif

endmodule
