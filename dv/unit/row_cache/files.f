rtl/pkg/mk_pkg.sv
rtl/if/mk_cache_if.sv
rtl/if/mk_cache_control_if.sv
rtl/lib/mk_clock_gate.sv
rtl/lib/mk_clock_gate_chk.sv
rtl/lib/mk_ram_1rw.sv
rtl/lib/mk_ram_1r1w.sv
rtl/lib/mk_ram_1rw_chk.sv
rtl/lib/mk_ram_1r1w_chk.sv
rtl/cache/mk_row_cache_replace.sv
rtl/cache/mk_row_cache_state.sv
rtl/cache/mk_row_cache_fill_queue.sv
rtl/cache/mk_row_cache_data.sv
rtl/cache/mk_row_cache_ways.sv
rtl/cache/mk_row_cache.sv
rtl/cache/mk_row_cache_chk.sv
