yosys -import

# READ
set files {}
set list [open rtl/ib_top.f r]
foreach line [split [read $list] "\n"] {
  set line [string trim $line]
  if {$line ne ""} { lappend files $line }
}
close $list
read_slang --top ib_top {*}$files

# ELABORATE
hierarchy -check -top ib_top
proc
flatten
opt_clean

# CHECKS
# check -assert stops on undriven and multiply driven nets and on logic loops.
check -assert
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
stat
