# Equivalence of mutant m70 with the RTL, run from build/eqy_m70 by make mutants-equivalence

[gold]
read_slang -D SYNTHESIS -I ../../rtl ../../rtl/vol_pkg.sv ../../rtl/vol_isq.sv ../../rtl/vol_ram_1r1w.sv ../../rtl/vol_chol_const.sv ../../rtl/vol_chol_ring.sv ../../rtl/vol_chol_post.sv gold.sv --top vol_chol

[gate]
read_slang -D SYNTHESIS -I ../../rtl ../../rtl/vol_pkg.sv ../../rtl/vol_isq.sv ../../rtl/vol_ram_1r1w.sv ../../rtl/vol_chol_const.sv ../../rtl/vol_chol_ring.sv ../../rtl/vol_chol_post.sv gate.sv --top vol_chol

# Keep out_read_q as a register and compare every port of vol_chol. Every
# register that reads out_read_q is split into a free input and a compared
# next value, and every other register output becomes a free input, so any
# reader of out_read_q is a compared value. The rest of the unit is the same
# text in both copies. A read past the last word of an array whose depth is
# not a power of two is tied to zero in both.
[script]
prep -top vol_chol
memory_map
setundef -undriven -zero
flatten

# Name the readers' state, because expose splits only registers with public names
async2sync w:out_read_q %co*
rename -enumerate -pattern reader_% w:out_read_q %co* t:$dff %i %co1 w:$* %i
expose -evert-dff w:out_read_q %co* t:$dff %i

# Cut the other registers
expose -input -dff w:* w:out_read_q %d
opt_clean -purge
rename -hide w:* i:* o:* %u %d

[strategy sat]
use sat
depth 1
