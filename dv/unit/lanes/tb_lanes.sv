// Lane array and sweep testbench

module tb_lanes;
  import vol_pkg::*;
  import tb_back_pkg::*;

  parameter int Layout = 0;
  parameter int RandomRes = 400;
  parameter int RateRes = 121;

  localparam vol_cfg_t Cfg = (Layout != 0) ? VolCfgLayout : VolCfgDefault;
  localparam int Lanes = Cfg.lanes;
  localparam int Grid = 256;
  localparam int IdleTimeout = 5000;
  // Two-layer REs retire in a pattern that repeats every three REs, so the rate window
  // spans a multiple of three REs
  localparam int RateSkip = 12;

  import "DPI-C" function void vol_dpi_sweep_metrics_slice(
    input int nt,
    input int modulation,
    input longint l[32],
    input longint dfe[2],
    input int layer[4],
    input longint c[8],
    input longint z0[2],
    input longint cost[128],
    input longint th[30],
    output longint metric[256]
  );

  import "DPI-C" function void vol_dpi_slice_thresholds(
    input int modulation,
    input longint prior[128],
    input longint winv[4],
    output longint th[60]
  );

  // ---------------------------------------------------------------------------
  // Clock, reset and knobs
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  int valid_pct = 100;
  int credit_pct = 100;
  int fixed_nt = 0;
  int fixed_mod = -1;
  bit source_on = 1'b0;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic re_valid;
  logic re_ready;
  vol_re_cost_t re;
  logic tab_valid;
  vol_tab_line_t tab;
  logic slc_valid;
  vol_tab_slice_t slc;
  logic ctx_free;
  logic llr_credit;

  logic sweep_re_valid;
  logic sweep_re_ready;
  vol_re_cost_t sweep_re;
  logic sweep_tab_valid;
  vol_tab_line_t sweep_tab;
  logic sweep_slc_valid;
  vol_tab_slice_t sweep_slc;
  logic sweep_free;
  logic pass_valid;
  vol_pass_t pass;
  vol_lane_in_t [Lanes-1:0] lane;
  logic ctx_valid;
  vol_llr_ctx_t ctx;
  logic res_valid;
  vol_pass_t res_pass;
  logic [Lanes-1:0][FinalW-1:0] res_metric;
  logic final_valid;
  vol_pass_t final_pass;
  vol_llr_ctx_t final_ctx;
  logic [Lanes-1:0][FinalW-1:0] final_metric;
  logic recover_valid;
  logic [JobSeqW-1:0] recover_jseq;
  logic [2:0] recover_count;

  vol_trellis #(
      .Cfg(Cfg)
  ) u_trellis (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .re_valid_i        (re_valid),
      .re_ready_o        (re_ready),
      .re_i              (re),
      .tab_valid_i       (tab_valid),
      .tab_i             (tab),
      .slc_valid_i       (slc_valid),
      .slc_i             (slc),
      .ctx_free_o        (ctx_free),
      .sweep_re_valid_o  (sweep_re_valid),
      .sweep_re_ready_i  (sweep_re_ready),
      .sweep_re_o        (sweep_re),
      .sweep_tab_valid_o (sweep_tab_valid),
      .sweep_tab_o       (sweep_tab),
      .sweep_slc_valid_o (sweep_slc_valid),
      .sweep_slc_o       (sweep_slc),
      .sweep_pass_valid_i(pass_valid),
      .sweep_pass_i      (pass),
      .sweep_lane_i      (lane),
      .sweep_ctx_valid_i (ctx_valid),
      .sweep_ctx_i       (ctx),
      .res_valid_o       (res_valid),
      .res_pass_o        (res_pass),
      .res_metric_o      (res_metric),
      .final_valid_o     (final_valid),
      .final_pass_o      (final_pass),
      .final_ctx_o       (final_ctx),
      .final_metric_o    (final_metric),
      .llr_credit_i      (llr_credit),
      .recover_valid_o   (recover_valid),
      .recover_jseq_o    (recover_jseq),
      .recover_count_o   (recover_count)
  );

  vol_sweep #(
      .Cfg(Cfg)
  ) u_sweep (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .re_valid_i  (sweep_re_valid),
      .re_ready_o  (sweep_re_ready),
      .re_i        (sweep_re),
      .tab_valid_i (sweep_tab_valid),
      .tab_i       (sweep_tab),
      .slc_valid_i (sweep_slc_valid),
      .slc_i       (sweep_slc),
      .free_o      (sweep_free),
      .pass_valid_o(pass_valid),
      .pass_o      (pass),
      .lane_o      (lane),
      .ctx_valid_o (ctx_valid),
      .ctx_o       (ctx),
      .res_valid_i (res_valid),
      .res_pass_i  (res_pass),
      .res_metric_i(res_metric),
      .llr_credit_i(llr_credit)
  );

  // ---------------------------------------------------------------------------
  // Random REs and their expected metrics
  // ---------------------------------------------------------------------------

  class re_item;
    tb_re_t re;
    int nt;
    int modulation;
    int index;
    longint metric[2*Grid];
    int checked[2];
    int errors;
  endclass

  // Draw a signed value of at most the given width
  function automatic longint draw_signed(int width);
    longint value;
    value = {$urandom(), $urandom()};
    value = value & ((longint'(1) << width) - 1);
    if (value >= (longint'(1) << (width - 1))) begin
      value = value - (longint'(1) << width);
    end
    return value;
  endfunction

  // Draw an unsigned value of at most the given width
  function automatic longint draw_unsigned(int width);
    longint value;
    value = {$urandom(), $urandom()};
    return value & ((longint'(1) << width) - 1);
  endfunction

  // Draw a width between two bounds
  function automatic int draw_width(int low, int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  // Clamp a value into a signed width
  function automatic longint clamp_signed(longint value, int width);
    longint high;
    high = (longint'(1) << (width - 1)) - 1;
    if (value > high) begin
      return high;
    end
    if (value < -high - 1) begin
      return -high - 1;
    end
    return value;
  endfunction

  // Amplitude of a level index
  function automatic int amplitude(int level, int levels);
    return 2 * level - (levels - 1);
  endfunction

  // Sort the first entries of a threshold list
  function automatic void sort_ascending(inout longint list[15], input int count);
    longint value;
    int k;
    for (int n = 1; n < count; n++) begin
      value = list[n];
      k = n;
      while (k > 0 && list[k-1] > value) begin
        list[k] = list[k-1];
        k--;
      end
      list[k] = value;
    end
  endfunction

  // Give both orderings of an RE non-decreasing slice thresholds on every axis
  // Kind 0 takes the midpoints, kind 1 the model's thresholds for random priors, kind 2
  // targets of random grid points so that ties occur, kind 3 random values and kind 4
  // the format limits. Entries past L-1 keep their random bits, which the slice ignores.
  function automatic void make_thresholds(inout tb_re_t value, input int modulation,
                                          input int style, output longint th[60]);
    int kind;
    int draw;
    int levels;
    int level_i;
    int level_q;
    longint list[15];
    longint prior[128];
    longint winv[4];
    longint model_th[60];
    longint dfe_re, dfe_im, z0_re, z0_im, z;
    longint high;

    levels = 2 << modulation;
    high   = (longint'(1) << (ZW - 1)) - 1;
    draw   = int'($urandom_range(0, 9));
    case (draw)
      0, 1, 2: kind = 0;
      3, 4, 5: kind = 1;
      6, 7:    kind = 2;
      default: kind = 3;
    endcase
    if (style == 2 && kind != 0) begin
      kind = 4;
    end

    // Draw random priors and weights for the model
    if (kind == 1) begin
      for (int n = 0; n < 128; n++) begin
        prior[n] = (n % 16 < levels && $urandom_range(0, 3) != 0) ?
            draw_unsigned(draw_width(1, 18)) : 0;
      end
      for (int t = 0; t < 2; t++) begin
        winv[t*2]   = 16384 + longint'($urandom_range(0, 49152));
        winv[t*2+1] = longint'($urandom_range(0, 13)) - 5;
      end
      vol_dpi_slice_thresholds(modulation, prior, winv, model_th);
    end

    for (int t = 0; t < 2; t++) begin
      dfe_re = longint'($signed(value.sol.fac[t].dfe[0]));
      dfe_im = longint'($signed(value.sol.fac[t].dfe[1]));
      z0_re  = longint'($signed(value.sol.sol[t].z0[0]));
      z0_im  = longint'($signed(value.sol.sol[t].z0[1]));
      for (int axis = 0; axis < 2; axis++) begin
        for (int j = 1; j < levels; j++) begin
          case (kind)
            0: list[j-1] = 1024 * (longint'(j) * 2 - longint'(levels));
            1: list[j-1] = model_th[(t*2+axis)*15+j-1];
            2: begin
              level_i = amplitude(int'($urandom_range(0, levels - 1)), levels);
              level_q = amplitude(int'($urandom_range(0, levels - 1)), levels);
              if (axis == 0) begin
                z = z0_re - (dfe_re * level_i - dfe_im * level_q);
              end else begin
                z = z0_im - (dfe_re * level_q + dfe_im * level_i);
              end
              list[j-1] = clamp_signed(z + longint'($urandom_range(0, 2)) - 1, ZW);
            end
            3: list[j-1] = draw_signed(draw_width(2, ZW));
            default: begin
              draw = int'($urandom_range(0, 2));
              case (draw)
                0: list[j-1] = -high - 1;
                1: list[j-1] = 0;
                default: list[j-1] = high;
              endcase
            end
          endcase
        end
        sort_ascending(list, levels - 1);
        for (int j = 1; j < MaxLevels; j++) begin
          if (j < levels) begin
            value.slice[t][axis][j-1] = ZW'(list[j-1]);
          end
          th[(t*2+axis)*15+j-1] = longint'($signed(value.slice[t][axis][j-1]));
        end
      end
    end
  endfunction

  // Fill one RE: random bits everywhere, then the fields the sweep reads
  // Style 0 puts targets near lattice points, style 1 draws every field over its
  // whole format, and style 2 sits at the format limits.
  function automatic re_item make_re(int index, int nt, int modulation, int style);
    re_item item;
    logic [$bits(tb_re_t)-1:0] bits;
    tb_re_t value;
    int levels;
    longint l11, l22, l21_re, l21_im, dfe_re, dfe_im;
    longint c1_re, c1_im, c2_re, c2_im, z0_re, z0_im;
    int a1_i, a1_q, a2_i, a2_q;
    longint l_arg[32];
    longint dfe_arg[2];
    int layer_arg[4];
    longint c_arg[8];
    longint z0_arg[2];
    longint cost_arg[128];
    longint th_all[60];
    longint th_arg[30];
    longint metric[256];

    item = new();
    item.nt = nt;
    item.modulation = modulation;
    item.index = index;
    item.checked = '{0, 0};
    item.errors = 0;
    levels = 2 << modulation;

    for (int i = 0; i < $bits(bits); i += 32) begin
      bits[i+:32] = $urandom();
    end
    value = tb_re_t'(bits);
    value.sol.re.tok.job.nt = 3'(nt);
    value.sol.re.tok.job.modulation = vol_mod_e'(modulation);
    value.sol.re.tok.job.mode = ModeExact;
    value.sol.re.tok.re_idx = ReIdxW'(index);

    for (int t = 0; t < 2; t++) begin
      case (style)
        0: begin
          l11 = draw_unsigned(draw_width(9, 14)) + 1;
          l22 = draw_unsigned(draw_width(9, 14)) + 1;
          l21_re = draw_signed(draw_width(4, 15));
          l21_im = draw_signed(draw_width(4, 15));
          dfe_re = draw_signed(draw_width(4, 13));
          dfe_im = draw_signed(draw_width(4, 13));
          a1_i = amplitude(int'($urandom_range(0, levels - 1)), levels);
          a1_q = amplitude(int'($urandom_range(0, levels - 1)), levels);
          a2_i = amplitude(int'($urandom_range(0, levels - 1)), levels);
          a2_q = amplitude(int'($urandom_range(0, levels - 1)), levels);
          c1_re = clamp_signed(l11 * a1_i + draw_signed(draw_width(2, 14)), CW);
          c1_im = clamp_signed(l11 * a1_q + draw_signed(draw_width(2, 14)), CW);
          c2_re = clamp_signed(
              l22 * a2_i + l21_re * a1_i - l21_im * a1_q + draw_signed(draw_width(2, 14)), CW);
          c2_im = clamp_signed(
              l22 * a2_q + l21_re * a1_q + l21_im * a1_i + draw_signed(draw_width(2, 14)), CW);
          z0_re = clamp_signed(
              1024 * a2_i + dfe_re * a1_i - dfe_im * a1_q + draw_signed(draw_width(2, 12)), ZW);
          z0_im = clamp_signed(
              1024 * a2_q + dfe_re * a1_q + dfe_im * a1_i + draw_signed(draw_width(2, 12)), ZW);
        end
        1: begin
          l11 = draw_unsigned(draw_width(1, LW - 1));
          l22 = draw_unsigned(draw_width(1, LW - 1));
          l21_re = draw_signed(draw_width(2, LW));
          l21_im = draw_signed(draw_width(2, LW));
          dfe_re = draw_signed(draw_width(2, DfeW));
          dfe_im = draw_signed(draw_width(2, DfeW));
          c1_re = draw_signed(draw_width(2, CW));
          c1_im = draw_signed(draw_width(2, CW));
          c2_re = draw_signed(draw_width(2, CW));
          c2_im = draw_signed(draw_width(2, CW));
          z0_re = draw_signed(draw_width(2, ZW));
          z0_im = draw_signed(draw_width(2, ZW));
        end
        default: begin
          l11 = $urandom_range(0, 1) != 0 ? (longint'(1) << (LW - 1)) - 1 : 0;
          l22 = $urandom_range(0, 1) != 0 ? (longint'(1) << (LW - 1)) - 1 : 0;
          l21_re = $urandom_range(0, 1) != 0 ? (longint'(1) << (LW - 1)) - 1 :
              -(longint'(1) << (LW - 1));
          l21_im = $urandom_range(0, 1) != 0 ? (longint'(1) << (LW - 1)) - 1 :
              -(longint'(1) << (LW - 1));
          dfe_re = $urandom_range(0, 1) != 0 ? (longint'(1) << (DfeW - 1)) - 1 :
              -(longint'(1) << (DfeW - 1));
          dfe_im = $urandom_range(0, 1) != 0 ? (longint'(1) << (DfeW - 1)) - 1 :
              -(longint'(1) << (DfeW - 1));
          c1_re = $urandom_range(0, 1) != 0 ? (longint'(1) << (CW - 1)) - 1 :
              -(longint'(1) << (CW - 1));
          c1_im = $urandom_range(0, 1) != 0 ? (longint'(1) << (CW - 1)) - 1 :
              -(longint'(1) << (CW - 1));
          c2_re = $urandom_range(0, 1) != 0 ? (longint'(1) << (CW - 1)) - 1 :
              -(longint'(1) << (CW - 1));
          c2_im = $urandom_range(0, 1) != 0 ? (longint'(1) << (CW - 1)) - 1 :
              -(longint'(1) << (CW - 1));
          z0_re = $urandom_range(0, 1) != 0 ? (longint'(1) << (ZW - 1)) - 1 :
              -(longint'(1) << (ZW - 1));
          z0_im = $urandom_range(0, 1) != 0 ? (longint'(1) << (ZW - 1)) - 1 :
              -(longint'(1) << (ZW - 1));
        end
      endcase

      value.sol.fac[t].l_diag[0] = LW'(l11);
      value.sol.fac[t].l_diag[1] = LW'(l22);
      value.sol.fac[t].l_off[0][0] = LW'(l21_re);
      value.sol.fac[t].l_off[0][1] = LW'(l21_im);
      value.sol.fac[t].dfe[0] = DfeW'(dfe_re);
      value.sol.fac[t].dfe[1] = DfeW'(dfe_im);
      value.sol.sol[t].c[0][0] = CW'(c1_re);
      value.sol.sol[t].c[0][1] = CW'(c1_im);
      value.sol.sol[t].c[1][0] = CW'(c2_re);
      value.sol.sol[t].c[1][1] = CW'(c2_im);
      value.sol.sol[t].z0[0] = ZW'(z0_re);
      value.sol.sol[t].z0[1] = ZW'(z0_im);
    end

    // Keep costs small in the lattice style so that metrics rarely saturate
    for (int layer = 0; layer < MaxLayers; layer++) begin
      for (int axis = 0; axis < 2; axis++) begin
        for (int j = 0; j < MaxLevels; j++) begin
          if (style == 0) begin
            value.cost[layer][axis][j] = MetricW'(draw_unsigned(draw_width(1, 14)));
          end else if (style == 2) begin
            value.cost[layer][axis][j] = $urandom_range(0, 1) != 0 ? MetricMax : '0;
          end
        end
      end
    end
    make_thresholds(value, modulation, style, th_all);
    item.re = value;

    // Ask the reference model for both orderings
    for (int t = 0; t < nt; t++) begin
      l_arg = '{default: 0};
      l_arg[0] = longint'($signed(value.sol.fac[t].l_diag[0]));
      l_arg[(4+1)*2] = longint'($signed(value.sol.fac[t].l_diag[1]));
      l_arg[4*2] = longint'($signed(value.sol.fac[t].l_off[0][0]));
      l_arg[4*2+1] = longint'($signed(value.sol.fac[t].l_off[0][1]));
      dfe_arg[0] = longint'($signed(value.sol.fac[t].dfe[0]));
      dfe_arg[1] = longint'($signed(value.sol.fac[t].dfe[1]));
      layer_arg = '{t, 1 - t, 2, 3};
      c_arg = '{default: 0};
      for (int depth = 0; depth < 2; depth++) begin
        c_arg[depth*2]   = longint'($signed(value.sol.sol[t].c[depth][0]));
        c_arg[depth*2+1] = longint'($signed(value.sol.sol[t].c[depth][1]));
      end
      z0_arg[0] = longint'($signed(value.sol.sol[t].z0[0]));
      z0_arg[1] = longint'($signed(value.sol.sol[t].z0[1]));
      for (int layer = 0; layer < MaxLayers; layer++) begin
        for (int axis = 0; axis < 2; axis++) begin
          for (int j = 0; j < MaxLevels; j++) begin
            cost_arg[(layer*2+axis)*16+j] = longint'(value.cost[layer][axis][j]);
          end
        end
      end
      for (int n = 0; n < 30; n++) begin
        th_arg[n] = th_all[t*30+n];
      end
      vol_dpi_sweep_metrics_slice(nt, modulation, l_arg, dfe_arg, layer_arg, c_arg, z0_arg,
                                  cost_arg, th_arg, metric);
      for (int g = 0; g < Grid; g++) begin
        item.metric[t*Grid+g] = metric[g];
      end
    end
    return item;
  endfunction

  // ---------------------------------------------------------------------------
  // Source and credit
  // ---------------------------------------------------------------------------

  re_item pending[$];
  re_item offered;
  int next_index = 0;
  int started = 0;
  int delivered = 0;
  longint unsigned retire_time[$];
  int shape_nt;
  int shape_mod;
  int shape_left = 0;

  // Pick the shape of the next burst of REs
  task automatic next_shape();
    shape_nt   = (fixed_nt != 0) ? fixed_nt : int'($urandom_range(1, 2));
    shape_mod  = (fixed_mod >= 0) ? fixed_mod : int'($urandom_range(0, 3));
    shape_left = int'($urandom_range(1, 12));
  endtask

  // Write the tables of the REs ahead of their records, as the LLR unit does
  tab_writer writer = new();
  re_item staged[$];

  always @(posedge clk) begin
    bit line_valid;
    bit slice_valid;
    vol_tab_line_t line;
    vol_tab_slice_t slice;
    if (!rst_n) begin
      re_valid  <= 1'b0;
      tab_valid <= 1'b0;
      slc_valid <= 1'b0;
      offered = null;
      writer  = new();
      staged.delete();
    end else begin
      writer.free(ctx_free, sweep_free);
      if (re_valid && re_ready) begin
        pending.push_back(offered);
        started++;
        offered = null;
        re_valid <= 1'b0;
      end
      if (offered == null && writer.ready_head() != null && int'($urandom_range(
              1, 100
          )) <= valid_pct) begin
        offered = staged.pop_front();
        re <= writer.ready_head().record;
        writer.pop_head();
        re_valid <= 1'b1;
      end
      if (source_on && writer.size() < 2 && writer.room(1'b0)) begin
        re_item item;
        if (shape_left == 0) begin
          next_shape();
        end
        shape_left--;
        item = make_re(next_index, shape_nt, shape_mod, int'($urandom_range(0, 9)) / 4);
        next_index++;
        staged.push_back(item);
        writer.stage(item.re, 1'b0);
      end
      writer.next(line_valid, line, slice_valid, slice);
      tab_valid <= line_valid;
      tab <= line;
      slc_valid <= slice_valid;
      slc <= slice;
    end
  end

  always @(posedge clk) begin
    llr_credit <= int'($urandom_range(1, 100)) <= credit_pct;
  end

  // ---------------------------------------------------------------------------
  // Checker
  // ---------------------------------------------------------------------------

  int passed = 0;
  int failed = 0;
  int reported = 0;
  longint unsigned last_progress;

  // Report a mismatch, the first few in full
  function automatic void mismatch(string text);
    failed++;
    if (reported < 20) begin
      $display("tb_lanes: MISMATCH at cycle %0d: %s", cycle, text);
      reported++;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && final_valid) begin
      re_item item;
      int order;
      int levels;
      int expected_depth;
      int last_index;
      last_progress = cycle;
      if (pending.size() == 0) begin
        mismatch("final pass without a started RE");
      end else begin
        item = pending[0];
        order = int'(final_pass.order);
        levels = 2 << item.modulation;
        expected_depth = item.nt;
        last_index = (16 * levels + Lanes - 1) / Lanes - 1;

        // Check the header and context
        if (int'(final_ctx.tok.re_idx) != (item.index & 32'hFFFF)) begin
          mismatch($sformatf("RE %0d expected, RE %0d delivered", item.index, final_ctx.tok.re_idx
                   ));
          item.errors++;
        end
        if (final_ctx.tok != item.re.sol.re.tok || final_ctx.clip != item.re.sol.re.clip
            || final_ctx.poisoned != item.re.sol.re.poisoned
            || final_ctx.erase != item.re.sol.erase || final_ctx.k_out != item.re.sol.gconst.k_out)
        begin
          mismatch($sformatf("RE %0d context differs", item.index));
          item.errors++;
        end
        if (order >= item.nt || int'(final_pass.ref_layer) != order
            || int'(final_pass.depth) != expected_depth
            || final_pass.last_pass != (int'(final_pass.pass) == last_index)) begin
          mismatch($sformatf(
                   "RE %0d header order %0d ref %0d depth %0d pass %0d last %0d",
                   item.index,
                   order,
                   final_pass.ref_layer,
                   final_pass.depth,
                   final_pass.pass,
                   final_pass.last_pass
                   ));
          item.errors++;
        end

        // Compare every grid entry of the pass
        for (int n = 0; n < Lanes; n++) begin
          int g;
          g = int'(final_pass.pass) * Lanes + n;
          if (g < Grid && order < 2) begin
            if (longint'(final_metric[n]) != item.metric[order*Grid+g]) begin
              if (item.errors < 4) begin
                mismatch($sformatf(
                         "RE %0d nt %0d mod %0d order %0d grid %0d: got %0d, model %0d",
                         item.index,
                         item.nt,
                         item.modulation,
                         order,
                         g,
                         final_metric[n],
                         item.metric[order*Grid+g]
                         ));
              end else begin
                failed++;
              end
              item.errors++;
            end
            if (g / 16 < levels && g % 16 < levels) begin
              item.checked[order&1]++;
            end
          end
        end

        // Retire the RE after its last ordering
        if (final_pass.last_pass && order == item.nt - 1) begin
          for (int t = 0; t < item.nt; t++) begin
            if (item.checked[t] != levels * levels) begin
              mismatch($sformatf(
                       "RE %0d order %0d: %0d of %0d metrics delivered",
                       item.index,
                       t,
                       item.checked[t],
                       levels * levels
                       ));
              item.errors++;
            end
          end
          if (item.errors == 0) begin
            passed++;
          end
          delivered++;
          retire_time.push_back(cycle);
          if (delivered % 100 == 0) begin
            $display("tb_lanes: %0d REs checked, %0d failures so far", delivered, failed);
          end
          void'(pending.pop_front());
        end
      end
    end
  end

  // Check the credit and in-flight limits independently of the design
  always @(posedge clk) begin
    if (rst_n) begin
      if (pending.size() > LaneReInFlight) begin
        mismatch($sformatf("%0d REs in flight", pending.size()));
      end
      if (sweep_re_valid && sweep_re_ready && !llr_credit) begin
        mismatch("RE started without credit");
      end
      if (recover_valid) begin
        mismatch("recovery reported in exact mode");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  task automatic reset_design(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    pending.delete();
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Wait until the target RE has started, with the idle watchdog of wait_res
  task automatic feed(int target);
    int last_started;
    last_started  = started;
    last_progress = cycle;
    while (started < target) begin
      @(posedge clk);
      if (started != last_started) begin
        last_started  = started;
        last_progress = cycle;
      end
      if (cycle - last_progress > longint'(IdleTimeout)) begin
        mismatch($sformatf(
                 "no RE taken for %0d cycles, %0d of %0d started", IdleTimeout, started, target));
        return;
      end
    end
  endtask

  task automatic wait_res(int count);
    last_progress = cycle;
    while (started < count || pending.size() != 0) begin
      @(posedge clk);
      if (cycle - last_progress > longint'(IdleTimeout)) begin
        mismatch($sformatf(
                 "no progress for %0d cycles, %0d REs pending", IdleTimeout, pending.size()));
        return;
      end
    end
  endtask

  task automatic run_random(string name, int count, int v_pct, int c_pct);
    int target;
    int passed_before;
    $display("tb_lanes: %s, %0d REs, valid %0d%%, credit %0d%%", name, count, v_pct, c_pct);
    passed_before = passed;
    valid_pct = v_pct;
    credit_pct = c_pct;
    target = started + count;
    source_on = 1'b1;
    feed(target);
    source_on = 1'b0;
    wait_res(target);
    $display("tb_lanes: %s done, %0d REs passed", name, passed - passed_before);
  endtask

  task automatic run_rate(int nt, int modulation, real limit);
    int  target;
    real rate;
    fixed_nt   = nt;
    fixed_mod  = modulation;
    shape_left = 0;
    valid_pct  = 100;
    credit_pct = 100;
    repeat (8) @(posedge clk);
    target = started + RateRes;
    retire_time.delete();
    source_on = 1'b1;
    feed(target);
    source_on = 1'b0;
    wait_res(target);
    rate = real'(retire_time[RateRes-1] - retire_time[RateSkip]) / real'(RateRes - 1 - RateSkip);
    $display("tb_lanes: rate NT=%0d %0d-QAM with %0d lanes: %0.3f cycles per RE (limit %0.3f)", nt,
             4 << (2 * modulation), Lanes, rate, limit);
    if (rate > limit) begin
      mismatch($sformatf("sustained rate %0.3f above %0.3f cycles per RE", rate, limit));
    end
    fixed_nt  = 0;
    fixed_mod = -1;
  endtask

  initial begin
    int depth_passes;
    rst_n = 1'b0;
    re_valid = 1'b0;
    tab_valid = 1'b0;
    slc_valid = 1'b0;
    llr_credit = 1'b0;
    cycle = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    $display("tb_lanes: %0d lanes, %0d random REs", Lanes, RandomRes);

    run_random("random, full flow", RandomRes / 2, 100, 100);
    run_random("random, gaps and credit stalls", RandomRes / 2, 60, 70);

    // Reset with REs in flight, then run again
    $display("tb_lanes: reset under traffic");
    valid_pct  = 100;
    credit_pct = 100;
    source_on  = 1'b1;
    repeat (37) @(posedge clk);
    source_on = 1'b0;
    reset_design(3);
    started = 0;
    run_random("random after reset", 40, 90, 90);

    // Measure the sustained rate against the slot of the specification
    // Every RE carries random job and group fields, so the rate also covers REs of
    // different jobs and groups back to back.
    depth_passes = (16 * 16 + Lanes - 1) / Lanes;
    started = 0;
    run_rate(2, 3, 4.0 * depth_passes);
    started = 0;
    run_rate(1, 3, 4.0);

    $display("tb_lanes: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_lanes: FAILED");
    end
    $finish;
  end

endmodule
