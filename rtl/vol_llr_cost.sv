// Per-RE cost tables and table writes

module vol_llr_cost
  import vol_pkg::*;
  import vol_trellis_pkg::*;
#(
    // The sizes of this stage do not depend on the configuration
    // verilator lint_off UNUSEDPARAM
    parameter vol_cfg_t Cfg = VolCfgDefault
    // verilator lint_on UNUSEDPARAM
) (
    input logic clk_i,
    // The reset also gates the assertions, which Verilator takes for a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic re_valid_i,
    output logic re_pop_o,
    // The unused bits of the exact and linear views of the targets are never read
    // verilator lint_off UNUSEDSIGNAL
    input vol_llr_re_t re_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic prior_valid_i,
    output logic prior_pop_o,
    input logic [DataW-1:0] prior_i,
    output logic chb_rd_valid_o,
    input logic chb_rd_ready_i,
    output vol_chb_rd_t chb_rd_o,
    input logic chb_rsp_valid_i,
    // The pivots and the sample exponents are not needed past the matched filter
    // verilator lint_off UNUSEDSIGNAL
    input vol_chb_fac_t chb_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic room_i,
    output logic store_o,
    output logic [DataW-1:0] store_data_o,
    input logic drive_free_i,
    input logic sweep_free_i,
    output logic tab_valid_o,
    output vol_tab_line_t tab_o,
    output logic slc_valid_o,
    output vol_tab_slice_t slc_o,
    output logic re_valid_o,
    input logic re_ready_i,
    output vol_re_cost_t re_o
);

  // Records between the take and the lanes, enough to cover the chbuf read, the
  // slice and the store read of the sweep at one RE per four cycles
  localparam int unsigned Slots = 6;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned DriveCountW = $clog2(TrContexts + 1);
  localparam int unsigned StoreCountW = $clog2(TabSlots + 1);
  localparam int unsigned StorePtrW = $clog2(TabSlots);
  localparam int unsigned GapW = 3;
  localparam int unsigned MinGap = 4;

  // RE from the take to its last table write
  typedef struct packed {
    logic early;  // asked one cycle ahead, so the response waits a cycle
    logic [SlotW-1:0] rec;
    vol_tab_dest_e dest;
    logic [TabSlotW-1:0] slot;
    logic [TabIndexW-1:0] lines;  // lines less one
  } way_t;

  // Estimate fields that the cost stage reads
  typedef struct packed {
    logic [MaxOrders-1:0][MaxLayers-1:0][LW-1:0] l_diag;
    logic [MaxOrders-1:0][5:0][1:0][LW-1:0] l_off;
    logic [SliceOrders-1:0][1:0][DfeW-1:0] dfe;
    logic [SliceOrders-1:0][IsqW-1:0] winv_m;
    logic [SliceOrders-1:0][IsqExpW-1:0] winv_e;
    logic [MaxLayers-1:0] erase;
    logic [KinW-1:0] k_in;
    logic [Mcq2W-1:0] mcq2;
    logic [KoutW-1:0] k_out;
  } est_t;

  // Record as written at the join, without its thresholds
  typedef struct packed {
    vol_re_hdr_t re;
    logic [MaxLayers-1:0] erase;
    logic [TabSlotW-1:0] slot;
    logic [KoutW-1:0] k_out;
    vol_llr_targets_t c;
  } rec_t;

  if (ChbReadLatency < 2) begin : g_latency_check
    $error("vol_llr_cost: the join controls are copied from the second cycle of the read");
  end

  if (MinGap < ChbReadLatency + 2) begin : g_gap_check
    $error("vol_llr_cost: an early take must come after the commit of the RE before");
  end

  function automatic logic [SlotW-1:0] next_slot(logic [SlotW-1:0] slot);
    return (32'(slot) == Slots - 1) ? '0 : slot + 1'b1;
  endfunction

  function automatic logic [StorePtrW-1:0] next_store(logic [StorePtrW-1:0] slot);
    return (32'(slot) == TabSlots - 1) ? '0 : slot + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Take and chbuf read
  // ---------------------------------------------------------------------------

  logic need_prior;
  logic [2:0] re_nt;
  vol_tab_dest_e dest;
  logic [TabIndexW-1:0] re_lines;
  logic [GapW-1:0] re_gap;
  logic dest_room;
  logic slot_free;
  logic ask;
  logic early;
  logic take;
  logic arrive;
  logic commit_now;
  logic commit_late;
  logic commit;
  logic pop;

  logic [GapW-1:0] gap_q;
  logic [ChbReadLatency:0] pipe_valid_q;
  way_t [ChbReadLatency:0] pipe_way_q;
  way_t arrive_way;
  // The early flag is not read past the join
  // verilator lint_off UNUSEDSIGNAL
  way_t way;
  // verilator lint_on UNUSEDSIGNAL
  est_t est_rsp;
  est_t est_q;
  est_t est;
  logic [DriveCountW-1:0] drive_used_q;
  logic [StoreCountW-1:0] sweep_used_q;
  logic [TrCtxW-1:0] drive_ptr_q;
  logic [StorePtrW-1:0] sweep_ptr_q;

  // Copies of the join controls, each for a group of register bits
  // The copies keep every load enable and select under 1,500 pins. The attribute stops
  // synthesis from joining them again. Group 0 holds the factors of orderings 0 and 1,
  // group 1 those of orderings 2 and 3, and group 2 the rest.
  logic late_next;
  logic commit_next;
  logic [SlotW-1:0] rec_next;
  (* keep *) logic [2:0] late_q;
  (* keep *) logic [2:0] hold_load_q;
  (* keep *) logic [1:0] weigh_q;
  (* keep *) logic [Slots-1:0][1:0] rec_write_q;

  logic [SlotW:0] count_q;
  logic [SlotW-1:0] head_q;
  logic [SlotW-1:0] tail_q;
  logic [Slots-1:0] done_q;
  rec_t rec_in;
  rec_t [Slots-1:0] rec_q;
  logic [Slots-1:0][MaxOrders-1:0][MetricW-1:0] rec_thr_q;

  assign need_prior = re_i.re.tok.job.apriori_en;
  assign re_nt = re_i.re.tok.job.nt;

  always_comb begin
    case (re_i.re.tok.job.mode)
      ModeTrellis: dest = TabDrive;
      ModeLinear: dest = TabLinear;
      default: dest = TabSweep;
    endcase
  end

  // Count the lines: step pairs of a trellis RE, layers of any other
  always_comb begin
    if (dest == TabDrive) begin
      re_lines = TabIndexW'((step_count(re_nt) - 1'b1) >> 1);
    end else begin
      re_lines = (re_nt == '0) ? '0 : TabIndexW'(re_nt - 3'd1);
    end
    re_gap = (32'(re_lines) + 1 > MinGap) ? GapW'(re_lines) : GapW'(MinGap - 1);
  end

  always_comb begin
    case (dest)
      TabDrive: dest_room = 32'(drive_used_q) < TrContexts;
      TabSweep: dest_room = 32'(sweep_used_q) < TabSlots;
      default:  dest_room = 1'b1;
    endcase
  end

  // Ask for the estimate once the RE has a record slot, a store slot if it has lines, and its
  // prior
  // The next response is joined only after the lines of this RE are out, because the lines
  // read the weight and hold registers that it overwrites. The request is made one cycle
  // early where it can be, and its response then waits a cycle, so that a cycle in which
  // the shared chbuf port is not ready costs nothing.
  assign slot_free = (count_q < (SlotW + 1)'(Slots));
  assign early = (gap_q == GapW'(1));
  assign ask = re_valid_i && (!need_prior || prior_valid_i) && (gap_q == '0 || early) &&
      slot_free && room_i && dest_room;
  assign take = ask && chb_rd_ready_i;

  assign chb_rd_valid_o = ask;
  assign chb_rd_o.half = re_i.re.tok.half;
  assign chb_rd_o.est = re_i.re.tok.est;
  assign chb_rd_o.last_sym = re_i.re.tok.last_sym;
  assign chb_rd_o.last_group = re_i.re.tok.last_group;

  // Join the response; the RE and its prior stay in their input registers until then
  assign arrive = pipe_valid_q[ChbReadLatency-1];
  assign arrive_way = pipe_way_q[ChbReadLatency-1];
  assign commit_now = arrive && !arrive_way.early;
  assign commit_late = pipe_valid_q[ChbReadLatency] && pipe_way_q[ChbReadLatency].early;
  assign commit = commit_now || commit_late;
  assign way = commit_late ? pipe_way_q[ChbReadLatency] : arrive_way;

  always_comb begin
    for (int t = 0; t < MaxOrders; t++) begin
      est_rsp.l_diag[t] = chb_rsp_i.fac[t].l_diag;
      est_rsp.l_off[t]  = chb_rsp_i.fac[t].l_off;
    end
    for (int t = 0; t < SliceOrders; t++) begin
      est_rsp.dfe[t]    = chb_rsp_i.fac[t].dfe;
      est_rsp.winv_m[t] = chb_rsp_i.fac[t].winv_m;
      est_rsp.winv_e[t] = chb_rsp_i.fac[t].winv_e;
    end
    est_rsp.erase = chb_rsp_i.erase;
    est_rsp.k_in  = chb_rsp_i.gconst.k_in;
    est_rsp.mcq2  = chb_rsp_i.gconst.mcq2;
    est_rsp.k_out = chb_rsp_i.gconst.k_out;
  end

  // Keep every response for a cycle, which is when a late join reads it
  always_ff @(posedge clk_i) begin
    est_q <= est_rsp;
  end

  // Pick the held response by group
  always_comb begin
    est = est_q;
    for (int t = 0; t < MaxOrders; t++) begin
      if (!late_q[t/2]) begin
        est.l_off[t] = est_rsp.l_off[t];
      end
    end
    if (!late_q[2]) begin
      est.l_diag = est_rsp.l_diag;
      est.dfe    = est_rsp.dfe;
      est.winv_m = est_rsp.winv_m;
      est.winv_e = est_rsp.winv_e;
      est.erase  = est_rsp.erase;
      est.k_in   = est_rsp.k_in;
      est.mcq2   = est_rsp.mcq2;
      est.k_out  = est_rsp.k_out;
    end
  end
  assign re_pop_o = commit;
  assign prior_pop_o = commit && need_prior;
  assign store_o = commit;
  assign store_data_o = need_prior ? prior_i : '0;
  assign pop = re_valid_o && re_ready_i;

  // Form the join of the next cycle from the read pipeline
  assign late_next = pipe_valid_q[ChbReadLatency-1] && pipe_way_q[ChbReadLatency-1].early;
  assign commit_next = late_next ||
      (pipe_valid_q[ChbReadLatency-2] && !pipe_way_q[ChbReadLatency-2].early);
  assign rec_next = late_next ? pipe_way_q[ChbReadLatency-1].rec : pipe_way_q[ChbReadLatency-2].rec;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_q      <= '0;
      hold_load_q <= '0;
      weigh_q     <= '0;
      rec_write_q <= '0;
    end else begin
      late_q      <= {3{late_next}};
      hold_load_q <= {3{commit_next}};
      weigh_q     <= {2{commit_next}};
      for (int unsigned k = 0; k < Slots; k++) begin
        rec_write_q[k] <= {2{commit_next && rec_next == SlotW'(k)}};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q        <= '0;
      pipe_valid_q <= '0;
      drive_used_q <= '0;
      sweep_used_q <= '0;
      drive_ptr_q  <= '0;
      sweep_ptr_q  <= '0;
    end else begin
      gap_q <= take ? re_gap + GapW'(early) : (gap_q != '0) ? gap_q - 1'b1 : '0;
      pipe_valid_q <= {pipe_valid_q[ChbReadLatency-1:0], take};
      drive_used_q <= drive_used_q + DriveCountW'(take && dest == TabDrive) -
          DriveCountW'(drive_free_i);
      sweep_used_q <= sweep_used_q + StoreCountW'(take && dest == TabSweep) -
          StoreCountW'(sweep_free_i);
      if (take) begin
        case (dest)
          TabDrive: drive_ptr_q <= drive_ptr_q + 1'b1;
          TabSweep: sweep_ptr_q <= next_store(sweep_ptr_q);
          default:  ;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    way_t taken;
    taken.early = early;
    taken.rec   = tail_q;
    taken.dest  = dest;
    case (dest)
      TabDrive: taken.slot = TabSlotW'(drive_ptr_q);
      TabSweep: taken.slot = TabSlotW'(sweep_ptr_q);
      default:  taken.slot = '0;
    endcase
    taken.lines = re_lines;
    pipe_way_q <= {pipe_way_q[ChbReadLatency-1:0], taken};
  end

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------

  logic fin;
  logic [SlotW-1:0] fin_rec;
  logic fin_exact;
  logic [MaxOrders-1:0][MetricW-1:0] fin_thr;
  logic slc_last;
  logic [SlotW-1:0] slc_rec;
  logic slice_valid;
  logic [SlotW-1:0] slice_rec;

  vol_llr_cost_table #(
      .Cfg (Cfg),
      .RecW(SlotW)
  ) u_table (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .weigh_i      (weigh_q),
      .hold_load_i  (hold_load_q),
      .commit_i     (commit),
      .re_i         (re_i),
      .prior_i      (prior_i),
      .way_rec_i    (way.rec),
      .way_dest_i   (way.dest),
      .way_slot_i   (way.slot),
      .way_lines_i  (way.lines),
      .l_diag_i     (est.l_diag),
      .l_off_i      (est.l_off),
      .dfe_i        (est.dfe),
      .winv_m_i     (est.winv_m),
      .winv_e_i     (est.winv_e),
      .k_in_i       (est.k_in),
      .mcq2_i       (est.mcq2),
      .tab_valid_o  (tab_valid_o),
      .tab_o        (tab_o),
      .fin_o        (fin),
      .fin_rec_o    (fin_rec),
      .fin_exact_o  (fin_exact),
      .thr_o        (fin_thr),
      .slc_valid_o  (slc_valid_o),
      .slc_o        (slc_o),
      .slc_last_o   (slc_last),
      .slc_rec_o    (slc_rec),
      .slice_valid_o(slice_valid),
      .slice_rec_o  (slice_rec)
  );

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------

  // Track the record slots in order of take
  // A record is released once its last line or slice item is out of this unit, so that its
  // tables are written before the unit that reads them takes it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      done_q  <= '0;
    end else begin
      count_q <= count_q + (SlotW + 1)'(take) - (SlotW + 1)'(pop);
      if (take) begin
        tail_q <= next_slot(tail_q);
      end
      if (pop) begin
        head_q <= next_slot(head_q);
        done_q[head_q] <= 1'b0;
      end
      if (commit && way.dest == TabLinear) begin
        done_q[way.rec] <= 1'b1;
      end
      if (fin && !fin_exact) begin
        done_q[fin_rec] <= 1'b1;
      end
      if (slc_last) begin
        done_q[slc_rec] <= 1'b1;
      end
    end
  end

  // Fill a record from the RE and the response
  // A linear RE also takes its a priori bytes and K_in, from which the linear unit forms its
  // costs.
  always_comb begin
    vol_llr_linear_t linear;
    rec_in.re = re_i.re;
    rec_in.erase = est.erase;
    rec_in.slot = way.slot;
    rec_in.k_out = est.k_out;
    rec_in.c = re_i.c;
    linear = vol_llr_linear_t'(re_i.c);
    linear.prior = need_prior ? prior_i : '0;
    linear.k_in = est.k_in;
    if (re_i.re.tok.job.mode == ModeLinear) begin
      rec_in.c = vol_llr_targets_t'(linear);
    end
  end

  // Write each half of the record through its own copy of the join
  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < Slots; k++) begin
      if (rec_write_q[k][0]) begin
        rec_q[k].re <= rec_in.re;
        rec_q[k].erase <= rec_in.erase;
        rec_q[k].slot <= rec_in.slot;
        rec_q[k].k_out <= rec_in.k_out;
        rec_q[k].c[1:0] <= rec_in.c[1:0];
      end
      if (rec_write_q[k][1]) begin
        rec_q[k].c[3:2] <= rec_in.c[3:2];
      end
    end
    if (fin) begin
      rec_thr_q[fin_rec] <= fin_thr;
    end
  end

  // Select the oldest record by comparison, because six slots leave two codes of the pointer
  // unused
  always_comb begin
    rec_t rec;
    // Only the decision-feedback targets are read from the exact view
    // verilator lint_off UNUSEDSIGNAL
    vol_llr_exact_t exact;
    // verilator lint_on UNUSEDSIGNAL
    re_valid_o = done_q[0];
    rec = rec_q[0];
    re_o.threshold = rec_thr_q[0];
    for (int k = 1; k < Slots; k++) begin
      if (head_q == SlotW'(k)) begin
        re_valid_o = done_q[k];
        rec = rec_q[k];
        re_o.threshold = rec_thr_q[k];
      end
    end
    exact = vol_llr_exact_t'(rec.c);
    re_o.re = rec.re;
    re_o.erase = rec.erase;
    re_o.slot = rec.slot;
    re_o.k_out = rec.k_out;
    re_o.c = rec.c;
    re_o.z0 = exact.z0;
  end

`ifndef SYNTHESIS
  // Inputs held until popped
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   re_valid_i && !re_pop_o |=> re_valid_i && $stable(
      re_i
  ))
  else $error("vol_llr_cost: RE changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   prior_valid_i && !prior_pop_o |=> prior_valid_i && $stable(
      prior_i
  ))
  else $error("vol_llr_cost: prior record changed before it was taken");

  // The chbuf request holds until accepted, and its response comes at the fixed latency
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chb_rd_valid_o && !chb_rd_ready_i |=> chb_rd_valid_o && $stable(
      chb_rd_o
  ))
  else $error("vol_llr_cost: chbuf request withdrawn");
  assert property (@(posedge clk_i) disable iff (!rst_ni) chb_rsp_valid_i == arrive)
  else $error("vol_llr_cost: chbuf response off its request");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(commit_now && commit_late))
  else $error("vol_llr_cost: two responses joined in one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit |-> re_valid_i &&
                   (!need_prior || prior_valid_i))
  else $error("vol_llr_cost: RE or prior gone before its response");

  // Output held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   re_valid_o && !re_ready_i |=> re_valid_o && $stable(
      re_o
  ))
  else $error("vol_llr_cost: output changed before it was taken");

  // Records are released only after their tables, and slots never overflow
  assert property (@(posedge clk_i) disable iff (!rst_ni) slice_valid |-> !done_q[slice_rec])
  else $error("vol_llr_cost: thresholds for a finished record");
  assert property (@(posedge clk_i) disable iff (!rst_ni) fin && fin_exact |-> !done_q[fin_rec])
  else $error("vol_llr_cost: exact record released before its lines");
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= (SlotW + 1)'(Slots))
  else $error("vol_llr_cost: record slot overflow");

  // Store slots are returned only while in use, and never overfilled
  assert property (@(posedge clk_i) disable iff (!rst_ni) drive_free_i |-> drive_used_q != '0)
  else $error("vol_llr_cost: trellis context returned that was never written");
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_free_i |-> sweep_used_q != '0)
  else $error("vol_llr_cost: sweep slot returned that was never written");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(drive_used_q) <= TrContexts &&
                   32'(sweep_used_q) <= TabSlots)
  else $error("vol_llr_cost: store slot overflow");

  // Copies of the join agree with it
  assert property (@(posedge clk_i) disable iff (!rst_ni) late_q == {3{commit_late}} &&
                   hold_load_q == {3{commit}} && weigh_q == {2{commit}})
  else $error("vol_llr_cost: copy of the join differs");
  for (genvar k = 0; k < Slots; k++) begin : g_write_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     rec_write_q[k] == {2{commit && way.rec == SlotW'(k)}})
    else $error("vol_llr_cost: record write copy of slot %0d differs", k);
  end
`endif

endmodule
