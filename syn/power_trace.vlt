`verilator_config

// checkers and probes are not in the netlist
tracing_off -scope "*.u_mk_*_chk*"
tracing_off -scope "*.u_mk_*_probe*"
