`verilator_config
// the testbenches answer with the okay response, and no 10-bit table number sets the table cause bit
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/mk_pkg.sv" -match "*'AXI_RESP_OKAY'"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/mk_pkg.sv" -match "*'INVALID_TABLE_BIT'"

// the abort request field is named after the register it comes from, and Verilator renames it in its C++ model
lint_off -rule SYMRSVDWORD -file "*rtl/if/mk_abort_if.sv" -match "*queue*"

// units count beats and words against the burst and bag lengths, and the bound checkers compare the last flags
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mk_axi_read_if.sv" -match "*rlast*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mk_drain_if.sv" -match "*word_last*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mk_row_drain_if.sv" -match "*word_last*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mk_step_if.sv" -match "*row_end*"

// unpack takes the row size from the job's table descriptor, the field serves the reorder buffer
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mk_beat_if.sv" -match "*info*"
