# Cut of mutant m04 in vol_seq

read_slang -D SYNTHESIS -I rtl rtl/vol_pkg.sv rtl/vol_dma_fifo.sv rtl/vol_seq_end.sv rtl/vol_seq_prep.sv rtl/vol_seq.sv --top vol_seq
hierarchy -top vol_seq
proc
flatten

# Name the next value of job_slot_q in the group prep, the only register that slot_cycles() feeds
delete -port o:*
rename -enumerate -pattern slot_next_% w:u_prep.job_slot_q %ci1 t:*dff* %i %ci1:+[D] w:$* %i
select -assert-count 1 w:slot_next_*

# Compare it with every register cut
expose w:slot_next_*
expose -input -dff w:*
opt_clean -purge
rename -hide w:* i:* o:* %u %d
