[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top ib_mutant_m205_fv ib_pkg.sv ib_mutant_m205_fv.sv
prep -top ib_mutant_m205_fv

[files]
../rtl/ib_pkg.sv
ib_mutant_m205_fv.sv
