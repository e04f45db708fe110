// LLR packer harness

module vol_llr_pack_harness
  import vol_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic rec_valid_i,
    input logic [BeatBytes-1:0] rec_mark_i,
    input logic [5:0] rec_count_i,
    input logic [4:0] rec_offset_i,
    input logic rec_first_i,
    input logic rec_last_i,
    input logic beat_ready_i
);

  typedef struct packed {
    logic [BeatBytes-1:0][7:0] data;
    logic [5:0] count;
    logic [4:0] offset;
    logic first_chunk;
    logic last_chunk;
  } rec_t;

  rec_t rec;
  logic rec_ready;
  logic beat_valid;
  vol_wr_beat_t beat;

  // Carry one bit a byte, which is all that the marked byte needs
  logic [BeatBytes-1:0][7:0] rec_data;

  always_comb begin
    for (int i = 0; i < BeatBytes; i++) begin
      rec_data[i] = 8'(rec_mark_i[i]);
    end
  end

  assign rec = '{
          data: rec_data,
          count: rec_count_i,
          offset: rec_offset_i,
          first_chunk: rec_first_i,
          last_chunk: rec_last_i
      };

  vol_llr_pack #(
      .rec_t (rec_t),
      .beat_t(vol_wr_beat_t)
  ) u_pack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rec_valid_i (rec_valid_i),
      .rec_ready_o (rec_ready),
      .rec_i       (rec),
      .beat_valid_o(beat_valid),
      .beat_ready_i(beat_ready_i),
      .beat_o      (beat)
  );

endmodule
