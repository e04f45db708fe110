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
    input logic re_valid_i,
    input vol_re_t re_i,
    input logic re_ready_i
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
  logic re_ready;
  logic re_valid;
  vol_re_est_t re;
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
      .re_valid_i     (re_valid_i),
      .re_ready_o     (re_ready),
      .re_i           (re_i),
      .re_valid_o     (re_valid),
      .re_ready_i     (re_ready_i),
      .re_o           (re),
      .release_valid_o(release_valid),
      .release_half_o (release_half)
  );

endmodule
