# Reach a final step of a second RE after the first RE's release in the
# trellis drive, which shows that the context proof's environment allows a
# full RE. Run from the repository root.

[options]
mode cover
depth 20
timeout 1800

[engines]
smtbmc yices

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
