Format converter
================

The format converter (irz_convert) runs CONVERT in both directions. It holds two independent units
with the same port list. irz_convert_bcsr converts CSR to BCSR4, and irz_convert_csr converts BCSR4 to
CSR. The wrapper passes ``cmd_start_i`` to one of them, chosen by descriptor word 1 bit 1
(``irz_pkg::FlagToCsrBit``), and only when the opcode is CONVERT. It keeps that bit from the last
convert start (reset to CSR to BCSR4) and uses it to select the outputs, the read responses and the
write readies of the started unit. A unit that is not started stays idle and drives every valid low.
``idle_o`` is the AND of both idle flags.

The file list is ``rtl/convert/irz_convert.f``. It also names irz_out_pack (the index and row pointer
packers) and irz_meta_rowptr, which BCSR4 to CSR reuses.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - clock and asynchronous active-low reset
   * - ``cmd_start_i``, ``cmd_i``
     - in
     - logic, irz_cmd_t
     - command start pulse and the dispatched command, held until the next start
   * - ``kill_i``
     - in
     - logic
     - level, held until ``idle_o`` is high
   * - ``idle_o``
     - out
     - logic
     - low from the second cycle after a start until the command has finished or been killed
   * - ``err_valid_o``, ``err_o``
     - out
     - logic, irz_err_t
     - one-cycle error event, BAD_ROWPTR or BAD_COLIDX with the address of the entry
   * - ``rd_req_valid_o``, ``rd_req_ready_i``, ``rd_req_o``
     - out, in, out
     - 2 x irz_rd_req_t
     - read requests on RdConvert0 (index 0) and RdConvert1 (index 1)
   * - ``rd_rsp_valid_i``, ``rd_rsp_ready_o``, ``rd_rsp_i``
     - in, out, in
     - 2 x irz_rd_rsp_t
     - read data of the two channels, in request order
   * - ``wr_valid_o``, ``wr_ready_i``, ``wr_o``
     - out, in, out
     - 2 x irz_wr_beat_t
     - write beats on WrConvert0 (write port 0) and WrConvert1 (write port 1)
   * - ``count_o``
     - out
     - logic [63:0]
     - blocks or elements of the full output, held until the next start
   * - ``cap_overflow_o``
     - out
     - logic
     - ``count_o`` is above cap, held until the next start

``rst_ni`` passes through the converter's reset stage (``irz_rst_stage``,
``irz_pkg::UnitResetStages`` flops), and every flop of both directions is reset by its output, so the
converter leaves reset two cycles after ``rst_ni`` rises, on the same edge as every other unit. The
start, the command and kill enter through ``irz_cmd_reg`` in irz_convert, and both directions take
them only from there, so each acts one cycle after the command processor raises it and the command
stays in that register until the next start. Values that control every cycle and are derived from the
command, such as the row pointer count m + 1, the last block row and the rows of the edge block row,
are registered when the command starts. The cap of BCSR4 to CSR is met by a sticky flag set by the
first element past cap, not by a compare of the count. No input reaches an output in the same cycle.

CSR to BCSR4
------------

The conversion reads the four element rows of a block row as four independent streams, merges them
by block column and writes one block per cycle. Nonzeros of one element row are never gathered
before a block is formed, so a row of any length streams through fixed buffers.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - irz_convert_bcsr
     - top of the direction, error capture, halt and idle
   * - irz_convert_bcsr_rowptr
     - row pointer stream, checks and element-row ranges
   * - irz_convert_bcsr_walk
     - burst walker over one byte range, with credits for its buffer
   * - irz_convert_bcsr_lane
     - one element-row lane: row queue, index and value walkers and buffers, extractor and index
       checks
   * - irz_convert_bcsr_rdch
     - request arbiter, order queue and response routing of one read channel
   * - irz_convert_bcsr_merge
     - four-way merge by block column into block records
   * - irz_convert_bcsr_write
     - count and cap, row pointer, index and value packers
   * - irz_convert_bcsr_vpack
     - value packer, which feeds four write queues
   * - irz_convert_bcsr_wport
     - one write port: its two value queues, its arbiter and its output queue (two instances)
   * - irz_convert_bcsr_pkg
     - lane entry and block record types

Row pointers
~~~~~~~~~~~~

The m + 1 source row pointers are read on RdConvert0 in bursts of up to 4 beats inside a 256-byte
granule, against an 8-beat buffer. One entry is checked per cycle. Entry 0 must be 0, no entry may be
below its predecessor and entry m must equal the source nnz. Each entry from 1 on gives the range of
one element row, which goes to lane (row mod 4). Once an entry exceeds nnz, no further range is
issued, and the walk continues until the entry that breaks a rule. A range therefore never reaches
past the index or value arrays. When m is not a multiple of 4, the lanes above the last element row
receive empty ranges, so every lane closes the last block row.

Lanes
~~~~~

Lane r handles element rows r, r + 4, r + 8 and so on. It queues up to 8 row ranges. Two walkers read
the ranges of the queue in order, one for the column indices (RdConvert0) and one for the values
(RdConvert1). Each walker splits its range into bursts of up to 4 beats that end at a granule
boundary or at the end of the range, and it issues a burst only when the beats are free in its own
buffer. A returning beat therefore always has room, and a lane whose buffer is full never holds up
data for another lane or for the row pointers. Both buffers of a lane are 64-beat ``irz_fifo_ram``
instances, eight in all (32 KB of 1R1W RAM). The index walker reserves at most 32 of its 64 beats.
This limits the entries that can wait behind the last read, so the time from the last read response
to idle stays well inside the completion bound.

The extractor takes a range after both walkers have passed it. It forms one entry per cycle from the
head index beat and the head value beat, selects the value by the element size and releases a beat
after its last entry or at the end of the row. After the last entry of a row it issues a row end
marker, and an empty row gives only the marker. The entry is then checked. A column at or above k,
or not above the previous column of the same row, raises BAD_COLIDX with the address of that index.
The checked entries wait in a 4-entry queue for the merge.

Merge
~~~~~

The merge starts a step when every lane presents an entry or a row end marker. It compares the block
columns of the lanes pairwise, so the lanes holding the smallest block column are found with one
comparator level. Each of those lanes gives up one entry, which is placed at element 4 r + (column
mod 4) of the open block. When the smallest column equals that of the open block, the entries join
it. Otherwise the open block is sent on and a new block opens with the other elements at zero. When
every lane presents a row end marker, the open block is sent with the block row end and all markers
are taken. A block row without entries gives a record with the row end alone. Because each lane gives
at most one entry per step, a block with several entries in one lane takes several cycles, and a
block with at most one entry per lane takes one.

Writes
~~~~~~

The writer takes one block record per cycle. Row pointer entry 0 is written at the start and entry
I + 1 (the running block count) at the end of block row I. Block n is written only while n is below
cap, its index at ``c_colidx + 4 n`` and its values at ``c_values + 16 e n``. Row pointers are always
written in full, ``count_o`` counts every block and ``cap_overflow_o`` is set once a block arrives
with no room left. Every write is a single-beat burst with exact strobes, so nothing outside the three
regions is written.

.. list-table::
   :header-rows: 1

   * - Array
     - Region
     - Packing
   * - row pointers
     - RegionOut0
     - 8 entries per beat through irz_out_pack
   * - block columns
     - RegionOut1
     - 16 entries per beat through irz_out_pack
   * - values
     - RegionOut2
     - FP32 one beat per block, FP64 two beats per block, BF16 two and INT8 four blocks per beat

Each beat goes to the write port named by address bit 8, on WrConvert0 for port 0 and WrConvert1
for port 1. The value packer feeds four queues, one per port and address bit 6, so the two beats of
an FP64 block always enter different queues in the same cycle. Each port (irz_convert_bcsr_wport)
holds its two value queues, picks round-robin among them and the head beats of the index and row
pointer packers that target it, and holds a 2-beat output queue. A stalled port therefore stops only the beats that target it, and the other port keeps
draining until the packer's next beat needs the stalled one.

Errors, kill and reset
~~~~~~~~~~~~~~~~~~~~~~

The first BAD_ROWPTR or BAD_COLIDX is reported once on ``err_valid_o``. Row pointer errors take
precedence over index errors found in the same cycle, and the lowest lane is reported among index
errors. An error, or a read response with ``err`` set, halts the unit in the next cycle. No new
read is granted, the walkers, extractors, merge and writer stop, and beats already in the write
output queues are still offered. The read engine reports READ_ERROR itself. The unit then waits for
``kill_i``, which takes effect one cycle after it rises and clears every valid flag, buffer pointer
and credit counter in one cycle, so ``idle_o`` rises in the cycle after the kill takes effect. Read data that arrives during the kill is
accepted and dropped. A reset clears the same state, and no RAM is swept.

Sizes
~~~~~

.. list-table::
   :header-rows: 1

   * - Structure
     - Size
   * - row pointer buffer
     - 8 beats
   * - row range queue, per lane
     - 8 ranges
   * - index buffer, per lane
     - 64 beats, 32 of them issued as credits
   * - value buffer, per lane
     - 64 beats
   * - order queue, per read channel
     - 32 bursts
   * - checked entry queue, per lane
     - 4 entries
   * - merge to writer queue
     - 2 block records
   * - value write queues
     - 4 queues of 4 beats
   * - write output queue, per port
     - 2 beats

Throughput
~~~~~~~~~~

At low density nearly every nonzero makes its own block, so the merge and the FP32 value beats run
at one block per cycle. The extra cycle per block row for the row end markers costs about 0.6% at
the density of the requirement. The index and value reads of a row cost about 3.5 beats per channel
for 41 nonzeros, well inside one beat per cycle.

Every write is a single-beat burst, and each port carries about 0.5 beats per cycle at this rate.
Value beats of one port follow each other in address order, so the write port merges most of them into
bursts of up to four beats (doc/wr_engine.rst, Merging), and its 128 outstanding bursts cover the rate
at a B latency of 300 to 400 cycles.

CSR to BCSR4 verification
-------------------------

The unit testbench (``dv/unit/convert``, top convert_tb) drives irz_convert with two in-order
read models of 300 cycles latency plus up to 100 cycles of jitter and a two-port write sink. It builds
each CSR source in the testbench, computes the expected BCSR4 image from the format definitions and
compares every strobed byte. It also checks that every read beat lies in a source array, that every
request stays in its granule, that every write lies in its region on the port named by address bit 8,
and that every defined byte is written. The testbench plays the command processor. It raises kill
after an error event, a read error response or an abort, and then runs a clean command on the same
unit.

.. list-table::
   :header-rows: 1

   * - Test
     - Contents
   * - ``convert_types``
     - all four types on a 37 x 29 matrix, a 1 x 1 matrix and fully dense small matrices, and a start
       of another opcode, which must leave every valid low
   * - ``convert_edges``
     - empty matrix, empty block rows, k = 2^31 and 2^31 - 3 with indices within 256 of k, rows of
       up to 700 entries, four rows of one block per entry (INT8 and FP64), cap short by 7, cap 0,
       cap short by 1 and cap exact
   * - ``convert_stalls``
     - 24 random matrices of random type and size, random cap, request, response and write stalls
   * - ``convert_short_latency``
     - the same with a memory latency of 1 to 7 cycles
   * - ``convert_errors``
     - BAD_ROWPTR at entry 0, after an entry above nnz, and at entry m, BAD_COLIDX for a column at k or
       above and for a repeated column, a read error response, aborts after 5 and 600 cycles and a
       reset in mid-command, each followed by a clean conversion
   * - ``convert_perf_fp32``, ``convert_perf_fp64``
     - 8,192 square matrix with 335,544 uniformly placed nonzeros (density 0.5%), no stalls

The read error test also checks that at most one request per channel, the one already offered,
is accepted after the halt. Every test without write stalls checks that idle follows the last read
response within 4,096 cycles.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Result
   * - 7 tests of ``tests.txt``
     - pass
   * - ``types``, ``edges``, ``stalls`` and ``errors`` with seeds 20 to 45 and varied stall rates and
       latencies
     - pass
   * - FP32, 8,192 square, density 0.5%, 323,330 blocks, from start to idle
     - 328,640 cycles, 1.021 nonzeros per cycle
   * - FP64, same matrix size and density, 323,374 blocks
     - 334,443 cycles, 1.003 nonzeros per cycle
   * - cycles from the last read response to idle, largest over the tests without write stalls
     - 1,049 (one block per entry, INT8, four rows of about 1,500 entries)

The figures are from the unit testbench, whose memory model returns each channel in order with
no port contention and whose write sink accepts one beat per cycle on each port. They do not include
the read and write engines. Placement and routing of the converter have not been run. Its synthesis
results are given in the build and check flow document (Synthesis, Results).

BCSR4 to CSR
------------

irz_convert_csr converts a BCSR4 source into CSR when CONVERT is started with descriptor word 1 bit 1
set. It walks every block row once for each of its element rows. A pass over element row i = 4I + r
re-reads the column indices of block row I and element row r of each of its blocks, then writes the
non-zero elements of that row in ascending column order. Indices and values are requested ahead of
the pass that uses them, and the emit pipeline takes one block per cycle when its data is buffered.
The unit has the port list of irz_convert and ignores a start for any other command.

Structure
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - irz_convert_csr
     - start, RdConvert0 sharing, write port routing, idle
   * - irz_convert_csr_core
     - pass stage, burst requesters, response buffers and emitter
   * - irz_meta_rowptr
     - source row pointers, their checks and one row record per block row
   * - irz_convert_csr_pass
     - element rows of each block row, fetch ranges and the pass queue
   * - irz_convert_csr_req
     - burst requests of one stream against the credits of its buffer (two instances)
   * - irz_convert_csr_emit
     - pass walk, index checks, zero and padding filter, compaction, cap, output addresses
   * - irz_convert_csr_pack
     - write beats with byte strobes for one output array, whose region is an input (three
       instances)

Channels
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Channel
     - Use
   * - RdConvert0
     - source row pointers and source column indices
   * - RdConvert1
     - source values
   * - WrConvert0
     - every output beat whose address bit 8 is clear
   * - WrConvert1
     - every output beat whose address bit 8 is set

Row pointer requests take RdConvert0 ahead of index requests. A 72-entry order queue records the
source of every RdConvert0 burst, and the responses are steered by its head and popped on the last
beat. Each read channel has an output register that holds a request until the read engine takes it.

Passes
~~~~~~

irz_meta_rowptr reads the mb + 1 row pointers, checks each entry against a_nnz before it is used and
issues one record (block row, first block, block count) per block row. irz_convert_csr_pass turns a
record into one pass per element row below m, so the last block row has m mod 4 passes when m is not
a multiple of 4 and padding rows are never walked. A pass is pushed into three queues at once: the
index requester, the value requester and the emitter.

.. list-table::
   :header-rows: 1

   * - Type
     - Value beats of a pass over blocks p to q
     - Bytes of the beat holding element row r of block b
   * - FP64
     - beats 2b + r/2 for b = p to q, one single-beat request each
     - 32 (r mod 2) to 32 (r mod 2) + 31
   * - FP32
     - beats p to q
     - 16 r to 16 r + 15
   * - BF16
     - beats p/2 to q/2
     - 32 (b mod 2) + 8 r to 32 (b mod 2) + 8 r + 7
   * - INT8
     - beats p/4 to q/4
     - 16 (b mod 4) + 4 r to 16 (b mod 4) + 4 r + 3

Beat numbers count 64-byte beats from a_values, and divisions round down. Index beats cover bytes
a_colidx + 4p to a_colidx + 4q + 3. Both requesters issue bursts of up to 4 beats that end inside
their 256-byte granule, one burst per cycle, and move to the next pass in the same cycle as the last
burst of the current one. A burst is issued only when its beats fit in the free credits of its
buffer, so every response has a place and neither channel can block the other.
A pass over an empty block row issues no request.

Emit pipeline
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - walk
     - takes the head pass, selects the block's index from the index beat and element row r from the
       value beat, pops each beat after its last block. An empty pass yields only a row end.
   * - check
     - BAD_COLIDX checks, element columns 4J + c at or beyond k dropped, zeros dropped
   * - compact
     - kept elements moved to the low slots, running count, cap, output addresses, row pointer entry
   * - pack
     - entries merged into open beats of the three arrays

An element is dropped when it is +0 or -0 (FP64, FP32, BF16) or 0 (INT8). A NaN is kept. Values are
copied bit for bit. Row pointer entry 0 is written at the start and entry i + 1 with the running
count when pass i ends. The stages hold together while any packer refuses its entry.

Elements beyond cap are counted but their indices and values are not written. Row pointers are
written in full. count_o is the full element count and cap_overflow_o is count_o > cap, both held
until the next start.

Writes
~~~~~~

Each packer keeps one open beat. An entry of up to 4 elements (16 bytes of indices, 4e bytes of
values, or one 8-byte row pointer) is shifted to its byte offset. The three packers are one module
with a 32-byte entry port, and the narrower entries are zero-extended. When it reaches the last byte of
the open beat, the beat is queued with its strobes and the rest of the entry opens the next beat.
The open beats are flushed once the last row end has passed. Every beat is a single-beat burst with
region 0 (row pointers), 1 (indices) or 2 (values). A beat goes to WrConvert0 or WrConvert1 by its
address bit 8. Each write channel takes row pointers first, then indices, then values.

Errors and kill
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Condition
     - Reaction
   * - row pointer entry 0 not 0, an entry below its predecessor, the last entry not a_nnz
     - BAD_ROWPTR with the entry's address (irz_meta_rowptr)
   * - an entry above a_nnz
     - no further block row is issued, and a later entry raises BAD_ROWPTR
   * - a block column at or above kb, or not above its predecessor in the block row
     - BAD_COLIDX with the index's address, raised in the check stage of the first pass
   * - a read response with err set
     - no further request is issued and no further element is emitted. The read engine reports
       READ_ERROR.

After an error the unit stops, stays busy and waits for kill. In the first cycle in which the
registered kill is high every queue, buffer, credit count and open beat is cleared, valid outputs drop
and idle_o rises in the next cycle.
Read data still owed is dropped by the read engine.

Sizes
~~~~~

.. list-table::
   :header-rows: 1

   * - Structure
     - Size
     - Implementation
   * - value buffer
     - 256 beats of 64 bytes
     - irz_fifo_ram, 16 fakeregfile 128x64
   * - index buffer
     - 64 beats of 64 bytes
     - irz_fifo_ram, 8 fakeregfile 64x64
   * - pass queue
     - 64 passes of 128 bits
     - irz_fifo_ram, 2 fakeregfile 64x64
   * - row pointer buffer
     - 8 beats
     - inside irz_meta_rowptr
   * - RdConvert0 order queue
     - 72 entries of 1 bit
     - flops

Throughput
~~~~~~~~~~

There is no requirement for this direction. The emitter takes one block per cycle, so a pass of n
blocks takes n cycles when its data is buffered. With a long memory latency the rate is set by the
value buffer. At most 256 value beats are in flight or buffered, so a latency of L cycles delivers
about 256 / L beats per cycle. FP32 and FP64 use one beat per block, BF16 one per two blocks and INT8
one per four. FP64 also issues one burst per block, and the read engine's 48 IDs per port allow 192
of them in flight. The bench measured the figures below on a 1,024 x 1,024 matrix with
about 20 blocks per block row and 10% non-zero elements in each block.

.. list-table::
   :header-rows: 1

   * - Case
     - Memory
     - Blocks per cycle
     - Elements per cycle
   * - FP32 (csr_rate_fp32)
     - 300 to 400 cycles
     - 0.632
     - 0.254
   * - FP64 (csr_rate_fp64)
     - 300 to 400 cycles
     - 0.481
     - 0.198
   * - FP32 (csr_rate_short_latency)
     - 1 to 4 cycles
     - 0.997
     - 0.401

Blocks are counted once per pass, so a block row of n blocks and 4 element rows counts 4n.

Verification
~~~~~~~~~~~~~

The unit testbench in dv/unit/convert_csr drives irz_convert_csr with two in-order read channel models
(random latency and stalls, up to 192 bursts outstanding, one error burst on request) and two write
sinks with random backpressure. The expected row pointers, indices, values, count and flag are
computed in the testbench from the specification. The read models fail any beat outside the three
source arrays, and the sinks fail any strobed byte outside its region, a byte written twice and a beat
on the wrong port. For error cases the testbench accepts only an error that the reference model
lists for the same source and then kills the command. Every case with a fault is followed by a clean
case on the same unit.

.. list-table::
   :header-rows: 1

   * - Test
     - Purpose
   * - csr_random_fp64, _fp32, _bf16, _int8
     - random sizes up to 70 x 90, random density, cap above, at and below the count
   * - csr_edges
     - k of 2^31 and 2^31 - 3 with block columns near kb - 1, bases near the top of the address
       space, tiny matrices, empty matrices, cap of 0
   * - csr_dense_small
     - every block present and no zero elements
   * - csr_long_rows
     - block rows of up to 525 blocks, longer than both buffers
   * - csr_bad_rowptr, csr_bad_colidx
     - each kind of malformed row pointer and index
   * - csr_read_error
     - an error response on a random source beat
   * - csr_kill_mid, csr_reset_mid
     - kill or reset at a random cycle of a command. After the reset the next command starts in the
       first cycle out of reset.
   * - csr_slow_memory, csr_busy_sink
     - latency of 100 to 400 with 40% stalls, and 80% write backpressure
   * - csr_rate_fp32, csr_rate_fp64, csr_rate_short_latency
     - throughput figures above

Before the cases, each test starts CONVERT to BCSR4, SPMV and SPGEMM and checks that the unit stays
idle with no request or write.
