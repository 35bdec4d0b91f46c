[tasks]
prepare
kinds pdr
start pdr
order pdr
held pdr
writes pdr
claim pdr
closes bmc
reads bmc
cover

[options]
timeout 180
prepare: mode prep
prepare: skip_prep on
pdr: mode prove
bmc: mode bmc
bmc: depth 20
reads: depth 13
cover: mode cover
cover: depth 14

[engines]
pdr: abc pdr
bmc: smtbmc yices
cover: smtbmc yices

[script]
prepare: read_slang -D FORMAL -G RUN_JOBS=1 --top formal_update_table mk_pkg.sv mk_job_if.sv mk_row_if.sv mk_close_if.sv mk_update_status_if.sv mk_fifo.sv mk_update_table_age.sv mk_update_table.sv mk_update_table_chk.sv formal_update_table.sv
prepare: prep -top formal_update_table
prepare: flatten
prepare: memory_map
prepare: opt -fast
prepare: write_rtlil ../formal_update_table.il

# Every other task reads the design from the prepare task's work folder, which sits beside its
# own, so prepare must run first with the same prefix. The invariants of the scatter-add proof
# do not hold in a run job, so no task assumes them and every group is checked from reset.
~prepare: read_rtlil ../../update_run_prepare/formal_update_table.il
~prepare: chformal -assume -remove formal_update_table/held_before_assumed

select -set kinds formal_update_table/*runs_never_join
select -set start formal_update_table/*run_starts_after_last
select -set order formal_update_table/*run_row_after_momentum
select -set held formal_update_table/*held_matches
select -set writes formal_update_table/*closing_left_by_written
select -set claim formal_update_table/*run_claims_free_destination
select -set closes formal_update_table/*run_closes_at_last
select -set reads formal_update_table/*closing_run_not_read formal_update_table/*closing_momentum_not_read
kinds: chformal -assert -remove formal_update_table/t:$check @kinds %d
start: chformal -assert -remove formal_update_table/t:$check @start %d
order: chformal -assert -remove formal_update_table/t:$check @order %d
held: chformal -assert -remove formal_update_table/t:$check @held %d
writes: chformal -assert -remove formal_update_table/t:$check @writes %d
claim: chformal -assert2assume @held
claim: chformal -assert -remove formal_update_table/t:$check @claim %d @held %d
closes: chformal -assert -remove formal_update_table/t:$check @closes %d
reads: chformal -assert -remove formal_update_table/t:$check @reads %d
cover: chformal -cover -remove formal_update_table/*all_destinations_open formal_update_table/*close_on_demand formal_update_table/*occurrence_waits_on_closing_row formal_update_table/*reopen_after_write formal_update_table/*freed_words_claimed_again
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
