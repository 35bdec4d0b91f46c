# Malacky-EMB

Malacky-EMB is a two-port embedding-bag gather and reduction engine in
SystemVerilog. It takes jobs from a descriptor ring, reads the offset, index
and weight arrays, gathers table rows over two 512-bit AXI4 read managers,
reduces each bag in exact FP32 arithmetic and writes the pooled vectors and a
completion record over a 256-bit AXI4 manager. Results are bit-exact against
the specification and do not depend on memory timing.

This is version 1.0. The `ID` register reads 0x4D4B0100, whose `VERSION_MAJOR`
and `VERSION_MINOR` fields give 1.0.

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
      m0_* 512-bit       m1_* 512-bit AXI4 read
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
| `model/` | Murphi models of the read protocol and the window and cache pipelines |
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
| Traffic: at least 40% of row reads served by the cache or by coalescing on a Zipf (s = 1.05) trace over a one-million-row INT8 table of dimension 64 | 47.4% (4,845 rows from the cache and 4,629 coalesced of 20,000) | `traffic_zipf` in `make test` |
| Idle power at most 5% of the throughput case | 0.39%: idle stretch of `idle` 2.35 mW dynamic, steady stretch of `perf_fp16_d128` 597.2 mW (leakage 112 mW in both) | `make power` |
| 400 MHz on ASAP7, full design before placement | setup met at the slow corner (worst slack +40.5 ps), hold missed by 2.0 ps at the fast corner before clock-tree synthesis | `make synth` |
| 400 MHz on ASAP7 after routing, no DRC violation | met for `mk_fp_fma`, `mk_fp_dequant` and `mk_ctl_axi` (table below), not run for the rest | `make pnr UNIT=name` |
| 90% of the design's lines and branches, every control state-machine branch, every cover point | 99.9% of lines (2,872 of 2,875), 99.8% of branches (1,197 of 1,200), 94 of 94 state-machine points, 141 of 141 cover points; toggles 88% in the control unit testbenches | coverage check in `make test` |
| Reorder-buffer tag bookkeeping proved at 8 entries | six of eight groups proved unbounded, two undecided (known issues) | `make formal` |
| Mutants killed, proved equivalent or waived (at most two) | 59 rows: 55 killed, 3 proved equivalent, 1 waived | `make mutants` |
| Murphi models under five minutes | both models in 164 s within `make ci` (1,517,182 and 321,372 states, no error) | `make model` |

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

A clean-clone `.ci/run` of this release took 2,066 s (34 minutes) on an
8-core machine with little else running: the models ended at 103 s, lint at
159 s, elaboration at 180 s, the 59 mutants at 1,029 s and the tests, proof
tasks and coverage check at 2,063 s, all in one make.

## Known issues

Each item is a missed or unmeasured target, a check that is not run or does
not pass, or a weakness found by review. Failing tests are listed with their
reasons in `dv/known_failures.txt` and do not fail `make ci`.

| item | reason |
|---|---|
| Layout of the top level and of most units | The full design has 3.31 million cells, beyond the 24 GB of the machine. Of the units that carry the timing risk, `mk_row_cache` with two ways (51,861 cells and 168 macros) failed macro placement at 40% utilization and was stopped in global placement at 25%, and `mk_job_engine` (38,969 cells) was not started, for lack of time. The other units were not laid out. The pre-placement figures of `make synth` and `make timing` stand for them, so the cache fill path's 40.5 ps of setup margin is not confirmed after placement. |
| Hold at the fast corner before placement | The full netlist misses hold by 2 ps on flop-to-macro data pins with no logic between them, left to hold repair in layout. The three laid-out units meet hold after repair. |
| Gate-level checks of the full netlist | The 3.31-million-cell netlist was not simulated. The checks ran on the three routed unit netlists. The cache's testbench reads internal signals of the cache and cannot run on its netlist. |
| Timing of this release's RTL | `make synth` and `make timing` were last run before the divider bypass of the output writer, the drain-tile record of the reduction datapath, the empty-bag path and the table RAM clock gate. |
| Power measured on slightly older RTL | See the note under the measured results. Only 1% to 15% of the leaf pins of a part (74% of the top level's own cells) take their activity directly from the waveform, and OpenSTA propagates the rest. |
| Reorder-buffer proof | The `pending` and `reads` groups of `make formal` (each unwritten beat slot waiting in exactly one place, reservations, runs and lookup rows inside their regions) do not finish within the 840-second limit of a task, and the cover task reaches eight of ten points within it (all ten once in 15 minutes with yices). The checks group, which proves the customer's properties, is proved only under the undecided groups. The three tasks are listed in `dv/known_failures.txt`. |
| `make formal` time | The proof takes more than the 15-minute aim on a loaded machine, because each task builds the model in the Yosys front end again. |
| CI time | `make ci` took 34 minutes on 8 cores, within the 40-minute aim for this release but above the customer's 30-minute aim for CI, and an earlier run beside a layout took about 47 minutes. Coverage makes the top-level tests about 3.8 times slower and the harness build about 60% longer, two proof tasks run to their 14-minute limit and the 59 mutants rebuild their testbenches. A 2-core machine would take about four times as long, which is within the 120-minute limit of CI but has not been measured. |
| Single-beat rows at 85% to 92% data cycles | 256 reorder-buffer entries against an entry's hold time (latency, about eight cycles of pipeline, and queueing on R when the latency varies) hold the whole-run figure below the design review's 93% budget at 264 cycles. There is no target for this case. |
| Pipeline model reduced | `pipeline.m` models port 0 only and consumes a row in the step that releases it, so no model checks ties between the two ports and their shared pending lines. The cache unit testbench covers them. |
| Fill starvation and same-bank hits seen only through cover points | `fill_starvation` and `hit_fill_one_bank` reach the guard and the case, as the coverage check shows, but the ports cannot show that a fill waited. |
| Reads of rows already in the reorder buffer after an abort | A row that holds a reorder-buffer entry when its job is aborted, and whose read waits for `arready` or a cache lookup, is still read, as the specification states. |
| A non-mean bag behind a mean bag waits | A chunk that skips the dividers waits until no mean chunk is ahead, so a bag that follows a mean bag can wait up to 15 cycles. |
| Empty-bag paths left in the ports | Empty bags now go from the index streamer to the output writer, so the empty-bag handling of the row address generator (`head_empty`, `discard_empty`) and the empty-bag queue of the reduction datapath are reached only by their unit testbenches, which still send empty bags. They were not removed in this release. |
| Row errors on discarded rows | A row of an already aborted job is discarded without a log entry, as the specification states. |
| Gated clocks in Verilator | With two chained clock gates in one lane group, Verilator 5.052 misordered a transfer in one earlier build. Lane groups keep one gate each. |
