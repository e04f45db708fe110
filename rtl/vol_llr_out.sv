// Per-PAM minima and LLR bytes

module vol_llr_out
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault,
    parameter type rec_t = logic,
    parameter type lin_t = logic
) (
    input logic clk_i,
    // The reset also gates the assertions, which Verilator takes for a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic final_valid_i,
    // Only the pass index, the reference layer and the last flag are used here
    // verilator lint_off UNUSEDSIGNAL
    input vol_pass_t final_pass_i,
    input vol_llr_ctx_t final_ctx_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [Cfg.lanes-1:0][FinalW-1:0] final_metric_i,
    output logic final_close_o,
    input logic lin_valid_i,
    input lin_t lin_i,
    input logic prior_valid_i,
    input logic [DataW-1:0] prior_i,
    output logic prior_pop_o,
    output logic rec_valid_o,
    input logic rec_ready_i,
    output rec_t rec_o,
    output logic re_credit_o,
    output logic erase_valid_o,
    output logic [JobSeqW-1:0] erase_jseq_o,
    output logic [2:0] erase_count_o
);

  localparam int unsigned Rows = Cfg.lanes / MaxLevels;
  // Size the queue for every RE in the lanes and five in this unit. With one
  // slot fewer the credit stalls the lanes on some trellis jobs.
  localparam int unsigned Slots = LaneReInFlight + 5;
  localparam int unsigned SlotW = $clog2(Slots + 1);
  localparam int unsigned PtrW = $clog2(Slots);
  localparam int unsigned WordAddrW = $clog2(Slots * MaxLayers);
  localparam int unsigned MinDiffW = FinalW + 1;
  localparam int unsigned DeltaLowW = 12;
  localparam int unsigned PartW = MinDiffW + KoutW + 1;
  localparam int unsigned SumW = PartW + DeltaLowW + 2;
  localparam int unsigned ValueW = SumW - 18;

  // Levels with each bit value, [modulation][axis bit][bit value], unused levels left out
  typedef logic [3:0][3:0][1:0][MaxLevels-1:0] level_set_t;

  function automatic level_set_t level_set_table();
    level_set_t tab;
    tab = '0;
    for (int mod = 0; mod < 4; mod++) begin
      for (int level = 0; level < int'(levels_per_axis(vol_mod_e'(mod))); level++) begin
        for (int m = 0; m < 4; m++) begin
          tab[mod][m][LevelBits[mod][level][m]][level] = 1'b1;
        end
      end
    end
    return tab;
  endfunction

  localparam level_set_t LevelSets = level_set_table();

  function automatic logic [FinalW-1:0] min2(logic [FinalW-1:0] a, logic [FinalW-1:0] b);
    return (b < a) ? b : a;
  endfunction

  // Compare all six pairs at once and pick the earliest least value, which
  // takes one comparator delay where a tree of min2 takes two
  function automatic logic [FinalW-1:0] min4(logic [3:0][FinalW-1:0] values);
    logic [3:0][3:0] below;  // [j][i], value j less than value i
    logic [3:0] pick;
    logic [FinalW-1:0] least;
    below = '0;
    for (int i = 0; i < 4; i++) begin
      for (int j = i + 1; j < 4; j++) begin
        below[j][i] = values[j] < values[i];
      end
    end
    least = '0;
    for (int i = 0; i < 4; i++) begin
      pick[i] = 1'b1;
      for (int j = 0; j < 4; j++) begin
        if (j < i) begin
          pick[i] &= below[i][j];
        end else if (j > i) begin
          pick[i] &= !below[j][i];
        end
      end
      if (pick[i]) begin
        least |= values[i];
      end
    end
    return least;
  endfunction

  function automatic logic [FinalW-1:0] min16(logic [MaxLevels-1:0][FinalW-1:0] values);
    logic [3:0][FinalW-1:0] quarters;
    for (int quarter = 0; quarter < 4; quarter++) begin
      quarters[quarter] = min4(values[4*quarter+:4]);
    end
    return min4(quarters);
  endfunction

  // Layer context that travels with the minima
  typedef struct packed {
    logic re_last;
    logic [LayerW-1:0] layer;
    logic [2:0] nt;
    vol_mod_e modulation;
    logic apriori_en;
    logic clip;
    logic [2:0] clip_shift;
    logic erase;
    logic [2:0] erase_count;
    logic [KoutW-1:0] k_out;
    logic [MaxBits-1:0][LlrW-1:0] la;
    logic [ReIdxW-1:0] re_idx;
    logic [JobSeqW-1:0] jseq;
    logic first_chunk;
    logic last_chunk;
  } layer_t;

  // ---------------------------------------------------------------------------
  // Track the RE under way and its a priori bytes
  // ---------------------------------------------------------------------------

  logic open_q;
  logic opening;
  logic [2:0] layers_q;
  logic closing;
  logic [DataW-1:0] prior_q;
  logic [SlotW-1:0] reserved_q;
  logic rec_pop;
  logic in_valid;
  logic in_last;
  logic [LayerW-1:0] in_layer;
  // The poisoned flag needs no action here, the job reports its read error
  // verilator lint_off UNUSEDSIGNAL
  vol_llr_ctx_t in_ctx;
  // verilator lint_on UNUSEDSIGNAL

  // A linear layer enters as a final pass that carries its minima, so the
  // lanes and the linear unit share the RE order and the a priori FIFO
  assign in_valid = final_valid_i || lin_valid_i;
  assign in_last = lin_valid_i || final_pass_i.last_pass;
  assign in_layer = lin_valid_i ? lin_i.layer : final_pass_i.ref_layer;
  assign in_ctx = lin_valid_i ? lin_i.ctx : final_ctx_i;

  assign opening = in_valid && !open_q;
  assign closing = in_valid && in_last && (layers_q + 3'd1 >= in_ctx.tok.job.nt);
  assign prior_pop_o = opening;
  assign final_close_o = closing && !lin_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q     <= 1'b0;
      layers_q   <= '0;
      reserved_q <= '0;
    end else begin
      if (closing) begin
        open_q   <= 1'b0;
        layers_q <= '0;
      end else begin
        if (opening) begin
          open_q <= 1'b1;
        end
        if (in_valid && in_last) begin
          layers_q <= layers_q + 3'd1;
        end
      end
      reserved_q <= reserved_q + SlotW'(opening) - SlotW'(rec_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (opening) begin
      prior_q <= prior_i;
    end
  end

  // Grant an RE while the queue can hold it and every RE in the lanes
  assign re_credit_o = (32'(reserved_q) + LaneReInFlight + 1 <= Slots);

  // ---------------------------------------------------------------------------
  // Reduce the pass to row and column minima
  // ---------------------------------------------------------------------------

  logic pass_valid_q;
  logic pass_lin_q;
  logic [1:0][MaxLevels-1:0][FinalW-1:0] lin_min_q;
  logic pass_last_q;
  logic [3:0] pass_index_q;
  layer_t pass_info_q;
  logic [Rows-1:0][FinalW-1:0] row_min_q;
  logic [MaxLevels-1:0][FinalW-1:0] col_min_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_valid_q <= 1'b0;
      pass_lin_q   <= 1'b0;
    end else begin
      pass_valid_q <= in_valid;
      pass_lin_q   <= lin_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lin_valid_i) begin
      lin_min_q <= lin_i.minima;
    end
  end

  always_ff @(posedge clk_i) begin
    logic [MaxLevels-1:0][FinalW-1:0] column;
    for (int unsigned row = 0; row < Rows; row++) begin
      row_min_q[row] <= min16(final_metric_i[row*MaxLevels+:MaxLevels]);
    end
    for (int unsigned col = 0; col < MaxLevels; col++) begin
      column = {MaxLevels{FinalMax}};
      for (int unsigned row = 0; row < Rows; row++) begin
        column[row] = final_metric_i[row*MaxLevels+col];
      end
      col_min_q[col] <= min16(column);
    end
    pass_last_q <= in_last;
    pass_index_q <= lin_valid_i ? '0 : final_pass_i.pass;
    pass_info_q.re_last <= closing;
    pass_info_q.layer <= in_layer;
    pass_info_q.nt <= in_ctx.tok.job.nt;
    pass_info_q.modulation <= in_ctx.tok.job.modulation;
    pass_info_q.apriori_en <= in_ctx.tok.job.apriori_en;
    pass_info_q.clip <= in_ctx.clip;
    pass_info_q.clip_shift <= in_ctx.tok.job.clip_shift;
    pass_info_q.erase <= in_ctx.erase[in_layer];
    pass_info_q.erase_count <= 3'(erased_layers(in_ctx.erase, in_ctx.tok.job.nt));
    pass_info_q.k_out <= in_ctx.k_out;
    pass_info_q.la <= '0;
    pass_info_q.re_idx <= in_ctx.tok.re_idx;
    pass_info_q.jseq <= in_ctx.tok.job.jseq;
    pass_info_q.first_chunk <= in_ctx.tok.first_chunk;
    pass_info_q.last_chunk <= in_ctx.tok.last_chunk;
  end

  function automatic int unsigned erased_layers(logic [MaxLayers-1:0] erase, logic [2:0] nt);
    int unsigned count;
    count = 0;
    for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
      if (layer < int'(nt) && erase[layer]) begin
        count++;
      end
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Merge passes into per-PAM minima
  // ---------------------------------------------------------------------------

  logic [MaxLevels-1:0][FinalW-1:0] acc_i_q;
  logic [MaxLevels-1:0][FinalW-1:0] acc_q_q;
  logic [MaxLevels-1:0][FinalW-1:0] acc_i_next;
  logic [MaxLevels-1:0][FinalW-1:0] acc_q_next;
  logic layer_valid_q;
  layer_t layer_q;
  logic [1:0][MaxLevels-1:0][FinalW-1:0] layer_min_q;

  always_comb begin
    acc_i_next = acc_i_q;
    for (int unsigned level = 0; level < MaxLevels; level++) begin
      if (32'(pass_index_q) == level / Rows) begin
        acc_i_next[level] = row_min_q[level%Rows];
      end
      acc_q_next[level] = (pass_index_q == '0) ? col_min_q[level] :
          min2(acc_q_q[level], col_min_q[level]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pass_valid_q && !pass_lin_q) begin
      acc_i_q <= acc_i_next;
      acc_q_q <= acc_q_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      layer_valid_q <= 1'b0;
    end else begin
      layer_valid_q <= pass_valid_q && pass_last_q;
    end
  end

  // Pick the a priori bytes of the layer from the RE under way
  always_ff @(posedge clk_i) begin
    int unsigned q;
    q = int'(bits_per_sym(pass_info_q.modulation));
    layer_min_q[0] <= pass_lin_q ? lin_min_q[0] : acc_i_next;
    layer_min_q[1] <= pass_lin_q ? lin_min_q[1] : acc_q_next;
    layer_q <= pass_info_q;
    for (int unsigned b = 0; b < MaxBits; b++) begin
      layer_q.la[b] <= (b < q && pass_info_q.apriori_en) ?
          prior_q[8*(int'(pass_info_q.layer)*q+b)+:8] : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Minima per bit value, difference, scaling and output format
  // ---------------------------------------------------------------------------

  logic [4:0] bit_valid_q;
  layer_t [4:0] bit_info_q;
  logic [1:0][3:0][1:0][3:0][FinalW-1:0] quarter_min_q;  // [axis][axis bit][bit value][quarter]
  logic [1:0][3:0][1:0][FinalW-1:0] bit_min_q;  // [axis][axis bit][bit value]
  logic signed [1:0][3:0][MinDiffW-1:0] delta_q;
  logic signed [1:0][3:0][1:0][PartW-1:0] part_q;  // [axis][axis bit][hi/lo]
  logic signed [1:0][3:0][ValueW-1:0] value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bit_valid_q <= '0;
    end else begin
      bit_valid_q <= {bit_valid_q[3:0], layer_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    bit_info_q <= {bit_info_q[3:0], layer_q};
  end

  // Find the least metric with each bit value
  // Reduce the masked levels over two cycles to leave timing margin behind the
  // modulation decode.
  always_ff @(posedge clk_i) begin
    logic [MaxLevels-1:0][FinalW-1:0] members;
    for (int unsigned axis = 0; axis < 2; axis++) begin
      for (int unsigned m = 0; m < 4; m++) begin
        for (int unsigned value = 0; value < 2; value++) begin
          for (int unsigned level = 0; level < MaxLevels; level++) begin
            members[level] = LevelSets[layer_q.modulation][m][value][level] ?
                layer_min_q[axis][level] : FinalMax;
          end
          for (int unsigned quarter = 0; quarter < 4; quarter++) begin
            quarter_min_q[axis][m][value][quarter] <= min4(members[4*quarter+:4]);
          end
        end
      end
    end
  end

  // Merge the quarters
  always_ff @(posedge clk_i) begin
    for (int unsigned axis = 0; axis < 2; axis++) begin
      for (int unsigned m = 0; m < 4; m++) begin
        for (int unsigned value = 0; value < 2; value++) begin
          bit_min_q[axis][m][value] <= min4(quarter_min_q[axis][m][value]);
        end
      end
    end
  end

  // Subtract the bit-zero minimum
  always_ff @(posedge clk_i) begin
    for (int unsigned axis = 0; axis < 2; axis++) begin
      for (int unsigned m = 0; m < 4; m++) begin
        delta_q[axis][m] <= $signed({1'b0, bit_min_q[axis][m][1]}) -
            $signed({1'b0, bit_min_q[axis][m][0]});
      end
    end
  end

  // Multiply by K_out in two halves
  always_ff @(posedge clk_i) begin
    logic signed [MinDiffW-1:0] delta;
    logic signed [KoutW:0] gain;
    gain = $signed({1'b0, bit_info_q[2].k_out});
    for (int unsigned axis = 0; axis < 2; axis++) begin
      for (int unsigned m = 0; m < 4; m++) begin
        delta = delta_q[axis][m];
        part_q[axis][m][1] <= $signed(delta[MinDiffW-1:DeltaLowW]) * gain;
        part_q[axis][m][0] <= $signed({1'b0, delta[DeltaLowW-1:0]}) * gain;
      end
    end
  end

  // Round by 18 bits and subtract the a priori byte in the same sum
  always_ff @(posedge clk_i) begin
    logic signed [SumW-1:0] la;
    logic signed [SumW-1:0] sum;
    for (int unsigned axis = 0; axis < 2; axis++) begin
      for (int unsigned m = 0; m < 4; m++) begin
        la = SumW'($signed(bit_info_q[3].la[2*m+axis]));
        sum = (SumW'($signed(part_q[axis][m][1])) <<< DeltaLowW) +
            SumW'($signed(part_q[axis][m][0])) + SumW'(1 << 17) - (la <<< 18);
        value_q[axis][m] <= ValueW'(sum >>> 18);
      end
    end
  end

  // Clip, erase and saturate
  logic [MaxBits-1:0][LlrW-1:0] layer_bytes;

  always_comb begin
    logic signed [ValueW-1:0] value;
    logic [ValueW-1:0] magnitude;
    layer_bytes = '0;
    for (int unsigned b = 0; b < MaxBits; b++) begin
      magnitude = '0;
      value = value_q[b%2][b/2];
      if (bit_info_q[4].clip) begin
        magnitude = value[ValueW-1] ? ValueW'(-value) : ValueW'(value);
        magnitude = magnitude >> bit_info_q[4].clip_shift;
        value = value[ValueW-1] ? -$signed(magnitude) : $signed(magnitude);
      end
      if (bit_info_q[4].erase) begin
        layer_bytes[b] = '0;
      end else if (value > $signed(ValueW'(127))) begin
        layer_bytes[b] = 8'sd127;
      end else if (value < -$signed(ValueW'(127))) begin
        layer_bytes[b] = -8'sd127;
      end else begin
        layer_bytes[b] = LlrW'(value);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Queue the layers by RE slot, and assemble each RE for packing
  // ---------------------------------------------------------------------------

  // RE facts that the reads and the packer need
  typedef struct packed {
    logic [2:0] nt;
    vol_mod_e modulation;
    logic [5:0] count;
    logic [4:0] offset;
    logic first_chunk;
    logic last_chunk;
  } entry_t;

  // Word of the layer store on its way to the assembly
  typedef struct packed {
    logic [LayerW-1:0] layer;
    logic first;
    logic last;
    entry_t entry;
  } word_t;

  logic [MaxLayers-1:0] asm_done_q;
  logic rec_push;
  entry_t entry_in;
  entry_t [Slots-1:0] entry_q;
  entry_t [2**PtrW-1:0] entry_slots;
  logic [PtrW-1:0] rec_write_q;
  logic [SlotW-1:0] ready_count_q;
  logic [1:0] held_count_q;
  logic [PtrW-1:0] fetch_slot_q;
  logic [LayerW-1:0] fetch_layer_q;
  logic fetch_on_q;
  logic fetch_start;
  logic fetch;
  logic fetch_last;
  logic [LayerW-1:0] fetch_layer;
  word_t fetch_word;
  logic read_valid_q;
  word_t read_q;
  logic [MaxBits-1:0][LlrW-1:0] read_data;
  logic word_valid_q;
  word_t word_q;
  logic [MaxBits-1:0][LlrW-1:0] word_data_q;
  rec_t asm_q;
  logic [MaxLayers*MaxBits-1:0][LlrW-1:0] asm_next;
  logic asm_full_q;
  logic move;
  logic out_valid_q;
  rec_t out_q;

  assign rec_push = bit_valid_q[4] && bit_info_q[4].re_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asm_done_q <= '0;
    end else if (bit_valid_q[4]) begin
      asm_done_q <= rec_push ? '0 : (asm_done_q | (MaxLayers'(1) << bit_info_q[4].layer));
    end
  end

  // Byte count and offset of the RE in its first beat
  always_comb begin
    int unsigned count;
    count = int'(bit_info_q[4].nt) * int'(bits_per_sym(bit_info_q[4].modulation));
    entry_in.nt = bit_info_q[4].nt;
    entry_in.modulation = bit_info_q[4].modulation;
    entry_in.count = 6'(count);
    entry_in.offset = 5'(int'(bit_info_q[4].re_idx[4:0]) * count);
    entry_in.first_chunk = bit_info_q[4].first_chunk;
    entry_in.last_chunk = bit_info_q[4].last_chunk;
  end

  always_ff @(posedge clk_i) begin
    if (rec_push) begin
      entry_q[rec_write_q] <= entry_in;
    end
  end

  // Pad the entries to the slot range, so that no read passes their end
  assign entry_slots = (2 ** PtrW * $bits(entry_t))'(entry_q);

  // Read the layers of the oldest complete RE, one per cycle
  // At most two REs are between their first read and the packer, one in the assembly and
  // one in the output register, so that a word never reaches a full assembly.
  assign fetch_start = (ready_count_q != '0) && !fetch_on_q && (held_count_q < 2'd2 || rec_pop);
  assign fetch = fetch_start || fetch_on_q;
  assign fetch_layer = fetch_on_q ? fetch_layer_q : '0;
  assign fetch_last = fetch && (3'(fetch_layer) + 3'd1 >= entry_slots[fetch_slot_q].nt);
  assign fetch_word.layer = fetch_layer;
  assign fetch_word.first = !fetch_on_q;
  assign fetch_word.last = fetch_last;
  assign fetch_word.entry = entry_slots[fetch_slot_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_write_q   <= '0;
      ready_count_q <= '0;
      held_count_q  <= '0;
      fetch_slot_q  <= '0;
      fetch_layer_q <= '0;
      fetch_on_q    <= 1'b0;
    end else begin
      if (rec_push) begin
        rec_write_q <= (32'(rec_write_q) == Slots - 1) ? '0 : rec_write_q + 1'b1;
      end
      ready_count_q <= ready_count_q + SlotW'(rec_push) - SlotW'(fetch_start);
      held_count_q  <= held_count_q + 2'(fetch_start) - 2'(rec_pop);
      if (fetch_last) begin
        fetch_slot_q  <= (32'(fetch_slot_q) == Slots - 1) ? '0 : fetch_slot_q + 1'b1;
        fetch_layer_q <= '0;
        fetch_on_q    <= 1'b0;
      end else if (fetch) begin
        fetch_layer_q <= fetch_layer + 1'b1;
        fetch_on_q    <= 1'b1;
      end
    end
  end

  // Hold each layer in the word of its RE slot, so that the store fills in RE order while
  // the layers arrive in any order
  vol_ram_1r1w #(
      .Width(MaxBits * LlrW),
      .Depth(Slots * MaxLayers)
  ) u_layer_ram (
      .clk_i  (clk_i),
      .we_i   (bit_valid_q[4]),
      .waddr_i(WordAddrW'({rec_write_q, bit_info_q[4].layer})),
      .wdata_i(layer_bytes),
      .re_i   (fetch),
      .raddr_i(WordAddrW'({fetch_slot_q, fetch_layer})),
      .rdata_o(read_data)
  );

  // Register the read word before any logic
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      word_valid_q <= 1'b0;
      asm_full_q   <= 1'b0;
      out_valid_q  <= 1'b0;
    end else begin
      read_valid_q <= fetch;
      word_valid_q <= read_valid_q;
      asm_full_q   <= (asm_full_q && !move) || (word_valid_q && word_q.last);
      out_valid_q  <= move || (out_valid_q && !rec_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    read_q <= fetch_word;
    word_q <= read_q;
    word_data_q <= read_data;
  end

  // Place the word at the bytes of its layer
  always_comb begin
    int unsigned q;
    q = int'(bits_per_sym(word_q.entry.modulation));
    asm_next = word_q.first ? '0 : asm_q.data;
    for (int unsigned b = 0; b < MaxBits; b++) begin
      if (b < q) begin
        asm_next[int'(word_q.layer)*q+b] = word_data_q[b];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_valid_q) begin
      asm_q.data <= asm_next;
    end
    if (word_valid_q && word_q.last) begin
      asm_q.count <= word_q.entry.count;
      asm_q.offset <= word_q.entry.offset;
      asm_q.first_chunk <= word_q.entry.first_chunk;
      asm_q.last_chunk <= word_q.entry.last_chunk;
    end
  end

  // Hand the RE to the packer
  assign move = asm_full_q && (!out_valid_q || rec_pop);

  always_ff @(posedge clk_i) begin
    if (move) begin
      out_q <= asm_q;
    end
  end

  assign rec_valid_o = out_valid_q;
  assign rec_o = out_q;
  assign rec_pop = rec_valid_o && rec_ready_i;

  // Report the erased layers of each RE
  assign erase_valid_o = rec_push && (bit_info_q[4].erase_count != '0);
  assign erase_jseq_o = bit_info_q[4].jseq;
  assign erase_count_o = bit_info_q[4].erase_count;

`ifndef SYNTHESIS
  // Lane grid in whole rows
  initial begin
    assert (Cfg.lanes % MaxLevels == 0 && Cfg.lanes <= MaxPoints)
    else $error("vol_llr_out: lane count must be a multiple of 16 up to 256");
  end

  // Credit never overrun
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(reserved_q) <= Slots)
  else $error("vol_llr_out: more REs than the credit allows");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_push |-> 32'(ready_count_q) < Slots)
  else $error("vol_llr_out: RE queue overflow");

  // The assembly takes a word only while it is free, and the output holds until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni) word_valid_q |-> !asm_full_q || move)
  else $error("vol_llr_out: word reached a full assembly");
  assert property (@(posedge clk_i) disable iff (!rst_ni) move |-> !word_valid_q || word_q.first)
  else $error("vol_llr_out: RE handed on while its layers are still read");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(
      rec_o
  ))
  else $error("vol_llr_out: record changed before it was taken");

  // The a priori bytes of an RE are there when it starts
  assert property (@(posedge clk_i) disable iff (!rst_ni) opening |-> prior_valid_i)
  else $error("vol_llr_out: RE started without its a priori record");

  // Every pass of an RE carries the same token
  vol_re_tok_t open_tok_q;
  always_ff @(posedge clk_i) begin
    if (opening) begin
      open_tok_q <= in_ctx.tok;
    end
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_valid && open_q |-> in_ctx.tok == open_tok_q)
  else $error("vol_llr_out: passes of two REs interleaved");

  // A linear RE closes at its last layer
  assert property (@(posedge clk_i) disable iff (!rst_ni) lin_valid_i |-> lin_i.last == closing)
  else $error("vol_llr_out: linear RE closed at the wrong layer");

  // The lanes and the linear unit never deliver together
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(final_valid_i && lin_valid_i))
  else $error("vol_llr_out: final pass and linear layer in one cycle");

  // The minima stages advance with the layer
  assert property (@(posedge clk_i) disable iff (!rst_ni) layer_valid_q |=> bit_valid_q[0])
  else $error("vol_llr_out: layer lost before the quarter minima");
  assert property (@(posedge clk_i) disable iff (!rst_ni) bit_valid_q[0] |=> bit_valid_q[1])
  else $error("vol_llr_out: layer lost between the quarter and bit minima");

  // The two values of every used axis bit together cover the used levels
  logic [1:0][3:0][FinalW-1:0] least_either;
  always_comb begin
    for (int unsigned axis = 0; axis < 2; axis++) begin
      for (int unsigned m = 0; m < 4; m++) begin
        least_either[axis][m] = min2(bit_min_q[axis][m][0], bit_min_q[axis][m][1]);
      end
    end
  end
  for (genvar axis = 0; axis < 2; axis++) begin : g_cover_axis
    for (genvar m = 1; m < 4; m++) begin : g_cover_bit
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       bit_valid_q[1] && m <= int'(bit_info_q[1].modulation)
                       |-> least_either[axis][m] == least_either[axis][0])
      else $error("vol_llr_out: bit minima of axis %0d bit %0d miss a level", axis, m);
    end
  end

  // Every used level of a layer has a present path
  logic [4:0] used_levels;
  assign used_levels = levels_per_axis(layer_q.modulation);
  for (genvar axis = 0; axis < 2; axis++) begin : g_used_axis
    for (genvar level = 0; level < MaxLevels; level++) begin : g_used_level
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       layer_valid_q && level < used_levels |-> layer_min_q[axis][level] != FinalMax)
      else $error("vol_llr_out: axis %0d level %0d of a layer has no metric", axis, level);
    end
  end

  // Exactly one set of bytes per layer, all layers before the RE leaves
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bit_valid_q[4] |-> !asm_done_q[bit_info_q[4].layer])
  else $error("vol_llr_out: layer delivered twice");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rec_push |-> (asm_done_q | (MaxLayers'(1) << bit_info_q[4].layer))
                   == MaxLayers'((1 << bit_info_q[4].nt) - 1))
  else $error("vol_llr_out: RE left with a layer missing");

  // Track the slots that hold unread layers
  // A slot is taken by the first layer of its RE and freed by the read of its last layer.
  logic [Slots-1:0] slot_held_q;
  int unsigned slot_count_q;
  logic slot_take;
  assign slot_take = bit_valid_q[4] && asm_done_q == '0;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_held_q  <= '0;
      slot_count_q <= 0;
    end else begin
      if (fetch_last) begin
        slot_held_q[fetch_slot_q] <= 1'b0;
      end
      if (slot_take) begin
        slot_held_q[rec_write_q] <= 1'b1;
      end
      slot_count_q <= slot_count_q + 32'(slot_take) - 32'(fetch_last);
    end
  end

  // No slot written while it holds unread layers, and no more REs than slots
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_take |-> !slot_held_q[rec_write_q])
  else $error("vol_llr_out: RE written into slot %0d with unread layers", rec_write_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_count_q <= Slots)
  else $error("vol_llr_out: %0d REs in a queue of %0d slots", slot_count_q, Slots);
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch |-> slot_held_q[fetch_slot_q])
  else $error("vol_llr_out: layers read from a free slot");
`endif

endmodule
