[options]
mode prove
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang --top ib_mutant_eq_m265_fv ib_pkg.sv ib_sgr_pkg.sv ib_fifo.sv ib_sgr_pfmul.sv ib_slv_values.sv ib_mutant_eq_m265_fv.sv
hierarchy -top ib_mutant_eq_m265_fv
proc
flatten
# The M265 fault on the second copy only: values_run_q resets high.
connect -port $driver$u_mutant.values_run_q AD 1'1
prep -top ib_mutant_eq_m265_fv

[files]
../rtl/ib_pkg.sv
../rtl/ib_sgr_pkg.sv
../rtl/ib_fifo.sv
../rtl/ib_sgr_pfmul.sv
../rtl/ib_slv_values.sv
ib_mutant_eq_m265_fv.sv
