# In-order job end of vol_seq_end with its 16 entries, by induction. Run from
# the repository root.

[options]
mode prove
depth 3
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D VOL_FORMAL vol_pkg.sv vol_seq_end.sv vol_seq_end_props.sv --top vol_seq_end
prep -top vol_seq_end

[files]
rtl/vol_pkg.sv
rtl/vol_seq_end.sv
dv/formal/vol_seq_end_props.sv
