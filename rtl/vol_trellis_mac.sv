// Survivor partial sums

module vol_trellis_mac
  import vol_pkg::*;
  import vol_trellis_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic in_valid_i,
    input vol_tr_meta_t in_meta_i,
    input vol_surv_t [TrSlots-1:0] in_surv_i,
    input logic fac_we_i,
    input logic [TrCtxW+TrPairW-1:0] fac_addr_i,
    input vol_tr_fac_t [1:0] fac_i,
    output logic set_valid_o,
    output vol_tr_meta_t set_meta_o,
    output vol_tr_lane_set_t set_o
);

  localparam int unsigned Stages = 5;
  localparam int unsigned ProductW = LW + 5;
  localparam int unsigned TermW = ProductW + 1;
  localparam int unsigned SymSlots = 3;
  localparam int unsigned FacSlots = 4;
  localparam int unsigned LineFacs = 6;
  localparam int unsigned Positions = 9;
  localparam int unsigned PositionW = $clog2(Positions);
  localparam int unsigned StoredPairs = 4;
  localparam int unsigned StoredSets = 4;
  localparam int unsigned BufferedLines = StoredPairs - 1;
  localparam int unsigned FacAddrW = TrCtxW + $clog2(StoredPairs);
  localparam int unsigned SymAddrW = TrCtxW + $clog2(StoredSets);
  localparam logic signed [TrPartW-1:0] ProdMax = TrPartW'(2 ** (ProdW - 1) - 1);
  localparam logic signed [TrPartW-1:0] ProdMin = -TrPartW'(2 ** (ProdW - 1));

  typedef logic [1:0][LW-1:0] factor_t;

  // Factor of a table line: line, step of the pair and index in the step's six
  typedef struct packed {
    logic valid;
    logic [1:0] line;
    logic half;
    logic [2:0] fac;
  } fac_src_t;

  // Factor slot of a step and the word position it is read from
  typedef struct packed {
    logic valid;
    logic [PositionW-1:0] position;
  } fac_route_t;

  typedef fac_src_t [StoredPairs-1:0][Positions-1:0] position_tab_t;
  typedef fac_route_t [7:0][2*StoredPairs-1:0][FacSlots-1:0] route_tab_t;

  // Symbols of a survivor's path at depths 0 and 1, by slot
  typedef logic [TrSlots-1:0][1:0][LabelW-1:0] sym_set_t;

  // The table helpers take int arguments and keep their low bits
  // verilator lint_off UNUSEDSIGNAL

  // Find the table line that carries factor l(row, col) of a step's part
  // Factor slots 0 to 2 are columns 0 to 2 of part 0; at depths 0 and 1, slots 2 and 3 are
  // columns 0 and 1 of part 2. Slot 2 serves part 0 only at depth 2, where part 2 is unused.
  function automatic fac_src_t find_source(int nt, int step, int slot);
    vol_tr_step_t info;
    vol_tr_step_t other;
    fac_src_t src;
    int part;
    int col;
    int q;
    logic match;
    src  = '0;
    info = step_info(3'(nt), TrStepW'(step));
    if (!info.exists || info.last) return src;
    if (slot <= 1 || (slot == 2 && info.depth == 2'd2)) begin
      part = 0;
      col  = slot;
    end else if (info.depth != 2'd2) begin
      part = 2;
      col  = slot - 2;
    end else begin
      return src;
    end
    if (!info.out_valid[part] || col > int'(info.depth)) return src;
    for (int y = step; y >= 0; y--) begin
      other = step_info(3'(nt), TrStepW'(y));
      for (int f = 0; f < LineFacs; f++) begin
        if (f < TrParts) begin
          match = other.out_valid[f] && int'(other.depth) == col;
          q = f;
        end else begin
          q = f - 2;
          match = other.out_rebuild[q] && int'(other.depth) == col + 1;
        end
        if (match && other.exists && other.out_order[q] == info.out_order[part] &&
            other.out_row[q] == info.out_row[part]) begin
          src = '{valid: 1'b1, line: 2'(y / 2), half: 1'(y % 2), fac: 3'(f)};
        end
      end
    end
    return src;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  // Word positions of a stored pair: every factor that a layer count reads for its two steps
  function automatic position_tab_t build_positions();
    position_tab_t table_out;
    fac_src_t src;
    int count;
    logic known;
    table_out = '0;
    for (int pair = 0; pair < StoredPairs; pair++) begin
      count = 0;
      for (int nt = 1; nt <= MaxLayers; nt++) begin
        for (int half = 0; half < 2; half++) begin
          for (int slot = 0; slot < FacSlots; slot++) begin
            src   = find_source(nt, 2 * pair + half, slot);
            known = 1'b0;
            for (int p = 0; p < count; p++) begin
              if (table_out[pair][p] == src) known = 1'b1;
            end
            if (src.valid && !known && count < Positions) begin
              table_out[pair][count] = src;
              count++;
            end
          end
        end
      end
    end
    return table_out;
  endfunction

  localparam position_tab_t PairPositions = build_positions();

  // Position of every factor slot, by layer count, step and slot
  function automatic route_tab_t build_routes();
    route_tab_t table_out;
    fac_src_t   src;
    table_out = '0;
    for (int nt = 1; nt <= MaxLayers; nt++) begin
      for (int step = 0; step < 2 * StoredPairs; step++) begin
        for (int slot = 0; slot < FacSlots; slot++) begin
          src = find_source(nt, step, slot);
          for (int p = 0; p < Positions; p++) begin
            if (src.valid && PairPositions[step/2][p] == src) begin
              table_out[nt][step][slot] = '{valid: 1'b1, position: PositionW'(p)};
            end
          end
        end
      end
    end
    return table_out;
  endfunction

  localparam route_tab_t FacRoutes = build_routes();

  function automatic logic [ProdW-1:0] saturate(logic signed [TrPartW-1:0] value);
    if (value > ProdMax) return ProdW'(ProdMax);
    if (value < ProdMin) return ProdW'(ProdMin);
    return ProdW'(value);
  endfunction

  // Step fields through the stages
  typedef struct packed {
    vol_tr_meta_t meta;
    logic [1:0]   depth;
  } step_t;

  // Survivor fields that go to the lane set
  typedef struct packed {
    logic present;
    logic [MetricW-1:0] metric;
  } surv_t;

  logic [Stages:1] valid_q;
  step_t [Stages:1] step_q;
  surv_t [Stages:1][TrSlots-1:0] surv_q;
  // Only the depth, parent and shape of the step are read
  // verilator lint_off UNUSEDSIGNAL
  vol_tr_step_t in_info;
  // verilator lint_on UNUSEDSIGNAL

  assign in_info = step_info(in_meta_i.nt, in_meta_i.step);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    step_q <= {step_q[Stages-1:1], step_t'{meta: in_meta_i, depth: in_info.depth}};
    surv_q[Stages:2] <= surv_q[Stages-1:1];
    for (int i = 0; i < TrSlots; i++) begin
      surv_q[1][i].present <= in_surv_i[i].valid && in_surv_i[i].present;
      surv_q[1][i].metric  <= in_surv_i[i].metric;
    end
  end

  // ---------------------------------------------------------------------------
  // Factor store
  // ---------------------------------------------------------------------------

  vol_tr_fac_t [BufferedLines-1:0][1:0] line_buf_q;
  factor_t [Positions-1:0] fac_wdata;
  logic [1:0] fac_pair;
  logic fac_store;
  factor_t [Positions-1:0] fac_rdata;

  assign fac_pair  = fac_addr_i[1:0];
  assign fac_store = fac_we_i && 32'(fac_addr_i[TrPairW-1:0]) < StoredPairs;

  // Keep the first lines of an RE, whose factors the later pairs repeat
  // The lines of one RE arrive back to back with rising index, so a buffered line always
  // belongs to the RE of the line being stored.
  always_ff @(posedge clk_i) begin
    for (int line = 0; line < BufferedLines; line++) begin
      if (fac_we_i && 32'(fac_addr_i[TrPairW-1:0]) == line) begin
        line_buf_q[line] <= fac_i;
      end
    end
  end

  // Pad the lines to the range of a source, so that no read passes their end
  factor_t [1:0][7:0] line_new;
  factor_t [3:0][1:0][7:0] line_old;

  always_comb begin
    line_new = '0;
    line_old = '0;
    for (int half = 0; half < 2; half++) begin
      for (int f = 0; f < LineFacs; f++) begin
        line_new[half][f] = fac_i[half][f];
        for (int line = 0; line < BufferedLines; line++) begin
          line_old[line][half][f] = line_buf_q[line][half][f];
        end
      end
    end
  end

  // Gather every factor that the two steps of the pair read into one word
  always_comb begin
    fac_src_t src;
    for (int p = 0; p < Positions; p++) begin
      src = PairPositions[fac_pair][p];
      if (!src.valid) begin
        fac_wdata[p] = '0;
      end else if (src.line == fac_pair) begin
        fac_wdata[p] = line_new[src.half][src.fac];
      end else begin
        fac_wdata[p] = line_old[src.line][src.half][src.fac];
      end
    end
  end

  vol_ram_1r1w #(
      .Width($bits(fac_wdata)),
      .Depth(TrContexts * StoredPairs)
  ) u_fac_ram (
      .clk_i  (clk_i),
      .we_i   (fac_store),
      .waddr_i(FacAddrW'({fac_addr_i[TrCtxW+TrPairW-1:TrPairW], fac_pair})),
      .wdata_i(fac_wdata),
      .re_i   (in_valid_i),
      .raddr_i(FacAddrW'({in_meta_i.ctx, in_meta_i.step[2:1]})),
      .rdata_o(fac_rdata)
  );

  // ---------------------------------------------------------------------------
  // Symbol store
  // ---------------------------------------------------------------------------

  logic sym_write;
  sym_set_t sym_wdata;
  sym_set_t sym_rdata;
  logic [TrStepW-1:0] in_parent;

  assign in_parent = in_info.parent;

  // Keep the path symbols of every set that a later update reads, at depths 0 and 1
  assign sym_write = valid_q[2] && 32'(step_q[2].meta.step) < StoredSets;

  vol_ram_1r1w #(
      .Width($bits(sym_set_t)),
      .Depth(TrContexts * StoredSets)
  ) u_sym_ram (
      .clk_i  (clk_i),
      .we_i   (sym_write),
      .waddr_i(SymAddrW'({step_q[2].meta.ctx, step_q[2].meta.step[1:0]})),
      .wdata_i(sym_wdata),
      .re_i   (in_valid_i && in_info.depth != 2'd0),
      .raddr_i(SymAddrW'({in_meta_i.ctx, in_parent[1:0]})),
      .rdata_o(sym_rdata)
  );

  // ---------------------------------------------------------------------------
  // Stage 1: each survivor's symbol and parent slot, and the memory words
  // ---------------------------------------------------------------------------

  logic [TrSlots-1:0][LabelW-1:0] label_q;
  logic [TrSlots-1:0][3:0] parent_q;
  fac_route_t [FacSlots-1:0] route_q;

  // Look up the word position of every factor slot of the step
  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < FacSlots; slot++) begin
      route_q[slot] <= FacRoutes[step_q[1].meta.nt][step_q[1].meta.step[2:0]][slot];
    end
  end

  always_ff @(posedge clk_i) begin
    vol_mod_e modulation;
    logic [3:0] sub_log2;
    logic [11:0] index;
    modulation = in_meta_i.modulation;
    sub_log2   = 4'(2 * (int'(modulation) + 1)) - 4'(in_meta_i.ulog2);
    for (int i = 0; i < TrSlots; i++) begin
      index = in_surv_i[i].index;
      parent_q[i] <= 4'(index >> sub_log2);
      label_q[i] <= LabelW'((12'(in_surv_i[i].state) << sub_log2) |
                            (index & ((12'd1 << sub_log2) - 12'd1)));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: path symbols, their levels and the step's factor tables
  // ---------------------------------------------------------------------------

  factor_t [Positions-1:0] fac_word_q;
  sym_set_t parent_sym_q;
  logic [TrSlots-1:0][LabelW-1:0] label2_q;
  logic [TrSlots-1:0][3:0] parent2_q;

  always_ff @(posedge clk_i) begin
    fac_word_q   <= fac_rdata;
    parent_sym_q <= sym_rdata;
    label2_q     <= label_q;
    parent2_q    <= parent_q;
  end

  factor_t [2**PositionW-1:0] fac_word;

  // Pad the word to the position range, so that no route reads past its end
  assign fac_word = (2 ** PositionW * $bits(factor_t))'(fac_word_q);

  logic [TrSlots-1:0][1:0][LabelW-1:0] path_sym;

  // Take symbol 0 from the parent below depth 0 and symbol 1 from it at depth 2
  always_comb begin
    logic [1:0] depth;
    depth = step_q[2].depth;
    for (int i = 0; i < TrSlots; i++) begin
      path_sym[i][0] = (depth == 2'd0) ? label2_q[i] : parent_sym_q[parent2_q[i]][0];
      path_sym[i][1] = (depth == 2'd2) ? parent_sym_q[parent2_q[i]][1] : label2_q[i];
      sym_wdata[i]   = path_sym[i];
    end
  end

  // Multiply each factor of the step by the amplitude of every level
  // The table keeps the multipliers off the survivor slots, which then only select and add.
  logic [FacSlots-1:0][1:0][MaxLevels-1:0][ProductW-1:0] tab_q;

  always_ff @(posedge clk_i) begin
    factor_t factor;
    for (int slot = 0; slot < FacSlots; slot++) begin
      factor = route_q[slot].valid ? fac_word[route_q[slot].position] : '0;
      for (int part = 0; part < 2; part++) begin
        for (int level = 0; level < MaxLevels; level++) begin
          tab_q[slot][part][level] <= ProductW
              '($signed(factor[part]) * level_amp(LevelW'(level), step_q[2].meta.modulation));
        end
      end
    end
  end

  // Decode the levels of the symbols that the factor slots take
  // Slots 0 and 1 take symbols 0 and 1 and slot 3 takes symbol 1. Slot 2 takes the slot's own
  // symbol at depth 2 and symbol 0 below.
  logic [TrSlots-1:0][SymSlots-1:0][1:0][LevelW-1:0] level_q;

  always_ff @(posedge clk_i) begin
    vol_mod_e modulation;
    modulation = step_q[2].meta.modulation;
    for (int i = 0; i < TrSlots; i++) begin
      level_q[i][0] <= label_levels(path_sym[i][0], modulation);
      level_q[i][1] <= label_levels(path_sym[i][1], modulation);
      level_q[i][2] <= label_levels(
          (step_q[2].depth == 2'd2) ? label2_q[i] : path_sym[i][0], modulation
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: one complex term per factor slot
  // ---------------------------------------------------------------------------

  logic [TrSlots-1:0][FacSlots-1:0][1:0][TermW-1:0] term_q;

  always_ff @(posedge clk_i) begin
    logic [1:0][LevelW-1:0] level;
    logic [1:0][MaxLevels-1:0][ProductW-1:0] tab;
    for (int i = 0; i < TrSlots; i++) begin
      for (int slot = 0; slot < FacSlots; slot++) begin
        level = level_q[i][(slot==3)?1 : slot];
        tab   = tab_q[slot];
        term_q[i][slot][0] <= TermW'($signed(tab[0][level[0]])) - TermW'($signed(tab[1][level[1]]));
        term_q[i][slot][1] <= TermW'($signed(tab[0][level[1]])) + TermW'($signed(tab[1][level[0]]));
      end
    end
  end

  // Copy the depth flag per slot, beside the terms, so that it drives no more than one slot's
  // adders. The attribute stops synthesis from joining the copies again.
  (* keep *) logic [TrSlots-1:0] deep_q;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < TrSlots; i++) begin
      deep_q[i] <= step_q[3].depth == 2'd2;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: sum the terms of parts 0 and 2
  // ---------------------------------------------------------------------------

  logic [TrSlots-1:0][1:0][1:0][ProdW-1:0] part_q;

  always_ff @(posedge clk_i) begin
    logic signed [TrPartW-1:0] first;
    logic signed [TrPartW-1:0] second;
    for (int i = 0; i < TrSlots; i++) begin
      for (int axis = 0; axis < 2; axis++) begin
        first = TrPartW'($signed(term_q[i][0][axis])) + TrPartW'($signed(term_q[i][1][axis])) +
            (deep_q[i] ? TrPartW'($signed(term_q[i][2][axis])) : '0);
        second = (deep_q[i] ? '0 : TrPartW'($signed(term_q[i][2][axis]))) +
            TrPartW'($signed(term_q[i][3][axis]));
        part_q[i][0][axis] <= saturate(first);
        part_q[i][1][axis] <= saturate(second);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: survivor set for the lanes
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int i = 0; i < TrSlots; i++) begin
      set_o[i].present = surv_q[Stages][i].present;
      set_o[i].metric  = surv_q[Stages][i].metric;
      set_o[i].part    = part_q[i];
    end
  end

  assign set_valid_o = valid_q[Stages];
  assign set_meta_o  = step_q[Stages].meta;

`ifndef SYNTHESIS
  if (TrMacLatency != Stages + 1) begin : g_latency_check
    $error("vol_trellis_mac: TrMacLatency must match the stages");
  end

  // Every factor that a step reads has a position in its pair's word
  function automatic bit routes_complete();
    // verilator lint_off UNUSEDSIGNAL
    fac_src_t src;
    // verilator lint_on UNUSEDSIGNAL
    for (int nt = 1; nt <= MaxLayers; nt++) begin
      for (int step = 0; step < TrSteps; step++) begin
        for (int slot = 0; slot < FacSlots; slot++) begin
          src = find_source(nt, step, slot);
          if (step_info(
                  3'(nt), TrStepW'(step)
              ).exists && !step_info(
                  3'(nt), TrStepW'(step)
              ).last &&
                  (step >= 2 * StoredPairs || src.valid != FacRoutes[nt][step%8][slot].valid)) begin
            return 1'b0;
          end
        end
      end
    end
    return 1'b1;
  endfunction

  if (!routes_complete()) begin : g_route_check
    $error("vol_trellis_mac: a factor of a step has no word position");
  end

  // Lines of an RE follow each other with rising index, as the factor words assume
  logic line_valid_q;
  logic [TrCtxW+TrPairW-1:0] line_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q <= 1'b0;
    end else begin
      line_valid_q <= fac_we_i;
    end
  end

  always_ff @(posedge clk_i) begin
    line_addr_q <= fac_addr_i;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) fac_we_i &&
                   fac_addr_i[TrPairW-1:0] != '0 |-> line_valid_q &&
                   line_addr_q == fac_addr_i - 1'b1)
  else $error("vol_trellis_mac: table line out of order");

  // Only steps that leave survivors arrive
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> in_info.exists &&
                   !in_info.last)
  else $error("vol_trellis_mac: survivors of a last-depth step");

  // Parents are stored sets, and a stored set is written well before any child reads it
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && in_info.depth != 2'd0 |->
                   32'(in_parent) < StoredSets)
  else $error("vol_trellis_mac: parent set outside the symbol store");
  assert property (@(posedge clk_i) disable iff (!rst_ni) sym_write && in_valid_i &&
                   in_info.depth != 2'd0 |->
                   {in_meta_i.ctx, in_parent[1:0]} != {step_q[2].meta.ctx, step_q[2].meta.step[1:0]})
  else $error("vol_trellis_mac: symbol read of a set being written");

  // Every step below depth 0 that leaves survivors reads a stored set, at every layer count
  // Sets of index 4 and above are not written, so no set reaches the words of another context.
  function automatic bit parents_stored();
    // verilator lint_off UNUSEDSIGNAL
    vol_tr_step_t info;
    // verilator lint_on UNUSEDSIGNAL
    for (int nt = 1; nt <= MaxLayers; nt++) begin
      for (int step = 0; step < TrSteps; step++) begin
        info = step_info(3'(nt), TrStepW'(step));
        if (info.exists && !info.last && info.depth != 2'd0 && 32'(info.parent) >= StoredSets) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  if (!parents_stored()) begin : g_parent_check
    $error("vol_trellis_mac: a parent set lies outside the symbol store");
  end

  // Factor slots of columns above the step's depth read no factor, so their terms are zero
  function automatic bit column_above(logic [1:0] depth, int slot);
    int col;
    if (slot <= 1) col = slot;
    else if (depth == 2'd2) col = (slot == 2) ? 2 : 3;
    else col = slot - 2;
    return col > int'(depth);
  endfunction

  for (genvar slot = 0; slot < FacSlots; slot++) begin : g_column_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[2] && column_above(
        step_q[2].depth, slot
    ) |-> !route_q[slot].valid)
    else $error("vol_trellis_mac: factor of a column above the step's depth");
  end

  // Every survivor's parent slot exists
  for (genvar i = 0; i < TrSlots; i++) begin : g_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[2] && surv_q[2][i].present &&
                     step_q[2].depth == 2'd0 |-> parent2_q[i] == '0)
    else $error("vol_trellis_mac: survivor of the root with a parent slot");
  end
`endif

endmodule
