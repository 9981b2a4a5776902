[options]
mode bmc
depth 48

[engines]
abc bmc3

[script]
read_slang -D IB_REDUCED -G N_MAX=2 -G KLOG_TOP=4 -G BEAMS_FV=1 -G TAKE_GAP=2 -G RETIRE_GAP=6 -G READY_GAP=2 -G DRAIN_MAX=4 -G CREDIT_GAP=4 -G SCAN=1 -G BOUND_CHECK=0 -G GAP_CHECK=1 -G EVENT_GAP=12 -G WALK_CHECK=1 -G STEP_GAP=16 -G WAIT_GAP=48 --top ib_refresh_fv ib_pkg.sv ib_sgr_pkg.sv ib_fifo.sv ib_ram_1r1w.sv ib_sgr_pfmul.sv ib_slv_outq.sv ib_slv_out.sv ib_slv_fetch.sv ib_slv_values.sv ib_slv_scan.sv ib_slv.sv ib_refresh_fv.sv
prep -top ib_refresh_fv
flatten
opt -full
memory_map
opt -full
opt_clean

[files]
../rtl/ib_pkg.sv
../rtl/ib_sgr_pkg.sv
../rtl/ib_fifo.sv
../rtl/ib_ram_1r1w.sv
../rtl/ib_sgr_pfmul.sv
../rtl/ib_slv_outq.sv
../rtl/ib_slv_out.sv
../rtl/ib_slv_fetch.sv
../rtl/ib_slv_values.sv
../rtl/ib_slv_scan.sv
../rtl/ib_slv.sv
ib_refresh_fv.sv
