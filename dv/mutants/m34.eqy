# Equivalence of mutant m34 with the RTL, run from build/eqy_m34 by make mutants-equivalence

[gold]
read_slang -I ../../rtl ../../rtl/vol_pkg.sv gold.sv ../../dv/mutants/m34_top.sv --top m34_top

[gate]
read_slang -I ../../rtl ../../rtl/vol_pkg.sv gate.sv ../../dv/mutants/m34_top.sv --top m34_top

# Compare the three values that least() feeds (the two folds and the next
# grid) and turn every register output into a free input. The rest of the
# unit is the same text in both copies, so these values for any state are
# the whole difference.
[script]
prep -top m34_top
flatten
delete -port o:*
expose -input -dff w:*
expose w:u_last.fold1 w:u_last.fold2 w:u_last.grid_d
opt_clean -purge
rename -hide w:* i:* o:* %u %d

[strategy sat]
use sat
depth 1
