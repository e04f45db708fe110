# Cut of mutant m67 in vol_llr_cost

read_slang -D SYNTHESIS -I rtl rtl/vol_pkg.sv rtl/vol_trellis_pkg.sv rtl/vol_llr_slice.sv dv/mutants/m67_mask.sv rtl/vol_llr_cost_table.sv rtl/vol_llr_cost.sv --top vol_llr_cost

# Keep the mask output, whose bound instance drives no port, so that no clean removes the logic of factors 4 and 5
setattr -set keep 1 w:u_table.u_m67_mask.fac_o
hierarchy -top vol_llr_cost
proc
flatten

# Compare the partial sum factors without the rebuild factors of a step that marks no rebuild
delete -port o:*
expose -input -dff w:*
select -assert-count 1 w:u_table.u_m67_mask.fac_o
expose w:u_table.u_m67_mask.fac_o
opt_clean -purge
rename -hide w:* i:* o:* %u %d
