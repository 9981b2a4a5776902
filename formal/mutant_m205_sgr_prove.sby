[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
# The chains hold every PE and have no part in the change flag.
read_slang --blackboxed-module ib_sgr_chain --top ib_mutant_m205_sgr_fv -f rtl/ib_top.f ib_mutant_m205_sgr_fv.sv
prep -top ib_mutant_m205_sgr_fv
cutpoint -blackbox

[files]
rtl ../rtl
ib_mutant_m205_sgr_fv.sv
