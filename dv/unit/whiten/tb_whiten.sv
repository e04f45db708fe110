// Noise whitening unit testbench

module tb_whiten;
  import vol_pkg::*;

  localparam int unsigned Timeout = 2000;
  localparam int unsigned SampleSlot = 4;
  localparam longint N0FloorDefault = 64'h040000;

  // ---------------------------------------------------------------------------
  // Clock and bookkeeping
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  int fails;
  int passed;
  int failed;
  int out_pct;

  function automatic bit chance(int pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  function automatic void fail(string msg);
    $display("[%0d] FAIL: %s", cycle, msg);
    fails++;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference arithmetic, written from the fixed-point rules
  // ---------------------------------------------------------------------------

  function automatic longint asr(longint x, int k);
    return x >>> k;
  endfunction

  function automatic longint rnd(longint x, int k);
    if (k <= 0) return x <<< (-k);
    if (k >= 63) return 0;
    return (x + (longint'(1) <<< (k - 1))) >>> k;
  endfunction

  function automatic longint sat(longint x, int w);
    longint hi;
    hi = (longint'(1) <<< (w - 1)) - 1;
    if (x > hi) return hi;
    if (x < -hi - 1) return -hi - 1;
    return x;
  endfunction

  function automatic int msb(longint x);
    int position;
    position = -1;
    while (x != 0) begin
      x = x >> 1;
      position++;
    end
    return position;
  endfunction

  function automatic int floor_half(int x);
    return (x >= 0) ? x / 2 : -((-x + 1) / 2);
  endfunction

  // T[i] = round(2^16 sqrt(128 / i)), found exactly as n with (2n-1)^2 i <= 2^41 < (2n+1)^2 i
  function automatic longint table_entry(int i);
    longint n;
    longint target;
    target = longint'(1) <<< 41;
    n = longint'($sqrt(real'(longint'(1) <<< 39) / real'(i)));
    while ((2 * n + 1) * (2 * n + 1) * i <= target) n++;
    while (n > 0 && (2 * n - 1) * (2 * n - 1) * i > target) n--;
    return n;
  endfunction

  function automatic void tofloat(longint x, int f, output longint mant, output int k);
    int s;
    if (x == 0) begin
      mant = 0;
      k = 0;
      return;
    end
    k = floor_half(msb(x) - f);
    s = 14 - f - 2 * k;
    mant = (s >= 0) ? (x <<< s) : (x >>> (-s));
  endfunction

  function automatic void isq(longint x, int f, output longint y, output int k);
    longint mant;
    longint i;
    longint t0;
    longint t1;
    tofloat(x, f, mant, k);
    if (mant == 0) begin
      y = 0;
      return;
    end
    i  = mant >>> 7;
    t0 = table_entry(int'(i));
    t1 = table_entry(int'(i) + 1);
    y  = t0 + asr((t1 - t0) * (mant & 127), 7);
  endfunction

  // One group of the whitening, as the testbench sees it
  typedef struct {
    int nr;
    longint diag[4];
    longint off_i[6];
    longint off_q[6];
    int exp_ch;
    int exp_cov;
    longint n0_floor;
    longint delta;
    longint m;
    int e;
    bit clamp;
    longint w_i[10];
    longint w_q[10];
    bit floored;
  } group_t;

  function automatic int off_index(int r, int s);
    return (r * (7 - r)) / 2 + s - r - 1;
  endfunction

  // Noise level and clamp
  function automatic void ref_noise(ref group_t g);
    longint rcp[5] = '{0, 0, 32768, 21845, 16384};
    longint t;
    longint p;
    longint m_n;
    longint m_f;
    int e_n;
    int e_f;
    t = 0;
    for (int r = 0; r < g.nr; r++) t += g.diag[r];
    p = t * rcp[g.nr];
    tofloat(p, 16 + 2 * g.exp_ch - g.exp_cov, m_n, e_n);
    tofloat(g.n0_floor, 8, m_f, e_f);
    if (p == 0 || e_n < e_f || (e_n == e_f && m_n < m_f)) begin
      g.m = m_f;
      g.e = e_f;
      g.clamp = 1;
    end else begin
      g.m = m_n;
      g.e = e_n;
      g.clamp = 0;
    end
  endfunction

  // Whitening matrix and floored flag
  function automatic void ref_whiten(ref group_t g);
    longint rcp[5] = '{0, 0, 32768, 21845, 16384};
    longint ym;
    longint rm;
    longint yd;
    longint cd;
    longint floor_value;
    longint a;
    longint sum;
    longint d;
    longint re;
    longint im;
    longint rho_i[4][4];
    longint rho_q[4][4];
    longint a_i[4][4];
    longint a_q[4][4];
    longint l_i[4][4];
    longint l_q[4][4];
    longint v_i[4][4];
    longint v_q[4][4];
    longint y[4];
    int yk[4];
    int km;
    int kd;
    int k;
    int n;
    n = g.nr;
    isq(g.m, 14, ym, km);
    rm = rnd(ym * ym, 16);
    k  = 2 + 2 * g.exp_ch + 2 * g.e - g.exp_cov;
    for (int r = 0; r < n; r++) begin
      rho_i[r][r] = sat(rnd(g.diag[r] * rm, k), 18);
      rho_q[r][r] = 0;
      for (int s = r + 1; s < n; s++) begin
        rho_i[r][s] = sat(rnd(g.off_i[off_index(r, s)] * rm, k), 18);
        rho_q[r][s] = sat(rnd(g.off_q[off_index(r, s)] * rm, k), 18);
      end
    end
    if (g.clamp) begin
      sum = 0;
      for (int r = 0; r < n; r++) sum += rho_i[r][r];
      a = 16384 - rnd(sum * rcp[n], 16);
      for (int r = 0; r < n; r++) rho_i[r][r] = sat(rho_i[r][r] + ((a > 0) ? a : 0), 18);
    end

    // Load the diagonal. A lower entry is the conjugate of the record's R(j,i).
    floor_value = rnd(g.delta, 2);
    for (int i = 0; i < n; i++) begin
      a_i[i][i] = rho_i[i][i] + floor_value;
      a_q[i][i] = 0;
      for (int j = 0; j < i; j++) begin
        a_i[i][j] = rho_i[j][i];
        a_q[i][j] = -rho_q[j][i];
      end
    end

    // Factor from the first antenna on
    g.floored = 0;
    for (int j = 0; j < n; j++) begin
      d = a_i[j][j];
      for (int kk = 0; kk < j; kk++)
      d -= rnd(l_i[j][kk] * l_i[j][kk] + l_q[j][kk] * l_q[j][kk], 14);
      if (d < floor_value) begin
        d = floor_value;
        g.floored = 1;
      end
      isq(d, 14, y[j], yk[j]);
      for (int i = j + 1; i < n; i++) begin
        re = a_i[i][j];
        im = a_q[i][j];
        for (int kk = 0; kk < j; kk++) begin
          re -= rnd(l_i[i][kk] * l_i[j][kk] + l_q[i][kk] * l_q[j][kk], 14);
          im -= rnd(l_q[i][kk] * l_i[j][kk] - l_i[i][kk] * l_q[j][kk], 14);
        end
        l_i[i][j] = sat(rnd(re * y[j], 16 + yk[j]), 26);
        l_q[i][j] = sat(rnd(im * y[j], 16 + yk[j]), 26);
      end
    end

    // Invert the factor
    for (int j = 0; j < n; j++) begin
      v_i[j][j] = rnd(y[j], 2 + yk[j]);
      v_q[j][j] = 0;
    end
    for (int j = 0; j < n; j++) begin
      for (int i = j + 1; i < n; i++) begin
        re = 0;
        im = 0;
        for (int kk = j; kk < i; kk++) begin
          re += rnd(l_i[i][kk] * v_i[kk][j] - l_q[i][kk] * v_q[kk][j], 14);
          im += rnd(l_i[i][kk] * v_q[kk][j] + l_q[i][kk] * v_i[kk][j], 14);
        end
        v_i[i][j] = sat(rnd(-re * y[i], 16 + yk[i]), 30);
        v_q[i][j] = sat(rnd(-im * y[i], 16 + yk[i]), 30);
      end
    end

    // Scale by sqrt(1 + delta)
    isq(65536 + g.delta, 16, yd, kd);
    cd = rnd((65536 + g.delta) * yd, 16 + kd);
    for (int e = 0; e < 10; e++) begin
      g.w_i[e] = 0;
      g.w_q[e] = 0;
    end
    for (int r = 0; r < n; r++) begin
      for (int s = 0; s <= r; s++) begin
        g.w_i[r*(r+1)/2+s] = sat(rnd(v_i[r][s] * cd, 16), 30);
        g.w_q[r*(r+1)/2+s] = sat(rnd(v_q[r][s] * cd, 16), 30);
      end
    end
  endfunction

  // Whitened vector: out(r) = sat(rnd(sum_{s<=r} W(r,s) x(s), 14), 24)
  function automatic void ref_apply(input vol_whiten_t w, input longint x_i[4],
                                    input longint x_q[4], output longint o_i[4],
                                    output longint o_q[4]);
    for (int r = 0; r < 4; r++) begin
      longint re;
      longint im;
      re = 0;
      im = 0;
      for (int s = 0; s <= r; s++) begin
        longint c_i;
        longint c_q;
        c_i = longint'($signed(w[r*(r+1)/2+s][0]));
        c_q = longint'($signed(w[r*(r+1)/2+s][1]));
        re += c_i * x_i[s] - c_q * x_q[s];
        im += c_i * x_q[s] + c_q * x_i[s];
      end
      o_i[r] = sat(rnd(re, 14), 24);
      o_q[r] = sat(rnd(im, 14), 24);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Devices under test
  // ---------------------------------------------------------------------------

  logic start_valid;
  logic start_ready;
  logic [MaxAnt-1:0][CovDiagW-1:0] cov_diag;
  logic [5:0][1:0][SampleW-1:0] cov_off;
  logic [ExpW-1:0] exp_ch;
  logic [ExpW-1:0] exp_cov;
  logic [2:0] nr;
  logic [N0MantW-1:0] n0_m;
  logic signed [N0ExpW-1:0] n0_e;
  logic clamp;
  logic [DeltaW-1:0] delta;
  logic done_valid;
  logic done_ready;
  vol_whiten_t w_dut;
  logic floored;

  vol_ingest_whiten u_whiten (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .start_valid_i(start_valid),
      .start_ready_o(start_ready),
      .cov_diag_i   (cov_diag),
      .cov_off_i    (cov_off),
      .exp_ch_i     (exp_ch),
      .exp_cov_i    (exp_cov),
      .nr_i         (nr),
      .n0_m_i       (n0_m),
      .n0_e_i       (n0_e),
      .clamp_i      (clamp),
      .delta_i      (delta),
      .done_valid_o (done_valid),
      .done_ready_i (done_ready),
      .w_o          (w_dut),
      .floored_o    (floored)
  );

  // Channel variant: four columns, two entries per cycle
  typedef logic [MaxAnt-1:0][MaxLayers-1:0][1:0][SampleW-1:0] h_in_t;
  typedef logic [MaxAnt-1:0][MaxLayers-1:0][1:0][WhitenW-1:0] h_out_t;
  typedef logic [MaxAnt-1:0][0:0][1:0][SampleW-1:0] y_in_t;
  typedef logic [MaxAnt-1:0][0:0][1:0][WhitenW-1:0] y_out_t;

  logic h_in_valid;
  logic h_in_ready;
  vol_whiten_t h_coef;
  h_in_t h_in;
  logic [2:0] h_cols;
  logic [15:0] h_tag_in;
  logic h_out_valid;
  logic h_out_ready;
  h_out_t h_out;
  logic [15:0] h_tag_out;

  vol_ingest_apply #(
      .Cols (MaxLayers),
      .Lanes(2),
      .tag_t(logic [15:0])
  ) u_apply_h (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (h_in_valid),
      .in_ready_o (h_in_ready),
      .coef_i     (h_coef),
      .x_i        (h_in),
      .cols_i     (h_cols),
      .tag_i      (h_tag_in),
      .out_valid_o(h_out_valid),
      .out_ready_i(h_out_ready),
      .x_o        (h_out),
      .tag_o      (h_tag_out)
  );

  // Sample variant: one column, one entry per cycle
  logic y_in_valid;
  logic y_in_ready;
  vol_whiten_t y_coef;
  y_in_t y_in;
  logic [15:0] y_tag_in;
  logic y_out_valid;
  logic y_out_ready;
  y_out_t y_out;
  logic [15:0] y_tag_out;

  vol_ingest_apply #(
      .Cols (1),
      .Lanes(1),
      .tag_t(logic [15:0])
  ) u_apply_y (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (y_in_valid),
      .in_ready_o (y_in_ready),
      .coef_i     (y_coef),
      .x_i        (y_in),
      .cols_i     (3'd1),
      .tag_i      (y_tag_in),
      .out_valid_o(y_out_valid),
      .out_ready_i(y_out_ready),
      .x_o        (y_out),
      .tag_o      (y_tag_out)
  );

  always @(posedge clk) begin
    h_out_ready <= chance(out_pct);
    y_out_ready <= chance(out_pct);
  end

  // ---------------------------------------------------------------------------
  // Group stimulus
  // ---------------------------------------------------------------------------

  typedef enum int {
    KindWhite,
    KindCorrelated,
    KindZero,
    KindHostile,
    KindFullScale
  } kind_e;

  function automatic group_t make_group(kind_e kind, int n);
    group_t g;
    longint b_i  [4][4];
    longint b_q  [4][4];
    longint r_i  [4][4];
    longint r_q  [4][4];
    longint peak;
    g.nr = n;
    g.exp_ch = $urandom_range(4, 0);
    g.exp_cov = $urandom_range(8, 0);
    g.n0_floor = N0FloorDefault;
    g.delta = chance(50) ? 64'h400 : longint'($urandom_range(65535, 16));
    for (int r = 0; r < 4; r++) g.diag[r] = 0;
    for (int o = 0; o < 6; o++) begin
      g.off_i[o] = 0;
      g.off_q[o] = 0;
    end
    unique case (kind)
      KindWhite: begin
        longint level;
        level = $urandom_range(65535, 2000);
        for (int r = 0; r < n; r++) g.diag[r] = level;
      end
      KindCorrelated: begin
        // R = B B^H scaled into 16 bits
        for (int r = 0; r < n; r++) begin
          for (int c = 0; c < n; c++) begin
            b_i[r][c] = longint'($urandom_range(200, 0)) - 100;
            b_q[r][c] = longint'($urandom_range(200, 0)) - 100;
          end
        end
        peak = 1;
        for (int r = 0; r < n; r++) begin
          for (int s = 0; s < n; s++) begin
            r_i[r][s] = 0;
            r_q[r][s] = 0;
            for (int c = 0; c < n; c++) begin
              r_i[r][s] += b_i[r][c] * b_i[s][c] + b_q[r][c] * b_q[s][c];
              r_q[r][s] += b_q[r][c] * b_i[s][c] - b_i[r][c] * b_q[s][c];
            end
          end
          if (r_i[r][r] > peak) peak = r_i[r][r];
        end
        for (int r = 0; r < n; r++) begin
          g.diag[r] = r_i[r][r] * 32767 / peak;
          for (int s = r + 1; s < n; s++) begin
            g.off_i[off_index(r, s)] = r_i[r][s] * 32767 / peak;
            g.off_q[off_index(r, s)] = r_q[r][s] * 32767 / peak;
          end
        end
      end
      KindZero: begin
      end
      KindHostile: begin
        for (int r = 0; r < n; r++) g.diag[r] = $urandom_range(65535, 0);
        for (int o = 0; o < 6; o++) begin
          g.off_i[o] = longint'($urandom_range(65535, 0)) - 32768;
          g.off_q[o] = longint'($urandom_range(65535, 0)) - 32768;
        end
      end
      default: begin
        for (int r = 0; r < n; r++) g.diag[r] = 65535;
        for (int o = 0; o < 6; o++) begin
          g.off_i[o] = chance(50) ? 32767 : -32768;
          g.off_q[o] = chance(50) ? 32767 : -32768;
        end
      end
    endcase
    ref_noise(g);
    ref_whiten(g);
    return g;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  int latency[5];

  // Run one group through the whitening unit and compare W and the flag
  task automatic run_group(ref group_t g, input bit white);
    int start_cycle;
    int waited;
    @(negedge clk);
    for (int r = 0; r < 4; r++) cov_diag[r] = CovDiagW'(g.diag[r]);
    for (int o = 0; o < 6; o++) begin
      cov_off[o][0] = SampleW'(g.off_i[o]);
      cov_off[o][1] = SampleW'(g.off_q[o]);
    end
    exp_ch = ExpW'(g.exp_ch);
    exp_cov = ExpW'(g.exp_cov);
    nr = 3'(g.nr);
    n0_m = N0MantW'(g.m);
    n0_e = N0ExpW'(g.e);
    clamp = g.clamp;
    delta = DeltaW'(g.delta);
    start_valid = 1'b1;
    while (!start_ready) @(negedge clk);
    @(posedge clk);
    start_cycle = cycle;
    @(negedge clk);
    start_valid = 1'b0;
    waited = 0;
    while (!done_valid && waited < Timeout) begin
      @(negedge clk);
      waited++;
    end
    if (!done_valid) begin
      fail("whitening never finished");
      return;
    end
    if (latency[g.nr] == 0) begin
      latency[g.nr] = int'(cycle) - start_cycle;
    end else if (latency[g.nr] != int'(cycle) - start_cycle) begin
      fail($sformatf(
           "latency %0d at NR %0d, earlier %0d", int'(cycle) - start_cycle, g.nr, latency[g.nr]));
    end
    for (int e = 0; e < 10; e++) begin
      longint got_i;
      longint got_q;
      got_i = longint'($signed(w_dut[e][0]));
      got_q = longint'($signed(w_dut[e][1]));
      if (got_i != g.w_i[e] || got_q != g.w_q[e]) begin
        fail($sformatf(
             "NR %0d W entry %0d is (%0d, %0d), expected (%0d, %0d)",
             g.nr,
             e,
             got_i,
             got_q,
             g.w_i[e],
             g.w_q[e]
             ));
      end
      if (white) begin
        longint ideal;
        ideal = (e == 0 || e == 2 || e == 5 || e == 9) && e < g.nr * (g.nr + 1) / 2 ? 16384 : 0;
        if (got_i - ideal > 1 || ideal - got_i > 1 || got_q > 1 || got_q < -1) begin
          fail($sformatf("white noise gives W entry %0d of (%0d, %0d)", e, got_i, got_q));
        end
      end
    end
    if (floored !== g.floored) begin
      fail($sformatf("floored flag %0b, expected %0b", floored, g.floored));
    end
    repeat ($urandom_range(3, 0)) @(negedge clk);
    done_ready = 1'b1;
    @(negedge clk);
    done_ready = 1'b0;
  endtask

  // Stream channel estimates and sample vectors through both variants with W
  typedef struct {
    logic [15:0] tag;
    longint o_i[4][4];
    longint o_q[4][4];
    int cols;
  } expect_t;

  expect_t h_expect[$];
  expect_t y_expect[$];
  int h_checked;
  int y_checked;

  always @(posedge clk) begin
    if (rst_n && h_out_valid && h_out_ready) begin
      if (h_expect.size() == 0) begin
        fail("channel output without input");
      end else begin
        expect_t x;
        x = h_expect.pop_front();
        if (h_tag_out !== x.tag) fail($sformatf("channel tag %0d, expected %0d", h_tag_out, x.tag));
        for (int l = 0; l < 4; l++) begin
          for (int r = 0; r < 4; r++) begin
            longint got_i;
            longint got_q;
            got_i = longint'($signed(h_out[r][l][0]));
            got_q = longint'($signed(h_out[r][l][1]));
            if (l >= x.cols) begin
              x.o_i[r][l] = 0;
              x.o_q[r][l] = 0;
            end
            if (got_i != x.o_i[r][l] || got_q != x.o_q[r][l]) begin
              fail($sformatf(
                   "hw(%0d,%0d) of item %0d is (%0d, %0d), expected (%0d, %0d)",
                   r,
                   l,
                   x.tag,
                   got_i,
                   got_q,
                   x.o_i[r][l],
                   x.o_q[r][l]
                   ));
            end
          end
        end
        h_checked++;
      end
    end
    if (rst_n && y_out_valid && y_out_ready) begin
      if (y_expect.size() == 0) begin
        fail("sample output without input");
      end else begin
        expect_t x;
        x = y_expect.pop_front();
        if (y_tag_out !== x.tag) fail($sformatf("sample tag %0d, expected %0d", y_tag_out, x.tag));
        for (int r = 0; r < 4; r++) begin
          longint got_i;
          longint got_q;
          got_i = longint'($signed(y_out[r][0][0]));
          got_q = longint'($signed(y_out[r][0][1]));
          if (got_i != x.o_i[r][0] || got_q != x.o_q[r][0]) begin
            fail($sformatf(
                 "yw(%0d) of item %0d is (%0d, %0d), expected (%0d, %0d)",
                 r,
                 x.tag,
                 got_i,
                 got_q,
                 x.o_i[r][0],
                 x.o_q[r][0]
                 ));
          end
        end
        y_checked++;
      end
    end
  end

  function automatic longint random_part(int kind);
    if (kind == 0) return longint'($urandom_range(65535, 0)) - 32768;
    if (kind == 1) return chance(50) ? 32767 : -32768;
    return longint'($urandom_range(2000, 0)) - 1000;
  endfunction

  task automatic drive_channel(vol_whiten_t w, int n, int count, int gap_pct);
    for (int item = 0; item < count; item++) begin
      expect_t x;
      longint v_i[4][4];
      longint v_q[4][4];
      longint c_i[4];
      longint c_q[4];
      longint o_i[4];
      longint o_q[4];
      int kind;
      kind   = $urandom_range(2, 0);
      x.cols = $urandom_range(4, 1);
      x.tag  = 16'(item);
      for (int l = 0; l < 4; l++) begin
        for (int r = 0; r < 4; r++) begin
          v_i[r][l] = (r < n && l < x.cols) ? random_part(kind) : 0;
          v_q[r][l] = (r < n && l < x.cols) ? random_part(kind) : 0;
        end
      end
      for (int l = 0; l < 4; l++) begin
        for (int r = 0; r < 4; r++) begin
          c_i[r] = v_i[r][l];
          c_q[r] = v_q[r][l];
        end
        ref_apply(w, c_i, c_q, o_i, o_q);
        for (int r = 0; r < 4; r++) begin
          x.o_i[r][l] = o_i[r];
          x.o_q[r][l] = o_q[r];
        end
      end
      while (chance(gap_pct)) @(negedge clk);
      h_coef   = w;
      h_cols   = 3'(x.cols);
      h_tag_in = x.tag;
      for (int l = 0; l < 4; l++) begin
        for (int r = 0; r < 4; r++) begin
          h_in[r][l][0] = SampleW'(v_i[r][l]);
          h_in[r][l][1] = SampleW'(v_q[r][l]);
        end
      end
      h_in_valid = 1'b1;
      h_expect.push_back(x);
      @(posedge clk);
      while (!h_in_ready) @(posedge clk);
      @(negedge clk);
      h_in_valid = 1'b0;
    end
  endtask

  task automatic drive_samples(vol_whiten_t w, int n, int count, int gap_pct);
    for (int item = 0; item < count; item++) begin
      expect_t x;
      longint c_i[4];
      longint c_q[4];
      longint o_i[4];
      longint o_q[4];
      int kind;
      kind   = $urandom_range(2, 0);
      x.tag  = 16'(item);
      x.cols = 1;
      for (int r = 0; r < 4; r++) begin
        c_i[r] = (r < n) ? random_part(kind) : 0;
        c_q[r] = (r < n) ? random_part(kind) : 0;
      end
      ref_apply(w, c_i, c_q, o_i, o_q);
      for (int r = 0; r < 4; r++) begin
        x.o_i[r][0] = o_i[r];
        x.o_q[r][0] = o_q[r];
      end
      while (chance(gap_pct)) @(negedge clk);
      y_coef   = w;
      y_tag_in = x.tag;
      for (int r = 0; r < 4; r++) begin
        y_in[r][0][0] = SampleW'(c_i[r]);
        y_in[r][0][1] = SampleW'(c_q[r]);
      end
      y_in_valid = 1'b1;
      y_expect.push_back(x);
      @(posedge clk);
      while (!y_in_ready) @(posedge clk);
      @(negedge clk);
      y_in_valid = 1'b0;
    end
  endtask

  task automatic drain(string name);
    int waited;
    waited = 0;
    while ((h_expect.size() != 0 || y_expect.size() != 0) && waited < Timeout) begin
      @(negedge clk);
      waited++;
    end
    if (h_expect.size() != 0 || y_expect.size() != 0) begin
      fail($sformatf(
           "%s: %0d channel and %0d sample items never came out",
           name,
           h_expect.size(),
           y_expect.size()
           ));
      h_expect.delete();
      y_expect.delete();
    end
  endtask

  task automatic finish_test(string name, int fails_before);
    if (fails == fails_before) begin
      passed++;
      $display("[%0d] tb_whiten: %s passed", cycle, name);
    end else begin
      failed++;
      $display("[%0d] tb_whiten: %s FAILED with %0d errors", cycle, name, fails - fails_before);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_groups(string name, kind_e kind, int count, bit white);
    int fails_before;
    int flagged;
    fails_before = fails;
    flagged = 0;
    for (int n = 0; n < count; n++) begin
      group_t g;
      g = make_group(kind, $urandom_range(4, 2));
      run_group(g, white);
      flagged += int'(g.floored);
    end
    $display("[%0d] tb_whiten: %s, %0d groups, %0d with a floored pivot", cycle, name, count,
             flagged);
    finish_test(name, fails_before);
  endtask

  task automatic test_apply(string name, int count, int gap_pct, int ready_pct);
    int fails_before;
    fails_before = fails;
    out_pct = ready_pct;
    for (int n = 0; n < count; n++) begin
      group_t g;
      kind_e  kind;
      kind = kind_e'($urandom_range(4, 0));
      g = make_group(kind, $urandom_range(4, 2));
      run_group(g, kind == KindWhite);
      fork
        drive_channel(w_dut, g.nr, 12, gap_pct);
        drive_samples(w_dut, g.nr, 12, gap_pct);
      join
      drain(name);
    end
    $display("[%0d] tb_whiten: %s, %0d channel and %0d sample items checked", cycle, name,
             h_checked, y_checked);
    out_pct = 100;
    finish_test(name, fails_before);
  endtask

  // Samples go in back to back, one vector per slot
  task automatic test_rate(string name);
    int fails_before;
    int first;
    int last;
    group_t g;
    fails_before = fails;
    out_pct = 100;
    g = make_group(KindCorrelated, 4);
    run_group(g, 1'b0);
    first = cycle;
    fork
      drive_samples(w_dut, 4, 48, 0);
      begin
        int channel_first;
        channel_first = cycle;
        drive_channel(w_dut, 4, 24, 0);
        $display("[%0d] tb_whiten: %s, %0.2f cycles per channel estimate", cycle, name,
                 real'(int'(cycle) - channel_first) / 24.0);
      end
    join
    last = cycle;
    drain(name);
    $display("[%0d] tb_whiten: %s, %0.2f cycles per sample vector", cycle, name,
             real'(last - first) / 48.0);
    if (real'(last - first) / 48.0 > real'(SampleSlot) + 0.1) begin
      fail("sample vectors slower than one per slot");
    end
    finish_test(name, fails_before);
  endtask

  initial begin
    passed = 0;
    failed = 0;
    fails = 0;
    out_pct = 100;
    h_checked = 0;
    y_checked = 0;
    start_valid = 1'b0;
    done_ready = 1'b0;
    h_in_valid = 1'b0;
    y_in_valid = 1'b0;
    cov_diag = '0;
    cov_off = '0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    test_groups("white noise", KindWhite, 30, 1'b1);
    test_groups("correlated", KindCorrelated, 60, 1'b0);
    test_groups("zero covariance", KindZero, 12, 1'b1);
    test_groups("hostile", KindHostile, 60, 1'b0);
    test_groups("full scale", KindFullScale, 20, 1'b0);
    test_rate("rate");
    test_apply("apply, no backpressure", 8, 0, 100);
    test_apply("apply, backpressure", 8, 30, 40);
    test_apply("apply, heavy backpressure", 6, 60, 10);
    for (int n = 2; n <= 4; n++) begin
      $display("tb_whiten: whitening latency at NR %0d is %0d cycles", n, latency[n]);
    end
    $display("tb_whiten: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_whiten: failures");
    $finish;
  end

endmodule
