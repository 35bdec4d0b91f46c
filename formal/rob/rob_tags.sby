[tasks]
ids prove
order prove
regions prove
slots prove
reads prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top formal_rob mk_pkg.sv mk_row_if.sv mk_axi_read_if.sv mk_beat_if.sv mk_cache_if.sv mk_job_if.sv mk_job_event_if.sv mk_log_if.sv mk_counter_if.sv mk_ram_1r1w.sv mk_rob_tracker.sv mk_rob_lookup.sv mk_rob.sv mk_rob_tracker_chk.sv mk_rob_chk.sv formal_rob.sv
prep -top formal_rob
memory_map
opt -fast

# the proof is split: ids and order stand alone, each later group assumes the groups above it
select -set ids formal_rob/ids_consistent formal_rob/*outstanding_matches_fifo formal_rob/*outstanding_within_limit formal_rob/*beat_has_burst
select -set order formal_rob/entries_consistent formal_rob/states_consistent formal_rob/orders_consistent formal_rob/pipeline_consistent formal_rob/*released_once formal_rob/*released_in_order formal_rob/*consumed_after_release formal_rob/*freed_after_consumption formal_rob/*no_entry_allocated_twice
select -set regions formal_rob/head_consistent formal_rob/regions_chained
select -set slots formal_rob/beats_bounded formal_rob/slots_consistent formal_rob/*no_double_allocation formal_rob/*read_from_owned_slot
ids: chformal -assert -remove formal_rob/t:$check @ids %d
order: chformal -assert -remove formal_rob/t:$check @order %d
regions: chformal -assert -remove formal_rob/t:$check @order @regions %u %d
regions: chformal -assert -assert2assume @order
slots: chformal -assert -remove formal_rob/t:$check @order @regions %u @slots %u %d
slots: chformal -assert -assert2assume @order @regions
reads: chformal -assert -assert2assume @ids @order @regions @slots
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
mk_rob_chk.sv rtl/port/mk_rob_chk.sv
formal_rob.sv formal/rob/formal_rob.sv
