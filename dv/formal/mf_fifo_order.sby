# Order, loss and duplication of the matched-filter FIFO at depth 4, by
# property-directed reachability. Run from the repository root.

[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D VOL_FORMAL -D VOL_FORMAL_FIFO vol_pkg.sv vol_ram_1r1w.sv vol_mf_fifo.sv vol_mf_fifo_props.sv vol_mf_fifo_harness.sv --top vol_mf_fifo_harness
prep -top vol_mf_fifo_harness

[files]
rtl/vol_pkg.sv
rtl/vol_ram_1r1w.sv
rtl/vol_mf_fifo.sv
dv/formal/vol_mf_fifo_props.sv
dv/formal/vol_mf_fifo_harness.sv
