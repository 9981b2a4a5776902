[options]
mode prove
depth 4

[engines]
smtbmc boolector

[script]
read_slang --top ib_sched_fv ib_pkg.sv ib_ctrl_job.sv ib_ctrl_scan.sv ib_sched_fv.sv
prep -top ib_sched_fv
flatten
opt -full
opt_clean

[files]
../rtl/ib_pkg.sv
../rtl/ib_ctrl_job.sv
../rtl/ib_ctrl_scan.sv
ib_sched_fv.sv
