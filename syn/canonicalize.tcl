# fsm extraction crashes Yosys (signal 11) on this design, and the hierarchical run ignores
# SYNTH_ARGS in its first pass, so every wire is marked to keep its state encoding as written
setattr -set fsm_encoding "\"none\"" w:*

# merge the per-instance copies that read_slang makes of every module
set elaborated $::env(RESULTS_DIR)/1_1_yosys_elaborated.rtlil
set merged $::env(RESULTS_DIR)/1_1_yosys_merged.rtlil
write_rtlil $elaborated
exec python3 [file join [file dirname [info script]] dedup.py] $elaborated $merged
design -reset
read_rtlil $merged
hierarchy -check -top $::env(DESIGN_NAME)
