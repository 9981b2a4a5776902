[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top ib_mutant_seq_fv ib_pkg.sv ib_bwe_pkg.sv ib_bwe_mode.sv ib_mutant_seq_fv.sv
prep -top ib_mutant_seq_fv

[files]
../rtl/ib_pkg.sv
../rtl/ib_bwe_pkg.sv
../rtl/ib_bwe_mode.sv
ib_mutant_seq_fv.sv
