# Burst, beat and status order of vol_dma_wr, bounded at 14 cycles. Run from
# the repository root.

[options]
mode bmc
depth 14
timeout 1800

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D VOL_FORMAL vol_pkg.sv vol_ram_1r1w.sv vol_dma_fifo.sv vol_dma_wr.sv vol_dma_wr_props.sv --top vol_dma_wr
prep -top vol_dma_wr

[files]
rtl/vol_pkg.sv
rtl/vol_ram_1r1w.sv
rtl/vol_dma_fifo.sv
rtl/vol_dma_wr.sv
dv/formal/vol_dma_wr_props.sv
