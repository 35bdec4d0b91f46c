rtl/pkg/mk_pkg.sv
rtl/pkg/mk_fp_pkg.sv
rtl/if/mk_abort_if.sv
rtl/if/mk_axi_read_if.sv
rtl/if/mk_axi_write_if.sv
rtl/if/mk_bag_if.sv
rtl/if/mk_cache_if.sv
rtl/if/mk_beat_if.sv
rtl/if/mk_cache_control_if.sv
rtl/if/mk_counter_if.sv
rtl/if/mk_drain_if.sv
rtl/if/mk_job_event_if.sv
rtl/if/mk_job_if.sv
rtl/if/mk_log_if.sv
rtl/if/mk_open_if.sv
rtl/if/mk_ring_if.sv
rtl/if/mk_row_if.sv
rtl/if/mk_step_if.sv
rtl/if/mk_table_if.sv
rtl/if/mk_close_if.sv
rtl/if/mk_row_drain_if.sv
rtl/if/mk_update_status_if.sv
rtl/lib/mk_clock_gate.sv
rtl/lib/mk_ram_1r1w.sv
rtl/lib/mk_ram_1rw.sv
rtl/lib/mk_sync_2ff.sv
rtl/lib/mk_fifo.sv
rtl/fp/mk_fp_align.sv
rtl/fp/mk_fp_dequant.sv
rtl/fp/mk_fp_divide.sv
rtl/fp/mk_fp_divide_step.sv
rtl/fp/mk_fp_fma.sv
rtl/fp/mk_fp_lzc.sv
rtl/fp/mk_fp_max.sv
rtl/fp/mk_fp_narrow.sv
rtl/fp/mk_fp_normalize.sv
rtl/fp/mk_fp_round.sv
rtl/fp/mk_fp_widen.sv
rtl/fp/mk_fp_add.sv
rtl/fp/mk_fp_sqrt_step.sv
rtl/fp/mk_fp_sqrt.sv
rtl/fp/mk_fp_quotient.sv
rtl/fp/mk_opt_fold.sv
rtl/fp/mk_opt_scalar.sv
rtl/cache/mk_row_cache_replace.sv
rtl/cache/mk_row_cache_state.sv
rtl/cache/mk_row_cache_fill_queue.sv
rtl/cache/mk_row_cache_data.sv
rtl/cache/mk_row_cache_ways.sv
rtl/cache/mk_row_cache.sv
rtl/port/mk_port.sv
rtl/port/mk_reduce.sv
rtl/port/mk_reduce_bags.sv
rtl/port/mk_reduce_rows.sv
rtl/port/mk_reduce_group.sv
rtl/port/mk_optimizer.sv
rtl/port/mk_rob_lookup.sv
rtl/port/mk_rob.sv
rtl/port/mk_rob_tracker.sv
rtl/port/mk_row_addr.sv
rtl/port/mk_row_addr_header_queue.sv
rtl/port/mk_row_addr_pipeline.sv
rtl/port/mk_row_addr_window.sv
rtl/port/mk_update_table_age.sv
rtl/port/mk_update_table.sv
rtl/port/mk_unpack.sv
rtl/port/mk_row_writer_pack.sv
rtl/port/mk_row_writer_response.sv
rtl/port/mk_row_writer.sv
rtl/ctrl/mk_ctl_axi.sv
rtl/ctrl/mk_index_streamer.sv
rtl/ctrl/mk_index_streamer_fetch.sv
rtl/ctrl/mk_index_streamer_range.sv
rtl/ctrl/mk_index_streamer_former.sv
rtl/ctrl/mk_index_streamer_queue.sv
rtl/ctrl/mk_index_streamer_scan.sv
rtl/ctrl/mk_index_streamer_scatter.sv
rtl/ctrl/mk_index_streamer_adagrad.sv
rtl/ctrl/mk_index_streamer_read.sv
rtl/ctrl/mk_index_streamer_paths.sv
rtl/ctrl/mk_job_engine.sv
rtl/ctrl/mk_job_engine_check.sv
rtl/ctrl/mk_job_engine_slot.sv
rtl/ctrl/mk_job_engine_completion.sv
rtl/ctrl/mk_out_writer.sv
rtl/ctrl/mk_out_writer_axi.sv
rtl/ctrl/mk_power_ctrl.sv
rtl/ctrl/mk_regs.sv
rtl/ctrl/mk_regs_counter.sv
rtl/ctrl/mk_regs_log.sv
rtl/ctrl/mk_regs_table.sv
rtl/top/mk_emb.sv
