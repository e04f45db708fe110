// DMA read path harness

module vol_dma_rd_harness
  import vol_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [3:0] rd_valid_i,
    input vol_rd_cmd_t [3:0] rd_i,
    input logic [3:0] rec_ready_i,
    input logic [15:0] poison_i,
    input logic ar_ready_i,
    input logic r_valid_i,
    input logic r_err_i,
    input logic r_last_i,
    input logic evt_room_i
);

  // Allow four bursts outstanding
  function automatic vol_cfg_t small_cfg();
    vol_cfg_t cfg;
    cfg = VolCfgDefault;
    cfg.max_outstanding = 4;
    return cfg;
  endfunction

  localparam vol_cfg_t Cfg = small_cfg();

  logic [3:0] rd_ready;
  logic [3:0] rec_valid;
  vol_rd_rec_t [3:0] rec;
  logic ar_valid;
  logic [AddrW-1:0] ar_addr;
  logic [7:0] ar_len;
  logic r_ready;
  logic err_valid;
  logic [JobSeqW-1:0] err_jseq;
  logic [AddrW-1:0] err_addr;

  vol_dma_rd #(
      .Cfg(Cfg)
  ) u_rd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rd_valid_i (rd_valid_i),
      .rd_ready_o (rd_ready),
      .rd_i       (rd_i),
      .rec_valid_o(rec_valid),
      .rec_ready_i(rec_ready_i),
      .rec_o      (rec),
      .poison_i   (poison_i),
      .ar_valid_o (ar_valid),
      .ar_ready_i (ar_ready_i),
      .ar_addr_o  (ar_addr),
      .ar_len_o   (ar_len),
      .r_valid_i  (r_valid_i),
      .r_ready_o  (r_ready),
      .r_data_i   ('0),
      .r_err_i    (r_err_i),
      .r_last_i   (r_last_i),
      .evt_room_i (evt_room_i),
      .err_valid_o(err_valid),
      .err_jseq_o (err_jseq),
      .err_addr_o (err_addr)
  );

endmodule
