# READ
# Slow corner, RVT cells and the platform memory macros.
set platform_dir $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform_dir/lib/NLDM
read_lef $platform_dir/lef/asap7_tech_1x_201209.lef
read_lef $platform_dir/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lef [lsort [glob $platform_dir/lef/fakeregfile_*.lef $platform_dir/lef/fakeram7_*.lef]] {
  read_lef $lef
}
foreach lib [concat \
  [lsort [glob $lib_dir/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_SS_*.lib*]] \
  [lsort [glob $lib_dir/fakeregfile_*.lib $lib_dir/fakeram7_*.lib]]] {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(IB_UNIT)
read_sdc $::env(IB_ROOT)/syn/ib_top.sdc

proc report_timing_summary {title} {
  puts "== $title"
  report_tns -digits 0
  report_wns -digits 0
  report_worst_slack -max -digits 0
  report_worst_slack -min -digits 0
  report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
    -unique_paths_to_endpoint -fields {fanout} -digits 0
  report_checks -path_delay min -group_path_count 3 -digits 0
}

# SYNTHESIS NETLIST
# Without placement there are no wires, so these are gate delays and pin
# loads only.
check_setup -verbose
report_timing_summary "synthesis netlist"

# ELECTRICAL REPAIR
# Yosys leaves high-fanout nets unbuffered, and a RAM address that drives 256
# macros then hides every logic path. Repair slew and load as the floorplan
# step will, and time again.
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
repair_design
report_timing_summary "after repair_design"

# Worst path that starts and ends inside the netlist, which is free of the
# port budgets.
puts "== register to register"
report_checks -path_delay max -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -fields {fanout} -digits 0

# HIGH-FANOUT NETS CUT
# repair_design cannot build a buffer tree without placement, so a register
# that drives more than 64 pins (a RAM address across 256 macros) stays slow.
# List those nets, cut them, and time what is left, which is the logic.
set fanout_limit 64
set wide_nets {}
foreach pin [all_registers -output_pins] {
  set net [get_nets -quiet -of_objects $pin]
  if {$net ne "" && [llength [get_pins -quiet -of_objects $net -filter "direction == input"]] > $fanout_limit} {
    lappend wide_nets $net
  }
}
puts "== high-fanout nets"
foreach net $wide_nets {
  puts "[get_full_name $net] [llength [get_pins -of_objects $net -filter "direction == input"]]"
}
if {[llength $wide_nets] > 0} {
  set_false_path -through $wide_nets
}
report_timing_summary "high-fanout nets cut"

# PORT PATHS
# The two port budgets of a net between units and its route allowance add up
# to one period, so the slack of that path is the sum of its two halves. List
# the worst path from every input and to every output to allow that sum.
puts "== ports"
set clock_port [get_ports clk]
foreach port [all_inputs] {
  if {$port eq $clock_port} {
    continue
  }
  set path [find_timing_paths -from $port -path_delay max]
  if {$path ne ""} {
    puts [format "in %s %.0f %s" [get_full_name $port] [get_property $path slack] \
      [get_full_name [get_property $path endpoint]]]
  }
}
foreach port [all_outputs] {
  set path [find_timing_paths -to $port -path_delay max]
  if {$path ne ""} {
    puts [format "out %s %.0f %s" [get_full_name $port] [get_property $path slack] \
      [get_full_name [get_property $path startpoint]]]
  }
}
