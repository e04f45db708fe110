# Cut of mutant m29 in vol_chol_post

read_slang -D SYNTHESIS -I rtl rtl/vol_pkg.sv rtl/vol_isq.sv rtl/vol_chol_post.sv --top vol_chol_post
hierarchy -top vol_chol_post
proc
flatten

# Name the next values of piv_q, which the mutated line writes, because expose takes only public names
delete -port o:*
rename -enumerate -pattern piv_next_% w:piv_q %ci1 t:*dff* %i %ci1:+[D] w:$* %i
select -assert-count 4 w:piv_next_*

# Compare them with every register cut
expose w:piv_next_*
expose -input -dff w:*
opt_clean -purge
rename -hide w:* i:* o:* %u %d
