SpMV path
=========

SPMV runs through two units. The metadata fetcher (irz_meta_fetch) streams the row pointers of A,
checks them and issues one row record per block row. It also serves every column-index fetch of the
row contexts and checks each index as it arrives. The SpMV path (irz_spmv_path) keeps 128 row
contexts, 32 for each block unit. A context owns one block row at a time, fetches its indices and A blocks,
looks up its x blocks in the gather cache and feeds one product at a time to its block unit. When the
last sum of the row returns, the row is scaled by alpha and beta and its y elements are written.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - irz_meta_fetch
     - top of the fetcher, reset stage, command boundary register, index request and beat stages,
       error merge and idle
   * - irz_meta_rowptr
     - row pointer stream (RdMetaRow), checks and row records
   * - irz_meta_colidx
     - column-index requests of the contexts (RdMetaIdx), checks and delivery
   * - irz_spmv_path
     - top of the path, index request and beat routing, finished-row arbitration
   * - irz_spmv_dispatch
     - row dispatcher, rows without blocks
   * - irz_spmv_unit
     - top of one block unit, which contains the six modules below
   * - irz_spmv_unit_ctx
     - context table, row opening and the round-robin pick of a ready context
   * - irz_spmv_unit_idx_req
     - index requests of the contexts and their lookahead and beat reservations
   * - irz_spmv_unit_issue
     - x buffer and staging reads of the picked block, product assembly and output queue
   * - irz_spmv_unit_sum
     - running sums and the queue of finished rows
   * - irz_spmv_idx_buf
     - lookahead buffer of the unit's contexts, the gather lookup of each index and the x block of
       each head entry
   * - irz_spmv_stage
     - A requests of the unit (RdSpmvA0 to RdSpmvA3) and the staging RAM
   * - irz_spmv_gather
     - gather cache lookups, victim choice, data banks and fills (RdGather0, RdGather1)
   * - irz_spmv_gather_group
     - 16 sets of the directory (4 at the test configuration) and the lookup read of the group
   * - irz_spmv_gather_set
     - one directory set: tags, valid, fill state and pin count of each way, and the recency matrix
   * - irz_scale
     - scaling stage of SPMV and SPMM: command mode, lane input register, lane groups, result tags,
       sticky flags, and the RdYOld and WrSpmvY channels of both commands
   * - irz_scale_lanes
     - one lane group, four alpha and beta FMA pairs and four INT8 lanes
   * - irz_scale_int8
     - one INT8 lane: partial products, their sum and the delay to the FP32 lane latency
   * - irz_spmv_scale
     - old y reads and entry of finished rows into the lanes, scaled-row queue
   * - irz_spmv_ywrite
     - y write coalescer
   * - irz_spmm_out, irz_spmm_out_read_c, irz_spmm_out_read_c_walk, irz_spmm_out_read_c_row,
       irz_spmm_out_pack, irz_spmm_out_pack_row, irz_spmm_out_pack_send
     - SPMM side of the scaling stage, described with SPMM

The file lists are ``rtl/spmv/irz_meta_fetch.f`` and ``rtl/spmv/irz_spmv_path.f``. The path list
includes ``rtl/spmv/irz_scale.f``, which holds the scaling stage with the FP lanes of ``rtl/arith``
(irz_fma_fp32, irz_fma_fp64 and their submodules).

Row records
~~~~~~~~~~~

The row pointer array is read in bursts of up to 4 beats that never cross a 256-byte granule, against
an 8-beat response buffer, so the read port never waits on the fetcher. One entry is checked per cycle.
Entry 0 must be 0, no entry may be below its predecessor and the last entry must equal A nnzb. Every
entry from 1 on closes a block row and produces a row record (``irz_spmv_row_t``: block row, first
block, block count). Once an entry exceeds nnzb no further record is issued, and the walk continues
until the entry that breaks a rule is found, so a malformed array never sends a context past the
values array.

Contexts
~~~~~~~~

The dispatcher gives each row with blocks to the first free context of the unit with the fewest rows
in flight (lowest unit on a tie). Rows without blocks bypass the contexts and go straight to the
scaling stage with a sum of +0. Each unit has ``Cfg.SpmvCtxPerUnit`` contexts (32 at the default
configuration, 4 in the test configuration).

A context fetches its indices in requests that end at the next 256-byte granule of the index array or
at the end of its row, at most ``Cfg.Lookahead`` indices each, and it reserves the lookahead entries
before the request leaves. Each context has 2 ``Cfg.Lookahead`` entries (128 at the default
configuration, 32 in the test configuration), so a full-granule request leaves at least 64 indices
still queued, and indices run up to 128 blocks ahead of the product issue. Long requests keep the
index traffic within the RdMetaIdx ID quota. The unit picks one context per cycle round-robin, but
contexts with fewer than ``Cfg.Lookahead`` / 2 entries reserved go first, so the first request of a
new row never waits behind the lookahead of the other contexts. Index beats return to the unit, which
queues up to 64 index beats and looks up one index per cycle in the gather cache and writes the cache
slot, the x offset in the line and an edge-block flag into the context's ring in a 1R1W RAM. The head
entry of every context sits in flops, together with an x-present bit that follows the fills.

A request is issued only while at least 8 beats of the unit's beat queue are unreserved, and it
reserves its own beats (one to four). The reservation is counted in the cycle after the pick, so the
margin covers the request picked in between. A beat is released when its last index is looked up.
Every returning beat therefore finds room, and the fetcher never holds the shared beat delivery for
a unit that has fallen behind.

As soon as the line of a head entry is filled, the unit reads the head's x block from the gather
banks (one read per cycle, round-robin over the contexts) into a 1R1W buffer of one x block per
context. The read unpins the line. A bank collision with another unit or a fill delays this copy and
never the product issue.

A values are requested per context in bursts of up to 4 beats inside one granule through the unit's
A channel, and only when the staging words for the whole burst are free. Contexts with less than half
of their staging words in use, such as a context at the start of a row, are picked first. The staging
RAM of a unit holds ``Cfg.StageBlocksPerCtx`` 64-byte words per context (32 words, 64 KB per unit at
the default configuration), in banks of 128 words that each have a RAM instance and an address
gated with the bank's enable. A word is the natural beat of the values array, so an FP32 block takes
one word, an FP64 block two, and a word holds two BF16 or four INT8 blocks. A word is freed when the
last block of the row that uses it has been read out. Responses are written in the order of the
unit's tag queue, so a slow context never blocks the channel.

A context is ready when its head entry and its x block are present, the staging words of its next
block have arrived and it has no product in flight. The ready vector is built from registered state
only. A returning sum clears the context's in-flight flag for the next cycle, so the sum path of the
block unit never reaches the pick in the cycle it returns. Each unit picks one ready context per cycle
round-robin. The pick reads the staging word (two consecutive words for FP64) and the x buffer in the
next cycle and places the product in a 3-entry output queue.

Block array interface
~~~~~~~~~~~~~~~~~~~~~

Each unit drives its own ``spmv_valid_o``, ``spmv_prod_o`` and ``spmv_sum_o`` and takes
``spmv_res_valid_i``, ``spmv_res_i`` with no backpressure. The running sum of the product's context is
presented exactly SumDelay cycles after the product handshake (Fp32MulStages for FP32, BF16 and INT8,
Fp64MulStages for FP64). It is +0 (all zero bits) for the first block of a row. Sums are kept in a
1R1W RAM of one entry per context, written by ``spmv_res_i``. Element layouts are little-endian and
packed from bit 0.

.. list-table::
   :header-rows: 1

   * - Field
     - Layout
   * - ``prod.a``
     - the A block as stored, element (i, j) at bits 8 e (4 i + j), e the input element size
   * - ``prod.x``
     - the 4 x elements of the block column, element k at bits 8 e k
   * - ``prod.kmask``
     - bit k set when column 4 J + k is below k (the edge block of a k that is not a multiple of 4
       has padding columns cleared)
   * - ``prod.rmask``
     - bit i set when row 4 I + i is below m
   * - ``prod.ctx``
     - context within the unit, returned in ``spmv_res_i.ctx``
   * - ``spmv_sum_o``, ``spmv_res_i.sum``
     - 4 sums, element i at bits 32 i (FP32, BF16, INT8) or 64 i (FP64)

Gather cache
~~~~~~~~~~~~

The cache holds ``Cfg.GatherLines`` 64-byte lines of x (1,024 lines, 64 KB at the default
configuration) in sets of 8 ways. The set is taken from the low bits of the line number. Tags, valid
bits, fill state, pin counts and the LRU order of every set are flops, so a command start or a kill
invalidates the whole cache in one cycle. Tags have no reset, because a tag is compared only while
its line is valid. Four lookups are served per cycle, one per unit, on different sets. A lookup pins
the line it hits or allocates, and the read of the x block unpins it. Because every index in the
lookahead holds a pin, an unpinned line has no use inside the lookahead, and the victim is the least
recently looked-up unpinned way (an invalid way first). A lookup waits while every way of its set is
pinned. One allocation per cycle is accepted, and its fill is issued on RdGather0 and RdGather1
alternately.

A lookup reads the 8 tags, valid bits, unpinned bits and the recency matrix of its set as an and-or
over the decoded set number, and its grant and slot leave in the same cycle. Every directory event
(a grant, an allocation, a read, a fill or a clear) is registered for one cycle before it is written,
so each line writes its valid bit, fill state, pin count and tag, and each set its recency matrix,
from the events of the previous cycle. This splits the four-port read-modify-write of the sets over
two cycles. The lookups of a cycle therefore see the registered events laid over the set they read.
A line allocated in the previous cycle is valid, not filled and compared against its new tag, a
granted line counts as pinned, a touched way is the most recent of its set, a read in the previous
cycle has released its pin, a fill in the previous cycle has filled its line, and a clear in the
previous cycle has emptied the cache. A fill that meets an allocation of its line is dropped,
because it belongs to the line's previous contents. The units see exactly the grants, slots and fill
state of a directory written in the cycle of each event.

Each set is a module of its own (irz_spmv_gather_set), and the sets are built in groups
(irz_spmv_gather_group). The gather splits every event and lookup by group and hands each group
only its own. The group registers its events, decodes them into one-hot ways per set, and selects
the set of each lookup, so no flop or lookup net reaches beyond the sets of one group. The gather
keeps its own registered grants and allocation for the overlay of the recency and the new tag,
which it applies to the set after the or-tree. A set returns its state to a lookup only when it is
selected, and zero otherwise. The group ors the returns of its sets, and the gather ors those of
the groups. No cell of the directory is wider than one set, and no module holds more than one group
of sets, which keeps the technology mapping of each module short.

Line data is kept in 16 single-port banks of 128 bits. A line lies in the four banks of one bank
group chosen by the two low set bits, so banks are interleaved on x-block address bits [7:4]. A fill
writes one bank group and takes priority. Reads are granted in rotating priority, one or two banks per
unit (two for FP64), and a read that collides is retried in the next cycle.

Scaling and y writes
~~~~~~~~~~~~~~~~~~~~

SPMV and SPMM share one scaling stage (irz_scale), because only one command runs at a time. It holds
the command mode from the start (type, alpha, beta and whether beta is zero), a register in front of
the lanes, four lane groups (irz_scale_lanes) and a tag pipeline that follows them. Each group has
four irz_fma_fp32 pairs for BF16 and FP32 and four 32-bit integer lanes (irz_scale_int8) for INT8,
and group 0 also has the four irz_fma_fp64 pairs. SPMV uses group 0 and SPMM all four. The two sides
own their channels in turn, RdYOld and WrSpmvY following the command mode, and each side sees the read
data and the write ready only during its own command.

Finished rows are taken one per cycle from the four units and the dispatcher. When beta is zero
(+0 or -0, or 0 for INT8) a row enters the lanes as it arrives, y = fma(alpha, s, -0) is computed and
y is never read. Otherwise the stage reads the beat that holds the row's old y on RdYOld, and the row
enters the lanes with its old y, where t = fma(beta, y_old, -0) is followed by y = fma(alpha, s, t) on
the same lane, so beta y_old is rounded first. INT8 computes alpha s + beta y_old in 32-bit wrap
arithmetic from 16-bit partial products. Only elements below m enter the lanes, so the sticky flags
(``flag_invalid_o``, ``flag_overflow_o``) see rows below m only. The flags are taken when a result
leaves the lanes and are cleared by the start.

.. list-table::
   :header-rows: 1

   * - Type
     - Row to scaled row
     - Rows per cycle
   * - FP32, BF16, INT8
     - 9 cycles
     - 1
   * - FP64
     - 12 cycles
     - 1

A row is taken only while fewer than 16 rows are in the lanes or in the 16-entry queue of scaled
rows, so the queue never overflows.

The coalescer keeps 4 beats of y. A scaled row is merged into the beat that holds it. A beat is written
as soon as every byte of it that lies inside y is present. When a row needs a fifth beat the oldest
beat is written with its partial strobes, and after the last row every remaining beat is written.
Writes are single beats on region RegionOut0, and their strobes never cover a byte at or beyond
y + m o.

Ordering
--------

Rows complete in any order. Every element of y is produced by exactly one row, and its chain runs in
ascending block column within one context, so the result does not depend on the order. With beta
not zero, each row reads its old y beat before its scaled row reaches the coalescer, and a coalesced
write only carries rows that are already scaled, so every element is read before it is written.

Errors and kill
---------------

.. list-table::
   :header-rows: 1

   * - Event
     - Status
     - Address
   * - entry 0 of the row pointers is not 0
     - BAD_ROWPTR
     - a_rowptr
   * - entry i + 1 below entry i
     - BAD_ROWPTR
     - a_rowptr + 8 (i + 1)
   * - entry mb not equal to A nnzb
     - BAD_ROWPTR
     - a_rowptr + 8 mb
   * - an index not below kb, or not above the previous index of its row
     - BAD_COLIDX
     - address of that index

Indices are checked one beat at a time. The first failing index of a beat is reported. After an
error the fetcher issues nothing more and stays busy until the kill. A response with its err bit
set is not checked and stops the fetcher in the same way. READ_ERROR itself is reported by the read
engine. The path has no error of its own and does not look at the err bit.

Both units take ``kill_i`` through their boundary registers and clear every valid flop, queue and pin
count one cycle after it is raised, and read responses that arrive while the registered kill is high
are dropped. Neither unit waits for outstanding reads, because the read engine discards their data.
Both report idle in the second cycle after the kill. The block array must drop its own products in flight
on the same kill.

``idle_o`` is high when the unit holds no work. Both units take the start through their boundary
registers. The fetcher is busy from the second cycle after ``cmd_start_i`` until the last row pointer
is checked and its record accepted, and again while an index request is outstanding. The path is busy
from the second cycle after the start until the last y beat has been handed to the write engine.

Ports
-----

irz_meta_fetch
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - clk_i, rst_ni
     - in
     - logic
     - clock, asynchronous active-low reset
   * - cmd_start_i, cmd_i
     - in
     - logic, irz_cmd_t
     - command start and the dispatched command. Only SPMV starts the fetcher.
   * - kill_i
     - in
     - logic
     - level kill
   * - idle_o
     - out
     - logic
     - no work held, from registered state
   * - err_valid_o, err_o
     - out
     - logic, irz_err_t
     - one-cycle BAD_ROWPTR or BAD_COLIDX event with the entry's address
   * - row_rd_req_valid_o, row_rd_req_ready_i, row_rd_req_o
     - out, in, out
     - irz_rd_req_t
     - RdMetaRow requests
   * - row_rd_rsp_valid_i, row_rd_rsp_ready_o, row_rd_rsp_i
     - in, out, in
     - irz_rd_rsp_t
     - RdMetaRow responses, in order. Ready is high whenever a response can arrive.
   * - idx_rd_req_valid_o, idx_rd_req_ready_i, idx_rd_req_o
     - out, in, out
     - irz_rd_req_t
     - RdMetaIdx requests
   * - idx_rd_rsp_valid_i, idx_rd_rsp_ready_o, idx_rd_rsp_i
     - in, out, in
     - irz_rd_rsp_t
     - RdMetaIdx responses, in order
   * - spmv_row_valid_o, spmv_row_ready_i, spmv_row_o
     - out, in, out
     - irz_spmv_row_t
     - row records, in block row order
   * - spmv_idx_req_valid_i, spmv_idx_req_ready_o, spmv_idx_req_i
     - in, out, in
     - irz_spmv_idx_req_t
     - index requests of the contexts, registered and then passed to RdMetaIdx
   * - spmv_idx_valid_o, spmv_idx_ready_i, spmv_idx_o
     - out, in, out
     - irz_spmv_idx_beat_t
     - checked index beats with the owning context and the valid positions, from a register

``rst_ni`` passes a reset stage of ``UnitResetStages`` (2) flops (irz_rst_stage), which asserts at
once and releases two rising edges after ``rst_ni`` rises. Every flop of the fetcher, the row scan
and the k-merge included, is reset by the staged reset. ``cmd_start_i``, ``cmd_i`` and ``kill_i``
pass a boundary register (irz_cmd_reg), and all logic inside uses its outputs, so the fetcher acts
on a start or a kill one cycle after the command processor raises it and reports idle from the
second cycle after ``kill_i`` rises. The index requests and the index beats each pass a full-rate
registered stage (irz_skid_flush) that a start or kill empties, because the contexts sit on one side
and the read engine on the other. No request is taken in the cycle after ``cmd_start_i``. No output
depends combinationally on an input port.

irz_spmv_path
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - clk_i, rst_ni
     - in
     - logic
     - clock, asynchronous active-low reset
   * - cmd_start_i, cmd_i, kill_i, idle_o
     - in, in, in, out
     - logic, irz_cmd_t, logic, logic
     - common control. Any start clears the path and the gather cache, and SPMV and SPMM make it
       busy.
   * - flag_invalid_o, flag_overflow_o
     - out
     - logic
     - sticky FP flags of the command, valid when the path is idle
   * - row_valid_i, row_ready_o, row_i
     - in, out, in
     - irz_spmv_row_t
     - row records from the fetcher
   * - idx_req_valid_o, idx_req_ready_i, idx_req_o
     - out, in, out
     - irz_spmv_idx_req_t
     - index requests to the fetcher
   * - idx_valid_i, idx_ready_o, idx_i
     - in, out, in
     - irz_spmv_idx_beat_t
     - checked index beats from the fetcher
   * - a_rd_req_valid_o, a_rd_req_ready_i, a_rd_req_o
     - out, in, out
     - NumUnits x irz_rd_req_t
     - RdSpmvA0 to RdSpmvA3 requests, one channel per unit
   * - a_rd_rsp_valid_i, a_rd_rsp_ready_o, a_rd_rsp_i
     - in, out, in
     - NumUnits x irz_rd_rsp_t
     - A responses. Ready is always high.
   * - x_rd_req_valid_o, x_rd_req_ready_i, x_rd_req_o
     - out, in, out
     - 2 x irz_rd_req_t
     - RdGather0 and RdGather1 requests, one beat each
   * - x_rd_rsp_valid_i, x_rd_rsp_ready_o, x_rd_rsp_i
     - in, out, in
     - 2 x irz_rd_rsp_t
     - fill responses, one fill write per cycle (channel 0 first)
   * - cblk_valid_i, cblk_ready_o, cblk_i
     - in, out, in
     - irz_gemm_cblk_t
     - C blocks and row ends of the SPMM drain. The inputs default to idle when left unconnected.
   * - yold_rd_req_valid_o, yold_rd_req_ready_i, yold_rd_req_o
     - out, in, out
     - irz_rd_req_t
     - RdYOld requests, only when beta is not zero. SPMV reads one beat per block row, SPMM old C
       in bursts.
   * - yold_rd_rsp_valid_i, yold_rd_rsp_ready_o, yold_rd_rsp_i
     - in, out, in
     - irz_rd_rsp_t
     - old y responses
   * - spmv_valid_o, spmv_ready_i, spmv_prod_o
     - out, in, out
     - NumUnits x irz_spmv_prod_t
     - products to the block units
   * - spmv_sum_o
     - out
     - NumUnits x RawVecW
     - running sum, SumDelay cycles after the product handshake
   * - spmv_res_valid_i, spmv_res_i
     - in
     - NumUnits x irz_spmv_sum_t
     - new sums, no backpressure
   * - y_wr_valid_o, y_wr_ready_i, y_wr_o
     - out, in, out
     - irz_wr_beat_t
     - y and dense C writes (WrSpmvY), single beats on RegionOut0 with byte strobes

The path registers ``cmd_start_i``, ``cmd_i`` and ``kill_i`` at its boundary (irz_cmd_reg), and
every module inside sees the registered copies, one cycle after the ports. The command constants that
steer the units each cycle (element shift, kb - 1, mb - 1, the edge masks of k and m, and the first
and last beat of y) are loaded into registers by the registered start. No row is taken while the
registered start or kill is high. The reset passes through the path's own reset stage
(irz_rst_stage, ``irz_pkg::UnitResetStages`` flops), which every flop of the path and of its scaling
stage uses, so the path leaves reset on the same edge as every other unit.

The only combinational paths from an input to an output return to the unit on the same link: the row
and index readies depend on the record offered (its block count and context), the drain ready on the
C record offered, and the ready of RdGather1 on the response valid of RdGather0.

The link structs ``irz_spmv_row_t``, ``irz_spmv_idx_req_t``, ``irz_spmv_idx_beat_t`` and
``irz_spmv_rowvec_t`` are defined in irz_pkg.

Throughput budget
-----------------

The SPMV target is measured on an FP32 matrix of 8,192 square from scipy.sparse.random at density
0.5% (seed 82 of the performance case). It has 2,048 block rows and 323,156 blocks (157.8 per block
row). The useful beats are 344,123 (A values 323,156, indices 20,198, row pointers 257, x 512). At
four beats per cycle, 80% of peak allows at most 344,123 / 3.2 = 107,538 cycles, and 85% at most
101,213. With 80,789 blocks per unit, the units must run at about 0.77 blocks per cycle in steady
state for 80% and about 0.85 for a 10% margin. Each limit below is a rate per unit, with the
figures measured in the performance case at the default configuration.

.. list-table::
   :header-rows: 1

   * - Limit, as a rate per unit
     - Before
     - This design
   * - contexts, N B / (B R + S), with B = 157.8 blocks per row, R the cycles from a pick to the next
       pick of the same context and S the cycles a context spends per row without a block to issue
     - N = 16, R = 16.1, S = 853: 0.74
     - N = 32, R = 17.0, S = 957: 1.39
   * - A IDs, 4 ports x quota x 3.92 beats per burst / ID hold
     - 24 IDs held 422 cycles to the client's read: 0.89
     - 24 IDs held 376 cycles to the last beat: 1.00
   * - A reorder slots, 4 ports x slots x 3.92 / slot hold of 452 cycles
     - (slots were the IDs)
     - cap 30: 1.04, shared pool of 98 split over four units: 0.88
   * - index IDs, quota x 45.7 blocks per index burst / ID hold (four ports carry the index bursts
       of four units)
     - 8 IDs held 408 cycles: 0.90
     - 11 IDs held 372 cycles: 1.35
   * - staging, one context covers its slot hold with W words: W / (hold + R) against 1 / R
     - 32 words: 0.073 against 0.062
     - 32 words: 0.068 against 0.059
   * - x reads, one gather read per unit and cycle
     - in the pick path, lost to bank collisions in 3.9% of cycles
     - taken ahead of the pick, 0%

The contexts bound the design before. Their count is doubled, and a context is picked from
registered state only, which adds one cycle to R. Index requests and A requests of contexts with
little in flight (a row start above all) are served first, which holds S near 950 cycles with twice
the contexts competing. The x block of a head entry is read into the unit's x buffer as soon as its
line is filled, which takes the gather bank collisions out of the pick.

The read engine frees an ID at the last beat of its burst and keeps the data in a reorder slot, so
the ID hold no longer contains the wait for in-order return. The ID quotas are unchanged except that
RdMetaIdx takes three IDs from RdMetaRow, whose 257 beats need one. The index tag queue of the
fetcher holds two requests per RdMetaIdx ID, because 32 tags had become the index limit. The
remaining limit is the A slot pool. Its shared part is 98 slots per port, and the four A channels
hold 22.6 slots per port each on average, so they meet the pool's end in bursts.

The stall counts of the performance case, averaged over the four units, are below. A cycle without a
ready context is charged to the context nearest to issuing.

.. list-table::
   :header-rows: 1

   * - Count
     - Before
     - This design
   * - cycles of the case
     - 119,263 (72.1% of peak)
     - 103,695 (83.0% of peak)
   * - products per cycle per unit
     - 0.68
     - 0.78
   * - no ready context, nearest in flight
     - 26.8%
     - 19.7%
   * - output queue full (gather collision)
     - 3.9%
     - 0%
   * - no ready context, nearest waiting for A, x, index or row start
     - 1.3%
     - 1.7%
   * - contexts in flight
     - 10.9
     - 13.3
   * - contexts waiting for A data
     - 0.0
     - 10.5
   * - contexts waiting for the x block
     - 0.0
     - 1.1
   * - contexts waiting for indices
     - 0.5
     - 0.9
   * - contexts at a row start or without a row
     - 3.7
     - 4.7
   * - contexts ready
     - 0.8
     - 1.4
   * - A IDs and slots held per port and unit
     - 18.3 IDs
     - 18.8 IDs, 22.6 slots
   * - cycles an A request waits on its quota or slots
     - 2.1%
     - 5.5%
   * - RdMetaIdx IDs held per port, cycles waiting on the quota
     - 6.1, 17.8%
     - 6.4, 2.5%

Verification
------------

The unit testbench (``dv/unit/spmv``, top spmv_tb) connects both units through the read engine
(irz_rd_engine, with its client channels, per-port ID quotas, shared reorder slots and in-order
return) to four AXI read port models with random latency, ID reordering, R interleaving and AR and R
stalls. It also has a behavioral SpMV array and a write sink that checks every strobe against y. The array model and the expected y are computed from integer-valued data, which is exact in every
type, so the testbench compares every type bit for bit without a rounding model. Rounding of
non-integer data is covered by the top-level tests against the reference model. A second harness
with the default configuration runs the throughput case. The read clients of the other commands are
idle in this testbench, so it leaves out only the traffic that SPMV never meets.

A testbench module bound into every irz_spmv_unit (``dv/tb/irz_tb_spmv_stall.sv``) counts the cycles
of each unit while it holds work. A cycle issues a product, finds the output queue full, or has no
ready context and is charged to the context nearest to issuing, in the order product in flight, A
data, x block, index and row start. It also sums the contexts in each state, which gives the mean
number of contexts per state. Another bound module (``dv/tb/irz_tb_rd_port_use.sv``) counts per read
port the IDs and slots held by the A channels and RdMetaIdx, their hold times and the cycles in which
a request waits on its quota. Both print ``PERF`` lines without a requirement at the end of every
command of 20,000 products or bursts or more, so ``make test`` reports them beside the SPMV case.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Result
   * - 15 functional tests of ``tests.txt`` (test configuration, all four types)
     - pass
   * - throughput, FP32, 8,192 square, 7.7% of blocks present (322,593 blocks), default
       configuration, memory latency 300 to 400 cycles, no stalls
     - 99,703 cycles, 0.809 blocks per cycle per unit
   * - ``spmv_perf_fp32_8192`` at the top level (``make test``)
     - 104,493 cycles, 82.3% of peak read beats useful (R and B after 300 to 400 cycles)

The throughput case of the testbench ran 105,695 cycles with in-order read models before the read
engine was put in. With the read engine, 16 staging words per context and 8 RdMetaIdx IDs it ran
116,981 cycles, near the 116,267 cycles that the top level measured with those limits, so the
testbench now shows the read engine's limits. The top-level figure meets the 80% target and misses
the 85% aim by 3,280 cycles. It took 103,695 cycles before the units had their boundary registers,
which shift by a cycle the order in which rows reach the units. The stall counts point to the A slot pool as the next limit (see
`Throughput budget`_).
