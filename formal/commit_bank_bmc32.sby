[options]
mode bmc
depth 32

[engines]
abc bmc3

[script]
read_slang -D IB_REDUCED -G WRITE_CHECK=0 -G LOCK_CHECK=0 -G FLIP_CHECK=0 --top ib_commit_fv ib_pkg.sv ib_ram_1r1w.sv ib_fifo.sv ib_wst.sv ib_commit_fv.sv
prep -top ib_commit_fv
cutpoint w:*u_ram.rd_data
opt -fast
memory_map
opt_clean

[files]
../rtl/ib_pkg.sv
../rtl/ib_ram_1r1w.sv
../rtl/ib_fifo.sv
../rtl/ib_wst.sv
ib_commit_fv.sv
