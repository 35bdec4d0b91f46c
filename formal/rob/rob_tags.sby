[tasks]
lookup prove
order prove
ids prove
regions prove
slots prove
pending prove
reads prove
checks prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 24
timeout 840

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top formal_rob mk_pkg.sv mk_row_if.sv mk_axi_read_if.sv mk_beat_if.sv mk_cache_if.sv mk_job_if.sv mk_job_event_if.sv mk_log_if.sv mk_counter_if.sv mk_ram_1r1w.sv mk_rob_tracker.sv mk_rob_lookup.sv mk_rob.sv mk_rob_tracker_chk.sv mk_rob_lookup_chk.sv mk_rob_chk.sv formal_rob.sv
prep -top formal_rob
memory_map
opt -fast

# lookup and order stand on their own invariants of the cycle before, ids and regions add lookup
# and order of the same cycle, slots, pending and reads all of them, and checks every invariant
# of the same cycle (see formal_rob.sv)
select -set lookup formal_rob/lookups_consistent formal_rob/unanswered_consistent
select -set order formal_rob/entries_consistent formal_rob/states_consistent formal_rob/orders_consistent formal_rob/pipeline_consistent
select -set ids formal_rob/ids_consistent formal_rob/queue_bounded
select -set regions formal_rob/regions_chained formal_rob/followers_consistent formal_rob/beats_bounded
select -set slots formal_rob/slots_consistent formal_rob/written_consistent formal_rob/counts_consistent
select -set pending formal_rob/beats_pending_once formal_rob/reservations_consistent
select -set reads formal_rob/tracker_consistent formal_rob/rows_consistent
select -set invariants @lookup @order @ids @regions @slots @pending @reads %u %u %u %u %u %u
lookup: chformal -assert -remove formal_rob/t:$check @lookup %d
lookup: chformal -assume -remove formal_rob/order_held_before formal_rob/ids_held_before formal_rob/regions_held_before formal_rob/rest_held_before
order: chformal -assert -remove formal_rob/t:$check @order %d
order: chformal -assume -remove formal_rob/lookup_held_before formal_rob/ids_held_before formal_rob/regions_held_before formal_rob/rest_held_before
ids: chformal -assert -remove formal_rob/t:$check @lookup @ids %u %d
ids: chformal -assert -assert2assume @lookup
ids: chformal -assume -remove formal_rob/order_held_before formal_rob/regions_held_before formal_rob/rest_held_before
regions: chformal -assert -remove formal_rob/t:$check @order @regions %u %d
regions: chformal -assert -assert2assume @order
regions: chformal -assume -remove formal_rob/lookup_held_before formal_rob/ids_held_before formal_rob/rest_held_before
slots: chformal -assert -remove formal_rob/t:$check @lookup @order @ids @regions @slots %u %u %u %u %d
slots: chformal -assert -assert2assume @lookup @order @ids @regions %u %u %u
pending: chformal -assert -remove formal_rob/t:$check @lookup @order @ids @regions @pending %u %u %u %u %d
pending: chformal -assert -assert2assume @lookup @order @ids @regions %u %u %u
reads: chformal -assert -remove formal_rob/t:$check @lookup @order @ids @regions @reads %u %u %u %u %d
reads: chformal -assert -assert2assume @lookup @order @ids @regions %u %u %u
checks: chformal -assert -assert2assume @invariants
checks: chformal -assume -remove formal_rob/*_held_before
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
