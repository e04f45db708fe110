// Unit testbench of the factor path

`timescale 1ns / 1ps

module tb_chol;
  import vol_pkg::*;

  import "DPI-C" function void tbc_group(
    int n0_mant,
    int n0_exp,
    int modulation,
    int llr_scale
  );
  import "DPI-C" function longint tbc_const(int which);
  import "DPI-C" function void tbc_h(
    int r,
    int l,
    int re,
    int im
  );
  import "DPI-C" function int tbc_estimate(
    int nt,
    int nr,
    int mode,
    int modulation,
    int pivot_floor
  );
  import "DPI-C" function longint tbc_hs(
    int r,
    int l,
    int part
  );
  import "DPI-C" function longint tbc_g(
    int k,
    int l,
    int part
  );
  import "DPI-C" function longint tbc_l(
    int t,
    int row,
    int col,
    int part
  );
  import "DPI-C" function longint tbc_inv(
    int t,
    int row,
    int which
  );
  import "DPI-C" function longint tbc_winv(
    input int t,
    input int which
  );
  import "DPI-C" function longint tbc_dfe(
    int t,
    int which
  );
  import "DPI-C" function longint tbc_pivot(
    int k,
    int which
  );

  localparam int unsigned NumClasses = 8;
  localparam int unsigned TimeoutCycles = 2_000_000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Device under test: the prep side of vol_gram and vol_chol
  // ---------------------------------------------------------------------------

  logic hdr_valid;
  logic hdr_ready;
  vol_grp_hdr_t hdr;
  logic est_valid;
  logic est_ready;
  vol_est_raw_t est;
  logic gc_hdr_valid;
  logic gc_hdr_ready;
  vol_grp_hdr_t gc_hdr;
  logic gram_valid;
  logic gram_ready;
  vol_gram_t gram;
  logic wr_valid;
  logic wr_ready;
  vol_chb_wr_t wr;
  logic const_valid;
  logic const_ready;
  vol_chb_const_t gconst;
  logic floor_valid;
  logic [JobSeqW-1:0] floor_jseq;
  logic [2:0] floor_count;
  logic [PivotW-1:0] pivot_min;
  logic re_ready_unused;
  logic re_valid_unused;
  vol_re_mf_t re_unused;
  logic chb_rd_valid_unused;
  vol_chb_rd_t chb_rd_unused;

  vol_gram #(
      .Cfg(VolCfgDefault)
  ) u_gram (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .hdr_valid_i    (hdr_valid),
      .hdr_ready_o    (hdr_ready),
      .hdr_i          (hdr),
      .est_valid_i    (est_valid),
      .est_ready_o    (est_ready),
      .est_i          (est),
      .hdr_valid_o    (gc_hdr_valid),
      .hdr_ready_i    (gc_hdr_ready),
      .hdr_o          (gc_hdr),
      .gram_valid_o   (gram_valid),
      .gram_ready_i   (gram_ready),
      .gram_o         (gram),
      .re_valid_i     (1'b0),
      .re_ready_o     (re_ready_unused),
      .re_i           ('0),
      .re_valid_o     (re_valid_unused),
      .re_ready_i     (1'b1),
      .re_o           (re_unused),
      .chb_rd_valid_o (chb_rd_valid_unused),
      .chb_rd_ready_i (1'b0),
      .chb_rd_o       (chb_rd_unused),
      .chb_rsp_valid_i(1'b0),
      .chb_rsp_i      ('0)
  );

  vol_chol #(
      .Cfg(VolCfgDefault)
  ) u_chol (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .hdr_valid_i  (gc_hdr_valid),
      .hdr_ready_o  (gc_hdr_ready),
      .hdr_i        (gc_hdr),
      .gram_valid_i (gram_valid),
      .gram_ready_o (gram_ready),
      .gram_i       (gram),
      .wr_valid_o   (wr_valid),
      .wr_ready_i   (wr_ready),
      .wr_o         (wr),
      .const_valid_o(const_valid),
      .const_ready_i(const_ready),
      .const_o      (gconst),
      .floor_valid_o(floor_valid),
      .floor_jseq_o (floor_jseq),
      .floor_count_o(floor_count),
      .pivot_min_o  (pivot_min)
  );

  // ---------------------------------------------------------------------------
  // Expected values from the reference model
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [JobSeqW-1:0] jseq;
    logic [2:0] count;
    logic [PivotW-1:0] least;
  } floor_t;

  vol_gram_t exp_gram_q[$];
  vol_chb_wr_t exp_wr_q[$];
  vol_chb_const_t exp_const_q[$];
  floor_t exp_floor_q[$];
  vol_gram_t dut_gram_q[$];
  vol_grp_hdr_t exp_hdr_q[$];
  int passed;
  int failed;
  int dump_fd;
  int ready_pct;
  logic ready_hold;
  int places_peak;
  longint cycle;
  longint first_wr_cycle;
  longint last_wr_cycle;
  longint first_est_cycle;
  longint hdr_taken_cycle[$];
  longint last_est_cycle[$];
  int wr_count;

  function automatic int off_index(int k, int l);
    // Upper index of g_kl and lower index of l_lk share the row-major order
    int table_upper[4][4] = '{'{0, 0, 1, 2}, '{0, 0, 3, 4}, '{1, 3, 0, 5}, '{2, 4, 5, 0}};
    return table_upper[k][l];
  endfunction

  function automatic int lower_index(int row, int col);
    return (row * (row - 1)) / 2 + col;
  endfunction

  // Build the expected Gram record and entry of the estimate in the model
  function automatic void expect_estimate(input vol_grp_hdr_t h, input int index, input logic last,
                                          output vol_gram_t g_exp, output vol_chb_wr_t w_exp,
                                          output floor_t f_exp);
    g_exp = '0;
    w_exp = '0;
    g_exp.half = h.half;
    g_exp.est = EstIdxW'(index);
    g_exp.last = last;
    for (int r = 0; r < MaxAnt; r++) begin
      for (int l = 0; l < MaxLayers; l++) begin
        g_exp.hs[r][l][0] = HsW'(tbc_hs(r, l, 0));
        g_exp.hs[r][l][1] = HsW'(tbc_hs(r, l, 1));
      end
    end
    for (int k = 0; k < MaxLayers; k++) begin
      g_exp.g_diag[k] = GW'(tbc_g(k, k, 0));
      for (int l = k + 1; l < MaxLayers; l++) begin
        g_exp.g_off[off_index(k, l)][0] = GW'(tbc_g(k, l, 0));
        g_exp.g_off[off_index(k, l)][1] = GW'(tbc_g(k, l, 1));
      end
    end
    w_exp.half = h.half;
    w_exp.est = EstIdxW'(index);
    w_exp.last = last;
    w_exp.entry.hs = g_exp.hs;
    w_exp.entry.poisoned = h.poisoned;
    for (int t = 0; t < MaxOrders; t++) begin
      for (int row = 0; row < MaxLayers; row++) begin
        w_exp.entry.fac[t].l_diag[row] = LW'(tbc_l(t, row, row, 0));
        w_exp.entry.fac[t].inv_m[row]  = IsqW'(tbc_inv(t, row, 0));
        w_exp.entry.fac[t].inv_e[row]  = IsqExpW'(tbc_inv(t, row, 1));
        for (int col = 0; col < row; col++) begin
          w_exp.entry.fac[t].l_off[lower_index(row, col)][0] = LW'(tbc_l(t, row, col, 0));
          w_exp.entry.fac[t].l_off[lower_index(row, col)][1] = LW'(tbc_l(t, row, col, 1));
        end
      end
      w_exp.entry.fac[t].kappa  = KappaW'(tbc_dfe(t, 0));
      w_exp.entry.fac[t].dfe[0] = DfeW'(tbc_dfe(t, 1));
      w_exp.entry.fac[t].dfe[1] = DfeW'(tbc_dfe(t, 2));
      w_exp.entry.fac[t].winv_m = IsqW'(tbc_winv(t, 0));
      w_exp.entry.fac[t].winv_e = IsqExpW'(tbc_winv(t, 1));
    end
    for (int k = 0; k < MaxLayers; k++) begin
      w_exp.entry.pivot[k] = PivotW'(tbc_pivot(k, 0));
      w_exp.entry.erase[k] = tbc_pivot(k, 1) != 0;
    end
    f_exp.jseq  = h.job.jseq;
    f_exp.count = 3'(tbc_pivot(0, 2));
    f_exp.least = PivotW'(tbc_pivot(0, 3));
  endfunction

  // ---------------------------------------------------------------------------
  // Channel classes
  // ---------------------------------------------------------------------------

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom_range(32'(hi - lo)));
  endfunction

  function automatic int rand_sample(int amp);
    int value;
    value = rand_range(-amp, amp);
    if (value > 32767) value = 32767;
    if (value < -32768) value = -32768;
    return value;
  endfunction

  // Draw one channel: random, duplicated column, zero column, correlated,
  // layers 40 dB apart, tiny, or full scale
  task automatic draw_channel(input int nt, input int nr, input int cls,
                              output int h_re[MaxAnt][MaxLayers],
                              output int h_im[MaxAnt][MaxLayers]);
    int amp;
    int pick;
    amp  = 1 << rand_range(4, 15);
    pick = rand_range(0, nt - 1);
    for (int r = 0; r < MaxAnt; r++) begin
      for (int l = 0; l < MaxLayers; l++) begin
        h_re[r][l] = (r < nr && l < nt) ? rand_sample(amp) : 0;
        h_im[r][l] = (r < nr && l < nt) ? rand_sample(amp) : 0;
      end
    end
    for (int r = 0; r < nr; r++) begin
      unique case (cls)
        1: begin
          h_re[r][nt-1] = h_re[r][0];
          h_im[r][nt-1] = h_im[r][0];
        end
        2: begin
          h_re[r][pick] = 0;
          h_im[r][pick] = 0;
        end
        3: begin
          h_re[r][nt-1] = rand_sample(32767 - amp) / 2 + h_re[r][0] / 2;
          h_im[r][nt-1] = h_im[r][0] + rand_sample(amp / 64);
          h_re[r][nt-1] = h_re[r][0] + rand_sample(amp / 64);
        end
        4: begin
          h_re[r][pick] = h_re[r][pick] / 100;
          h_im[r][pick] = h_im[r][pick] / 100;
        end
        5: begin
          for (int l = 0; l < nt; l++) begin
            h_re[r][l] = rand_sample(2);
            h_im[r][l] = rand_sample(2);
          end
        end
        6: begin
          for (int l = 0; l < nt; l++) begin
            h_re[r][l] = ($urandom_range(1) != 0) ? 32767 : -32768;
            h_im[r][l] = ($urandom_range(1) != 0) ? 32767 : -32768;
          end
        end
        7: begin
          h_re[r][0] = ($urandom_range(1) != 0) ? 32767 : -32767;
          h_im[r][0] = ($urandom_range(1) != 0) ? 32767 : -32767;
          h_re[r][nt-1] = -h_re[r][0];
          h_im[r][nt-1] = -h_im[r][0];
        end
        default: ;
      endcase
    end
    for (int r = 0; r < MaxAnt; r++) begin
      for (int l = 0; l < MaxLayers; l++) begin
        if (h_re[r][l] > 32767) h_re[r][l] = 32767;
        if (h_re[r][l] < -32768) h_re[r][l] = -32768;
        if (h_im[r][l] > 32767) h_im[r][l] = 32767;
        if (h_im[r][l] < -32768) h_im[r][l] = -32768;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------

  logic half_next;
  int   jseq_next;

  // Draw the header of one group and queue its expected constants
  function automatic vol_grp_hdr_t make_header(input int nt, input int nr, input vol_mode_e mode,
                                               input vol_mod_e modulation, input int n_est,
                                               input int cls_fixed);
    vol_grp_hdr_t   h;
    vol_chb_const_t c_exp;

    h = '0;
    h.job.jseq = JobSeqW'(jseq_next);
    h.job.nt = 3'(nt);
    h.job.nr = 3'(nr);
    h.job.modulation = modulation;
    h.job.mode = mode;
    h.job.llr_scale = LlrScaleW'(rand_range(1, 255));
    h.half = half_next;
    h.n_est = EstIdxW'(n_est);
    h.n0_m = N0MantW'(rand_range(16384, 65535));
    // Draw the noise exponent over the range that the noise-floor minimum allows, and take
    // the least one for opposite full-scale columns, which gives the largest Gram entries
    h.n0_e = (cls_fixed == 7) ? N0ExpW'(5) : N0ExpW'(rand_range(5, 16));
    h.exp_ch = ExpW'($urandom);
    for (int s = 0; s < MaxSym; s++) h.exp_sym[s] = ExpW'($urandom);
    h.pivot_floor = ($urandom_range(3) == 0) ? '0 : PivotFloorW'($urandom_range(2048));
    h.poisoned = ($urandom_range(15) == 0);
    half_next = ~half_next;
    jseq_next++;

    // Constants of the group
    tbc_group(int'(h.n0_m), int'($signed(h.n0_e)), int'(modulation), int'(h.job.llr_scale));
    c_exp.half = h.half;
    c_exp.gconst.n0_m = h.n0_m;
    c_exp.gconst.n0_e = h.n0_e;
    c_exp.gconst.mcq2 = Mcq2W'(tbc_const(0));
    c_exp.gconst.k_in = KinW'(tbc_const(1));
    c_exp.gconst.k_out = KoutW'(tbc_const(2));
    c_exp.gconst.exp_ch = h.exp_ch;
    c_exp.gconst.exp_sym = h.exp_sym;
    exp_const_q.push_back(c_exp);
    return h;
  endfunction

  // Drive a header at the falling edge, to be taken at a later rising edge
  task automatic send_header(input vol_grp_hdr_t h);
    @(negedge clk);
    hdr = h;
    hdr_valid = 1'b1;
    while (!hdr_ready) @(negedge clk);
    hdr_taken_cycle.push_back(cycle);
    @(negedge clk);
    hdr_valid = 1'b0;
  endtask

  // Send the estimates of one group and queue their expected results
  task automatic send_estimates(input vol_grp_hdr_t h, input int cls_fixed, input int gap_pct);
    vol_gram_t g_exp;
    vol_chb_wr_t w_exp;
    floor_t f_exp;
    vol_est_raw_t raw;
    int nt;
    int nr;
    int n_est;
    int h_re[MaxAnt][MaxLayers];
    int h_im[MaxAnt][MaxLayers];

    nt = int'(h.job.nt);
    nr = int'(h.job.nr);
    n_est = int'(h.n_est);
    tbc_group(int'(h.n0_m), int'($signed(h.n0_e)), int'(h.job.modulation), int'(h.job.llr_scale));
    for (int index = 0; index < n_est; index++) begin
      int cls;
      cls = (cls_fixed >= 0) ? cls_fixed : rand_range(0, NumClasses - 1);
      draw_channel(nt, nr, cls, h_re, h_im);
      raw = '0;
      for (int r = 0; r < MaxAnt; r++) begin
        for (int l = 0; l < MaxLayers; l++) begin
          raw.h[r][l][0] = SampleW'(h_re[r][l]);
          raw.h[r][l][1] = SampleW'(h_im[r][l]);
          tbc_h(r, l, h_re[r][l], h_im[r][l]);
        end
      end
      void'(tbc_estimate(nt, nr, int'(h.job.mode), int'(h.job.modulation), int'(h.pivot_floor)));
      expect_estimate(h, index, index == n_est - 1, g_exp, w_exp, f_exp);
      exp_gram_q.push_back(g_exp);
      exp_wr_q.push_back(w_exp);
      exp_floor_q.push_back(f_exp);
      exp_hdr_q.push_back(h);
      raw.half = h.half;
      raw.est  = EstIdxW'(index);
      raw.last = (index == n_est - 1);
      while ($urandom_range(99) < gap_pct) @(negedge clk);
      est = raw;
      est_valid = 1'b1;
      while (!est_ready) @(negedge clk);
      if (first_est_cycle < 0) first_est_cycle = cycle;
      if (index == n_est - 1) last_est_cycle.push_back(cycle);
      @(negedge clk);
      est_valid = 1'b0;
    end
  endtask

  // Send one group, its header ahead of its estimates
  task automatic run_group(input int nt, input int nr, input vol_mode_e mode,
                           input vol_mod_e modulation, input int n_est, input int cls_fixed,
                           input int gap_pct);
    vol_grp_hdr_t h;
    h = make_header(nt, nr, mode, modulation, n_est, cls_fixed);
    send_header(h);
    send_estimates(h, cls_fixed, gap_pct);
  endtask

  task automatic wait_drained();
    int guard;
    guard = 0;
    while ((exp_wr_q.size() != 0 || exp_const_q.size() != 0) && guard < 100000) begin
      @(posedge clk);
      guard++;
    end
    repeat (20) @(posedge clk);
    if (exp_wr_q.size() != 0) begin
      $display("tb_chol: error: %0d entries never arrived", exp_wr_q.size());
      failed += exp_wr_q.size();
      exp_wr_q.delete();
      exp_gram_q.delete();
      exp_floor_q.delete();
      exp_hdr_q.delete();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checkers
  // ---------------------------------------------------------------------------

  // Randomize the downstream ready signals
  always @(posedge clk) begin
    cycle <= cycle + 1;
    wr_ready <= !ready_hold && ($urandom_range(99) < ready_pct);
    const_ready <= ($urandom_range(99) < ready_pct);
  end

  function automatic void report_entry(vol_chb_wr_t got, vol_chb_wr_t want);
    if (got.entry.hs !== want.entry.hs) $display("  hs differs");
    for (int t = 0; t < MaxOrders; t++) begin
      for (int row = 0; row < MaxLayers; row++) begin
        if (got.entry.fac[t].l_diag[row] !== want.entry.fac[t].l_diag[row])
          $display(
              "  ord %0d l_diag[%0d] %0d want %0d",
              t,
              row,
              $signed(
                  got.entry.fac[t].l_diag[row]
              ),
              $signed(
                  want.entry.fac[t].l_diag[row]
              )
          );
        if (got.entry.fac[t].inv_m[row] !== want.entry.fac[t].inv_m[row] ||
            got.entry.fac[t].inv_e[row] !== want.entry.fac[t].inv_e[row])
          $display(
              "  ord %0d inv[%0d] %0d/%0d want %0d/%0d",
              t,
              row,
              got.entry.fac[t].inv_m[row],
              $signed(
                  got.entry.fac[t].inv_e[row]
              ),
              want.entry.fac[t].inv_m[row],
              $signed(
                  want.entry.fac[t].inv_e[row]
              )
          );
      end
      for (int index = 0; index < 6; index++) begin
        if (got.entry.fac[t].l_off[index] !== want.entry.fac[t].l_off[index])
          $display(
              "  ord %0d l_off[%0d] %0d,%0d want %0d,%0d",
              t,
              index,
              $signed(
                  got.entry.fac[t].l_off[index][0]
              ),
              $signed(
                  got.entry.fac[t].l_off[index][1]
              ),
              $signed(
                  want.entry.fac[t].l_off[index][0]
              ),
              $signed(
                  want.entry.fac[t].l_off[index][1]
              )
          );
      end
      if (got.entry.fac[t].winv_m !== want.entry.fac[t].winv_m || got.entry.fac[t].winv_e !== want.entry.fac[t].winv_e)
        $display(
            "  ord %0d winv %0d/%0d want %0d/%0d",
            t,
            got.entry.fac[t].winv_m,
            $signed(
                got.entry.fac[t].winv_e
            ),
            want.entry.fac[t].winv_m,
            $signed(
                want.entry.fac[t].winv_e
            )
        );
      if (got.entry.fac[t].kappa !== want.entry.fac[t].kappa || got.entry.fac[t].dfe !== want.entry.fac[t].dfe)
        $display(
            "  ord %0d kappa %0d dfe %0d,%0d want %0d dfe %0d,%0d",
            t,
            got.entry.fac[t].kappa,
            $signed(
                got.entry.fac[t].dfe[0]
            ),
            $signed(
                got.entry.fac[t].dfe[1]
            ),
            want.entry.fac[t].kappa,
            $signed(
                want.entry.fac[t].dfe[0]
            ),
            $signed(
                want.entry.fac[t].dfe[1]
            )
        );
    end
    if (got.entry.pivot !== want.entry.pivot || got.entry.erase !== want.entry.erase)
      $display(
          "  pivots %h erase %b want %h erase %b",
          got.entry.pivot,
          got.entry.erase,
          want.entry.pivot,
          want.entry.erase
      );
    if (got.half !== want.half || got.est !== want.est || got.last !== want.last ||
        got.entry.poisoned !== want.entry.poisoned)
      $display(
          "  routing %0d/%0d/%0d want %0d/%0d/%0d",
          got.half,
          got.est,
          got.last,
          want.half,
          want.est,
          want.last
      );
  endfunction

  // Write one estimate's Gram matrix and factors for the NumPy check
  function automatic void dump_entry(vol_gram_t g, vol_chb_wr_t w, vol_grp_hdr_t h);
    // Copy each field into a sized signed variable before printing it
    logic signed [GW-1:0] gval;
    logic signed [LW-1:0] lval;
    logic signed [IsqExpW-1:0] eval;
    if (dump_fd == 0) return;
    $fwrite(dump_fd, "%0d %0d", h.job.nt, int'(h.job.mode));
    for (int k = 0; k < MaxLayers; k++) begin
      gval = g.g_diag[k];
      $fwrite(dump_fd, " %0d", gval);
    end
    for (int index = 0; index < 6; index++) begin
      for (int part = 0; part < 2; part++) begin
        gval = g.g_off[index][part];
        $fwrite(dump_fd, " %0d", gval);
      end
    end
    for (int t = 0; t < MaxOrders; t++) begin
      for (int row = 0; row < MaxLayers; row++) begin
        lval = w.entry.fac[t].l_diag[row];
        $fwrite(dump_fd, " %0d", lval);
      end
      for (int index = 0; index < 6; index++) begin
        for (int part = 0; part < 2; part++) begin
          lval = w.entry.fac[t].l_off[index][part];
          $fwrite(dump_fd, " %0d", lval);
        end
      end
      for (int row = 0; row < MaxLayers; row++) begin
        eval = w.entry.fac[t].inv_e[row];
        $fwrite(dump_fd, " %0d %0d", w.entry.fac[t].inv_m[row], eval);
      end
    end
    $fwrite(dump_fd, "\n");
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // Gram records of vol_gram
      if (gram_valid && gram_ready) begin
        vol_gram_t want;
        dut_gram_q.push_back(gram);
        if (exp_gram_q.size() == 0) begin
          $display("tb_chol: error: unexpected Gram record");
          failed++;
        end else begin
          want = exp_gram_q.pop_front();
          if (gram !== want) begin
            $display("tb_chol: error: Gram record of estimate %0d differs", gram.est);
            if (gram.hs !== want.hs) $display("  hs differs");
            for (int k = 0; k < MaxLayers; k++)
            if (gram.g_diag[k] !== want.g_diag[k])
              $display(
                  "  g_diag[%0d] %0d want %0d", k, $signed(gram.g_diag[k]), $signed(want.g_diag[k])
              );
            for (int index = 0; index < 6; index++)
            if (gram.g_off[index] !== want.g_off[index])
              $display(
                  "  g_off[%0d] %0d,%0d want %0d,%0d",
                  index,
                  $signed(
                      gram.g_off[index][0]
                  ),
                  $signed(
                      gram.g_off[index][1]
                  ),
                  $signed(
                      want.g_off[index][0]
                  ),
                  $signed(
                      want.g_off[index][1]
                  )
              );
            failed++;
          end
        end
      end

      // Group constants
      if (const_valid && const_ready) begin
        vol_chb_const_t want;
        if (exp_const_q.size() == 0) begin
          $display("tb_chol: error: unexpected constants");
          failed++;
        end else begin
          want = exp_const_q.pop_front();
          if (gconst !== want) begin
            $display("tb_chol: error: constants differ: mcq2 %0d/%0d k_in %0d/%0d k_out %0d/%0d",
                     gconst.gconst.mcq2, want.gconst.mcq2, gconst.gconst.k_in, want.gconst.k_in,
                     gconst.gconst.k_out, want.gconst.k_out);
            failed++;
          end else begin
            passed++;
          end
        end
      end

      // Entries
      if (wr_valid && wr_ready) begin
        vol_chb_wr_t want;
        vol_gram_t   g_dut;
        wr_count <= wr_count + 1;
        if (first_wr_cycle < 0) first_wr_cycle <= cycle;
        last_wr_cycle <= cycle;
        g_dut = (dut_gram_q.size() != 0) ? dut_gram_q.pop_front() : '0;
        if (exp_wr_q.size() == 0) begin
          $display("tb_chol: error: unexpected entry");
          failed++;
        end else begin
          want = exp_wr_q.pop_front();
          if (wr !== want) begin
            $display("tb_chol: error: entry %0d of half %0d differs", want.est, want.half);
            report_entry(wr, want);
            failed++;
          end else begin
            passed++;
          end
          dump_entry(g_dut, wr, exp_hdr_q.pop_front());
        end
      end

      // Monitor reports
      if (floor_valid) begin
        floor_t want;
        if (exp_floor_q.size() == 0) begin
          $display("tb_chol: error: unexpected pivot report");
          failed++;
        end else begin
          want = exp_floor_q.pop_front();
          if (floor_jseq !== want.jseq || floor_count !== want.count || pivot_min !== want.least) begin
            $display("tb_chol: error: pivot report %0d/%0d/%h want %0d/%0d/%h", floor_jseq,
                     floor_count, pivot_min, want.jseq, want.count, want.least);
            failed++;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic measure_rate(input int nt, input vol_mode_e mode, input int budget);
    longint span;
    ready_pct = 100;
    first_wr_cycle = -1;
    first_est_cycle = -1;
    run_group(nt, 4, mode, Mod256Qam, GroupSc, 0, 0);
    wait_drained();
    span = last_wr_cycle - first_wr_cycle;
    $display(
        "tb_chol: rate NT %0d: 48 entries in %0d cycles after a latency of %0d (budget %0d per estimate)",
        nt, span + longint'(budget), first_wr_cycle - first_est_cycle, budget);
    if (span > longint'((int'(GroupSc) - 1) * budget)) begin
      $display("tb_chol: error: NT %0d entries %0d cycles apart, more than %0d per estimate", nt,
               span, budget);
      failed++;
    end else begin
      passed++;
    end
  endtask

  // Send groups back to back with every header offered as soon as the unit takes it, as
  // ingest does, and check that no group switch costs an estimate slot
  task automatic measure_switch(input int nt, input vol_mode_e mode, input int n_est,
                                input int count, input int budget);
    vol_grp_hdr_t headers[$];
    longint span;
    longint limit;
    ready_pct = 100;
    first_wr_cycle = -1;
    first_est_cycle = -1;
    hdr_taken_cycle.delete();
    last_est_cycle.delete();
    for (int group = 0; group < count; group++) begin
      headers.push_back(make_header(nt, 4, mode, Mod256Qam, n_est, -1));
    end
    fork
      foreach (headers[group]) send_header(headers[group]);
      foreach (headers[group]) send_estimates(headers[group], -1, 0);
    join
    wait_drained();
    span  = last_wr_cycle - first_wr_cycle;
    limit = longint'((count * n_est - 1) * budget);
    $display(
        "tb_chol: group switches NT %0d: %0d groups of %0d entries in %0d cycles (budget %0d per estimate)",
        nt, count, n_est, span + longint'(budget), budget);
    if (span > limit) begin
      $display("tb_chol: error: NT %0d entries of %0d groups span %0d cycles, more than %0d", nt,
               count, span, limit);
      failed++;
    end else begin
      passed++;
    end

    // Take each header while the group before it still takes estimates, because ingest sends
    // it that early and its estimates follow within the whitening latency
    for (int group = 1; group < count; group++) begin
      if (hdr_taken_cycle[group] >= last_est_cycle[group-1]) begin
        $display(
            "tb_chol: error: NT %0d header %0d taken at cycle %0d, after the last estimate of the group before it at %0d",
            nt, group, hdr_taken_cycle[group], last_est_cycle[group-1]);
        failed++;
      end else begin
        passed++;
      end
    end
  endtask

  // Track the most places of the entry store in use at once
  always @(posedge clk) begin
    if (rst_n) begin
      int in_use;
      in_use = int'(u_chol.in_seq - u_chol.head_seq_q);
      if (in_use > places_peak) places_peak = in_use;
    end
  end

  // Hold the entry write ready low for a number of cycles, once a number of
  // entries have been written
  task automatic hold_ready_at(input int entries, input int cycles);
    while (wr_count < entries) @(posedge clk);
    $display("tb_chol: write ready held low for %0d cycles after entry %0d", cycles, entries);
    ready_hold = 1'b1;
    repeat (cycles) @(posedge clk);
    ready_hold = 1'b0;
  endtask

  // Fill the output queue in the middle of a group, so that the ring waits to retire
  task automatic run_held_group(input int nt, input vol_mode_e mode, input vol_mod_e modulation,
                                input int hold_cycles);
    int failed_before;
    failed_before = failed;
    ready_pct = 100;
    fork
      run_group(nt, 4, mode, modulation, GroupSc, -1, 0);
      hold_ready_at(wr_count + 8, hold_cycles);
    join
    wait_drained();
    $display("tb_chol: NT %0d mode %0d with the queue full: %0d failed", nt, int'(mode),
             failed - failed_before);
  endtask

  // Send NT 4 estimates and then NT 1 and NT 2 estimates without a gap, and
  // hold the write ready low when the last NT 4 entry is at the head
  task automatic run_mixed_groups(input int hold_cycles, input int pct);
    vol_grp_hdr_t headers[$];
    int failed_before;
    failed_before = failed;
    ready_pct = pct;
    places_peak = 0;
    headers.push_back(make_header(4, 4, ModeTrellis, Mod16Qam, 12, -1));
    headers.push_back(make_header(1, 4, ModeTrellis, Mod16Qam, GroupSc, -1));
    headers.push_back(make_header(2, 4, ModeTrellis, Mod16Qam, GroupSc, -1));
    headers.push_back(make_header(4, 4, ModeTrellis, Mod16Qam, 12, -1));
    headers.push_back(make_header(2, 4, ModeExact, Mod64Qam, GroupSc, -1));
    headers.push_back(make_header(1, 4, ModeExact, Mod64Qam, GroupSc, -1));
    fork
      foreach (headers[group]) send_header(headers[group]);
      foreach (headers[group]) send_estimates(headers[group], -1, 0);
      hold_ready_at(wr_count + 11, hold_cycles);
    join
    wait_drained();
    $display("tb_chol: NT 4 then NT 1 and 2, ready %0d%%: %0d failed, at most %0d places in use",
             pct, failed - failed_before, places_peak);
  endtask

  initial begin
    string dump_name;
    int groups;
    int seed;
    vol_mode_e modes[3];

    passed = 0;
    failed = 0;
    cycle = 0;
    ready_pct = 100;
    ready_hold = 1'b0;
    places_peak = 0;
    half_next = 1'b0;
    jseq_next = 0;
    wr_count = 0;
    hdr_valid = 1'b0;
    est_valid = 1'b0;
    hdr = '0;
    est = '0;
    dump_fd = 0;
    if ($value$plusargs("dump=%s", dump_name)) dump_fd = $fopen(dump_name, "w");
    if (!$value$plusargs("groups=%d", groups)) groups = 40;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    modes = '{ModeExact, ModeTrellis, ModeLinear};

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Every mode, NT and channel class
    $display("tb_chol: directed groups");
    for (int nt = 1; nt <= 4; nt++) begin
      foreach (modes[index]) begin
        if (modes[index] == ModeExact && nt > 2) continue;
        for (int cls = 0; cls < NumClasses; cls++) begin
          ready_pct = 100;
          run_group(nt, rand_range(nt < 2 ? 2 : nt, 4), modes[index], vol_mod_e'($urandom_range(3)),
                    4, cls, 0);
        end
        wait_drained();
        $display("tb_chol: NT %0d mode %0d done, %0d passed, %0d failed", nt, int'(modes[index]),
                 passed, failed);
      end
    end

    // Sustained rate
    measure_rate(2, ModeExact, 4);
    measure_rate(3, ModeTrellis, 12);
    measure_rate(4, ModeTrellis, 12);

    // Random groups with gaps and backpressure
    $display("tb_chol: %0d random groups", groups);
    for (int group = 0; group < groups; group++) begin
      int nt;
      vol_mode_e mode;
      nt = rand_range(1, 4);
      mode = (nt <= 2) ? modes[$urandom_range(2)] : modes[1+$urandom_range(1)];
      ready_pct = rand_range(30, 100);
      run_group(nt, rand_range(nt < 2 ? 2 : nt, 4), mode, vol_mod_e'($urandom_range(3)), rand_range(
                1, GroupSc), -1, rand_range(0, 50));
      if (group % 10 == 9) begin
        wait_drained();
        $display("tb_chol: %0d random groups done, %0d passed, %0d failed", group + 1, passed,
                 failed);
      end
    end
    wait_drained();

    // Group switches at the estimate rate
    measure_switch(2, ModeExact, 12, 4, 4);
    measure_switch(1, ModeExact, 12, 4, 4);
    measure_switch(3, ModeTrellis, 12, 3, 12);
    measure_switch(4, ModeTrellis, 12, 3, 12);

    // Close the dump first, because the factor check covers the groups above
    if (dump_fd != 0) $fclose(dump_fd);
    dump_fd = 0;

    // Output queue full and estimates of mixed sizes
    $display("tb_chol: write ready held low");
    run_held_group(2, ModeTrellis, Mod64Qam, 300);
    run_held_group(2, ModeExact, Mod64Qam, 300);
    run_held_group(4, ModeTrellis, Mod16Qam, 300);
    run_mixed_groups(200, 100);
    run_mixed_groups(60, 70);

    $display("tb_chol: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_chol: FAILED");
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $display("tb_chol: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_chol: timeout");
  end

endmodule
