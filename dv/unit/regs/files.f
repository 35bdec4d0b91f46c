rtl/pkg/mk_pkg.sv
rtl/if/mk_ring_if.sv
rtl/if/mk_abort_if.sv
rtl/if/mk_table_if.sv
rtl/if/mk_log_if.sv
rtl/if/mk_counter_if.sv
rtl/if/mk_cache_control_if.sv
rtl/lib/mk_ram_1rw.sv
rtl/lib/mk_ram_1rw_chk.sv
rtl/lib/mk_clock_gate.sv
rtl/lib/mk_clock_gate_chk.sv
rtl/ctrl/mk_regs_log.sv
rtl/ctrl/mk_regs_counter.sv
rtl/ctrl/mk_regs_table.sv
rtl/ctrl/mk_regs.sv
rtl/ctrl/mk_regs_chk.sv
