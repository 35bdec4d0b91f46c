rtl/pkg/mk_pkg.sv
rtl/if/mk_bag_if.sv
rtl/if/mk_job_if.sv
rtl/if/mk_open_if.sv
rtl/if/mk_row_if.sv
rtl/if/mk_cache_control_if.sv
rtl/if/mk_job_event_if.sv
rtl/lib/mk_ram_1r1w.sv
rtl/lib/mk_ram_1r1w_chk.sv
rtl/port/mk_row_addr_header_queue.sv
rtl/port/mk_row_addr_pipeline.sv
rtl/port/mk_row_addr_window.sv
rtl/port/mk_row_addr.sv
rtl/port/mk_row_addr_chk.sv
