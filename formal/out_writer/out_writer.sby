[tasks]
busy_while_offered

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang --top formal_out_writer mk_pkg.sv mk_fp_pkg.sv mk_drain_if.sv mk_bag_if.sv mk_job_if.sv mk_axi_write_if.sv mk_job_event_if.sv mk_log_if.sv mk_clock_gate.sv mk_ram_1r1w.sv mk_fifo.sv mk_fp_lzc.sv mk_fp_round.sv mk_fp_divide_step.sv mk_fp_divide.sv mk_fp_narrow.sv mk_out_writer_axi.sv mk_out_writer.sv formal_out_writer.sv
prep -top formal_out_writer
flatten
memory_map
opt -fast

# Every register and latch is cut into a free value, so the property holds in every state, reached
# or not, and the gated clock of the dividers needs no model.
cutpoint formal_out_writer/t:$*ff* formal_out_writer/t:$*latch*
opt_clean

[files]
mk_pkg.sv rtl/pkg/mk_pkg.sv
mk_fp_pkg.sv rtl/pkg/mk_fp_pkg.sv
mk_drain_if.sv rtl/if/mk_drain_if.sv
mk_bag_if.sv rtl/if/mk_bag_if.sv
mk_job_if.sv rtl/if/mk_job_if.sv
mk_axi_write_if.sv rtl/if/mk_axi_write_if.sv
mk_job_event_if.sv rtl/if/mk_job_event_if.sv
mk_log_if.sv rtl/if/mk_log_if.sv
mk_clock_gate.sv rtl/lib/mk_clock_gate.sv
mk_ram_1r1w.sv rtl/lib/mk_ram_1r1w.sv
mk_fifo.sv rtl/lib/mk_fifo.sv
mk_fp_lzc.sv rtl/fp/mk_fp_lzc.sv
mk_fp_round.sv rtl/fp/mk_fp_round.sv
mk_fp_divide_step.sv rtl/fp/mk_fp_divide_step.sv
mk_fp_divide.sv rtl/fp/mk_fp_divide.sv
mk_fp_narrow.sv rtl/fp/mk_fp_narrow.sv
mk_out_writer_axi.sv rtl/ctrl/mk_out_writer_axi.sv
mk_out_writer.sv rtl/ctrl/mk_out_writer.sv
formal_out_writer.sv formal/out_writer/formal_out_writer.sv
