// Noise whitening tests

  // Job of the given mode with a random rest
  function automatic vol_tb_job whiten_job(int mode_value);
    /*verilator no_inline_task*/
    if (mode_value == 1) begin
      trellis_lanes();
      return gen.random_trellis(6000);
    end
    if (mode_value == 2) return linear_job(gen.rng.range(1, 4), gen.rng.range(0, 3), 216);
    return gen.random_exact(216);
  endfunction

  function automatic string cov_name(vol_tb_cov_e kind);
    /*verilator no_inline_task*/
    case (kind)
      CovCorrelated: return "correlated";
      CovNearSingular: return "near-singular";
      CovIndefinite: return "not positive definite";
      CovZero: return "zero";
      CovWhite: return "diagonal";
      default: return "white";
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Correlated, near-singular, indefinite, zero and diagonal covariances in every mode
  // ---------------------------------------------------------------------------

  // Every kind in every mode, two jobs to a batch, then the counters against the model
  task automatic test_whiten_run(input int count, input int unsigned cov_load);
    /*verilator no_inline_task*/
    vol_tb_cov_e kinds[5] = '{CovCorrelated, CovNearSingular, CovIndefinite, CovZero, CovWhite};
    vol_tb_job done[$];
    vol_tb_job batch[$];
    logic [31:0] data;
    longint whiten_total = 0;
    int clamped_jobs = 0;
    int whiten_jobs = 0;

    $display("[%0d] %0d jobs with coloured noise, COV_LOAD written as %0d", cycle, count, cov_load);
    set_mem_random(70, 40);
    reset_all();
    set_globals(gen.rng.range(0, 300), gen.rng.range('h40000, 'h100000), cov_load, 'h7FFF,
                gen.rng.range(0, 3));
    start_block();
    for (int i = 0; i < count && !hung; i++) begin
      vol_tb_job job = whiten_job((i / 5) % 3);
      gen.cov_kind = kinds[i%5];
      gen.place(job);
      gen.fill(job);
      $display("[%0d] push %s, %s covariance", cycle, job.describe(), cov_name(kinds[i%5]));
      submit(job);
      batch.push_back(job);
      done.push_back(job);
      if (batch.size() == 2 || i == count - 1) begin
        wait_jobs();
        check_pending();
        batch.delete();
      end
    end
    gen.clear_settings();
    if (hung) return;

    // Sum the model's status records
    foreach (done[i]) begin
      longint whiten = model_status_word(done[i], StatusWhiten);
      whiten_total += whiten;
      if (whiten > 0) whiten_jobs++;
      if (model_status_word(done[i], StatusClamps) > 0) clamped_jobs++;
    end
    apb_read(RegCntWhiten, data);
    $display("[%0d] CNT_WHITEN %0d, model %0d, %0d jobs with a floored pivot, %0d with a clamp", cycle,
             data, whiten_total, whiten_jobs, clamped_jobs);
    check(group, longint'(data) == whiten_total, $sformatf(
          "CNT_WHITEN reads %0d, the model's job records add to %0d", data, whiten_total));
    check(group, whiten_jobs > 0 && clamped_jobs > 0, $sformatf(
          "%0d jobs with a floored pivot and %0d with a clamp, so the run misses a case", whiten_jobs,
          clamped_jobs));
    expect_irq(4'h1);
  endtask

  task automatic test_whiten(input int count);
    /*verilator no_inline_task*/
    group = "tb_whiten";
    if (count < 24) count = 24;

    // Write 0 to COV_LOAD first, which stores the minimum of 16
    test_whiten_run(count / 2, 0);
    if (!hung) test_whiten_run(count - count / 2, gen.rng.range(16, 8192));
  endtask
