[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
exec -expect-return 0 -- python3 mutant_copy.py M162 rtl/ib_top.f ../gate

# FORWARD FFT
read_slang --keep-hierarchy --top ib_fft -G INVERSE=0 -G SIDE_W=10 -f rtl/ib_top.f
rename ib_fft gold
blackbox * gold %d
hierarchy -top gold
script mutant_cut.ys
design -stash gold

read_slang --keep-hierarchy --top ib_fft -G INVERSE=0 -G SIDE_W=10 -f ../gate/ib_top.f
rename ib_fft gate
blackbox * gate %d
hierarchy -top gate
script mutant_cut.ys
design -copy-from gold -as gold gold
equiv_make -make_assert gold gate equiv_forward
hierarchy -top equiv_forward
cutpoint -blackbox
opt_clean
design -stash forward

# INVERSE FFT
read_slang --keep-hierarchy --top ib_fft -G INVERSE=1 -G SIDE_W=2 -f rtl/ib_top.f
rename ib_fft gold
blackbox * gold %d
hierarchy -top gold
script mutant_cut.ys
design -stash gold

read_slang --keep-hierarchy --top ib_fft -G INVERSE=1 -G SIDE_W=2 -f ../gate/ib_top.f
rename ib_fft gate
blackbox * gate %d
hierarchy -top gate
script mutant_cut.ys
design -copy-from gold -as gold gold
equiv_make -make_assert gold gate equiv_inverse
hierarchy -top equiv_inverse
cutpoint -blackbox
opt_clean

# MITER
# Both checks sit under one top, with their inputs left open as free values.
design -copy-from forward -as equiv_forward equiv_forward
read_verilog -sv mutant_both.sv
hierarchy -top mutant_both

[file mutant_both.sv]
module mutant_both;
  equiv_forward forward ();
  equiv_inverse inverse ();
endmodule

[files]
rtl ../rtl
dv/mutants.py ../dv/mutants.py
dv/mutants.tsv ../dv/mutants.tsv
mutant_copy.py
aldff2dff.v
mutant_cut.ys
