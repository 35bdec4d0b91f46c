# Malacky-EMB

Malacky-EMB is a two-port embedding-bag gather and reduction engine in
SystemVerilog. It takes jobs from a descriptor ring, reads the offset, index
and weight arrays, gathers table rows over two 512-bit AXI4 read managers,
reduces each bag in exact FP32 arithmetic and writes the pooled vectors and a
completion record over a 256-bit AXI4 manager. Scatter-add jobs run the same
arrays backwards for training: each bag's gradient is scaled and added into
every table row the bag names, and the rows are written back in place over
write channels of the two row managers, atomic per row. Results are bit-exact
against the specification and do not depend on memory timing.

The `ID` register reads 0x4D4B0100, whose `VERSION_MAJOR` and `VERSION_MINOR`
fields give 1.0. Scatter-add is built and passes its tests, but its own proof,
mutants, coverage points, timing and power figures are not done yet (see the
known issues), so the version has not moved.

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
  of every lane group, of the output writer's dividers outside mean bags and
  of the table descriptor RAM, SRAMs enabled only on an access, drains that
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

The specification is `doc/interface.rst`. The design is described in
`doc/architecture.rst`, the review of the plan in `doc/design_review.rst`, the
test plan in `doc/verification.rst` and the mutation table in
`doc/mutants.rst`.

## Layout

| folder | contents |
|---|---|
| `rtl/` | package, interfaces, units, wrappers, `mk_emb.f` (design) and `mk_emb_chk.f` (bound checkers) |
| `dv/` | unit testbenches (`dv/unit`), the C++ top-level harness, its test lists and the reference model (`dv/tb`, `dv/model`), Python arithmetic checks (`dv/check`), coverage modules, exclusions and check (`dv/coverage`), mutants (`dv/mutants`) |
| `formal/` | SymbiYosys proof of the reorder buffer's tag bookkeeping |
| `model/` | Murphi models of the read protocol, the window and cache pipelines, the scatter-add update protocol and the update table pipeline |
| `syn/` | OpenROAD flow configuration, constraints, flattening wrappers of units (`syn/wrap`), timing, layout report, gate-level and power scripts for ASAP7 |
| `sw/` | register header |
| `doc/` | specification and design documents (reStructuredText) |

## Building and testing

The test command is `make ci`. It runs `lint`, `elab`, `test`, `mutants` and
`model` in one make, so that every build, test, proof task and mutant shares
`JOBS` processes (default: the number of CPUs), and each step prints its time.
`make test` runs every unit testbench and top-level test with coverage, the
tasks of the reorder-buffer proof (entries `formal_<task>`), the Python
arithmetic checks and, last, the coverage check. It needs Verilator 5, slang,
Yosys with `read_slang`, SymbiYosys with bitwuzla, eqy, `rumur`, Python 3 with
softfloatpy, ml-dtypes and NumPy (`.ci/run` installs `rumur` and the Python
packages), and a C++17 compiler. `make test TESTS=name` runs single tests or
groups, `make formal` the proof alone and `make coverage` the test run with
annotated sources.

Outside CI, `make synth` synthesizes the full design with the stock OpenROAD
flow and runs `make timing` (OpenSTA at the slow and fast corners),
`make power` measures idle and busy power on the netlist of `make synth`,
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
| Throughput: at least 85% of read-data cycles carry data on both ports, cache off, random rows, FP16 dimension 128, pooling factor 40, 200 to 264 cycles of latency | 97.3% and 96.9% (port 0 and port 1) | `perf_fp16_d128` in `make test` |
| Scatter-add throughput: at least 80% of cycles carry a read or a write data beat on both ports, FP16 table of dimension 128, FP32 gradients, unique random rows, pooling factor 40, 200 to 264 cycles on reads and write responses, cache off, one data beat a cycle per port shared by reads and writes | 97.9% and 97.4% (port 0 and port 1) | `perf_scatter_fp16_d128` in `make test` |
| Traffic: at least 40% of row reads served by the cache or by coalescing on a Zipf (s = 1.05) trace over a one-million-row INT8 table of dimension 64 | 47.4% (4,845 rows from the cache and 4,629 coalesced of 20,000) | `traffic_zipf` in `make test` |
| Idle power at most 5% of the throughput case | 0.39%: idle stretch of `idle` 2.35 mW dynamic, steady stretch of `perf_fp16_d128` 597.2 mW (leakage 112 mW in both) | `make power` |
| 400 MHz on ASAP7, full design before placement | setup met at the slow corner (worst slack +40.5 ps), hold missed by 2.0 ps at the fast corner before clock-tree synthesis | `make synth` |
| 400 MHz on ASAP7 after routing, no DRC violation | met for `mk_fp_fma`, `mk_fp_dequant` and `mk_ctl_axi` (table below), not run for the rest | `make pnr UNIT=name` |
| 90% of the design's lines and branches, every control state-machine branch, every cover point | 99.9% of lines (3,579 of 3,583), 99.7% of branches (1,480 of 1,484), 94 of 94 state-machine points, 158 of 158 cover points; toggles 89% in the control unit testbenches | coverage check in `make test` |
| Reorder-buffer tag bookkeeping proved at 8 entries | eleven of thirteen groups proved unbounded, `pending` and `rows` undecided and checked from reset to a depth of 7 cycles, cover reaches all ten points (known issues) | `make formal` |
| Mutants killed, proved equivalent or waived (at most two) | 58 rows: 54 killed, 3 proved equivalent, 1 waived; none drawn over the scatter-add RTL yet (known issues) | `make mutants` |
| Murphi models under five minutes | four models, no error: `read_protocol` 1,517,182 states in 116 s, `pipeline` 321,372 in 34 s, `update_protocol` 1,719,329 in 39 s, `update_pipeline` 206,548 in 32 s, all four in 314 s within a `make ci` on a loaded machine | `make model` |

The data-cycle fraction counts the cycles with `rvalid && rready` on a row
port over the cycles from its first read request to its last beat.

| case (test in `make test`) | latency (cycles) | port 0 | port 1 | bound |
|---|---|---|---|---|
| FP16 dim 128 (`perf_fp16_d128`) | 200 to 264 | 97.3% | 96.9% | at least 85% |
| FP16 dim 128 (`perf_fp16_d128_lat200`) | 200 | 97.1% | 97.7% | reported |
| FP16 dim 128 (`perf_fp16_d128_lat264`) | 264 | 96.6% | 94.8% | reported |
| FP32 dim 64 (`perf_fp32_d64`) | 200 to 264 | 97.9% | 97.9% | reported |
| single-beat rows, 64-bit indices and weights (`perf_single_beat`) | 200 to 264 | 85.1% | 85.5% | reported |
| single-beat rows (`perf_single_beat_lat200`) | 200 | 91.8% | 91.9% | reported |
| single-beat rows (`perf_single_beat_lat264`) | 264 | 87.2% | 87.5% | reported |
| FP16 dim 128, cache on, every lookup misses (`dr8_miss_bandwidth`) | 200 to 264 | 87.7% | 86.6% | at least 85% |
| FP16 dim 128, cache on, Zipf rows, beats released to unpack (`perf_fp16_d128_cache`) | 200 to 264 | 95.6% | 95.8% | at least 85% |
| FP32 dim 1,024, cache on, every lookup misses (`long_miss_rows`) | 200 to 264 | 87.6% | 86.9% | bursts of at most 16 beats, at most 24 cycles apart (longest 16, widest gap 17) |

For scatter-add the figure counts the cycles with an R or a W handshake on a
row port over the cycles from its first read or write request to its last
data beat, measured on seed 1.

| scatter-add case (test in `make test`) | port 0 | port 1 | bound |
|---|---|---|---|
| FP16 dim 128, FP32 gradients, shared bandwidth (`perf_scatter_fp16_d128`) | 97.9% | 97.4% | at least 80% |
| the same with separate read and write bandwidth (`perf_scatter_fp16_d128_separate`) | 89.4% | 89.4% | reported |
| Zipf (s = 1.05) over a one-million-row FP32 table of dimension 64 (`perf_scatter_zipf`) | 75.6%, 0.687 row reads an index | 68.9%, 0.652 row reads an index | reported |
| every index the same row (`perf_scatter_one_row`) | no traffic | 1,600 indices in 14,527 cycles, one row read and one row write | reported |

| empty-bag case (test in `make test`) | cycles from doorbell to completion | bound |
|---|---|---|
| 4,000 empty bags, dim 64, FP16 output, 200 to 264 cycles (`perf_empty_bags`) | 16,934 | 20,600 |
| the same at 0 to 4 cycles (`perf_empty_bags_fast`) | 16,062 | 20,600 |
| 1,500 empty bags among 699 bags of 2,900 rows (`perf_empty_bags_mixed`) | 21,192 | 25,339 |

The power figures were measured on the design just before the drain-tile
change, whose 2 x 1,024 new flops sit on the port clocks and are stopped while
idle. `make power` cuts the netlist into parts of at most 400,000 cells along
its hierarchy and runs OpenSTA `report_power` at the slow corner on one part at
a time with the activity of each instance from SAIF. In the busy case each
reorder buffer takes about 110 mW and each FMA lane group about 14.2 mW, and
the register block is the largest idle consumer at 1.73 mW.

`make synth` times the full-size netlist with OpenSTA against
`syn/constraint.sdc`: one 2.5 ns clock, separate minimum and maximum delays on
every port, the reset untimed before placement. Figures before placement,
ideal clock and no wire delay, measured before this release's changes to the
output writer, the reduction datapath and the register block:

| corner | check | WNS (ps) | TNS (ps) | worst slack (ps) |
|---|---|---|---|---|
| slow | setup | 0.0 | 0.0 | +40.5 |
| slow | hold | 0.0 | 0.0 | +47.8 |
| fast | setup | 0.0 | 0.0 | +986.5 |
| fast | hold | -2.0 | -890.7 | -2.0 |

| unit | cells | area (um2) | worst setup slack, slow (ps) |
|---|---|---|---|
| register block | 49,301 | 11,628.5 | +375.6 |
| job engine | 38,724 | 5,096.5 | +1,258.2 |
| control manager | 8,252 | 1,102.1 | +1,479.1 |
| index streamer | 73,824 | 14,140.1 | +714.0 |
| row address generator (each port) | 60,732 | 10,928.2 | +650.2 |
| reorder buffer (port 0 / port 1) | 215,297 / 213,914 | 40,646.2 / 40,523.1 | +258.9 / +166.3 |
| unpack (each port) | 399,742 | 45,991.0 | +712.9 |
| reduction datapath (each port) | 678,792 | 87,755.5 | +1,263.8 |
| output writer | 293,360 | 38,129.2 | +1,430.5 |
| power controller | 37 | 13.5 | +1,634.9 |
| top level with the hot-row cache | 138,726 | 66,713.2 | +40.5 |
| total | 3,309,967 | 507,341.8 | |

Layout with the stock flow, one config (`syn/config.mk`, the unit chosen by
`UNIT`) and one SDC (400 MHz, reset timed after placement), slack in ps after
routing:

| unit (`make pnr UNIT=...`) | setup, slow | hold, slow | setup, fast | hold, fast | DRC | cells | area (um2) | run time |
|---|---|---|---|---|---|---|---|---|
| `mk_fp_fma` (one lane) | +610.1 | +10.2 | +1,259.3 | +17.7 | 0 | 9,510 | 1,077 | 61 min |
| `mk_fp_dequant` (one lane) | +783.4 | +10.0 | +1,328.3 | +22.8 | 0 | 5,699 | 604 | 26 min |
| `mk_ctl_axi` | +652.3 | +20.3 | +839.2 | +22.1 | 0 | 12,019 | 1,378 | 46 min |

The run times were measured with four cores on a machine with a load average
of 13 to 27. `make gate` passed on all three routed netlists: the `fp_fma`
testbench (284,138 vectors), the dequantize part of the `fp_misc` testbench
(163,840 vectors) and the `ctl_axi` testbench (2,148 reads and 1,860 writes)
ran on the netlists, and each left a reset from X with every control output
known.

A clean-clone `.ci/run` took 1,734 s (28 minutes 54 seconds) on an 8-core
machine with little else running: the models ended at 93 s, lint at 111 s,
elaboration at 166 s, the 58 mutants at 1,088 s and the 248 tests, proof tasks
and checks with the coverage check at 1,732 s, all in one make.

## Known issues

Each item is a missed or unmeasured target, a check that is not run or does
not pass, or a weakness found by review. Failing tests are listed with their
reasons in `dv/known_failures.txt` and do not fail `make ci`.

| item | reason |
|---|---|
| Layout of the top level and of most units | The full design has 3.31 million cells, beyond the 24 GB of the machine. Of the units that carry the timing risk, `mk_row_cache` with two ways (51,861 cells and 168 macros) failed macro placement at 40% utilization and was stopped in global placement at 25%, and `mk_job_engine` (38,969 cells) was not started, for lack of time. The other units were not laid out. The pre-placement figures of `make synth` and `make timing` stand for them, so the cache fill path's 40.5 ps of setup margin is not confirmed after placement. |
| Hold at the fast corner before placement | The full netlist misses hold by 2 ps on flop-to-macro data pins with no logic between them, left to hold repair in layout. The three laid-out units meet hold after repair. |
| Gate-level checks of the full netlist | The 3.31-million-cell netlist was not simulated. The checks ran on the three routed unit netlists. The cache's testbench reads internal signals of the cache and cannot run on its netlist. |
| Timing of the current RTL | `make synth` and `make timing` were last run before the divider bypass of the output writer, the drain-tile record of the reduction datapath, the empty-bag path, the table RAM clock gate and all of scatter-add (update table, gradient buffer, rounding stage, row writer, streamer and job engine changes). No scatter-add path has been timed. The streamer's longest new path runs from a port's `record_ready` through its record queues to the index-queue pop and is a few gates longer than the gather path. |
| Power measured on older RTL | `make power` has not been run with scatter-add, so the idle figure does not include the gradient buffer and row writer, and no scatter-add busy figure exists. See also the note under the measured results. Only 1% to 15% of the leaf pins of a part (74% of the top level's own cells) take their activity directly from the waveform, and OpenSTA propagates the rest. |
| Reorder-buffer proof | The `pending` group of `make formal` (a beat slot is held on one side of the port, by some place while it is owned and unwritten and by none otherwise) and the `rows` group (every row of the lookup queue is a whole allocated region with an entry of its own) do not finish within the 600-second limit of their tasks, after splitting by slot and by side, cutting data and upper address bits in the harness, and trying bitwuzla, yices, boolector and abc pdr. `formal_bounded` checks both from reset to a depth of 7 cycles with abc bmc3. The checks group, which proves the customer's properties, and the rows group are proved only under the undecided ones. The two tasks are listed in `dv/known_failures.txt`. |
| `make formal` time | About 16 minutes of wall time with three tasks at a time on a loaded machine, 2,750 s of task time in all. On 8 cores the two 600-second tasks set its length, so about 11 minutes are expected, but that was not measured alone. |
| Scatter-add closure not done | The update table's bookkeeping has no SymbiYosys proof yet (its properties run as concurrent assertions in Verilator only), no mutant rows are drawn over the scatter-add RTL, and the update table's and row writer's own cover points (join, open, wait on a closing row, close on demand and at the end of stream, the row across 4 KB) are not written as cover modules, so the coverage check does not count them. The version therefore stays 1.0. |
| Scatter-add unit testbench gaps | The update table testbench checks the least-recently-joined choice only when the reorder buffer accepted requests on the two edges before the close, and otherwise checks only that the closed destination was idle. The address generator's scatter mode has no reset-under-traffic phase in its own testbench (the top-level `scatter_reset` has one). The reduction testbench does not count flagged occurrences exactly under an abort. `check_scatter.py --rtl` reads rows dumped from an RTL run, but no test writes such a dump yet. |
| End of a scatter-add job at the ports | A scatter-add job starts when no other job holds a slot, that is when the records ahead are queued, which is not visible at the ports. The harness takes the completion record's write address handshake as the end of a job. |
| Gather model's log source for row read errors | The reference model logs every gather row read error as port 0, and the harness does not compare the source of that code. |
| CI time | `make ci` took 28 minutes 54 seconds on 8 cores, within the customer's 30-minute aim, with little margin. Coverage makes the top-level tests about 3.8 times slower and the harness build about 60% longer, two proof tasks run to their 10-minute limit and the 58 mutants rebuild their testbenches. A 2-core machine would take about four times as long, which is within the 120-minute limit of CI but has not been measured. |
| Single-beat rows at 85% to 92% data cycles | 256 reorder-buffer entries against an entry's hold time (latency, about eight cycles of pipeline, and queueing on R when the latency varies) hold the whole-run figure below the design review's 93% budget at 264 cycles. There is no target for this case. |
| Pipeline model reduced | `pipeline.m` models port 0 only and consumes a row in the step that releases it, so no model checks ties between the two ports and their shared pending lines. The cache unit testbench covers them. |
| Fill starvation and same-bank hits seen only through cover points | `fill_starvation` and `hit_fill_one_bank` reach the guard and the case, as the coverage check shows, but the ports cannot show that a fill waited. |
| Reads of rows already in the reorder buffer after an abort | A row that holds a reorder-buffer entry when its job is aborted, and whose read waits for `arready` or a cache lookup, is still read, as the specification states. |
| A non-mean bag behind a mean bag waits | A chunk that skips the dividers waits until no mean chunk is ahead, so a bag that follows a mean bag can wait up to 15 cycles. |
| Row errors on discarded rows | A row of an already aborted job is discarded without a log entry, as the specification states. |
| Gated clocks in Verilator | With two chained clock gates in one lane group, Verilator 5.052 misordered a transfer in one earlier build. Lane groups keep one gate each. |
