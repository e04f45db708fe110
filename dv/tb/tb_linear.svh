// Linear mode tests

  // Linear job of the given layers and modulation with a random rest, NR at least NT
  function automatic vol_tb_job linear_job(int nt_value, int mod_value, int max_re);
    /*verilator no_inline_task*/
    vol_tb_job job = new();
    int nsc_choices[6] = '{12, 24, 48, 60, 96, 108};
    int nr_value = gen.rng.range(nt_value < 2 ? 2 : nt_value, 4);
    int density = gen.rng.range(0, 2);
    int nsc_value;
    int nsym_value;
    do begin
      nsc_value  = nsc_choices[gen.rng.range(0, 5)];
      nsym_value = gen.rng.range(1, 2);
    end while (nsc_value * nsym_value > max_re);
    job.encode(nt_value, nr_value, mod_value, 2, density, gen.rng.chance(50), nsc_value,
               nsym_value);
    job.scale = gen.random_scale();
    return job;
  endfunction

  // ---------------------------------------------------------------------------
  // Random linear-mode jobs
  // ---------------------------------------------------------------------------

  // Every pair of NT and modulation first, then random pairs, two jobs to a batch
  task automatic test_linear_random(input int count);
    /*verilator no_inline_task*/
    vol_tb_job batch[$];
    group = "tb_linear";
    $display("[%0d] %0d random linear-mode jobs", cycle, count);
    set_mem_random(70, 40);
    reset_all();
    if (gen.rng.chance(50)) begin
      set_globals(gen.rng.range(0, 300), gen.rng.range(0, 'h80000), gen.rng.range(0, 8192),
                  gen.rng.range(12000, 32767), gen.rng.range(0, 3));
    end
    start_block();
    for (int i = 0; i < count && !hung; i++) begin
      int nt_value = i < 16 ? 1 + i % 4 : gen.rng.range(1, 4);
      int mod_value = i < 16 ? i / 4 : gen.rng.range(0, 3);
      batch.push_back(linear_job(nt_value, mod_value, 216));
      if (batch.size() == 2 || i == count - 1) begin
        foreach (batch[j]) begin
          gen.place(batch[j]);
          gen.fill(batch[j]);
          $display("[%0d] push %s", cycle, batch[j].describe());
          submit(batch[j]);
        end
        wait_jobs();
        check_pending();
        batch.delete();
      end
    end
    if (!hung) expect_irq(4'h1);
  endtask

  // ---------------------------------------------------------------------------
  // Job time of linear jobs depends on the shape alone
  // ---------------------------------------------------------------------------

  task automatic test_linear_invariant();
    /*verilator no_inline_task*/
    vol_tb_job jobs[$];
    longint unsigned hash[2];
    int unsigned events[2];
    int unsigned cycles[2][$];
    group = "tb_linear_invariant";
    jobs.push_back(linear_job(4, 1, 120));
    jobs.push_back(linear_job(2, 3, 216));
    jobs.push_back(linear_job(gen.rng.range(1, 4), gen.rng.range(0, 3), 216));
    foreach (jobs[i]) gen.place(jobs[i]);
    mem_cfg.seed = 64'(gen.rng.next());
    set_mem_random(60, 30);

    // Draw new data for each run on the same shapes and memory timing
    for (int run = 0; run < 2; run++) begin
      $display("[%0d] same linear shapes and memory timing, data set %0d", cycle, run);
      reset_all();
      foreach (jobs[i]) gen.fill(jobs[i]);
      start_block();
      foreach (jobs[i]) begin
        $display("[%0d] push %s", cycle, jobs[i].describe());
        submit(jobs[i]);
      end
      wait_jobs();
      if (hung) return;
      hash[run]   = trace_hash;
      events[run] = trace_events;
      check_pending();
      foreach (jobs[i]) cycles[run].push_back(jobs[i].cycles);
    end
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

  task automatic test_linear(input int count);
    /*verilator no_inline_task*/
    test_linear_random(count < 16 ? 16 : count);
    if (!hung) test_linear_invariant();
  endtask
