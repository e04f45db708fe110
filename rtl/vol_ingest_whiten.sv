// Whitening matrix per group

module vol_ingest_whiten
  import vol_pkg::*;
#(
    // The datapath does not depend on the configuration
    // verilator lint_off UNUSEDPARAM
    parameter vol_cfg_t Cfg = VolCfgDefault
    // verilator lint_on UNUSEDPARAM
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 start_valid_i,
    output logic                                                 start_ready_o,
    input  logic        [ MaxAnt-1:0][CovDiagW-1:0]              cov_diag_i,
    input  logic        [        5:0][         1:0][SampleW-1:0] cov_off_i,
    input  logic        [   ExpW-1:0]                            exp_ch_i,
    input  logic        [   ExpW-1:0]                            exp_cov_i,
    input  logic        [        2:0]                            nr_i,
    input  logic        [N0MantW-1:0]                            n0_m_i,
    input  logic signed [ N0ExpW-1:0]                            n0_e_i,
    input  logic                                                 clamp_i,
    input  logic        [ DeltaW-1:0]                            delta_i,
    output logic                                                 done_valid_o,
    input  logic                                                 done_ready_i,
    output vol_whiten_t                                          w_o,
    output logic                                                 floored_o
);

  localparam int unsigned Lanes = 4;
  localparam int unsigned RhoW = 18;  // S4.14 normalized covariance
  localparam int unsigned LoadW = RhoW + 2;  // loaded entry, conjugate of a saturated rho included
  localparam int unsigned FacW = 26;  // S12.14 factor entry
  localparam int unsigned InvW = WhitenCoefW;  // S16.14 inverse factor entry
  localparam int unsigned AccW = 46;  // factor and inverse sums before scaling
  localparam int unsigned OpW = 33;  // scaled operand, clamped where the result saturates anyway
  localparam int unsigned MulYW = 18;  // unsigned factor with a zero sign bit
  localparam int unsigned ScaleProdW = OpW + MulYW;
  localparam int unsigned RoundW = ScaleProdW + 4;
  localparam int unsigned TermW = FacW + InvW - WhitenFrac + 1;
  localparam int unsigned ShiftW = 7;
  localparam int unsigned CountW = 6;
  localparam int signed ShiftMin = -4;
  localparam int signed ShiftMax = 52;
  localparam int unsigned FrontLast = 24;
  localparam int unsigned FinalLast = 6;
  localparam int unsigned One = 16384;

  typedef enum logic [2:0] {
    PhIdle,
    PhFront,
    PhColumn,
    PhFinal,
    PhDone
  } phase_e;

  typedef enum logic [2:0] {
    DstNone,
    DstRm,
    DstCd,
    DstRcp,
    DstRho,
    DstFac,
    DstInv,
    DstW
  } dst_e;

  // Destination of a scaled value: rho item, factor or inverse entry (row, col) or W entry
  typedef struct packed {
    dst_e kind;
    logic [3:0] item;
    logic [1:0] row;
    logic [1:0] col;
  } dst_t;

  typedef logic signed [1:0][OpW-1:0] op_t;

  // Index of R(r,s), r < s, in the record
  function automatic int unsigned off_index(int unsigned r, int unsigned s);
    return (r * (7 - r)) / 2 + s - r - 1;
  endfunction

  function automatic logic signed [OpW-1:0] clamp_op(logic signed [AccW-1:0] value);
    if (value > AccW'(signed'(64'((64'd1 << (OpW - 1)) - 1)))) begin
      return {1'b0, {(OpW - 1) {1'b1}}};
    end else if (value < -AccW'(signed'(64'(64'd1 << (OpW - 1))))) begin
      return {1'b1, {(OpW - 1) {1'b0}}};
    end
    return OpW'(value);
  endfunction

  function automatic logic signed [RoundW-1:0] round_shift(logic signed [ScaleProdW-1:0] value,
                                                           logic signed [ShiftW-1:0] shift);
    logic signed [RoundW-1:0] wide;
    wide = RoundW'(value);
    if (shift <= 0) begin
      return wide <<< (-shift);
    end
    return (wide + (RoundW'(1) <<< (shift - 1))) >>> shift;
  endfunction

  function automatic logic signed [RoundW-1:0] sat_to(logic signed [RoundW-1:0] value,
                                                      int unsigned width);
    logic signed [RoundW-1:0] limit;
    limit = (RoundW'(1) <<< (width - 1)) - 1;
    if (value > limit) begin
      return limit;
    end else if (value < -limit - 1) begin
      return -limit - 1;
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  phase_e phase_q;
  logic [CountW-1:0] cyc_q;
  logic [1:0] col_q;
  logic [CountW-1:0] pivot_cyc;
  logic col_last;

  logic [MaxAnt-1:0][CovDiagW-1:0] diag_q;
  logic [5:0][1:0][SampleW-1:0] off_q;
  logic [2:0] nr_q;
  logic [N0MantW-1:0] m_q;
  logic clamp_q;
  logic [DeltaW:0] one_delta_q;
  logic [RhoW-1:0] floor_q;
  logic signed [ShiftW-1:0] rho_shift_q;
  logic [15:0] rcp_q;

  // Cycle of the pivot within a column, after the last term is summed
  assign pivot_cyc = (col_q == 2'd0) ? CountW'(1) : CountW'(col_q) + CountW'(4);
  assign col_last = (32'(col_q) + 1 >= 32'(nr_q)) || (col_q == 2'd3);

  assign start_ready_o = (phase_q == PhIdle);
  assign done_valid_o = (phase_q == PhDone);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PhIdle;
      cyc_q   <= '0;
      col_q   <= '0;
    end else begin
      unique case (phase_q)
        PhIdle: begin
          if (start_valid_i) begin
            phase_q <= PhFront;
            cyc_q   <= '0;
          end
        end
        PhFront: begin
          cyc_q <= cyc_q + 1'b1;
          if (cyc_q == CountW'(FrontLast)) begin
            phase_q <= PhColumn;
            cyc_q   <= '0;
            col_q   <= '0;
          end
        end
        PhColumn: begin
          cyc_q <= cyc_q + 1'b1;
          if (cyc_q == pivot_cyc + CountW'(10)) begin
            cyc_q <= '0;
            col_q <= col_q + 1'b1;
            if (col_last) begin
              phase_q <= PhFinal;
            end
          end
        end
        PhFinal: begin
          cyc_q <= cyc_q + 1'b1;
          if (cyc_q == CountW'(FinalLast)) begin
            phase_q <= PhDone;
          end
        end
        PhDone: begin
          if (done_ready_i) begin
            phase_q <= PhIdle;
          end
        end
        default: phase_q <= PhIdle;
      endcase
    end
  end

  // Capture the group inputs
  always_ff @(posedge clk_i) begin
    if (start_valid_i && start_ready_o) begin
      int signed shift;
      diag_q <= cov_diag_i;
      off_q <= cov_off_i;
      nr_q <= nr_i;
      m_q <= n0_m_i;
      clamp_q <= clamp_i;
      one_delta_q <= {1'b1, delta_i};
      floor_q <= RhoW'((32'(delta_i) + 2) >> 2);
      shift = 2 + 2 * int'(exp_ch_i) + 2 * int'(n0_e_i) - int'(exp_cov_i);
      if (shift < ShiftMin) begin
        shift = ShiftMin;
      end else if (shift > ShiftMax) begin
        shift = ShiftMax;
      end
      rho_shift_q <= ShiftW'(shift);
      unique case (nr_i)
        3'd2: rcp_q <= 16'd32768;
        3'd3: rcp_q <= 16'd21845;
        default: rcp_q <= 16'd16384;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Inverse square roots
  // ---------------------------------------------------------------------------

  logic isq_valid;
  logic [GW-1:0] isq_x;
  logic [3:0] isq_frac;
  logic isq_valid_out;
  logic [IsqW-1:0] isq_y;
  logic signed [IsqExpW-1:0] isq_k;
  logic [RhoW+1:0] pivot_q;
  // verilator lint_off UNUSEDSIGNAL
  logic isq_tag;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    isq_valid = 1'b0;
    isq_x = '0;
    isq_frac = 4'd14;
    if (phase_q == PhFront && cyc_q == CountW'(0)) begin
      isq_valid = 1'b1;
      isq_x = GW'(m_q);
    end else if (phase_q == PhFront && cyc_q == CountW'(1)) begin
      // Present 65536 + delta as U3.14, because the fraction input stops at 15. The
      // truncated bits are those that the normalization drops anyway.
      isq_valid = 1'b1;
      isq_x = GW'(one_delta_q >> 2);
    end else if (phase_q == PhColumn && cyc_q == pivot_cyc + CountW'(1)) begin
      isq_valid = 1'b1;
      isq_x = GW'(pivot_q);
    end
  end

  vol_isq #(
      .Cfg(Cfg)
  ) u_isq (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(isq_valid),
      .x_i    (isq_x),
      .frac_i (isq_frac),
      .tag_i  (1'b0),
      .valid_o(isq_valid_out),
      .y_o    (isq_y),
      .k_o    (isq_k),
      .tag_o  (isq_tag)
  );

  // ---------------------------------------------------------------------------
  // State of the factorization
  // ---------------------------------------------------------------------------

  logic [IsqW-1:0] rm_q;
  logic [IsqW-1:0] cd_q;
  logic signed [RoundW-1:0] rcp_prod_q;
  logic [RhoW+2:0] rho_sum_q;
  logic signed [RoundW-1:0] shortfall_q;
  logic [MaxAnt-1:0][RhoW-1:0] rho_diag_q;
  logic [MaxAnt-1:0][RhoW+1:0] load_diag_q;
  logic signed [1:0][LoadW-1:0] load_low_q[MaxAnt][MaxAnt];
  logic signed [1:0][FacW-1:0] fac_q[MaxAnt][MaxAnt];
  logic signed [1:0][InvW-1:0] inv_q[MaxAnt][MaxAnt];
  logic signed [Lanes-1:0][1:0][AccW-1:0] acc_q;
  vol_whiten_t w_q;
  logic floored_q;

  assign w_o = w_q;
  assign floored_o = floored_q;

  // ---------------------------------------------------------------------------
  // Term lanes: acc(t) -= rnd(p * q or p * conj(q), 14)
  // ---------------------------------------------------------------------------

  logic [Lanes-1:0] term_done;
  logic signed [Lanes-1:0][1:0][TermW-1:0] term_sum;

  vol_ingest_whiten_term #(
      .Lanes (Lanes),
      .CountW(CountW),
      .FacW  (FacW),
      .InvW  (InvW)
  ) u_term (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .column_i(phase_q == PhColumn),
      .cyc_i   (cyc_q),
      .col_i   (col_q),
      .fac_i   (fac_q),
      .inv_i   (inv_q),
      .valid_o (term_done),
      .sum_o   (term_sum)
  );

  // ---------------------------------------------------------------------------
  // Scale lanes: sat(rnd(x * y, shift), width) per part
  // ---------------------------------------------------------------------------

  logic [Lanes-1:0] scale_issue;
  op_t [Lanes-1:0] scale_x;
  logic [Lanes-1:0][IsqW-1:0] scale_y;
  logic signed [Lanes-1:0][ShiftW-1:0] scale_shift;
  dst_t [Lanes-1:0] scale_dst;

  always_comb begin
    scale_issue = '0;
    scale_x = '0;
    scale_y = '0;
    scale_shift = '0;
    scale_dst = '0;
    unique case (phase_q)
      PhFront: begin
        // Reciprocal of m and the gain sqrt(1 + delta)
        if (cyc_q == CountW'(5)) begin
          scale_issue[0] = 1'b1;
          scale_x[0][0] = OpW'(isq_y);
          scale_y[0] = isq_y;
          scale_shift[0] = ShiftW'(16);
          scale_dst[0].kind = DstRm;
        end
        if (cyc_q == CountW'(6)) begin
          scale_issue[0] = 1'b1;
          scale_x[0][0] = OpW'(one_delta_q);
          scale_y[0] = isq_y;
          scale_shift[0] = ShiftW'(16) + ShiftW'(isq_k);
          scale_dst[0].kind = DstCd;
        end

        // Normalized covariance, diagonal first
        if (cyc_q >= CountW'(10) && cyc_q <= CountW'(12)) begin
          for (int t = 0; t < Lanes; t++) begin
            int unsigned item;
            item = 4 * (int'(cyc_q) - 10) + t;
            if (item < 10) begin
              scale_issue[t] = 1'b1;
              scale_y[t] = rm_q;
              scale_shift[t] = rho_shift_q;
              scale_dst[t].kind = DstRho;
              scale_dst[t].item = 4'(item);
              if (item < MaxAnt) begin
                if (item < 32'(nr_q)) begin
                  scale_x[t][0] = OpW'(diag_q[item]);
                end
              end else begin
                for (int r = 0; r < MaxAnt; r++) begin
                  for (int s = r + 1; s < MaxAnt; s++) begin
                    if (off_index(r, s) == item - MaxAnt && s < int'(nr_q)) begin
                      scale_x[t][0] = OpW'($signed(off_q[off_index(r, s)][0]));
                      scale_x[t][1] = OpW'($signed(off_q[off_index(r, s)][1]));
                    end
                  end
                end
              end
            end
          end
        end

        // Mean of the normalized diagonal
        if (cyc_q == CountW'(18)) begin
          scale_issue[0] = 1'b1;
          scale_x[0][0] = OpW'(rho_sum_q);
          scale_y[0] = IsqW'(rcp_q);
          scale_shift[0] = ShiftW'(16);
          scale_dst[0].kind = DstRcp;
        end
      end

      // Factor column and inverse row from the pivot's inverse square root
      PhColumn: begin
        if (cyc_q == pivot_cyc + CountW'(6)) begin
          for (int t = 0; t < Lanes; t++) begin
            if (t != int'(col_q)) begin
              scale_issue[t] = 1'b1;
              scale_x[t][0] = clamp_op(acc_q[t][0]);
              scale_x[t][1] = clamp_op(acc_q[t][1]);
              scale_y[t] = isq_y;
              scale_shift[t] = ShiftW'(16) + ShiftW'(isq_k);
              scale_dst[t].kind = (t > int'(col_q)) ? DstFac : DstInv;
              scale_dst[t].row = (t > int'(col_q)) ? 2'(t) : col_q;
              scale_dst[t].col = (t > int'(col_q)) ? col_q : 2'(t);
            end
          end
        end
      end

      // Whitening matrix, rows at or above NR cleared
      PhFinal: begin
        if (cyc_q <= CountW'(2)) begin
          for (int t = 0; t < Lanes; t++) begin
            int unsigned item;
            item = 4 * int'(cyc_q) + t;
            if (item < WhitenEntries) begin
              scale_issue[t] = 1'b1;
              scale_y[t] = cd_q;
              scale_shift[t] = ShiftW'(16);
              scale_dst[t].kind = DstW;
              scale_dst[t].item = 4'(item);
              for (int r = 0; r < MaxAnt; r++) begin
                for (int s = 0; s <= r; s++) begin
                  if (item == (r * (r + 1)) / 2 + s && r < int'(nr_q)) begin
                    scale_x[t][0] = OpW'($signed(inv_q[r][s][0]));
                    scale_x[t][1] = OpW'($signed(inv_q[r][s][1]));
                  end
                end
              end
            end
          end
        end
      end
      default: ;
    endcase
  end

  logic [Lanes-1:0] scale_done;
  dst_t [Lanes-1:0] scale_done_dst;
  logic signed [Lanes-1:0][1:0][RoundW-1:0] scale_value;

  vol_ingest_whiten_scale #(
      .Lanes (Lanes),
      .OpW   (OpW),
      .ShiftW(ShiftW),
      .dst_t (dst_t)
  ) u_scale (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .issue_i(scale_issue),
      .x_i    (scale_x),
      .y_i    (scale_y),
      .shift_i(scale_shift),
      .dst_i  (scale_dst),
      .valid_o(scale_done),
      .dst_o  (scale_done_dst),
      .value_o(scale_value)
  );

  // ---------------------------------------------------------------------------
  // Write back, sum and load
  // ---------------------------------------------------------------------------

  logic fresh_start;

  assign fresh_start = start_valid_i && start_ready_o;

  always_ff @(posedge clk_i) begin
    // Store the scaled values
    for (int t = 0; t < Lanes; t++) begin
      dst_t dst;
      logic signed [RoundW-1:0] value_i;
      logic signed [RoundW-1:0] value_q;
      dst = scale_done_dst[t];
      value_i = scale_value[t][0];
      value_q = scale_value[t][1];
      if (scale_done[t]) begin
        unique case (dst.kind)
          DstRm:   rm_q <= IsqW'(value_i);
          DstCd:   cd_q <= IsqW'(value_i);
          DstRcp:  rcp_prod_q <= value_i;
          DstRho: begin
            if (32'(dst.item) < MaxAnt) begin
              rho_diag_q[dst.item[1:0]] <= RhoW'(sat_to(value_i, RhoW));
            end else begin
              for (int r = 0; r < MaxAnt; r++) begin
                for (int s = r + 1; s < MaxAnt; s++) begin
                  if (off_index(r, s) == 32'(dst.item) - MaxAnt) begin
                    load_low_q[s][r][0] <= LoadW'(sat_to(value_i, RhoW));
                    load_low_q[s][r][1] <= -LoadW'(sat_to(value_q, RhoW));
                  end
                end
              end
            end
          end
          DstFac: begin
            fac_q[dst.row][dst.col][0] <= FacW'(sat_to(value_i, FacW));
            fac_q[dst.row][dst.col][1] <= FacW'(sat_to(value_q, FacW));
          end
          DstInv: begin
            inv_q[dst.row][dst.col][0] <= InvW'(sat_to(value_i, InvW));
            inv_q[dst.row][dst.col][1] <= InvW'(sat_to(value_q, InvW));
          end
          DstW: begin
            w_q[dst.item][0] <= WhitenCoefW'(sat_to(value_i, WhitenCoefW));
            w_q[dst.item][1] <= WhitenCoefW'(sat_to(value_q, WhitenCoefW));
          end
          default: ;
        endcase
      end
    end

    // Sum the active diagonal and find the shortfall of its mean
    if (phase_q == PhFront && cyc_q == CountW'(17)) begin
      logic [RhoW+2:0] sum;
      sum = '0;
      for (int r = 0; r < MaxAnt; r++) begin
        if (r < int'(nr_q)) begin
          sum = sum + (RhoW + 3)'(rho_diag_q[r]);
        end
      end
      rho_sum_q <= sum;
    end
    if (phase_q == PhFront && cyc_q == CountW'(23)) begin
      shortfall_q <= RoundW'(One) - rcp_prod_q;
    end

    // Raise the diagonal of a clamped group and load it
    if (phase_q == PhFront && cyc_q == CountW'(24)) begin
      for (int r = 0; r < MaxAnt; r++) begin
        logic signed [RoundW-1:0] raised;
        raised = RoundW'(rho_diag_q[r]);
        if (clamp_q && r < int'(nr_q) && shortfall_q > 0) begin
          raised = sat_to(raised + shortfall_q, RhoW);
        end
        load_diag_q[r] <= (RhoW + 2)'(raised) + (RhoW + 2)'(floor_q);
      end
    end

    // Take the pivot's inverse square root and the inverse diagonal
    if (phase_q == PhColumn && cyc_q == pivot_cyc + CountW'(6)) begin
      logic signed [ShiftW-1:0] shift;
      shift = ShiftW'(2) + ShiftW'(isq_k);
      inv_q[col_q][col_q][0] <= InvW'(round_shift(ScaleProdW'(isq_y), shift));
      inv_q[col_q][col_q][1] <= '0;
    end

    // Load the sums of the column and subtract every term
    for (int t = 0; t < Lanes; t++) begin
      if (phase_q == PhColumn && cyc_q == CountW'(0)) begin
        if (t == int'(col_q)) begin
          acc_q[t][0] <= AccW'(load_diag_q[t]);
          acc_q[t][1] <= '0;
        end else if (t > int'(col_q)) begin
          // Read only the entries below the diagonal, the only ones written
          for (int col = 0; col < t; col++) begin
            if (col == int'(col_q)) begin
              acc_q[t][0] <= AccW'($signed(load_low_q[t][col][0]));
              acc_q[t][1] <= AccW'($signed(load_low_q[t][col][1]));
            end
          end
        end else begin
          acc_q[t] <= '0;
        end
      end else if (term_done[t]) begin
        acc_q[t][0] <= acc_q[t][0] - AccW'($signed(term_sum[t][0]));
        acc_q[t][1] <= acc_q[t][1] - AccW'($signed(term_sum[t][1]));
      end
    end

    // Clear the unused rows of a new group
    if (fresh_start) begin
      w_q <= '0;
    end
  end

  // Floor the pivot at the loading and flag the group
  logic pivot_low;

  assign pivot_low = $signed(acc_q[col_q][0]) < $signed(AccW'(floor_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floored_q <= 1'b0;
    end else if (fresh_start) begin
      floored_q <= 1'b0;
    end else if (phase_q == PhColumn && cyc_q == pivot_cyc) begin
      if (pivot_low) begin
        floored_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (phase_q == PhColumn && cyc_q == pivot_cyc) begin
      pivot_q <= pivot_low ? (RhoW + 2)'(floor_q) : (RhoW + 2)'(acc_q[col_q][0]);
    end
  end

`ifndef SYNTHESIS
  // Take the inverse square roots at their fixed cycles
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    phase_q == PhColumn && cyc_q == pivot_cyc + CountW'(6) |-> isq_valid_out)
  else $error("vol_ingest_whiten: pivot inverse square root not ready");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    phase_q == PhFront && (cyc_q == CountW'(5) || cyc_q == CountW'(6)) |-> isq_valid_out)
  else $error("vol_ingest_whiten: noise inverse square root not ready");

  // Keep every pivot positive and within the loaded diagonal
  assert property (@(posedge clk_i) disable iff (!rst_ni) isq_valid |-> isq_x != '0)
  else $error("vol_ingest_whiten: inverse square root of zero");

  // Hold the result until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && !done_ready_i |=> done_valid_o && $stable(
      w_o
  ) && $stable(
      floored_o
  ))
  else $error("vol_ingest_whiten: result changed while waiting");
`endif

endmodule
