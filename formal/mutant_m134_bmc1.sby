[options]
mode bmc
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top ib_mutant_eq_m134_fv ib_pkg.sv ib_ctrl_job.sv ib_mutant_eq_m134_fv.sv
prep -top ib_mutant_eq_m134_fv

[files]
../rtl/ib_pkg.sv
../rtl/ib_ctrl_job.sv
ib_mutant_eq_m134_fv.sv
