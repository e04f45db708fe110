// Factor buffer unit testbench

module tb_chbuf;
  import vol_pkg::*;

  localparam vol_cfg_t Cfg = VolCfgDefault;
  localparam int unsigned EntryW = $bits(vol_est_t);
  localparam int unsigned ConstW = $bits(vol_grp_const_t);
  localparam int unsigned EntryWords = (EntryW + 31) / 32;
  localparam int unsigned ConstWords = (ConstW + 31) / 32;
  localparam int unsigned IdleTimeout = 20000;
  localparam int unsigned MaxSlotCycles = 4;

  // ---------------------------------------------------------------------------
  // Clock, reset and knobs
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

  // Percent chance per cycle that each side moves
  int commit_pct;
  int token_pct;
  int const_pct;
  int wr_pct;
  int rd_pct[3];
  int token_cap;
  int lead_cap;

  // Group shapes of the next run
  int fixed_sc;
  int fixed_nsym;

  int fails;
  int passed;
  int failed;

  function automatic bit chance(int pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  function automatic void fail(string msg);
    $display("[%0d] FAIL: %s", cycle, msg);
    fails++;
  endfunction

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic wr_valid;
  logic wr_ready;
  vol_chb_wr_t wr;
  logic const_valid;
  logic const_ready;
  vol_chb_const_t gconst;
  logic [2:0] rd_valid;
  logic [2:0] rd_ready;
  vol_chb_rd_t rd[3];
  logic hs_rsp_valid;
  vol_chb_hs_t hs_rsp;
  logic mf_rsp_valid;
  vol_chb_fac_t mf_rsp;
  logic llr_rsp_valid;
  vol_chb_fac_t llr_rsp;
  logic release_valid;
  logic release_half;

  vol_chbuf #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .wr_valid_i     (wr_valid),
      .wr_ready_o     (wr_ready),
      .wr_i           (wr),
      .const_valid_i  (const_valid),
      .const_ready_o  (const_ready),
      .const_i        (gconst),
      .hs_rd_valid_i  (rd_valid[0]),
      .hs_rd_ready_o  (rd_ready[0]),
      .hs_rd_i        (rd[0]),
      .hs_rsp_valid_o (hs_rsp_valid),
      .hs_rsp_o       (hs_rsp),
      .mf_rd_valid_i  (rd_valid[1]),
      .mf_rd_ready_o  (rd_ready[1]),
      .mf_rd_i        (rd[1]),
      .mf_rsp_valid_o (mf_rsp_valid),
      .mf_rsp_o       (mf_rsp),
      .llr_rd_valid_i (rd_valid[2]),
      .llr_rd_ready_o (rd_ready[2]),
      .llr_rd_i       (rd[2]),
      .llr_rsp_valid_o(llr_rsp_valid),
      .llr_rsp_o      (llr_rsp),
      .release_valid_o(release_valid),
      .release_half_o (release_half)
  );

  // ---------------------------------------------------------------------------
  // Groups and their contents
  // ---------------------------------------------------------------------------

  typedef struct {
    int half;
    int n_sc;
    int density;
    int n_est;
    int nsym;
  } group_t;

  group_t groups[$];

  // Fill an entry from its group and estimate, both in the first word
  function automatic vol_est_t entry_of(int g, int e);
    logic [EntryWords*32-1:0] bits;
    for (int i = 0; i < EntryWords; i++) begin
      bits[i*32+:32] = (i == 0) ? {16'(g), 16'(e)} :
          (32'(g) * 32'h9E37_79B1) ^ (32'(e) * 32'h85EB_CA6B) ^ (32'(i) * 32'hC2B2_AE35);
    end
    return vol_est_t'(bits[EntryW-1:0]);
  endfunction

  function automatic vol_grp_const_t const_of(int g);
    logic [ConstWords*32-1:0] bits;
    for (int i = 0; i < ConstWords; i++) begin
      bits[i*32+:32] = (i == 0) ? {16'(g), 16'hC0C0} : (32'(g) * 32'h27D4_EB2F) ^ (32'(i) * 32'h1656_67B1);
    end
    return vol_grp_const_t'(bits[ConstW-1:0]);
  endfunction

  // Draw a shape per group, halves in turn
  task automatic make_groups(int count);
    group_t grp;
    groups.delete();
    for (int g = 0; g < count; g++) begin
      grp.half = g % 2;
      grp.n_sc = (fixed_sc != 0) ? fixed_sc : 12 * $urandom_range(4, 1);
      grp.density = $urandom_range(2, 0);
      grp.n_est = grp.n_sc >> grp.density;
      grp.nsym = (fixed_nsym != 0) ? fixed_nsym : $urandom_range(3, 1);
      groups.push_back(grp);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequencer model: prep commits and tokens
  // ---------------------------------------------------------------------------

  bit running;
  int next_commit;
  int committed[2];
  int released[2];
  bit half_last[2];
  int tok_group;
  int tok_sym;
  int tok_sc;
  int tokens_issued;

  typedef struct {
    vol_re_t re;
    int group;
  } token_t;

  // Every token issued, read by each port in turn
  token_t token_q[$];
  int next_rd[3];

  function automatic bit half_free(int h);
    int load;
    load = committed[h] - released[h];
    return (load == 0) || (load == 1 && half_last[h]);
  endfunction

  function automatic token_t make_token(int g, int s, int k);
    token_t t;
    group_t grp;
    grp = groups[g];
    t.group = g;
    t.re = '0;
    t.re.tok.job.jseq = JobSeqW'(g);
    t.re.tok.half = grp.half[0];
    t.re.tok.est = EstIdxW'(k >> grp.density);
    t.re.tok.sym = SymW'(s);
    t.re.tok.re_idx = ReIdxW'(s * grp.n_sc + k);
    t.re.tok.first_chunk = (k == 0);
    t.re.tok.last_chunk = (k == grp.n_sc - 1);
    t.re.tok.last_sym = (s == grp.nsym - 1);
    t.re.tok.last_group = (k == grp.n_sc - 1) && (s == grp.nsym - 1);
    t.re.tok.last_job = t.re.tok.last_group;
    t.re.clip = 1'($urandom);
    t.re.poisoned = 1'($urandom);
    for (int r = 0; r < MaxAnt; r++) begin
      t.re.y[r] = 32'($urandom);
    end
    return t;
  endfunction

  always @(negedge clk) begin
    bit commit;
    bit opens_last;
    int h;
    if (running) begin
      // Issue the next token
      opens_last = 1'b0;
      if (tok_group < next_commit && token_q.size() - next_rd[2] < token_cap && chance(
              token_pct
          )) begin
        token_q.push_back(make_token(tok_group, tok_sym, tok_sc));
        tokens_issued++;
        opens_last = (tok_sc == 0) && (tok_sym == groups[tok_group].nsym - 1);
        h = groups[tok_group].half;
        tok_sc++;
        if (tok_sc == groups[tok_group].n_sc) begin
          tok_sc = 0;
          tok_sym++;
          if (tok_sym == groups[tok_group].nsym) begin
            tok_sym = 0;
            tok_group++;
          end
        end
      end

      // Commit the next prep when its half is free
      commit = next_commit < groups.size() && half_free(groups[next_commit].half) &&
          chance(commit_pct);
      if (commit) begin
        committed[groups[next_commit].half]++;
        half_last[groups[next_commit].half] = 1'b0;
        if (opens_last && h != groups[next_commit].half) begin
          half_last[h] = 1'b1;
        end
        next_commit++;
      end else if (opens_last) begin
        half_last[h] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Prep writers: constants and entries in group order
  // ---------------------------------------------------------------------------

  int const_group;
  int wr_group;
  int wr_est;
  bit const_fire_q;
  bit wr_fire_q;
  int overlap_writes;
  int held_cycles;

  always @(negedge clk) begin
    if (!rst_n) begin
      const_valid = 1'b0;
      wr_valid = 1'b0;
    end else if (running) begin
      // Constants of the next committed group
      if (const_valid && const_fire_q) begin
        const_valid = 1'b0;
        const_group++;
      end
      if (!const_valid && const_group < next_commit && chance(const_pct)) begin
        gconst.half   = groups[const_group].half[0];
        gconst.gconst = const_of(const_group);
        const_valid   = 1'b1;
      end

      // Entries once their group has sent its constants
      if (wr_valid && wr_fire_q) begin
        wr_valid = 1'b0;
        wr_est++;
        if (wr_est == groups[wr_group].n_est) begin
          wr_est = 0;
          wr_group++;
        end
      end
      if (!wr_valid && wr_group < const_group && chance(wr_pct)) begin
        wr.half  = groups[wr_group].half[0];
        wr.est   = EstIdxW'(wr_est);
        wr.last  = (wr_est == groups[wr_group].n_est - 1);
        wr.entry = entry_of(wr_group, wr_est);
        wr_valid = 1'b1;
      end
    end
  end

  // Count writes into a half that holds two groups
  always @(posedge clk) begin
    const_fire_q <= const_valid && const_ready;
    wr_fire_q <= wr_valid && wr_ready;
    if (rst_n && wr_valid && wr_ready && committed[wr.half] - released[wr.half] == 2) begin
      overlap_writes <= overlap_writes + 1;
    end
    if (rst_n && wr_valid && !wr_ready) begin
      held_cycles <= held_cycles + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Port drivers and scoreboard
  // ---------------------------------------------------------------------------

  typedef struct {
    int group;
    int est;
    int due;
  } read_t;

  read_t expect_q[3][$];
  int release_q[$];
  bit [2:0] rd_fire_q;
  int checked;
  int reads[3];
  int lead_reads;
  int first_read_cycle;
  int last_read_cycle;

  function automatic vol_chb_rd_t request_of(token_t t);
    vol_chb_rd_t r;
    r.half = t.re.tok.half;
    r.est = t.re.tok.est;
    r.last_sym = t.re.tok.last_sym;
    r.last_group = t.re.tok.last_group;
    return r;
  endfunction

  // Let a port request the next token once the port in front has read it,
  // and keep the first port within the lead of the last one
  function automatic bit may_request(int p);
    if (next_rd[p] >= token_q.size()) begin
      return 1'b0;
    end
    if (p > 0 && next_rd[p] >= next_rd[p-1]) begin
      return 1'b0;
    end
    return (p > 0) || (next_rd[0] - next_rd[2] < lead_cap);
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      rd_valid = '0;
    end else if (running) begin
      for (int p = 0; p < 3; p++) begin
        if (rd_valid[p] && rd_fire_q[p]) begin
          rd_valid[p] = 1'b0;
          next_rd[p]++;
        end
        if (!rd_valid[p] && may_request(p) && chance(rd_pct[p])) begin
          rd[p] = request_of(token_q[next_rd[p]]);
          rd_valid[p] = 1'b1;
        end
      end
    end
  end

  // Compare a response with the entry and constants of its group
  task automatic check_hs(read_t r);
    vol_est_t entry;
    vol_grp_const_t gc;
    entry = entry_of(r.group, r.est);
    gc = const_of(r.group);
    if (hs_rsp.hs !== entry.hs || hs_rsp.n0_e !== gc.n0_e) begin
      fail($sformatf("port 0 read of group %0d est %0d returned other data", r.group, r.est));
    end
  endtask

  task automatic check_fac(int p, vol_chb_fac_t rsp, read_t r);
    vol_est_t entry;
    entry = entry_of(r.group, r.est);
    if (rsp.gconst !== const_of(r.group)) begin
      fail($sformatf(
           "port %0d read of group %0d est %0d has constants of group %0d",
           p,
           r.group,
           r.est,
           rsp.gconst[31:16]
           ));
    end
    if (rsp.fac !== entry.fac || rsp.pivot !== entry.pivot || rsp.erase !== entry.erase) begin
      fail($sformatf("port %0d read of group %0d est %0d returned other factors", p, r.group, r.est
           ));
    end
  endtask

  always @(posedge clk) begin
    logic [2:0] rsp_valid;
    rd_fire_q <= rd_valid & rd_ready;
    rsp_valid = {llr_rsp_valid, mf_rsp_valid, hs_rsp_valid};

    // Record each accepted read with the cycle of its response
    for (int p = 0; p < 3; p++) begin
      if (rst_n && rd_valid[p] && rd_ready[p]) begin
        token_t t;
        read_t  r;
        t = token_q[next_rd[p]];
        r.group = t.group;
        r.est = int'(t.re.tok.est);
        r.due = int'(cycle) + ChbReadLatency;
        expect_q[p].push_back(r);
        reads[p] <= reads[p] + 1;
        if (p == 0 && next_rd[2] < token_q.size() && t.group != token_q[next_rd[2]].group &&
            t.re.tok.half == token_q[next_rd[2]].re.tok.half) begin
          lead_reads <= lead_reads + 1;
        end
        if (p == 2) begin
          if (t.re.tok.last_group) begin
            release_q.push_back(int'(t.re.tok.half));
          end
          if (first_read_cycle < 0) begin
            first_read_cycle <= int'(cycle);
          end
          last_read_cycle <= int'(cycle);
        end
      end
    end

    // Check every response at exactly the read latency
    for (int p = 0; p < 3; p++) begin
      if (rst_n && expect_q[p].size() != 0 && expect_q[p][0].due == int'(cycle) && !rsp_valid[p]) begin
        fail($sformatf("port %0d response missing", p));
        void'(expect_q[p].pop_front());
      end
      if (rst_n && rsp_valid[p]) begin
        if (expect_q[p].size() == 0 || expect_q[p][0].due != int'(cycle)) begin
          fail($sformatf("port %0d response with no read due", p));
        end else begin
          read_t r;
          r = expect_q[p].pop_front();
          if (p == 0) begin
            check_hs(r);
          end else begin
            check_fac(p, (p == 1) ? mf_rsp : llr_rsp, r);
          end
          if (p == 2) begin
            checked <= checked + 1;
          end
        end
      end
    end

    // Release the half of the group whose last RE was read
    if (rst_n && release_valid) begin
      if (release_q.size() == 0) begin
        fail("release before the last read of a group");
      end else begin
        int h;
        h = release_q.pop_front();
        if (int'(release_half) != h) begin
          fail($sformatf("release of half %0d, expected %0d", release_half, h));
        end
        released[release_half]++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test runs
  // ---------------------------------------------------------------------------

  task automatic reset_all();
    running = 1'b0;
    rst_n = 1'b0;
    wr_valid = 1'b0;
    const_valid = 1'b0;
    rd_valid = '0;
    wr = '0;
    gconst = '0;
    rd = '{default: '0};
    next_rd = '{0, 0, 0};
    next_commit = 0;
    committed = '{0, 0};
    released = '{0, 0};
    half_last = '{0, 0};
    tok_group = 0;
    tok_sym = 0;
    tok_sc = 0;
    tokens_issued = 0;
    const_group = 0;
    wr_group = 0;
    wr_est = 0;
    token_q.delete();
    for (int p = 0; p < 3; p++) begin
      expect_q[p].delete();
    end
    release_q.delete();
    repeat (3) @(posedge clk);
    checked = 0;
    reads = '{0, 0, 0};
    lead_reads = 0;
    overlap_writes = 0;
    held_cycles = 0;
    first_read_cycle = -1;
    last_read_cycle = -1;
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // Run the drawn groups to the end and count the REs they must produce
  task automatic run_groups(string name);
    int total;
    int idle;
    int last_checked;
    total = 0;
    foreach (groups[g]) total += groups[g].n_sc * groups[g].nsym;
    $display("[%0d] tb_chbuf: %s, %0d groups, %0d REs", cycle, name, groups.size(), total);
    running = 1'b1;
    idle = 0;
    last_checked = 0;
    while (checked < total && idle < IdleTimeout) begin
      @(posedge clk);
      idle = (checked == last_checked) ? idle + 1 : 0;
      last_checked = checked;
      if (checked != 0 && checked % 1000 == 0 && idle == 0) begin
        $display("[%0d] tb_chbuf: %s, %0d of %0d REs checked", cycle, name, checked, total);
      end
    end
    repeat (20) @(posedge clk);
    running = 1'b0;
    if (checked != total) begin
      fail($sformatf(
           "%0d of %0d REs out, stuck at group %0d (writes at group %0d est %0d)",
           checked,
           total,
           tok_group,
           wr_group,
           wr_est
           ));
    end
    if (expect_q[0].size() + expect_q[1].size() + expect_q[2].size() != 0 ||
        release_q.size() != 0) begin
      fail("REs or releases left over");
    end
    if (released[0] + released[1] != groups.size()) begin
      fail($sformatf("%0d releases for %0d groups", released[0] + released[1], groups.size()));
    end
    if (reads[0] != total || reads[1] != total || reads[2] != total) begin
      fail($sformatf("reads per port %0d %0d %0d for %0d REs", reads[0], reads[1], reads[2], total
           ));
    end
    $display(
        "[%0d] tb_chbuf: %s, %0d REs checked on three ports, %0d writes into a shared half, %0d held writes, %0d reads of a next group by port 0",
        cycle, name, checked, overlap_writes, held_cycles, lead_reads);
  endtask

  task automatic finish_test(string name, int fails_before);
    if (fails == fails_before) begin
      passed++;
      $display("[%0d] tb_chbuf: %s passed", cycle, name);
    end else begin
      failed++;
      $display("[%0d] tb_chbuf: %s FAILED with %0d errors", cycle, name, fails - fails_before);
    end
  endtask

  task automatic set_knobs(int commit, int token, int cnst, int write, int read, int cap, int lead);
    commit_pct = commit;
    token_pct = token;
    const_pct = cnst;
    wr_pct = write;
    rd_pct = '{read, read, read};
    token_cap = cap;
    lead_cap = lead;
  endtask

  // Random shapes and pacing
  task automatic test_random(string name, int count, int last_pct, bit short_groups);
    int fails_before;
    fails_before = fails;
    reset_all();
    fixed_sc   = short_groups ? 12 : 0;
    fixed_nsym = short_groups ? 1 : 0;
    set_knobs($urandom_range(100, 20), $urandom_range(100, 30), $urandom_range(100, 20),
              $urandom_range(100, 20), 0, $urandom_range(96, 4), $urandom_range(48, 1));
    rd_pct = '{$urandom_range(100, 30), $urandom_range(100, 30), last_pct};
    make_groups(count);
    run_groups(name);
    finish_test(name, fails_before);
  endtask

  // Short groups of one symbol, where prep overlaps reads most
  task automatic test_short(string name);
    int fails_before;
    fails_before = fails;
    reset_all();
    fixed_sc   = 12;
    fixed_nsym = 1;
    set_knobs(100, 100, 100, 100, 100, 96, 40);
    rd_pct[2] = 40;
    make_groups(200);
    run_groups(name);
    if (overlap_writes == 0) begin
      fail("no write landed while the older group of its half was read");
    end
    if (lead_reads == 0) begin
      fail("port 0 never read the next group of a half before port 2 finished it");
    end
    finish_test(name, fails_before);
  endtask

  // Slow prep, so that REs of the newer group wait for their own entries
  task automatic test_slow_prep(string name);
    int fails_before;
    fails_before = fails;
    reset_all();
    fixed_sc   = 0;
    fixed_nsym = 0;
    set_knobs(100, 100, 30, 5, 100, 96, 24);
    rd_pct[2] = 70;
    make_groups(30);
    run_groups(name);
    finish_test(name, fails_before);
  endtask

  // Read rate once the entries are in
  task automatic test_rate(string name);
    int  fails_before;
    int  total;
    real per_re;
    fails_before = fails;
    reset_all();
    fixed_sc   = 48;
    fixed_nsym = 3;
    make_groups(1);
    groups[0].density = 0;
    groups[0].n_est   = 48;
    set_knobs(100, 0, 100, 100, 100, 200, 200);
    total   = 48 * 3;
    running = 1'b1;
    while (wr_group == 0) @(posedge clk);
    token_pct = 100;
    run_groups(name);
    per_re = real'(last_read_cycle - first_read_cycle) / real'(total - 1);
    $display("[%0d] tb_chbuf: %s, %0.2f cycles per RE on the last port, limit %0d", cycle, name,
             per_re, MaxSlotCycles);
    if (per_re > real'(MaxSlotCycles)) begin
      fail($sformatf("read rate of %0.2f cycles per RE", per_re));
    end
    finish_test(name, fails_before);
  endtask

  initial begin
    passed = 0;
    failed = 0;
    fails  = 0;
    test_rate("rate");
    test_short("short groups");
    test_slow_prep("slow prep");
    test_random("random, fast last port", 60, 100, 1'b0);
    test_random("random, slow last port", 60, 40, 1'b0);
    test_random("random, short groups", 150, 30, 1'b1);
    test_random("random, very slow last port", 40, 10, 1'b0);
    for (int run = 0; run < 4; run++) begin
      test_random($sformatf("random %0d", run), 40, $urandom_range(100, 20), run[0]);
    end
    $display("tb_chbuf: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_chbuf: failures");
    $finish;
  end

endmodule
