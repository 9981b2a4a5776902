[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang --top ib_mutant_eq_m187_fv ib_pkg.sv ib_sgr_pkg.sv ib_axw_pkg.sv ib_ram_1r1w.sv ib_scn_add.sv ib_scn.sv ib_mutant_eq_m187_fv.sv
prep -top ib_mutant_eq_m187_fv

[files]
../rtl/ib_pkg.sv
../rtl/ib_sgr_pkg.sv
../rtl/ib_axw_pkg.sv
../rtl/ib_ram_1r1w.sv
../rtl/ib_scn_add.sv
../rtl/ib_scn.sv
ib_mutant_eq_m187_fv.sv
