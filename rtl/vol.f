+incdir+rtl
rtl/vol_pkg.sv
rtl/vol_trellis_pkg.sv
rtl/vol_mf_pkg.sv
rtl/vol_rst_sync.sv
rtl/vol_ram_sp.sv
rtl/vol_ram_1r1w.sv
rtl/vol_csr.sv
rtl/vol_mon.sv
rtl/vol_seq_end.sv
rtl/vol_seq_prep.sv
rtl/vol_seq.sv
rtl/vol_dma_fifo.sv
rtl/vol_dma_rd_stream.sv
rtl/vol_dma_rd.sv
rtl/vol_dma_wr.sv
rtl/vol_dma.sv
rtl/vol_ingest_float.sv
rtl/vol_ingest_mul.sv
rtl/vol_ingest_whiten_term.sv
rtl/vol_ingest_whiten_scale.sv
rtl/vol_ingest_whiten.sv
rtl/vol_ingest_apply.sv
rtl/vol_ingest.sv
rtl/vol_split_product.sv
rtl/vol_gram_prep.sv
rtl/vol_gram_mf.sv
rtl/vol_gram.sv
rtl/vol_isq.sv
rtl/vol_chol_const.sv
rtl/vol_chol_issue.sv
rtl/vol_chol_row.sv
rtl/vol_chol_schur.sv
rtl/vol_chol_ring.sv
rtl/vol_chol_post.sv
rtl/vol_chol.sv
rtl/vol_chbuf.sv
rtl/vol_mf_fifo.sv
rtl/vol_mf_lin.sv
rtl/vol_mf_thr.sv
rtl/vol_mf_result.sv
rtl/vol_mf_hold.sv
rtl/vol_mf_steps.sv
rtl/vol_mf.sv
rtl/vol_llr_slice.sv
rtl/vol_llr_cost_table.sv
rtl/vol_llr_cost.sv
rtl/vol_llr_out.sv
rtl/vol_llr_lin.sv
rtl/vol_llr_pack.sv
rtl/vol_llr.sv
rtl/vol_trellis_lane.sv
rtl/vol_trellis_lanes.sv
rtl/vol_trellis_sel_merge.sv
rtl/vol_trellis_select.sv
rtl/vol_trellis_last.sv
rtl/vol_trellis_mac.sv
rtl/vol_trellis_drive_store.sv
rtl/vol_trellis_drive_pass.sv
rtl/vol_trellis_drive.sv
rtl/vol_trellis_out.sv
rtl/vol_trellis_search.sv
rtl/vol_trellis_array.sv
rtl/vol_trellis.sv
rtl/vol_sweep.sv
rtl/vol_top.sv
