[options]
mode bmc
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D IB_ASAP7_MACROS --top ib_mutant_eq_m180_fv fakeram7_128x64.sv fakeram7_256x32.sv fakeram7_256x256.sv fakeram7_2048x39.sv ib_ram_1rw_macro.sv ib_ram_1rw.sv ib_mutant_eq_m180_fv.sv
prep -top ib_mutant_eq_m180_fv

[files]
../syn/model/fakeram7_128x64.sv
../syn/model/fakeram7_256x32.sv
../syn/model/fakeram7_256x256.sv
../syn/model/fakeram7_2048x39.sv
../rtl/ib_ram_1rw_macro.sv
../rtl/ib_ram_1rw.sv
ib_mutant_eq_m180_fv.sv
