[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
# GOLD
read_slang --keep-hierarchy --top ib_slv -f rtl/ib_top.f
rename ib_slv gold
blackbox * gold %d
hierarchy -top gold
script mutant_cut.ys
design -stash gold

# GATE
exec -expect-return 0 -- python3 mutant_copy.py M58 rtl/ib_top.f ../gate
read_slang --keep-hierarchy --top ib_slv -f ../gate/ib_top.f
rename ib_slv gate
blackbox * gate %d
hierarchy -top gate
script mutant_cut.ys
design -copy-from gold -as gold gold

# MITER
equiv_make -make_assert gold gate equiv
hierarchy -top equiv
cutpoint -blackbox
opt_clean

# BIN COUNT RANGE
read_slang --extern-modules --top ib_mutant_m058_fv rtl/ib_pkg.sv ib_mutant_m058_fv.sv
hierarchy -top ib_mutant_m058_fv
flatten
setundef -undriven -anyseq
opt_clean

[files]
rtl ../rtl
dv/mutants.py ../dv/mutants.py
dv/mutants.tsv ../dv/mutants.tsv
mutant_copy.py
aldff2dff.v
mutant_cut.ys
ib_mutant_m058_fv.sv
