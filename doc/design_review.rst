Design review
=============

The architecture was reviewed before any RTL was written by reviewers who had no part in it and who
were given only the requirements and the plan. They worked concrete cases through the plan and
reported the faults they could show. A second reading of the plan later added Q1 and Q2. The
specification of the parts that changed after the plan was read again in the same way, and the
budget of the SpMV path was worked again, which added R14 to R17. Each row
gives the failing case, its severity, the change made, and the test or run that covers it. The last
column says whether that test exists in this repository today.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - R1
     - An FP32 SPGEMM window whose C columns run from 5 to 132 has an extent of 128, which fits a
       128-block panel, but the panel base rounds down to 0 and column 132 falls into the next row's
       slots. At W = 1 columns 3 and 2050 collide across the two accumulator halves. C is silently
       wrong.
     - serious
     - The fit test and the split threshold both use max - floor8(min) < P, and every later panel
       base is rounded down to 8.
     - Top-level ``spgemm_window_c<first>_<last>_<type>``: extents of P - 1 and P after rounding
       for W = 1, 4, 8, 16 and 32 in every type, and columns 5..132, 7..2054, 3..2050 and 5..68
       (present, passing).
   * - R2
     - A fully dense 4,096-square A gives 1,024 blocks (64 KB) per block row. No window size fits the
       A buffer half, so the window former has no legal choice and hangs.
     - serious
     - A one-row window and every panel pass use the A half as a FIFO in k order. The A-fit test
       applies only to windows of two rows or more.
     - Top-level ``spgemm_long_row_fp32_2000``, ``spgemm_long_row_fp64_1000``,
       ``symbolic_long_row_2000`` and ``symbolic_long_row_1000`` (present, passing).
   * - R3
     - An FP64 SPGEMM C row spanning 1,500 blocks. Panels were 2,048 blocks wide, the whole
       accumulator, so the row overran the half that was draining.
     - serious
     - The half capacity H is 2,048 blocks for 4-byte accumulators and 1,024 for FP64. Rows split at
       H and panels are H wide.
     - Top-level ``spgemm_extent_<type>_h<H>`` with C rows of H - 1, H and 3H + 5 blocks of extent
       in every type, ``spgemm_extent_dense_fp32_h2048`` and ``spgemm_extent_dense_fp64_h1024``
       (present, passing).
   * - R4
     - SPMM BF16 with ncols = 128 and ldc = 128 drained all 128 panel column blocks (512 columns),
       overwriting later rows and writing past the region. SPMV with n = 5 wrote y elements 5 to 7.
     - serious
     - Dense outputs are clipped to the matrix with byte strobes on edge beats. SPMM drains only the
       column blocks below ceil(ncols/4) and masks padding columns. The +0 padding rule applies to
       BCSR outputs only.
     - Top-level ``spmv_clip_m5_fp64``, ``spmv_clip_m5_fp32``, ``spmv_clip_m5_bf16`` and
       ``spmv_clip_m5_int8`` with guard bytes around y (present, passing), and
       ``spmm_<type>_9x13_n130_ldc130``, ``spmm_<type>_9x13_n130_ldc137`` and
       ``spmm_<type>_example_n128`` in every type, with guard bytes around C and between its rows
       (present, passing).
   * - R5
     - Queue 7 is aborted while queue 2's SPGEMM takes an SLVERR. The kill dropped queue 7's ABORTED
       records or counted their B responses against queue 2. The record B response of command N also
       decremented the count of command N + 1.
     - serious
     - Records use their own write channel and outstanding counter, exempt from kill and from the
       per-command B count. A record write error goes to the error register and the error interrupt.
     - Top-level ``queue_read_error_abort``: SLVERR in mid-SPMV while another queue with pending
       descriptors is aborted, one record per committed descriptor, and its SPGEMM form
       ``spgemm_read_error_abort`` (both present, passing).
   * - R6
     - Each SpMV A block was written into and read from a single-port staging RAM, 1.5 accesses per
       cycle, capping a unit at 0.5 blocks per cycle (53% useful beats). A slow context also blocked
       its unit's in-order channel.
     - serious
     - Staging is 32 KB of 1R1W RAM per unit, and A requests are issued only against staging slots
       already reserved.
     - ``spmv_perf_fp32_8192`` in ``make test``: 82.3% useful read beats, 104,493 cycles (present,
       passing).
   * - R7
     - Each port's reorder buffer returned one beat per cycle, so four in-order A channels whose heads
       sit on random ports saturated near 2.6 beats per cycle (68% of peak).
     - serious
     - Each port's reorder buffer is four 1R1W banks by beat position, serving up to four clients in
       one cycle.
     - Read-engine unit test ``rd_collide_one_port`` (present, passing) and top-level
       ``spmv_perf_fp32_8192`` (present, passing).
   * - R8
     - CONVERT CSR to BCSR4, FP32, on the SPMV matrix needs 1.02 write beats per nonzero, so one write
       channel gives 0.976 nonzeros per cycle.
     - serious
     - The converter uses two write channels, one per port. FP64 below about 0.4% density cannot reach
       one nonzero per cycle on two write ports, so the target is measured in FP32 and the FP64 figure
       is reported beside it.
     - ``convert_perf_fp32_8192`` in ``make test``: 1.020 nonzeros per cycle (328,910 cycles), and
       ``convert_perf_fp64_8192`` in ``make perf`` beside it at 1.003 (present, passing).
   * - R9
     - SPGEMM on the banded matrix. Small k-groups at window edges stall the 13-cycle recurrence for
       about 72 cycles per 16-row window, and B row metadata read per A block saturates the metadata
       channel, giving about 69 to 74% busy.
     - serious
     - B row metadata sits in a k-indexed table read once per distinct k. Windows go up to 32 rows
       (P = 64), and k-groups over 16 members are split. About 81% is estimated.
     - ``spgemm_perf_fp32_banded_4096`` in ``make test``: 74.2% busy, 27,835 cycles (present,
       passing).
   * - R10
     - Cyclic reuse of 9 long B rows, each spanning every set. LRU among unpinned ways misses on every
       access.
     - moderate
     - The victim is the unpinned way whose block row appears furthest ahead in the 64-entry
       lookahead, or not at all, with LRU breaking ties.
     - B cache unit tests ``bc_cyclic_rows`` and ``bc_cyclic_default_cfg``: fills equal the
       next-use reference (480 and 1,408) against 720 and 3,456 for LRU (present, passing).
   * - R11
     - A ring is full. Word 0 of a ninth descriptor is dropped, words 1 to 31 land in a slot freed
       later, and the doorbell commits a mixed descriptor. A doorbell on a full ring overwrote pending
       entries.
     - moderate
     - A dropped window write sets a sticky drop flag. A doorbell returns PSLVERR and commits nothing
       when the ring is full or the flag is set, and clears the flag.
     - Command-processor unit test ``full_ring_drop_flag`` and top-level ``queue_ring_full_drop``
       (present, passing).
   * - R12
     - B's row pointers are malformed only in rows that A never references. The design completes OK
       while a model checking the whole array reports BAD_ROWPTR.
     - moderate
     - B's row pointers and indices are checked only for the rows that A references, and the model
       checks the same entries.
     - Top-level ``spgemm_b_<fault>_referenced`` and ``spgemm_b_<fault>_unreferenced`` for five
       faults, and their SYMBOLIC forms (present, passing).
   * - R13
     - SpMV x reads. Four random 16-byte reads per cycle on 8 single-port banks load the banks to 91%.
     - moderate
     - The gather cache has 16 single-port banks interleaved on x-block address bits.
     - Top-level ``spmv_perf_fp32_8192`` (present, passing).
   * - Q1
     - A ring is full and the host writes words 0 to 15, which are dropped and set the drop flag. A
       slot frees, still holding an old descriptor, and words 16 to 31 are accepted. The doorbell is
       refused and clears the flag. A retried doorbell then committed 16 old and 16 new words, and with
       all 32 writes dropped it reran the old command.
     - serious
     - Each queue keeps a mask of the window words accepted since the last doorbell. A doorbell
       commits only with all 32 bits set, and every doorbell clears the mask.
     - Command-processor unit test ``retry_rejected_doorbell`` and top-level ``queue_ring_full_drop``
       (present, passing).
   * - Q2
     - The completion ring had only a base and a size, so the engine could not tell that it was full.
       With 8 records and a slow consumer the ninth record overwrote the first before it was read.
     - serious
     - Each queue has a completion read index written by software. A record slot is reserved before a
       descriptor is dispatched or aborted, and a queue with a full completion ring is skipped by
       arbitration.
     - Command-processor unit test ``completion_ring_flow`` and top-level ``queue_cpl_ring_full``
       (present, passing).
   * - R14
     - SYMBOLIC whose type field is 0, as a driver leaves it, because SYMBOLIC has no type. The row
       scan sized windows with H = 2,048 while the accumulator and the k-merge took the FP64 layout
       with H = 1,024. Rows 0 and 1 with C columns {0, 600} and {88} share a slot, so P came out as
       [0, 1, 2] instead of [0, 2, 3], below the SPGEMM count. A row with columns {476, 1,500} and a
       panel row with columns {0, 3,000, 4,100} failed in the same way.
     - serious
     - SYMBOLIC is one type, chosen in one place. The interface specification states that its type
       field is ignored, so every value from 0 to 15 gives the same P, count and reads.
     - Top-level ``symbolic_type0_c0_600_c88``, ``symbolic_type0_c476_1500``,
       ``symbolic_type0_c0_3000_4100`` and their ``symbolic_type15_*`` forms (present, passing).
   * - R15
     - SPGEMM FP32 with a 256-square A whose only block is at (0, 0). The first window holds one
       entry and the second none. After a window without entries that follows a window with one
       entry, the k-merge stayed busy, the metadata fetcher never reported idle and the command never
       completed.
     - serious
     - The k-merge closes a window without entries after any window.
     - Top-level ``spgemm_fp32_one_block_256``, ``symbolic_one_block_256``, and
       ``spgemm_fp32_one_block_256_b1024``, ``spgemm_fp64_one_block_256_b1024`` and
       ``symbolic_one_block_256_b1024``, whose single A block meets a B row spanning 1,024 block
       columns and is followed by empty rows (present, passing). Row-scan unit tests
       ``fetch_empty_window`` and ``fetch_bad_b_rowptr`` (present, passing).
   * - R16
     - SPGEMM FP32 with an A row of 600 blocks of which only k = 0 meets a non-empty B row. The A
       loader runs ahead and stops when the window releases its half, so how many A value beats are
       read depends on memory timing. An SLVERR on beat 200 gave OK in some runs and READ_ERROR in
       others, against a specification that called every A beat necessary.
     - serious
     - The interface specification lists the beats that each command must read and those that it may
       read. An error on a may-read beat allows either outcome, and the model and the testbench accept
       both there, with the output check applied only to the OK outcome.
     - Top-level ``spgemm_a_slverr_must_read_fp32`` (beat 0), ``spgemm_a_slverr_may_read_200_fp32``
       and ``spgemm_a_slverr_may_read_550_fp32``, each also as ``*_fastmem`` with a memory that
       answers at once (present, passing). Beat 200 gave READ_ERROR and beat 550 gave OK
       under both timings.
   * - R17
     - SPMV target. Two limits bind at about the same level. Row starts (16 contexts per unit, a
       product recurrence of about 17 cycles and one round trip of about 600 cycles per row start,
       over rows of 158 blocks) give about 0.77 blocks per cycle per unit. A-read IDs (24 per port per
       unit, each held about 442 cycles under in-order return) give about 0.79. The 80% target needs
       0.771. The index quota (8 per port, about 0.83) is next. Raising one bound alone gains little.
     - serious (target missed)
     - The bounds were raised together, within 128 IDs per port and in-order return to each
       consumer: 32 contexts per unit with a pick from registered state, an ID freed at the last beat
       of its burst with the data held in a reorder slot allocated apart from the ID, 11 index IDs
       taken from the row pointer client, and a deeper index tag queue.
     - ``make test``, test ``spmv_perf_fp32_8192`` (present, passing at 82.8%), with the per-unit
       stall breakdown that the testbench prints for it.

Later work
----------

The plan's sections on SDDMM, on the dense operand path with SPMM in multi-row windows, and on unit
boundaries and reset were read in the same way by two reviewers, with the requirements, the whole
plan and the unit documents. Rows S1 to S5 concern SDDMM, P1 to P4 the dense operand path and SPMM
windows, and U1 the unit boundaries. SDDMM and the dense operand path are not built yet, so their
fixes are part of the plan and their tests do not exist yet.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - S1
     - SDDMM FP32, 4,096 square, k = 64, 79 blocks per S row. Each B tile serves one member, and
       tiles reached the block units through a dispatcher that takes one job per cycle, so at most
       one product per cycle (25% busy).
     - serious (budget)
     - Tiles go through the dense operand path at up to four per cycle, and the staging is banked by
       J mod 4 so each unit reads one tile per cycle.
     - SDDMM performance case with the stall count per unit, and a dispatcher unit test at four jobs
       per cycle (not present, SDDMM is not built).
   * - S2
     - Same case. B pieces on fixed element-row channels with 22 IDs per port: with a 256-byte row
       pitch each channel uses one port, 0.25 beats per cycle per channel and 1.0 in all (25% busy),
       while the ports sit 75% idle.
     - serious (budget)
     - B pieces are issued on the read channel of their port, with an SDDMM quota of at least 72 IDs
       per port. The specification states that a row stride that is a multiple of 1 KB puts a chunk
       on one port and recommends a padded ldb.
     - SDDMM performance cases at ldb = 64 and ldb = 256 (not present, SDDMM is not built).
   * - S3
     - Same case with S1 and S2 fixed. With the staging in two halves a window computes in about 316
       cycles but fills in about 666, so at most 67% busy (63% with the imbalance of J mod 4).
     - serious (budget)
     - The staging runs as a ring with room for at least three windows' chunks (about 80 KB each), so
       fills start two windows ahead of use.
     - SDDMM performance case (not present, SDDMM is not built).
   * - S4
     - SDDMM with n = 4,097 and a stored block in the last column block. Whole 256-byte pieces of rows
       4,097 to 4,099 read up to 768 bytes past B, so an unmapped page gives READ_ERROR on a valid
       command. k = 1 reads 1 KB per J for 16 bytes, and k = ldb = 100 makes pieces cross 256-byte
       granules.
     - serious (wrong status)
     - No request for element rows at or beyond m or n, the last chunk clipped at k, and pieces split
       at granules, as the SPMM gather does. The specification lists the beats read.
     - Top-level SDDMM cases with m, n, k = 4,097, 4,097, 1 and 5, 7, 100 and guard pages after A and B
       that return SLVERR (not present, SDDMM is not built).
   * - S5
     - SDDMM FP32, m = n = 2^20, k = 64, 79 scattered blocks per row. Windows bounded by column extent
       put every row alone in about 50 panels of one or two blocks, about 2% busy.
     - serious (budget)
     - Windows are bounded by block counts (at most 32 rows, 80 distinct J and H stored blocks),
       accumulator slots go by rank in the window in the bank of J mod 8, and a row with more than 80
       blocks runs in segments of 80.
     - Top-level SDDMM case on a 2^20-wide S with scattered blocks, bit-exact, with its cycle count
       (not present, SDDMM is not built).
   * - P1
     - SPMM FP32, 4,096 square, 79 blocks per row, ncols = 128. A window of 32 rows from the extent
       rule puts 2,528 A blocks in a window that is not a FIFO and whose A buffer half holds 512, so
       unused A blocks are overwritten.
     - serious (wrong C)
     - SPMM's window size is also bounded by the A buffer half and the k-merge's half, as for
       SPGEMM. The present SPMM runs one-row windows whose A half is a FIFO, so it cannot meet this
       case.
     - Top-level ``spmm_fp32_row79_n128``, ``spmm_int8_row79_n130_ldb130``,
       ``spmm_bf16_row600_n16_ldb130``, ``spmm_ncols8200_fp32_row600`` and
       ``spmm_ncols4100_fp64_row600``, with empty rows beside the long ones, bit-exact (present,
       passing).
   * - P2
     - Same case with ldb = 128 (row pitch 512 bytes). Element row 4k + kk always lies on two of the
       four ports, so a channel with 22 IDs per port moves about 0.49 beats per cycle against the 0.83
       needed (60% busy, 30% with ldb = 64).
     - serious (budget)
     - The gather's reads are spread so that every read channel draws on all four ports (issued on
       the channel of their port, or rows rotated over channels by k-group).
     - SPMM performance cases at ldb = 128 and ldb = 64 (not present, the dense operand path is not
       built).
   * - P3
     - Same case. A one-member k-group gives each unit 8 products, and when the row recurs in the next
       k-group the unit waits 5 cycles on the 13-cycle sum path (about 8%). With ncols = 16 about two
       thirds are lost.
     - moderate (budget)
     - The plan no longer claims one product per cycle for one-member k-groups. The specification is
       to state the stall bound and the budget counts it.
     - SPMM performance cases at ncols = 128 and 16 (not present, the dense operand path is not
       built).
   * - P4
     - SPMM FP32 with ncols = 8,200 (2,050 column blocks, more than H) or FP64 with ncols = 4,100,
       with a row that has no A blocks. Panel bases taken from the k-merge's walk over B indices,
       which dense B does not have, never arrive for a row without members, so the command hangs.
       B metadata clients beside the old C client would also sum their quotas to 136 IDs per port.
     - serious (hang)
     - SPMM passes are fixed, pass p covering column blocks [pH, min((p + 1)H, nb)), issued for every
       row including empty ones, with no B row table, walk or base handshake. This is how the present
       SPMM source works (doc/spmm.rst, Passes), and SPMM's quotas stay within 128 IDs per port.
     - Top-level ``spmm_fp32_5x6_n8200_ldb8203_ldc8210_panels`` and
       ``spmm_fp64_6x5_n4100_ldb4100_ldc4100_panels``, and ``spmm_ncols8200_fp32_empty_rows``,
       ``spmm_ncols4100_fp64_empty_rows``, ``spmm_ncols8200_fp32_row600`` and
       ``spmm_ncols4100_fp64_row600``, whose first, middle or last block rows are empty (present,
       passing, each record within the completion bound).
   * - U1
     - With the start registered in every unit, a unit is busy at the earliest in the second cycle
       after the command start, so the command processor's two-cycle wait before it samples idle has
       no spare cycle.
     - moderate (race)
     - The command processor counts the boundary registers on both start and kill before it trusts the
       units' idle.
     - Top-level ``start_after_empty_spmv_same_queue``, ``start_after_empty_spmv_other_queue`` and
       ``empty_spmv_back_to_back`` (empty SPMV commands right after other commands), and
       ``abort_sweep_spmv``, ``abort_sweep_spgemm``, ``abort_sweep_convert`` and ``abort_sweep_dot``
       (aborts swept over the first cycles of a command) (present).
   * - W1
     - The memory model of the targets answers writes after 300 to 400 cycles as well as reads. C values
       and CONVERT outputs leave as single-beat bursts, and 128 bursts outstanding per write port
       cover only about 0.73 bursts per cycle over both ports at a B latency of 350 cycles. SPGEMM on
       the banded 4,096 matrix falls to 60.9% busy and CONVERT to 0.63 nonzeros per cycle.
     - serious (missed targets)
     - Each write port merges data bursts of one region that continue each other in a 256-byte granule
       into one AXI burst, holding a committed burst open for up to MergeHold cycles for the next.
       The target cases run with R and B after 300 to 400 cycles.
     - ``spgemm_perf_fp32_banded_4096`` and ``convert_perf_fp32_8192`` in ``make test`` with
       ``+wr_latency=300 +wr_jitter=100``, and the write engine tests ``wr_merge_walk``,
       ``wr_merge_walk_bounds``, ``wr_testcfg_merge_walk`` and ``wr_throughput_merge_single_beat``
       (present, passing).
