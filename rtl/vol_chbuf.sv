// Factor buffer

module vol_chbuf
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic wr_valid_i,
    output logic wr_ready_o,
    // The poisoned flag of an entry is not stored, the RE carries its own
    // verilator lint_off UNUSEDSIGNAL
    input vol_chb_wr_t wr_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic const_valid_i,
    output logic const_ready_o,
    input vol_chb_const_t const_i,
    input logic hs_rd_valid_i,
    output logic hs_rd_ready_o,
    input vol_chb_rd_t hs_rd_i,
    output logic hs_rsp_valid_o,
    output vol_chb_hs_t hs_rsp_o,
    input logic mf_rd_valid_i,
    output logic mf_rd_ready_o,
    input vol_chb_rd_t mf_rd_i,
    output logic mf_rsp_valid_o,
    output vol_chb_fac_t mf_rsp_o,
    input logic llr_rd_valid_i,
    output logic llr_rd_ready_o,
    input vol_chb_rd_t llr_rd_i,
    output logic llr_rsp_valid_o,
    output vol_chb_fac_t llr_rsp_o,
    output logic release_valid_o,
    output logic release_half_o
);

  localparam int unsigned Halves = 2;
  localparam int unsigned Entries = Cfg.group_sc;
  localparam int unsigned WordW = 256;
  localparam int unsigned RamAddrW = $clog2(Entries);
  localparam int unsigned EstRange = 2 ** EstIdxW;

  // Ports, in the order of the REs through detection
  localparam int unsigned Ports = 3;
  localparam int unsigned PortHs = 0;
  localparam int unsigned PortMf = 1;
  localparam int unsigned PortLlr = 2;

  // Bank sets: the scaled channel, and the factors with pivots and erase flags
  localparam int unsigned HsBitsW = $bits(vol_chb_hs_t) - N0ExpW;
  localparam int unsigned FacBitsW = $bits(vol_chb_fac_t) - $bits(vol_grp_const_t);
  localparam int unsigned HsBanks = (HsBitsW + WordW - 1) / WordW;
  localparam int unsigned FacBanks = (FacBitsW + WordW - 1) / WordW;

  typedef logic [HsBitsW-1:0] hs_bits_t;
  typedef logic [FacBitsW-1:0] fac_bits_t;

  // ---------------------------------------------------------------------------
  // Current and next group of each half
  // ---------------------------------------------------------------------------

  // The two groups of a half sit in two slots, and a release only flips
  // which slot is current, so that no wide register moves on the read path
  logic [Halves-1:0] cur_slot_q;
  logic [Halves-1:0][1:0][Entries-1:0] written_q;
  vol_grp_const_t [Halves-1:0][1:0] const_q;
  logic [Halves-1:0] cur_const_valid_q;
  logic [Halves-1:0] cur_filled_q;
  logic [Halves-1:0] next_const_valid_q;
  logic [Halves-1:0] next_filled_q;
  logic [Halves-1:0][EstIdxW-1:0] free_below_q;

  logic [Halves-1:0] cur_slot_d;
  logic [Halves-1:0][1:0][Entries-1:0] written_d;
  logic [Halves-1:0] cur_const_valid_d;
  logic [Halves-1:0] cur_filled_d;
  logic [Halves-1:0] next_const_valid_d;
  logic [Halves-1:0] next_filled_d;
  logic [Halves-1:0][EstIdxW-1:0] free_below_d;

  logic [Halves-1:0][Entries-1:0] cur_written;
  logic [Halves-1:0][Entries-1:0] next_written;
  vol_grp_const_t [Halves-1:0] cur_const;
  vol_grp_const_t [Halves-1:0] next_const;

  // Groups by which ports 0 and 1 lead port 2, per half
  logic [PortLlr-1:0][Halves-1:0][1:0] ahead_q;
  logic [PortLlr-1:0][Halves-1:0][1:0] ahead_d;

  logic wr_fire;
  logic wr_to_next;
  logic wr_free;
  logic wr_blocked;
  logic const_fire;
  logic rd_release;
  logic [Halves-1:0] half_released;
  logic [Halves-1:0] const_to_next;
  logic [Halves-1:0] const_slot;

  vol_chb_rd_t [Ports-1:0] rd;
  logic [Ports-1:0] rd_valid;
  logic [Ports-1:0] rd_ready;
  logic [Ports-1:0] rd_fire;
  logic [Ports-1:0] rd_next;
  logic [Ports-1:0] rd_avail;

  assign rd[PortHs] = hs_rd_i;
  assign rd[PortMf] = mf_rd_i;
  assign rd[PortLlr] = llr_rd_i;
  assign rd_valid = {llr_rd_valid_i, mf_rd_valid_i, hs_rd_valid_i};
  assign hs_rd_ready_o = rd_ready[PortHs];
  assign mf_rd_ready_o = rd_ready[PortMf];
  assign llr_rd_ready_o = rd_ready[PortLlr];

  assign const_ready_o = 1'b1;
  assign const_fire = const_valid_i;

  // Release a half at the last read of its group by the last port
  assign rd_release = rd_fire[PortLlr] && llr_rd_i.last_group;

  for (genvar h = 0; h < Halves; h++) begin : g_slot
    assign cur_written[h] = written_q[h][cur_slot_q[h]];
    assign next_written[h] = written_q[h][!cur_slot_q[h]];
    assign cur_const[h] = const_q[h][cur_slot_q[h]];
    assign next_const[h] = const_q[h][!cur_slot_q[h]];

    // Route constants past a release
    assign half_released[h] = rd_release && (llr_rd_i.half == 1'(h));
    assign const_to_next[h] = half_released[h] ? next_const_valid_q[h] : cur_const_valid_q[h];

    // Store new constants in the slot that is free or being freed. The choice
    // needs no release term, which keeps the read ports off this path.
    assign const_slot[h] = (cur_const_valid_q[h] && !next_const_valid_q[h]) ? !cur_slot_q[h] :
        cur_slot_q[h];
  end

  // ---------------------------------------------------------------------------
  // Read requests
  // ---------------------------------------------------------------------------

  // Find the group each port reads and whether its entry is there. The
  // written flags are padded to the estimate range, so that no read passes
  // their end.
  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      logic [1:0] ahead;
      logic [EstRange-1:0] cur_flags;
      logic [EstRange-1:0] next_flags;
      ahead = (p == PortLlr) ? 2'd0 : ahead_q[p][rd[p].half];
      cur_flags = EstRange'(cur_written[rd[p].half]);
      next_flags = EstRange'(next_written[rd[p].half]);
      rd_next[p] = (ahead == 2'd1);
      if (ahead == 2'd0) begin
        rd_avail[p] = cur_const_valid_q[rd[p].half] && cur_flags[rd[p].est];
      end else if (ahead == 2'd1) begin
        rd_avail[p] = next_const_valid_q[rd[p].half] && next_flags[rd[p].est];
      end else begin
        rd_avail[p] = 1'b0;
      end
    end
  end

  // Give the factor banks of a half to the last port, because its REs are
  // the oldest
  assign rd_ready[PortHs] = rd_avail[PortHs];
  assign rd_ready[PortLlr] = rd_avail[PortLlr];
  assign rd_ready[PortMf] = rd_avail[PortMf] &&
      !(rd_fire[PortLlr] && (llr_rd_i.half == mf_rd_i.half));
  assign rd_fire = rd_valid & rd_ready;

  // ---------------------------------------------------------------------------
  // Group state
  // ---------------------------------------------------------------------------

  // Send writes after a filled group to the next one
  assign wr_to_next = cur_filled_q[wr_i.half];

  // Hold a next-group entry until the last port has read it in its last
  // symbol
  assign wr_free = !wr_to_next || (wr_i.est < free_below_q[wr_i.half]);
  assign wr_ready_o = wr_free && !wr_blocked;
  assign wr_fire = wr_valid_i && wr_ready_o;

  always_comb begin
    cur_slot_d = cur_slot_q;
    written_d = written_q;
    cur_const_valid_d = cur_const_valid_q;
    cur_filled_d = cur_filled_q;
    next_const_valid_d = next_const_valid_q;
    next_filled_d = next_filled_q;
    free_below_d = free_below_q;
    ahead_d = ahead_q;

    for (int h = 0; h < Halves; h++) begin
      // Promote the next group at release
      if (half_released[h]) begin
        cur_slot_d[h] = !cur_slot_q[h];
        written_d[h][cur_slot_q[h]] = '0;
        cur_const_valid_d[h] = next_const_valid_q[h];
        cur_filled_d[h] = next_filled_q[h];
        next_const_valid_d[h] = 1'b0;
        next_filled_d[h] = 1'b0;
        free_below_d[h] = '0;
      end else if (rd_fire[PortLlr] && (llr_rd_i.half == 1'(h)) && llr_rd_i.last_sym) begin
        free_below_d[h] = llr_rd_i.est;
      end

      // Count the groups a port has finished ahead of the last port
      for (int p = 0; p < PortLlr; p++) begin
        ahead_d[p][h] = ahead_q[p][h] +
            2'(rd_fire[p] && rd[p].last_group && (rd[p].half == 1'(h))) -
            2'(half_released[h]);
      end

      // Take the constants of a new group
      if (const_fire && (const_i.half == 1'(h))) begin
        if (const_to_next[h]) begin
          next_const_valid_d[h] = 1'b1;
        end else begin
          cur_const_valid_d[h] = 1'b1;
        end
      end

      // Mark the written entry in the slot of its group
      if (wr_fire && (wr_i.half == 1'(h))) begin
        written_d[h][wr_to_next?!cur_slot_q[h] : cur_slot_q[h]][wr_i.est] = 1'b1;
        if (wr_to_next && !half_released[h]) begin
          next_filled_d[h] = next_filled_d[h] || wr_i.last;
        end else begin
          cur_filled_d[h] = cur_filled_d[h] || wr_i.last;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_slot_q <= '0;
      written_q <= '0;
      cur_const_valid_q <= '0;
      cur_filled_q <= '0;
      next_const_valid_q <= '0;
      next_filled_q <= '0;
      free_below_q <= '0;
      ahead_q <= '0;
    end else begin
      cur_slot_q <= cur_slot_d;
      written_q <= written_d;
      cur_const_valid_q <= cur_const_valid_d;
      cur_filled_q <= cur_filled_d;
      next_const_valid_q <= next_const_valid_d;
      next_filled_q <= next_filled_d;
      free_below_q <= free_below_d;
      ahead_q <= ahead_d;
    end
  end

  // Store the group constants
  always_ff @(posedge clk_i) begin
    for (int h = 0; h < Halves; h++) begin
      if (const_fire && (const_i.half == 1'(h))) begin
        const_q[h][const_slot[h]] <= const_i.gconst;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read pipeline: request, bank access, response
  // ---------------------------------------------------------------------------

  // The banks are read one cycle after the request, so that the response
  // comes straight from the macros and no port holds a wide register
  logic [Ports-1:0] s1_valid_q;
  logic [Ports-1:0] s1_half_q;
  logic [Ports-1:0][RamAddrW-1:0] s1_addr_q;
  vol_grp_const_t [Ports-1:0] s1_const_q;
  logic [Ports-1:0] s2_valid_q;
  vol_grp_const_t [Ports-1:0] s2_const_q;

  // Every bank of the response multiplexer has its own copy of the half select
  (* keep *) logic [HsBanks-1:0] s2_hs_half_q;
  (* keep *) logic [FacBanks-1:0] s2_mf_half_q;
  (* keep *) logic [FacBanks-1:0] s2_llr_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= '0;
      s2_valid_q <= '0;
      release_valid_o <= 1'b0;
      release_half_o <= 1'b0;
    end else begin
      s1_valid_q <= rd_fire;
      s2_valid_q <= s1_valid_q;
      release_valid_o <= rd_release;
      if (rd_release) begin
        release_half_o <= llr_rd_i.half;
      end
    end
  end

  // Take the constants of the group at the request, since a release can
  // flip the slots before the response. These registers load in every cycle
  // and only count when their valid bit is set, which keeps the ready logic
  // off their enables.
  always_ff @(posedge clk_i) begin
    for (int p = 0; p < Ports; p++) begin
      s1_half_q[p]  <= rd[p].half;
      s1_addr_q[p]  <= RamAddrW'(rd[p].est);
      s1_const_q[p] <= rd_next[p] ? next_const[rd[p].half] : cur_const[rd[p].half];
      s2_const_q[p] <= s1_const_q[p];
    end
    s2_hs_half_q  <= {HsBanks{s1_half_q[PortHs]}};
    s2_mf_half_q  <= {FacBanks{s1_half_q[PortMf]}};
    s2_llr_half_q <= {FacBanks{s1_half_q[PortLlr]}};
  end

  // Keep writes off a half that a port reads in this cycle
  always_comb begin
    wr_blocked = 1'b0;
    for (int p = 0; p < Ports; p++) begin
      wr_blocked |= s1_valid_q[p] && (s1_half_q[p] == wr_i.half);
    end
  end

  // ---------------------------------------------------------------------------
  // Banks, two sets per half
  // ---------------------------------------------------------------------------

  hs_bits_t wr_hs;
  fac_bits_t wr_fac;
  logic [Halves-1:0][HsBanks*WordW-1:0] rd_hs;
  logic [Halves-1:0][FacBanks*WordW-1:0] rd_fac;
  logic [Halves-1:0] half_read;

  assign wr_hs  = wr_i.entry.hs;
  assign wr_fac = {wr_i.entry.fac, wr_i.entry.pivot, wr_i.entry.erase};

  for (genvar half = 0; half < Halves; half++) begin : g_half
    logic we;
    logic hs_read;
    logic mf_read;
    logic llr_read;
    logic hs_req;
    logic fac_req;
    logic [RamAddrW-1:0] hs_addr;
    logic [RamAddrW-1:0] fac_addr;
    logic [HsBanks*WordW-1:0] hs_wdata;
    logic [FacBanks*WordW-1:0] fac_wdata;

    assign we = wr_fire && (wr_i.half == 1'(half));
    assign hs_read = s1_valid_q[PortHs] && (s1_half_q[PortHs] == 1'(half));
    assign mf_read = s1_valid_q[PortMf] && (s1_half_q[PortMf] == 1'(half));
    assign llr_read = s1_valid_q[PortLlr] && (s1_half_q[PortLlr] == 1'(half));
    assign half_read[half] = hs_read || mf_read || llr_read;

    assign hs_req = we || hs_read;
    assign hs_addr = we ? RamAddrW'(wr_i.est) : s1_addr_q[PortHs];
    assign fac_req = we || mf_read || llr_read;
    assign fac_addr = we ? RamAddrW'(wr_i.est) :
        (llr_read ? s1_addr_q[PortLlr] : s1_addr_q[PortMf]);

    assign hs_wdata = (HsBanks * WordW)'(wr_hs);
    assign fac_wdata = (FacBanks * WordW)'(wr_fac);

    for (genvar bank = 0; bank < HsBanks; bank++) begin : g_hs
      vol_ram_sp #(
          .Width(WordW),
          .Depth(Entries)
      ) u_ram (
          .clk_i  (clk_i),
          .req_i  (hs_req),
          .we_i   (we),
          .addr_i (hs_addr),
          .wdata_i(hs_wdata[bank*WordW+:WordW]),
          .rdata_o(rd_hs[half][bank*WordW+:WordW])
      );
    end

    for (genvar bank = 0; bank < FacBanks; bank++) begin : g_fac
      vol_ram_sp #(
          .Width(WordW),
          .Depth(Entries)
      ) u_ram (
          .clk_i  (clk_i),
          .req_i  (fac_req),
          .we_i   (we),
          .addr_i (fac_addr),
          .wdata_i(fac_wdata[bank*WordW+:WordW]),
          .rdata_o(rd_fac[half][bank*WordW+:WordW])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  assign hs_rsp_valid_o  = s2_valid_q[PortHs];
  assign mf_rsp_valid_o  = s2_valid_q[PortMf];
  assign llr_rsp_valid_o = s2_valid_q[PortLlr];

  // The padding at the top of the last bank is not part of a response
  // verilator lint_off UNUSEDSIGNAL
  logic [ HsBanks*WordW-1:0] hs_rsp_bits;
  logic [FacBanks*WordW-1:0] mf_rsp_bits;
  logic [FacBanks*WordW-1:0] llr_rsp_bits;
  // verilator lint_on UNUSEDSIGNAL

  // Select the half bank by bank
  for (genvar bank = 0; bank < HsBanks; bank++) begin : g_hs_rsp
    assign hs_rsp_bits[bank*WordW+:WordW] = rd_hs[s2_hs_half_q[bank]][bank*WordW+:WordW];
  end

  for (genvar bank = 0; bank < FacBanks; bank++) begin : g_fac_rsp
    assign mf_rsp_bits[bank*WordW+:WordW]  = rd_fac[s2_mf_half_q[bank]][bank*WordW+:WordW];
    assign llr_rsp_bits[bank*WordW+:WordW] = rd_fac[s2_llr_half_q[bank]][bank*WordW+:WordW];
  end

  always_comb begin
    hs_rsp_o.hs = HsBitsW'(hs_rsp_bits);
    hs_rsp_o.n0_e = s2_const_q[PortHs].n0_e;
    {mf_rsp_o.fac, mf_rsp_o.pivot, mf_rsp_o.erase} = FacBitsW'(mf_rsp_bits);
    mf_rsp_o.gconst = s2_const_q[PortMf];
    {llr_rsp_o.fac, llr_rsp_o.pivot, llr_rsp_o.erase} = FacBitsW'(llr_rsp_bits);
    llr_rsp_o.gconst = s2_const_q[PortLlr];
  end

`ifndef SYNTHESIS
  // Keep at most two groups per half
  assert property (@(posedge clk_i) disable iff (!rst_ni) const_fire |->
                   !next_const_valid_q[const_i.half] || half_released[const_i.half])
  else $error("vol_chbuf: constants of a third group");
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_fire && wr_to_next |->
                   !next_filled_q[wr_i.half] && next_const_valid_q[wr_i.half])
  else $error("vol_chbuf: write of a third group or without constants");
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_fire && !wr_to_next |->
                   cur_const_valid_q[wr_i.half] && !cur_written[wr_i.half][wr_i.est])
  else $error("vol_chbuf: entry written twice or without constants");
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_fire && wr_to_next |->
                   !next_written[wr_i.half][wr_i.est])
  else $error("vol_chbuf: next-group entry written twice");

  // Write the next group only below the last final read of the last port
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_fire && wr_to_next |->
                   wr_i.est < free_below_q[wr_i.half])
  else $error("vol_chbuf: entry overwritten before its last read");

  // One access per bank set in a cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_valid_q[PortMf] &&
                   s1_valid_q[PortLlr] |-> s1_half_q[PortMf] != s1_half_q[PortLlr])
  else $error("vol_chbuf: two reads of one factor bank set");
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_fire |-> !half_read[wr_i.half])
  else $error("vol_chbuf: write and read on one bank set");

  // Read only written entries of the group the port is in, never one that
  // the next group has taken over
  for (genvar p = 0; p < Ports; p++) begin : g_port_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_fire[p] && !rd_next[p] |->
                     cur_const_valid_q[rd[p].half] && cur_written[rd[p].half][rd[p].est] &&
                     !next_written[rd[p].half][rd[p].est])
    else $error("vol_chbuf: port %0d read an entry its group does not own", p);
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_fire[p] && rd_next[p] |->
                     next_const_valid_q[rd[p].half] && next_written[rd[p].half][rd[p].est])
    else $error("vol_chbuf: port %0d read an unwritten next-group entry", p);

    // Respond exactly the read latency after the request
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_fire[p] |->
                     ##(ChbReadLatency) s2_valid_q[p])
    else $error("vol_chbuf: port %0d response late", p);
    assert property (@(posedge clk_i) disable iff (!rst_ni) s2_valid_q[p] |-> $past(
        rd_fire[p], ChbReadLatency
    ))
    else $error("vol_chbuf: port %0d response without a request", p);

    // Read in RE order: within a group and symbol the estimate index steps by
    // at most one, a new symbol starts at zero, and a group starts at zero
    logic [Halves-1:0] open_q;
    logic [Halves-1:0] final_q;
    logic [Halves-1:0][EstIdxW-1:0] prev_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q  <= '0;
        final_q <= '0;
        prev_q  <= '0;
      end else if (rd_fire[p]) begin
        open_q[rd[p].half]  <= !rd[p].last_group;
        final_q[rd[p].half] <= rd[p].last_sym && !rd[p].last_group;
        prev_q[rd[p].half]  <= rd[p].last_group ? '0 : rd[p].est;
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_fire[p] |->
                     (open_q[rd[p].half] ?
                      (rd[p].est == prev_q[rd[p].half] ||
                       rd[p].est == prev_q[rd[p].half] + 1'b1 ||
                       (rd[p].est == '0 && !final_q[rd[p].half])) :
                      rd[p].est == '0) &&
                     (!final_q[rd[p].half] || rd[p].last_sym))
    else $error("vol_chbuf: port %0d read out of RE order", p);
  end

  // Lead the last port by at most two groups, and release a half only
  // behind the other ports
  for (genvar p = 0; p < PortLlr; p++) begin : g_ahead_checks
    for (genvar h = 0; h < Halves; h++) begin : g_half_checks
      assert property (@(posedge clk_i) disable iff (!rst_ni) ahead_q[p][h] <= 2'd2)
      else $error("vol_chbuf: port %0d leads by a third group", p);
      assert property (@(posedge clk_i) disable iff (!rst_ni) half_released[h] |->
                       ahead_q[p][h] != 2'd0 ||
                       (rd_fire[p] && rd[p].last_group && rd[p].half == 1'(h)))
      else $error("vol_chbuf: half released before port %0d finished it", p);
    end
  end

  // Release a half only at the read of its last entry
  int unsigned cur_entries;

  assign cur_entries = $countones(cur_written[llr_rd_i.half]);

  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_release |->
                   cur_filled_q[llr_rd_i.half] && (32'(llr_rd_i.est) + 1 == cur_entries))
  else $error("vol_chbuf: release before the last entry");
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_fire && !wr_to_next |->
                   !half_released[wr_i.half])
  else $error("vol_chbuf: write into a half being released");

  // Keep new constants off the slot of the current group
  assert property (@(posedge clk_i) disable iff (!rst_ni) const_fire |->
                   !cur_const_valid_q[const_i.half] || half_released[const_i.half] ||
                   const_slot[const_i.half] != cur_slot_q[const_i.half])
  else $error("vol_chbuf: constants over the current group");

  // Every copy of a half select agrees in a response
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_valid_q[PortHs] |->
                   s2_hs_half_q == {HsBanks{s2_hs_half_q[0]}})
  else $error("vol_chbuf: copies of the channel half select differ");
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_valid_q[PortMf] |->
                   s2_mf_half_q == {FacBanks{s2_mf_half_q[0]}})
  else $error("vol_chbuf: copies of the factor half select of port 1 differ");
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_valid_q[PortLlr] |->
                   s2_llr_half_q == {FacBanks{s2_llr_half_q[0]}})
  else $error("vol_chbuf: copies of the factor half select of port 2 differ");

  // Entries stay inside the group size
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_i |-> 32'(wr_i.est) < Entries)
  else $error("vol_chbuf: write index out of range");
  for (genvar p = 0; p < Ports; p++) begin : g_range_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid[p] |->
                     32'(rd[p].est) < Entries)
    else $error("vol_chbuf: port %0d read index out of range", p);
  end
`endif

endmodule
