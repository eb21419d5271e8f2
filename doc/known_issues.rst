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
   * - SPMM, SPGEMM, SYMBOLIC, CONVERT, DOT and AXPY
     - The accumulator, B block-row cache, output assembler, format converter, vector unit and the
       SpGEMM part of the metadata fetcher are not built. The descriptor check completes these opcodes
       as BAD_DESCRIPTOR. Their reference-model cases are generated (``dv/tests/future_cases.txt``)
       but not run.
   * - SpGEMM side of the block array
     - The group-load, B-job and accumulator ports exist and have unit tests, but they are tied off at
       the top because no dispatcher or accumulator drives them.
   * - Murphi model of the accumulator pipeline
     - Not written, because the accumulator is not built.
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
     - Missed after two attempts. The first design reached 62.2% (138,373 cycles), the second 72.1%
       (119,263 cycles, test ``spmv_perf_fp32_8192`` in ``make test``, listed in
       ``dv/tests/known_failing.txt``). The results of the run are bit-exact. About three of the 16
       contexts of a unit wait a full memory latency for the first indices of their next row, because
       a context fetches a row's indices only after its previous row ends. Prefetching the next row's
       indices and A blocks into a second row record per context is the identified fix.
   * - SPGEMM FP32 banded 4,096 square, block units at least 70% busy
     - not measured, SPGEMM is not built
   * - CONVERT CSR to BCSR4, at least one nonzero per cycle
     - not measured, CONVERT is not built

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - Synthesis timing of ``irz_block_unit``
     - Not measured. Synthesis of one block unit did not finish in two flat runs (one stopped on
       inferred memories, the other after more than an hour in ABC) or in a hierarchical run
       (``make synth TOP=irz_block_unit SYNTH_HIERARCHICAL=1``, stopped after 66 minutes, because the
       front end gives each of the 80 FMA instances its own module and ABC maps every copy). The FP32
       and FP64 lanes alone meet 2.78 ns with positive slack, but the operand selection and result
       paths of the unit between them are not timed.
   * - Top-level simulation speed
     - Verilator evaluates the combinational logic of every FMA lane on every cycle, so the top-level
       testbench runs at about 200 to 400 cycles per second. The block unit is verilated once for its
       four instances (``hier_block``), which keeps the build near five minutes.
   * - CI run time
     - A full ``.ci/run`` takes about an hour on eight cores, past the ten-minute aim. ``make elab``
       flattens the whole top, and Yosys's ``check`` pass on it takes about 12 of its 21 minutes. The
       top-level testbench build and the SPMV performance case take about ten minutes each, and every
       mutant rebuilds its unit testbench.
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
   * - SpMV path timing
     - Not synthesized. The gather directory does a four-port read-modify-write in one cycle, and a
       context can be picked in the cycle its sum returns. Both are short paths by construction but
       neither has been timed at 2.78 ns. ``irz_spmv_unit.sv`` is 643 lines, past the split guideline.
   * - SpMV path unit testbench
     - It uses a behavioral block array with integer-valued data, so rounding is checked only at the
       top level against the reference model.
   * - Block array kill
     - The block array has no kill or reset-under-traffic unit test. It is covered only at the top
       level through aborted and failed SPMV commands.
   * - Command processor abort during the descriptor check
     - Reached only by chance in the random and race tests. No directed test targets it.
