[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
# Every instance but the power controller is cut out. The inputs of a cut instance become outputs
# that the miter compares and its outputs become inputs that both designs share, so a unit that
# sees the same inputs in both designs answers both alike. Both designs start from the state after
# one reset edge.

# The leaf modules in black_boxes.f are read as black boxes, which halves the memory of each read.
# Slang cannot do this for a module with interface ports, and none of these has one. Every instance
# of them lies inside a cut unit, and sim stops on a black box left in the power controller.

# original
read_slang --keep-hierarchy --top mk_emb --dir-prefix original/ -f original/rtl/mk_emb.f -f black_boxes.f
expose -evert mk_emb/c:* mk_emb/c:power_ctrl %d
hierarchy -top mk_emb
flatten
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
rename mk_emb original
design -stash original

# mutant, cut the same way
read_slang --keep-hierarchy --top mk_emb --dir-prefix mutant/ -f mutant/rtl/mk_emb.f -f black_boxes.f
expose -evert mk_emb/c:* mk_emb/c:power_ctrl %d
hierarchy -top mk_emb
flatten
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
rename mk_emb mutant
design -copy-from original -as original original

# shared inputs, every output and cut port compared
miter -equiv -flatten -make_assert original mutant miter
hierarchy -top miter

# The output writer is busy while any of its bag valids is high, as task busy_while_offered of
# formal/out_writer/out_writer.sby shows of the original writer.
cd miter
add -assume in_out_writer.busy -if gold.out_writer.drain0.bag_valid
add -assume in_out_writer.busy -if gold.out_writer.drain1.bag_valid
add -assume in_out_writer.busy -if gold.out_writer.empty_bags.header_valid
cd ..

[files]
original/rtl rtl
mutant/rtl rtl
mutant/rtl/top/mk_emb.sv $MUTANT_COPY/rtl/top/mk_emb.sv

[file black_boxes.f]
--blackboxed-module mk_ram_1r1w
--blackboxed-module mk_ram_1rw
--blackboxed-module mk_fifo
--blackboxed-module mk_fp_align
--blackboxed-module mk_fp_dequant
--blackboxed-module mk_fp_divide
--blackboxed-module mk_fp_divide_step
--blackboxed-module mk_fp_fma
--blackboxed-module mk_fp_lzc
--blackboxed-module mk_fp_max
--blackboxed-module mk_fp_narrow
--blackboxed-module mk_fp_normalize
--blackboxed-module mk_fp_round
--blackboxed-module mk_fp_widen
--blackboxed-module mk_fp_add
--blackboxed-module mk_fp_sqrt
--blackboxed-module mk_fp_sqrt_step
--blackboxed-module mk_fp_quotient
--blackboxed-module mk_opt_fold
--blackboxed-module mk_opt_scalar
--blackboxed-module mk_row_cache_replace
--blackboxed-module mk_row_cache_state
--blackboxed-module mk_row_cache_fill_queue
--blackboxed-module mk_row_cache_data
--blackboxed-module mk_row_cache_ways
--blackboxed-module mk_reduce_group
--blackboxed-module mk_rob_lookup
--blackboxed-module mk_row_addr_header_queue
--blackboxed-module mk_update_table_age
--blackboxed-module mk_row_writer_pack
--blackboxed-module mk_index_streamer_fetch
--blackboxed-module mk_index_streamer_range
--blackboxed-module mk_index_streamer_queue
--blackboxed-module mk_index_streamer_scan
--blackboxed-module mk_job_engine_slot
--blackboxed-module mk_regs_counter
--blackboxed-module mk_regs_log
