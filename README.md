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
`mutants`. It needs Verilator 5, slang, Yosys with `read_slang`, Python 3 with
softfloatpy, ml-dtypes and NumPy (installed by `.ci/run`), and a C++17
compiler. `make test TESTS=name` runs single tests. `make model` runs the
Murphi models (needs `rumur`) and `make synth` / `make pnr` run the OpenROAD
flow. These three are outside CI.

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

KNOWN_ISSUES
