SPMM path
=========

SPMM (C = alpha A B + beta C, with A in BCSR4 and B and C dense) runs through the SpGEMM dataflow
with windows of one block row. The metadata fetcher issues A's block rows and checked column indices
as it does for SPMV. irz_spmm_src turns every block row into one or more passes over the columns of C.
For each pass it loads the row's A blocks into the A window buffer, sends one k-group per A block to
irz_gemm_feed and asks irz_spmm_gather for the dense B blocks of that k-group. The block units add the
products into the accumulator, whose SPMM drain hands every column block of the pass to the scaling
stage of the SpMV path, which scales the elements by alpha and beta and writes C.

Units and links
---------------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - irz_meta_fetch
     - A row pointers (RdMetaRow) and column indices (RdMetaIdx), checks, one row record per block row
   * - irz_spmm_src
     - passes, aload and feed records, index requests, B requests
   * - irz_spmm_gather
     - dense B blocks (RdBcache0 to RdBcache3)
   * - irz_gemm_feed, irz_block_array, irz_accum
     - as for SPGEMM, with the accumulator drain in its SPMM mode
   * - irz_spmm_out, in irz_scale of irz_spmv_path
     - alpha and beta scaling, old C reads (RdYOld), C writes (WrSpmvY)

.. list-table::
   :header-rows: 1

   * - Link
     - From, to
     - Payload
     - One transfer per
   * - row
     - irz_meta_fetch, irz_spmm_src
     - irz_spmv_row_t
     - block row, rows without blocks included
   * - idx_req
     - irz_spmm_src, irz_meta_fetch
     - irz_spmv_idx_req_t
     - index request
   * - idx
     - irz_meta_fetch, irz_spmm_src
     - irz_spmv_idx_beat_t
     - index beat
   * - aload
     - irz_spmm_src, irz_gemm_feed
     - irz_gemm_aload_t
     - pass
   * - feed
     - irz_spmm_src, irz_gemm_feed
     - irz_gemm_feed_t
     - window start, member, window end
   * - breq
     - irz_spmm_src, irz_spmm_gather
     - irz_spmm_breq_t
     - A block of a pass
   * - bblk
     - irz_spmm_gather, irz_gemm_feed
     - irz_gemm_bblk_t
     - dense B block
   * - cblk
     - irz_accum, irz_spmv_path
     - irz_gemm_cblk_t
     - C block or row end

The top steers the row and index links of the fetcher, the aload and feed inputs of irz_gemm_feed and
its bblk input to the SPMM units while the opcode is SPMM. The descriptor words used by SPMM are B
(words 16 and 17), alpha (20 and 21), beta (22 and 23), C (24 and 25, region 0), ldb (word 5) and ldc
(word 6).

Passes
------

A pass covers P column blocks of C, where P is the accumulator half size H (2,048 blocks,
irz_pkg::AccHalfBlocks4, or 1,024 for FP64, irz_pkg::AccHalfBlocks8). Block row I with nb column
blocks in C runs passes p = 0 to ceil(nb / P) - 1. Pass p starts at col_base = p P and covers
col_count = min(P, nb - col_base) column blocks. With nb up to 2^29 a row can need 2^18 passes in
FP32 and 2^19 in FP64.

Every pass is a FIFO window of one row with the following irz_gemm_win_t fields.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - half
     - 0 for the first pass of the command, then alternating with every pass
   * - row0, rows, wlog
     - I, 1, 0
   * - col_base
     - p P
   * - first_panel, last_panel
     - set on the first and on the last pass of the row
   * - fifo
     - 1

A row without blocks still runs all its passes, each a window with no member, so that the accumulator
drains a zero row for it. Each pass requests the row's column indices again, so no index is held
across passes.

Stream order
------------

For every pass, in row order and pass order, irz_spmm_src sends:

* one aload record with the pass's half, fifo = 1, and the row's first and count,
* on the feed link one FeedWinStart with the window, one FeedMember per A block in row order and one
  FeedWinEnd with the same window,
* one breq per A block in the same order.

A member names A block first + i with row = 0 and last = 1, so every k-group has exactly one member.
The window start and end records carry pos = first, row = 0 and last = 0. A breq carries the following
fields.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - k
     - the A block's column index
   * - kmask
     - bit r set when element row 4 k + r of B is below the k dimension
   * - col_first
     - col_base of the pass
   * - col_count
     - min(P, nb - col_base)

The aload, feed and breq links are produced independently and only share the row order, so a stall
on one of them never holds the others back beyond their queues.

Each breq is answered by col_count bblk records in breq order, one per column block j from
col_first, with the kmask of the breq and last set on the final one. irz_gemm_feed dispatches them as
B blocks of the member's k-group. After the pass, the accumulator drains every column block of the
pass in ascending order as a cblk record with block set, +0 (0 for INT8) for a block that no product
reached, and no block is dropped. A row_end record follows the row's last pass. irz_spmm_out
therefore receives C in row order, and within a row in pass and column order.

Window source
-------------

irz_spmm_src consists of two modules:

* irz_spmm_src takes the row records, walks the passes of each row and sends the aload and feed
  records,
* irz_spmm_src_breq walks the same passes for the rows with blocks, issues their index requests,
  queues the returning index beats and sends one breq per index.

A row record is accepted when both sides have room. The aload and feed side keeps two rows and the
index side four. A row is copied to the index side only when it has blocks.

Records
~~~~~~~

The record walk sends one feed record per cycle. A pass of c blocks therefore takes c + 2 cycles on
the feed link. Its aload record is pushed into a two-entry queue together with the window start, and
the walk waits for room in that queue before a window start, not for the acceptance of the aload
itself.

Index requests
~~~~~~~~~~~~~~

The request walk of a pass starts at a_colidx + 4 first and issues up to one request per cycle. Each
request ends at the next 256-byte granule of the index array or at the end of the row, so it holds up
to 64 indices over one to four beats. The first request of every pass has row_start set, which
restarts the fetcher's increasing-index check. All requests use context 0. The walk runs ahead of the
breq output across passes and rows, bounded by the space in the beat queue and in the pass queue.

A request is issued only while at least 4 beats of the beat queue are unreserved, and it reserves its
own beats. A beat is released when its last index has been used. Every beat therefore finds room and
``idx_ready_o`` is high whenever a beat can arrive. The request also pushes a pass record (col_base,
col_count, number of indices) at the start of every pass.

B requests
~~~~~~~~~~

Beats are stored as 16 words of 32 bits. Because checked indices are below kb, and kb is at most
2^29, the two top bits of each word hold a first and a last flag instead of the beat's position
fields. The queue then has the width of one beat and maps onto fakeregfile_64x64 macros at the
default size.

One index is taken per cycle from the head beat. It is registered with the head pass record, and the
next stage computes kmask and registers the breq. A pass record is released with its last index, which
always ends a beat because a pass ends a request.

Storage
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Item
     - Default
     - IrzTestCfg
   * - beat queue (irz_fifo_ram, 512 bits)
     - 64 beats
     - 32 beats
   * - pass queue (irz_fifo_ram, 75 bits)
     - 32
     - 16
   * - row queues (irz_fifo)
     - 2 and 4 rows
     - 2 and 4 rows
   * - aload queue (irz_fifo)
     - 2
     - 2

The pass queue holds one entry per index request that RdMetaIdx can have in flight (its ID quota
times the four read ports, at least 16), and the beat queue twice as many.

Kill, start and idle
~~~~~~~~~~~~~~~~~~~~

The registered start and kill clear every queue, walk and reservation one cycle after
``cmd_start_i`` or ``kill_i`` is raised, and every valid and ready output is low while either of them
is high. A transfer can still complete in the cycle in which ``kill_i`` rises, because the unit on the
other side also sees the kill one cycle late and discards it with the rest of the command. Beats of
requests still outstanding are dropped by the read engine and the fetcher, so none arrives after the
kill. ``idx_ready_o`` is low while no beat is reserved, which includes reset.

The unit is busy from the second cycle after an SPMM start until the record of block row mb - 1 has
been accepted and every queue, walk, reservation and output register is empty. A fetcher error stops
the row records, so the unit then stays busy until the kill.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - clock, asynchronous active-low reset
   * - ``cmd_start_i``, ``cmd_i``
     - in
     - logic, irz_cmd_t
     - command start. The opcode, type, k, mb, kb, nb and a_colidx are used, and only SPMM makes
       the unit busy.
   * - ``kill_i``, ``idle_o``
     - in, out
     - logic
     - level kill, idle from registered state
   * - ``row_valid_i``, ``row_ready_o``, ``row_i``
     - in, out, in
     - irz_spmv_row_t
     - block rows in order, from the fetcher's row issue
   * - ``idx_req_valid_o``, ``idx_req_ready_i``, ``idx_req_o``
     - out, in, out
     - irz_spmv_idx_req_t
     - column-index requests
   * - ``idx_valid_i``, ``idx_ready_o``, ``idx_i``
     - in, out, in
     - irz_spmv_idx_beat_t
     - checked index beats, in request order
   * - ``aload_valid_o``, ``aload_ready_i``, ``aload_o``
     - out, in, out
     - irz_gemm_aload_t
     - one per pass, to irz_gemm_feed
   * - ``feed_valid_o``, ``feed_ready_i``, ``feed_o``
     - out, in, out
     - irz_gemm_feed_t
     - window start, members, window end, to irz_gemm_feed
   * - ``breq_valid_o``, ``breq_ready_i``, ``breq_o``
     - out, in, out
     - irz_spmm_breq_t
     - one per member, to irz_spmm_gather

``cmd_start_i``, ``cmd_i`` and ``kill_i`` pass through the unit's boundary register (irz_cmd_reg)
before any logic sees them, and the command constants (panel width, nb, kb - 1, mb - 1 and the edge
mask of k) are loaded into registers at the registered start. The reset passes through the unit's own
reset stage (irz_rst_stage, ``irz_pkg::UnitResetStages`` flops), which every flop of the unit uses,
so the unit leaves reset on the same edge as every other unit. No output depends combinationally on
an input.

The unit asserts the hold of every output stream, that row records arrive in order from row 0, that
no request crosses a granule or overruns its beats, that every beat was reserved and that a pass
always ends with a beat.

Throughput
~~~~~~~~~~

Once its indices are present the unit sends one breq per cycle and one feed record per cycle. The
feed link needs c + 2 records for a pass of c blocks, so with nb = 1 the B stream cannot exceed
c / (c + 2) blocks per cycle on that link. With nb = 2 or more every member yields at least two B
blocks, and the feed link leaves the B stream at one block per cycle.

Downstream limits are tighter. The B blocks of a pass reach the block units at one per cycle, and
with one member per k-group the same C block recurs every nb blocks. Below nb = 13 the sum path of
the block units (13 cycles in FP32) therefore sets the rate at about nb / 13 products per cycle. The
A loads of a pass also start at most one window ahead in irz_gemm_feed, so passes shorter than the
memory latency wait for their A blocks (see the SPMM rate tests in the SpGEMM feed document, section
"Verification").

Rows with few blocks are limited by index latency instead. Every pass needs at least one index
request of its own, and the fetcher holds 32 requests in flight, so a memory latency of about 350
cycles allows about one pass every 11 cycles.

Verification
~~~~~~~~~~~~

The unit testbench (``dv/unit/spmm_src``, top spmm_src_tb) drives row records and models the fetcher's
index path. It checks every index request against the passes of the workload (position, row_start,
granule and beat bounds), answers in request order after a latency with jitter, holds at most 32
requests and fills the unused words of each beat with random values. A reference built from the pass
rules above checks every aload, feed and breq record. Every stream has random stalls. The workloads
contain rows without blocks, rows of up to 80 blocks, nb of 1, 2, up to 40, up to 40,000 and 2^29,
kb near 2^29 with a k dimension that is not a multiple of 4, positions near 2^32 and index arrays near
the top of the address space. The testbench also checks that idle stays low while work remains from
the second cycle after the start, that the unit is idle from the second cycle after a kill and that no
transfer is possible in reset. A command after a reset starts in the first cycle after the unit's reset
stage releases.

.. list-table::
   :header-rows: 1

   * - Test
     - Configuration
     - Result
   * - spmm_src_random, spmm_src_backpressure, spmm_src_fp64_backpressure, spmm_src_passes
     - IrzTestCfg, 3 or 4 commands, 0 to 30% stalls
     - pass
   * - spmm_src_mixed_default
     - IrzDefaultCfg, FP32 and FP64, 300 cycles of latency with up to 100 of jitter
     - pass
   * - spmm_src_kill, spmm_src_reset
     - IrzTestCfg, kill or reset in mid-command, each followed by a full command
     - pass
   * - spmm_src_widest_c
     - IrzTestCfg, two rows with nb = 2^29 (524,288 passes)
     - pass
   * - spmm_src_rate_nb1
     - IrzDefaultCfg, 400 rows of 48 to 80 blocks, nb = 1, no stalls, latency 300 to 400
     - 0.972 breqs per cycle against a feed link bound of 0.970 (the test requires 99% of the bound)
   * - spmm_src_rate_nb2
     - as above with nb = 2
     - 0.973 breqs per cycle, 1.95 B blocks per cycle requested
   * - spmm_src_rate_short_rows
     - as above with 2,000 rows of 1 to 4 blocks
     - 0.213 breqs per cycle, limited by the 32 index requests in flight (no requirement)

Dense B gather
--------------

The dense B gather (``irz_spmm_gather``) supplies the B blocks of SPMM. For every breq, in arrival
order, it emits col_count bblk records, one for each block column j from col_first up to
col_first + col_count - 1. Record j carries the 4x4 block B(4k + kk, 4j + c) for kk and c in 0 to 3, element (kk, c) at
position 4 kk + c from the low bits of ``b`` with e bytes per element (8, 4, 2 and 1 for FP64, FP32,
BF16 and INT8). Element rows whose kmask bit is clear are 0, and the bits above the 16 elements are
0. The record also carries ``col`` = j, the breq's kmask, and ``last`` on the final record of the
breq. Columns at or beyond n hold unspecified bytes, because the feed masks them.

Each element row of the strip is one contiguous byte range of B, so row kk is read through read
channel kk (RdBcache0 to RdBcache3). The B cache does not use these channels during SPMM.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``irz_spmm_gather``
     - command fields, plan queue, one beat queue per channel, error halt, idle
   * - ``irz_spmm_gather_addr``
     - seven-stage address pipe from a breq to its plan and its four row requests
   * - ``irz_spmm_gather_issue``
     - one per channel: row queue and burst walk
   * - ``irz_spmm_gather_pack``
     - block assembly from the four row streams
   * - ``irz_spmm_gather_pack_emit``
     - breq state, block packing and the bblk output queue
   * - ``irz_spmm_gather_pack_row``
     - one per row stream: the oldest unfinished beat and the piece at the row offset
   * - ``irz_spmm_gather_pkg``
     - widths, and the row and plan records passed between these modules

Ports
~~~~~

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
     - command start pulse, and the command (dtype, n, ldb, B in descriptor words 16-17)
   * - ``kill_i``
     - in
     - level, held until ``idle_o`` is high
   * - ``idle_o``
     - out
     - no breq, plan, row request, beat or block held anywhere in the unit
   * - ``breq_valid_i``, ``breq_ready_o``, ``breq_i``
     - in, out, in
     - B strip requests from ``irz_spmm_src`` (``irz_spmm_breq_t``: k, kmask, col_first, col_count)
   * - ``rd_req_*[4]``, ``rd_rsp_*[4]``
     - out, in
     - read client channels RdBcache0 to RdBcache3, one per element row
   * - ``bblk_valid_o``, ``bblk_ready_i``, ``bblk_o``
     - out, in, out
     - B blocks to ``irz_gemm_feed`` (``irz_gemm_bblk_t``: b, col, kmask, last)

The start, the command and the kill pass through the unit's boundary register (irz_cmd_reg), so the
unit acts on them one cycle after its ports, and the element size is loaded into a register at the
registered start. The reset passes through the unit's own reset stage (irz_rst_stage,
``irz_pkg::UnitResetStages`` flops), which every flop of the unit uses. No output depends
combinationally on an input.

Row addresses
~~~~~~~~~~~~~

Element (r, c) of B lies at B + e (r ldb + c). Row kk of a breq therefore starts at
B + e ((4k + kk) ldb + 4 col_first) and covers e min(4 col_count, n - 4 col_first) bytes, so the
range stops at column n - 1 and never at a padding column. The product k ldb takes a 30-bit and a
32-bit operand and is formed from four 16-bit partial products over three stages. All address sums
are 64 bits wide.

.. list-table::
   :header-rows: 1

   * - Stage
     - Result
   * - 1
     - four partial products of k ldb, and n - 4 col_first
   * - 2
     - sum of the two middle partial products, and the element count of each row
   * - 3
     - k ldb
   * - 4
     - element offset of row 4k plus 4 col_first, and 3 ldb
   * - 5
     - element offset of each of the four rows (adding 0, ldb, 2 ldb and 3 ldb)
   * - 6
     - byte address of each row, its byte count and the byte offset of the final block
   * - 7
     - first beat, beat count and offset in the first beat of each row, and whether the final block
       of the row spans two beats

The whole pipe advances together and stalls only when its output is held. A breq leaves it when the
plan queue and the row queue of every row it reads have room. Rows whose kmask bit is clear get no
row request, so rows at or beyond k are never read.

Reads
~~~~~

Each channel takes its row requests in breq order and walks each row in bursts that end at the
end of a 256-byte granule or at the row's last beat, one burst per cycle. A row of F beats from
offset o within its first beat and L bytes long has F = floor((o + L - 1) / 64) + 1, and every beat
of it holds at least one element of the row below column n.

Reads of later breqs run ahead of assembly as far as the read engine's per-port ID quota of the
channel allows (``rd_quota``, 22 IDs per port at ``IrzDefaultCfg``). Returned data waits in the read
engine's reorder buffer while the unit holds ``rd_rsp_ready_o`` low, which blocks no other client.
The plan queue (``irz_fifo_ram``) holds 128 breqs at ``IrzDefaultCfg``, enough for single-beat rows
to use the whole quota on all four ports. Each channel has a row queue of 4 requests and a beat
queue of 2 beats.

Block assembly
~~~~~~~~~~~~~~

Every row keeps its oldest unfinished beat in a register. That beat and the head of the beat queue
form a 128-byte window, and the row's byte offset selects the 4e bytes of the current block from it.
A block is emitted when every row with its kmask bit set has its piece present, which needs the queue
head only when the piece crosses into the next beat. After each block the offset advances by 4e
bytes, and a beat is retired when the piece ends at or beyond its end.

The final block of a row retires the oldest beat, and also the head when the address pipe has marked
that block as spanning two beats. Its columns at or beyond n can lie in a beat that was never read,
and those bytes are then taken from whatever the queue head holds. The next plan is loaded in the
same cycle as the final block, so breqs follow each other without a gap. Over a breq each row
retires exactly the F beats that were read for it.

Kill, command start and errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A kill or a command start clears the pipe, every queue, the walk and assembly state, and the error
halt, one cycle after it reaches the ports. While the registered kill is high, offered breqs are
accepted and dropped, no burst is issued and returned beats are accepted and dropped. No breq is taken
while the registered start is high. ``idle_o`` is high from the third cycle of a kill.

A response beat with ``err`` set halts the unit from the next cycle. No new burst starts, but a burst
already presented is held until it is taken, as the read engine requires. No further block is
emitted, so the errored beat never reaches a bblk record. ``idle_o`` stays low until the kill that
follows the READ_ERROR that the read engine reports.

Throughput
~~~~~~~~~~

The unit emits at most one block per cycle. A row consumes one beat per 64 / (4e) blocks, so
FP32 needs a quarter beat per cycle per channel at full rate and FP64 half a beat. The results
below were measured in the unit testbench against a memory with 300 cycles of latency and up to
100 cycles of jitter, with no stalls and a quota of 22 IDs per port. The first figure counts
from the first breq accepted to the last block, and the second from the first block to the last.

.. list-table::
   :header-rows: 1

   * - Type
     - n
     - ldb
     - breqs x col_count
     - Blocks per cycle
   * - FP32
     - 8,192
     - 8,192
     - 8 x 2,048
     - 0.976, 1.000
   * - FP32
     - 8,190
     - 8,199
     - 8 x 2,048
     - 0.976, 1.000
   * - FP32
     - 256
     - 263
     - 200 x 64
     - 0.963, 0.992
   * - FP64
     - 4,096
     - 4,096
     - 16 x 1,024
     - 0.976, 0.998
   * - FP64
     - 4,094
     - 4,103
     - 16 x 1,024
     - 0.976, 0.998

Narrow strips are limited by the read quota and not by assembly. Every breq needs at least one
burst per row, so with n = 4 (one block per breq) at most 88 breqs are in flight against 400
cycles, and 0.22 blocks per cycle was measured. With FP32, n = ldb = 64, every row of a channel
lies on the same read port, and 22 bursts of 4 beats in flight give 0.88 blocks per cycle.

Verification
~~~~~~~~~~~~

The unit testbench drives breqs, four read channel models and a bblk sink, each with its own random
stall rate. A channel model returns each burst after the set latency plus a random jitter, in request
order, holds an ID per port until the last beat of the burst is taken, and limits the IDs per port
to the quota. It fails the test on a beat that holds no element of B inside the k x n matrix, on an
unaligned request and on a burst that crosses a granule. The expected blocks are computed in the
testbench from the definition above and a memory whose bytes are a fixed function of the address.
Bytes of columns at or beyond n are not compared. The bench also fails when ``idle_o`` is high while
an accepted block is still owed, and when a channel issues more than one burst after an error
response was taken.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - gather_random, gather_random_stalls, gather_random_quota
     - random types, n up to 600, k up to 120, ldb from n to n + 39, whole passes and random
       subranges, with and without stalls, and a quota of one ID per port
   * - gather_narrow
     - n from 1 to 9, 300 breqs per command
   * - gather_wide
     - one type each with n above 4,096 and ldb not a multiple of 16, 300 cycles of latency
   * - gather_far
     - k near 2^31, ldb near 2^28 and 2^31, and B above 2^56
   * - gather_error
     - an error response in one channel, then kill, then a clean command
   * - gather_kill
     - kill in mid-command, then a clean command
   * - gather_reset
     - reset in mid-command, and a clean command started in the first cycle after the unit's reset
       stage releases
   * - gather_rate_*
     - the throughput cases of the table above, which fail below 0.95 blocks per cycle (FP32) or
       0.5 (FP64) from the first block

Output unit
-----------

The C blocks that the accumulator drains in SPMM mode go to the scaling stage (``irz_scale``) of the
SpMV path, which finishes every element inside C with alpha and beta and writes dense C through the
WrSpmvY channel. When beta is not zero it reads old C through the RdYOld channel before the elements
are written. SPMV uses the same stage, its lanes and both channels for y, and the stage gives the
channels to the side of the running command.

These modules take part:

* ``irz_spmm_out`` holds the row address setup and the issue stage, and places the results that leave
  the lanes.
* ``irz_spmm_out_read_c`` reads old C. Its ``irz_spmm_out_read_c_walk`` walks the element rows,
  issues the reads and keeps the order of the returned bursts. One ``irz_spmm_out_read_c_row`` per
  element row holds the returned beats and takes the old piece from them.
* ``irz_spmm_out_pack`` writes the results. One ``irz_spmm_out_pack_row`` per element row keeps the
  open beat of the row and queues the finished beats, and ``irz_spmm_out_pack_send`` sends one beat
  per cycle.
* ``irz_scale`` holds the command mode, the register in front of the lanes, the four lane groups
  (``irz_scale_lanes``, of which only the first has FP64 lanes) and the tag pipeline that carries each
  piece's position past the lanes.

Ports
~~~~~

The ports of ``irz_scale`` are listed as SPMM uses them. The SpMV rows enter on ``row_valid_i``,
``row_ready_o`` and ``row_i``, which stay idle during SPMM. Inside ``irz_spmv_path`` the start, the
command, the kill and the reset come from the path's boundary register and reset stage, so every cycle
count given here for these ports is one cycle later at the ports of the path.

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
     - command start, with opcode, type, m, n, ldc, C (words 24-25), alpha (words 20-21) and beta
       (words 22-23)
   * - ``kill_i``
     - in
     - level, held until ``busy_o`` is low
   * - ``busy_o``
     - out
     - high from the cycle after the start of an SPMM command until its last beat has left
   * - ``flag_invalid_o``, ``flag_overflow_o``
     - out
     - sticky flags of the elements written, cleared at start
   * - ``cblk_valid_i``, ``cblk_ready_o``, ``cblk_i``
     - in, out, in
     - drained C blocks and row ends (``irz_gemm_cblk_t``)
   * - ``rd_req_valid_o``, ``rd_req_ready_i``, ``rd_req_o``
     - out, in, out
     - RdYOld requests, 1 to 4 beats inside a 256-byte granule
   * - ``rd_rsp_valid_i``, ``rd_rsp_ready_o``, ``rd_rsp_i``
     - in, out, in
     - RdYOld data in request order
   * - ``wr_valid_o``, ``wr_ready_i``, ``wr_o``
     - out, in, out
     - WrSpmvY beats, each a one-beat burst in region 0

Input order
~~~~~~~~~~~

Records arrive with block rows ascending. Within a row the column blocks arrive in ascending order from
0 to nb - 1, over one or more panel passes, and a row end record follows the last one. Element (i, c) of
a block sits at position 4 i + c of ``sum``, 64 bits wide for FP64 and 32 bits wide otherwise, from the
low bits. The unit relies on this order and never uses the record's column to form an address.

Element row i of a block row covers columns 4 j + c below n, and only rows 4 I + i below m take part.
For the last column block the piece of an element row is cut to the columns below n. Padding rows and
columns are neither read nor written, and their lanes are not started, so they raise no flag.

Issue
~~~~~

The issue stage takes one record per cycle for FP32, BF16 and INT8 and sends its four element rows to
the four lane groups together. An FP64 record is taken over four cycles, one element row per cycle
through the FP64 lanes of the first group. A row end record takes one cycle. A record is taken only
when every element row that will complete a beat has a place in its output queue and, with beta not
zero, when the old data of every element row it touches is held.

Addresses
~~~~~~~~~

Row I, element row i of C starts at R = C + o (4 I + i) ldc. After ``cmd_start_i`` the unit spends three
cycles forming the four bases of block row 0 and the step 4 o ldc from shifts and additions. Every later
address follows from a walk. Each element row keeps the byte offset of its next piece inside the beat
(6 bits), which moves by 4 o per record, and at a row end every base moves by the step. No address
is ever formed by a multiplication.

Arithmetic
~~~~~~~~~~

The four lane groups of the stage take the four element rows of a record. With beta zero an element is
finished as fma(alpha, s, -0), otherwise beta y_old is formed first with fma(beta, y_old, -0) and then
fma(alpha, s, beta y_old) is formed. The sum waits for the beta product in a delay line, so the latency
is the same with and without beta. INT8 computes alpha s + beta y_old from 16-bit partial products in
32-bit wrap. The beta flags are delayed to leave with the alpha result of the same element, and the
flags of a cycle are taken only when a tag leaves the lanes, so a stale operation of a killed command
cannot set the flags of the next one.

.. list-table::
   :header-rows: 1

   * - Type
     - Lanes
     - Record to lane output
     - Records per cycle
   * - FP32, BF16
     - 16 alpha and 16 beta binary32 FMA
     - 9 cycles
     - 1
   * - INT8
     - 16 integer lanes
     - 9 cycles
     - 1
   * - FP64
     - 4 alpha and 4 beta binary64 FMA
     - 12 cycles
     - 1 every 4 cycles

Writes
~~~~~~

The bytes of one element row of C are contiguous and arrive in address order, so each element row keeps
one open beat. A piece of 4 o bytes (fewer at the last column) is placed at its offset. When it reaches
or crosses the end of the open beat, the beat is completed with the bytes written so far and queued,
and the rest of the piece opens the next beat. A row end record queues every open beat that holds bytes
and opens the first beat of the next block row. Strobes cover exactly the elements written, so bytes
between rows and padding columns stay unchanged. Beats of two element rows can share an address when
ldc is small. They carry disjoint strobes and are written separately.

Each element row has a queue of 6 beats in flops, and the issue stage counts the beats each row has
queued or in the lanes. A round-robin arbiter takes one beat per cycle from the four queues into the
output register. Every write is a one-beat burst, so no burst can cross a granule.

Old C
~~~~~

With beta not zero, old C is read by four walkers, one per element row of a block row. Walker i covers
element rows i, i + 4, i + 8 and so on below m, and for each it reads the beats from R to R + o n - 1.
A request is a burst of up to four beats that stays inside the row and inside its 256-byte granule. The
walkers start after the address setup and run ahead of the records, each against its own 64-beat buffer
(``irz_fifo_ram``, 64 x 512 bits). A burst is requested only when its beats fit in the buffer together
with every beat already requested and not yet used, so a response always has a place. A round-robin
arbiter picks one walker per cycle. An order FIFO of 32 bursts records the walker of each request and
routes the returned beats to its buffer. Its depth also bounds the bursts in flight, in line with the
RdYOld ID quota of the read engine (8 per port).

Each element row holds the beat under its current position. A piece inside that beat uses it, and a
piece that crosses into the next beat takes the buffer head as its upper part and holds it from then
on. The first piece of a row starts a new beat. If it also crosses a beat end, it needs two new beats,
so the head is loaded into the held register in one cycle and the record is taken in the next. A row
end drops every held beat, because the next element row starts its own sequence even when it begins in
the same beat. The piece is cut from the pair of beats and registered before the lanes.

A read response with its error flag set is used as it comes. The read engine reports the error and the
kill that follows stops the unit.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - old C buffer per element row
     - 64 beats, 16 KB for the four rows
   * - bursts in flight
     - 32 at most
   * - burst length
     - 1 to 4 beats, inside one element row and one granule
   * - output queue per element row
     - 6 beats
   * - address setup after start
     - 3 cycles

Kill and idle
~~~~~~~~~~~~~

``cmd_start_i`` and ``kill_i`` clear the walkers, the buffers, the order FIFO, the tag pipeline, the
open beats, the queues and the output registers in one cycle. The FMA lanes keep their own valid
pipelines, and operations still in them are dropped at their output. ``busy_o`` is high from the cycle
after the start of an SPMM command and falls once the row end of block row mb - 1 has been taken and
no tag, queued beat, output beat, request or reserved beat is left. During kill it falls one cycle
after ``kill_i``. During reset every valid and ready output is low.

Assertions
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Property
     - Where
   * - cblk holds while stalled, arrives only while the command runs, and stays inside C
     - ``irz_spmm_out``
   * - the queued and in-flight beats of a row never exceed its queue
     - ``irz_spmm_out``, ``irz_spmm_out_pack_row``
   * - every push predicted by the issue stage is the one the open beat makes, and no beat leaves
       without a strobe
     - ``irz_spmm_out_pack_row``, ``irz_spmm_out_pack_send``
   * - WrSpmvY and RdYOld hold while stalled, and every read burst stays inside its granule
     - ``irz_spmm_out_pack_send``, ``irz_spmm_out_read_c_walk``
   * - every response has a burst waiting for it and a place in its buffer, the buffer never holds more
       than was reserved, and no record is taken without its old data
     - ``irz_spmm_out_read_c_walk``, ``irz_spmm_out_read_c_row``
   * - the beta and alpha passes of an element leave together
     - ``irz_scale_lanes``
   * - the side of the other command drives no request, write or lane input, and no lane starts
       without a valid input
     - ``irz_scale``

Timing
~~~~~~

``make synth TOP=irz_scale`` synthesizes the scaling stage, with its SpMV side, alone. Its cells,
area and worst setup slack are given in the build and check flow document (Synthesis, Results).

Verification
~~~~~~~~~~~~

The testbench in ``dv/unit/spmm_out`` (top ``spmm_out_tb``) drives the scaling stage alone, with its
SpMV row input idle. Its cases are
generated by ``dv/unit/spmm_out/gen_vectors.py`` into ``dv/tests/cases/spmm_out``. Each case holds the
command, the old C image around every row of C with one guard beat on each side, the drained blocks
with random padding elements, and the expected image and flags, finished with the reference model's
arithmetic. The testbench sends the records with random gaps, answers RdYOld in order after a latency
with jitter and random gaps, takes writes with a random ready, and applies the strobed bytes to its
image. It checks that every read is aligned and inside a granule and inside the image, that no read is
made with beta zero, that every write is a one-beat burst in region 0 inside the image, that no byte is
written twice, and that with beta every written byte was read first. At the end the whole image,
including guard bytes and the bytes between rows, must equal the expected one, and the flags must
match.

.. list-table::
   :header-rows: 1

   * - Test
     - Purpose
   * - ``spmm_out_fp32_beta0``, ``_fp32_beta``, ``_fp64_beta0``, ``_fp64_beta``, ``_bf16_beta``,
       ``_int8_beta``, ``_int8_beta0``
     - every type with and without beta, m and n not multiples of 4, ldc above n
   * - ``spmm_out_fp32_negzero_beta``
     - beta -0 with old C full of signaling NaNs, which must not be read
   * - ``spmm_out_fp32_special``, ``_fp64_special``, ``_fp32_special_beta0``
     - NaN, infinity, subnormal and largest sums, flags and overflow
   * - ``spmm_out_fp32_narrow``, ``spmm_out_fp64_one``
     - n = 3 with rows sharing beats, and a single element
   * - ``spmm_out_fp64_far_rows``, ``spmm_out_int8_far_rows``
     - ldc near 2^31 and C near the top of the address space, so the walk carries into the high bits
   * - ``spmm_out_fp32_rate``, ``_fp32_rate_odd``, ``_fp32_rate_beta``, ``_fp64_rate``
     - 16 x 256 (16 x 128 for FP64) without stalls, measuring records per cycle. The beta-zero FP32
       rate must reach 0.95
   * - ``spmm_out_fp32_stalls_beta``
     - random stalls on every channel
   * - ``spmm_out_kill_fp32``, ``_kill_fp64``
     - kill in mid-command, idle within three cycles, then the whole case again
   * - ``spmm_out_error_fp32``
     - a read response with an error, kill, then the whole case again
   * - ``spmm_out_reset_int8``, ``_reset_fp64``
     - reset in mid-command, outputs low in reset, and a command in the first cycle after reset

The rate tests answer reads after 300 cycles plus up to 100 of jitter. Records per cycle are counted
from the first to the last record taken.

.. list-table::
   :header-rows: 1

   * - Case
     - Result
   * - FP32, beta zero, n = ldc = 256
     - 260 records in 260 cycles (1.000), 256 write beats
   * - FP32, beta zero, n = 250, ldc = 263
     - 256 records in 256 cycles (1.000), 265 write beats
   * - FP32, beta 0.5, n = ldc = 256
     - 260 records in 533 cycles (0.488), 256 old beats in 64 four-beat bursts, 954 cycles from start
       to the last write
   * - FP64, beta zero, n = ldc = 128
     - 132 records in 513 cycles (0.257), 256 write beats

The testbench does not model the read engine's ID quota or the write engine. In the engine the
one-beat write bursts are merged by the write port where they continue each other and are limited by its
128 outstanding bursts per port, and old C reads by the RdYOld quota, so the beta rate above is an upper
figure for a 300-cycle memory.
