[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top ib_mutant_seq_fv ib_pkg.sv ib_bwe_pkg.sv ib_bwe_mode.sv ib_ram_1r1w.sv ib_fifo.sv ib_sfb_outq.sv ib_mutant_seq_fv.sv
prep -top ib_mutant_seq_fv

[files]
../rtl/ib_pkg.sv
../rtl/ib_bwe_pkg.sv
../rtl/ib_bwe_mode.sv
../rtl/ib_ram_1r1w.sv
../rtl/ib_fifo.sv
../rtl/ib_sfb_outq.sv
ib_mutant_seq_fv.sv
