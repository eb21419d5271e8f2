# Irurtzun-SpGEMM

Irurtzun-SpGEMM is a sparse linear-algebra engine for matrices in 4x4 block-compressed rows (BCSR4).
Software posts 128-byte descriptors into 16 command rings over APB, and the engine runs them against
memory through four 512-bit AXI4 read ports and two AXI4 write ports, writing one completion record
per descriptor. Results are defined bit for bit (one fused multiply-add chain per output element, in
ascending k, round-to-nearest-even), so they never depend on memory timing.

```
            APB                                                         irq_o
             |                                                            ^
      +-------------+  command, kill, idle, errors, records              |
      |  cmd_proc   |----------------------------------------------------+
      +-------------+
             |  rows, column indices                +-------------+
      +-------------+  ------------------------->   | spmv_path   |  products   +---------------+
      | meta_fetch  |                               | contexts,   | ----------> | block_array   |
      +-------------+                               | gather      | <---------- | 4 block units |
             |                                      | cache,      |  row sums   +---------------+
             |          rowptr, colidx, A, x, y_old | scaling     |
      +-------------+ <---------------------------- +-------------+
      | rd_engine   |                                      | y beats, records
      | 4 x AXI4 RD |                               +-------------+
      +-------------+                               | wr_engine   |
                                                    | 2 x AXI4 WR |
                                                    +-------------+
```

## Features in this build

- APB register file with 16 descriptor rings of 8 slots, weighted round robin, per-queue abort, halt
  and resume, completion rings with a software read index, interrupts and a first-error register.
- SPMV (y = alpha A x + beta y) for FP64, FP32, BF16 (accumulating in FP32) and INT8 (accumulating in
  INT32 with wrap), at any dimension from 1 to 2^31.
- Read engine with 128 IDs per port, reorder buffers and in-order return per client. Write engine with
  output-region checks and a separate completion-record channel.
- Block multiply array with FP32, FP64, BF16 and INT8 lanes.

The other commands of the specification (SPMM, SPGEMM, SYMBOLIC, CONVERT, DOT, AXPY) are not in this
build. They complete with status BAD_DESCRIPTOR. See `doc/known_issues.rst`.

## Documents

| document | content |
|---|---|
| doc/interface.rst | ports, registers, descriptors, records, formats, numerics, ordering |
| doc/design_review.rst | faults found in the plan, their fixes and covering tests |
| doc/verification.rst | testbench, reference model, test plan |
| doc/known_issues.rst | missing features, failing tests, missed targets |
| doc/flow.rst | make targets |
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
| SPMV FP32, 8,192 square, density 0.5%, useful read beats over 4 x cycles | 72.1% (119,263 cycles), missed | at least 80% | `make test` (test `spmv_perf_fp32_8192`) |
| SPGEMM FP32 banded 4,096 square, block units busy | not measured, SPGEMM not built | at least 70% | |
| CONVERT CSR to BCSR4, nonzeros per cycle | not measured, CONVERT not built | at least 1 | |
| self-checking tests: seven unit testbenches, 84 top-level cases against the reference model, model self-check | 182 passed, 0 failed, 1 known failing (the performance case) | all pass | `make test` |
| mutants drawn so far (18 rows over six units) | 17 killed, 1 survivor waived with its reason | every row killed or justified | `make mutants` |
| read engine, beats per cycle per port at 300 + 100 cycles latency | 1.00 on each port | 1 | `make test-unit UNIT=rd_engine` (test `rd_rate_default_cfg`) |
| write engine, beats per cycle per port, 4-beat bursts | 1.00 on each port | 1 | `make test-unit UNIT=wr_engine` (test `wr_throughput_burst4`) |
| `irz_fma_fp32` worst setup slack, ASAP7 slow corner, 2.78 ns, after synthesis | +954.7 ps | >= 0 | `make synth TOP=irz_fma_fp32` |
| `irz_fma_fp64` worst setup slack, same conditions | +839.5 ps | >= 0 | `make synth TOP=irz_fma_fp64` |
| `irz_cmd_proc` worst setup slack, same conditions | +601 ps | >= 0 | `make synth TOP=irz_cmd_proc` |
| read-engine Murphi model (2 ports, 2 clients, 2 IDs) | no error, 1,241,545 states | | `make model` |

Slack figures are from synthesis without placement or wires. `make pnr` has not been run, and
`irz_block_unit` and the full design have not been synthesized.
