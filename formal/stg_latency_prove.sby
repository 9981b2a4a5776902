[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D IB_REDUCED --top ib_stg_fv ib_pkg.sv ib_ram_1r1w.sv ib_stg_table.sv ib_stg.sv ib_stg_fv.sv
prep -top ib_stg_fv
flatten
opt -full
memory_map
opt -full
opt_clean

[files]
../rtl/ib_pkg.sv
../rtl/ib_ram_1r1w.sv
../rtl/ib_stg_table.sv
../rtl/ib_stg.sv
ib_stg_fv.sv
