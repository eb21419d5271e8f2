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
    | row scan,   |            |            +-------------+ <---------- | 4 block units |
    | B table,    |            |  SPMM rows, indices          row sums  +---------------+
    | window      |            v                                          ^     |
    | former,     |     +-------------+ windows, A loads   +-----------+  |     | C tags,
    | k-merge     |     | spmm_src    | -----------------> | gemm_feed | -+     | sums
    +-------------+     +-------------+  dense B requests  | A window  |  grp,  v
      |  k-groups, B columns   |                           | buffer    |  jobs +-------------+
      v                        v                           +-----------+       | accum       |
    +-------------+     +-------------+   B blocks            ^                | 8 banks x 2 |
    | bcache      |     | spmm_gather | ----------------------+                +-------------+
    | 256 KB      | ----+-------------+                                         |         |
    +-------------+   B blocks                                        C blocks  v         v
                                                                    +---------+  +-----------+
    +-------------+  metadata, A, B, x, y, old C, CSR and vectors   | out_asm |  | spmm_out  |
    | rd_engine   | <-------------------------------------------    +---------+  +-----------+
    | 4 x AXI4 RD |     +-------------+     +-------------+              |            |
    +-------------+     | convert     |     | vec_unit    |              |            |
                        +-------------+     +-------------+              |            |
    +-------------+            |                   |                     |            |
    | wr_engine   | <----------+-------------------+---------------------+------------+
    | 2 x AXI4 WR |   y beats, C rowptr, colidx, values, dense C, CSR and BCSR4, vectors, records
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
- SPMM (C = alpha A B + beta C with dense B and C, leading dimensions ldb and ldc) in the same four
  types, through the SpGEMM dispatcher, block units and accumulator with one-row windows, a dense B
  block gather and the scaling stage of SPMV, which writes dense C rows with strobed edge beats.
- CONVERT from CSR to BCSR4 (four element rows merged at one block per cycle, writes spread over both
  write ports) and from BCSR4 to CSR (zero elements dropped), with cap, OVERFLOW and row pointer and
  index checks.
- DOT (one chain over the vector, limited by the sum path) and AXPY (one 64-byte beat of x and y per
  cycle) in the vector unit.
- Read engine with 128 IDs per port, each freed when the last beat of its burst lands, reorder slots
  held apart from the IDs until the client takes the data, and in-order return per client. Write
  engine with output-region checks that let no AW leave outside its region, merging of writes that
  continue each other into bursts of up to four beats, and a separate completion-record channel.
- Block multiply array with FP32, FP64, BF16 and INT8 lanes.
- A reset stage in every unit, so all units leave reset on the same edge, and a register at every
  unit's boundary for the command start, the command fields and kill. No combinational path runs
  from one unit through another to a third, and the command processor counts these registers
  before it trusts the units' idle.

Every opcode of the specification is present. See `doc/known_issues.rst` for missed targets and
weaknesses.

## Documents

| document | content |
|---|---|
| doc/interface.rst | ports, registers, descriptors, records, formats, numerics, ordering |
| doc/design_review.rst | faults found in the plan, their fixes and covering tests |
| doc/verification.rst | testbench, reference model, test plan |
| doc/formal.rst | formal proofs, their sizes and depths, and the faults planted to check them |
| doc/known_issues.rst | missing features, failing tests, missed targets |
| doc/cmd_proc.rst, doc/rd_engine.rst, doc/wr_engine.rst, doc/arith.rst, doc/spmv.rst | units of the SPMV path and the shared units |
| doc/spgemm.rst, doc/gemm_scan.rst, doc/gemm_merge.rst, doc/bcache.rst, doc/gemm_feed.rst, doc/accum.rst | the SpGEMM path and its units |
| doc/spmm.rst, doc/convert.rst, doc/vec_unit.rst | the SPMM path, the format converter and the vector unit |
| doc/model.rst | reference model |
| doc/flow.rst | make targets, synthesis, layout plan and results, gate-level checks |
| sw/include/irz_regs.h | register map, descriptor and record layouts for software |

## Running the tests

```
make lint elab test coverage mutants formal
```

`.ci/run` installs what these targets need and runs the same command. `make test` runs the unit
testbenches, the model self-check and a fixed set of top-level cases (dv/tests/ci_tests.txt) that
exercises every command, type, error code, reset case and design review row, and it measures the
three stated targets and fails when one is missed. The rest runs outside CI, before each release:

| target | what it runs |
|---|---|
| `make regress` | the other top-level cases of dv/tests/top_tests.txt and the cases at `IrzTestCfg` |
| `make perf` | the long performance cases (FP64 CONVERT, DOT, AXPY, SPMM on a 4,096-square A, long command streams), each figure beside its requirement or aim |
| `make sta-top` | timing of the whole top across its units (doc/flow.rst) |
| `make synth`, `make pnr`, `make gate`, `make model` | synthesis, layout, gate-level checks and the Murphi models |

## Measured results

Each figure names the make target that measured it. Targets are those of the requirements. The
performance cases run against the memory model of the requirements, with R and B responses 300 to 400
cycles after their request and no stalls.

| figure | result | target | measured by |
|---|---|---|---|
| SPMV FP32, 8,192 square, density 0.5%, useful read beats over 4 x cycles | 82.3% (104,493 cycles) | at least 80% | `make test` (test `spmv_perf_fp32_8192`, which also prints the stall counts of each SpMV unit) |
| SPGEMM FP32, A x A, banded 4,096 square with 32 diagonals, block units busy (PERF_BUSY / 4 PERF_CYCLES) | 74.2% (27,835 cycles) | at least 70% | `make test` (test `spgemm_perf_fp32_banded_4096`) |
| CONVERT CSR to BCSR4, FP32, SPMV matrix (335,544 nonzeros), nonzeros per cycle | 1.020 (328,910 cycles) | at least 1 | `make test` (test `convert_perf_fp32_8192`) |
| CONVERT CSR to BCSR4, FP64, same matrix | 1.003 (334,702 cycles) | reported beside the FP32 figure | `make perf` (test `convert_perf_fp64_8192`) |
| AXPY FP32, 2^20 + 3 elements, elements per cycle | 15.7 (66,674 cycles) | one beat of x and y per cycle (16) | `make perf` (test `axpy_fp32_1048579`) |
| DOT FP32, 2^20 + 3 elements, elements per cycle | 0.333 (3,146,623 cycles) | the sum path (one per 3 cycles) | `make perf` (test `dot_perf_fp32_1048579`) |
| SPMM FP32, 4,096 square from scipy.sparse.random at density 0.5% (80,928 blocks), ncols = ldb = ldc = 128, beta 0, block units busy (PERF_BUSY / 4 PERF_CYCLES) | 23.2% (2,791,508 cycles, 0.928 block products per cycle) | aim of 70%, not a requirement | `make perf` (test `spmm_perf_fp32_4096`) |
| SPMM FP32, same A, ncols = ldb = ldc = 64, block units busy | 20.4% (1,583,253 cycles, 0.818 block products per cycle) | aim of 70% | `make perf` (test `spmm_perf_fp32_4096_ldb64`) |
| SPMM FP32, same A, ncols = ldb = ldc = 16, block units busy | 6.2% (1,307,094 cycles, 0.248 block products per cycle) | aim of 70% | `make perf` (test `spmm_perf_fp32_4096_n16`) |
| top-level simulation speed on `spmv_perf_fp32_8192` | about 1,770 cycles per second with the eight cores at a load average of 8, and 1,570 at 10, so the figure of an idle machine is not known (2,470 on an earlier design, before the gather directory kept its flops per line) | at least 2,000 | `make perf` |
| self-checking tests of `make test`: nineteen unit testbenches (326 tests), the model self-check and case generation, and the CI set of 181 top-level cases (three of them the targets above), against the reference model | 509 passed, 0 failed | all pass | `make test` |
| the other top-level cases: 381 at the default configuration and 27 at `IrzTestCfg` | 408 passed, 0 failed, in 26 minutes with `TEST_JOBS=3` on six cores, beside a layout and a two-core CI run. The longest case, `spmm_ncols8200_fp32_row600`, takes 14 to 16 minutes | all pass | `make regress` |
| mutants (40 rows over seventeen units), each a run of its catching test against one build per testbench that holds every row of it behind a run-time select | 37 killed, 1 proved equivalent by eqy, 2 survivors waived with their reasons | every row killed or justified, at most two waived | `make mutants` |
| line and branch coverage of `rtl/` over `make test` | 99.8% of 6,620 lines, 99.4% of 2,886 branches; 191 of 191 cover points hit | 90%, and the test plan's cover points | `make coverage` after `make test` |
| formal, FIFO, RAM FIFO and skid buffer | unbounded (abc pdr) | | `make formal` (proofs `fifo`, `fifo_ram`, `skid`) |
| formal, command queues 0 and 1 with the sequencer and record stage: records in commit order, none lost or repeated, completion ring slots and flow control | unbounded (k-induction, depth 2), 19 s | | `make formal` (proof `cmd_queue`) |
| formal, output assembler entries: row pointers never decrease, column indices strictly increase in a row and stay below cap | unbounded (k-induction, depth 6), 19 s | | `make formal` (proof `out_asm`) |
| formal, row pointer and column index packers write exactly the entries taken | unbounded (k-induction, depth 2), 41 s and 28 s | | `make formal` (proofs `out_pack_rowptr`, `out_pack_colidx`) |
| formal, accumulator unit at FP32 and FP64 timing: every product applied once in order, no RAM read of a slot with a result in flight | unbounded (k-induction, depth 6), 20 s and 27 s | | `make formal` (proofs `accum_unit_fp32`, `accum_unit_fp64`) |
| formal, accumulator drain never reads a half with a product in flight | unbounded (k-induction, depth 4), 31 s | | `make formal` (proof `accum_drain`) |
| formal, B cache directory: a pinned or filling line is never a victim, pins equal pin-queue entries, a delivery uses its own line | unbounded (k-induction, depth 6), 5 s | | `make formal` (proof `bcache_tags`) |
| formal, read engine: no ID reused while owed, per-client order, beats to the right client | bounded, 13 cycles, 43 s; ID table and reorder slots full (cycle 5), 2-beat client output queue full (11), an ID, a slot and the queue's first entry reused (12); the return bound cannot fail within the depth | | `make formal` (proofs `rd_engine`, `rd_engine_reach`) |
| formal, write engine: AW form, merged AWs of one granule and region with records alone, open burst closed within the merge hold, W count, order and line, kill and idle | bounded, 14 cycles, 129 s (reach run 10 s); AXI burst of two client bursts (5), AW queue full (6), burst closed by the hold and record sent (7), burst slots, 4-beat staging buffer and W queue full and AXI burst of three client bursts (8), AW and W queues wrapped (9), B tag queue full (10), W beat read past the staging wrap (13) | | `make formal` (proofs `wr_engine`, `wr_engine_reach`) |
| formal, write engine: every strobed byte inside its region | bounded, 10 cycles, 55 s; reaches every state above except the W beat read past the staging wrap | | `make formal` (proof `wr_engine_region`) |
| `.ci/run` (lint, elab, test, coverage, mutants, formal) in a fresh clone with an empty HOME, `taskset -c 0,1` and `TEST_JOBS=2` | 49 minutes (lint 2, test 34, coverage 0, mutants 10, formal 3, elab beside them), 789 checks passed and 0 failed, while `make sta-top` and `make gate-synth` ran on the other six cores; measured on the present RTL and tests, before the last document changes | 100 minutes on two cores | `.ci/run` |
| `.ci/run` in a fresh clone with an empty HOME on eight cores (`TEST_JOBS` = 6) | 22 minutes (lint 1, test 13, coverage 0, mutants 6, formal 2, elab beside them), 782 checks passed and 0 failed, while a layout ran on three of the cores; 32 GB of disk free at its start; measured before write merging and not run since | aim of 30 minutes on eight cores | `.ci/run` |
| timing of the whole top at `IrzTestCfg` across its units (each synthesized part timed alone and then as an OpenSTA timing model under the gates of the top, block array as its model, slow corner, 2.78 ns, layout SDC, before placement) | worst path between units +413.4 ps, from the scale stage of the SpMV path (`cblk_ready_o`) to the accumulator (`cblk_ready_i`); worst path overall +383.7 ps, inside the read engine; worst part of the block array +498.8 ps (block unit); 31 minutes with `STA_REUSE=1 STA_JOBS=3 GATE_SYNTH_JOBS=3`, 20 of them part synthesis, 3.2 GB in the largest OpenSTA run; the models ignore input slew, so nets with slow edges read optimistic (doc/known_issues.rst) | no negative slack | `make sta-top` |
| read engine, beats per cycle per port at 300 + 100 cycles latency | 1.00 on each port | 1 | `make test-unit UNIT=rd_engine` (test `rd_rate_default_cfg`) |
| write engine, beats per cycle per port, 4-beat bursts | 1.00 on each port | 1 | `make test-unit UNIT=wr_engine` (test `wr_throughput_burst4`) |
| write engine, beats per cycle per port, back-to-back single-beat bursts merged by the port, B after 300 to 400 cycles | 0.999 to 1.000 | 1 | `make test-unit UNIT=wr_engine` (test `wr_throughput_merge_single_beat`) |
| B cache, FP32 blocks per cycle on hits | 1.000 | 1 | `make test-unit UNIT=bcache` (test `bc_rate_fp32_default_cfg`) |
| accumulator, FP32 products per cycle per unit without hazards, drain blocks per cycle | 0.999, 1.0 | 1, 1 | `make test-unit UNIT=accum` (test `accum_rate_fp32`) |
| accumulator Murphi model | no error, 533,115 states | | `make model` |
| read-engine Murphi model (1 port, 2 clients, 3 IDs, 4 reorder slots apart from the IDs) | no error, 167,149 states | | `make model` |

The full-size design is synthesized unit by unit (`make synth TOP=<module>`), and the cells, area
and worst setup slack of each unit are given in doc/flow.rst (Synthesis, Results).

`make pnr` lays out the units at the layout configuration `IrzLayoutCfg` (`IrzTestCfg` with 8
outstanding write bursts, 4 staging words per SpMV context and a lookahead of 8) from syn/config.mk
and syn/constraint.sdc. A unit of up to about 40,000 cells is laid out whole. A larger unit is laid
out around its largest children, which are laid out first and placed in the unit as macros from
their abstracts, so that the unit's own logic is placed and routed with them. A block can hold
blocks of its own, and each level routes one layer higher, from M6 for a run without blocks to M9 for
the top, whose own run holds its glue alone with the units' links as ports. Smaller RAM sizes are
not used, because a RAM of 4,096 bits or less becomes flops and the unit grows. The plan, with the
cells of each unit and block from synthesis at that configuration, is given in doc/flow.rst (Layout,
Plan).

Every run of the plan is now within the limit. The block array and the SpMV path place blocks that
hold blocks and have no run in the plan yet (doc/known_issues.rst). syn/pnr_table.py reads the
reports of each run:

| run | configuration | cells | area (um2) | setup WC / BC (ps) | hold WC / BC (ps) | unrouted nets | DRC | run time, peak memory | measured by |
|---|---|---|---|---|---|---|---|---|---|
| irz_spmm_src (SPMM window source, whole unit) | `IrzTestCfg`, up to M7 | 26,018 | 4,783.1 | +1,097.9 / +1,670.8 | +21.0 / +7.1 | 0 | 0 | 40 min on 3 cores, 9.3 GB | `make pnr UNIT=spmm_src` |
| irz_wr_engine_port (write port, block of the write engine) | `IrzLayoutCfg` | 23,657 | 4,720.3 | +985.7 / +1,559.5 | +36.0 / +19.5 | 0 | 0 | 41 min on 3 cores, 9.5 GB | `make pnr UNIT=wr_engine_port` |
| irz_cmd_queue (command queue, block of the command processor) | `IrzLayoutCfg` | 3,032 | 341.0 | +924.6 / +1,338.0 | +15.1 / +16.8 | 0 | 0 | 15 min on 2 cores, 1.7 GB | `make pnr UNIT=cmd_queue` |
| irz_spmv_idx_buf (index buffer, block of the SpMV unit) | `IrzLayoutCfg` | 24,630 | 5,644.2 | +1,248.3 / +1,564.4 | +33.1 / +3.1 | 0 | 0 | 44 min on 3 cores, 8.5 GB | `make pnr UNIT=spmv_idx_buf` |
| irz_cmd_check (descriptor check, block of the command processor) | `IrzLayoutCfg` | 41,080 | 4,903.0 | +930.7 / +1,639.2 | +15.4 / +13.0 | 0 | 0 | 98 min on 3 cores, 11.0 GB | `make pnr UNIT=cmd_check` |
| irz_mac_int8 (INT8 lane, block of the block unit) | `IrzLayoutCfg` | 1,686 | 204.7 | +1,410.1 / +1,851.1 | +25.0 / +21.0 | 0 | 0 | 5 min on 3 cores, 1.6 GB | `make pnr UNIT=mac_int8` |
| irz_vec_int8_lane (INT8 lane, block of the vector unit) | `IrzLayoutCfg` | 3,445 | 403.0 | +1,282.8 / +1,780.0 | +71.7 / +44.5 | 0 | 0 | 5 min on 3 cores, 2.1 GB | `make pnr UNIT=vec_int8_lane` |
| irz_block_stage_delay (operand delay step, block of the block unit) | `IrzLayoutCfg` | 10,099 | 1,520.1 | +1,563.7 / +1,903.3 | +13.4 / +15.9 | 0 | 0 | 14 min on 3 cores, 3.8 GB | `make pnr UNIT=block_stage_delay` |
| irz_out_value_queue (value queue, block of the output assembler) | `IrzLayoutCfg` | 21,633 | 3,275.0 | +1,226.1 / +1,705.5 | +13.2 / +14.3 | 0 | 0 | 34 min on 3 cores, 7.3 GB | `make pnr UNIT=out_value_queue` |
| irz_spgemm_top, its glue alone with the units' links as ports | `IrzLayoutCfg` | 8,868 | 704.7 | +1,194.1 / +1,525.6 | +7.5 / +10.9 | 0 | 0 | 35 min on 3 cores, 7.1 GB | `make pnr UNIT=glue` |

Run time is the sum of the flow's steps and peak memory the largest of any step, both from the
flow's logs. Each run writes a digest of its inputs, and syn/pnr_table.py shows whether it still
matches the tree (doc/flow.rst, Layout), so results taken at several commits stand for the present
RTL only where it does. The command queue and the SpMV index buffer were laid out at an earlier
commit, before digests were written. Since then only the package and the scaling stage files in the
SpMV path's file list have changed, and synthesis of the two gives the same netlists as at that
commit, but their runs carry no digest.

The write port, with write merging, met every check with macro halos of 6 um. With the 4 um halos of
its earlier layout, two register file macros 8 um apart left rows without a power strap and the
flow's power grid check failed (doc/flow.rst, Layout results). irz_spmm_src was laid out whole
before `IrzLayoutCfg` was defined, and the two configurations differ in no parameter that it reads.
It routes up to M7 and must run again up to M6 to serve as a block of the top. The top's glue met
every check on its own, with the units cut out. The first run of the write engine around its two
ports left 36.6% of its routing tiles overflowed after global placement and still had about 20,000
overflowed tiles after 30 rounds of global routing, when it was stopped. The flow for parents was
changed after it (doc/flow.rst, Levels of blocks). The second attempt routed globally with no
overflow and +644.7 ps of setup slack at WC, and its detailed routing was ended by the machine's
memory limit at 12.3 GB, a fifth of the way through the first pass, while the command check was
routed beside it. The next attempt routes on two threads. The command check met every check at its
second attempt, after the first had been ended by the memory limit in detailed routing. The first
attempt of the command processor routed globally with no overflow and +416.9 ps of setup slack at
WC. Its detailed routing on two threads held 19.7 GB a tenth of the way through the first pass, and
it was stopped there, because it could not finish in the memory that is left beside the other jobs
of this machine. Its core (282 by 433 um) is sized for 17 blocks and their halos, and the routing
memory of a parent follows that size, so the parents need a smaller core before they can be routed
here. The output assembler's first run was stopped in global routing with it. No parent has been
laid out to the end. Earlier layouts of 17 submodule pieces at `IrzTestCfg`, which do not
lay out their parents' logic, are listed in doc/flow.rst.

`make gate` synthesizes the top at `IrzTestCfg` in parts (5,200,062 cells, 19 minutes with
`GATE_SYNTH_JOBS=3`, 2.7 GB in the largest Yosys run), with the block array kept as RTL because its
four block units map to about 5.4 million cells, and runs two checks on the netlist with every
standard cell replaced by its liberty function (dv/gate/cells.py). The reset check runs in Icarus on
the cone of the control outputs, the 3,061,975 cells and the macros and black boxes that can reach
them (dv/gate/cone.py), because Icarus cannot hold the whole netlist. Started from x with every
input at zero, every control output (ARVALID, RREADY, AWVALID, WVALID, BREADY, PREADY, PSLVERR,
`irq_o`) is known at the end of reset and in each of the 32 cycles after it (`make gate-reset`, 385
s, 11.5 GB in Icarus). The top-level test runs in Verilator (`make gate-test`) with each synthesized
part built as a library of its own, because no Verilator run can hold the whole netlist on this
machine. The test `spmv_hand_fp32_4x4` passed on the gates (`make gate-test`, 18 part libraries
built two at a time in 2,640 s, 8.1 GB in the largest, then 258 s to build and run the test).
