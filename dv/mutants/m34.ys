# Cut of mutant m34 in vol_trellis_last

read_slang -D SYNTHESIS -I rtl rtl/vol_pkg.sv rtl/vol_trellis_last.sv dv/mutants/m34_top.sv --top m34_top
hierarchy -top m34_top
proc
flatten

# Compare the two folds and the next grid, which are all the uses of least()
delete -port o:*
expose -input -dff w:*
expose w:u_last.fold1 w:u_last.fold2 w:u_last.grid_d
opt_clean -purge
rename -hide w:* i:* o:* %u %d
