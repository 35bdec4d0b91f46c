`verilator_config

// the power flow reads only the pins and the gated clocks, so the rest stays out of the trace
tracing_off -scope "mk_emb*"
tracing_on -scope "mk_emb" -levels 1
tracing_on -scope "*_gate"
