-f rtl/vol.f
dv/tb/vol_tb_pkg.sv
dv/tb/vol_tb_axi_mem.sv
dv/tb/tb.sv
dv/formal/vol_dma_fifo_props.sv
dv/formal/vol_dma_rd_props.sv
dv/formal/vol_dma_wr_props.sv
dv/formal/vol_seq_end_props.sv
dv/formal/vol_chbuf_props.sv
dv/formal/vol_mf_fifo_props.sv
dv/formal/vol_llr_pack_props.sv
dv/formal/vol_trellis_drive_props.sv
dv/formal/vol_sweep_props.sv
dv/tb/vol_tb_cover.sv
dv/tb/vol_tb_table_check.sv
