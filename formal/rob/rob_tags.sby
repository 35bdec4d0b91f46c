[tasks]
prepare
entry_queue prove entries
entry_bursts prove entries
entry_total prove entries
entry_write_stage prove entries
entry_lookup prove entries
entry_run prove entries
holders_lookup prove holders
holders_read prove holders
holders_written prove holders
holders_write_stage prove holders
rows prove
pending prove
reservations prove
tracker_runs prove
tracker_bursts prove
pending_lookup prove
slots prove
checks prove
pending_read prove
fills prove
lookup prove
regions prove
ids prove
order prove
write_stage prove
cover
reuse
bounded bmc

[options]
timeout 1500
prepare: mode prep
prepare: skip_prep on
prove: mode prove
prove: depth 1
# Every cover point is checked at step 15 alone, which each one reaches with the environment
# idling where it needs to. Proving them unreachable at the earlier steps took most of the run.
cover: mode cover
cover: depth 16
cover: skip 15
reuse: mode cover
reuse: depth 16
bmc: mode bmc
bmc: depth 13

[engines]
cover: smtbmc yices
reuse: smtbmc yices
bmc: abc bmc3
prove: smtbmc bitwuzla

[script]
prepare: read_slang -D FORMAL --top formal_rob mk_pkg.sv mk_row_if.sv mk_axi_read_if.sv mk_beat_if.sv mk_cache_if.sv mk_job_if.sv mk_job_event_if.sv mk_log_if.sv mk_counter_if.sv mk_ram_1r1w.sv mk_rob_tracker.sv mk_rob_lookup.sv mk_rob.sv mk_rob_tracker_chk.sv mk_rob_lookup_chk.sv mk_rob_chk.sv formal_rob.sv
prepare: prep -top formal_rob
prepare: memory_map
prepare: opt -fast
prepare: write_rtlil ../formal_rob.il

# Every other task reads the design from the prepare task's work folder, which sits beside its
# own, so prepare must run first with the same prefix.
~prepare: read_rtlil ../../rob_tags_prepare/formal_rob.il

# lookup and order stand on their own invariants of the cycle before, ids and regions add lookup
# and order of the same cycle, and the groups above them all four. The slot groups are proved for
# one freely chosen slot and the entry groups for one freely chosen entry (see formal_rob.sv), so
# they assume only that slot's or entry's invariants of the cycle before, and each entry group only
# the counts it reads. holders, the entry groups, rows and write_stage take nothing of the same
# cycle, pending takes holders of the same cycle, and checks every invariant of the same cycle.
select -set lookup formal_rob/lookups_consistent formal_rob/unanswered_consistent
select -set order formal_rob/entries_consistent formal_rob/states_consistent formal_rob/orders_consistent formal_rob/pipeline_consistent
select -set ids formal_rob/ids_consistent formal_rob/queue_bounded
select -set regions formal_rob/regions_chained formal_rob/followers_consistent formal_rob/beats_bounded
select -set slots formal_rob/slots_consistent formal_rob/written_consistent formal_rob/counts_consistent
select -set pending formal_rob/slot_held_on_one_side formal_rob/slot_held_while_unwritten formal_rob/slot_held_only_while_unwritten
select -set holders_lookup formal_rob/holder_matches_lookup
select -set holders_read formal_rob/holder_matches_read
select -set holders_written formal_rob/holder_while_unwritten
select -set holders_write_stage formal_rob/holder_matches_write_stage
select -set holders @holders_lookup @holders_read @holders_written @holders_write_stage %u %u %u
select -set pending_lookup formal_rob/slot_held_in_lookup_once
select -set pending_read formal_rob/slot_held_in_read_once
select -set reservations formal_rob/slot_reservation_consistent
select -set fills formal_rob/fills_consistent
select -set slot_groups @pending @pending_lookup @pending_read @reservations @fills %u %u %u %u
select -set every_slot formal_rob/beats_pending_once formal_rob/reservations_consistent
select -set tracker_runs formal_rob/runs_inside_regions
select -set tracker_bursts formal_rob/bursts_inside_regions
select -set tracker @tracker_runs @tracker_bursts %u
select -set rows formal_rob/rows_consistent
select -set entry_lookup formal_rob/entry_lookup_beats
select -set entry_run formal_rob/entry_run_beats
select -set entry_queue formal_rob/entry_queue_beats
select -set entry_bursts formal_rob/entry_burst_beats
select -set entry_write_stage formal_rob/entry_write_stage_beat
select -set entry_total formal_rob/entry_beats_add_up
select -set entry @entry_lookup @entry_run @entry_queue @entry_bursts @entry_write_stage @entry_total %u %u %u %u %u
select -set every_entry formal_rob/remaining_beats_held
select -set write_stage formal_rob/write_stage_consistent
select -set base @lookup @order @ids @regions %u %u %u
select -set invariants @base @slots @slot_groups @every_slot @tracker @rows @write_stage %u %u %u %u %u %u
lookup: chformal -assert -remove formal_rob/t:$check @lookup %d
lookup: chformal -assume -remove formal_rob/*_held_before formal_rob/lookup_held_before %d
order: chformal -assert -remove formal_rob/t:$check @order %d
order: chformal -assume -remove formal_rob/*_held_before formal_rob/order_held_before %d
ids: chformal -assert -remove formal_rob/t:$check @lookup @ids %u %d
ids: chformal -assert -assert2assume @lookup
ids: chformal -assume -remove formal_rob/*_held_before formal_rob/lookup_held_before formal_rob/ids_held_before %u %d
regions: chformal -assert -remove formal_rob/t:$check @order @regions %u %d
regions: chformal -assert -assert2assume @order
regions: chformal -assume -remove formal_rob/*_held_before formal_rob/order_held_before formal_rob/regions_held_before %u %d
slots: chformal -assert -remove formal_rob/t:$check @base @slots %u %d
slots: chformal -assert -assert2assume @base
slots: chformal -assume -remove formal_rob/slot_held_before
~holders: chformal -assume -remove formal_rob/holder_held_before
holders_lookup: chformal -assert -remove formal_rob/t:$check @holders_lookup %d
holders_read: chformal -assert -remove formal_rob/t:$check @holders_read %d
holders_written: chformal -assert -remove formal_rob/t:$check @holders_written %d
holders_write_stage: chformal -assert -remove formal_rob/t:$check @holders_write_stage %d
holders: chformal -assume -remove formal_rob/pending_held_before formal_rob/slot_held_before formal_rob/rest_held_before formal_rob/rows_held_before formal_rob/entry_*_held_before formal_rob/remaining_held_before
pending: chformal -assert -remove formal_rob/t:$check @holders @pending %u %d
pending: chformal -assert -assert2assume @holders
pending: chformal -assume -remove formal_rob/*_held_before
pending_lookup: chformal -assert -remove formal_rob/t:$check @base @pending_lookup %u %d
pending_lookup: chformal -assert -assert2assume @base
pending_lookup: chformal -assume -remove formal_rob/pending_held_before
pending_read: chformal -assert -remove formal_rob/t:$check @base @pending_read %u %d
pending_read: chformal -assert -assert2assume @base
pending_read: chformal -assume -remove formal_rob/pending_held_before
reservations: chformal -assert -remove formal_rob/t:$check @base @reservations %u %d
reservations: chformal -assert -assert2assume @base
reservations: chformal -assume -remove formal_rob/pending_held_before
fills: chformal -assert -remove formal_rob/t:$check @base @fills %u %d
fills: chformal -assert -assert2assume @base
tracker_runs: chformal -assert -remove formal_rob/t:$check @base @tracker_runs %u %d
tracker_runs: chformal -assert -assert2assume @base
tracker_bursts: chformal -assert -remove formal_rob/t:$check @base @tracker_bursts %u %d
tracker_bursts: chformal -assert -assert2assume @base
~entries: chformal -assume -remove formal_rob/entry_*_held_before formal_rob/chosen_entry_held
~rows: chformal -assume -remove formal_rob/remaining_held_before
entry_lookup: chformal -assert -remove formal_rob/t:$check @entry_lookup %d
entry_lookup: chformal -assume -remove formal_rob/*_held_before formal_rob/entry_lookup_held_before formal_rob/entry_total_held_before formal_rob/lookup_held_before formal_rob/rows_held_before formal_rob/order_held_before %u %u %u %u %d
entry_run: chformal -assert -remove formal_rob/t:$check @entry_run %d
entry_run: chformal -assume -remove formal_rob/*_held_before formal_rob/entry_run_held_before formal_rob/entry_total_held_before formal_rob/lookup_held_before formal_rob/rows_held_before formal_rob/order_held_before %u %u %u %u %d
entry_queue: chformal -assert -remove formal_rob/t:$check @entry_queue %d
entry_queue: chformal -assume -remove formal_rob/*_held_before formal_rob/entry_queue_held_before formal_rob/entry_run_held_before formal_rob/entry_total_held_before formal_rob/lookup_held_before formal_rob/rows_held_before formal_rob/ids_held_before formal_rob/counts_held_before formal_rob/order_held_before %u %u %u %u %u %u %u %d
entry_bursts: chformal -assert -remove formal_rob/t:$check @entry_bursts %d
entry_bursts: chformal -assume -remove formal_rob/*_held_before formal_rob/entry_bursts_held_before formal_rob/entry_queue_held_before formal_rob/entry_total_held_before formal_rob/ids_held_before formal_rob/counts_held_before formal_rob/order_held_before %u %u %u %u %u %d
entry_write_stage: chformal -assert -remove formal_rob/t:$check @entry_write_stage %d
entry_write_stage: chformal -assume -remove formal_rob/*_held_before formal_rob/lookup_held_before formal_rob/rows_held_before formal_rob/tracker_held_before formal_rob/ids_held_before formal_rob/order_held_before %u %u %u %u %d
entry_total: chformal -assert -remove formal_rob/t:$check @entry_total %d
entry_total: chformal -assume -remove formal_rob/*_held_before formal_rob/entry_*_held_before formal_rob/lookup_held_before formal_rob/ids_held_before formal_rob/order_held_before formal_rob/counts_held_before formal_rob/rows_held_before %u %u %u %u %u %d
rows: chformal -assert -remove formal_rob/t:$check @rows %d
rows: chformal -assume -remove formal_rob/*_held_before formal_rob/rows_held_before formal_rob/remaining_held_before formal_rob/lookup_held_before formal_rob/order_held_before %u %u %u %d
write_stage: chformal -assert -remove formal_rob/t:$check @write_stage %d
write_stage: chformal -assume -remove formal_rob/*_held_before formal_rob/lookup_held_before formal_rob/order_held_before formal_rob/ids_held_before formal_rob/rows_held_before formal_rob/tracker_held_before formal_rob/slots_held_before formal_rob/written_held_before formal_rob/counts_held_before formal_rob/pending_held_before %u %u %u %u %u %u %u %u %d
checks: chformal -assert -remove @holders @entry @every_entry %u %u
checks: chformal -assert -assert2assume @invariants
checks: chformal -assume -remove formal_rob/*_held_before
cover: chformal -assume -remove formal_rob/*_held_before
cover: chformal -cover -remove formal_rob/slot_reused_after_full
reuse: chformal -assume -remove formal_rob/*_held_before
reuse: chformal -cover -remove formal_rob/t:$check formal_rob/slot_reused_after_full %d
bounded: chformal -assume -remove formal_rob/*_held_before
bounded: chformal -assert -remove formal_rob/t:$check @rows %d
opt_clean

[files]
mk_pkg.sv rtl/pkg/mk_pkg.sv
mk_row_if.sv rtl/if/mk_row_if.sv
mk_axi_read_if.sv rtl/if/mk_axi_read_if.sv
mk_beat_if.sv rtl/if/mk_beat_if.sv
mk_cache_if.sv rtl/if/mk_cache_if.sv
mk_job_if.sv rtl/if/mk_job_if.sv
mk_job_event_if.sv rtl/if/mk_job_event_if.sv
mk_log_if.sv rtl/if/mk_log_if.sv
mk_counter_if.sv rtl/if/mk_counter_if.sv
mk_ram_1r1w.sv rtl/lib/mk_ram_1r1w.sv
mk_rob_tracker.sv rtl/port/mk_rob_tracker.sv
mk_rob_lookup.sv rtl/port/mk_rob_lookup.sv
mk_rob.sv rtl/port/mk_rob.sv
mk_rob_tracker_chk.sv rtl/port/mk_rob_tracker_chk.sv
mk_rob_lookup_chk.sv rtl/port/mk_rob_lookup_chk.sv
mk_rob_chk.sv rtl/port/mk_rob_chk.sv
formal_rob.sv formal/rob/formal_rob.sv
