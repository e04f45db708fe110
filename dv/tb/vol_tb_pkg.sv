// Top-level testbench support

package vol_tb_pkg;

  import vol_pkg::*;

  // ---------------------------------------------------------------------------
  // Reference model and memory image
  // ---------------------------------------------------------------------------

  import "DPI-C" function void vol_mem_clear();
  import "DPI-C" function void vol_mem_wr(
    input longint unsigned addr,
    input byte unsigned data
  );
  import "DPI-C" function byte unsigned vol_mem_rd(input longint unsigned addr);
  import "DPI-C" function void vol_exp_clear();
  import "DPI-C" function int vol_exp_rd(input longint unsigned addr);
  import "DPI-C" function int vol_model_job(
    input int unsigned job_tag,
    input int unsigned job_shape,
    input int unsigned job_trellis,
    input int unsigned job_size,
    input int unsigned job_scale,
    input longint unsigned ch_addr,
    input longint unsigned grp_addr,
    input longint unsigned y_addr,
    input longint unsigned la_addr,
    input longint unsigned llr_addr,
    input longint unsigned status_addr,
    input int unsigned pivot_floor,
    input int unsigned n0_floor,
    input int unsigned cov_load,
    input int unsigned clip_level,
    input int unsigned clip_shift,
    input int unsigned rd_err_mask
  );
  import "DPI-C" function int vol_model_last_field();
  import "DPI-C" function int vol_model_job_float(
    input int unsigned job_tag,
    input int unsigned job_shape,
    input int unsigned job_trellis,
    input int unsigned job_size,
    input int unsigned job_scale,
    input longint unsigned ch_addr,
    input longint unsigned grp_addr,
    input longint unsigned y_addr,
    input longint unsigned la_addr,
    input longint unsigned llr_addr,
    input longint unsigned status_addr,
    input int unsigned pivot_floor,
    input int unsigned n0_floor,
    input int unsigned cov_load,
    input int unsigned clip_level,
    input int unsigned clip_shift,
    input int unsigned rd_err_mask
  );
  import "DPI-C" function real vol_expf_rd(input longint unsigned addr);
  import "DPI-C" function void vol_dpi_set_exhaustive(input int on);

  // ---------------------------------------------------------------------------
  // Check bookkeeping
  // ---------------------------------------------------------------------------

  string test_name = "tb";
  int unsigned test_seed = 1;
  longint unsigned cycle = 0;

  int pass_count[string];
  int fail_count[string];
  string group_order[$];

  function automatic void note_group(string group);
    if (!pass_count.exists(group)) begin
      pass_count[group] = 0;
      fail_count[group] = 0;
      group_order.push_back(group);
    end
  endfunction

  function automatic void check(string group, bit ok, string what);
    note_group(group);
    if (ok) begin
      pass_count[group]++;
    end else begin
      fail_count[group]++;
      $display("FAIL %s: %s (test %s, seed %0d, cycle %0d)", group, what, test_name, test_seed,
               cycle);
    end
  endfunction

  function automatic int total_failed();
    int n = 0;
    foreach (group_order[i]) n += fail_count[group_order[i]];
    return n;
  endfunction

  function automatic void print_summary();
    int passed = 0;
    int failed = 0;
    foreach (group_order[i]) begin
      $display("%s: %0d passed, %0d failed", group_order[i], pass_count[group_order[i]],
               fail_count[group_order[i]]);
      passed += pass_count[group_order[i]];
      failed += fail_count[group_order[i]];
    end
    $display("tb summary: %0d passed, %0d failed", passed, failed);
  endfunction

  // ---------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------

  // Use an explicit generator so that both simulators draw the same stream
  class vol_tb_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
    endfunction

    function automatic int unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[63:32];
    endfunction

    // Uniform integer in lo..hi
    function automatic int range(int lo, int hi);
      if (hi <= lo) return lo;
      return lo + int'(next() % (hi - lo + 1));
    endfunction

    function automatic bit chance(int percent);
      return (next() % 100) < percent;
    endfunction

    function automatic real uniform();
      return real'(next()) / 4294967296.0;
    endfunction

    // Approximate normal deviate, sum of twelve uniforms
    function automatic real normal();
      real sum = 0.0;
      for (int i = 0; i < 12; i++) sum += uniform();
      return sum - 6.0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Memory model control, shared with vol_tb_axi_mem
  // ---------------------------------------------------------------------------

  typedef struct {
    bit fixed;  // fixed latency, no backpressure
    int unsigned fixed_latency;
    int unsigned write_latency;  // write responses in fixed mode, 0 to take fixed_latency
    int unsigned latency_min;
    int unsigned latency_max;
    int unsigned ready_percent;  // chance of each ready per cycle
    int unsigned valid_percent;  // chance of presenting an R beat or B response
    int unsigned write_extra_min;  // added to the latency of write responses
    int unsigned write_extra_max;
    int unsigned b_percent;  // chance of presenting a B response, 0 to follow valid_percent
    bit aw_after_w;  // hold AWREADY until the burst's first WVALID has been seen
    longint unsigned seed;
  } vol_tb_mem_cfg_t;

  typedef struct {
    bit armed;
    bit fired;
    longint unsigned lo;  // target address range [lo, hi)
    longint unsigned hi;
    int unsigned skip;  // matching bursts to let pass first
    int unsigned beat;  // read beat index, clamped to the burst length
    logic [1:0] resp;
    longint unsigned burst_addr;
    int unsigned burst_len;
    longint unsigned fire_cycle;
  } vol_tb_err_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    int unsigned tag;
    bit status;
    longint unsigned first_write;  // cycles of the first and last byte written, 0 for none
    longint unsigned last_write;
  } vol_tb_region_t;

  vol_tb_mem_cfg_t mem_cfg = '{
      fixed: 0,
      fixed_latency: 100,
      write_latency: 0,
      latency_min: 2,
      latency_max: 40,
      ready_percent: 70,
      valid_percent: 80,
      write_extra_min: 0,
      write_extra_max: 0,
      b_percent: 0,
      aw_after_w: 0,
      seed: 1
  };
  bit mem_reseed = 0;
  vol_tb_err_t rd_err;
  vol_tb_err_t wr_err;
  vol_tb_err_t st_err;  // status record writes only

  // Write bookkeeping of the memory model
  int unsigned write_count[longint unsigned];
  vol_tb_region_t regions[$];
  int unsigned stray_writes = 0;
  string stray_first = "";
  int unsigned late_writes = 0;
  int unsigned late_addresses = 0;  // failing job's LLR addresses after its write error
  int unsigned protocol_errors = 0;
  string protocol_first = "";

  // Write channel order over the run
  int unsigned write_bursts_total = 0;
  int unsigned write_bursts_held = 0;  // address held until the first WVALID
  int unsigned aw_after_data = 0;  // address accepted after the first data beat

  // Status record writes in completion order (B handshake)
  longint unsigned status_done_addr[$];
  longint unsigned status_done_cycle[$];

  // Handshake trace
  longint unsigned trace_hash = 0;
  int unsigned trace_events = 0;
  longint unsigned trace_base = 0;

  // Live state for the reset test
  int unsigned reads_outstanding = 0;
  int unsigned write_beats_open = 0;
  int unsigned write_bursts_open = 0;

  function automatic void protocol_error(string what);
    protocol_errors++;
    if (protocol_first == "") protocol_first = what;
    $display("AXI protocol error at cycle %0d: %s", cycle, what);
  endfunction

  // Fold one handshake into the trace, at its cycle since the last clear
  function automatic void trace_add(int kind, longint unsigned value);
    longint unsigned word = {8'(kind), 56'(cycle - trace_base)} ^ (value << 3);
    trace_hash = (trace_hash ^ word) * 64'h0000_0100_0000_01B3;
    trace_events++;
  endfunction

  function automatic void trace_clear();
    trace_hash   = 64'hCBF2_9CE4_8422_2325;
    trace_events = 0;
    trace_base   = cycle;
  endfunction

  function automatic void disarm_errors();
    rd_err = '{default: 0};
    wr_err = '{default: 0};
    st_err = '{default: 0};
  endfunction

  // ---------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------

  class vol_tb_job;
    // Register words as software writes them
    int unsigned tag;
    int unsigned shape;
    int unsigned trellis;
    int unsigned size;
    int unsigned scale;
    longint unsigned ch_addr;
    longint unsigned grp_addr;
    longint unsigned y_addr;
    longint unsigned la_addr;
    longint unsigned llr_addr;
    longint unsigned status_addr;

    // Decoded shape
    int nt;
    int nr;
    int modulation;
    int mode;
    int density;
    bit apriori;
    bit purge;
    int u;
    int p;
    int nsc;
    int nsym;
    int q;

    // Expected outcome
    int exp_code;
    int exp_field;
    int model_code;
    int model_field;
    bit read_error;
    bit write_error;
    bit status_error;
    longint unsigned err_addr;

    int llr_area;  // bytes of the LLR area as placed

    // Result
    int unsigned cycles;
    longint unsigned end_cycle;

    // Labels sent, RE-major then layer, when the generator keeps them
    int tx_label[$];

    function int num_re();
      return nsc * nsym;
    endfunction

    function int num_est();
      return nsc >> density;
    endfunction

    function int num_groups();
      return (nsc + GroupSc - 1) / GroupSc;
    endfunction

    function int llr_bytes();
      return num_re() * nt * q;
    endfunction

    function int entry_bytes();
      return (nr * nt <= 8) ? 32 : 64;
    endfunction

    function void decode();
      nt = shape & 7;
      nr = (shape >> 4) & 7;
      modulation = (shape >> 8) & 3;
      mode = (shape >> 12) & 3;
      density = (shape >> 16) & 3;
      apriori = shape[20];
      purge = shape[21];
      u = trellis & 'h1F;
      p = (trellis >> 8) & 'h1F;
      nsc = size & 'hFFF;
      nsym = (size >> 16) & 'hF;
      q = 2 * (modulation + 1);
    endfunction

    function void encode(int nt_value, int nr_value, int mod_value, int mode_value,
                         int density_value, bit apriori_value, int nsc_value, int nsym_value);
      shape = (nt_value & 7) | ((nr_value & 7) << 4) | ((mod_value & 3) << 8) |
          ((mode_value & 3) << 12) | ((density_value & 3) << 16) | (int'(apriori_value) << 20);
      size = (nsc_value & 'hFFF) | ((nsym_value & 'hF) << 16);
      decode();
    endfunction

    // Switch the job to trellis mode
    function void set_trellis(int u_value, int p_value, bit purge_value);
      trellis = (u_value & 'h1F) | ((p_value & 'h1F) << 8);
      shape   = (shape & ~32'h0020_3000) | 32'h0000_1000 | (int'(purge_value) << 21);
      decode();
    endfunction

    // RE slot with the given number of metric lanes
    function int slot(int lanes);
      int steps[4][4] = '{'{1, 0, 0, 0}, '{2, 2, 0, 0}, '{2, 3, 3, 0}, '{2, 2, 4, 4}};
      int m = 1 << q;
      int slots = 1;
      int passes = 0;
      if (mode != 1 || nt < 1 || nt > 4) return 4;
      for (int d = 0; d < nt; d++) begin
        int padded = 1;
        while (padded < slots) padded *= 2;
        passes += steps[nt-1][d] * ((padded * m + lanes - 1) / lanes);
        slots = (slots * m < u * p) ? slots * m : u * p;
      end
      return passes > 4 ? passes : 4;
    endfunction

    function string describe();
      if (mode == 1) begin
        return $sformatf(
            "tag %0d Nt %0d Nr %0d mod %0d trellis U %0d P %0d purge %0d density %0d apriori %0d NSC %0d NSYM %0d scale %0d",
            tag,
            nt,
            nr,
            modulation,
            u,
            p,
            purge,
            density,
            apriori,
            nsc,
            nsym,
            scale
        );
      end
      return $sformatf(
          "tag %0d Nt %0d Nr %0d mod %0d mode %0d density %0d apriori %0d NSC %0d NSYM %0d scale %0d",
          tag,
          nt,
          nr,
          modulation,
          mode,
          density,
          apriori,
          nsc,
          nsym,
          scale
      );
    endfunction

    // Descriptor checks in their numbered order; the first failing one is reported
    function int check_field();
      int m;
      bit reserved;
      m = 1 << q;
      if (nt < 1 || nt > 4) return 1;
      if (nr < 2 || nr > 4) return 2;
      if (mode == 3) return 3;
      if (density == 3) return 4;
      if (mode == 1) begin
        int u = trellis & 'h1F;
        int p = (trellis >> 8) & 'h1F;
        if (u == 0 || (u & (u - 1)) != 0 || u > m) return 5;
        if (p == 0 || u * p > 16) return 6;
      end
      if (nsc == 0 || nsc > 3276 || nsc % 12 != 0) return 7;
      if (nsym < 1 || nsym > 14) return 8;
      if ((scale & 'hFF) == 0) return 9;
      if (ch_addr[4:0] != 0) return 10;
      if (grp_addr[4:0] != 0) return 11;
      if (y_addr[4:0] != 0) return 12;
      if (apriori && la_addr[4:0] != 0) return 13;
      if (llr_addr[4:0] != 0) return 14;
      if (status_addr[4:0] != 0) return 15;
      reserved = (tag >> 16) != 0 || (shape & ~32'h0033_3377) != 0 ||
          (trellis & ~32'h0000_1F1F) != 0 || (size & ~32'h000F_0FFF) != 0 ||
          (scale & ~32'h0000_00FF) != 0;
      if (reserved) return 16;
      if (nt > nr) return 17;
      if (mode == 0 && nt > 2) return 18;
      return 0;
    endfunction
  endclass

  // Identifier of version 1.0, from the register map
  localparam logic [31:0] ExpectedId = 32'h564F_4C10;

  // ---------------------------------------------------------------------------
  // Status record
  // ---------------------------------------------------------------------------

  // Byte offsets of the per-job fields
  localparam int StatusClips = 6;
  localparam int StatusClamps = 8;
  localparam int StatusFloors = 10;
  localparam int StatusWhiten = 12;
  localparam int StatusErasures = 16;
  localparam int StatusWorstPivot = 20;
  localparam int StatusCycles = 24;
  localparam int StatusRecoveries = 28;

  // Per-job counters in the order of the CNT_ registers from CNT_CLIPS on
  localparam int CounterOffsets[6] = '{
      StatusClips,
      StatusClamps,
      StatusFloors,
      StatusErasures,
      StatusRecoveries,
      StatusWhiten
  };
  localparam int CounterBytes[6] = '{2, 2, 2, 4, 4, 2};

  // ---------------------------------------------------------------------------
  // Constellation, TS 38.211 section 5.1
  // ---------------------------------------------------------------------------

  function automatic int abs_int(int value);
    return value < 0 ? -value : value;
  endfunction

  // Odd amplitude of one axis; axis bit j is b(2j) on I and b(2j+1) on Q
  function automatic int pam_amplitude(int axis_bits, int bits_per_axis);
    int t = 1;
    for (int j = bits_per_axis - 1; j >= 1; j--) begin
      t = (1 << (bits_per_axis - j)) - (axis_bits[j] ? -t : t);
    end
    return axis_bits[0] ? -t : t;
  endfunction

  // ---------------------------------------------------------------------------
  // Job generator
  // ---------------------------------------------------------------------------

  // Noise covariance of a group: the default white noise with random off-diagonal
  // record entries, or a record that matches the drawn noise
  typedef enum int {
    CovPlain,
    CovCorrelated,
    CovNearSingular,
    CovIndefinite,
    CovZero,
    CovWhite
  } vol_tb_cov_e;

  // Lower Cholesky factor of a Hermitian positive definite matrix
  function automatic void cholesky(int n, real a_re[4][4], real a_im[4][4], output real l_re[4][4],
                                   output real l_im[4][4]);
    l_re = '{default: 0.0};
    l_im = '{default: 0.0};
    for (int j = 0; j < n; j++) begin
      real d = a_re[j][j];
      for (int k = 0; k < j; k++) d -= l_re[j][k] * l_re[j][k] + l_im[j][k] * l_im[j][k];
      l_re[j][j] = $sqrt(d > 0.0 ? d : 0.0);
      for (int i = j + 1; i < n; i++) begin
        real x_re = a_re[i][j];
        real x_im = a_im[i][j];
        for (int k = 0; k < j; k++) begin
          x_re -= l_re[i][k] * l_re[j][k] + l_im[i][k] * l_im[j][k];
          x_im -= l_im[i][k] * l_re[j][k] - l_re[i][k] * l_im[j][k];
        end
        l_re[i][j] = l_re[j][j] > 0.0 ? x_re / l_re[j][j] : 0.0;
        l_im[i][j] = l_re[j][j] > 0.0 ? x_im / l_re[j][j] : 0.0;
      end
    end
  endfunction

  class vol_tb_gen;
    vol_tb_rng rng;
    longint unsigned next_addr;
    int unsigned next_tag;
    int lanes = 256;

    // Settings of fill, all off by default
    bit set_noise;  // take noise_power, channel_rms and the exponents below
    real noise_power;  // N0 in squared channel LSBs
    real channel_rms;
    int channel_exponent;
    int cov_exponent;
    int sym_offset_lo = -1;  // symbol exponent minus channel exponent
    int sym_offset_hi = 1;
    bit noise_free;  // no noise and a zero covariance diagonal
    bit outer_only;  // corner points of the constellation only
    bit flat_gain;  // entries of magnitude channel_rms, layer 1 orthogonal to layer 0
    bit keep_labels;
    vol_tb_cov_e cov_kind = CovPlain;
    int column_edit;  // 1 zero, 2 copy of column_source, 3 scaled by column_gain
    int column_layer;
    int column_source;  // below column_layer
    real column_gain;

    function new(longint unsigned seed);
      rng = new(seed);
      next_addr = 64'h0000_0001_2000_0000;
      next_tag = 1;
    endfunction

    // Take a 32-byte aligned area, with a random gap so that areas fall anywhere in a 4 KB page
    function automatic longint unsigned alloc(int bytes);
      longint unsigned base;
      next_addr += 32 * rng.range(0, 40);
      base = next_addr;
      next_addr += 64'(unsigned'((bytes + 31) / 32 * 32));
      return base;
    endfunction

    function automatic void put16(longint unsigned addr, int value);
      vol_mem_wr(addr, 8'(value));
      vol_mem_wr(addr + 1, 8'(value >> 8));
    endfunction

    function automatic int sat16(real value);
      int v = int'(value);
      if (v > 32767) return 32767;
      if (v < -32768) return -32768;
      return v;
    endfunction

    // Random exact-mode shape
    function automatic vol_tb_job random_exact(int max_re);
      vol_tb_job job = new();
      int nsc_choices[6] = '{12, 24, 48, 60, 96, 108};
      int nsym_choices[3] = '{1, 2, 14};
      int nt_value;
      int nr_value;
      int nsc_value;
      int nsym_value;
      nt_value = rng.range(1, 2);
      nr_value = rng.range(2, 4);
      do begin
        nsc_value  = nsc_choices[rng.range(0, 5)];
        nsym_value = nsym_choices[rng.range(0, 2)];
      end while (nsc_value * nsym_value > max_re);
      job.encode(nt_value, nr_value, rng.range(0, 3), 0, rng.range(0, 2), rng.chance(50), nsc_value,
                 nsym_value);
      job.scale = random_scale();
      return job;
    endfunction

    function automatic int random_u(int modulation);
      return 1 << rng.range(0, (2 * modulation + 2) < 4 ? 2 * modulation + 2 : 4);
    endfunction

    // Trellis job of a given search shape and a random rest
    function automatic vol_tb_job trellis_job(int nt_value, int mod_value, int u_value, int p_value,
                                              bit purge_value, int nsc_value, int nsym_value);
      vol_tb_job job = new();
      job.encode(nt_value, rng.range(nt_value < 2 ? 2 : nt_value, 4), mod_value, 1, rng.range(0, 2),
                 rng.chance(50), nsc_value, nsym_value);
      job.set_trellis(u_value, p_value, purge_value);
      job.scale = random_scale();
      return job;
    endfunction

    // Random trellis shape whose detection fits the cycle budget, so big slots get small jobs
    function automatic vol_tb_job random_trellis(int max_cycles);
      vol_tb_job job;
      int nsc_choices[6] = '{12, 24, 48, 60, 96, 108};
      int nsym_choices[3] = '{1, 2, 14};
      int nt_value = rng.range(1, 4);
      int mod_value = rng.range(0, 3);
      int u_value = random_u(mod_value);
      int p_value = rng.range(1, 16 / u_value);
      job = trellis_job(nt_value, mod_value, u_value, p_value, rng.chance(50), 12, 1);
      for (int tries = 0; tries < 20; tries++) begin
        int nsc_value = nsc_choices[rng.range(0, 5)];
        int nsym_value = nsym_choices[rng.range(0, 2)];
        int cycles = nsc_value * nsym_value * job.slot(lanes);
        if (cycles <= max_cycles && cycles - 16 * nsc_value * nsym_value * nt_value <= 4000) begin
          job.size = (nsc_value & 'hFFF) | ((nsym_value & 'hF) << 16);
          job.decode();
          break;
        end
      end
      return job;
    endfunction

    function automatic int unsigned random_scale();
      int unsigned choices[6] = '{16, 8, 32, 4, 24, 64};
      if (rng.chance(20)) return rng.range(1, 255);
      return choices[rng.range(0, 5)];
    endfunction

    // Give the job its tag and memory areas
    function automatic void place(vol_tb_job job);
      job.tag = next_tag;
      next_tag = (next_tag + 1) & 'hFFFF;
      job.ch_addr = alloc(job.num_est() * job.entry_bytes());
      job.grp_addr = alloc(job.num_groups() * 64);
      job.y_addr = alloc(job.num_re() * job.nr * 4);
      job.la_addr = job.apriori ? alloc(job.llr_bytes()) : 64'h0;
      job.llr_area = job.llr_bytes();
      job.llr_addr = alloc(job.llr_area);
      job.status_addr = alloc(32);
    endfunction

    // Return to the default fill
    function automatic void clear_settings();
      set_noise = 0;
      sym_offset_lo = -1;
      sym_offset_hi = 1;
      noise_free = 0;
      outer_only = 0;
      flat_gain = 0;
      keep_labels = 0;
      cov_kind = CovPlain;
      column_edit = 0;
    endfunction

    // Covariance of one group with mean diagonal sigma2 (r_*), and the record's copy (w_*)
    function automatic void draw_covariance(int nr, real sigma2, output real r_re[4][4],
                                            output real r_im[4][4], output real w_re[4][4],
                                            output real w_im[4][4]);
      real b_re[4][4];
      real b_im[4][4];
      real g_re[4];
      real g_im[4];
      real trace = 0.0;
      r_re = '{default: 0.0};
      r_im = '{default: 0.0};
      for (int i = 0; i < nr; i++) begin
        g_re[i] = 0.7071 * rng.normal();
        g_im[i] = 0.7071 * rng.normal();
        for (int j = 0; j < nr; j++) begin
          b_re[i][j] = (i == j ? 1.0 : 0.0) + 0.6 * 0.7071 * rng.normal();
          b_im[i][j] = 0.6 * 0.7071 * rng.normal();
        end
      end

      // Form B B^H, or g g^H with a small loading
      for (int i = 0; i < nr; i++) begin
        for (int j = 0; j < nr; j++) begin
          if (cov_kind == CovCorrelated) begin
            for (int k = 0; k < nr; k++) begin
              r_re[i][j] += b_re[i][k] * b_re[j][k] + b_im[i][k] * b_im[j][k];
              r_im[i][j] += b_im[i][k] * b_re[j][k] - b_re[i][k] * b_im[j][k];
            end
          end else begin
            r_re[i][j] = g_re[i] * g_re[j] + g_im[i] * g_im[j] + (i == j ? 1e-3 : 0.0);
            r_im[i][j] = g_im[i] * g_re[j] - g_re[i] * g_im[j];
          end
        end
        trace += r_re[i][i];
      end
      for (int i = 0; i < nr; i++) begin
        for (int j = 0; j < nr; j++) begin
          r_re[i][j] *= sigma2 * real'(nr) / trace;
          r_im[i][j] *= sigma2 * real'(nr) / trace;
        end
      end

      // Raise the off-diagonal entries of a rank-one record above the bound of a positive definite matrix
      w_re = r_re;
      w_im = r_im;
      for (int i = 0; i < nr; i++) begin
        for (int j = 0; j < nr; j++) begin
          if (cov_kind == CovIndefinite && i != j) begin
            w_re[i][j] *= 1.05;
            w_im[i][j] *= 1.05;
          end
          if (cov_kind == CovZero) begin
            w_re[i][j] = 0.0;
            w_im[i][j] = 0.0;
          end
        end
      end
    endfunction

    // Write channel entries, group records, samples and a priori LLRs
    function automatic void fill(vol_tb_job job);
      int bits_axis = job.q / 2;
      real cq = 1.0 / $sqrt(2.0 * real'((1 << job.q) - 1) / 3.0);
      real h_rms = real'(rng.range(300, 3000));
      real snr_db = real'(rng.range(0, 12)) + 6.0 * real'(job.modulation);
      real sigma2 = real'(job.nt) * h_rms * h_rms / $pow(10.0, snr_db / 10.0);
      real h_re[][4][4];
      real h_im[][4][4];
      int exp_ch[];
      int exp_cov[];
      int exp_sym[][14];
      int corners[$];
      real noise_re[][4][4];
      real noise_im[][4][4];

      if (set_noise) begin
        h_rms  = channel_rms;
        sigma2 = noise_power;
      end
      h_re = new[job.num_est()];
      h_im = new[job.num_est()];
      exp_ch = new[job.num_groups()];
      exp_cov = new[job.num_groups()];
      exp_sym = new[job.num_groups()];
      noise_re = new[job.num_groups()];
      noise_im = new[job.num_groups()];
      job.tx_label.delete();

      // List the corner labels
      for (int label = 0; label < (1 << job.q); label++) begin
        int bits_i = 0;
        int bits_q = 0;
        for (int j = 0; j < bits_axis; j++) begin
          bits_i[j] = label[job.q-1-2*j];
          bits_q[j] = label[job.q-2-2*j];
        end
        if (abs_int(
                pam_amplitude(bits_i, bits_axis)
            ) == (1 << bits_axis) - 1 && abs_int(
                pam_amplitude(bits_q, bits_axis)
            ) == (1 << bits_axis) - 1) begin
          corners.push_back(label);
        end
      end

      // Draw channel entries
      for (int e = 0; e < job.num_est(); e++) begin
        longint unsigned base = job.ch_addr + longint'(e * job.entry_bytes());
        for (int l = 0; l < job.nt; l++) begin
          for (int r = 0; r < job.nr; r++) begin
            int offset = (l * job.nr + r) * 4;
            if (flat_gain && l > 0) begin
              h_re[e][r][l] = r % 2 == l % 2 ? h_re[e][r][0] : -h_re[e][r][0];
              h_im[e][r][l] = r % 2 == l % 2 ? h_im[e][r][0] : -h_im[e][r][0];
            end else if (flat_gain) begin
              real phase = 6.283185307179586 * rng.uniform();
              h_re[e][r][l] = real'(sat16(h_rms * $cos(phase)));
              h_im[e][r][l] = real'(sat16(h_rms * $sin(phase)));
            end else begin
              h_re[e][r][l] = real'(sat16(h_rms * 0.7071 * rng.normal()));
              h_im[e][r][l] = real'(sat16(h_rms * 0.7071 * rng.normal()));
            end
            if (column_edit != 0 && l == column_layer) begin
              case (column_edit)
                1: begin
                  h_re[e][r][l] = 0.0;
                  h_im[e][r][l] = 0.0;
                end
                2: begin
                  h_re[e][r][l] = h_re[e][r][column_source];
                  h_im[e][r][l] = h_im[e][r][column_source];
                end
                default: begin
                  h_re[e][r][l] = real'(sat16(h_re[e][r][l] * column_gain));
                  h_im[e][r][l] = real'(sat16(h_im[e][r][l] * column_gain));
                end
              endcase
            end
            put16(base + 64'(offset), int'(h_re[e][r][l]));
            put16(base + 64'(offset + 2), int'(h_im[e][r][l]));
          end
        end
      end

      // Write group records with exponents and covariance
      for (int g = 0; g < job.num_groups(); g++) begin
        longint unsigned base = job.grp_addr + longint'(g * 64);
        real r_mant;
        exp_ch[g]  = rng.range(0, 2);
        exp_cov[g] = 0;
        while (exp_cov[g] < 15 && sigma2 * $pow(
            2.0, real'(2 * exp_ch[g] - exp_cov[g])
        ) >= 65000.0)
        exp_cov[g]++;
        if (exp_cov[g] < 15 && rng.chance(30)) exp_cov[g]++;
        if (set_noise) begin
          exp_ch[g]  = channel_exponent;
          exp_cov[g] = cov_exponent;
        end
        r_mant = noise_free ? 0.0 : sigma2 * $pow(2.0, real'(2 * exp_ch[g] - exp_cov[g]));
        if (cov_kind == CovPlain) begin
          for (int r = 0; r < 4; r++) begin
            int diag = int'(r_mant * (0.9 + 0.2 * rng.uniform()));
            if (diag > 65535) diag = 65535;
            put16(base + longint'(2 * r), (r < job.nr) ? diag : rng.range(0, 65535));
          end
          for (int i = 0; i < 6; i++) begin
            put16(base + 8 + longint'(4 * i), rng.range(-200, 200));
            put16(base + 10 + longint'(4 * i), rng.range(-200, 200));
          end
        end else if (cov_kind == CovWhite) begin
          int diag = int'(r_mant);
          if (diag > 65535) diag = 65535;
          if (diag < 1) diag = 1;

          // Write one diagonal value to the job's antennas and clear every off-diagonal entry
          for (int r = 0; r < 4; r++) begin
            put16(base + longint'(2 * r), (r < job.nr) ? diag : rng.range(0, 65535));
          end
          for (int i = 0; i < 24; i++) vol_mem_wr(base + 8 + longint'(i), 8'h0);
        end else begin
          real r_re[4][4];
          real r_im[4][4];
          real w_re[4][4];
          real w_im[4][4];
          real largest = 0.0;
          real scale;
          int i = 0;
          draw_covariance(job.nr, sigma2, r_re, r_im, w_re, w_im);
          cholesky(job.nr, r_re, r_im, noise_re[g], noise_im[g]);

          // Take the least covariance exponent at which every entry fits
          foreach (w_re[r, s]) begin
            if (w_re[r][s] > largest) largest = w_re[r][s];
            if (-w_re[r][s] > largest) largest = -w_re[r][s];
            if (w_im[r][s] > largest) largest = w_im[r][s];
            if (-w_im[r][s] > largest) largest = -w_im[r][s];
          end
          exp_cov[g] = 0;
          while (exp_cov[g] < 15 && largest * $pow(
              2.0, real'(2 * exp_ch[g] - exp_cov[g])
          ) >= 32000.0)
          exp_cov[g]++;
          scale = $pow(2.0, real'(2 * exp_ch[g] - exp_cov[g]));
          for (int r = 0; r < 4; r++) begin
            put16(base + longint'(2 * r), (r < job.nr) ? int'(w_re[r][r] * scale) : rng.range(
                  0, 65535));
            for (int s = r + 1; s < 4; s++) begin
              put16(base + 8 + longint'(4 * i), sat16(w_re[r][s] * scale));
              put16(base + 10 + longint'(4 * i), sat16(w_im[r][s] * scale));
              i++;
            end
          end
        end
        vol_mem_wr(base + 32, 8'(exp_ch[g] | (exp_cov[g] << 4)));
        for (int s = 0; s < 14; s++) begin
          exp_sym[g][s] = exp_ch[g] + rng.range(sym_offset_lo, sym_offset_hi);
          if (exp_sym[g][s] < 0) exp_sym[g][s] = 0;
          if (exp_sym[g][s] > 15) exp_sym[g][s] = 15;
          if (s >= job.nsym) exp_sym[g][s] = rng.range(0, 15);
        end
        for (int i = 0; i < 7; i++) begin
          vol_mem_wr(base + 33 + longint'(i), 8'(exp_sym[g][2*i] | (exp_sym[g][2*i+1] << 4)));
        end
      end

      // Draw symbols, samples and a priori LLRs
      for (int s = 0; s < job.nsym; s++) begin
        for (int k = 0; k < job.nsc; k++) begin
          int e = k >> job.density;
          int g = k / GroupSc;
          int re = s * job.nsc + k;
          real x_re[4];
          real x_im[4];
          real z_re[4];
          real z_im[4];
          real gain = $pow(2.0, real'(exp_ch[g] - exp_sym[g][s]));
          for (int l = 0; l < job.nt; l++) begin
            int label = rng.range(0, (1 << job.q) - 1);
            int bits_i = 0;
            int bits_q = 0;
            if (outer_only) label = corners[label%corners.size()];
            if (keep_labels) job.tx_label.push_back(label);
            for (int j = 0; j < bits_axis; j++) begin
              bits_i[j] = label[job.q-1-2*j];
              bits_q[j] = label[job.q-2-2*j];
            end
            x_re[l] = cq * real'(pam_amplitude(bits_i, bits_axis));
            x_im[l] = cq * real'(pam_amplitude(bits_q, bits_axis));
            if (job.apriori) begin
              longint unsigned la = job.la_addr + longint'(re * job.nt * job.q + l * job.q);
              for (int b = 0; b < job.q; b++) begin
                int strength = rng.chance(20) ? 0 : rng.range(0, 90);
                int value = (label[job.q-1-b] ? -strength : strength) + rng.range(-20, 20);
                if (rng.chance(5)) value = -value;
                if (value > 127) value = 127;
                if (value < -127) value = -127;
                vol_mem_wr(la + longint'(b), 8'(value));
              end
            end
          end
          for (int r = 0; r < job.nr; r++) begin
            z_re[r] = 0.7071 * rng.normal();
            z_im[r] = 0.7071 * rng.normal();
          end
          for (int r = 0; r < job.nr; r++) begin
            real y_re = $sqrt(sigma2) * z_re[r];
            real y_im = $sqrt(sigma2) * z_im[r];
            int offset = (re * job.nr + r) * 4;
            longint unsigned addr = job.y_addr + 64'(offset);
            if (cov_kind != CovPlain && cov_kind != CovZero && cov_kind != CovWhite) begin
              y_re = 0.0;
              y_im = 0.0;
              for (int k = 0; k <= r; k++) begin
                y_re += noise_re[g][r][k] * z_re[k] - noise_im[g][r][k] * z_im[k];
                y_im += noise_re[g][r][k] * z_im[k] + noise_im[g][r][k] * z_re[k];
              end
            end
            if (noise_free) begin
              y_re = 0.0;
              y_im = 0.0;
            end
            for (int l = 0; l < job.nt; l++) begin
              y_re += h_re[e][r][l] * x_re[l] - h_im[e][r][l] * x_im[l];
              y_im += h_re[e][r][l] * x_im[l] + h_im[e][r][l] * x_re[l];
            end
            put16(addr, sat16(y_re * gain));
            put16(addr + 2, sat16(y_im * gain));
          end
        end
      end
    endfunction
  endclass

endpackage
