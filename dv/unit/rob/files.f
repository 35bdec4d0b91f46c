rtl/pkg/mk_pkg.sv
rtl/if/mk_row_if.sv
rtl/if/mk_axi_read_if.sv
rtl/if/mk_beat_if.sv
rtl/if/mk_cache_if.sv
rtl/if/mk_job_if.sv
rtl/if/mk_job_event_if.sv
rtl/if/mk_log_if.sv
rtl/if/mk_counter_if.sv
rtl/lib/mk_ram_1r1w.sv
rtl/lib/mk_ram_1r1w_chk.sv
rtl/port/mk_rob_tracker.sv
rtl/port/mk_rob_lookup.sv
rtl/port/mk_rob.sv
rtl/port/mk_rob_tracker_chk.sv
rtl/port/mk_rob_lookup_chk.sv
rtl/port/mk_rob_chk.sv
