dv/coverage/mk_emb_cov.sv
dv/coverage/mk_job_engine_cov.sv
dv/coverage/mk_index_streamer_range_cov.sv
dv/coverage/mk_regs_cov.sv
dv/coverage/mk_power_ctrl_cov.sv
dv/coverage/mk_rob_cov.sv
dv/coverage/mk_row_cache_cov.sv
dv/coverage/mk_row_cache_ways_cov.sv
dv/coverage/mk_unpack_cov.sv
dv/coverage/mk_reduce_cov.sv
dv/coverage/mk_index_streamer_scatter_cov.sv
dv/coverage/mk_update_table_cov.sv
dv/coverage/mk_reduce_rows_cov.sv
dv/coverage/mk_row_writer_cov.sv
