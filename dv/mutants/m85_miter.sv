// Miter of mutant m85

module m85_miter
  import vol_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic final_valid_i,
    input vol_pass_t final_pass_i,
    input vol_llr_ctx_t final_ctx_i,
    input logic [MaxLevels-1:0][FinalW-1:0] final_metric_i,
    input logic lin_valid_i,
    input vol_llr_ctx_t lin_ctx_i,
    input logic [LayerW-1:0] lin_layer_i,
    input logic lin_last_i,
    input logic [1:0][MaxLevels-1:0][FinalW-1:0] lin_minima_i,
    input logic prior_valid_i,
    input logic [DataW-1:0] prior_i,
    input logic beat_ready_i,
    input logic [MaxBits-1:0][LlrW-1:0] layer_word_i
);

  // Run the smallest lane grid, because the assembly does not depend on the lane count
  function automatic vol_cfg_t smallest_cfg();
    vol_cfg_t cfg;
    cfg = VolCfgDefault;
    cfg.lanes = MaxLevels;
    return cfg;
  endfunction

  localparam vol_cfg_t Cfg = smallest_cfg();
  localparam int unsigned Slots = LaneReInFlight + 5;
  localparam int unsigned Bytes = MaxLayers * MaxBits;

  typedef struct packed {
    logic [MaxLayers*MaxBits-1:0][LlrW-1:0] data;
    logic [5:0] count;
    logic [4:0] offset;
    logic first_chunk;
    logic last_chunk;
  } llr_rec_t;

  typedef struct packed {
    vol_llr_ctx_t ctx;
    logic [LayerW-1:0] layer;
    logic last;
    logic [1:0][MaxLevels-1:0][FinalW-1:0] minima;
  } lin_layer_t;

  lin_layer_t lin;

  assign lin = '{ctx: lin_ctx_i, layer: lin_layer_i, last: lin_last_i, minima: lin_minima_i};

  // ---------------------------------------------------------------------------
  // Gold and mutated copies
  // ---------------------------------------------------------------------------

  logic gold_close;
  logic gold_prior_pop;
  logic gold_rec_valid;
  logic gold_rec_ready;
  llr_rec_t gold_rec;
  logic gold_credit;
  logic gold_erase_valid;
  logic [JobSeqW-1:0] gold_erase_jseq;
  logic [2:0] gold_erase_count;
  logic gold_beat_valid;
  vol_wr_beat_t gold_beat;

  logic gate_close;
  logic gate_prior_pop;
  logic gate_rec_valid;
  logic gate_rec_ready;
  llr_rec_t gate_rec;
  logic gate_credit;
  logic gate_erase_valid;
  logic [JobSeqW-1:0] gate_erase_jseq;
  logic [2:0] gate_erase_count;
  logic gate_beat_valid;
  vol_wr_beat_t gate_beat;

  vol_llr_out #(
      .Cfg  (Cfg),
      .rec_t(llr_rec_t),
      .lin_t(lin_layer_t)
  ) gold_out (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .final_valid_i (final_valid_i),
      .final_pass_i  (final_pass_i),
      .final_ctx_i   (final_ctx_i),
      .final_metric_i(final_metric_i),
      .final_close_o (gold_close),
      .lin_valid_i   (lin_valid_i),
      .lin_i         (lin),
      .prior_valid_i (prior_valid_i),
      .prior_i       (prior_i),
      .prior_pop_o   (gold_prior_pop),
      .rec_valid_o   (gold_rec_valid),
      .rec_ready_i   (gold_rec_ready),
      .rec_o         (gold_rec),
      .re_credit_o   (gold_credit),
      .erase_valid_o (gold_erase_valid),
      .erase_jseq_o  (gold_erase_jseq),
      .erase_count_o (gold_erase_count)
  );

  vol_llr_pack #(
      .Cfg   (Cfg),
      .rec_t (llr_rec_t),
      .beat_t(vol_wr_beat_t)
  ) gold_pack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rec_valid_i (gold_rec_valid),
      .rec_ready_o (gold_rec_ready),
      .rec_i       (gold_rec),
      .beat_valid_o(gold_beat_valid),
      .beat_ready_i(beat_ready_i),
      .beat_o      (gold_beat)
  );

  vol_llr_out_gate #(
      .Cfg  (Cfg),
      .rec_t(llr_rec_t),
      .lin_t(lin_layer_t)
  ) gate_out (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .final_valid_i (final_valid_i),
      .final_pass_i  (final_pass_i),
      .final_ctx_i   (final_ctx_i),
      .final_metric_i(final_metric_i),
      .final_close_o (gate_close),
      .lin_valid_i   (lin_valid_i),
      .lin_i         (lin),
      .prior_valid_i (prior_valid_i),
      .prior_i       (prior_i),
      .prior_pop_o   (gate_prior_pop),
      .rec_valid_o   (gate_rec_valid),
      .rec_ready_i   (gate_rec_ready),
      .rec_o         (gate_rec),
      .re_credit_o   (gate_credit),
      .erase_valid_o (gate_erase_valid),
      .erase_jseq_o  (gate_erase_jseq),
      .erase_count_o (gate_erase_count)
  );

  vol_llr_pack #(
      .Cfg   (Cfg),
      .rec_t (llr_rec_t),
      .beat_t(vol_wr_beat_t)
  ) gate_pack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rec_valid_i (gate_rec_valid),
      .rec_ready_o (gate_rec_ready),
      .rec_i       (gate_rec),
      .beat_valid_o(gate_beat_valid),
      .beat_ready_i(beat_ready_i),
      .beat_o      (gate_beat)
  );

  // ---------------------------------------------------------------------------
  // Start state and input rules
  // ---------------------------------------------------------------------------

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // Count the REs opened and not yet taken by the packer, from the ports
  logic rec_pop;
  logic [5:0] open_count_q;

  assign rec_pop = gold_rec_valid && gold_rec_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_count_q <= '0;
    end else begin
      open_count_q <= open_count_q + 6'(gold_prior_pop) - 6'(rec_pop);
    end
  end

  // Compare every register that the mutated line cannot reach
  logic same_state;

  always_comb begin
    same_state = gold_out.open_q == gate_out.open_q && gold_out.layers_q == gate_out.layers_q &&
        gold_out.reserved_q == gate_out.reserved_q && gold_out.prior_q == gate_out.prior_q &&
        gold_out.pass_valid_q == gate_out.pass_valid_q &&
        gold_out.pass_lin_q == gate_out.pass_lin_q &&
        gold_out.pass_last_q == gate_out.pass_last_q &&
        gold_out.pass_info_q == gate_out.pass_info_q &&
        gold_out.layer_valid_q == gate_out.layer_valid_q &&
        gold_out.layer_q == gate_out.layer_q &&
        gold_out.bit_valid_q == gate_out.bit_valid_q &&
        gold_out.bit_info_q == gate_out.bit_info_q &&
        gold_out.asm_done_q == gate_out.asm_done_q &&
        gold_out.entry_q == gate_out.entry_q &&
        gold_out.rec_write_q == gate_out.rec_write_q &&
        gold_out.ready_count_q == gate_out.ready_count_q &&
        gold_out.held_count_q == gate_out.held_count_q &&
        gold_out.fetch_slot_q == gate_out.fetch_slot_q &&
        gold_out.fetch_layer_q == gate_out.fetch_layer_q &&
        gold_out.fetch_on_q == gate_out.fetch_on_q &&
        gold_out.read_valid_q == gate_out.read_valid_q &&
        gold_out.read_q == gate_out.read_q &&
        gold_out.word_valid_q == gate_out.word_valid_q &&
        gold_out.word_q == gate_out.word_q &&
        gold_out.word_data_q == gate_out.word_data_q &&
        gold_out.asm_q.count == gate_out.asm_q.count &&
        gold_out.asm_q.offset == gate_out.asm_q.offset &&
        gold_out.asm_q.first_chunk == gate_out.asm_q.first_chunk &&
        gold_out.asm_q.last_chunk == gate_out.asm_q.last_chunk &&
        gold_out.asm_full_q == gate_out.asm_full_q &&
        gold_out.out_valid_q == gate_out.out_valid_q &&
        gold_out.out_q.count == gate_out.out_q.count &&
        gold_out.out_q.offset == gate_out.out_q.offset &&
        gold_out.out_q.first_chunk == gate_out.out_q.first_chunk &&
        gold_out.out_q.last_chunk == gate_out.out_q.last_chunk &&
        gold_pack.cur_data_q == gate_pack.cur_data_q &&
        gold_pack.cur_strb_q == gate_pack.cur_strb_q &&
        gold_pack.cur_ptr_q == gate_pack.cur_ptr_q &&
        gold_pack.in_chunk_q == gate_pack.in_chunk_q &&
        gold_pack.out_valid_q == gate_pack.out_valid_q &&
        gold_pack.out_q == gate_pack.out_q &&
        gold_pack.spill_valid_q == gate_pack.spill_valid_q &&
        gold_pack.spill_q == gate_pack.spill_q;
  end

  // Start both copies in reset from the same state
  always_comb begin
    assume_start_in_reset : assume (!init_q || !rst_ni);
    assume_same_start :
    assume (!init_q || (same_state &&
      gold_out.asm_q.data == gate_out.asm_q.data && gold_out.out_q.data == gate_out.out_q.data));
  end

  // Open an RE only while fewer than Slots REs are open or queued (the credit)
  always_comb begin
    assume_credit : assume (!gold_prior_pop || open_count_q < 6'(Slots) || rec_pop);
  end

  // ---------------------------------------------------------------------------
  // Queue of complete REs and the reads of their layers
  // ---------------------------------------------------------------------------

  // Bytes of a number of layers
  function automatic logic [5:0] layer_bytes(logic [2:0] layers, vol_mod_e modulation);
    return 6'(layers) * 6'(bits_per_sym(modulation));
  endfunction

  // Count the REs ahead of the queue and those read from it and not yet popped
  logic [3:0] front;
  logic [2:0] held;
  logic [5:0] live;
  logic ring_ok;
  logic entries_ok;

  always_comb begin
    front = 4'(gold_out.open_q) + 4'(gold_out.pass_valid_q && gold_out.pass_info_q.re_last) +
        4'(gold_out.layer_valid_q && gold_out.layer_q.re_last);
    for (int k = 0; k < 5; k++) begin
      front += 4'(gold_out.bit_valid_q[k] && gold_out.bit_info_q[k].re_last);
    end
    held = 3'(gold_out.fetch_on_q) + 3'(gold_out.read_valid_q && gold_out.read_q.last) +
        3'(gold_out.word_valid_q && gold_out.word_q.last) + 3'(gold_out.asm_full_q) +
        3'(gold_out.out_valid_q);
    live = 6'(gold_out.ready_count_q) + 6'(gold_out.fetch_on_q);
  end

  // Find the write slot from the read slot and the REs behind it
  always_comb begin
    logic [5:0] slot;
    slot = 6'(gold_out.fetch_slot_q) + live;
    if (slot >= 6'(Slots)) begin
      slot -= 6'(Slots);
    end
    ring_ok = 6'(gold_out.rec_write_q) < 6'(Slots) && 6'(gold_out.fetch_slot_q) < 6'(Slots) &&
        live <= 6'(Slots) && 6'(gold_out.rec_write_q) == slot;
  end

  // Check the byte count of every slot that holds an RE not yet read in full
  always_comb begin
    logic [5:0] distance;
    entries_ok = 1'b1;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      distance = 6'(slot) - 6'(gold_out.fetch_slot_q);
      if (6'(slot) < 6'(gold_out.fetch_slot_q)) begin
        distance += 6'(Slots);
      end
      if (distance < live && gold_out.entry_q[slot].count != layer_bytes(
              gold_out.entry_q[slot].nt, gold_out.entry_q[slot].modulation
          )) begin
        entries_ok = 1'b0;
      end
    end
  end

  // Place every opened RE in exactly one stage
  always_comb assert (open_count_q == 6'(gold_out.reserved_q));
  always_comb assert (6'(gold_out.reserved_q) <= 6'(Slots));
  always_comb
    assert (6'(gold_out.reserved_q) == 6'(front) + 6'(gold_out.ready_count_q) +
      6'(gold_out.held_count_q));
  always_comb
    assert (!gold_out.pass_valid_q || !gold_out.pass_info_q.re_last || gold_out.pass_last_q);
  always_comb assert (3'(gold_out.held_count_q) == held);
  always_comb assert (gold_out.held_count_q <= 2'd2);
  always_comb assert (ring_ok);
  always_comb assert (entries_ok);

  // Read the layers of one RE in order, back to back, from a slot that holds still
  always_comb
    assert (!gold_out.fetch_on_q ||
      (gold_out.read_valid_q && !gold_out.read_q.last &&
       gold_out.fetch_layer_q == gold_out.read_q.layer + 2'd1 &&
       gold_out.entry_q[gold_out.fetch_slot_q] == gold_out.read_q.entry));
  always_comb assert (!gold_out.read_valid_q || gold_out.read_q.last || gold_out.fetch_on_q);
  always_comb
    assert (!gold_out.read_valid_q || gold_out.read_q.first || (gold_out.word_valid_q &&
      !gold_out.word_q.last && gold_out.read_q.layer == gold_out.word_q.layer + 2'd1 &&
      gold_out.read_q.entry == gold_out.word_q.entry));
  always_comb
    assert (!gold_out.word_valid_q || gold_out.word_q.last ||
      (gold_out.read_valid_q && !gold_out.read_q.first));
  always_comb
    assert (!gold_out.read_valid_q || !gold_out.read_q.first || gold_out.read_q.layer == '0);
  always_comb
    assert (!gold_out.word_valid_q || !gold_out.word_q.first || gold_out.word_q.layer == '0);
  always_comb
    assert (!gold_out.read_valid_q ||
      !gold_out.read_q.last || 3'(gold_out.read_q.layer) + 3'd1 >= gold_out.read_q.entry.nt);
  always_comb
    assert (!gold_out.word_valid_q ||
      !gold_out.word_q.last || 3'(gold_out.word_q.layer) + 3'd1 >= gold_out.word_q.entry.nt);
  always_comb
    assert (!gold_out.read_valid_q || gold_out.read_q.entry.count == layer_bytes(
        gold_out.read_q.entry.nt, gold_out.read_q.entry.modulation
    ));
  always_comb
    assert (!gold_out.word_valid_q || gold_out.word_q.entry.count == layer_bytes(
        gold_out.word_q.entry.nt, gold_out.word_q.entry.modulation
    ));

  // A word reaches the assembly only while it is free or handed on
  always_comb assert (!gold_out.word_valid_q || !gold_out.asm_full_q || gold_out.move);

  // ---------------------------------------------------------------------------
  // Bytes in which the two assemblies may differ
  // ---------------------------------------------------------------------------

  // Track the end of the last layer placed, past which the mutated copy may hold a byte
  logic [5:0] layer_end_q;

  always_ff @(posedge clk_i) begin
    if (gold_out.word_valid_q) begin
      layer_end_q <=
          layer_bytes(3'(gold_out.word_q.layer) + 3'd1, gold_out.word_q.entry.modulation);
    end
  end

  logic asm_ok;
  logic out_ok;

  always_comb begin
    asm_ok = 1'b1;
    out_ok = 1'b1;
    for (int unsigned b = 0; b < Bytes; b++) begin
      if (6'(b) < layer_end_q && gold_out.asm_q.data[b] != gate_out.asm_q.data[b]) begin
        asm_ok = 1'b0;
      end
      if (6'(b) < gold_out.out_q.count && gold_out.out_q.data[b] != gate_out.out_q.data[b]) begin
        out_ok = 1'b0;
      end
    end
  end

  // Keep the difference past the bytes that the packer takes
  always_comb assert (asm_ok);
  always_comb assert (!gold_out.asm_full_q || layer_end_q >= gold_out.asm_q.count);
  always_comb assert (out_ok);
  always_comb
    assert (!gold_out.word_valid_q || gold_out.word_q.first || layer_end_q >= layer_bytes(
        3'(gold_out.word_q.layer), gold_out.word_q.entry.modulation
    ));

  // Reach a record that differs in the byte past its count, and a beat after it
  logic parted_q;
  logic parted_take;

  assign parted_take = rec_pop && gold_rec.data != gate_rec.data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parted_q <= 1'b0;
    end else if (parted_take) begin
      parted_q <= 1'b1;
    end
  end

  always_comb begin
    cover_parted_take : cover (parted_take);
    cover_beat_after : cover (parted_q && gold_beat_valid && beat_ready_i);
  end

  // ---------------------------------------------------------------------------
  // Equal ports and state
  // ---------------------------------------------------------------------------

  always_comb assert (same_state);
  always_comb assert (gold_beat_valid == gate_beat_valid && gold_beat == gate_beat);
  always_comb
    assert (gold_close == gate_close && gold_prior_pop == gate_prior_pop &&
      gold_credit == gate_credit && gold_erase_valid == gate_erase_valid &&
      gold_erase_jseq == gate_erase_jseq && gold_erase_count == gate_erase_count &&
      gold_rec_valid == gate_rec_valid && gold_rec_ready == gate_rec_ready);

endmodule
