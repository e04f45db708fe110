// Table line reader checks

module vol_tb_table_check
  import vol_pkg::*;
  import vol_trellis_pkg::*;
#(
    parameter int unsigned Lanes = 256,
    parameter int unsigned SweepSlots = 2,
    parameter int unsigned Pairs = 4,
    parameter int unsigned Positions = 9,
    parameter int unsigned PositionW = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic line_on_i,
    input vol_mod_e line_modulation_i,
    input logic [2:0] line_nt_i,
    input logic tab_valid_i,
    input vol_tab_line_t tab_i,
    input logic [MaxOrders-1:0][2*LevelW:0] thr_pick_i,

    input logic drive_pass_valid_i,
    input vol_pass_t drive_pass_i,
    input vol_lane_in_t [Lanes-1:0] drive_lane_i,

    input logic sweep_first_write_i,
    input logic sweep_accept_i,
    input logic [SweepSlots-1:0] sweep_write_head_i,
    input logic [TabSlotW-1:0] sweep_fetch_slot_i,
    input logic sweep_pass_valid_i,
    input vol_pass_t sweep_pass_i,
    input vol_lane_in_t [Lanes-1:0] sweep_lane_i,

    input logic mac_fac_we_i,
    input logic [TrCtxW+TrPairW-1:0] mac_fac_addr_i,
    input logic mac_valid_i,
    input vol_tr_meta_t mac_meta_i,
    input logic [3:0][PositionW:0] mac_route_i,
    input logic [Pairs-1:0][Positions-1:0][6:0] mac_positions_i
);

  // Record whose lines were written to a store location
  typedef struct packed {
    logic written;
    vol_mod_e modulation;
    logic [2:0] nt;
  } writer_t;

  writer_t line_writer_q;
  writer_t [TrContexts-1:0][MaxLayers-1:0] drive_cost_q;
  writer_t [TabSlots-1:0][1:0] store_q;
  writer_t [SweepSlots-1:0][1:0] sweep_part_q;
  writer_t [Pairs-2:0] mac_buffer_q;
  writer_t [TrContexts-1:0][Pairs-1:0][Pairs-1:0] mac_word_q;

  logic [MaxOrders-1:0] thr_pick_valid;
  logic [3:0] rebuild_read;

  for (genvar order = 0; order < MaxOrders; order++) begin : g_pick_valid
    assign thr_pick_valid[order] = thr_pick_i[order][2*LevelW];
  end

  function automatic logic below_levels(logic [LevelW-1:0] level, writer_t writer);
    return writer.written && 5'(level) < levels_per_axis(writer.modulation);
  endfunction

  // Take the record of each line as the cost stage registers it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_writer_q <= '0;
    end else if (line_on_i) begin
      line_writer_q <= '{written: 1'b1, modulation: line_modulation_i, nt: line_nt_i};
    end
  end

  // Note the writer of every store location that a line fills
  always_ff @(posedge clk_i or negedge rst_ni) begin
    logic [ TrCtxW-1:0] ctx;
    logic [TrPairW-1:0] pair;
    if (!rst_ni) begin
      drive_cost_q <= '0;
      store_q <= '0;
      sweep_part_q <= '0;
      mac_buffer_q <= '0;
      mac_word_q <= '0;
    end else begin
      if (tab_valid_i && tab_i.dest == TabDrive && tab_i.cost_valid) begin
        drive_cost_q[TrCtxW'(tab_i.slot)][tab_i.index[LayerW-1:0]] <= line_writer_q;
      end
      if (tab_valid_i && tab_i.dest == TabSweep && tab_i.index[TabIndexW-1:1] == '0) begin
        store_q[tab_i.slot[$clog2(TabSlots)-1:0]][tab_i.index[0]] <= line_writer_q;
      end

      // Follow the store words into the sweep's lane slots
      for (int slot = 0; slot < SweepSlots; slot++) begin
        if (sweep_first_write_i && sweep_write_head_i[slot]) begin
          sweep_part_q[slot][0] <= store_q[sweep_fetch_slot_i[$clog2(TabSlots)-1:0]][0];
        end
        if (sweep_accept_i && sweep_write_head_i[slot]) begin
          sweep_part_q[slot][1] <= store_q[sweep_fetch_slot_i[$clog2(TabSlots)-1:0]][1];
        end
      end

      // Follow the lines into the factor words, which also take the buffered lines
      ctx  = mac_fac_addr_i[TrCtxW+TrPairW-1:TrPairW];
      pair = mac_fac_addr_i[TrPairW-1:0];
      if (mac_fac_we_i && 32'(pair) < Pairs - 1) begin
        mac_buffer_q[pair] <= line_writer_q;
      end
      if (mac_fac_we_i && 32'(pair) < Pairs) begin
        for (int line = 0; line < Pairs; line++) begin
          if (line == int'(pair)) begin
            mac_word_q[ctx][pair][line] <= line_writer_q;
          end else if (line < int'(pair)) begin
            mac_word_q[ctx][pair][line] <= mac_buffer_q[line];
          end else begin
            mac_word_q[ctx][pair][line] <= '0;
          end
        end
      end
    end
  end

  // Check the purge threshold levels against the registered line
  for (genvar order = 0; order < MaxOrders; order++) begin : g_threshold
    assert property (@(posedge clk_i) disable iff (!rst_ni) tab_valid_i && thr_pick_i[order][2*LevelW]
                     |-> below_levels(
        thr_pick_i[order][LevelW-1:0], line_writer_q
    ) && below_levels(
        thr_pick_i[order][2*LevelW-1:LevelW], line_writer_q
    ))
    else
      $error("vol_tb_table_check: threshold of ordering %0d reads a cost past the levels", order);
  end

  // Check every valid lane of a pass against the writer of the costs that it reads
  int unsigned search_lanes_checked = 0;
  int unsigned sweep_lanes_checked = 0;

  // Count the valid lanes of a pass and report each that reads past the levels
  function automatic int unsigned check_lanes(vol_lane_in_t [Lanes-1:0] lanes, writer_t writer,
                                              string reader, string owner, int unsigned index);
    int unsigned count = 0;
    logic in_range;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (lanes[lane].valid) begin
        count++;
        in_range = below_levels(lanes[lane].lev_i, writer);
        in_range = in_range && below_levels(lanes[lane].lev_q, writer);
        if (!in_range) begin
          $error("vol_tb_table_check: %s lane %0d reads a cost past the levels of %s %0d", reader,
                 lane, owner, index);
        end
      end
    end
    return count;
  endfunction

  always_ff @(posedge clk_i) begin
    writer_t writer;
    if (rst_ni && drive_pass_valid_i) begin
      writer = drive_cost_q[TrCtxW'(drive_pass_i.slot)][drive_pass_i.ref_layer];
      search_lanes_checked <= search_lanes_checked + check_lanes(
          drive_lane_i, writer, "search", "context", 32'(drive_pass_i.slot)
      );
    end
  end

  always_ff @(posedge clk_i) begin
    writer_t writer;
    logic part;
    if (rst_ni && sweep_pass_valid_i) begin
      part   = sweep_pass_i.order[0] ^ (sweep_pass_i.depth == 2'd2);
      writer = sweep_part_q[sweep_pass_i.slot[$clog2(SweepSlots)-1:0]][part];
      sweep_lanes_checked <= sweep_lanes_checked + check_lanes(
          sweep_lane_i, writer, "sweep", "slot", 32'(sweep_pass_i.slot)
      );
    end
  end

  // Check every routed rebuild factor against the layer count of its line's writer
  for (genvar slot = 0; slot < 4; slot++) begin : g_route
    logic [6:0] source;
    logic [1:0] pair;
    writer_t writer;
    vol_tr_step_t info;
    logic rebuild;

    assign pair = mac_meta_i.step[2:1];
    assign source = mac_positions_i[pair][mac_route_i[slot][PositionW-1:0]];
    assign writer = mac_word_q[mac_meta_i.ctx][pair][source[5:4]];
    assign info = step_info(writer.nt, {1'b0, source[5:4], source[3]});
    assign rebuild = source[6] && source[2:0] >= 3'd4;
    assign rebuild_read[slot] = mac_valid_i && mac_route_i[slot][PositionW] && rebuild;

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     rebuild_read[slot] |->
                     writer.written && info.out_rebuild[source[1:0]+2'd2])
    else
      $error(
          "vol_tb_table_check: factor slot %0d of step %0d reads a rebuild factor unmarked for the writer of context %0d",
          slot,
          mac_meta_i.step,
          mac_meta_i.ctx
      );
  end

  // Levels per axis of each modulation
  function automatic int unsigned axis_levels(vol_mod_e modulation);
    case (modulation)
      ModQpsk:  return 2;
      Mod16Qam: return 4;
      Mod64Qam: return 8;
      default:  return 16;
    endcase
  endfunction

  // Name the store of a line
  function automatic string store_name(vol_tab_dest_e dest);
    case (dest)
      TabDrive:  return "drive";
      TabSweep:  return "sweep";
      TabLinear: return "linear";
      default:   return "unknown";
    endcase
  endfunction

  // Check that a line of a layer holds no cost at or above the level count
  int unsigned layer_lines_checked = 0;
  int unsigned high_costs_checked = 0;

  always_ff @(posedge clk_i) begin
    int unsigned levels;
    int unsigned count;
    if (rst_ni && tab_valid_i && line_writer_q.written &&
        32'(tab_i.index) < 32'(line_writer_q.nt)) begin
      levels = axis_levels(line_writer_q.modulation);
      count  = 0;
      for (int axis = 0; axis < 2; axis++) begin
        for (int level = 0; level < MaxLevels; level++) begin
          if (level >= int'(levels)) begin
            count++;
            if (tab_i.cost[axis][level] != '0) begin
              $error(
                  "vol_tb_table_check: %s line of slot %0d index %0d has cost %0d on axis %0d at level %0d, at or above its %0d levels",
                  store_name(tab_i.dest), tab_i.slot, tab_i.index, tab_i.cost[axis][level], axis,
                  level, levels);
            end
          end
        end
      end
      layer_lines_checked <= layer_lines_checked + 1;
      high_costs_checked  <= high_costs_checked + count;
    end
  end

  // Mark the lines whose rebuild factors a four-layer step reads
  logic rebuild_line;

  always_comb begin
    vol_tr_step_t info;
    info = '0;
    rebuild_line = 1'b0;
    if (tab_i.dest == TabDrive) begin
      for (int half = 0; half < 2; half++) begin
        info = step_info(line_writer_q.nt, {tab_i.index, 1'(half)});
        rebuild_line = rebuild_line || info.out_rebuild[2] || info.out_rebuild[3];
      end
    end
  end

  // Count the lines written for each reader and the reads checked
  int unsigned cost_lines = 0;
  int unsigned drive_lines = 0;
  int unsigned store_lines = 0;
  int unsigned rebuild_lines = 0;
  int unsigned thresholds_checked = 0;
  int unsigned rebuilds_checked = 0;

  always_ff @(posedge clk_i) begin
    if (rst_ni && tab_valid_i && tab_i.cost_valid) begin
      cost_lines <= cost_lines + 1;
    end
    if (rst_ni && tab_valid_i && tab_i.dest == TabDrive && tab_i.cost_valid) begin
      drive_lines <= drive_lines + 1;
    end
    if (rst_ni && tab_valid_i && tab_i.dest == TabSweep && tab_i.index[TabIndexW-1:1] == '0) begin
      store_lines <= store_lines + 1;
    end
    if (rst_ni && tab_valid_i && rebuild_line) begin
      rebuild_lines <= rebuild_lines + 1;
    end
    if (rst_ni && tab_valid_i) begin
      thresholds_checked <= thresholds_checked + $countones(thr_pick_valid);
    end
    if (rst_ni) begin
      rebuilds_checked <= rebuilds_checked + $countones(rebuild_read);
    end
  end

  // Fail a reader that had lines written for it and had none of its reads checked, since
  // a renamed or retimed signal would otherwise leave its check silent
  final begin
    $display(
        "%m: %0d threshold picks, %0d search lanes, %0d sweep lanes and %0d rebuild factors checked",
        thresholds_checked, search_lanes_checked, sweep_lanes_checked, rebuilds_checked);
    $display(
        "%m: %0d cost lines, %0d search lines, %0d sweep store lines and %0d rebuild lines written",
        cost_lines, drive_lines, store_lines, rebuild_lines);
    $display("%m: %0d layer lines and %0d costs at or above the levels checked",
             layer_lines_checked, high_costs_checked);
    if (cost_lines > 0 && thresholds_checked == 0) begin
      $error("vol_tb_table_check: %0d cost lines written and no threshold pick checked",
             cost_lines);
    end
    if (drive_lines > 0 && search_lanes_checked == 0) begin
      $error("vol_tb_table_check: %0d search lines written and no search lane checked",
             drive_lines);
    end
    if (store_lines > 0 && sweep_lanes_checked == 0) begin
      $error("vol_tb_table_check: %0d sweep store lines written and no sweep lane checked",
             store_lines);
    end
    if (cost_lines > 0 && layer_lines_checked == 0) begin
      $error("vol_tb_table_check: %0d cost lines written and no layer line checked", cost_lines);
    end
    if (rebuild_lines > 0 && rebuilds_checked == 0) begin
      $error("vol_tb_table_check: %0d rebuild lines written and no rebuild factor checked",
             rebuild_lines);
    end
  end

endmodule

bind vol_top vol_tb_table_check #(
    .Lanes(Cfg.lanes)
) u_tb_table_check (
    .clk_i(clk_i),
    .rst_ni(u_llr.u_cost.rst_ni),
    .line_on_i(u_llr.u_cost.u_table.line_on_q),
    .line_modulation_i(u_llr.u_cost.u_table.hold_q.modulation),
    .line_nt_i(u_llr.u_cost.u_table.hold_q.nt),
    .tab_valid_i(u_llr.u_cost.tab_valid_o),
    .tab_i(u_llr.u_cost.tab_o),
    .thr_pick_i(u_llr.u_cost.u_table.thr_pick_q),
    .drive_pass_valid_i(u_trellis.u_search.u_drive.pass_valid_o),
    .drive_pass_i(u_trellis.u_search.u_drive.pass_o),
    .drive_lane_i(u_trellis.u_search.u_drive.lane_o),
    .sweep_first_write_i(u_sweep.first_write),
    .sweep_accept_i(u_sweep.accept),
    .sweep_write_head_i(u_sweep.write_head_q),
    .sweep_fetch_slot_i(u_sweep.fetch_slot_q),
    .sweep_pass_valid_i(u_sweep.pass_valid_o),
    .sweep_pass_i(u_sweep.pass_o),
    .sweep_lane_i(u_sweep.lane_o),
    .mac_fac_we_i(u_trellis.u_search.u_mac.fac_we_i),
    .mac_fac_addr_i(u_trellis.u_search.u_mac.fac_addr_i),
    .mac_valid_i(u_trellis.u_search.u_mac.valid_q[2]),
    .mac_meta_i(u_trellis.u_search.u_mac.step_q[2].meta),
    .mac_route_i(u_trellis.u_search.u_mac.route_q),
    .mac_positions_i(u_trellis.u_search.u_mac.PairPositions)
);
