# A pop from the full matched-filter FIFO at depth 4, as a cover. Run from the
# repository root.

[options]
mode cover
depth 10
timeout 600

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D VOL_FORMAL -D VOL_FORMAL_FIFO vol_pkg.sv vol_ram_1r1w.sv vol_mf_fifo.sv vol_mf_fifo_props.sv vol_mf_fifo_harness.sv --top vol_mf_fifo_harness
prep -top vol_mf_fifo_harness

[files]
rtl/vol_pkg.sv
rtl/vol_ram_1r1w.sv
rtl/vol_mf_fifo.sv
dv/formal/vol_mf_fifo_props.sv
dv/formal/vol_mf_fifo_harness.sv
