[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top ib_mutant_eq_m171_fv ib_pkg.sv ib_fifo.sv ib_ingress.sv ib_mutant_eq_m171_fv.sv
prep -top ib_mutant_eq_m171_fv

[files]
../rtl/ib_pkg.sv
../rtl/ib_fifo.sv
../rtl/ib_ingress.sv
ib_mutant_eq_m171_fv.sv
