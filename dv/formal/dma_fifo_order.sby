# Order, loss and duplication of the DMA FIFO at depth 4, by induction. Run
# from the repository root.

[options]
mode prove
depth 8
timeout 1800

[engines]
smtbmc z3

[script]
read_slang -D SYNTHESIS -D VOL_FORMAL -D VOL_FORMAL_FIFO vol_pkg.sv vol_dma_fifo.sv vol_dma_fifo_props.sv vol_dma_fifo_harness.sv --top vol_dma_fifo_harness
prep -top vol_dma_fifo_harness

[files]
rtl/vol_pkg.sv
rtl/vol_dma_fifo.sv
dv/formal/vol_dma_fifo_props.sv
dv/formal/vol_dma_fifo_harness.sv
