// DMA write path properties

module vol_dma_wr_props
  import vol_pkg::*;
#(
    parameter int unsigned NumJobSeq = 16,
    parameter int unsigned WrOut = 8,
    parameter int unsigned BufDepth = 20
) (
    input logic clk_i,
    input logic rst_ni,
    input logic wr_valid_i,
    input logic wr_ready_o,
    input vol_wr_cmd_t wr_i,
    input logic beat_valid_i,
    input logic beat_ready_o,
    input vol_wr_beat_t beat_i,
    input logic [NumJobSeq-1:0] poison_i,
    input logic aw_valid_o,
    input logic aw_ready_i,
    input logic [AddrW-1:0] aw_addr_o,
    input logic [7:0] aw_len_o,
    input logic w_valid_o,
    input logic w_ready_i,
    input logic [DataW-1:0] w_data_o,
    input logic [StrbW-1:0] w_strb_o,
    input logic w_last_o,
    input logic b_valid_i,
    input logic b_ready_o,
    input logic llr_issue,
    input logic drop,
    input logic cmd_valid_q,
    input logic status_issue,
    input logic track_full,
    input logic aw_full,
    input logic wout_head_llr
);

  localparam int unsigned QueueW = 5;
  localparam int unsigned Queue = 1 << QueueW;
  localparam int unsigned KeyW = 16;

  logic cmd_fire;
  logic beat_fire;
  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign cmd_fire  = wr_valid_i && wr_ready_o;
  assign beat_fire = beat_valid_i && beat_ready_o;
  assign aw_fire   = aw_valid_o && aw_ready_i;
  assign w_fire    = w_valid_o && w_ready_i;
  assign b_fire    = b_valid_i && b_ready_o;

  // Count bursts through the address, last data beat and response
  logic [7:0] aw_count_q;
  logic [7:0] w_last_count_q;
  logic [7:0] b_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count_q     <= '0;
      w_last_count_q <= '0;
      b_count_q      <= '0;
    end else begin
      aw_count_q     <= aw_count_q + 8'(aw_fire);
      w_last_count_q <= w_last_count_q + 8'(w_fire && w_last_o);
      b_count_q      <= b_count_q + 8'(b_fire);
    end
  end

  // Keep the length of every accepted address until its last data beat
  logic [Queue-1:0][7:0] aw_len_q;
  logic [7:0] w_beat_q;
  logic [QueueW-1:0] w_burst;

  assign w_burst = QueueW'(w_last_count_q);

  always_ff @(posedge clk_i) begin
    if (aw_fire) begin
      aw_len_q[QueueW'(aw_count_q)] <= aw_len_o;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= '0;
    end else if (w_fire) begin
      w_beat_q <= w_last_o ? '0 : w_beat_q + 1'b1;
    end
  end

  // Keep the LLR command lengths and count their beats
  logic [Queue-1:0][LenW-1:0] cmd_beats_q;
  logic [QueueW-1:0] cmd_in_q;
  logic [QueueW-1:0] cmd_out_q;
  logic [LenW-1:0] cmd_beat_q;
  logic cmd_open;

  assign cmd_open = cmd_in_q != cmd_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_in_q   <= '0;
      cmd_out_q  <= '0;
      cmd_beat_q <= '0;
    end else begin
      if (cmd_fire && wr_i.kind == WrLlr) begin
        cmd_in_q <= cmd_in_q + 1'b1;
      end
      if (beat_fire) begin
        cmd_beat_q <= beat_i.last ? '0 : cmd_beat_q + 1'b1;
        cmd_out_q  <= cmd_out_q + QueueW'(beat_i.last);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_fire && wr_i.kind == WrLlr) begin
      cmd_beats_q[cmd_in_q] <= wr_i.beats;
    end
  end

  // Keep a reference of LLR beats while no job is poisoned
  logic poisoned_q;
  logic [Queue-1:0][KeyW+StrbW:0] llr_ref_q;
  logic [QueueW-1:0] llr_in_q;
  logic [QueueW-1:0] llr_out_q;
  logic w_llr;

  assign w_llr = w_fire && wout_head_llr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poisoned_q <= 1'b0;
      llr_in_q   <= '0;
      llr_out_q  <= '0;
    end else begin
      poisoned_q <= poisoned_q || poison_i != '0;
      llr_in_q   <= llr_in_q + QueueW'(beat_fire);
      llr_out_q  <= llr_out_q + QueueW'(w_llr);
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_fire) begin
      llr_ref_q[llr_in_q] <= {beat_i.data[KeyW-1:0], beat_i.strb, beat_i.last};
    end
  end

  // Keep the status writes from their commands to their data beats
  logic status_wait_q;
  logic [3:0][KeyW-1:0] status_key_q;
  logic [1:0] status_in_q;
  logic [1:0] status_out_q;
  logic w_status;

  assign w_status = w_fire && !wout_head_llr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_wait_q <= 1'b0;
      status_in_q   <= '0;
      status_out_q  <= '0;
    end else begin
      if (cmd_fire && wr_i.kind == WrStatus) begin
        status_wait_q <= 1'b1;
        status_in_q   <= status_in_q + 1'b1;
      end else if (status_issue) begin
        status_wait_q <= 1'b0;
      end
      status_out_q <= status_out_q + 2'(w_status);
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_fire && wr_i.kind == WrStatus) begin
      status_key_q[status_in_q] <= wr_i.status_data[KeyW-1:0];
    end
  end

  // Follow the rules of the sequencer, the LLR unit and the AXI slave
`ifdef VOL_FORMAL
  logic init_q = 1'b1;
  logic wr_wait_q;
  logic beat_wait_q;
  logic b_wait_q;
  vol_wr_cmd_t wr_hold_q;
  vol_wr_beat_t beat_hold_q;

  always_ff @(posedge clk_i) begin
    init_q      <= 1'b0;
    wr_wait_q   <= rst_ni && wr_valid_i && !wr_ready_o;
    beat_wait_q <= rst_ni && beat_valid_i && !beat_ready_o;
    b_wait_q    <= rst_ni && b_valid_i && !b_ready_o;
    wr_hold_q   <= wr_i;
    beat_hold_q <= beat_i;
  end

  assume_start_in_reset :
  assume property (@(posedge clk_i) !init_q || !rst_ni);

  assume_command_fields :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !wr_valid_i || (wr_i.beats != '0 && wr_i.addr[4:0] == '0 &&
                   (wr_i.kind == WrLlr || wr_i.beats == LenW'(1))));
  assume_command_held :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !wr_wait_q || (wr_valid_i && wr_i == wr_hold_q));
  assume_beat_held :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !beat_wait_q || (beat_valid_i && beat_i == beat_hold_q));
  assume_beat_after_command :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !beat_valid_i || (cmd_open &&
                   beat_i.last == (cmd_beat_q + 1'b1 == cmd_beats_q[cmd_out_q])));
  assume_response_after_data :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !b_valid_i || w_last_count_q != b_count_q);
  assume_response_held :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !b_wait_q || b_valid_i);
`endif

  // Check each data burst against its address, in order
  assert_data_after_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !w_fire || (aw_count_q != w_last_count_q &&
                   w_last_o == (w_beat_q == aw_len_q[w_burst])))
  else $error("vol_dma_wr_props: W beats do not match the burst length");

  // Check the bursts on the bus and the AXI burst rules
  assert_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (aw_count_q - b_count_q) <= 8'(WrOut) &&
                   (w_last_count_q - b_count_q) <= (aw_count_q - b_count_q))
  else $error("vol_dma_wr_props: too many write bursts outstanding");
  assert_burst_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !aw_valid_o || (aw_len_o < 8'(MaxBurst) && aw_addr_o[4:0] == '0 &&
                   32'(aw_addr_o[11:5]) + 32'(aw_len_o) < 128))
  else $error("vol_dma_wr_props: burst too long or across 4 KB");

  // Check that LLR beats leave once and in order
  assert_llr_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   poisoned_q || poison_i != '0 ||
                   ((llr_in_q - llr_out_q) <= QueueW'(BufDepth + 2) &&
                   (!w_llr || (llr_in_q != llr_out_q &&
                   {w_data_o[KeyW-1:0], w_strb_o} == llr_ref_q[llr_out_q][KeyW+StrbW:1]))))
  else $error("vol_dma_wr_props: LLR beat lost, duplicated or reordered");

  // Check that a waiting status write lets no LLR burst onto the bus ahead of it, and leaves as
  // one full beat. The dropped bursts of a poisoned job never reach the bus.
  assert_status_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !status_wait_q || !llr_issue || drop)
  else $error("vol_dma_wr_props: LLR burst issued ahead of a waiting status write");
  assert_status_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !w_status || (status_in_q != status_out_q && w_last_o && w_strb_o == '1 &&
                   w_data_o[KeyW-1:0] == status_key_q[status_out_q]))
  else $error("vol_dma_wr_props: status beat lost or changed");

  // Bound the wait of a status write while the bus has room
  logic [2:0] status_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_age_q <= '0;
    end else if (!status_wait_q || status_issue || track_full || aw_full) begin
      status_age_q <= '0;
    end else if (status_age_q != '1) begin
      status_age_q <= status_age_q + 1'b1;
    end
  end

  assert_status_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) status_age_q <= 3'd1)
  else $error("vol_dma_wr_props: status write not issued with room on the bus");

  // See a status write overtake a buffered LLR burst and a full tracker
  cover_status_first :
  cover property (@(posedge clk_i) disable iff (!rst_ni) status_issue && cmd_valid_q);
  cover_tracker_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) track_full);

`ifndef VOL_FORMAL
  // Report how often the checks fired
  int unsigned beats_checked = 0;
  int unsigned llr_checked = 0;
  int unsigned status_checked = 0;
  int unsigned status_passed = 0;

  always_ff @(posedge clk_i) begin
    if (rst_ni && w_fire) begin
      beats_checked <= beats_checked + 1;
    end
    if (rst_ni && w_llr && !poisoned_q && poison_i == '0) begin
      llr_checked <= llr_checked + 1;
    end
    if (rst_ni && w_status) begin
      status_checked <= status_checked + 1;
    end
    if (rst_ni && status_issue && cmd_valid_q) begin
      status_passed <= status_passed + 1;
    end
  end

  final begin
    $display("%m: %0d W beats, %0d LLR beats and %0d status beats checked", beats_checked,
             llr_checked, status_checked);
    $display("%m: %0d status writes issued ahead of an open LLR command", status_passed);
  end
`endif

endmodule

bind vol_dma_wr vol_dma_wr_props #(
    .NumJobSeq(NumJobSeq),
    .WrOut    (WrOut),
    .BufDepth (BufDepth)
) u_props (
    .wout_head_llr(wout_head.llr),
    .*
);
