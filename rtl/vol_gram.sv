// Gram matrix and matched filter

module vol_gram
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic hdr_valid_i,
    output logic hdr_ready_o,
    input vol_grp_hdr_t hdr_i,
    input logic est_valid_i,
    output logic est_ready_o,
    input vol_est_raw_t est_i,
    output logic hdr_valid_o,
    input logic hdr_ready_i,
    output vol_grp_hdr_t hdr_o,
    output logic gram_valid_o,
    input logic gram_ready_i,
    output vol_gram_t gram_o,
    input logic re_valid_i,
    output logic re_ready_o,
    input vol_re_t re_i,
    output logic re_valid_o,
    input logic re_ready_i,
    output vol_re_mf_t re_o,
    output logic chb_rd_valid_o,
    input logic chb_rd_ready_i,
    output vol_chb_rd_t chb_rd_o,
    input logic chb_rsp_valid_i,
    input vol_chb_hs_t chb_rsp_i
);

  // Scale the channel and form the loaded Gram matrix
  vol_gram_prep #(
      .Cfg(Cfg)
  ) u_prep (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .hdr_valid_i (hdr_valid_i),
      .hdr_ready_o (hdr_ready_o),
      .hdr_i       (hdr_i),
      .est_valid_i (est_valid_i),
      .est_ready_o (est_ready_o),
      .est_i       (est_i),
      .hdr_valid_o (hdr_valid_o),
      .hdr_ready_i (hdr_ready_i),
      .hdr_o       (hdr_o),
      .gram_valid_o(gram_valid_o),
      .gram_ready_i(gram_ready_i),
      .gram_o      (gram_o)
  );

  // Apply the matched filter per RE
  vol_gram_mf #(
      .Cfg(Cfg)
  ) u_mf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .re_valid_i     (re_valid_i),
      .re_ready_o     (re_ready_o),
      .re_i           (re_i),
      .re_valid_o     (re_valid_o),
      .re_ready_i     (re_ready_i),
      .re_o           (re_o),
      .chb_rd_valid_o (chb_rd_valid_o),
      .chb_rd_ready_i (chb_rd_ready_i),
      .chb_rd_o       (chb_rd_o),
      .chb_rsp_valid_i(chb_rsp_valid_i),
      .chb_rsp_i      (chb_rsp_i)
  );

endmodule
