rtl/pkg/mk_pkg.sv
rtl/if/mk_job_if.sv
rtl/if/mk_row_if.sv
rtl/if/mk_close_if.sv
rtl/if/mk_update_status_if.sv
rtl/lib/mk_fifo.sv
rtl/lib/mk_fifo_chk.sv
rtl/port/mk_update_table_age.sv
rtl/port/mk_update_table.sv
rtl/port/mk_update_table_chk.sv
