# Hold repair after clock-tree synthesis puts several thousand buffers in front of the cache's
# data macros, whose clocks arrive up to 0.5 ns after the flops' behind the way clock gates.
# Detailed placement searches a wider window than its default (500 sites by 100 rows) so that
# the last of them, crowded at one macro's pin edge, can still be legalized.
rename detailed_placement mk_detailed_placement
proc detailed_placement {args} {
  mk_detailed_placement -max_displacement {2000 400} {*}$args
}
