[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --top ib_ctrl_set_fv ib_pkg.sv ib_ctrl_job.sv ib_ctrl_set_fv.sv
prep -top ib_ctrl_set_fv
flatten
opt -full
opt_clean

[files]
../rtl/ib_pkg.sv
../rtl/ib_ctrl_job.sv
ib_ctrl_set_fv.sv
