rtl/pkg/mk_pkg.sv
rtl/if/mk_ring_if.sv
rtl/if/mk_abort_if.sv
rtl/if/mk_table_if.sv
rtl/if/mk_log_if.sv
rtl/if/mk_job_if.sv
rtl/if/mk_job_event_if.sv
rtl/if/mk_axi_read_if.sv
rtl/if/mk_axi_write_if.sv
rtl/ctrl/mk_job_engine_check.sv
rtl/ctrl/mk_job_engine_slot.sv
rtl/ctrl/mk_job_engine_completion.sv
rtl/ctrl/mk_job_engine.sv
rtl/ctrl/mk_job_engine_chk.sv
rtl/ctrl/mk_job_engine_completion_chk.sv
