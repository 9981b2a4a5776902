# READ
set files {}
set list [open rtl/ib_top.f r]
foreach line [split [read $list] "\n"] {
  set line [string trim $line]
  if {$line ne ""} { lappend files $line }
}
close $list
yosys read_slang --top ib_top {*}$files

# ELABORATE
yosys hierarchy -check -top ib_top
yosys proc
yosys flatten
yosys opt_clean

# CHECKS
# check -assert stops on undriven and multiply driven nets and on logic loops.
yosys check -assert
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
yosys stat
