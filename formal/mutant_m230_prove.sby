[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --top ib_mutant_eq_m230_fv ib_pkg.sv ib_sgr_pkg.sv ib_sgr_pe_y.sv ib_sgr_pe_stream.sv ib_mutant_eq_m230_fv.sv
prep -top ib_mutant_eq_m230_fv

[files]
../rtl/ib_pkg.sv
../rtl/ib_sgr_pkg.sv
../rtl/ib_sgr_pe_y.sv
../rtl/ib_sgr_pe_stream.sv
ib_mutant_eq_m230_fv.sv
