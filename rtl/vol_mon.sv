// Event counters and job monitor

module vol_mon
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic job_start_valid_i,
    input vol_job_start_t job_start_i,
    input logic job_end_valid_i,
    input vol_job_end_t job_end_i,
    input logic [JobSeqW-1:0] rec_jseq_i,
    output vol_status_rec_t rec_o,
    input logic stop_valid_i,
    input logic [JobSeqW-1:0] stop_jseq_i,
    input logic clip_valid_i,
    input logic [JobSeqW-1:0] clip_jseq_i,
    input logic clamp_valid_i,
    input logic [JobSeqW-1:0] clamp_jseq_i,
    input logic whiten_valid_i,
    input logic [JobSeqW-1:0] whiten_jseq_i,
    input logic floor_valid_i,
    input logic [JobSeqW-1:0] floor_jseq_i,
    input logic [2:0] floor_count_i,
    input logic [PivotW-1:0] pivot_min_i,
    input logic erase_valid_i,
    input logic [JobSeqW-1:0] erase_jseq_i,
    input logic [2:0] erase_count_i,
    input logic recover_valid_i,
    input logic [JobSeqW-1:0] recover_jseq_i,
    input logic [RecoverW-1:0] recover_count_i,
    input logic [7:0] cnt_clear_i,
    output logic [7:0][31:0] cnt_o
);

  localparam int unsigned Slots = 1 << JobSeqW;
  localparam int unsigned NumCounters = 8;
  localparam int unsigned TotalW = 32;
  localparam int unsigned IncW = RecoverW;
  localparam logic [PivotW-1:0] PivotNone = '1;

  // Cumulative counter order, shared with the register map
  localparam int unsigned CntJobs = 0;
  localparam int unsigned CntErrors = 1;
  localparam int unsigned CntClips = 2;
  localparam int unsigned CntClamps = 3;
  localparam int unsigned CntFloors = 4;
  localparam int unsigned CntErasures = 5;
  localparam int unsigned CntRecoveries = 6;
  localparam int unsigned CntWhiten = 7;

  // Add with saturation
  function automatic logic [CntW-1:0] add_sat16(logic [CntW-1:0] value, logic [IncW-1:0] inc);
    logic [CntW:0] sum;
    sum = {1'b0, value} + (CntW + 1)'(inc);
    return sum[CntW] ? '1 : sum[CntW-1:0];
  endfunction

  // The wide per-job counts cannot reach their limit in a legal job, and
  // saturate only so that a fault never wraps them
  function automatic logic [WideCntW-1:0] add_sat_wide(logic [WideCntW-1:0] value,
                                                       logic [IncW-1:0] inc);
    logic [WideCntW:0] sum;
    sum = {1'b0, value} + (WideCntW + 1)'(inc);
    return sum[WideCntW] ? '1 : sum[WideCntW-1:0];
  endfunction

  function automatic logic [TotalW-1:0] add_sat32(logic [TotalW-1:0] value,
                                                  logic [WideCntW-1:0] inc);
    logic [TotalW:0] sum;
    sum = {1'b0, value} + (TotalW + 1)'(inc);
    return sum[TotalW] ? '1 : sum[TotalW-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Per-job slots
  // ---------------------------------------------------------------------------

  vol_counts_t slot_counts_q[Slots];
  logic [PivotW-1:0] slot_pivot_q[Slots];
  logic [CycW-1:0] slot_start_q[Slots];
  logic [CycW-1:0] slot_cycles_q[Slots];
  logic [Slots-1:0] slot_stopped_q;
  logic [CycW-1:0] now_q;

  logic clip_fresh;
  logic clamp_fresh;
  logic whiten_fresh;
  logic floor_fresh;
  logic erase_fresh;
  logic recover_fresh;
  logic [CntW-1:0] clip_next;
  logic [CntW-1:0] clamp_next;
  logic [CntW-1:0] whiten_next;
  logic [CntW-1:0] floor_next;
  logic [WideCntW-1:0] erase_next;
  logic [WideCntW-1:0] recover_next;
  logic [PivotW-1:0] floor_pivot;
  logic [PivotW-1:0] pivot_next;

  // Flag events in the cycle of their job's start
  assign clip_fresh = job_start_valid_i && job_start_i.jseq == clip_jseq_i;
  assign clamp_fresh = job_start_valid_i && job_start_i.jseq == clamp_jseq_i;
  assign whiten_fresh = job_start_valid_i && job_start_i.jseq == whiten_jseq_i;
  assign floor_fresh = job_start_valid_i && job_start_i.jseq == floor_jseq_i;
  assign erase_fresh = job_start_valid_i && job_start_i.jseq == erase_jseq_i;
  assign recover_fresh = job_start_valid_i && job_start_i.jseq == recover_jseq_i;

  // Form each source's updated count. An event in the start cycle of its job
  // is added to a cleared slot.
  always_comb begin
    clip_next = add_sat16(clip_fresh ? '0 : slot_counts_q[clip_jseq_i].clips, IncW'(1));
    clamp_next = add_sat16(clamp_fresh ? '0 : slot_counts_q[clamp_jseq_i].clamps, IncW'(1));
    whiten_next = add_sat16(whiten_fresh ? '0 : slot_counts_q[whiten_jseq_i].whiten, IncW'(1));
    floor_next =
        add_sat16(floor_fresh ? '0 : slot_counts_q[floor_jseq_i].floors, IncW'(floor_count_i));
    erase_next =
        add_sat_wide(erase_fresh ? '0 : slot_counts_q[erase_jseq_i].erasures, IncW'(erase_count_i));
    recover_next = add_sat_wide(recover_fresh ? '0 : slot_counts_q[recover_jseq_i].recoveries,
                                recover_count_i);
    floor_pivot = floor_fresh ? PivotNone : slot_pivot_q[floor_jseq_i];
    pivot_next = (pivot_min_i < floor_pivot) ? pivot_min_i : floor_pivot;
  end

  // Clear at start, then write back each source
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < Slots; s++) begin
      if (job_start_valid_i && job_start_i.jseq == JobSeqW'(s)) begin
        slot_counts_q[s] <= '0;
        slot_pivot_q[s]  <= PivotNone;
        slot_start_q[s]  <= now_q;
      end
      if (clip_valid_i && clip_jseq_i == JobSeqW'(s)) begin
        slot_counts_q[s].clips <= clip_next;
      end
      if (clamp_valid_i && clamp_jseq_i == JobSeqW'(s)) begin
        slot_counts_q[s].clamps <= clamp_next;
      end
      if (whiten_valid_i && whiten_jseq_i == JobSeqW'(s)) begin
        slot_counts_q[s].whiten <= whiten_next;
      end
      if (floor_valid_i && floor_jseq_i == JobSeqW'(s)) begin
        slot_counts_q[s].floors <= floor_next;
        slot_pivot_q[s] <= pivot_next;
      end
      if (erase_valid_i && erase_jseq_i == JobSeqW'(s)) begin
        slot_counts_q[s].erasures <= erase_next;
      end
      if (recover_valid_i && recover_jseq_i == JobSeqW'(s)) begin
        slot_counts_q[s].recoveries <= recover_next;
      end
    end
  end

  // Count cycles for job durations
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // Freeze a job's duration at its last LLR beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_stopped_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (job_start_valid_i && job_start_i.jseq == JobSeqW'(s)) begin
          slot_stopped_q[s] <= 1'b0;
        end else if (stop_valid_i && stop_jseq_i == JobSeqW'(s)) begin
          slot_stopped_q[s] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stop_valid_i) begin
      slot_cycles_q[stop_jseq_i] <= now_q - slot_start_q[stop_jseq_i];
    end
  end

  // ---------------------------------------------------------------------------
  // Status record image
  // ---------------------------------------------------------------------------

  // The record is combinational in rec_jseq_i. CYCLES runs from the job's
  // start to the cycle of its stop report, the last LLR beat of the job.
  vol_counts_t rec_counts;

  assign rec_counts = slot_counts_q[rec_jseq_i];

  // Leave tag, code, field and the poisoned flag to the sequencer
  always_comb begin
    rec_o = '0;
    rec_o.clips = rec_counts.clips;
    rec_o.clamps = rec_counts.clamps;
    rec_o.floors = rec_counts.floors;
    rec_o.erasures = rec_counts.erasures;
    rec_o.recoveries = rec_counts.recoveries;
    rec_o.whiten = rec_counts.whiten;
    rec_o.events[EvClip] = rec_counts.clips != '0;
    rec_o.events[EvClamp] = rec_counts.clamps != '0;
    rec_o.events[EvFloor] = rec_counts.floors != '0;
    rec_o.events[EvErase] = rec_counts.erasures != '0;
    rec_o.events[EvRecover] = rec_counts.recoveries != '0;
    rec_o.events[EvWhiten] = rec_counts.whiten != '0;
    rec_o.worst_pivot = 32'(slot_pivot_q[rec_jseq_i]);
    rec_o.cycles = slot_stopped_q[rec_jseq_i] ? slot_cycles_q[rec_jseq_i] :
        now_q - slot_start_q[rec_jseq_i];
  end

  // ---------------------------------------------------------------------------
  // Cumulative counters
  // ---------------------------------------------------------------------------

  logic [NumCounters-1:0][TotalW-1:0] total_q;
  logic [NumCounters-1:0][WideCntW-1:0] total_inc;
  logic [Slots-1:0] failed_q;
  logic own_end;
  logic status_fail;
  vol_counts_t end_counts;

  // A failed status write is reported as a second end of the same job
  assign own_end = job_end_valid_i && job_end_i.code != StatusStatusErr;
  assign status_fail = job_end_valid_i && job_end_i.code == StatusStatusErr;
  assign end_counts = slot_counts_q[job_end_i.jseq];

  // Remember which jobs already counted as errors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_q <= '0;
    end else if (own_end) begin
      failed_q[job_end_i.jseq] <= job_end_i.code != StatusOk;
    end
  end

  // Add the job's own counts as it ends
  always_comb begin
    total_inc = '0;
    total_inc[CntJobs] = WideCntW'(own_end);
    total_inc[CntErrors] = WideCntW'((own_end && job_end_i.code != StatusOk) ||
                                    (status_fail && !failed_q[job_end_i.jseq]));
    if (own_end) begin
      total_inc[CntClips] = WideCntW'(end_counts.clips);
      total_inc[CntClamps] = WideCntW'(end_counts.clamps);
      total_inc[CntFloors] = WideCntW'(end_counts.floors);
      total_inc[CntErasures] = end_counts.erasures;
      total_inc[CntRecoveries] = end_counts.recoveries;
      total_inc[CntWhiten] = WideCntW'(end_counts.whiten);
    end
  end

  // Clear first, then add this cycle's increment
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_q <= '0;
    end else begin
      for (int i = 0; i < NumCounters; i++) begin
        if (cnt_clear_i[i]) begin
          total_q[i] <= TotalW'(total_inc[i]);
        end else begin
          total_q[i] <= add_sat32(total_q[i], total_inc[i]);
        end
      end
    end
  end

  assign cnt_o = total_q;

  // Mark fields that the monitor ignores
  logic unused_fields;
  assign unused_fields = ^{job_end_i.tag, job_end_i.field, job_end_i.err_addr,
                           job_end_i.status_written};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Elaboration checks
  if (Cfg.queue_depth > Slots) begin : gen_bad_depth
    $error("vol_mon: more jobs in flight than job sequence slots");
  end

  // Track open slots for the checks below
  logic [Slots-1:0] active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (job_start_valid_i && job_start_i.jseq == JobSeqW'(s)) begin
          active_q[s] <= 1'b1;
        end else if (own_end && job_end_i.jseq == JobSeqW'(s)) begin
          active_q[s] <= 1'b0;
        end
      end
    end
  end

  // The reset is sampled as data by disable iff, which Verilator counts as a
  // synchronous use of an asynchronous reset.
  // verilator lint_off SYNCASYNCNET

  // Slot ownership
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_start_valid_i |->
      !active_q[job_start_i.jseq] || (own_end && job_end_i.jseq == job_start_i.jseq))
  else $error("vol_mon: job sequence slot started twice without an end");
  assert property (@(posedge clk_i) disable iff (!rst_ni) own_end |-> active_q[job_end_i.jseq])
  else $error("vol_mon: end of a job that never started");

  // Events only for open jobs
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clip_valid_i |-> active_q[clip_jseq_i] || clip_fresh)
  else $error("vol_mon: clip event for a job not in flight");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clamp_valid_i |-> active_q[clamp_jseq_i] || clamp_fresh)
  else $error("vol_mon: clamp event for a job not in flight");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      whiten_valid_i |-> active_q[whiten_jseq_i] || whiten_fresh)
  else $error("vol_mon: whitening event for a job not in flight");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      floor_valid_i |-> active_q[floor_jseq_i] || floor_fresh)
  else $error("vol_mon: floor event for a job not in flight");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      erase_valid_i |-> active_q[erase_jseq_i] || erase_fresh)
  else $error("vol_mon: erasure event for a job not in flight");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      recover_valid_i |-> active_q[recover_jseq_i] || recover_fresh)
  else $error("vol_mon: recovery event for a job not in flight");

  // Event counts within the layer count
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      floor_valid_i |-> 32'(floor_count_i) <= MaxLayers)
  else $error("vol_mon: more floored pivots than layers");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      erase_valid_i |-> 32'(erase_count_i) <= MaxLayers)
  else $error("vol_mon: more erased layers than layers");

  // Known outputs
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(cnt_o))
  else $error("vol_mon: counter unknown");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
