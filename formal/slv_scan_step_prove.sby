[options]
mode prove
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -D IB_REDUCED -G SCAN=1 -G RETIRE_SPACE=4 --top ib_slv_step_fv ib_pkg.sv ib_sgr_pkg.sv ib_fifo.sv ib_ram_1r1w.sv ib_sgr_pfmul.sv ib_slv_outq.sv ib_slv_out.sv ib_slv_fetch.sv ib_slv_values.sv ib_slv_scan.sv ib_slv.sv ib_slv_step_fv.sv
prep -top ib_slv_step_fv
flatten
opt -full
memory_map
opt -full
cutpoint w:u_slv.u_values.g_r*.u_r.mem_q*
opt -full
simplemap t:*dff*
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
ib_slv_step_fv.sv
