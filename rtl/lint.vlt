`verilator_config

// The AXI4 master has no user until the spectrum scan and dumps exist, so its
// inputs are read by nothing.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/ib_top.sv" -match "*axi_*"
