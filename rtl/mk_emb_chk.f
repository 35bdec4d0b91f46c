rtl/ctrl/mk_ctl_axi_chk.sv
rtl/ctrl/mk_index_streamer_chk.sv
rtl/ctrl/mk_index_streamer_fetch_chk.sv
rtl/ctrl/mk_index_streamer_range_chk.sv
rtl/ctrl/mk_index_streamer_former_chk.sv
rtl/ctrl/mk_index_streamer_queue_chk.sv
rtl/ctrl/mk_index_streamer_scatter_chk.sv
rtl/ctrl/mk_index_streamer_adagrad_chk.sv
rtl/ctrl/mk_out_writer_chk.sv
rtl/ctrl/mk_out_writer_axi_chk.sv
rtl/ctrl/mk_job_engine_chk.sv
rtl/ctrl/mk_job_engine_completion_chk.sv
rtl/ctrl/mk_power_ctrl_chk.sv
rtl/ctrl/mk_regs_chk.sv
rtl/lib/mk_clock_gate_chk.sv
rtl/lib/mk_ram_1r1w_chk.sv
rtl/lib/mk_ram_1r1w_bank_chk.sv
rtl/lib/mk_ram_1rw_chk.sv
rtl/lib/mk_ram_1rw_bank_chk.sv
rtl/lib/mk_fifo_chk.sv
rtl/port/mk_port_chk.sv
rtl/port/mk_reduce_chk.sv
rtl/port/mk_optimizer_chk.sv
rtl/port/mk_rob_chk.sv
rtl/port/mk_rob_tracker_chk.sv
rtl/port/mk_rob_lookup_chk.sv
rtl/port/mk_row_addr_chk.sv
rtl/port/mk_update_table_chk.sv
rtl/port/mk_unpack_chk.sv
rtl/port/mk_row_writer_chk.sv
rtl/fp/mk_opt_fold_chk.sv
rtl/cache/mk_row_cache_chk.sv
rtl/top/mk_emb_power_chk.sv
