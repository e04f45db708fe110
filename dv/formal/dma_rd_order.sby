# Read order and outstanding limit of vol_dma_rd with four bursts outstanding
# and the read streams left as black boxes, by induction. Run from the
# repository root.

[options]
mode prove
depth 4
timeout 1800

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D VOL_FORMAL --blackboxed-module vol_dma_rd_stream vol_pkg.sv vol_dma_fifo.sv vol_ram_1r1w.sv vol_dma_rd_stream.sv vol_dma_rd.sv vol_dma_fifo_props.sv vol_dma_rd_props.sv vol_dma_rd_harness.sv --top vol_dma_rd_harness
cutpoint -blackbox
prep -top vol_dma_rd_harness

[files]
rtl/vol_pkg.sv
rtl/vol_dma_fifo.sv
rtl/vol_ram_1r1w.sv
rtl/vol_dma_rd_stream.sv
rtl/vol_dma_rd.sv
dv/formal/vol_dma_fifo_props.sv
dv/formal/vol_dma_rd_props.sv
dv/formal/vol_dma_rd_harness.sv
