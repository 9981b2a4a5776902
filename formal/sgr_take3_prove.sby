[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -D IB_REDUCED -G TAKE_GAP=3 --top ib_sgr_take_fv ib_pkg.sv ib_sgr_pkg.sv ib_sgr_adm.sv ib_sgr_take_fv.sv
prep -top ib_sgr_take_fv
flatten
opt -full
opt_clean

[files]
../rtl/ib_pkg.sv
../rtl/ib_sgr_pkg.sv
../rtl/ib_sgr_adm.sv
ib_sgr_take_fv.sv
