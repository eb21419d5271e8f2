# Irurtzun-SpGEMM

Irurtzun-SpGEMM is a sparse linear-algebra engine for matrices in 4x4 block-compressed rows (BCSR4).
Software posts 128-byte descriptors into 16 command rings over APB, and the engine runs them against
memory through four 512-bit AXI4 read ports and two AXI4 write ports, writing one completion record
per descriptor. Results are defined bit for bit (one fused multiply-add chain per output element, in
ascending k, round-to-nearest-even), so they never depend on memory timing.

```
          APB                                                              irq_o
           |                                                                  ^
    +-------------+   command, kill, idle, errors, counts, records            |
    |  cmd_proc   |-------------------------------------------------------------+
    +-------------+
           |
    +-------------+  SpMV rows, indices     +-------------+  products   +---------------+
    | meta_fetch  | ----------------------> | spmv_path   | ----------> | block_array   |
    | row scan,   |                         +-------------+ <---------- | 4 block units |
    | B table,    |  A loads, k-group members                row sums   +---------------+
    | window      | ------------------------------> +-------------+ grp, jobs ^     |
    | former,     |  k-groups, B columns            | gemm_feed   | ----------+     | C tags,
    | k-merge     | ------> +-------------+ B blocks| A window    |                 | sums
    +-------------+         | bcache      | ------> | buffer      |     +-------------+
           |                | 256 KB      |         +-------------+     | accum       |
           |                +-------------+                            | 8 banks x 2 |
    +-------------+  metadata, A, B, x, y_old                          +-------------+
    | rd_engine   | <---------------------------                              | C blocks
    | 4 x AXI4 RD |                                                    +-------------+
    +-------------+                                                    | out_asm     |
                                                                       +-------------+
    +-------------+  y beats, C rowptr, colidx, values, records              |
    | wr_engine   | <------------------------------------------------------+
    | 2 x AXI4 WR |
    +-------------+
```

## Features in this build

- APB register file with 16 descriptor rings of 8 slots, weighted round robin, per-queue abort, halt
  and resume, completion rings with a software read index, interrupts, a first-error register and
  cycle and block-unit busy counters.
- SPMV (y = alpha A x + beta y) for FP64, FP32, BF16 (accumulating in FP32) and INT8 (accumulating in
  INT32 with wrap), at any dimension from 1 to 2^31.
- SPGEMM (C = A B in BCSR4, with cap, OVERFLOW and the required count) and SYMBOLIC (the block count
  of each C block row) in the same four types, through windows of up to 32 A block rows, a k-indexed
  B row table, a 256 KB B block-row cache with next-use replacement, an accumulator of 4,096 FP32
  blocks with hazard tracking and forwarding, and column panels for wide C rows.
- Read engine with 128 IDs per port, reorder buffers and in-order return per client. Write engine with
  output-region checks and a separate completion-record channel.
- Block multiply array with FP32, FP64, BF16 and INT8 lanes.

SPMM, CONVERT, DOT and AXPY are not in this build. They complete with status BAD_DESCRIPTOR. See
`doc/known_issues.rst`.

## Documents

| document | content |
|---|---|
| doc/interface.rst | ports, registers, descriptors, records, formats, numerics, ordering |
| doc/design_review.rst | faults found in the plan, their fixes and covering tests |
| doc/verification.rst | testbench, reference model, test plan |
| doc/known_issues.rst | missing features, failing tests, missed targets |
| doc/cmd_proc.rst, doc/rd_engine.rst, doc/wr_engine.rst, doc/arith.rst, doc/spmv.rst | units of the SPMV path and the shared units |
| doc/spgemm.rst, doc/gemm_scan.rst, doc/gemm_merge.rst, doc/bcache.rst, doc/gemm_feed.rst, doc/accum.rst | the SpGEMM path and its units |
| doc/model.rst | reference model |
| doc/flow.rst | make targets, synthesis |
| sw/include/irz_regs.h | register map, descriptor and record layouts for software |

## Running the tests

```
make lint elab test mutants
```

`.ci/run` installs what these targets need and runs the same command.

`make perf` runs the performance cases outside CI and prints each figure beside its requirement.

## Measured results

Each figure names the make target that measured it. Targets are those of the requirements.

| figure | result | target | measured by |
|---|---|---|---|
| SPMV FP32, 8,192 square, density 0.5%, useful read beats over 4 x cycles | 72.1% (119,263 cycles), missed | at least 80% | `make perf` (test `spmv_perf_fp32_8192`) |
| SPGEMM FP32, A x A, banded 4,096 square with 32 diagonals, block units busy (PERF_BUSY / 4 PERF_CYCLES) | 74.7% (27,672 cycles) | at least 70% | `make perf` (test `spgemm_perf_fp32_banded_4096`) |
| CONVERT CSR to BCSR4, nonzeros per cycle | not measured, CONVERT not built | at least 1 | |
| top-level simulation speed on `spmv_perf_fp32_8192` | about 2,470 cycles per second (280 before the FMA lanes were evaluated by stage) | at least 2,000 | `make perf` |
| self-checking tests: thirteen unit testbenches, the model self-check and 195 top-level cases against the reference model | 391 passed, 0 failed | all pass | `make test` |
| mutants (30 rows over eleven units) | 28 killed, 2 survivors waived with their reasons | every row killed or justified | `make mutants` |
| `.ci/run` (lint, elab, test, mutants) on eight cores | 36 minutes, every target passing once mutant m014 was pointed at the case that catches it | aim of 30 minutes | `.ci/run` |
| read engine, beats per cycle per port at 300 + 100 cycles latency | 1.00 on each port | 1 | `make test-unit UNIT=rd_engine` (test `rd_rate_default_cfg`) |
| write engine, beats per cycle per port, 4-beat bursts | 1.00 on each port | 1 | `make test-unit UNIT=wr_engine` (test `wr_throughput_burst4`) |
| B cache, FP32 blocks per cycle on hits | 1.000 | 1 | `make test-unit UNIT=bcache` (test `bc_rate_fp32_default_cfg`) |
| accumulator, FP32 products per cycle per unit without hazards, drain blocks per cycle | 0.999, 1.0 | 1, 1 | `make test-unit UNIT=accum` |
| accumulator Murphi model | no error, 533,115 states | | `make model` |
| read-engine Murphi model (2 ports, 2 clients, 2 IDs) | no error, 1,241,545 states | | `make model` |

Synthesis without placement, ASAP7 slow corner (WC), 2.78 ns, macros included in cells and area:

| module | cells | area (um2) | worst setup slack (ps) | measured by |
|---|---|---|---|---|
| irz_cmd_proc | 86,233 | 16,135 | +1,384.0 | `make synth TOP=irz_cmd_proc` |
| irz_wr_engine | 54,097 | 9,767 | +956.3 | `make synth TOP=irz_wr_engine` |
| irz_rd_engine | 730,914 | 122,759 | not measured | `make synth TOP=irz_rd_engine` |
| irz_accum | 163,805 | 90,638 | +757.4 | `make synth TOP=irz_accum` |
| irz_out_asm | 44,419 | 6,705 | +1,383.7 | `make synth TOP=irz_out_asm` |
| irz_gemm_feed | 109,655 | 38,091 | +1,222.2 | `make synth TOP=irz_gemm_feed` |
| irz_block_unit, lanes as timing models | about 1,351,345 with its lanes | 164,492 with its lanes | +407.5 | `make synth TOP=irz_block_array` |
| irz_fma_fp32, irz_fma_fp64, irz_mac_int8 | 10,096, 34,889, 1,205 | 1,185, 4,224, 161 | +1,382.6, +1,230.0, +1,911.0 | `make synth TOP=irz_block_array` |

The units above with four block units sum to about 6,594,500 cells and 942,000 um2. The metadata
fetcher and the B cache stop at the flow's memory check, because some of their RAM shapes map to no
macro. The SpMV path and the block array level have not been synthesized. `make pnr` has not been
run.
