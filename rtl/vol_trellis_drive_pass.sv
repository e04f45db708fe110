// Trellis pass stages

module vol_trellis_drive_pass
  import vol_pkg::*;
  import vol_trellis_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic step_valid_i,
    input logic step_first_i,
    input logic step_last_i,
    input logic [TrPassW-1:0] step_pass_i,
    input vol_tr_step_t step_info_i,
    input vol_tr_meta_t step_meta_i,
    input logic [2:0] step_slots_log2_i,
    input logic [4:0] step_pd_i,
    input logic step_purge_en_i,
    input logic [MetricW-1:0] step_threshold_i,
    input logic [1:0][LW-1:0] head_i,
    input logic [1:0][1:0][CW-1:0] target_i,
    input logic [1:0][MaxLevels-1:0][MetricW-1:0] cost_i,
    input vol_tr_lane_set_t set_i,
    output logic pass_valid_o,
    output vol_pass_t pass_o,
    output vol_lane_in_t [Cfg.lanes-1:0] lane_o,
    output logic [Cfg.lanes-1:0] absent_o,
    output logic last_depth_o,
    output vol_sel_head_t sel_head_o,
    output vol_last_head_t last_head_o,
    output vol_tr_meta_t meta_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned LanesLog2 = $clog2(Lanes);
  localparam int unsigned IndexW = TrPassW + LanesLog2;
  localparam int unsigned WideW = ProdW;
  localparam int unsigned GroupLanes = (Lanes < 16) ? Lanes : 16;
  localparam int unsigned Groups = Lanes / GroupLanes;
  localparam int unsigned LoadCopies = 4;

  typedef logic [1:0][MaxLevels-1:0][MetricW-1:0] cost_t;

  // Lane position of the pass under way
  typedef struct packed {
    logic in_range;
    logic [3:0] slot;
    logic [1:0][LevelW-1:0] level;
  } lane_pos_t;

  // Placement of a pass on the lanes
  typedef struct packed {
    logic [TrPassW-1:0] pass;
    logic last;
    vol_mod_e modulation;
    logic [2:0] ulog2;
    logic [2:0] slots_log2;
  } place_t;

  function automatic logic [3:0] mod_log2(vol_mod_e modulation);
    return 4'(2 * (int'(modulation) + 1));
  endfunction

  // Lane position of an extended path
  function automatic lane_pos_t lane_position(logic [IndexW-1:0] index, logic last,
                                              vol_mod_e modulation, logic [2:0] ulog2,
                                              logic [2:0] slots_log2);
    lane_pos_t pos;
    logic [3:0] points_log2;
    logic [3:0] sub_log2;
    logic [3:0] levels_log2;
    logic [IndexW-1:0] state;
    logic [LabelW-1:0] label;
    points_log2 = mod_log2(modulation);
    sub_log2 = points_log2 - 4'(ulog2);
    levels_log2 = points_log2 >> 1;
    pos.in_range = (index >> (slots_log2 + points_log2)) == '0;
    if (last) begin
      pos.slot = 4'(index >> points_log2);
      pos.level[0] = LevelW'(index >> levels_log2) & LevelW'((1 << levels_log2) - 1);
      pos.level[1] = LevelW'(index) & LevelW'((1 << levels_log2) - 1);
    end else begin
      pos.slot = 4'(index >> sub_log2) & 4'((1 << slots_log2) - 1);
      state = index >> (sub_log2 + 4'(slots_log2));
      label = LabelW'((state << sub_log2) | (index & IndexW'((1 << sub_log2) - 1)));
      pos.level = label_levels(label, modulation);
    end
    return pos;
  endfunction

  vol_tr_token_t step;

  assign step = '{
          first: step_first_i,
          last: step_last_i,
          pass: step_pass_i,
          info: step_info_i,
          meta: step_meta_i,
          slots_log2: step_slots_log2_i,
          pd: step_pd_i,
          purge_en: step_purge_en_i,
          threshold: step_threshold_i
      };

  // ---------------------------------------------------------------------------
  // Stage B: take the step's memory words
  // ---------------------------------------------------------------------------

  logic b_valid_q;
  vol_tr_token_t b_q;
  logic [1:0][LW-1:0] head_buf_q;
  logic [1:0][1:0][CW-1:0] target_buf_q;
  logic target_pick_q;
  cost_t cost_buf_q;
  vol_tr_lane_set_t set_buf_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= step_valid_i;
    end
  end

  // Take the words every cycle, because stage C reads them only in the cycle after a first pass
  always_ff @(posedge clk_i) begin
    b_q           <= step;
    head_buf_q    <= head_i;
    target_buf_q  <= target_i;
    target_pick_q <= b_q.meta.step[0];
    cost_buf_q    <= cost_i;
    set_buf_q     <= set_i;
  end

  // ---------------------------------------------------------------------------
  // Stage C: level table, slots and lane positions
  // ---------------------------------------------------------------------------

  logic c_valid_q;
  vol_tr_token_t c_q;
  (* keep *) logic [LoadCopies-1:0] load_q;
  (* keep *) place_t [Groups-1:0] place_q;
  logic [MaxLevels-1:0][ProdW-1:0] ltab_q;
  logic [1:0][CW-1:0] target_q;
  cost_t cost_q;
  vol_tr_slot_t [TrSlots-1:0] slot_q;
  lane_pos_t [Lanes-1:0] pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
      load_q    <= '0;
    end else begin
      c_valid_q <= b_valid_q;
      load_q    <= {LoadCopies{b_valid_q && b_q.first}};
    end
  end

  // Copy the pass placement for each lane group
  // The copies keep every placement bit under a few hundred pins. The attribute stops
  // synthesis from joining them again.
  always_ff @(posedge clk_i) begin
    c_q <= b_q;
    for (int group = 0; group < Groups; group++) begin
      place_q[group] <= '{
          pass: b_q.pass,
          last: b_q.info.last,
          modulation: b_q.meta.modulation,
          ulog2: b_q.meta.ulog2,
          slots_log2: b_q.slots_log2
      };
    end
  end

  // Multiply the diagonal entry by every amplitude
  always_ff @(posedge clk_i) begin
    logic signed [WideW-1:0] product;
    if (load_q[0]) begin
      for (int j = 0; j < MaxLevels; j++) begin
        product = $signed(head_buf_q[c_q.meta.step[0]]) *
            level_amp(LevelW'(j), c_q.meta.modulation);
        ltab_q[j] <= (5'(j) < levels_per_axis(c_q.meta.modulation)) ? ProdW'(product) : '0;
      end
      target_q <= target_buf_q[target_pick_q];
    end
    if (load_q[1]) begin
      cost_q <= cost_buf_q;
    end
  end

  // Pick the slots' lane parts, half of the slots on each load copy
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < TrSlots; k++) begin
      if (load_q[2+k/(TrSlots/2)]) begin
        if (c_q.info.depth == 2'd0) begin
          slot_q[k].present <= k == 0;
          slot_q[k].metric  <= '0;
          slot_q[k].part    <= '0;
        end else begin
          slot_q[k].present <= set_buf_q[k].present;
          slot_q[k].metric  <= set_buf_q[k].metric;
          slot_q[k].part    <= c_q.info.part_src ? set_buf_q[k].part[1] : set_buf_q[k].part[0];
        end
      end
    end
  end

  // Place every lane of the pass
  always_ff @(posedge clk_i) begin
    place_t place;
    for (int lane = 0; lane < Lanes; lane++) begin
      place = place_q[lane/GroupLanes];
      pos_q[lane] <= lane_position(
          {
            place.pass, LanesLog2'(lane)
          },
          place.last,
          place.modulation,
          place.ulog2,
          place.slots_log2
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Stage D: lane inputs and pass headers, registered in the lanes
  // ---------------------------------------------------------------------------

  logic d_valid_q;
  // The pass index and step table of a pass stop here
  // verilator lint_off UNUSEDSIGNAL
  vol_tr_token_t d_q;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q <= 1'b0;
    end else begin
      d_valid_q <= c_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    d_q <= c_q;
  end

  // Pick every lane's slot
  always_comb begin
    vol_tr_slot_t slot;
    logic present;
    for (int lane = 0; lane < Lanes; lane++) begin
      slot = slot_q[pos_q[lane].slot];
      present = pos_q[lane].in_range && slot.present;
      lane_o[lane].valid = present;
      lane_o[lane].lev_i = pos_q[lane].level[0];
      lane_o[lane].lev_q = pos_q[lane].level[1];
      lane_o[lane].parent = FinalW'(slot.metric);
      lane_o[lane].part = slot.part;
      absent_o[lane] = !present;
    end
  end

  always_comb begin
    pass_o             = '0;
    pass_o.slot        = 4'(d_q.meta.ctx);
    pass_o.order       = d_q.info.order;
    pass_o.ref_layer   = d_q.info.layer;
    pass_o.depth       = d_q.info.depth;
    pass_o.pass        = 4'(d_q.pass);
    pass_o.keep_parent = 1'b0;
    pass_o.c           = target_q;
    pass_o.ltab        = ltab_q;
    pass_o.cost        = cost_q;
  end

  assign pass_valid_o = d_valid_q;
  assign last_depth_o = d_q.info.last;
  assign meta_o = d_q.meta;

  always_comb begin
    sel_head_o = '0;
    sel_head_o.first = d_q.first;
    sel_head_o.last = d_q.last;
    sel_head_o.block_log2 = 4'(d_q.slots_log2) + mod_log2(d_q.meta.modulation) - 4'(d_q.meta.ulog2);
    sel_head_o.pd = d_q.pd;
    sel_head_o.states = 5'(1 << d_q.meta.ulog2);
    sel_head_o.purge_en = d_q.purge_en;
    sel_head_o.threshold = d_q.threshold;
    last_head_o = '0;
    last_head_o.first = d_q.first;
    last_head_o.last = d_q.last;
    last_head_o.modulation = d_q.meta.modulation;
    last_head_o.states = 5'(1 << d_q.meta.ulog2);
    last_head_o.purge_en = d_q.purge_en;
    last_head_o.threshold = d_q.threshold;
  end

endmodule
