[options]
mode cover
depth 48

[engines]
smtbmc bitwuzla

[script]
read_slang -G DATA_CHECK=0 --top ib_conserve_fv ib_pkg.sv ib_ram_1r1w.sv ib_ram_1rw.sv ib_fifo.sv ib_cal.sv ib_ctn.sv ib_conserve_fv.sv
prep -top ib_conserve_fv
cutpoint w:cal_ctn_data
opt_clean

[files]
../rtl/ib_pkg.sv
../rtl/ib_ram_1r1w.sv
../rtl/ib_ram_1rw.sv
../rtl/ib_fifo.sv
../rtl/ib_cal.sv
../rtl/ib_ctn.sv
ib_conserve_fv.sv
