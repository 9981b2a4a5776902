[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top ib_mutant_eq_m095_fv ib_mutant_eq_m095_fv.sv
prep -top ib_mutant_eq_m095_fv

[files]
ib_mutant_eq_m095_fv.sv
