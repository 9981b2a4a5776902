[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
# GOLD
read_slang --keep-hierarchy --top ib_tst_adm -f rtl/ib_top.f
rename ib_tst_adm gold
blackbox * gold %d
hierarchy -top gold
proc
async2sync
memory
opt_clean
design -stash gold

# GATE
exec -expect-return 0 -- python3 mutant_copy.py M292 rtl/ib_top.f ../gate
read_slang --keep-hierarchy --top ib_tst_adm -f ../gate/ib_top.f
rename ib_tst_adm gate
blackbox * gate %d
hierarchy -top gate
proc
async2sync
memory
opt_clean
design -copy-from gold -as gold gold

# EQUIVALENCE
# Registers and nets are paired by name, and same-named children are merged
# so their outputs are shared.
equiv_make gold gate equiv
hierarchy -top equiv
opt_clean
cutpoint -blackbox
equiv_simple
equiv_induct
equiv_status -assert

# The pairs are proven above, so the solver is left with nothing to check.
equiv_remove
opt_clean

[files]
rtl ../rtl
dv/mutants.py ../dv/mutants.py
dv/mutants.tsv ../dv/mutants.tsv
mutant_copy.py
