[tasks]
prepare
rows prove
counts prove
closes prove
closing_rows prove
words prove
steps prove
queue prove
pipeline prove
closing prove
ownership prove
touched prove
cover

[options]
timeout 180
prepare: mode prep
prepare: skip_prep on
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
prepare: read_slang -D FORMAL --top formal_update_table mk_pkg.sv mk_job_if.sv mk_row_if.sv mk_close_if.sv mk_update_status_if.sv mk_fifo.sv mk_update_table_age.sv mk_update_table.sv mk_update_table_chk.sv formal_update_table.sv
prepare: prep -top formal_update_table
prepare: flatten
prepare: memory_map
prepare: opt -fast
prepare: write_rtlil ../formal_update_table.il

# Every other task reads the design from the prepare task's work folder, which sits beside its
# own, so prepare must run first with the same prefix.
~prepare: read_rtlil ../../update_table_prepare/formal_update_table.il

select -set rows formal_update_table/*destination_rows_unique formal_update_table/*open_row_not_closing formal_update_table/*closing_rows_unique
select -set counts formal_update_table/*counts_match_steps
select -set closes formal_update_table/*close_only_without_steps
select -set closing_rows formal_update_table/*open_never_reads_closing_row formal_update_table/*closing_row_not_opened
select -set words formal_update_table/*words_claimed_once formal_update_table/*join_uses_owned_words formal_update_table/*words_freed_once
select -set steps formal_update_table/steps_consistent
select -set queue formal_update_table/queue_consistent
select -set pipeline formal_update_table/pipeline_consistent formal_update_table/age_ordered
select -set closing formal_update_table/closing_consistent
select -set ownership formal_update_table/words_consistent
select -set touched formal_update_table/open_destinations_touched formal_update_table/idle_destinations_touched
rows: chformal -assert -remove formal_update_table/t:$check @rows %d
counts: chformal -assert -remove formal_update_table/t:$check @counts %d
closes: chformal -assert -remove formal_update_table/t:$check @closes %d
closing_rows: chformal -assert -remove formal_update_table/t:$check @closing_rows %d
words: chformal -assert -remove formal_update_table/t:$check @words %d
steps: chformal -assert -remove formal_update_table/t:$check @steps %d
queue: chformal -assert -remove formal_update_table/t:$check @queue %d
pipeline: chformal -assert -remove formal_update_table/t:$check @pipeline %d
closing: chformal -assert -remove formal_update_table/t:$check @closing %d
ownership: chformal -assert -remove formal_update_table/t:$check @ownership %d
touched: chformal -assert -remove formal_update_table/t:$check @touched %d
cover: chformal -assume -remove formal_update_table/held_before_assumed
opt_clean

[files]
mk_pkg.sv rtl/pkg/mk_pkg.sv
mk_job_if.sv rtl/if/mk_job_if.sv
mk_row_if.sv rtl/if/mk_row_if.sv
mk_close_if.sv rtl/if/mk_close_if.sv
mk_update_status_if.sv rtl/if/mk_update_status_if.sv
mk_fifo.sv rtl/lib/mk_fifo.sv
mk_update_table_age.sv rtl/port/mk_update_table_age.sv
mk_update_table.sv rtl/port/mk_update_table.sv
mk_update_table_chk.sv rtl/port/mk_update_table_chk.sv
formal_update_table.sv formal/update_table/formal_update_table.sv
