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

# original
read_slang --keep-hierarchy --top mk_emb --dir-prefix original/ -f original/rtl/mk_emb.f
hierarchy -top mk_emb
expose -evert mk_emb/c:* mk_emb/c:power_ctrl %d
hierarchy -top mk_emb
flatten
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
rename mk_emb original
design -stash original

# mutant, cut the same way
read_slang --keep-hierarchy --top mk_emb --dir-prefix mutant/ -f mutant/rtl/mk_emb.f
hierarchy -top mk_emb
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
