# Byte order of the LLR packer with its control checks assumed, bounded at 4
# cycles. Run from the repository root.

[options]
mode bmc
depth 4
timeout 1800

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D VOL_FORMAL -D VOL_FORMAL_BYTES vol_pkg.sv vol_llr_pack.sv vol_llr_pack_props.sv vol_llr_pack_harness.sv --top vol_llr_pack_harness
prep -top vol_llr_pack_harness

[files]
rtl/vol_pkg.sv
rtl/vol_llr_pack.sv
dv/formal/vol_llr_pack_props.sv
dv/formal/vol_llr_pack_harness.sv
