// A priori input at the metric ceiling

  // Job of the given shape on clean white noise of 1000 with channel parts of deviation 300
  function automatic vol_tb_job ceiling_job(int nt, int modulation, int mode, int u, int p);
    /*verilator no_inline_task*/
    vol_tb_job job = new();
    job.encode(nt, 2, modulation, mode, 0, 1, 48, 1);
    if (mode == 1) job.set_trellis(u, p, 0);
    job.scale = 'h10;
    gen.place(job);
    gen.clear_settings();
    gen.set_noise = 1;
    gen.noise_power = 1000.0;
    gen.channel_rms = 300.0 / 0.7071;
    gen.channel_exponent = 0;
    gen.cov_exponent = 0;
    gen.sym_offset_lo = 0;
    gen.sym_offset_hi = 0;
    gen.cov_kind = CovWhite;
    gen.fill(job);
    gen.clear_settings();

    // Draw a priori bytes uniformly over the whole range
    for (int i = 0; i < job.llr_bytes(); i++) begin
      vol_mem_wr(job.la_addr + 64'(i), 8'(gen.rng.range(-127, 127)));
    end
    return job;
  endfunction

  // Replace the samples by parts of deviation 8000 that no candidate explains
  function automatic void ceiling_far_samples(vol_tb_job job);
    /*verilator no_inline_task*/
    for (int i = 0; i < 2 * job.num_re() * job.nr; i++) begin
      int value;
      do value = int'(8000.0 * gen.rng.normal()); while (value > 32000 || value < -32000);
      gen.put16(job.y_addr + 64'(2 * i), value);
    end
  endfunction

  // Same inputs without a priori input, into an LLR area and status record of its own
  function automatic vol_tb_job ceiling_twin(vol_tb_job job);
    /*verilator no_inline_task*/
    vol_tb_job twin = new();
    twin.shape = job.shape & ~32'h0010_0000;
    twin.trellis = job.trellis;
    twin.size = job.size;
    twin.scale = job.scale;
    twin.decode();
    twin.tag = gen.next_tag;
    gen.next_tag = (gen.next_tag + 1) & 'hFFFF;
    twin.ch_addr = job.ch_addr;
    twin.grp_addr = job.grp_addr;
    twin.y_addr = job.y_addr;
    twin.la_addr = 64'h0;
    twin.llr_area = twin.llr_bytes();
    twin.llr_addr = gen.alloc(twin.llr_area);
    twin.status_addr = gen.alloc(32);
    return twin;
  endfunction

  function automatic int signed_byte(int value);
    /*verilator no_inline_task*/
    return value > 127 ? value - 256 : value;
  endfunction

  // Run the job without and with a priori input, compare both with the model and with each other
  task automatic ceiling_pair(input string name, input vol_tb_job with_prior, input int tolerance);
    /*verilator no_inline_task*/
    vol_tb_job without = ceiling_twin(with_prior);
    int both_zero = 0;
    int zero = 0;
    int worst = 0;
    int differ = 0;
    int model_differ = 0;
    string first = "";

    $display("[%0d] %s: %s, then with a priori input", cycle, name, without.describe());
    submit(without);
    submit(with_prior);
    wait_jobs();
    if (hung) return;
    check_pending();

    // Compare the two runs bit by bit
    for (int i = 0; i < with_prior.llr_bytes(); i++) begin
      int prior = signed_byte(int'(vol_mem_rd(with_prior.la_addr + 64'(i))));
      int plain = signed_byte(int'(vol_mem_rd(without.llr_addr + 64'(i))));
      int extrinsic = signed_byte(int'(vol_mem_rd(with_prior.llr_addr + 64'(i))));
      int model_plain = signed_byte(vol_exp_rd(without.llr_addr + 64'(i)));
      int model_extrinsic = signed_byte(vol_exp_rd(with_prior.llr_addr + 64'(i)));
      int gap = abs_int(extrinsic - plain);
      if (model_plain == 0 && model_extrinsic == 0 && prior != 0) both_zero++;
      if (plain == 0) zero++;
      if (gap > worst) worst = gap;

      // Skip a bit that the model itself moves, because the design is held to the model there.
      // Linear mode keeps a minimum per axis, so no other QPSK bit reaches a bit there.
      if (tolerance >= 0 && with_prior.mode != 2 &&
          abs_int(model_extrinsic - model_plain) > tolerance) begin
        if (model_differ < 4) begin
          $display("[%0d] %s: the model moves RE %0d bit %0d from %0d to %0d at a priori byte %0d",
                   cycle, name, i / with_prior.q, i % with_prior.q, model_plain, model_extrinsic,
                   prior);
        end
        model_differ++;
        continue;
      end
      if (gap > tolerance) begin
        if (differ == 0) begin
          first = $sformatf("RE %0d bit %0d: %0d without a priori input, %0d with byte %0d",
                            i / with_prior.q, i % with_prior.q, plain, extrinsic, prior);
        end
        differ++;
      end
    end
    $display("[%0d] %s: %0d of %0d bits 0 in both model runs with a nonzero prior", cycle, name,
             both_zero, with_prior.llr_bytes());
    $display("[%0d] %s: %0d bits 0 without a priori input, largest change %0d, %0d moved by the model",
             cycle, name, zero, worst, model_differ);
    if (tolerance == 0) begin
      check(group, both_zero > 0, $sformatf(
            "%s: no bit is 0 in both model runs with a nonzero prior", name));
    end
    if (tolerance >= 0) begin
      check(group, differ == 0, $sformatf(
            "test %s seed %0d, %s, %s: %0d bytes move by more than %0d with a priori input, %s",
            test_name, test_seed, name, with_prior.describe(), differ, tolerance, first));
    end
  endtask

  task automatic test_prior_ceiling();
    /*verilator no_inline_task*/
    string names[3] = '{"exact", "trellis", "linear"};
    group = "tb_prior_ceiling";
    $display("[%0d] a priori input against saturated metrics", cycle);
    reset_all();
    set_mem_fixed(40);
    start_block();

    // Run the filed job and a job with consistent samples in exact, trellis and linear mode
    foreach (names[index]) begin
      int mode = index;
      vol_tb_job far = ceiling_job(1, 0, mode, 4, 1);
      vol_tb_job near = ceiling_job(1, 0, mode, 4, 1);
      ceiling_far_samples(far);
      ceiling_pair($sformatf("%s, samples of deviation 8000", names[index]), far, 0);
      ceiling_pair($sformatf("%s, samples y = Hs + n", names[index]), near, 1);
    end

    // Run two-layer 256-QAM, where the priors of other bits move an output, against the model only
    begin
      vol_tb_job exact = ceiling_job(2, 3, 0, 1, 1);
      vol_tb_job trellis = ceiling_job(2, 3, 1, 4, 4);
      ceiling_far_samples(exact);
      ceiling_far_samples(trellis);
      ceiling_pair("exact 256-QAM, samples of deviation 8000", exact, -1);
      ceiling_pair("trellis 256-QAM, samples of deviation 8000", trellis, -1);
    end
    expect_irq(4'h1);
  endtask
