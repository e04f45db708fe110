// Trellis context stores

module vol_trellis_drive_store
  import vol_pkg::*;
  import vol_trellis_pkg::*;
#(
    localparam int unsigned PairCountW = $clog2(TrSteps / 2 + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic [TrCtxW-1:0] start_ctx_i,
    input logic [2:0] start_nt_i,
    input vol_llr_targets_t start_c_i,
    output logic [PairCountW-1:0] target_pairs_o,
    input logic tab_valid_i,
    // Only the slot, index, pivots and costs of a line are stored here
    // verilator lint_off UNUSEDSIGNAL
    input vol_tab_line_t tab_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic set_valid_i,
    // Only the context, step and layer count of a stored set are read
    // verilator lint_off UNUSEDSIGNAL
    input vol_tr_meta_t set_meta_i,
    // verilator lint_on UNUSEDSIGNAL
    input vol_tr_lane_set_t set_i,
    input logic issue_i,
    // Only the depth and part source of an issued step, and the context, step, layer and
    // parent of the step under way, are read
    // verilator lint_off UNUSEDSIGNAL
    input vol_tr_step_t issue_info_i,
    input vol_tr_meta_t read_meta_i,
    input vol_tr_step_t read_info_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic part2_wait_o,
    output logic part2_read_o,
    output logic [1:0][LW-1:0] head_o,
    output logic [1:0][1:0][CW-1:0] target_o,
    output logic [1:0][MaxLevels-1:0][MetricW-1:0] cost_o,
    output vol_tr_lane_set_t set_o
);

  localparam int unsigned Pairs = TrSteps / 2;
  localparam int unsigned PairAddrW = TrCtxW + TrPairW;
  localparam int unsigned CostAddrW = TrCtxW + LayerW;
  localparam int unsigned SetAddrW = TrCtxW + TrSetW;
  localparam int unsigned Part2AddrW = TrCtxW + 1;
  localparam int unsigned CostW = 2 * MaxLevels * MetricW;
  localparam int unsigned HeadW = 2 * LW;

  // Step targets by pair
  typedef logic [1:0][1:0][CW-1:0] pair_target_t;
  typedef pair_target_t [Pairs-1:0] re_target_t;

  // Part 2 of a set
  typedef logic [TrSlots-1:0][1:0][ProdW-1:0] set_part2_t;

  // Pick the step targets of an RE
  function automatic re_target_t step_targets(vol_llr_targets_t c, logic [2:0] nt);
    re_target_t targets;
    targets = '0;
    for (int s = 0; s < TrSteps; s++) begin
      if (step_info(nt, TrStepW'(s)).exists) begin
        targets[s/2][s%2] = c[step_info(nt, TrStepW'(s)).order][step_info(nt, TrStepW'(s)).depth];
      end
    end
    return targets;
  endfunction

  // Count the step pairs of an RE
  function automatic logic [PairCountW-1:0] pair_count(logic [2:0] nt);
    return PairCountW'((32'(step_count(nt)) + 1) >> 1);
  endfunction

  logic read_first_q;
  logic read_set_q;
  logic read_part2_q;
  vol_tr_slot_t [TrSlots-1:0] set_rdata;
  set_part2_t part2_rdata;

  // Register the read enables, which fan out to every macro of the memories
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_first_q <= 1'b0;
      read_set_q   <= 1'b0;
      read_part2_q <= 1'b0;
    end else begin
      read_first_q <= issue_i;
      read_set_q   <= issue_i && issue_info_i.depth != 2'd0;
      read_part2_q <= issue_i && issue_info_i.depth != 2'd0 && issue_info_i.part_src;
    end
  end

  assign part2_read_o = read_part2_q;

  // Write the step targets one pair a cycle
  // Pair 0 is written in the cycle after the start, before the first read can come. The
  // other pairs hold steps below depth 0, which wait for a stored set.
  logic [PairCountW-1:0] tw_count_q;
  logic [TrCtxW-1:0] tw_ctx_q;
  logic [TrPairW-1:0] tw_pair_q;
  re_target_t tw_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tw_count_q <= '0;
    end else if (start_i) begin
      tw_count_q <= pair_count(start_nt_i);
    end else if (tw_count_q != '0) begin
      tw_count_q <= tw_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      tw_ctx_q  <= start_ctx_i;
      tw_pair_q <= '0;
      tw_hold_q <= step_targets(start_c_i, start_nt_i);
    end else if (tw_count_q != '0) begin
      tw_pair_q <= tw_pair_q + 1'b1;
      tw_hold_q <= re_target_t'(tw_hold_q >> $bits(pair_target_t));
    end
  end

  assign target_pairs_o = tw_count_q;

  // Step pivots by pair, written by the table lines
  vol_ram_1r1w #(
      .Width(HeadW),
      .Depth(TrContexts << TrPairW)
  ) u_head_ram (
      .clk_i  (clk_i),
      .we_i   (tab_valid_i),
      .waddr_i(PairAddrW'({TrCtxW'(tab_i.slot), TrPairW'(tab_i.index)})),
      .wdata_i(tab_i.diag),
      .re_i   (read_first_q),
      .raddr_i(PairAddrW'({read_meta_i.ctx, read_meta_i.step[TrStepW-1:1]})),
      .rdata_o(head_o)
  );

  // Step targets by pair
  vol_ram_1r1w #(
      .Width($bits(pair_target_t)),
      .Depth(TrContexts << TrPairW)
  ) u_target_ram (
      .clk_i  (clk_i),
      .we_i   (tw_count_q != '0),
      .waddr_i(PairAddrW'({tw_ctx_q, tw_pair_q})),
      .wdata_i(tw_hold_q[0]),
      .re_i   (read_first_q),
      .raddr_i(PairAddrW'({read_meta_i.ctx, read_meta_i.step[TrStepW-1:1]})),
      .rdata_o(target_o)
  );

  // Costs by layer, written by the table lines
  vol_ram_1r1w #(
      .Width(CostW),
      .Depth(TrContexts * MaxLayers)
  ) u_cost_ram (
      .clk_i  (clk_i),
      .we_i   (tab_valid_i && tab_i.cost_valid),
      .waddr_i(CostAddrW'({TrCtxW'(tab_i.slot), tab_i.index[LayerW-1:0]})),
      .wdata_i(tab_i.cost),
      .re_i   (read_first_q),
      .raddr_i(CostAddrW'({read_meta_i.ctx, read_info_i.layer})),
      .rdata_o(cost_o)
  );

  // Survivor sets without part 2
  vol_tr_slot_t [TrSlots-1:0] set_wdata;
  set_part2_t part2_wdata;

  always_comb begin
    for (int k = 0; k < TrSlots; k++) begin
      set_wdata[k].present = set_i[k].present;
      set_wdata[k].metric = set_i[k].metric;
      set_wdata[k].part = set_i[k].part[0];
      part2_wdata[k] = set_i[k].part[1];
    end
  end

  vol_ram_1r1w #(
      .Width($bits(set_wdata)),
      .Depth(TrContexts * TrSets)
  ) u_set_ram (
      .clk_i  (clk_i),
      .we_i   (set_valid_i),
      .waddr_i(SetAddrW'({set_meta_i.ctx, set_meta_i.step[TrSetW-1:0]})),
      .wdata_i(set_wdata),
      .re_i   (read_set_q),
      .raddr_i(SetAddrW'({read_meta_i.ctx, read_info_i.parent[TrSetW-1:0]})),
      .rdata_o(set_rdata)
  );

  // Part 2 of the sets of split steps
  // The single port reads for a step that takes part 2 and otherwise writes a waiting or
  // an arriving set. Such a step is chosen only after two cycles without a part 2 read
  // and with no set waiting, so a set that waits behind a read is written in the next
  // cycle, and one buffer loaded in every cycle is enough.
  logic set_splits;
  logic part2_wait_q;
  logic [Part2AddrW-1:0] part2_wait_addr_q;
  set_part2_t part2_wait_data_q;
  logic part2_we;
  logic [Part2AddrW-1:0] part2_addr;
  // Keep one pick per half of the slots to halve the fan-out of the select
  (* keep *) logic [1:0] part2_pick_q;
  set_part2_t part2_write;

  assign set_splits = set_valid_i && step_splits(set_meta_i.nt, set_meta_i.step);
  assign part2_we = !read_part2_q && (part2_wait_q || set_splits);
  assign part2_addr = read_part2_q ? {read_meta_i.ctx, read_info_i.parent[0]} :
      part2_wait_q ? part2_wait_addr_q : {set_meta_i.ctx, set_meta_i.step[0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part2_wait_q <= 1'b0;
      part2_pick_q <= '0;
    end else begin
      part2_wait_q <= set_splits && (read_part2_q || part2_wait_q);
      part2_pick_q <= {2{set_splits && (read_part2_q || part2_wait_q)}};
    end
  end

  assign part2_wait_o = part2_wait_q;

  // Pick the write data with a copy of the wait flag for each half of the slots
  always_comb begin
    for (int k = 0; k < TrSlots; k++) begin
      part2_write[k] = part2_pick_q[k/(TrSlots/2)] ? part2_wait_data_q[k] : part2_wdata[k];
    end
  end

  always_ff @(posedge clk_i) begin
    part2_wait_addr_q <= {set_meta_i.ctx, set_meta_i.step[0]};
    part2_wait_data_q <= part2_wdata;
  end

  vol_ram_sp #(
      .Width($bits(set_part2_t)),
      .Depth(TrContexts * 2)
  ) u_part2_ram (
      .clk_i  (clk_i),
      .req_i  (read_part2_q || part2_we),
      .we_i   (part2_we),
      .addr_i (part2_addr),
      .wdata_i(part2_write),
      .rdata_o(part2_rdata)
  );

  // Join each read set with its part 2
  always_comb begin
    for (int k = 0; k < TrSlots; k++) begin
      set_o[k].present = set_rdata[k].present;
      set_o[k].metric  = set_rdata[k].metric;
      set_o[k].part[0] = set_rdata[k].part;
      set_o[k].part[1] = part2_rdata[k];
    end
  end

`ifndef SYNTHESIS
  // Target rows written before they are read
  logic [TrContexts-1:0][Pairs-1:0] target_rows_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_rows_q <= '0;
    end else begin
      if (tw_count_q != '0) begin
        target_rows_q[tw_ctx_q][tw_pair_q] <= 1'b1;
      end
      if (start_i) begin
        target_rows_q[start_ctx_i] <= '0;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) read_first_q |->
                   32'(read_meta_i.step[TrStepW-1:1]) < Pairs &&
                   target_rows_q[read_meta_i.ctx][read_meta_i.step[TrStepW-1:1]])
  else $error("vol_trellis_drive_store: target row read before its write");
  assert property (@(posedge clk_i) disable iff (!rst_ni) tw_count_q != '0 |->
                   32'(tw_pair_q) < Pairs && !target_rows_q[tw_ctx_q][tw_pair_q])
  else $error("vol_trellis_drive_store: target row written twice");

  // Part 2 port schedule
  assert property (@(posedge clk_i) disable iff (!rst_ni) part2_pick_q == {2{part2_wait_q}})
  else $error("vol_trellis_drive_store: copy of the part 2 wait flag differs");
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_part2_q |-> !part2_wait_q)
  else $error("vol_trellis_drive_store: part 2 read while a set waits");
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_part2_q |=> !read_part2_q ##1
                   !read_part2_q)
  else $error("vol_trellis_drive_store: part 2 reads closer than three cycles");
  assert property (@(posedge clk_i) disable iff (!rst_ni) part2_wait_q |-> part2_we &&
                   part2_addr == part2_wait_addr_q)
  else $error("vol_trellis_drive_store: waiting set not written in the next cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_part2_q |-> read_set_q)
  else $error("vol_trellis_drive_store: part 2 read without its set");

  // Part 2 read after its write
  logic [TrContexts-1:0][1:0] part2_words_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part2_words_q <= '0;
    end else begin
      if (part2_we) begin
        part2_words_q[part2_addr[Part2AddrW-1:1]][part2_addr[0]] <= 1'b1;
      end
      if (start_i) begin
        part2_words_q[start_ctx_i] <= '0;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) read_part2_q |->
                   part2_words_q[read_meta_i.ctx][read_info_i.parent[0]] &&
                   step_splits(
      read_meta_i.nt, read_info_i.parent
  ))
  else $error("vol_trellis_drive_store: part 2 read before its write");
  assert property (@(posedge clk_i) disable iff (!rst_ni) part2_we |->
                   !part2_words_q[part2_addr[Part2AddrW-1:1]][part2_addr[0]])
  else $error("vol_trellis_drive_store: part 2 word written twice for one RE");

  // Part 2 words of the step table
  initial begin
    for (int nt = 1; nt <= 4; nt++) begin
      logic [1:0] words;
      logic [TrSteps-1:0] readers;
      words   = '0;
      readers = step_part2(3'(nt));
      for (int s = 0; s < TrSteps; s++) begin
        if (step_splits(3'(nt), TrStepW'(s))) begin
          assert (!words[s%2] && s < TrSets)
          else $error("vol_trellis_drive_store: two sets in one part 2 word");
          words[s%2] = 1'b1;
        end
        if (readers[s]) begin
          assert (step_splits(3'(nt), step_info(3'(nt), TrStepW'(s)).parent))
          else $error("vol_trellis_drive_store: part 2 read from a set that does not keep it");
        end
      end
    end
  end
`endif

endmodule
