# Negative bound of the Gram sums in vol_gram_prep, by induction. Run from the
# repository root.

[options]
mode prove
depth 3
timeout 3600

[engines]
smtbmc z3

[script]
# Leave out the unit's own assertions, some of which constrain its inputs
read_slang -D SYNTHESIS vol_pkg.sv vol_split_product.sv vol_gram_prep.sv vol_gram_prep_bound.sv --top vol_gram_prep
prep -top vol_gram_prep

[files]
rtl/vol_pkg.sv
rtl/vol_split_product.sv
rtl/vol_gram_prep.sv
dv/formal/vol_gram_prep_bound.sv
