// AXI4 memory master

module vol_dma
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault,
    parameter type axi_req_t = vol_axi_req_t,
    parameter type axi_rsp_t = vol_axi_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    output axi_req_t axi_req_o,
    input axi_rsp_t axi_rsp_i,
    input logic [3:0] rd_valid_i,
    output logic [3:0] rd_ready_o,
    input vol_rd_cmd_t [3:0] rd_i,
    input logic wr_valid_i,
    output logic wr_ready_o,
    input vol_wr_cmd_t wr_i,
    input logic beat_valid_i,
    output logic beat_ready_o,
    input vol_wr_beat_t beat_i,
    output logic [3:0] rec_valid_o,
    input logic [3:0] rec_ready_i,
    output vol_rd_rec_t [3:0] rec_o,
    output logic evt_valid_o,
    output vol_dma_evt_t evt_o
);

endmodule
