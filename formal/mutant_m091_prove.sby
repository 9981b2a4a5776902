[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
# GOLD
read_slang --keep-hierarchy --top ib_afb_ctrl -G HIST_DEPTH=512 -G QUEUE_DEPTH=40 -f rtl/ib_top.f
rename ib_afb_ctrl gold
blackbox * gold %d
hierarchy -top gold
script mutant_cut.ys
design -stash gold

# GATE
exec -expect-return 0 -- python3 mutant_copy.py M091 rtl/ib_top.f ../gate
read_slang --keep-hierarchy --top ib_afb_ctrl -G HIST_DEPTH=512 -G QUEUE_DEPTH=40 -f ../gate/ib_top.f
rename ib_afb_ctrl gate
blackbox * gate %d
hierarchy -top gate
script mutant_cut.ys
design -copy-from gold -as gold gold

# MITER
equiv_make -make_assert gold gate equiv
hierarchy -top equiv
cutpoint -blackbox
opt_clean

[files]
rtl ../rtl
dv/mutants.py ../dv/mutants.py
dv/mutants.tsv ../dv/mutants.tsv
mutant_copy.py
aldff2dff.v
mutant_cut.ys
