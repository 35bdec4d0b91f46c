rtl/pkg/mk_pkg.sv
rtl/pkg/mk_fp_pkg.sv
rtl/if/mk_axi_read_if.sv
rtl/if/mk_bag_if.sv
rtl/if/mk_job_if.sv
rtl/if/mk_job_event_if.sv
rtl/if/mk_log_if.sv
rtl/lib/mk_clock_gate.sv
rtl/lib/mk_clock_gate_chk.sv
rtl/lib/mk_ram_1r1w.sv
rtl/lib/mk_ram_1r1w_chk.sv
rtl/fp/mk_fp_lzc.sv
rtl/fp/mk_fp_round.sv
rtl/fp/mk_fp_divide_step.sv
rtl/fp/mk_fp_divide.sv
rtl/ctrl/mk_index_streamer_fetch.sv
rtl/ctrl/mk_index_streamer_queue.sv
rtl/ctrl/mk_index_streamer_scan.sv
rtl/ctrl/mk_index_streamer_range.sv
rtl/ctrl/mk_index_streamer_former.sv
rtl/ctrl/mk_index_streamer_scatter.sv
rtl/ctrl/mk_index_streamer_adagrad.sv
rtl/ctrl/mk_index_streamer_read.sv
rtl/ctrl/mk_index_streamer_paths.sv
rtl/ctrl/mk_index_streamer.sv
rtl/ctrl/mk_index_streamer_fetch_chk.sv
rtl/ctrl/mk_index_streamer_queue_chk.sv
rtl/ctrl/mk_index_streamer_range_chk.sv
rtl/ctrl/mk_index_streamer_former_chk.sv
rtl/ctrl/mk_index_streamer_scatter_chk.sv
rtl/ctrl/mk_index_streamer_adagrad_chk.sv
rtl/ctrl/mk_index_streamer_chk.sv
