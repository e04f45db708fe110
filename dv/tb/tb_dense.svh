// Dense shapes and wide counters

  typedef enum int {
    DenseExactPrior,
    DenseExactPlain,
    DenseTrellisFull,
    DenseTrellisSingle,
    DenseLinear3,
    DenseLinear4
  } dense_e;

  function automatic int dense_mode(dense_e kind);
    /*verilator no_inline_task*/
    case (kind)
      DenseExactPrior, DenseExactPlain: return 0;
      DenseTrellisFull, DenseTrellisSingle: return 1;
      default: return 2;
    endcase
  endfunction

  // One estimate per subcarrier, NSYM 1, and a last group of 12, 24 or 36
  function automatic vol_tb_job dense_job(dense_e kind);
    /*verilator no_inline_task*/
    vol_tb_job job = new();
    int nsc_value = 48 * gen.rng.range(2, 4) + 12 * gen.rng.range(1, 3);
    case (kind)
      DenseExactPrior: job.encode(2, gen.rng.range(2, 4), 3, 0, 0, 1, nsc_value, 1);
      DenseExactPlain: job.encode(2, gen.rng.range(2, 4), 3, 0, 0, 0, nsc_value, 1);
      DenseTrellisFull: begin
        job.encode(4, 4, 1, 1, 0, gen.rng.chance(50), nsc_value, 1);
        job.set_trellis(4, 4, gen.rng.chance(50));
      end
      DenseTrellisSingle: begin
        job.encode(4, 4, 2, 1, 0, gen.rng.chance(50), nsc_value, 1);
        job.set_trellis(1, 1, gen.rng.chance(50));
      end
      DenseLinear3: job.encode(3, gen.rng.range(3, 4), gen.rng.range(0, 3), 2, 0, gen.rng.chance(50),
                               nsc_value, 1);
      default: job.encode(4, 4, gen.rng.range(0, 3), 2, 0, gen.rng.chance(50), nsc_value, 1);
    endcase
    job.scale = gen.random_scale();
    return job;
  endfunction

  // Every kind once in a fixed order, then random kinds, never two of one mode in a row
  function automatic dense_e dense_pick(int index, dense_e previous);
    /*verilator no_inline_task*/
    dense_e first[6] = '{
        DenseExactPrior,
        DenseTrellisFull,
        DenseLinear3,
        DenseExactPlain,
        DenseTrellisSingle,
        DenseLinear4
    };
    dense_e kind;
    if (index < 6) return first[index];
    do kind = dense_e'(gen.rng.range(0, 5)); while (dense_mode(kind) == dense_mode(previous));
    return kind;
  endfunction

  // Push a stream of dense jobs back to back and check every one against the model
  task automatic dense_stream(input int count, ref dense_e previous, ref vol_tb_job done[$]);
    /*verilator no_inline_task*/
    for (int i = 0; i < count && !hung; i++) begin
      dense_e kind = dense_pick(done.size(), previous);
      vol_tb_job job = dense_job(kind);
      gen.cov_kind = gen.rng.chance(30) ? CovWhite : CovPlain;
      gen.place(job);
      gen.fill(job);
      $display("[%0d] push %s, %s, %0d groups, %s noise", cycle, job.describe(), kind.name(),
               job.num_groups(), gen.cov_kind == CovWhite ? "diagonal" : "plain");
      submit(job);
      done.push_back(job);
      previous = kind;
    end
    gen.clear_settings();
    wait_jobs();
    check_pending();
  endtask

  task automatic test_dense(input int count);
    /*verilator no_inline_task*/
    vol_tb_job done[$];
    dense_e previous = DenseLinear4;
    int groups = 0;
    int last_mode[2] = '{-1, -1};
    int mode_changes[2] = '{0, 0};
    group = "tb_dense";
    trellis_lanes();
    $display("[%0d] dense jobs of every mode back to back, NSYM 1, one estimate per subcarrier",
             cycle);
    set_mem_random(70, 40);
    reset_all();
    set_globals(gen.rng.range(0, 300), N0FloorReset, 'h400, 'h7FFF, gen.rng.range(0, 3));
    start_block();

    // Keep the queue full with random bus timing
    dense_stream(count / 2, previous, done);
    if (hung) return;

    // Lengthen the read latency so that reads pile up to the outstanding limit
    $display("[%0d] read latency 200 to 400 cycles, at most %0d read bursts outstanding so far", cycle,
             reads_peak);
    set_mem_random(85, 400);
    mem_cfg.latency_min = 200;
    reads_peak = 0;
    dense_stream(count - count / 2, previous, done);
    if (hung) return;
    $display("[%0d] at most %0d read bursts outstanding at the long latency", cycle, reads_peak);

    // Count the mode changes that each factor-buffer half sees, from the groups since reset
    foreach (done[i]) begin
      for (int g = 0; g < done[i].num_groups(); g++) begin
        int half = groups % 2;
        if (last_mode[half] >= 0 && last_mode[half] != done[i].mode) mode_changes[half]++;
        last_mode[half] = done[i].mode;
        groups++;
      end
    end
    $display("[%0d] %0d dense jobs, %0d groups, %0d and %0d mode changes in the two halves", cycle,
             done.size(), groups, mode_changes[0], mode_changes[1]);
    check(group, mode_changes[0] > 0 && mode_changes[1] > 0, $sformatf(
          "the halves see %0d and %0d mode changes, so the stream misses a case", mode_changes[0],
          mode_changes[1]));
    expect_reg(RegCntJobs, done.size(), "CNT_JOBS");
    expect_irq(4'h1);
  endtask

  // ---------------------------------------------------------------------------
  // Recoveries beyond 16 bits
  // ---------------------------------------------------------------------------

  // Four-layer 256-QAM at U = P = 1 with the purge, so that nearly every last-depth sub-node
  // is purged and recovered
  task automatic test_recoveries_wide();
    /*verilator no_inline_task*/
    vol_tb_job jobs[$];
    int shapes[2][2] = '{'{960, 6}, '{288, 2}};
    group = "tb_recoveries_wide";
    trellis_lanes();
    $display("[%0d] trellis jobs with more than 65,535 recoveries", cycle);
    set_mem_random(70, 40);
    reset_all();
    start_block();
    apb_write(RegCntRecoveries, 32'h0);

    foreach (shapes[i]) begin
      vol_tb_job job = new();
      job.encode(4, 4, 3, 1, gen.rng.range(0, 2), i == 1, shapes[i][0], shapes[i][1]);
      job.set_trellis(1, 1, 1);
      job.scale = gen.random_scale();
      gen.place(job);
      gen.fill(job);
      $display("[%0d] push %s", cycle, job.describe());
      submit(job);
      jobs.push_back(job);
      $display("[%0d] tag %0d: the model reports %0d recoveries over %0d REs", cycle, job.tag,
               model_recoveries(job), job.num_re());
      check(group, model_recoveries(job) > 'hFFFF, $sformatf(
            "%s: the model reports %0d recoveries, so RECOVERIES stays within 16 bits",
            job.describe(),
            model_recoveries(job)
            ));
    end
    wait_jobs();
    if (hung) return;
    foreach (jobs[i]) begin
      longint got = longint'(status_byte(jobs[i], StatusRecoveries)) |
          (longint'(status_byte(jobs[i], StatusRecoveries + 1)) << 8) |
          (longint'(status_byte(jobs[i], StatusRecoveries + 2)) << 16) |
          (longint'(status_byte(jobs[i], StatusRecoveries + 3)) << 24);
      $display("[%0d] tag %0d: RECOVERIES %0d, model %0d", cycle, jobs[i].tag, got,
               model_recoveries(jobs[i]));
      check(group, got == model_recoveries(jobs[i]), $sformatf(
            "tag %0d: RECOVERIES reads %0d, expected %0d", jobs[i].tag, got, model_recoveries(jobs[i])));
    end
    check_pending();
    check_recovery_counter(jobs);
    expect_irq(4'h1);
  endtask
