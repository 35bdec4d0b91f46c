rtl/lib/mk_fifo.sv
rtl/lib/mk_fifo_chk.sv
dv/unit/fifo/fifo_test.sv
