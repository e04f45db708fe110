// Trellis survivor selection

module vol_trellis_select
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault,
    parameter type meta_t = logic
) (
    input logic clk_i,
    input logic rst_ni,
    input logic in_valid_i,
    input vol_sel_head_t in_head_i,
    input meta_t in_meta_i,
    input logic [Cfg.lanes-1:0][FinalW-1:0] in_metric_i,
    input logic [Cfg.lanes-1:0] in_absent_i,
    output logic out_valid_o,
    output meta_t out_meta_o,
    output vol_surv_t [15:0] out_surv_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned LanesLog2 = $clog2(Lanes);
  localparam int unsigned KeyW = MetricW + 1;
  localparam int unsigned Slots = 16;
  localparam int unsigned SlotsLog2 = 4;
  localparam int unsigned ExtW = 12;
  localparam int unsigned PassW = ExtW - LanesLog2;
  localparam int unsigned AccW = ExtW + KeyW;

  // Tree levels followed by a register, timed at the slow corner
  function automatic logic [LanesLog2:1] reg_levels();
    logic [LanesLog2:1] levels;
    for (int level = 1; level <= LanesLog2; level++) begin
      levels[level] = level == 2 || level >= 4;
    end
    return levels;
  endfunction

  localparam logic [LanesLog2:1] RegAfter = reg_levels();

  localparam int unsigned Stages = $countones(RegAfter);
  localparam int unsigned Latency = Stages + 2;

  typedef struct packed {
    logic first;
    logic last;
    logic [PassW-1:0] pass;
    logic [3:0] block_log2;
    logic [4:0] pd;
    logic [4:0] states;
    logic purge_en;
    logic [MetricW-1:0] threshold;
  } step_t;

  // Step fields that set the merge and cut of every node
  typedef struct packed {
    logic [3:0] block_log2;
    logic [4:0] pd;
  } shape_t;

  typedef struct packed {
    logic last;
    logic [3:0] block_log2;
    logic [4:0] pd;
    logic [4:0] states;
    logic purge_en;
    logic [MetricW-1:0] threshold;
  } slot_step_t;

  // State of each slot and its rank-0 flag, by survivors per state
  typedef logic [Slots-1:0][SlotsLog2-1:0] slot_state_t;

  function automatic slot_state_t slot_state_row(int unsigned pd);
    slot_state_t row;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      row[slot] = SlotsLog2'(slot / pd);
    end
    return row;
  endfunction

  function automatic logic [Slots-1:0] slot_head_row(int unsigned pd);
    logic [Slots-1:0] row;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      row[slot] = (slot % pd) == 0;
    end
    return row;
  endfunction

  // Lower list kept per child when a level concatenates whole states
  function automatic logic [Slots:0] level_cut(int unsigned level, logic [3:0] block_log2,
                                               logic [4:0] pd);
    int unsigned kept;
    kept = 0;
    if (level > 32'(block_log2)) begin
      kept = 32'(pd) << (level - 1 - 32'(block_log2));
      if (kept > Slots) begin
        kept = Slots;
      end
    end
    return (Slots + 1)'(1) << kept;
  endfunction

  logic in_step_q;
  logic [PassW-1:0] pass_count_q;
  meta_t meta_hold_q;
  step_t in_step;
  meta_t in_meta_step;

  // ---------------------------------------------------------------------------
  // Pass count and step header
  // ---------------------------------------------------------------------------

  assign in_step = '{
          first: in_head_i.first,
          last: in_head_i.last,
          pass: in_head_i.first ? '0 : pass_count_q,
          block_log2: in_head_i.block_log2,
          pd: in_head_i.pd,
          states: in_head_i.states,
          purge_en: in_head_i.purge_en,
          threshold: in_head_i.threshold
      };
  assign in_meta_step = in_head_i.first ? in_meta_i : meta_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_step_q    <= 1'b0;
      pass_count_q <= '0;
    end else if (in_valid_i) begin
      in_step_q    <= !in_head_i.last;
      pass_count_q <= in_step.pass + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_head_i.first) begin
      meta_hold_q <= in_meta_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Merge tree over the lanes
  // ---------------------------------------------------------------------------

  for (genvar level = 0; level <= LanesLog2; level++) begin : g_level
    localparam int unsigned Len = (level < SlotsLog2) ? (1 << level) : Slots;
    localparam int unsigned ChildLen = (level <= SlotsLog2) ? Len / 2 : Slots;
    localparam int unsigned Nodes = Lanes >> level;

    logic valid;
    step_t step;
    meta_t meta;
    // A node reads the shape of its lower child only, and the root's goes unread
    // verilator lint_off UNUSEDSIGNAL
    shape_t [Nodes-1:0] shape;
    // verilator lint_on UNUSEDSIGNAL
    logic [Nodes-1:0][Len-1:0][level+KeyW-1:0] data;

    if (level == 0) begin : g_leaf
      assign valid = in_valid_i;
      assign step  = in_step;
      assign meta  = in_meta_step;

      // Saturate the lane metrics, which the ranking, the purge and the slots all read
      for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
        logic [MetricW-1:0] metric;

        assign metric = (in_metric_i[lane] > FinalW'(MetricMax)) ? MetricMax :
            in_metric_i[lane][MetricW-1:0];
        assign shape[lane] = '{block_log2: in_head_i.block_log2, pd: in_head_i.pd};
        assign data[lane][0] = {in_absent_i[lane], metric};
      end
    end else begin : g_node
      logic [Nodes-1:0][Len-1:0][level+KeyW-1:0] merged;

      for (genvar node = 0; node < Nodes; node++) begin : g_merge
        shape_t child;
        logic merge;
        logic [Slots:0] cut;

        // Merge up to the state block, concatenate above it
        assign child = g_level[level-1].shape[2*node];
        assign merge = level <= 32'(child.block_log2);
        assign cut   = level_cut(level, child.block_log2, child.pd);

        vol_trellis_sel_merge #(
            .InLen (ChildLen),
            .IdxW  (level - 1),
            .OutLen(Len)
        ) u_merge (
            .merge_i(merge),
            .cut_i  (cut),
            .lower_i(g_level[level-1].data[2*node]),
            .upper_i(g_level[level-1].data[2*node+1]),
            .out_o  (merged[node])
        );
      end

      if (RegAfter[level]) begin : g_reg
        logic  valid_q;
        step_t step_q;
        meta_t meta_q;

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            valid_q <= 1'b0;
          end else begin
            valid_q <= g_level[level-1].valid;
          end
        end

        // Load every cycle, because a stage is read only in the cycle after its valid. An enable
        // would hang every bit of the level on one valid net.
        always_ff @(posedge clk_i) begin
          step_q <= g_level[level-1].step;
          meta_q <= g_level[level-1].meta;
          data   <= merged;
        end

        assign valid = valid_q;
        assign step  = step_q;
        assign meta  = meta_q;

        // Keep a copy of the shape per node, so that no shape bit drives the merges of a whole
        // level. The attribute stops synthesis from joining the copies again.
        if (level < LanesLog2) begin : g_shape
          (* keep *) shape_t [Nodes-1:0] shape_q;

          always_ff @(posedge clk_i) begin
            for (int node = 0; node < Nodes; node++) begin
              shape_q[node] <= g_level[level-1].shape[2*node];
            end
          end

          assign shape = shape_q;
        end else begin : g_root
          assign shape[0] = g_level[level-1].shape[0];
        end
      end else begin : g_comb
        assign valid = g_level[level-1].valid;
        assign step  = g_level[level-1].step;
        assign meta  = g_level[level-1].meta;
        assign data  = merged;
        for (genvar node = 0; node < Nodes; node++) begin : g_shape
          assign shape[node] = g_level[level-1].shape[2*node];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Merge over the passes of a state
  // ---------------------------------------------------------------------------

  logic root_valid;
  step_t root_step;
  meta_t root_meta;
  logic [Slots-1:0][AccW-1:0] root_list;
  logic [Slots-1:0][AccW:0] pass_merged;
  logic [PassW-1:0] state_pass_mask;
  logic spans_passes;
  logic state_first;
  logic state_last;
  logic [SlotsLog2:0] chunk;
  logic [SlotsLog2:0] slot_base_q;
  logic [SlotsLog2:0] slot_base;
  logic [SlotsLog2+1:0] slot_next;

  logic acc_collect_q;
  slot_step_t acc_step_q;
  meta_t acc_meta_q;
  logic [SlotsLog2:0] acc_base_q;
  logic [SlotsLog2:0] acc_chunk_q;
  logic [Slots-1:0][AccW-1:0] acc_q;

  assign root_valid = g_level[LanesLog2].valid;
  assign root_step  = g_level[LanesLog2].step;
  assign root_meta  = g_level[LanesLog2].meta;

  // Extend the lane index by the pass
  for (genvar rank = 0; rank < Slots; rank++) begin : g_root
    assign root_list[rank] = {root_step.pass, g_level[LanesLog2].data[0][rank]};
  end

  assign spans_passes = 32'(root_step.block_log2) > LanesLog2;
  assign state_pass_mask = spans_passes ? PassW'((1 << (32'(root_step.block_log2) - LanesLog2)) - 1)
                                        : '0;
  assign state_first = (root_step.pass & state_pass_mask) == '0;
  assign state_last = (root_step.pass & state_pass_mask) == state_pass_mask;

  vol_trellis_sel_merge #(
      .InLen(Slots),
      .IdxW (ExtW)
  ) u_pass_merge (
      .merge_i(1'b1),
      .cut_i  ('0),
      .lower_i(acc_q),
      .upper_i(root_list),
      .out_o  (pass_merged)
  );

  // Slots that one collect fills, clipped to the slot count
  always_comb begin
    int unsigned filled;
    filled = 32'(root_step.pd);
    if (!spans_passes) begin
      filled = filled << (LanesLog2 - 32'(root_step.block_log2));
    end
    chunk = (filled > Slots) ? (SlotsLog2 + 1)'(Slots) : (SlotsLog2 + 1)'(filled);
  end

  // Advance the first slot of each collect, saturating past the last slot
  assign slot_base = root_step.first ? '0 : slot_base_q;
  assign slot_next = slot_base + chunk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_base_q   <= '0;
      acc_collect_q <= 1'b0;
    end else begin
      if (root_valid) begin
        if (!state_last) begin
          slot_base_q <= slot_base;
        end else if (32'(slot_next) > Slots) begin
          slot_base_q <= (SlotsLog2 + 1)'(Slots);
        end else begin
          slot_base_q <= slot_next[SlotsLog2:0];
        end
      end
      acc_collect_q <= root_valid && state_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (root_valid) begin
      acc_step_q <= '{
          last: root_step.last,
          block_log2: root_step.block_log2,
          pd: root_step.pd,
          states: root_step.states,
          purge_en: root_step.purge_en,
          threshold: root_step.threshold
      };
      acc_meta_q <= root_meta;
      acc_base_q <= slot_base;
      acc_chunk_q <= chunk;
      for (int rank = 0; rank < Slots; rank++) begin
        acc_q[rank] <= state_first ? root_list[rank] : pass_merged[rank][AccW-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Survivor slots
  // ---------------------------------------------------------------------------

  logic out_valid_q;
  meta_t out_meta_q;
  vol_surv_t [Slots-1:0] out_q;
  slot_state_t slot_state;
  logic [Slots-1:0] slot_head;
  logic [ExtW-1:0] index_mask;

  // Look up the state and rank 0 of every slot
  always_comb begin
    slot_state = '0;
    slot_head  = '0;
    for (int unsigned pd = 1; pd <= Slots; pd++) begin
      if (32'(acc_step_q.pd) == pd) begin
        slot_state = slot_state_row(pd);
        slot_head  = slot_head_row(pd);
      end
    end
  end

  assign index_mask = ExtW'((1 << 32'(acc_step_q.block_log2)) - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= acc_collect_q && acc_step_q.last;
    end
  end

  // Write the collected list into its slots
  always_ff @(posedge clk_i) begin
    if (acc_collect_q) begin
      for (int slot = 0; slot < Slots; slot++) begin
        out_q[slot].valid <= 32'(slot_state[slot]) < 32'(acc_step_q.states);
        if (slot >= 32'(acc_base_q) && slot < 32'(acc_base_q) + 32'(acc_chunk_q)) begin
          for (int rank = 0; rank <= slot; rank++) begin
            if (rank == slot - 32'(acc_base_q)) begin
              out_q[slot].present <= !acc_q[rank][KeyW-1]
                  && !(acc_step_q.purge_en && !slot_head[slot]
                       && acc_q[rank][MetricW-1:0] > acc_step_q.threshold);
              out_q[slot].metric <= acc_q[rank][MetricW-1:0];
              out_q[slot].state <= slot_state[slot];
              out_q[slot].index <= acc_q[rank][AccW-1:KeyW] & index_mask;
            end
          end
        end
      end
      if (acc_step_q.last) begin
        out_meta_q <= acc_meta_q;
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_meta_o  = out_meta_q;
  assign out_surv_o  = out_q;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  logic [7:0] open_steps_q;
  // Only the shape fields of the stored header are compared
  // verilator lint_off UNUSEDSIGNAL
  vol_sel_head_t step_head_q;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_steps_q <= '0;
    end else begin
      open_steps_q <= open_steps_q + 8'(in_valid_i && in_head_i.last) - 8'(out_valid_o);
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_head_i.first) begin
      step_head_q <= in_head_i;
    end
  end

  // Passes start a step, follow on consecutive cycles and end it
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> in_head_i.first == !in_step_q)
  else $error("vol_trellis_select: pass outside its step");
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_step_q |-> in_valid_i)
  else $error("vol_trellis_select: gap between the passes of a step");
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && !in_head_i.first |->
      in_head_i.block_log2 == step_head_q.block_log2 && in_head_i.pd == step_head_q.pd
      && in_head_i.states == step_head_q.states && in_head_i.purge_en == step_head_q.purge_en
      && in_head_i.threshold == step_head_q.threshold)
  else $error("vol_trellis_select: header changed within a step");

  // Shape within the slots and the lane order
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |->
      in_head_i.pd != 0 && in_head_i.states != 0 && 32'(in_head_i.block_log2) <= ExtW
      && 32'(in_head_i.pd) <= (1 << in_head_i.block_log2)
      && 32'(in_head_i.pd) * 32'(in_head_i.states) <= Slots
      && (32'(in_head_i.states) << in_head_i.block_log2) <= (1 << ExtW))
  else $error("vol_trellis_select: step shape out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && in_head_i.last |->
      32'(in_step.pass) * Lanes < (32'(in_head_i.states) << in_head_i.block_log2)
      && (32'(in_step.pass) + 1) * Lanes >= (32'(in_head_i.states) << in_head_i.block_log2))
  else $error("vol_trellis_select: pass count does not match the step");

  // One result per step at the fixed latency
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && in_head_i.last |->
      ##Latency out_valid_o)
  else $error("vol_trellis_select: step result missing");
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> open_steps_q != 0)
  else $error("vol_trellis_select: result without a step");

  // Every collected entry belongs to the state of its slot
  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) acc_collect_q
        && slot >= 32'(acc_base_q) && slot < 32'(acc_base_q) + 32'(acc_chunk_q)
        && 32'(slot_state[slot]) < 32'(acc_step_q.states) |->
        32'(acc_q[slot-32'(acc_base_q)][AccW-1:KeyW] >> acc_step_q.block_log2)
        == 32'(slot_state[slot]))
    else $error("vol_trellis_select: slot %0d collected a path of another state", slot);
  end
`endif

endmodule
