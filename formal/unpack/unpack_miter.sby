[options]
mode prove
depth 1
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang --top formal_unpack_miter_libraries mk_pkg.sv mk_fp_pkg.sv mk_beat_if.sv mk_job_if.sv mk_step_if.sv mk_clock_gate.sv mk_fp_lzc.sv mk_fp_align.sv mk_fp_round.sv mk_fp_normalize.sv mk_fp_widen.sv mk_fp_dequant.sv formal_unpack_miter.sv -v original=original.sv -v mutant=mutant.sv
prep -top formal_unpack_miter
flatten

# Each lane group's gated clocks become clock enables of clk, taken from the gate latches, and no
# flop may be left on another clock. declockgate knows the gate's AND only as a fine-grained cell.
simplemap t:$logic_and
formalff -declockgate
memory_map
opt -fast
select -assert-none t:*dff* t:$_*DFF* t:$mem* %u %u w:clk %co:+[CLK] %d

[files]
mk_pkg.sv rtl/pkg/mk_pkg.sv
mk_fp_pkg.sv rtl/pkg/mk_fp_pkg.sv
mk_beat_if.sv rtl/if/mk_beat_if.sv
mk_job_if.sv rtl/if/mk_job_if.sv
mk_step_if.sv rtl/if/mk_step_if.sv
mk_clock_gate.sv rtl/lib/mk_clock_gate.sv
mk_fp_lzc.sv rtl/fp/mk_fp_lzc.sv
mk_fp_align.sv rtl/fp/mk_fp_align.sv
mk_fp_round.sv rtl/fp/mk_fp_round.sv
mk_fp_normalize.sv rtl/fp/mk_fp_normalize.sv
mk_fp_widen.sv rtl/fp/mk_fp_widen.sv
mk_fp_dequant.sv rtl/fp/mk_fp_dequant.sv
formal_unpack_miter.sv formal/unpack/formal_unpack_miter.sv
original.sv rtl/port/mk_unpack.sv
mutant.sv $MUTANT_COPY/rtl/port/mk_unpack.sv
