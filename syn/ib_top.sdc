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
# A unit run sees the nets between units as ports. The output and input
# budgets add up to one period, so units that meet them also meet on the
# path between them. The driving unit gets 833 ps (40%) from its last flop
# to the output, enough for a flop, a little logic and the route to the next
# unit, and the receiving unit gets the other 1,250 ps (60%) from its input
# to its first flop.
set_input_delay -max 833 -clock clk {*}$port_reference $data_inputs
set_output_delay -max 1250 -clock clk {*}$port_reference $data_outputs

# The earliest input change is the clock to output of a driving flop, 34 ps
# for DFFHQNx1 at the fast corner, taken as 30 ps.
set_input_delay -min 30 -clock clk {*}$port_reference $data_inputs

# The receiving flop needs up to about 10 ps of hold at the fast corner.
set_output_delay -min -10 -clock clk {*}$port_reference $data_outputs

# CHIP PORTS
# APB, the stream lanes, the AXI4 master and irq meet the SoC fabric. Its
# register slices and the route to the block edge are allowed 625 ps (30%)
# on either side. The minimum values are the same flop and hold figures as
# above. These override the unit budget on the ports that carry these names.
set chip_ports {apb_* rx_* tx_* axi_* irq}
set chip_inputs [get_ports -quiet -filter "direction == input" $chip_ports]
set chip_outputs [get_ports -quiet -filter "direction == output" $chip_ports]
if {[llength $chip_inputs] > 0} {
  set_input_delay -max 625 -clock clk {*}$port_reference $chip_inputs
  set_input_delay -min 30 -clock clk {*}$port_reference $chip_inputs
}
if {[llength $chip_outputs] > 0} {
  set_output_delay -max 625 -clock clk {*}$port_reference $chip_outputs
  set_output_delay -min -10 -clock clk {*}$port_reference $chip_outputs
}

# PART BOUNDARIES
# A unit too large for one layout is laid out part by part, and a part run
# sees the nets to its sibling parts as ports. These get the unit budgets
# above unless a path crosses the boundary without a register, or reaches its
# first flop only through deep logic. Such ports get their own delays here,
# and the two sides of every such net still add up to one period.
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
    # so it is given 500 ps for the clock to output, that logic and the
    # route to the next stage. An input then has 1,583 ps, because in_first
    # and in_k_log2 set the commutator swap, which selects the operand of the
    # 21-bit butterfly add, and in stage 0 they also address the twiddle
    # table.
    part_inputs {in_*} 500
    part_outputs {out_*} 1583
  }
  ib_sgr_pe_update {
    # kx_re, kx_im and kx_scale are flops of the scalar path that feed only
    # the 20 x 13 partial products, so they arrive at 400 ps and the
    # products get the remaining 1,683 ps.
    part_inputs {kx_*} 400
    # The PE forms start_addr from the row table, a mux over the rows and an
    # add, start_target from the row kind and start_len from the side of the
    # visit. These arrive at 1,250 ps, leaving 833 ps for the length test and
    # the address mux.
    part_inputs {start*} 1250
  }
  ib_sgr_pe_scalar {
    # The other side of the kx nets above.
    part_outputs {kx_*} 1683
  }
  ib_sgr_rcp {
    # In ib_sgr the operand of the lambda reciprocal passes the hold select
    # from a unit input (slv_sgr_rcp_value, at 833 ps), so it arrives at
    # 950 ps and the seed table gets the remaining 1,133 ps.
    part_inputs {in_*} 950
  }
}

# RESET
# A unit's rst_n comes from the synchronizer flop in ib_top, so it carries
# the unit budgets above like any data input, and recovery and removal are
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
# which releases it on the clock, so it is never timed at ib_top.
if {!$time_reset || $::env(IB_UNIT) eq "ib_top"} {
  set_false_path -from [get_ports rst_n]
}
