// Job-end properties

module vol_seq_end_props
  import vol_pkg::*;
#(
    parameter int unsigned Depth  = 16,
    parameter int unsigned PtrW   = JobSeqW + 1,
    parameter int unsigned WrCntW = 10,
    parameter int unsigned EntryW = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic alloc_valid_i,
    input logic alloc_ready_o,
    input logic [AddrW-1:0] alloc_status_addr_i,
    input vol_status_e alloc_code_i,
    input logic [JobSeqW-1:0] alloc_jseq_o,
    input logic llr_issue_valid_i,
    input logic [JobSeqW-1:0] llr_issue_jseq_i,
    input logic tok_done_valid_i,
    input logic [JobSeqW-1:0] tok_done_jseq_i,
    input logic llr_last_valid_i,
    input logic evt_valid_i,
    input vol_dma_evt_t evt_i,
    input logic stat_valid_o,
    input logic stat_ready_i,
    input vol_stat_cmd_t stat_o,
    input logic job_end_valid_o,
    input vol_job_end_t job_end_o,
    input logic busy_o,
    input logic beat_pending,
    input logic [JobSeqW-1:0] beat_idx,
    input logic [Depth-1:0][WrCntW-1:0] beats_done_q,
    input logic [Depth-1:0][WrCntW-1:0] wr_issued_q,
    input logic [Depth-1:0][WrCntW-1:0] wr_done_q,
    input logic [Depth-1:0] tok_done_q,
    input logic [Depth-1:0] stat_needed_q,
    input logic [Depth-1:0] stat_issued_q,
    input logic [Depth-1:0] stat_done_q,
    input logic [Depth-1:0] stat_err_q,
    input logic [PtrW-1:0] tail_q,
    input logic [PtrW-1:0] head_q,
    input logic [PtrW-1:0] stat_ptr_q,
    input logic [PtrW-1:0] beat_ptr_q,
    input logic [1:0] stat_state_q,
    input logic report_q,
    input vol_job_end_t report_data_q,
    input logic [EntryW-1:0] entry_q[Depth]
);

  localparam int unsigned BeatOffW = $clog2(BeatBytes);

  // Follow the status stage encoding of the unit
  localparam logic [1:0] StatSample = 2'd1;
  localparam logic [1:0] StatHold = 2'd2;

  logic alloc;
  logic stat_fire;
  logic llr_done;
  logic stat_done;
  logic first_end;
  logic repeat_end;

  assign alloc = alloc_valid_i && alloc_ready_o;
  assign stat_fire = stat_valid_o && stat_ready_i;
  assign llr_done = evt_valid_i && evt_i.wr_done && evt_i.wr_kind == WrLlr;
  assign stat_done = evt_valid_i && evt_i.wr_done && evt_i.wr_kind == WrStatus;
  assign repeat_end = job_end_valid_o && job_end_o.code == StatusStatusErr;
  assign first_end = job_end_valid_o && !repeat_end;

  // Count jobs in and out
  logic [ PtrW-1:0] alloc_count_q;
  logic [ PtrW-1:0] end_count_q;
  logic [Depth-1:0] in_flight;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_count_q <= '0;
      end_count_q   <= '0;
    end else begin
      alloc_count_q <= alloc_count_q + PtrW'(alloc);
      end_count_q   <= end_count_q + PtrW'(first_end);
    end
  end

  always_comb begin
    for (int j = 0; j < Depth; j++) begin
      in_flight[j] = PtrW'(JobSeqW'(j - 32'(end_count_q))) < (alloc_count_q - end_count_q);
    end
  end

  // Track each job's progress from the reports it receives
  logic [Depth-1:0] ref_malformed_q;
  logic [Depth-1:0] ref_record_q;
  logic [Depth-1:0] ref_tok_done_q;
  logic [Depth-1:0][WrCntW-1:0] ref_llr_open_q;
  logic [Depth-1:0] ref_stat_sent_q;
  logic [Depth-1:0] ref_stat_done_q;
  logic [Depth-1:0] ref_stat_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_malformed_q <= '0;
      ref_record_q    <= '0;
      ref_tok_done_q  <= '0;
      ref_llr_open_q  <= '0;
      ref_stat_sent_q <= '0;
      ref_stat_done_q <= '0;
      ref_stat_err_q  <= '0;
    end else begin
      for (int j = 0; j < Depth; j++) begin
        if (alloc && alloc_jseq_o == JobSeqW'(j)) begin
          ref_malformed_q[j] <= alloc_code_i != StatusOk;
          ref_record_q[j]    <= alloc_status_addr_i[BeatOffW-1:0] == '0;
          ref_tok_done_q[j]  <= 1'b0;
          ref_llr_open_q[j]  <= '0;
          ref_stat_sent_q[j] <= 1'b0;
          ref_stat_done_q[j] <= 1'b0;
          ref_stat_err_q[j]  <= 1'b0;
        end else begin
          if (tok_done_valid_i && tok_done_jseq_i == JobSeqW'(j)) begin
            ref_tok_done_q[j] <= 1'b1;
          end
          ref_llr_open_q[j] <= ref_llr_open_q[j]
              + WrCntW'(llr_issue_valid_i && llr_issue_jseq_i == JobSeqW'(j))
              - WrCntW'(llr_done && evt_i.jseq == JobSeqW'(j));
          if (stat_fire && stat_o.jseq == JobSeqW'(j)) begin
            ref_stat_sent_q[j] <= 1'b1;
          end
          if (stat_done && evt_i.jseq == JobSeqW'(j)) begin
            ref_stat_done_q[j] <= 1'b1;
            ref_stat_err_q[j]  <= evt_i.wr_err;
          end
        end
      end
    end
  end

  // Follow the rules of the sequencer and the memory master
`ifdef VOL_FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assume_start_in_reset :
  assume property (@(posedge clk_i) !init_q || !rst_ni);

  assume_alloc_code :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !alloc_valid_i || alloc_code_i == StatusOk || alloc_code_i == StatusMalformed);
  assume_issue_open_job :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !llr_issue_valid_i || (in_flight[llr_issue_jseq_i] &&
                   !ref_malformed_q[llr_issue_jseq_i] && !ref_tok_done_q[llr_issue_jseq_i] &&
                   ref_llr_open_q[llr_issue_jseq_i] != '1));
  assume_tokens_once :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !tok_done_valid_i || (in_flight[tok_done_jseq_i] &&
                   !ref_malformed_q[tok_done_jseq_i] && !ref_tok_done_q[tok_done_jseq_i]));
  assume_last_beat_in_order :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !llr_last_valid_i || (beat_pending &&
                   beats_done_q[beat_idx] < wr_issued_q[beat_idx]));
  assume_event_in_flight :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !evt_valid_i || in_flight[evt_i.jseq]);
  assume_llr_done_open :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !llr_done || ref_llr_open_q[evt_i.jseq] != '0);
  assume_stat_done_sent :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !stat_done || (ref_stat_sent_q[evt_i.jseq] && !ref_stat_done_q[evt_i.jseq]));
`endif

  // Tie the entries to the reference, for the induction
  logic state_match;

  always_comb begin
    logic [PtrW-1:0] live;
    logic [PtrW-1:0] passed;
    logic [PtrW-1:0] age;
    state_match = tail_q == alloc_count_q && head_q == end_count_q + PtrW'(first_end) &&
        (stat_ptr_q - head_q) <= (beat_ptr_q - head_q) &&
        (beat_ptr_q - head_q) <= (tail_q - head_q) &&
        (stat_state_q <= StatHold) && stat_valid_o == (stat_state_q == StatHold) &&
        report_q == (first_end && ref_record_q[job_end_o.jseq] && ref_stat_err_q[job_end_o.jseq]) &&
        (!report_q || (report_data_q.code == StatusStatusErr &&
        report_data_q.jseq == job_end_o.jseq)) &&
        (!first_end || job_end_o.jseq == JobSeqW'(head_q - 1'b1));
    live = tail_q - head_q;
    passed = stat_ptr_q - head_q;
    for (int j = 0; j < Depth; j++) begin
      age = PtrW'(JobSeqW'(j - 32'(head_q)));
      if (age < live) begin
        state_match &= entry_q[j][AddrW+8+:8] != StatusStatusErr &&
            (wr_issued_q[j] - wr_done_q[j]) == ref_llr_open_q[j] &&
            tok_done_q[j] == (ref_tok_done_q[j] || ref_malformed_q[j]) &&
            stat_needed_q[j] == ref_record_q[j] && stat_done_q[j] == ref_stat_done_q[j] &&
            (!ref_stat_done_q[j] || (stat_err_q[j] == ref_stat_err_q[j] && ref_stat_sent_q[j])) &&
            (!ref_stat_sent_q[j] || stat_issued_q[j]);
        if (age < passed) begin
          state_match &= tok_done_q[j] && ref_llr_open_q[j] == '0 &&
              (!stat_needed_q[j] || stat_issued_q[j]) &&
              (ref_stat_sent_q[j] == (stat_needed_q[j] &&
              !(stat_state_q == StatHold && age + 1'b1 == passed)));
        end else begin
          state_match &= !stat_issued_q[j] && !ref_stat_sent_q[j] && !ref_stat_done_q[j];
        end
      end
    end
    if (stat_state_q == StatSample) begin
      state_match &= stat_ptr_q != tail_q && stat_ptr_q != beat_ptr_q &&
          tok_done_q[JobSeqW'(stat_ptr_q)] && ref_llr_open_q[JobSeqW'(stat_ptr_q)] == '0 &&
          stat_needed_q[JobSeqW'(stat_ptr_q)];
    end
    if (stat_state_q == StatHold) begin
      state_match &= stat_ptr_q != head_q && stat_o.jseq == JobSeqW'(stat_ptr_q - 1'b1) &&
          stat_needed_q[stat_o.jseq];
    end
  end

  assert_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_match)
  else $error("vol_seq_end_props: entry state differs from the reference");

  // Check that jobs end in allocation order and only once
  assert_end_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !first_end || (job_end_o.jseq == JobSeqW'(end_count_q) &&
                   alloc_count_q != end_count_q))
  else $error("vol_seq_end_props: job end out of order or without a job");

  assert_fifo_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (alloc_count_q - end_count_q) <= PtrW'(Depth) &&
                   busy_o == ((alloc_count_q - end_count_q) != PtrW'(first_end) ||
                   (first_end && ref_record_q[job_end_o.jseq] && ref_stat_err_q[job_end_o.jseq])))
  else $error("vol_seq_end_props: more jobs in flight than entries");

  // Check that a job ends only once its writes and its record are done
  assert_end_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !first_end ||
                   ((ref_malformed_q[job_end_o.jseq] || ref_tok_done_q[job_end_o.jseq]) &&
                   ref_llr_open_q[job_end_o.jseq] == '0 &&
                   (!ref_record_q[job_end_o.jseq] || ref_stat_done_q[job_end_o.jseq]) &&
                   job_end_o.status_written == (ref_record_q[job_end_o.jseq] &&
                   !ref_stat_err_q[job_end_o.jseq])))
  else $error("vol_seq_end_props: job ended before its writes completed");

  // Check that the status write follows every LLR write of its job, once
  assert_status_after_llr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !stat_fire || (in_flight[stat_o.jseq] && ref_record_q[stat_o.jseq] &&
                   (ref_malformed_q[stat_o.jseq] || ref_tok_done_q[stat_o.jseq]) &&
                   ref_llr_open_q[stat_o.jseq] == '0 &&
                   !ref_stat_sent_q[stat_o.jseq]))
  else $error("vol_seq_end_props: status write before the job's LLR writes completed");

  // Check that a failed status write is reported once, right after its job
  logic repeat_due_q;
  logic [JobSeqW-1:0] repeat_jseq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repeat_due_q  <= 1'b0;
      repeat_jseq_q <= '0;
    end else begin
      repeat_due_q  <= first_end && ref_record_q[job_end_o.jseq] && ref_stat_err_q[job_end_o.jseq];
      repeat_jseq_q <= job_end_o.jseq;
    end
  end

  assert_status_error_report :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   repeat_end == repeat_due_q && (!repeat_end || job_end_o.jseq == repeat_jseq_q))
  else $error("vol_seq_end_props: status error report without its job end");

  // See the job numbers wrap and a failed status write
  cover_wrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) first_end && end_count_q == PtrW'(Depth));
  cover_status_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) repeat_end);

`ifndef VOL_FORMAL
  // Report how often the checks fired
  int unsigned ends_checked = 0;
  int unsigned status_checked = 0;
  int unsigned repeats_checked = 0;

  always_ff @(posedge clk_i) begin
    if (rst_ni && first_end) begin
      ends_checked <= ends_checked + 1;
    end
    if (rst_ni && stat_fire) begin
      status_checked <= status_checked + 1;
    end
    if (rst_ni && repeat_end) begin
      repeats_checked <= repeats_checked + 1;
    end
  end

  final
    $display(
        "%m: %0d job ends, %0d status writes and %0d status error reports checked",
        ends_checked,
        status_checked,
        repeats_checked
    );
`endif

endmodule

bind vol_seq_end vol_seq_end_props #(
    .Depth (Depth),
    .PtrW  (PtrW),
    .WrCntW(WrCntW),
    .EntryW($bits(entry_t))
) u_props (
    .stat_state_q(2'(stat_state_q)),
    .*
);
