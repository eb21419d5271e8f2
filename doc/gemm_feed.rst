SpGEMM feed
===========

The feed (irz_gemm_feed) sits between the metadata fetcher and the B cache on one side and the block
array and accumulator on the other. It loads the A blocks of each window into the A window buffer,
copies the members of every k-group from the buffer into a group operand buffer of the array, turns
each B block into a job for block unit j mod 4 and opens and closes every window at the accumulator.
The A loads of the next window overlap the work of the current one, and the group loads and jobs of
consecutive k-groups and windows follow each other without a gap.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - irz_gemm_feed
     - command fields, wiring, idle
   * - irz_gemm_feed_pkg
     - internal records, beat arithmetic
   * - irz_gemm_feed_load
     - aload input, burst requests (RdALoad), beat writer, state of the two halves
   * - irz_gemm_feed_abuf
     - the four RAM banks of the A window buffer and their port arbitration
   * - irz_gemm_feed_member
     - feed input, slot and buffer numbering, row masks, A buffer reads, grp output
   * - irz_gemm_feed_dispatch
     - B jobs and window control, one intake and one job queue per unit
   * - irz_gemm_feed_intake
     - bblk input, job fields, k-group numbers, window control
   * - irz_gemm_feed_job_queue
     - job hold register and job queue of one unit, group_done, commit wait

Ports
-----

The module has the common control ports of the SpGEMM units and the links below. Every link is a
valid/ready stream with the payload of irz_pkg named in the SpGEMM path document, section "Units and
links".

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``aload_valid_i``, ``aload_ready_o``, ``aload_i``
     - in
     - A blocks of a window or panel pass (irz_gemm_aload_t), not used by SYMBOLIC
   * - ``feed_valid_i``, ``feed_ready_o``, ``feed_i``
     - in
     - window start, k-group members, window end (irz_gemm_feed_t)
   * - ``bblk_valid_i``, ``bblk_ready_o``, ``bblk_i``
     - in
     - B blocks of each k-group from the B cache (irz_gemm_bblk_t)
   * - ``a_rd_req_*``, ``a_rd_rsp_*``
     - out, in
     - read client channel RdALoad
   * - ``grp_valid_o``, ``grp_ready_i``, ``grp_o``
     - out
     - one A block into a group buffer slot (irz_grp_load_t)
   * - ``bjob_valid_o[u]``, ``bjob_ready_i[u]``, ``bjob_o[u]``
     - out
     - B job of unit u (irz_bjob_t)
   * - ``wctl_valid_o``, ``wctl_ready_i``, ``wctl_o``
     - out
     - window start and finish to the accumulator (irz_gemm_wctl_t)

``rst_ni`` passes through the unit's own reset stage (irz_rst_stage, UnitResetStages flops), so the
feed leaves reset on the same edge as every other unit. ``cmd_start_i``, ``cmd_i`` and ``kill_i`` pass
through a boundary register (irz_cmd_reg), and the feed acts on a start or a kill one cycle after the
command processor raises it. The opcode, type, m, n and ``a_values`` are loaded from that register at
the registered start. No output of the feed depends on an input in the same cycle.

A window buffer
---------------

The buffer has two halves of ``Cfg.AwinBytes / 2`` bytes. Each half is a ring of HalfBeats 64-byte
beats (512 at ``IrzDefaultCfg``, 32 at ``IrzTestCfg``) held in two single-port banks of
HalfBeats / 2 words of 512 bits, even beats in bank 0 and odd beats in bank 1. The four banks are
instances of irz_ram_sp, which map to two fakeram7_256x256 macros each at the default size.

Beats are numbered from ``a_values``. Beat q of a window lives in slot q mod HalfBeats of the window's
half, so the block at position p starts in beat floor(p B / 64), where B = 16 e is the block size.
An FP64 block is the two beats of one word pair and is read from both banks at once. An FP32 block is
one beat. BF16 and INT8 blocks are the 32-byte or 16-byte lanes of a beat selected by the low bits of
p. The block enters ``grp_o.a`` from the low bits and the bits above it are zero.

A read of the group load path takes precedence over a beat write. A write waits only when the read
uses the same bank of the same half.

Loader
------

The loader takes one aload record at a time and computes the beat range of the window, from
floor(first B / 64) up to ceil((first + count) B / 64), in two register stages. It arms the half
once three things hold: the half has been released by its previous window, every beat of that window
has been written, and the request generator is idle. Arming sets the written, free and end pointers
of the half to the window's range. The generator then sends bursts of up to 4 beats that never cross
a 256-byte granule, one per cycle. At most 64 bursts can be outstanding, so the ID quota of RdALoad
(12 per port at 128 IDs) is the limit. Beats return in request order, pass a two-beat queue and are
written one per cycle, so ``a_rd_rsp_ready_o`` does not depend on the buffer port. The written
pointer of a half advances with every beat and tells the group load path which blocks are present.

A FIFO window runs the half as a ring with flow control. A burst is only sent while its beats stay
within HalfBeats - 4 beats of the free pointer, which is the first beat of the oldest member that
has not yet been read. The free pointer moves as soon as a member reaches the head of the member
queue and its half is armed, not when its block arrives, so skipped positions do not hold the ring.

The group load path can release a half while bursts of its window are still to be sent, because the
positions after the last member of a window are not needed. The generator then stops after the burst
it is presenting, and the end pointer of the half is cut back to the beats already requested. This
also keeps a FIFO window whose last members are far behind the ring from waiting on a free pointer
that no longer moves.

A window that is not a FIFO window is not flow controlled, so it must fit its half. The window
former bounds count by ``Cfg.AwinBytes / 2 / B``. With BF16 and INT8 a window that starts in the
middle of a beat can then span HalfBeats + 1 beats, and its last beat falls in the slot of its first
beat. The writer keeps a copy of the first beat of the window being written and writes the last beat
as a merge of the two, with the lanes below the window end taken from the new beat. The lanes of the
two beats that the window uses do not overlap, because count B is at most the size of the half. The
loader asserts that no other window exceeds its half.

Group loads
-----------

The member path takes one feed record per cycle. The members of a k-group go to slots 0 to n - 1 in
arrival order, and the k-groups of a command alternate between group buffers 0 and 1, starting with
0 at every command. The row mask of a member has bit i set when 4 (row0 + row) + i < m, computed from
a per-window row limit that is registered at the window start. Each member is queued with its slot,
buffer and beat range in a 16-entry member queue, and the last member of a k-group also sends the
k-group's member mask and count to the dispatcher.

The head of the member queue is read from the A buffer as soon as its half is armed for the window
and its last beat has been written. The data leave through a three-entry output queue to ``grp_o``,
and a read is started only when that queue has room for it, so the group load path runs at one slot
per cycle. ``grp_ready_i`` is low while the target group buffer of the array is still full, and the
queue then holds the loads until the buffer is released. The window end marker releases the half
once the window has been armed, which also covers a window without members.

SYMBOLIC reads nothing. Members pass the same path without waiting and load ``a`` = 0.

B jobs
------

Each bblk record becomes a job for unit j mod 4 with the column mask of column block j (bit c set
when 4 j + c < n), the column tag j - col_base, the window's half, and the group buffer, member mask
and product count of its k-group. The dispatcher takes one B block per cycle.

Whether a job is its unit's last of the k-group is only known at the next B block of that unit or at
the end of the k-group. Each unit therefore holds its newest job in a register. The job moves to the
unit's two-entry job queue with group_done clear when the unit receives another B block, and with
group_done set at the end of the k-group. A unit without a B block in the k-group receives a job with
no members and group_done set at the end of the k-group. Jobs of later k-groups can be queued while
earlier group buffers are still being loaded or used.

A job without members is held at the head of its queue until the last load of its own k-group has
been accepted by the array. irz_block_issue finishes such a job at once, without waiting for its
buffer. If the buffer still held the k-group two before, the release would count for that k-group
and the buffer of the new one would never be released. A 6-bit k-group counter is kept for this
purpose. An assertion checks that the jobs run at most 31 k-groups ahead of the committed loads and
at most 8 behind them.

Window control
--------------

The window start record travels with the k-groups to the dispatcher. When it reaches the head,
``wctl_o`` carries finish = 0 and the window, and no job of the window is taken before the
accumulator accepts it. The window end waits until every job of the window has left the hold
registers and the job queues, which means that the array has accepted it, and then sends finish = 1
with the window and the number of products. The product count is the sum over the window's jobs of
the member count. A window without k-groups sends both records with a product count of 0. The start
of the next window follows in the cycle after the finish is accepted.

Kill
----

The registered kill and start clear every valid flop, queue and half state. Every valid and ready
output is low in the cycle after ``cmd_start_i`` and from the cycle after ``kill_i`` rises until the
cycle after it falls. Outstanding A bursts are discarded by the read engine. ``idle_o`` is high when no
queue, hold register, burst or armed half remains.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Item
     - Size
   * - A window buffer
     - 4 banks of HalfBeats / 2 x 512 bits (64 KB at the default size)
   * - member queue
     - 16 entries
   * - grp output queue
     - 3 entries of irz_grp_load_t
   * - k-group queue to the dispatcher
     - 4 entries
   * - job hold registers and job queues
     - 1 + 2 jobs per unit
   * - burst queue
     - 64 entries of 1 bit
   * - beat queue of the writer
     - 2 beats
   * - first beat copy
     - 512 bits

Verification
------------

The unit testbench (dv/unit/gemm_feed, top gemm_feed_tb) drives the three input streams with random
gaps and models the read engine (per-port ID quota, in-order return, latency with jitter). The block
array is modeled by its group buffers with the fill and release rules of irz_block_array around four
instances of the real irz_block_issue, whose products are accepted with random stalls. A reference
built from the input streams checks every group load (buffer, slot, last, A block from the memory
image, row mask, row), every job of every unit (including empty jobs and group_done), every product
(A and B blocks, masks and tag), every wctl record, that no job is taken outside its started window
and that no window finishes before its jobs were taken. The workloads contain windows of 1 to 32
rows, k-groups of more than 16 members split by the fetcher, windows without k-groups, FIFO windows
longer than the half with skipped positions and up to three panel passes, windows at the block limit
of the window former, positions near 2^31, m and n that are not multiples of 4, all four types,
SYMBOLIC, and a kill in mid-traffic followed by a new command. The SPMM workloads run one-row FIFO
windows in passes of up to H columns, with rows without blocks (aload count 0, no member), one member
per k-group and up to H B blocks per k-group. H is taken from the configuration of the bench, as in
the dispatcher (128 blocks, 64 for FP64, at IrzTestCfg).

.. list-table::
   :header-rows: 1

   * - Test
     - Configuration
     - Result
   * - feed_fp32_random, feed_fp32_backpressure, feed_fp64_backpressure, feed_bf16_backpressure,
       feed_int8_backpressure
     - IrzTestCfg, two commands of 12 windows, 0 to 30% stalls on the inputs, memory, grp, products
       and wctl
     - pass
   * - feed_fifo_fp32, feed_fifo_fp64, feed_fifo_int8
     - IrzTestCfg, FIFO windows and panel passes only
     - pass
   * - feed_fifo_sparse
     - IrzTestCfg, FP64 FIFO windows with 4% of the positions as members, one ID per port
     - pass
   * - feed_symbolic
     - IrzTestCfg, SYMBOLIC
     - pass
   * - feed_kill, feed_kill_fp64
     - IrzTestCfg, kill during the first command
     - pass
   * - feed_default_cfg_random
     - IrzDefaultCfg, BF16, 300 cycles of latency
     - pass
   * - feed_spmm_fp32, feed_spmm_fp64, feed_spmm_bf16, feed_spmm_int8
     - IrzTestCfg, four SPMM commands of 24 rows with nb of 1, 2, 3 to 60 or H + 1 to H + 40
     - pass
   * - feed_spmm_nb1_rate, feed_spmm_nb2_rate
     - IrzDefaultCfg, FP32, SPMM with 300 rows of 32 to 64 blocks and nb = 1 or 2, no stalls,
       300 cycles of latency with up to 100 of jitter
     - 14,095 products in 67,992 cycles (nb = 1) and 28,504 in 70,492 (nb = 2), about 0.2 and 0.4
       B blocks per cycle. No rate is required.
   * - feed_spmm_nb1_low_latency
     - as feed_spmm_nb1_rate with 20 cycles of latency and no jitter
     - 14,095 products in 22,162 cycles, 0.64 per cycle
   * - feed_banded_fp32_rate
     - IrzDefaultCfg, FP32, 256 block rows with blocks at abs(i - k) <= 4, 32-row windows, no
       stalls, 300 cycles of latency with up to 100 of jitter
     - 20,436 products in 5,713 cycles, units 89.4% busy from the command start and 96.6% from the
       first to the last product (the test requires at least 70%). The first job of a window is
       taken 6 cycles after its start on average.

The rate test accepts every product at once and delivers B blocks without gaps, so it does not
include the hazard stalls of the accumulator or the misses of the B cache.

The SPMM rate tests show the cost of short windows. A half is armed only after its previous window
has been released, so the A loads of a pass can start at most one window ahead, and each pass whose
products take less than the memory latency waits for its A blocks. With 20 cycles of latency
(feed_spmm_nb1_low_latency) the same workload reaches 0.64 products per cycle.
