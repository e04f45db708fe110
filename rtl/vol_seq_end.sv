// In-order job end

module vol_seq_end
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault
) (
    input logic clk_i,
    // The reset also gates the assertions, which Verilator takes for a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic alloc_valid_i,
    output logic alloc_ready_o,
    input logic [TagW-1:0] alloc_tag_i,
    input logic [AddrW-1:0] alloc_status_addr_i,
    input vol_status_e alloc_code_i,
    input vol_field_e alloc_field_i,
    output logic [JobSeqW-1:0] alloc_jseq_o,
    input logic llr_issue_valid_i,
    input logic [JobSeqW-1:0] llr_issue_jseq_i,
    input logic tok_done_valid_i,
    input logic [JobSeqW-1:0] tok_done_jseq_i,
    input logic llr_last_valid_i,
    output logic stop_valid_o,
    output logic [JobSeqW-1:0] stop_jseq_o,
    input logic evt_valid_i,
    input vol_dma_evt_t evt_i,
    output logic stat_valid_o,
    input logic stat_ready_i,
    output vol_stat_cmd_t stat_o,
    output logic [JobSeqW-1:0] rec_jseq_o,
    input vol_status_rec_t rec_i,
    output logic job_end_valid_o,
    output vol_job_end_t job_end_o,
    output logic busy_o
);

  localparam int unsigned Depth = Cfg.queue_depth;
  localparam int unsigned PtrW = JobSeqW + 1;
  localparam int unsigned WrCntW = 10;
  localparam int unsigned BeatAddrLsb = $clog2(BeatBytes);

  typedef enum logic [1:0] {
    StatIdle,
    StatSample,
    StatHold
  } stat_state_e;

  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [AddrW-1:0] status_addr;
    vol_status_e code;
    vol_field_e field;
    logic [AddrW-1:0] err_addr;
  } entry_t;

  // Keep the payload of each entry
  entry_t entry_q[Depth];

  // Keep the progress of each entry
  logic [Depth-1:0][WrCntW-1:0] wr_issued_q;
  logic [Depth-1:0][WrCntW-1:0] wr_done_q;
  logic [Depth-1:0] tok_done_q;
  logic [Depth-1:0][WrCntW-1:0] beats_done_q;
  logic [Depth-1:0] stat_needed_q;
  logic [Depth-1:0] stat_issued_q;
  logic [Depth-1:0] stat_done_q;
  logic [Depth-1:0] stat_err_q;

  logic [PtrW-1:0] tail_q;
  logic [PtrW-1:0] stat_ptr_q;
  logic [PtrW-1:0] head_q;
  logic [PtrW-1:0] beat_ptr_q;
  stat_state_e stat_state_q;

  logic [JobSeqW-1:0] tail_idx;
  logic [JobSeqW-1:0] stat_idx;
  logic [JobSeqW-1:0] head_idx;
  logic alloc;
  logic alloc_malformed;
  logic alloc_stat_ok;
  logic evt_llr_done;
  logic evt_stat_done;
  logic evt_error;
  logic stat_pending;
  logic stat_ready_entry;
  logic stat_skip;
  logic stat_load;
  logic head_pending;
  logic head_ready;
  logic end_fire;
  logic report_q;
  vol_job_end_t report_data_q;

  assign tail_idx = tail_q[JobSeqW-1:0];
  assign stat_idx = stat_ptr_q[JobSeqW-1:0];
  assign head_idx = head_q[JobSeqW-1:0];

  // Follow the last LLR beats, which arrive in job order
  logic [JobSeqW-1:0] beat_idx;
  logic beat_pending;
  logic [WrCntW-1:0] beats_now;
  logic beat_complete;

  assign beat_idx = beat_ptr_q[JobSeqW-1:0];
  assign beat_pending = beat_ptr_q != tail_q;
  assign beats_now = beats_done_q[beat_idx] + WrCntW'(llr_last_valid_i);
  assign beat_complete = beat_pending && tok_done_q[beat_idx] &&
      (beats_now == wr_issued_q[beat_idx]);
  assign stop_valid_o = beat_complete;
  assign stop_jseq_o = beat_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_ptr_q   <= '0;
      beats_done_q <= '0;
    end else begin
      if (alloc) begin
        beats_done_q[tail_idx] <= '0;
      end
      if (llr_last_valid_i) begin
        beats_done_q[beat_idx] <= beats_now;
      end
      if (beat_complete) begin
        beat_ptr_q <= beat_ptr_q + 1'b1;
      end
    end
  end

  // Allocate at the tail
  assign alloc_ready_o = (tail_q - head_q) != PtrW'(Depth);
  assign alloc_jseq_o = tail_idx;
  assign alloc = alloc_valid_i && alloc_ready_o;
  assign alloc_malformed = alloc_code_i != StatusOk;
  assign alloc_stat_ok = alloc_status_addr_i[BeatAddrLsb-1:0] == '0;

  // Decode memory master reports
  assign evt_llr_done = evt_valid_i && evt_i.wr_done && (evt_i.wr_kind == WrLlr);
  assign evt_stat_done = evt_valid_i && evt_i.wr_done && (evt_i.wr_kind == WrStatus);
  assign evt_error = evt_valid_i && (evt_i.rd_err || (evt_i.wr_err && (evt_i.wr_kind == WrLlr)));

  // Reset the entries. The status and job-end logic read the entry at their
  // pointers in every cycle, also before a job is allocated there, and its code
  // steers them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < Depth; entry++) begin
        entry_q[entry] <= '0;
      end
    end else begin
      if (alloc) begin
        entry_q[tail_idx].tag <= alloc_tag_i;
        entry_q[tail_idx].status_addr <= alloc_status_addr_i;
        entry_q[tail_idx].code <= alloc_code_i;
        entry_q[tail_idx].field <= alloc_field_i;
        entry_q[tail_idx].err_addr <= '0;
      end
      if (evt_error && (entry_q[evt_i.jseq].code == StatusOk)) begin
        entry_q[evt_i.jseq].code <= evt_i.rd_err ? StatusReadErr : StatusWriteErr;
        entry_q[evt_i.jseq].err_addr <= evt_i.addr;
      end
    end
  end

  // Track write commands and completions per job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_issued_q <= '0;
      wr_done_q <= '0;
      tok_done_q <= '0;
      stat_needed_q <= '0;
      stat_issued_q <= '0;
      stat_done_q <= '0;
      stat_err_q <= '0;
    end else begin
      if (alloc) begin
        wr_issued_q[tail_idx] <= '0;
        wr_done_q[tail_idx] <= '0;
        tok_done_q[tail_idx] <= alloc_malformed;
        stat_needed_q[tail_idx] <= alloc_stat_ok;
        stat_issued_q[tail_idx] <= 1'b0;
        stat_done_q[tail_idx] <= 1'b0;
        stat_err_q[tail_idx] <= 1'b0;
      end
      if (llr_issue_valid_i) begin
        wr_issued_q[llr_issue_jseq_i] <= wr_issued_q[llr_issue_jseq_i] + 1'b1;
      end
      if (evt_llr_done) begin
        wr_done_q[evt_i.jseq] <= wr_done_q[evt_i.jseq] + 1'b1;
      end
      if (tok_done_valid_i) begin
        tok_done_q[tok_done_jseq_i] <= 1'b1;
      end
      if (stat_load) begin
        stat_issued_q[stat_idx] <= 1'b1;
      end
      if (evt_stat_done) begin
        stat_done_q[evt_i.jseq] <= 1'b1;
        stat_err_q[evt_i.jseq]  <= evt_i.wr_err;
      end
    end
  end

  // Find the next job whose LLR writes are all complete
  assign stat_pending = stat_ptr_q != tail_q;
  assign stat_ready_entry = stat_pending && tok_done_q[stat_idx] &&
      (wr_done_q[stat_idx] == wr_issued_q[stat_idx]) && (beat_ptr_q != stat_ptr_q);
  assign stat_skip = (stat_state_q == StatIdle) && stat_ready_entry && !stat_needed_q[stat_idx];
  assign stat_load = stat_state_q == StatSample;
  assign rec_jseq_o = stat_idx;

  // Sample the monitor record one cycle after pointing at the job, so that a registered lookup
  // in the monitor has settled.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_state_q <= StatIdle;
      stat_ptr_q   <= '0;
      stat_valid_o <= 1'b0;
    end else begin
      unique case (stat_state_q)
        StatIdle: begin
          if (stat_skip) begin
            stat_ptr_q <= stat_ptr_q + 1'b1;
          end else if (stat_ready_entry) begin
            stat_state_q <= StatSample;
          end
        end
        StatSample: begin
          stat_valid_o <= 1'b1;
          stat_ptr_q   <= stat_ptr_q + 1'b1;
          stat_state_q <= StatHold;
        end
        StatHold: begin
          if (stat_ready_i) begin
            stat_valid_o <= 1'b0;
            stat_state_q <= StatIdle;
          end
        end
        default: stat_state_q <= StatIdle;
      endcase
    end
  end

  // Build the status write from the monitor record
  vol_status_rec_t stat_rec;

  always_comb begin
    stat_rec = rec_i;
    stat_rec.tag = entry_q[stat_idx].tag;
    stat_rec.code = entry_q[stat_idx].code;
    stat_rec.field = entry_q[stat_idx].field;
    stat_rec.events[EvPoison] = entry_q[stat_idx].code == StatusReadErr;
    if (entry_q[stat_idx].code == StatusMalformed) begin
      stat_rec.cycles = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stat_load) begin
      stat_o.jseq <= stat_idx;
      stat_o.addr <= entry_q[stat_idx].status_addr;
      stat_o.data <= DataW'(stat_rec);
    end
  end

  // End the head job once its status write is done
  assign head_pending = head_q != stat_ptr_q;
  assign head_ready = head_pending && (!stat_needed_q[head_idx] || stat_done_q[head_idx]);
  assign end_fire = head_ready && !report_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      job_end_valid_o <= 1'b0;
      report_q <= 1'b0;
    end else begin
      if (alloc) begin
        tail_q <= tail_q + 1'b1;
      end
      if (end_fire) begin
        head_q <= head_q + 1'b1;
      end
      job_end_valid_o <= end_fire || report_q;
      report_q <= end_fire && stat_needed_q[head_idx] && stat_err_q[head_idx];
    end
  end

  // Report a failed status write in the cycle after the job's own end, as a second record with
  // code STATUS_ERR, because the two carry different failing addresses.
  always_ff @(posedge clk_i) begin
    if (end_fire) begin
      job_end_o.jseq <= head_idx;
      job_end_o.tag <= entry_q[head_idx].tag;
      job_end_o.code <= entry_q[head_idx].code;
      job_end_o.field <= entry_q[head_idx].field;
      job_end_o.err_addr <= entry_q[head_idx].err_addr;
      job_end_o.status_written <= stat_needed_q[head_idx] && !stat_err_q[head_idx];
      report_data_q.jseq <= head_idx;
      report_data_q.tag <= entry_q[head_idx].tag;
      report_data_q.code <= StatusStatusErr;
      report_data_q.field <= FieldNone;
      report_data_q.err_addr <= entry_q[head_idx].status_addr;
      report_data_q.status_written <= 1'b0;
    end else if (report_q) begin
      job_end_o <= report_data_q;
    end
  end

  assign busy_o = (head_q != tail_q) || report_q;

`ifndef SYNTHESIS
  // Check that the job number indexes the whole FIFO
  initial begin
    assert (Depth == 2 ** JobSeqW);
  end

  // Check the pointers and completions
  assert property (@(posedge clk_i) disable iff (!rst_ni) (tail_q - head_q) <= PtrW'(Depth));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (stat_ptr_q - head_q) <= (tail_q - head_q));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      evt_llr_done |-> wr_done_q[evt_i.jseq] < wr_issued_q[evt_i.jseq]);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      evt_stat_done |-> stat_issued_q[evt_i.jseq] && !stat_done_q[evt_i.jseq]);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      evt_valid_i |-> ((PtrW'(evt_i.jseq) - head_q) & PtrW'(Depth - 1)) < (tail_q - head_q));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      llr_issue_valid_i |-> !tok_done_q[llr_issue_jseq_i]);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      llr_issue_valid_i |-> wr_issued_q[llr_issue_jseq_i] != '1);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stat_valid_o && !stat_ready_i |=> stat_valid_o && $stable(
      stat_o
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni) end_fire |-> !(stat_ptr_q == head_q));

  // Check that every last beat belongs to a job with an open LLR write
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      llr_last_valid_i |-> beat_pending && (beats_done_q[beat_idx] < wr_issued_q[beat_idx]));

  // Check that jobs end in allocation order
  logic [JobSeqW-1:0] expect_end_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_end_q <= '0;
    end else if (job_end_valid_o && (job_end_o.code != StatusStatusErr)) begin
      expect_end_q <= expect_end_q + 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_end_valid_o && (job_end_o.code != StatusStatusErr) |-> job_end_o.jseq == expect_end_q);
`endif

endmodule
