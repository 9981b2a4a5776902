[options]
mode bmc
depth 16

[engines]
smtbmc yices

[script]
read_slang -D IB_REDUCED --top ib_scn_credit_fv ib_pkg.sv ib_sgr_pkg.sv ib_axw_pkg.sv ib_ram_1r1w.sv ib_scn_add.sv ib_scn.sv ib_scn_credit_fv.sv
prep -top ib_scn_credit_fv
flatten
cutpoint w:*u_lane.rd_data w:*u_sums.rd_data
opt -full
memory_map
opt -full
opt_clean

[files]
../rtl/ib_pkg.sv
../rtl/ib_sgr_pkg.sv
../rtl/ib_axw_pkg.sv
../rtl/ib_ram_1r1w.sv
../rtl/ib_scn_add.sv
../rtl/ib_scn.sv
ib_scn_credit_fv.sv
