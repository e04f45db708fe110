# Reach a push into the full DMA FIFO together with a pop, at depth 4. Run
# from the repository root.

[options]
mode cover
depth 8
timeout 600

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
