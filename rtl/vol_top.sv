// Volery-MIMO detector top level

module vol_top
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault,
    parameter type apb_req_t = vol_apb_req_t,
    parameter type apb_rsp_t = vol_apb_rsp_t,
    parameter type axi_req_t = vol_axi_req_t,
    parameter type axi_rsp_t = vol_axi_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,
    output logic     irq_o
);

  // Reset release synchronizer
  logic rst_n;

  vol_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ---------------------------------------------------------------------------
  // Control streams
  // ---------------------------------------------------------------------------

  logic csr_seq_job_valid;
  logic csr_seq_job_ready;
  vol_job_t csr_seq_job;

  logic seq_job_start_valid;
  vol_job_start_t seq_job_start;
  logic seq_job_end_valid;
  vol_job_end_t seq_job_end;
  logic seq_busy;

  logic [JobSeqW-1:0] seq_mon_rec_jseq;
  vol_status_rec_t mon_seq_rec;
  logic seq_mon_stop_valid;
  logic [JobSeqW-1:0] seq_mon_stop_jseq;
  logic llr_last_beat;

  logic [7:0] csr_mon_clear;
  logic [7:0][31:0] mon_csr_count;

  // ---------------------------------------------------------------------------
  // Memory master streams
  // ---------------------------------------------------------------------------

  logic [3:0] seq_dma_rd_valid;
  logic [3:0] seq_dma_rd_ready;
  vol_rd_cmd_t [3:0] seq_dma_rd;

  logic seq_dma_wr_valid;
  logic seq_dma_wr_ready;
  vol_llr_cmd_t seq_dma_wr;
  logic seq_dma_stat_valid;
  logic seq_dma_stat_ready;
  vol_stat_cmd_t seq_dma_stat;

  logic dma_seq_evt_valid;
  vol_dma_evt_t dma_seq_evt;

  logic [3:0] dma_rec_valid;
  logic [3:0] dma_rec_ready;
  vol_rd_rec_t [3:0] dma_rec;

  logic llr_dma_beat_valid;
  logic llr_dma_beat_ready;
  vol_wr_beat_t llr_dma_beat;

  // ---------------------------------------------------------------------------
  // Preparation streams
  // ---------------------------------------------------------------------------

  logic seq_ingest_prep_valid;
  logic seq_ingest_prep_ready;
  vol_prep_cmd_t seq_ingest_prep;

  logic ingest_gram_hdr_valid;
  logic ingest_gram_hdr_ready;
  vol_grp_hdr_t ingest_gram_hdr;

  logic ingest_gram_est_valid;
  logic ingest_gram_est_ready;
  vol_est_raw_t ingest_gram_est;

  logic gram_chol_hdr_valid;
  logic gram_chol_hdr_ready;
  vol_grp_hdr_t gram_chol_hdr;

  logic gram_chol_valid;
  logic gram_chol_ready;
  vol_gram_t gram_chol;

  logic chol_chbuf_wr_valid;
  logic chol_chbuf_wr_ready;
  vol_chb_wr_t chol_chbuf_wr;

  logic chol_chbuf_const_valid;
  logic chol_chbuf_const_ready;
  vol_chb_const_t chol_chbuf_const;

  logic chbuf_seq_release_valid;
  logic chbuf_seq_release_half;

  logic gram_chbuf_rd_valid;
  logic gram_chbuf_rd_ready;
  vol_chb_rd_t gram_chbuf_rd;
  logic chbuf_gram_rsp_valid;
  vol_chb_hs_t chbuf_gram_rsp;

  logic mf_chbuf_rd_valid;
  logic mf_chbuf_rd_ready;
  vol_chb_rd_t mf_chbuf_rd;
  logic chbuf_mf_rsp_valid;
  vol_chb_fac_t chbuf_mf_rsp;

  logic llr_chbuf_rd_valid;
  logic llr_chbuf_rd_ready;
  vol_chb_rd_t llr_chbuf_rd;
  logic chbuf_llr_rsp_valid;
  vol_chb_fac_t chbuf_llr_rsp;

  // ---------------------------------------------------------------------------
  // Detection streams
  // ---------------------------------------------------------------------------

  logic seq_ingest_tok_valid;
  logic seq_ingest_tok_ready;
  vol_re_tok_t seq_ingest_tok;

  logic ingest_gram_re_valid;
  logic ingest_gram_re_ready;
  vol_re_t ingest_gram_re;

  logic gram_mf_re_valid;
  logic gram_mf_re_ready;
  vol_re_mf_t gram_mf_re;

  logic mf_llr_re_valid;
  logic mf_llr_re_ready;
  vol_re_sol_t mf_llr_re;

  logic llr_trellis_re_valid;
  logic llr_trellis_re_ready;
  vol_re_cost_t llr_trellis_re;
  logic llr_trellis_tab_valid;
  vol_tab_line_t llr_trellis_tab;
  logic llr_trellis_slc_valid;
  vol_tab_slice_t llr_trellis_slc;
  logic trellis_llr_ctx_free;
  logic sweep_llr_free;

  logic trellis_sweep_re_valid;
  logic trellis_sweep_re_ready;
  vol_re_cost_t trellis_sweep_re;
  logic trellis_sweep_tab_valid;
  vol_tab_line_t trellis_sweep_tab;
  logic trellis_sweep_slc_valid;
  vol_tab_slice_t trellis_sweep_slc;

  logic sweep_trellis_pass_valid;
  vol_pass_t sweep_trellis_pass;
  vol_lane_in_t [Cfg.lanes-1:0] sweep_trellis_lane;

  logic trellis_res_valid;
  vol_pass_t trellis_res_pass;
  logic [Cfg.lanes-1:0][FinalW-1:0] trellis_res_metric;

  logic trellis_llr_final_valid;
  vol_pass_t trellis_llr_final_pass;
  vol_llr_ctx_t trellis_llr_final_ctx;
  logic [Cfg.lanes-1:0][FinalW-1:0] trellis_llr_final_metric;
  logic llr_re_credit;

  logic sweep_llr_ctx_valid;
  vol_llr_ctx_t sweep_llr_ctx;

  // ---------------------------------------------------------------------------
  // Monitor events
  // ---------------------------------------------------------------------------

  logic ingest_clip_valid;
  logic [JobSeqW-1:0] ingest_clip_jseq;
  logic ingest_clamp_valid;
  logic [JobSeqW-1:0] ingest_clamp_jseq;
  logic ingest_whiten_valid;
  logic [JobSeqW-1:0] ingest_whiten_jseq;
  logic chol_floor_valid;
  logic [JobSeqW-1:0] chol_floor_jseq;
  logic [2:0] chol_floor_count;
  logic [PivotW-1:0] chol_pivot_min;
  logic llr_erase_valid;
  logic [JobSeqW-1:0] llr_erase_jseq;
  logic [2:0] llr_erase_count;
  logic trellis_recover_valid;
  logic [JobSeqW-1:0] trellis_recover_jseq;
  logic [RecoverW-1:0] trellis_recover_count;

  // Mark the last beat of every LLR chunk for the job cycle count
  assign llr_last_beat = llr_dma_beat_valid && llr_dma_beat_ready && llr_dma_beat.last;

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------

  vol_csr #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_csr (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .apb_req_i      (apb_req_i),
      .apb_rsp_o      (apb_rsp_o),
      .job_valid_o    (csr_seq_job_valid),
      .job_ready_i    (csr_seq_job_ready),
      .job_o          (csr_seq_job),
      .job_end_valid_i(seq_job_end_valid),
      .job_end_i      (seq_job_end),
      .busy_i         (seq_busy),
      .cnt_clear_o    (csr_mon_clear),
      .cnt_i          (mon_csr_count),
      .irq_o          (irq_o)
  );

  vol_seq #(
      .Cfg(Cfg)
  ) u_seq (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .job_valid_i      (csr_seq_job_valid),
      .job_ready_o      (csr_seq_job_ready),
      .job_i            (csr_seq_job),
      .rd_valid_o       (seq_dma_rd_valid),
      .rd_ready_i       (seq_dma_rd_ready),
      .rd_o             (seq_dma_rd),
      .wr_valid_o       (seq_dma_wr_valid),
      .wr_ready_i       (seq_dma_wr_ready),
      .wr_o             (seq_dma_wr),
      .stat_valid_o     (seq_dma_stat_valid),
      .stat_ready_i     (seq_dma_stat_ready),
      .stat_o           (seq_dma_stat),
      .evt_valid_i      (dma_seq_evt_valid),
      .evt_i            (dma_seq_evt),
      .prep_valid_o     (seq_ingest_prep_valid),
      .prep_ready_i     (seq_ingest_prep_ready),
      .prep_o           (seq_ingest_prep),
      .tok_valid_o      (seq_ingest_tok_valid),
      .tok_ready_i      (seq_ingest_tok_ready),
      .tok_o            (seq_ingest_tok),
      .release_valid_i  (chbuf_seq_release_valid),
      .release_half_i   (chbuf_seq_release_half),
      .job_start_valid_o(seq_job_start_valid),
      .job_start_o      (seq_job_start),
      .job_end_valid_o  (seq_job_end_valid),
      .job_end_o        (seq_job_end),
      .rec_jseq_o       (seq_mon_rec_jseq),
      .rec_i            (mon_seq_rec),
      .llr_last_i       (llr_last_beat),
      .stop_valid_o     (seq_mon_stop_valid),
      .stop_jseq_o      (seq_mon_stop_jseq),
      .busy_o           (seq_busy)
  );

  vol_dma #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_dma (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .axi_req_o   (axi_req_o),
      .axi_rsp_i   (axi_rsp_i),
      .rd_valid_i  (seq_dma_rd_valid),
      .rd_ready_o  (seq_dma_rd_ready),
      .rd_i        (seq_dma_rd),
      .wr_valid_i  (seq_dma_wr_valid),
      .wr_ready_o  (seq_dma_wr_ready),
      .wr_i        (seq_dma_wr),
      .stat_valid_i(seq_dma_stat_valid),
      .stat_ready_o(seq_dma_stat_ready),
      .stat_i      (seq_dma_stat),
      .beat_valid_i(llr_dma_beat_valid),
      .beat_ready_o(llr_dma_beat_ready),
      .beat_i      (llr_dma_beat),
      .rec_valid_o (dma_rec_valid),
      .rec_ready_i (dma_rec_ready),
      .rec_o       (dma_rec),
      .evt_valid_o (dma_seq_evt_valid),
      .evt_o       (dma_seq_evt)
  );

  vol_ingest #(
      .Cfg(Cfg)
  ) u_ingest (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .prep_valid_i  (seq_ingest_prep_valid),
      .prep_ready_o  (seq_ingest_prep_ready),
      .prep_i        (seq_ingest_prep),
      .grp_valid_i   (dma_rec_valid[RdGroup]),
      .grp_ready_o   (dma_rec_ready[RdGroup]),
      .grp_i         (dma_rec[RdGroup]),
      .ch_valid_i    (dma_rec_valid[RdChannel]),
      .ch_ready_o    (dma_rec_ready[RdChannel]),
      .ch_i          (dma_rec[RdChannel]),
      .hdr_valid_o   (ingest_gram_hdr_valid),
      .hdr_ready_i   (ingest_gram_hdr_ready),
      .hdr_o         (ingest_gram_hdr),
      .est_valid_o   (ingest_gram_est_valid),
      .est_ready_i   (ingest_gram_est_ready),
      .est_o         (ingest_gram_est),
      .tok_valid_i   (seq_ingest_tok_valid),
      .tok_ready_o   (seq_ingest_tok_ready),
      .tok_i         (seq_ingest_tok),
      .y_valid_i     (dma_rec_valid[RdSample]),
      .y_ready_o     (dma_rec_ready[RdSample]),
      .y_i           (dma_rec[RdSample]),
      .re_valid_o    (ingest_gram_re_valid),
      .re_ready_i    (ingest_gram_re_ready),
      .re_o          (ingest_gram_re),
      .clip_valid_o  (ingest_clip_valid),
      .clip_jseq_o   (ingest_clip_jseq),
      .clamp_valid_o (ingest_clamp_valid),
      .clamp_jseq_o  (ingest_clamp_jseq),
      .whiten_valid_o(ingest_whiten_valid),
      .whiten_jseq_o (ingest_whiten_jseq)
  );

  vol_gram #(
      .Cfg(Cfg)
  ) u_gram (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .hdr_valid_i    (ingest_gram_hdr_valid),
      .hdr_ready_o    (ingest_gram_hdr_ready),
      .hdr_i          (ingest_gram_hdr),
      .est_valid_i    (ingest_gram_est_valid),
      .est_ready_o    (ingest_gram_est_ready),
      .est_i          (ingest_gram_est),
      .hdr_valid_o    (gram_chol_hdr_valid),
      .hdr_ready_i    (gram_chol_hdr_ready),
      .hdr_o          (gram_chol_hdr),
      .gram_valid_o   (gram_chol_valid),
      .gram_ready_i   (gram_chol_ready),
      .gram_o         (gram_chol),
      .re_valid_i     (ingest_gram_re_valid),
      .re_ready_o     (ingest_gram_re_ready),
      .re_i           (ingest_gram_re),
      .re_valid_o     (gram_mf_re_valid),
      .re_ready_i     (gram_mf_re_ready),
      .re_o           (gram_mf_re),
      .chb_rd_valid_o (gram_chbuf_rd_valid),
      .chb_rd_ready_i (gram_chbuf_rd_ready),
      .chb_rd_o       (gram_chbuf_rd),
      .chb_rsp_valid_i(chbuf_gram_rsp_valid),
      .chb_rsp_i      (chbuf_gram_rsp)
  );

  vol_chol #(
      .Cfg(Cfg)
  ) u_chol (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .hdr_valid_i  (gram_chol_hdr_valid),
      .hdr_ready_o  (gram_chol_hdr_ready),
      .hdr_i        (gram_chol_hdr),
      .gram_valid_i (gram_chol_valid),
      .gram_ready_o (gram_chol_ready),
      .gram_i       (gram_chol),
      .wr_valid_o   (chol_chbuf_wr_valid),
      .wr_ready_i   (chol_chbuf_wr_ready),
      .wr_o         (chol_chbuf_wr),
      .const_valid_o(chol_chbuf_const_valid),
      .const_ready_i(chol_chbuf_const_ready),
      .const_o      (chol_chbuf_const),
      .floor_valid_o(chol_floor_valid),
      .floor_jseq_o (chol_floor_jseq),
      .floor_count_o(chol_floor_count),
      .pivot_min_o  (chol_pivot_min)
  );

  vol_chbuf #(
      .Cfg(Cfg)
  ) u_chbuf (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .wr_valid_i     (chol_chbuf_wr_valid),
      .wr_ready_o     (chol_chbuf_wr_ready),
      .wr_i           (chol_chbuf_wr),
      .const_valid_i  (chol_chbuf_const_valid),
      .const_ready_o  (chol_chbuf_const_ready),
      .const_i        (chol_chbuf_const),
      .hs_rd_valid_i  (gram_chbuf_rd_valid),
      .hs_rd_ready_o  (gram_chbuf_rd_ready),
      .hs_rd_i        (gram_chbuf_rd),
      .hs_rsp_valid_o (chbuf_gram_rsp_valid),
      .hs_rsp_o       (chbuf_gram_rsp),
      .mf_rd_valid_i  (mf_chbuf_rd_valid),
      .mf_rd_ready_o  (mf_chbuf_rd_ready),
      .mf_rd_i        (mf_chbuf_rd),
      .mf_rsp_valid_o (chbuf_mf_rsp_valid),
      .mf_rsp_o       (chbuf_mf_rsp),
      .llr_rd_valid_i (llr_chbuf_rd_valid),
      .llr_rd_ready_o (llr_chbuf_rd_ready),
      .llr_rd_i       (llr_chbuf_rd),
      .llr_rsp_valid_o(chbuf_llr_rsp_valid),
      .llr_rsp_o      (chbuf_llr_rsp),
      .release_valid_o(chbuf_seq_release_valid),
      .release_half_o (chbuf_seq_release_half)
  );

  vol_mf #(
      .Cfg(Cfg)
  ) u_mf (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .re_valid_i     (gram_mf_re_valid),
      .re_ready_o     (gram_mf_re_ready),
      .re_i           (gram_mf_re),
      .re_valid_o     (mf_llr_re_valid),
      .re_ready_i     (mf_llr_re_ready),
      .re_o           (mf_llr_re),
      .chb_rd_valid_o (mf_chbuf_rd_valid),
      .chb_rd_ready_i (mf_chbuf_rd_ready),
      .chb_rd_o       (mf_chbuf_rd),
      .chb_rsp_valid_i(chbuf_mf_rsp_valid),
      .chb_rsp_i      (chbuf_mf_rsp)
  );

  vol_llr #(
      .Cfg(Cfg)
  ) u_llr (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .re_valid_i     (mf_llr_re_valid),
      .re_ready_o     (mf_llr_re_ready),
      .re_i           (mf_llr_re),
      .prior_valid_i  (dma_rec_valid[RdPrior]),
      .prior_ready_o  (dma_rec_ready[RdPrior]),
      .prior_i        (dma_rec[RdPrior]),
      .chb_rd_valid_o (llr_chbuf_rd_valid),
      .chb_rd_ready_i (llr_chbuf_rd_ready),
      .chb_rd_o       (llr_chbuf_rd),
      .chb_rsp_valid_i(chbuf_llr_rsp_valid),
      .chb_rsp_i      (chbuf_llr_rsp),
      .tab_valid_o    (llr_trellis_tab_valid),
      .tab_o          (llr_trellis_tab),
      .slc_valid_o    (llr_trellis_slc_valid),
      .slc_o          (llr_trellis_slc),
      .drive_free_i   (trellis_llr_ctx_free),
      .sweep_free_i   (sweep_llr_free),
      .re_valid_o     (llr_trellis_re_valid),
      .re_ready_i     (llr_trellis_re_ready),
      .re_o           (llr_trellis_re),
      .final_valid_i  (trellis_llr_final_valid),
      .final_pass_i   (trellis_llr_final_pass),
      .final_ctx_i    (trellis_llr_final_ctx),
      .final_metric_i (trellis_llr_final_metric),
      .re_credit_o    (llr_re_credit),
      .beat_valid_o   (llr_dma_beat_valid),
      .beat_ready_i   (llr_dma_beat_ready),
      .beat_o         (llr_dma_beat),
      .erase_valid_o  (llr_erase_valid),
      .erase_jseq_o   (llr_erase_jseq),
      .erase_count_o  (llr_erase_count)
  );

  vol_trellis #(
      .Cfg(Cfg)
  ) u_trellis (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .re_valid_i        (llr_trellis_re_valid),
      .re_ready_o        (llr_trellis_re_ready),
      .re_i              (llr_trellis_re),
      .tab_valid_i       (llr_trellis_tab_valid),
      .tab_i             (llr_trellis_tab),
      .slc_valid_i       (llr_trellis_slc_valid),
      .slc_i             (llr_trellis_slc),
      .ctx_free_o        (trellis_llr_ctx_free),
      .sweep_re_valid_o  (trellis_sweep_re_valid),
      .sweep_re_ready_i  (trellis_sweep_re_ready),
      .sweep_re_o        (trellis_sweep_re),
      .sweep_tab_valid_o (trellis_sweep_tab_valid),
      .sweep_tab_o       (trellis_sweep_tab),
      .sweep_slc_valid_o (trellis_sweep_slc_valid),
      .sweep_slc_o       (trellis_sweep_slc),
      .sweep_pass_valid_i(sweep_trellis_pass_valid),
      .sweep_pass_i      (sweep_trellis_pass),
      .sweep_lane_i      (sweep_trellis_lane),
      .sweep_ctx_valid_i (sweep_llr_ctx_valid),
      .sweep_ctx_i       (sweep_llr_ctx),
      .res_valid_o       (trellis_res_valid),
      .res_pass_o        (trellis_res_pass),
      .res_metric_o      (trellis_res_metric),
      .final_valid_o     (trellis_llr_final_valid),
      .final_pass_o      (trellis_llr_final_pass),
      .final_ctx_o       (trellis_llr_final_ctx),
      .final_metric_o    (trellis_llr_final_metric),
      .llr_credit_i      (llr_re_credit),
      .recover_valid_o   (trellis_recover_valid),
      .recover_jseq_o    (trellis_recover_jseq),
      .recover_count_o   (trellis_recover_count)
  );

  vol_sweep #(
      .Cfg(Cfg)
  ) u_sweep (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .re_valid_i  (trellis_sweep_re_valid),
      .re_ready_o  (trellis_sweep_re_ready),
      .re_i        (trellis_sweep_re),
      .tab_valid_i (trellis_sweep_tab_valid),
      .tab_i       (trellis_sweep_tab),
      .slc_valid_i (trellis_sweep_slc_valid),
      .slc_i       (trellis_sweep_slc),
      .free_o      (sweep_llr_free),
      .pass_valid_o(sweep_trellis_pass_valid),
      .pass_o      (sweep_trellis_pass),
      .lane_o      (sweep_trellis_lane),
      .ctx_valid_o (sweep_llr_ctx_valid),
      .ctx_o       (sweep_llr_ctx),
      .res_valid_i (trellis_res_valid),
      .res_pass_i  (trellis_res_pass),
      .res_metric_i(trellis_res_metric),
      .llr_credit_i(llr_re_credit)
  );

  vol_mon #(
      .Cfg(Cfg)
  ) u_mon (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .job_start_valid_i(seq_job_start_valid),
      .job_start_i      (seq_job_start),
      .job_end_valid_i  (seq_job_end_valid),
      .job_end_i        (seq_job_end),
      .rec_jseq_i       (seq_mon_rec_jseq),
      .rec_o            (mon_seq_rec),
      .stop_valid_i     (seq_mon_stop_valid),
      .stop_jseq_i      (seq_mon_stop_jseq),
      .clip_valid_i     (ingest_clip_valid),
      .clip_jseq_i      (ingest_clip_jseq),
      .clamp_valid_i    (ingest_clamp_valid),
      .clamp_jseq_i     (ingest_clamp_jseq),
      .whiten_valid_i   (ingest_whiten_valid),
      .whiten_jseq_i    (ingest_whiten_jseq),
      .floor_valid_i    (chol_floor_valid),
      .floor_jseq_i     (chol_floor_jseq),
      .floor_count_i    (chol_floor_count),
      .pivot_min_i      (chol_pivot_min),
      .erase_valid_i    (llr_erase_valid),
      .erase_jseq_i     (llr_erase_jseq),
      .erase_count_i    (llr_erase_count),
      .recover_valid_i  (trellis_recover_valid),
      .recover_jseq_i   (trellis_recover_jseq),
      .recover_count_i  (trellis_recover_count),
      .cnt_clear_i      (csr_mon_clear),
      .cnt_o            (mon_csr_count)
  );

endmodule
