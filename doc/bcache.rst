B block-row cache
=================

The B block-row cache (``irz_bcache``) holds lines of B's values array for SPGEMM. It takes the
k-groups of the metadata fetcher up to ``Cfg.Lookahead`` (64) ahead of their use, checks and pins the
lines that each k-group needs, fills the missing ones through the four read channels RdBcache0 to
RdBcache3, and delivers the B blocks of every k-group in order with the block columns of the bcol
stream. The cache holds ``Cfg.BcacheLines`` (1,024) lines of 256 bytes in ``Cfg.BcacheWays`` (8)
ways, 256 KB in all. A line is one aligned 256-byte granule of the address space and is filled by one
burst of up to 4 beats. A line can hold blocks of several B rows, and a long B row spans many lines.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``irz_bcache``
     - reset stage, command boundary register, command fields, k-group input stages, bcol stage,
       lookahead queue and keys, line walk, queues to delivery
   * - ``irz_bcache_tags``
     - directory (valid, filled, tag, key, pin count, recency), tag check, next-use victim choice
   * - ``irz_bcache_fill``
     - per channel a request queue, an order queue of outstanding fills and the beat counter
   * - ``irz_bcache_data``
     - read and write arbitration of the eight single-port data banks
   * - ``irz_bcache_data_slice``
     - one 256-bit slice of every bank (``irz_ram_sp``) with its write and read multiplexers
   * - ``irz_bcache_deliver``
     - unit walk over the pinned lines, bank read, block extraction and the output queue
   * - ``irz_bcache_pkg``
     - widths and the records passed between these modules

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
     - command start pulse, and the command (opcode, dtype, ``b_values``, ``b_nnz``)
   * - ``kill_i``
     - in
     - level, held until ``idle_o`` is high
   * - ``idle_o``
     - out
     - nothing held in any stage, queue or channel
   * - ``kgrp_valid_i``, ``kgrp_ready_o``, ``kgrp_i``
     - in, out, in
     - k-groups (``irz_gemm_kgrp_t``: k, kmask, b_first, b_count)
   * - ``bcol_valid_i``, ``bcol_ready_o``, ``bcol_i``
     - in, out, in
     - block columns, b_count per k-group (``irz_gemm_bcol_t``: col, last)
   * - ``fill_rd_req_*[4]``, ``fill_rd_rsp_*[4]``
     - out, in
     - read client channels RdBcache0 to RdBcache3
   * - ``bblk_valid_o``, ``bblk_ready_i``, ``bblk_o``
     - out, in, out
     - B blocks (``irz_gemm_bblk_t``: b, col, kmask, last)

While ``rst_ni`` is low, and until the cache leaves reset two edges after it rises, every valid and
ready output is low.

Reset and the command inputs are registered at the boundary of the cache. ``rst_ni`` passes a reset
stage of ``UnitResetStages`` (2) flops (``irz_rst_stage``), which asserts at once and releases two
rising edges after ``rst_ni`` rises, and every flop of the cache is reset by the staged reset.
``cmd_start_i``, ``cmd_i`` and ``kill_i`` pass a boundary register (``irz_cmd_reg``), and all logic
inside uses its outputs. The cache therefore acts on a start or a kill one cycle after the command
processor raises it, in the same cycle as every other unit. The bcol stream enters through a
full-rate registered valid/ready stage (``irz_skid_flush``), so ``bcol_valid_i`` reaches neither
``fill_rd_rsp_ready_o`` nor ``bcol_ready_o``. The one combinational path from an input to an output
runs from ``fill_rd_rsp_valid_i`` to ``fill_rd_rsp_ready_o`` of the same channel.

During a kill the cache takes and drops whatever is offered on kgrp, bcol and the fill response
channels. Nothing is taken on kgrp or bcol in the cycle after ``cmd_start_i``, while the start clears
the cache.

Structure
---------

A k-group passes through these steps:

#. Two input stages compute the byte offset of its first block from the granule of ``b_values``, and
   from it the first and last line of the k-group. Lines are counted relative to that granule (33
   bits), so tags and sets are independent of the upper address bits.
#. The k-group enters the lookahead queue. Its key (the low 16 bits of k) is kept in flops for the
   next-use match, and the rest of the record in an ``irz_fifo_ram`` of ``Cfg.Lookahead`` entries.
#. The line walk takes the head k-group, sends a delivery record to the delivery queue and presents
   its lines to the tag check, one per cycle.
#. The tag check pins each line, on a hit or by choosing a victim and issuing a fill, and pushes the
   line's slot into the pin queue.
#. Delivery walks the blocks of each delivery record over the slots of the pin queue, reads the data
   banks once the line is filled, and releases each pin after its last read.

The pin queue and the delivery queue hold ``4 * Cfg.Lookahead`` entries (256). The tag check
therefore runs ahead of delivery by up to 256 line checks, and by up to ``BcacheLines / 4`` pinned
lines, which is far more than the 300 to 400 cycles of memory latency at one block per cycle for
k-groups of 4 or more FP32 blocks. The next-use choice looks at the k-groups that are still in the
lookahead queue, which lie beyond the tag check, so the two windows are consecutive.

The metadata fetcher must keep the kgrp stream running ahead of bcol. The cache takes a bcol record
only when it delivers the block, so a fetcher that held a k-group back until the bcol records of an
earlier k-group were taken would stop both streams once the lookahead is full.

Tag check
---------

Each line has valid and filled bits, a tag (relative line bits above the set index), a key, and a
6-bit pin count. Each set has an 8 by 8 recency matrix. The valid and filled bits, the pin counts and
the recency matrices are flops, because a command start clears them. The tag and key of a line are
one 42-bit word of a 1R1W RAM per way (``irz_ram_1r1w``, one word per set). A hit rewrites its tag
together with the new key. The set index is the low bits of the relative line, so consecutive lines
of a row go to consecutive sets.

The check is a three-stage pipeline:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - read
     - the tag RAMs of the line's set are read, its valid bits and recency registered
   * - next use
     - tags are compared, and each way's key is compared with the keys of the lookahead queue, and the
       distance of the first match from the queue head is registered (``Cfg.Lookahead`` when there is
       none)
   * - decision
     - hit, or victim choice and fill, pin count update, tag and key write, recency update

A line whose set is in the next-use or decision stage waits, so that every check reads the state left
by the previous check of its set. Consecutive lines of one k-group fall in different sets and pass at
one per cycle. Two k-groups that share a boundary line lose two cycles.

The decision stage commits only when the pin queue has room and, for a miss, a victim exists and the
request queue of the line's channel has room. Otherwise it holds, and the walk waits behind it.

Pinning
-------

A check increments the pin count of its line, and delivery decrements it after the last read that the
k-group makes in that line. A line with a nonzero pin count is never chosen as a victim. A hit on a
line that already holds 63 pins waits. The number of lines with a nonzero pin count is limited to
``BcacheLines / 4``, so that most ways of a set stay available to the next-use choice. When every way
of a set is pinned, the check holds until delivery releases one of them.

This cannot deadlock. The oldest pins belong to the head of the pin queue, whose fill has already been
issued, and delivery releases them in order as the bcol stream and ``bblk_ready_i`` allow. A k-group
whose lines exceed the cache is pinned and delivered progressively, because its own early lines are
released before the check of its later lines needs their ways.

Replacement
-----------

Each way records the B block-row of the last k-group that checked it, as the low 16 bits of k. The
victim is chosen in this order:

#. the lowest invalid way of the set;
#. among the unpinned ways, the one whose key appears furthest from the head of the lookahead queue,
   or not at all;
#. among those with the same distance, the least recently checked.

A line that holds the end of one row and the start of the next records only the row that checked it
last, and two rows whose k agree in the low 16 bits are taken as the same row. Both cases only make
the choice less exact, never wrong. A way that holds part of a row longer than the cache keeps distance
0 while that row is being checked, so the recency order then decides.

Fills
-----

A fill reads the whole granule, clipped to B's values array. Its first beat is the beat of
``b_values`` for the first granule and its last beat is the beat of the last byte of the array
(``b_values + b_nnz * block bytes - 1``) for the last granule. The channel of a fill is the line's
address bits [9:8], so each channel serves one read port. Each channel has a two-entry request queue
and an order queue deeper than its ID quota (22 at ``IrzDefaultCfg``), so the read engine sets the
number of outstanding fills.

Beats return in request order per channel. Each beat is written into the data bank that its slot and
beat position select. A line is marked filled when its last beat is written. Beats carrying ``err``
are written like any other, and the lines are delivered with that data, so the cache keeps running
until the kill that the read engine's error report brings.

Data banks
----------

The data is kept in eight ``irz_ram_sp`` banks of 512 entries of 512 bits. Beat b of slot s is placed
in bank {s[0], b + s[2:1]} at row s >> 1, so the four beats of a line are in four banks, and fills
arriving on several channels drift apart after one collision. Each cycle the delivery read takes its
bank first and the fill beats are granted in rotating order among the remaining banks. A beat that
loses holds its channel through ``fill_rd_rsp_ready_o``.

Delivery
--------

Delivery works in units. A unit is one beat for FP32 and FP64 and the part of a beat that holds one
block for BF16 (32 bytes) and INT8 (16 bytes). An FP64 block is two units and may straddle two lines.
For each unit the delivery stage needs its k-group, a bcol record, a filled line at the head of the
pin queue and room in the output queue. It reads the bank, and the block leaves one cycle later with
the column and last flag of its bcol record and the kmask of its k-group. The pin queue head is popped
and its pin released with the last unit of the k-group in that line. A BF16 or INT8 block is placed in
the low bits of ``b`` with element 0 lowest, and the upper bits are 0.

For SYMBOLIC no line is checked or filled, and delivery returns one block with ``b`` = 0 per bcol
record, in the same order.

Kill and command start
----------------------

A start or a kill, one cycle after it arrives at the boundary register, clears the directory valid,
filled and pin flops, empties every queue and pipeline stage, including the bcol stage, and resets the
channel beat counters. No RAM is swept. While the registered kill is high no fill request is offered,
and fill beats are accepted and dropped. The read engine discards the bursts still outstanding, so
``idle_o`` is high from the second cycle after ``kill_i`` rises.

Throughput
----------

.. list-table::
   :header-rows: 1

   * - Case
     - Rate
   * - FP32 or FP64 unit, hits
     - one unit per cycle (one FP32 block, half an FP64 block)
   * - BF16 and INT8, hits
     - one block per cycle
   * - line checks
     - one per cycle, two cycles lost when consecutive checks meet in one set
   * - fills
     - four channels, limited by the read engine quota of 22 IDs per channel

Verification
------------

The unit testbench in ``dv/unit/bcache`` connects the cache to a memory model behind the four
channels. Each channel holds at most its ID quota, returns its bursts in order after 300 cycles plus
up to 100 of jitter, stalls requests and inserts gaps between beats at random. Memory contents are a
function of the address, so the expected block of every bcol record is computed from its position in
the array. The testbench checks each delivered block, column, kmask and last flag in order, that every
fill stays inside its granule and targets the channel of its port, that no valid or ready output is
high in reset, and that ``idle_o`` rises within 8 cycles of a kill. The kgrp and bcol drivers are
independent and both stall at random, and ``bblk_ready_i`` is random.

The cyclic test replays nine rows of one line per set each, in turn, and compares the number of fills
with a next-use reference (``reference_fills`` in the testbench package) that replays the same line
checks on the same geometry with the same 64-entry lookahead and LRU tie-break, and with plain LRU.
The fill count must be at most 10% above the next-use reference and below the LRU count.

.. list-table::
   :header-rows: 1

   * - Test
     - Configuration
     - Purpose
   * - ``bc_random_fp32``, ``_fp64``, ``_bf16``, ``_int8``
     - IrzTestCfg
     - random rows and k-groups, whole rows and panel slices, repeated k-groups
   * - ``bc_random_backpressure``
     - IrzTestCfg
     - slow inputs, slow output, request stalls and beat gaps
   * - ``bc_cyclic_rows``
     - IrzTestCfg
     - nine rows spanning every set, fills against the next-use and LRU references
   * - ``bc_lru_ties``
     - IrzTestCfg
     - a miss in a set of unpinned lines that no queued k-group names, after the line in way 0 was
       used again, so only recency picks the victim, fills compared exactly with the reference
   * - ``bc_one_set_pinned``, ``bc_one_set_fp64``
     - IrzTestCfg
     - every k-group in one set with three times more lines than ways, so the check waits on pins
   * - ``bc_one_line_pin_limit``
     - IrzTestCfg
     - one- and two-block k-groups in one line behind a slow output, so the line reaches 63 pins
   * - ``bc_row_over_cache``, ``_int8``
     - IrzTestCfg
     - one k-group of 2.5 times the cache, then k-groups that reuse its start and end
   * - ``bc_fill_error_kill``
     - IrzTestCfg
     - err beats on a fill, kill after they are delivered, then a clean command
   * - ``bc_symbolic``
     - IrzTestCfg
     - SYMBOLIC, zero blocks and no fills
   * - ``bc_kill_restart``
     - IrzTestCfg
     - three kills at random points in FP64 traffic, then a clean command
   * - ``bc_reset_mid_traffic``
     - IrzTestCfg
     - reset in mid-traffic, then a command in the first cycles after it
   * - ``bc_rate_fp32``
     - IrzTestCfg
     - delivered blocks per cycle on a hit-dominated FP32 stream with no backpressure
   * - ``bc_random_default_cfg``, ``bc_cyclic_default_cfg``
     - IrzDefaultCfg
     - random traffic and the cyclic rows at the full size
   * - ``bc_rate_fp32_default_cfg``
     - IrzDefaultCfg
     - the rate measurement at the full size
   * - ``bc_row_over_cache_default_cfg``
     - IrzDefaultCfg
     - one k-group of 2.5 times the full cache
   * - ``bc_kill_restart_default_cfg``
     - IrzDefaultCfg
     - two kills in INT8 traffic, then a clean command

Results
-------

All 22 tests of ``dv/unit/bcache/tests.txt`` pass. The measured figures are below.

.. list-table::
   :header-rows: 1

   * - Test
     - Measured
   * - ``bc_rate_fp32``
     - 0.972 blocks per cycle (22,724 blocks in 23,387 cycles, 44 fills)
   * - ``bc_rate_fp32_default_cfg``
     - 1.000 blocks per cycle (25,695 blocks in 25,694 cycles, 147 fills)
   * - ``bc_cyclic_rows``
     - 480 fills, next-use reference 480, LRU reference 720, in 720 line checks
   * - ``bc_cyclic_default_cfg``
     - 1,408 fills, next-use reference 1,408, LRU reference 3,456, in 3,456 line checks
   * - ``bc_one_set_pinned``
     - 22,332 cycles with every way of the set pinned, all 343 blocks correct

The rate is counted from the 401st delivered block to the last, with ``bblk_ready_i`` always high.
All 619 lost cycles at ``IrzTestCfg`` are delivery waiting for fills. At that size the check may lead
by only 16 pinned lines, which does not cover the memory latency, so a line first used late in the run
stalls delivery.
