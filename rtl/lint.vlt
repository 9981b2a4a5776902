`verilator_config

// Package constants serve every unit, so a build need not use each one.
lint_off -rule UNUSEDPARAM -file "*/rtl/ib_pkg.sv"
lint_off -rule UNUSEDPARAM -file "rtl/ib_pkg.sv"

// The four lane FFTs run in lockstep, so the sideband of lanes 1 to 3 repeats
// lane 0 and is not read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ib_top.sv" -match "*'fft_cal_*"

// The AXI4 master keeps a flag that rises one clock after reset release, so
// its AXI4 ready and valid outputs stay low in that clock. Verilator reduces
// the flag to a copy of the synchronized reset and then sees that net used as
// data as well as reset.
lint_off -rule SYNCASYNCNET -file "*rtl/ib_rst_sync.sv" -match "*sync_q*"

// Checkers disable their properties on the asynchronous reset through
// disable iff, which Verilator reads as a synchronous use of the same net.
lint_off -rule SYNCASYNCNET -file "*rtl/chk/*"

// The FIFO checker is bound to the whole handshake, and no property reads in_valid.
lint_off -rule UNUSEDSIGNAL -file "*rtl/chk/ib_fifo_chk.sv"

// The state store checker decodes only the table request's select and
// strobes; address and data belong to the store's own table tests.
lint_off -rule UNUSEDSIGNAL -file "*rtl/chk/ib_tst_chk.sv" -match "*'tbl_req'*"

// The array checker keeps its latency and interval statistics in one block
// that reads and updates them in place; it is never synthesized.
lint_off -rule BLKSEQ -file "*rtl/chk/ib_sgr_chk.sv"

// The PE checker is bound to the PE's whole interface and reads only part of it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/chk/ib_sgr_pe_chk.sv"
