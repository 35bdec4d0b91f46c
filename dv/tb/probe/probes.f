dv/tb/probe/mk_index_streamer_probe.sv
dv/tb/probe/mk_job_engine_probe.sv
dv/tb/probe/mk_port_probe.sv
dv/tb/probe/mk_row_addr_probe.sv
dv/tb/probe/mk_rob_probe.sv
dv/tb/probe/mk_reduce_probe.sv
dv/tb/probe/mk_lanes_probe.sv
dv/tb/probe/mk_port_clock_probe.sv
