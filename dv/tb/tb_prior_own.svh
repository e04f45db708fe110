// Own a priori LLR of a bit

  // Own bits compared, moved by more than 1 and the largest move, per mode
  int own_compared[3];
  int own_moved[3];
  int own_largest[3];

  // Draw a nonzero a priori byte, a rail, a small value or any other
  function automatic int own_value();
    /*verilator no_inline_task*/
    int rails[3] = '{127, -127, -128};
    int pick = gen.rng.range(0, 99);
    int value;
    if (pick < 15) return rails[gen.rng.range(0, 2)];
    if (pick < 40) return gen.rng.chance(50) ? gen.rng.range(1, 8) : -gen.rng.range(1, 8);
    do value = gen.rng.range(-128, 127); while (value == 0);
    return value;
  endfunction

  // Job with a priori input whose bytes are all 0. Trellis jobs keep the purge off, because the
  // purge threshold holds the reference layer's own prior costs, so a bit's byte can change which
  // paths survive.
  function automatic vol_tb_job own_job(int nt, int nr, int modulation, int mode, int u, int p,
                                        int nsc, int scale);
    /*verilator no_inline_task*/
    vol_tb_job job = new();
    job.encode(nt, nr, modulation, mode, 0, 1, nsc, 1);
    if (mode == 1) job.set_trellis(u, p, 0);
    job.scale = scale;
    gen.place(job);
    for (int i = 0; i < job.llr_bytes(); i++) vol_mem_wr(job.la_addr + 64'(i), 8'h00);
    return job;
  endfunction

  // Same descriptor and inputs, with a priori bytes, LLR area and status record of its own
  function automatic vol_tb_job own_twin(vol_tb_job job);
    /*verilator no_inline_task*/
    vol_tb_job twin = new();
    twin.shape = job.shape;
    twin.trellis = job.trellis;
    twin.size = job.size;
    twin.scale = job.scale;
    twin.decode();
    twin.tag = gen.next_tag;
    gen.next_tag = (gen.next_tag + 1) & 'hFFFF;
    twin.ch_addr = job.ch_addr;
    twin.grp_addr = job.grp_addr;
    twin.y_addr = job.y_addr;
    twin.la_addr = gen.alloc(twin.llr_bytes());
    twin.llr_area = twin.llr_bytes();
    twin.llr_addr = gen.alloc(twin.llr_area);
    twin.status_addr = gen.alloc(32);
    for (int i = 0; i < twin.llr_bytes(); i++) vol_mem_wr(twin.la_addr + 64'(i), 8'h00);
    return twin;
  endfunction

  // Write group records with the given covariance diagonal on all four antennas and zero exponents
  function automatic void own_groups(vol_tb_job job, int diagonal);
    /*verilator no_inline_task*/
    for (int g = 0; g < job.num_groups(); g++) begin
      longint unsigned base = job.grp_addr + 64'(g * 64);
      for (int b = 0; b < 64; b++) vol_mem_wr(base + 64'(b), 8'h00);
      for (int r = 0; r < 4; r++) gen.put16(base + 64'(2 * r), diagonal);
    end
  endfunction

  // Bit k of the axis bits of level j, from the constellation mapping
  function automatic int own_level_bit(int j, int bits_axis, int k);
    /*verilator no_inline_task*/
    int levels = 1 << bits_axis;
    for (int pattern = 0; pattern < levels; pattern++) begin
      if (pam_amplitude(pattern, bits_axis) == 2 * j - (levels - 1)) return int'(pattern[k]);
    end
    return 0;
  endfunction

  // Draw channels and samples that put the best candidate of the disfavoured value of each RE's
  // own bit just below the metric ceiling, and write the own byte of each RE into the twin
  function automatic void own_fill(vol_tb_job job, vol_tb_job twin, real channel_rms, real n0);
    /*verilator no_inline_task*/
    int bits_axis = job.q / 2;
    int levels = 1 << bits_axis;
    real cq2 = 3.0 / (2.0 * real'((1 << job.q) - 1));
    real cq = $sqrt(cq2);
    real scale4 = 1.0;
    real mant;
    real k_in;
    real h_re[][4][4];
    real h_im[][4][4];

    // Take the metric scale 4^e and the mantissa of the noise level
    while (scale4 * 4.0 <= n0) scale4 *= 4.0;
    mant = n0 / scale4;
    k_in = 16.0 * mant / real'(job.scale);

    // Draw and write the channel entries
    h_re = new[job.num_est()];
    h_im = new[job.num_est()];
    for (int e = 0; e < job.num_est(); e++) begin
      longint unsigned base = job.ch_addr + 64'(e * job.entry_bytes());
      for (int b = 0; b < job.entry_bytes(); b++) vol_mem_wr(base + 64'(b), 8'h00);
      for (int l = 0; l < job.nt; l++) begin
        for (int r = 0; r < job.nr; r++) begin
          int offset = (l * job.nr + r) * 4;
          h_re[e][r][l] = real'(gen.sat16(channel_rms * 0.7071 * gen.rng.normal()));
          h_im[e][r][l] = real'(gen.sat16(channel_rms * 0.7071 * gen.rng.normal()));
          gen.put16(base + 64'(offset), int'(h_re[e][r][l]));
          gen.put16(base + 64'(offset) + 2, int'(h_im[e][r][l]));
        end
      end
    end

    for (int re = 0; re < job.num_re(); re++) begin
      int e = (re % job.nsc) >> job.density;
      int own_layer = gen.rng.range(0, job.nt - 1);
      int own_bit = gen.rng.range(0, job.q - 1);
      int own_index = (re * job.nt + own_layer) * job.q + own_bit;
      int own_axis = own_bit % 2;
      int value = own_value();
      int disfavoured = value > 0 ? 1 : 0;
      bit is_dis[16];
      int far_layer;
      int far_axis;
      int side;
      int outer;
      real gain[4];
      real shrink[4];
      real pos[4][2];
      real target;
      real rest = 0.0;
      real width;

      // Weigh each layer by its metric gain, in linear mode by its post-detection SINR
      for (int l = 0; l < job.nt; l++) begin
        real power = 0.0;
        for (int r = 0; r < job.nr; r++) begin
          power += h_re[e][r][l] * h_re[e][r][l] + h_im[e][r][l] * h_im[e][r][l];
        end
        gain[l]   = cq2 * (power + n0) / scale4;
        shrink[l] = power / (power + n0);
        if (job.mode == 2) begin
          gain[l]   = cq2 * power / scale4;
          shrink[l] = 1.0;
        end
      end
      if (job.mode == 2 && job.nt == 2) begin
        real g00 = 1.0;
        real g11 = 1.0;
        real g01_re = 0.0;
        real g01_im = 0.0;
        real det;
        for (int r = 0; r < job.nr; r++) begin
          g00 += (h_re[e][r][0] ** 2 + h_im[e][r][0] ** 2) / n0;
          g11 += (h_re[e][r][1] ** 2 + h_im[e][r][1] ** 2) / n0;
          g01_re += (h_re[e][r][0] * h_re[e][r][1] + h_im[e][r][0] * h_im[e][r][1]) / n0;
          g01_im += (h_re[e][r][0] * h_im[e][r][1] - h_im[e][r][0] * h_re[e][r][1]) / n0;
        end
        det = g00 * g11 - g01_re * g01_re - g01_im * g01_im;
        gain[0] = cq2 * mant * (det / g11 - 1.0);
        gain[1] = cq2 * mant * (det / g00 - 1.0);
      end

      // Write the own byte and mark the levels of the value that it disfavours
      vol_mem_wr(twin.la_addr + 64'(own_index), 8'(value));
      for (int j = 0; j < levels; j++) begin
        is_dis[j] = own_level_bit(j, bits_axis, own_bit / 2) == disfavoured;
      end

      // Place every axis near a level, the own axis mostly near a disfavoured one
      for (int l = 0; l < job.nt; l++) begin
        for (int a = 0; a < 2; a++) begin
          pos[l][a] = real'(2 * gen.rng.range(0, levels - 1) - (levels - 1)) +
              0.8 * (2.0 * gen.rng.uniform() - 1.0);
        end
      end
      if (gen.rng.chance(75)) begin
        int j;
        do j = gen.rng.range(0, levels - 1); while (!is_dis[j]);
        pos[own_layer][own_axis] = real'(2 * j - (levels - 1)) +
            0.8 * (2.0 * gen.rng.uniform() - 1.0);
      end

      // Choose the far axis, the own one in linear mode, where the axes do not share a metric
      far_layer = own_layer;
      far_axis  = own_axis;
      if (job.mode != 2 && gen.rng.chance(50)) begin
        do begin
          far_layer = gen.rng.range(0, job.nt - 1);
          far_axis  = gen.rng.range(0, 1);
        end while (far_layer == own_layer && far_axis == own_axis);
      end

      // Add the least cost of the disfavoured value over every other axis
      for (int l = 0; l < job.nt; l++) begin
        for (int a = 0; a < 2; a++) begin
          real best = 1.0e30;
          if (l == far_layer && a == far_axis) continue;
          for (int j = 0; j < levels; j++) begin
            real level = real'(2 * j - (levels - 1));
            real cost = gain[l] * (level - pos[l][a]) ** 2;
            if (job.mode != 2)
              cost += mant * cq2 * real'((levels - 1) ** 2) - mant * cq2 * level ** 2;
            if (l == own_layer && a == own_axis && !is_dis[j]) continue;
            if (cost < best) best = cost;
          end
          rest += best;
        end
      end

      // Aim the candidate at a random depth below the ceiling, scaled to the own prior cost
      width  = real'(abs_int(value)) * k_in;
      target = 65536.0 - width * (1.6 * gen.rng.uniform() - 0.3);
      if (gen.rng.chance(20)) target = 65536.0 * (0.9 + 0.12 * gen.rng.uniform());

      // Place the far axis beyond its outer level on one side, the disfavoured one where it can be
      side = gen.rng.chance(50) ? 1 : -1;
      if (far_layer == own_layer && far_axis == own_axis) begin
        if (is_dis[levels-1] && !is_dis[0]) side = 1;
        if (is_dis[0] && !is_dis[levels-1]) side = -1;
        outer = side > 0 ? levels - 1 : 0;
        while (!is_dis[outer]) outer -= side;
      end else begin
        outer = side > 0 ? levels - 1 : 0;
      end
      begin
        real level = real'(2 * outer - (levels - 1));
        real bias = job.mode == 2 ? 0.0 : mant * cq2 * (real'((levels - 1) ** 2) - level ** 2);
        real room = target - rest - bias;
        real distance = room > 0.0 ? $sqrt(room / gain[far_layer]) : 0.0;
        pos[far_layer][far_axis] = level + real'(side) * distance;
        if (job.mode == 2 && pos[far_layer][far_axis] > 31.5) pos[far_layer][far_axis] = 31.5;
        if (job.mode == 2 && pos[far_layer][far_axis] < -31.5) pos[far_layer][far_axis] = -31.5;
      end

      // Write y = Hq x with the estimate undone from its MMSE shrink
      for (int r = 0; r < job.nr; r++) begin
        real y_re = 0.0;
        real y_im = 0.0;
        int offset = (re * job.nr + r) * 4;
        longint unsigned addr = job.y_addr + 64'(offset);
        for (int l = 0; l < job.nt; l++) begin
          real x_re = pos[l][0] / shrink[l];
          real x_im = pos[l][1] / shrink[l];
          y_re += cq * (h_re[e][r][l] * x_re - h_im[e][r][l] * x_im);
          y_im += cq * (h_re[e][r][l] * x_im + h_im[e][r][l] * x_re);
        end
        if (y_re > 32000.0) y_re = 32000.0;
        if (y_re < -32000.0) y_re = -32000.0;
        if (y_im > 32000.0) y_im = 32000.0;
        if (y_im < -32000.0) y_im = -32000.0;
        gen.put16(addr, int'(y_re));
        gen.put16(addr + 2, int'(y_im));
      end
    end
  endfunction

  // Compare the bit of each RE's nonzero byte between the twin and the job without a priori bytes
  function automatic void own_compare(string name, vol_tb_job base, vol_tb_job twin);
    /*verilator no_inline_task*/
    int per_re = base.nt * base.q;
    int moved = 0;
    int largest = 0;
    int model_moved = 0;
    int marked = 0;
    string first = "";
    for (int re = 0; re < base.num_re(); re++) begin
      int own = -1;
      int count = 0;
      int value = 0;
      int plain;
      int extrinsic;
      int model_plain;
      int model_extrinsic;
      int move;
      for (int i = 0; i < per_re; i++) begin
        int byte_value = signed_byte(int'(vol_mem_rd(twin.la_addr + 64'(re * per_re + i))));
        if (byte_value != 0) begin
          own   = i;
          value = byte_value;
          count++;
        end
      end
      if (count != 1) begin
        marked++;
        continue;
      end
      plain = signed_byte(int'(vol_mem_rd(base.llr_addr + 64'(re * per_re + own))));
      extrinsic = signed_byte(int'(vol_mem_rd(twin.llr_addr + 64'(re * per_re + own))));
      model_plain = signed_byte(vol_exp_rd(base.llr_addr + 64'(re * per_re + own)));
      model_extrinsic = signed_byte(vol_exp_rd(twin.llr_addr + 64'(re * per_re + own)));
      move = abs_int(extrinsic - plain);
      if (move > largest) largest = move;
      if (abs_int(model_extrinsic - model_plain) > 1) model_moved++;
      if (move > 1) begin
        if (moved == 0) begin
          first = $sformatf(
              "RE %0d layer %0d bit %0d: %0d without and %0d with own byte %0d (model %0d and %0d)",
              re,
              own / base.q,
              own % base.q,
              plain,
              extrinsic,
              value,
              model_plain,
              model_extrinsic
          );
        end
        moved++;
      end
    end
    own_compared[base.mode] += base.num_re();
    own_moved[base.mode] += moved;
    if (largest > own_largest[base.mode]) own_largest[base.mode] = largest;
    $display(
        "[%0d] %s: %0d own bits, %0d moved by more than 1 (%0d in the model), largest move %0d",
        cycle, name, base.num_re(), moved, model_moved, largest);
    check(group, marked == 0, $sformatf(
          "%s: %0d REs without exactly one nonzero a priori byte", name, marked));
    check(group, moved == 0, $sformatf(
          "test %s seed %0d, %s, %s: %0d of %0d bits move with their own a priori byte, first %s",
          test_name,
          test_seed,
          name,
          twin.describe(),
          moved,
          base.num_re(),
          first
          ));
  endfunction

  // Run the job and its twins, check every byte against the model and each twin's own bits
  task automatic own_run(string name, vol_tb_job base, vol_tb_job twins[$]);
    /*verilator no_inline_task*/
    $display("[%0d] %s: %s, %0d twins with one nonzero a priori byte per RE", cycle, name,
             base.describe(), twins.size());
    submit(base);
    foreach (twins[i]) submit(twins[i]);
    wait_jobs();
    if (hung) return;
    check_pending();
    foreach (twins[i]) own_compare(name, base, twins[i]);
  endtask

  // Run the filed 1x2 QPSK exact job, one channel and sample on every subcarrier, in five patterns
  task automatic own_filed_case();
    /*verilator no_inline_task*/
    int patterns[4][2] = '{'{0, 100}, '{0, -100}, '{60, 0}, '{100, 0}};
    vol_tb_job base = own_job(1, 2, 0, 0, 1, 1, 12, 128);
    vol_tb_job twins[$];
    own_groups(base, 1000);
    for (int e = 0; e < base.num_est(); e++) begin
      longint unsigned entry = base.ch_addr + 64'(e * base.entry_bytes());
      for (int b = 0; b < base.entry_bytes(); b++) vol_mem_wr(entry + 64'(b), 8'h00);
      gen.put16(entry, -10);
      gen.put16(entry + 2, 210);
      gen.put16(entry + 4, 0);
      gen.put16(entry + 6, 470);
    end
    for (int re = 0; re < base.num_re(); re++) begin
      longint unsigned sample = base.y_addr + 64'(re * 8);
      gen.put16(sample, 20900);
      gen.put16(sample + 2, 12500);
      gen.put16(sample + 4, 3700);
      gen.put16(sample + 6, -5600);
    end
    foreach (patterns[k]) begin
      vol_tb_job twin = own_twin(base);
      for (int re = 0; re < base.num_re(); re++) begin
        vol_mem_wr(twin.la_addr + 64'(2 * re), 8'(patterns[k][0]));
        vol_mem_wr(twin.la_addr + 64'(2 * re + 1), 8'(patterns[k][1]));
      end
      twins.push_back(twin);
    end
    own_run("exact, filed case", base, twins);
  endtask

  // Random job of one shape with far samples, a small or strong channel and a clamped noise level
  task automatic own_random_case(input int nt, input int nr, input int modulation, input int mode,
                                 input int u, input int p, input int scale, input real n0);
    /*verilator no_inline_task*/
    vol_tb_job base = own_job(nt, nr, modulation, mode, u, p, 48, scale);
    vol_tb_job twin = own_twin(base);
    vol_tb_job twins[$];
    real levels = real'(1 << (modulation + 1));
    real cq2 = 3.0 / (2.0 * real'((1 << (2 * modulation + 2)) - 1));
    real channel_rms = 30.0 * $pow(20.0, gen.rng.uniform());

    // Give linear mode a channel whose estimate reaches the ceiling inside its range
    if (mode == 2) begin
      real room = 30.0 - levels;
      real power = 65536.0 * 1024.0 / (cq2 * room * room) * (1.5 + 2.5 * gen.rng.uniform());
      if (nt > 1) power *= 2.0;
      channel_rms = $sqrt(power / real'(nr));
    end
    own_groups(base, 1000);
    own_fill(base, twin, channel_rms, n0);
    twins.push_back(twin);
    own_run($sformatf("%s, channel rms %0d, N0 %0d", mode_names[mode], int'(channel_rms), int'(n0)),
            base, twins);
  endtask

  task automatic test_prior_own();
    /*verilator no_inline_task*/
    // NT, NR, MOD, mode, U and P of each shape
    int shapes[18][6] = '{
        '{1, 2, 0, 0, 1, 1},
        '{1, 3, 1, 0, 1, 1},
        '{1, 4, 2, 0, 1, 1},
        '{2, 4, 0, 0, 1, 1},
        '{2, 3, 1, 0, 1, 1},
        '{2, 4, 3, 0, 1, 1},
        '{1, 2, 0, 1, 4, 1},
        '{2, 3, 0, 1, 1, 4},
        '{2, 4, 0, 1, 4, 2},
        '{2, 4, 1, 1, 4, 4},
        '{2, 2, 1, 1, 16, 1},
        '{3, 4, 0, 1, 2, 8},
        '{4, 4, 0, 1, 4, 4},
        '{1, 2, 0, 2, 1, 1},
        '{1, 3, 1, 2, 1, 1},
        '{1, 4, 2, 2, 1, 1},
        '{2, 4, 0, 2, 1, 1},
        '{2, 4, 1, 2, 1, 1}
    };
    int scales[8] = '{1, 2, 4, 8, 16, 32, 128, 3};
    int floors[3] = '{'h040000, 'h0A0000, 'h0F8000};
    group = "tb_prior_own";
    own_compared = '{default: 0};
    own_moved = '{default: 0};
    own_largest = '{default: 0};
    trellis_lanes();
    $display("[%0d] output of a bit against its own a priori byte", cycle);

    // Run the filed case at its memory timing and reset values
    reset_all();
    set_mem_fixed(20);
    mem_cfg.write_latency = 2;
    start_block();
    own_filed_case();
    if (hung) return;

    // Run every shape once per clamped noise level, with random bus timing
    set_mem_random(70, 30);
    foreach (floors[f]) begin
      set_globals(0, floors[f], 'h400, 'h7FFF, 1);
      foreach (shapes[i]) begin
        int scale = scales[gen.rng.range(0, 7)];
        if (gen.rng.chance(15)) scale = gen.rng.range(1, 255);
        own_random_case(shapes[i][0], shapes[i][1], shapes[i][2], shapes[i][3], shapes[i][4],
                        shapes[i][5], scale, real'(floors[f]) / 256.0);
        if (hung) return;
      end
    end

    // Report the own bits of each mode
    foreach (mode_names[m]) begin
      $display("[%0d] %s: %0d own bits, %0d moved by more than 1, largest move %0d", cycle,
               mode_names[m], own_compared[m], own_moved[m], own_largest[m]);
    end
    expect_irq(4'h1);
  endtask
