// Survivor selection and last-depth testbench

module tb_select;
  import vol_pkg::*;

  parameter int Layout = 0;
  parameter int SelectSteps = 1200;
  parameter int LastSteps = 600;

  localparam vol_cfg_t Cfg = (Layout != 0) ? VolCfgLayout : VolCfgDefault;
  localparam int Lanes = Cfg.lanes;
  localparam int Slots = 16;
  localparam int MaxIndex = 4096;
  localparam int IdleTimeout = 200;

  typedef logic [15:0] meta_t;

  typedef struct {
    meta_t meta;
    vol_surv_t [Slots-1:0] surv;
  } select_result_t;

  typedef struct {
    meta_t meta;
    logic [MaxPoints-1:0][FinalW-1:0] grid;
    logic [7:0] recover;
  } last_result_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and devices
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic sel_valid;
  vol_sel_head_t sel_head;
  meta_t sel_meta;
  logic [Lanes-1:0][FinalW-1:0] sel_metric;
  logic [Lanes-1:0] sel_absent;
  logic sel_out_valid;
  meta_t sel_out_meta;
  vol_surv_t [Slots-1:0] sel_out_surv;

  logic last_valid;
  vol_last_head_t last_head;
  meta_t last_meta;
  logic [Lanes-1:0][FinalW-1:0] last_metric;
  logic [Lanes-1:0] last_absent;
  logic last_out_valid;
  meta_t last_out_meta;
  logic [MaxPoints-1:0][FinalW-1:0] last_out_grid;
  logic [7:0] last_out_recover;

  vol_trellis_select #(
      .Cfg   (Cfg),
      .meta_t(meta_t)
  ) u_select (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (sel_valid),
      .in_head_i  (sel_head),
      .in_meta_i  (sel_meta),
      .in_metric_i(sel_metric),
      .in_absent_i(sel_absent),
      .out_valid_o(sel_out_valid),
      .out_meta_o (sel_out_meta),
      .out_surv_o (sel_out_surv)
  );

  vol_trellis_last #(
      .Cfg   (Cfg),
      .meta_t(meta_t)
  ) u_last (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .in_valid_i   (last_valid),
      .in_head_i    (last_head),
      .in_mod_i     ({(Lanes / 16) {last_head.modulation}}),
      .in_meta_i    (last_meta),
      .in_metric_i  (last_metric),
      .in_absent_i  (last_absent),
      .out_valid_o  (last_out_valid),
      .out_take_o   (),
      .out_meta_o   (last_out_meta),
      .out_grid_o   (last_out_grid),
      .out_recover_o(last_out_recover)
  );

  // ---------------------------------------------------------------------------
  // Random values
  // ---------------------------------------------------------------------------

  int errors = 0;
  int sel_checked = 0;
  int last_checked = 0;
  bit sel_done = 1'b0;
  bit last_done = 1'b0;

  function automatic int pick(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  // Lane metrics drawn from a few small values, values about MetricMax or the full range
  function automatic logic [FinalW-1:0] draw_metric(int style);
    case (style)
      0: return FinalW'(pick(0, 3));
      1: return chance(40) ? FinalW'(MetricMax) : FinalW'(pick(0, 5));
      2: return FinalW'($urandom);
      3: return FinalW'(100);
      4: return FinalW'(MetricMax) + FinalW'(pick(0, 6)) - FinalW'(3);
      default: return chance(10) ? FinalW'(MetricMax) : FinalW'(pick(0, 40) * 16);
    endcase
  endfunction

  // Survivor metric of a lane metric
  function automatic logic [MetricW-1:0] saturate(logic [FinalW-1:0] metric);
    return (metric > FinalW'(MetricMax)) ? MetricMax : MetricW'(metric);
  endfunction

  // ---------------------------------------------------------------------------
  // Selection reference: a plain sort per state
  // ---------------------------------------------------------------------------

  select_result_t sel_expected[$];

  function automatic select_result_t select_reference(
      int states, int block_log2, int pd, bit purge_en, logic [MetricW-1:0] threshold,
      ref logic [FinalW-1:0] metric[MaxIndex], ref bit absent[MaxIndex]);
    select_result_t result;
    longint keys[$];
    int block;
    int slot;
    longint key;
    block = 1 << block_log2;
    result.surv = '0;
    for (int state = 0; state < states; state++) begin
      keys.delete();
      for (int index = 0; index < block; index++) begin
        keys.push_back((longint'(absent[state*block+index]) << 40) | (longint'(saturate(
                       metric[state*block+index])) << 12) | longint'(index));
      end
      keys.sort();
      for (int rank = 0; rank < pd; rank++) begin
        key = keys[rank];
        slot = state * pd + rank;
        result.surv[slot].valid = 1'b1;
        result.surv[slot].metric = MetricW'(key >> 12);
        result.surv[slot].state = 4'(state);
        result.surv[slot].index = 12'(key);
        result.surv[slot].present = !key[40]
            && !(purge_en && rank != 0 && MetricW'(key >> 12) > threshold);
      end
    end
    return result;
  endfunction

  // Drive the passes of one selection step
  task automatic select_step(int number, int states, int block_log2, int pd);
    logic [FinalW-1:0] metric[MaxIndex];
    bit absent[MaxIndex];
    select_result_t expected;
    int style;
    int absent_pct;
    int total;
    int passes;
    bit purge_en;
    logic [MetricW-1:0] threshold;

    style = pick(0, 5);
    absent_pct = chance(30) ? 0 : (chance(20) ? 100 : pick(5, 90));
    total = states << block_log2;
    passes = (total + Lanes - 1) / Lanes;
    for (int index = 0; index < passes * Lanes; index++) begin
      metric[index] = draw_metric(style);
      absent[index] = (index >= total) || chance(absent_pct);
    end
    // Empty whole states now and then
    if (chance(20)) begin
      for (int index = pick(0, states - 1) << block_log2; index < total; index++) begin
        absent[index] = chance(90);
      end
    end
    purge_en = chance(70);
    threshold = saturate(chance(60) ? metric[pick(0, total-1)] : draw_metric(style));

    expected = select_reference(states, block_log2, pd, purge_en, threshold, metric, absent);
    expected.meta = meta_t'(number);
    sel_expected.push_back(expected);

    for (int pass = 0; pass < passes; pass++) begin
      @(negedge clk);
      sel_valid = 1'b1;
      sel_head = '{
          first: pass == 0,
          last: pass == passes - 1,
          block_log2: 4'(block_log2),
          pd: 5'(pd),
          states: 5'(states),
          purge_en: purge_en,
          threshold: threshold
      };
      sel_meta = (pass == 0) ? meta_t'(number) : meta_t'($urandom);
      for (int lane = 0; lane < Lanes; lane++) begin
        sel_metric[lane] = metric[pass*Lanes+lane];
        sel_absent[lane] = absent[pass*Lanes+lane];
      end
    end
  endtask

  task automatic select_idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      sel_valid  = 1'b0;
      sel_head   = vol_sel_head_t'($urandom);
      sel_metric = {Lanes{FinalW'($urandom)}};
    end
  endtask

  // Draw a valid shape: survivors and states within 16 slots, the block within 4096 paths
  task automatic select_random_step(int number, int block_log2);
    int states;
    int pd;
    pd = pick(1, (block_log2 >= 4) ? 16 : (1 << block_log2));
    states = pick(1, Slots / pd);
    while ((states << block_log2) > MaxIndex) begin
      states = states / 2;
    end
    if (chance(30)) begin
      states = 1 << $clog2(states + 1) >> 1;
    end
    select_step(number, states, block_log2, pd);
  endtask

  initial begin : select_driver
    int seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    sel_valid  = 1'b0;
    sel_head   = '0;
    sel_meta   = '0;
    sel_metric = '0;
    sel_absent = '0;
    wait (rst_n);
    select_idle(3);

    // Every block size with its widest and narrowest shapes, back to back
    $display("tb_select: selection, every block size");
    for (int block_log2 = 0; block_log2 <= 12; block_log2++) begin
      int widest;
      int deepest;
      widest  = (block_log2 <= 8) ? Slots : MaxIndex >> block_log2;
      deepest = (block_log2 >= 4) ? Slots : 1 << block_log2;
      select_step(block_log2 * 4, widest, block_log2, 1);
      select_step(block_log2 * 4 + 1, 1, block_log2, deepest);
      select_step(block_log2 * 4 + 2, (Slots / deepest < widest) ? Slots / deepest : widest,
                  block_log2, deepest);
      select_random_step(block_log2 * 4 + 3, block_log2);
    end
    select_idle(pick(0, 3));

    $display("tb_select: selection, %0d random steps", SelectSteps);
    for (int step = 0; step < SelectSteps; step++) begin
      select_random_step(100 + step, pick(0, 12));
      if (chance(40)) begin
        select_idle(pick(1, 4));
      end
      if (step % 200 == 199) begin
        $display("tb_select: selection, %0d steps driven", step + 1);
      end
    end
    select_idle(1);
    sel_done = 1'b1;
  end

  // Compare every selection result in order
  always @(posedge clk) begin
    if (rst_n && sel_out_valid) begin
      if (sel_expected.size() == 0) begin
        $error("tb_select: selection result without a step");
        errors++;
      end else begin
        select_result_t expected;
        expected = sel_expected.pop_front();
        if (sel_out_meta !== expected.meta) begin
          $error("tb_select: selection step %0d came back as %0d", expected.meta, sel_out_meta);
          errors++;
        end
        for (int slot = 0; slot < Slots; slot++) begin
          if (sel_out_surv[slot].valid !== expected.surv[slot].valid
              || (expected.surv[slot].valid && sel_out_surv[slot] !== expected.surv[slot])) begin
            $error(
                "tb_select: step %0d slot %0d: got v%0d p%0d m%0d s%0d i%0d, expected v%0d p%0d m%0d s%0d i%0d",
                expected.meta, slot, sel_out_surv[slot].valid, sel_out_surv[slot].present,
                sel_out_surv[slot].metric, sel_out_surv[slot].state, sel_out_surv[slot].index,
                expected.surv[slot].valid, expected.surv[slot].present, expected.surv[slot].metric,
                expected.surv[slot].state, expected.surv[slot].index);
            errors++;
          end
        end
        sel_checked++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Last-depth reference: least metric per symbol and the recovery rule
  // ---------------------------------------------------------------------------

  last_result_t last_expected[$];

  function automatic last_result_t last_reference(
      int modulation, int states, int slots, bit purge_en, logic [MetricW-1:0] threshold,
      ref logic [FinalW-1:0] metric[MaxIndex], ref bit absent[MaxIndex]);
    last_result_t result;
    int points;
    int levels;
    int bits;
    int state_bits;
    int level_i;
    int level_q;
    int state;
    int above[16];
    int per_state;
    logic [FinalW-1:0] least[MaxPoints];
    int recover;

    points = 4 << (2 * modulation);
    levels = 2 << modulation;
    bits = 2 * (modulation + 1);
    state_bits = $clog2(states);
    per_state = points / states;
    for (int symbol = 0; symbol < points; symbol++) begin
      least[symbol] = FinalMax;
      for (int slot = 0; slot < slots; slot++) begin
        if (!absent[slot*points+symbol] && metric[slot*points+symbol] < least[symbol]) begin
          least[symbol] = metric[slot*points+symbol];
        end
      end
    end

    result.grid = {MaxPoints{FinalMax}};
    for (int state_index = 0; state_index < 16; state_index++) begin
      above[state_index] = 0;
    end
    for (int label = 0; label < points; label++) begin
      level_i = int'(axis_level(label_axis_bits(LabelW'(label), 1'b0, vol_mod_e'(modulation)),
                                vol_mod_e'(modulation)));
      level_q = int'(axis_level(label_axis_bits(LabelW'(label), 1'b1, vol_mod_e'(modulation)),
                                vol_mod_e'(modulation)));
      result.grid[16*level_i+level_q] = least[level_i*levels+level_q];
      state = label >> (bits - state_bits);
      if (saturate(least[level_i*levels+level_q]) > threshold) begin
        above[state]++;
      end
    end
    recover = 0;
    for (int state_index = 0; state_index < states; state_index++) begin
      recover += above[state_index] - ((above[state_index] == per_state) ? 1 : 0);
    end
    result.recover = purge_en ? 8'(recover) : 8'd0;
    return result;
  endfunction

  task automatic last_step(int number, int modulation, int states, int slots);
    logic [FinalW-1:0] metric[MaxIndex];
    bit absent[MaxIndex];
    last_result_t expected;
    int points;
    int padded;
    int present_slots;
    int passes;
    int style;
    int absent_pct;
    bit purge_en;
    logic [MetricW-1:0] threshold;

    points = 4 << (2 * modulation);
    padded = 1 << $clog2(slots);
    passes = (padded * points + Lanes - 1) / Lanes;
    style = pick(0, 5);
    absent_pct = chance(30) ? 0 : pick(5, 95);
    present_slots = slots;
    for (int index = 0; index < passes * Lanes; index++) begin
      metric[index] = draw_metric(style);
      absent[index] = (index / points >= present_slots) || chance(absent_pct);
    end
    // Keep one present path per symbol
    for (int symbol = 0; symbol < points; symbol++) begin
      absent[pick(0, present_slots-1)*points+symbol] = 1'b0;
    end
    purge_en = chance(75);
    threshold = saturate(chance(60) ? metric[pick(0, slots*points-1)] : draw_metric(style));

    expected = last_reference(modulation, states, slots, purge_en, threshold, metric, absent);
    expected.meta = meta_t'(number);
    last_expected.push_back(expected);

    for (int pass = 0; pass < passes; pass++) begin
      @(negedge clk);
      last_valid = 1'b1;
      last_head = '{
          first: pass == 0,
          last: pass == passes - 1,
          modulation: vol_mod_e'(modulation),
          states: 5'(states),
          purge_en: purge_en,
          threshold: threshold
      };
      last_meta = (pass == 0) ? meta_t'(number) : meta_t'($urandom);
      for (int lane = 0; lane < Lanes; lane++) begin
        last_metric[lane] = metric[pass*Lanes+lane];
        last_absent[lane] = absent[pass*Lanes+lane];
      end
    end
  endtask

  task automatic last_idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      last_valid  = 1'b0;
      last_head   = vol_last_head_t'($urandom);
      last_metric = {Lanes{FinalW'($urandom)}};
    end
  endtask

  task automatic last_random_step(int number, int modulation);
    int points;
    int states;
    points = 4 << (2 * modulation);
    states = 1 << pick(0, (points < 16) ? 2 : 4);
    last_step(number, modulation, states, pick(1, 16));
  endtask

  initial begin : last_driver
    last_valid  = 1'b0;
    last_head   = '0;
    last_meta   = '0;
    last_metric = '0;
    last_absent = '0;
    wait (rst_n);
    last_idle(5);

    $display("tb_select: last depth, every modulation and state count");
    for (int modulation = 0; modulation < 4; modulation++) begin
      for (int state_log2 = 0; state_log2 <= ((modulation == 0) ? 2 : 4); state_log2++) begin
        last_step(modulation * 8 + state_log2, modulation, 1 << state_log2, 16 >> state_log2);
        last_step(modulation * 8 + state_log2 + 5, modulation, 1 << state_log2, 1);
      end
    end

    $display("tb_select: last depth, %0d random steps", LastSteps);
    for (int step = 0; step < LastSteps; step++) begin
      last_random_step(100 + step, pick(0, 3));
      if (chance(40)) begin
        last_idle(pick(1, 4));
      end
      if (step % 200 == 199) begin
        $display("tb_select: last depth, %0d steps driven", step + 1);
      end
    end
    last_idle(1);
    last_done = 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n && last_out_valid) begin
      if (last_expected.size() == 0) begin
        $error("tb_select: last-depth result without a step");
        errors++;
      end else begin
        last_result_t expected;
        expected = last_expected.pop_front();
        if (last_out_meta !== expected.meta) begin
          $error("tb_select: last-depth step %0d came back as %0d", expected.meta, last_out_meta);
          errors++;
        end
        if (last_out_recover !== expected.recover) begin
          $error("tb_select: last-depth step %0d recovered %0d, expected %0d", expected.meta,
                 last_out_recover, expected.recover);
          errors++;
        end
        for (int grid = 0; grid < MaxPoints; grid++) begin
          if (last_out_grid[grid] !== expected.grid[grid]) begin
            $error("tb_select: last-depth step %0d grid %0d: got %0d, expected %0d", expected.meta,
                   grid, last_out_grid[grid], expected.grid[grid]);
            errors++;
          end
        end
        last_checked++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reset, end and summary
  // ---------------------------------------------------------------------------

  initial begin
    int idle;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("tb_select: %0d lanes", Lanes);

    wait (sel_done && last_done);
    idle = 0;
    while ((sel_expected.size() != 0 || last_expected.size() != 0) && idle < IdleTimeout) begin
      @(posedge clk);
      idle++;
    end
    if (sel_expected.size() != 0 || last_expected.size() != 0) begin
      $error("tb_select: %0d selection and %0d last-depth results missing", sel_expected.size(),
             last_expected.size());
      errors++;
    end
    $display("tb_select: %0d selection and %0d last-depth steps checked, %0d errors", sel_checked,
             last_checked, errors);
    if (errors == 0) begin
      $display("tb_select: 1 passed, 0 failed");
    end else begin
      $display("tb_select: 0 passed, 1 failed");
      $fatal(1, "tb_select: failed");
    end
    $finish;
  end

endmodule
