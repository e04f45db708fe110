// Exact-mode sweep

module vol_sweep
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic re_valid_i,
    output logic re_ready_o,
    // Trellis thresholds and linear-mode fields are not read
    // verilator lint_off UNUSEDSIGNAL
    input vol_re_cost_t re_i,
    input logic tab_valid_i,
    input vol_tab_line_t tab_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic slc_valid_i,
    input vol_tab_slice_t slc_i,
    output logic free_o,
    output logic pass_valid_o,
    output vol_pass_t pass_o,
    output vol_lane_in_t [Cfg.lanes-1:0] lane_o,
    output logic ctx_valid_o,
    output vol_llr_ctx_t ctx_o,
    input logic res_valid_i,
    // Only the header of a result is read
    // verilator lint_off UNUSEDSIGNAL
    input vol_pass_t res_pass_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [Cfg.lanes-1:0][FinalW-1:0] res_metric_i,
    input logic llr_credit_i
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned GridSize = MaxLevels * MaxLevels;
  localparam int unsigned MaxPasses = (GridSize + Lanes - 1) / Lanes;
  localparam int unsigned PassW = 4;
  // Hold enough REs for the depth-1 passes that fill one round trip through the lanes
  localparam int unsigned SlotCount = (LaneLatency + 1) / 2;
  localparam int unsigned SlotW = (SlotCount > 1) ? $clog2(SlotCount) : 1;
  localparam int unsigned SlotCountW = $clog2(SlotCount + 1);
  localparam int unsigned FlightW = $clog2(LaneReInFlight + 1);
  localparam int unsigned DfeProdW = DfeW + 4;
  localparam int unsigned ZTabW = ZW + 1;
  localparam int unsigned ZSumW = ZW + 2;
  localparam int unsigned Thresholds = MaxLevels - 1;
  localparam int unsigned GroupLanes = (Lanes < 16) ? Lanes : 16;
  localparam int unsigned Groups = Lanes / GroupLanes;
  localparam int unsigned WideW = 32;
  localparam int unsigned StorePtrW = $clog2(TabSlots);

  typedef logic signed [WideW-1:0] wide_t;
  typedef logic [MaxLevels-1:0][WideW-1:0] wide_tab_t;
  typedef logic [3:0][PassW-1:0] pass_tab_t;

  // Store word of one ordering: the costs of the layer of the same index, and
  // l_11, l_22, l_21 and the decision-feedback slope
  typedef struct packed {
    logic [1:0][MaxLevels-1:0][MetricW-1:0] cost;
    logic [1:0][LW-1:0] diag;
    logic [1:0][LW-1:0] l21;
    logic [1:0][DfeW-1:0] dfe;
  } line_word_t;

  typedef logic [1:0][Thresholds-1:0][ZW-1:0] slice_word_t;

  // Tables of one ordering, indexed by level
  typedef struct packed {
    logic [1:0][CW-1:0] c1;
    logic [1:0][CW-1:0] c2;
    logic [MaxLevels-1:0][ProdW-1:0] ltab1;
    logic [MaxLevels-1:0][ProdW-1:0] ltab2;
    logic [MaxLevels-1:0][ProdW-1:0] l21_re;
    logic [MaxLevels-1:0][ProdW-1:0] l21_im;
  } order_tab_t;

  // Slice tables of one ordering
  typedef struct packed {
    logic [MaxLevels-1:0][DfeProdW-1:0]   dfe_im;
    logic [1:0][MaxLevels-1:0][ZTabW-1:0] ztab;
    logic [1:0][Thresholds-1:0][ZW-1:0]   threshold;
  } slice_set_t;

  // Lane slot header of one RE between its start and its last pass
  typedef struct packed {
    logic two_layers;
    vol_mod_e modulation;
    logic [PassW-1:0] last_pass;
    vol_llr_ctx_t ctx;
  } slot_t;

  // Lane slot part of one ordering: its tables, the costs of the layer of the
  // same index and its slice tables
  typedef struct packed {
    order_tab_t tab;
    logic [1:0][MaxLevels-1:0][MetricW-1:0] cost;
    slice_set_t slice;
  } part_t;

  // Depth-1 pass of a two-layer RE on its way through the lanes
  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic order;
    logic [PassW-1:0] pass;
  } slice_head_t;

  // Slot and ordering of the slice tables to load
  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic order;
  } slice_pick_t;

  // Slice tables of the depth-1 pass about to return
  typedef struct packed {
    slice_head_t head;
    logic [Thresholds-1:0] used;
    slice_set_t set;
  } slice_tab_t;

  localparam int unsigned PartW = $bits(part_t);
  localparam int unsigned PartBankW = 512;
  localparam int unsigned PartBanks = (PartW + PartBankW - 1) / PartBankW;

  // Copies of the depth-2 choice: one per table read, then one per lane group
  localparam int unsigned ReadHead = 0;
  localparam int unsigned ReadLtab = 1;
  localparam int unsigned ReadL21Re = 2;
  localparam int unsigned ReadL21Im = 3;
  localparam int unsigned ReadCost = 4;
  localparam int unsigned ReadCopies = 5;
  localparam int unsigned D2Copies = ReadCopies + Groups;
  localparam int unsigned PickCopies = 4;
  localparam int unsigned ModCopies = 4;

  // Last pass index of a depth per modulation
  function automatic pass_tab_t last_pass_table();
    pass_tab_t table_out;
    for (int m = 0; m < 4; m++) begin
      table_out[m] = PassW'((MaxLevels * (2 << m) + Lanes - 1) / Lanes - 1);
    end
    return table_out;
  endfunction

  localparam pass_tab_t PassLast = last_pass_table();

  if (MaxPasses > 2 ** PassW) begin : g_pass_check
    $error("vol_sweep: too few lanes for the pass index");
  end

  if (LaneLatency != 3) begin : g_latency_check
    $error("vol_sweep: the slice is timed for a lane latency of three cycles");
  end

  // Add or subtract the factor times every level amplitude
  function automatic wide_tab_t level_table(wide_t offset, wide_t factor, logic subtract,
                                            vol_mod_e modulation);
    wide_t multiple;
    wide_t plus[8];
    wide_t minus[8];
    wide_tab_t table_out;
    for (int k = 0; k < 8; k++) begin
      multiple = factor * wide_t'(2 * k + 1);
      plus[k]  = subtract ? offset - multiple : offset + multiple;
      minus[k] = subtract ? offset + multiple : offset - multiple;
    end
    table_out = '0;
    for (int j = 0; j < MaxLevels; j++) begin
      for (int m = 0; m < 4; m++) begin
        if (modulation == vol_mod_e'(m) && j < (2 << m)) begin
          if (2 * j >= (2 << m)) begin
            table_out[j] = plus[j-(1<<m)];
          end else begin
            table_out[j] = minus[(1<<m)-1-j];
          end
        end
      end
    end
    return table_out;
  endfunction

  // Build the slot header of an RE from its record
  // verilator lint_off UNUSEDSIGNAL
  function automatic slot_t build_slot(vol_re_cost_t re);
    slot_t slot;
    slot.two_layers   = re.re.tok.job.nt == 3'd2;
    slot.modulation   = re.re.tok.job.modulation;
    slot.last_pass    = PassLast[re.re.tok.job.modulation];
    slot.ctx.tok      = re.re.tok;
    slot.ctx.clip     = re.re.clip;
    slot.ctx.poisoned = re.re.poisoned;
    slot.ctx.erase    = re.erase;
    slot.ctx.k_out    = re.k_out;
    return slot;
  endfunction

  // Build the tables of one ordering from the record and its store words
  function automatic part_t build_part(vol_re_cost_t re, logic order, line_word_t line,
                                       slice_word_t threshold,
                                       vol_mod_e [ModCopies-1:0] modulation);
    part_t part;
    wide_tab_t ltab1;
    wide_tab_t ltab2;
    wide_tab_t l21_re;
    wide_tab_t l21_im;
    wide_tab_t dfe_im;
    wide_tab_t ztab_re;
    wide_tab_t ztab_im;
    wide_t dfe_re;
    ltab1 = level_table('0, wide_t'($signed(line.diag[0])), 1'b0, modulation[0]);
    ltab2 = level_table('0, wide_t'($signed(line.diag[1])), 1'b0, modulation[0]);
    l21_re = level_table('0, wide_t'($signed(line.l21[0])), 1'b0, modulation[1]);
    l21_im = level_table('0, wide_t'($signed(line.l21[1])), 1'b0, modulation[1]);
    dfe_im = level_table('0, wide_t'($signed(line.dfe[1])), 1'b0, modulation[2]);
    dfe_re = wide_t'($signed(line.dfe[0]));
    ztab_re = level_table(wide_t'($signed(re.z0[order][0])), dfe_re, 1'b1, modulation[3]);
    ztab_im = level_table(wide_t'($signed(re.z0[order][1])), dfe_re, 1'b1, modulation[3]);
    part.tab.c1 = re.c[order][0];
    part.tab.c2 = re.c[order][1];
    part.cost = line.cost;
    part.slice.threshold = threshold;
    for (int j = 0; j < MaxLevels; j++) begin
      part.tab.ltab1[j]     = ltab1[j][ProdW-1:0];
      part.tab.ltab2[j]     = ltab2[j][ProdW-1:0];
      part.tab.l21_re[j]    = l21_re[j][ProdW-1:0];
      part.tab.l21_im[j]    = l21_im[j][ProdW-1:0];
      part.slice.dfe_im[j]  = dfe_im[j][DfeProdW-1:0];
      part.slice.ztab[0][j] = ztab_re[j][ZTabW-1:0];
      part.slice.ztab[1][j] = ztab_im[j][ZTabW-1:0];
    end
    return part;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Step a slot pointer
  function automatic logic [SlotW-1:0] next_slot(logic [SlotW-1:0] slot);
    return (32'(slot) == SlotCount - 1) ? '0 : slot + 1'b1;
  endfunction

  // Count the thresholds at or below one part of the target
  // The thresholds are non-decreasing, so the hits form a thermometer code and the count
  // is the position of its last one.
  function automatic logic [LevelW-1:0] slice_level(logic signed [ZSumW-1:0] z,
                                                    logic [Thresholds-1:0][ZW-1:0] threshold,
                                                    logic [Thresholds-1:0] used);
    logic [Thresholds:0] hit;
    logic [  LevelW-1:0] level;
    for (int j = 0; j < Thresholds; j++) begin
      hit[j] = used[j] && z >= ZSumW'($signed(threshold[j]));
    end
    hit[Thresholds] = 1'b0;
    level = '0;
    for (int j = 0; j < Thresholds; j++) begin
      if (hit[j] && !hit[j+1]) begin
        level = level | LevelW'(j + 1);
      end
    end
    return level;
  endfunction

  slot_t [SlotCount-1:0] slot_q;
  part_t [SlotCount-1:0][1:0] part_q;
  part_t part_new;
  (* keep *) logic [SlotCount-1:0] write_head_q;
  (* keep *) logic [SlotCount-1:0][1:0][PartBanks-1:0] write_sel_q;
  logic [SlotW-1:0] write_ptr_q;
  logic [SlotW-1:0] issue_ptr_q;
  logic [SlotCountW-1:0] slot_count_q;
  logic [SlotCountW-1:0] start_count_q;
  logic issue_order_q;
  logic [PassW-1:0] issue_pass_q;
  logic [FlightW-1:0] flight_q;
  logic flight_two_q;

  logic re_two_layers;
  logic accept;
  (* keep *) logic [D2Copies-1:0] d2_q;
  logic start_pending;
  logic issue_d1;
  logic issue_d2;
  logic issue;
  logic [ReadCopies-1:0][SlotW-1:0] read_slot;
  logic [ReadCopies-1:0] read_order;
  logic [SlotW-1:0] sel_slot;
  logic sel_order;
  logic [PassW-1:0] sel_pass;
  slot_t sel;
  logic [1:0][CW-1:0] sel_c;
  logic [MaxLevels-1:0][ProdW-1:0] sel_ltab;
  logic [MaxLevels-1:0][ProdW-1:0] sel_l21_re;
  logic [MaxLevels-1:0][ProdW-1:0] sel_l21_im;
  logic [1:0][MaxLevels-1:0][MetricW-1:0] sel_cost;
  logic last_of_depth;
  logic last_order;
  logic final_pass;
  logic release_slot;
  logic d1_done;
  logic delivered;
  logic [MaxPasses-1:0] pass_hot;
  logic [MaxLevels-1:0] level_ok;

  logic head_valid_q;
  slice_head_t head_q;
  (* keep *) slice_pick_t [PickCopies-1:0] pick_q;
  slice_set_t head_set;
  logic [Thresholds-1:0] head_used;
  logic slice_valid_q;
  slice_tab_t slice_q;
  logic [MaxPasses-1:0] slice_hot;
  logic [Lanes-1:0][1:0][LevelW-1:0] level2_q;

  // ---------------------------------------------------------------------------
  // Table store
  // ---------------------------------------------------------------------------

  line_word_t line_wdata;
  line_word_t line_rdata;
  slice_word_t slice_rdata;
  logic fetch_q;
  logic [TabSlotW-1:0] fetch_slot_q;
  logic fetch_order_q;
  logic first_done_q;
  logic fetch_match;
  logic fetch_order;
  logic first_write;
  logic store_match;
  (* keep *) vol_mod_e [ModCopies-1:0] mod_q;

  assign line_wdata.cost = tab_i.cost;
  assign line_wdata.diag = tab_i.diag;
  assign line_wdata.l21 = tab_i.fac[0][0];
  assign line_wdata.dfe = tab_i.dfe;

  // Read the waiting record's words one ordering per cycle
  // The first ordering's words go into the free lane slot as they come out, and the
  // record is accepted with the second ordering's words, so the store needs one word of
  // each kind per cycle. The first ordering may also go into the slot whose last pass
  // leaves in the same cycle, because that pass reads the slot before the write.
  assign fetch_match = fetch_q && (fetch_slot_q == re_i.slot);
  assign first_write = re_valid_i && !first_done_q && fetch_match && !fetch_order_q &&
      ((32'(slot_count_q) < SlotCount) || release_slot);
  assign fetch_order = first_done_q || first_write;
  assign store_match = first_done_q && fetch_match && fetch_order_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q      <= 1'b0;
      first_done_q <= 1'b0;
    end else begin
      fetch_q <= re_valid_i && !accept;
      if (accept) begin
        first_done_q <= 1'b0;
      end else if (first_write) begin
        first_done_q <= 1'b1;
      end
    end
  end

  // Copy the modulation for each pair of level tables
  // A record waits at least one cycle before its words are built, so the copies already
  // hold its modulation. They keep the table selects under a thousand pins each, and the
  // attribute stops synthesis from joining them again.
  always_ff @(posedge clk_i) begin
    fetch_slot_q  <= re_i.slot;
    fetch_order_q <= fetch_order;
    mod_q         <= {ModCopies{re_i.re.tok.job.modulation}};
  end

  // Keep the lines and the slice items of both orderings, one word per slot and ordering
  vol_ram_1r1w #(
      .Width($bits(line_word_t)),
      .Depth(2 * TabSlots)
  ) u_line_ram (
      .clk_i  (clk_i),
      .we_i   (tab_valid_i && tab_i.index[TabIndexW-1:1] == '0),
      .waddr_i({StorePtrW'(tab_i.slot), tab_i.index[0]}),
      .wdata_i(line_wdata),
      .re_i   (re_valid_i),
      .raddr_i({StorePtrW'(re_i.slot), fetch_order}),
      .rdata_o(line_rdata)
  );

  vol_ram_1r1w #(
      .Width($bits(slice_word_t)),
      .Depth(2 * TabSlots)
  ) u_slice_ram (
      .clk_i  (clk_i),
      .we_i   (slc_valid_i),
      .waddr_i({StorePtrW'(slc_i.slot), slc_i.order}),
      .wdata_i(slc_i.threshold),
      .re_i   (re_valid_i),
      .raddr_i({StorePtrW'(re_i.slot), fetch_order}),
      .rdata_o(slice_rdata)
  );

  // Free the store slot once its words are in a lane slot
  assign free_o = accept;

  // ---------------------------------------------------------------------------
  // Lane slots
  // ---------------------------------------------------------------------------

  // Accept an RE into a free slot
  assign re_two_layers = re_i.re.tok.job.nt == 3'd2;
  assign re_ready_o = store_match && (32'(slot_count_q) < SlotCount) && llr_credit_i
      && (32'(flight_q) < LaneReInFlight) && (flight_q == '0 || re_two_layers == flight_two_q);
  assign accept = re_valid_i && re_ready_o;

  always_comb begin
    part_new = build_part(re_i, fetch_order_q, line_rdata, slice_rdata, mod_q);
  end

  // Write a slot part bank by bank, each bank with its own copy of the write select
  // The copies keep every write enable under a thousand pins. The attribute stops
  // synthesis from joining them again.
  for (genvar slot = 0; slot < SlotCount; slot++) begin : g_slot
    always_ff @(posedge clk_i) begin
      if (accept && write_head_q[slot]) begin
        slot_q[slot] <= build_slot(re_i);
      end
    end

    for (genvar order = 0; order < 2; order++) begin : g_part
      for (genvar bank = 0; bank < PartBanks; bank++) begin : g_bank
        localparam int unsigned Low = bank * PartBankW;
        localparam int unsigned High = (Low + PartBankW < PartW) ? Low + PartBankW : PartW;
        always_ff @(posedge clk_i) begin
          if ((order == 0 ? first_write : accept) && write_sel_q[slot][order][bank]) begin
            part_q[slot][order][High-1:Low] <= part_new[High-1:Low];
          end
        end
      end
    end
  end

  // Choose the pass of this cycle
  // A depth-1 result starts its depth-2 pass at once, so depth-1 metrics never wait in
  // storage, and a new depth-1 pass takes only the cycles that no result claims. The sweep
  // follows its depth-1 passes itself, so the depth-2 choice comes from registers.
  assign issue_d2 = d2_q[0];
  assign start_pending = start_count_q != '0;
  assign issue_d1 = !issue_d2 && start_pending;
  assign issue = issue_d1 || issue_d2;

  // Select the slot and ordering once per table, each with its own copy of the choice
  for (genvar copy = 0; copy < ReadCopies; copy++) begin : g_read
    assign read_slot[copy]  = d2_q[copy] ? res_pass_i.slot[SlotW-1:0] : issue_ptr_q;
    assign read_order[copy] = d2_q[copy] ? res_pass_i.order[0] : issue_order_q;
  end

  assign sel_slot = read_slot[ReadHead];
  assign sel_order = read_order[ReadHead];
  assign sel_pass = issue_d2 ? res_pass_i.pass : issue_pass_q;
  assign sel = slot_q[sel_slot];

  assign sel_c = d2_q[ReadLtab] ? part_q[read_slot[ReadLtab]][read_order[ReadLtab]].tab.c2 :
      part_q[read_slot[ReadLtab]][read_order[ReadLtab]].tab.c1;
  assign sel_ltab = d2_q[ReadLtab] ? part_q[read_slot[ReadLtab]][read_order[ReadLtab]].tab.ltab2 :
      part_q[read_slot[ReadLtab]][read_order[ReadLtab]].tab.ltab1;
  assign sel_l21_re = part_q[read_slot[ReadL21Re]][read_order[ReadL21Re]].tab.l21_re;
  assign sel_l21_im = part_q[read_slot[ReadL21Im]][read_order[ReadL21Im]].tab.l21_im;
  assign sel_cost = part_q[read_slot[ReadCost]][d2_q[ReadCost]^read_order[ReadCost]].cost;

  assign last_of_depth = sel_pass == sel.last_pass;
  assign last_order = sel_order == sel.two_layers;
  assign final_pass = issue_d2 || !sel.two_layers;
  assign d1_done = issue_d1 && last_of_depth && last_order;
  assign release_slot = issue && final_pass && last_of_depth && last_order;
  assign delivered = res_valid_i && res_pass_i.final_pass && res_pass_i.last_pass
      && res_pass_i.order[0] == flight_two_q;

  // Assemble the broadcast header and tables
  always_comb begin
    pass_o             = '0;
    pass_o.slot        = 4'(sel_slot);
    pass_o.order       = OrderW'(sel_order);
    pass_o.ref_layer   = LayerW'(sel_order);
    pass_o.depth       = issue_d2 ? 2'd2 : 2'd1;
    pass_o.pass        = sel_pass;
    pass_o.final_pass  = final_pass;
    pass_o.last_pass   = final_pass && last_of_depth;
    pass_o.keep_parent = issue_d2;
    pass_o.c           = sel_c;
    pass_o.ltab        = sel_ltab;
    pass_o.cost        = sel_cost;
  end

  assign pass_valid_o = issue;
  assign ctx_valid_o = issue;
  assign ctx_o = sel.ctx;

  // Decode the pass index and the levels in use
  always_comb begin
    for (int p = 0; p < MaxPasses; p++) begin
      pass_hot[p] = 32'(sel_pass) == p;
    end
    for (int j = 0; j < MaxLevels; j++) begin
      level_ok[j] = 5'(j) < levels_per_axis(sel.modulation);
    end
  end

  // Follow depth-1 passes of two-layer REs through the lanes
  // The slice of a depth-1 pass is prepared while its metrics are in the lanes, so the
  // depth-2 pass leaves in the cycle its parent metrics arrive.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q  <= 1'b0;
      slice_valid_q <= 1'b0;
      d2_q          <= '0;
    end else begin
      head_valid_q  <= issue_d1 && sel.two_layers;
      slice_valid_q <= head_valid_q;
      d2_q          <= {D2Copies{slice_valid_q}};
    end
  end

  // Copy the slot and ordering for each part of the slice tables
  always_ff @(posedge clk_i) begin
    head_q <= '{slot: sel_slot, order: sel_order, pass: sel_pass};
    pick_q <= {PickCopies{slice_pick_t'({sel_slot, sel_order})}};
  end

  // Load the slice tables every cycle, since the slice reads them one cycle after a head
  assign head_set.dfe_im = part_q[pick_q[0].slot][pick_q[0].order].slice.dfe_im;
  assign head_set.ztab[0] = part_q[pick_q[1].slot][pick_q[1].order].slice.ztab[0];
  assign head_set.ztab[1] = part_q[pick_q[2].slot][pick_q[2].order].slice.ztab[1];
  assign head_set.threshold = part_q[pick_q[3].slot][pick_q[3].order].slice.threshold;

  always_comb begin
    for (int j = 0; j < Thresholds; j++) begin
      head_used[j] = 5'(j + 1) < levels_per_axis(slot_q[head_q.slot].modulation);
    end
  end

  always_ff @(posedge clk_i) begin
    slice_q.head <= head_q;
    slice_q.used <= head_used;
    slice_q.set  <= head_set;
  end

  always_comb begin
    for (int p = 0; p < MaxPasses; p++) begin
      slice_hot[p] = 32'(slice_q.head.pass) == p;
    end
  end

  // Drive every lane, to the lane registers after the owner select
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    localparam int unsigned Copy = ReadCopies + lane / GroupLanes;
    logic [LevelW-1:0] grid_i;
    logic [LevelW-1:0] grid_q;
    logic on_grid;
    logic [LevelW-1:0] slice_grid_i;
    logic [LevelW-1:0] slice_grid_q;
    logic signed [ZTabW-1:0] z_base_re;
    logic signed [ZTabW-1:0] z_base_im;
    logic signed [DfeProdW-1:0] z_cross_re;
    logic signed [DfeProdW-1:0] z_cross_im;
    logic signed [ZSumW-1:0] z_re;
    logic signed [ZSumW-1:0] z_im;
    logic signed [ProdW-1:0] part_re;
    logic signed [ProdW-1:0] part_im;

    // Map the pass to grid levels
    always_comb begin
      grid_i  = '0;
      grid_q  = '0;
      on_grid = 1'b0;
      for (int p = 0; p < MaxPasses; p++) begin
        if (pass_hot[p] && p * Lanes + lane < GridSize) begin
          grid_i  = LevelW'((p * Lanes + lane) >> 4);
          grid_q  = LevelW'(p * Lanes + lane);
          on_grid = 1'b1;
        end
      end
    end

    // Map the returning pass to grid levels
    always_comb begin
      slice_grid_i = '0;
      slice_grid_q = '0;
      for (int p = 0; p < MaxPasses; p++) begin
        if (slice_hot[p] && p * Lanes + lane < GridSize) begin
          slice_grid_i = LevelW'((p * Lanes + lane) >> 4);
          slice_grid_q = LevelW'(p * Lanes + lane);
        end
      end
    end

    // Slice the other layer
    assign z_base_re = slice_q.set.ztab[0][slice_grid_i];
    assign z_base_im = slice_q.set.ztab[1][slice_grid_q];
    assign z_cross_re = slice_q.set.dfe_im[slice_grid_q];
    assign z_cross_im = slice_q.set.dfe_im[slice_grid_i];
    assign z_re = ZSumW'(z_base_re) + ZSumW'(z_cross_re);
    assign z_im = ZSumW'(z_base_im) - ZSumW'(z_cross_im);

    always_ff @(posedge clk_i) begin
      level2_q[lane][0] <= slice_level(z_re, slice_q.set.threshold[0], slice_q.used);
      level2_q[lane][1] <= slice_level(z_im, slice_q.set.threshold[1], slice_q.used);
    end

    // Form the partial sum of the other layer
    // Each part of l_21 s stays below 2^28 in magnitude, so the sums fit the product width.
    assign part_re = $signed(sel_l21_re[grid_i]) - $signed(sel_l21_im[grid_q]);
    assign part_im = $signed(sel_l21_re[grid_q]) + $signed(sel_l21_im[grid_i]);

    always_comb begin
      lane_o[lane].valid = (d2_q[Copy] || start_pending) && on_grid && level_ok[grid_i] &&
          level_ok[grid_q];
      if (d2_q[Copy]) begin
        lane_o[lane].lev_i   = level2_q[lane][0];
        lane_o[lane].lev_q   = level2_q[lane][1];
        lane_o[lane].parent  = res_metric_i[lane];
        lane_o[lane].part[0] = part_re;
        lane_o[lane].part[1] = part_im;
      end else begin
        lane_o[lane].lev_i  = grid_i;
        lane_o[lane].lev_q  = grid_q;
        lane_o[lane].parent = '0;
        lane_o[lane].part   = '0;
      end
    end
  end

  // Track slots, depth-1 progress and REs in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q   <= '0;
      write_head_q  <= SlotCount'(1);
      write_sel_q   <= (SlotCount * 2 * PartBanks)'({(2 * PartBanks) {1'b1}});
      issue_ptr_q   <= '0;
      slot_count_q  <= '0;
      start_count_q <= '0;
      issue_order_q <= 1'b0;
      issue_pass_q  <= '0;
      flight_q      <= '0;
      flight_two_q  <= 1'b0;
    end else begin
      if (accept) begin
        write_ptr_q  <= next_slot(write_ptr_q);
        flight_two_q <= re_two_layers;
        for (int slot = 0; slot < SlotCount; slot++) begin
          write_head_q[slot] <= next_slot(write_ptr_q) == SlotW'(slot);
          write_sel_q[slot]  <= {(2 * PartBanks) {next_slot(write_ptr_q) == SlotW'(slot)}};
        end
      end
      if (issue_d1) begin
        if (!last_of_depth) begin
          issue_pass_q <= issue_pass_q + 1'b1;
        end else if (!last_order) begin
          issue_pass_q  <= '0;
          issue_order_q <= 1'b1;
        end else begin
          issue_pass_q  <= '0;
          issue_order_q <= 1'b0;
          issue_ptr_q   <= next_slot(issue_ptr_q);
        end
      end
      slot_count_q  <= slot_count_q + SlotCountW'(accept) - SlotCountW'(release_slot);
      start_count_q <= start_count_q + SlotCountW'(accept) - SlotCountW'(d1_done);
      flight_q      <= flight_q + FlightW'(accept) - FlightW'(delivered);
    end
  end

`ifndef SYNTHESIS
  // Input stream holds until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_valid_i && !re_ready_o |=> re_valid_i &&
                   $stable(
      re_i
  ))
  else $error("vol_sweep: RE changed while waiting");

  // Only exact-mode REs of one or two layers
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> re_i.re.tok.job.mode ==
                   ModeExact && (re_i.re.tok.job.nt == 3'd1 || re_i.re.tok.job.nt == 3'd2))
  else $error("vol_sweep: RE outside exact mode with one or two layers");

  // Store slots are written only while free, in the order of the records, and an RE
  // takes its slot only after every word it reads is written
  logic [StorePtrW-1:0] expect_slot_q;
  logic [TabSlots-1:0][1:0] line_filled_q;
  logic [TabSlots-1:0][1:0] slice_filled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_slot_q  <= '0;
      line_filled_q  <= '0;
      slice_filled_q <= '0;
    end else begin
      if (tab_valid_i) begin
        line_filled_q[tab_i.slot][tab_i.index[0]] <= 1'b1;
      end
      if (slc_valid_i) begin
        slice_filled_q[slc_i.slot][slc_i.order] <= 1'b1;
      end
      if (accept) begin
        expect_slot_q <= (32'(expect_slot_q) == TabSlots - 1) ? '0 : expect_slot_q + 1'b1;
        line_filled_q[re_i.slot] <= '0;
        slice_filled_q[re_i.slot] <= '0;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) tab_valid_i |->
                   32'(tab_i.slot) < TabSlots && tab_i.index < 2 &&
                   !line_filled_q[tab_i.slot][tab_i.index[0]])
  else $error("vol_sweep: table line into a slot in use");
  assert property (@(posedge clk_i) disable iff (!rst_ni) slc_valid_i |->
                   32'(slc_i.slot) < TabSlots && !slice_filled_q[slc_i.slot][slc_i.order])
  else $error("vol_sweep: slice line into a slot in use");
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |->
                   re_i.slot == TabSlotW'(expect_slot_q) && line_filled_q[re_i.slot][0] &&
                   (!re_two_layers || line_filled_q[re_i.slot][1]) && slice_filled_q[re_i.slot] == 2'b11)
  else $error("vol_sweep: RE taken before its tables");

  // Credit and in-flight limits
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> llr_credit_i)
  else $error("vol_sweep: RE started without credit");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(flight_q) <= LaneReInFlight)
  else $error("vol_sweep: too many REs in flight");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(slot_count_q) <= SlotCount &&
                   start_count_q <= slot_count_q)
  else $error("vol_sweep: slot accounting broken");

  // Depth-1 results belong to a live slot, and arrive when the sweep expects them
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_d2 |-> slot_count_q != '0 &&
                   res_pass_i.depth == 2'd1 && sel.two_layers)
  else $error("vol_sweep: depth-1 result without its slot");
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_d2 == (res_valid_i &&
                   !res_pass_i.final_pass))
  else $error("vol_sweep: depth-1 result out of step with its pass");

  // Every copy of the depth-2 choice and of the write select follows its source
  assert property (@(posedge clk_i) disable iff (!rst_ni) d2_q == {D2Copies{issue_d2}})
  else $error("vol_sweep: a copy of the depth-2 choice differs");
  logic write_sel_match;
  always_comb begin
    write_sel_match = 1'b1;
    for (int slot = 0; slot < SlotCount; slot++) begin
      write_sel_match &= write_head_q[slot] == (write_ptr_q == SlotW'(slot)) &&
          write_sel_q[slot] == {(2 * PartBanks) {write_ptr_q == SlotW'(slot)}};
    end
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_sel_match)
  else $error("vol_sweep: a copy of the write select differs");

  // Depth-2 passes find their slice prepared
  logic level_valid_q;
  slice_head_t level_head_q;
  slice_head_t issue_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_valid_q <= 1'b0;
    end else begin
      level_valid_q <= slice_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    level_head_q <= slice_q.head;
  end

  assign issue_head = '{slot: sel_slot, order: sel_order, pass: sel_pass};

  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_d2 |-> level_valid_q &&
                   level_head_q == issue_head)
  else $error("vol_sweep: depth-2 pass without its slice");

  // Thresholds in use are non-decreasing
  function automatic logic thresholds_ordered(slice_word_t slice, vol_mod_e modulation);
    logic ordered;
    logic [4:0] levels;
    logic signed [ZW-1:0] lower;
    logic signed [ZW-1:0] upper;
    ordered = 1'b1;
    levels  = levels_per_axis(modulation);
    for (int axis = 0; axis < 2; axis++) begin
      for (int j = 1; j < Thresholds; j++) begin
        lower = slice[axis][j-1];
        upper = slice[axis][j];
        if (5'(j + 1) < levels && upper < lower) begin
          ordered = 1'b0;
        end
      end
    end
    return ordered;
  endfunction

  logic re_ordered;
  assign re_ordered = thresholds_ordered(slice_rdata, re_i.re.tok.job.modulation);

  assert property (@(posedge clk_i) disable iff (!rst_ni) (first_write || accept) && re_two_layers
                   |-> re_ordered)
  else $error("vol_sweep: slice thresholds out of order");

  // Slots are released in ring order, so a full ring frees the slot of the next write
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_slot && 32'(slot_count_q) ==
                   SlotCount |-> sel_slot == write_ptr_q)
  else $error("vol_sweep: slot released out of ring order");

  // The copies of the modulation hold the record's own when its words are built
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_write || accept |->
                   mod_q == {ModCopies{re_i.re.tok.job.modulation}})
  else $error("vol_sweep: a copy of the modulation differs from the record");

  // The first ordering's part is in the lane slot before the record is accepted
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> first_done_q && fetch_order_q)
  else $error("vol_sweep: record accepted before its first ordering");

  // Every delivery matches an RE in flight
  assert property (@(posedge clk_i) disable iff (!rst_ni) delivered |-> flight_q != '0)
  else $error("vol_sweep: delivery without an RE in flight");
`endif

endmodule
