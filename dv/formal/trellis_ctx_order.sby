# RE contexts of the trellis drive at 64 lanes, with its memories left as
# black boxes, by induction. Run from the repository root.

[options]
mode prove
depth 6
timeout 3600

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D VOL_FORMAL --blackboxed-module vol_ram_1r1w --blackboxed-module vol_ram_sp vol_pkg.sv vol_trellis_pkg.sv vol_ram_sp.sv vol_ram_1r1w.sv vol_trellis_drive_store.sv vol_trellis_drive_pass.sv vol_trellis_drive.sv vol_trellis_drive_props.sv vol_trellis_drive_harness.sv --top vol_trellis_drive_harness
cutpoint -blackbox
prep -top vol_trellis_drive_harness

[files]
rtl/vol_pkg.sv
rtl/vol_trellis_pkg.sv
rtl/vol_ram_sp.sv
rtl/vol_ram_1r1w.sv
rtl/vol_trellis_drive_store.sv
rtl/vol_trellis_drive_pass.sv
rtl/vol_trellis_drive.sv
dv/formal/vol_trellis_drive_props.sv
dv/formal/vol_trellis_drive_harness.sv
