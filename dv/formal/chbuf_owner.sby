# Entry ownership of vol_chbuf on its three read ports, with four estimates a
# group and the RAM left as a black box, by induction. Run from the repository
# root.

[options]
mode prove
depth 6
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D VOL_FORMAL --blackboxed-module vol_ram_sp vol_pkg.sv vol_ram_sp.sv vol_chbuf.sv vol_chbuf_props.sv vol_chbuf_harness.sv --top vol_chbuf_harness
cutpoint -blackbox
prep -top vol_chbuf_harness

[files]
rtl/vol_pkg.sv
rtl/vol_ram_sp.sv
rtl/vol_chbuf.sv
dv/formal/vol_chbuf_props.sv
dv/formal/vol_chbuf_harness.sv
