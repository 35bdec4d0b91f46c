rtl/pkg/mk_pkg.sv
rtl/pkg/mk_fp_pkg.sv
rtl/if/mk_step_if.sv
rtl/if/mk_open_if.sv
rtl/if/mk_job_if.sv
rtl/if/mk_drain_if.sv
rtl/if/mk_job_event_if.sv
rtl/if/mk_close_if.sv
rtl/if/mk_row_drain_if.sv
rtl/if/mk_update_status_if.sv
rtl/lib/mk_ram_1r1w.sv
rtl/lib/mk_ram_1r1w_chk.sv
rtl/lib/mk_clock_gate.sv
rtl/lib/mk_clock_gate_chk.sv
rtl/lib/mk_fifo.sv
rtl/lib/mk_fifo_chk.sv
rtl/fp/mk_fp_lzc.sv
rtl/fp/mk_fp_align.sv
rtl/fp/mk_fp_round.sv
rtl/fp/mk_fp_narrow.sv
rtl/fp/mk_fp_normalize.sv
rtl/fp/mk_fp_widen.sv
rtl/fp/mk_fp_fma.sv
rtl/fp/mk_fp_max.sv
rtl/fp/mk_fp_divide_step.sv
rtl/fp/mk_fp_divide.sv
rtl/fp/mk_fp_add.sv
rtl/fp/mk_fp_sqrt_step.sv
rtl/fp/mk_fp_sqrt.sv
rtl/fp/mk_fp_quotient.sv
rtl/fp/mk_opt_fold.sv
rtl/fp/mk_opt_fold_chk.sv
rtl/fp/mk_opt_scalar.sv
rtl/port/mk_reduce_group.sv
rtl/port/mk_reduce_bags.sv
rtl/port/mk_reduce_rows.sv
rtl/port/mk_optimizer.sv
rtl/port/mk_reduce.sv
rtl/port/mk_reduce_chk.sv
rtl/port/mk_optimizer_chk.sv
