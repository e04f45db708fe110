// Factor buffer properties

module vol_chbuf_props
  import vol_pkg::*;
#(
    parameter int unsigned Entries = 48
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
    input logic re_valid_i,
    input logic re_ready_o,
    input logic rd_half,
    input logic [EstIdxW-1:0] rd_est,
    input logic rd_last_sym,
    input logic rd_last_group,
    input logic [1:0] cur_const_valid_q,
    input logic [1:0] cur_filled_q,
    input logic [1:0][Entries-1:0] cur_written_q,
    input logic [1:0] next_const_valid_q,
    input logic [1:0] next_filled_q,
    input logic [1:0][Entries-1:0] next_written_q,
    input logic [1:0][EstIdxW-1:0] free_below_q
);

  logic wr_fire;
  logic rd_fire;

  assign wr_fire = wr_valid_i && wr_ready_o;
  assign rd_fire = re_valid_i && re_ready_o;

  // Number the groups of each half as their writes end and as they are released
  logic [1:0][1:0] wr_group_q;
  logic [1:0][1:0] rd_group_q;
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
      if (rd_fire && rd_last_group) begin
        rd_group_q[rd_half] <= rd_group_q[rd_half] + 1'b1;
        for (int e = 0; e < Entries; e++) begin
          if (owner_q[rd_half][e] == rd_group_q[rd_half]) begin
            written_q[rd_half][e] <= 1'b0;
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

  // Follow the order of the prep and detect streams, with groups of one size in the proof
`ifdef VOL_FORMAL
  logic init_q = 1'b1;
  logic [1:0] size_q;
  logic [1:0][EstIdxW-1:0] wr_next_q;
  logic [1:0][EstIdxW-1:0] rd_prev_q;
  logic [1:0] rd_open_q;
  logic [1:0] rd_final_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    size_q <= size_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_next_q  <= '0;
      rd_prev_q  <= '0;
      rd_open_q  <= '0;
      rd_final_q <= '0;
    end else begin
      if (wr_fire) begin
        wr_next_q[wr_half] <= wr_last ? '0 : wr_est + 1'b1;
      end
      if (rd_fire) begin
        rd_prev_q[rd_half]  <= rd_last_group ? '0 : rd_est;
        rd_open_q[rd_half]  <= !rd_last_group;
        rd_final_q[rd_half] <= rd_last_sym && !rd_last_group;
      end
    end
  end

  assume_start_in_reset :
  assume property (@(posedge clk_i) !init_q || !rst_ni);
  assume_const_per_group :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !const_valid_i || (const_group_q[const_half] - rd_group_q[const_half]) < 2'd2);
  assume_write_order :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !wr_valid_i || (wr_est == wr_next_q[wr_half] &&
                   wr_last == (wr_est == EstIdxW'(size_q)) &&
                   wr_group_q[wr_half] != const_group_q[wr_half]));
  logic new_symbol;

  assign new_symbol = rd_prev_q[rd_half] == EstIdxW'(size_q) && rd_est == '0;

  assume_read_order :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !re_valid_i || (32'(rd_est) <= 32'(size_q) &&
                   (!rd_last_group || (rd_last_sym && rd_est == EstIdxW'(size_q))) &&
                   (rd_open_q[rd_half] ? ((new_symbol && !rd_final_q[rd_half]) ||
                   ((rd_est == rd_prev_q[rd_half] || rd_est == rd_prev_q[rd_half] + 1'b1) &&
                   rd_last_sym == rd_final_q[rd_half])) : rd_est == '0)));

  // Tie the halves to the reference, for the induction
  logic state_match;
  logic own_entry;
  logic next_entry;

  always_comb begin
    state_match = 1'b1;
    own_entry   = 1'b0;
    next_entry  = 1'b0;
    for (int h = 0; h < 2; h++) begin
      state_match &= (const_group_q[h] - rd_group_q[h]) <= 2'd2 &&
          (wr_group_q[h] - rd_group_q[h]) <= (const_group_q[h] - rd_group_q[h]) &&
          cur_const_valid_q[h] == (const_group_q[h] != rd_group_q[h]) &&
          next_const_valid_q[h] == (const_group_q[h] - rd_group_q[h] == 2'd2) &&
          cur_filled_q[h] == (wr_group_q[h] != rd_group_q[h]) &&
          next_filled_q[h] == (wr_group_q[h] - rd_group_q[h] == 2'd2) &&
          free_below_q[h] == ((rd_open_q[h] && rd_final_q[h]) ? rd_prev_q[h] : '0) &&
          (rd_open_q[h] || (rd_prev_q[h] == '0 && !rd_final_q[h])) &&
          32'(rd_prev_q[h]) <= 32'(size_q) && 32'(wr_next_q[h]) <= 32'(size_q) &&
          (wr_next_q[h] == '0 || wr_group_q[h] != const_group_q[h]);
      for (int e = 0; e < Entries; e++) begin
        own_entry  = written_q[h][e] && owner_q[h][e] == rd_group_q[h];
        next_entry = written_q[h][e] && owner_q[h][e] == rd_group_q[h] + 1'b1;
        state_match &= cur_written_q[h][e] == (own_entry || next_entry) &&
            next_written_q[h][e] == next_entry &&
            (!written_q[h][e] || own_entry || (next_entry && e < 32'(free_below_q[h]))) &&
            (!written_q[h][e] || e <= 32'(size_q));
        if (e <= 32'(size_q)) begin
          case (wr_group_q[h] - rd_group_q[h])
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

  // Check that a read sees the entry of its own group, never one written by the next group
  assert_entry_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !rd_fire || (written_q[rd_half][rd_est] &&
                   owner_q[rd_half][rd_est] == rd_group_q[rd_half]))
  else $error("vol_chbuf_props: entry read after the next group overwrote it");

  // See a write of the next group while the own_entry one still reads its half
  cover_overlap :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  wr_fire && wr_group_q[wr_half] != rd_group_q[wr_half]);

`ifndef VOL_FORMAL
  // Report how often the checks fired
  int unsigned reads_checked = 0;
  int unsigned overlaps = 0;

  always_ff @(posedge clk_i) begin
    if (rst_ni && rd_fire) begin
      reads_checked <= reads_checked + 1;
    end
    if (rst_ni && wr_fire && wr_group_q[wr_half] != rd_group_q[wr_half]) begin
      overlaps <= overlaps + 1;
    end
  end

  final
    $display(
        "%m: %0d entry reads checked, %0d writes of a next group while the current one reads",
        reads_checked,
        overlaps
    );
`endif

endmodule

bind vol_chbuf vol_chbuf_props #(
    .Entries(Entries)
) u_props (
    .cur_const_valid_q (cur_const_valid_q),
    .cur_filled_q      (cur_filled_q),
    .cur_written_q     (cur_written_q),
    .next_const_valid_q(next_const_valid_q),
    .next_filled_q     (next_filled_q),
    .next_written_q    (next_written_q),
    .free_below_q      (free_below_q),
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .wr_valid_i        (wr_valid_i),
    .wr_ready_o        (wr_ready_o),
    .wr_half           (wr_i.half),
    .wr_est            (wr_i.est),
    .wr_last           (wr_i.last),
    .const_valid_i     (const_valid_i),
    .const_half        (const_i.half),
    .re_valid_i        (re_valid_i),
    .re_ready_o        (re_ready_o),
    .rd_half           (re_i.tok.half),
    .rd_est            (re_i.tok.est),
    .rd_last_sym       (re_i.tok.last_sym),
    .rd_last_group     (re_i.tok.last_group)
);
