# Cut of mutant m65 in vol_llr_cost

read_slang -D SYNTHESIS -I rtl rtl/vol_pkg.sv rtl/vol_trellis_pkg.sv rtl/vol_llr_slice.sv rtl/vol_llr_cost_table.sv rtl/vol_llr_cost.sv --top vol_llr_cost
hierarchy -top vol_llr_cost
proc
flatten

# Compare the line costs, which only the table register reads
delete -port o:*
expose -input -dff w:*
expose w:u_table.line_cost
opt_clean -purge
rename -hide w:* i:* o:* %u %d
