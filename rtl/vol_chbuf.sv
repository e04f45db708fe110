// Factor buffer

module vol_chbuf
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic wr_valid_i,
    output logic wr_ready_o,
    input vol_chb_wr_t wr_i,
    input logic const_valid_i,
    output logic const_ready_o,
    input vol_chb_const_t const_i,
    input logic re_valid_i,
    output logic re_ready_o,
    input vol_re_t re_i,
    output logic re_valid_o,
    input logic re_ready_i,
    output vol_re_est_t re_o,
    output logic release_valid_o,
    output logic release_half_o
);

endmodule
