// Search contexts, lane drive and partial sums

module vol_trellis_search
  import vol_pkg::*;
  import vol_trellis_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic re_valid_i,
    output logic re_ready_o,
    input vol_re_cost_t re_i,
    input logic tab_valid_i,
    input vol_tab_line_t tab_i,
    input logic llr_credit_i,
    output logic idle_o,
    output logic pass_valid_o,
    output vol_pass_t pass_o,
    output vol_lane_in_t [Cfg.lanes-1:0] lane_o,
    output logic [Cfg.lanes-1:0] absent_o,
    output logic last_depth_o,
    output vol_sel_head_t sel_head_o,
    output vol_last_head_t last_head_o,
    output vol_tr_meta_t meta_o,
    input logic select_valid_i,
    input vol_tr_meta_t select_meta_i,
    input vol_surv_t [TrSlots-1:0] select_surv_i,
    input logic release_i,
    output vol_llr_ctx_t [TrContexts-1:0] llr_ctx_o
);

  logic set_valid;
  vol_tr_meta_t set_meta;
  vol_tr_lane_set_t set_data;
  logic fac_we;
  logic [TrCtxW+TrPairW-1:0] fac_addr;
  vol_tr_fac_t [1:0] fac_data;

  vol_trellis_drive #(
      .Cfg(Cfg)
  ) u_drive (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .re_valid_i  (re_valid_i),
      .re_ready_o  (re_ready_o),
      .re_i        (re_i),
      .tab_valid_i (tab_valid_i),
      .tab_i       (tab_i),
      .llr_credit_i(llr_credit_i),
      .idle_o      (idle_o),
      .pass_valid_o(pass_valid_o),
      .pass_o      (pass_o),
      .lane_o      (lane_o),
      .absent_o    (absent_o),
      .last_depth_o(last_depth_o),
      .sel_head_o  (sel_head_o),
      .last_head_o (last_head_o),
      .meta_o      (meta_o),
      .set_valid_i (set_valid),
      .set_meta_i  (set_meta),
      .set_i       (set_data),
      .fac_we_o    (fac_we),
      .fac_addr_o  (fac_addr),
      .fac_o       (fac_data),
      .release_i   (release_i),
      .llr_ctx_o   (llr_ctx_o)
  );

  vol_trellis_mac u_mac (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (select_valid_i),
      .in_meta_i  (select_meta_i),
      .in_surv_i  (select_surv_i),
      .fac_we_i   (fac_we),
      .fac_addr_i (fac_addr),
      .fac_i      (fac_data),
      .set_valid_o(set_valid),
      .set_meta_o (set_meta),
      .set_o      (set_data)
  );

endmodule
