# Malacky-EMB

Malacky-EMB is a two-port embedding-bag gather and reduction engine in
SystemVerilog. It takes jobs from a descriptor ring, reads the offset, index
and weight arrays, gathers table rows over two 512-bit AXI4 read managers,
reduces each bag in exact FP32 arithmetic and writes the pooled vectors and a
completion record over a 256-bit AXI4 manager. Scatter-add jobs run the same
arrays backwards for training. Each bag's gradient is scaled and added into
every table row the bag names, and the rows are written back in place over
write channels of the two row managers, atomic per row. Adagrad jobs take
(index, bag) pairs sorted by index, sum the gradients of every run of equal
indices and apply one row-wise Adagrad step to the row and to its momentum in
place. `make test` compares every result bit for bit with the reference model,
and results do not depend on memory timing.

The `ID` register reads 0x4D4B0101, whose `VERSION_MAJOR` and `VERSION_MINOR`
fields give 1.1. Release 1.1 adds gradient scatter-add to release 1.0, with its
proof, mutants, cover points, power figures and full-size timing. The gaps that
remain (the row cache's layout, the reset from X of three units' netlists, and
a top-level test with more than three units as netlists) are in the known
issues. Adagrad jobs are built and tested at the top level, but their closure
for release 1.2 (mutants, cover points, full-size timing, power and layout)
has not been done, so the version stays 1.1.

```
              APB4                                   Q-Channel
               |                                         |
          +----v----+        ring, aborts, tables   +----v----------+
          | mk_regs |<----------------------------->| mk_power_ctrl |  unit clock gates
          +----+----+                               +---------------+
               |
        +------v--------+  descriptors, completions  +------------+
        | mk_job_engine |<-------------------------->| mk_ctl_axi |<==> mc_* 256-bit AXI4
        +------+--------+                            +--^------^--+
               | job slots                    arrays    |      | outputs
        +------v------------+---------------------------+      |
        | mk_index_streamer |                          +-------+-------+
        +----+---------+----+                          | mk_out_writer |
        bags |         | bags                          +---^-------^---+
      +------v---+ +---v------+   closed bags              |       |
      | mk_port 0| | mk_port 1|----------------------------+-------+
      +----+-----+ +----+-----+
           |  lookups, fills  |
           |  +------------+  |
           +->|mk_row_cache|<-+   128 KB, 8 ways, shared
           |  +------------+  |
           |                  |   each port: mk_row_addr (window) -> mk_rob -> mk_unpack -> mk_reduce
           |                  |   scatter-add: mk_row_addr -> mk_update_table -> ... -> mk_reduce
           |                  |   Adagrad: ... -> mk_reduce (mk_optimizer: square, fold, scalar, apply)
      m0_* 512-bit       m1_* 512-bit      -> mk_row_writer
      AXI4 read and write
```

## Features

- Up to 1,024 tables (base, row count, pitch, dimension 8 to 1,024, format),
  32- or 64-bit indices, FP32, FP16, BF16 and row-quantized INT8 and INT4
  rows.
- Sum, weighted-sum, mean and max pooling into FP32, written as FP32, FP16 or
  BF16. Fused multiply-add with one rounding, subnormals kept, one canonical
  NaN.
- Two gather ports, each with 256 reads in flight on 16 AXI IDs, a 512-beat
  reorder buffer that releases rows in issue order, 64 dequantize lanes and 64
  five-stage FMA lanes over a lane-group tiled accumulator.
- A 64-leader coalescing window per port, so a row already in flight is read
  once, and a shared 128 KB hot-row cache (8 ways, 64-byte lines, per-table
  cacheable bit, way mask changed at run time, invalidate-all). Hits and
  followers take reorder-buffer entries like reads, so results never depend
  on hits, misses or memory timing.
- Clock gating of every unit but the register block and the power controller,
  of every lane group, of the output writer's dividers outside mean bags, of
  each port's update table and row writer outside scatter-add jobs and of the
  table descriptor RAM, SRAMs enabled only on an access, drains that
  read only the accumulator tiles a bag wrote, and cache ways powered down by
  the way mask.
- Empty bags go from the index streamer straight to the output writer, which
  writes bags back to back with 128 bursts awaiting responses.
- Descriptor ring with four job slots, completions in ring order after every
  output write is acknowledged, job and queue abort with held aborts, error
  rules per job (zero and flag, or abort), an error log and counters.
- APB4 register block with a C header (`sw/include/mk_emb_regs.h`) and an
  AMBA Q-Channel that accepts only with nothing in flight.
- Gradient scatter-add jobs (`CONTROL` bit 23) on FP32, FP16 and BF16 tables
  with FP32, FP16 or BF16 gradients, in sum, weighted-sum and mean modes. Each
  row is owned by the port given by the parity of its index and updated in
  index order as `narrow(fma(c, g, row))`. A port holds up to 64 rows in an
  update table backed by its accumulator, a 16 KB gradient buffer, and a row
  writer that writes closed rows back in bursts split at 4 KB with up to 64
  rows outstanding. A scatter-add job runs alone, invalidates the cache as it
  starts and never uses the cache or the windows. Errors, aborts (every row
  keeps a prefix of its updates), the rows-written counter and the Q-Channel
  cover the write channels.
- Fused row-wise Adagrad jobs (`CONTROL[24:23]` = 2) on FP32, FP16 and BF16
  tables with a momentum array named in the table descriptor, in sum and
  weighted-sum modes. The index streamer forms runs of equal indices and sends
  each whole to the port of its row. The port reads the momentum, the row and
  one gradient vector per position, sums the gradients into `G` with the FMA
  lanes, and a per-port optimizer unit squares `G` through the same lanes,
  folds the lane sums with a tree of nine pipelined adders, computes
  `m' = m + s / D` and `k = lr / (sqrt(m') + eps)` in a pipelined scalar path
  (square root and FP32 divider of its own) and writes
  `narrow(fma(-k, G, row))` back. The row writer then writes the row and the
  momentum. Errors, aborts (each row and its momentum keep the same prefix of
  their runs), isolation and the Q-Channel follow scatter-add jobs.

The specification is `doc/interface.rst`. The design is described in
`doc/architecture.rst`, the review of the plan in `doc/design_review.rst`, the
test plan in `doc/verification.rst` and the mutation table in
`doc/mutants.rst`.

## Layout

| folder | contents |
|---|---|
| `rtl/` | package, interfaces, units, wrappers, `mk_emb.f` (design) and `mk_emb_chk.f` (bound checkers) |
| `dv/` | unit testbenches (`dv/unit`), the C++ top-level harness, its test lists and the reference model (`dv/tb`, `dv/model`), Python arithmetic checks (`dv/check`), coverage modules, exclusions and check (`dv/coverage`), mutants (`dv/mutants`) |
| `formal/` | SymbiYosys proofs of the reorder buffer's tag bookkeeping and the update table's bookkeeping, the output writer's `busy_while_offered` task, and the miters that prove mutants M30, M64, M72 and M73 equivalent |
| `model/` | Murphi models of the read protocol, the window and cache pipelines, the scatter-add update protocol and the update table pipeline, and of both in the run mode of Adagrad jobs |
| `syn/` | OpenROAD flow configuration, constraints, flattening wrappers of units (`syn/wrap`), timing, layout report, gate-level and power scripts for ASAP7 |
| `sw/` | register header |
| `doc/` | specification and design documents (reStructuredText) |

## Building and testing

The test command is `make ci`. It runs `lint`, `elab`, `test`, `mutants` and
`model` in one make, so that every build, test, proof task and mutant shares
`JOBS` processes (default: the number of CPUs), and each step prints its time.
The top-level harness is built first (step `harness`) beside lint, elab and
the models, and the test and mutant runners start once it is built.
`make test` runs every unit testbench and top-level test with coverage, the
tasks of the reorder-buffer and update-table proofs (entries `formal_<task>`
and `formal_update_<task>`), the Python
arithmetic checks and, last, the coverage check. `make ci` needs Verilator 5,
slang, Yosys with `read_slang`, SymbiYosys with yices and bitwuzla, eqy,
`rumur`, Python 3 with softfloatpy, ml-dtypes and NumPy (`.ci/run` installs
`rumur` and the Python packages), and a C++17 compiler. `make test TESTS=name` runs single tests or
groups, `make formal` the proofs alone and `make coverage` the test run with
annotated sources.

Outside CI, `make synth` synthesizes the full design with the stock OpenROAD
flow and runs `make timing` (OpenSTA at the slow and fast corners),
`make power` measures idle, gather and scatter-add busy power on the netlist of
`make synth`, `make gate_synth` runs the reset from X on the netlist of
`make synth` within a memory and a time limit, on the whole block or, with
`UNIT="mk_regs mk_rob ..."`, on each named unit of it,
`make pnr UNIT=name` lays out one unit (`mk_fp_fma`, `mk_fp_dequant`,
`mk_ctl_axi`, `mk_job_engine` or `mk_row_cache` with two ways) and prints its
table, and `make gate UNIT=name` runs the gate-level checks on a laid-out unit:
its unit testbench on the netlist in Verilator with the ASAP7 cell models, and
a reset from X in Icarus after which every control output must be known. A
change to `syn/config.mk` takes effect in `make pnr` only after the unit's
flow stages are cleaned (`make -f $FLOW_HOME/Makefile
DESIGN_CONFIG=syn/config.mk WORK_HOME=build/ci/flow UNIT=name clean_all`).

## Measured results

| target | figure | measured by |
|---|---|---|
| Throughput: at least 85% of read-data cycles carry data on both ports, cache off, random rows, FP16 dimension 128, pooling factor 40, 200 to 264 cycles of latency | 96.9% and 96.7% (port 0 and port 1) | `perf_fp16_d128` in `make test` |
| Scatter-add throughput, the architecture's target for release 1.1 (the requirements give none): at least 80% of cycles carry a read or a write data beat on both ports, FP16 table of dimension 128, FP32 gradients, unique random rows, pooling factor 40, 200 to 264 cycles on reads and write responses, cache off, one data beat a cycle per port shared by reads and writes | 96.9% and 97.5% (port 0 and port 1) | `perf_scatter_fp16_d128` in `make test` |
| Adagrad throughput, the architecture's target (the requirements give none): at least 80% of cycles carry a read or a write data beat on both ports, FP16 table of dimension 128, FP32 gradients, 4,000 positions over unique random rows sorted by index, 200 to 264 cycles on reads and write responses, cache off, one data beat a cycle per port shared by reads and writes | 86.3% and 87.4% (port 0 and port 1), on a harness built without coverage | `perf_adagrad_fp16_d128` in `make test` |
| Traffic: at least 40% of row reads served by the cache or by coalescing on a Zipf (s = 1.05) trace over a one-million-row INT8 table of dimension 64 | 47.4% (4,809 rows from the cache and 4,669 coalesced of 20,000) | `traffic_zipf` in `make test` |
| Idle power at most 5% of the throughput case | 0.36%: the idle stretch of `idle` takes 2.88 mW dynamic and the steady stretch of `perf_fp16_d128` 810.4 mW. The steady stretch of `perf_scatter_fp16_d128` takes 770.1 mW, of which idle is 0.37% (no target). Leakage is 122 to 123 mW in each case | `make power` |
| 400 MHz on ASAP7, full design before placement | setup met at the slow corner, worst slack +87.1 ps (the hot-row cache's fill path at the top level), reorder buffers +814.7 / +844.2 ps, update tables +795.0 / +769.6 ps, row writers +837.6 / +827.5 ps. Hold missed by 2.0 ps at the fast corner before clock-tree synthesis. Macro pins are timed with the typical view at both corners, and units changed after these figures (known issues) | `make synth` |
| 400 MHz on ASAP7 after routing, no DRC violation | met for `mk_fp_fma`, `mk_fp_dequant`, `mk_ctl_axi` and `mk_job_engine` (table below). `mk_row_cache` was not routed in five attempts (known issues), and the other units were not laid out | `make pnr UNIT=name` |
| The synthesized netlist passes a top-level test and leaves reset from X with every control output known | not met. Reset from X passes on 12 of the 15 unit modules of the netlist and fails on the index streamer and both reorder buffers. 14 top-level tests passed with the netlists of the job engine, control manager and power controller in place of their RTL, in a harness built by hand (known issues) | `make gate_synth UNIT=name` |
| 90% of the design's lines and branches, every control state-machine branch, every cover point | 99.9% of lines (4,212 of 4,217), 99.8% of branches (1,700 of 1,704), 92 of 92 state-machine points, 208 of 208 cover points (the scatter-add points and the range unit's Adagrad holder included), from the coverage data of the clean-clone `.ci/run` of 1,277 s below. No cover module yet targets the optimizer unit, the run mode or the streamer's Adagrad path (known issues). Toggles reach 89% in the control unit testbenches | coverage check in `make test` |
| Reorder-buffer tag bookkeeping proved at 8 entries | all 25 invariant groups proved unbounded, the rows group also checked from reset to a depth of 13 cycles, cover reaches all ten points at step 15 and a full buffer of reads followed by a reused beat slot at step 12 (28 tasks) | `make formal` |
| Update-table bookkeeping proved (four destinations, two closing entries) | all eleven groups proved unbounded (induction of depth one, yices), cover reaches all five points, 56 s of task time for the twelve tasks in the quiet clean-clone `make ci`. Run mode (`update_run`, nine tasks): six groups proved unbounded by abc pdr, the close at a run's last position checked to 20 cycles and the closing row and momentum reads to 13 cycles from reset, cover reaches a row in two runs at step 11, 87 s of task time for the nine tasks | `make formal` |
| Mutants killed, proved equivalent or waived (at most two) | 70 rows (35 control, 35 datapath): 63 killed, 7 proved equivalent (M13, M22 and M46 by eqy, M64 by a miter of the scatter path from a shared starting state, M72 by a miter of the age order with the update-table proof's `touched` task, M73 by a miter of the top level's power glue with the output writer's `busy_while_offered` task, M30 by a miter of the unpack unit with its buffer entries swapped from power-on), none waived; the fourth draw (M61 to M72, 11 rows after M63's line left with the range unit) covers the scatter-add RTL, and M73 brings back the fault of M49, whose line had only been extended | `make mutants` |
| `make ci` within 30 minutes on 8 cores | 1,277 s (21 minutes 17 s) in a clean-clone `.ci/run` with an empty home folder on a quiet machine: lint, elaboration, six models, 467 tests, proof tasks and checks with the coverage check, and 70 mutant rows (63 killed, 7 equivalent). A clean-clone `.ci/run` of the tree without the 20 `ring_submit_*` entries took 1,527 s beside another build. The `.ci/run` before, with 422 entries, took 1,267 s, and earlier ones with 350 entries took 1,616 s, 1,823 s and 1,807 s. A 2-core machine was not measured (about four times as long is expected) | `.ci/run` (`make ci`) |
| Murphi models under five minutes | six models, no error: `read_protocol` 321,372 states, `pipeline` 1,517,182, `update_protocol` 1,719,329, `update_pipeline` 206,548, `run_protocol` 4,105,684 (55 to 75 s with two threads), `run_pipeline` 853,694 (27 to 35 s); all six took 214 s in one `make model` run beside other builds | `make model` |

The data-cycle fraction counts the cycles with `rvalid && rready` on a row
port over the cycles from its first read request to its last beat.

| case (test in `make test`) | latency (cycles) | port 0 | port 1 | bound |
|---|---|---|---|---|
| FP16 dim 128 (`perf_fp16_d128`) | 200 to 264 | 96.9% | 96.7% | at least 85% |
| FP16 dim 128 (`perf_fp16_d128_lat200`) | 200 | 97.4% | 97.2% | reported |
| FP16 dim 128 (`perf_fp16_d128_lat264`) | 264 | 96.3% | 95.1% | reported |
| FP32 dim 64 (`perf_fp32_d64`) | 200 to 264 | 97.4% | 97.2% | reported |
| single-beat rows, 64-bit indices and weights (`perf_single_beat`) | 200 to 264 | 84.9% | 85.5% | reported |
| single-beat rows (`perf_single_beat_lat200`) | 200 | 91.9% | 91.9% | reported |
| single-beat rows (`perf_single_beat_lat264`) | 264 | 86.9% | 87.2% | reported |
| FP16 dim 128, cache on, every lookup misses (`dr8_miss_bandwidth`) | 200 to 264 | 87.4% | 87.0% | at least 85% |
| FP16 dim 128, cache on, Zipf rows, beats released to unpack (`perf_fp16_d128_cache`) | 200 to 264 | 95.5% | 96.2% | at least 85% |
| FP32 dim 1,024, cache on, every lookup misses (`long_miss_rows`) | 200 to 264 | 86.8% | 86.7% | bursts of at most 16 beats, at most 24 cycles apart (longest 16, widest gap 18) |

For scatter-add the figure counts the cycles with an R or a W handshake on a
row port over the cycles from its first read or write request to its last
data beat, measured on seed 1.

| scatter-add case (test in `make test`) | port 0 | port 1 | bound |
|---|---|---|---|
| FP16 dim 128, FP32 gradients, shared bandwidth (`perf_scatter_fp16_d128`) | 96.9% | 97.5% | at least 80% |
| the same with separate read and write bandwidth (`perf_scatter_fp16_d128_separate`) | 89.8% | 89.2% | reported |
| Zipf (s = 1.05) over a one-million-row FP32 table of dimension 64 (`perf_scatter_zipf`) | 76.8%, 0.687 row reads an index | 68.4%, 0.652 row reads an index | reported |
| every index the same row (`perf_scatter_one_row`) | no traffic | 1,600 indices in 14,532 cycles, one row read and one row write | reported |

For Adagrad jobs the figure counts the same cycles as for scatter-add, measured
on seed 1 with a harness built without coverage.

| Adagrad case (test in `make test`) | port 0 | port 1 | bound |
|---|---|---|---|
| FP16 dim 128, FP32 gradients, shared bandwidth (`perf_adagrad_fp16_d128`) | 86.3% | 87.4% | at least 80% |
| the same with separate read and write bandwidth (`perf_adagrad_fp16_d128_separate`) | 82.5% | 82.6% | reported |
| Zipf (s = 1.05) over a one-million-row FP32 table of dimension 64, sorted by index (`perf_adagrad_zipf`), 6,000 positions in 2,855 runs (2.10 a run), 9.76 memory beats a position | 83.0% | 80.6% | reported |
| BF16 rows of dimension 1,024 (`perf_adagrad_bf16_d1024`), 131 memory beats a position | 77.7% | 77.7% | reported |
| FP32 rows of dimension 8 (`perf_adagrad_fp32_d8`) | see the test's log | | reported |
| every position the same row (`perf_adagrad_one_row`) | no traffic | 1,600 positions in 14,552 cycles from the doorbell, one run | reported |

| empty-bag case (test in `make test`) | cycles from doorbell to completion | bound |
|---|---|---|
| 4,000 empty bags, dim 64, FP16 output, 200 to 264 cycles (`perf_empty_bags`) | 16,934 | 20,600 |
| the same at 0 to 4 cycles (`perf_empty_bags_fast`) | 16,062 | 20,600 |
| 1,500 empty bags among 699 bags of 2,900 rows (`perf_empty_bags_mixed`) | 21,145 | 25,339 |

The output-address figure counts the output write addresses accepted on the
control manager over the cycles from the first to the last, at 0 to 4 cycles
of latency.

| output-address case (test in `make test`) | addresses a cycle | bound |
|---|---|---|
| 3,000 bags of one FP32 row of dimension 8, each vector one 32-byte beat (`perf_single_beat_outputs`) | 0.500, one bag every two cycles from the index streamer | at least 0.45 |
| the same with every vector split at a 4 KB boundary into two single-beat bursts (`perf_split_outputs`) | 1.000 (6,000 addresses in 6,003 cycles) | at least 0.90 |

The power figures were measured on the netlist of `make synth` (3,827,116
cells, with the reorder buffer's write stage). `make power` cuts the netlist into parts of at most 400,000 cells along
its hierarchy and runs OpenSTA `report_power` at the slow corner on one part at
a time with the activity of each instance from SAIF. In the gather case each
reorder buffer takes about 125 mW and each FMA lane group about 23.7 mW, in the
scatter-add case about 119 mW and 21.6 mW, and the register block is the
largest idle consumer at 1.94 mW. The run took 72 minutes beside other builds.

`make synth` times the full-size netlist with OpenSTA against
`syn/constraint.sdc`: one 2.5 ns clock, separate minimum and maximum delays on
every port, the reset untimed before placement. Figures before placement,
ideal clock and no wire delay, on the design with scatter-add and the reorder
buffer's write stage. The platform's RAM macros (`fakeram` and `fakeregfile`)
have Liberty views at the typical condition only (0.7 V, 25 C), and the flow
and `make timing` use that view at the slow and at the fast corner, so every
path that starts or ends at a macro pin is timed with typical macro arcs at
both corners (known issues). Synthesis took 4,690 s and timing 1,202 s on an 8-core
machine at a load average of 7 to 15.

| corner | check | WNS (ps) | TNS (ps) | worst slack (ps) |
|---|---|---|---|---|
| slow | setup | 0.0 | 0.0 | +87.1 |
| slow | hold | 0.0 | 0.0 | 0.0 |
| fast | setup | 0.0 | 0.0 | +984.7 |
| fast | hold | -2.0 | -521.9 | -2.0 |

| unit | cells | area (um2) | worst setup slack, slow (ps) | logic levels | worst hold slack, fast (ps) |
|---|---|---|---|---|---|
| register block | 64,616 | 13,079.4 | +179.9 | 49 | +7.5 |
| job engine | 39,011 | 5,138.8 | +986.1 | 34 | +47.4 |
| control manager | 8,256 | 1,102.1 | +1,479.1 | 6 | +50.9 |
| index streamer | 111,413 | 19,138.2 | +796.0 | 44 | -2.0 |
| row address generator (each port) | 66,590 | 11,731.4 | +495.3 | 47 | +1.5 |
| reorder buffer (port 0 / port 1) | 209,982 / 209,929 | 40,287.3 / 40,302.4 | +814.7 / +844.2 | 37 / 39 | +1.4 |
| unpack (each port) | 399,250 | 46,288.6 | +327.5 | 35 | +36.7 |
| reduction datapath with the gradient buffer (each port) | 769,004 | 104,719.4 | +760.2 | 9 | +3.9 |
| update table (port 0 / port 1) | 58,222 / 58,917 | 8,298.3 / 8,319.1 | +795.0 / +769.6 | 55 / 56 | +49.4 / +47.0 |
| row writer (port 0 / port 1) | 80,869 / 80,925 | 10,709.5 / 10,712.6 | +837.6 / +827.5 | 22 / 21 | -1.6 |
| output writer | 296,026 | 38,613.9 | +1,352.2 | 27 | -1.9 |
| power controller | 37 | 13.5 | +1,634.9 | 4 | +48.9 |
| top level with the hot-row cache | 139,225 | 66,741.0 | +87.1 | 37 | +46.6 |
| total | 3,827,116 | 587,934.9 | | | |

The worst path runs at the top level from a fill queue of the hot-row cache to
the address of a data macro. In the synthesis before, port 0's reorder buffer
missed setup by 415.0 ps on the path from the read tracker's slot and tail
decision through the select of the beat buffer's write-port multiplexer to a
tail-capture macro. The chosen beat is now registered in a write stage before
the buffers take it, and the reorder buffers' worst paths run from the update
table's request-queue count into the lookup queue. The worst update-table path
runs from the action stage to its request queue, and the worst row-writer path
from `bid` to the response pointers.

With `MK_ASAP7` defined, each RAM wrapper tiles its array onto the ASAP7 macro
whose tiling costs the least area, where every macro costs its footprint with
the 2 um placement halo on each side (`MACRO_PLACE_HALO`) and 400 um2 more for
the buffers at its pin edge and the channel to its neighbours. The design holds
346 macros, counted in the synthesis step of the flow (3,828,643 cells). The
cache's data took 608 macros of 64 x 28 bits when the macros were chosen by
area with a small charge each, and now takes 64. Every other array keeps its
tiling except the cache tags of a two-way cache, which take two 64 x 64 macros
a bank instead of four 32 x 46. The 1R1W arrays already used the largest
fakeregfile where their depth allows it, because the platform has none larger
than 128 x 64.

| memory | macro | per instance | instances | macros |
|---|---|---|---|---|
| table descriptors | `fakeram_256x128` | 4 | 1 | 4 |
| cache data, 64 x 512 | `fakeram7_64x256` | 2 | 32 | 64 |
| cache tags, 64 x 272 | `fakeregfile_64x64` | 5 | 4 | 20 |
| beat buffer, 512 x 512 | `fakeregfile_128x64` | 32 | 2 | 64 |
| accumulator tiles, 128 x 256 | `fakeregfile_128x64` | 4 | 16 | 64 |
| gradient buffer tiles, 64 x 256 | `fakeregfile_64x64` | 4 | 16 | 64 |
| index buffer, 256 x 83 | `fakeregfile_128x64` | 4 | 4 | 16 |
| indices, weights and bag counts | `fakeregfile_128x64` | 10, 5 and 4 | 1 each | 19 |
| entry information, 256 x 121 | `fakeregfile_128x64` | 4 | 2 | 8 |
| cache reservations, 512 x 45 | `fakeregfile_128x64` | 4 | 2 | 8 |
| tails, 256 x 64 | `fakeregfile_128x64` | 2 | 2 | 4 |
| bag information, 128 x 107 | `fakeregfile_128x64` | 2 | 2 | 4 |
| bag headers, 64 x 108 | `fakeregfile_64x64` | 2 | 2 | 4 |
| row write addresses, 64 x 48 | `fakeregfile_64x64` | 1 | 2 | 2 |
| output response addresses, 128 x 43 | `fakeregfile_128x64` | 1 | 1 | 1 |

The figures of `make synth`, `make timing` and `make power` above were measured
with the earlier macro choice and were not repeated.

Layout with the stock flow, one config (`syn/config.mk`, the unit chosen by
`UNIT`) and one SDC (400 MHz, reset timed after placement), slack in ps after
routing:

| unit (`make pnr UNIT=...`) | setup, slow | hold, slow | setup, fast | hold, fast | DRC | cells | area (um2) | run time |
|---|---|---|---|---|---|---|---|---|
| `mk_fp_fma` (one lane) | +610.1 | +10.2 | +1,259.3 | +17.7 | 0 | 9,510 | 1,077 | 61 min |
| `mk_fp_dequant` (one lane) | +783.4 | +10.0 | +1,328.3 | +22.8 | 0 | 5,699 | 604 | 26 min |
| `mk_ctl_axi` | +530.6 | +21.0 | +804.9 | +22.8 | 0 | 11,885 | 1,371 | 21 min |
| `mk_job_engine` | +216.8 | +62.8 | +707.0 | +27.2 | 0 | 56,255 | 6,815 | 78 min |

`make pnr` fails a unit on a negative setup or hold slack at either corner, a
router DRC violation or a missing figure. The run time is the sum of the flow's
steps. `mk_ctl_axi` and `mk_job_engine` were laid out again from the RTL of
this release, the job engine with four cores and the control manager with
three, side by side and beside other builds on the 8-core machine. The job
engine's detailed routing took 51 minutes and 14.8 GB. `mk_fp_fma` and
`mk_fp_dequant` keep their earlier layouts, measured with four cores at a load
average of 8 to 27, because their RTL files have not changed since. `make gate`
passed on all four routed netlists: the `fp_fma` testbench (284,138 vectors),
the dequantize part of the `fp_misc` testbench (163,840 vectors), the `ctl_axi`
testbench (2,349 reads and 1,991 writes) and the `job_engine` testbench (943
job error pulses, 109 scatter-add and Adagrad jobs, 6 of them Adagrad) ran on
the netlists, and each left a reset from X with every control output known (16
outputs of the control manager, 19 of the job engine).

A clean-clone `.ci/run` with an empty home folder took 1,823 s on the 8-core
machine with nothing else running. Lint ended at 115 s, the models at 142 s
and elaboration at 204 s. The top-level harness build ended at 321 s, and the
runners started after it. The 350 tests, proof tasks and checks ended at
1,818 s, and the coverage check passed (figures above). The 70 mutant rows
ended at 1,820 s (70 passed: 63 killed, 7 equivalent), the longest being M50
(601 s, the whole harness built in its copy), M33 (559 s, stopped by the
testbench watchdog) and M22 (347 s). `dv/times.txt` was refreshed from this
run, and `dv/run_tests.py --coverage --plan --mutants` expects from it
12,834 s of job time and an end at 1,605 s on 8 slots. Two earlier clean-clone
runs of the tree with 313 entries took 1,521 s and 1,604 s. Two later runs with
350 entries, of the tree with the refreshed expected times, took 1,807 s and
1,616 s (harness at 278 s, tests and mutant rows ended at 1,613 s, coverage
figures unchanged).

## Known issues

Each item is a missed or unmeasured target, a check that is not run or does
not pass, or a weakness found by review. A failing test would be listed with
its reason in `dv/known_failures.txt`, which lists none, and would not fail
`make ci`.

| item | reason |
|---|---|
| Adagrad closure | Adagrad jobs are built and pass their top-level tests, but the closure that a release needs has not been done: no mutant rows have been drawn over the Adagrad RTL, no cover modules for the optimizer unit, the run mode of the update table or the streamer's Adagrad path are in the test plan, `make synth`, `make timing` and `make power` have not been run with the Adagrad RTL, and the optimizer unit has not been laid out. The arithmetic blocks were synthesized alone with the stock flow outside make (worst setup slack before placement +1,354 ps in the fold tree and +1,085 ps in the scalar path), and no figure of the whole optimizer unit exists. The version stays 1.1. |
| Adagrad destination held to the write responses | A run's destination stays claimed until both of its writes are answered, not only until its drain, which lowers the throughput of short rows (FP32 dimension 8). |
| Adagrad read counts at 4 KB boundaries | The Adagrad monitor counts a gradient vector split at 4 KB as one read only when its second half follows its first half on the port, and counts a row read split there likewise. Two real reads whose bursts look the same as such a pair (a vector ending just before a 4 KB boundary and the next vector) would be counted as one. No test produces that case. |
| Index streamer top over 600 lines | After the Adagrad path was split off and the array reads and path selection moved to `mk_index_streamer_read` and `mk_index_streamer_paths`, `mk_index_streamer.sv` holds 619 lines. The error log and events are the next part to move. |
| Layout of the top level and of most units | The full design (3.83 million cells) does not fit in the 24 GB of the machine, so units are laid out one at a time, and the units that were not laid out keep the figures of `make synth` before placement. `mk_row_cache` with two ways is a missed target after five attempts. The first three, with 152 data macros of 64 x 28 bits and 16 tag macros, failed macro placement at 40% utilization, stopped in global placement at 25%, and on a 280 um core stopped in clock-tree synthesis (hold repair at its buffer limit with the port delays against an ideal clock) and, with the port delays against a virtual clock of 900 ps source latency (`MK_PORT_LATENCY`), in timing-driven global placement (GPL-0305, the step length diverged). With 16 data macros of 64 x 256 bits and 8 tag macros (50,421 cells after synthesis), a 300 um core, `PLACE_DENSITY` 0.45 and global placement that is not timing-driven, the fourth attempt placed the macros in 33 s and the cells in 26 minutes (routing congestion estimate 1.41) and legalized them, with setup at -295.2 ps after detailed placement (a fill queue to a data macro's address). Clock-tree synthesis repaired setup to 0.0 ps and then stopped when 26 of 6,443 hold buffers could not be legalized in front of one data macro (DPL-0036), 55 minutes into the run. The data macros' clocks arrive 0.87 to 1.42 ns after the clock port, behind each way's clock gate and wires that the tree builder leaves unbuffered, against 0.93 to 0.99 ns at the flops, so the latest macros need hold buffers on hundreds of pins. The fifth attempt restarted clock-tree synthesis from that placement with a wider legalization window (`syn/legalize.tcl`), inserted 1,406 hold buffers and legalized them, and ended clock-tree synthesis at -31.4 ps setup (a fill queue to a data macro) and -29.4 ps hold (a fill-queue entry to a data macro) at the slow corner, with 510 ps of clock skew between a flop and a way's clock gate. Global routing then ran its extra iterations to remove overflow and was stopped after 15 of 30, 74 minutes into the attempt, because the total overflow had only fallen from 34,752 tracks after 5 iterations to 29,852 after 10 and 25,033 after 15 (12,523 congested cells of the routing grid), nearly all on the nets of the data macros' write and read buses and on the ports' fill and result data. That is the best figure. The cache was not routed, and `make gate` did not run on it. A larger core for the cache's wiring, and clock gates per data macro pair instead of per way so that the macros' clocks are balanced, are the next steps. |
| Macro pins timed with typical views | The `fakeram` and `fakeregfile` Liberty files carry only `operating_conditions(tt_1.0_25.0)`, and `syn/config.mk` adds them to the slow and the fast library lists alike, so the setup and hold checks and the clock-to-output delays at every macro pin use typical figures in the slow-corner and in the fast-corner analysis. The worst setup path of `make synth` (+87.1 ps, a fill queue of the hot-row cache to a data macro's address), the 2.0 ps hold misses on flop-to-macro data pins at the fast corner and the hold repair in front of the cache's data macros in its layout all end at such pins. Slow-corner and fast-corner sign-off at macro pins is therefore a missed target. No derate per corner was set, because the platform gives no corner figures for the macros to take it from. The units laid out and routed (`mk_fp_fma`, `mk_fp_dequant`, `mk_ctl_axi` and `mk_job_engine`) hold no macro. |
| Hold at the fast corner before placement | The full netlist misses hold by up to 2.0 ps (TNS -521.9 ps) on flop-to-macro data pins with no logic between them, left to hold repair in layout. The four routed units meet hold after repair. |
| Gate-level checks of the full netlist | `make gate_synth` on the whole 3.83-million-cell netlist stopped when the Icarus compiler reached its 14 GiB address-space limit, so the reset from X now also runs on each unit module of that netlist (`make gate_synth UNIT="mk_rob_0 ..."`, 29 to 135 s and 1.9 to 8.4 GiB a unit). Twelve of the fifteen unit modules leave reset with every control output known: the control manager, job engine, register block, both update tables, both row writers, the row address generator, the eight-way cache, the output writer, unpack and the reduction datapath (the last with 13 GiB allowed). Three fail. In `mk_index_streamer`, `array_read.arvalid` and `outstanding` are X from the first cycle after reset, because bits of the fetch pointers stay X through reset. In `mk_rob_0` and `mk_rob_1`, `busy`, `row.release_valid`, `row.ready`, `beat.valid` and `log.valid` are X during and after reset, because the top bit of the allocation pointer stays X. Those bits do reset in the netlist. Synthesis merged the reset into their next-state logic so that the flop's own output reaches the last cell twice (for the allocation pointer's top bit, an OA21 whose other input is an OAI21 of the same bit), which gives 0 under reset for either value of the bit but X in a simulation that starts from X. The fetch pointers' bits end in the same OA21 pattern. The power controller is flattened into the top level there, and its own synthesis passed the check (3 outputs). One top-level harness was built by hand with the flattened netlists of the job engine, the control manager and the power controller (each from the flow's synthesis step) in place of their RTL, their checkers and probe left out, and it passed 14 top-level tests (`fp32_sum_one_bag`, `fp32_sum_many_bags`, `queue`, `invalid`, `write_error`, `descriptor_error`, `cq_full`, `abort_running`, `abort_inflight`, `abort_unfetched`, `reset_running`, `reset_stopped`, `qchannel`, `scatter_formats`). No make target builds that harness. A second one with the eight-way cache's netlist as well (110 MB flattened) was killed when Verilator ran out of memory beside a layout, and no other unit has run at the top level as a netlist. The cache's testbench reads internal signals of the cache and cannot run on its netlist. |
| Power activity coverage | Only 0.9% to 8.4% of the leaf pins of a part (84.1% of the top level's own cells) take their activity directly from the waveform, and OpenSTA propagates the rest. |
| `make formal` time and proof limits | The reorder-buffer design is read and prepared once per run (`build rob_tags prepare`, 52 s), and each of its 28 tasks reads the result in 3 to 6 s instead of 45 to 89 s. The update-table design is prepared likewise (`build update_table prepare`, 3 s). Each task has its own sby work folder and status database, because tasks started together under one `--prefix` shared a database that a task started with `-f` deleted, which failed a task with a disk I/O error in two of four runs of the update-table proof. `python3 dv/run_tests.py --jobs 2 --tests formal` passed all 40 entries in 1,621 s of wall time at a load of 9 to 20. Two at a time on a shared machine (load 8 to 12), `make formal` took 1,135 s of wall time and 2,267 s of task time, 2,130 s of it in the reorder-buffer tasks (longest 347 s, `formal_tracker_bursts`) and 85 s in the twelve update-table tasks. `make formal` alone on 8 cores was not timed (about 6 minutes expected). Each reorder-buffer task has 1,500 s of wall time. In a clean-clone `make ci` beside a unit layout and other builds (load average about 20), `formal_tracker_bursts` and `formal_entry_queue` ran past the earlier limit of 840 s and failed, while the quiet clean-clone `make ci` took at most 266 s for any task. |
| Reorder-buffer proof, bounded run | Every group is proved unbounded. `formal_bounded` checks the rows group from reset to a depth of 13 cycles (76 s with abc bmc3 in a trial run), past step 12, where the reuse cover point is first reached. From reset the pending group reaches only 7 cycles within the 840-second limit, so it is not in the bounded run. |
| Equivalent mutants proved by SymbiYosys miters | The requirements name eqy or mcy for a mutant that survives. eqy from reset does not decide M30, M64, M72 or M73, so each is proved by a SymbiYosys miter of the original and the mutated unit (`formal/unpack`, `formal/index_streamer`, `formal/update_table`, `formal/emb`), M72 and M73 under an assumption that a proof task of the original design shows. M72's assumption is proved at four destinations and only simulated at 64. |
| A halted queue keeps the job engine clocked | After a descriptor-read or completion-write error halts the queue with descriptors posted behind it, those descriptors count as waiting, as the specification states, so the job engine's clock keeps running and every Q-Channel request is denied until software clears `RING_ENABLE`. Software must clear it to recover in any case. |
| Units changed after the synthesis, timing, power and gate-level figures | An output address of an aborted gather job could reach the pins up to 24 cycles after the `ABORT_JOB` write completed, which the specification does not allow (found by `hunt_abort_output`, `hunt_abort_mix` and `beat_stress_abort_output`, with AW and W backpressure). The output writer now offers each address from its bag state and withdraws it in the cycle its job shows aborted, and the control manager takes an output address into its slice only when the address goes straight to the head, that is when the slice is empty or its held address is accepted at the pins in that cycle. Each port's update table and row writer now run on a clock of their own that stops outside scatter-add jobs, where the gather busy figure had given them 6.0 mW and 4.1 mW a port. The RAM wrappers now choose fewer, larger macros, and the Adagrad RTL was added. The register block refuses `SQ_TAIL` and `CQ_HEAD` writes that move a count back, which adds a 33-bit magnitude compare to each ring write rule, on the path from `paddr`, `pstrb` and `pwdata` to `pslverr` and the register write in the APB setup cycle. The `make synth`, `make timing`, `make power` and `make gate_synth` figures above were measured before these changes and were not repeated. `mk_ctl_axi` and `mk_job_engine` were laid out again after them (layout table), so the control manager's address path from `mc_awready` to the output writer is timed only in the control manager's own layout, against the port delays of `syn/constraint.sdc`. |
| Clock gate checker's time-zero flag | `mk_clock_gate_chk` alone keeps a flag set by an initial block. The gate has no reset, its checks need the level of `clk` before each edge, and the C++ testbench drives `clk` before it evaluates, so `$sampled(clk)` already gives the new level. The RAM wrapper checkers, which also have no reset, start each check one edge late instead. |
| Control manager counters wider than needed | The open-transaction counters of `mk_ctl_axi` are 10 bits wide, although the clients' limits (128 output and 4 completion writes, 8 descriptor reads and 48 array bursts) fit in 8 bits. Narrowing them changes the logic and was left for a change of its own. |
| `make ci` time | The last clean-clone `.ci/run` took 1,277 s with 467 entries on a quiet machine, one with 447 entries 1,527 s beside another build, one with 422 entries 1,267 s, and earlier ones with 350 entries took 1,616 s, 1,823 s and 1,807 s, so the 30-minute aim is met with a margin that depends on the load of the machine. M50's copy still builds the whole top-level harness without coverage, because the harness's compile commands hold the copy's absolute paths, and sharing those objects with the test runner is the next step. The expected times of the ring entries were added to `dv/times.txt`, from the `.ci/run` of 1,527 s and, for `ring_submit_*`, from runs on a harness without coverage, tripled. |
| Update-table proof reduced | Four destinations, two closing entries and at most four steps in flight. The usable-destination limit never binds at that size, and the gradient ring and the least-recently-joined choice are checked in simulation only. The property that every destination ranked by the age order was touched since reset, on which M72's miter rests, is proved at four destinations and only simulated at 64. The run-mode tasks assume none of the scatter-add invariants and start from reset, and two of their groups are bounded: `closes` (20 cycles) and `reads` (13 cycles, past the step-11 cover of a row in two runs), because pdr did not finish them. The proof sees the written pulse as one input, so that the pulse follows the last write response of both the row and the momentum is left to the row writer's checker in simulation, as are the parking ring and the owned words of a run's gradient requests. |
| Scatter-add unit testbench gaps | The update table testbench checks the least-recently-joined choice only when the reorder buffer accepted requests on the two edges before the close, and otherwise checks only that the closed destination was idle. The address generator's scatter mode has no reset-under-traffic phase in its own testbench (the top-level `scatter_reset` has one). The reduction testbench does not count flagged occurrences exactly under an abort. `range_behind_error` reaches the range unit's wait for a pending array or offset log entry only when the entry belongs to the job posted behind. No case with the job's own entry reaches it (40 gather cases in `range_behind_error_same`, 80 scatter-add cases), and a scatter-add job never has a running job behind it. |
| Start and end of a scatter-add job at the ports | A scatter-add job starts when every job ahead of it has committed, and no job starts behind it until its record is queued, neither of which is visible at the ports. The environment gives a scatter-add job the row traffic from its first array read to the first array read of another job or its own completion record's write address, so it relies on the jobs' arrays not sharing a 32-byte beat. |
| Checks of the scatter-add rulings | The environment checks `COUNT_STALLS` of scatter-add jobs only against an upper bound (cycles in which a port could wait), and a lower bound only in `open_scatter_stalls`. The check that no read error answered after an abort is logged counts the two bursts of a row split at 4 KB as two reads, so such a row could log twice unnoticed, and it is skipped when the harness knows no abort time (no software abort and the aborting entry not read by the abort watch). No random test gets an error response after an abort, so the rule is exercised by `open_scatter_abort_read_log` alone. |
| Ring checks at the control manager's pins | The specification bounds what a halt or an abort lets through by the requests made before it (at most two descriptor reads and four record writes), and gives no latency from a request to the pins. The submission and completion ring tests therefore allow after a halt any offer up to two cycles after the failing response, and after that at most two descriptor reads and four record writes, and the completion ring tests also ask that each late record was eligible by the halt cycle. A halt that let one extra read or record through within those bounds would not be noticed. |
| Sequence numbers near 2^32 at the top level | Enabling the ring sets the counts to zero and a doorbell moves `SQ_TAIL` by at most the ring size, so the top-level tests cannot reach the 32-bit wrap of the ring counts in a practical run. The wrap of the write rules is checked in the register unit testbench only. |
| Aborts by the abort rule at the row ports | The specification gives no cycle for an abort by the abort rule, only that no first row-write burst follows the APB read that returns its log entry. The testbench checks exactly that, popping the log while such a scatter-add job runs. |
| Single-beat rows at 85% to 92% data cycles | 256 reorder-buffer entries against an entry's hold time (latency, about eight cycles of pipeline, and queueing on R when the latency varies) hold the whole-run figure below the design review's 93% budget at 264 cycles. There is no target for this case. |
| Single-beat output vectors at one bag every two cycles | The control manager takes an output address in every cycle (`perf_split_outputs`), but the index streamer forms at most one bag every two cycles, so bags of one FP32 row of dimension 8 are written at 0.5 addresses a cycle (`perf_single_beat_outputs`), half the channel. There is no target for this case. |
| Pipeline model reduced | `pipeline.m` models port 0 only and consumes a row in the step that releases it, so no model checks ties between the two ports and their shared pending lines. The cache unit testbench covers them. |
| Fill starvation and same-bank hits seen only through cover points | `fill_starvation` and `hit_fill_one_bank` reach the guard and the case, as the coverage check shows, but the ports cannot show that a fill waited. |
| Reads of rows already in the reorder buffer after an abort | A row that holds a reorder-buffer entry when its job is aborted, and whose read waits for `arready` or a cache lookup, is still read, as the specification states. |
| A non-mean bag behind a mean bag waits | A chunk that skips the dividers waits until no mean chunk is ahead, so a bag that follows a mean bag can wait up to 15 cycles. |
| Row errors on discarded rows | A row of an already aborted job is discarded without a log entry, as the specification states. |
| Gated clocks in Verilator | With two chained clock gates in one lane group, Verilator 5.052 misordered a transfer in one earlier build. Lane groups keep one gate each. |
