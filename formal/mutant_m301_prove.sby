[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top ib_mutant_eq_m301_fv ib_pkg.sv ib_ram_1r1w.sv ib_fifo.sv ib_ctrl_check.sv ib_ctrl_regs.sv ib_ctrl_job.sv ib_ctrl_scan.sv ib_ctrl.sv ib_wst.sv ib_mutant_eq_m301_fv.sv
prep -top ib_mutant_eq_m301_fv

[files]
../rtl/ib_pkg.sv
../rtl/ib_ram_1r1w.sv
../rtl/ib_fifo.sv
../rtl/ib_ctrl_check.sv
../rtl/ib_ctrl_regs.sv
../rtl/ib_ctrl_job.sv
../rtl/ib_ctrl_scan.sv
../rtl/ib_ctrl.sv
../rtl/ib_wst.sv
ib_mutant_eq_m301_fv.sv
