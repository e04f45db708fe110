# Equivalence of mutant m29 with the RTL, run from build/eqy_m29 by make mutants-equivalence

[gold]
read_slang -I ../../rtl ../../rtl/vol_pkg.sv ../../rtl/vol_isq.sv gold.sv --top vol_chol_post
prep -top vol_chol_post

[gate]
read_slang -I ../../rtl ../../rtl/vol_pkg.sv ../../rtl/vol_isq.sv gate.sv --top vol_chol_post
prep -top vol_chol_post

[strategy sby]
use sby
depth 2
engine smtbmc yices
