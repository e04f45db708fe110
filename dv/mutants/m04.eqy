# Equivalence of mutant m04 with the RTL, run from build/eqy_m04 by make mutants-equivalence

[gold]
read_slang -I ../../rtl ../../rtl/vol_pkg.sv ../../rtl/vol_dma_fifo.sv ../../rtl/vol_seq_end.sv gold.sv --top vol_seq

[gate]
read_slang -I ../../rtl ../../rtl/vol_pkg.sv ../../rtl/vol_dma_fifo.sv ../../rtl/vol_seq_end.sv gate.sv --top vol_seq

# Keep job_slot_q, the only register that slot_cycles() feeds, and turn every
# other register output into a free input. The rest of the unit is the same
# text in both copies, so the next value of job_slot_q for any state is the
# whole difference.
[script]
prep -top vol_seq
flatten
delete -port o:*
expose -input -dff w:* w:job_slot_q %d
expose w:job_slot_q
opt_clean -purge
rename -hide w:* i:* o:* %u %d

[strategy sat]
use sat
depth 1
