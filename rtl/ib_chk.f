rtl/chk/ib_fifo_chk.sv
rtl/chk/ib_ingress_chk.sv
rtl/chk/ib_afb_chk.sv
rtl/chk/ib_cal_chk.sv
rtl/chk/ib_ctn_chk.sv
rtl/chk/ib_sfb_chk.sv
rtl/chk/ib_egress_chk.sv
rtl/chk/ib_fft_chk.sv
rtl/chk/ib_bwe_chk.sv
rtl/chk/ib_wst_chk.sv
rtl/chk/ib_wst_commit_chk.sv
rtl/chk/ib_ctrl_chk.sv
rtl/chk/ib_trn_chk.sv
rtl/chk/ib_tst_chk.sv
rtl/chk/ib_sgr_queue_chk.sv
rtl/chk/ib_sgr_pe_chk.sv
rtl/chk/ib_sgr_chk.sv
rtl/chk/ib_stg_chk.sv
rtl/chk/ib_axw_chk.sv
rtl/chk/ib_dmp_chk.sv
rtl/chk/ib_slv_chk.sv
rtl/chk/ib_scn_chk.sv
rtl/chk/ib_top_chk.sv
rtl/chk/ib_axi_port_chk.sv
