Command processor
=================

The command processor (``irz_cmd_proc``) holds the APB register file and the 16 descriptor rings,
picks the next descriptor by weighted round robin, checks it, starts the datapath, waits for the
datapath to drain and hands one completion record per committed descriptor to the write engine. It
runs one descriptor at a time. The behaviour seen at the APB port, in the records and at
``irq_o`` is defined in the interface specification. This page describes how the block is built.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``irz_cmd_apb``
     - APB transfer sequence, address decode, global registers (interrupts, error register), read
       multiplexer, read-modify-write of window words into the descriptor RAM
   * - ``irz_cmd_queue``
     - one queue (16 instances): enable, weight, halt, abort, word mask, drop flag, head, tail,
       sequence counter, completion ring pointers and reservations
   * - ``irz_cmd_seq``
     - dispatch sequence: arbitration (``irz_wrr_arb``), descriptor fetch, check hand-off, start,
       run, kill and record hand-off
   * - ``irz_cmd_check``
     - five-stage descriptor check and output region table
   * - ``irz_cmd_record``
     - record address and layout, record channel, queue of issued records waiting for their B
       response
   * - ``irz_cmd_pkg``
     - sizes, state encodings and the record payloads

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``apb_req_i``, ``apb_rsp_o``
     - in, out
     - APB4 slave of the block
   * - ``irq_o``
     - out
     - registered OR of IRQ_STATUS and IRQ_ENABLE
   * - ``cmd_start_o``
     - out
     - one-cycle pulse when a checked descriptor starts
   * - ``cmd_o``
     - out
     - descriptor, queue, sequence number, mb, kb, nb and region table, stable from
       ``cmd_start_o`` until the record is issued
   * - ``kill_o``
     - out
     - level, from the first error event or abort until the units are seen idle
   * - ``units_idle_i``
     - in
     - AND of the idle outputs of every unit
   * - ``err_valid_i``, ``err_i``
     - in
     - error events of the units; the first kills the command and the lowest index wins a tie
   * - ``flag_invalid_i``, ``flag_overflow_i``, ``count_i``, ``result_i``, ``cap_overflow_i``
     - in
     - command results, sampled when the command is seen idle
   * - ``perf_busy_i``
     - in
     - number of block units busy in the cycle, summed into PERF_BUSY
   * - ``rec_valid_o``, ``rec_ready_i``, ``rec_o``
     - out, in, out
     - record write to the write engine's record channel
   * - ``rec_done_i``, ``rec_err_i``
     - in
     - B response of a record, in issue order

The block takes ``rst_ni`` through its own reset stage (``irz_rst_stage``, ``UnitResetStages``
flops), as every other unit does, so it leaves reset on the same edge as the datapath. Every flop of
the block is reset from the stage.

The status inputs (``units_idle_i``, ``err_valid_i``, ``err_i``, the two flags, ``count_i``,
``result_i``, ``cap_overflow_i`` and ``perf_busy_i``) are registered at the boundary, and the
sequencer and the performance counters see them one cycle late. The record channel, its B
response and the APB port are not registered. No output of the block depends combinationally on
an input, and ``cmd_start_o``, ``cmd_o`` and ``kill_o`` come straight from flops. Every unit takes
them through its own boundary register (``irz_cmd_reg``), so a unit sees the start and the kill one
cycle after this block raises them.

Parameters are ``Cfg``, the APB types, ``NumErrSources`` (4 at the top) and ``OpcodeMask``, in
which bit n set means that opcode n is accepted. The top keeps the default, which accepts opcodes 1
to 7, and the unit testbench clears bits to test the check. The register map fixes 16 queues of 8 slots, and
elaboration stops if ``Cfg`` asks for other numbers.

Descriptor RAM
--------------

The rings are one 16 KB ``irz_ram_sp`` of 512 rows by 256 bits, so a descriptor is four rows. The
row address is queue (4 bits), slot (3 bits) and row (2 bits), and word w of a descriptor sits in
row w/8 at bits 32 (w mod 8). The RAM has no write mask, so a window write reads the row in the
execute cycle of the APB transfer and writes the merged row in the next cycle. The APB port has
priority on the RAM and the descriptor fetch waits for free cycles.

A slot that is being fetched can never be written. The head is advanced only after the last row of
the descriptor has been read, and the window writes the tail slot, which equals the head only when
the ring is empty (nothing to fetch) or full (window writes are dropped).

APB timing
----------

An access is captured in the first cycle of its access phase, decoded in the next cycle and
executed in the third. Accesses complete with PREADY in the fourth cycle of the access phase and
accepted window writes in the fifth. Every side effect of an access, including a doorbell and the
PSLVERR decision, happens in its execute cycle. PSLVERR cases that depend only on the address, the
strobes and the access direction are decoded in ``irz_cmd_apb``. Cases that depend on queue state
are decided in the queue's own ``irz_cmd_queue``.

Queue state
-----------

Head and tail are 4-bit pointers (slot index and wrap), so the pending count is their difference.
The sequence number of the oldest pending descriptor is Q_SEQ minus the pending count, so no
sequence number is stored per slot. The word mask has one bit per window word and is cleared by
every doorbell, together with the drop flag. A doorbell commits only with a full mask, a clear drop
flag, fewer than 8 pending descriptors and no abort in progress.

Each queue counts its reservations (``inflight_q``): descriptors that were chosen for dispatch or
for an aborted record and whose record has no B response yet. The count rises when the sequencer
chooses the queue and falls at the B response. The completion ring has room when

    ((Q_CPL_WRITE - Q_CPL_READ) mod size) + reservations + 1 < size

which is computed without a modulo because both pointers are below the size. The result is
registered (``ring_free_q``), so it lags the pointers by one cycle. Two decisions of the sequencer
are always more than two cycles apart, so a reservation is always seen by the next decision.

Record slots are taken from a second pointer (``issue_slot_q`` and its phase), which advances when
a record is issued. Q_CPL_WRITE advances at the B response and is the register that software reads.
Both pointers are reset with Q_CPL_READ when the ring is programmed, which is only allowed with no
reservation.

Dispatch sequence
-----------------

.. list-table::
   :header-rows: 1

   * - State
     - Action
   * - ``SeqIdle``
     - choose an aborting queue with a pending descriptor and ring room (lowest index first), or
       else the arbiter's grant; reserve a record slot
   * - ``SeqFetch``
     - read four rows (one for an aborted descriptor), then advance the head
   * - ``SeqCheck``
     - wait for the check; an abort or a bad descriptor goes to the record without a start
   * - ``SeqRun``
     - ``cmd_start_o`` in the first cycle; wait for the settle count, then for the registered idle
   * - ``SeqKill``
     - ``kill_o`` high until the registered idle is seen after the settle count, which restarts
       when the kill rises
   * - ``SeqRecord``
     - hand the record to ``irz_cmd_record`` and wait until it is issued

The state of a queue is a level, so an abort that arrives at any time before the record is built
turns the running descriptor into ABORTED. An abort seen during the fetch or the check completes
the descriptor without a start. The first error event wins over a later abort and the other way
round. A record that is already offered on the record channel keeps its status.

The queue's halt flag is set when a record with a status other than OK or ABORTED is issued, which
is before the next decision. A queue leaves ABORTING when it has no pending descriptor and the
sequencer holds none of its descriptors, which also clears its halt.

A dispatch costs about 14 cycles before ``cmd_start_o`` (decision, four RAM reads, five check
stages). Once the settle count has run out, ``rec_valid_o`` rises in the fourth cycle after the
first cycle in which ``units_idle_i`` is high.

Settle count
------------

The sequencer does not trust the units' idle until ``StartSettle`` (4) cycles after
``cmd_start_o`` or after the rise of ``kill_o``. A unit sees the start in the cycle after
``cmd_start_o`` through its boundary register and can be busy at the earliest in the cycle after
that. The status register adds one more cycle, so the registered idle reflects the command from the
third cycle on, so a count of three is exact and the fourth cycle is a spare. The same count runs
from the rise of ``kill_o``, so the idle that ends a kill is sampled only after every unit has seen
the kill, and a kill lasts at least five cycles. With a count of two the unit testbench, whose stub
datapath sits behind the same boundary register as a unit, sees records of commands that are still
running.

Descriptor check
----------------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - opcode, type, dimension, count and alignment checks; 16 x 16 partial products of m ldc and
       k ldb; base minus one of every region and operand array
   * - 2
     - middle partial sums; region and operand sizes that are shifts of m, k, mb, kb, nnz or cap
   * - 3
     - m ldc and k ldb
   * - 4
     - SPMM sizes ((m - 1) ldc + n) o of C and ((k - 1) ldb + n) e of dense B
   * - 5
     - limits as base - 1 + size in 68 bits; a carry past bit 63 is a bad descriptor
   * - out
     - bad flag, region table, mb, kb, nb

The operand arrays are checked in six slots, one per descriptor address field that names an input.
Their sizes follow the operand table of the interface specification.

.. list-table::
   :header-rows: 1

   * - Slot
     - Field
     - SPMV
     - SPMM
     - SPGEMM, SYMBOLIC
     - CONVERT
     - DOT
     - AXPY
   * - 0
     - A rowptr
     - 8 (mb + 1)
     - 8 (mb + 1)
     - 8 (mb + 1)
     - 8 (m + 1) or 8 (mb + 1)
     - 
     - 
   * - 1
     - A colidx
     - 4 nnz
     - 4 nnz
     - 4 nnz
     - 4 nnz
     - 
     - 
   * - 2
     - A values
     - 16 e nnz
     - 16 e nnz
     - 16 e nnz (SPGEMM)
     - e nnz or 16 e nnz
     - 
     - 
   * - 3
     - B rowptr
     - x, e k
     - dense B
     - 8 (kb + 1)
     - 
     - x, e m
     - x, e m
   * - 4
     - B colidx
     - 
     - 
     - 4 (B nnzb)
     - 
     - y, e m
     - 
   * - 5
     - B values
     - 
     - 
     - 16 e (B nnzb) (SPGEMM)
     - 
     - 
     - 

The y of SPMV and AXPY and the old C of SPMM are their output regions and are checked as such.

Every stage has at most one 64-bit adder per slot. The region table is placed in ``cmd_o.region`` in this
order.

.. list-table::
   :header-rows: 1

   * - Command
     - Region 0
     - Region 1
     - Region 2
   * - SPMV, AXPY
     - y
     - unused
     - unused
   * - SPMM
     - C
     - unused
     - unused
   * - SPGEMM
     - C rowptr
     - C colidx
     - C values
   * - SYMBOLIC
     - P
     - unused
     - unused
   * - CONVERT
     - destination rowptr
     - destination colidx
     - destination values
   * - DOT
     - result
     - unused
     - unused

A region of size 0 (cap of 0) is marked not valid. A region's limit is its last byte. The valid bits
of the table are reset, so no region is valid before the first command has been checked.

SYMBOLIC has no type. The check accepts any type field on it, and ``cmd_o.desc.dtype`` carries FP32
for SYMBOLIC whatever the descriptor holds. Every unit takes the type from ``cmd_o`` and none decodes
the opcode for it, so the row scan, the k-merge, the block array, the B cache and the accumulator
always agree on the FP32 layout and on the 4-byte H.

Records and interrupts
----------------------

The record stage takes the queue's ring base and issue slot, adds 32 times the slot in the next
cycle and then offers the record. The record is offered only when the queue of issued records has
room (8 entries), so a B response always finds its entry. Each entry holds the queue, the status,
the interrupt flag, the error address and the record address. At the B response the entry sets the
queue's completion bit (interrupt flag or a status other than OK, and no record error), sets the
error bit for an error status or a record error, and offers the error to the error register. A
command error is kept in preference to the record error of the same record. An error captured in
the cycle of an ERR_CLEAR write is kept.

Count and result are passed only for OK and OVERFLOW and are 0 otherwise. The flags are 0 for
ABORTED and BAD_DESCRIPTOR and are sampled at the end of the kill for the other error statuses.

Implementation results
----------------------

The cells, area and worst setup slack of ``make synth TOP=irz_cmd_proc`` are given in the build and
check flow document (Synthesis, Results). Its layout, of its blocks and of the whole unit, is
described in the same document (Layout, Layout results).

Verification
------------

The unit testbench is in ``dv/unit/cmd_proc`` (top ``cmd_proc_tb``). It contains an APB host, a
stub datapath and a record sink. The stub takes its plan from reserved word 7 of each descriptor
(run length, error source, code and delay, same-cycle ties, a late second error, cap overflow and
flags), so the expected record of every descriptor follows from the descriptor alone. The stub sees
the start, the command and the kill through an ``irz_cmd_reg``, as a unit does, so it is busy at the
earliest in the second cycle after ``cmd_start_o``. The record
sink has random ready, in-order B responses with random latency and injected record errors. A
software model consumes records through Q_CPL_WRITE and Q_CPL_READ and checks the phase bit. A
second ``irz_cmd_check`` with every opcode present is compared against a model of the check list.
The checks are written from the interface specification.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``reset_values``
     - reset value of every register, an access that waits through the reset stage, and one whose
       setup phase is in the first cycle after the stage, which completes in the usual four cycles
   * - ``apb_errors``
     - every PSLVERR case and that a refused access has no effect
   * - ``wrr_mixed_weights``
     - dispatch order of 128 descriptors per phase against a model of the arbitration rule, three
       phases with weight changes
   * - ``full_ring_drop_flag``
     - writes to a full ring, the drop flag and the refused doorbell
   * - ``retry_rejected_doorbell``
     - retried doorbells after a half-dropped and an all-dropped descriptor
   * - ``completion_ring_flow``
     - a ring of 8 that is never read holds 7 records, an abort waits for ring room
   * - ``abort_running_queue``, ``abort_pending_queue``, ``abort_doorbell_race``
     - aborts of running, pending, halted and empty queues, abort with resume, aborts racing
       doorbells while other queues run
   * - ``halt_resume_after_error``
     - halt on error, OVERFLOW and BAD_DESCRIPTOR, resume
   * - ``interrupts_and_enables``
     - interrupt bits, enables, W1C, record errors, exact ``irq_o`` timing
   * - ``error_register_first_error``
     - first error kept, clear, ties, late errors, RECORD_ERROR
   * - ``bad_descriptor_checks``
     - each check reachable with SPMV through the whole block, region and operand arrays against
       the top of memory
   * - ``descriptor_check_all_opcodes``
     - 6,000 random descriptors of every opcode against the check model, operand arrays included
   * - ``descriptor_check_operand_bounds``
     - every operand slot of SPMM, SPGEMM, SYMBOLIC, CONVERT, DOT and AXPY with its array ending
       exactly at 2^64 - 1 and one beat past it, and SYMBOLIC with type fields 0, 3, 4 and 15
   * - ``random_traffic``
     - random traffic, errors, aborts, record errors and backpressure
   * - ``reset_mid_traffic``
     - reset with commands, records and B responses in flight, then new traffic

Every record is checked when it is issued: sequence number, slot, phase, tag, opcode, status,
flags, count, result and error address. Every reset checks that no output is active and that no
region of ``cmd_o`` or of the descriptor check is valid. Assertions cover the APB protocol, one
record per committed descriptor, the kill and idle handshakes and the record channel.
