[options]
mode prove
depth 1
timeout 1500

[engines]
smtbmc bitwuzla

[script]
read_slang --top formal_stage_miter_libraries mk_pkg.sv mk_fp_pkg.sv mk_bag_if.sv mk_clock_gate.sv mk_fp_lzc.sv mk_fp_round.sv mk_fp_divide_step.sv mk_fp_divide.sv mk_index_streamer_range.sv formal_stage_miter.sv -v original=original.sv -v mutant=mutant.sv
# the gated clock of the dividers has no model here, so their results are cut
cutpoint w:u_original.reciprocal w:u_mutant.reciprocal
prep -top formal_stage_miter
memory_map
opt -fast

[files]
mk_pkg.sv rtl/pkg/mk_pkg.sv
mk_fp_pkg.sv rtl/pkg/mk_fp_pkg.sv
mk_bag_if.sv rtl/if/mk_bag_if.sv
mk_clock_gate.sv rtl/lib/mk_clock_gate.sv
mk_fp_lzc.sv rtl/fp/mk_fp_lzc.sv
mk_fp_round.sv rtl/fp/mk_fp_round.sv
mk_fp_divide_step.sv rtl/fp/mk_fp_divide_step.sv
mk_fp_divide.sv rtl/fp/mk_fp_divide.sv
mk_index_streamer_range.sv rtl/ctrl/mk_index_streamer_range.sv
formal_stage_miter.sv formal/index_streamer/formal_stage_miter.sv
original.sv rtl/ctrl/mk_index_streamer_scatter.sv
mutant.sv $MUTANT_COPY/rtl/ctrl/mk_index_streamer_scatter.sv
