rtl/ib_pkg.sv
rtl/ib_axw_pkg.sv
rtl/ib_bwe_pkg.sv
rtl/ib_sgr_pkg.sv
rtl/ib_ram_1r1w.sv
rtl/ib_ram_1rw.sv
rtl/ib_rst_sync.sv
rtl/ib_fifo.sv
rtl/ib_slv_outq.sv
rtl/ib_slv_out.sv
rtl/ib_slv_fetch.sv
rtl/ib_slv_values.sv
rtl/ib_slv_scan.sv
rtl/ib_slv.sv
rtl/ib_scn_add.sv
rtl/ib_scn.sv
rtl/ib_fft_twiddle.sv
rtl/ib_fft_stage.sv
rtl/ib_fft.sv
rtl/ib_ctrl_regs.sv
rtl/ib_ctrl_check.sv
rtl/ib_ctrl_job.sv
rtl/ib_ctrl_scan.sv
rtl/ib_ctrl.sv
rtl/ib_ingress.sv
rtl/ib_afb_wr.sv
rtl/ib_afb_ctrl.sv
rtl/ib_afb_coef.sv
rtl/ib_afb_lane.sv
rtl/ib_afb.sv
rtl/ib_cal.sv
rtl/ib_ctn.sv
rtl/ib_wst.sv
rtl/ib_bwe_mode.sv
rtl/ib_bwe_sum.sv
rtl/ib_bwe_out.sv
rtl/ib_bwe.sv
rtl/ib_sfb_engine.sv
rtl/ib_sfb_outq.sv
rtl/ib_sfb.sv
rtl/ib_egress_lane.sv
rtl/ib_egress.sv
rtl/ib_trn_nrg.sv
rtl/ib_trn.sv
rtl/ib_sgr_rcp.sv
rtl/ib_sgr_pfmul.sv
rtl/ib_sgr_queue.sv
rtl/ib_sgr_pe_scalar.sv
rtl/ib_sgr_pe_update.sv
rtl/ib_sgr_pe_y.sv
rtl/ib_sgr_pe_read.sv
rtl/ib_sgr_pe_stream.sv
rtl/ib_sgr_pe.sv
rtl/ib_sgr_chain.sv
rtl/ib_sgr_adm.sv
rtl/ib_sgr.sv
rtl/ib_tst_lod.sv
rtl/ib_tst_adm.sv
rtl/ib_tst_tbl.sv
rtl/ib_tst.sv
rtl/ib_stg_table.sv
rtl/ib_stg.sv
rtl/ib_axw.sv
rtl/ib_dmp_weight.sv
rtl/ib_dmp_state.sv
rtl/ib_dmp.sv
rtl/ib_top.sv
