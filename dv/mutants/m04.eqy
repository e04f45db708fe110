# Equivalence of mutant m04 with the RTL, run from build/eqy_m04 by make mutants-equivalence

[gold]
read_slang -I ../../rtl ../../rtl/vol_pkg.sv ../../rtl/vol_dma_fifo.sv ../../rtl/vol_seq_end.sv gold.sv --top vol_seq
prep -top vol_seq

[gate]
read_slang -I ../../rtl ../../rtl/vol_pkg.sv ../../rtl/vol_dma_fifo.sv ../../rtl/vol_seq_end.sv gate.sv --top vol_seq
prep -top vol_seq

# Prove the partitions by SAT induction inside yosys, since the unit splits into
# about 2,300 partitions and a solver process for each was too slow to finish
[strategy sat]
use sat
depth 2
