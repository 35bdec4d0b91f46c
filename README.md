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
          | mk_regs |<----------------------------->| mk_power_ctrl |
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
           |            |        each port: mk_row_addr -> mk_rob -> mk_unpack -> mk_reduce
      m0_* 512-bit  m1_* 512-bit AXI4 read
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
| `syn/` | OpenROAD flow configuration and constraints for ASAP7 |
| `sw/` | register header |
| `doc/` | specification and design documents (reStructuredText) |

## Building and testing

The test command is `make ci`, which runs `lint`, `elab`, `test` and
`mutants`. It needs Verilator 5, slang, Yosys with `read_slang`, eqy, Python 3 with
softfloatpy, ml-dtypes and NumPy (installed by `.ci/run`), and a C++17
compiler. `make test TESTS=name` runs single tests. `make model` runs the
Murphi models (needs `rumur`), `make formal` runs the reorder-buffer proof
with SymbiYosys, and `make synth` / `make pnr` run the OpenROAD flow. These
four are outside CI.

## Measured results

Figures from the throughput tests of `make test` (the lines `perf_*` of
`dv/tb/tests.txt`), cache off, random rows, pooling factor 40, both ports
busy. The data-cycle fraction counts the cycles with `rvalid && rready` on a
row port over the cycles from its first read request to its last beat.

| case (test) | latency (cycles) | port 0 | port 1 | target |
|---|---|---|---|---|
| FP16 dim 128 (`perf_fp16_d128`) | 200 to 264 | 95.3% | 94.5% | at least 85% |
| FP16 dim 128 (`perf_fp16_d128_lat200`) | 200 | 96.0% | 96.1% | at least 85% |
| FP16 dim 128 (`perf_fp16_d128_lat264`) | 264 | 95.3% | 94.8% | at least 85% |
| FP32 dim 64 (`perf_fp32_d64`) | 200 to 264 | 95.8% | 95.2% | none |
| single-beat rows, 64-bit indices and weights (`perf_single_beat`) | 200 to 264 | 71.6% | 71.9% | none |
| single-beat rows (`perf_single_beat_lat200`) | 200 | 75.3% | 75.5% | none |
| single-beat rows (`perf_single_beat_lat264`) | 264 | 72.9% | 73.0% | none |

The traffic target (at least 40% of row reads served by the cache or by
coalescing on a Zipf trace, test `traffic_zipf`) measures 0% because neither
the cache nor the window is built yet. The idle-power target and the 400 MHz
clock have not been measured: no `report_power` run and no `make synth` or
`make pnr` run has been made.

## Known issues

Each item is a feature not built yet, a failing test, a missed or unmeasured
target, or a weakness found by review. Failing tests are listed with their
reasons in `dv/known_failures.txt`, run by `make test` and kept out of its
pass count.

| item | reason |
|---|---|
| Hot-row cache not built | `cache_tails`, `cache_results` and `traffic_zipf` fail. The cache control registers exist and the way mask reaches no unit. |
| Coalescing window not built | `coalesce` fails and `COUNT_COALESCED` stays 0. The reorder buffer's free logic has the place for the youngest-follower rule, and its checker asserts that no row is a follower yet. |
| Traffic target (40% served by cache or coalescing) missed | 0% measured by `traffic_zipf`, because of the two items above. |
| Idle-power target not measured | No OpenSTA `report_power` run has been made. The `idle` test can write the waveform it needs. |
| 400 MHz on ASAP7 not measured | `make synth` and `make pnr` have not been run. Paths to watch: the index-buffer read into the row multiply, the unpack `ready` path into the lane-group clock enables, the job engine's abort decision, and the combinational R, B and W paths through `mk_ctl_axi`. |
| Full-size synthesis does not finish | A trial `make synth` stopped after ABC had run 27 minutes on the flattened design. The full size needs hierarchical synthesis or reduced sizes. `syn/config.mk` sets `-nofsm` (Yosys crashed in FSM extraction) and raises `SYNTH_MEMORY_MAX_BITS` to 10,240 for the read tracker's 9,728-bit burst table, which is a flop table read in the same cycle. |
| Unit clock gating not connected | The power controller computes the unit clock enables (visible in `POWER_STATUS`), but the top does not gate unit clocks yet. Lane groups are gated inside unpack and the reduction datapath. |
| Single-beat rows at 72% to 76% data cycles | The budget estimates about 93% for 256 entries at 264 cycles. There is no target for this case. |
| Per-port `bags_discarded` can overflow | The port sums the address generator's and the reduction datapath's discard counts into a 2-bit field. Four discards of one slot in one cycle would wrap and hang the job. `mk_port_chk` asserts against it, and no test has hit it. |
| Row errors on discarded rows | A row of an already aborted job is discarded without a log entry, as the specification now states. |
| `make coverage` not built, `make formal` outside CI | The reorder-buffer proof runs with `make formal` (unbounded, about 10 minutes). Coverage and the formal target join CI with the cache, when every unit runs at the top level. |
| CI time above the 10-minute aim | The top-level harness takes 8 to 10 minutes to build and Yosys elaboration about 3.5 minutes. One `.ci/run` took 17 minutes 48 seconds on an 8-core machine that was running other builds at the same time. |
| Gated clocks in Verilator | With two chained clock gates in one lane group, Verilator 5.052 misordered a transfer in one build. Each lane group of the reduction datapath uses one gated clock, and testbenches change inputs one time unit after the clock edge. |
| Murphi counterexamples without tests | M1, M3 and M4 of `model/README.rst` (epoch wrap, set-conflict stall, way change against a hit) have no top-level test yet, because they need the cache. |
| Pooled results against float64 | `check_pooling.py` checks the model against float64 within the stated bound. RTL results are compared with the model bit for bit and are not checked against float64 separately. |

