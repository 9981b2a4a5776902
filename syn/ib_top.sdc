# Times in ps, as in the ASAP7 libraries.
set clk_period 2083

# CLOCK
# 480 MHz. The clock is ideal until clock tree synthesis.
create_clock -name clk -period $clk_period [get_ports clk]

set clk_port [get_ports clk]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set data_outputs [all_outputs]

# Port delays are measured from the clock as it reaches one of our own flops.
# Every flop of the block hangs on one balanced tree, and the SoC register
# slices at the chip ports must be balanced with it, so the flop that drives
# an input or captures an output sees the clock then too, not at the clock
# port. Without this a propagated clock moves every capture flop later by the
# insertion delay but not the port, and about 150 ps of false hold violation
# appears on every input. Before clock tree synthesis the clock is ideal and
# nothing changes.
set clock_reference [lindex [get_pins -quiet */CLK] 0]
set port_reference {}
if {$clock_reference ne ""} {
  set port_reference [list -reference_pin $clock_reference]
}

# UNIT BOUNDARY
# A unit run sees the nets between units as ports. Each net is split into the
# driving unit's budget from its last flop to the output pin, a wire allowance
# for the route and repeaters between the units, and the receiving unit's
# budget from its input pin to its first flop. The three add up to one period.
# The route is taken as 300 um of repeated wire, and its derivation is in
# doc/synthesis.rst.
set driver_budget 733
set route_allowance 250
set receiver_budget [expr {$clk_period - $driver_budget - $route_allowance}]

set_input_delay -max [expr {$driver_budget + $route_allowance}] -clock clk {*}$port_reference $data_inputs
set_output_delay -max [expr {$route_allowance + $receiver_budget}] -clock clk {*}$port_reference $data_outputs

# Every route ends in a repeater in front of the receiving pin, which the
# driving cell stands for, with the slew that 100 um of wire leaves at its
# input. The tools add only the part of its delay that the load causes, so
# its delay at zero load is in the allowance. An output drives the first
# 100 um segment and the next repeater.
set repeater_cell BUFx6f_ASAP7_75t_R
set repeater_slew 100
set segment_load 18.5
set_driving_cell -lib_cell $repeater_cell -pin Y \
  -input_transition_rise $repeater_slew -input_transition_fall $repeater_slew $data_inputs
set_load $segment_load $data_outputs

# HOLD
# The earliest input change is the clock to output of a driving flop, 34 ps
# for DFFHQNx1 at the fast corner, taken as 30 ps. A unit output must not
# change earlier than that either, because the route between two abutting
# units can be as short as its last repeater.
set earliest_change 30
set_input_delay -min $earliest_change -clock clk {*}$port_reference $data_inputs
set_output_delay -min [expr {-$earliest_change}] -clock clk {*}$port_reference $data_outputs

# BLOCK-WIDE NETS
# The synchronized reset and the mode, hold and clear registers of ib_ctrl
# reach units all over the block through one buffer tree, up to 1,400 um of
# route from the centre, which takes 1,250 ps at WC. Their driver is a flop
# with no logic behind it, so it gets 200 ps and the receiving unit the rest.
# ib_axw names the job clear ctrl_axw_clear, and the FFT and PE parts name
# the datapath clear clear. Other submodules use clear for local clears, so
# the name is taken only where it is known to be the datapath clear.
set broadcast_ports {ctrl_mode* ctrl_dp_hold ctrl_dp_clear ctrl_job_clear ctrl_axw_clear rst_sync_n}
if {$::env(IB_UNIT) ni {ib_top ib_rst_sync}} {
  lappend broadcast_ports rst_n
}
if {[string match ib_fft* $::env(IB_UNIT)] || [string match ib_part_fft_* $::env(IB_UNIT)]
    || [string match ib_sgr_pe* $::env(IB_UNIT)]} {
  lappend broadcast_ports clear
}
set broadcast_driver 200
set broadcast_allowance 1250
set broadcast_receiver [expr {$clk_period - $broadcast_driver - $broadcast_allowance}]
set broadcast_inputs [get_ports -quiet -filter "direction == input" $broadcast_ports]
set broadcast_outputs [get_ports -quiet -filter "direction == output" $broadcast_ports]
if {[llength $broadcast_inputs] > 0} {
  set_input_delay -max [expr {$broadcast_driver + $broadcast_allowance}] -clock clk {*}$port_reference $broadcast_inputs
}
if {[llength $broadcast_outputs] > 0} {
  set_output_delay -max [expr {$broadcast_allowance + $broadcast_receiver}] -clock clk {*}$port_reference $broadcast_outputs
}

# CHIP PORTS
# APB, the stream lanes, the AXI4 master and irq meet the SoC fabric. Its
# register slices and the route to the block edge are allowed 625 ps (30%)
# on either side. The receiving flop in the SoC needs up to about 10 ps of
# hold at the fast corner. These override the unit budget on the ports that
# carry these names, and keep the repeater load and driving cell above.
set chip_ports {apb_* rx_* tx_* axi_* irq}
set chip_inputs [get_ports -quiet -filter "direction == input" $chip_ports]
set chip_outputs [get_ports -quiet -filter "direction == output" $chip_ports]
if {[llength $chip_inputs] > 0} {
  set_input_delay -max 625 -clock clk {*}$port_reference $chip_inputs
  set_input_delay -min $earliest_change -clock clk {*}$port_reference $chip_inputs
}
if {[llength $chip_outputs] > 0} {
  set_output_delay -max 625 -clock clk {*}$port_reference $chip_outputs
  set_output_delay -min -10 -clock clk {*}$port_reference $chip_outputs
}

# PART BOUNDARIES
# A unit too large for one layout is laid out part by part, and a part run
# sees the nets to its sibling parts as ports. These get the unit budgets
# above unless a path crosses the boundary without a register, or reaches its
# first flop only through deep logic. Such ports get their own delays here.
# Parts of one unit are placed side by side, so their route is one 100 um
# segment into the receiving repeater, 74 ps at WC with that repeater at
# zero load, taken as 75 ps.
# The two sides of every such net and this allowance add up to one period.
set part_allowance 75

proc part_inputs {ports delay} {
  upvar port_reference port_reference
  set inputs [get_ports -quiet -filter "direction == input" $ports]
  if {[llength $inputs] > 0} {
    set_input_delay -max $delay -clock clk {*}$port_reference $inputs
  }
}

proc part_outputs {ports delay} {
  upvar port_reference port_reference
  set outputs [get_ports -quiet -filter "direction == output" $ports]
  if {[llength $outputs] > 0} {
    set_output_delay -max $delay -clock clk {*}$port_reference $outputs
  }
}

switch -glob $::env(IB_UNIT) {
  ib_part_fft_stage* {
    # Stages of the FFT pipeline. Every output is a flop, an AND of two
    # flops (out_first) or the read mux of the small size FIFO (out_k_log2),
    # so it is given 470 ps for the clock to output and that logic. An input
    # then has 1,538 ps, because in_first and in_k_log2 set the commutator
    # swap, which selects the operand of the 21-bit butterfly add, and in
    # stage 0 they also address the twiddle table.
    set stage_output 470
    part_inputs {in_*} [expr {$stage_output + $part_allowance}]
    part_outputs {out_*} [expr {$clk_period - $stage_output}]
  }
  ib_sgr_pe_update {
    # kx_re, kx_im and kx_scale are flops of the scalar path that feed only
    # the 20 x 13 partial products. The scalar path is given 300 ps to drive
    # them, and the products get the remaining 1,708 ps.
    part_inputs {kx_*} [expr {300 + $part_allowance}]
    # The PE forms start_addr from the row table, a mux over the rows and an
    # add, start_target from the row kind and start_len from the side of the
    # visit. The PE level is given 1,175 ps for this, leaving 833 ps for the
    # length test and the address mux.
    part_inputs {start*} [expr {1175 + $part_allowance}]
  }
  ib_sgr_pe_scalar {
    # The other side of the kx nets above.
    part_outputs {kx_*} [expr {$clk_period - 300}]
  }
  ib_sgr_pe_y {
    # The operands come from flops of the PE level and the products from
    # flops of the scalar path, so each is given 300 ps like kx above. start
    # is formed by the PE from its pop count and keeps the unit budget.
    part_inputs {start_* mul_product* part_re* part_im*} [expr {300 + $part_allowance}]
    # mul_a and mul_b pass the operands straight on to the kap multiplier of
    # the scalar path, part_m passes the product on to its kx multiplier, and
    # mul_valid passes start on to the multiplier's register enables. Such a
    # path gets 150 ps in the part, because the repeater at the input also
    # drives the part's own loads of the operand (92 fF and 104 ps on
    # start_q at WC in the first run, with a budget of 100 ps). The scalar
    # path gets the rest after its route.
    set through 150
    part_outputs {mul_a* mul_b* part_m*} [expr {$clk_period - 300 - $part_allowance - $through}]
    part_outputs {mul_valid} [expr {$receiver_budget - $through}]
  }
  ib_sgr_rcp {
    # In ib_sgr the operand of the lambda reciprocal passes the hold select
    # from a unit input (slv_sgr_rcp_value, at 983 ps), which takes about
    # 117 ps, so with the part route it arrives at 1,175 ps and the seed table
    # gets the remaining 908 ps.
    part_inputs {in_*} 1175
  }
}

# RESET
# A unit's rst_n comes from the synchronizer flop in ib_top, so it carries
# the block-wide budgets above like a data input, and recovery and removal are
# checked on every asynchronous flop pin. Only a layout run does this. The
# flow buffers the reset nets when it repairs the placed design, ahead of the
# timing repair after clock tree synthesis, so the checks then see a real
# reset tree. The synthesis timing run has no placement and cuts the pins.
set time_reset [expr {[info exists ::env(IB_TIME_RESET)] && $::env(IB_TIME_RESET)}]
set async_pins [get_pins -quiet {*/RESETN */SETN}]
if {!$time_reset && [llength $async_pins] > 0} {
  set_false_path -to $async_pins
}

# The chip's rst_n is asynchronous and is read only by the synchronizer,
# which releases it on the clock, so it is never timed at ib_top or in the
# synchronizer's own layout.
if {!$time_reset || $::env(IB_UNIT) in {ib_top ib_rst_sync}} {
  set_false_path -from [get_ports rst_n]
}
