[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --top ib_mutant_eq_m233_fv ib_pkg.sv ib_sgr_pkg.sv ib_ram_1r1w.sv ib_sgr_pfmul.sv ib_sgr_rcp.sv ib_sgr_queue.sv ib_sgr_pe_read.sv ib_sgr_pe_y.sv ib_sgr_pe_stream.sv ib_sgr_pe_update.sv ib_sgr_pe_scalar.sv ib_sgr_pe.sv ib_mutant_eq_m233_fv.sv
prep -top ib_mutant_eq_m233_fv

[files]
../rtl/ib_pkg.sv
../rtl/ib_sgr_pkg.sv
../rtl/ib_ram_1r1w.sv
../rtl/ib_sgr_pfmul.sv
../rtl/ib_sgr_rcp.sv
../rtl/ib_sgr_queue.sv
../rtl/ib_sgr_pe_read.sv
../rtl/ib_sgr_pe_y.sv
../rtl/ib_sgr_pe_stream.sv
../rtl/ib_sgr_pe_update.sv
../rtl/ib_sgr_pe_scalar.sv
../rtl/ib_sgr_pe.sv
ib_mutant_eq_m233_fv.sv
