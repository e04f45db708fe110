// Factor buffer properties

module vol_chbuf_props
  import vol_pkg::*;
#(
    parameter int unsigned Entries = 48,
    parameter int unsigned Ports   = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic wr_valid_i,
    input logic wr_ready_o,
    input logic wr_half,
    input logic [EstIdxW-1:0] wr_est,
    input logic wr_last,
    input logic const_valid_i,
    input logic const_half,
    input logic [Ports-1:0] rd_valid,
    input logic [Ports-1:0] rd_ready,
    input vol_chb_rd_t [Ports-1:0] rd,
    input logic [1:0] cur_const_valid_q,
    input logic [1:0] cur_filled_q,
    input logic [1:0][Entries-1:0] cur_written_q,
    input logic [1:0] next_const_valid_q,
    input logic [1:0] next_filled_q,
    input logic [1:0][Entries-1:0] next_written_q,
    input logic [1:0][EstIdxW-1:0] free_below_q,
    input logic [Ports-2:0][1:0][1:0] ahead_q
);

  localparam int unsigned Last = Ports - 1;

  logic wr_fire;
  logic [Ports-1:0] rd_fire;

  assign wr_fire = wr_valid_i && wr_ready_o;
  assign rd_fire = rd_valid & rd_ready;

  // Number the groups of each half as their writes end and as each port
  // finishes them. Entries are freed when the last port finishes a group.
  logic [1:0][1:0] wr_group_q;
  logic [Ports-1:0][1:0][1:0] rd_group_q;
  logic [1:0][1:0] const_group_q;
  logic [1:0][Entries-1:0][1:0] owner_q;
  logic [1:0][Entries-1:0] written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_group_q <= '0;
      rd_group_q <= '0;
      const_group_q <= '0;
      written_q <= '0;
    end else begin
      for (int p = 0; p < Ports; p++) begin
        if (rd_fire[p] && rd[p].last_group) begin
          rd_group_q[p][rd[p].half] <= rd_group_q[p][rd[p].half] + 1'b1;
        end
      end
      if (rd_fire[Last] && rd[Last].last_group) begin
        for (int e = 0; e < Entries; e++) begin
          if (owner_q[rd[Last].half][e] == rd_group_q[Last][rd[Last].half]) begin
            written_q[rd[Last].half][e] <= 1'b0;
          end
        end
      end
      if (wr_fire) begin
        wr_group_q[wr_half] <= wr_group_q[wr_half] + 2'(wr_last);
        written_q[wr_half][wr_est] <= 1'b1;
      end
      if (const_valid_i) begin
        const_group_q[const_half] <= const_group_q[const_half] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_fire) begin
      owner_q[wr_half][wr_est] <= wr_group_q[wr_half];
    end
  end

  // Track the position of every port in its stream, per half
  logic [Ports-1:0][1:0][EstIdxW-1:0] rd_prev_q;
  logic [Ports-1:0][1:0] rd_open_q;
  logic [Ports-1:0][1:0] rd_final_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_prev_q  <= '0;
      rd_open_q  <= '0;
      rd_final_q <= '0;
    end else begin
      for (int p = 0; p < Ports; p++) begin
        if (rd_fire[p]) begin
          rd_prev_q[p][rd[p].half]  <= rd[p].last_group ? '0 : rd[p].est;
          rd_open_q[p][rd[p].half]  <= !rd[p].last_group;
          rd_final_q[p][rd[p].half] <= rd[p].last_sym && !rd[p].last_group;
        end
      end
    end
  end

  // Follow the order of the prep and detect streams, with groups of one size in the proof
`ifdef VOL_FORMAL
  logic init_q = 1'b1;
  logic [1:0] size_q;
  logic [1:0][EstIdxW-1:0] wr_next_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    size_q <= size_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_next_q <= '0;
    end else if (wr_fire) begin
      wr_next_q[wr_half] <= wr_last ? '0 : wr_est + 1'b1;
    end
  end

  assume_start_in_reset :
  assume property (@(posedge clk_i) !init_q || !rst_ni);
  assume_const_per_group :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !const_valid_i ||
                   (const_group_q[const_half] - rd_group_q[Last][const_half]) < 2'd2);
  assume_write_order :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !wr_valid_i || (wr_est == wr_next_q[wr_half] &&
                   wr_last == (wr_est == EstIdxW'(size_q)) &&
                   wr_group_q[wr_half] != const_group_q[wr_half]));

  // Every port reads its stream in RE order
  for (genvar p = 0; p < Ports; p++) begin : g_order
    logic half;
    logic new_symbol;

    assign half = rd[p].half;
    assign new_symbol = rd_prev_q[p][half] == EstIdxW'(size_q) && rd[p].est == '0;

    assume_read_order :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
                     !rd_valid[p] || (32'(rd[p].est) <= 32'(size_q) &&
                     (!rd[p].last_group || (rd[p].last_sym && rd[p].est == EstIdxW'(size_q))) &&
                     (rd_open_q[p][half] ? ((new_symbol && !rd_final_q[p][half]) ||
                     ((rd[p].est == rd_prev_q[p][half] || rd[p].est == rd_prev_q[p][half] + 1'b1) &&
                     rd[p].last_sym == rd_final_q[p][half])) : rd[p].est == '0)));
  end

  // The last port reads behind the others: it finishes a group after them,
  // and in the last symbol of a group it never passes them
  for (genvar p = 0; p < Last; p++) begin : g_behind
    logic half;
    logic [1:0] lead;

    assign half = rd[Last].half;
    assign lead = rd_group_q[p][half] - rd_group_q[Last][half];

    assume_last_behind :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
                     !rd_valid[Last] || lead != 2'd0 ||
                     (!rd[Last].last_group && (!rd[Last].last_sym ||
                     (rd_final_q[p][half] && rd[Last].est <= rd_prev_q[p][half]))));
  end

  // Tie the halves to the reference, for the induction
  logic state_match;
  logic own_entry;
  logic next_entry;

  always_comb begin
    state_match = 1'b1;
    own_entry   = 1'b0;
    next_entry  = 1'b0;
    for (int h = 0; h < 2; h++) begin
      state_match &= (const_group_q[h] - rd_group_q[Last][h]) <= 2'd2 &&
          (wr_group_q[h] - rd_group_q[Last][h]) <= (const_group_q[h] - rd_group_q[Last][h]) &&
          cur_const_valid_q[h] == (const_group_q[h] != rd_group_q[Last][h]) &&
          next_const_valid_q[h] == (const_group_q[h] - rd_group_q[Last][h] == 2'd2) &&
          cur_filled_q[h] == (wr_group_q[h] != rd_group_q[Last][h]) &&
          next_filled_q[h] == (wr_group_q[h] - rd_group_q[Last][h] == 2'd2) &&
          free_below_q[h] == ((rd_open_q[Last][h] && rd_final_q[Last][h]) ?
                              rd_prev_q[Last][h] : '0) &&
          32'(wr_next_q[h]) <= 32'(size_q) &&
          (wr_next_q[h] == '0 || wr_group_q[h] != const_group_q[h]);
      for (int p = 0; p < Ports; p++) begin
        state_match &= (rd_open_q[p][h] || (rd_prev_q[p][h] == '0 && !rd_final_q[p][h])) &&
            32'(rd_prev_q[p][h]) <= 32'(size_q);
      end
      for (int p = 0; p < Last; p++) begin
        state_match &= ahead_q[p][h] == rd_group_q[p][h] - rd_group_q[Last][h] &&
            ahead_q[p][h] <= 2'd2 &&
            (ahead_q[p][h] != 2'd0 || !rd_final_q[Last][h] ||
             (rd_final_q[p][h] && rd_prev_q[p][h] >= rd_prev_q[Last][h]));
      end
      for (int e = 0; e < Entries; e++) begin
        own_entry  = written_q[h][e] && owner_q[h][e] == rd_group_q[Last][h];
        next_entry = written_q[h][e] && owner_q[h][e] == rd_group_q[Last][h] + 1'b1;
        state_match &= cur_written_q[h][e] == (own_entry || next_entry) &&
            next_written_q[h][e] == next_entry &&
            (!written_q[h][e] || own_entry || (next_entry && e < 32'(free_below_q[h]))) &&
            (!written_q[h][e] || e <= 32'(size_q));
        if (e <= 32'(size_q)) begin
          case (wr_group_q[h] - rd_group_q[Last][h])
            2'd0: state_match &= own_entry == (e < 32'(wr_next_q[h])) && !next_entry;
            2'd1: state_match &= (own_entry || next_entry) && next_entry == (e < 32'(wr_next_q[h]));
            default: state_match &= next_entry;
          endcase
        end
      end
    end
  end

  assert_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_match)
  else $error("vol_chbuf_props: halves differ from the reference");
`endif

  // Check that every read sees the entry of the port's own group, never one
  // written by the next group
  for (genvar p = 0; p < Ports; p++) begin : g_owner
    assert_entry_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !rd_fire[p] || (written_q[rd[p].half][rd[p].est] &&
                     owner_q[rd[p].half][rd[p].est] == rd_group_q[p][rd[p].half]))
    else $error("vol_chbuf_props: port %0d read an entry of another group", p);
  end

  // See a write of the next group while the current one is read, and a
  // port that reads the next group of a half before the last port is done
  cover_overlap :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  wr_fire && wr_group_q[wr_half] != rd_group_q[Last][wr_half]);
  cover_lead :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  rd_fire[0] && rd_group_q[0][rd[0].half] != rd_group_q[Last][rd[0].half]);

`ifndef VOL_FORMAL
  // Report how often the checks fired
  int unsigned reads_checked = 0;
  int unsigned overlaps = 0;
  int unsigned leads = 0;

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      reads_checked <= reads_checked + $countones(rd_fire);
    end
    if (rst_ni && wr_fire && wr_group_q[wr_half] != rd_group_q[Last][wr_half]) begin
      overlaps <= overlaps + 1;
    end
    if (rst_ni && rd_fire[0] && rd_group_q[0][rd[0].half] != rd_group_q[Last][rd[0].half]) begin
      leads <= leads + 1;
    end
  end

  final
    $display(
        "%m: %0d entry reads checked, %0d writes of a next group while the current one reads, %0d reads of a next group by the first port",
        reads_checked,
        overlaps,
        leads
    );
`endif

endmodule

bind vol_chbuf vol_chbuf_props #(
    .Entries(Entries),
    .Ports  (Ports)
) u_props (
    .cur_const_valid_q (cur_const_valid_q),
    .cur_filled_q      (cur_filled_q),
    .cur_written_q     (cur_written),
    .next_const_valid_q(next_const_valid_q),
    .next_filled_q     (next_filled_q),
    .next_written_q    (next_written),
    .free_below_q      (free_below_q),
    .ahead_q           (ahead_q),
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .wr_valid_i        (wr_valid_i),
    .wr_ready_o        (wr_ready_o),
    .wr_half           (wr_i.half),
    .wr_est            (wr_i.est),
    .wr_last           (wr_i.last),
    .const_valid_i     (const_valid_i),
    .const_half        (const_i.half),
    .rd_valid          (rd_valid),
    .rd_ready          (rd_ready),
    .rd                (rd)
);
