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
    input vol_llr_cmd_t wr_i,
    input logic stat_valid_i,
    input logic stat_ready_o,
    input vol_stat_cmd_t stat_i,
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
    input logic aw_push_valid,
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
  logic stat_fire;
  logic beat_fire;
  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign cmd_fire  = wr_valid_i && wr_ready_o;
  assign stat_fire = stat_valid_i && stat_ready_o;
  assign beat_fire = beat_valid_i && beat_ready_o;
  assign aw_fire   = aw_valid_o && aw_ready_i;
  assign w_fire    = w_valid_o && w_ready_i;
  assign b_fire    = b_valid_i && b_ready_o;

  // Count bursts through the address queue, address, last data beat and response
  logic [7:0] aw_queued_q;
  logic [7:0] aw_count_q;
  logic [7:0] w_last_count_q;
  logic [7:0] b_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_queued_q    <= '0;
      aw_count_q     <= '0;
      w_last_count_q <= '0;
      b_count_q      <= '0;
    end else begin
      aw_queued_q    <= aw_queued_q + 8'(aw_push_valid);
      aw_count_q     <= aw_count_q + 8'(aw_fire);
      w_last_count_q <= w_last_count_q + 8'(w_fire && w_last_o);
      b_count_q      <= b_count_q + 8'(b_fire);
    end
  end

  // Compare the address and data counts. The counts wrap, and the data can run up to a few
  // bursts ahead of the addresses or behind them.
  logic [7:0] aw_lead;
  logic aw_ahead;
  logic w_ahead;

  assign aw_lead  = aw_count_q - w_last_count_q;
  assign aw_ahead = aw_lead != '0 && !aw_lead[7];
  assign w_ahead  = aw_lead[7];

  // Keep the length of every accepted address and of every finished data burst
  logic [Queue-1:0][7:0] aw_len_q;
  logic [Queue-1:0][7:0] w_len_q;
  logic [7:0] w_beat_q;
  logic [QueueW-1:0] w_burst;
  logic [QueueW-1:0] aw_burst;

  assign w_burst  = QueueW'(w_last_count_q);
  assign aw_burst = QueueW'(aw_count_q);

  always_ff @(posedge clk_i) begin
    if (aw_fire) begin
      aw_len_q[aw_burst] <= aw_len_o;
    end
    if (w_fire && w_last_o) begin
      w_len_q[w_burst] <= w_beat_q;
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
      if (cmd_fire) begin
        cmd_in_q <= cmd_in_q + 1'b1;
      end
      if (beat_fire) begin
        cmd_beat_q <= beat_i.last ? '0 : cmd_beat_q + 1'b1;
        cmd_out_q  <= cmd_out_q + QueueW'(beat_i.last);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_fire) begin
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
      if (stat_fire) begin
        status_wait_q <= 1'b1;
        status_in_q   <= status_in_q + 1'b1;
      end else if (status_issue) begin
        status_wait_q <= 1'b0;
      end
      status_out_q <= status_out_q + 2'(w_status);
    end
  end

  always_ff @(posedge clk_i) begin
    if (stat_fire) begin
      status_key_q[status_in_q] <= stat_i.data[KeyW-1:0];
    end
  end

  // Follow the rules of the sequencer, the LLR unit and the AXI slave
`ifdef VOL_FORMAL
  logic init_q = 1'b1;
  logic wr_wait_q;
  logic stat_wait_q;
  logic beat_wait_q;
  logic b_wait_q;
  vol_llr_cmd_t wr_hold_q;
  vol_stat_cmd_t stat_hold_q;
  vol_wr_beat_t beat_hold_q;

  always_ff @(posedge clk_i) begin
    init_q      <= 1'b0;
    wr_wait_q   <= rst_ni && wr_valid_i && !wr_ready_o;
    stat_wait_q <= rst_ni && stat_valid_i && !stat_ready_o;
    beat_wait_q <= rst_ni && beat_valid_i && !beat_ready_o;
    b_wait_q    <= rst_ni && b_valid_i && !b_ready_o;
    wr_hold_q   <= wr_i;
    stat_hold_q <= stat_i;
    beat_hold_q <= beat_i;
  end

  assume_start_in_reset :
  assume property (@(posedge clk_i) !init_q || !rst_ni);

  assume_command_fields :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !wr_valid_i || (wr_i.beats != '0 && wr_i.addr[4:0] == '0));
  assume_command_held :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !wr_wait_q || (wr_valid_i && wr_i == wr_hold_q));
  assume_status_fields :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !stat_valid_i || stat_i.addr[4:0] == '0);
  assume_status_held :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !stat_wait_q || (stat_valid_i && stat_i == stat_hold_q));
  assume_beat_held :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !beat_wait_q || (beat_valid_i && beat_i == beat_hold_q));
  assume_beat_after_command :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !beat_valid_i || (cmd_open &&
                   beat_i.last == (cmd_beat_q + 1'b1 == cmd_beats_q[cmd_out_q])));
  assume_response_after_data :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !b_valid_i || (aw_count_q != b_count_q && w_last_count_q != b_count_q));
  assume_response_held :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !b_wait_q || b_valid_i);
`endif

  // Present data only for bursts whose address is queued or already accepted
  assert_data_after_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !w_valid_o || (aw_queued_q != w_last_count_q &&
                   (aw_queued_q - w_last_count_q) <= 8'(WrOut)))
  else $error("vol_dma_wr_props: W beat presented before its burst was queued");

  // Keep W at most two bursts ahead of the AW handshakes
  assert_data_lead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !w_valid_o || !w_ahead || aw_lead == '1)
  else $error("vol_dma_wr_props: W beat more than two bursts ahead of AW");

  // Check each data burst against its address, in order, whichever handshake comes first
  assert_data_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !w_fire || !aw_ahead || w_last_o == (w_beat_q == aw_len_q[w_burst]))
  else $error("vol_dma_wr_props: W beats do not match the length of an accepted address");
  assert_address_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !aw_fire || aw_ahead || (w_ahead ? aw_len_o == w_len_q[aw_burst] :
                   aw_len_o >= w_beat_q && (!w_fire || w_last_o == (w_beat_q == aw_len_o))))
  else $error("vol_dma_wr_props: address length does not match the W beats sent ahead of it");

  // Hold AW and W until their handshakes
  logic aw_wait_q;
  logic w_wait_q;
  logic [AddrW+7:0] aw_hold_q;
  logic [KeyW+StrbW:0] w_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_wait_q <= 1'b0;
      w_wait_q  <= 1'b0;
    end else begin
      aw_wait_q <= aw_valid_o && !aw_ready_i;
      w_wait_q  <= w_valid_o && !w_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    aw_hold_q <= {aw_addr_o, aw_len_o};
    w_hold_q  <= {w_data_o[KeyW-1:0], w_strb_o, w_last_o};
  end

  assert_address_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !aw_wait_q || (aw_valid_o && {aw_addr_o, aw_len_o} == aw_hold_q))
  else $error("vol_dma_wr_props: AW changed before its handshake");
  assert_data_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !w_wait_q || (w_valid_o && {w_data_o[KeyW-1:0], w_strb_o, w_last_o} == w_hold_q))
  else $error("vol_dma_wr_props: W changed before its handshake");

  // Bound the bursts that wait for a response. Every queued address holds a tracker entry until
  // its response, so the tracker depth bounds the bursts on the bus.
  assert_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (aw_queued_q - b_count_q) <= 8'(WrOut) &&
                   (aw_count_q - b_count_q) <= (aw_queued_q - b_count_q) &&
                   (w_last_count_q - b_count_q) <= (aw_queued_q - b_count_q))
  else $error("vol_dma_wr_props: too many write bursts outstanding");

  // Bound the gap on W while a queued burst waits for its data, whatever the slave does on AW
  logic [3:0] w_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_gap_q <= '0;
    end else if (w_valid_o || aw_queued_q == w_last_count_q || poisoned_q || poison_i != '0) begin
      w_gap_q <= '0;
    end else if (w_gap_q != '1) begin
      w_gap_q <= w_gap_q + 1'b1;
    end
  end

  assert_data_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_gap_q <= 4'd2)
  else $error("vol_dma_wr_props: queued W burst not presented in time");

  // Check the AXI burst rules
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

  // Refuse a status write only while the beat of an earlier one has not left on W, whatever the
  // LLR command queue holds
  assert_status_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !stat_valid_i || stat_ready_o || status_in_q != status_out_q)
  else $error("vol_dma_wr_props: status write refused with no status beat open");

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
  cover_data_first :
  cover property (@(posedge clk_i) disable iff (!rst_ni) w_fire && !aw_ahead);

`ifndef VOL_FORMAL
  // Report how often the checks fired
  int unsigned beats_checked = 0;
  int unsigned llr_checked = 0;
  int unsigned status_checked = 0;
  int unsigned status_passed = 0;
  int unsigned data_first = 0;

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
    if (rst_ni && w_fire && !aw_ahead) begin
      data_first <= data_first + 1;
    end
  end

  final begin
    $display("%m: %0d W beats, %0d LLR beats and %0d status beats checked", beats_checked,
             llr_checked, status_checked);
    $display("%m: %0d status writes issued ahead of an open LLR command", status_passed);
    $display("%m: %0d W beats accepted before the address of their burst", data_first);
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
