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
SLVERR or DECERR, and each such beat uses up one count of the entry.

Write memory
~~~~~~~~~~~~

Each write port accepts AW bursts and matches W beats to them in AW order. WREADY is only raised
while an accepted AW still waits for beats, which AXI4 allows. A burst is answered on B after the
write latency plus a random jitter, and due responses of different IDs are returned in random order.
AWREADY, WREADY and BVALID are dropped at random with the stall probability. A burst that touches a
beat listed by ``wr_err`` receives SLVERR. Its data is still written, so a record that received an
error can be read back by the host.

An AW whose address falls in a completion ring that the host programmed is taken as a record write.
The record checks and the completion bound rely on this, so a case must not place data inside a ring.

Host
~~~~

The host drives APB4 with PPROT 0, PSTRB 0xF on writes and 0 on reads. It runs ``script.txt`` line by
line, and an access can start in the first cycle after a reset. While the script waits in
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
   * - ``perf_rate name count [target]``
     - reads PERF_CYCLES, prints ``PERF`` with count / PERF_CYCLES as a rate per cycle and, when a
       target is given, fails below it
   * - ``irq_expect v``
     - checks ``irq_o``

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
   * - every record against ``expect.txt`` under its masks, in arrival order per queue
     - host, at consumption
   * - no record beyond ``records_total``, and every expected record seen by the end
     - host
   * - every ``mem`` line of ``expect.txt``, bytes under the mask, after the script and a drain
     - host, at the end
   * - PSLVERR and read data of every scripted access
     - host
   * - PREADY low for at most 16 cycles per access once out of the reset window
     - host
   * - Q_CPL_WRITE below the ring size
     - host
   * - ``irq_o`` high while a modelled IRQ_STATUS bit is enabled, low while IRQ_ENABLE is 0
     - host
   * - while ``rst_ni`` is low and for two cycles after, every valid and ready output, PREADY and
       ``irq_o`` low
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
   * - no ARID reused while outstanding on its port
     - read memory
   * - WLAST on the last beat of each burst, W beats in AW order
     - write memory
   * - a record is one beat with 32 strobed bytes
     - write memory
   * - RREADY and BREADY high out of the reset window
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
cases of SPGEMM are listed in ``dv/tests/perf_tests.txt`` in the same form. The memory and watchdog
settings are plusargs.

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

The performance targets of the requirements are stated for a memory with latency and jitter but
without stalls, so performance tests run with ``+rd_stall=0 +wr_stall=0``.

Test plan
---------

Directed cases written from the interface specification sit in ``dv/tests/cases``. Cases generated
by the reference model are written to ``build/cases`` at test time. Both are listed in
``dv/tests/top_tests.txt``.

.. list-table:: Directed cases
   :header-rows: 1

   * - Case
     - Contents
   * - ``reg_reset``
     - reset values of the global registers and of queues 0, 7 and 15, again after a second reset
       that follows register writes, with the first access in the first cycle after reset
   * - ``apb_errors``
     - unmapped and misaligned addresses, writes to read-only registers, partial PSTRB, weight 0,
       ring registers while enabled, Q_CPL_SIZE and Q_CPL_READ limits, a refused doorbell, a full
       ring with the drop flag and a refused retry
   * - ``bad_descriptor``
     - BAD_DESCRIPTOR records for an unknown opcode and a zero dimension, halt and resume, ERR_STATUS kept and cleared, IRQ_STATUS and ``irq_o``, the
       phase of a ring of two, and abort of eight pending descriptors in ring order

SPGEMM and SYMBOLIC
~~~~~~~~~~~~~~~~~~~

The SPGEMM and SYMBOLIC cases are generated by ``dv/model/gen_future.py`` with every opcode in the
model's build, so their records expect the command to run. Every case is bit-exact against the model
and is also checked by ``irz_tb_csr_check`` and the completion-bound monitor. After the record of a
single SPGEMM that ends with OK or OVERFLOW, the host reads PERF_BUSY and expects one busy cycle per
block product (each pair of a stored A(I, K) and a stored B(K, J)), and four per product in FP64. The
last column names the rows of the design review that a case covers.

Every case of the table passes against the build with the SpGEMM path, except the five high-index
cases. Their C rows reach block column 0 and block columns near 2^29, and the command runs for a time
proportional to that span (about 0.55 cycles per block column), so no record arrives before the
watchdog. They run with ``+action_limit=100000`` and are listed in ``dv/tests/known_failing.txt``. The
performance case took 27,672 cycles (PERF_CYCLES) with PERF_BUSY equal to its 82,644 block products,
so the block units were 74.7% busy against the 70% target.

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
   * - ``spgemm_perf_fp32_banded_4096`` (``dv/tests/perf_tests.txt``)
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

Cover points are read from the cases that exercise them. The testbench has no covergroups yet, so
the list is not measured by the coverage target.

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

The performance list (``make perf``) holds ``convert_perf_fp32_8192`` and ``convert_perf_fp64_8192``
(CONVERT CSR to BCSR4 on the SPMV matrix of the requirements, nonzeros per PERF_CYCLES, FP32
required at 1.0 and FP64 reported), and the long correctness cases ``dot_perf_fp32_1048579``,
``axpy_<type>_1048579`` (FP64, FP32, BF16) and ``dot_int8_131075_wrap``, which take minutes to tens of
minutes of simulation and so run outside CI.
