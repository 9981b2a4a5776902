rtl/chk/ib_fifo_chk.sv
