[options]
mode prove
depth 20

[engines]
smtbmc yices

[script]
read_slang -D IB_REDUCED --top ib_wst_fv ib_pkg.sv ib_ram_1r1w.sv ib_fifo.sv ib_wst.sv ib_wst_fv.sv
prep -top ib_wst_fv
flatten
cutpoint w:*u_ram.rd_data
opt -full
memory_map
opt -full
opt_clean

[files]
../rtl/ib_pkg.sv
../rtl/ib_ram_1r1w.sv
../rtl/ib_fifo.sv
../rtl/ib_wst.sv
ib_wst_fv.sv
