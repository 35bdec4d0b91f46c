rtl/pkg/mk_pkg.sv
rtl/if/mk_axi_read_if.sv
rtl/if/mk_axi_write_if.sv
rtl/lib/mk_fifo.sv
rtl/ctrl/mk_ctl_axi.sv
rtl/lib/mk_fifo_chk.sv
rtl/ctrl/mk_ctl_axi_chk.sv
