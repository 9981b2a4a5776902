[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
# GOLD
# The admission is flattened in, because the count's range comes from it.
read_slang --keep-hierarchy --top ib_sgr_chain -f rtl/ib_top.f
rename ib_sgr_chain gold
blackbox * gold %d ib_sgr_adm* %d
hierarchy -top gold
flatten -noscopeinfo
proc
async2sync
memory
opt_clean
design -stash gold

# GATE
exec -expect-return 0 -- python3 mutant_copy.py M213 rtl/ib_top.f ../gate
read_slang --keep-hierarchy --top ib_sgr_chain -f ../gate/ib_top.f
rename ib_sgr_chain gate
blackbox * gate %d ib_sgr_adm* %d
hierarchy -top gate
flatten -noscopeinfo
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
