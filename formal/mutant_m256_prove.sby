[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top ib_mutant_eq_m256_fv ib_pkg.sv ib_sgr_pkg.sv ib_slv_fetch.sv ib_mutant_eq_m256_fv.sv
prep -top ib_mutant_eq_m256_fv

[files]
../rtl/ib_pkg.sv
../rtl/ib_sgr_pkg.sv
../rtl/ib_slv_fetch.sv
ib_mutant_eq_m256_fv.sv
