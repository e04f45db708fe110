# Cut of mutant m70 in vol_chol

read_slang -D SYNTHESIS -I rtl rtl/vol_pkg.sv rtl/vol_isq.sv rtl/vol_ram_1r1w.sv rtl/vol_chol_const.sv rtl/vol_chol_issue.sv rtl/vol_chol_row.sv rtl/vol_chol_schur.sv rtl/vol_chol_ring.sv rtl/vol_chol_post.sv rtl/vol_chol.sv --top vol_chol
hierarchy -top vol_chol
proc
memory_collect
memory_map
setundef -undriven -zero
flatten

# Name the readers' state, because expose splits only registers with public names
async2sync w:out_read_q %co*
rename -enumerate -pattern reader_% w:out_read_q %co* t:$dff %i %co1 w:$* %i
expose -evert-dff w:out_read_q %co* t:$dff %i

# Cut the other registers and compare every port
expose -input -dff w:* w:out_read_q %d
opt_clean -purge
rename -hide w:* i:* o:* %u %d
