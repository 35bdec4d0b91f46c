rtl/pkg/mk_pkg.sv
rtl/pkg/mk_fp_pkg.sv
rtl/if/mk_row_drain_if.sv
rtl/if/mk_job_if.sv
rtl/if/mk_axi_write_if.sv
rtl/if/mk_update_status_if.sv
rtl/if/mk_job_event_if.sv
rtl/if/mk_log_if.sv
rtl/if/mk_counter_if.sv
rtl/lib/mk_ram_1r1w.sv
rtl/lib/mk_ram_1r1w_chk.sv
rtl/lib/mk_fifo.sv
rtl/lib/mk_fifo_chk.sv
rtl/fp/mk_fp_round.sv
rtl/fp/mk_fp_narrow.sv
rtl/port/mk_row_writer_pack.sv
rtl/port/mk_row_writer_response.sv
rtl/port/mk_row_writer.sv
rtl/port/mk_row_writer_chk.sv
