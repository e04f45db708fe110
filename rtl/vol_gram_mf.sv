// Matched filter per RE

module vol_gram_mf
  import vol_pkg::*;
#(
    // The multiplier count is set by the RE slot, not by the configuration
    // verilator lint_off UNUSEDPARAM
    parameter vol_cfg_t Cfg = VolCfgDefault
    // verilator lint_on UNUSEDPARAM
) (
    input logic clk_i,
    input logic rst_ni,
    input logic re_valid_i,
    output logic re_ready_o,
    input vol_re_t re_i,
    output logic re_valid_o,
    input logic re_ready_i,
    output vol_re_mf_t re_o,
    output logic chb_rd_valid_o,
    input logic chb_rd_ready_i,
    output vol_chb_rd_t chb_rd_o,
    input logic chb_rsp_valid_i,
    input vol_chb_hs_t chb_rsp_i
);

  localparam int unsigned Slots = 4;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned LowW = 11;
  localparam int unsigned PartLowW = LowW + 1 + WhitenW;
  localparam int unsigned HighW = HsW - LowW;
  localparam int unsigned PartHighW = HighW + WhitenW;
  localparam int unsigned MfProdW = HsW + WhitenW;
  localparam int unsigned AntSumW = MfProdW + 1;
  localparam int unsigned SumW = MfProdW + 3;
  localparam int unsigned ShiftedW = SumW + 7;

  typedef logic [MaxLayers-1:0][1:0][BW-1:0] b_arr_t;

  function automatic logic [BW-1:0] mf_round(logic signed [SumW-1:0] value,
                                             logic signed [N0ExpW-1:0] exponent);
    logic signed [N0ExpW:0] shift;
    logic signed [ShiftedW-1:0] wide;
    logic signed [ShiftedW-1:0] limit;
    shift = $signed({exponent[N0ExpW-1], exponent});
    wide  = ShiftedW'(value);
    if (shift > 0) begin
      wide = (wide + (ShiftedW'(1) <<< (shift - 1))) >>> shift;
    end else begin
      wide = wide <<< (-shift);
    end
    limit = ShiftedW'((64'd1 << (BW - 1)) - 1);
    if (wide > limit) begin
      return {1'b0, {(BW - 1) {1'b1}}};
    end else if (wide < -limit - 1) begin
      return {1'b1, {(BW - 1) {1'b0}}};
    end
    return BW'(wide);
  endfunction

  // ---------------------------------------------------------------------------
  // RE slots
  // ---------------------------------------------------------------------------

  vol_re_t [Slots-1:0] slot_q;
  vol_chb_hs_t [Slots-1:0] hs_q;
  b_arr_t [Slots-1:0] b_q;
  logic [Slots-1:0] full_q;
  logic [Slots-1:0] landed_q;
  logic [Slots-1:0] issued_q;
  logic [Slots-1:0] done_q;
  logic [SlotW-1:0] wr_q;
  logic [SlotW-1:0] rd_q;
  logic [SlotW-1:0] cp_q;
  logic re_fire;
  logic out_fire;

  // Take an RE only with its channel read
  assign chb_rd_valid_o = re_valid_i && !full_q[wr_q];
  assign re_ready_o = !full_q[wr_q] && chb_rd_ready_i;
  assign re_fire = re_valid_i && re_ready_o;
  assign re_valid_o = done_q[rd_q];
  assign out_fire = re_valid_o && re_ready_i;

  always_comb begin
    chb_rd_o.half = re_i.tok.half;
    chb_rd_o.est = re_i.tok.est;
    chb_rd_o.last_sym = re_i.tok.last_sym;
    chb_rd_o.last_group = re_i.tok.last_group;
  end

  always_ff @(posedge clk_i) begin
    if (re_fire) begin
      slot_q[wr_q] <= re_i;
    end
  end

  // Follow each read to its response
  logic [ChbReadLatency-1:0] pend_valid_q;
  logic [ChbReadLatency-1:0][SlotW-1:0] pend_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= '0;
    end else begin
      pend_valid_q <= {pend_valid_q[ChbReadLatency-2:0], re_fire};
    end
  end

  always_ff @(posedge clk_i) begin
    pend_slot_q <= {pend_slot_q[ChbReadLatency-2:0], wr_q};
    if (chb_rsp_valid_i) begin
      hs_q[pend_slot_q[ChbReadLatency-1]] <= chb_rsp_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Layer engine, one layer per cycle
  // ---------------------------------------------------------------------------

  logic eng_busy_q;
  logic [LayerW-1:0] eng_layer_q;
  logic start;
  logic issue;
  logic [LayerW-1:0] layer;
  logic [LayerW-1:0] last_layer;
  // The flags of the RE go out from its slot
  // verilator lint_off UNUSEDSIGNAL
  vol_re_t cur;
  // verilator lint_on UNUSEDSIGNAL
  vol_chb_hs_t cur_hs;

  assign start = !eng_busy_q && full_q[cp_q] && landed_q[cp_q] && !issued_q[cp_q];
  assign issue = eng_busy_q || start;
  assign layer = eng_busy_q ? eng_layer_q : '0;
  assign cur = slot_q[cp_q];
  assign cur_hs = hs_q[cp_q];

  // Run only the layers of the job
  assign last_layer = LayerW'(cur.tok.job.nt - 3'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eng_busy_q <= 1'b0;
      eng_layer_q <= '0;
      cp_q <= '0;
    end else if (issue) begin
      eng_busy_q  <= (layer != last_layer);
      eng_layer_q <= layer + 1'b1;
      if (layer == last_layer) begin
        cp_q <= cp_q + 1'b1;
      end
    end
  end

  // Multiply conj(Hs) by y. Hs is split at bit 11, so no multiplier is wider
  // than 12 x 24 at the slow corner.
  logic mul_valid_q;
  logic [SlotW-1:0] mul_slot_q;
  logic [LayerW-1:0] mul_layer_q;
  logic signed [N0ExpW-1:0] mul_exp_q;
  logic signed [MaxAnt-1:0][3:0][PartLowW-1:0] mul_low_q;
  logic signed [MaxAnt-1:0][3:0][PartHighW-1:0] mul_high_q;
  logic [MaxAnt-1:0][1:0][HsW-1:0] mul_hs;
  logic [MaxAnt-1:0][1:0][WhitenW-1:0] mul_y;
  logic signed [MaxAnt-1:0][3:0][PartLowW-1:0] mul_low;
  logic signed [MaxAnt-1:0][3:0][PartHighW-1:0] mul_high;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q <= 1'b0;
    end else begin
      mul_valid_q <= issue;
    end
  end

  // Clear the Hs of antennas and layers outside the job
  always_comb begin
    for (int r = 0; r < MaxAnt; r++) begin
      logic active;
      active = (r < int'(cur.tok.job.nr)) && (int'(layer) < int'(cur.tok.job.nt));
      mul_hs[r] = active ? cur_hs.hs[r][layer] : '0;
      mul_y[r] = cur.y[r];
    end
  end

  // The products load in every cycle and count only beside their valid bit,
  // which keeps the engine state off their enables
  always_ff @(posedge clk_i) begin
    if (issue) begin
      mul_slot_q  <= cp_q;
      mul_layer_q <= layer;
      mul_exp_q   <= cur_hs.n0_e;
    end
    mul_low_q  <= mul_low;
    mul_high_q <= mul_high;
  end

  // Sum per antenna
  logic ant_valid_q;
  logic [SlotW-1:0] ant_slot_q;
  logic [LayerW-1:0] ant_layer_q;
  logic signed [N0ExpW-1:0] ant_exp_q;
  logic signed [MaxAnt-1:0][AntSumW-1:0] ant_re_q;
  logic signed [MaxAnt-1:0][AntSumW-1:0] ant_im_q;
  logic signed [MaxAnt-1:0][AntSumW-1:0] ant_re;
  logic signed [MaxAnt-1:0][AntSumW-1:0] ant_im;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ant_valid_q <= 1'b0;
    end else begin
      ant_valid_q <= mul_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mul_valid_q) begin
      ant_slot_q  <= mul_slot_q;
      ant_layer_q <= mul_layer_q;
      ant_exp_q   <= mul_exp_q;
      ant_re_q    <= ant_re;
      ant_im_q    <= ant_im;
    end
  end

  // Sum over the antennas
  logic sum_valid_q;
  logic [SlotW-1:0] sum_slot_q;
  logic [LayerW-1:0] sum_layer_q;
  logic signed [N0ExpW-1:0] sum_exp_q;
  logic signed [SumW-1:0] sum_re_q;
  logic signed [SumW-1:0] sum_im_q;
  logic signed [SumW-1:0] sum_re;
  logic signed [SumW-1:0] sum_im;

  // Form the products, the antenna terms and their sum for the three stages
  vol_split_product #(
      .WholeW   (WhitenW),
      .SplitW   (HsW),
      .LowW     (LowW),
      .ConjSplit(1'b1)
  ) u_product (
      .whole_i  (mul_y),
      .split_i  (mul_hs),
      .low_o    (mul_low),
      .high_o   (mul_high),
      .low_i    (mul_low_q),
      .high_i   (mul_high_q),
      .term_re_o(ant_re),
      .term_im_o(ant_im),
      .term_re_i(ant_re_q),
      .term_im_i(ant_im_q),
      .sum_re_o (sum_re),
      .sum_im_o (sum_im)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= ant_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ant_valid_q) begin
      sum_slot_q <= ant_slot_q;
      sum_layer_q <= ant_layer_q;
      sum_exp_q <= ant_exp_q;
      sum_re_q <= sum_re;
      sum_im_q <= sum_im;
    end
  end

  // Scale by 4^-e and store, clearing the layers a job does not use
  always_ff @(posedge clk_i) begin
    if (re_fire) begin
      b_q[wr_q] <= '0;
    end
    if (sum_valid_q) begin
      b_q[sum_slot_q][sum_layer_q][0] <= mf_round(sum_re_q, sum_exp_q);
      b_q[sum_slot_q][sum_layer_q][1] <= mf_round(sum_im_q, sum_exp_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Slot flags
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q <= '0;
      landed_q <= '0;
      issued_q <= '0;
      done_q <= '0;
      wr_q <= '0;
      rd_q <= '0;
    end else begin
      if (re_fire) begin
        full_q[wr_q] <= 1'b1;
        landed_q[wr_q] <= 1'b0;
        issued_q[wr_q] <= 1'b0;
        wr_q <= wr_q + 1'b1;
      end
      if (chb_rsp_valid_i) begin
        landed_q[pend_slot_q[ChbReadLatency-1]] <= 1'b1;
      end
      if (start) begin
        issued_q[cp_q] <= 1'b1;
      end
      if (sum_valid_q && sum_layer_q == LayerW'(slot_q[sum_slot_q].tok.job.nt - 3'd1)) begin
        done_q[sum_slot_q] <= 1'b1;
      end
      if (out_fire) begin
        full_q[rd_q] <= 1'b0;
        done_q[rd_q] <= 1'b0;
        rd_q <= rd_q + 1'b1;
      end
    end
  end

  // Attach the filter output
  always_comb begin
    re_o.re.tok = slot_q[rd_q].tok;
    re_o.re.clip = slot_q[rd_q].clip;
    re_o.re.poisoned = slot_q[rd_q].poisoned;
    re_o.b = b_q[rd_q];
  end

`ifndef SYNTHESIS
  // Hold the output until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_valid_o && !re_ready_i |=> re_valid_o && $stable(
      re_o
  ))
  else $error("vol_gram_mf: output dropped");

  // Fill only an empty slot and finish only a full one
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_fire |-> !full_q[wr_q])
  else $error("vol_gram_mf: slot overwritten");
  assert property (@(posedge clk_i) disable iff (!rst_ni) sum_valid_q |-> full_q[sum_slot_q])
  else $error("vol_gram_mf: result for an empty slot");

  // Get every channel response at the read latency, into a slot waiting for it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chb_rsp_valid_i == pend_valid_q[ChbReadLatency-1])
  else $error("vol_gram_mf: channel response out of step with its read");
  assert property (@(posedge clk_i) disable iff (!rst_ni) chb_rsp_valid_i |->
                   full_q[pend_slot_q[ChbReadLatency-1]] && !landed_q[pend_slot_q[ChbReadLatency-1]])
  else $error("vol_gram_mf: channel response for a slot not waiting");
`endif

endmodule
