`verilator_config

// Coverage is gated on the RTL only, so the testbenches carry no line
// counters. The top-level covergroups stay on.
coverage_off -file "*/dv/unit/*"
coverage_off -file "*/dv/top/tb_top.sv"
coverage_off -file "*/dv/top/ib_top_tb_pkg.sv"
coverage_off -file "*/dv/top/ib_top_if.sv"
coverage_off -file "*/dv/top/ib_axi_mem.sv"
