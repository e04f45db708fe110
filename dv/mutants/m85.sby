# Equivalence of mutant m85 with the RTL, run by the mutant runner in the copy of the row, where gate.sv is its mutated vol_llr_out.
# The prove task is the proof. The cover task shows that the copies reach a record that
# differs past its byte count, so that the proof is not vacuous.

[tasks]
prove
cover

[options]
prove:
mode prove
depth 1
--
cover:
mode cover
depth 20
--
timeout 3600

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS vol_pkg.sv gold.sv gate.sv vol_llr_pack.sv m85_ram.sv m85_miter.sv --top m85_miter
prep -top m85_miter
flatten

[files]
../../rtl/vol_pkg.sv
../../rtl/vol_llr_pack.sv
gold.sv
gate.sv
../../dv/mutants/m85_ram.sv
../../dv/mutants/m85_miter.sv
