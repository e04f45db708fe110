// Trellis drive harness

module vol_trellis_drive_harness
  import vol_pkg::*;
  import vol_trellis_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic re_valid_i,
    input vol_re_cost_t re_i,
    input logic llr_credit_i,
    input logic set_valid_i,
    input vol_tr_meta_t set_meta_i,
    input vol_tr_lane_set_t set_i,
    input logic release_i
);

  // Drive 64 lanes, the lane count of the layout build
  localparam vol_cfg_t Cfg = VolCfgLayout;

  logic re_ready;
  logic idle;
  logic pass_valid;
  vol_pass_t pass;
  vol_lane_in_t [Cfg.lanes-1:0] lane;
  logic [Cfg.lanes-1:0] absent;
  logic last_depth;
  vol_sel_head_t sel_head;
  vol_last_head_t last_head;
  vol_tr_meta_t meta;
  logic fac_we;
  logic [TrCtxW+TrPairW-1:0] fac_addr;
  vol_tr_fac_t [1:0] fac;
  vol_llr_ctx_t [TrContexts-1:0] llr_ctx;

  vol_trellis_drive #(
      .Cfg(Cfg)
  ) u_drive (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .re_valid_i  (re_valid_i),
      .re_ready_o  (re_ready),
      .re_i        (re_i),
      .llr_credit_i(llr_credit_i),
      .idle_o      (idle),
      .pass_valid_o(pass_valid),
      .pass_o      (pass),
      .lane_o      (lane),
      .absent_o    (absent),
      .last_depth_o(last_depth),
      .sel_head_o  (sel_head),
      .last_head_o (last_head),
      .meta_o      (meta),
      .set_valid_i (set_valid_i),
      .set_meta_i  (set_meta_i),
      .set_i       (set_i),
      .fac_we_o    (fac_we),
      .fac_addr_o  (fac_addr),
      .fac_o       (fac),
      .release_i   (release_i),
      .llr_ctx_o   (llr_ctx)
  );

endmodule
