[options]
mode bmc
depth 12

[engines]
smtbmc yices

[script]
read_slang -D IB_REDUCED --top ib_trn_drain_fv ib_pkg.sv ib_ram_1r1w.sv ib_trn_nrg.sv ib_trn.sv ib_trn_drain_fv.sv
prep -top ib_trn_drain_fv
flatten
cutpoint w:*u_sample.rd_data w:*u_energy.rd_data
opt -full
memory_map
opt -full
opt_clean

[files]
../rtl/ib_pkg.sv
../rtl/ib_ram_1r1w.sv
../rtl/ib_trn_nrg.sv
../rtl/ib_trn.sv
ib_trn_drain_fv.sv
