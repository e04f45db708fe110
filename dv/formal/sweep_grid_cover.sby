# Reach the last lane of the last pass at both depths at 64 lanes, which shows that
# the grid proof's environment drives the whole grid. Run from the repository root.

[options]
mode cover
depth 20
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D VOL_FORMAL --blackboxed-module vol_ram_1r1w vol_pkg.sv vol_ram_1r1w.sv vol_sweep.sv vol_sweep_props.sv vol_sweep_harness.sv --top vol_sweep_harness
cutpoint -blackbox
prep -top vol_sweep_harness

[files]
rtl/vol_pkg.sv
rtl/vol_ram_1r1w.sv
rtl/vol_sweep.sv
dv/formal/vol_sweep_props.sv
dv/formal/vol_sweep_harness.sv
