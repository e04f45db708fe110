// Trellis search tests

  // Size the generator's shapes for the lanes of the build
  function automatic void trellis_lanes();
    /*verilator no_inline_task*/
    gen.lanes = int'(Layout ? VolCfgLayout.lanes : VolCfgDefault.lanes);
  endfunction

  // Expected field of the model's status record, little endian
  function automatic longint model_status_field(vol_tb_job job, int offset, int bytes);
    /*verilator no_inline_task*/
    longint value = 0;
    for (int i = bytes - 1; i >= 0; i--) begin
      value = (value << 8) | longint'(vol_exp_rd(job.status_addr + 64'(offset + i)) & 'hFF);
    end
    return value;
  endfunction

  function automatic longint model_status_word(vol_tb_job job, int offset);
    /*verilator no_inline_task*/
    return model_status_field(job, offset, 2);
  endfunction

  function automatic longint model_recoveries(vol_tb_job job);
    /*verilator no_inline_task*/
    return model_status_field(job, StatusRecoveries, 4);
  endfunction

  // Sum the model's RECOVERIES of the jobs
  function automatic longint trellis_recoveries(vol_tb_job jobs[$]);
    /*verilator no_inline_task*/
    longint total = 0;
    foreach (jobs[i]) begin
      if (jobs[i].exp_code == 0) total += model_recoveries(jobs[i]);
    end
    return total;
  endfunction

  // Submit a batch, wait for it and check it, keeping the jobs for the counter check
  task automatic run_trellis_batch(vol_tb_job batch[$], ref vol_tb_job done[$]);
    /*verilator no_inline_task*/
    foreach (batch[i]) begin
      gen.place(batch[i]);
      gen.fill(batch[i]);
      $display("[%0d] push %s", cycle, batch[i].describe());
      submit(batch[i]);
      done.push_back(batch[i]);
    end
    wait_jobs();
    check_pending();
  endtask

  task automatic check_recovery_counter(vol_tb_job jobs[$]);
    /*verilator no_inline_task*/
    logic [31:0] data;
    longint expected = trellis_recoveries(jobs);
    apb_read(RegCntRecoveries, data);
    $display("[%0d] CNT_RECOVERIES %0d, model %0d over %0d jobs", cycle, data, expected,
             jobs.size());
    check(group, longint'(data) == expected, $sformatf(
          "CNT_RECOVERIES reads %0d, the model's job records add to %0d", data, expected));
  endtask

  // ---------------------------------------------------------------------------
  // Random trellis jobs and every search shape
  // ---------------------------------------------------------------------------

  // Reset, set random global registers and enable the block
  task automatic trellis_start();
    /*verilator no_inline_task*/
    set_mem_random(70, 40);
    reset_all();
    if (gen.rng.chance(50)) begin
      set_globals(gen.rng.range(0, 300), gen.rng.range(0, 'h80000), gen.rng.range(0, 8192),
                  gen.rng.range(12000, 32767), gen.rng.range(0, 3));
    end
    start_block();
  endtask

  task automatic test_trellis_random(input int count);
    /*verilator no_inline_task*/
    vol_tb_job done[$];
    vol_tb_job batch[$];
    group = "tb_trellis";
    trellis_lanes();
    $display("[%0d] %0d random trellis jobs", cycle, count);
    trellis_start();
    for (int i = 0; i < count && !hung; i++) begin
      batch.push_back(gen.random_trellis(6000));
      if (batch.size() == 2 || i == count - 1) begin
        run_trellis_batch(batch, done);
        batch.delete();
      end
    end
    if (hung) return;
    check_recovery_counter(done);
    expect_irq(4'h1);
  endtask

  // Every legal (U, P) of every modulation, in one-symbol jobs of 12 REs, 16 to a batch
  task automatic test_trellis_shapes();
    /*verilator no_inline_task*/
    vol_tb_job done[$];
    vol_tb_job batch[$];
    group = "tb_trellis_shapes";
    trellis_lanes();
    $display("[%0d] trellis jobs of every legal (U, P) per modulation", cycle);
    trellis_start();
    for (int modulation = 0; modulation < 4 && !hung; modulation++) begin
      for (int u = 1; u <= 16 && u <= (4 << (2 * modulation)) && !hung; u *= 2) begin
        for (int p = 1; u * p <= 16 && !hung; p++) begin
          vol_tb_job job;

          // Draw the layers again, up to twice, when the job would detect for long
          for (int tries = 0; tries < 3; tries++) begin
            job = gen.trellis_job(gen.rng.range(1, 4), modulation, u, p, gen.rng.chance(50), 12, 1);
            if (12 * job.slot(gen.lanes) <= 1000) break;
          end
          batch.push_back(job);
          if (batch.size() == 16) begin
            run_trellis_batch(batch, done);
            batch.delete();
          end
        end
      end
    end
    if (batch.size() != 0 && !hung) run_trellis_batch(batch, done);
    if (hung) return;
    check_recovery_counter(done);
    expect_irq(4'h1);
  endtask

  // ---------------------------------------------------------------------------
  // Exhaustive search with the purge off and every path kept
  // ---------------------------------------------------------------------------

  task automatic test_trellis_exhaustive();
    /*verilator no_inline_task*/
    int shapes[11][4] = '{
        '{2, 0, 1, 4},
        '{2, 0, 2, 2},
        '{2, 0, 4, 1},
        '{2, 0, 4, 4},
        '{3, 0, 1, 16},
        '{3, 0, 2, 8},
        '{3, 0, 4, 4},
        '{2, 1, 1, 16},
        '{2, 1, 4, 4},
        '{2, 1, 8, 2},
        '{2, 1, 16, 1}
    };
    vol_tb_job done[$];
    vol_tb_job batch[$];
    group = "tb_trellis_exhaustive";
    trellis_lanes();
    $display("[%0d] trellis with the purge off and U*P >= M^(NT-1) against the exhaustive search",
             cycle);
    set_mem_random(70, 40);
    reset_all();
    start_block();
    vol_dpi_set_exhaustive(1);
    foreach (shapes[i]) begin
      batch.push_back(gen.trellis_job(shapes[i][0], shapes[i][1], shapes[i][2], shapes[i][3], 0,
                                      i < 4 ? 48 : 24, gen.rng.range(1, 2)));
      if (batch.size() == 4 || i == 10) begin
        run_trellis_batch(batch, done);
        batch.delete();
      end
      if (hung) break;
    end
    vol_dpi_set_exhaustive(0);
    if (hung) return;
    check(group, trellis_recoveries(done) == 0, "recoveries reported with the purge off");
    expect_irq(4'h1);
  endtask

  // ---------------------------------------------------------------------------
  // Purge that empties last-depth sub-nodes
  // ---------------------------------------------------------------------------

  // Count LLR bytes at the clip limit, where a missing hypothesis would put them
  function automatic int clipped_llrs(vol_tb_job job, bit from_model);
    /*verilator no_inline_task*/
    int count = 0;
    for (int i = 0; i < job.llr_bytes(); i++) begin
      longint unsigned addr = job.llr_addr + longint'(i);
      int value = from_model ? vol_exp_rd(addr) : int'(vol_mem_rd(addr));
      if (value == 127 || value == 129) count++;
    end
    return count;
  endfunction

  task automatic test_trellis_recovery();
    /*verilator no_inline_task*/
    vol_tb_job jobs[$];
    int shapes[4][5] = '{'{4, 1, 4, 2, 24}, '{2, 2, 2, 1, 48}, '{3, 0, 1, 2, 48}, '{4, 3, 1, 1, 12}};
    group = "tb_trellis_recovery";
    trellis_lanes();
    $display("[%0d] trellis jobs whose purge empties last-depth sub-nodes", cycle);
    set_mem_random(70, 40);
    reset_all();
    start_block();
    apb_write(RegCntRecoveries, 32'h0);

    // Take a small LLR scale and no a priori input, so that only a lost hypothesis clips
    foreach (shapes[i]) begin
      vol_tb_job job = gen.trellis_job(shapes[i][0], shapes[i][1], shapes[i][2], shapes[i][3], 1,
                                       shapes[i][4], 2);
      job.shape = job.shape & ~32'h0010_0000;
      job.decode();
      job.scale = 1;
      gen.place(job);
      gen.fill(job);
      $display("[%0d] push %s", cycle, job.describe());
      submit(job);
      jobs.push_back(job);
      check(group, model_recoveries(job) > 0, $sformatf(
            "%s: the model reports no recovery, so the job does not test one", job.describe()));
      check(group, clipped_llrs(job, 1) == 0, $sformatf(
            "%s: %0d model LLRs clip at scale 1/16", job.describe(), clipped_llrs(job, 1)));
      $display("[%0d] tag %0d: the model reports %0d recoveries", cycle, job.tag,
               model_recoveries(job));
    end
    wait_jobs();
    if (hung) return;
    foreach (jobs[i]) begin
      check(group, clipped_llrs(jobs[i], 0) == 0, $sformatf(
            "%s: %0d LLRs clip, so a bit lost a hypothesis", jobs[i].describe(), clipped_llrs(
            jobs[i], 0)));
    end
    check_pending();
    check_recovery_counter(jobs);
    expect_irq(4'h1);
  endtask

  // ---------------------------------------------------------------------------
  // Job time of trellis shapes depends on the shape alone
  // ---------------------------------------------------------------------------

  task automatic test_trellis_invariant();
    /*verilator no_inline_task*/
    vol_tb_job jobs[$];
    longint unsigned hash[2];
    int unsigned events[2];
    int unsigned cycles[2][$];
    longint recoveries[2];
    group = "tb_trellis_invariant";
    trellis_lanes();
    jobs.push_back(gen.trellis_job(4, 1, 4, 2, 1, 24, 2));
    jobs.push_back(gen.trellis_job(3, 2, 2, 4, 1, 60, 1));
    jobs.push_back(gen.random_trellis(4000));
    foreach (jobs[i]) gen.place(jobs[i]);
    mem_cfg.seed = 64'(gen.rng.next());
    set_mem_random(60, 30);

    // Draw new data and noise levels for each run, so that other paths are purged
    for (int run = 0; run < 2; run++) begin
      $display("[%0d] same trellis shapes and memory timing, data set %0d", cycle, run);
      reset_all();
      foreach (jobs[i]) gen.fill(jobs[i]);
      start_block();
      foreach (jobs[i]) begin
        $display("[%0d] push %s", cycle, jobs[i].describe());
        submit(jobs[i]);
      end
      recoveries[run] = trellis_recoveries(jobs);
      wait_jobs();
      if (hung) return;
      hash[run]   = trace_hash;
      events[run] = trace_events;
      check_pending();
      foreach (jobs[i]) cycles[run].push_back(jobs[i].cycles);
    end
    $display("[%0d] recoveries of the two data sets: %0d and %0d", cycle, recoveries[0],
             recoveries[1]);
    check(group, recoveries[0] != recoveries[1], "both data sets purge alike, so the test is weak");
    check(group, hash[0] == hash[1] && events[0] == events[1], $sformatf(
          "AXI handshake trace differs: %0d events %h, %0d events %h",
          events[0],
          hash[0],
          events[1],
          hash[1]
          ));
    foreach (jobs[i]) begin
      check(group, cycles[0][i] == cycles[1][i] && cycles[0][i] != 0, $sformatf(
            "tag %0d: CYCLES %0d and %0d", jobs[i].tag, cycles[0][i], cycles[1][i]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Trellis throughput
  // ---------------------------------------------------------------------------

  // Push a stream of one trellis shape, and give the cycles from the first push to the last
  // interrupt, between the last LLR writes of the first and last jobs, and between those of the
  // second and the second-to-last jobs (settled, 0 for fewer than four jobs)
  task automatic run_trellis_stream(input int count, input int nt, input int modulation,
                                    input int u, input int p, input bit purge, input int density,
                                    input int nsc, input int nsym, output longint unsigned total,
                                    output longint unsigned steady,
                                    output longint unsigned settled, output int slot);
    /*verilator no_inline_task*/
    longint unsigned start;
    int first_status;
    longint unsigned last_write[$];
    vol_tb_job jobs[$];
    for (int i = 0; i < count; i++) begin
      vol_tb_job job = gen.trellis_job(nt, modulation, u, p, purge, nsc, nsym);
      job.shape = (job.shape & ~32'h0003_0070) | (4 << 4) | (density << 16);
      job.decode();
      gen.place(job);
      gen.fill(job);
      jobs.push_back(job);
    end
    slot = jobs[0].slot(gen.lanes);
    apb_write(RegIrqStatus, 32'hF);
    first_status = status_done_cycle.size();
    start = cycle;
    foreach (jobs[i]) submit(jobs[i]);
    wait_jobs();
    total   = 0;
    steady  = 0;
    settled = 0;
    if (hung) return;
    total = irq_after_status - start;
    check_pending();
    foreach (jobs[i]) begin
      int area = region_index(jobs[i].llr_addr);
      last_write.push_back(area >= 0 ? regions[area].last_write : 0);
      $display("[%0d] tag %0d: last LLR byte written at cycle %0d, status write done at %0d, CYCLES %0d",
               cycle, jobs[i].tag, last_write[i], status_done_cycle[first_status+i],
               jobs[i].cycles);
    end
    steady = last_write[count-1] - last_write[0];
    if (count >= 4) settled = last_write[count-2] - last_write[1];
  endtask

  task automatic test_trellis_throughput();
    /*verilator no_inline_task*/
    longint unsigned total;
    longint unsigned steady;
    longint unsigned settled;
    int slot;
    int shapes[2] = '{2, 3};
    real per_re;
    real steady_re;
    real settled_re;
    group = "tb_trellis_throughput";
    trellis_lanes();
    $display("[%0d] trellis throughput with a fixed 100-cycle memory latency", cycle);
    set_mem_fixed(100);
    reset_all();
    start_block();

    // Measure use case 2 against its target
    run_trellis_stream(16, 4, 1, 4, 4, 1, 1, 48, 1, total, steady, settled, slot);
    if (hung) return;
    per_re = real'(total) / real'(16 * 48);
    steady_re = real'(steady) / real'(15 * 48);
    settled_re = real'(settled) / real'(13 * 48);
    $display(
        "make test, tb_trellis_throughput: 4x4 16-QAM (U,V,P) = (4,4,4), 16 jobs of 48 REs back to back: %0d cycles, %.3f cycles/RE (target 16, slot %0d), %.3f between last LLR writes, %.3f settled",
        total, per_re, slot, steady_re, settled_re);
    check(group, per_re <= 16.0, $sformatf("use case 2 stream takes %.3f cycles/RE", per_re));
    check(group, steady_re <= real'(slot), $sformatf(
          "use case 2 stream takes %.3f cycles/RE between last LLR writes, slot %0d", steady_re, slot));

    // Measure U = P = 1 at four layers against the slot rule
    foreach (shapes[i]) begin
      run_trellis_stream(3, 4, shapes[i], 1, 1, 1, 1, 48, 1, total, steady, settled, slot);
      if (hung) return;
      per_re = real'(total) / real'(3 * 48);
      steady_re = real'(steady) / real'(2 * 48);
      $display(
          "make test, tb_trellis_throughput: 4x4 %0d-QAM U = P = 1, 3 jobs: %.3f cycles/RE to the last interrupt, %.3f between last LLR writes (slot %0d)",
          4 << (2 * shapes[i]), per_re, steady_re, slot);
      check(group, steady_re <= real'(slot), $sformatf(
            "4x4 %0d-QAM U = P = 1 takes %.3f cycles/RE between last LLR writes, slot %0d",
            4 << (2 * shapes[i]),
            steady_re,
            slot
            ));
    end

    // Measure the settled rate of longer streams with one estimate per subcarrier and no purge
    foreach (shapes[i]) begin
      run_trellis_stream(9, 4, shapes[i], 1, 1, 0, 0, 48, 2, total, steady, settled, slot);
      if (hung) return;
      settled_re = real'(settled) / real'(6 * 96);
      $display(
          "make test, tb_trellis_throughput: 4x4 %0d-QAM U = P = 1, 9 jobs of NSC 48 and NSYM 2, one estimate per subcarrier, no purge: %.3f cycles/RE settled (slot %0d)",
          4 << (2 * shapes[i]), settled_re, slot);
    end
    run_trellis_stream(9, 4, 1, 4, 4, 0, 0, 48, 2, total, steady, settled, slot);
    if (hung) return;
    settled_re = real'(settled) / real'(6 * 96);
    $display(
        "make test, tb_trellis_throughput: 4x4 16-QAM (U,V,P) = (4,4,4), 9 jobs of NSC 48 and NSYM 2, one estimate per subcarrier, no purge: %.3f cycles/RE settled (slot %0d)",
        settled_re, slot);
    expect_irq(4'h1);
  endtask
