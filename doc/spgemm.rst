SpGEMM path
===========

SPGEMM and SYMBOLIC produce C one block row at a time. Consecutive block rows of A are grouped into
windows of up to 32 rows. The metadata fetcher merges the column lists of a window's rows into k-groups
in ascending k. A k-group is one block row k of B together with the window's A blocks that need it.
The B block-row cache delivers the blocks of B row k, the dispatcher sends each B block (k, j) to
block unit j mod 4 with the A blocks of its k-group, and the unit adds each product into the C block
held by the accumulator. When every product of a window has retired, the accumulator drains the
window's C blocks in row and column order to the output assembler, which writes C. The accumulator has
two halves, so one window drains while the next computes.

Units and links
---------------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - irz_meta_fetch
     - A row pointers and indices, B row metadata table, window former, k-merge, B index walk
   * - irz_bcache
     - B block-row cache, 256 KB, lookahead over k-groups, fills (RdBcache0 to RdBcache3)
   * - irz_gemm_feed
     - A window buffer and its loader (RdALoad), group operand loads, B job dispatch, window control
   * - irz_block_array
     - group operand registers, issue stages and the four block units
   * - irz_accum
     - accumulator, hazard tracker and forwarding, drain with zero-block drop
   * - irz_out_asm
     - C row pointers, column indices and values (WrOutAsm), cap, SYMBOLIC row pointers

Every link is a valid/ready stream whose payload is a struct of irz_pkg.

.. list-table::
   :header-rows: 1

   * - Link
     - From, to
     - Payload
     - One transfer per
   * - aload
     - irz_meta_fetch, irz_gemm_feed
     - irz_gemm_aload_t
     - window or panel pass
   * - feed
     - irz_meta_fetch, irz_gemm_feed
     - irz_gemm_feed_t
     - window start, k-group member, window end
   * - kgrp
     - irz_meta_fetch, irz_bcache
     - irz_gemm_kgrp_t
     - k-group
   * - bcol
     - irz_meta_fetch, irz_bcache
     - irz_gemm_bcol_t
     - B block of a k-group
   * - bblk
     - irz_bcache, irz_gemm_feed
     - irz_gemm_bblk_t
     - B block of a k-group
   * - grp, bjob
     - irz_gemm_feed, irz_block_array
     - irz_grp_load_t, irz_bjob_t
     - A block into a group slot, B block job for one unit
   * - acc
     - irz_block_array, irz_accum
     - irz_blk_tag_t, sum, irz_blk_sum_t
     - block product
   * - wctl
     - irz_gemm_feed, irz_accum
     - irz_gemm_wctl_t
     - window start, window finish
   * - cblk
     - irz_accum, irz_out_asm
     - irz_gemm_cblk_t
     - C block or row end

Windows
-------

A window covers rows row0 to row0 + rows - 1, with rows from 1 to 32. With wlog = ceil(log2(rows)),
its panel holds P = H >> wlog column blocks from col_base, where H is 2,048 blocks for 4-byte
accumulators and 1,024 for FP64. Column block j of window row r lives in accumulator slot
(r << log2 P) + (j - col_base) of the window's half, in bank j mod 8, and its products run on unit
j mod 4. col_base is always a multiple of 8, so the bank follows from the slot's column alone.

The window former adds rows while the window still fits. A row's extent runs from the smallest to the
largest column block that its A blocks reach through B, taken from the B row metadata table. A window
fits when max - floor8(min) < P over its rows, with col_base = floor8(min), and, for two rows or more,
when its A blocks fit in one half of the A window buffer and in the merge buffer. Rows whose A blocks
reach no stored B block have no extent and fit in every window. A row whose extent is H or more is a
window of its own and runs in panel passes of P = H columns. The first pass starts at floor8(min). Each
following pass starts at the smallest column block at or beyond the end of the previous one that the
B rows of the row can reach, rounded down to 8, and the passes end once the largest column is
covered.

A window of one row, and every panel pass, runs its A half as a FIFO in k order, because each of its
A blocks is used by exactly one k-group (fifo set in irz_gemm_win_t and irz_gemm_aload_t). Rows of any
length therefore stream through the buffer.

SYMBOLIC ignores the type field, and every unit runs it in the FP32 form, with H = 2,048 and the FP32
timing of the block units.

Windows and passes alternate between the two halves, starting with half 0 at every command. The
fetcher issues the windows in ascending row order, and every block row of C belongs to exactly one
window, or to the passes of one panel row. first_panel and last_panel are both set except on panel
passes, and a row ends with its last_panel pass.

Stream order
------------

Per window the fetcher sends one aload record (none for SYMBOLIC), and on the feed stream one
FeedWinStart with the window, then the members of each k-group, then one FeedWinEnd. The k-groups of a
window come in ascending k. A k-group has 1 to 16 members in ascending window row, and its last member
has last set. A k-group that would have more than 16 members is split into consecutive k-groups on the
same k. The kgrp stream carries one record per k-group in the same order, and the bcol stream carries
exactly b_count columns per k-group, the last with last set.

Only blocks of B inside the window's panel are named. In a panel pass the fetcher walks each B row and
sends only the blocks with j in col_base to col_base + P - 1, which lie at consecutive positions
because B's indices increase within a row. A k-group left without a block is dropped with its members.
Empty B rows never form a k-group. A window may therefore have no k-group.

A member names its A block by position in A's values array. The positions of a window lie in
first to first + count - 1 of its aload record. In a FIFO window they arrive in ascending order but
may skip positions, so the dispatcher frees every A buffer entry below the current member.

The cache returns one bblk record per bcol record in the same order, with the B block at position
b_first + i of the k-group, its column j and the k-group's kmask, and with last on the final block of
the k-group. For SYMBOLIC the cache reads no values and returns b = 0.

Dispatch and accumulation
-------------------------

Before the first product of a window the dispatcher sends wctl with finish clear and the window. The
accumulator accepts it once the half is free, which is when that half's previous window has drained.
No product of the window may be issued before that handshake, because a tag names only the half and
an early product would be added into the half's previous window.
After the last job of the window, the dispatcher sends wctl with finish set and the number of products
issued for the window. The accumulator starts the drain of the half once that many results of the half
have returned.

The dispatcher loads the members of a k-group into the free group operand buffer, one slot per cycle,
with the rmask of the member's C row (rows at or beyond m cleared). Each B block becomes a job for unit
j mod 4 with the member mask of its k-group, the column tag j - col_base, the window's half and the
cmask of column block j (columns at or beyond n cleared). The last job of each unit in a k-group has
group_done set. A unit with no B block in the k-group still receives a job with no members and
group_done set, so the group buffer is released.

The block array accepts a product when the accumulator accepts its tag. The accumulator presents the
C block SumDelay cycles later (2 for FP32, BF16 and INT8, 3 for FP64) and receives the result with its
tag from the unit (14 cycles after the accept for FP32, BF16 and INT8 and 22 for FP64). A slot not yet
written in the window reads as +0 (0 for INT8). The hazard tracker holds every slot whose result is
still in the unit, and a product on such a slot is held back until the result can be forwarded,
never reading the stale RAM word. A C block recurs on one unit every 13 cycles at best in FP32.

Drain
-----

The drain visits the window's rows in order and, within a row, the written slots in ascending column.
Each written slot leaves as a cblk record with its C block row row0 + r, its column col_base + slot
column and its sum. SPGEMM drops a block whose elements inside the matrix (rows below m, columns below
n) are all zero of either sign (0 for INT8). SYMBOLIC keeps every written slot and sends no values.
After a row's blocks, a record with block clear and row_end set closes the row, except on a panel pass
that is not the row's last. Padding elements leave as +0 because their lanes never change the +0 that
a chain starts from.

Output assembler
----------------

The assembler (irz_out_asm) takes one cblk record per cycle. It counts kept blocks over the command
and writes row pointer entry I + 1, the running count, when row I closes, with entry 0 written as 0
before any other. For SPGEMM each block's column index and value are written while the count is below
cap. Beyond cap it stops writing indices and values but keeps counting and writing row pointers, so
the last entry holds the required count and the command completes as OVERFLOW with that count.
SYMBOLIC writes P in the same way and no indices or values.

Row pointers and indices are packed into beats by irz_out_pack, which holds one open beat per array
and sends it out, strobed, when an entry falls into another beat or the command ends. Values leave as
one beat per FP32, BF16 or INT8 block and two per FP64 block. Every write is a one-beat burst, so no
burst can cross a 256-byte granule whatever the alignment of the bases, and the write port merges the
value beats of a granule into one AXI burst where they follow each other. Packed row pointer and index
beats go ahead of value beats on the WrOutAsm channel.

.. list-table::
   :header-rows: 1

   * - Array
     - Region
     - Entry
     - Written
   * - row pointers or P
     - 0
     - 8 bytes
     - mb + 1 entries
   * - column indices
     - 1
     - 4 bytes
     - min(count, cap) entries
   * - values
     - 2
     - 16 o bytes
     - min(count, cap) blocks

The command ends in the assembler once all mb rows have closed and every beat has been accepted by
the write engine. count_o and cap_overflow_o hold the command's figures until the next command
starts. Both are flops. cap_overflow_o is set by the first block taken when no room is left below cap,
and the room left is a flag of its own, so no 64-bit compare with cap lies on the record handshake.

Like every unit, the assembler takes rst_ni through its own reset stage (irz_rst_stage) and
cmd_start_i, cmd_i and kill_i through a boundary register (irz_cmd_reg), so it acts on a start or a
kill one cycle after the command processor raises it. wr_valid_o and cblk_ready_o are gated by that
registered kill. The only path from an input to an output in the same cycle is cblk_i to
cblk_ready_o, because a record needs room only in the packers and the value queue it will use.

The assembler asserts that rows close in order, that column indices increase within a row,
that row pointers never decrease and that no index or value is written at or beyond cap.

Kill
----

On kill every unit clears its valid flops and stops issuing. The accumulator still takes the results
of products already in the block units and discards them. Each unit raises idle once nothing is in
flight.
