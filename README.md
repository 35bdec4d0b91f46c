# Malacky-EMB

Malacky-EMB is a two-port embedding-bag gather and reduction engine in
SystemVerilog. It takes jobs from a descriptor ring, reads the offset, index
and weight arrays, gathers table rows over two 512-bit AXI4 read managers,
reduces each bag in exact FP32 arithmetic and writes the pooled vectors and a
completion record over a 256-bit AXI4 manager. Results are bit-exact against
the specification and do not depend on memory timing.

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
  and of every lane group, SRAMs enabled only on an access, and cache ways
  powered down by the way mask.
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
| `dv/` | unit testbenches (`dv/unit`), the C++ top-level harness and reference model (`dv/tb`, `dv/model`), Python arithmetic checks (`dv/check`), mutants (`dv/mutants`) |
| `formal/` | SymbiYosys proof of the reorder buffer's tag bookkeeping |
| `model/` | Murphi models of the read protocol and the window and cache pipelines |
| `syn/` | OpenROAD flow configuration, constraints, timing and power scripts for ASAP7 |
| `sw/` | register header |
| `doc/` | specification and design documents (reStructuredText) |

## Building and testing

The test command is `make ci`, which runs `lint`, `elab`, `test` and
`mutants` in one make, so that lint, elaboration and every Verilator build
share `JOBS` processes (default: the number of CPUs). It needs Verilator 5,
slang, Yosys with `read_slang`, eqy, Python 3 with softfloatpy, ml-dtypes and
NumPy (installed by `.ci/run`), and a C++17 compiler. `make test TESTS=name`
runs single tests. Outside CI, `make model` runs the Murphi models (needs
`rumur`), `make formal` the reorder-buffer proof with SymbiYosys, `make synth`
the OpenROAD flow's synthesis followed by `make timing` (OpenSTA at the slow
and fast corners), `make power` the idle-power measurement and `make pnr` the
whole flow.

## Measured results

Figures from the throughput tests of `make test` (the lines `perf_*` of
`dv/tb/tests.txt`), cache off, random rows, pooling factor 40, both ports
busy. The data-cycle fraction counts the cycles with `rvalid && rready` on a
row port over the cycles from its first read request to its last beat.

| case (test) | latency (cycles) | port 0 | port 1 | target |
|---|---|---|---|---|
| FP16 dim 128 (`perf_fp16_d128`) | 200 to 264 | 96.9% | 97.3% | at least 85% |
| FP16 dim 128 (`perf_fp16_d128_lat200`) | 200 | 97.1% | 97.6% | at least 85% |
| FP16 dim 128 (`perf_fp16_d128_lat264`) | 264 | 96.6% | 94.8% | at least 85% |
| FP32 dim 64 (`perf_fp32_d64`) | 200 to 264 | 97.6% | 97.1% | none |
| single-beat rows, 64-bit indices and weights (`perf_single_beat`) | 200 to 264 | 85.5% | 85.4% | none |
| single-beat rows (`perf_single_beat_lat200`) | 200 | 91.8% | 91.9% | none |
| single-beat rows (`perf_single_beat_lat264`) | 264 | 87.2% | 87.5% | none |
| FP16 dim 128, cache on, every lookup misses (`dr8_miss_bandwidth`) | 200 to 264 | 87.9% | 88.2% | at least 85% (test's own bound) |

| target | figure | measured by |
|---|---|---|
| Traffic: at least 40% of row reads served by the cache or by coalescing on a Zipf (s = 1.05) trace over a one-million-row INT8 table of dimension 64 | 47.4% (4,798 rows from the cache and 4,680 coalesced of 20,000) | `traffic_zipf` in `make test` |
| Idle power at most 5% of the throughput case | idle stretch 7.3 mW dynamic (6.4 mW internal, of which 4.3 mW in the macros, and 0.9 mW switching); throughput case not measured, so no ratio (see known issues) | `make power` |
| 400 MHz on ASAP7 | setup met before placement (worst slack +40.5 ps at the slow corner); hold missed by 2.0 ps at the fast corner (TNS -890.7 ps) on flop-to-macro pins, before clock-tree synthesis | `make synth` |

`make synth` synthesizes the full-size design hierarchically with the stock
flow (each unique module mapped once) and times the netlist with OpenSTA
against `syn/constraint.sdc`: one 2.5 ns clock, separate minimum and maximum
delays on every port, the reset untimed before placement. Figures before
placement, ideal clock and no wire delay:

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

The worst path runs from the cache's fill queue to a data-bank macro. Yosys
and ABC took 35 minutes and the timing step 10 minutes.

## Known issues

Each item is a missed or unmeasured target, a check that is not run, or a
weakness found by review. Failing tests would be listed with their reasons in
`dv/known_failures.txt`, which is empty: every test of `make test` passes.

| item | reason |
|---|---|
| Idle-power ratio not measured | `make power` annotated the pins and all 63 clock gates of the full netlist from both waveforms and reported the idle stretch (7.3 mW dynamic, 120 mW with leakage). OpenSTA was killed by the out-of-memory killer at about 22 GB on the throughput case, so the ratio against the 5% target is not known. `make power` annotates only the pins and the gated clocks and lets OpenSTA propagate the rest (about 11 million pins, 0.85 million of them with no origin). In the traced run every unit and lane-group clock was stopped in every idle cycle. |
| Layout not run | `make pnr` has not been run. The full size is far beyond the 24 GB of the machine, and no reduced layout exists because the sizes are package constants, not parameters of `mk_emb`, so the layout cannot pick a reduced configuration from the same RTL. |
| Timing before placement only | The figures of `make synth` are for an ideal clock with no wire delay. The smallest setup margin, 40.5 ps on the path from the cache's fill queue to a data-bank macro, may not survive placement. The fast corner misses hold by 2 ps on flop-to-macro data pins with no logic between them, which is left to hold repair in layout. |
| Synthesis time | `make synth` takes about 35 minutes of Yosys and ABC, which map one module at a time, plus about 11 minutes of timing, against "well under an hour". |
| Single-beat rows at 85% to 92% data cycles | 256 reorder-buffer entries against an entry's hold time (latency, about eight cycles of pipeline, and queueing on R when the latency varies) hold the whole-run figure below the design review's 93% budget at 264 cycles. The steady stretch of the run reaches 91% at 200 to 264 cycles, 98% at 200 and 94% at 264 (`perf_single_beat*`). There is no target for this case. |
| `make coverage` not built, `make formal` outside CI | Every unit now runs at the top level, so both belong in CI. The reorder-buffer proof was extended for followers and hits, and its `reads` group was still undecided after 40 minutes, so `make formal` does not pass. |
| CI time above the 10-minute aim | A clean-clone `.ci/run` (lint, elab, 146 tests and 40 mutants in one make) took 15 minutes 12 seconds on an 8-core machine that was also running a timing and a power analysis of the full netlist and a Murphi model. No run on a quiet machine has been timed. |
| Long rows that miss wait for their last lookup | A run of missed beats is pushed to the read tracker when a hit ends it or the row's last lookup result arrives, so a 65-beat row that misses entirely issues its read about 65 cycles late. Throughput with the cache on and every lookup missing is 88% (`dr8_miss_bandwidth`). |
| Fill starvation guard not reached by a test | The cache holds lookups out of a data bank while a fill that a hit blocked waits for it. No test makes one port's hits starve a fill, so removing the guard would go unnoticed. |
| Drains read every accumulator tile | A drain enables all eight lane-group tiles of a word even when the bag's dimension fills fewer. |
| No test with `CLOCK_GATING` clear | Every top-level test runs with unit clock gating on (its reset value). No test clears it or checks the unit enable bits of `POWER_STATUS` while idle. |
| Jobs of many empty bags are slow | A port's reduction datapath queues at most four empty bags, drained in order behind bags that wait on memory. A job of about 1,500 empty bags and 2,900 rows took about 47,000 cycles at 200 to 264 cycles of latency. |
| Row errors on discarded rows | A row of an already aborted job is discarded without a log entry, as the specification states. |
| `pipeline.m` over the five-minute limit | The pipeline Murphi model now steps the built cache, window and reorder-buffer stages with both ports and runs 46 million states in about 18 minutes on three threads, against the five-minute limit. It is not cut down yet. `read_protocol.m` runs in 9 seconds. Both end with no error (`make model`, outside CI). |
| Gated clocks in Verilator | With two chained clock gates in one lane group, Verilator 5.052 misordered a transfer in one earlier build. Lane groups keep one gate each. The cache's way gates sit behind the cache's unit gate, and that pair passes the clock-gate testbench and every top-level test. |
| Pooled results against float64 | `check_pooling.py` checks the model against float64 within the stated bound. RTL results are compared with the model bit for bit and are not checked against float64 separately. |
