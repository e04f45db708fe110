# Grid points of the sweep lanes at 64 lanes, the layout build, with the lanes
# returning every pass header, by property-directed reachability. Run from the
# repository root.

[options]
mode prove
timeout 1800

[engines]
abc pdr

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
