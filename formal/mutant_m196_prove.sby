[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --top ib_mutant_eq_m196_fv ib_pkg.sv ib_ram_1r1w.sv ib_fifo.sv ib_fft_twiddle.sv ib_fft_stage.sv ib_fft.sv ib_sfb_engine.sv ib_sfb_outq.sv ib_sfb.sv ib_mutant_eq_m196_fv.sv
prep -top ib_mutant_eq_m196_fv

[files]
../rtl/ib_pkg.sv
../rtl/ib_ram_1r1w.sv
../rtl/ib_fifo.sv
../rtl/ib_fft_twiddle.sv
../rtl/ib_fft_stage.sv
../rtl/ib_fft.sv
../rtl/ib_sfb_engine.sv
../rtl/ib_sfb_outq.sv
../rtl/ib_sfb.sv
ib_mutant_eq_m196_fv.sv
