[options]
mode bmc
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top ib_mutant_eq_m165_fv ib_pkg.sv ib_fft_twiddle.sv ib_mutant_eq_m165_fv.sv
prep -top ib_mutant_eq_m165_fv

[files]
../rtl/ib_pkg.sv
../rtl/ib_fft_twiddle.sv
ib_mutant_eq_m165_fv.sv
