// Control and status registers

module vol_csr
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault,
    parameter type apb_req_t = vol_apb_req_t,
    parameter type apb_rsp_t = vol_apb_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    input apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output logic job_valid_o,
    input logic job_ready_i,
    output vol_job_t job_o,
    input logic job_end_valid_i,
    input vol_job_end_t job_end_i,
    input logic busy_i,
    output logic [7:0] cnt_clear_o,
    input logic [7:0][31:0] cnt_i,
    output logic irq_o
);

  localparam int unsigned QueueDepth = Cfg.queue_depth;
  localparam int unsigned QueuePtrW = (QueueDepth > 1) ? $clog2(QueueDepth) : 1;
  localparam int unsigned QueueCntW = $clog2(QueueDepth + 1);
  localparam int unsigned DescW = $bits(vol_desc_t);
  localparam int unsigned ElogDepth = 8;
  localparam int unsigned ElogPtrW = 3;
  localparam int unsigned ElogCntW = 4;
  localparam int unsigned NumCounters = 8;
  localparam int unsigned NumJobWords = 5;
  localparam int unsigned NumAddrWords = 12;
  localparam int unsigned AddrWordIdxW = 4;
  localparam int unsigned AddrAlignW = 5;

  // Writable bits of the job shadow words, every other bit is reserved
  localparam logic [RegAddrW-1:0] JobWordAddr[NumJobWords] = '{
      RegJobTag,
      RegJobShape,
      RegJobTrellis,
      RegJobSize,
      RegJobScale
  };
  localparam logic [31:0] JobWordMask[NumJobWords] = '{
      32'h0000_FFFF,
      32'h0033_3377,
      32'h0000_1F1F,
      32'h000F_0FFF,
      32'h0000_00FF
  };
  localparam int unsigned WordTag = 0;
  localparam int unsigned WordShape = 1;
  localparam int unsigned WordTrellis = 2;
  localparam int unsigned WordSize = 3;
  localparam int unsigned WordScale = 4;

  // STATUS and ELOG_STATUS bit positions
  localparam int unsigned StatusBusyBit = 0;
  localparam int unsigned StatusCountLsb = 8;
  localparam int unsigned StatusFullBit = 16;
  localparam int unsigned ElogOvfBit = 8;

  // ---------------------------------------------------------------------------
  // APB access decode
  // ---------------------------------------------------------------------------

  logic ready;
  logic access;
  logic wr_access;
  logic [RegAddrW-1:0] reg_addr;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic addr_mapped;
  logic [31:0] read_data;

  // The synchronized reset is the wait state: an access that meets the end of
  // reset completes in the first cycle the registers are out of reset.
  assign ready = rst_ni;
  assign access = apb_req_i.psel && apb_req_i.penable && ready;
  assign wr_access = access && apb_req_i.pwrite;
  assign reg_addr = {apb_req_i.paddr[RegAddrW-1:2], 2'b00};
  assign wdata = apb_req_i.pwdata;
  assign wstrb = apb_req_i.pstrb;

  // Merge written byte lanes into a register word
  function automatic logic [31:0] merge_bytes(logic [31:0] old_value, logic [31:0] new_value,
                                              logic [3:0] strobe);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return merged;
  endfunction

  // Decode write strobes per register
  logic wr_ctrl;
  logic wr_irq_status;
  logic wr_irq_enable;
  logic wr_pivot_floor;
  logic wr_n0_floor;
  logic wr_cov_load;
  logic wr_clip_level;
  logic wr_clip_shift;
  logic wr_elog_status;
  logic wr_elog_pop;
  logic wr_job_push;
  logic [NumJobWords-1:0] wr_job_word;
  logic [NumAddrWords-1:0] wr_addr_word;
  logic [AddrWordIdxW-1:0] addr_word_index;
  logic [2:0] cnt_index;
  logic addr_word_hit;
  logic cnt_hit;

  assign wr_ctrl = wr_access && reg_addr == RegCtrl;
  assign wr_irq_status = wr_access && reg_addr == RegIrqStatus;
  assign wr_irq_enable = wr_access && reg_addr == RegIrqEnable;
  assign wr_pivot_floor = wr_access && reg_addr == RegPivotFloor;
  assign wr_n0_floor = wr_access && reg_addr == RegN0Floor;
  assign wr_cov_load = wr_access && reg_addr == RegCovLoad;
  assign wr_clip_level = wr_access && reg_addr == RegClipLevel;
  assign wr_clip_shift = wr_access && reg_addr == RegClipShift;
  assign wr_elog_status = wr_access && reg_addr == RegElogStatus;
  assign wr_elog_pop = wr_access && reg_addr == RegElogPop;
  assign wr_job_push = wr_access && reg_addr == RegJobPush;

  assign addr_word_index = AddrWordIdxW'((reg_addr - RegJobChLo) >> 2);
  assign addr_word_hit = reg_addr >= RegJobChLo && reg_addr <= RegJobStatHi;
  assign cnt_index = 3'((reg_addr - RegCntJobs) >> 2);
  assign cnt_hit = reg_addr >= RegCntJobs && reg_addr <= RegCntWhiten;

  always_comb begin
    for (int i = 0; i < NumJobWords; i++) begin
      wr_job_word[i] = wr_access && reg_addr == JobWordAddr[i];
    end
    for (int i = 0; i < NumAddrWords; i++) begin
      wr_addr_word[i] = wr_access && addr_word_hit && addr_word_index == AddrWordIdxW'(i);
    end
  end

  // Clear counters in the cycle of the write
  always_comb begin
    for (int i = 0; i < NumCounters; i++) begin
      cnt_clear_o[i] = wr_access && cnt_hit && cnt_index == 3'(i);
    end
  end

  // ---------------------------------------------------------------------------
  // Control and global registers
  // ---------------------------------------------------------------------------

  logic enable_q;
  logic [IrqW-1:0] irq_enable_q;
  logic [PivotFloorW-1:0] pivot_floor_q;
  logic [N0FloorW-1:0] n0_floor_q;
  logic [DeltaW-1:0] delta_q;
  logic [14:0] clip_level_q;
  logic [2:0] clip_shift_q;
  logic [N0FloorW-1:0] n0_floor_written;
  logic [DeltaW-1:0] delta_written;

  assign n0_floor_written = N0FloorW'(merge_bytes(32'(n0_floor_q), wdata, wstrb));
  assign delta_written = DeltaW'(merge_bytes(32'(delta_q), wdata, wstrb));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      irq_enable_q <= '0;
      pivot_floor_q <= PivotFloorReset;
      n0_floor_q <= N0FloorReset;
      delta_q <= DeltaReset;
      clip_level_q <= ClipLevelReset;
      clip_shift_q <= ClipShiftReset;
    end else begin
      if (wr_ctrl && wstrb[0]) begin
        enable_q <= wdata[0];
      end
      if (wr_irq_enable && wstrb[0]) begin
        irq_enable_q <= wdata[IrqW-1:0];
      end
      if (wr_pivot_floor) begin
        pivot_floor_q <= PivotFloorW'(merge_bytes(32'(pivot_floor_q), wdata, wstrb));
      end

      // Store the hardware minimum for writes below it
      if (wr_n0_floor) begin
        if (n0_floor_written < N0FloorMin) begin
          n0_floor_q <= N0FloorMin;
        end else begin
          n0_floor_q <= n0_floor_written;
        end
      end
      if (wr_cov_load) begin
        if (delta_written < DeltaMin) begin
          delta_q <= DeltaMin;
        end else begin
          delta_q <= delta_written;
        end
      end

      if (wr_clip_level) begin
        clip_level_q <= 15'(merge_bytes(32'(clip_level_q), wdata, wstrb));
      end
      if (wr_clip_shift && wstrb[0]) begin
        clip_shift_q <= wdata[2:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job shadow registers
  // ---------------------------------------------------------------------------

  logic [NumJobWords-1:0][31:0] job_word_q;
  logic [NumJobWords-1:0] reserved_q;
  logic [31:0] strobe_mask;
  logic [NumAddrWords-1:0][31:0] addr_word_q;
  vol_desc_t shadow_desc;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      strobe_mask[8*b+:8] = {8{wstrb[b]}};
    end
  end

  // Flag reserved bits set by the last write of each word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_word_q  <= '0;
      reserved_q  <= '0;
      addr_word_q <= '0;
    end else begin
      for (int i = 0; i < NumJobWords; i++) begin
        if (wr_job_word[i]) begin
          job_word_q[i] <= merge_bytes(job_word_q[i], wdata, wstrb) & JobWordMask[i];
          reserved_q[i] <= |(wdata & strobe_mask & ~JobWordMask[i]);
        end
      end
      for (int i = 0; i < NumAddrWords; i++) begin
        if (wr_addr_word[i]) begin
          addr_word_q[i] <= merge_bytes(addr_word_q[i], wdata, wstrb);
        end
      end
    end
  end

  // Assemble the descriptor
  always_comb begin
    shadow_desc = '0;
    shadow_desc.tag = job_word_q[WordTag][TagW-1:0];
    shadow_desc.nt = job_word_q[WordShape][2:0];
    shadow_desc.nr = job_word_q[WordShape][6:4];
    shadow_desc.modulation = vol_mod_e'(job_word_q[WordShape][9:8]);
    shadow_desc.mode = vol_mode_e'(job_word_q[WordShape][13:12]);
    shadow_desc.density = job_word_q[WordShape][17:16];
    shadow_desc.apriori_en = job_word_q[WordShape][20];
    shadow_desc.purge_en = job_word_q[WordShape][21];
    shadow_desc.u = job_word_q[WordTrellis][4:0];
    shadow_desc.p = job_word_q[WordTrellis][12:8];
    shadow_desc.nsc = job_word_q[WordSize][NscW-1:0];
    shadow_desc.nsym = job_word_q[WordSize][16+:SymW];
    shadow_desc.llr_scale = job_word_q[WordScale][LlrScaleW-1:0];
    shadow_desc.reserved = |reserved_q;
    shadow_desc.ch_addr = {addr_word_q[1], addr_word_q[0]};
    shadow_desc.grp_addr = {addr_word_q[3], addr_word_q[2]};
    shadow_desc.y_addr = {addr_word_q[5], addr_word_q[4]};
    shadow_desc.la_addr = {addr_word_q[7], addr_word_q[6]};
    shadow_desc.llr_addr = {addr_word_q[9], addr_word_q[8]};
    shadow_desc.status_addr = {addr_word_q[11], addr_word_q[10]};
  end

  // ---------------------------------------------------------------------------
  // Job queue
  // ---------------------------------------------------------------------------

  logic [QueueCntW-1:0] queue_count_q;
  logic [QueueCntW-1:0] ram_count_q;
  logic [QueuePtrW-1:0] wr_ptr_q;
  logic [QueuePtrW-1:0] rd_ptr_q;
  logic push_ok;
  logic push_refused;
  logic ram_read;
  logic read_valid_q;
  logic check_valid_q;
  logic out_valid_q;
  logic check_load;
  logic out_load;
  vol_desc_t ram_desc;
  vol_desc_t check_desc_q;
  vol_job_t job_q;

  // Refuse on the count before this cycle's dequeue
  assign push_ok = wr_job_push && queue_count_q != QueueCntW'(QueueDepth);
  assign push_refused = wr_job_push && !push_ok;

  // Advance the prefetch stages, head first
  assign out_load = enable_q && check_valid_q && (!out_valid_q || job_ready_i);
  assign check_load = read_valid_q && (!check_valid_q || out_load);
  assign ram_read = ram_count_q != '0 && (!read_valid_q || check_load);

  vol_ram_1r1w #(
      .Width(DescW),
      .Depth(QueueDepth)
  ) u_queue_ram (
      .clk_i  (clk_i),
      .we_i   (push_ok),
      .waddr_i(wr_ptr_q),
      .wdata_i(shadow_desc),
      .re_i   (ram_read),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_desc)
  );

  // Step a queue pointer with wrap
  function automatic logic [QueuePtrW-1:0] next_ptr(logic [QueuePtrW-1:0] ptr);
    if (32'(ptr) == QueueDepth - 1) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_count_q <= '0;
      ram_count_q <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      read_valid_q <= 1'b0;
      check_valid_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      queue_count_q <= queue_count_q + QueueCntW'(push_ok) - QueueCntW'(out_load);
      ram_count_q   <= ram_count_q + QueueCntW'(push_ok) - QueueCntW'(ram_read);
      if (push_ok) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (ram_read) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
        read_valid_q <= 1'b1;
      end else if (check_load) begin
        read_valid_q <= 1'b0;
      end
      if (check_load) begin
        check_valid_q <= 1'b1;
      end else if (out_load) begin
        check_valid_q <= 1'b0;
      end
      if (out_load) begin
        out_valid_q <= 1'b1;
      end else if (job_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptor check
  // ---------------------------------------------------------------------------

  // Test a value for divisibility by three, most significant bit first
  function automatic logic multiple_of_three(logic [NscW-3:0] value);
    logic [1:0] residue;
    logic [2:0] step;
    residue = 2'd0;
    for (int i = NscW - 3; i >= 0; i--) begin
      step = {residue, value[i]};
      unique case (step)
        3'b000:  residue = 2'd0;
        3'b001:  residue = 2'd1;
        3'b010:  residue = 2'd2;
        3'b011:  residue = 2'd0;
        3'b100:  residue = 2'd1;
        3'b101:  residue = 2'd2;
        default: residue = 2'd0;
      endcase
    end
    return residue == 2'd0;
  endfunction

  vol_field_e check_field;
  logic [4:0] u_max;
  logic u_pow2;
  logic [9:0] up_product;
  logic nsc_bad;
  vol_desc_t desc;

  assign desc = check_desc_q;

  always_comb begin
    unique case (desc.modulation)
      ModQpsk:  u_max = 5'd4;
      Mod16Qam: u_max = 5'd16;
      default:  u_max = 5'd31;
    endcase
    u_pow2 = desc.u != '0 && (desc.u & (desc.u - 5'd1)) == '0;
    up_product = desc.u * desc.p;
    nsc_bad = desc.nsc == '0 || 32'(desc.nsc) > MaxNsc || desc.nsc[1:0] != 2'd0 ||
        !multiple_of_three(desc.nsc[NscW-1:2]);

    // Report the lowest malformed field number
    if (desc.nt < 3'd1 || desc.nt > 3'd4) begin
      check_field = FieldNt;
    end else if (desc.nr < 3'd2 || desc.nr > 3'd4) begin
      check_field = FieldNr;
    end else if (desc.mode == ModeInvalid) begin
      check_field = FieldMode;
    end else if (desc.density == 2'd3) begin
      check_field = FieldDensity;
    end else if (desc.mode == ModeTrellis && (!u_pow2 || desc.u > u_max)) begin
      check_field = FieldU;
    end else if (desc.mode == ModeTrellis && (desc.p == '0 || up_product > 10'd16)) begin
      check_field = FieldP;
    end else if (nsc_bad) begin
      check_field = FieldNsc;
    end else if (desc.nsym == '0 || 32'(desc.nsym) > MaxSym) begin
      check_field = FieldNsym;
    end else if (desc.llr_scale == '0) begin
      check_field = FieldLlrScale;
    end else if (desc.ch_addr[AddrAlignW-1:0] != '0) begin
      check_field = FieldChAddr;
    end else if (desc.grp_addr[AddrAlignW-1:0] != '0) begin
      check_field = FieldGrpAddr;
    end else if (desc.y_addr[AddrAlignW-1:0] != '0) begin
      check_field = FieldYAddr;
    end else if (desc.apriori_en && desc.la_addr[AddrAlignW-1:0] != '0) begin
      check_field = FieldLaAddr;
    end else if (desc.llr_addr[AddrAlignW-1:0] != '0) begin
      check_field = FieldLlrAddr;
    end else if (desc.status_addr[AddrAlignW-1:0] != '0) begin
      check_field = FieldStatusAddr;
    end else if (desc.reserved) begin
      check_field = FieldReserved;
    end else if (desc.nt > desc.nr) begin
      check_field = FieldNtNr;
    end else if (desc.mode == ModeExact && desc.nt > 3'd2) begin
      check_field = FieldExactNt;
    end else begin
      check_field = FieldNone;
    end
  end

  // Sample the global registers as the job leaves the queue
  always_ff @(posedge clk_i) begin
    if (check_load) begin
      check_desc_q <= ram_desc;
    end
    if (out_load) begin
      job_q.desc <= check_desc_q;
      job_q.glob.pivot_floor <= pivot_floor_q;
      job_q.glob.n0_floor <= n0_floor_q;
      job_q.glob.delta <= delta_q;
      job_q.glob.clip_level <= clip_level_q;
      job_q.glob.clip_shift <= clip_shift_q;
      job_q.code <= (check_field == FieldNone) ? StatusOk : StatusMalformed;
      job_q.field <= check_field;
    end
  end

  assign job_valid_o = out_valid_q;
  assign job_o = job_q;

  // ---------------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------------

  // Keep the log in flops, because the head is read in the APB access cycle
  vol_elog_t elog_q[ElogDepth];
  vol_elog_t elog_head;
  vol_elog_t elog_entry;
  logic [ElogPtrW-1:0] elog_wr_ptr_q;
  logic [ElogPtrW-1:0] elog_rd_ptr_q;
  logic [ElogCntW-1:0] elog_count_q;
  logic elog_ovf_q;
  logic elog_push;
  logic elog_pop;
  logic elog_drop;
  logic job_failed;

  assign job_failed = job_end_valid_i && job_end_i.code != StatusOk;
  assign elog_pop   = wr_elog_pop && elog_count_q != '0;

  // A full log still takes an entry when the head leaves in the same cycle
  assign elog_push  = job_failed && (elog_count_q != ElogCntW'(ElogDepth) || elog_pop);
  assign elog_drop  = job_failed && !elog_push;

  always_comb begin
    elog_entry.tag   = job_end_i.tag;
    elog_entry.code  = job_end_i.code;
    elog_entry.field = job_end_i.field;
    elog_entry.addr  = (job_end_i.code == StatusMalformed) ? '0 : job_end_i.err_addr;
  end

  // Append an entry
  always_ff @(posedge clk_i) begin
    if (elog_push) begin
      elog_q[elog_wr_ptr_q] <= elog_entry;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elog_wr_ptr_q <= '0;
      elog_rd_ptr_q <= '0;
      elog_count_q <= '0;
      elog_ovf_q <= 1'b0;
    end else begin
      if (elog_push) begin
        elog_wr_ptr_q <= elog_wr_ptr_q + 1'b1;
      end
      if (elog_pop) begin
        elog_rd_ptr_q <= elog_rd_ptr_q + 1'b1;
      end
      elog_count_q <= elog_count_q + ElogCntW'(elog_push) - ElogCntW'(elog_pop);

      // Let a new overflow win over a clearing write
      if (elog_drop) begin
        elog_ovf_q <= 1'b1;
      end else if (wr_elog_status && wstrb[1] && wdata[ElogOvfBit]) begin
        elog_ovf_q <= 1'b0;
      end
    end
  end

  assign elog_head = (elog_count_q != '0) ? elog_q[elog_rd_ptr_q] : '0;

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------

  logic [IrqW-1:0] irq_status_q;
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_clear;
  logic irq_q;

  always_comb begin
    irq_set = '0;
    irq_set[IrqJobDone] = job_end_valid_i;
    irq_set[IrqJobError] = job_failed;
    irq_set[IrqElogOvf] = elog_drop;
    irq_set[IrqPushRefused] = push_refused;
    irq_clear = (wr_irq_status && wstrb[0]) ? wdata[IrqW-1:0] : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // ---------------------------------------------------------------------------
  // Read data and response
  // ---------------------------------------------------------------------------

  logic busy;

  assign busy = busy_i || queue_count_q != '0 || out_valid_q;

  always_comb begin
    read_data   = '0;
    addr_mapped = 1'b1;
    unique case (reg_addr)
      RegId: read_data = IdValue;
      RegCtrl: read_data[0] = enable_q;
      RegStatus: begin
        read_data[StatusBusyBit] = busy;
        read_data[StatusCountLsb+:5] = 5'(queue_count_q);
        read_data[StatusFullBit] = queue_count_q == QueueCntW'(QueueDepth);
      end
      RegIrqStatus: read_data[IrqW-1:0] = irq_status_q;
      RegIrqEnable: read_data[IrqW-1:0] = irq_enable_q;
      RegPivotFloor: read_data[PivotFloorW-1:0] = pivot_floor_q;
      RegN0Floor: read_data[N0FloorW-1:0] = n0_floor_q;
      RegCovLoad: read_data[DeltaW-1:0] = delta_q;
      RegClipLevel: read_data[14:0] = clip_level_q;
      RegClipShift: read_data[2:0] = clip_shift_q;
      RegElogStatus: begin
        read_data[ElogCntW-1:0] = elog_count_q;
        read_data[ElogOvfBit]   = elog_ovf_q;
      end
      RegElogPop: read_data = '0;
      RegElogInfo: read_data = {elog_head.field, elog_head.code, elog_head.tag};
      RegElogAddrLo: read_data = elog_head.addr[31:0];
      RegElogAddrHi: read_data = elog_head.addr[63:32];
      RegJobTag: read_data = job_word_q[WordTag];
      RegJobShape: read_data = job_word_q[WordShape];
      RegJobTrellis: read_data = job_word_q[WordTrellis];
      RegJobSize: read_data = job_word_q[WordSize];
      RegJobScale: read_data = job_word_q[WordScale];
      RegJobPush: read_data = '0;
      default: begin
        if (cnt_hit) begin
          read_data = cnt_i[cnt_index];
        end else if (addr_word_hit) begin
          for (int i = 0; i < NumAddrWords; i++) begin
            if (addr_word_index == AddrWordIdxW'(i)) begin
              read_data = addr_word_q[i];
            end
          end
        end else begin
          addr_mapped = 1'b0;
        end
      end
    endcase
  end

  always_comb begin
    apb_rsp_o = '0;
    apb_rsp_o.pready = ready;
    apb_rsp_o.pslverr = access && (!addr_mapped || push_refused);
    if (apb_req_i.psel && !apb_req_i.pwrite) begin
      apb_rsp_o.prdata = read_data;
    end
  end

  // Mark inputs and fields that the block ignores
  logic unused_fields;
  assign unused_fields = ^{apb_req_i.pprot, apb_req_i.paddr[1:0], job_end_i.jseq,
                           job_end_i.status_written, desc.tag, desc.purge_en};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Elaboration checks
  if (QueueDepth < 2 || QueueDepth > 16) begin : gen_bad_depth
    $error("vol_csr: queue depth must be 2 to 16");
  end

  // The reset is sampled as data by disable iff, which Verilator counts as a
  // synchronous use of an asynchronous reset.
  // verilator lint_off SYNCASYNCNET

  // APB protocol
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_req_i.penable |-> apb_req_i.psel)
  else $error("vol_csr: PENABLE without PSEL");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_req_i.psel && !apb_req_i.penable |=> apb_req_i.psel && apb_req_i.penable)
  else $error("vol_csr: setup phase not followed by access phase");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      apb_req_i.psel
  ) |-> !apb_req_i.penable)
  else $error("vol_csr: PENABLE in the first cycle of PSEL");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_req_i.psel && !(apb_req_i.penable && apb_rsp_o.pready) |=>
      $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ) && apb_req_i.psel)
  else $error("vol_csr: PADDR or PWRITE changed during a transfer");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_req_i.psel && apb_req_i.pwrite && !(apb_req_i.penable && apb_rsp_o.pready) |=>
      $stable(
      apb_req_i.pwdata
  ) && $stable(
      apb_req_i.pstrb
  ))
  else $error("vol_csr: PWDATA or PSTRB changed during a write");

  // Queue occupancy
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(queue_count_q) <= QueueDepth)
  else $error("vol_csr: queue overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_count_q == ram_count_q + QueueCntW'(read_valid_q) + QueueCntW'(check_valid_q))
  else $error("vol_csr: queue count lost track of the prefetch stages");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_read |-> ram_count_q != '0)
  else $error("vol_csr: queue underflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_ok |-> 32'(ram_count_q) < QueueDepth)
  else $error("vol_csr: queue RAM overflow");

  // Error log occupancy
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(elog_count_q) <= ElogDepth)
  else $error("vol_csr: error log overflow");

  // Job stream handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_o && !job_ready_i |=> job_valid_o && $stable(
      job_o
  ))
  else $error("vol_csr: job dropped or changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid_o |-> !$isunknown(
      job_o.code
  ) && !$isunknown(
      job_o.field
  ))
  else $error("vol_csr: job check result unknown");

  // Known outputs
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {irq_o, job_valid_o, cnt_clear_o, apb_rsp_o.pready, apb_rsp_o.pslverr}
  ))
  else $error("vol_csr: control output unknown");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
