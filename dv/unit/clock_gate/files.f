rtl/lib/mk_clock_gate.sv
rtl/lib/mk_clock_gate_chk.sv
