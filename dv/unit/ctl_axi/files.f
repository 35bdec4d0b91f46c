rtl/pkg/mk_pkg.sv
rtl/if/mk_axi_read_if.sv
rtl/if/mk_axi_write_if.sv
rtl/ctrl/mk_out_writer_fifo.sv
rtl/ctrl/mk_ctl_axi.sv
rtl/ctrl/mk_out_writer_fifo_chk.sv
rtl/ctrl/mk_ctl_axi_chk.sv
