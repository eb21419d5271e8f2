Known issues
============

This list holds every feature that is not built yet, every test that fails, every missed target and
every weakness found by a test, a probe or by reasoning. Each line gives the reason.

Features not in this build
--------------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - ``make pnr``, ``make gate``
     - Not complete. The layout plan in doc/flow.rst holds 72 runs within the limit at
       ``IrzLayoutCfg``. Ten have been laid out and meet every check: the write port (with write
       merging, at macro halos of 6 um), a command queue, the SpMV index buffer, the command check
       (at its second), the INT8 lanes of the block unit and of the vector unit, an operand delay
       step of the block unit, the value queue of the output assembler, the top's glue alone, and
       irz_spmm_src whole, routed up to M7, so that it must run again up to M6 to serve as a block
       of the top. No parent has been laid out to the end. The write engine around its two ports
       failed twice. The first attempt stopped in global routing with congestion, under the earlier
       flow for parents. The second routed globally with no overflow and +644.7 ps of setup slack at
       WC, its best figure, and was ended by the machine's memory limit at 12.3 GB in detailed
       routing, beside another layout. A third attempt on two threads is prepared and has not run.
       The command processor's first attempt routed globally with no overflow and +416.9 ps of setup
       slack at WC, its best figure, and was stopped in detailed routing at 19.7 GB, a tenth of the
       way through the first pass, because the machine cannot hold it beside its other jobs. A
       parent's routing memory follows its core, so the parents need a smaller core (halo or
       channels between blocks) before they can be routed here. The output assembler's first run was
       stopped in global routing. The others have not been run. The netlist of the top at
       ``IrzTestCfg`` (5,200,062 cells without the block array, ``make gate``) passes the reset
       check in Icarus (``make gate-reset``) and the top-level test ``spmv_hand_fp32_4x4`` in
       Verilator (``make gate-test``). The reset check simulates only the cone of the control
       outputs (3,061,975 cells), because Icarus cannot hold the whole netlist, and needs a memory
       limit of 16 GB. The block array is RTL, not gates, in both checks, because its four block
       units map to about 5.4 million cells. Only one top-level test runs on the gates.
   * - Parent runs with blocks that hold blocks
     - Every unit now fits the limit with its blocks. The run of the block array (25,852 cells,
       with its 16 group buffer slices, four issue stages and four block units as blocks) and the
       SpMV path place blocks that hold blocks, and none of their runs has been tried. The top's own
       run lays out its glue alone, with the units' links as ports, so the links between units, the
       top's clock tree and the top's crossings of the units are not laid out (doc/flow.rst, Parent
       runs of the SpMV path and the top).
   * - Units of the SpMV path and the block unit with only M7 over their blocks
     - The SpMV unit, the gather cache and the scaling stage route up to M7, one layer below the
       SpMV path, and the block unit up to M7, one layer below the block array, so their nets cross
       their blocks only vertically. The write engine in that setting left 31,897 global routing
       overflows after a plain global placement, against 4,318 with M8 added (doc/flow.rst, Levels
       of blocks). None of the four has been laid out.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Status
   * - SPMV FP32, 8,192 square from scipy.sparse.random at density 0.5%, at least 80% of peak read
       beats useful
     - Met: 82.3% (104,493 cycles, ``make test``, test ``spmv_perf_fp32_8192``), bit-exact, with R
       and B both 300 to 400 cycles after their request. The 85% aim is missed by 3,280 cycles. The stall counts show the shared reorder slots of the A
       channels as the next limit (doc/spmv.rst, Throughput budget).
   * - SPGEMM FP32 banded 4,096 square, block units at least 70% busy
     - Met: 74.2% (27,835 cycles, ``make test``, test ``spgemm_perf_fp32_banded_4096``), with R and B
       both 300 to 400 cycles after their request. C values leave the output assembler one beat at a
       time, and the write ports merge them into bursts of up to four beats, without which the same
       memory gave 60.9%.
   * - SPMM FP32, 4,096 square from scipy.sparse.random at density 0.5%, ncols 128, block units at
       least 70% busy (an aim, not a requirement)
     - Missed: 23.2% (2,791,508 cycles, ``make perf``, test ``spmm_perf_fp32_4096``), or 0.93 block
       products per cycle. The same A gives 20.4% with ncols 64 (1,583,253 cycles,
       ``spmm_perf_fp32_4096_ldb64``) and 6.2% with ncols 16 (1,307,094 cycles,
       ``spmm_perf_fp32_4096_n16``). PERF_BUSY equals the block products in all three and the results
       are bit-exact. SPMM throughput, under Weaknesses, gives the limits.
   * - CONVERT CSR to BCSR4, at least one nonzero per cycle
     - Met by a small margin: 1.020 in FP32 (328,910 cycles, ``make test``, test
       ``convert_perf_fp32_8192``), and 1.003 in FP64 (334,702 cycles, ``make perf``,
       ``convert_perf_fp64_8192``), with R and B both 300 to 400 cycles after their request. The
       converter writes single beats at about 0.5 beats per cycle per port, and the write ports merge
       them into longer bursts, without which the same memory gave 0.632 in FP32.
   * - Top-level simulation speed, at least 2,000 cycles per second on ``spmv_perf_fp32_8192``
     - Not shown: about 1,770 cycles per second at a load average of 8 on the eight cores, and 1,570
       at 10 (``make perf``), while layouts ran beside it. The figure of an idle machine has not been
       measured on the present design.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - Panel passes
     - Each panel pass reads every B row of its row twice, once to find the in-panel range and the
       next pass base, and once for the in-panel columns, and the row scan waits for the base before
       it starts the next pass. FP64 panel passes take about 3,000 cycles each. No target covers
       them.
   * - Long A rows
     - An A row of 2,000 FP32 blocks runs at about 23 cycles per k-group
       (``spgemm_long_row_fp32_2000``, 51,750 cycles), because each one-member k-group waits for its
       B row's index walk. No target covers it.
   * - B row table
     - The table of the metadata fetcher holds 512 B rows, direct mapped. With random A indices over
       thousands of block columns, replayed windows miss again and the RdMetaB quota limits the scan
       (about 1,300 cycles per window in the ``scan_conflicts`` unit test).
   * - B cache replacement key
     - Each way keeps the low 16 bits of the k of the last k-group that checked it, so a line that
       holds two B rows, or two rows whose k agree in those bits, can be chosen as the victim against
       the next-use rule. Data is never affected. With k-groups of one or two blocks, the 256-entry
       pin queue gives about 256 cycles of lead, less than the memory latency.
   * - B cache size in flops
     - The valid and filled bits, pin counts and recency matrices are about 15,800 flops at the
       default size. Tags and keys are in RAM macros.
   * - Output assembler flop array
     - The output assembler holds a four-entry flop array just over the flow's 4,096-bit memory
       limit (the value queue, 4 x 1,089), so its synthesis runs raise the limit to 8,192 bits.
   * - Unit tests of the SpGEMM units
     - The row scan, k-merge, B cache and dispatcher testbenches compare against references written
       in the testbenches, and the dispatcher's bench uses a model of the block array. Only the
       top-level tests compare the whole path against the Python model.
   * - Accumulator model check
     - The Murphi model leaves out FP64 timing, row-end records and the 64-bit group search of the
       drain.
   * - Top-level build
     - One top-level build in five failed with a C++ "incomplete type" error in the block unit's
       precompiled header, and one link failed on an incomplete block-unit archive. Both passed when
       run again. It looks like a race in Verilator's ``--hierarchical`` build with ``-j 2``. The
       test runner therefore builds the top a second time from an empty folder when the first build
       fails, which costs one more build whenever it happens.
   * - ``make sta-top``
     - The top is timed by parts: each part alone, then the gates of the top and of the SpMV path
       with every part as its OpenSTA timing model (worst path between units +413.4 ps, worst path
       overall +383.7 ps inside the read engine, at the slow corner before placement). A model's
       setup margins ignore the slew at its inputs, so the top is optimistic where a slow edge
       reaches a part. The kill of the SpMV path reaches the SpMV units and the gather with an edge
       of about 1,080 ps, and a flat run of an earlier netlist gave +303.6 ps into a SpMV unit where
       the models give +645.6 ps. Placement would buffer that net, but the top is laid out only by
       pieces.
   * - Paths through a unit between two others
     - The rule that no combinational path runs from one unit through another to a third was checked
       once per unit, when the boundary registers were added, by listing each unit's combinational
       paths from inputs to outputs in Yosys at ``IrzTestCfg``. Every path left returns to the unit
       that drives its input (a ready that depends on the valid or data of a link from that unit). That query is not a make
       target. ``make sta-top`` times such paths through the combinational arcs of the models but
       does not name them as crossings, so a later change could add one unseen.
   * - Kill to valid inside the SpMV path
     - ``make sta-top`` found a combinational path from the SpMV path's registered kill through a
       SpMV unit (``kill_i`` to ``xrd_valid_o``) into the gather cache. It stays inside the SpMV
       path, so it does not cross a unit of the top, but the valid of that link depends on the kill
       of the same cycle.
   * - CI run time
     - ``.ci/run`` in a fresh clone on two cores (``taskset -c 0,1``, ``TEST_JOBS=2``) took 49
       minutes on the present RTL and tests, within the limit of 100: lint 2, test 34, coverage 0,
       mutants 10 and formal 3, with ``elab`` beside them. The write engine proof ``wr_engine`` took
       107 s of its 240 s time-out, the closest of any proof to its limit. On
       eight cores it took 22 minutes at a commit before write merging, within the 30-minute aim, and
       has not been run there since. The top-level build with coverage is the longest step of
       ``make test``.
   * - Elaboration cost
     - ``make elab`` keeps the hierarchy that slang gives, which is one module per instance, so the
       256 FMA lanes are still checked 256 times. A run on the whole top took 6.6 minutes and 3.4 GB
       on a lightly loaded machine.
   * - Read IDs held per port
     - No command can hold all 128 read IDs of a port. Every ID that a port holds also holds a reorder
       slot, the 20 read clients reserve 30 of the 128 slots of a port and share the other 98, and a
       client takes only its own reserve and the shared pool. SPMV with beta and SPGEMM, whose ID
       quotas both sum to 128, can therefore hold at most 117 IDs of a port (19 reserved and 98
       shared slots), SPMM is held to 108 and CONVERT, DOT and AXPY to 96 by their quotas. The
       cover points of 128 held IDs were removed for this reason. ``spmv_beta_fp32_slow_memory``
       (3,000 cycles of read latency) holds 111 to 115 IDs per port, and the read engine's bounded
       proof fills its ID table at its reduced size (``rd_engine_reach``).
   * - Output region check in the testbench
     - The AW check accepts a write into the region of any descriptor whose record has not arrived,
       because the running command cannot be told apart from pending ones at the ports. The guard
       beats of each case cover the rest.
   * - Simulation time with coverage
     - ``make test`` builds with coverage, which slows simulation most in testbenches with wide
       generate loops, such as the gather directory's per-line logic in the SpMV unit testbench.
   * - Bounded formal proofs
     - The read engine proof is bounded at 13 cycles, the write engine's at 14 cycles and its byte
       region proof at 10 cycles. Neither ``abc pdr`` nor k-induction closes them, and each further
       BMC frame takes two to three times as long. The harnesses run with a 2-beat read client output
       queue, a 4-beat staging buffer, and 2 queued AWs and W beats. Within those depths every queue
       of both engines fills and wraps, except that the region proof stops before the B tag queue
       fills and before a W beat is read past the staging buffer's wrap. The read engine's return
       bound cannot fail within 13 cycles, and a read output queue that takes one beat too many first
       fails in cycle 14. Both are checked in simulation only.
   * - Formal scope of the accumulator and B cache
     - ``accum_drain`` runs FP32 SPGEMM with all sums zero, and ``bcache_tags`` covers the B cache
       directory only. SPMM and FP64 drains, the fill order queues, the data banks and the delivery
       walk are checked in simulation only.
   * - Block array group buffers
     - The two group buffers of the block array (2 x 16 x 1,033 bits) are flops outside a RAM
       wrapper, read by four 32-to-1 multiplexers. They pass synthesis as a packed array, not as an
       inferred memory.
   * - Column index context table
     - The last index per context of the metadata fetcher's column index stage (128 x 32 bits) is a
       flop array outside the RAM wrappers, read through a 128-to-1 multiplexer in the compare stage.
       It meets 2.78 ns in ``make synth TOP=irz_meta_fetch``.
   * - K-group selection
     - The k-merge starts a new selection only when its two tree stages are empty, so one k-group
       leaves every three cycles. K-groups of one or two blocks (window edges, long A rows) are
       limited by this. The SPGEMM target is met with it (74.7%).
   * - Write engine B reordering
     - The write engine uses one AWID per port, so B responses return in order and reordering across
       IDs is not exercised.
   * - Write merging at the outstanding limit
     - A client burst takes an outstanding slot when its first beat is accepted, before the port knows
       that it will join the open burst. A port at its Cfg.WrOutstanding limit therefore holds the
       next burst back until a B response frees a slot, and the open burst often closes by its hold
       of MergeHold cycles first. At ``IrzTestCfg`` (16 bursts) one client's back-to-back single beats
       reach 0.10 beats per cycle against 0.169 with 4-beat bursts, about 2.4 beats per AXI burst, in
       a run of the write engine testbench made for this figure and not kept in its test list. The default
       configuration reaches one beat per cycle at a B latency of 300 to 400 cycles
       (``wr_throughput_merge_single_beat``), and would see the same effect only at much longer
       latencies.
   * - Read engine quotas at the reduced test configuration
     - ``rd_quota`` rounds every quota up to 1, so at 16 IDs per port the quotas of one command can
       sum past the ID count. A client under its quota can then wait for a free ID. The default
       configuration is not affected.
   * - Read engine model check
     - The Murphi model checks one port with 3 IDs and 4 reorder slots. Two ports did not finish
       within the five-minute limit. It leaves out the other ports, slot reserves of 0, error
       responses, per-bank arbitration and cycle timing. The rules that a slot is freed only when its
       client has read the burst, and that an ID is not issued again before its owner's count has
       been lowered, have no directed unit test. Only the random test with slow clients exercises them.
   * - SpMV path unit testbench
     - It uses a behavioral block array with integer-valued data, so rounding is checked only at the
       top level against the reference model.
   * - Waived mutants
     - m026 and m037 are waived as equivalent by reasoning, which is the requirements' limit of two.
       Each changes a value of a flop that every command start overwrites before it is read, and
       neither is proved. The B cache alone is not equivalent under m026, because it accepts
       k-groups before a command start, and only a proof that includes the metadata fetcher would
       hold. The eqy run on the SPMM source for m037 proved 173 partitions and did not finish two
       of them in 11 minutes. m002 is proved equivalent by eqy in ``make mutants``.
   * - SPMM throughput
     - SPMM runs one-row windows, so every k-group has one member and the block units see at most one
       B block per cycle (25% of their peak). When nb is below 13 the same C block recurs every nb
       products against the 13-cycle FP32 sum path. The dispatcher arms an A buffer half only after
       its previous window drains, so passes shorter than the memory latency wait for their A blocks
       (about 0.2 B blocks per cycle at nb = 1 in the dispatcher's testbench). Short rows are limited
       by the 32 index requests in flight. The dense B gather reads every B strip again for each A
       block (no B reuse across A rows), and narrow strips (n of 4) reach 0.22 blocks per cycle. The
       specification sets no SPMM figure. The SPMM cases of ``make perf`` measure it against an aim of
       70% busy (Targets, above).
   * - Macro test of the 64 x 64 register file
     - The RAM wrappers keep RAMs of 4,096 bits or less in flops, so the ``common_macros`` testbench's
       64 x 64 shape no longer reaches ``fakeregfile_64x64``, which is exercised only through padded
       shapes.
   * - Scaling stage
     - The stage shared by SPMV and SPMM (``irz_scale``) has 40 FMA lanes, of which SPMV uses the
       eight of group 0. SPMM writes single-beat bursts and reads old C through RdYOld's quota of 8
       IDs per port, so beta runs below one block per cycle (0.49 in its testbench). FP64 takes one
       element row per cycle.
   * - BCSR4 to CSR throughput
     - Every block row is read once per element row, as the specification allows, and the rate is set
       by the 256-beat value buffer: 0.63 blocks per pass per cycle in FP32 and 0.48 in FP64 at 300 to
       400 cycles of latency in its testbench. No target covers this direction.
   * - Vector unit and SPMM gather on read errors
     - After a read error response the vector unit and the dense B gather stop and wait for the kill
       that always follows, holding idle low. A read error without a kill would hang them. The timed
       race streams end every command kind after a must-read error, with and without an abort
       beside it, within the completion bound.
   * - Long DOT and AXPY cases
     - DOT of 2^20 + 3 elements runs about 3.1 million cycles (24 minutes of simulation), so it and
       the FP64, FP32 and BF16 AXPY cases of that length run in ``make perf``, outside CI. CI runs the
       INT8 AXPY of that length and the 2^31 lengths only up to an abort.
   * - Read errors and aborts in the command streams
     - The streams of ``dv/model/gen_stream.py`` place SLVERR and DECERR only on beats that every run
       of the command must read, and abort only queues whose descriptors are all pending. The stress
       streams of ``dv/model/gen_stress.py`` add errors on may-read beats and aborts of running
       commands that end in OK. The timed race streams of ``dv/model/gen_race.py`` (12 cases in
       ``make regress``, two of them in CI) time aborts against OVERFLOW, error responses,
       BAD_DESCRIPTOR, BAD_ROWPTR, BAD_COLIDX and the end of OK commands by events at the ports,
       and resets against a record in flight with commands on several queues. The specification
       does not give the cycle in which an abort takes effect, so an abort written before the
       record's AW is seen is accepted with either outcome, however early it was written.
   * - Abort of a command that has met an error
     - A command that has stopped on an error keeps its error status when an abort arrives during its
       drain (doc/interface.rst, Abort), as the timed race streams show: 25 records kept READ_ERROR,
       WRITE_ERROR, BAD_ROWPTR or BAD_COLIDX with their W beat 8 to 1,412 cycles after the abort
       write (for example ``race_onyx``, seed 8209, queue 3, record 9). The specification gives no
       cycle in which an abort takes effect, so the checker accepts both outcomes for every abort
       written before the record's AW, and does not yet require the error status where the error
       response came well before the abort.
   * - Command processor proof scope
     - ``cmd_queue`` proves queues 0 and 1 with completion rings of at most 4 slots and leaves out the
       APB block, the descriptor RAM and the descriptor check. The weighted round robin order, halt
       timing, interrupts and the error register are checked in simulation only.
   * - Output assembler proof scope
     - ``out_asm`` and the packer proofs stop at the packers and the value queue. The output register,
       its choice among row pointer, column index and value beats, and the second beat of an FP64 value
       block are checked in simulation only.
