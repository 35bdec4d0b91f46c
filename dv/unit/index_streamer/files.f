rtl/pkg/mk_pkg.sv
rtl/if/mk_axi_read_if.sv
rtl/if/mk_bag_if.sv
rtl/if/mk_job_if.sv
rtl/if/mk_job_event_if.sv
rtl/if/mk_log_if.sv
rtl/lib/mk_ram_1r1w.sv
rtl/lib/mk_ram_1r1w_chk.sv
rtl/ctrl/mk_index_streamer_fetch.sv
rtl/ctrl/mk_index_streamer_queue.sv
rtl/ctrl/mk_index_streamer_scan.sv
rtl/ctrl/mk_index_streamer_former.sv
rtl/ctrl/mk_index_streamer.sv
rtl/ctrl/mk_index_streamer_fetch_chk.sv
rtl/ctrl/mk_index_streamer_queue_chk.sv
rtl/ctrl/mk_index_streamer_former_chk.sv
rtl/ctrl/mk_index_streamer_chk.sv
