Irurtzun-SpGEMM interface specification
=======================================

Irurtzun-SpGEMM is a sparse linear-algebra engine for matrices stored in 4x4 block-compressed rows
(BCSR4). Software posts 128-byte descriptors into 16 on-chip command rings over APB. The engine picks
one descriptor at a time by weighted round robin, checks it, runs it against memory through four AXI4
read ports and two AXI4 write ports, and writes a 32-byte completion record into the queue's completion
ring in memory. Every result is defined bit for bit, so a result never depends on memory timing or
backpressure.

This document defines everything that can be observed at the ports. It is the reference for the
transaction-level model and the tests.

Ports
-----

The block has one clock and one reset. All ports are synchronous to ``clk_i`` (360 MHz target).

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk_i``
     - in
     - logic
     - clock
   * - ``rst_ni``
     - in
     - logic
     - asynchronous active-low reset, deasserted inside the block through a two-flop synchronizer
       and a two-flop reset stage (see `Reset`_)
   * - ``apb_req_i``
     - in
     - ``apb_req_t``
     - APB4 slave request (PADDR 16 bits, PWDATA 32 bits, PSTRB, PPROT, PSEL, PENABLE, PWRITE)
   * - ``apb_rsp_o``
     - out
     - ``apb_rsp_t``
     - APB4 slave response (PRDATA, PREADY, PSLVERR)
   * - ``axi_rd_req_o[0:3]``
     - out
     - ``axi_rd_req_t``
     - AXI4 read masters: AR channel and RREADY
   * - ``axi_rd_rsp_i[0:3]``
     - in
     - ``axi_rd_rsp_t``
     - ARREADY and R channel
   * - ``axi_wr_req_o[0:1]``
     - out
     - ``axi_wr_req_t``
     - AXI4 write masters: AW and W channels and BREADY
   * - ``axi_wr_rsp_i[0:1]``
     - in
     - ``axi_wr_rsp_t``
     - AWREADY, WREADY and B channel
   * - ``irq_o``
     - out
     - logic
     - level interrupt, registered

The structs are defined in ``irz_pkg`` and are passed to the top as type parameters together with
the configuration parameter ``Cfg``:

.. code-block:: systemverilog

   module irz_spgemm_top #(
     parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg,
     parameter type apb_req_t = irz_pkg::apb_req_t,
     parameter type apb_rsp_t = irz_pkg::apb_rsp_t,
     parameter type rd_req_t = irz_pkg::axi_rd_req_t,
     parameter type rd_rsp_t = irz_pkg::axi_rd_rsp_t,
     parameter type wr_req_t = irz_pkg::axi_wr_req_t,
     parameter type wr_rsp_t = irz_pkg::axi_wr_rsp_t
   ) (
     input  logic     clk_i,
     input  logic     rst_ni,
     input  apb_req_t apb_req_i,
     output apb_rsp_t apb_rsp_o,
     output rd_req_t  axi_rd_req_o[4],
     input  rd_rsp_t  axi_rd_rsp_i[4],
     output wr_req_t  axi_wr_req_o[2],
     input  wr_rsp_t  axi_wr_rsp_i[2],
     output logic     irq_o
   );

The C register header ``sw/include/irz_regs.h`` carries the register map and the descriptor and record layouts.

AXI usage
~~~~~~~~~

Both directions use 64-bit addresses, 512-bit data and 7-bit IDs.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - AxLEN
     - 0 to 3 (1 to 4 beats)
   * - AxSIZE
     - 6 (64-byte beats), every address 64-byte aligned
   * - AxBURST
     - INCR
   * - AxCACHE
     - 0011 (normal, non-cacheable, bufferable)
   * - AxPROT, AxQOS, AxREGION, AxLOCK
     - 0
   * - port of a read
     - address bits [9:8]
   * - port of a write
     - address bit 8

No burst crosses a 256-byte boundary. A read port uses IDs 0 to 127 and can have 128 bursts
outstanding. Responses may come back in any order across IDs, and R beats of different IDs may
interleave. RLAST must arrive on the last beat of each burst. A read ID is issued again only after
the beat with RLAST of its previous burst has been accepted, never less than three cycles after that
beat, and whether or not the data of that burst has been consumed inside the engine. The engine always accepts R and B
responses (RREADY and BREADY can drop only while the block is in reset). A write port can have 128 bursts
outstanding. It merges data writes of one output region that follow each other in address order
inside one 256-byte granule into one burst, so a burst of up to four beats can carry writes that the
block formed one beat at a time. A completion record is always a burst of its own. AWID is chosen by the engine, W beats follow AW order, the W beats of a burst can be
presented before its AW, and B responses may return in any order across IDs. WSTRB marks exactly the bytes that are written. Reads are made in whole beats and can
include bytes outside the arrays that a command names. Such bytes never affect a result.

A response of SLVERR or DECERR on any beat of a read ends the command with READ_ERROR, and on a data
write with WRITE_ERROR. An error response to a completion-record write is described under
`Errors and the error register`_.

Reset
-----

Reset is released in two steps. The synchronizer at the top takes ``rst_ni`` through two flops, and
every unit, the command processor and the read and write engines included, then takes the
synchronized reset through a reset stage of its own of two more flops. All stages have the same
depth, so every unit leaves reset on the same clock edge, the fourth rising edge of ``clk_i`` after
``rst_ni`` rises. Until that edge every AXI valid and ready output is low, PREADY is low and
``irq_o`` is low, and no transfer is accepted. The cycle that follows the fourth edge is the first
cycle after reset. From it on RREADY and BREADY are high, and an APB access whose setup phase is in
that cycle completes as any other access does. An APB access that starts earlier waits with PREADY
low and then completes normally. In every case the access sees the reset values of the register
map. Transactions outstanding on AXI when reset is asserted are abandoned. The
memory system must be reset with the block. Reset clears every queue (no pending descriptor, word mask
0, drop flag 0), so stale contents of the descriptor RAM are never used. Descriptors committed before
a reset are discarded without a record, and a record whose write was outstanding at reset may or may
not have reached memory.

Register map
------------

All registers are 32 bits wide at word-aligned addresses. Global registers sit at 0x0000. Queue q
(0 to 15) has a 256-byte block at 0x1000 + 0x100 q.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - RO
     - 0x495A0100
     - block identifier and version 1.0
   * - 0x004
     - CONFIG
     - RO
     - 0x04240810
     - [7:0] queues (16), [15:8] ring slots (8), [19:16] read ports (4), [23:20] write ports (2), [31:24] block units (4)
   * - 0x008
     - STATUS
     - RO
     - 0
     - [0] busy, high while a dispatched command has not issued its record (aborted pending descriptors never set it), [7:4] its queue, [15:8] its opcode
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - [15:0] completion of queue q, [16] error
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - same bits as IRQ_STATUS
   * - 0x020
     - ERR_STATUS
     - RO
     - 0
     - [0] valid, [7:4] error code, [11:8] queue
   * - 0x024
     - ERR_ADDR_LO
     - RO
     - 0
     - address of the first error, bits [31:0]
   * - 0x028
     - ERR_ADDR_HI
     - RO
     - 0
     - address of the first error, bits [63:32]
   * - 0x02C
     - ERR_CLEAR
     - WO
     - 
     - any write clears ERR_STATUS, ERR_ADDR_LO and ERR_ADDR_HI
   * - 0x040
     - PERF_CYCLES_LO
     - RO
     - 0
     - cycles of the running or last dispatched command, bits [31:0]
   * - 0x044
     - PERF_CYCLES_HI
     - RO
     - 0
     - bits [63:32] of the same count
   * - 0x048
     - PERF_BUSY_LO
     - RO
     - 0
     - block-unit busy cycles of the same command, summed over the four units, bits [31:0]
   * - 0x04C
     - PERF_BUSY_HI
     - RO
     - 0
     - bits [63:32] of the same count

``irq_o`` is the OR of IRQ_STATUS AND IRQ_ENABLE, registered.

Both performance counts are cleared when a command is dispatched (including one that completes as
BAD_DESCRIPTOR) and stop when its record is issued. PERF_CYCLES counts every cycle in between, the
dispatch cycle included. A block unit is busy in a cycle in which it accepts a block or SpMV product,
and in each of the three cycles after it accepts an FP64 block product, so PERF_BUSY / (4 PERF_CYCLES)
is the busy fraction of the block units over the command. SPMV makes one SpMV product per stored A
block, SPMM ceil(n/4) block products per stored A block, and SPGEMM and SYMBOLIC one per (A block,
B block) pair, SYMBOLIC in one cycle whatever its type field. CONVERT, DOT and AXPY make none.
Aborted pending descriptors that never run do not touch the counts. A read of the low word does not
latch the high word, so software reads the high word, the low word and the high word again while a
command runs.

Queue registers
~~~~~~~~~~~~~~~

Offsets are relative to the queue's block.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x00
     - Q_ENABLE
     - RW
     - 0
     - [0] enable
   * - 0x04
     - Q_WEIGHT
     - RW
     - 1
     - [3:0] weight, 1 to 15 consecutive commands per turn. A write whose bits [3:0] are 0 is refused.
   * - 0x08
     - Q_STATUS
     - RO
     - 0
     - [1:0] state (0 DISABLED, 1 ENABLED, 2 HALTED, 3 ABORTING), [8] drop flag, [19:16] pending descriptors (0 to 8), [20] a command of this queue is running
   * - 0x0C
     - Q_CONTROL
     - WO
     - 
     - [0] abort, [1] resume
   * - 0x10
     - Q_DOORBELL
     - WO
     - 
     - any write commits the descriptor in the slot window
   * - 0x14
     - Q_HEAD
     - RO
     - 0
     - [3:0] oldest pending slot, [2:0] index and [3] wrap
   * - 0x18
     - Q_TAIL
     - RO
     - 0
     - [3:0] slot that the window writes, [2:0] index and [3] wrap
   * - 0x1C
     - Q_SEQ
     - RO
     - 0
     - sequence number that the next committed descriptor receives
   * - 0x20
     - Q_CPL_BASE_LO
     - RW
     - 0
     - completion ring base [31:5], bits [4:0] read as 0
   * - 0x24
     - Q_CPL_BASE_HI
     - RW
     - 0
     - completion ring base [63:32]
   * - 0x28
     - Q_CPL_SIZE
     - RW
     - 0
     - [16:0] ring size in records, 0 to 65536
   * - 0x2C
     - Q_CPL_WRITE
     - RO
     - 0
     - [15:0] slot of the next record, advanced at the record's B response
   * - 0x30
     - Q_CPL_READ
     - RW
     - 0
     - [15:0] software's read index, the slot of the oldest record not yet consumed
   * - 0x34
     - Q_WORD_MASK
     - RO
     - 0
     - bit w is set when window word w was accepted since the last doorbell
   * - 0x80 to 0xFC
     - Q_WINDOW
     - WO
     - 
     - descriptor words 0 to 31 of the slot at Q_TAIL

Reads of write-only registers return 0. Every other address in 0x0000 to 0xFFFF is unmapped.

PREADY is held low for at most 16 cycles on any access once the block is out of reset. An access
takes effect in its execute cycle, the third cycle of its access phase.

PSLVERR
~~~~~~~

An access completes with PSLVERR and has no effect, other than the drop flag and the word mask as
stated, in these cases:

* the address is unmapped, or PADDR[1:0] is not 0;
* a write has PSTRB other than 0xF;
* a write to a read-only register;
* a Q_WEIGHT write whose bits [3:0] are 0;
* a window write while the ring holds 8 pending descriptors (the write is dropped and the drop flag is set);
* a doorbell that is refused (see `Committing a descriptor`_);
* a write to Q_CPL_BASE_LO, Q_CPL_BASE_HI or Q_CPL_SIZE while the queue is enabled, halted or aborting,
  or while a command or a record write of the queue is outstanding (descriptors pending and not
  dispatched do not count);
* a Q_CPL_SIZE write above 65536, or a Q_CPL_READ write of a value not below Q_CPL_SIZE (the whole
  32-bit value is compared).

Command queues
--------------

Committing a descriptor
~~~~~~~~~~~~~~~~~~~~~~~

Each queue has a ring of 8 descriptor slots. Software writes the 32 words of a descriptor into the
window, which always addresses the slot at Q_TAIL, in any order, and then writes Q_DOORBELL. An accepted
window write sets its bit in Q_WORD_MASK. A doorbell commits the slot when all four conditions hold:

* Q_WORD_MASK is 0xFFFFFFFF;
* the drop flag is clear;
* fewer than 8 descriptors are pending;
* the queue is not ABORTING.

Committing gives the descriptor the sequence number Q_SEQ, increments Q_SEQ and advances Q_TAIL. Every
doorbell, committed or refused, clears Q_WORD_MASK and the drop flag. A refused doorbell returns
PSLVERR and commits nothing. A descriptor is therefore committed only when all 32 of its words were
written after the previous doorbell, and a retried doorbell after a refusal never commits stale or
mixed words.

A slot becomes free when its descriptor is dispatched or completed as ABORTED. Only then can the window
write it again. The running command works from its own copy, so rewriting its former slot never
affects it.

Queue state
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
   * - DISABLED
     - Q_ENABLE is 0. Descriptors can be committed but are not dispatched.
   * - ENABLED
     - Q_ENABLE is 1 and the queue is neither halted nor aborting.
   * - HALTED
     - a record of the queue with a status other than OK or ABORTED was issued. The halt is set when
       the record is issued, so no further descriptor of the queue is dispatched after it. Pending
       descriptors wait.
   * - ABORTING
     - an abort is in progress

ABORTING takes precedence over HALTED, which takes precedence over the enable bit. A resume (Q_CONTROL
bit 1) clears the halt. It has no effect in other states. Clearing Q_ENABLE stops further dispatch
from the queue but never affects its running command.

Abort
~~~~~

Writing Q_CONTROL bit 0 puts the queue into ABORTING. When both bits are written together, the abort
takes effect and the resume is ignored. A descriptor counts as running from its dispatch until its
record is issued. If a command of the queue is running and its record has not been issued yet, the
command is killed and completes as ABORTED. If the abort finds it still being checked, it completes as
ABORTED without starting. Then every pending descriptor of the
queue completes as ABORTED, in ring order, without being run and without any memory access other than
its record. The queue then leaves ABORTING, its halt is cleared, and it is ENABLED or DISABLED by
Q_ENABLE. Commands of other queues are not affected, other than waiting while the aborted command drains.
A command that has already stopped on an error (READ_ERROR, WRITE_ERROR, BOUNDS, BAD_ROWPTR,
BAD_COLIDX) and is draining when the abort arrives keeps its error status, because the error decided
its outcome first. An abort written while the queue's command is about to complete, or within a few
cycles of the error response that stops it, can find its outcome already decided. That command then
keeps its own status, and which of the two outcomes occurs for such a race is free.

Arbitration
~~~~~~~~~~~

A queue is eligible when it is ENABLED, has a pending descriptor and has a free slot in its completion
ring (see `Completion ring`_). The engine runs one command at a time. When it is free it picks the next
queue by weighted round robin. It keeps a pointer p to the last queue served and a count c. If queue
p is still eligible and c is below its weight, p is served again and c increments. Otherwise the first
eligible queue after p in circular order (p+1, p+2, ..., p) is served, p moves to it and c becomes 1.
After reset p is 15 and c is exhausted, so the first search starts at queue 0. A weight change takes
effect at the next decision. Pending aborts whose queue has a free completion slot are processed
before the next dispatch. An abort that waits for ring room does not hold up the other queues.

A dispatched descriptor is checked first (see `Descriptor check`_). A bad descriptor completes as
BAD_DESCRIPTOR with no memory access other than its record. The next command starts once the previous
command's record has been issued.

Completion ring
~~~~~~~~~~~~~~~

Every committed descriptor receives exactly one record. Records of a queue are written to consecutive
slots of its completion ring at Q_CPL_BASE + 32 slot, in completion order. A record is written only
after every data write of its command has received its B response. Q_CPL_WRITE advances at the
record's own B response, and the queue's IRQ_STATUS bit is set at that time if the descriptor's
interrupt flag is set or the status is not OK. That time is the end of the second cycle after the
record's B handshake, or the end of the cycle after that of the previously issued record if this is
later, so records take effect one at a time in issue order, and a record whose B response comes
first waits for every record issued before it.

The ring has flow control so that an unread record is never overwritten. With W = Q_CPL_WRITE plus the
records issued but not yet acknowledged, and R = Q_CPL_READ, the ring holds (W - R) mod size records and
has size - 1 - ((W - R) mod size) free slots. A descriptor is dispatched, or completed as ABORTED, only
when its queue has a free slot, which it keeps until its record is written. A queue whose ring is full
is skipped by arbitration, and an abort waits in ABORTING until slots free up. A ring smaller than 2
never has a free slot. Writing Q_CPL_BASE_LO, Q_CPL_BASE_HI or Q_CPL_SIZE resets Q_CPL_WRITE and
Q_CPL_READ to 0 and the phase to 1. An abort of a queue that has pending descriptors and a completion
ring smaller than 2 stays in ABORTING until reset, because the ring registers cannot be written while
the queue is aborting.

Each record carries a phase bit. It is 1 for the first pass through the ring, 0 for the second, and
so on, so software can also find new records without reading Q_CPL_WRITE.

Descriptor
----------

A descriptor is 32 little-endian 32-bit words. Words 0 to 7 are common.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [7:0]
     - opcode: 1 SPMV, 2 SPMM, 3 SPGEMM, 4 SYMBOLIC, 5 CONVERT, 6 DOT, 7 AXPY
   * - 0
     - [11:8]
     - type: 0 FP64, 1 FP32, 2 BF16, 3 INT8
   * - 0
     - [31:16]
     - tag, copied to the record
   * - 1
     - [0]
     - interrupt on completion
   * - 1
     - [1]
     - CONVERT direction: 0 CSR to BCSR4, 1 BCSR4 to CSR
   * - 2
     - 
     - m, rows (elements)
   * - 3
     - 
     - k, columns of A and rows of B (elements)
   * - 4
     - 
     - n, columns of B and C (elements), ncols for SPMM
   * - 5
     - 
     - ldb, leading dimension of dense B in elements
   * - 6
     - 
     - ldc, leading dimension of dense C in elements
   * - 7
     - 
     - reserved

Words 8 to 31 hold 64-bit fields, low word first. Their use depends on the command. A dash marks an
ignored field.

.. list-table::
   :header-rows: 1

   * - Words
     - SPMV
     - SPMM
     - SPGEMM
     - SYMBOLIC
     - CONVERT
     - DOT
     - AXPY
   * - 8-9
     - A rowptr
     - A rowptr
     - A rowptr
     - A rowptr
     - source rowptr
     - 
     - 
   * - 10-11
     - A colidx
     - A colidx
     - A colidx
     - A colidx
     - source colidx
     - 
     - 
   * - 12-13
     - A values
     - A values
     - A values
     - 
     - source values
     - 
     - 
   * - 14-15
     - A nnzb
     - A nnzb
     - A nnzb
     - A nnzb
     - source nnz
     - 
     - 
   * - 16-17
     - x
     - B (dense)
     - B rowptr
     - B rowptr
     - 
     - x
     - x
   * - 18-19
     - 
     - 
     - B colidx
     - B colidx
     - 
     - y
     - 
   * - 20-21
     - alpha
     - alpha
     - B values
     - 
     - 
     - 
     - alpha
   * - 22-23
     - beta
     - beta
     - B nnzb
     - B nnzb
     - 
     - 
     - 
   * - 24-25
     - y
     - C (dense)
     - C rowptr
     - P
     - destination rowptr
     - result
     - y
   * - 26-27
     - 
     - 
     - C colidx
     - 
     - destination colidx
     - 
     - 
   * - 28-29
     - 
     - 
     - C values
     - 
     - destination values
     - 
     - 
   * - 30-31
     - 
     - 
     - cap (blocks)
     - 
     - cap (blocks or elements)
     - 
     - 

For FP32, BF16 and INT8, alpha and beta are taken from their low word (binary32, binary32 and int32).
For FP64 they are binary64. DOT and AXPY use m as the vector length. The dimensions used by each
command are m and k (SPMV, CONVERT), m, k and n (SPMM, SPGEMM, SYMBOLIC) and m (DOT, AXPY). SPMM also
uses ldb and ldc.

Descriptor check
~~~~~~~~~~~~~~~~

A dispatched descriptor completes as BAD_DESCRIPTOR, with no memory access other than its record,
when any of these holds:

* the opcode is not 1 to 7;
* the type is above 3, for every opcode other than SYMBOLIC (see `SYMBOLIC`_);
* a dimension the command uses is 0 or above 2^31;
* SPMM with ldb or ldc below n;
* A nnzb, B nnzb, the CSR source nnz or cap is above 2^32;
* an array is misaligned, also when the array has 0 bytes. Row pointers must be 8-byte aligned,
  column indices 4-byte aligned, BCSR4 values and every dense vector or matrix (x, y, dense B,
  dense C) 64-byte aligned, CSR values aligned to their element size and the DOT result 8-byte
  aligned;
* an operand array or an output region (both below) extends past address 2^64 - 1.

Reserved words and bits are ignored.

Operand arrays
~~~~~~~~~~~~~~

The arrays that a command reads follow from its descriptor as listed below. An array of 0 bytes
(nnz of 0) has no extent. Every other array must lie below address 2^64, that is base + bytes - 1
must not exceed 2^64 - 1, or the descriptor check fails. Here nnz is A nnzb or the CSR source nnz,
kb = ceil(k/4), and e and o are the element sizes of `Output regions`_.

.. list-table::
   :header-rows: 1

   * - Command
     - Arrays and their sizes in bytes
   * - SPMV
     - A rowptr 8 (mb + 1), A colidx 4 nnz, A values 16 e nnz, x e k, and y m o when beta is not zero
   * - SPMM
     - A rowptr, colidx and values as for SPMV, dense B ((k - 1) ldb + n) e, and dense C
       ((m - 1) ldc + n) o when beta is not zero
   * - SPGEMM
     - A rowptr, colidx and values as for SPMV, B rowptr 8 (kb + 1), B colidx 4 (B nnzb), B values
       16 e (B nnzb)
   * - SYMBOLIC
     - A rowptr 8 (mb + 1), A colidx 4 nnz, B rowptr 8 (kb + 1), B colidx 4 (B nnzb)
   * - CONVERT to BCSR4
     - source rowptr 8 (m + 1), source colidx 4 nnz, source values e nnz
   * - CONVERT to CSR
     - source rowptr 8 (mb + 1), source colidx 4 nnz, source values 16 e nnz
   * - DOT
     - x e m, y e m
   * - AXPY
     - x e m, y m o

Output regions
~~~~~~~~~~~~~~

The output regions of a command follow from its descriptor. Nothing outside them is ever written.
Writes inside them follow the command definitions below. Bytes of a region that a command does not
define are left unchanged. Here mb = ceil(m/4), o is the output element size (8 for FP64, 4 otherwise),
e is the input element size (8, 4, 2, 1) and the block sizes are 16 o and 16 e.

.. list-table::
   :header-rows: 1

   * - Command
     - Regions
   * - SPMV, AXPY
     - y: m o bytes
   * - SPMM
     - C: ((m - 1) ldc + n) o bytes
   * - SPGEMM
     - C rowptr: 8 (mb + 1), C colidx: 4 cap, C values: 16 o cap
   * - SYMBOLIC
     - P: 8 (mb + 1)
   * - CONVERT to BCSR4
     - rowptr: 8 (mb + 1), colidx: 4 cap, values: 16 e cap
   * - CONVERT to CSR
     - rowptr: 8 (m + 1), colidx: 4 cap, values: e cap
   * - DOT
     - result: 8 bytes

Every data write burst is checked against its region before its AW is issued. A burst is refused when
one of its beats has a strobed byte outside the region, or has no strobed byte and none of its 64
bytes inside the region. A refused burst issues no AW and no W beat, waits for no B response and is
not counted among the command's writes, and the command ends with BOUNDS at the address of the burst's
first beat. No AW is therefore issued for a beat that lies wholly outside the region. The descriptor
check keeps every region inside the address space, so this check is a safety net that a correct
design never triggers, and BOUNDS cannot be provoked at the ports.

Reads
~~~~~

Reads are made in whole 64-byte beats. The table below gives, for each command, the entries that it
must read. A beat that holds a byte of such an entry is a must-read beat. Every other beat of a
256-byte granule that holds a byte of one of the command's operand arrays is a may-read beat, which
the command may or may not read, depending on memory timing. No other beat is read. For SPMM the
dense B beats outside the must-read set are never read (see `SPMM`_).

.. list-table::
   :header-rows: 1

   * - Command
     - Must-read entries
   * - SPMV
     - A row pointers, column indices and values whole, the x elements 4 K to 4 K + 3 below k for
       every block column K of a stored A block, and y whole when beta is not zero
   * - SPMM
     - A row pointers, column indices and values whole, the elements B(r, c) with c below n and r
       from 4 K to 4 K + 3 and below k for every block column K of a stored A block, and C(i, j)
       with i below m and j below n when beta is not zero
   * - SPGEMM
     - A row pointers and column indices whole, entries K and K + 1 of B's row pointers and the
       column indices and value blocks of B row K for every block column K of a stored A block, and
       every A value block whose B row holds at least one block
   * - SYMBOLIC
     - as for SPGEMM without any value block
   * - CONVERT
     - the source row pointers, column indices and values whole, except, for BCSR4 to CSR, value
       beats that hold only rows at or beyond m, which are may-read beats
   * - DOT, AXPY
     - x and y whole

The must-read set applies to a command that would complete as OK or OVERFLOW. An SLVERR or DECERR
response on a must-read beat ends the command with READ_ERROR, or with another error that the command
meets (see `Status codes`_). An error response on a may-read beat ends the command with READ_ERROR
when the beat is read, and has no effect when it is not, so both outcomes are correct. An A value
block of SPGEMM whose B row is empty, for example, may be read or not.

Completion record
-----------------

A record is 32 bytes, written as one 64-byte beat with 32 strobed bytes.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 
     - sequence number of the descriptor
   * - 1
     - [15:0]
     - tag
   * - 1
     - [19:16]
     - status
   * - 1
     - [23:20]
     - opcode [3:0]
   * - 1
     - [24]
     - invalid flag
   * - 1
     - [25]
     - overflow flag
   * - 1
     - [31]
     - phase
   * - 2-3
     - 
     - count
   * - 4-5
     - 
     - result
   * - 6-7
     - 
     - error address

Unused bits are 0. Count is the number of C blocks written or required (SPGEMM), structural C blocks
(SYMBOLIC), and blocks or CSR nonzeros written or required (CONVERT). It is 0 for other commands and
for every status other than OK and OVERFLOW. Result holds the DOT result (see `DOT`_) for OK and
OVERFLOW and is 0 otherwise. The error address is that of the error (see `Status codes`_) and 0 for OK, OVERFLOW,
ABORTED and BAD_DESCRIPTOR.

The invalid and overflow flags are sticky over the command. Invalid is raised by an operation with a
signaling NaN operand, by an infinity times zero (also when the addend is a NaN), and by the addition
of infinities of opposite sign. Overflow is raised when a rounded result overflows. Inexact and
underflow are not reported. INT8 commands never raise a flag. Flags are only defined for OK and
OVERFLOW and are 0 for ABORTED and BAD_DESCRIPTOR, but may be set for the other statuses.

Status codes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Raised when
     - Error address
   * - 0
     - OK
     - the command completed
     - 0
   * - 1
     - BAD_DESCRIPTOR
     - the descriptor check failed
     - 0
   * - 2
     - READ_ERROR
     - a read returned SLVERR or DECERR
     - ARADDR of the burst
   * - 3
     - WRITE_ERROR
     - a data write returned SLVERR or DECERR
     - AWADDR of the burst
   * - 4
     - BOUNDS
     - a write would have left its output region
     - address of the refused burst
   * - 5
     - BAD_ROWPTR
     - a row pointer array does not start at 0, decreases, or does not end at the nnz of the descriptor
     - address of the offending entry
   * - 6
     - BAD_COLIDX
     - a column index is not below the column count (block columns for BCSR4, k for CSR), or the
       indices of a row are not strictly increasing
     - address of the offending index
   * - 7
     - OVERFLOW
     - the output needs more than cap blocks or elements
     - 0
   * - 8
     - ABORTED
     - the queue was aborted
     - 0

For BAD_ROWPTR the offending entry is entry 0 when it is not 0, entry i+1 when it is below entry i,
and the last entry when it differs from the nnz. For BAD_COLIDX it is the index that is out of range
or not above its predecessor in the row. Row pointers and column indices are checked as they are
read. A's row pointers and indices are read whole. B's are checked only for the rows that A
references. For a referenced B row K, entries K and K+1 of B's row pointers are checked (entry 0
against 0, entry kb against B nnzb, and entry K+1 against entry K and against B nnzb), together with
the row's indices. When a command meets several errors, the status and address of one of them are reported,
and which one is free. After any status other than OK and OVERFLOW, the contents of the command's
output regions are undefined, but nothing outside them has been written.

Errors and the error register
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

ERR_STATUS keeps the first error since it was last cleared, with its code, queue and address. The
errors are the statuses BAD_DESCRIPTOR, READ_ERROR, WRITE_ERROR, BOUNDS, BAD_ROWPTR and BAD_COLIDX,
and code 9 (RECORD_ERROR) of a record write that receives SLVERR or DECERR, with the record's
address. Each is captured at the record's B response, at the time given in `Completion ring`_, and
also sets IRQ_STATUS bit 16 then, whether or not ERR_STATUS already held an error. A record that
received an error response still advances Q_CPL_WRITE, and it does not set the queue's completion
bit. When a record with an error status also
receives an error response, ERR_STATUS keeps the command's error, not RECORD_ERROR.

Memory formats
--------------

All multi-byte values are little-endian.

BCSR4
~~~~~

An m x k matrix has mb = ceil(m/4) block rows and kb = ceil(k/4) block columns. The row pointer array
has mb + 1 unsigned 64-bit entries, the first 0 and the last nnzb. Block row I holds blocks
rowptr[I] to rowptr[I+1] - 1. The column index array holds one unsigned 32-bit block column per block,
strictly increasing within a row. The value array holds one block of 16 elements per block, row-major
(element (i, j) of the block at position 4 i + j), blocks contiguous from a 64-byte aligned base. Edge
blocks of a dimension that is not a multiple of 4 contain padding elements (rows at or beyond m,
columns at or beyond k). Padding elements of an input never affect an output element or a flag.
Padding elements of a BCSR4 output are written as +0 (0 for INT32).

CSR
~~~

The row pointer array has m + 1 unsigned 64-bit entries, the first 0 and the last nnz. The column index
array holds unsigned 32-bit element columns, strictly increasing within a row. The value array holds
one element per nonzero.

Dense
~~~~~

A dense vector is contiguous from a 64-byte aligned base. A dense matrix is row-major with its leading
dimension in elements. Element (r, c) of B is at B + e (r ldb + c), of C at C + o (r ldc + c).

Types
~~~~~

.. list-table::
   :header-rows: 1

   * - Type
     - A, B, x element (e bytes)
     - accumulate and output (o bytes)
     - block in / out
   * - FP64
     - binary64 (8)
     - binary64 (8)
     - 128 / 128
   * - FP32
     - binary32 (4)
     - binary32 (4)
     - 64 / 64
   * - BF16
     - bfloat16 (2), widened exactly to binary32
     - binary32 (4)
     - 32 / 64
   * - INT8
     - int8 (1)
     - int32 (4), two's-complement wrap
     - 16 / 64

Numerics
--------

Every output element is one chain. It starts at +0 (0 for INT8) and applies s = fma(a, b, s), rounded
to nearest even, for every stored product in ascending k: block column ascending, then kk = 0 to 3
inside the block. A product whose k lies in padding is skipped and the chain passes through unchanged.
For INT8 each step is s = s + a b in 32-bit two's-complement arithmetic. Subnormal inputs and results
are kept. A NaN result is always the canonical quiet NaN (0x7FC00000 for binary32,
0x7FF8000000000000 for binary64). Zero signs follow IEEE 754 under round-to-nearest-even, so a chain
that cancels exactly gives +0.

SPMV and SPMM finish each output element from its chain s. When beta is zero (+0 or -0, or 0 for
INT8), y = alpha s rounded once, which is fma(alpha, s, -0), and the old output is never read.
Otherwise y = fma(alpha, s, beta y_old), where beta y_old is rounded first. INT8 computes alpha s +
beta y_old in 32-bit wrap arithmetic. DOT is one chain over the whole vector in ascending index.
AXPY computes y = fma(alpha, x, y) for each element. BF16 elements are widened exactly to binary32
before use, and alpha, beta and every sum are binary32.

Because the order of every chain is fixed by the data, results are bit-exact under any memory timing.

Commands
--------

SPMV
~~~~

y = alpha A x + beta y for an m x k BCSR4 matrix A, x of k elements (input type) and y of m elements
(output type). Element i of y is finished from the chain over the stored blocks of block row floor(i/4)
with a = A(i, kcol) and b = x[kcol]. A row with no blocks gives s = +0. Exactly the m elements of y are
written. SPMV reads A, x, and y when beta is not zero.

SPMM
~~~~

C = alpha A B + beta C for an m x k BCSR4 matrix A, a dense k x n matrix B (input type, leading
dimension ldb) and a dense m x n matrix C (output type, leading dimension ldc). Element (i, j) uses the
chain over row i of A with b = B(kcol, j). Exactly the elements with i below m and j below n are
written. Bytes between rows (ldc above n) are unchanged.

Only rows of B that A's stored blocks reference and that lie below k are read, and of each such row
only the beats that hold an element of columns below n. A read error elsewhere in B's address range
can therefore never be reported.

SPGEMM
~~~~~~

C = A B for an m x k BCSR4 matrix A and a k x n BCSR4 matrix B, giving an m x n BCSR4 matrix C of
output type. Block (I, J) of C exists structurally when some stored A(I, K) meets a stored B(K, J).
Element (i, j) of such a block is the chain over K ascending among those pairs, kk = 0 to 3, with
a = A(i, kk) and b = B(kk, j). A block whose elements inside the matrix are all zero (either sign, or 0
for INT32) is dropped. The kept blocks of each block row are written in ascending column order as C's
column indices and values, and C's row pointers are written for every block row (mb + 1 entries).
Count is the number of kept blocks.

When the count exceeds cap, the first cap blocks are written with their indices, the row pointers are
still written in full (so the last entry is the required count), and the command completes as OVERFLOW
with count set to the required count. Values and indices beyond cap are not written.

SYMBOLIC
~~~~~~~~

SYMBOLIC computes the structure of A B without values. It writes P, an array of mb + 1 64-bit entries
with P[0] = 0 and P[I+1] = P[I] + the number of structural blocks of C block row I, as defined for
SPGEMM, before any drop of zero blocks. Count is P[mb]. SYMBOLIC reads only row pointers and column
indices. Its count is an upper bound of the SPGEMM count for the same operands.

SYMBOLIC has no type. Its type field (word 0 bits [11:8]) is ignored, so every value from 0 to 15
passes the descriptor check and gives the same P, count and reads.

CONVERT
~~~~~~~

CSR to BCSR4 (word 1 bit 1 clear) converts an m x k CSR matrix into BCSR4 of the same type. A block
exists when it contains at least one stored CSR entry, including a stored zero, and its other elements
are +0 (0 for INT8). BCSR4 to CSR (bit 1 set) writes, for each element row in order, the elements of
the row's blocks in ascending column, skipping padding columns and every element equal to zero (+0 or
-0 for floating point, 0 for INT8). A NaN is kept. Values are copied bit for bit. Cap limits the
output in blocks (to BCSR4) or elements (to CSR), with OVERFLOW as for SPGEMM. Count is the number of
blocks or elements of the full output.

DOT
~~~

DOT computes the chain over i from 0 to m - 1 with a = x[i] and b = y[i], both of input type, and
writes the result as 8 bytes at the result address: binary64 for FP64, and for the other types the
binary32 or int32 result in the low 4 bytes with the high 4 bytes 0. The record's result field holds
the same 8 bytes.

AXPY
~~~~

AXPY computes y[i] = fma(alpha, x[i], y[i]) for i below m, with x of input type and y of output type.
Each element of y is read before it is written.

Ordering
--------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - APB window or doorbell writes to any queue while a command runs
     - allowed. The running command uses its own copy of its descriptor.
   * - Q_WEIGHT or Q_ENABLE written while commands are pending
     - takes effect at the next arbitration decision
   * - doorbell against abort of the same queue
     - a doorbell accepted before the abort write is aborted with the rest. A doorbell while the queue
       is ABORTING is refused.
   * - abort against the end of the queue's running command
     - free (see `Abort`_)
   * - records against data writes
     - a record is written only after every data write of its command has its B response
   * - records of consecutive commands
     - issued in completion order. The next command can start once the previous record is issued.
       A record is issued when it enters the write engine's record register, so the next command's
       first requests can precede its AW and records on the two write ports can reach memory out of
       slot order, but on its own port a record goes ahead of every later data write.
   * - SPMV or SPMM with beta not zero, AXPY
     - every output element is read before it is written by the same command
   * - an input array that overlaps an output region (other than the in-place cases above), or output
       regions that overlap each other
     - the results are undefined. The command still completes and writes nothing outside its regions.
   * - two commands on the same memory
     - commands run one at a time, and a command starts after the previous one's data writes have
       their B responses
   * - DOT with x and y on the same array
     - allowed, both are only read
   * - ERR_CLEAR write and an error capture in the same cycle
     - the new error is kept
   * - IRQ_STATUS write-one-to-clear and a set of the same bit in the same cycle
     - the bit stays set

Kill, drain and the completion bound
------------------------------------

An error (READ_ERROR, WRITE_ERROR, BOUNDS, BAD_ROWPTR, BAD_COLIDX) or an abort of the running command
kills the command. The kill takes effect no later than the third cycle after the execute cycle of
the abort write, the sixth cycle after an R beat with SLVERR or DECERR, or the fourth cycle after
such a B beat of a data write. No request is formed for the command from that cycle on. Requests
formed before it still leave: at most one AR per read port behind the one presented in that cycle,
and the bursts a write port has committed with their W beats (at most eight AWs a port). No other
request of the command is presented in or after that cycle. The engine waits for every outstanding R
and B response, discards read data and then writes the record. A command's record write (AWVALID of
the record) is asserted at most 4,096 cycles after the last R or B handshake of the command's data
traffic, or after its dispatch when it made no data access. The bound excludes cycles in which a
write port holds AWREADY or WREADY low while the record waits for it.
