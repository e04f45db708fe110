// Survivor partial sums

module vol_trellis_mac
  import vol_pkg::*;
  import vol_trellis_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic in_valid_i,
    input vol_tr_meta_t in_meta_i,
    input vol_surv_t [TrSlots-1:0] in_surv_i,
    input logic fac_we_i,
    input logic [TrCtxW+TrPairW-1:0] fac_addr_i,
    input vol_tr_fac_t [1:0] fac_i,
    output logic set_valid_o,
    output vol_tr_meta_t set_meta_o,
    output vol_tr_lane_set_t set_o
);

  localparam int unsigned Stages = 8;
  localparam int unsigned ProductW = LW + 5;
  localparam int unsigned TermW = ProductW + 1;
  localparam int unsigned SetAddrW = TrCtxW + TrSetW;
  localparam int unsigned MacSetW = $bits(vol_tr_mac_set_t);
  localparam int unsigned FacW = 2 * $bits(vol_tr_fac_t);
  localparam logic signed [TrPartW-1:0] ProdMax = TrPartW'(2 ** (ProdW - 1) - 1);
  localparam logic signed [TrPartW-1:0] ProdMin = -TrPartW'(2 ** (ProdW - 1));

  // Survivor on its way through the update
  typedef struct packed {
    logic present;
    logic [MetricW-1:0] metric;
    logic [3:0] parent;
    logic [LabelW-1:0] label;
    logic [1:0][4:0] amp;
  } surv_t;

  // Step on its way through the update
  typedef struct packed {
    vol_tr_meta_t meta;
    vol_tr_step_t info;
  } step_t;

  function automatic logic signed [1:0][4:0] label_amps(logic [LabelW-1:0] label,
                                                        vol_mod_e modulation);
    logic [1:0][LevelW-1:0] levels;
    logic signed [1:0][4:0] amps;
    levels  = label_levels(label, modulation);
    amps[0] = level_amp(levels[0], modulation);
    amps[1] = level_amp(levels[1], modulation);
    return amps;
  endfunction

  // The four real products of a complex factor and a symbol
  function automatic logic signed [3:0][ProductW-1:0] products(logic [1:0][LW-1:0] factor,
                                                               logic [1:0][4:0] amp);
    logic signed [3:0][ProductW-1:0] result;
    result[0] = $signed(factor[0]) * $signed(amp[0]);
    result[1] = $signed(factor[1]) * $signed(amp[1]);
    result[2] = $signed(factor[0]) * $signed(amp[1]);
    result[3] = $signed(factor[1]) * $signed(amp[0]);
    return result;
  endfunction

  // Real and imaginary parts from the four products
  function automatic logic signed [1:0][TermW-1:0] combine(logic [3:0][ProductW-1:0] product);
    logic signed [1:0][TermW-1:0] term;
    term[0] = TermW'($signed(product[0])) - TermW'($signed(product[1]));
    term[1] = TermW'($signed(product[2])) + TermW'($signed(product[3]));
    return term;
  endfunction

  function automatic logic [ProdW-1:0] saturate(logic signed [TrPartW-1:0] value);
    if (value > ProdMax) return ProdW'(ProdMax);
    if (value < ProdMin) return ProdW'(ProdMin);
    return ProdW'(value);
  endfunction

  // Step fields that select the parts of every slot
  typedef struct packed {
    logic [1:0] depth;
    logic [TrParts-1:0] out_base;
    logic [TrParts-1:0][1:0] out_base_src;
  } base_sel_t;

  logic [Stages-1:0] valid_q;
  step_t [Stages-1:0] step_q;
  step_t step_in;

  // Copy the part selects per slot, beside step_q[2] and step_q[6], so that no select drives
  // the multiplexers of all slots. The attribute stops synthesis from joining the copies again.
  (* keep *) base_sel_t [TrSlots-1:0] base_sel_q;
  (* keep *) logic [TrSlots-1:0][TrParts-1:2] rebuild_sel_q;

  vol_surv_t [TrSlots-1:0] m1_surv_q;
  vol_tr_mac_set_t mac_set;
  vol_tr_mac_set_t parent_rdata;
  vol_tr_fac_t [1:0] fac_rdata;

  vol_tr_mac_set_t m2_parent_q;
  vol_tr_fac_t [1:0] m2_fac_q;
  surv_t [TrSlots-1:0] m2_surv_q;

  surv_t [TrSlots-1:0] m3_surv_q;
  logic [TrSlots-1:0][TrParts-1:0][1:0][TrPartW-1:0] m3_base_q;
  logic [TrSlots-1:0][1:0][4:0] m3_parent_amp_q;
  logic [TrSlots-1:0][TrParts-1:0][3:0][ProductW-1:0] m3_product_q;
  logic [1:0][1:0][LW-1:0] m3_rebuild_fac_q;

  surv_t [TrSlots-1:0] m4_surv_q;
  logic [TrSlots-1:0][TrParts-1:0][1:0][TrPartW-1:0] m4_base_q;
  logic [TrSlots-1:0][TrParts-1:0][1:0][TermW-1:0] m4_term_q;
  logic [TrSlots-1:0][1:0][3:0][LW+2:0] m4_rebuild_high_q;
  logic [TrSlots-1:0][1:0][3:0][LW+2:0] m4_rebuild_low_q;

  surv_t [TrSlots-1:0] m5_surv_q;
  logic [TrSlots-1:0][TrParts-1:0][1:0][TrPartW-1:0] m5_sum_q;
  logic [TrSlots-1:0][1:0][3:0][ProductW-1:0] m5_rebuild_q;

  surv_t [TrSlots-1:0] m6_surv_q;
  logic [TrSlots-1:0][TrParts-1:0][1:0][TrPartW-1:0] m6_sum_q;
  logic [TrSlots-1:0][1:0][1:0][TermW-1:0] m6_rebuild_q;

  surv_t [TrSlots-1:0] m7_surv_q;
  logic [TrSlots-1:0][TrParts-1:0][1:0][TrPartW-1:0] m7_part_q;

  // Follow the step through the stages
  assign step_in = '{meta: in_meta_i, info: step_info(in_meta_i.nt, in_meta_i.step)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    step_q <= {step_q[Stages-2:0], step_in};
    for (int i = 0; i < TrSlots; i++) begin
      base_sel_q[i] <= '{
          depth: step_q[1].info.depth,
          out_base: step_q[1].info.out_base,
          out_base_src: step_q[1].info.out_base_src
      };
      rebuild_sel_q[i] <= step_q[5].info.out_rebuild[TrParts-1:2];
    end
  end

  // Read the parent survivors and the step's factors
  vol_ram_1r1w #(
      .Width(MacSetW),
      .Depth(TrContexts * TrSets)
  ) u_set_ram (
      .clk_i  (clk_i),
      .we_i   (valid_q[Stages-1]),
      .waddr_i(SetAddrW'({step_q[Stages-1].meta.ctx, step_q[Stages-1].meta.step[TrSetW-1:0]})),
      .wdata_i(mac_set),
      .re_i   (valid_q[0]),
      .raddr_i(SetAddrW'({step_q[0].meta.ctx, step_q[0].info.parent[TrSetW-1:0]})),
      .rdata_o(parent_rdata)
  );

  vol_ram_1r1w #(
      .Width(FacW),
      .Depth(TrContexts * 8)
  ) u_fac_ram (
      .clk_i  (clk_i),
      .we_i   (fac_we_i),
      .waddr_i(fac_addr_i),
      .wdata_i(fac_i),
      .re_i   (valid_q[0]),
      .raddr_i({step_q[0].meta.ctx, step_q[0].meta.step[TrStepW-1:1]}),
      .rdata_o(fac_rdata)
  );

  // Read the memories one cycle after the survivors, from registered addresses
  vol_surv_t [TrSlots-1:0] m0_surv_q;

  always_ff @(posedge clk_i) begin
    m0_surv_q <= in_surv_i;
    m1_surv_q <= m0_surv_q;
  end

  // Stage 1: take the memory words and decode every survivor's symbol
  always_ff @(posedge clk_i) begin
    vol_mod_e modulation;
    logic [3:0] sub_log2;
    logic [11:0] index;
    modulation = step_q[1].meta.modulation;
    sub_log2   = 4'(2 * (int'(modulation) + 1)) - 4'(step_q[1].meta.ulog2);
    m2_parent_q <= parent_rdata;
    m2_fac_q <= fac_rdata;
    for (int i = 0; i < TrSlots; i++) begin
      index = m1_surv_q[i].index;
      m2_surv_q[i].present <= m1_surv_q[i].valid && m1_surv_q[i].present;
      m2_surv_q[i].metric <= m1_surv_q[i].metric;
      m2_surv_q[i].parent <= 4'(index >> sub_log2);
      m2_surv_q[i].label <= LabelW'((12'(m1_surv_q[i].state) << sub_log2) |
                                    (index & ((12'd1 << sub_log2) - 12'd1)));
      m2_surv_q[i].amp <= label_amps(
          LabelW'((12'(m1_surv_q[i].state) << sub_log2) | (index & ((12'd1 << sub_log2) - 12'd1))),
          modulation
      );
    end
  end

  // Stage 2: parent parts and the products of this depth
  always_ff @(posedge clk_i) begin
    vol_tr_mac_slot_t parent;
    m3_surv_q <= m2_surv_q;
    m3_rebuild_fac_q <= m2_fac_q[step_q[2].meta.step[0]][5:4];
    for (int i = 0; i < TrSlots; i++) begin
      parent = m2_parent_q[m2_surv_q[i].parent];
      m3_parent_amp_q[i] <= label_amps(parent.label, step_q[2].meta.modulation);
      for (int q = 0; q < TrParts; q++) begin
        if (base_sel_q[i].depth != 2'd0 && base_sel_q[i].out_base[q] &&
            base_sel_q[i].out_base_src[q] != 2'd0) begin
          m3_base_q[i][q] <= parent.part[base_sel_q[i].out_base_src[q]-2'd1];
        end else begin
          m3_base_q[i][q] <= '0;
        end
        m3_product_q[i][q] <= products(m2_fac_q[step_q[2].meta.step[0]][q], m2_surv_q[i].amp);
      end
    end
  end

  // Stage 3: terms of this depth and the split rebuild products
  // The rebuild amplitude is taken in two parts, two bits and the signed rest, because its
  // register drives every rebuild multiplier and a whole product after it misses timing.
  always_ff @(posedge clk_i) begin
    logic signed [2:0] amp_high;
    logic signed [2:0] amp_low;
    m4_surv_q <= m3_surv_q;
    m4_base_q <= m3_base_q;
    for (int i = 0; i < TrSlots; i++) begin
      for (int q = 0; q < TrParts; q++) begin
        m4_term_q[i][q] <= combine(m3_product_q[i][q]);
      end
      for (int r = 0; r < 2; r++) begin
        for (int k = 0; k < 4; k++) begin
          amp_high = $signed(m3_parent_amp_q[i][(k==1||k==2)?1 : 0][4:2]);
          amp_low  = $signed({1'b0, m3_parent_amp_q[i][(k==1||k==2)?1 : 0][1:0]});
          m4_rebuild_high_q[i][r][k] <= $signed(m3_rebuild_fac_q[r][k%2]) * amp_high;
          m4_rebuild_low_q[i][r][k]  <= $signed(m3_rebuild_fac_q[r][k%2]) * amp_low;
        end
      end
    end
  end

  // Stage 4: parent part plus term, whole rebuild products
  always_ff @(posedge clk_i) begin
    m5_surv_q <= m4_surv_q;
    for (int i = 0; i < TrSlots; i++) begin
      for (int q = 0; q < TrParts; q++) begin
        for (int axis = 0; axis < 2; axis++) begin
          m5_sum_q[i][q][axis] <= $signed(m4_base_q[i][q][axis]) +
              TrPartW'($signed(m4_term_q[i][q][axis]));
        end
      end
      for (int r = 0; r < 2; r++) begin
        for (int k = 0; k < 4; k++) begin
          m5_rebuild_q[i][r][k] <= (ProductW'($signed(m4_rebuild_high_q[i][r][k])) <<< 2) +
              ProductW'($signed(m4_rebuild_low_q[i][r][k]));
        end
      end
    end
  end

  // Stage 5: rebuild terms
  always_ff @(posedge clk_i) begin
    m6_surv_q <= m5_surv_q;
    m6_sum_q  <= m5_sum_q;
    for (int i = 0; i < TrSlots; i++) begin
      for (int r = 0; r < 2; r++) begin
        m6_rebuild_q[i][r] <= combine(m5_rebuild_q[i][r]);
      end
    end
  end

  // Stage 6: add the rebuild terms
  always_ff @(posedge clk_i) begin
    m7_surv_q <= m6_surv_q;
    for (int i = 0; i < TrSlots; i++) begin
      for (int q = 0; q < TrParts; q++) begin
        for (int axis = 0; axis < 2; axis++) begin
          if (q >= 2 && rebuild_sel_q[i][q]) begin
            m7_part_q[i][q][axis] <= $signed(m6_sum_q[i][q][axis]) +
                TrPartW'($signed(m6_rebuild_q[i][q-2][axis]));
          end else begin
            m7_part_q[i][q][axis] <= m6_sum_q[i][q][axis];
          end
        end
      end
    end
  end

  // Stage 7: store the survivors for the lanes and for the next update
  always_comb begin
    for (int i = 0; i < TrSlots; i++) begin
      set_o[i].present = m7_surv_q[i].present;
      set_o[i].metric  = m7_surv_q[i].metric;
      mac_set[i].label = m7_surv_q[i].label;
      for (int axis = 0; axis < 2; axis++) begin
        set_o[i].part[0][axis] = saturate(m7_part_q[i][0][axis]);
        set_o[i].part[1][axis] = saturate(m7_part_q[i][2][axis]);
        for (int q = 1; q < TrParts; q++) begin
          mac_set[i].part[q-1][axis] = m7_part_q[i][q][axis];
        end
      end
    end
  end

  assign set_valid_o = valid_q[Stages-1];
  assign set_meta_o  = step_q[Stages-1].meta;

`ifndef SYNTHESIS
  if (TrMacLatency != Stages + 1) begin : g_latency_check
    $error("vol_trellis_mac: TrMacLatency must match the stages");
  end

  // Only steps that leave survivors arrive
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> step_in.info.exists &&
                   !step_in.info.last)
  else $error("vol_trellis_mac: survivors of a last-depth step");

  // Every survivor's parent slot exists
  for (genvar i = 0; i < TrSlots; i++) begin : g_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[2] && m2_surv_q[i].present &&
                     step_q[2].info.depth == 2'd0 |-> m2_surv_q[i].parent == '0)
    else $error("vol_trellis_mac: survivor of the root with a parent slot");
  end
`endif

endmodule
