# Cut of mutant m63 in vol_llr_cost

read_slang -D SYNTHESIS -I rtl rtl/vol_pkg.sv rtl/vol_trellis_pkg.sv rtl/vol_llr_slice.sv dv/mutants/m63_mask.sv rtl/vol_llr_cost.sv --top vol_llr_cost
hierarchy -top vol_llr_cost
proc
flatten

# Compare the line costs below the level count of the line's modulation
delete -port o:*
expose -input -dff w:*
select -assert-count 1 w:u_m63_mask.cost
expose w:u_m63_mask.cost
opt_clean -purge
rename -hide w:* i:* o:* %u %d
