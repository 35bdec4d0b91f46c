rtl/pkg/mk_pkg.sv
rtl/pkg/mk_fp_pkg.sv
rtl/if/mk_drain_if.sv
rtl/if/mk_bag_if.sv
rtl/if/mk_job_if.sv
rtl/if/mk_job_event_if.sv
rtl/if/mk_log_if.sv
rtl/if/mk_axi_write_if.sv
rtl/fp/mk_fp_lzc.sv
rtl/fp/mk_fp_round.sv
rtl/fp/mk_fp_divide_step.sv
rtl/fp/mk_fp_divide.sv
rtl/fp/mk_fp_narrow.sv
rtl/lib/mk_clock_gate.sv
rtl/lib/mk_clock_gate_chk.sv
rtl/lib/mk_fifo.sv
rtl/lib/mk_ram_1r1w.sv
rtl/ctrl/mk_out_writer_axi.sv
rtl/ctrl/mk_out_writer.sv
rtl/lib/mk_fifo_chk.sv
rtl/lib/mk_ram_1r1w_chk.sv
rtl/ctrl/mk_out_writer_chk.sv
rtl/ctrl/mk_out_writer_axi_chk.sv
