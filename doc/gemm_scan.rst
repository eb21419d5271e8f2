SpGEMM row scan
===============

The row scan (irz_gemm_scan) is the front half of the metadata fetcher for SPGEMM and SYMBOLIC. It
reads the row pointers and column indices of A, keeps a table of the B rows that A references, groups
the block rows of A into windows and sends the window plan to the k-merge (irz_gemm_merge). Both sit
inside irz_meta_fetch, which also holds the SpMV units of the fetcher.

Every index of A passes the scan twice. The summary pass reads A once from the first block to the
last and finds the extent of every row, and the window former decides the windows from the extents.
Each decided window is then replayed. Its indices are read again and looked up again, and each A block
whose B row has blocks leaves as a plan entry. Both passes run through one in-order pipeline, with the
replay of a window placed behind the summary reads already issued, so the window decision never waits
for buffering and the latency of B metadata is hidden by reading far ahead.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - irz_gemm_scan
     - top of the scan, lookahead queue, segment and decision queues, error merge and idle
   * - irz_gemm_scan_pkg
     - table and queue sizes, internal records
   * - irz_meta_rowptr
     - A row pointer stream and checks (RdMetaRow), a second instance of the SpMV module
   * - irz_gemm_scan_req
     - index read ranges, segments of both passes, replay and panel pass sequencing
   * - irz_gemm_scan_idx
     - A index reads (RdMetaIdx) and beat delivery
   * - irz_gemm_scan_tag
     - one index per cycle, index range check, table tags and misses
   * - irz_gemm_scan_bfetch
     - B row pointer and index reads of each miss (RdMetaB), read order, response routing, errors
   * - irz_gemm_scan_bfetch_rowptr
     - miss stage, row pointer reads and checks, index record reservation
   * - irz_gemm_scan_bfetch_colidx
     - index record queue and index reads
   * - irz_gemm_scan_bfetch_fill
     - index responses, column clamps, fill queue
   * - irz_gemm_scan_walk
     - table data, index order check, row extents and plan records
   * - irz_gemm_scan_win
     - window former

irz_meta_fetch routes RdMetaRow and RdMetaIdx to the SpMV units or to the scan by the opcode of the
command, latched at the command start. The SpMV units are reused unchanged. The scan and the merge
take their reset, start, command and kill from the fetcher's reset stage and boundary register, so
they act on a start or a kill one cycle after the command processor raises it. Values that the scan
derives from the command (mb - 1, kb - 1, nb - 1, the accumulator half and the A block limit) are
registered at the start.

Sizes
-----

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
     - Use
   * - TableSlots
     - 512
     - B row table, direct mapped on the low 9 bits of k
   * - FillDepth
     - 64
     - misses between the tag stage and the walk
   * - AheadIndices
     - 1,024
     - indices read but not yet walked, both passes together
   * - RowInfoDepth
     - 128
     - rows summarized and not yet replayed, and pending window decisions
   * - SegDepth
     - 256
     - segments between the requester and the walk
   * - RecordDepth
     - 32
     - row pointer and index records of misses in flight

None of them depends on Cfg. The window former uses Cfg.MaxWindowRows, Cfg.AwinBytes and
Cfg.AccumBlocks.

Index stream
------------

The requester turns the work into segments and index reads. A summary segment names one block row
(row, first block, block count). The summary reads of consecutive rows form one running range, which
is cut into requests of up to four beats that end inside a 256-byte granule. A replay starts only when
that range has drained. It sends a window start segment, one replay segment per row of the window,
and a window end segment, and reads the window's blocks as one range. Every read takes credits for its
indices from AheadIndices, and the walk returns one credit per index, so the lookahead queue never
overflows.

The tag stage takes one index per cycle. An index at or above kb stops the scan with BAD_COLIDX. The
slot of index k is k mod 512 and its tag is k / 512. The tag RAM is read in the first cycle and
compared in the second, with the tag written by the index ahead forwarded when both name the same
slot. A hit passes on. A miss writes the tag, sets the slot's valid flop and sends k to the B fetch,
provided fewer than FillDepth misses are outstanding. Each index then enters the lookahead queue with
its miss flag. A miss enters the lookahead queue and the B fetch in the same cycle. Each side is
offered the index only while the other side is ready, so an offer can be withdrawn before it is
taken. The valid flops are cleared at command start and kill.

The walk handles one index or one window mark per cycle. A miss takes the head of the fill queue and
writes it into the data RAM. A hit reads the data RAM. Because data is written in index order at the
walk, a hit always reads the fill of the latest miss on its slot before it, and a slot can be
reallocated while older indices still wait for it. The walk also checks that the indices of a row
increase and reports BAD_COLIDX at the first that does not.

B row table
-----------

A table entry holds b_first and b_count (entries K and K + 1 of B's row pointers minus one another)
and the first and last column index of the row. For each miss the B fetch reads the row pointer beat
that holds entries K and K + 1, or both beats when entry K is the last of its beat. A beat equal to
the last one read is not read again, so ascending misses cost one read per eight rows. Once the
pointers are in, the beats that hold the first and last index of the row are read, again skipping a
beat equal to the last index beat read. A row without blocks reads no index. Row pointer and index
reads share RdMetaB in one order queue, the index reads go first, and every read is a single beat.

Each miss reserves its index record before its row pointer read is issued. The row pointer side
therefore never waits on the index side, and RdMetaB responses are always taken.

The entries of a referenced row K are checked as follows, and a failure stops the scan with
BAD_ROWPTR at the address of the entry named.

.. list-table::
   :header-rows: 1

   * - Rule
     - Entry reported
   * - entry 0 is not 0 (K = 0)
     - 0
   * - entry kb differs from B nnzb (K = kb - 1)
     - kb
   * - entry K + 1 is below entry K
     - K + 1
   * - entry K + 1 is above B nnzb
     - K + 1

Index reads therefore stay inside positions 0 to B nnzb - 1. B's indices are not checked here, which
the B walk of the merge does. A first or last index at or above nb is clamped to nb - 1, and a last
below the first is raised to the first, so a malformed B row cannot stall a window or a panel pass.

Windows
-------

The extent of a block row runs from the smallest first column to the largest last column over its A
blocks whose B row has blocks. A row without such blocks has no extent. H is ``Cfg.AccumBlocks`` / 4
for FP64 and ``Cfg.AccumBlocks`` / 2 for the other types (1,024 and 2,048 at the default
configuration), taken from the type of ``cmd_i``. SYMBOLIC arrives with the FP32 type from the command
processor, so its windows use the 4-byte H like the accumulator. The A block limit is
min(Cfg.AwinBytes / 2 / (16 e), MergeEntries) for SPGEMM with e the input element size in bytes, and
MergeEntries for SYMBOLIC.

The former takes one row summary at a time. A row whose extent satisfies max - floor8(min) >= H is a
panel row. Otherwise the row joins the open window when the window with the row still fits:

* it has at most Cfg.MaxWindowRows rows;
* its A blocks, counted from rowptr[row0] to rowptr[row0 + rows], are within the A block limit;
* max - floor8(min) < H >> wlog over the rows with an extent, with wlog = ceil(log2(rows)).

A row that does not fit closes the window and opens the next one. A panel row closes the open window
and is a window of its own. col_base is floor8(min) of the window, or 0 when no row has an extent. The
block limit counts every A block of the window, including blocks whose B row is empty, because all of
them are loaded into the A window buffer.

A panel row runs in passes of P = H columns with wlog = 0. The first pass starts at floor8(min). The
base of each following pass is the smallest column at or beyond the end of the previous pass over all
of the row's B rows, rounded down to 8. The table keeps only the first and last column of each B row,
so that column is found by the k-merge, whose range walk reads every B row of the pass in full (see
the k-merge section). At the end of a pass that is not the row's last, the k-merge reports the base on
pass_valid_i and pass_base_i, and the row scan starts the next pass only then. Passes therefore never
visit an empty stretch of columns, whatever the gap between the row's columns. A pass is the last when
max < base + H. Every pass sends the row's full entry list again, and its A indices are read again.

Plan stream
-----------

Windows and panel passes alternate between half 0 and half 1, starting with half 0 at every command.

.. list-table::
   :header-rows: 1

   * - Record
     - Fields
   * - PlanWinStart
     - win (half, row0, rows, wlog, col_base, first_panel, last_panel, fifo = rows is 1), a_first =
       rowptr[row0], a_count = rowptr[row0 + rows] - a_first
   * - PlanEntry
     - row (window row), pos, k, b_first, b_count, for each A block of the window in row order and
       ascending position whose B row has blocks
   * - PlanWinEnd
     - none

first_panel and last_panel are both set on a normal window. Every block row from 0 to mb - 1 is in
exactly one window or in the passes of one panel row, and rows without blocks are included. Fields not
listed for a record are don't-care.

Errors, kill and idle
---------------------

.. list-table::
   :header-rows: 1

   * - Status
     - Source
     - Address
   * - BAD_ROWPTR
     - A row pointers (irz_meta_rowptr)
     - offending A entry
   * - BAD_ROWPTR
     - B row pointers of a referenced row
     - offending B entry, by the table above
   * - BAD_COLIDX
     - A index at or above kb, or not above its predecessor in the row
     - the index

The unit that finds an error stops and waits for the kill. A read error stops the reader that meets
it, and the read engine reports it. On kill every queue and valid flop is flushed and the readers take
and drop any response still offered. idle_o is high when no command is running and every queue, stage
and read is empty. irz_meta_fetch reports idle when the SpMV units, their index stages, the scan and
the merge are all idle, and merges the error events of all four.

Throughput
----------

The walk takes one index per cycle, so each A block costs two cycles of the scan. A window of the
banded case of the requirements (32 rows, about 288 blocks) therefore needs at least 576 cycles.

.. list-table::
   :header-rows: 1

   * - Case
     - Scan alone
     - Behind the merge
   * - banded, 1,024 block rows, 9,196 entries, 32 windows
     - 23,483 cycles, 637 cycles per window
     - 23,360 cycles, 636 cycles per window
   * - random, kb of 3,000 (scan_conflicts), 150 windows
     - 247,319 cycles, 1,286 cycles per window
     - not run

The figures are from the unit testbench with 300 cycles of latency and up to 100 of jitter, from the
command start to the last plan record, and per window between window starts after the fourth. In the
banded case the lookahead covers the two dependent B reads of each miss and the walk is the limit.
With a kb far above TableSlots the replay of a window meets its B rows again after the summary of
later rows has reallocated their slots, so most replay lookups miss again (14,795 B reads for 3,000
rows of B) and the RdMetaB quota becomes the limit.

Verification
------------

The unit testbench in ``dv/unit/gemm_scan`` drives irz_gemm_scan alone, or irz_meta_fetch with the
merge when ``+fetch`` is given, at IrzDefaultCfg. A memory model
answers each read channel in order, with 300 cycles of latency, up to 100 of jitter, a quota of IDs per
port and optional request stalls. A reference former in the testbench, written from the rules above,
gives the expected plan stream, which is compared record by record under random plan backpressure.
The testbench also checks that B indices are read only inside the array and that the scan is idle
after each command and kill.

.. list-table::
   :header-rows: 1

   * - Test
     - Purpose
   * - scan_random, scan_random_stalls
     - random A and B for SPGEMM FP32, SYMBOLIC and SPGEMM FP64, with and without stalls
   * - scan_spans
     - rows of extent H - 1, H, 3H + 5, none, 127 and 2,047 in FP32 and FP64
   * - scan_boundary
     - rows reaching columns 5 to 132, 7 to 2,054 and 0 to 127, empty rows between
   * - scan_blocks
     - windows closed by the A block limit for FP32, FP64, INT8 and SYMBOLIC
   * - scan_conflicts
     - kb of 3,000, so table slots are reallocated inside a window
   * - scan_dense_row
     - a row of 2,000 blocks in three panel passes
   * - scan_bad_b_rowptr
     - B pointer errors in referenced rows and a bad pointer in a row never referenced
   * - scan_bad_a
     - A index out of range, A index order, A row pointer, then a clean command
   * - scan_kill_restart
     - kill in mid-command and a following command
   * - scan_empty_window
     - a window with one entry after a window whose rows have no blocks
   * - scan_entry_then_empty
     - one block at (0, 0) of 64 block rows, so a window without entries follows one with an
       entry, and one block whose B row spans 1,024 or 1,500 columns (a two-row and a one-row FIFO
       window) followed by 70 rows without blocks, each for SPGEMM and SYMBOLIC
   * - scan_banded_rate
     - the banded case (1,024 block rows, 9 blocks per row), checked against 29,500 cycles
   * - fetch_random, fetch_banded, fetch_dense_row, fetch_bad_b_rowptr, fetch_empty_window,
       fetch_entry_then_empty, fetch_entry_then_empty_stalls
     - the same cases through irz_meta_fetch with the merge, sinks on its four streams, the plan
       checked inside, the feed windows and members counted, and idle checked after every command

Every window passes the k-merge, whether or not it has entries (see the k-merge document, section
Merge), so irz_meta_fetch reports idle after each of these commands.
