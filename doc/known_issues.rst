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
   * - SPMM, CONVERT, DOT and AXPY
     - The format converter, the vector unit and the SpMM use of the accumulator are not built. The
       descriptor check completes these opcodes as BAD_DESCRIPTOR. Their reference-model cases are
       generated (``dv/tests/future_cases.txt``) but not run.
   * - coverage, formal and ``make pnr``
     - Not run. They join once every unit runs at the top level.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Status
   * - SPMV FP32, 8,192 square from scipy.sparse.random at density 0.5%, at least 80% of peak read
       beats useful
     - Missed. The design in this build reaches 72.1% (119,263 cycles, ``make perf``, test
       ``spmv_perf_fp32_8192``, listed in ``dv/tests/known_failing.txt``), bit-exact. Three designs
       have been tried. A third design gave each row context a second row record, so that it fetches
       the next row's indices and first A blocks while its current row runs, and made a context
       eligible three cycles before its sum returns. It raised the SpMV unit testbench from 105,620
       to 95,042 cycles at 300 to 400 cycles of latency, but reached only 69.8% (123,309 cycles) at the
       top level, so it was not adopted. The unit figure falls steeply with memory latency, which
       points to the A bursts and staging words in flight per unit (24 IDs per port and 32 staging
       words per context) rather than to row starts.
   * - SPGEMM FP32 banded 4,096 square, block units at least 70% busy
     - Met: 74.7% (27,672 cycles, ``make perf``, test ``spgemm_perf_fp32_banded_4096``).
   * - CONVERT CSR to BCSR4, at least one nonzero per cycle
     - not measured, CONVERT is not built

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - SpGEMM path at reduced sizes
     - The metadata fetcher and the dispatcher take the accumulator half H from irz_pkg (2,048 or
       1,024 blocks), while the accumulator takes it from ``Cfg.AccumBlocks``. The two agree at the
       default configuration only, and the top is never run at ``IrzTestCfg``.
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
     - The directory, keys, pin counts and recency bits are about 58,000 flops at the default size.
   * - Synthesis of the metadata fetcher and the B cache
     - Both stop at the flow's memory check. Seven RAMs of the row scan (512 x 126, 256 x 172,
       1,024 x 31, 128 x 166, 512 x 21, 128 x 66 and 64 x 126) have shapes that no macro tiles, so
       they fall back to flops, and the B cache keeps its tags (1,024 x 26) and keys (1,024 x 16) in
       flop arrays. Padding the RAM wrappers to a macro multiple is the intended fix. Their long paths
       (the B cache victim choice and its 1,024-way fill lookup, the k-merge's last min-tree stage)
       are therefore not timed.
   * - Synthesis of the SpMV path, the block array level and the read engine's slack
     - Not measured. The array level was still in ABC after 20 minutes, and the read engine's slack
       report was lost to a rerun.
   * - Output assembler and dispatcher flop arrays
     - Each holds one four-entry flop array just over the flow's 4,096-bit memory limit (the value
       queue, 4 x 1,089, and the held jobs, 4 x 1,068), so their synthesis runs raise the limit to
       8,192 bits.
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
   * - CI run time
     - A full ``.ci/run`` takes 36 minutes on eight cores (lint 5, elab 15, test 10, mutants 8),
       past the 30-minute aim. Elab of the flattened top is the largest part.
   * - Elaboration memory
     - ``make elab`` splits wide cells before Yosys's ``check`` to save time, and its peak memory is
       about 10 GB on the whole top.
   * - Write engine B reordering
     - The write engine uses one AWID per port, so B responses return in order and reordering across
       IDs is not exercised.
   * - Read engine quotas at the reduced test configuration
     - ``rd_quota`` rounds every quota up to 1, so at 16 IDs per port the quotas of one command can
       sum past the ID count. A client under its quota can then wait for a free ID. The default
       configuration is not affected.
   * - Read engine model check
     - The Murphi model leaves out error responses, per-bank arbitration and cycle timing, and runs
       close to its five-minute limit on a loaded machine.
   * - SpMV path timing and size
     - Not synthesized. The gather directory does a four-port read-modify-write in one cycle, and a
       context can be picked in the cycle its sum returns. ``irz_spmv_unit.sv`` is 643 lines, past the
       split guideline, because the split came with the SpMV design that was not adopted.
   * - SpMV path unit testbench
     - It uses a behavioral block array with integer-valued data, so rounding is checked only at the
       top level against the reference model.
   * - Waived mutants
     - m002 and m026 are waived as equivalent by reasoning, not proved by eqy or mcy.
