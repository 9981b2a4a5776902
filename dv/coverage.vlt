`verilator_config

// Coverage is gated on the RTL only, so the testbenches carry no line
// counters. The top-level covergroups stay on.
coverage_off -file "*/dv/unit/*"
coverage_off -file "*/dv/top/tb_top.sv"
coverage_off -file "*/dv/top/ib_top_tb_pkg.sv"
coverage_off -file "*/dv/top/ib_top_if.sv"
coverage_off -file "*/dv/top/ib_axi_mem.sv"

// The macro wrappers are outside rtl/ib_top.f, so ram_macro builds them
// without counters too. Their macro choice is a constant function, which
// would show as lines that never run.
coverage_off -file "*/syn/tb/*"
coverage_off -file "*/syn/model/*"
coverage_off -file "*/rtl/ib_ram_1r1w_macro.sv"
coverage_off -file "*/rtl/ib_ram_1rw_macro.sv"
