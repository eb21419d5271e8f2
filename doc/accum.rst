Accumulator
===========

The accumulator (``irz_accum``) holds the C blocks of SPGEMM, SYMBOLIC and SPMM windows while the block
units add products into them, and drains each finished window to the output assembler (SPGEMM and
SYMBOLIC) or to the SPMM output unit. It stores 4,096
FP32 blocks (``Cfg.AccumBlocks``, 256 KB) in two halves, so one window drains while the next computes.
Each half has eight banks keyed by column block, and block unit u owns banks u and u + 4, so every
unit gets one read-modify-write per cycle. A hazard tracker per unit holds back a product whose C block
is still in the unit and hands it the result through a bypass instead of the stale RAM word.

The accumulator is built from four modules:

* ``irz_accum`` holds the window control of both halves, the written-slot flags, the RAM array and the
  drain order.
* ``irz_accum_unit`` (one per block unit) holds the hazard tracker, the address stages, the bypass,
  the sum register, the result write and the drain's read data select over the unit's own banks. Its
  unit number is an input port tied by ``irz_accum``, so the four instances are one module.
* ``irz_accum_drain`` scans the written slots of a half (every panel column for SPMM), reads them,
  drops zero blocks and queues the records.
* ``irz_accum_check`` is a simulation-only reference of every slot, used by the assertions.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - clock and asynchronous active-low reset
   * - ``cmd_start_i``, ``cmd_i``
     - in
     - command start, type, opcode, m and n
   * - ``kill_i``
     - in
     - level, held until ``idle_o`` is high
   * - ``idle_o``
     - out
     - no product in a unit, no window open, no drain running and no record queued
   * - ``wctl_valid_i``, ``wctl_ready_o``, ``wctl_i``
     - in, out, in
     - window start (finish clear) and window finish with its product count
   * - ``acc_req_valid_i``, ``acc_req_ready_o``, ``acc_req_tag_i``
     - in, out, in
     - product handshake per unit, the tag names half, window row and panel column
   * - ``acc_sum_o``
     - out
     - C block of each unit, SumDelay cycles after its handshake
   * - ``acc_res_valid_i``, ``acc_res_i``
     - in
     - result block and tag per unit, no backpressure
   * - ``cblk_valid_o``, ``cblk_ready_i``, ``cblk_o``
     - out, in, out
     - drained C blocks and row ends

``rst_ni`` passes through the unit's own reset stage (``irz_rst_stage``, ``UnitResetStages`` flops),
so the accumulator leaves reset on the same edge as every other unit. ``cmd_start_i``, ``cmd_i`` and
``kill_i`` pass through a boundary register (``irz_cmd_reg``), and everything inside acts on its
outputs, one cycle after the command processor raises them. The type and opcode flags, the last row
and column block (mb - 1 and nb - 1) and the edge masks of m and n are loaded from the register at
the registered start. The only paths from an input to an output in the same cycle stay within one
link: ``acc_req_tag_i`` to ``acc_req_ready_o`` (half and hazard compare) and ``wctl_i`` to
``wctl_ready_o`` (finish flag and half).

Storage
-------

A half holds H = ``Cfg.AccumBlocks`` / 2 slots of 4-byte blocks (2,048) or H / 2 slots of FP64 blocks
(1,024). Each bank of each half is a pair of ``irz_ram_1r1w`` of 128 words of 512 bits (low and high),
so the array has 32 RAMs. At 128 x 512 bits each RAM maps to eight ``fakeregfile_128x64`` macros. The
two halves are separate macros, so the drain of one half has read ports of its own while the other
half computes.

A 4-byte block takes one 512-bit word in one RAM of the pair. An FP64 block takes the same word in
both RAMs of the pair (elements 0 to 7 low, 8 to 15 high), so an FP64 read-modify-write also takes one
read and one write per cycle.

.. list-table::
   :header-rows: 1

   * - Field
     - 4-byte blocks
     - FP64 blocks
   * - slot
     - (row << plog) | col, plog = log2(H) - wlog
     - (row << plog) | col, plog = log2(H) - 1 - wlog
   * - bank
     - slot[2:0], equal to (col_base + col) mod 8
     - slot[2:0]
   * - owning unit
     - slot[1:0]
     - slot[1:0]
   * - RAM of the pair
     - slot[3]
     - both
   * - word
     - slot[10:4]
     - slot[9:3]

Because col_base is a multiple of 8 and P = H >> wlog is at least 8, the bank depends only on the
column. The layout and the timing are chosen by ``cmd_i.desc.dtype`` alone: FP64 uses the FP64
layout and timing, every other type the 4-byte ones. The command processor broadcasts SYMBOLIC with
the FP32 type whatever its descriptor holds, so SYMBOLIC always runs in the 4-byte layout with the
same H as the row scan and the k-merge.

Read-modify-write
-----------------

The handshake of a product closes in cycle t when ``acc_req_ready_o`` is high. Ready is low when the
window of the tag's half is not open, while that half drains, during kill, and when the hazard
tracker finds the same tag accepted too recently. The tracker is a shift register of the tags
accepted in the last 22 cycles. A slot belongs to exactly one unit, so each unit compares only
against its own tracker.

The RAM read is issued one cycle before the sum register loads, and the sum register drives
``acc_sum_o``. The sum register takes, in this order of priority, the result arriving on
``acc_res_i`` in that cycle (live bypass), the result register of the cycle before (registered
bypass), the RAM word, or zero when the slot is not yet written in the window. A bypassed product does
not read the RAM. Results are written into the RAM in the cycle they arrive, and the result register
keeps each result for one more cycle because a read issued in the write cycle returns the old word.

.. list-table::
   :header-rows: 1

   * - Cycle or distance
     - FP32, BF16, INT8
     - FP64
   * - handshake
     - t
     - t
   * - RAM read issued
     - t
     - t + 1
   * - sum register loads
     - end of t + 1
     - end of t + 2
   * - ``acc_sum_o`` valid
     - t + 2
     - t + 3
   * - result on ``acc_res_i`` and RAM write
     - t + 14
     - t + 22
   * - same slot accepted d cycles ago, product held
     - d up to 12
     - d up to 19
   * - live bypass
     - d = 13
     - d = 20
   * - registered bypass
     - d = 14
     - d = 21
   * - RAM word used
     - d from 15
     - d from 22

The shortest distance between two updates of one slot is therefore 13 cycles in FP32, BF16 and INT8
and 20 cycles in FP64. Products on different slots are taken every cycle (every fourth cycle in FP64,
which is the block unit's own rate). Updates of one slot are applied in the order of their
handshakes, which is ascending k because they all come from one issue stage.

Written flags
-------------

Each half has one written flag per slot in flops. A product reads its slot's flag in the cycle its sum
register loads and sets it at the end of that cycle, so the first product of a slot in a window
starts from +0 (0 for INT8) whatever the RAM holds. The flags of a half are cleared in one cycle when
its drain ends, and all flags are cleared at the registered start and kill. No RAM is ever swept.

Windows
-------

A window start (``wctl_i.finish`` clear) is accepted when its half is not open, which is after the
previous window of that half has drained. ``wctl_ready_o`` is low in the cycle of the registered
start or kill, because the halves are cleared in that cycle and a window taken then would be lost. A
finish is accepted at once and records the product count.
Results are counted per half by the half bit of their tag, and the half drains once the count equals
the product count of the finish. A window with no products drains as soon as its finish arrives.
Drains run one at a time in window order. Windows must alternate halves starting with half 0 at every
command, which an assertion checks.

A product of a window must not be offered before the start of that window has been accepted. The tag
names only the half, so a product of the next window on the same half could otherwise be taken into
the previous window while that window waits for its last results or for its drain. The model check
below found this case.

Drain
-----

The drain visits the written slots of the half in ascending slot order, which is row order and, within
a row, ascending column. The flags are grouped in words of 64 slots, and a registered summary bit per
word marks the words with a written slot. One stage finds the next word with a written slot and loads
it into a buffer. The next stage takes the lowest written slot of the current word each cycle and
moves to the buffered word in the same cycle as it takes the last slot of the current one, so the
drain reads one block per cycle whatever the spacing of the written slots.

Each block is read from the RAM, and in the following cycles its in-range elements are checked for
zero. An element is in range when 4 row + i < m and 4 col + c < n. A block is dropped when every
in-range element is zero (+0 or -0 for FP64, FP32 and BF16, 0 for INT8). SYMBOLIC drops nothing and
sends a sum of zero. When the window has ``last_panel`` set, a row end record follows the blocks of each
row, including rows without blocks. Records pass through a 3-entry FIFO, and a block is read only when
the FIFO has room for it and for every record already in the stages, so the output can stall at any
time.

.. list-table::
   :header-rows: 1

   * - cblk field
     - Block record
     - Row end record
   * - row
     - row0 + window row
     - row0 + window row
   * - col
     - col_base + panel column
     - 0
   * - sum
     - C block (4-byte types in the low 512 bits), zero for SYMBOLIC
     - 0
   * - block, row_end
     - 1, 0
     - 0, 1

When the scan has issued the read of the last slot and the last row end, the flags of the half are
cleared and the half is free for its next window. The records still in the stages no longer need the
RAM.

SPMM drain
~~~~~~~~~~

SPMM writes a dense C, so its drain sends every column block of the panel that lies inside C, written or
not. For each window row it walks the panel columns 0 to L in ascending order, where L is
min(P, nb - col_base) - 1, and emits one block record per cycle. A written slot is read from the RAM as
above. A slot not written in the window is not read, and its record carries a sum of +0 (0 for INT8).
No block is dropped. The row end record follows the row's blocks when the window has ``last_panel`` set,
exactly as for SPGEMM. L is computed in the start cycle from the window itself, because ``plog`` of the
half being started is not yet selected in that cycle. The scan finishes in the cycle of its last
record, so consecutive SPMM passes of one-row windows lose one cycle between them.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Slots drained
     - Zero blocks
     - Sum of a record
   * - SPGEMM
     - written
     - dropped
     - C block
   * - SYMBOLIC
     - written
     - kept
     - 0
   * - SPMM
     - every panel column below nb
     - kept
     - C block, or +0 for a slot not written

Kill
----

The registered start and kill close both halves, clear every written flag, stop the drain and empty
the record FIFO. Ready stays low from the cycle after ``kill_i`` rises until the cycle after it falls,
and during reset and the reset stage. Products already in the block units still return their results
up to 22 cycles later. They pass through the trackers and are not written.
``idle_o`` rises once every tracker is empty.

Assertions
----------

Assertions sit at the end of each module. ``irz_accum_check`` keeps, for every slot, a flag for a
result owed and a 32-bit fold of the last result, and checks the following.

.. list-table::
   :header-rows: 1

   * - Property
     - Where
   * - the sum presented for a product is the last result of its slot (+0 when none), so every
       earlier update is applied once and in handshake order
     - ``irz_accum_check``
   * - no product takes its sum while another result of the same slot is owed
     - ``irz_accum_check``
   * - every result belongs to an owed product, at exactly its latency and with its tag
     - ``irz_accum_check``, ``irz_accum_unit``
   * - no unit reads the RAM for a slot whose result is owed
     - ``irz_accum_check``
   * - a live bypass always finds its result on ``acc_res_i``
     - ``irz_accum_unit``
   * - the drain and a unit never read the same RAM in one cycle
     - ``irz_accum``
   * - wctl and cblk hold while stalled, windows alternate halves, no product of a closed or
       draining half is offered, results never exceed the product count
     - ``irz_accum``, ``irz_accum_drain``
   * - the record FIFO never refuses a record, rows drain in order
     - ``irz_accum_drain``
   * - an SPMM pass starts inside C, and the dense scan emits one record per cycle at most
     - ``irz_accum_drain``

Model check
-----------

``dv/model_check/accum.m`` is a cycle-by-cycle Murphi model of one unit's pipeline with the tracker,
both bypasses, the written flags, one 1R1W RAM per bank with its read data register, the window
control of both halves and the drain with its read stage and a 2-entry output queue. It is run at the
smallest size where updates collide: one unit, two slots per half (one per bank), two halves, a
shortened unit with SumDelay 2 and result latency 4 (live bypass at distance 3, registered bypass at
4), up to three products per window with values 0 or 1. Every choice of the dispatcher, the output
ready and kill is explored each cycle. The output never stalls two cycles in a row.

It checks that the sum taken by the unit is the last result of its slot with no older result owed,
that no RAM read hits a slot with a result owed, that a live bypass has its result, that every drained
block equals the sum of its window's products and is drained once, that every updated slot is drained
before its half closes, that the drain and the unit never share a RAM read port, and that work never
stands still for 6 cycles. Covers confirm that both bypasses, a drain beside a computing half, a kill
with a result in flight and a dropped zero block are reached. ``make model`` explored 533,115 states
in 35 seconds on 2 threads with no error.

The model leaves out the other units (each unit has its own banks and tracker), the 64-slot word
search of the drain (one scan step finds the next written slot), the row end records, the counter
delays of the window control, FP64 timing, and element values beyond a small sum. Mutations of the
model that stall one distance too few or drop the registered bypass are caught.

Its first counterexample was a product of the next window on half 0, issued before its window start
was accepted, taken into the previous window of half 0 while that window waited for its drain. The
rule above (products only after their window start) closes it, and ``accum_reuse_half_int8`` runs
windows that reuse a half while its results are still in flight.

Timing
------

``make synth TOP=irz_accum`` synthesizes the accumulator alone at ``IrzDefaultCfg``. Its cells, area
and worst setup slack, and the path that sets that slack, are given in the build and check flow
document (Synthesis, Results).

Verification
------------

The unit testbench in ``dv/unit/accum`` (top ``accum_tb``) drives the accumulator with a behavioral
block array and block unit per unit. The model takes each handshake, samples ``acc_sum_o`` exactly
SumDelay cycles later and returns sum + product on ``acc_res_i`` exactly at the result latency, with
the FP64 products spaced four cycles apart. Element addition is two's-complement on the raw element
bits, so expected values are exact in every type. The testbench keeps its own running value of every
slot in handshake order, checks each presented sum against it, builds the expected drain of every
window (order, drops, row ends) from the product stream, and compares every record. Tests run at
``IrzDefaultCfg`` unless noted.

.. list-table::
   :header-rows: 1

   * - Test
     - Purpose
   * - ``accum_distance_int8``, ``accum_distance_fp64``
     - updates of one slot on every unit at every distance from 1 to latency + 2, checking the
       distance actually taken (13 and 20 at the shortest)
   * - ``accum_random_int8``, ``_fp32``, ``_fp64``, ``_bf16``
     - random products on up to 16 slots per window, random gaps and output stalls
   * - ``accum_overlap_fp32``
     - back-to-back windows, counting cycles where a record leaves while a product is taken
   * - ``accum_reuse_half_int8``
     - empty windows between full ones, so a half is reused while results are in flight
   * - ``accum_zero_fp32``, ``_int8``, ``_fp64``
     - blocks cancelled to zero, -0 blocks, padding-only values with m and n not multiples of 4, one
       in-range element, zero products
   * - ``accum_symbolic``
     - SYMBOLIC keeps zero blocks and sends zero sums
   * - ``accum_kill_int8``, ``accum_kill_fp64``, ``accum_kill_test_cfg``
     - kill inside windows with results still arriving, then a new command
   * - ``accum_wmap_fp32``, ``accum_wmap_fp64``, ``accum_wmap_test_cfg``
     - every window size from 1 to ``Cfg.MaxWindowRows`` rows with the first and last four columns of
       each row
   * - ``accum_rate_fp32``, ``accum_rate_fp64``
     - every slot of a half twice at full rate and its drain, then a drain of one slot in every 64.
       The FP32 product rate and every drain rate must reach 0.95 per cycle
   * - ``accum_random_test_cfg``
     - random windows at ``IrzTestCfg``
   * - ``accum_reset_int8``, ``accum_reset_fp64``
     - reset in mid-traffic, every valid and ready output low during reset and the reset stage, and a
       command in the first cycle after the stage releases
   * - ``accum_spmm_fp32``, ``_fp64``, ``_int8``
     - SPMM rows of one to three panel passes (one pass with n = 21 for INT8), windows without
       products, and some windows of 2 to 4 rows, with output stalls
   * - ``accum_spmm_test_cfg``
     - SPMM at ``IrzTestCfg`` (BF16), where every row takes three passes
   * - ``accum_spmm_rate_fp32``
     - one SPMM pass of 2,048 columns with a written slot in every seventh column, which must drain at
       0.95 records per cycle or more
   * - ``accum_spmm_kill_fp32``
     - kill inside SPMM passes, then a new SPMM command

Measured results
----------------

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
   * - products per cycle per unit, FP32, no hazard
     - 1,024 in 1,025 cycles (0.999)
   * - products per cycle per unit, FP64, no hazard
     - 512 in 2,046 cycles (0.250)
   * - drain, FP32, 2,048 blocks and one row end
     - 2,049 records in 2,049 cycles (1.000)
   * - drain, FP64, 1,024 blocks and one row end
     - 1,025 records in 1,025 cycles (1.000)
   * - drain, one written slot in every 64 (FP32 and FP64)
     - 33 records in 33 cycles and 17 in 17 cycles (1.000)
   * - shortest update distance on one slot
     - 13 cycles (FP32, INT8), 20 cycles (FP64)
   * - SPMM drain, FP32, 2,048 columns and one row end
     - 2,049 records in 2,049 cycles (1.000)

The testbench uses a behavioral block unit rather than ``irz_block_array``, so the two are first run
together in the top-level tests.
