[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
# GOLD
read_slang --keep-hierarchy --top ib_top -f rtl/ib_top.f
rename ib_top gold
blackbox * gold %d
hierarchy -top gold
design -stash gold

# GATE
# The mutant leaves lane 3's out_valid selecting past the narrowed net. Slang
# rejects that by default, so it is demoted to a warning and the write is
# dropped, as in simulation.
exec -expect-return 0 -- python3 mutant_copy.py M273 rtl/ib_top.f ../gate
read_slang --keep-hierarchy --top ib_top -Wno-error=index-oob -f ../gate/ib_top.f
rename ib_top gate
blackbox * gate %d
hierarchy -top gate
design -copy-from gold -as gold gold

# MITER
# Same-named children are merged, so each one's inputs are asserted equal and
# its outputs are shared cut points.
equiv_make -make_assert gold gate equiv
hierarchy -top equiv
cutpoint -blackbox
opt_clean

[files]
rtl ../rtl
dv/mutants.py ../dv/mutants.py
dv/mutants.tsv ../dv/mutants.tsv
mutant_copy.py
