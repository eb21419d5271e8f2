K-merge and B index walk
========================

``irz_gemm_merge`` turns the plan stream of the row scan into the four SpGEMM streams of the metadata
fetcher (aload, feed, kgrp and bcol). The entries of a window of two or more rows are written into a
double-buffered merge buffer, merged by block column k across the rows and sent as k-groups. The
entries of a FIFO window are already in k order and pass through without buffering. Every k-group
starts a walk of its B row, which reads the block-column indices of B, checks them and delivers them
on bcol. The unit sits inside ``irz_meta_fetch`` next to ``irz_gemm_scan``.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``irz_gemm_merge``
     - top, flush on ``cmd_start_i`` or ``kill_i``, idle
   * - ``irz_gemm_merge_load``
     - plan routing, merge buffer writes, row end table of each half, FIFO window bypass
   * - ``irz_gemm_merge_core``
     - window sequencing and use of the two halves, around the two modules below
   * - ``irz_gemm_merge_rows``
     - key RAM of the merge buffer, row queues, refill, min tree
   * - ``irz_gemm_merge_emit``
     - payload RAM of the merge buffer, group queue, member emit, output queue
   * - ``irz_gemm_merge_out``
     - hold queue, kmask, panel subranges, aload, feed and kgrp queues
   * - ``irz_gemm_merge_walk``
     - walk setup, burst issue, beat reuse, index checks, bcol, panel range results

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
   * - ``cmd_start_i``, ``cmd_i``, ``kill_i``
     - in
     - start pulse and command; start and kill both clear every valid flop of the unit
   * - ``idle_o``
     - out
     - no record held, no walk outstanding on the read channel
   * - ``err_valid_o``, ``err_o``
     - out
     - one-cycle BAD_COLIDX event with the byte address of the offending index
   * - ``plan_valid_i``, ``plan_ready_o``, ``plan_i``
     - in, out, in
     - plan stream (``irz_gemm_plan_t``)
   * - ``bwalk_rd_*``
     - out, in
     - read client channel RdMetaBWalk
   * - ``aload_*``, ``feed_*``, ``kgrp_*``, ``bcol_*``
     - out, in, out
     - output streams as defined in the SpGEMM path document, section Stream order

Fields of ``cmd_i`` that are used: ``desc.opcode`` (no aload for SYMBOLIC), ``desc.dtype`` (panel
width, FP32 for SYMBOLIC as broadcast by the command processor), ``desc.k`` (kmask), ``desc.b_colidx``, ``desc.b_nnz`` (assertion only) and ``nb``.
The opcode and type are decoded, and k - 1 is split into the last k-block and the last element in it,
into registers at ``cmd_start_i``. A kmask is then all ones below the last k-block and cut only in it.

The merge is a part of the metadata fetcher and has no boundary register of its own. Its reset, start,
command and kill come from the fetcher's reset stage and boundary register (see the metadata fetcher
ports in the SpMV document).

Merge buffer
------------

The load stage writes the entries of a non-FIFO window into one half of the merge buffer, at
consecutive addresses in arrival order, so the entries of a row are contiguous and in ascending k. For
every row it keeps the address after the row's last entry, and a row without entries inherits the end
of the row before it. A half is marked full at PlanWinEnd and freed when the core has sent the window's
PlanWinEnd on, so the next window is written while the current one is merged. Halves alternate,
starting with half 0 after every start or kill.

.. list-table::
   :header-rows: 1

   * - Storage
     - Size
     - Contents
   * - key RAM (``irz_ram_1r1w``)
     - 2,048 x 64
     - k of every entry, read by the row queue refill
   * - payload RAM (``irz_ram_1r1w``)
     - 2,048 x 128
     - A position, b_first and b_count of every entry, read when the member is sent
   * - row queues (flops)
     - 32 rows x 2 entries
     - k and buffer address of the next two entries of each row

A FIFO window is routed around the buffer. Its PlanWinStart is taken only when neither half is full,
so its records follow every merged window on the way out. Each of its entries becomes a k-group of
one member.

Merge
-----

Each row has a queue of two entries. A refill reads one entry per cycle from the key RAM for the
lowest row whose queue is empty, or failing that for the lowest row with one entry, as long as the row
has entries left. Rows of the current window go before rows loaded ahead (see below).

A selection starts when every row either has a head entry or has no entries left. The min tree finds
the smallest head k in three cycles: 32 heads to 8, 8 to 2, then 2 to 1 together with the equality
compare of every head against the minimum. The rows that match form the member mask of the k-group.
Their heads are popped in the same cycle, and the group (k, mask and the buffer address of every
member) is written into the group queue. A new selection starts once the previous one has
popped, so one k-group leaves the tree every three cycles.

The group queue (four entries) also carries an open marker and a close marker for every window, so
the tree can move on to the next window while the emitter still sends the last groups of the current
one. The emitter sends the members of the oldest group in ascending row, one per cycle, reading each
member's payload from the half named in the group. After 16 members it closes the k-group and opens
another on the same k. An open marker leaves as the window's PlanWinStart and a close marker as its
PlanWinEnd, after which the half is released to the load stage.

A row whose entries are used up before the end of the window is loaded early with its pointers in the
next window and marked ahead. This is done once the next window is fully written, or once the load
stage has written an entry of a later row, which makes the row's end address final. Ahead rows are
refilled after the rows of the current window and take no part in its selections. When the tree
opens the next window, only the rows that are not ahead are loaded, so most rows already hold their
first two entries.

A window closes once every row is exhausted or ahead, and no selection is pending. A window without
entries therefore closes right after it opens, whatever the window before it held. A row loaded
ahead from an empty window has no entry left, and is exhausted as soon as that window opens. The row
end table of a half is written afresh for every window, so an empty window never sees the entries of
the window that used the half before it.

Output streams
--------------

Records leave the core through a four-entry queue into the hold queue (64 entries). The kmask is
computed as records enter the hold queue (bit kk set when 4k + kk < ``desc.k``). The head of the hold
queue is sent only when every stream it needs has room:

.. list-table::
   :header-rows: 1

   * - Head record
     - Sent as
   * - PlanWinStart
     - aload (not for SYMBOLIC) and FeedWinStart with the window
   * - member, first of its k-group
     - feed member, kgrp and a column walk of (b_first, b_count)
   * - other member
     - feed member
   * - PlanWinEnd
     - FeedWinEnd

The feed queue holds 512 records, so kgrp runs up to 512 members ahead of the dispatcher. Members and
FeedWinEnd carry the window of the last FeedWinStart in their win field. The kgrp and aload queues hold
4 and 2 records.

B walk
------

A walk of positions first to first + count - 1 reads the element addresses
``b_colidx / 4 + first`` to ``b_colidx / 4 + first + count - 1``, computed in two pipeline stages.
Bursts cover only the 64-byte beats that hold these indices and never cross a 256-byte granule, so a
walk reads no beat outside B positions 0 to B nnzb - 1 beyond the beats that hold its own first and
last index. Range and column jobs enter through two-entry queues. Started walks are queued (64
entries) for the response side and one burst is requested per cycle, so walks keep up to the client
quota of bursts in flight.

A walk that starts in the beat where the previous walk ended requests only the beats after it, and
the response side replays the saved copy of the previous beat. Consecutive B rows are consecutive in
memory, so in the banded case most k-groups need no more than one new beat.

Every beat is checked lane by lane. An index is in error when it is not below nb, or when it is not
above its predecessor in the same walk. The predecessor of the first lane of a beat is the last index
of the previous beat of the walk. Valid lanes leave on bcol one per cycle in address order, with last
on the final index of the walk.

Panel passes
------------

On a panel pass (``first_panel`` and ``last_panel`` not both set) each member is its own k-group and
its kgrp record depends on the walk. As the member enters the hold queue, a range walk of its whole B
row is started. It counts the indices below ``col_base`` and those from ``col_base`` to
``col_base + P - 1``, where P is H shifted right by ``wlog`` and H is ``Cfg.AccumBlocks`` / 2
(``Cfg.AccumBlocks`` / 4 for FP64), the same H as the row scan and the accumulator. The result gives the
in-panel subrange. When the member reaches the head of the hold queue it waits for its range result.
An empty subrange drops the member and the k-group. Otherwise the member, a kgrp record with the
subrange and a column walk of the subrange are sent. The column walk reads the subrange again, so
bcol never leads kgrp. Range walks take priority over column walks at the walk input.

Because range and column walks share one in-order read channel, the range result that releases a
kgrp record can sit behind bcol records of earlier k-groups. The cache must therefore accept the bcol
records of every k-group it has received without waiting for later kgrp records.

Each range walk also finds the first column of its B row at or beyond the end of the panel. Over the
members of a pass that is not its row's last, the smallest such column, rounded down to 8, is held on
pass_valid_o and pass_base_o from the pass's window end until the row scan takes it as the base of the
next pass.

Range walks check the whole B row, so every referenced nonempty B row is checked at least once in
every pass. The cost is that each pass reads the B rows of the panel row in full, once for the range
and once more for the in-panel subrange. Range results are queued in a 64-entry FIFO, which never fills because each result has a
member waiting in the hold queue.

Errors and kill
---------------

When a beat holds an index in error, the walk raises one BAD_COLIDX event with the address of the
lowest such index (``b_colidx + 4 * position``), sends nothing from that beat, and stops. No further
read is requested. Responses still arriving are accepted and dropped, so the read engine is never
held. A beat returned with ``err`` set stops the walk in the same way without an event, because the
read engine reports READ_ERROR itself. The other streams keep running until the kill.

``cmd_start_i`` and ``kill_i`` flush every queue, clear every valid flop and the outstanding burst
count, and stop the request channel. ``idle_o`` is high in the cycle after the flush, because the read
engine returns no beat to a client once it has been killed.

Throughput
----------

One member leaves the merge per cycle while k-groups have three members or more. The banded case of
the SPGEMM FP32 target (32-row windows, about 9 A blocks per row and 9 B blocks per B row) was run in
the unit testbench with all outputs always ready and a read channel with 300 to 400 cycles of
latency, in order, with 8 bursts per port.

.. list-table::
   :header-rows: 1

   * - Test
     - B row length
     - Members per cycle
     - Cycles per window
     - Cycles per k-group (bcol)
   * - ``merge_rate_banded``
     - 9
     - 0.68
     - 422
     - 11.5
   * - ``merge_rate_narrow_b``
     - 1
     - 0.90
     - 320
     - 8.7

With 9 blocks per B row the bcol stream (one index per cycle) is the limit, since a window names
about 360 B blocks. With one block per B row the merge itself is the limit. The plan stream brings one record per cycle,
so a window of 288 entries cannot take less than about 290 cycles. The rest of the loss comes from
the small k-groups at the window edges, which take three cycles each, and from the rows that are not
loaded ahead in time. Both runs stay within the 650 cycles of
compute of a window and the 15 cycles per k-group that it implies.

Verification
------------

The unit testbench (``dv/unit/gemm_merge``) drives plan streams built from a random B image and
computes the expected aload, feed, kgrp and bcol streams itself, including the 16-member split and the
panel subranges. The read channel model returns bursts in order after 300 to 400 cycles and checks
that every request is beat aligned, inside its granule and inside B colidx. All four outputs take
random backpressure.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``merge_random_basic``, ``merge_random_backpressure``
     - mixed merged and FIFO windows, backpressure on plan, responses and all outputs
   * - ``merge_split_groups``
     - windows of 17 to 32 rows on few k, k-groups above 16 members
   * - ``merge_panel_pass``
     - panel passes of 2 to 4 passes with kept and dropped k-groups
   * - ``merge_fifo_long``
     - FIFO windows of 1,500 to 3,000 entries
   * - ``merge_symbolic``
     - SYMBOLIC, no aload
   * - ``merge_bad_colidx_range``, ``merge_bad_colidx_order``
     - index not below nb and index not increasing in a walked row, event address, nothing sent at
       or after the index, kill
   * - ``merge_read_error_stops_walk``
     - beat with ``err`` set, no event, walk stops, kill
   * - ``merge_kill_mid_window``, ``merge_reset_mid_window``
     - kill and reset at random points, then a clean command
   * - ``merge_rate_banded``, ``merge_rate_narrow_b``
     - throughput figures above

The unit is instantiated at ``IrzDefaultCfg`` only. It uses ``Cfg`` for the width of the outstanding
burst count and nothing else.
