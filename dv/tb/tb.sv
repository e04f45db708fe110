// Volery-MIMO top-level testbench

// Every task and function of tb is kept out of line in Verilator, because
// inlining them all into the test sequence makes its build take hours. They
// use module variables, which Verilator's IMPURE check refuses by default.
// verilator lint_off IMPURE
module tb
  import vol_pkg::*;
  import vol_tb_pkg::*;
#(
    parameter bit Layout = 1'b0
);


  // Start the clock low and the reset high in their declarations, so that the
  // reset falls at time 0 and no clock edge comes first, also in a simulator
  // that gives every variable a random start value
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  vol_apb_req_t apb_req;
  vol_apb_rsp_t apb_rsp;
  vol_axi_req_t axi_req;
  vol_axi_rsp_t axi_rsp;
  logic irq;

  // ---------------------------------------------------------------------------
  // Clock, reset and design
  // ---------------------------------------------------------------------------

  always #5 clk = ~clk;

  // Count cycles on the falling edge so that every rising-edge process sees one value
  always @(negedge clk) cycle++;

`ifdef VOL_GATE
  // Netlist of the 64-lane layout build, whose ports are vectors of the struct widths
  vol_top_layout u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp),
      .irq_o    (irq)
  );

  initial begin
    if (!Layout) $fatal(1, "the netlist is the 64-lane layout build, so Layout must be 1");
  end
`else
  vol_top #(
      .Cfg(Layout ? VolCfgLayout : VolCfgDefault)
  ) u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp),
      .irq_o    (irq)
  );
`endif

  vol_tb_axi_mem u_mem (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (axi_req),
      .rsp_o (axi_rsp)
  );

  // Check idle outputs during reset, from the second edge on, because a flop
  // that starts with its reset value already low sees no falling edge and only
  // resets at the first clock edge in simulation
  int unsigned reset_busy_cycles = 0;
  string reset_busy_first = "";
  int unsigned reset_age = 0;
  always @(posedge clk) begin
    reset_age <= rst_n ? 0 : reset_age + 1;
  end
  always @(posedge clk) begin
    if (!rst_n && reset_age > 0 && (axi_req.ar_valid !== 1'b0 || axi_req.aw_valid !== 1'b0 ||
                   axi_req.w_valid !== 1'b0 || axi_req.b_ready !== 1'b0 ||
                   axi_req.r_ready !== 1'b0 || apb_rsp.pready !== 1'b0 || irq !== 1'b0)) begin
      if (reset_busy_cycles == 0) begin
        reset_busy_first = $sformatf(
            "cycle %0d: ar_valid %b aw_valid %b w_valid %b b_ready %b r_ready %b pready %b irq %b",
            cycle,
            axi_req.ar_valid,
            axi_req.aw_valid,
            axi_req.w_valid,
            axi_req.b_ready,
            axi_req.r_ready,
            apb_rsp.pready,
            irq
        );
      end
      reset_busy_cycles++;
    end
  end

`ifdef VOL_GATE_RESETS
  // Check every register with a reset and every control output of the netlist one cycle after
  // each reset release, and again one cycle after the internal reset ends two cycles later. The
  // register list is written from the netlist at build time.
  int unsigned gate_unknown_count = 0;
  int unsigned gate_checks = 0;

  function automatic void gate_unknown(string name);
    /*verilator no_inline_task*/
    if (gate_unknown_count < 10) $display("[%0d] gate: %s is unknown", cycle, name);
    gate_unknown_count++;
  endfunction

  `include "vol_gate_registers.svh"

  function automatic void gate_check_state(string when);
    /*verilator no_inline_task*/
    logic [7:0] controls = {
      axi_req.ar_valid,
      axi_req.aw_valid,
      axi_req.w_valid,
      axi_req.b_ready,
      axi_req.r_ready,
      apb_rsp.pready,
      apb_rsp.pslverr,
      irq
    };
    gate_unknown_count = 0;
    gate_check_registers();
    $display("[%0d] gate: %s, %0d of %0d registers with a reset unknown, control outputs %b",
             cycle, when, gate_unknown_count, GateResetRegisters, controls);
    check("tb_gate_reset", GateResetRegisters > 0 && gate_unknown_count == 0, $sformatf(
          "%s: %0d of %0d registers with a reset unknown",
          when,
          gate_unknown_count,
          GateResetRegisters
          ));
    check("tb_gate_reset", !$isunknown(controls), $sformatf(
          "%s: control outputs ar_valid aw_valid w_valid b_ready r_ready pready pslverr irq are %b",
          when,
          controls
          ));
    gate_checks++;
  endfunction

  always @(posedge rst_n) begin
    if (reset_age > 0) begin
      @(negedge clk);
      gate_check_state("one cycle after reset release");
      repeat (2) @(negedge clk);
      if (rst_n) gate_check_state("one cycle after the internal reset");
    end
  end
`endif

  // Note the most read bursts outstanding at the memory
  int unsigned reads_peak = 0;
  always @(posedge clk) begin
    if (reads_outstanding > reads_peak) reads_peak = reads_outstanding;
  end

  // Note the first interrupt after each status write response
  longint unsigned irq_after_status = 0;
  always @(posedge clk) begin
    if (rst_n && irq && status_done_cycle.size() > 0 &&
        irq_after_status <= status_done_cycle[status_done_cycle.size()-1]) begin
      irq_after_status = cycle;
    end
  end

  // ---------------------------------------------------------------------------
  // State of the test
  // ---------------------------------------------------------------------------

  vol_tb_gen gen;
  vol_tb_job pending[$];
  int unsigned status_seen = 0;
  bit hung = 0;
  string group = "tb";

  int unsigned glob_pivot_floor = 0;
  int unsigned glob_n0_floor = N0FloorReset;
  int unsigned glob_cov_load = 'h400;
  int unsigned glob_clip_level = 'h7FFF;
  int unsigned glob_clip_shift = 1;

  // ---------------------------------------------------------------------------
  // APB driver
  // ---------------------------------------------------------------------------

  // Drive on the falling edge and sample before the rising one, race-free in any simulator
  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                            input bit at_edge = 0);
    /*verilator no_inline_task*/
    int waited = 0;
    if (!at_edge) @(negedge clk);
    apb_req.paddr = addr;
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite = write;
    apb_req.pwdata = write ? wdata : '0;
    apb_req.pstrb = write ? strb : '0;
    apb_req.pprot = '0;
    @(negedge clk);
    apb_req.penable = 1'b1;
    forever begin
      #2;
      if (apb_rsp.pready === 1'b1) break;
      @(negedge clk);
      waited++;
      if (waited > 200) begin
        check(group, 0, $sformatf("APB access to %h never completed", addr));
        break;
      end
    end
    rdata = apb_rsp.prdata;
    err   = apb_rsp.pslverr;
    @(negedge clk);
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input bit expect_err = 0);
    /*verilator no_inline_task*/
    logic [31:0] unused;
    bit err;
    apb_access(1, addr, data, strb, unused, err);
    if (err !== expect_err) begin
      check(group, 0, $sformatf(
            "write %h to %h: PSLVERR %0d, expected %0d", data, addr, err, expect_err));
    end
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data,
                          input bit expect_err = 0);
    /*verilator no_inline_task*/
    bit err;
    apb_access(0, addr, '0, '0, data, err);
    if (err !== expect_err) begin
      check(group, 0, $sformatf("read of %h: PSLVERR %0d, expected %0d", addr, err, expect_err));
    end
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value, input string name);
    /*verilator no_inline_task*/
    logic [31:0] data;
    apb_read(addr, data);
    check(group, data === value, $sformatf("%s (%h) reads %h, expected %h", name, addr, data, value
          ));
  endtask

  // ---------------------------------------------------------------------------
  // Reset and setup
  // ---------------------------------------------------------------------------

  task automatic clear_bookkeeping();
    /*verilator no_inline_task*/
    regions.delete();
    write_count.delete();
    hung = 0;
    pending.delete();
    status_done_addr.delete();
    status_done_cycle.delete();
    status_seen = 0;
    disarm_errors();
    glob_pivot_floor = 0;
    glob_n0_floor = N0FloorReset;
    glob_cov_load = 'h400;
    glob_clip_level = 'h7FFF;
    glob_clip_shift = 1;
  endtask

  // Reset the design and the memory together, release on a falling edge
  task automatic reset_all(input int cycles_low = 4);
    /*verilator no_inline_task*/
    @(negedge clk);
    rst_n   = 1'b0;
    apb_req = '0;
    repeat (cycles_low) @(negedge clk);
    clear_bookkeeping();
    mem_reseed = 1;
    rst_n = 1'b1;
    trace_clear();
  endtask

  task automatic set_mem_random(input int ready_percent = 70, input int latency_max = 40);
    /*verilator no_inline_task*/
    mem_cfg.fixed = 0;
    mem_cfg.write_latency = 0;
    mem_cfg.ready_percent = ready_percent;
    mem_cfg.valid_percent = ready_percent;
    mem_cfg.latency_min = 2;
    mem_cfg.latency_max = latency_max;
    mem_cfg.write_extra_min = 0;
    mem_cfg.write_extra_max = 0;
    mem_cfg.b_percent = 0;
    mem_cfg.aw_after_w = 0;
  endtask

  task automatic set_mem_fixed(input int latency);
    /*verilator no_inline_task*/
    mem_cfg.fixed = 1;
    mem_cfg.fixed_latency = latency;
    mem_cfg.write_latency = 0;
    mem_cfg.write_extra_min = 0;
    mem_cfg.write_extra_max = 0;
    mem_cfg.b_percent = 0;
    mem_cfg.aw_after_w = 0;
  endtask

  // Write the global registers, keeping the value that the block stores
  task automatic set_globals(input int unsigned pivot_floor, input int unsigned n0_floor,
                             input int unsigned cov_load, input int unsigned clip_level,
                             input int unsigned clip_shift);
    /*verilator no_inline_task*/
    glob_pivot_floor = pivot_floor & 'hFFFF;
    glob_n0_floor = n0_floor & 'hFF_FFFF;
    if (glob_n0_floor < N0FloorMin) glob_n0_floor = N0FloorMin;
    glob_cov_load = cov_load & 'hFFFF;
    if (glob_cov_load < 16) glob_cov_load = 16;
    glob_clip_level = clip_level & 'h7FFF;
    glob_clip_shift = clip_shift & 7;
    apb_write(RegPivotFloor, pivot_floor);
    apb_write(RegN0Floor, n0_floor);
    apb_write(RegCovLoad, cov_load);
    apb_write(RegClipLevel, clip_level);
    apb_write(RegClipShift, clip_shift);
  endtask

  task automatic start_block();
    /*verilator no_inline_task*/
    apb_write(RegIrqEnable, 32'h1);
    apb_write(RegCtrl, 32'h1);
  endtask

  // ---------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------

  // Run the reference model on the job as software describes it
  task automatic model_job(vol_tb_job job);
    /*verilator no_inline_task*/
    job.model_code = vol_model_job(
        job.tag,
        job.shape,
        job.trellis,
        job.size,
        job.scale,
        job.ch_addr,
        job.grp_addr,
        job.y_addr,
        job.la_addr,
        job.llr_addr,
        job.status_addr,
        glob_pivot_floor,
        glob_n0_floor,
        glob_cov_load,
        glob_clip_level,
        glob_clip_shift,
        0
    );
    job.model_field = (job.model_code == 1) ? vol_model_last_field() : 0;
  endtask

  task automatic program_job(vol_tb_job job);
    /*verilator no_inline_task*/
    apb_write(RegJobTag, job.tag);
    apb_write(RegJobShape, job.shape);
    apb_write(RegJobTrellis, job.trellis);
    apb_write(RegJobSize, job.size);
    apb_write(RegJobScale, job.scale);
    apb_write(RegJobChLo, job.ch_addr[31:0]);
    apb_write(RegJobChHi, job.ch_addr[63:32]);
    apb_write(RegJobGrpLo, job.grp_addr[31:0]);
    apb_write(RegJobGrpHi, job.grp_addr[63:32]);
    apb_write(RegJobYLo, job.y_addr[31:0]);
    apb_write(RegJobYHi, job.y_addr[63:32]);
    apb_write(RegJobLaLo, job.la_addr[31:0]);
    apb_write(RegJobLaHi, job.la_addr[63:32]);
    apb_write(RegJobLlrLo, job.llr_addr[31:0]);
    apb_write(RegJobLlrHi, job.llr_addr[63:32]);
    apb_write(RegJobStatLo, job.status_addr[31:0]);
    apb_write(RegJobStatHi, job.status_addr[63:32]);
  endtask

  // Register the job's write areas, run the model and push the job
  task automatic submit(vol_tb_job job, input bit expect_refused = 0);
    /*verilator no_inline_task*/
    vol_tb_region_t area;
    job.exp_field = job.check_field();
    job.exp_code  = (job.exp_field != 0) ? 1 : 0;
    if (!expect_refused) begin
      area = '{
          lo: job.llr_addr,
          hi: job.llr_addr + longint'(job.llr_area),
          tag: job.tag,
          status: 0,
          default: 0
      };
      if (job.exp_code == 0) regions.push_back(area);
      if (job.status_addr[4:0] == 0) begin
        area = '{
            lo: job.status_addr,
            hi: job.status_addr + 32,
            tag: job.tag,
            status: 1,
            default: 0
        };
        regions.push_back(area);
      end
      model_job(job);
      if (job.model_code != job.exp_code || job.model_field != job.exp_field) begin
        check(group, 0, $sformatf(
              "model gives code %0d field %0d, descriptor rules give %0d/%0d (%s)",
              job.model_code,
              job.model_field,
              job.exp_code,
              job.exp_field,
              job.describe()
              ));
      end
    end
    program_job(job);
    apb_write(RegJobPush, 32'h0, 4'hF, expect_refused);
    if (!expect_refused) pending.push_back(job);
  endtask

  // Bound on the cycles of one job, from its shape
  function automatic longint unsigned job_bound(vol_tb_job job);
    /*verilator no_inline_task*/
    int bound;
    if (job.exp_code == 1) return 2000;
    bound = 5000 + 16 * job.num_re() * job.nt + 600 * job.num_groups() * (job.nsym + 2);
    return 64'(bound);
  endfunction

  // Give up on a job stream after this many cycles without an AXI handshake
  localparam longint unsigned StallCycles = 20000;

  // Wait until every pending job has written its status record
  task automatic wait_jobs();
    /*verilator no_inline_task*/
    int expected = 0;
    int unsigned last_events;
    longint unsigned last_change;
    longint unsigned start = cycle;
    longint unsigned deadline = cycle;
    foreach (pending[i]) begin
      if (pending[i].status_addr[4:0] == 0) expected++;
      deadline += job_bound(pending[i]);
    end
    expected += status_seen;
    last_events = trace_events;
    last_change = cycle;
    while (status_done_addr.size() < expected && cycle < deadline &&
           cycle - last_change < StallCycles) begin
      @(negedge clk);
      if (trace_events != last_events) begin
        last_events = trace_events;
        last_change = cycle;
      end
    end
    hung = status_done_addr.size() < expected;
    check(group, !hung, $sformatf(
          "watchdog: %0d of %0d status records after %0d cycles, %0d handshakes, %0d read bursts open",
          status_done_addr.size() - status_seen,
          expected - status_seen,
          cycle - start,
          trace_events,
          reads_outstanding
          ));
    repeat (20) @(negedge clk);
  endtask

  // Compare LLR bytes with the model, report the first difference as a case
  function automatic void check_llrs(vol_tb_job job, bit allow_missing);
    /*verilator no_inline_task*/
    int mismatches = 0;
    int missing = 0;
    int repeated = 0;
    int no_model = 0;
    string first = "";
    for (int i = 0; i < job.llr_bytes(); i++) begin
      longint unsigned addr = job.llr_addr + longint'(i);
      int expected = vol_exp_rd(addr);
      int got = int'(vol_mem_rd(addr));
      int count = write_count.exists(addr) ? write_count[addr] : 0;
      if (count > 1) repeated++;
      if (count == 0) begin
        if (!allow_missing) missing++;
        continue;
      end
      if (expected < 0) begin
        no_model++;
        continue;
      end
      if (got != expected) begin
        if (mismatches == 0) begin
          int per_re = job.nt * job.q;
          first = $sformatf(
              "test %s seed %0d, %s: LLR at %h (RE %0d, layer %0d, bit %0d) is %0d, expected %0d",
              test_name,
              test_seed,
              job.describe(),
              addr,
              i / per_re,
              (i % per_re) / job.q,
              i % job.q,
              $signed(
                  8'(got)
              ),
              $signed(
                  8'(expected)
              )
          );
        end
        mismatches++;
      end
    end
    check(group, mismatches == 0, $sformatf("%0d LLR bytes differ, first: %s", mismatches, first));
    check(group, missing == 0 && repeated == 0, $sformatf(
          "tag %0d: %0d LLR bytes never written, %0d written more than once",
          job.tag,
          missing,
          repeated
          ));
    check(group, no_model == 0, $sformatf(
          "tag %0d: the model wrote no expected value for %0d LLR bytes", job.tag, no_model));
  endfunction

  function automatic int status_byte(vol_tb_job job, int offset);
    /*verilator no_inline_task*/
    return int'(vol_mem_rd(job.status_addr + 64'(offset)));
  endfunction

  // Check the status record against the rules and, for clean jobs, against the model
  function automatic void check_status(vol_tb_job job, bit compare_model);
    /*verilator no_inline_task*/
    int tag;
    int differ = 0;
    string first = "";
    tag = status_byte(job, 0) | (status_byte(job, 1) << 8);
    job.cycles = status_byte(job, StatusCycles) | (status_byte(job, StatusCycles + 1) << 8) |
        (status_byte(job, StatusCycles + 2) << 16) | (status_byte(job, StatusCycles + 3) << 24);
    check(group, tag == (job.tag & 'hFFFF) && status_byte(job, 2) == job.exp_code && status_byte(
          job, 3) == job.exp_field, $sformatf(
          "status of %s: tag %0d code %0d field %0d, expected %0d/%0d/%0d",
          job.describe(),
          tag,
          status_byte(
              job, 2
          ),
          status_byte(
              job, 3
          ),
          job.tag,
          job.exp_code,
          job.exp_field
          ));
    check(group, status_byte(job, 14) == 0 && status_byte(job, 15) == 0 && status_byte(job, 23
          ) == 0, $sformatf("tag %0d: reserved status bytes not zero", job.tag));
    if (job.exp_code == 1) begin
      check(group, job.cycles == 0, $sformatf(
            "tag %0d: malformed job reports %0d cycles", job.tag, job.cycles));
    end
    if (job.read_error) begin
      check(group, status_byte(job, 4) [EvPoison], $sformatf(
            "tag %0d: poisoned flag not set after a read error", job.tag));
    end
    if (compare_model) begin
      for (int i = 0; i < 32; i++) begin
        int expected = vol_exp_rd(job.status_addr + longint'(i));
        if (i >= StatusCycles && i < StatusCycles + 4) continue;
        if (expected < 0 || expected != status_byte(job, i)) begin
          if (differ == 0) begin
            first = $sformatf("byte %0d is %h, expected %0d", i, status_byte(job, i), expected);
          end
          differ++;
        end
      end
      check(group, differ == 0, $sformatf(
            "status record of %s: %0d bytes differ from the model, first %s",
            job.describe(),
            differ,
            first
            ));
    end
  endfunction

  // Check every ended job, its place in the order and its error-log entry
  task automatic check_pending(input bit check_log = 1);
    /*verilator no_inline_task*/
    logic [31:0] data;
    if (hung) begin
      pending.delete();
      return;
    end
    foreach (pending[i]) begin
      vol_tb_job job = pending[i];
      if (job.status_addr[4:0] == 0) begin
        bit in_order = status_seen < status_done_addr.size() &&
            status_done_addr[status_seen] == job.status_addr;
        check(group, in_order, $sformatf("tag %0d: status record out of order", job.tag));
        status_seen++;
        if (!job.status_error) check_status(job, job.exp_code < 2);
      end
      if (job.exp_code == 0) check_llrs(job, 0);
      else if (job.exp_code == 2 || job.exp_code == 3) check_llrs(job, 1);
      else begin
        int written = 0;
        for (int b = 0; b < job.llr_area; b++) begin
          if (write_count.exists(job.llr_addr + longint'(b))) written++;
        end
        check(group, written == 0, $sformatf(
              "malformed tag %0d wrote %0d LLR bytes", job.tag, written));
      end
      if (check_log && job.exp_code != 0) begin
        expect_elog(job.tag, job.exp_code, job.exp_field, job.exp_code == 1 ? 0 : job.err_addr);
      end
      if (check_log && job.status_error) begin
        expect_elog(job.tag, 4, 0, job.status_addr);
      end
    end
    if (check_log) begin
      apb_read(RegElogStatus, data);
      check(group, data[3:0] == 0, $sformatf("error log holds %0d unexpected entries", data[3:0]));
    end
    pending.delete();
  endtask

  task automatic expect_elog(input int tag, input int code, input int field,
                             input longint unsigned addr);
    /*verilator no_inline_task*/
    logic [31:0] info;
    logic [31:0] addr_lo;
    logic [31:0] addr_hi;
    apb_read(RegElogInfo, info);
    apb_read(RegElogAddrLo, addr_lo);
    apb_read(RegElogAddrHi, addr_hi);
    check(group, info == {8'(field), 8'(code), 16'(tag)} && {addr_hi, addr_lo} == addr, $sformatf(
          "error log head %h / %h, expected tag %0d code %0d field %0d address %h",
          info,
          {
            addr_hi, addr_lo
          },
          tag,
          code,
          field,
          addr
          ));
    apb_write(RegElogPop, 32'h0);
  endtask

  // Read and clear the interrupt causes, check that the expected ones are set
  task automatic expect_irq(input logic [3:0] causes);
    /*verilator no_inline_task*/
    logic [31:0] data;
    apb_read(RegIrqStatus, data);
    check(group, data[3:0] == causes, $sformatf("IRQ_STATUS %h, expected %h", data[3:0], causes));
    apb_write(RegIrqStatus, 32'hF);
  endtask

  // ---------------------------------------------------------------------------
  // Register test
  // ---------------------------------------------------------------------------

  task automatic test_regs();
    /*verilator no_inline_task*/
    logic [31:0] data;
    logic [11:0] shadow[17] = '{
        RegJobTag,
        RegJobShape,
        RegJobTrellis,
        RegJobSize,
        RegJobScale,
        RegJobChLo,
        RegJobChHi,
        RegJobGrpLo,
        RegJobGrpHi,
        RegJobYLo,
        RegJobYHi,
        RegJobLaLo,
        RegJobLaHi,
        RegJobLlrLo,
        RegJobLlrHi,
        RegJobStatLo,
        RegJobStatHi
    };
    logic [31:0] shadow_mask[17] = '{
        32'h0000_FFFF,
        32'h0033_3377,
        32'h0000_1F1F,
        32'h000F_0FFF,
        32'h0000_00FF,
        '1,
        '1,
        '1,
        '1,
        '1,
        '1,
        '1,
        '1,
        '1,
        '1,
        '1,
        '1
    };
    logic [11:0] unmapped[10] = '{
        12'h03C,
        12'h060,
        12'h0FC,
        12'h114,
        12'h118,
        12'h11C,
        12'h154,
        12'h200,
        12'h800,
        12'hFFC
    };
    vol_tb_job jobs[$];
    logic [31:0] written[logic [11:0]];
    group = "tb_regs";
    $display("[%0d] register test", cycle);
    reset_all();

    // Check reset values
    expect_reg(RegId, ExpectedId, "ID");
    expect_reg(RegCtrl, 0, "CTRL");
    expect_reg(RegStatus, 0, "STATUS");
    expect_reg(RegIrqStatus, 0, "IRQ_STATUS");
    expect_reg(RegIrqEnable, 0, "IRQ_ENABLE");
    expect_reg(RegPivotFloor, 0, "PIVOT_FLOOR");
    expect_reg(RegN0Floor, 32'(N0FloorReset), "N0_FLOOR");
    expect_reg(RegCovLoad, 32'h400, "COV_LOAD");
    expect_reg(RegClipLevel, 32'h7FFF, "CLIP_LEVEL");
    expect_reg(RegClipShift, 1, "CLIP_SHIFT");
    expect_reg(RegElogStatus, 0, "ELOG_STATUS");
    expect_reg(RegElogPop, 0, "ELOG_POP");
    expect_reg(RegElogInfo, 0, "ELOG_INFO");
    expect_reg(RegElogAddrLo, 0, "ELOG_ADDR_LO");
    expect_reg(RegElogAddrHi, 0, "ELOG_ADDR_HI");
    for (int i = 0; i < 8; i++) expect_reg(RegCntJobs + 12'(4 * i), 0, "counter");
    foreach (shadow[i]) expect_reg(shadow[i], 0, "shadow register");
    expect_reg(RegJobPush, 0, "JOB_PUSH");
    check(group, irq === 1'b0, "irq_o asserted after reset");

    // Check writable bits
    $display("[%0d] register masks", cycle);
    apb_write(RegCtrl, 32'hFFFF_FFFE);
    expect_reg(RegCtrl, 0, "CTRL");
    apb_write(RegIrqEnable, 32'hFFFF_FFFF);
    expect_reg(RegIrqEnable, 32'hF, "IRQ_ENABLE");
    apb_write(RegIrqEnable, 32'h0);
    apb_write(RegPivotFloor, 32'hFFFF_FFFF);
    expect_reg(RegPivotFloor, 32'hFFFF, "PIVOT_FLOOR");
    apb_write(RegN0Floor, 32'hFFFF_FFFF);
    expect_reg(RegN0Floor, 32'hFF_FFFF, "N0_FLOOR");
    apb_write(RegCovLoad, 32'hFFFF_FFFF);
    expect_reg(RegCovLoad, 32'hFFFF, "COV_LOAD");
    apb_write(RegClipLevel, 32'hFFFF_FFFF);
    expect_reg(RegClipLevel, 32'h7FFF, "CLIP_LEVEL");
    apb_write(RegClipShift, 32'hFFFF_FFFF);
    expect_reg(RegClipShift, 32'h7, "CLIP_SHIFT");
    apb_write(RegPivotFloor, 32'h0);
    expect_reg(RegPivotFloor, 32'h0, "PIVOT_FLOOR");
    apb_write(RegClipShift, 32'h0);
    expect_reg(RegClipShift, 32'h0, "CLIP_SHIFT");
    foreach (shadow[i]) begin
      written[shadow[i]] = gen.rng.next() & shadow_mask[i];
      apb_write(shadow[i], written[shadow[i]] | ~shadow_mask[i]);
      expect_reg(shadow[i], written[shadow[i]], "shadow register");
    end

    // Check the hardware minimums
    $display("[%0d] hardware minimums", cycle);
    apb_write(RegN0Floor, 32'h0);
    expect_reg(RegN0Floor, 32'(N0FloorMin), "N0_FLOOR after writing 0");
    apb_write(RegN0Floor, 32'(N0FloorMin) - 1);
    expect_reg(RegN0Floor, 32'(N0FloorMin), "N0_FLOOR after writing one below the minimum");
    apb_write(RegN0Floor, 32'(N0FloorMin) + 1);
    expect_reg(RegN0Floor, 32'(N0FloorMin) + 1, "N0_FLOOR after writing one above the minimum");
    apb_write(RegCovLoad, 32'h0);
    expect_reg(RegCovLoad, 32'h10, "COV_LOAD after writing 0");
    apb_write(RegCovLoad, 32'hF);
    expect_reg(RegCovLoad, 32'h10, "COV_LOAD after writing 15");
    apb_write(RegCovLoad, 32'h11);
    expect_reg(RegCovLoad, 32'h11, "COV_LOAD after writing 17");

    // Check byte strobes
    $display("[%0d] byte strobes", cycle);
    apb_write(RegN0Floor, 32'h0012_3456);
    apb_write(RegN0Floor, 32'hFFAA_BBCC, 4'b0010);
    expect_reg(RegN0Floor, 32'h0012_BB56, "N0_FLOOR after a byte-1 write");
    apb_write(RegCovLoad, 32'h0000_0400);
    apb_write(RegCovLoad, 32'h0000_0000, 4'b0001);
    expect_reg(RegCovLoad, 32'h0400, "COV_LOAD after a byte-0 write of 0");
    apb_write(RegCovLoad, 32'h0000_0000, 4'b0011);
    expect_reg(RegCovLoad, 32'h0010, "COV_LOAD after a half-word write of 0");
    apb_write(RegJobTag, 32'h1122_3344);
    apb_write(RegJobTag, 32'hAABB_CCDD, 4'b0010);
    expect_reg(RegJobTag, 32'h0000_CC44, "JOB_TAG after a byte-1 write");
    apb_write(RegJobSize, 32'h0, 4'b0000);
    expect_reg(RegJobSize, written[RegJobSize], "JOB_SIZE after a write without strobes");

    // Check unmapped offsets and read-only registers
    $display("[%0d] unmapped offsets", cycle);
    foreach (unmapped[i]) begin
      apb_read(unmapped[i], data, 1);
      check(group, data == 0, $sformatf("unmapped %h reads %h", unmapped[i], data));
      apb_write(unmapped[i], 32'hFFFF_FFFF, 4'hF, 1);
    end
    apb_write(RegId, 32'h0);
    expect_reg(RegId, ExpectedId, "ID after a write");
    apb_write(RegStatus, 32'hFFFF_FFFF);
    expect_reg(RegStatus, 0, "STATUS after a write");
    apb_write(RegElogInfo, 32'hFFFF_FFFF);
    expect_reg(RegElogInfo, 0, "ELOG_INFO after a write");
    for (int i = 0; i < 8; i++) apb_write(RegCntJobs + 12'(4 * i), 32'hFFFF_FFFF);
    expect_reg(RegCntJobs, 0, "CNT_JOBS after a write");
    check(group, irq === 1'b0, "irq_o asserted without a cause");

    // Fill the queue with malformed jobs, then one more
    $display("[%0d] queue full and refused push", cycle);
    set_globals(0, N0FloorReset, 'h400, 'h7FFF, 1);
    for (int i = 0; i < 17; i++) begin
      vol_tb_job job = gen.random_exact(96);
      gen.place(job);
      job.shape = job.shape & ~32'h7;
      job.decode();
      submit(job, i == 16);
      if (i < 16) jobs.push_back(job);
      if (i == 0) expect_reg(RegStatus, 32'h0000_0101, "STATUS with one job queued");
    end
    expect_reg(RegStatus, 32'h0001_1001, "STATUS with 16 jobs queued");
    expect_reg(RegIrqStatus, 32'h8, "IRQ_STATUS after a refused push");
    check(group, irq === 1'b0, "irq_o asserted with the cause disabled");
    apb_write(RegIrqEnable, 32'h8);
    repeat (3) @(negedge clk);
    check(group, irq === 1'b1, "irq_o not asserted for PUSH_REFUSED");
    apb_write(RegIrqStatus, 32'h7);
    expect_reg(RegIrqStatus, 32'h8, "IRQ_STATUS after clearing other bits");
    apb_write(RegIrqStatus, 32'h8);
    expect_reg(RegIrqStatus, 32'h0, "IRQ_STATUS after clearing PUSH_REFUSED");
    repeat (3) @(negedge clk);
    check(group, irq === 1'b0, "irq_o still asserted after the clear");

    // Run the queue, overflowing the error log
    $display("[%0d] 16 malformed jobs, error-log overflow", cycle);
    apb_write(RegIrqEnable, 32'h0);
    apb_write(RegCtrl, 32'h1);
    wait_jobs();
    for (int i = 0; i < 16; i++) begin
      check(group, i < status_done_addr.size() && status_done_addr[i] == jobs[i].status_addr,
            $sformatf("status record %0d out of order", i));
      check_status(jobs[i], 1);
    end
    status_seen = 16;
    expect_reg(RegCntJobs, 16, "CNT_JOBS");
    expect_reg(RegCntErrors, 16, "CNT_ERRORS");
    expect_reg(RegElogStatus, 32'h108, "ELOG_STATUS after overflow");
    expect_reg(RegIrqStatus, 32'h7, "IRQ_STATUS after 16 malformed jobs");
    expect_reg(RegStatus, 0, "STATUS after the queue ran dry");
    for (int i = 0; i < 8; i++) expect_elog(jobs[i].tag, 1, 1, 0);
    expect_reg(RegElogStatus, 32'h100, "ELOG_STATUS after 8 pops");
    expect_reg(RegElogInfo, 0, "ELOG_INFO of the empty log");
    apb_write(RegElogPop, 32'h0);
    expect_reg(RegElogStatus, 32'h100, "ELOG_STATUS after a pop of the empty log");
    apb_write(RegElogStatus, 32'h100);
    expect_reg(RegElogStatus, 32'h0, "ELOG_STATUS after clearing OVERFLOW");
    apb_write(RegCntJobs, 32'h0);
    apb_write(RegCntErrors, 32'h1234);
    expect_reg(RegCntJobs, 0, "CNT_JOBS after clearing");
    expect_reg(RegCntErrors, 0, "CNT_ERRORS after clearing");
    apb_write(RegIrqStatus, 32'hF);
    pending.delete();
  endtask

  // ---------------------------------------------------------------------------
  // Random exact-mode jobs
  // ---------------------------------------------------------------------------

  task automatic run_batch(input int count, input int max_re);
    /*verilator no_inline_task*/
    for (int i = 0; i < count; i++) begin
      vol_tb_job job = gen.random_exact(max_re);
      gen.place(job);
      gen.fill(job);
      $display("[%0d] push %s", cycle, job.describe());
      submit(job);
    end
    wait_jobs();
    check_pending();
  endtask

  task automatic test_exact_random(input int count);
    /*verilator no_inline_task*/
    group = "tb_exact_random";
    $display("[%0d] random exact-mode jobs", cycle);
    set_mem_random(70, 40);
    reset_all();
    if (gen.rng.chance(50)) begin
      set_globals(gen.rng.range(0, 300), gen.rng.range(0, 'h80000), gen.rng.range(0, 8192),
                  gen.rng.range(12000, 32767), gen.rng.range(0, 3));
    end
    start_block();
    for (int i = 0; i < count && !hung; i += 2) begin
      mem_cfg.aw_after_w = (i / 2) % 2 == 0;
      run_batch((count - i) >= 2 ? 2 : 1, 300);
    end
    if (!hung) expect_irq(4'h1);
  endtask

  // ---------------------------------------------------------------------------
  // Back-to-back stream
  // ---------------------------------------------------------------------------

  task automatic test_stream(input int count);
    /*verilator no_inline_task*/
    group = "tb_stream";
    $display("[%0d] back-to-back stream of %0d jobs, long memory latency", cycle, count);
    set_mem_random(80, 120);
    mem_cfg.latency_min = 90;
    reset_all();
    start_block();
    run_batch(count, 200);
    if (hung) return;
    expect_reg(RegCntJobs, count, "CNT_JOBS");
    expect_irq(4'h1);
  endtask

  // ---------------------------------------------------------------------------
  // Malformed descriptors
  // ---------------------------------------------------------------------------

  // Break one field of a good job so that the given check fails
  function automatic void break_field(vol_tb_job job, int field);
    /*verilator no_inline_task*/
    case (field)
      1: job.shape = (job.shape & ~32'h7) | (gen.rng.chance(50) ? 0 : gen.rng.range(5, 7));
      2:
      job.shape = (job.shape & ~32'h70) |
          ((gen.rng.chance(50) ? gen.rng.range(0, 1) : gen.rng.range(5, 7)) << 4);
      3: job.shape = job.shape | 32'h3000;
      4: job.shape = job.shape | 32'h3_0000;
      5: begin
        job.shape   = (job.shape & ~32'h3000) | 32'h1000;
        job.trellis = 3 | (1 << 8);
      end
      6: begin
        job.shape   = (job.shape & ~32'h3000) | 32'h1000;
        job.trellis = 4 | (5 << 8);
      end
      7: job.size = (job.size & ~32'hFFF) | (gen.rng.chance(50) ? 13 : 3288);
      8: job.size = (job.size & ~32'hF_0000) | (gen.rng.chance(50) ? 0 : 15 << 16);
      9: job.scale = 0;
      10: job.ch_addr += 4;
      11: job.grp_addr += 8;
      12: job.y_addr += 16;
      13: begin
        job.shape   = job.shape | (1 << 20);
        job.la_addr = job.llr_addr + 1;
      end
      14: job.llr_addr += 2;
      15: job.status_addr += 1;
      16: begin
        case (gen.rng.range(
            0, 4
        ))
          0: job.tag = job.tag | 32'h0001_0000;
          1: job.shape = job.shape | 32'h0000_0008;
          2: job.trellis = job.trellis | 32'h0000_0080;
          3: job.size = job.size | 32'h0000_1000;
          default: job.scale = job.scale | 32'h0000_0100;
        endcase
      end
      17: job.shape = (job.shape & ~32'h3077) | 32'h2023;
      18: job.shape = (job.shape & ~32'h3077) | 32'h0043;
      default: ;
    endcase
    job.decode();
  endfunction

  // Sweep every descriptor check once, then break random fields, one or two to a job
  task automatic test_malformed(input int random_rounds);
    /*verilator no_inline_task*/
    group = "tb_malformed";
    $display("[%0d] malformed descriptors between good jobs", cycle);
    set_mem_random(70, 40);
    reset_all();
    start_block();
    for (int round = 0; round < 18 + random_rounds; round++) begin
      vol_tb_job first = gen.random_exact(96);
      vol_tb_job bad = gen.random_exact(96);
      vol_tb_job last = gen.random_exact(96);
      bit sweep = round < 18;
      int field = sweep ? round + 1 : gen.rng.range(1, 18);
      gen.place(first);
      gen.fill(first);
      gen.place(bad);
      break_field(bad, field);
      if (!sweep && gen.rng.chance(25)) break_field(bad, gen.rng.range(1, 18));
      if (sweep) begin
        check(group, bad.check_field() == field, $sformatf(
              "breaking field %0d makes check %0d fail first", field, bad.check_field()));
      end
      gen.place(last);
      gen.fill(last);
      $display("[%0d] good tag %0d, malformed tag %0d (field %0d), good tag %0d", cycle, first.tag,
               bad.tag, bad.check_field(), last.tag);
      submit(first);
      submit(bad);
      submit(last);
      wait_jobs();
      if (hung) return;
      check_pending();
      expect_irq(4'h3);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Bus errors
  // ---------------------------------------------------------------------------

  task automatic test_bus_error();
    /*verilator no_inline_task*/
    group = "tb_bus_error";
    $display("[%0d] bus errors", cycle);
    set_mem_random(70, 30);
    reset_all();
    start_block();
    for (int round = 0; round < 4; round++) begin
      vol_tb_job failing = gen.random_exact(300);
      vol_tb_job next = gen.random_exact(300);
      bit on_write = round[0];
      failing.size = (failing.size & ~32'hF_0000) | (14 << 16);
      failing.size = (failing.size & ~32'hFFF) | 24;
      failing.decode();
      gen.place(failing);
      gen.fill(failing);
      gen.place(next);
      gen.fill(next);
      disarm_errors();
      mem_cfg.aw_after_w = on_write;
      if (on_write) begin
        wr_err = '{
            armed: 1,
            lo: failing.llr_addr,
            hi: failing.llr_addr + longint'(failing.llr_bytes()),
            skip: gen.rng.range(0, 2),
            resp: round[1] ? AxiRespDecerr : AxiRespSlverr,
            default: 0
        };
        failing.write_error = 1;
        $display("[%0d] %s with a write error, then tag %0d", cycle, failing.describe(), next.tag);
      end else begin
        rd_err = '{
            armed: 1,
            lo: failing.y_addr,
            hi: failing.y_addr + longint'(failing.num_re() * failing.nr * 4),
            skip: gen.rng.range(1, 3),
            beat: 1,
            resp: round[1] ? AxiRespDecerr : AxiRespSlverr,
            default: 0
        };
        failing.read_error = 1;
        $display("[%0d] %s with a read error, then tag %0d", cycle, failing.describe(), next.tag);
      end
      submit(failing);
      submit(next);
      failing.exp_code = on_write ? 3 : 2;
      wait_jobs();
      if (hung) return;
      check(group, on_write ? wr_err.fired : rd_err.fired, "the bus error was never injected");
      failing.err_addr = on_write ? wr_err.burst_addr : rd_err.burst_addr;
      check_pending();
      check(group, late_writes == 0, $sformatf(
            "%0d LLR bytes written after the write error", late_writes));
      check(group, late_addresses <= 7, $sformatf(
            "%0d LLR addresses presented after the write error", late_addresses));
      late_writes = 0;
      late_addresses = 0;
      expect_irq(4'h3);
    end
    disarm_errors();
    mem_cfg.aw_after_w = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Reset in mid-job
  // ---------------------------------------------------------------------------

  task automatic test_reset();
    /*verilator no_inline_task*/
    vol_tb_job job;
    logic [31:0] data;
    bit err;
    longint unsigned deadline;
    group = "tb_reset";
    $display("[%0d] reset with reads and a partial write burst outstanding", cycle);
    set_mem_random(25, 60);
    mem_cfg.aw_after_w = 1;
    reset_all();
    start_block();
    job = gen.random_exact(300);
    job.encode(2, 4, 3, 0, 1, 1, 96, 3);
    job.scale = 16;
    gen.place(job);
    gen.fill(job);
    submit(job);
    deadline = cycle + job_bound(job);
    while (!(reads_outstanding > 0 && write_beats_open > 0) && cycle < deadline) begin
      @(posedge clk);
    end
    check(group, reads_outstanding > 0 && write_beats_open > 0,
          "no cycle with reads outstanding and a write burst open");
    $display("[%0d] reset with %0d read bursts outstanding, %0d write beats of an open burst",
             cycle, reads_outstanding, write_beats_open);

    // Assert reset between clock edges
    #3;
    rst_n   = 1'b0;
    apb_req = '0;
    repeat (4) @(negedge clk);
    clear_bookkeeping();
    reset_busy_cycles = 0;
    rst_n = 1'b1;

    // Access the block in the first cycle after reset
    apb_access(0, RegId, '0, '0, data, err, 1);
    check(group, data == ExpectedId && !err, $sformatf("first access after reset reads %h", data));
    expect_reg(RegStatus, 0, "STATUS after reset");
    expect_reg(RegCtrl, 0, "CTRL after reset");
    expect_reg(RegCntJobs, 0, "CNT_JOBS after reset");
    expect_reg(RegIrqStatus, 0, "IRQ_STATUS after reset");
    expect_reg(RegJobTag, 0, "JOB_TAG after reset");
    repeat (200) @(negedge clk);
    check(group, status_done_addr.size() == 0, "a status record was written after the reset");

    // Run a clean job
    set_mem_random(70, 40);
    start_block();
    run_batch(1, 300);
    if (!hung) expect_irq(4'h1);
  endtask

  // ---------------------------------------------------------------------------
  // Job time depends on the shape alone
  // ---------------------------------------------------------------------------

  task automatic test_invariant();
    /*verilator no_inline_task*/
    vol_tb_job jobs[$];
    longint unsigned hash[2];
    int unsigned events[2];
    int unsigned cycles[2][$];
    group = "tb_invariant";
    for (int i = 0; i < 3; i++) begin
      vol_tb_job job = gen.random_exact(200);
      gen.place(job);
      jobs.push_back(job);
    end
    mem_cfg.seed = 64'(gen.rng.next());
    set_mem_random(60, 30);
    for (int run = 0; run < 2; run++) begin
      $display("[%0d] same shapes and memory timing, data set %0d", cycle, run);
      reset_all();
      foreach (jobs[i]) gen.fill(jobs[i]);
      start_block();
      foreach (jobs[i]) submit(jobs[i]);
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

  // ---------------------------------------------------------------------------
  // Throughput
  // ---------------------------------------------------------------------------

  // Detection mode of the streams that run_stream pushes
  int stream_mode = 0;

  // Push a stream of one shape and return the cycles from the first push to the last interrupt,
  // and from the first to the last job end
  task automatic run_stream(input int count, input int nt, input int nr, input int modulation,
                            input int density, input bit apriori, input int nsc, input int nsym,
                            output longint unsigned total, output longint unsigned single,
                            output longint unsigned steady);
    /*verilator no_inline_task*/
    longint unsigned start;
    int first_end;
    vol_tb_job jobs[$];
    for (int i = 0; i < count; i++) begin
      vol_tb_job job = new();
      job.encode(nt, nr, modulation, stream_mode, density, apriori, nsc, nsym);
      job.scale = gen.random_scale();
      gen.place(job);
      gen.fill(job);
      jobs.push_back(job);
    end
    start = 0;
    first_end = status_done_cycle.size();
    apb_write(RegIrqStatus, 32'hF);
    foreach (jobs[i]) begin
      submit(jobs[i]);
      if (i == 0) start = cycle;
    end
    wait_jobs();
    total  = hung ? 0 : irq_after_status - start;
    single = 0;
    steady = 0;
    if (!hung && count > 1) begin
      steady = status_done_cycle[first_end+count-1] - status_done_cycle[first_end];
    end
    check_pending();
    if (count > 0) single = 64'(jobs[0].cycles);
  endtask

  task automatic test_throughput();
    /*verilator no_inline_task*/
    longint unsigned total;
    longint unsigned single;
    longint unsigned steady;
    real per_re;
    int res_nsym[3] = '{1, 2, 14};
    group = "tb_throughput";
    $display("[%0d] throughput with a fixed 100-cycle memory latency", cycle);
    set_mem_fixed(100);
    reset_all();
    start_block();

    // Measure the use-case-1 stream
    run_stream(16, 2, 4, 3, 1, 1, 48, 12, total, single, steady);
    if (hung) return;
    per_re = real'(total) / real'(16 * 48 * 12);
    $display(
        "make test, tb_throughput: use case 1, 16 jobs back to back: %0d cycles, %.3f cycles/RE (target 4.5)",
        total, per_re);
    check(group, per_re <= 4.5, $sformatf("use case 1 stream takes %.3f cycles/RE", per_re));

    // Measure one job alone
    run_stream(1, 2, 4, 3, 1, 1, 48, 12, total, single, steady);
    if (hung) return;
    $display(
        "make test, tb_throughput: use case 1, one job alone: %0d cycles to the interrupt, %.3f cycles/RE, CYCLES %0d",
        total, real'(total) / 576.0, single);

    // Sweep symbols and density
    for (int d = 0; d < 3; d++) begin
      foreach (res_nsym[i]) begin
        run_stream(4, 2, 4, 3, d, 1, 96, res_nsym[i], total, single, steady);
        if (hung) return;
        $display(
            "make test, tb_throughput: 2x4 256-QAM exact, NSC 96, NSYM %0d, one estimate per %0d: %.3f cycles/RE",
            res_nsym[i], 1 << d, real'(total) / real'(4 * 96 * res_nsym[i]));
      end
    end
  endtask

  task automatic test_short_streams();
    /*verilator no_inline_task*/
    longint unsigned total;
    longint unsigned single;
    longint unsigned steady;
    real per_re;
    int short_nsc[4] = '{48, 60, 96, 12};
    int linear_modulation[2] = '{1, 3};
    int count = 16;
    group = "tb_short_streams";
    $display("[%0d] short streams with a fixed 100-cycle memory latency", cycle);
    set_mem_fixed(100);
    reset_all();
    start_block();

    // Compare short streams between the first and the last job end, where the first job's head
    // is left out, so the target of four cycles per RE holds exactly. Streams of NSC 12 are
    // printed only, because two halves cannot hide their preparation.
    for (int d = 0; d < 3; d++) begin
      foreach (short_nsc[i]) begin
        if (short_nsc[i] == 12 && d != 0) continue;
        run_stream(count, 2, 4, 3, d, 1, short_nsc[i], 1, total, single, steady);
        if (hung) return;
        per_re = real'(steady) / real'((count - 1) * short_nsc[i]);
        $display(
            "make test, tb_short_streams: 2x4 256-QAM exact, NSC %0d, NSYM 1, one estimate per %0d, %0d jobs: %.3f cycles/RE between the first and last job end (target %s)",
            short_nsc[i], 1 << d, count, per_re, short_nsc[i] == 12 ? "none" : "4.00");
        if (short_nsc[i] != 12) begin
          check(group, steady <= 64'(4 * (count - 1) * short_nsc[i]), $sformatf(
                "NSC %0d, one estimate per %0d: %0d cycles between the first and last job end, above %0d",
                short_nsc[i],
                1 << d,
                steady,
                4 * (count - 1) * short_nsc[i]
                ));
        end
      end
    end

    // Print linear streams at three and four layers, which have no target
    stream_mode = 2;
    for (int nt = 3; nt <= 4; nt++) begin
      foreach (linear_modulation[m]) begin
        run_stream(count, nt, 4, linear_modulation[m], 0, 1, 96, 1, total, single, steady);
        if (hung) break;
        $display(
            "make test, tb_short_streams: %0dx4 %0d-QAM linear, NSC 96, NSYM 1, one estimate per 1, %0d jobs: %.3f cycles/RE between the first and last job end (target none)",
            nt, 4 << (2 * linear_modulation[m]), count, real'(steady) / real'((count - 1) * 96));
      end
    end
    stream_mode = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Cycle-exact helpers
  // ---------------------------------------------------------------------------

  // Step past the next falling edge, after the cycle count has moved
  task automatic next_cycle();
    /*verilator no_inline_task*/
    @(negedge clk);
    #1;
  endtask

  task automatic wait_cycle(input longint unsigned target);
    /*verilator no_inline_task*/
    next_cycle();
    while (cycle < target) next_cycle();
  endtask

  // Run one APB access whose access phase falls in the given cycle
  task automatic apb_access_at(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                               input longint unsigned access_cycle, output logic [31:0] rdata);
    /*verilator no_inline_task*/
    bit err;
    next_cycle();
    check(group, cycle + 1 <= access_cycle, $sformatf(
          "access to %h planned for cycle %0d starts late, at %0d", addr, access_cycle, cycle));
    while (cycle + 1 < access_cycle) next_cycle();
    apb_access(write, addr, wdata, 4'hF, rdata, err, 1);
  endtask

  function automatic longint unsigned status_cycle_of(vol_tb_job job);
    /*verilator no_inline_task*/
    foreach (status_done_addr[i]) begin
      if (status_done_addr[i] == job.status_addr) return status_done_cycle[i];
    end
    return 0;
  endfunction

  function automatic int region_index(longint unsigned lo);
    /*verilator no_inline_task*/
    foreach (regions[i]) begin
      if (regions[i].lo == lo && !regions[i].status) return i;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Malformed job between two good ones keeps the schedule
  // ---------------------------------------------------------------------------

  task automatic test_malformed_timing();
    /*verilator no_inline_task*/
    int fields[5] = '{3, 7, 12, 15, 16};
    logic [31:0] data;
    group = "tb_malformed_timing";
    $display("[%0d] timing of good, malformed, good against good, good", cycle);
    set_mem_fixed(100);
    foreach (fields[round]) begin
      vol_tb_job first = gen.random_exact(150);
      vol_tb_job bad = gen.random_exact(96);
      vol_tb_job second = gen.random_exact(150);
      longint unsigned status_at[2];
      int unsigned cycles[2];
      gen.place(first);
      gen.fill(first);
      gen.place(bad);
      break_field(bad, fields[round]);
      gen.place(second);
      gen.fill(second);
      $display("[%0d] first %s", cycle, first.describe());
      $display("[%0d] third %s", cycle, second.describe());

      // Run both streams with the same APB timing; the good-good run reads ID in place of the push
      for (int run = 0; run < 2; run++) begin
        longint unsigned push_cycle;
        $display("[%0d] field %0d, %s: tag %0d, %s, tag %0d", cycle, fields[round],
                 run == 0 ? string'("good-good") : string'("good-malformed-good"), first.tag,
                 run == 0 ? "no push" : $sformatf
                 ("malformed tag %h shape %h trellis %h size %h scale %h", bad.tag, bad.shape,
                  bad.trellis, bad.size, bad.scale), second.tag);
        reset_all();
        start_block();
        submit(first);
        push_cycle = cycle;
        if (run == 1) begin
          submit(bad);
        end else begin
          program_job(bad);
          apb_read(RegId, data);
        end
        submit(second);
        wait_jobs();
        if (hung) return;
        status_at[run] = status_cycle_of(second) - push_cycle;
        check_pending();
        cycles[run] = second.cycles;
        expect_irq(run == 0 ? 4'h1 : 4'h3);
      end

      $display(
          "[%0d] field %0d: third job CYCLES %0d, status write at +%0d; good-good CYCLES %0d, +%0d",
          cycle, fields[round], cycles[1], status_at[1], cycles[0], status_at[0]);
      check(group, cycles[0] == cycles[1] && cycles[0] != 0, $sformatf(
            "field %0d, %s: CYCLES %0d after a malformed job, %0d without",
            fields[round],
            second.describe(),
            cycles[1],
            cycles[0]
            ));
      check(group, status_at[0] == status_at[1], $sformatf(
            "field %0d, %s: status write %0d cycles after the first push, %0d without the malformed job",
            fields[round],
            second.describe(),
            status_at[1],
            status_at[0]
            ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Bus errors against a clean run of the same stream
  // ---------------------------------------------------------------------------

  task automatic test_bus_error_more();
    /*verilator no_inline_task*/
    string places[3] = '{"channel read of the next job", "mid-burst sample read", "LLR write"};
    bit watching = 1;
    int unsigned lead_bytes = 0;
    int unsigned beat_bytes = 0;
    longint unsigned beat_first = 0;
    longint unsigned beat_last = 0;
    group = "tb_bus_error_more";
`ifdef VOL_GATE
    check(group, 0, "the netlist has no internal LLR beat handshake to watch");
    return;
`endif
    $display("[%0d] bus errors against clean runs, fixed 100-cycle latency", cycle);
    set_mem_fixed(100);

    // Watch the leading job's LLR beats where they are handed to the memory master, because
    // its bursts reach the bus only once their data is complete
    fork
      while (watching) begin
        @(posedge clk);
`ifndef VOL_GATE
        if (u_dut.llr_dma_beat_valid && u_dut.llr_dma_beat_ready && beat_bytes < lead_bytes) begin
          if (beat_first == 0) beat_first = cycle;
          beat_last = cycle;
          beat_bytes += $countones(u_dut.llr_dma_beat.strb);
        end
`endif
      end
    join_none
    foreach (places[place]) begin
      vol_tb_job jobs[3];
      vol_tb_job failing;
      int unsigned clean_cycles[3];
      for (int i = 0; i < 3; i++) begin
        jobs[i] = new();
        jobs[i].encode(gen.rng.range(1, 2), 4, gen.rng.range(0, 3), 0, gen.rng.range(0, 2),
                       gen.rng.chance(50), i == 0 ? 96 : 48, 2);
        jobs[i].scale = gen.random_scale();
        gen.place(jobs[i]);
        gen.fill(jobs[i]);
      end
      failing = jobs[1];

      // Run clean, then with SLVERR, then with DECERR
      for (int run = 0; run < 3; run++) begin
        logic [1:0] resp = run == 1 ? AxiRespSlverr : AxiRespDecerr;
        reset_all();
        start_block();
        late_writes = 0;
        late_addresses = 0;
        lead_bytes = jobs[0].llr_bytes();
        beat_bytes = 0;
        beat_first = 0;
        beat_last = 0;
        foreach (jobs[i]) begin
          jobs[i].read_error  = 0;
          jobs[i].write_error = 0;
        end
        if (run == 0) begin
          $display("[%0d] clean run: %s, %s, %s", cycle, jobs[0].describe(), jobs[1].describe(),
                   jobs[2].describe());
        end else begin
          $display("[%0d] %s on the %s of tag %0d", cycle, run == 1 ? "SLVERR" : "DECERR",
                   places[place], failing.tag);
          case (place)
            0: begin
              rd_err = '{
                  armed: 1,
                  lo: failing.ch_addr,
                  hi: failing.ch_addr + longint'(failing.num_est() * failing.entry_bytes()),
                  beat: gen.rng.range(0, 3),
                  resp: resp,
                  default: 0
              };
              failing.read_error = 1;
            end
            1: begin
              rd_err = '{
                  armed: 1,
                  lo: failing.y_addr,
                  hi: failing.y_addr + longint'(failing.num_re() * failing.nr * 4),
                  skip: gen.rng.range(1, 2),
                  beat: 1,
                  resp: resp,
                  default: 0
              };
              failing.read_error = 1;
            end
            default: begin
              wr_err = '{
                  armed: 1,
                  lo: failing.llr_addr,
                  hi: failing.llr_addr + longint'(failing.llr_bytes()),
                  skip: gen.rng.range(0, 1),
                  resp: resp,
                  default: 0
              };
              failing.write_error = 1;
            end
          endcase
        end
        foreach (jobs[i]) submit(jobs[i]);
        if (run > 0) failing.exp_code = place == 2 ? 3 : 2;
        wait_jobs();
        if (hung) return;

        // Check that the error hit where it was meant to
        if (run > 0) begin
          check(group, place == 2 ? wr_err.fired : rd_err.fired,
                "the bus error was never injected");
          failing.err_addr = place == 2 ? wr_err.burst_addr : rd_err.burst_addr;
          if (place == 0) begin
            check(group,
                  beat_bytes == lead_bytes && beat_first < rd_err.fire_cycle &&
                  rd_err.fire_cycle < beat_last,
                  $sformatf(
                  "channel read of tag %0d at cycle %0d, outside the LLR beats of tag %0d (cycles %0d to %0d)",
                  failing.tag,
                  rd_err.fire_cycle,
                  jobs[0].tag,
                  beat_first,
                  beat_last
                  ));
          end
          if (place == 1) begin
            check(group, rd_err.burst_len >= 1, $sformatf(
                  "sample error hit a single-beat burst at %h", rd_err.burst_addr));
          end
        end
        check_pending();
        check(group, late_writes == 0, $sformatf(
              "%0d LLR bytes written after the write error", late_writes));
        check(group, late_addresses <= 7, $sformatf(
              "%0d LLR addresses presented after the write error", late_addresses));
        expect_irq(run == 0 ? 4'h1 : 4'h3);

        // Compare job times with the clean run
        foreach (jobs[i]) begin
          if (run == 0) clean_cycles[i] = jobs[i].cycles;
          else
            check(group, jobs[i].cycles == clean_cycles[i], $sformatf(
                  "%s error on the %s: tag %0d reports CYCLES %0d, %0d in the clean run",
                  run == 1 ? "SLVERR" : "DECERR",
                  places[place],
                  jobs[i].tag,
                  jobs[i].cycles,
                  clean_cycles[i]
                  ));
        end
      end
    end
    watching = 0;
    disarm_errors();
  endtask

  // ---------------------------------------------------------------------------
  // Noise-free outer points
  // ---------------------------------------------------------------------------

  // Compare LLR signs of the design and the model with the bits sent
  function automatic void check_sent_bits(vol_tb_job job);
    /*verilator no_inline_task*/
    int wrong = 0;
    int model_wrong = 0;
    string first = "";
    for (int i = 0; i < job.num_re() * job.nt; i++) begin
      int label = job.tx_label[i];
      for (int b = 0; b < job.q; b++) begin
        longint unsigned addr = job.llr_addr + longint'(i * job.q) + longint'(b);
        int got = int'($signed(vol_mem_rd(addr)));
        int model = int'($signed(8'(vol_exp_rd(addr))));
        bit one = label[job.q-1-b];
        if (one ? got >= 0 : got <= 0) begin
          if (wrong == 0) begin
            first = $sformatf(
                "RE %0d layer %0d bit %0d of label %0d: LLR %0d, model %0d, double path %.2f",
                i / job.nt,
                i % job.nt,
                b,
                label,
                got,
                model,
                vol_expf_rd(
                    addr
                )
            );
          end
          wrong++;
        end
        if (one ? model >= 0 : model <= 0) model_wrong++;
      end
    end
    check(group, wrong == 0, $sformatf(
          "%s: %0d LLR signs differ from the bits sent, first %s", job.describe(), wrong, first));
    check(group, model_wrong == 0, $sformatf(
          "%s: %0d model LLR signs differ from the bits sent", job.describe(), model_wrong));
  endfunction

  task automatic test_outer_points();
    /*verilator no_inline_task*/
    real rho_edge[4] = '{4.0, 1.4, 4.2, 9.8};
    group = "tb_outer_points";
    $display("[%0d] noise-free outer points, every modulation at one and two layers", cycle);
    set_mem_random(70, 40);
    reset_all();
    start_block();
    gen.set_noise = 1;
    gen.noise_free = 1;
    gen.outer_only = 1;
    gen.flat_gain = 1;
    gen.keep_labels = 1;
    gen.channel_exponent = 1;
    gen.cov_exponent = 0;
    gen.sym_offset_lo = 0;
    gen.sym_offset_hi = 1;

    // Set the noise level by the floor, at high SNR and then at 0.7 times the SNR below
    // which a detector biased toward the origin moves the outer points inward
    for (int level = 0; level < 2; level++) begin
      real n0 = level == 0 ? 2048.0 : 4096.0;
      vol_tb_job jobs[$];
      set_globals(0, int'(n0 * 256.0), 'h400, 'h7FFF, 1);
      for (int modulation = 0; modulation < 4; modulation++) begin
        for (int nt = 1; nt <= 2; nt++) begin
          vol_tb_job job = new();
          real rho = level == 0 ? 1000.0 : rho_edge[modulation];
          job.encode(nt, 2 * nt, modulation, 0, 1, 0, 24, 2);
          job.scale = 'hF0;
          gen.noise_power = n0;
          gen.channel_rms = $sqrt(rho * n0 / real'(job.nr));
          gen.place(job);
          gen.fill(job);
          $display("[%0d] push %s, N0 %.0f, SNR %.1f dB", cycle, job.describe(), n0, 10.0 * $log10
                   (rho));
          submit(job);
          model_float(job);
          jobs.push_back(job);
        end
      end
      wait_jobs();
      if (hung) break;
      foreach (jobs[i]) check_sent_bits(jobs[i]);
      check_pending();
    end
    gen.clear_settings();
    if (!hung) expect_irq(4'h1);
  endtask

  // ---------------------------------------------------------------------------
  // Noise level swept over powers of four
  // ---------------------------------------------------------------------------

  task automatic model_float(vol_tb_job job);
    /*verilator no_inline_task*/
    void'(vol_model_job_float(
        job.tag,
        job.shape,
        job.trellis,
        job.size,
        job.scale,
        job.ch_addr,
        job.grp_addr,
        job.y_addr,
        job.la_addr,
        job.llr_addr,
        job.status_addr,
        glob_pivot_floor,
        glob_n0_floor,
        glob_cov_load,
        glob_clip_level,
        glob_clip_shift,
        0
    ));
  endtask

  // Count LLRs whose sign differs from the double-precision path, where that one is clear
  function automatic void check_float_signs(vol_tb_job job, real limit, inout int compared,
                                            inout int differ, inout string first);
    /*verilator no_inline_task*/
    for (int i = 0; i < job.llr_bytes(); i++) begin
      longint unsigned addr = job.llr_addr + longint'(i);
      real f = vol_expf_rd(addr);
      int got = int'($signed(vol_mem_rd(addr)));
      if (f != f || (f < limit && f > -limit)) continue;
      compared++;
      if ((f > 0.0) != (got > 0) || got == 0) begin
        if (differ == 0) begin
          first = $sformatf(
              "%s, RE %0d byte %0d: LLR %0d, double path %.2f",
              job.describe(),
              i / (job.nt * job.q),
              i % (job.nt * job.q),
              got,
              f
          );
        end
        differ++;
      end
    end
  endfunction

  task automatic test_n0_sweep();
    /*verilator no_inline_task*/
    localparam real SignLimit = 4.0;
    int compared = 0;
    int differ = 0;
    int prior_compared = 0;
    int prior_differ = 0;
    string first = "";
    string prior_first = "";
    group = "tb_n0_sweep";
    $display("[%0d] random exact jobs with N0 from 4^6 to 4^13", cycle);
    set_mem_random(70, 40);
    reset_all();
    set_globals(0, N0FloorMin, 'h400, 'h7FFF, 1);
    start_block();
    gen.set_noise = 1;
    gen.sym_offset_lo = 0;
    gen.sym_offset_hi = 1;
    for (int k = 6; k <= 13; k++) begin
      vol_tb_job jobs[$];
      for (int i = 0; i < 2; i++) begin
        vol_tb_job job = gen.random_exact(96);
        real n0 = $pow(4.0, real'(k)) * $pow(2.0, -0.3 + 2.0 * gen.rng.uniform());
        real cq = 1.0 / $sqrt(2.0 * real'((1 << job.q) - 1) / 3.0);
        real snr = $pow(
            10.0, (3.0 + 6.0 * real'(job.modulation) + 17.0 * gen.rng.uniform()) / 10.0
        );
        real rms = $sqrt(n0 * snr / real'(job.nt));
        real t;
        if (rms > 256.0 * $sqrt(n0) / cq) rms = 256.0 * $sqrt(n0) / cq;
        if (rms > 2000.0) rms = 2000.0;
        if (rms < 4.0) rms = 4.0;

        // Pick exponents that keep the covariance mantissa between 2^14 and 2^16
        gen.channel_exponent = 0;
        while (gen.channel_exponent < 15 && n0 * $pow(
            4.0, real'(gen.channel_exponent)
        ) < 2048.0)
        gen.channel_exponent++;
        t = n0 * $pow(4.0, real'(gen.channel_exponent));
        gen.cov_exponent = 0;
        while (gen.cov_exponent < 15 && t / $pow(
            2.0, real'(gen.cov_exponent + 1)
        ) >= 16384.0)
        gen.cov_exponent++;
        gen.noise_power = n0;
        gen.channel_rms = rms;
        gen.place(job);
        gen.fill(job);
        $display("[%0d] push %s, N0 %g, channel rms %.1f, exponents %0d/%0d", cycle,
                 job.describe(), n0, rms, gen.channel_exponent, gen.cov_exponent);
        submit(job);
        model_float(job);
        jobs.push_back(job);
      end
      wait_jobs();
      if (hung) break;
      foreach (jobs[i]) begin
        if (jobs[i].apriori)
          check_float_signs(jobs[i], SignLimit, prior_compared, prior_differ, prior_first);
        else check_float_signs(jobs[i], SignLimit, compared, differ, first);
        check(group, status_byte(jobs[i], 8) == 0 && status_byte(jobs[i], 9) == 0, $sformatf(
              "tag %0d: noise level clamped, so N0 is not the one swept", jobs[i].tag));
      end
      check_pending();
    end
    gen.clear_settings();
    $display("[%0d] %0d LLRs with a double-path magnitude of %.0f or more, %0d signs differ",
             cycle, compared, SignLimit, differ);

    // Check jobs with a priori input too, since the slice takes the sliced layer's prior
    $display("[%0d] with a priori input: %0d of %0d signs differ, first %s", cycle, prior_differ,
             prior_compared, prior_first);
    check(group, prior_differ == 0, $sformatf(
          "%0d of %0d LLR signs with a priori input differ from the double-precision path, first: %s",
          prior_differ,
          prior_compared,
          prior_first
          ));
    check(group, compared > 0 && differ == 0, $sformatf(
          "%0d of %0d LLR signs differ from the double-precision path, first: %s",
          differ,
          compared,
          first
          ));
  endtask

  // ---------------------------------------------------------------------------
  // Group context reuse under slow write responses
  // ---------------------------------------------------------------------------

  task automatic test_context_reuse();
    /*verilator no_inline_task*/
    int unsigned scales[3] = '{'h80, 0, 'h20};
    string names[3] = '{"A", "B", "C"};
    group = "tb_context_reuse";
    $display("[%0d] one-group jobs A, B, C with slow write responses", cycle);
    set_mem_random(60, 40);
    mem_cfg.write_extra_min = 300;
    mem_cfg.write_extra_max = 600;
    mem_cfg.b_percent = 25;
    reset_all();
    start_block();
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 3; i++) begin
        vol_tb_job job = new();
        int nt = gen.rng.range(1, 2);
        job.encode(nt, gen.rng.range(2, 4), gen.rng.range(0, 3), 0, gen.rng.range(0, 2),
                   gen.rng.chance(50), 12 * gen.rng.range(1, 4), gen.rng.range(1, 2));
        job.scale = scales[i] != 0 ? scales[i] : gen.random_scale();
        gen.place(job);
        gen.fill(job);
        $display("[%0d] push %s: %s", cycle, names[i], job.describe());
        submit(job);
      end
      wait_jobs();
      if (hung) return;
      check_pending();
    end
    expect_irq(4'h1);
  endtask

  // ---------------------------------------------------------------------------
  // Short groups back to back
  // ---------------------------------------------------------------------------

  task automatic test_short_groups();
    /*verilator no_inline_task*/
    longint unsigned total;
    longint unsigned single;
    longint unsigned steady;
    int count = 16;
    group = "tb_short_groups";
    $display("[%0d] 2x4 256-QAM, NSC 60, NSYM 1, one estimate per subcarrier, 100-cycle latency",
             cycle);
    set_mem_fixed(100);
    reset_all();
    start_block();
    run_stream(count, 2, 4, 3, 0, 1, 60, 1, total, single, steady);
    if (hung) return;
    $display("make test, +test=short_groups: %0d jobs in %0d cycles, %.3f cycles/RE", count, total,
             real'(total) / real'(count * 60));
    $display(
        "make test, +test=short_groups: %.3f cycles/RE between the first and last job end, CYCLES of one job %0d",
        real'(steady) / real'((count - 1) * 60), single);
  endtask

  // ---------------------------------------------------------------------------
  // Failed status writes
  // ---------------------------------------------------------------------------

  task automatic arm_status_error(vol_tb_job job, logic [1:0] resp);
    /*verilator no_inline_task*/
    st_err = '{armed: 1, lo: job.status_addr, hi: job.status_addr + 32, resp: resp, default: 0};
    job.status_error = 1;
  endtask

  task automatic test_status_error();
    /*verilator no_inline_task*/
    vol_tb_job jobs[5];
    group = "tb_status_error";
    $display("[%0d] failed status writes", cycle);
    set_mem_random(70, 30);
    reset_all();
    start_block();
    for (int i = 0; i < 5; i++) begin
      jobs[i] = gen.random_exact(150);
      gen.place(jobs[i]);
      gen.fill(jobs[i]);
    end

    // Fail the status write of a clean job
    $display("[%0d] SLVERR on the status write of tag %0d", cycle, jobs[0].tag);
    arm_status_error(jobs[0], AxiRespSlverr);
    submit(jobs[0]);
    wait_jobs();
    if (hung) return;
    check(group, st_err.fired, "the status write error was never injected");
    check_pending();
    expect_reg(RegCntJobs, 1, "CNT_JOBS");
    expect_reg(RegCntErrors, 1, "CNT_ERRORS");
    expect_irq(4'h3);

    // Fail an LLR write and the status write of the same job
    $display("[%0d] LLR write error and DECERR on the status write of tag %0d, then tag %0d",
             cycle, jobs[1].tag, jobs[2].tag);
    disarm_errors();
    wr_err = '{
        armed: 1,
        lo: jobs[1].llr_addr,
        hi: jobs[1].llr_addr + longint'(jobs[1].llr_bytes()),
        skip: gen.rng.range(0, 1),
        resp: AxiRespSlverr,
        default: 0
    };
    jobs[1].write_error = 1;
    arm_status_error(jobs[1], AxiRespDecerr);
    submit(jobs[1]);
    submit(jobs[2]);
    jobs[1].exp_code = 3;
    wait_jobs();
    if (hung) return;
    check(group, st_err.fired && wr_err.fired, "an error was never injected");
    jobs[1].err_addr = wr_err.burst_addr;
    check_pending();
    expect_reg(RegCntJobs, 3, "CNT_JOBS");
    expect_reg(RegCntErrors, 2, "CNT_ERRORS");
    expect_irq(4'h3);

    // Fail the status write of a malformed job
    $display("[%0d] SLVERR on the status write of malformed tag %0d, then tag %0d", cycle,
             jobs[3].tag, jobs[4].tag);
    disarm_errors();
    break_field(jobs[3], 9);
    arm_status_error(jobs[3], AxiRespSlverr);
    submit(jobs[3]);
    submit(jobs[4]);
    wait_jobs();
    if (hung) return;
    check(group, st_err.fired, "the status write error was never injected");
    check_pending();
    expect_reg(RegCntJobs, 5, "CNT_JOBS");
    expect_reg(RegCntErrors, 3, "CNT_ERRORS");
    expect_irq(4'h3);
    disarm_errors();
  endtask

  // ---------------------------------------------------------------------------
  // Register updates by hardware and software in one cycle
  // ---------------------------------------------------------------------------

  vol_tb_job same_prefill[$];
  vol_tb_job same_last;
  longint unsigned same_base;
  longint unsigned same_end[int];

  // Reset, end the prefill jobs, clear the causes and push the last malformed job
  task automatic same_cycle_setup(input int prefill);
    /*verilator no_inline_task*/
    reset_all();
    #1;
    same_base = cycle;
    set_mem_fixed(30);
    start_block();
    for (int i = 0; i < prefill; i++) submit(same_prefill[i]);
    wait_cycle(same_base + 800);
    apb_write(RegIrqStatus, 32'hF);
    submit(same_last);
  endtask

  // Read a register in the cycle at the given offset from the reference job end
  task automatic same_cycle_probe(input int prefill, input logic [11:0] addr, input int offset,
                                  output logic [31:0] data);
    /*verilator no_inline_task*/
    same_cycle_setup(prefill);
    apb_access_at(0, addr, 0, same_base + same_end[prefill] + 64'(offset), data);
    repeat (100) @(negedge clk);
  endtask

  // Find the last offset at which a read still returns the old value
  task automatic same_cycle_find(input int prefill, input logic [11:0] addr, input string name,
                                 output int found);
    /*verilator no_inline_task*/
    logic [31:0] old_value;
    logic [31:0] data;
    int lo = -4;
    int hi = 16;
    same_cycle_probe(prefill, addr, lo, old_value);
    same_cycle_probe(prefill, addr, hi, data);
    found = -100;
    check(group, data != old_value, $sformatf(
          "%s reads %h both %0d and %0d cycles from the status response", name, data, lo, hi));
    if (data == old_value) return;
    while (hi - lo > 1) begin
      int mid = (lo + hi) / 2;
      same_cycle_probe(prefill, addr, mid, data);
      if (data == old_value) lo = mid;
      else hi = mid;
    end
    found = lo;
    $display("[%0d] %s with %0d jobs ended before: update in cycle %0d of the status response",
             cycle, name, prefill, found);
  endtask

  // Write a register in the cycle at the given offset from the reference job end
  task automatic same_cycle_write(input int prefill, input logic [11:0] addr,
                                  input logic [31:0] value, input int offset);
    /*verilator no_inline_task*/
    logic [31:0] unused;
    same_cycle_setup(prefill);
    apb_access_at(1, addr, value, same_base + same_end[prefill] + 64'(offset), unused);
    repeat (100) @(negedge clk);
  endtask

  task automatic test_same_cycle();
    /*verilator no_inline_task*/
    int at_count;
    int at_irq;
    int at_log;
    int at_full;
    int same_prefill_counts[2] = '{2, 8};
    logic [31:0] data;
    group = "tb_same_cycle";
    $display("[%0d] hardware and software updates in one cycle", cycle);
    same_prefill.delete();
    for (int i = 0; i < 9; i++) begin
      vol_tb_job job = gen.random_exact(96);
      gen.place(job);
      break_field(job, 9);
      if (i < 8) same_prefill.push_back(job);
      else same_last = job;
    end

    // Take the time of the last job's status response
    foreach (same_prefill_counts[i]) begin
      int prefill = same_prefill_counts[i];
      same_cycle_setup(prefill);
      wait_jobs();
      same_end[prefill] = status_cycle_of(same_last) - same_base;
      check(group, !hung && status_cycle_of(same_last) != 0, $sformatf(
            "reference run after %0d jobs without a status response", prefill));
      if (hung || status_cycle_of(same_last) == 0) return;
      pending.delete();
    end

    // Find the cycles in which each register changes
    same_cycle_find(2, RegCntJobs, "CNT_JOBS", at_count);
    same_cycle_find(2, RegIrqStatus, "IRQ_STATUS", at_irq);
    same_cycle_find(2, RegElogStatus, "ELOG_STATUS", at_log);
    same_cycle_find(8, RegElogStatus, "ELOG_STATUS of a full log", at_full);
    if (at_count < -4 || at_irq < -4 || at_log < -4 || at_full < -4) return;

    for (int d = -1; d <= 1; d++) begin
      // Clear a counter around its increment
      same_cycle_write(2, RegCntJobs, 0, at_count + d);
      apb_read(RegCntJobs, data);
      check(group, data == (d <= 0 ? 1 : 0), $sformatf(
            "CNT_JOBS cleared at %0d of its increment reads %0d, expected %0d", d, data, d <= 0));

      // Clear the interrupt causes around their setting
      same_cycle_write(2, RegIrqStatus, 32'hF, at_irq + d);
      apb_read(RegIrqStatus, data);
      check(group, data == (d <= 0 ? 3 : 0), $sformatf(
            "IRQ_STATUS cleared at %0d of JOB_DONE reads %h, expected %h", d, data, d <= 0 ? 3 : 0
            ));

      // Pop the log around a push
      same_cycle_write(2, RegElogPop, 0, at_log + d);
      expect_reg(RegElogStatus, 2, $sformatf("ELOG_STATUS after a pop at %0d of a push", d));
      expect_elog(same_prefill[1].tag, 1, 9, 0);
      expect_elog(same_last.tag, 1, 9, 0);

      // Pop the full log around a push
      same_cycle_write(8, RegElogPop, 0, at_full + d);
      expect_reg(RegElogStatus, d <= 0 ? 8 : 32'h107, $sformatf(
                 "ELOG_STATUS after a pop at %0d of a push to the full log", d));
      for (int i = 1; i < 8; i++) expect_elog(same_prefill[i].tag, 1, 9, 0);
      if (d <= 0) expect_elog(same_last.tag, 1, 9, 0);

      // Clear OVERFLOW around its setting
      same_cycle_write(8, RegElogStatus, 32'h100, at_full + d);
      apb_read(RegElogStatus, data);
      check(group, data[8] == (d <= 0), $sformatf(
            "ELOG_STATUS.OVERFLOW cleared at %0d of its setting reads %0d, expected %0d",
            d,
            data[8],
            d <= 0
            ));
    end
    pending.delete();
  endtask

  // ---------------------------------------------------------------------------
  // One job of each detector mode
  // ---------------------------------------------------------------------------

  // Keep the jobs short, because the test also runs on the netlist
  task automatic test_modes();
    /*verilator no_inline_task*/
    vol_tb_job jobs[3];
    group = "tb_modes";
    trellis_lanes();
    $display("[%0d] one exact, one trellis and one linear job", cycle);
    set_mem_random(70, 40);
    reset_all();
    start_block();

    // Exact 2x4 256-QAM, trellis (4,4,4) at 4x4 16-QAM, linear 4x4 64-QAM
    jobs[0] = new();
    jobs[0].encode(2, 4, 3, 0, 1, 1, 48, 1);
    jobs[1] = new();
    jobs[1].encode(4, 4, 1, 1, 0, 1, 12, 1);
    jobs[1].set_trellis(4, 4, 1);
    jobs[2] = new();
    jobs[2].encode(4, 4, 2, 2, 0, 1, 12, 1);

    foreach (jobs[i]) begin
      jobs[i].scale = gen.random_scale();
      gen.place(jobs[i]);
      gen.fill(jobs[i]);
      $display("[%0d] push %s", cycle, jobs[i].describe());
      submit(jobs[i]);
    end
    wait_jobs();
    check_pending();
    $display("[%0d] jobs of the three modes checked", cycle);
    if (!hung) expect_irq(4'h1);
  endtask

  `include "dv/tb/tb_trellis.svh"
  `include "dv/tb/tb_stress.svh"
  `include "dv/tb/tb_linear.svh"
  `include "dv/tb/tb_whiten.svh"
  `include "dv/tb/tb_dense.svh"
  `include "dv/tb/tb_prior_ceiling.svh"
  `include "dv/tb/tb_prior_own.svh"
  `include "dv/tb/tb_job_end.svh"

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  string test_list;
  int job_count;

  function automatic bit selected(string name);
    /*verilator no_inline_task*/
    string padded = {",", test_list, ","};
    string key = {",", name, ","};
    for (int i = 0; i + key.len() <= padded.len(); i++) begin
      if (padded.substr(i, i + key.len() - 1) == key) return 1;
    end
    return 0;
  endfunction

  // Fail a run whose test list names a test that does not exist, because it would run nothing
  function automatic void check_test_list();
    /*verilator no_inline_task*/
    string known[] = '{
        "regs",
        "exact",
        "stream",
        "malformed",
        "bus_error",
        "reset",
        "invariant",
        "throughput",
        "short_streams",
        "malformed_timing",
        "bus_error_more",
        "outer_points",
        "n0_sweep",
        "context_reuse",
        "short_groups",
        "status_error",
        "same_cycle",
        "trellis",
        "trellis_shapes",
        "trellis_exhaustive",
        "trellis_recovery",
        "trellis_invariant",
        "trellis_throughput",
        "stress",
        "faults",
        "linear",
        "whiten",
        "dense",
        "recoveries_wide",
        "modes",
        "prior_ceiling",
        "prior_own",
        "end_order",
        "mode_history"
    };
    string padded = {test_list, ","};
    int start = 0;
    for (int i = 0; i < padded.len(); i++) begin
      if (padded.substr(i, i) == ",") begin
        string name = padded.substr(start, i - 1);
        bit found = 0;
        foreach (known[k]) begin
          if (known[k] == name) found = 1;
        end
        if (!found) check("tb", 0, $sformatf("unknown test \"%s\" in +test", name));
        start = i + 1;
      end
    end
  endfunction

  initial begin
    // Start in reset, so that the memory model ignores the design's random start state
    rst_n   = 1'b0;
    apb_req = '0;
    if (!$value$plusargs("test=%s", test_list))
      test_list = {
        "regs,exact,stream,malformed,bus_error,reset,invariant,bus_error_more,",
        "n0_sweep,context_reuse,short_groups,status_error,same_cycle"
      };
    // Take the simulator's own seed when no seed is given
    if (!$value$plusargs("seed=%d", test_seed)) test_seed = $urandom % 100000;
    if (!$value$plusargs("jobs=%d", job_count)) job_count = 6;
    test_name = test_list;
    gen = new(64'(test_seed));
    mem_cfg.seed = 64'(test_seed);
    $display("testbench: tests %s, seed %0d", test_list, test_seed);
    check_test_list();

    if (selected("regs")) test_regs();
    if (selected("exact")) test_exact_random(job_count);
    if (selected("stream")) test_stream(4);
    if (selected("malformed")) test_malformed(6);
    if (selected("bus_error")) test_bus_error();
    if (selected("reset")) test_reset();
    if (selected("invariant")) test_invariant();
    if (selected("throughput")) test_throughput();
    if (selected("short_streams")) test_short_streams();
    if (selected("malformed_timing")) test_malformed_timing();
    if (selected("bus_error_more")) test_bus_error_more();
    if (selected("outer_points")) test_outer_points();
    if (selected("n0_sweep")) test_n0_sweep();
    if (selected("context_reuse")) test_context_reuse();
    if (selected("short_groups")) test_short_groups();
    if (selected("status_error")) test_status_error();
    if (selected("same_cycle")) test_same_cycle();
    if (selected("trellis")) test_trellis_random(job_count);
    if (selected("trellis_shapes")) test_trellis_shapes();
    if (selected("trellis_exhaustive")) test_trellis_exhaustive();
    if (selected("trellis_recovery")) test_trellis_recovery();
    if (selected("trellis_invariant")) test_trellis_invariant();
    if (selected("trellis_throughput")) test_trellis_throughput();
    if (selected("stress")) test_stress();
    if (selected("faults")) test_faults();
    if (selected("linear")) test_linear(job_count);
    if (selected("whiten")) test_whiten(job_count);
    if (selected("dense")) test_dense(4 * job_count);
    if (selected("recoveries_wide")) test_recoveries_wide();
    if (selected("modes")) test_modes();
    if (selected("prior_ceiling")) test_prior_ceiling();
    if (selected("prior_own")) test_prior_own();
    if (selected("end_order")) test_end_order();
    if (selected("mode_history")) test_mode_history();

    group = "tb_bus_model";
    check(group, protocol_errors == 0, $sformatf(
          "%0d AXI protocol errors, first: %s", protocol_errors, protocol_first));
    check(group, stray_writes == 0, $sformatf(
          "%0d stray writes, first: %s", stray_writes, stray_first));
    check(group, reset_busy_cycles == 0, $sformatf(
          "%0d cycles with a valid, ready or interrupt not low in reset, first %s",
          reset_busy_cycles,
          reset_busy_first
          ));
    $display(
        "memory: %0d write bursts, %0d with AWREADY held for WVALID, %0d with AW after the first W beat",
        write_bursts_total, write_bursts_held, aw_after_data);
`ifdef VOL_GATE_RESETS
    check("tb_gate_reset", gate_checks > 0, "no reset release was checked");
`endif
    print_summary();
    if (total_failed() != 0) $fatal(1, "testbench failed");
    $finish;
  end

  // Stop a run that hangs outside every watchdog
  initial begin
    longint unsigned limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 5_000_000;
    wait (cycle >= limit);
    check("tb", 0, $sformatf("run stopped after %0d cycles", limit));
    print_summary();
    $fatal(1, "testbench hung");
  end

endmodule
