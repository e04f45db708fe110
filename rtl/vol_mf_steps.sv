// Substitution steps and labels

module vol_mf_steps
  import vol_pkg::*;
  import vol_mf_pkg::*;
(
    input logic clk_i,
    // The reset also gates the assertions, which Verilator takes for a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic valid_i,
    input vol_mf_work_t work_i,
    output logic last_valid_o,
    output logic [MfTagW-1:0] last_tag_o,
    output logic [2:0] last_nt_o,
    output vol_mod_e last_modulation_o,
    output logic [MaxLayers-1:0][1:0][CW-1:0] last_c_o,
    output logic [MaxLayers-1:0][1:0][LevelW-1:0] level_o,
    output logic sol_valid_o,
    output logic sol_last_o,
    output logic sol_linear_o,
    output logic [OrderW-1:0] sol_order_o,
    output logic [MfResultSlotW-1:0] sol_slot_o,
    output vol_order_sol_t sol_o,
    output logic [MaxLayers-1:0][1:0][ShatW-1:0] sol_shat_o
);

  localparam int unsigned Steps = 2 * MaxLayers;
  localparam int unsigned HalfW = 17;
  localparam int unsigned CHalfW = 14;
  localparam int unsigned TW = 34;
  localparam int unsigned AccW = 57;
  localparam int unsigned CPartW = LW + CHalfW;
  localparam int unsigned SPartW = LW + ShatW;
  localparam int unsigned ScaleProdW = TW + IsqW + 1;
  localparam int unsigned ScaleW = ScaleProdW + 17;
  localparam int unsigned ZHalfW = 13;
  localparam int unsigned ZPartW = ZHalfW + KappaW + 1;
  localparam int unsigned ZProdW = ZW + KappaW + 1;

  // Row store of the estimate steps
  localparam int unsigned RowStoreDepth = 32;
  localparam int unsigned RowAddrW = $clog2(RowStoreDepth);
  localparam int unsigned RowStep = MaxLayers + 1;

  // ---------------------------------------------------------------------------
  // Arithmetic helpers
  // ---------------------------------------------------------------------------

  function automatic logic signed [ScaleW-1:0] sat_signed(logic signed [ScaleW-1:0] value,
                                                          int unsigned width);
    logic signed [ScaleW-1:0] top;
    logic signed [ScaleW-1:0] bottom;
    top = (ScaleW'(1) <<< (width - 1)) - ScaleW'(1);
    bottom = -(ScaleW'(1) <<< (width - 1));
    if (value > top) begin
      return top;
    end else if (value < bottom) begin
      return bottom;
    end
    return value;
  endfunction

  // rnd(value, 16 + exponent) for any signed exponent
  function automatic logic signed [ScaleW-1:0] round_scale(logic signed [ScaleProdW-1:0] value,
                                                           logic signed [IsqExpW-1:0] exponent);
    logic signed [ScaleW-1:0] wide;
    logic [6:0] shift;
    wide  = ScaleW'(value) <<< 16;
    shift = 7'(32 + int'(exponent));
    if (int'(exponent) >= -15) begin
      wide = wide + (ScaleW'(1) <<< (shift - 7'd1));
    end
    return wide >>> shift;
  endfunction

  // Split products of a 34-bit value by a 17-bit mantissa, summed
  function automatic logic signed [ScaleProdW-1:0] join_halves(logic signed [HalfW+IsqW:0] high,
                                                               logic signed [HalfW+IsqW:0] low);
    return (ScaleProdW'(high) <<< HalfW) + ScaleProdW'(low);
  endfunction

  // ---------------------------------------------------------------------------
  // Row store
  // ---------------------------------------------------------------------------

  // The estimate steps read their factor entries here, a cycle ahead, instead
  // of from every stage. A word is read 20 cycles after its write, inside the
  // depth of the store.
  logic [MfOffW-1:0][1:0][LW-1:0] row_l;
  logic row_read;
  logic [RowAddrW-1:0] row_tag;
  vol_mf_work_t step_work[Steps+1];
  logic step_valid[Steps+1];

  vol_ram_1r1w #(
      .Width($bits(row_l)),
      .Depth(RowStoreDepth)
  ) u_row_store (
      .clk_i  (clk_i),
      .we_i   (valid_i),
      .waddr_i(RowAddrW'(work_i.tag)),
      .wdata_i(work_i.l),
      .re_i   (row_read),
      .raddr_i(row_tag),
      .rdata_o(row_l)
  );

  // ---------------------------------------------------------------------------
  // Substitution steps: targets c from the last depth up, then the estimate
  // from depth 1 down, four stages each
  // ---------------------------------------------------------------------------

  logic signed [1:0][ZW-1:0] z0_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid[0] <= 1'b0;
    end else begin
      step_valid[0] <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      step_work[0] <= work_i;
    end
  end

  for (genvar s = 0; s < Steps; s++) begin : gen_step
    localparam bit IsSh = (s >= MaxLayers);
    localparam int unsigned Depth = IsSh ? s - MaxLayers : MaxLayers - 1 - s;
    localparam int unsigned Terms = IsSh ? Depth : MaxLayers - 1 - Depth;

    vol_mf_work_t work_a;
    vol_mf_work_t work_b;
    vol_mf_work_t work_c;
    logic valid_a;
    logic valid_b;
    logic valid_c;
    logic signed [1:0][TW-1:0] t_q;
    logic signed [1:0][1:0][HalfW+IsqW:0] scale_q;  // [re/im][hi/lo]

    // Advance the valid bits
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_a <= 1'b0;
        valid_b <= 1'b0;
        valid_c <= 1'b0;
        step_valid[s+1] <= 1'b0;
      end else begin
        valid_a <= step_valid[s];
        valid_b <= valid_a;
        valid_c <= valid_b;
        step_valid[s+1] <= valid_c;
      end
    end

    if (!IsSh) begin : gen_target
      logic signed [Terms:0][1:0][1:0][1:0][CPartW-1:0] part_q;  // [term][hi/lo][re/im][pair]

      // Multiply conj(l) by the later targets, each target split in halves
      always_ff @(posedge clk_i) begin
        work_a <= step_work[s];
        part_q <= '0;
        for (int term = 0; term < int'(Terms); term++) begin
          logic signed [LW-1:0] l_re;
          logic signed [LW-1:0] l_im;
          logic signed [CW-1:0] c_re;
          logic signed [CW-1:0] c_im;
          l_re = step_work[s].l[off_index(Depth+1+term, Depth)][0];
          l_im = step_work[s].l[off_index(Depth+1+term, Depth)][1];
          c_re = step_work[s].c[Depth+1+term][0];
          c_im = step_work[s].c[Depth+1+term][1];
          part_q[term][1][0][0] <= l_re * $signed(c_re[CW-1:CHalfW]);
          part_q[term][1][0][1] <= l_im * $signed(c_im[CW-1:CHalfW]);
          part_q[term][1][1][0] <= l_re * $signed(c_im[CW-1:CHalfW]);
          part_q[term][1][1][1] <= l_im * $signed(c_re[CW-1:CHalfW]);
          part_q[term][0][0][0] <= l_re * $signed({1'b0, c_re[CHalfW-1:0]});
          part_q[term][0][0][1] <= l_im * $signed({1'b0, c_im[CHalfW-1:0]});
          part_q[term][0][1][0] <= l_re * $signed({1'b0, c_im[CHalfW-1:0]});
          part_q[term][0][1][1] <= l_im * $signed({1'b0, c_re[CHalfW-1:0]});
        end
      end

      // Subtract from b and round to S24.10
      always_ff @(posedge clk_i) begin
        logic signed [AccW-1:0] acc;
        work_b <= work_a;
        for (int unsigned part = 0; part < 2; part++) begin
          acc = (AccW'($signed(work_a.b[Depth][part])) <<< 10) + AccW'(512);
          for (int term = 0; term < int'(Terms); term++) begin
            if (part == 0) begin
              acc = acc - ((AccW'($signed(part_q[term][1][0][0])) +
                            AccW'($signed(part_q[term][1][0][1]))) <<< CHalfW) -
                  AccW'($signed(part_q[term][0][0][0])) - AccW'($signed(part_q[term][0][0][1]));
            end else begin
              acc = acc - ((AccW'($signed(part_q[term][1][1][0])) -
                            AccW'($signed(part_q[term][1][1][1]))) <<< CHalfW) -
                  AccW'($signed(part_q[term][0][1][0])) + AccW'($signed(part_q[term][0][1][1]));
            end
          end
          t_q[part] <= TW'(sat_signed(ScaleW'(acc >>> 10), TW));
        end
      end
    end else begin : gen_estimate
      logic signed [Terms:0][1:0][1:0][SPartW-1:0] part_q;  // [term][re/im][pair]
      logic [MfOffW-1:0][1:0][LW-1:0] step_l;

      // Take the factor entries from the row store in the first step that reads them
      if (s == RowStep) begin : gen_row_read
        assign step_l = row_l;
      end else begin : gen_row_carry
        assign step_l = step_work[s].l;
      end

      // Multiply l by the earlier estimates
      always_ff @(posedge clk_i) begin
        work_a   <= step_work[s];
        work_a.l <= step_l;
        part_q   <= '0;
        for (int term = 0; term < int'(Terms); term++) begin
          logic signed [LW-1:0] l_re;
          logic signed [LW-1:0] l_im;
          logic signed [ShatW-1:0] sh_re;
          logic signed [ShatW-1:0] sh_im;
          l_re  = step_l[off_index(Depth, term)][0];
          l_im  = step_l[off_index(Depth, term)][1];
          sh_re = step_work[s].sh[term][0];
          sh_im = step_work[s].sh[term][1];
          part_q[term][0][0] <= l_re * sh_re;
          part_q[term][0][1] <= l_im * sh_im;
          part_q[term][1][0] <= l_re * sh_im;
          part_q[term][1][1] <= l_im * sh_re;
        end
      end

      // Subtract from c and round to S24.10
      always_ff @(posedge clk_i) begin
        logic signed [AccW-1:0] acc;
        work_b <= work_a;
        for (int unsigned part = 0; part < 2; part++) begin
          acc = (AccW'($signed(work_a.c[Depth][part])) <<< 10) + AccW'(512);
          for (int term = 0; term < int'(Terms); term++) begin
            if (part == 0) begin
              acc = acc - AccW'($signed(part_q[term][0][0])) + AccW'($signed(part_q[term][0][1]));
            end else begin
              acc = acc - AccW'($signed(part_q[term][1][0])) - AccW'($signed(part_q[term][1][1]));
            end
          end
          t_q[part] <= TW'(sat_signed(ScaleW'(acc >>> 10), TW));
        end
      end
    end

    // Multiply by the inverse pivot in two halves
    always_ff @(posedge clk_i) begin
      work_c <= work_b;
      for (int unsigned part = 0; part < 2; part++) begin
        scale_q[part][1] <= $signed(t_q[part][TW-1:HalfW]) * $signed({1'b0, work_b.im[Depth]});
        scale_q[part][0] <= $signed(
            {1'b0, t_q[part][HalfW-1:0]}
        ) * $signed(
            {1'b0, work_b.im[Depth]}
        );
      end
    end

    // Round by the pivot exponent and saturate
    always_ff @(posedge clk_i) begin
      step_work[s+1] <= work_c;
      for (int unsigned part = 0; part < 2; part++) begin
        if (!IsSh) begin
          step_work[s+1].c[Depth][part] <=
              CW'(sat_signed(round_scale(join_halves(scale_q[part][1], scale_q[part][0]),
                                         work_c.ie[Depth]), CW));
        end else begin
          step_work[s+1].sh[Depth][part] <=
              ShatW'(sat_signed(round_scale(join_halves(scale_q[part][1], scale_q[part][0]),
                                            work_c.ie[Depth]), ShatW));
        end
      end
      if (s == 1) begin
        step_work[s+1].z0 <= z0_next;
      end
      // Drop the factor entries where a store takes over
      if (s == MaxLayers - 1 || s == Steps - 1) begin
        step_work[s+1].l <= '0;
      end
    end

    // Read the row store for the next step
    if (s == RowStep - 1) begin : gen_row_request
      assign row_read = valid_c;
      assign row_tag  = RowAddrW'(work_c.tag);
    end
  end

  // ---------------------------------------------------------------------------
  // Decision-feedback target from the last-depth target, beside step 1
  // ---------------------------------------------------------------------------

  logic signed [1:0][1:0][HalfW+IsqW:0] zscale_q;
  logic signed [1:0][ZW-1:0] zu_q;
  logic signed [1:0][1:0][ZPartW-1:0] zgain_q;
  logic [KappaW-1:0] zkappa_q;
  logic [KappaW-1:0] zkappa_b_q;
  logic [IsqExpW-1:0] zexp_q;
  logic [2:0] zdfe_q;

  // Multiply c by the inverse pivot of the last depth
  always_ff @(posedge clk_i) begin
    logic signed [TW-1:0] target;
    for (int unsigned part = 0; part < 2; part++) begin
      target = TW'($signed(step_work[1].c[MaxLayers-1][part]));
      zscale_q[part][1] <= $signed(
          target[TW-1:HalfW]
      ) * $signed(
          {1'b0, step_work[1].im[MaxLayers-1]}
      );
      zscale_q[part][0] <= $signed(
          {1'b0, target[HalfW-1:0]}
      ) * $signed(
          {1'b0, step_work[1].im[MaxLayers-1]}
      );
    end
    zexp_q   <= step_work[1].ie[MaxLayers-1];
    zkappa_q <= step_work[1].kappa;
    zdfe_q   <= {zdfe_q[1:0], step_work[1].dfe_en};
  end

  // Round to the S16.10 slice value
  always_ff @(posedge clk_i) begin
    for (int unsigned part = 0; part < 2; part++) begin
      zu_q[part] <= ZW
          '(sat_signed(round_scale(join_halves(zscale_q[part][1], zscale_q[part][0]), zexp_q), ZW));
    end
    zkappa_b_q <= zkappa_q;
  end

  // Apply the gain in two halves
  always_ff @(posedge clk_i) begin
    for (int unsigned part = 0; part < 2; part++) begin
      zgain_q[part][1] <= $signed(zu_q[part][ZW-1:ZHalfW]) * $signed({1'b0, zkappa_b_q});
      zgain_q[part][0] <= $signed({1'b0, zu_q[part][ZHalfW-1:0]}) * $signed({1'b0, zkappa_b_q});
    end
  end

  // Round by 11 bits, only in exact mode with two layers
  always_comb begin
    logic signed [ZProdW-1:0] product;
    for (int unsigned part = 0; part < 2; part++) begin
      product = (ZProdW'($signed(zgain_q[part][1])) <<< ZHalfW) +
          ZProdW'($signed(zgain_q[part][0])) + ZProdW'(1024);
      z0_next[part] = ZW'(sat_signed(ScaleW'(product >>> 11), ZW));
      if (!zdfe_q[2]) begin
        z0_next[part] = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Nearest levels and labels, back to real depths
  // ---------------------------------------------------------------------------

  logic sol_valid_q;
  logic sol_last_q;
  logic sol_linear_q;
  logic [OrderW-1:0] sol_order_q;
  logic [MfResultSlotW-1:0] sol_slot_q;
  vol_order_sol_t sol_q;
  logic [MaxLayers-1:0][1:0][ShatW-1:0] sol_shat_q;

  function automatic logic [LevelW-1:0] nearest_level(logic signed [ShatW-1:0] estimate,
                                                      vol_mod_e modulation);
    int level;
    int half;
    half  = int'(levels_per_axis(modulation)) / 2;
    level = (int'(estimate) >>> 11) + half;
    if (level < 0) begin
      level = 0;
    end else if (level > 2 * half - 1) begin
      level = 2 * half - 1;
    end
    return LevelW'(level);
  endfunction

  logic [MaxLayers-1:0][1:0][LevelW-1:0] near_level;

  // Find the nearest level of every virtual depth
  always_comb begin
    for (int unsigned d = 0; d < MaxLayers; d++) begin
      for (int unsigned part = 0; part < 2; part++) begin
        near_level[d][part] =
            nearest_level(step_work[Steps].sh[d][part], step_work[Steps].modulation);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sol_valid_q <= 1'b0;
    end else begin
      sol_valid_q <= step_valid[Steps];
    end
  end

  always_ff @(posedge clk_i) begin
    int unsigned shift;
    int unsigned q;
    logic [1:0][3:0] axis_bits;
    shift = MaxLayers - int'(step_work[Steps].nt);
    q = int'(bits_per_sym(step_work[Steps].modulation));
    sol_last_q <= step_work[Steps].last;
    sol_linear_q <= step_work[Steps].linear;
    sol_order_q <= step_work[Steps].order;
    sol_slot_q <= step_work[Steps].slot;
    sol_q <= '0;
    sol_shat_q <= '0;
    sol_q.z0 <= step_work[Steps].z0;
    for (int unsigned d = 0; d < MaxLayers; d++) begin
      if (d < int'(step_work[Steps].nt)) begin
        sol_q.c[d] <= step_work[Steps].c[2'(d+shift)];
        sol_shat_q[d] <= step_work[Steps].sh[2'(d+shift)];
        for (int unsigned part = 0; part < 2; part++) begin
          axis_bits[part] = LevelBits[step_work[Steps].modulation][near_level[2'(d+shift)][part]];
        end
        for (int unsigned m = 0; m < 4; m++) begin
          if (2 * m < q) begin
            sol_q.nearest[d][q-1-2*m] <= axis_bits[0][m];
            sol_q.nearest[d][q-2-2*m] <= axis_bits[1][m];
          end
        end
      end
    end
  end

  assign last_valid_o = step_valid[Steps];
  assign last_tag_o = step_work[Steps].tag;
  assign last_nt_o = step_work[Steps].nt;
  assign last_modulation_o = step_work[Steps].modulation;
  assign last_c_o = step_work[Steps].c;
  assign level_o = near_level;
  assign sol_valid_o = sol_valid_q;
  assign sol_last_o = sol_last_q;
  assign sol_linear_o = sol_linear_q;
  assign sol_order_o = sol_order_q;
  assign sol_slot_o = sol_slot_q;
  assign sol_o = sol_q;
  assign sol_shat_o = sol_shat_q;

`ifndef SYNTHESIS
  // Only the first ordering of a linear RE is substituted
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_valid[0] && step_work[0].linear |->
                   step_work[0].order == '0 && step_work[0].last)
  else $error("vol_mf_steps: linear RE substituted with a later ordering");
`endif

endmodule
