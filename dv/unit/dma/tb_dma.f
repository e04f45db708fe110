rtl/vol_pkg.sv
rtl/vol_ram_1r1w.sv
rtl/vol_dma_fifo.sv
rtl/vol_dma_rd_stream.sv
rtl/vol_dma_rd.sv
rtl/vol_dma_wr.sv
rtl/vol_dma.sv
dv/unit/dma/tb_dma.sv
dv/formal/vol_dma_fifo_props.sv
dv/formal/vol_dma_rd_props.sv
dv/formal/vol_dma_wr_props.sv
