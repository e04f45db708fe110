// Job end timing at the AXI ports

  // Write bursts in address order, with the cycles of their address, last beat and response
  bit end_log_on = 0;
  longint unsigned end_aw_addr[$];
  int unsigned end_aw_beats[$];
  longint unsigned end_aw_cycle[$];
  longint unsigned end_last_cycle[$];
  longint unsigned end_b_cycle[$];
  longint unsigned end_presented[longint unsigned];  // first cycle of AW valid per address

  always @(posedge clk) begin
    if (end_log_on && rst_n) begin
      if (axi_req.aw_valid && !end_presented.exists(axi_req.aw_addr)) begin
        end_presented[axi_req.aw_addr] = cycle;
      end
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        end_aw_addr.push_back(axi_req.aw_addr);
        end_aw_beats.push_back(int'(axi_req.aw_len) + 1);
        end_aw_cycle.push_back(cycle);
      end
      if (axi_req.w_valid && axi_rsp.w_ready && axi_req.w_last) end_last_cycle.push_back(cycle);
      if (axi_rsp.b_valid && axi_req.b_ready) end_b_cycle.push_back(cycle);
    end
  end

  task automatic end_log_clear();
    /*verilator no_inline_task*/
    end_aw_addr.delete();
    end_aw_beats.delete();
    end_aw_cycle.delete();
    end_last_cycle.delete();
    end_b_cycle.delete();
    end_presented.delete();
    end_log_on = 1;
  endtask

  function automatic bit in_llr_area(vol_tb_job job, longint unsigned addr);
    /*verilator no_inline_task*/
    return addr >= job.llr_addr && addr < job.llr_addr + 64'(job.llr_area);
  endfunction

  // Cycle of the job's last LLR write response, 0 if none was seen
  function automatic longint unsigned last_llr_response(vol_tb_job job);
    /*verilator no_inline_task*/
    longint unsigned last = 0;
    foreach (end_aw_addr[k]) begin
      if (in_llr_area(job, end_aw_addr[k]) && k < end_b_cycle.size() && end_b_cycle[k] > last) begin
        last = end_b_cycle[k];
      end
    end
    return last;
  endfunction

  // Cycles from the job's last LLR response to its status address, -1 if either is missing
  function automatic longint end_delay(vol_tb_job job);
    /*verilator no_inline_task*/
    longint unsigned last = last_llr_response(job);
    if (last == 0 || !end_presented.exists(job.status_addr)) return -1;
    return longint'(end_presented[job.status_addr]) - longint'(last);
  endfunction

  // Beats of the LLR bursts accepted by the given cycle whose last beat was not sent before it
  function automatic int beats_on_bus(vol_tb_job jobs[$], longint unsigned at);
    /*verilator no_inline_task*/
    int beats = 0;
    foreach (end_aw_addr[k]) begin
      bit llr = 0;
      foreach (jobs[j]) llr |= in_llr_area(jobs[j], end_aw_addr[k]);
      if (!llr || end_aw_cycle[k] > at) continue;
      if (k >= end_last_cycle.size() || end_last_cycle[k] >= at) beats += end_aw_beats[k];
    end
    return beats;
  endfunction

  function automatic vol_tb_job end_job(int nsc, int nsym);
    /*verilator no_inline_task*/
    vol_tb_job job = new();
    job.encode(1, 2, 0, 0, 0, 0, nsc, nsym);
    job.scale = 'h10;
    gen.place(job);
    gen.fill(job);
    return job;
  endfunction

  // Ten jobs pushed back to back, each against the same job run alone
  task automatic end_order_stream(input int nsc, input int nsym);
    /*verilator no_inline_task*/
    vol_tb_job lone = end_job(nsc, nsym);
    vol_tb_job jobs[$];
    longint lone_delay;

    // Measure a job alone
    reset_all();
    set_mem_fixed(60);
    mem_cfg.write_latency = 4;
    start_block();
    end_log_clear();
    submit(lone);
    wait_jobs();
    if (hung) return;
    check_pending();
    lone_delay = end_delay(lone);
    $display("[%0d] NSC %0d NSYM %0d alone: status address %0d cycles after the last LLR response",
             cycle, nsc, nsym, lone_delay);
    check(group, lone_delay >= 0, $sformatf(
          "NSC %0d NSYM %0d: no LLR response or status address seen for the lone job", nsc, nsym));

    // Push ten jobs as fast as the registers are written
    reset_all();
    set_mem_fixed(60);
    mem_cfg.write_latency = 4;
    start_block();
    end_log_clear();
    for (int i = 0; i < 10; i++) jobs.push_back(end_job(nsc, nsym));
    foreach (jobs[i]) submit(jobs[i]);
    wait_jobs();
    if (hung) return;
    check_pending();
    foreach (jobs[i]) begin
      longint delay = end_delay(jobs[i]);
      longint unsigned last = last_llr_response(jobs[i]);
      int beats = beats_on_bus(jobs, last);
      $display("[%0d] NSC %0d NSYM %0d job %0d: status address %0d cycles after %s, bound %0d",
               cycle, nsc, nsym, i, delay, "the last LLR response", lone_delay + beats);
      check(group, delay >= 0 && delay <= lone_delay + beats, $sformatf(
            "test %s seed %0d, NSC %0d NSYM %0d, job %0d of 10: %s %0d, %s +%0d, bound %0d (%0d + %0d)",
            test_name, test_seed, nsc, nsym, i, "last LLR response at cycle", last,
            "status address at", delay, lone_delay + beats, lone_delay, beats));
    end
    end_log_on = 0;
  endtask

  task automatic test_end_order();
    /*verilator no_inline_task*/
    group = "tb_end_order";
    $display("[%0d] status writes of a stream against a lone job", cycle);
    end_order_stream(24, 2);
    end_order_stream(12, 4);
  endtask

  // Job of one shape with random data, for the history test
  function automatic vol_tb_job history_job(string kind);
    /*verilator no_inline_task*/
    vol_tb_job job = new();
    if (kind == "X") begin
      job.encode(2, 2, 2, 0, 0, 0, 36, 1);
    end else if (kind == "Y") begin
      job.encode(2, 2, 1, 0, 0, 0, 12, 1);
      job.set_trellis(4, 2, 0);
    end else if (kind == "T") begin
      job.encode(2, 3, 3, 0, 0, 0, 48, 1);
      job.set_trellis(1, 16, 0);
    end else begin
      job.encode(2, 2, 0, 2, 0, 0, 12, 1);
    end
    job.scale = 'h10;
    gen.place(job);
    gen.fill(job);
    return job;
  endfunction

  // Run each job alone in the given order, and compare each measured run with the first
  task automatic history_sequence(input string order, input string measured);
    /*verilator no_inline_task*/
    int first_cycles = -1;
    longint first_delay = -1;
    string previous = "reset";
    $display("[%0d] jobs %s alone, %s measured", cycle, order, measured);
    reset_all();
    set_mem_fixed(40);
    mem_cfg.write_latency = 4;
    start_block();
    end_log_clear();
    for (int i = 0; i < order.len(); i++) begin
      string kind = order.substr(i, i);
      vol_tb_job job = history_job(kind);
      longint unsigned push_cycle;
      longint delay;
      submit(job);
      push_cycle = cycle;
      wait_jobs();
      if (hung) return;
      check_pending();
      repeat (30) @(negedge clk);
      delay = -1;
      if (end_presented.exists(job.status_addr)) begin
        delay = longint'(end_presented[job.status_addr] - push_cycle);
      end
      $display("[%0d] %s after %s: CYCLES %0d, status address %0d cycles after the push", cycle, kind,
               previous, job.cycles, delay);
      if (kind == measured) begin
        if (first_cycles < 0) begin
          first_cycles = int'(job.cycles);
          first_delay  = delay;
        end
        check(group, int'(job.cycles) == first_cycles && delay == first_delay && delay > 0, $sformatf(
              "test %s seed %0d, %s after %s: CYCLES %0d, status address at +%0d, %s %0d and +%0d",
              test_name, test_seed, job.describe(), previous, job.cycles, delay, "first run",
              first_cycles, first_delay));
      end
      previous = kind;
    end
    expect_irq(4'h1);
    end_log_on = 0;
  endtask

  task automatic test_mode_history();
    /*verilator no_inline_task*/
    group = "tb_mode_history";
    $display("[%0d] time of a lone job after jobs of other modes", cycle);
    history_sequence("XXYXLXYLX", "X");
    history_sequence("TTXTLTXLT", "T");
  endtask
