[options]
mode prove
depth 7

[engines]
smtbmc bitwuzla

[script]
read_slang -G FULL_OFFER=1 -G BOUND_CHECK=0 -G PHASE_CHECK=1 -G INVARIANTS=1 --top ib_solve_fv ib_pkg.sv ib_sgr_pkg.sv ib_ram_1r1w.sv ib_sgr_rcp.sv ib_sgr_pfmul.sv ib_sgr_queue.sv ib_sgr_pe_scalar.sv ib_sgr_pe_update.sv ib_sgr_pe_y.sv ib_sgr_pe_read.sv ib_sgr_pe_stream.sv ib_sgr_pe.sv ib_sgr_adm.sv ib_sgr_chain.sv ib_solve_fv.sv
prep -top ib_solve_fv
flatten
memory_map
opt -fast
opt_clean

[files]
../rtl/ib_pkg.sv
../rtl/ib_sgr_pkg.sv
../rtl/ib_ram_1r1w.sv
../rtl/ib_sgr_rcp.sv
../rtl/ib_sgr_pfmul.sv
../rtl/ib_sgr_queue.sv
../rtl/ib_sgr_pe_scalar.sv
../rtl/ib_sgr_pe_update.sv
../rtl/ib_sgr_pe_y.sv
../rtl/ib_sgr_pe_read.sv
../rtl/ib_sgr_pe_stream.sv
../rtl/ib_sgr_pe.sv
../rtl/ib_sgr_adm.sv
../rtl/ib_sgr_chain.sv
ib_solve_fv.sv
