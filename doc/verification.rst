Verification
============

The top-level testbench (``irz_tb``) places ``irz_spgemm_top`` with ``IrzDefaultCfg`` between
behavioral models of everything outside the block: an APB4 host, four AXI4 read memories, two AXI4
write memories and an interrupt sink. One sparse memory is shared by every port. A test is a case
directory of three text files (``mem.txt``, ``script.txt`` and ``expect.txt``). Expected values come
from the Python reference model, or are written by hand from the interface specification for the
directed cases, and never from the design.

Testbench structure
-------------------

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/tb/irz_tb.sv``
     - clock, reset window, the block, the models, the reset and completion-bound monitors
   * - ``dv/tb/irz_tb_host.sv``
     - APB4 host, script runner, record poller, expectation checks, watchdog, interrupt sink
   * - ``dv/tb/irz_tb_csr_check.sv``
     - order checks of SPGEMM and SYMBOLIC outputs, fed from the APB and AXI write ports
   * - ``dv/tb/irz_tb_region_check.sv``
     - check of every write address against the declared output regions and completion rings
   * - ``dv/tb/irz_tb_axi_rd.sv``
     - AXI4 read memory for one read port, with its protocol assertions
   * - ``dv/tb/irz_tb_axi_wr.sv``
     - AXI4 write memory for one write port, with its protocol assertions
   * - ``dv/tb/irz_tb_pkg.sv``
     - shared memory, error injection tables, ring table, settings, text parsing, random generator
   * - ``dv/tb/irz_tb.vlt``
     - lint waivers of the testbench
   * - ``dv/tb/files.f``
     - file list, design list first

The clock has no timescale of its own, and all figures below are in clock cycles. Every random
choice comes from a per-model xorshift generator seeded from ``+seed``, so a run repeats exactly from
its seed and its Verilator seed.

Models
------

Shared memory
~~~~~~~~~~~~~

The memory is an associative array of 64-byte beats keyed by beat address. ``mem.txt`` loads it at
time 0, and beats that were never written read as zero. Writes apply WSTRB byte by byte when the W
beat is accepted. Read data is taken when the R beat is presented, so a read that is overtaken by a
write to the same beat returns the new data. Memory contents survive a reset.

Read memory
~~~~~~~~~~~

Each read port accepts a burst when ARREADY is high and schedules it for a random cycle between the
latency and the latency plus the jitter. Every cycle one due burst is picked at random for the next R
beat, so bursts of different IDs complete out of order and their beats interleave. Bursts of one ID
are served in order. RLAST marks the last beat of each burst. ARREADY and RVALID are dropped at random
with the stall probability. A beat whose address is listed by ``rd_err`` or ``rd_decerr`` returns
SLVERR or DECERR, and each such beat uses up one count of the entry. The read memories count the
bursts that they accept, and each keeps the largest number of its bursts outstanding at once, which
the host prints at the end of the run.

Write memory
~~~~~~~~~~~~

Each write port accepts AW bursts and matches W beats to them in AW order. WREADY is only raised
while an accepted AW still waits for beats, which AXI4 allows. A burst is answered on B after the
write latency plus a random jitter, and due responses of different IDs are returned in random order.
AWREADY, WREADY and BVALID are dropped at random with the stall probability. A hold set by
``wr_hold`` keeps AWREADY and WREADY of one port low for a given number of cycles from the port's
next data AW handshake, while B responses go on. A burst that touches a
beat listed by ``wr_err`` receives SLVERR. Its data is still written, so a record that received an
error can be read back by the host.

An AW whose address falls in a completion ring that the host programmed is taken as a record write.
The record checks and the completion bound rely on this, so a case must not place data inside a ring.
Every other accepted AW counts as a data request.

Output region checker
~~~~~~~~~~~~~~~~~~~~~

``irz_tb_region_check`` keeps, from the APB port, the output regions of every committed descriptor
(as the interface specification computes them from the descriptor) and the completion rings. A
descriptor's regions are dropped when its record is written. While AWVALID is high on either write
port, every 64-byte beat of the burst must share at least one byte with a completion ring or with an
output region of a descriptor that is still outstanding, whatever its strobes. A violation fails the
run through the concurrent assertion ``aw_in_region``. The running command cannot be told apart from
the pending ones at the ports, so a write into the region of another outstanding descriptor is not
caught here. The guard beats of every case catch it instead.

Host
~~~~

The host drives APB4 with PPROT 0, PSTRB 0xF on writes and 0 on reads. It runs ``script.txt`` line by
line. The first line after a reset starts its access in the cycle in which ``rst_ni`` rises, which
is still inside the reset window, and ``delay 4`` after the reset puts the setup phase of the next
access in the first cycle after reset. While the script waits in
``wait_records`` or ``wait_idle``, a second process polls Q_CPL_WRITE of every queue whose ring holds
at least two records. Records are not consumed at other times, so a case can fill a completion ring
on purpose. For each new slot it reads the record from memory,
checks it against ``expect.txt`` and finally writes Q_CPL_READ. The script has priority on the bus.
The host never clears IRQ_STATUS by itself.

.. list-table:: Script actions
   :header-rows: 1

   * - Action
     - Behavior
   * - ``cpl q base size``
     - writes Q_CPL_BASE_LO, Q_CPL_BASE_HI and Q_CPL_SIZE, each expecting OKAY
   * - ``weight q w``
     - writes Q_WEIGHT and expects PSLVERR for 0, OKAY for 1 to 15 and either above 15
   * - ``irqen mask``
     - writes IRQ_ENABLE
   * - ``post q w0 .. w31``
     - writes the 32 window words in order and the doorbell, each expecting OKAY
   * - ``post_expect_err q w0 .. w31``
     - same, window responses unchecked, the doorbell must return PSLVERR
   * - ``no_access_begin``, ``no_access_end``
     - the second fails when a data request (an AR, or an AW outside the completion rings) was
       accepted since the first
   * - ``enable q``, ``disable q``
     - writes Q_ENABLE
   * - ``abort q``, ``resume q``
     - writes Q_CONTROL bit 0 or bit 1
   * - ``wait_records q n``
     - waits until n records of queue q were consumed since the start of the case
   * - ``wait_idle``
     - polls STATUS and every Q_STATUS until nothing is busy or pending
   * - ``delay n``
     - waits n cycles
   * - ``rd_err addr [n]``, ``rd_decerr addr [n]``
     - the next n reads of the beat (all when n is absent) return SLVERR or DECERR
   * - ``wr_err addr [n]``
     - the next n write bursts touching the beat receive SLVERR
   * - ``wr_hold port n``
     - holds AWREADY and WREADY of the write port low for n cycles after its next data AW handshake
   * - ``stall rd wr``
     - sets the stall percentages of the read and write memories (``+rd_stall``, ``+wr_stall``)
       from this line on
   * - ``apb_write addr data err [strb]``
     - one write with the expected PSLVERR, PSTRB 0xF unless given
   * - ``apb_read addr data mask err``
     - one read with the expected PSLVERR and data under the mask
   * - ``reset n``
     - holds ``rst_ni`` low for n cycles while the host owns the bus
   * - ``perf_begin name``, ``perf_end name beats target``
     - prints ``PERF`` with the cycles between the two lines and fails below the target ratio
   * - ``perf_busy name target [busy]``
     - reads PERF_CYCLES and PERF_BUSY (high, low, high), prints ``PERF`` with the busy fraction
       PERF_BUSY / (4 PERF_CYCLES) as its ratio, fails below the target percentage and, when busy is
       given, unless PERF_BUSY equals it
   * - ``perf_busy_aim name aim [busy]``
     - as ``perf_busy``, but prints the aim percentage beside the ratio and never fails on it
   * - ``perf_rate name count [target]``
     - reads PERF_CYCLES, prints ``PERF`` with count / PERF_CYCLES as a rate per cycle and, when a
       target is given, fails below it
   * - ``irq_expect v``
     - checks ``irq_o``
   * - ``arm name rd addr``, ``arm name wr addr``, ``arm name rec q``, ``arm name rderr``,
       ``arm name aw port``
     - starts watching for the next R handshake of a beat, W handshake of a data beat, record AW
       of queue q, R beat with an error response, or data AW handshake of a write port
   * - ``wait_event name n [limit]``
     - waits until the armed event has occurred and then until n cycles after it. An event that
       has not come within limit cycles (200,000 unless given) is reported and the script goes on.

Writes accepted by ``apb_write`` update the host's view of IRQ_ENABLE, IRQ_STATUS, the completion
ring registers and the doorbell count, so rings can also be programmed with raw writes. A reset
forgets every ring, the interrupt model and the descriptor sequence numbers, while the record count
of each queue keeps running from the start of the case.

Interrupt sink
~~~~~~~~~~~~~~

The sink counts rising edges of ``irq_o``. The host keeps a lower bound of IRQ_STATUS: a consumed
record sets its queue bit when the descriptor asked for an interrupt or the status is not OK, and
bit 16 for the error statuses or an error response on the record itself. A bit is not modelled when
the script cleared IRQ_STATUS within four cycles of the record's B response.

Output order checker
~~~~~~~~~~~~~~~~~~~~

``irz_tb_csr_check`` checks the order of every SPGEMM and SYMBOLIC output independently of the
reference model. It watches the APB port and keeps its own copy of each queue's descriptor window,
sequence counter and completion ring registers, so an accepted doorbell registers the committed
descriptor under its queue and sequence number. On the write ports it pairs W beats with their AW
bursts in AW order and keeps a shadow of every row pointer (C rowptr or P) and column index of the
registered commands.

When the command's record arrives with OK or OVERFLOW, the whole output is checked: every
row pointer entry was written, entry 0 is 0, the entries never decrease and the last one equals the
record's count, and for SPGEMM every column index below cap was written, is below ceil(n/4) and
is above its predecessor in the same row. A violation is reported through the concurrent assertion
``csr_order``. Commands that end with any other status are not checked, because their output
regions are undefined. A byte can be written more than once, so only the final contents are
checked. Outputs of more than 2^22 block rows are not scanned.

Checks
------

.. list-table::
   :header-rows: 1

   * - Check
     - Where
   * - every record against ``expect.txt`` under its masks, in arrival order per queue, or against
       its ``record_other`` line where the specification permits two outcomes, and against the
       ``record_other`` line alone when it has a ``record_follows`` line and the record before it
       took its second outcome
     - host, at consumption
   * - no record beyond ``records_total``, and every expected record seen by the end
     - host
   * - every ``mem`` line of ``expect.txt``, bytes under the mask, after the script and a drain
       (a line that names a record is skipped when that record matched its ``record_other`` line)
     - host, at the end
   * - every ``mem_if`` line, bytes under the mask, when the bits of its guard beat under the guard
       mask hold the given value (a record of a command cut off by a reset found in memory)
     - host, at the end
   * - every beat of every AW inside a declared output region or a completion ring, strobed or not
     - ``irz_tb_region_check``
   * - no data request between ``no_access_begin`` and ``no_access_end``
     - host
   * - PSLVERR and read data of every scripted access
     - host
   * - PREADY low for at most 16 cycles per access once out of the reset window
     - host
   * - Q_CPL_WRITE below the ring size
     - host
   * - ``irq_o`` high while a modelled IRQ_STATUS bit is enabled, low while IRQ_ENABLE is 0
     - host
   * - while ``rst_ni`` is low and up to the fourth rising edge after it rises, every valid and ready
       output, PREADY and ``irq_o`` low
     - ``irz_tb``
   * - record AWVALID within 4,096 cycles of the last data R or B handshake, not counting cycles in
       which a write port stalls AW or W
     - ``irz_tb``
   * - no record AW while a data write waits for its B response
     - ``irz_tb``
   * - AR and AW held stable while stalled, W held stable while stalled
     - memory models
   * - AxLEN at most 3, AxSIZE 6, INCR, 64-byte aligned, no 256-byte crossing
     - memory models
   * - AxCACHE 0011 and AxPROT, AxQOS, AxREGION, AxLOCK 0
     - memory models
   * - read port equal to ARADDR[9:8], write port equal to AWADDR[8]
     - memory models
   * - no ARID issued while its burst is outstanding, or less than three cycles after its RLAST
     - read memory
   * - WLAST on the last beat of each burst, W beats in AW order
     - write memory
   * - a record is one beat with 32 strobed bytes
     - write memory
   * - RREADY and BREADY high out of the reset window, which ends at the fourth rising edge after
       ``rst_ni`` rises
     - memory models
   * - no action open longer than the action limit, no run longer than the cycle limit
     - host watchdog
   * - SPGEMM and SYMBOLIC with OK or OVERFLOW: every row pointer written, entry 0 is 0, no entry
       below its predecessor, last entry equal to the record count, every column index below cap
       written, below ceil(n/4) and strictly increasing within its row
     - ``irz_tb_csr_check``

The first failure stops the run with ``$fatal`` after a short report: the case name, the seed, the
cycle and the script line, then the first wrong record (queue, index, field, expected, got and mask)
or the first wrong beat (address, first wrong byte, expected, got and mask). A run that passes ends
with ``PASS`` as its last line.

The completion bound is checked when a record appears. A command that made no data access is not
measured, because its dispatch cannot be seen at the ports. A record that never appears is caught by
the watchdog of the action that waits for it.

Running
-------

.. code-block:: sh

   verilator --binary --timing --assert -Wall -Wno-fatal --x-initial unique --x-assign unique \
     -j 2 --top-module irz_tb -Mdir build/tb -o Vtb rtl/lint/verilator.vlt -f dv/tb/files.f
   build/tb/Vtb +verilator+rand+reset+2 +verilator+seed+101 \
     +case=dv/tests/cases/reg_reset +seed=101

Each line of ``dv/tests/top_tests.txt`` is a test name followed by its plusargs. The performance
cases are listed in ``dv/tests/perf_tests.txt`` in the same form. The memory and watchdog settings
are plusargs.

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Default
     - Meaning
   * - ``+case=dir``
     - required
     - case directory, its last path element names the case
   * - ``+seed=n``
     - 1
     - seed of every model
   * - ``+rd_latency=n``, ``+rd_jitter=n``
     - 300, 100
     - read latency and its added random range
   * - ``+rd_stall=p``
     - 10
     - percent of cycles with ARREADY or RVALID held low
   * - ``+rd_interleave=0``
     - 1
     - finish each burst before starting another
   * - ``+wr_latency=n``, ``+wr_jitter=n``
     - 40, 40
     - B latency after the last W beat and its added random range
   * - ``+wr_stall=p``
     - 10
     - percent of cycles with AWREADY, WREADY or BVALID held low
   * - ``+completion_bound=n``
     - 4096
     - record bound
   * - ``+reset_cycles=n``
     - 16
     - length of the reset at the start
   * - ``+poll_gap=n``
     - 8
     - cycles between two record polls
   * - ``+drain=n``
     - 2000
     - cycles between the end of the script and the final checks
   * - ``+action_limit=n``, ``+cycle_limit=n``
     - 400000, 20000000
     - watchdog limits

The performance targets of the requirements are stated for a memory with 300 cycles of latency and up
to 100 of jitter and without stalls. That memory answers writes as well as reads, so the performance
cases of ``perf_tests.txt`` that measure a figure run with ``+rd_stall=0 +wr_stall=0 +wr_latency=300
+wr_jitter=100`` beside the default read timing, and R and B both come 300 to 400 cycles after their
request.

Test plan
---------

Directed cases written from the interface specification sit in ``dv/tests/cases``. Cases generated
by the reference model are written to ``build/cases`` at test time. Both are listed in
``dv/tests/top_tests.txt``, and the performance cases in ``dv/tests/perf_tests.txt``.

CI runs a fixed set of 181 of these tests, named in ``dv/tests/ci_tests.txt`` (``make test``).
The set is chosen so that it still runs every command in every type, every status that can reach a
record, every reset case, the covering test of every design review row that runs at the top level,
and every cover point below. The other 381 lines of ``top_tests.txt`` and the 27 tests at the
reduced configuration run in ``make regress``, and the 21 long cases of ``perf_tests.txt`` outside
the set in ``make perf``. Neither of the two runs in CI.

.. list-table:: CI set
   :header-rows: 1
   :widths: 62 10 28

   * - Group
     - Tests
     - Left to ``make regress``
   * - register reset values, APB errors, rings and the abort during the descriptor check
       (``tb_*``, ``reg_reset_global_all``)
     - 5
     -
   * - SPMV in every type, the hand-worked cases, beta of either sign, edge blocks, empty rows, no
       blocks, INT8 wrap, special values and indices near 2^31
     - 21
     - the other dimensions, special values and high indices, every ``spmv_one_block_*``,
       ``spmv_dense_*`` and ``spmv_long_rows_*``
   * - SPMV errors: each BAD_ROWPTR and BAD_COLIDX cause, BAD_DESCRIPTOR, SLVERR and DECERR reads,
       data and record write errors, masked interrupt
     - 11
     -
   * - queues: weights, weight change while pending, abort of running, pending and halted queues,
       abort racing a record, full rings and completion rings (R5, R11, Q1, Q2)
     - 13
     - ``queue_disable_pending``
   * - reset in mid-traffic with reads, data writes and records in flight
     - 4
     -
   * - SPGEMM and SYMBOLIC in every type, cancellation, zero blocks, cap and OVERFLOW, banded, k-group
       split, indices near 2^31
     - 17
     - most random sizes, cap cases and zero-block types
   * - SPGEMM review rows: window extents (R1), long rows (R2), panels (R3), SLVERR beside an abort
       (R5), B faults (R12), SYMBOLIC type (R14), empty windows (R15) and may-read beats (R16)
     - 22
     - the other window pairs, extents, long rows, B faults and ``_fastmem`` forms
   * - CONVERT in both directions and every type, zero blocks, empty rows, cap, bad metadata, read
       error and abort
     - 19
     - most shapes, high indices and metadata faults
   * - DOT and AXPY in every type, partial beats, flags, read error and aborts
     - 14
     - most lengths and special values
   * - SPMM in every type, clipped outputs (R4), beta zero, empty rows, multi-panel rows (P4), errors
     - 14
     - most shapes and panel cases
   * - descriptor check of every command, and outputs that end inside a beat
     - 9
     -
   * - stalls, memory without latency, bursts without interleaving and slow write responses
     - 9
     - the other ``*_stall*``, ``*_fastmem``, ``*_nointerleave`` and ``*_slowwrite`` forms
   * - command streams ``stream_mixed_a``, ``stream_errors_a`` and ``stream_aborts_a``, and the
       timed race streams ``race_amber`` and ``race_slate``
     - 5
     - ``stream_mixed_b`` and the other ``race_*`` streams
   * - the three performance targets, which fail ``make test`` below their requirements (R6 to R9,
       R13, R17)
     - 3
     -

.. list-table:: Directed cases
   :header-rows: 1

   * - Case
     - Contents
   * - ``reg_reset``
     - reset values of the global registers and of queues 0, 7 and 15, again after a second reset
       that follows register writes. The first access starts in the cycle in which ``rst_ni`` rises,
       and the first after the second reset in the first cycle after reset.
   * - ``apb_errors``
     - unmapped and misaligned addresses, writes to read-only registers, partial PSTRB, weight 0,
       ring registers while enabled, Q_CPL_SIZE and Q_CPL_READ limits, a refused doorbell, a full
       ring with the drop flag and a refused retry
   * - ``bad_descriptor``
     - BAD_DESCRIPTOR records for an unknown opcode and a zero dimension, halt and resume, ERR_STATUS kept and cleared, IRQ_STATUS and ``irq_o``, the
       phase of a ring of two, and abort of eight pending descriptors in ring order

SPGEMM and SYMBOLIC
~~~~~~~~~~~~~~~~~~~

The SPGEMM and SYMBOLIC cases are generated by ``dv/model/gen_spgemm.py``. Every case is bit-exact
against the model and is also checked by ``irz_tb_csr_check`` and the completion-bound monitor.
After the record of a single SPGEMM that ends with OK or OVERFLOW, the host reads PERF_BUSY and
expects one busy cycle per block product (each pair of a stored A(I, K) and a stored B(K, J)), and
four per product in FP64. The last column names the rows of the design review that a case covers.

Every case of the table passes. The five high-index cases, whose C rows reach block column 0 and
block columns near 2^29, run with ``+action_limit=100000`` so that a hang is cut short. The
performance case took 27,835 cycles (PERF_CYCLES) with PERF_BUSY equal to its 82,644 block products,
so the block units were 74.2% busy against the 70% target, with R and B after 300 to 400 cycles.

.. list-table:: SPGEMM and SYMBOLIC cases
   :header-rows: 1
   :widths: 34 52 14

   * - Cases
     - Contents
     - Review rows
   * - ``spgemm_<type>_37x29x41``, ``spgemm_<type>_3x2x1``, ``spgemm_<type>_13x11x9``,
       ``spgemm_fp32_61x53x47``, ``spgemm_fp64_201x157x173``, ``spgemm_bf16_150x7x5``,
       ``spgemm_int8_5x150x130``, ``spgemm_fp64_42x35x46``, ``symbolic_41x37x29``,
       ``symbolic_61x53x47``, ``symbolic_5x9x1``, ``symbolic_3x2x1``
     - A and B from ``scipy.sparse.random`` at fixed seeds, from a single block to fully dense, at
       densities of 2% to 100%, with m, k and n different and edge blocks whose padding holds NaN,
       infinity and ordinary values
     -
   * - ``spgemm_banded_fp32_256_d32``, ``spgemm_banded_fp64_130_d9``
     - A times A for banded matrices from ``scipy.sparse.diags``
     -
   * - ``spgemm_high_index_<type>_k<k>_n<n>``, ``symbolic_high_index_k7fffffff_n7fffffff``
     - k and n from 2^31 - 5 to 2^31, A indices in the top 301 block columns, C rows that reach both
       block column 0 and the last block column. B row pointers exist in memory only around the
       referenced rows, so the model runs an equivalent command with B's rows renumbered.
     -
   * - ``spgemm_window_c<first>_<last>_<type>``
     - every C row of the window spans block columns first to last. The pairs 5..127 and 5..128
       (W = 16), 13..71 and 13..72 (W = 32), 7..2047 and 7..2048 (W = 1) in FP32, 13..39 and 13..40
       (W = 32) and 3..1023 and 3..1024 (W = 1) in FP64, 5..255 and 5..256 (W = 8) in BF16 and
       9..519 and 9..520 (W = 4) in INT8 have max - floor8(min) equal to P - 1 and P. The extents
       5..132, 7..2054, 3..2050 and 5..68 (FP64) are also run.
     - R1
   * - ``spgemm_kgroup_split_<type>``, ``spgemm_bcache_cyclic_fp64``
     - 32 window rows on the same two k blocks, so every k-group has 32 members, and nine FP64 B rows
       of 256 blocks (288 KB) walked again by every window. The cyclic case checks results only. Hit
       counts against a next-use reference belong to the B cache unit test.
     - R10 (results only)
   * - ``spgemm_long_row_fp32_2000``, ``spgemm_long_row_fp64_1000``, ``symbolic_long_row_2000``,
       ``symbolic_long_row_1000``
     - an A row of 2,000 consecutive FP32 blocks or 1,000 FP64 blocks next to a short row, and
       SYMBOLIC on the same A and B
     - R2
   * - ``spgemm_extent_<type>_h<H>``, ``spgemm_extent_dense_fp32_h2048``,
       ``spgemm_extent_dense_fp64_h1024``
     - C rows whose max - floor8(min) + 1 is H - 1, H and 3H + 5 with 42 blocks each, and H + 1 and
       3H + 5 with every block present (H = 2,048, or 1,024 for FP64)
     - R3
   * - ``spgemm_cancel_<type>``, ``spgemm_zero_blocks_<type>``
     - blocks that cancel exactly, blocks that are -0 throughout because every product underflows
       (FP64, FP32, BF16), a kept block with a -0 column, and an edge block row that is zero inside
       the matrix while the padding of A and B is not
     -
   * - ``spgemm_cap_<exact|short1|zero|far|slack>_<type>``, ``spgemm_overflow_<type>``
     - cap equal to the kept count, one short, zero, an eighth, half and seven above, with the
       OVERFLOW record and the required count. Guard beats after every region are checked unchanged.
     -
   * - ``spgemm_b_<fault>_referenced``, ``spgemm_b_<fault>_unreferenced``,
       ``symbolic_b_<fault>_*``, ``spgemm_a_colidx_order``
     - B index out of order or out of range, B row pointer decreasing, entry 0 not 0, last entry not
       B nnzb, and an entry above B nnzb, each in a row that A references (error record with the
       entry's address) and in one that it never references (OK)
     - R12
   * - ``spgemm_read_error_abort``
     - SLVERR on an A value beat of a running SPGEMM on queue 2 while queue 7, holding three pending
       SPGEMM and SYMBOLIC descriptors, is aborted. Exactly one record per committed descriptor, then
       resume of queue 2 and a new command on queue 7.
     - R5
   * - ``spgemm_abort_running``, ``spgemm_write_error_bf16``, ``spgemm_reset_mid_traffic``,
       ``spgemm_mixed_stream``
     - abort of a running FP64 SPGEMM with a SYMBOLIC pending, SLVERR on a C value write, reset 900
       cycles into an SPGEMM followed by new commands, and eight back-to-back SPGEMM, SYMBOLIC and
       SPMV commands on one queue
     -
   * - ``*_stall50``, ``*_stall40``, ``*_stall30``, ``*_fastmem``, ``*_nointerleave``,
       ``*_slowwrite``
     - the same cases with 30 to 50% stalls on every AXI channel, a memory without latency, R bursts
       without interleaving and 400 cycles of jitter, and a slow, stalling B channel
     -
   * - ``symbolic_type<t>_c0_600_c88``, ``symbolic_type<t>_c476_1500``,
       ``symbolic_type<t>_c0_3000_4100`` for type fields 0 and 15
     - SYMBOLIC, whose type field is ignored, on C rows with block columns {0, 600} and {88} (P must
       be [0, 2, 3]), {476, 1,500} in one row, and {0, 3,000, 4,100}, which spans two FP32 panels.
       The expected P is also checked against the column lists when the case is generated.
     - R14
   * - ``spgemm_fp32_one_block_256``, ``symbolic_one_block_256``,
       ``spgemm_<fp32|fp64>_one_block_256_b1024``, ``symbolic_one_block_256_b1024``
     - a 256-square A whose only block is at (0, 0), so the first window holds one entry and the next
       none. In the ``_b1024`` cases that block meets a B row of 64 blocks spanning block columns 0
       to 1,023, and the 63 A block rows after it are empty.
     - R15
   * - ``spgemm_a_slverr_must_read_fp32``, ``spgemm_a_slverr_may_read_<beat>_fp32`` and their
       ``_fastmem`` forms
     - an A row of 600 FP32 blocks of which only k = 0 meets a non-empty B row, and a second row
       with one block at k = 0. SLVERR on A value beat 0, which must be read (READ_ERROR), and on
       beats 200 and 550, which may be read (OK with the full output, or READ_ERROR). Each runs with
       the default memory and with one that answers at once.
     - R16
   * - ``spgemm_perf_fp32_banded_4096`` (``dv/tests/perf_tests.txt``, run by ``make test``)
     - A times A for a 4,096-square ``scipy.sparse.diags`` matrix with 32 diagonals, without ready
       stalls. PERF_BUSY must equal the number of block products, and the block units must be at
       least 70% busy (PERF_BUSY / (4 PERF_CYCLES)).
     - R9

.. list-table:: Cover points per feature
   :header-rows: 1

   * - Feature
     - Cover points
   * - register file
     - every register read at reset, every PSLVERR cause, W1C of IRQ_STATUS, ERR_CLEAR, access in
       the first cycle after reset
   * - descriptor rings
     - commit with all words, refused doorbell with missing words, drop flag, full ring, doorbell
       while aborting, slot reuse after dispatch
   * - arbitration
     - weights 1 and 15, weight change while pending, disable while running, ring-full skip
   * - completion ring
     - ring of 2, wrap with phase change, size 65536, full ring stalls dispatch, record error
   * - abort
     - abort of a running command, of pending descriptors, of a halted queue, abort and resume
       written together, abort racing the end of a command
   * - errors
     - READ_ERROR by SLVERR and by DECERR, WRITE_ERROR, BAD_ROWPTR each cause, BAD_COLIDX range and
       order, BAD_DESCRIPTOR each cause, SLVERR in mid-command while another queue is aborted
   * - SPMV
     - each type, beta zero of either sign, beta nonzero, empty rows, no blocks, edge blocks, long
       rows, indices near 2^31, special values and cancellation to zero
   * - SPMM, SPGEMM, SYMBOLIC, CONVERT, DOT, AXPY
     - each type, edge blocks, multi-panel rows, OVERFLOW with a short cap, dropped zero blocks
   * - AXI
     - reordering and interleaving, stalls on every channel, 128 outstanding IDs on a port,
       4-beat bursts at each granule offset
   * - reset
     - reset in mid-traffic on both directions, reset while records are in flight, access right
       after reset
   * - performance
     - SPMV FP32 8,192 square at 0.5%, SPGEMM banded 4,096 square, CONVERT CSR to BCSR4

The features that can be seen at the ports or in the testbench models are measured by the cover
points listed under `Cover points`_. Performance is measured by the performance cases instead.

CONVERT, DOT, AXPY and SPMM
~~~~~~~~~~~~~~~~~~~~~~~~~~~

These cases are generated by ``dv/model/gen_commands.py``. Each is bit-exact against the model, and
where values are computed the model's result is also checked against SciPy within the dot-product
error bound. Guard bytes around every output region, and between the rows of a dense C, are checked
unchanged. Every error case is built to meet exactly one error, because the specification leaves
free which of several errors is reported. ``<type>`` stands for fp64, fp32, bf16 and int8.

.. list-table:: CONVERT, DOT, AXPY and SPMM cases
   :header-rows: 1
   :widths: 40 60

   * - Cases
     - Contents
   * - ``convert_csr_bcsr4_<type>_<m>x<k>``, ``convert_bcsr4_csr_<type>_<m>x<k>``
     - random matrices with m and k not multiples of 4, 1 x 1, 1 x 7, 7 x 1, fully dense small
       matrices, empty rows and block rows, no entries, stored zeros (kept by CSR to BCSR4, dropped by
       BCSR4 to CSR with -0, a NaN kept), fast memory and slow writes
   * - ``convert_*_high_k*``
     - k of 2^31 - 3, 2^31 - 2, 2^31 - 1 and 2^31 with indices near the top
   * - ``convert_*_cap_exact``, ``_cap_short1``, ``_cap_zero``, ``_overflow``
     - cap equal to the count, one below and 0 (OVERFLOW with the required count, row pointers in
       full, nothing past cap)
   * - ``convert_*_bad_rowptr_*``, ``convert_*_bad_colidx_*``
     - BAD_ROWPTR at entry 0, on a decrease and at the last entry, BAD_COLIDX out of range, out of
       order and repeated, each with its address
   * - ``convert_*_read_error``, ``convert_*_abort``
     - SLVERR on a source read, abort in mid-command
   * - ``dot_<type>_<m>``, ``axpy_<type>_<m>``
     - lengths 1, 5, 15, 16, 17 and 1,000, x and y in different granule phases, DOT on one array
       (``_same``), stalls
   * - ``dot_<type>_40_*``, ``axpy_<type>_40_*``, ``dot_<type>_64_special``
     - NaN, signaling NaN, infinities, zero times infinity, subnormals and overflow, with the flags
   * - ``axpy_int8_1048579``
     - AXPY of 2^20 + 3 elements in INT8
   * - ``dot_<type>_len80000000_abort``, ``dot_*_abort``, ``axpy_*_abort``
     - a length of 2^31 in a sparse memory image, aborted after some thousand cycles (ABORTED,
       nothing written outside y), and aborts of ordinary lengths
   * - ``dot_*_read_error``, ``axpy_*_read_error``
     - SLVERR in mid-stream
   * - ``spmm_<type>_<m>x<k>_n<n>_ldb<ldb>_ldc<ldc>``
     - ncols 1, 4, 33, 70, 128 and 130, ldb and ldc equal to and larger than ncols, m and k not
       multiples of 4, beta zero with NaN in C, beta nonzero, negative alpha, stalls, slow writes
   * - ``spmm_<type>_*_panels``
     - ncols from 4,100 to 16,390, so a C row spans two to four accumulator panels
   * - ``spmm_<type>_example_n128``, ``spmm_<type>_empty_rows``
     - the requirements' example (ncols 128, in every type), A rows without blocks
   * - ``spmm_<type>_read_error_b``, ``spmm_<type>_abort``
     - SLVERR on a row of B that A references, abort in mid-command

SPMM cases with several accumulator passes per row, long and empty A rows and narrow B are
generated by ``dv/model/gen_spmm_cases.py``. Each A block row is drawn on its own, empty, from
``scipy.sparse.random`` at a density, or with an exact number of blocks, and the model's result is
checked against SciPy as above. After the record the host prints PERF_CYCLES of the command with
``perf_rate``, against the number of block products (stored A blocks times ceil(ncols/4)), and no
target. H is 2,048 column blocks in FP32 and 1,024 in FP64, so ncols of 8,200 and 4,100 give two
passes per row.

.. list-table:: SPMM pass, row length and read error cases
   :header-rows: 1
   :widths: 40 60

   * - Cases
     - Contents
   * - ``spmm_ncols8200_fp32_empty_rows``, ``spmm_ncols4100_fp64_empty_rows``
     - six block rows, of which the first, a middle one and the last are empty, ldb = ldc = ncols,
       beta not zero, so empty rows are written as alpha 0 + beta C
   * - ``spmm_ncols8200_fp32_row600``, ``spmm_ncols4100_fp64_row600``
     - one block row of 600 blocks beside rows of 5 to 14 blocks and an empty row, with beta zero
       over NaN in C (FP32) and beta not zero (FP64). They run for about 0.7 to 1.4 million cycles
       with ``+action_limit=8000000``.
   * - ``spmm_fp32_row79_n128``, ``spmm_int8_row79_n130_ldb130``, ``spmm_bf16_row600_n16_ldb130``
     - rows of about 79 blocks from a 4,096-wide A at a density of 0.5% (P1), and rows of 79 and 600
       blocks with narrow and padded B
   * - ``spmm_<type>_n<ncols>_ldb<ldb>``, ``spmm_int8_no_blocks``, ``spmm_fp32_one_block_ncols8200``
     - ncols of 1, 5, 16, 128 and 130 with ldb of 64, 128 and 130, an A without blocks, and a single
       block against two passes
   * - ``spmm_fp32_slverr_a_values``, ``spmm_ncols8200_fp32_slverr_b_pass1``,
       ``spmm_fp64_slverr_c_old``
     - SLVERR on a beat that must be read: an A value beat in mid-array, a B beat in the second
       pass, and old C of an empty row. Each must give READ_ERROR.
   * - ``spmm_fp32_slverr_b_unreferenced``, ``spmm_bf16_slverr_b_past_ncols``
     - SLVERR on a B beat that SPMM never reads: in a row that A does not reference, and in a
       referenced row past column ncols - 1 (ldb = 130, ncols = 16). Each must give OK with the full
       result.
   * - ``spmm_fp32_row79_n128_stall40``, ``spmm_ncols8200_fp32_empty_rows_stall30``,
       ``spmm_int8_n16_ldb130_nointerleave``
     - the same cases with ready stalls on every channel and 250 to 400 cycles of jitter, and with R
       bursts that do not interleave

The performance list holds ``convert_perf_fp32_8192`` and ``convert_perf_fp64_8192`` (CONVERT CSR
to BCSR4 on the SPMV matrix of the requirements, nonzeros per PERF_CYCLES, FP32 required at 1.0
and FP64 reported), and the long correctness cases ``dot_perf_fp32_1048579``,
``axpy_<type>_1048579`` (FP64, FP32, BF16) and ``dot_int8_131075_wrap``. The FP32 CONVERT case
runs in ``make test``. The others take minutes to tens of minutes of simulation and so run in
``make perf``, outside CI.

Three SPMM cases of the performance list run one FP32 SPMM each on the same A, a 4,096 square from
``scipy.sparse.random`` at a density of 0.5% (case seed 4096, 80,928 blocks), with alpha 1 and beta
0 over NaN in C as a solver would post it. ``spmm_perf_fp32_4096`` has ncols = ldb = ldc = 128,
``spmm_perf_fp32_4096_ldb64`` 64 and ``spmm_perf_fp32_4096_n16`` 16. After the record the host
expects PERF_BUSY to equal the block products (80,928 times ncols / 4) and prints the busy fraction
beside the aim of 70% with ``perf_busy_aim``. The aim is not a requirement, so a miss does not fail
the case. PERF_CYCLES and PERF_BUSY are the only performance registers, so no stall count or
per-unit figure is printed. The results are bit-exact against the model and agree with SciPy. The
three simulations took 1,765, 947 and 648 seconds, two side by side on a loaded machine. The first
uses about three quarters of the runner's default time-out of 2,400 seconds per test.

Descriptor check and write addresses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each ``descriptor_check_<command>`` case (SPMV, SPMM, SPGEMM, SYMBOLIC, DOT, AXPY and both CONVERT
directions) starts from a descriptor that runs and posts it once for every bound of the descriptor
check, with one field changed so that exactly that bound fails: a type of 4 (not for SYMBOLIC),
each dimension the command uses at 0 and at 2^31 + 1, ldb and ldc of n - 1 (SPMM), each count field
at 2^32 + 1, each array moved off its alignment, and each operand array and output region moved to
the lowest aligned base from which it ends past 2^64 - 1. Each of these must complete as
BAD_DESCRIPTOR with no data request between its doorbell and its record (``no_access_begin`` and
``no_access_end``), and the unchanged descriptor then completes as OK or OVERFLOW. The DOT result (8
bytes, 8-byte aligned) cannot end past 2^64 - 1 and has no extent variant. SPMM's dense B is among
the arrays. The opcode bound is covered by ``spmv_bad_descriptor``.

``write_region_partial_beats`` runs SPMV in all four types, SPGEMM, SYMBOLIC, AXPY, DOT and CONVERT to
CSR (the last with a short cap) on one queue. Each output starts at the first or last beat of a
256-byte granule and ends inside a beat, so a burst padded to the granule would carry beats without
strobes outside the region. The output region checker watches every AW of the case.

Command streams
~~~~~~~~~~~~~~~

``dv/model/gen_stream.py`` writes random command streams, in which the mode changes at almost
every command. Each stream first takes the 32 pairs of command (SPMV, SPMM, SPGEMM, SYMBOLIC,
CONVERT to BCSR4, CONVERT to CSR, DOT and AXPY) and type (FP64, FP32, BF16, INT8) in random order,
then random pairs up to its length. SYMBOLIC gets a random type field from 0 to 15. The commands
are spread over all 16 queues, whose completion rings (2 to 12 records) and weights (1 to 15) are
drawn at the start. Weights are written again at random while descriptors are pending, and now and
then a queue is disabled for a while and enabled again.

Every command has operands of its own, placed in whole 256-byte granules that no other command
touches. The shapes and values are drawn per command:

* m, k and n from 1 to 40 (48 in the longer streams), with SPMM's m and k up to 24 and ldb and ldc
  up to 6 above n, and vectors of 1 to 600 elements;
* patterns from ``scipy.sparse.random`` at densities of 5% to 45%, garbage in the padding of edge
  blocks, row pointers, column indices and CSR values moved off the beat start;
* alpha and beta from a fixed list that includes +0 and -0, stored zeros of both signs in the
  CONVERT inputs, and in one operand in ten an infinity, NaN, signaling NaN, huge or subnormal
  element;
* for SPGEMM and both CONVERT directions, a cap equal to the output count or up to three above it,
  and in about one command in seven a short cap that ends in OVERFLOW;
* on about 40% of the descriptors, random values in every field that the command ignores, in the
  reserved word, in word 1 above the bits the command uses, and in the high word of a 32-bit alpha
  or beta.

About one command in eight receives SLVERR on one read beat (DECERR for one in five of these), and
one in twenty SLVERR on one write beat, half of them on write port 0. The read beat is drawn only
from the beats that every run of the command must read, and the model is asked to confirm that the
beat gives READ_ERROR. These are the row pointers and column indices that the interface
specification says are read, value beats that hold an element inside the matrix of a block that
takes part in a product (an A block of SPGEMM takes part only when its B row holds blocks), the x
beats of referenced block columns, the beats of columns below n in the rows of dense B that A
references, old y and old C when beta is not zero, and x and y of DOT and AXPY. Beats that a
command may read but need not are not used, because an error there allows two outcomes. A queue
that halts on an error or OVERFLOW is later resumed or aborted with its pending descriptors. Two or
three queues start disabled and collect descriptors, which are then aborted while other queues run,
or run once the queue is enabled. An SPGEMM with a read error is followed at once by such an abort
when a disabled queue holds descriptors.

Before about a quarter of the commands a ``stall`` line sets the ready-stall percentage of the read
and write memories to one of 0, 5, 10, 30, 50 and 75, separately for each direction. The test lines
add the other memory timings below.

The script waits for a queue's records only when the queue reaches its limit of outstanding
descriptors (drawn per queue from 2 to 8), at random synchronization points and at the end, so most
commands run back to back behind each other. At the end the host reads Q_SEQ, Q_CPL_WRITE and
Q_STATUS of every queue and the valid bit of ERR_STATUS, and clears ERR_STATUS. Every record and
every guarded output beat is compared with the model bit for bit. The streams of ``make perf``
bracket the stream with ``perf_begin`` and ``perf_end`` and no target, because every test of the
performance list must print a ``PERF`` line. The figure is the length of the stream in cycles.

.. list-table:: Command streams
   :header-rows: 1

   * - Tests
     - Seeds
     - Commands
     - Memory
     - Target
   * - ``stream_mixed_a``, ``stream_mixed_b``
     - 7101, 7102
     - 36, 32
     - default, and R bursts without interleaving with 400 cycles of jitter
     - ``make test`` (a), ``make regress`` (b)
   * - ``stream_errors_a``
     - 7103
     - 34, a quarter of them with a read error and a tenth with a write error
     - no latency
     - ``make test``
   * - ``stream_aborts_a``
     - 7104
     - 32, with twice the usual rate of aborts
     - slow write responses (400 plus up to 300 cycles)
     - ``make test``
   * - ``stream_long_a`` to ``stream_long_l``
     - 7200 to 7211
     - 80 each
     - the four timings above in turn, and 1,000 cycles of read latency with 500 of jitter
     - ``make perf``

The four streams of the test list passed in 14 to 95 seconds of simulation each, and the twelve of
the performance list in 25 to 710 seconds (about 28,000 to 350,000 cycles), with two simulations
side by side and without coverage.

Stress streams
~~~~~~~~~~~~~~

``dv/model/gen_stress.py`` extends the command streams with the events whose outcome depends on
timing. Each stream takes the 32 pairs of command and type first, as above, and then random pairs.
The operands also include the following:

* dimensions that are a multiple of 4 in only about one draw in four, and a third of the block rows
  left empty in about a third of the sparse operands;
* SPMV, SYMBOLIC, SPGEMM and both CONVERT directions with k or n from 2^31 - 7 to 2^31 and indices
  in the top 301 block columns beside low ones (x is placed sparsely far up in memory);
* SPGEMM operands in which B row k2 is the negated copy of row k1 on block columns that no other
  B row holds, and most A block rows hold equal small-integer blocks at k1 and k2, so their C
  blocks sum to exactly zero and are dropped;
* a short cap, and so OVERFLOW, on a quarter of the SPGEMM and CONVERT commands.

Three kinds of event are added. Each accepts exactly the outcomes that the specification allows.

* An abort of a running command. The victim's queue is drained first, and one command is posted
  on it, with up to two more behind it in half of the cases, each chosen among commands whose own
  outcome is OK. Zero to two commands of other queues are posted beside them, and the abort is
  written 0 to 3,000 cycles after the first doorbell. Each record must be ABORTED, or OK with the
  command's output (``record_other``), and a record behind an ABORTED one must be ABORTED
  (``record_follows``). The script waits for the records before the queue is used again, because
  a doorbell is refused while the queue is ABORTING.
* SLVERR on a may-read beat. The beat lies in a 256-byte granule of an operand array and outside
  the must-read set of the model, and for SPGEMM it is preferably an A value block whose B row is
  empty. The record must be the command's own outcome or READ_ERROR. The queue is resumed right
  after the record, so both outcomes leave it enabled, and the final ERR_STATUS check is skipped
  when it depends on which outcome was taken.
* A reset in mid-traffic. Every queue is drained, one or two commands are posted on each of three
  queues, and ``rst_ni`` is pulled low for 1 to 19 cycles 100 to 4,000 cycles later. The host then
  reads the registers of two of those queues, ERR_STATUS and IRQ_STATUS as cleared, sets up every
  ring, weight and enable again, and the stream goes on. Commands cut off by the reset expect no
  record and their output regions are not checked.

.. list-table:: Stress streams (``make regress``)
   :header-rows: 1

   * - Test
     - Seed
     - Commands
     - Memory
   * - ``stress_mix_alder``
     - 8101
     - 36, the default mix
     - default
   * - ``stress_mix_birch``
     - 8102
     - 36, twice the rate of aborts of running commands
     - 30% ready stalls
   * - ``stress_mix_cedar``
     - 8103
     - 34, twice the rate of may-read errors
     - no latency
   * - ``stress_mix_dogwood``
     - 8104
     - 34, two resets
     - R bursts without interleaving, 400 cycles of jitter
   * - ``stress_mix_elm``
     - 8105
     - 36, a fifth of the commands with a read error and a tenth with a write error
     - slow write responses
   * - ``stress_mix_fir``
     - 8106
     - 32, three times the rate of high indices
     - default
   * - ``stress_mix_ginkgo``
     - 8107
     - 36, twice the cancelling SPGEMM operands, short caps on 40%
     - 50 cycles of read latency, 600 of jitter
   * - ``stress_mix_hazel``
     - 8108
     - 34, more aborts of parked queues and of running commands
     - 1,000 cycles of read latency, 500 of jitter
   * - ``stress_mix_juniper``
     - 8109
     - 36, m, k and n up to 48, empty block rows in 60% of the operands
     - 30% ready stalls
   * - ``stress_mix_larch``
     - 8110
     - 34, two resets, more aborts and may-read errors
     - no latency
   * - ``stress_mix_maple``
     - 8111
     - 36, more pauses of queues and synchronization points
     - R bursts without interleaving, 400 cycles of jitter
   * - ``stress_mix_oak``
     - 8112
     - 36, more read errors on must-read and may-read beats
     - 50 cycles of read latency, 600 of jitter
   * - ``stress_mix_poplar``
     - 8113
     - 32, more high indices and cancelling operands
     - slow write responses
   * - ``stress_mix_rowan``
     - 8114
     - 36, two resets, more aborts, a stall line before half the commands
     - default
   * - ``stress_mix_spruce``
     - 8115
     - 34, vectors up to 1,200 elements, more write errors
     - 30% ready stalls
   * - ``stress_mix_willow``
     - 8116
     - 36, more of each added event
     - 50 cycles of read latency, 600 of jitter

The slow write responses take 400 plus up to 300 cycles, and the ready stalls apply to every channel.

``python3 gen_stress.py --seeds first:last --out dir --list file``, run in ``dv/model``, writes
further streams under the names ``stress_mix_s<seed>`` with their test lines, whose mix and memory
timing are drawn from the seed.

The 16 streams passed, each in 11 to 70 seconds of simulation with two simulations side by side.

Timed races
~~~~~~~~~~~

The interface specification allows these outcomes when an abort or a reset meets the end of a
command. In every case each committed descriptor has at most one record, the queue leaves ABORTING
with its halt cleared, nothing is written outside the declared output regions and completion rings,
and the commands of other queues and every command posted after the race complete bit-exact.

.. list-table::
   :header-rows: 1
   :widths: 24 40 36

   * - Race
     - Records
     - Memory afterwards
   * - abort against a command that ends in OVERFLOW
     - OVERFLOW with the required count, or ABORTED. Every descriptor behind it in the queue is
       ABORTED, because OVERFLOW halts the queue when its record is issued.
     - with OVERFLOW the same output as without the abort, with ABORTED undefined output regions.
       The regions of the descriptors behind it are unchanged.
   * - abort against READ_ERROR, WRITE_ERROR, BAD_ROWPTR or BAD_COLIDX
     - the error with its address, or ABORTED, and ABORTED behind it. ERR_STATUS and IRQ_STATUS
       bit 16 take the error only when the record carries it.
     - undefined output regions either way, unchanged regions behind it
   * - abort against BAD_DESCRIPTOR
     - BAD_DESCRIPTOR or ABORTED, and ABORTED behind it
     - no access other than the records
   * - abort against the end of a command that completes as OK
     - OK or ABORTED, then OK or ABORTED for each descriptor behind it, and only ABORTED after an
       ABORTED one. A command whose record AW was accepted before the abort write keeps OK.
     - the command's output with OK, undefined regions with ABORTED
   * - reset with commands running on several queues
     - no record for a descriptor whose record was not issued. A record whose write was
       outstanding may or may not be in memory, and the registers read their reset values.
     - a record found in memory follows every data write of its command, so that command's output
       regions hold its exact output. The regions of the other cut-off commands are undefined.

The specification does not give the cycle in which a Q_CONTROL write takes effect, so the checker
accepts either outcome of an abort written before the record's AW is seen, however early. A record
that keeps its status halts the queue, and the abort clears the halt again, so both outcomes leave
the queue in the same state, and ERR_STATUS is not checked at the end of a stream while it depends
on which outcome was taken. For every record whose W beat lies within 5,000 cycles of an abort of
its queue, the host prints the distance from the abort write to that beat, so the outcome of each
race can be set against its timing.

``dv/model/gen_race.py`` writes streams that time these races by events at the ports instead of by
delays from the doorbell. It uses the commands, queues and checks of the stress streams. The
script arms an event before the doorbells (``arm``) and writes the abort or the reset a drawn number
of cycles after it (``wait_event``):

* OVERFLOW: SPGEMM or CONVERT with cap below the count, abort 0 to 249 cycles after the W handshake
  of the last row pointer beat;
* read error: SLVERR on a must-read beat (DECERR on a quarter of them), abort 0 to 119 cycles after
  the R handshake of that beat;
* write error: SLVERR on an output beat, abort 0 to 199 cycles after its W handshake;
* BAD_DESCRIPTOR: one field spoiled (opcode, type, a dimension or an alignment), abort 0 to 39
  cycles after the record AW of an OK command ahead of it in the queue, or 0 to 59 cycles after the
  last doorbell of the queue;
* BAD_ROWPTR or BAD_COLIDX: a column index out of range or a last row pointer entry above the
  count, in A or in the CSR source, abort 0 to 119 cycles after the R handshake of that beat;
* a finishing command: an OK command with one or two OK commands behind it (half of them a DOT of
  fewer than 40 elements), abort 0 to 249 cycles after the W handshake of its last output beat, or
  0 to 39 cycles after its record AW;
* reset: one or two commands posted on each of three to five queues, the first a short DOT, and on
  about 60% of the resets a disabled queue with one to three descriptors aborted just before. A
  chosen queue that an earlier race left halted is resumed first.
  ``rst_ni`` is pulled low 0 to 99 cycles after the record AW of the first queue. With the default
  write memory a B response comes 40 to 80 cycles after its last W beat, so the record is often
  still in flight.

Each race is preceded by zero to two commands on other queues. A victim that ends in an error,
OVERFLOW or BAD_DESCRIPTOR has an OK command ahead of it in about a third of the races and up to
two behind it. No command is placed ahead on a queue whose completion ring holds two records,
because its record is consumed only after the abort and the victim could not start before it. The reference model runs the commands cut off by a reset to give their records and
outputs, which become ``mem_if`` lines guarded by the sequence number, tag and phase of the record
slot in the old ring. Every command kind also meets a must-read error without an abort in each
stream, so a read error that is not followed by the end of its command stops the run at the
completion bound or the watchdog. The streams also keep the stress streams' aborts of running
commands and errors on may-read beats, at lower rates.

.. list-table:: Timed race streams (``make regress``)
   :header-rows: 1

   * - Test
     - Seed
     - Commands
     - Memory
   * - ``race_amber``
     - 8201
     - 16, m, k and n up to 24
     - default
   * - ``race_basalt``
     - 8202
     - 16, m, k and n up to 24, half of the commands in a race
     - no latency
   * - ``race_cobalt``
     - 8203
     - 28, the default mix
     - 30% ready stalls
   * - ``race_dolomite``
     - 8204
     - 28, OVERFLOW races only, short caps on 40%
     - 50 cycles of read latency, 600 of jitter
   * - ``race_flint``
     - 8205
     - 28, read and write error races only
     - R bursts without interleaving, 400 cycles of jitter
   * - ``race_garnet``
     - 8206
     - 28, BAD_DESCRIPTOR, BAD_ROWPTR and BAD_COLIDX races only
     - default
   * - ``race_jasper``
     - 8207
     - 28, more aborts of finishing commands
     - slow write responses
   * - ``race_marble``
     - 8208
     - 28, three resets
     - 30% ready stalls
   * - ``race_onyx``
     - 8209
     - 28, three resets, more races
     - 1,000 cycles of read latency, 500 of jitter
   * - ``race_quartz``
     - 8210
     - 32, more of every race
     - 50 cycles of read latency, 600 of jitter
   * - ``race_slate``
     - 8211
     - 32, read error races only, more read errors elsewhere
     - no latency
   * - ``race_topaz``
     - 8212
     - 32, more aborts of finishing commands and of parked queues
     - R bursts without interleaving, 400 cycles of jitter

``python3 gen_race.py --seeds first:last --out dir --list file``, run in ``dv/model``, writes further
streams under the names ``race_s<seed>``, whose mix and memory timing are drawn from the seed.

The 12 streams passed, each in 9 to 135 seconds of simulation with three simulations side by side,
and every armed event came (the host prints ``event <name> not seen`` when one does not). Every
kind of race other than the read error took both outcomes. All 31 read error races kept
READ_ERROR. A record that kept OK or OVERFLOW had its W beat at least 4 cycles before the abort
write, and one that became ABORTED at least 10 cycles after it. An error status was kept by 25
records whose W beat came 8 to 1,412 cycles after the abort write, because the design does not turn
a command that has met an error into ABORTED while it drains (see the known issues). Across the
resets, 188 guarded beats were found with their record in memory and checked.
111 further streams (``race_s8300`` to ``race_s8411`` without ``race_s8408``, which was stopped)
passed on the same testbench before the abort distance report was added, with 2,862 guarded beats
checked, and READ_ERROR kept in 190 of 196 read error races.

Command boundaries and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/model/gen_boundary.py`` writes the cases of command starts and kills that meet the boundary
registers of the units, and of reset release. Every command result and record is bit-exact against
the model, and every case ends with a command that completes normally.

The abort sweeps cannot see the start of a command at the ports, so they write the queue's abort in
every cycle from the one after the doorbell to 40 cycles later, and then from the one after a
Q_ENABLE write to 8 cycles later with a second descriptor pending behind the first. Each offset gets
its own command. The record must be ABORTED, or the command's own outcome with its output, as the
specification permits when the record was already issued. Every pending descriptor must be ABORTED,
and a command of the same kind on another queue, enabled right after the abort, must complete
bit-exact. With 300 cycles of read latency no command can complete inside the sweep, so ABORTED is
the outcome seen.

After a reset in mid-traffic the descriptors
committed before it get no record and their output regions and completion rings are not checked.
Every other byte, the cleared queue registers and the commands that follow are checked.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Cases
     - Contents
   * - ``start_after_empty_spmv_same_queue``
     - SPMV with m = 1 and nnzb = 0 between two commands on one queue, behind and ahead of every
       command kind, in every type, with alpha of either sign and beta zero or not
   * - ``start_after_empty_spmv_other_queue``
     - the same empty SPMVs on a queue of their own, taking turns with every command kind on
       another queue, and a command that starts right after two empty ones
   * - ``empty_spmv_back_to_back``
     - 8 empty SPMVs posted on an enabled queue, 8 committed before the enable so that they run
       without a gap, 8 spread over four queues, then an SPMV with data
   * - ``abort_sweep_spmv``, ``abort_sweep_spgemm``, ``abort_sweep_convert``, ``abort_sweep_dot``
     - abort 0 to 40 cycles after the doorbell and 0 to 8 cycles after the enable, in every type
       (CONVERT alternates its direction)
   * - ``abort_write_hold_axpy_fp64``
     - AXPY FP64 of 2,048 elements with reads after 12 cycles and B after 10. AWREADY and WREADY of
       write port 0 are held low for 1,600 cycles from its first data AW, and the abort is written
       300 cycles into the hold, when the port's staging buffer is full and a burst is cut part
       way. The command completes as ABORTED, then an AXPY of 300 elements completes as OK.
   * - ``reset_release_ports``
     - resets of 1 to 10 cycles after register and window writes, with the next access starting 0
       to 6 cycles after ``rst_ni`` rises, a read that starts in the reset window, a write and a
       descriptor in the first cycle after reset, then an SPMV
   * - ``reset_mid_spmm``, ``reset_mid_symbolic``, ``reset_mid_convert_csr_bcsr4``,
       ``reset_mid_convert_bcsr4_csr``, ``reset_mid_dot``, ``reset_mid_axpy``
     - reset 700 to 3,000 cycles into a long command with one descriptor pending behind it and one
       on a disabled queue, the registers of both queues read as cleared, then commands of the same
       kind on both queues. SPMV and SPGEMM are covered by ``queue_reset_mid_traffic`` and
       ``spgemm_reset_mid_traffic``.

Cover point cases
~~~~~~~~~~~~~~~~~

``dv/model/gen_cover.py`` writes directed cases for cover points that the other cases leave unhit:
``queue_weight_change_pending`` (weights written while descriptors are pending),
``queue_reset_data_write_in_flight`` (reset 5,000 cycles into an SPMV whose data writes wait 20,000
cycles for their B responses) and ``spmv_write_error_port0_fp32`` (SLVERR on a y beat of write port
0), beside the earlier cases of that file.

Cover points
~~~~~~~~~~~~

The cover points sit in ``dv/tb/irz_tb_cover.sv``, which is bound into ``irz_tb``. They read only the
ports of the block and the state of the testbench models. The module keeps its own copy of every
committed descriptor from the APB port and decodes each completion record from the W channel, so a
record is seen together with the command it belongs to. Each point is a ``cover property`` named
``cp_<item>``, and its count (cycles in which the event occurred) is written to the coverage file of
a run built with ``--coverage-user``. In the table ``<type>`` stands for fp64, fp32, bf16 and int8,
``<p>`` for a port number, and a record is taken when its W beat is accepted.

Two events have no cover point because they cannot occur at the ports of a correct design. A BOUNDS
record needs a write outside its region, and the descriptor check keeps every region inside the
address space, so the write engine's region check is exercised by its unit tests (``wr_bounds``,
``wr_bounds_stalls`` and ``wr_bounds_unstrobed``) and not at the top. The write engine issues every
burst of a port with one AWID, and AXI returns the B responses of one ID in order, so B responses
ahead of an older burst cannot be seen either.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 30 46 24

   * - Cover point
     - Observes
     - Cases expected to hit it
   * - ``cp_status_<status>``
     - a record with each status: ok, bad_descriptor, read_error, write_error, bad_rowptr,
       bad_colidx, overflow and aborted
     - all cases, error and abort cases
   * - ``cp_record_error``
     - an error response to a record write
     - ``spmv_record_error``
   * - ``cp_ok_<command>_<type>``, ``cp_ok_symbolic``, ``cp_ok_convert_<bcsr4|csr>_<type>``
     - an OK record of SPMV, SPMM, SPGEMM, DOT and AXPY in each type, of SYMBOLIC, and of CONVERT
       in each direction and type (the direction is the destination format)
     - the random cases of each command
   * - ``cp_spmv_beta_zero_pos``, ``cp_spmv_beta_zero_neg``, ``cp_spmv_beta_nonzero``,
       ``cp_spmm_beta_zero``, ``cp_spmm_beta_nonzero``
     - an OK SPMV or SPMM whose beta is +0, -0 or not zero
     - ``spmv_beta0*``, ``spmv_alpha_beta_*``, ``spmm_*_beta0``, ``spmm_*``
   * - ``cp_spmv_no_blocks``, ``cp_spmv_empty_row``, ``cp_spmv_long_row``
     - an OK SPMV with nnzb 0, with an empty block row among others, or with a block row of at
       least 512 blocks (read from A's row pointers in memory)
     - ``spmv_no_blocks_fp64``, ``spmv_empty_rows_fp32``, ``spmv_long_rows_*``
   * - ``cp_<command>_edge``
     - an OK SPMV, SPMM, SPGEMM, SYMBOLIC or CONVERT with m, k or n not a multiple of 4
     - the random cases
   * - ``cp_spmv_high_index``, ``cp_spgemm_high_index``, ``cp_convert_high_index``
     - an OK command with k (or n) of 2^31 - 16 or more
     - ``*_high_index_*``, ``convert_*_high_k*``
   * - ``cp_spmv_invalid_flag``, ``cp_spmv_overflow_flag``, ``cp_dot_invalid_flag``,
       ``cp_axpy_overflow_flag``
     - an OK record with the invalid or overflow flag
     - ``spmv_special_*``, ``dot_*_40_*``, ``axpy_*_40_huge``
   * - ``cp_spmm_multi_panel``
     - an OK SPMM with ceil(n/4) above H (2,048, or 1,024 in FP64), so every C row spans panels
     - ``spmm_*_panels``
   * - ``cp_spgemm_multi_panel``
     - an SPGEMM with OK or OVERFLOW in which a written C row has last column minus its first
       column rounded down to 8 of at least H (from C's row pointers and indices in memory, for
       outputs of up to 65,536 block rows)
     - ``spgemm_extent_*``, ``spgemm_window_c7_2054_fp32``, ``spgemm_window_c3_2050_fp32``
   * - ``cp_dot_partial_beat_<type>``, ``cp_axpy_partial_beat_<type>``
     - an OK DOT or AXPY whose x or y does not end on a 64-byte beat
     - ``dot_<type>_5_same``, ``dot_<type>_15``, ``axpy_<type>_17``
   * - ``cp_cap_exact_<command>``, ``cp_cap_short1_<command>``, ``cp_cap_zero_spgemm``
     - an OK SPGEMM or CONVERT whose count equals cap, an OVERFLOW whose count is cap + 1, and an
       SPGEMM OVERFLOW with cap 0 (command spgemm, convert_bcsr4 or convert_csr)
     - ``spgemm_cap_*``, ``convert_*_cap_*``
   * - ``cp_read_error_slverr``, ``cp_read_error_decerr``
     - a READ_ERROR record after an SLVERR or a DECERR read beat
     - ``*_read_error*``, ``spmv_read_decerr_fp32``
   * - ``cp_read_error_with_abort``
     - a READ_ERROR record of one queue after another queue was aborted while the command ran
     - ``queue_read_error_abort``, ``spgemm_read_error_abort``
   * - ``cp_bad_rowptr_<first|decrease|last>``, ``cp_bad_rowptr_b``
     - a BAD_ROWPTR record whose address is entry 0, an inner entry or the last entry of a row
       pointer array, and one in B's array
     - ``spmv_bad_rowptr_*``, ``convert_*_bad_rowptr_*``, ``spgemm_b_rowptr_*_referenced``
   * - ``cp_bad_colidx_<range|order>``, ``cp_bad_colidx_b``
     - a BAD_COLIDX record whose index (read from memory) is out of range or not increasing, and
       one in B's array
     - ``spmv_bad_colidx_*``, ``convert_*_bad_colidx_*``, ``spgemm_b_colidx_*_referenced``
   * - ``cp_bad_descriptor_<cause>``
     - a BAD_DESCRIPTOR record whose descriptor has exactly one fault: opcode, type, dim_zero,
       dim_large, ld, count, align or region
     - ``spmv_bad_descriptor``, ``spmm_bad_leading_dimension``
   * - ``cp_abort_running``
     - the first record after an abort is ABORTED and data traffic was seen since the previous
       record
     - ``queue_abort_running``, ``*_abort``
   * - ``cp_abort_pending``
     - a second or later ABORTED record after one abort, which never ran
     - ``queue_abort_pending``, ``tb_bad_descriptor``
   * - ``cp_abort_halted``, ``cp_abort_with_resume``, ``cp_resume_halted``
     - an abort of a halted queue, abort and resume in one Q_CONTROL write, and a resume of a
       halted queue
     - ``queue_abort_halted_resume``, error cases
   * - ``cp_abort_race_completed``
     - an abort written while a record of the queue waits for its B response, so the command keeps
       its status
     - ``queue_abort_record_in_flight``
   * - ``cp_commit``, ``cp_slot_reuse``
     - a committed descriptor, and the ninth commit of a queue since reset
     - every case, ``queue_ring_full_drop``
   * - ``cp_doorbell_missing_words``, ``cp_doorbell_refused_drop``, ``cp_doorbell_while_aborting``
     - a refused doorbell after fewer than 32 window words, with the drop flag set, and with all
       words and fewer than 8 descriptors outstanding, which leaves ABORTING as the cause
     - ``queue_ring_full_drop``, ``tb_apb_errors``, ``queue_abort_ring_of_one``
   * - ``cp_drop_flag_set``, ``cp_drop_flag_read``
     - a refused window write, and a Q_STATUS read with the drop flag
     - ``queue_ring_full_drop``, ``tb_apb_errors``
   * - ``cp_weight_1_contended``, ``cp_weight_15_contended``
     - a record of a queue with weight 1 or 15 while another enabled queue has descriptors
       outstanding
     - ``queue_weights_mixed``, ``queue_sixteen_mixed_weights``
   * - ``cp_weight_change_pending``, ``cp_disable_pending``
     - a weight change or a Q_ENABLE clear while the queue has descriptors outstanding
     - ``queue_weight_change_pending``, ``queue_disable_pending``
   * - ``cp_sixteen_queues_mixed_weights``
     - all 16 queues enabled with descriptors outstanding and not all weights equal
     - ``queue_sixteen_mixed_weights``
   * - ``cp_cpl_ring_of_two``, ``cp_cpl_phase_wrap``, ``cp_cpl_size_max``
     - a record in a ring of 2, a record with phase 0, and a record in a ring of 65,536
     - ``tb_bad_descriptor``, ``queue_cpl_ring_full``
   * - ``cp_cpl_ring_full``, ``cp_cpl_full_skip``
     - a record that leaves the ring with size - 1 unread records while the queue has descriptors
       outstanding, and a record of another queue while such a ring stays full
     - ``queue_cpl_ring_full``, ``queue_cpl_full_skip``
   * - ``cp_global_regs_read_at_reset``, ``cp_queue_regs_read_at_reset``
     - every global register read after a reset before the first commit, and every register of a
       queue (one window word included) read before any write to that queue
     - ``reg_reset_global_all``, ``tb_reg_reset``
   * - ``cp_pslverr_<cause>``
     - PSLVERR for an unmapped or misaligned address, a partial PSTRB, a read-only register, weight
       0, a window write to a full ring, a doorbell, a ring register of a busy queue, Q_CPL_SIZE
       above 65,536 and Q_CPL_READ at or above the ring size
     - ``tb_apb_errors``, ``queue_ring_full_drop``
   * - ``cp_err_status_read_valid``, ``cp_err_clear_after_error``
     - an ERR_STATUS read with the valid bit, and an ERR_CLEAR write after it
     - ``tb_bad_descriptor``, ``spmv_bad_descriptor``
   * - ``cp_irq_raised``, ``cp_irq_cleared_w1c``, ``cp_irq_masked``
     - a rising edge of ``irq_o``, and a falling edge within four cycles of an IRQ_STATUS write or
       of an IRQ_ENABLE write
     - ``queue_weights_mixed``, ``spmv_irq_masked``
   * - ``cp_apb_first_cycle``, ``cp_apb_first_cycle_later_reset``
     - an APB setup phase in the first cycle after reset (the cycle after the fourth rising edge of
       ``clk_i`` after ``rst_ni`` rises), after the first reset and after a later one
     - ``tb_reg_reset``, ``reset_release_ports``
   * - ``cp_reset_mid_read``, ``cp_reset_mid_write``, ``cp_reset_record_in_flight``
     - reset asserted with read bursts, data write bursts or a record write outstanding
     - ``queue_reset_mid_traffic``, ``queue_reset_data_write_in_flight``,
       ``queue_reset_record_in_flight``
   * - ``cp_rd<p>_ar_stall``, ``cp_rd<p>_r_gap``
     - ARVALID held against a low ARREADY, and a cycle without RVALID while a burst of the port has
       returned some but not all of its beats (RREADY is never low out of reset)
     - every case with the default stall rate
   * - ``cp_rd<p>_reorder``, ``cp_rd<p>_interleave``
     - a burst that completes before an older burst of the port, and an R beat of another ID inside
       an unfinished burst
     - every case with the default memory
   * - ``cp_rd<p>_id_reuse_close``
     - an ARID issued again at most four cycles after the RLAST of its previous burst
     - most cases with the default memory
   * - ``cp_rd<p>_slverr``, ``cp_rd_decerr``, ``cp_wr<p>_slverr``
     - an SLVERR read beat on each read port, a DECERR read beat, and an SLVERR data write on each
       write port
     - error cases, ``spmv_write_error_port0_fp32``
   * - ``cp_wr<p>_aw_stall``, ``cp_wr<p>_w_stall``, ``cp_wr<p>_b_held``
     - AWVALID or WVALID held against a low ready, and a B response later than the write latency
       plus jitter after its last W beat
     - every case with the default stall rate, ``*_slowwrite``
   * - ``cp_rd_burst_o<offset>_b<beats>``, ``cp_wr_burst_o<offset>_b<beats>``
     - a read or write burst of each legal length at each 64-byte offset in its 256-byte granule
     - the random cases

Formal
------

``make formal`` runs SymbiYosys on every ``dv/formal/<unit>/<proof>.sby``, two proofs at a time,
and prints one ``PASS`` or ``FAIL`` line per proof. A proof that ends undecided, runs past
``FORMAL_TIMEOUT`` (240 seconds) or cannot start because a tool is missing fails the target. The proofs, their sizes, depths and planted faults are described in
doc/formal.rst.

Mutants
-------

Each row of ``dv/mutants/mutants.tsv`` is a one-line fault of the RTL that the test named in the row
must catch. The runner and the outcome of each row are described in the build and check flow
document. A mutant that stops a test from finishing is caught only by a cycle watchdog, because the
runner's wall-clock guard never counts as a kill. Every unit testbench that a row names therefore
ends a test that outlives its cycle limit with a failure. The limit is a constant of the testbench
or a plusarg (``+watchdog=N`` or ``+max_cycles=N``).

Coverage
--------

Code coverage is collected by Verilator during ``make test``. Every testbench is built with
``--coverage-line --coverage-user``, and each test writes its own coverage file to
``<build dir>/coverage/<test>.dat``. ``make coverage`` merges the files of every test of
``make test``, the unit tests and the CI set of the top level, with ``verilator_coverage``, counts
the points that lie in ``rtl/`` and compares the totals with the requirement. The tests of
``make regress`` and ``make perf`` are not counted, and those targets build without coverage. The
merged file (``build/coverage/merged.dat``) and the list of missed points
(``build/coverage/misses.txt``) are kept, and annotated sources can be produced from the merged
file with ``verilator_coverage --annotate``.

Coverage is taken from the test regression itself because a second regression would not fit in
the CI time. Instrumentation makes the generated C++ of the top-level testbench about 40% larger.
Most of that is two functions that register the coverage points, which compile without optimization
(see the build and check flow document).

Points
~~~~~~

.. list-table::
   :header-rows: 1

   * - Verilator point
     - Placed on
     - Counted as
   * - line, label ``block``
     - every block of procedural statements
     - the source lines of the block's own statements
   * - line, labels ``if``, ``elsif``, ``else``
     - each arm of an ``if ... else if`` chain
     - one branch, and the lines of the arm's own statements
   * - line, label ``case``
     - each item of a ``case``, including ``default`` where it is written
     - one branch, and the lines of the item's own statements
   * - branch, labels ``if``, ``else``
     - the two arms of an ``if`` outside a chain, the else arm also when the source has none
     - one branch, and the lines of the arm's own statements
   * - branch, labels ``cond_then``, ``cond_else``
     - the two arms of a ``?:`` operator, also in continuous assignments
     - one branch, and the line of the operator
   * - user
     - each ``cover property``
     - a cover point when its label starts with ``cp_``

A point of a module is counted once, with its counts summed over every instance and every test.
A line is hit when one of the points that name it has a nonzero count, and a branch is hit when
its count is nonzero. Continuous assignments other than ``?:`` carry no point, and neither toggle
nor expression coverage is collected, so logic written as plain ``assign`` statements is not
measured. A ``case`` without a ``default`` item has no point for the values that match no item.

Exclusions
~~~~~~~~~~

``dv/coverage_exclusions.txt`` holds one exclusion per line: a file pattern, the lines (``n``,
``n-m``, one point as ``n:column``, or ``synthesis-off`` for the regions inside
```ifndef SYNTHESIS``), and the reason. Code is excluded only when it is not part of the netlist
or cannot run in simulation, and never to reach the figure. An exclusion that matches no point
fails the target, so that an entry does not outlive its code.

.. list-table::
   :header-rows: 1

   * - Code
     - Reason
   * - assertions and their helper logic inside ```ifndef SYNTHESIS``
     - not part of the netlist, and the fail arm of an assertion is never taken in a passing run
   * - the constant functions of ``irz_ram_sp`` and ``irz_ram_1r1w`` that choose the macro tiling
     - they run only while parameters are elaborated, so their points never count

Results
~~~~~~~

The target prints the figures of each file, the two totals beside the requirement and every
cover point with its count, then ``N passed, M failed``. The line total, the branch total, each
cover point that was never hit, each test without a coverage file and each unreadable line count
as one failure. A miss whose name (``coverage_line``, ``coverage_branch``, the cover point or the
test) is listed in ``dv/tests/known_failing.txt`` is printed as KNOWN-FAIL and does not fail the
target, in the same way as a known failing test.

The tests of ``make test`` (19 unit testbenches with 320 tests, the model self-check and case
generation, and the 162 top-level tests of the CI set) reached 99.7% of 6,441 lines and 99.2% of
2,808 branches in ``rtl/``, against the requirement of 90% (``make coverage``), and hit all 191
cover points. Six command-processor unit tests failed in that run and left no coverage file, and
``make coverage`` counted each of them as a failure. The four ``cp_rd<p>_ids_128`` points were removed before that run, because no
command can hold every read ID of a port (doc/known_issues.rst, Read IDs held per port), and the
four ``cp_rd<p>_id_reuse_close`` points were added. At 3,000 cycles of read latency
(``+rd_latency=3000``) ``spmv_beta_fp32_slow_memory`` holds 111 to 115 bursts per port, as the read
memories report at the end of the run.

Instrumentation slows simulation, most in the testbenches with wide generate loops. The SpMV unit
throughput case ran 147 seconds with coverage and 29 without it, in two runs on the same RTL whose
machine load was not the same.
