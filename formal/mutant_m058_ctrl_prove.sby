[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
# The chains hold every PE and have no part in the mode registers.
read_slang --blackboxed-module ib_sgr_chain --top ib_mutant_m058_ctrl_fv -f rtl/ib_top.f ib_mutant_m058_ctrl_fv.sv
prep -top ib_mutant_m058_ctrl_fv
cutpoint -blackbox

[files]
rtl ../rtl
ib_mutant_m058_ctrl_fv.sv
