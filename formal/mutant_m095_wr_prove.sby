[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top ib_mutant_m095_wr_fv ib_pkg.sv ib_afb_wr.sv ib_mutant_m095_wr_fv.sv
prep -top ib_mutant_m095_wr_fv

[files]
../rtl/ib_pkg.sv
../rtl/ib_afb_wr.sv
ib_mutant_m095_wr_fv.sv
