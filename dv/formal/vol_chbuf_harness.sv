// Factor buffer harness

module vol_chbuf_harness
  import vol_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic wr_valid_i,
    input vol_chb_wr_t wr_i,
    input logic const_valid_i,
    input vol_chb_const_t const_i,
    input logic hs_rd_valid_i,
    input vol_chb_rd_t hs_rd_i,
    input logic mf_rd_valid_i,
    input vol_chb_rd_t mf_rd_i,
    input logic llr_rd_valid_i,
    input vol_chb_rd_t llr_rd_i
);

  // Hold four estimates a group
  function automatic vol_cfg_t small_cfg();
    vol_cfg_t cfg;
    cfg = VolCfgDefault;
    cfg.group_sc = 4;
    return cfg;
  endfunction

  localparam vol_cfg_t Cfg = small_cfg();

  logic wr_ready;
  logic const_ready;
  logic hs_rd_ready;
  logic hs_rsp_valid;
  vol_chb_hs_t hs_rsp;
  logic mf_rd_ready;
  logic mf_rsp_valid;
  vol_chb_fac_t mf_rsp;
  logic llr_rd_ready;
  logic llr_rsp_valid;
  vol_chb_fac_t llr_rsp;
  logic release_valid;
  logic release_half;

  vol_chbuf #(
      .Cfg(Cfg)
  ) u_chbuf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wr_valid_i     (wr_valid_i),
      .wr_ready_o     (wr_ready),
      .wr_i           (wr_i),
      .const_valid_i  (const_valid_i),
      .const_ready_o  (const_ready),
      .const_i        (const_i),
      .hs_rd_valid_i  (hs_rd_valid_i),
      .hs_rd_ready_o  (hs_rd_ready),
      .hs_rd_i        (hs_rd_i),
      .hs_rsp_valid_o (hs_rsp_valid),
      .hs_rsp_o       (hs_rsp),
      .mf_rd_valid_i  (mf_rd_valid_i),
      .mf_rd_ready_o  (mf_rd_ready),
      .mf_rd_i        (mf_rd_i),
      .mf_rsp_valid_o (mf_rsp_valid),
      .mf_rsp_o       (mf_rsp),
      .llr_rd_valid_i (llr_rd_valid_i),
      .llr_rd_ready_o (llr_rd_ready),
      .llr_rd_i       (llr_rd_i),
      .llr_rsp_valid_o(llr_rsp_valid),
      .llr_rsp_o      (llr_rsp),
      .release_valid_o(release_valid),
      .release_half_o (release_half)
  );

endmodule
