# MEMORIES AND FLOPS TO PORTS
# Every flop becomes an input for its state and outputs for its next state and
# clock, so equiv_make pairs them by name and the miter has no state left.
proc
memory_map
opt_clean
dffunmap
# Async resets and loads fold into the next state, as a reset mux in front of D.
techmap -map +/adff2dff.v -map aldff2dff.v
opt_clean
# A read past the last word of a memory whose depth is not a power of two is
# left undriven. Tie it to zero on each side, since a free value per side
# would make gold and gate differ on a state that is never reached.
setundef -undriven -zero
# A net driven partly by flops is split, so that its flop part can turn into ports.
splitnets -driver
expose -evert-dff
opt_clean
select -assert-none t:$*ff* t:$mem*
