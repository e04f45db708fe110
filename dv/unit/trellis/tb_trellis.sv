// Trellis search testbench

module tb_trellis;
  import vol_pkg::*;
  import tb_back_pkg::*;

  parameter int Layout = 0;
  parameter int RandomRes = 240;

  localparam vol_cfg_t Cfg = (Layout != 0) ? VolCfgLayout : VolCfgDefault;
  localparam int Lanes = Cfg.lanes;
  localparam int Grid = 256;
  localparam int InWords = 249;
  localparam int OutWords = 1025;
  localparam int IdleTimeout = 20000;
  localparam longint unsigned CycleLimit = 4_000_000;
  localparam int RateSkip = 8;
  localparam int RateRes = 56;

  // Offsets of the model's input words
  localparam int WordLDiag = 5;
  localparam int WordLOff = 21;
  localparam int WordC = 69;
  localparam int WordNearest = 101;
  localparam int WordQuad = 117;
  localparam int WordCost = 121;

  // Styles of trellis REs
  localparam int StyleLattice = 0;
  localparam int StyleWide = 1;
  localparam int StyleTies = 2;
  localparam int StyleSaturated = 3;
  localparam int StyleLowThreshold = 4;

  // Layer at each depth of every trellis ordering, by NT
  localparam int OrderLayer[4][4][4] = '{
      '{'{0, 0, 0, 0}, '{0, 0, 0, 0}, '{0, 0, 0, 0}, '{0, 0, 0, 0}},
      '{'{0, 1, 0, 0}, '{1, 0, 0, 0}, '{0, 0, 0, 0}, '{0, 0, 0, 0}},
      '{'{0, 1, 2, 0}, '{0, 2, 1, 0}, '{1, 2, 0, 0}, '{0, 0, 0, 0}},
      '{'{0, 1, 2, 3}, '{0, 1, 3, 2}, '{2, 3, 0, 1}, '{2, 3, 1, 0}}
  };

  // Distinct search prefixes per depth, by NT
  localparam int DepthSteps[4][4] = '{'{1, 0, 0, 0}, '{2, 2, 0, 0}, '{2, 3, 3, 0}, '{2, 2, 4, 4}};

  import "DPI-C" function void vol_dpi_trellis_re(
    input int exhaustive,
    input longint in_words[249],
    output longint out_words[1025]
  );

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

  // ---------------------------------------------------------------------------
  // Clock and knobs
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
  int pace = 0;
  bit lone = 1'b0;
  bit source_on = 1'b0;
  bit stuck = 1'b0;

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
  logic [RecoverW-1:0] recover_count;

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
  // Shapes
  // ---------------------------------------------------------------------------

  function automatic int points(int modulation);
    return 4 << (2 * modulation);
  endfunction

  function automatic int pow2_ceil(int value);
    int result = 1;
    while (result < value) result = result * 2;
    return result;
  endfunction

  // Lane passes of one trellis RE, from the RE slot rule
  function automatic int trellis_passes(int nt, int modulation, int u, int p, int lanes);
    int slots = 1;
    int total = 0;
    int m = points(modulation);
    for (int d = 0; d < nt; d++) begin
      total += DepthSteps[nt-1][d] * ((pow2_ceil(slots) * m + lanes - 1) / lanes);
      slots = (slots * m < u * p) ? slots * m : u * p;
    end
    return total;
  endfunction

  function automatic int trellis_slot(int nt, int modulation, int u, int p);
    int passes = trellis_passes(nt, modulation, u, p, Lanes);
    return passes > 4 ? passes : 4;
  endfunction

  // First ordering whose row and target a shared depth takes, or -1
  function automatic int shared_first(int nt, int t, int depth);
    if (nt == 3 && t == 1 && depth == 0) return 0;
    if (nt == 4 && (t == 1 || t == 3) && depth < 2) return t - 1;
    return -1;
  endfunction

  function automatic bit exhaustive_shape(int nt, int modulation, int u, int p, bit purge);
    longint others = 1;
    for (int d = 1; d < nt; d++) others = others * points(modulation);
    return !purge && longint'(u * p) >= others;
  endfunction

  // ---------------------------------------------------------------------------
  // REs and their expected results
  // ---------------------------------------------------------------------------

  class re_item;
    tb_re_t re;
    bit trellis;
    int nt;
    int modulation;
    int u;
    int p;
    bit purge;
    int style;
    int index;
    int jseq;
    longint metric[4*Grid];
    int recoveries;
    int next_pass[4];
    int orders_done;
    int errors;

    function string describe();
      if (!trellis) return $sformatf("RE %0d exact NT %0d mod %0d", index, nt, modulation);
      return $sformatf(
          "RE %0d trellis NT %0d mod %0d U %0d P %0d purge %0d style %0d",
          index,
          nt,
          modulation,
          u,
          p,
          purge,
          style
      );
    endfunction
  endclass

  function automatic longint draw_signed(int width);
    longint value;
    value = {$urandom(), $urandom()};
    value = value & ((longint'(1) << width) - 1);
    if (value >= (longint'(1) << (width - 1))) value = value - (longint'(1) << width);
    return value;
  endfunction

  function automatic longint draw_unsigned(int width);
    longint value;
    value = {$urandom(), $urandom()};
    return value & ((longint'(1) << width) - 1);
  endfunction

  function automatic int draw_width(int low, int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  function automatic longint clamp_signed(longint value, int width);
    longint high = (longint'(1) << (width - 1)) - 1;
    if (value > high) return high;
    if (value < -high - 1) return -high - 1;
    return value;
  endfunction

  function automatic longint extreme_signed(int width);
    return $urandom_range(0, 1) != 0 ? (longint'(1) << (width - 1)) - 1 :
        -(longint'(1) << (width - 1));
  endfunction

  // Amplitude of one axis of a label
  function automatic int label_amplitude(int label, int axis, int modulation);
    int level;
    level = int'(axis_level(label_axis_bits(LabelW'(label), axis[0], vol_mod_e'(modulation)),
                            vol_mod_e'(modulation)));
    return 2 * level - (2 << modulation) + 1;
  endfunction

  function automatic tb_re_t random_bits();
    logic [$bits(tb_re_t)-1:0] bits;
    for (int i = 0; i < $bits(bits); i += 32) bits[i+:32] = $urandom();
    return tb_re_t'(bits);
  endfunction

  // Fill the rows, targets and nearest labels of every ordering
  function automatic void fill_orders(inout tb_re_t value, input int nt, input int modulation,
                                      input int style);
    int tx[4];
    int noise_width;
    longint tie_diag;
    bit tie_target;
    longint diag;
    longint off_re;
    longint off_im;
    longint sum_re;
    longint sum_im;
    int amp_i[4];
    int amp_q[4];
    int label;

    noise_width = draw_width(4, 13);
    tie_diag = (longint'(1) << (2 * int'($urandom_range(0, 5))));
    tie_target = $urandom_range(0, 1) != 0;
    for (int layer = 0; layer < 4; layer++) begin
      tx[layer] = int'($urandom_range(0, points(modulation) - 1));
    end

    for (int t = 0; t < nt; t++) begin
      for (int d = 0; d < nt; d++) begin
        int layer = OrderLayer[nt-1][t][d];
        int first = shared_first(nt, t, d);
        amp_i[d] = label_amplitude(tx[layer], 0, modulation);
        amp_q[d] = label_amplitude(tx[layer], 1, modulation);

        // Draw the row and the target of this depth
        case (style)
          StyleWide: begin
            diag = draw_unsigned(draw_width(1, LW - 1));
            for (int j = 0; j < d; j++) begin
              value.sol.fac[t].l_off[d*(d-1)/2+j][0] = LW'(draw_signed(draw_width(2, LW)));
              value.sol.fac[t].l_off[d*(d-1)/2+j][1] = LW'(draw_signed(draw_width(2, LW)));
            end
            sum_re = draw_signed(draw_width(2, CW));
            sum_im = draw_signed(draw_width(2, CW));
          end
          StyleTies: begin
            diag = tie_diag;
            for (int j = 0; j < d; j++) begin
              value.sol.fac[t].l_off[d*(d-1)/2+j] = '0;
            end
            sum_re = tie_target ? 0 : diag * (2 * longint'($urandom_range(0, 2)) - 2);
            sum_im = tie_target ? 0 : diag * (2 * longint'($urandom_range(0, 2)) - 2);
          end
          StyleSaturated: begin
            diag = $urandom_range(0, 1) != 0 ? (longint'(1) << (LW - 1)) - 1 :
                longint'(1) << (LW - 2);
            for (int j = 0; j < d; j++) begin
              value.sol.fac[t].l_off[d*(d-1)/2+j][0] = LW'(extreme_signed(LW));
              value.sol.fac[t].l_off[d*(d-1)/2+j][1] = LW'(extreme_signed(LW));
            end
            sum_re = extreme_signed(CW);
            sum_im = extreme_signed(CW);
          end
          default: begin
            // Put the target near the path of the sent symbols
            diag = 1 + draw_unsigned(draw_width(8, 13));
            if (style == StyleLowThreshold) diag = 1024 + draw_unsigned(draw_width(8, 12));
            sum_re = diag * amp_i[d] + draw_signed(draw_width(2, noise_width));
            sum_im = diag * amp_q[d] + draw_signed(draw_width(2, noise_width));
            for (int j = 0; j < d; j++) begin
              off_re = draw_signed(draw_width(3, 13));
              off_im = draw_signed(draw_width(3, 13));
              value.sol.fac[t].l_off[d*(d-1)/2+j][0] = LW'(off_re);
              value.sol.fac[t].l_off[d*(d-1)/2+j][1] = LW'(off_im);
              sum_re += off_re * amp_i[j] - off_im * amp_q[j];
              sum_im += off_re * amp_q[j] + off_im * amp_i[j];
            end
            sum_re = clamp_signed(sum_re, CW);
            sum_im = clamp_signed(sum_im, CW);
          end
        endcase
        value.sol.fac[t].l_diag[d] = LW'(diag);
        value.sol.sol[t].c[d][0]   = CW'(sum_re);
        value.sol.sol[t].c[d][1]   = CW'(sum_im);

        // Copy the shared row most of the time, as the factors do
        if (first >= 0 && $urandom_range(0, 3) != 0) begin
          value.sol.fac[t].l_diag[d] = value.sol.fac[first].l_diag[d];
          for (int j = 0; j < d; j++) begin
            value.sol.fac[t].l_off[d*(d-1)/2+j] = value.sol.fac[first].l_off[d*(d-1)/2+j];
          end
          value.sol.sol[t].c[d] = value.sol.sol[first].c[d];
        end

        label = ($urandom_range(0, 9) < 7) ? tx[layer] : $urandom_range(0, points(modulation) - 1);
        value.sol.sol[t].nearest[d] = LabelW'(label);
      end
    end
  endfunction

  // Fill the purge thresholds and the cost tables
  function automatic void fill_costs(inout tb_re_t value, input int nt, input int modulation,
                                     input int style);
    int levels = 2 << modulation;
    int draw;
    longint entry;
    longint tie_cost = $urandom_range(0, 1) != 0 ? 0 : draw_unsigned(draw_width(1, 10));
    for (int t = 0; t < nt; t++) begin
      case (style)
        StyleLowThreshold: value.sol.quad[t] = '0;
        StyleSaturated: value.sol.quad[t] = $urandom_range(0, 1) != 0 ? MetricMax : '0;
        StyleWide: value.sol.quad[t] = MetricW'(draw_unsigned(draw_width(1, MetricW)));
        default: begin
          draw = int'($urandom_range(0, 9));
          if (draw == 0) value.sol.quad[t] = '0;
          else if (draw == 1) value.sol.quad[t] = MetricMax;
          else value.sol.quad[t] = MetricW'(draw_unsigned(draw_width(2, 17)));
        end
      endcase
    end
    for (int layer = 0; layer < nt; layer++) begin
      for (int axis = 0; axis < 2; axis++) begin
        for (int j = 0; j < MaxLevels; j++) begin
          case (style)
            StyleWide: entry = draw_unsigned(draw_width(1, MetricW));
            StyleTies: entry = tie_cost;
            StyleSaturated: entry = $urandom_range(0, 1) != 0 ? longint'(MetricMax) : 0;
            StyleLowThreshold: entry = draw_unsigned(draw_width(1, 2));
            default: entry = draw_unsigned(draw_width(1, 11));
          endcase
          value.cost[layer][axis][j] = j < levels ? MetricW'(entry) : '0;
        end
      end
    end
  endfunction

  function automatic void pack_words(tb_re_t value, int nt, int modulation, int u, int p, bit purge,
                                     output longint words[249]);
    words = '{default: 0};
    words[0] = longint'(nt);
    words[1] = longint'(modulation);
    words[2] = longint'(u);
    words[3] = longint'(p);
    words[4] = longint'(purge);
    for (int t = 0; t < MaxOrders; t++) begin
      for (int d = 0; d < MaxLayers; d++) begin
        words[WordLDiag+t*4+d] = longint'($signed(value.sol.fac[t].l_diag[d]));
        words[WordC+t*8+d*2] = longint'($signed(value.sol.sol[t].c[d][0]));
        words[WordC+t*8+d*2+1] = longint'($signed(value.sol.sol[t].c[d][1]));
        words[WordNearest+t*4+d] = longint'(value.sol.sol[t].nearest[d]);
      end
      for (int k = 0; k < 6; k++) begin
        words[WordLOff+t*12+k*2]   = longint'($signed(value.sol.fac[t].l_off[k][0]));
        words[WordLOff+t*12+k*2+1] = longint'($signed(value.sol.fac[t].l_off[k][1]));
      end
      words[WordQuad+t] = longint'(value.sol.quad[t]);
    end
    for (int layer = 0; layer < MaxLayers; layer++) begin
      for (int axis = 0; axis < 2; axis++) begin
        for (int j = 0; j < MaxLevels; j++) begin
          words[WordCost+layer*32+axis*16+j] = longint'(value.cost[layer][axis][j]);
        end
      end
    end
  endfunction

  int model_mismatches = 0;

  function automatic re_item make_trellis_re(int index, int jseq, int nt, int modulation, int u,
                                             int p, bit purge, int style);
    re_item item = new();
    tb_re_t value;
    longint words[249];
    longint result[1025];
    longint reference[1025];

    item.trellis = 1'b1;
    item.nt = nt;
    item.modulation = modulation;
    item.u = u;
    item.p = p;
    item.purge = purge;
    item.style = style;
    item.index = index;
    item.jseq = jseq;

    value = random_bits();
    value.sol.re.tok.job.jseq = JobSeqW'(jseq);
    value.sol.re.tok.job.nt = 3'(nt);
    value.sol.re.tok.job.modulation = vol_mod_e'(modulation);
    value.sol.re.tok.job.mode = ModeTrellis;
    value.sol.re.tok.job.u = 5'(u);
    value.sol.re.tok.job.p = 5'(p);
    value.sol.re.tok.job.purge_en = purge;
    value.sol.re.tok.re_idx = ReIdxW'(index);
    fill_orders(value, nt, modulation, style);
    fill_costs(value, nt, modulation, style);
    item.re = value;

    // Ask the model for the search, and for its exhaustive reference where they must agree
    pack_words(value, nt, modulation, u, p, purge, words);
    vol_dpi_trellis_re(0, words, result);
    for (int n = 0; n < 4 * Grid; n++) item.metric[n] = result[n];
    item.recoveries = int'(result[4*Grid]);
    if (exhaustive_shape(nt, modulation, u, p, purge)) begin
      vol_dpi_trellis_re(1, words, reference);
      if (reference != result) begin
        model_mismatches++;
        $display("tb_trellis: MODEL %s: search and exhaustive reference differ", item.describe());
      end
    end
    return item;
  endfunction

  // Exact-mode RE with the slice at the midpoints
  function automatic re_item make_exact_re(int index, int jseq, int nt, int modulation);
    re_item item = new();
    tb_re_t value;
    int levels = 2 << modulation;
    longint l_arg[32];
    longint dfe_arg[2];
    int layer_arg[4];
    longint c_arg[8];
    longint z0_arg[2];
    longint cost_arg[128];
    longint th_arg[30];
    longint metric[256];

    item.trellis = 1'b0;
    item.nt = nt;
    item.modulation = modulation;
    item.index = index;
    item.jseq = jseq;
    value = random_bits();
    value.sol.re.tok.job.jseq = JobSeqW'(jseq);
    value.sol.re.tok.job.nt = 3'(nt);
    value.sol.re.tok.job.modulation = vol_mod_e'(modulation);
    value.sol.re.tok.job.mode = ModeExact;
    value.sol.re.tok.re_idx = ReIdxW'(index);
    for (int t = 0; t < 2; t++) begin
      value.sol.fac[t].l_diag[0] = LW'(draw_unsigned(draw_width(9, 13)) + 1);
      value.sol.fac[t].l_diag[1] = LW'(draw_unsigned(draw_width(9, 13)) + 1);
      value.sol.fac[t].l_off[0][0] = LW'(draw_signed(draw_width(4, 14)));
      value.sol.fac[t].l_off[0][1] = LW'(draw_signed(draw_width(4, 14)));
      value.sol.fac[t].dfe[0] = DfeW'(draw_signed(draw_width(4, 13)));
      value.sol.fac[t].dfe[1] = DfeW'(draw_signed(draw_width(4, 13)));
      for (int d = 0; d < 2; d++) begin
        value.sol.sol[t].c[d][0] = CW'(draw_signed(draw_width(2, 19)));
        value.sol.sol[t].c[d][1] = CW'(draw_signed(draw_width(2, 19)));
      end
      value.sol.sol[t].z0[0] = ZW'(draw_signed(draw_width(2, 16)));
      value.sol.sol[t].z0[1] = ZW'(draw_signed(draw_width(2, 16)));
      for (int axis = 0; axis < 2; axis++) begin
        for (int j = 1; j < levels; j++) begin
          value.slice[t][axis][j-1] = ZW'(1024 * (2 * j - levels));
        end
      end
    end
    for (int layer = 0; layer < MaxLayers; layer++) begin
      for (int axis = 0; axis < 2; axis++) begin
        for (int j = 0; j < MaxLevels; j++) begin
          value.cost[layer][axis][j] = j < levels ? MetricW'(draw_unsigned(draw_width(1, 12))) : '0;
          cost_arg[(layer*2+axis)*16+j] = longint'(value.cost[layer][axis][j]);
        end
      end
    end
    item.re = value;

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
      for (int d = 0; d < 2; d++) begin
        c_arg[d*2]   = longint'($signed(value.sol.sol[t].c[d][0]));
        c_arg[d*2+1] = longint'($signed(value.sol.sol[t].c[d][1]));
      end
      z0_arg[0] = longint'($signed(value.sol.sol[t].z0[0]));
      z0_arg[1] = longint'($signed(value.sol.sol[t].z0[1]));
      for (int axis = 0; axis < 2; axis++) begin
        for (int j = 1; j < 16; j++) begin
          th_arg[axis*15+j-1] = longint'($signed(value.slice[t][axis][j-1]));
        end
      end
      vol_dpi_sweep_metrics_slice(nt, modulation, l_arg, dfe_arg, layer_arg, c_arg, z0_arg,
                                  cost_arg, th_arg, metric);
      for (int g = 0; g < Grid; g++) item.metric[t*Grid+g] = metric[g];
    end
    return item;
  endfunction

  // ---------------------------------------------------------------------------
  // Source and credit
  // ---------------------------------------------------------------------------

  re_item plan[$];
  re_item pending[$];
  re_item offered;
  int next_index = 0;
  int next_jseq = 0;
  int accepted = 0;
  int delivered = 0;
  longint unsigned accept_time[$];
  longint unsigned last_accept = 0;
  int stall_cycles = 0;
  bit count_stalls = 1'b0;

  // Cycles from offer to take of REs offered to an empty unit, per mode (exact, trellis)
  localparam int LoneGap = 16;
  longint unsigned last_busy = 0;
  longint unsigned offer_time = 0;
  longint unsigned lone_wait[2][$];

  // Expected recovery reports, in RE order, and totals per job
  int expected_reports[$];
  int expected_report_jseq[$];
  longint expected_total[16];
  longint reported_total[16];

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
      if (re_valid && !re_ready && count_stalls) stall_cycles++;
      if (re_valid && re_ready) begin
        pending.push_back(offered);
        accept_time.push_back(cycle);
        last_accept = cycle;
        if (lone) lone_wait[offered.trellis].push_back(cycle - offer_time);
        accepted++;
        if (offered.trellis) begin
          expected_total[offered.jseq] += longint'(offered.recoveries);
          if (offered.recoveries != 0) begin
            expected_reports.push_back(offered.recoveries);
            expected_report_jseq.push_back(offered.jseq);
          end
        end
        offered = null;
        re_valid <= 1'b0;
      end
      if (pending.size() != 0 || offered != null) last_busy = cycle;
      if (offered == null && writer.ready_head() != null && (pace == 0 ? int'($urandom_range(
              1, 100
          )) <= valid_pct : cycle + 1 >= last_accept + longint'(pace)) &&
              (!lone || cycle >= last_busy + LoneGap)) begin
        offered = staged.pop_front();
        offer_time = cycle;
        re <= writer.ready_head().record;
        writer.pop_head();
        re_valid <= 1'b1;
      end
      if (source_on && plan.size() != 0 && writer.size() < 2 && writer.room(plan[0].trellis)) begin
        staged.push_back(plan[0]);
        writer.stage(plan[0].re, plan[0].trellis);
        void'(plan.pop_front());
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
  int failed_res = 0;
  int reported = 0;
  longint unsigned last_progress;

  function automatic void mismatch(string text);
    failed++;
    if (reported < 30) begin
      $display("tb_trellis: MISMATCH at cycle %0d: %s", cycle, text);
      reported++;
    end
  endfunction

  // Reference layer of an ordering, at depth 1 in exact mode and at the last depth in trellis mode
  function automatic int reference_layer(re_item item, int order);
    if (!item.trellis) return order;
    return OrderLayer[item.nt-1][order][item.nt-1];
  endfunction

  always @(posedge clk) begin
    if (rst_n && final_valid) begin
      re_item item;
      int order;
      int levels;
      int last_index;
      last_progress = cycle;
      if (pending.size() == 0) begin
        mismatch("final pass without an accepted RE");
      end else begin
        item = pending[0];
        order = int'(final_pass.order);
        levels = 2 << item.modulation;
        last_index = (16 * levels + Lanes - 1) / Lanes - 1;

        // Check the header and context
        if (final_ctx.tok != item.re.sol.re.tok || final_ctx.clip != item.re.sol.re.clip
            || final_ctx.poisoned != item.re.sol.re.poisoned
            || final_ctx.erase != item.re.sol.erase || final_ctx.k_out != item.re.sol.gconst.k_out)
        begin
          mismatch($sformatf(
                   "%s: context of RE %0d delivered", item.describe(), final_ctx.tok.re_idx));
          item.errors++;
        end
        if (order >= item.nt || !final_pass.final_pass
            || int'(final_pass.ref_layer) != reference_layer(
                item, order
            ) || int'(final_pass.pass) != item.next_pass[order] ||
                final_pass.last_pass != (int'(final_pass.pass) == last_index)) begin
          mismatch($sformatf(
                   "%s: header order %0d ref %0d pass %0d last %0d final %0d, expected pass %0d",
                   item.describe(),
                   order,
                   final_pass.ref_layer,
                   final_pass.pass,
                   final_pass.last_pass,
                   final_pass.final_pass,
                   order < 4 ? item.next_pass[order] : -1
                   ));
          item.errors++;
        end

        // Compare every grid entry of the pass
        for (int n = 0; n < Lanes && order < item.nt; n++) begin
          int g;
          g = int'(final_pass.pass) * Lanes + n;
          if (g < Grid && longint'(final_metric[n]) != item.metric[order*Grid+g]) begin
            if (item.errors < 4) begin
              mismatch($sformatf(
                       "%s: order %0d grid %0d (jI %0d, jQ %0d): got %0d, model %0d",
                       item.describe(),
                       order,
                       g,
                       g / 16,
                       g % 16,
                       final_metric[n],
                       item.metric[order*Grid+g]
                       ));
            end else begin
              failed++;
            end
            item.errors++;
          end
        end

        // Retire the RE after the last pass of its last ordering
        if (order < item.nt) begin
          item.next_pass[order]++;
          if (final_pass.last_pass) item.orders_done++;
        end
        if (item.orders_done >= item.nt) begin
          for (int t = 0; t < item.nt; t++) begin
            if (item.next_pass[t] != last_index + 1) begin
              mismatch($sformatf(
                       "%s: order %0d delivered %0d passes of %0d",
                       item.describe(),
                       t,
                       item.next_pass[t],
                       last_index + 1
                       ));
              item.errors++;
            end
          end
          if (item.errors == 0) begin
            passed++;
          end else if (failed_res < 60) begin
            $display("tb_trellis: FAILED %s, %0d wrong values", item.describe(), item.errors);
          end
          if (item.errors != 0) failed_res++;
          delivered++;
          if (delivered % 100 == 0) begin
            $display("tb_trellis: %0d REs checked, %0d failures so far", delivered, failed);
          end
          void'(pending.pop_front());
        end
      end
    end
  end

  // Check recovery reports in RE order and per job
  always @(posedge clk) begin
    if (rst_n && recover_valid && recover_count != 0) begin
      reported_total[recover_jseq] += longint'(recover_count);
      if (expected_reports.size() == 0) begin
        mismatch($sformatf(
                 "%0d recoveries reported for job %0d, none expected", recover_count, recover_jseq
                 ));
      end else begin
        if (int'(recover_count) != expected_reports[0] ||
            int'(recover_jseq) != expected_report_jseq[0]) begin
          mismatch($sformatf(
                   "recoveries %0d of job %0d reported, model %0d of job %0d",
                   recover_count,
                   recover_jseq,
                   expected_reports[0],
                   expected_report_jseq[0]
                   ));
        end
        void'(expected_reports.pop_front());
        void'(expected_report_jseq.pop_front());
      end
    end
  end

  // Check the in-flight limit independently of the design
  always @(posedge clk) begin
    if (rst_n && pending.size() > LaneReInFlight) begin
      mismatch($sformatf("%0d REs in flight", pending.size()));
    end
  end

  // Stop a run that hangs outside every phase
  initial begin
    wait (cycle >= CycleLimit);
    $display("tb_trellis: %0d passed, %0d failed", passed, failed);
    $fatal(1, "tb_trellis: cycle limit of %0d reached", CycleLimit);
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  task automatic reset_design(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    pending.delete();
    plan.delete();
    staged.delete();
    expected_reports.delete();
    expected_report_jseq.delete();
    expected_total = '{default: 0};
    reported_total = '{default: 0};
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Run the plan to the end and wait for every RE to drain
  task automatic run_plan(string name, int v_pct, int c_pct);
    int target;
    int passed_before = passed;
    int failed_before = failed;
    if (stuck) return;
    $display("tb_trellis: %s, %0d REs, valid %0d%%, credit %0d%%", name, plan.size(), v_pct, c_pct);
    valid_pct = v_pct;
    credit_pct = c_pct;
    target = accepted + plan.size();
    source_on = 1'b1;
    last_progress = cycle;
    while (accepted < target || pending.size() != 0) begin
      @(posedge clk);
      if (cycle - last_progress > longint'(IdleTimeout)) begin
        mismatch($sformatf(
                 "watchdog: no final pass for %0d cycles, %0d REs pending, %0d planned",
                 IdleTimeout,
                 pending.size(),
                 plan.size()
                 ));
        if (pending.size() != 0) $display("tb_trellis: oldest pending %s", pending[0].describe());
        else if (offered != null) $display("tb_trellis: offered %s", offered.describe());
        stuck = 1'b1;
        break;
      end
    end
    source_on = 1'b0;
    repeat (50) @(posedge clk);
    check_recoveries();
    $display("tb_trellis: %s done, %0d REs passed, %0d new failures", name, passed - passed_before,
             failed - failed_before);
  endtask

  task automatic check_recoveries();
    for (int j = 0; j < 16; j++) begin
      if (expected_total[j] != reported_total[j]) begin
        mismatch(
            $sformatf(
            "job %0d: %0d recoveries reported, model %0d", j, reported_total[j], expected_total[j]
            ));
      end
    end
    if (expected_reports.size() != 0) begin
      mismatch($sformatf("%0d recovery reports missing", expected_reports.size()));
    end
    expected_reports.delete();
    expected_report_jseq.delete();
    expected_total = '{default: 0};
    reported_total = '{default: 0};
  endtask

  function automatic int random_u(int modulation);
    int choices[$];
    for (int u = 1; u <= 16 && u <= points(modulation); u *= 2) choices.push_back(u);
    return choices[$urandom_range(0, choices.size()-1)];
  endfunction

  function automatic int random_style();
    case ($urandom_range(
        0, 19
    ))
      0, 1, 2: return StyleWide;
      3, 4: return StyleTies;
      5: return StyleSaturated;
      6, 7: return StyleLowThreshold;
      default: return StyleLattice;
    endcase
  endfunction

  // Queue random REs in bursts of one shape, as jobs send them
  task automatic plan_random(int count, int exact_pct);
    int left = 0;
    bit exact;
    int nt, modulation, u, p;
    bit purge;
    for (int i = 0; i < count; i++) begin
      if (left == 0) begin
        left = int'($urandom_range(1, 8));
        exact = int'($urandom_range(1, 100)) <= exact_pct;
        nt = exact ? int'($urandom_range(1, 2)) : int'($urandom_range(1, 4));
        modulation = int'($urandom_range(0, 3));
        u = random_u(modulation);
        p = int'($urandom_range(1, 16 / u));
        purge = $urandom_range(0, 1) != 0;
        next_jseq = (next_jseq + 1) % 16;
      end
      left--;
      if (exact) plan.push_back(make_exact_re(next_index, next_jseq, nt, modulation));
      else
        plan.push_back(make_trellis_re(
                       next_index, next_jseq, nt, modulation, u, p, purge, random_style()));
      next_index++;
    end
  endtask

  // Every legal (U, P) of every modulation, at a random NT
  task automatic plan_every_shape();
    for (int modulation = 0; modulation < 4; modulation++) begin
      for (int u = 1; u <= 16 && u <= points(modulation); u *= 2) begin
        for (int p = 1; u * p <= 16; p++) begin
          next_jseq = (next_jseq + 1) % 16;
          plan.push_back(make_trellis_re(
                         next_index,
                         next_jseq,
                         int'($urandom_range(
                             1, 4
                         )),
                         modulation,
                         u,
                         p,
                         $urandom_range(
                             0, 1
                         ) != 0,
                         StyleLattice
                         ));
          next_index++;
        end
      end
    end
  endtask

  // Queue directed REs of one style at random shapes
  // Low thresholds take U < M, because a state of one symbol never counts a recovery.
  task automatic plan_style(int count, int style);
    int recovering = 0;
    for (int i = 0; i < count; i++) begin
      re_item item;
      int nt = int'($urandom_range(1, 4));
      int modulation = int'($urandom_range(0, 3));
      int u = random_u(modulation);
      int p;
      bit purge = style == StyleLowThreshold ? 1'b1 : $urandom_range(0, 1) != 0;
      if (style == StyleLowThreshold && u == points(modulation)) u = u / 2;
      p = int'($urandom_range(1, 16 / u));
      next_jseq = (next_jseq + 1) % 16;
      item = make_trellis_re(next_index, next_jseq, nt, modulation, u, p, purge, style);
      if (style == StyleLowThreshold) begin
        if (item.recoveries > 0) recovering++;
        else mismatch($sformatf("%s: the model reports no recovery", item.describe()));
      end
      plan.push_back(item);
      next_index++;
    end
    if (style == StyleLowThreshold) begin
      $display("tb_trellis: %0d of %0d low-threshold REs recover sub-nodes", recovering, count);
    end
  endtask

  // Alternate single trellis and exact REs, so that the lanes change owner after every RE
  // The exact REs take one and two layers in turn, and each RE is a job of its own.
  task automatic plan_handover(int count);
    for (int i = 0; i < count; i++) begin
      int nt = 1 + i % 4;
      int modulation = int'($urandom_range(0, 3));
      int u = random_u(modulation);
      int p = int'($urandom_range(1, 16 / u));
      next_jseq = (next_jseq + 1) % 16;
      plan.push_back(
          make_trellis_re(
          next_index, next_jseq, nt, modulation, u, p, $urandom_range(0, 1) != 0, StyleLattice));
      next_index++;
      next_jseq = (next_jseq + 1) % 16;
      plan.push_back(make_exact_re(next_index, next_jseq, 1 + i % 2, int'($urandom_range(0, 3))));
      next_index++;
    end
  endtask

  // Print the accepted rate of one shape with back-to-back input, then feed it at its slot
  // and count stalls
  task automatic run_rate(int nt, int modulation, int u, int p);
    int  slot = trellis_slot(nt, modulation, u, p);
    real rate;
    if (stuck) return;
    for (int i = 0; i < RateRes; i++) begin
      plan.push_back(
          make_trellis_re(
          next_index, next_jseq, nt, modulation, u, p, $urandom_range(0, 1) != 0, StyleLattice));
      next_index++;
    end
    accept_time.delete();
    run_plan($sformatf("rate NT=%0d %0d-QAM U=%0d P=%0d", nt, points(modulation), u, p), 100, 100);
    if (stuck) return;
    rate = real'(accept_time[RateRes-1] - accept_time[RateSkip]) / real'(RateRes - 1 - RateSkip);
    $display(
        "tb_trellis: rate NT=%0d %0d-QAM U=%0d P=%0d with %0d lanes: %0.3f cycles per RE (slot %0d)",
        nt, points(modulation), u, p, Lanes, rate, slot);

    // Offer each RE one slot after the previous one was accepted, as the token stream does
    for (int i = 0; i < RateRes; i++) begin
      plan.push_back(
          make_trellis_re(
          next_index, next_jseq, nt, modulation, u, p, $urandom_range(0, 1) != 0, StyleLattice));
      next_index++;
    end
    stall_cycles = 0;
    count_stalls = 1'b1;
    pace = slot;
    run_plan($sformatf("paced at %0d cycles", slot), 100, 100);
    pace = 0;
    count_stalls = 1'b0;
    $display("tb_trellis: paced at the slot of %0d cycles: %0d stall cycles", slot, stall_cycles);
    if (stall_cycles != 0) begin
      mismatch($sformatf("input stalled %0d cycles at one RE per %0d cycles", stall_cycles, slot));
    end
  endtask

  // Offer each RE to an empty unit and check that it is taken after the same number of
  // cycles as every other lone RE of its mode, whatever the mode of the RE before it
  task automatic run_lone(int count);
    string mode_name[2] = '{"exact", "trellis"};
    if (stuck) return;
    lone_wait[0].delete();
    lone_wait[1].delete();
    plan_random(count, 50);
    lone = 1'b1;
    run_plan("lone REs of random mode", 100, 100);
    lone = 1'b0;
    for (int mode = 0; mode < 2; mode++) begin
      if (lone_wait[mode].size() == 0) begin
        mismatch($sformatf("no lone %s RE was offered", mode_name[mode]));
        continue;
      end
      $display("tb_trellis: %0d lone %s REs, the first taken %0d cycles after its offer",
               lone_wait[mode].size(), mode_name[mode], lone_wait[mode][0]);
      for (int i = 0; i < lone_wait[mode].size(); i++) begin
        if (lone_wait[mode][i] != lone_wait[mode][0]) begin
          mismatch($sformatf(
                   "lone %s RE %0d taken %0d cycles after its offer, the first %0d",
                   mode_name[mode],
                   i,
                   lone_wait[mode][i],
                   lone_wait[mode][0]
                   ));
        end
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    re_valid = 1'b0;
    tab_valid = 1'b0;
    slc_valid = 1'b0;
    llr_credit = 1'b0;
    cycle = 0;
    expected_total = '{default: 0};
    reported_total = '{default: 0};
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    $display("tb_trellis: %0d lanes, %0d random REs", Lanes, RandomRes);

    // Show that exact mode still passes through
    plan_random(30, 100);
    run_plan("exact mode through the trellis unit", 80, 80);

    // Hand the lanes over after every RE
    plan_handover(16);
    run_plan("single REs of alternating mode", 100, 100);
    run_lone(32);

    // Run the directed trellis cases
    plan_every_shape();
    run_plan("every legal (U, P) per modulation", 90, 90);
    plan_style(24, StyleTies);
    run_plan("equal metrics", 90, 90);
    plan_style(24, StyleSaturated);
    run_plan("saturated metrics", 90, 90);
    plan_style(24, StyleLowThreshold);
    run_plan("threshold below every last-depth sub-node", 90, 90);

    // Run random REs with and without backpressure
    plan_random(RandomRes / 2, 10);
    run_plan("random, full flow", 100, 100);
    plan_random(RandomRes / 2, 10);
    run_plan("random, gaps and credit stalls", 60, 60);

    // Reset with REs in flight, then run again
    if (!stuck) begin
      $display("tb_trellis: reset under traffic");
      plan_random(20, 10);
      valid_pct  = 100;
      credit_pct = 100;
      source_on  = 1'b1;
      repeat (41) @(posedge clk);
      source_on = 1'b0;
      reset_design(3);
      plan_random(40, 10);
      run_plan("random after reset", 90, 90);
    end

    // Measure the rate of several shapes against their slots
    run_rate(4, 1, 4, 4);
    run_rate(4, 3, 1, 1);
    run_rate(4, 2, 1, 1);
    run_rate(2, 0, 2, 2);
    run_rate(3, 2, 4, 4);
    run_rate(2, 2, 2, 3);
    run_rate(1, 3, 16, 1);

    if (model_mismatches != 0) begin
      mismatch($sformatf(
               "%0d REs where the model's search and exhaustive reference differ", model_mismatches
               ));
    end
    $display("tb_trellis: %0d REs passed, %0d REs failed", passed, failed_res);
    $display("tb_trellis: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || stuck) $fatal(1, "tb_trellis: FAILED");
    $finish;
  end

endmodule
