[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --top ib_mutant_eq_m111_fv ib_pkg.sv ib_bwe_pkg.sv ib_ram_1r1w.sv ib_fifo.sv ib_bwe_mode.sv ib_bwe_sum.sv ib_bwe_out.sv ib_bwe.sv ib_mutant_eq_m111_fv.sv
prep -top ib_mutant_eq_m111_fv

[files]
../rtl/ib_pkg.sv
../rtl/ib_bwe_pkg.sv
../rtl/ib_ram_1r1w.sv
../rtl/ib_fifo.sv
../rtl/ib_bwe_mode.sv
../rtl/ib_bwe_sum.sv
../rtl/ib_bwe_out.sv
../rtl/ib_bwe.sv
ib_mutant_eq_m111_fv.sv
