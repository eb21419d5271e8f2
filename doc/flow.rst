Build and check flow
====================

Every check of the block is started from the Makefile at the repository root and writes only
under ``build/``. The tools are Verilator 5, slang, Yosys with its built-in slang frontend,
SymbiYosys and eqy with the bitwuzla and ABC engines, ccache, Python 3 with the standard library,
GNU coreutils ``shuf``, rumur and the OpenROAD flow scripts with the ASAP7 PDK (``$FLOW_HOME``).
Continuous integration runs ``make lint elab test coverage mutants formal`` through ``.ci/run``.

.. list-table::
   :header-rows: 1

   * - Target
     - Checks
     - Output
   * - ``lint``
     - Verilator ``-Wall --lint-only`` and slang ``-Wextra -Werror`` on each shipped build
     - ``build/lint/<top>.log``
   * - ``elab``
     - Yosys reads the design and finds no latch, combinational loop, undriven or multiply driven net
     - ``build/elab/<top>.log``
   * - ``test``
     - every unit testbench and the top-level tests, from random initial state with assertions on
     - ``build/unit-<name>/``, ``build/top/``
   * - ``test-unit UNIT=<name>``
     - the tests of one unit testbench (``top`` for the top level)
     - as ``test``
   * - ``perf``
     - the performance cases of ``dv/tests/perf_tests.txt``, run outside CI, each figure beside its
       requirement
     - ``build/top/``
   * - ``coverage``
     - line, branch and cover-point figures of the coverage files that ``make test`` left
     - ``build/coverage/``
   * - ``mutants``
     - each mutant of the table is applied to a copy and must be caught by its test or proved
       equivalent by eqy
     - ``build/mutants/<id>/``
   * - ``formal``
     - SymbiYosys proofs of ``dv/formal/*/*.sby``
     - ``build/formal/``
   * - ``model``
     - Murphi models under ``dv/model_check/``, run outside CI
     - ``build/model/``
   * - ``synth TOP=<module>``
     - synthesis of one module through the reference flow, with its worst setup slack
     - ``build/synth-<module>/``
   * - ``pnr [UNIT=<name>]``
     - layout of each unit at the reduced configuration, run outside CI, with one table row per unit
     - ``build/pnr-<name>/``
   * - ``gate``
     - reset check and one top-level test on the synthesized netlist, run outside CI
     - ``build/pnr-gate/``

Every target except ``synth``, ``pnr`` and ``gate`` prints one line per build, test, figure or row
and ends with the line ``N passed, N failed``. It exits with a non-zero status when anything failed.
A check that cannot run (a missing file, a build error, a time-out) counts as failed.

Shipped builds
--------------

A shipped build is one RTL file list with ``rtl/common.f``. The lists are ``rtl/<area>/<unit>.f``,
whose top module is the base name of the list, and ``rtl/irz_spgemm.f``, whose top module is
``irz_spgemm_top``. Unit lists hold the unit's own files only, because ``rtl/common.f`` supplies
``irz_pkg`` and the common cells. Each common cell is also linted and elaborated as a top of its own.

Lint
----

Verilator runs with ``-Wall`` and the waiver file ``rtl/lint/verilator.vlt``. Slang runs with the
arguments in ``rtl/lint/slang.args``. Every waiver in either file is preceded by a comment that gives
its reason. A build passes when neither tool reports a warning.

Elaboration
-----------

Yosys reads each build with ``read_slang --keep-hierarchy -D SYNTHESIS --ignore-assertions
--unroll-limit=65536`` (the reset loops of the gather directory exceed the default unroll tally), so
assertions and simulation-only code are left out and every instance stays a module of its own. It
then runs ``hierarchy -check`` and ``proc``, writes the netlist to ``build/elab/<top>.il`` and runs
the steps of ``rtl/lint/elab.ys``.

The first ``check`` runs on each module in turn, with the submodules as cells whose port directions
are known. A net driven both by a submodule output and by logic of the parent, or an instance input
that nothing drives, is therefore found in the parent. Only one module is held by the check at a
time, so its memory stays below that of a flat netlist. Before this check, every ``$mux``,
``$bwmux`` and ``$demux`` cell of 256 bits or more and every bitwise cell (``$and``, ``$or``,
``$xor``, ``$xnor``, ``$not``) with a result of 256 bits or more is split into single-bit cells by
``simplemap``. The time of ``check`` grows with the square of a cell's width, and the flop arrays of
the design give cells of up to 32,768 bits. Splitting keeps every driver, load and path.

A loop that passes through a submodule port cannot be seen one module at a time, so a second
``check`` runs on a reduced flat netlist. ``async2sync`` first turns every asynchronous reset and
load into a multiplexer, and then every flop and memory write port is removed. Neither carries a
combinational path. ``opt_clean`` then removes, in each module, the logic that only fed the removed
cells, and the design is flattened. It keeps every path from a module input or submodule output to a
module output or submodule input, so every loop across modules stays (the whole design reduces to
about 40,000 cells). ``opt_clean`` must not run after ``flatten``, because it would drop a loop that
no longer reaches a top output. The nets that the removed cells drove are tied to 0 before the check.

An instance input that is left open is a port missing from its cell, which ``check`` cannot see
without a flat netlist. The netlist file is searched for such ports instead.

The build fails on any of the following:

* a latch cell (``$dlatch``, ``$adlatch``, ``$dlatchsr``, ``$sr``) left by ``proc``,
* a warning of either ``check``, which covers combinational loops, multiple drivers and undriven
  cell inputs,
* an ``x`` constant on a module-level connection, an instance port or a ``$buf`` input in the
  netlist, which is how the slang frontend drives bits that nothing in the RTL drives,
* an instance input port with no connection.

The slang frontend turns an incomplete ``always_comb`` assignment into a multiplexer that feeds
itself rather than a latch cell, so ``check`` reports it as a loop. Note that an explicit ``'x``
assignment in the RTL is reported as an undriven bit. When
``rtl/irz_spgemm.f`` exists, only the whole design is elaborated.

Tests
-----

``dv/run_tests.py`` builds every testbench once and runs its tests in parallel. Builds, tests and
the model scripts share one pool of ``TEST_JOBS`` workers (else make's ``-j``, else 2). The top-level
build starts first, then the unit builds by their last build time, and the model's self-check and
case generator run beside them. The tests of a testbench start as soon as its build ends, and the
top-level tests also wait for the generated cases. ``make test`` adds ``--coverage`` (see the
Coverage section of the verification document).

When ``ccache`` is installed, Verilator's makefiles compile through it, with the cache in
``build/ccache``. Sources are named relative to the repository root, so a mutant copy generates
the same C++ as the repository for every unchanged module and only the mutated code is compiled.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Sources
     - Top module
     - Tests
   * - unit ``<name>``
     - ``dv/unit/<name>/files.f``
     - ``<name>_tb``
     - ``dv/unit/<name>/tests.txt``
   * - top level
     - ``dv/tb/files.f``
     - ``irz_tb``
     - ``dv/tests/top_tests.txt``

A file list may nest other lists with ``-f`` and may hold ``+incdir+`` and ``+define+`` entries.
``rtl/common.f`` is always read first and a file named twice is read once. The build is
``verilator --binary --timing --assert -Wall -Wno-fatal --x-initial unique --x-assign unique -j 2``
with ``OPT_FAST=-O1`` and ``OPT_SLOW=-O0`` and the waivers of ``rtl/lint/verilator.vlt`` and of
``dv/lint/tb.vlt``, which only covers files under ``dv/``. Code that runs once (constructors and the
coverage point tables) is not optimized, because the coverage table of the top-level testbench alone
took more than 20 minutes to compile at ``-O1``. Unit testbenches add ``--output-split-cfuncs
1000``, which cuts their compile time by about a fifth at the same simulation speed, and the
top-level build, which ends last, compiles with ``TEST_JOBS`` jobs. A run with ``TEST_JOBS=1``, as
in every mutant copy, compiles one file at a time. Warnings are printed but do not
stop a test build, because ``make lint`` is the check that enforces them on the RTL. The top-level build adds ``--hierarchical``, so the block
unit is verilated once for its four instances.

A test line is a name followed by plusargs. The simulation runs in the repository root with
``+verilator+rand+reset+2`` and ``+verilator+seed+N``, where N is taken from the test's
``+seed=N`` (1 when absent). A test passes when the simulation exits with status 0 and the last
non-empty line of its output contains ``PASS``. Verilator's own closing lines, which begin with
``- ``, are not counted. A test fails on any other exit, on a build error or a crash, and after
``TEST_TIMEOUT`` seconds (2400 by default). A build fails after ``BUILD_TIMEOUT`` seconds (1800 by
default). A time-out stops the whole process group of the build or test. Logs are kept in ``logs/``
under the build folder.

Tests named in ``dv/tests/known_failing.txt`` (one line each, the name then the reason) are still
run. When they fail they are listed as ``KNOWN-FAIL`` with their reason, counted apart from the
summary line, and do not fail the target.

Performance cases
~~~~~~~~~~~~~~~~~

``dv/tests/perf_tests.txt`` lists the long performance cases of the top-level testbench, in the
format of ``dv/tests/top_tests.txt``. ``make perf`` runs them and leaves them out of ``make test``.
A case listed there is still found when ``dv/run_tests.py`` is given its name with ``--test``, so a
mutant can use it as its catching test. Each case prints one line per measured figure:

.. code-block:: text

   PERF <name> cycles=<n> <counter>=<n> ... ratio=<fraction> [target=<percent>]

``make perf`` reports every such line as ``MET`` or ``MISS`` with the ratio in percent beside its
requirement. The requirement is the line's ``target`` field when it has one, and otherwise the
last field of the ``perf_end <name>`` action of the case script. The target fails when a case
fails, when a figure misses its requirement or when a case prints no ``PERF`` line.
``dv/tests/known_failing.txt`` does not apply to this target.

The common cells have two testbenches. ``common`` runs both flop FIFOs (depth 1 and 5), both RAM
FIFOs (depth 16 and 6), the skid buffer, the reset synchronizer, both arbiters and the RAM wrappers
against reference models, with backpressure, flushes and a reset in mid-traffic. It also requires
one item per cycle through every stream with more than one entry when source and sink never stall.
``common_macros`` builds the RAM wrappers with ``IRZ_MACROS`` against behavioral models of the
fakeram7 and fakeregfile macros and checks every tiling.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` has one row per mutant, with tab-separated columns.

.. list-table::
   :header-rows: 1

   * - Column
     - Content
   * - ``id``
     - ``m`` and a three-digit number
   * - ``unit``
     - unit name, as in ``dv/unit/<unit>/``
   * - ``file``, ``line``
     - the RTL line that is changed
   * - ``class``
     - ``control`` or ``data``
   * - ``old``, ``new``
     - the line's text before and after the change, without indentation
   * - ``test``
     - the unit or top-level test that must catch the mutant
   * - ``waiver``
     - empty, the reason a surviving mutant is accepted, or ``proved equivalent by eqy:`` and the
       eqy configuration that proves the mutant equivalent

``dv/mutants/draw.py --unit <unit> --count N`` draws new rows for a unit whose tests all passed in
its last ``make test-unit`` run. The candidate lines are drawn with ``shuf`` and the fixed random
source ``dv/mutants/random-source.bin``, so a draw is reproducible. The operator list and the rule
that separates control from data lines are given in the script's usage text. Rows are only added.

``make mutants`` runs the rows of the units listed in ``dv/mutants/units.txt``. Each row is applied
to a copy of the repository in ``build/mutants/<id>/`` and its test is built and run there, or its
equivalence proof is run instead (see below). The row passes when the test fails, when the proof
succeeds, or when the mutant survives and the row has a waiver. A survivor without a waiver, a build
error, a crash, a time-out, a proof that does not succeed and a line that no longer holds the old
text all fail the row. ``TEST_JOBS`` rows run at once (2 by default). The rows whose last run took
longest start first, by the times kept in ``build/mutants/durations.json``, and without them the
rows whose testbench took longest to build in the last ``make test`` (``build-seconds.txt`` in its
build folder), so one slow build does not finish alone at the end.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

A row whose waiver names an eqy configuration (``dv/mutants/eqy/<id>/<id>.eqy``) is proved instead
of tested. The mutant is applied to the copy as for any other row, and eqy runs in
``build/mutants/<id>/build/eqy/``, where the link ``gold`` points at the repository and ``gate`` at
the copy. The row passes only when eqy proves every partition equivalent. A partition that fails or
stays unknown, a read error and a run longer than ``PROOF_SECONDS`` (600 by default) fail the row.

Both designs are read with ``SYNTHESIS`` defined and flattened, and their nets are matched by name.
Every matched flop is a cut point whose next state is proved equal in its own partition. The mutated
flop and the control that decides when it is read are left unmatched, so the partitions that use
them hold both copies of that state and are proved as sequential circuits. A flop without an initial
value is undefined in the gold design until reset, so the proof starts from reset. Each partition is
tried first with k-induction (smtbmc with bitwuzla, depth 3) and then with abc pdr, which needs no
depth bound. The sat strategy of eqy is not used, because with this Yosys it reported a proof for a
partition in which sby finds a difference.

.. list-table::
   :header-rows: 1

   * - Row
     - Module proved
     - Left unmatched
     - Run time
   * - m002
     - ``irz_rd_engine_client``, default configuration, ``Client`` 0
     - ``cur_done_q``, ``cur_valid_q``
     - 186 s

The run time is that of ``run_mutants.py --id m002`` with one eqy job, on a machine shared with
other jobs. m002 changes the value that a kill loads into ``cur_done_q``, which is never read while
``cur_valid_q`` is low. A control mutant that also resets ``cur_valid_q`` to 1 fails the same
configuration.

Two rows stay waived, each on the reason in its waiver column.

.. list-table::
   :header-rows: 1

   * - Row
     - Why it is not proved
   * - m026
     - ``fp64_q`` of ``irz_bcache`` is read by the k-group input stage and by delivery.
       ``irz_bcache`` takes k-groups after reset before any command start, so on its own the
       mutant would double the unit count of such a k-group. Only the metadata fetcher holds
       k-groups back until a start, and a proof that contains it covers most of
       ``irz_spgemm_top``. It was not attempted.
   * - m037
     - ``irz_spmm_src_breq`` alone takes a block row straight after reset, and the mutant would then
       read the first index beat of that row from position 0. ``irz_spmm_src`` takes rows only
       after an SPMM start, whose flush clears ``mid_beat_q``, so the proof must be made on
       ``irz_spmm_src`` with the row and pass queue control left unmatched. In that run abc pdr did
       not finish two of the partitions within 11 minutes, so the row keeps its waiver.

Model checking
--------------

Each ``dv/model_check/<name>.m`` is translated by rumur (with ``MODEL_THREADS`` threads, 2 by
default), compiled with ``gcc -O2 -mcx16`` and run with a limit of five minutes. rumur is installed
with apt when it is missing.

Synthesis
---------

``make synth TOP=<module>`` runs the synthesis step of the OpenROAD flow for one module of a shipped
build, with ``syn/config.mk`` and the constraints of ``syn/constraint.sdc``. The module is read with
its own list ``rtl/<area>/<module>.f``, or else with the list that names its file.
``PARAMS="Name value"`` overrides top-level parameters. The flow reads the RTL with slang and ``SYNTH_ARGS = -noabc``, and
defines ``IRZ_MACROS``, so the RAM wrappers map to macros. The run is a timing estimate taken before
placement, without wire parasitics or clock tree, so that long paths are found while the RTL can
still change.

Modules above the platform's keep size (1,000 NAND2 equivalents) are mapped one at a time
(``SYNTH_HIERARCHICAL = 1``) with the area script of ABC (``ABC_AREA = 1``). Mapping the read engine
flat with the speed script had not finished after 20 minutes. The area script can report lower slack
than the speed script would.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - clock ``clk_i``
     - 2,780 ps (360 MHz)
   * - input and output delay, maximum
     - 560 ps on every data port
   * - input and output delay, minimum
     - 20 ps on every data port
   * - ``rst_ni``
     - the same delays as a data input
   * - corners
     - WC (slow, setup) and BC (fast)

Before placement ``rst_ni`` is an ideal input with no drive resistance, so its unbuffered net adds
no delay and only the budget of the input delay is timed to the recovery and removal checks of the
flops. After synthesis,
``syn/report_slack.tcl`` loads the netlist with the WC libraries only and reports the worst setup
slack and total negative slack. The target then prints the cell count and area from the synthesis
statistics, macros included.

RAM macros
~~~~~~~~~~

With ``IRZ_MACROS`` defined, ``irz_ram_sp`` and ``irz_ram_1r1w`` build every RAM of more than 4,096
bits from macros. Smaller RAMs are built from flops, because they would fill only a small part of a
macro, and synthesis accepts flop memories up to that size. Each wrapper takes the macro of its table
below whose tiling has the least total area, the earlier macro on a tie.

The width is padded up to a multiple of the macro width and the depth up to a multiple of the macro
depth. Words are spread over macros side by side, and padding columns are written with zeros. Address
bits above the macro depth select a bank. The read data of the banks is multiplexed by the bank
address registered with the read, so the read latency stays one cycle. For example, a 1R1W RAM of
512 x 126 bits takes eight ``fakeregfile_128x64`` macros in four banks of two.

.. list-table:: irz_ram_sp
   :header-rows: 1

   * - Macro
     - Words
     - Bits
     - Area (um2)
   * - ``fakeram7_256x256``
     - 256
     - 256
     - 2,752
   * - ``fakeram7_128x64``
     - 128
     - 64
     - 344
   * - ``fakeram7_256x32``
     - 256
     - 32
     - 344

.. list-table:: irz_ram_1r1w
   :header-rows: 1

   * - Macro
     - Words
     - Bits
     - Area (um2)
   * - ``fakeregfile_128x64``
     - 128
     - 64
     - 275
   * - ``fakeregfile_64x64``
     - 64
     - 64
     - 229
   * - ``fakeregfile_32x46``
     - 32
     - 46
     - 82

Flop arrays outside the wrappers are subject to the same 4,096-bit limit.

Block array
~~~~~~~~~~~

A block unit flattened into one netlist holds about 1.35 million cells, most of them in its 144
lanes, and does not finish technology mapping in reasonable time. ``make synth TOP=irz_block_array``
(or ``TOP=irz_block_unit``) therefore runs ``syn/arith/block_array.sh``, which synthesizes every
module of the array once, from the bottom up, with ``syn/arith/config.mk``.

1. Each lane (``irz_fma_fp32``, ``irz_fma_fp64``, ``irz_mac_int8``) is synthesized alone and timed
   with ``syn/arith/constraint.sdc``.
2. OpenSTA ``write_timing_model`` turns each lane netlist into a Liberty cell holding the lane's
   setup, hold and clock-to-output times at the slow corner, extracted with only the clock defined.
3. The block unit is synthesized with the lanes as black boxes (``SYNTH_BLACKBOXES``) and timed with
   ``syn/constraint.sdc`` and the lane models. Operand selection, the cascade from each lane's result
   to the addend of the next k-stage, and the result multiplexers are therefore timed from flop to
   flop through the lane pins, while the paths inside a lane are timed in step 1.
4. The block unit netlist is turned into a model in the same way, and the array is synthesized with
   the block unit as a black box and timed with that model. The array is mapped flat with the area
   script of ABC, because hierarchical mapping needs an area estimate that a black box does not
   have.

The array level is the longest step. It holds the two group operand buffers (2 x 16 slots of 1,033
bits, 33,056 flops) and, for each unit, a 32-to-1 read multiplexer of them, so the module maps to
about 428,000 cells. Its synthesis takes about 22 minutes, 16 of them in ABC, and its timing about
4 minutes of CPU time. The multiplexers belong to ``irz_block_array`` itself and not to the issue
stages, so keeping ``irz_block_issue`` as a hierarchy would not map them once for the four units.

Each level reports its worst setup slack, cells and area. The area is that of the level's own
logic. The cell count also holds one cell for each black-box instance (144 in the block unit, four
in the array), which the tables below leave out. Yosys keeps parameter lists on black-box instances,
which OpenSTA does not read, so ``syn/arith/sta.sh`` strips them from a copy of the netlist before
timing. ``REUSE=1`` keeps the netlists already built and only times the levels again. Outputs are
under ``build/arith-synth/<module>/``.

Results
~~~~~~~

The table gives the worst setup slack at the WC corner, the cell count and the area of each run,
macros included.

.. list-table::
   :header-rows: 1

   * - Module
     - Command
     - Cells
     - Area (um2)
     - Worst setup slack (ps)
   * - irz_cmd_proc
     - ``make synth TOP=irz_cmd_proc``
     - 106,055
     - 18,479
     - +1,351.9
   * - irz_rd_engine
     - ``make synth TOP=irz_rd_engine``
     - 747,094
     - 125,653
     - +236.3
   * - irz_wr_engine
     - ``make synth TOP=irz_wr_engine``
     - 52,946
     - 9,891
     - +589.4
   * - irz_meta_fetch
     - ``make synth TOP=irz_meta_fetch``
     - 339,872
     - 73,063
     - +475.9
   * - irz_bcache
     - ``make synth TOP=irz_bcache``
     - 295,084
     - 126,454
     - +199.2
   * - irz_gemm_feed
     - ``make synth TOP=irz_gemm_feed``
     - 109,655
     - 38,091
     - +1,222.2
   * - irz_accum
     - ``make synth TOP=irz_accum``
     - 171,625
     - 91,775
     - +906.4
   * - irz_out_asm
     - ``make synth TOP=irz_out_asm``
     - 44,419
     - 6,705
     - +1,383.7
   * - irz_convert (both directions)
     - ``make synth TOP=irz_convert``
     - 417,737
     - 77,433
     - +1,051.5
   * - irz_spmm_out with its 40 lanes, before the lanes moved into irz_scale
     - ``make synth TOP=irz_spmm_out``
     - 1,079,981
     - 133,700
     - +433.5
   * - irz_spmv_unit
     - ``make synth TOP=irz_spmv_unit``
     - 181,358
     - 55,320
     - +221.5
   * - irz_spmv_gather
     - ``make synth TOP=irz_spmv_gather``
     - 821,975
     - 113,282
     - -4,071.8
   * - irz_spmm_src
     - ``make synth TOP=irz_spmm_src``
     - 28,535
     - 5,876
     - +1,369.9
   * - irz_spmm_gather
     - ``make synth TOP=irz_spmm_gather``
     - 103,227
     - 13,376
     - +1,296.4
   * - irz_vec_unit
     - ``make synth TOP=irz_vec_unit``
     - 617,548
     - 72,683
     - +1,156.2
   * - irz_fma_fp32
     - ``make synth TOP=irz_block_array``
     - 10,096
     - 1,185
     - +1,382.6
   * - irz_fma_fp64
     - ``make synth TOP=irz_block_array``
     - 34,889
     - 4,224
     - +1,230.0
   * - irz_mac_int8
     - ``make synth TOP=irz_block_array``
     - 1,205
     - 161
     - +1,911.0
   * - irz_block_unit, without its 144 lanes
     - ``make synth TOP=irz_block_array``
     - 69,857
     - 10,777
     - +407.5
   * - irz_block_array, without its four block units
     - ``make synth TOP=irz_block_array``
     - 427,898
     - 49,260
     - +565.8

The write engine was mapped flat with the speed script, before the settings above were adopted, and
the lanes and the block unit are mapped that way by ``syn/arith/config.mk``. The output assembler
and the A feed were run with ``SYNTH_MEMORY_MAX_BITS=8192``, because a four-entry register array in
each (4 x 1,089 bits in the value FIFO, 4 x 1,068 bits of held jobs in the dispatcher) is over the
flow's 4,096-bit limit for inferred memories.

In the read engine the worst path runs from ``kill_i`` through the arbiter of a return bank to the
discard flags of the ID table. The quota counters take the client of a returned ID from the bank's
grant, because a lookup of the owner table by the returned ID did not fit in the cycle. In the
metadata fetcher the worst path ends at an address pin of the k-merge payload RAM, whose net drives
the address pins of many regfile macros and is not buffered before placement. In the B cache the
worst path is combinational from ``cmd_start_i`` to ``fill_rd_rsp_ready_o``, and the path from the
tag RAMs through the next-use search to the decision stage has +1,357.1 ps.

In the accumulator the worst path runs from the drain's half flag through the drain slot selection
to a read address pin of a RAM macro. The write address of each RAM is gated with that RAM's write
enable, so that no single net drives the write address pins of all 64 macros of a unit, because such
a net is not buffered before placement.

In the block unit the worst path runs from the ``prod_i`` input through the FP64 operand selection
to a lane's ``b_i``. Between lanes the worst cascade path has +1,194.8 ps (FP32) and +1,262.5 ps
(FP64), and the worst path to ``res_o`` has +1,834.8 ps. A whole block unit holds about 1,351,000
cells and 164,500 um2. At the array level the worst path runs from the pending members of an issue
stage (``members_q``) through the choice of the next slot and the group buffer read multiplexer to
``prod_i`` of the unit, whose model requires that input 1,518.8 ps before the clock edge.

The units above, with four block units and the array level, sum to about 9,947,100 cells and
1,500,400 um2, without the SpMV rows. The SpMV path as a whole has no figure. Its gather cache
misses the clock, because its directory writes and its read and fill events each drive all 128 set
modules from one flop (up to 616 pins on one inverter), which synthesis without placement does not
buffer. The gather took 37.5 minutes, each of its sets mapped as a module of its own. The run of the
shared scaling stage (``irz_scale``) was stopped after 19 minutes with 10 of its 40 FMA cores
mapped.

Layout
------

``make pnr`` lays out the units of ``irz_spgemm_top`` one after another with the stock OpenROAD
flow on ASAP7, from ``syn/config.mk`` and ``syn/constraint.sdc``, the same files that ``make synth``
uses. ``make pnr UNIT=<name>`` lays out one unit. The top is laid out unit by unit at the reduced
configuration ``IrzTestCfg``, because the full design maps to about 9.9 million cells and the flow
places and routes about 30,000 cells an hour, with 60,000 cells taking 18 GB. A
unit that is still above 40,000 cells at ``IrzTestCfg`` is laid out by its submodules.

The flow sets ``Cfg`` of the unit to ``IrzTestCfg`` through its top-level parameter override
(``VERILOG_TOP_PARAMS``), which slang takes for a struct parameter. The lanes of the block unit have
no configuration and ignore the override. The RAM wrappers map to the same macros as in
``make synth``. The flow floorplans at 40% core utilization with a placement density of 0.60 and
a halo of 2 um around each macro. It repairs setup and hold at both corners after clock tree
synthesis and again after global routing.

After the flow ends, ``syn/pnr_report.tcl`` loads the final database with the extracted parasitics
and writes ``build/pnr-<name>/pnr.rpt``. ``syn/pnr_table.py`` then prints one row per unit from that
report and from the last iteration of the detailed router. A unit meets the layout checks when
every signal net has a wire, the router leaves no DRC violation and neither setup nor hold slack is
negative at WC or BC. A missing report, a missing figure or a line that cannot be parsed fails the
target, as does a unit that misses a check.

Units
~~~~~

``UNIT`` names the module without its ``irz_`` prefix. The B cache maps to 147,440 cells at
``IrzTestCfg`` (its data array alone to 52,492 with 64 ``fakeram7_128x64`` macros), so it is laid
out by its submodules, starting with the tag array, which holds the next-use search. The read
engine holds one client per consumer and is laid out by its port, which holds the return banks and
the ID table. A block unit does not change with ``Cfg`` and holds about 1.35 million cells, so its
lanes are laid out one of each type.

.. list-table::
   :header-rows: 1

   * - ``UNIT``
     - Module laid out
     - Cells after synthesis at ``IrzTestCfg``
   * - ``bcache_tags``
     - ``irz_bcache_tags``
     - 28,724
   * - ``rd_engine_port``
     - ``irz_rd_engine_port``, one of four
     - not measured
   * - ``fma_fp32``, ``fma_fp64``, ``mac_int8``
     - one lane of each type
     - 10,096, 34,889, 1,205
   * - ``meta_fetch``, ``accum``, ``gemm_feed``, ``cmd_proc``, ``wr_engine``, ``out_asm``,
       ``spmm_src``, ``spmm_gather``, ``spmv_path``, ``convert``, ``vec_unit``
     - the whole unit
     - not measured

The output assembler and the A feed are laid out with ``SYNTH_MEMORY_MAX_BITS=8192``, as in their
synthesis runs.

Port delays
~~~~~~~~~~~

Every input, ``rst_ni`` included, and every output has its own minimum and maximum delay, relative
to ``clk_i`` at 2,780 ps.

.. list-table::
   :header-rows: 1

   * - Delay
     - Maximum (ps)
     - Minimum (ps)
   * - input
     - 560
     - 20
   * - output
     - 560
     - 20

A unit port connects to a flop or to a short path of the neighbouring unit, so the maximum delay
gives that side a fifth of the period. It leaves 2,220 ps for a path from an input to a flop or
from a flop to an output, and 1,660 ps for a path from an input straight to an output. The minimum delay stands for a flop of the neighbour that drives the port directly,
so hold is checked at BC with no margin from outside. The reset is timed like any input, because
the flow buffers its net after placement, and its recovery and removal checks at the flops with
asynchronous reset are part of the setup and hold slack.

Layout results
~~~~~~~~~~~~~~

``syn/pnr_table.py`` prints the figures below, cells and area without fill and tap cells.

.. list-table::
   :header-rows: 1

   * - ``UNIT``
     - Cells
     - Area (um2)
     - Setup WC, BC (ps)
     - Hold WC, BC (ps)
     - Unrouted nets
     - DRC
   * - ``bcache_tags``
     - not finished
     -
     -
     -
     -
     -

No unit has been laid out to the end of the flow, so ``make pnr`` does not yet pass. After global
routing the tag array of the B cache held 31,668 instances, tap cells included, in 4,023.7 um2. Its
worst setup slack was +535.0 ps and its worst hold slack +27.6 ps over both corners, estimated from
the global routes. The other units have not been run.

Gate-level simulation
---------------------

``make gate`` checks the synthesized netlist of ``irz_spgemm_top`` at ``IrzTestCfg``. At that
configuration the top still holds four block units of 64 FP32 and 16 FP64 lanes each, about 1.35
million cells per unit, which the flow cannot map in the time available here. The block array
(``irz_block_array``) is therefore kept out of the netlist as a black box and simulated from its
RTL. Every other unit of the top and the reset synchronizer are gates, and the RAM macros are
instances of their simulation models.

``dv/gate/irz_gate_top.sv`` sets ``Cfg`` to ``IrzTestCfg``, turns the AXI port arrays into packed
vectors and also brings out the control outputs as single bits, because Icarus cannot read
``irz_pkg``. In the netlist the black box is renamed to ``irz_gate_array``
(``dv/gate/irz_gate_array.sv``), which unpacks the flat ports and instantiates the RTL of the block
array at ``IrzTestCfg``. The RAM macros are simulated with the models of ``dv/unit/common_macros/``.

Synthesis by parts
~~~~~~~~~~~~~~~~~~

``dv/gate/synth.sh`` synthesizes the netlist in parts, with ``syn/config.mk`` and the flow's own
synthesis script. One Yosys run maps its modules one after another on one core, and the slang
frontend gives every instance a module of its own (1,037 in ``irz_gate_top``). The parts below took
more than 6,000 s of CPU time together without ``irz_scale``, and the longest of them 25 minutes,
so a single run of the whole top takes several times as long as the parts run three at a time.

The flow first reads ``irz_gate_top`` once with ``SYNTH_BLACKBOXES = irz_block_array``.
``dv/gate/irz_gate_synth.tcl`` gives that black box a nominal cost, which the flow's hierarchy
selection needs for every instance. The script then renames the module of each part in the table
below and retypes its instance, and writes the design once. Each part is synthesized as a top of its
own from a copy in which every other part is a black box of nominal cost. ``GATE_SYNTH_JOBS`` parts
(3) run at once, and each is stopped after ``GATE_SYNTH_SECONDS`` (3,600). A black box instance keeps
the name of its part, so the netlists are joined by concatenation. A part that fails or runs out of
time fails the target.

.. list-table::
   :header-rows: 1

   * - Part
     - Instance under ``irz_spgemm_top``
     - Cells
     - CPU time (s)
   * - ``irz_vec_unit``
     - ``u_vec_unit``
     - 587,511
     - 1,519
   * - ``irz_scale``
     - ``u_spmv_path.u_scale``
     - stopped after 3,600 s of wall time, in the last ABC mappings
     -
   * - ``irz_rd_engine``
     - ``u_rd_engine``
     - 522,325
     - 737
   * - ``irz_accum``
     - ``u_accum``
     - 907,995
     - 638
   * - ``irz_convert``
     - ``u_convert``
     - 415,407
     - 629
   * - ``irz_meta_fetch``
     - ``u_meta_fetch``
     - 324,322
     - 469
   * - ``irz_bcache``
     - ``u_bcache``
     - 147,419
     - 309
   * - ``irz_spmv_gather``
     - ``u_spmv_path.u_gather``
     - 269,239
     - 292
   * - ``irz_cmd_proc``
     - ``u_cmd_proc``
     - 106,042
     - 276
   * - ``irz_spmv_unit_0`` to ``_3``
     - ``u_spmv_path.gen_unit[0]`` to ``[3]``
     - 99,541 to 99,895 each
     - 176 to 206 each
   * - ``irz_spmm_gather``
     - ``u_spmm_gather``
     - 106,285
     - 141
   * - ``irz_gemm_feed``
     - ``u_gemm_feed``
     - 110,567
     - 126
   * - ``irz_wr_engine``
     - ``u_wr_engine``
     - 63,445
     - 101
   * - ``irz_out_asm``
     - ``u_out_asm``
     - 44,874
     - 65
   * - ``irz_spmm_src``
     - ``u_spmm_src``
     - 22,560
     - 40
   * - ``irz_spmv_path``
     - ``u_spmv_path`` around its parts
     - 2,766
     - 13
   * - ``irz_gate_top``
     - the top, its reset synchronizer and glue
     - 5,641
     - 19

The cells count standard cells and macros, without the block array. The CPU time is that of the
Yosys run of the part. The runs shared the machine with a layout and other synthesis runs and got
between a fifth and three quarters of a core, so their wall times were up to five times longer.

Checks
~~~~~~

.. list-table::
   :header-rows: 1

   * - Check
     - Simulator
     - Sources
     - Passes when
   * - reset (``make gate-reset``)
     - Icarus Verilog
     - netlist, the ``*RVT*.v`` and ``empty.v`` cell models of the flow, and the block array as the
       word-level Verilog that Yosys writes from its RTL
     - every control output (ARVALID, RREADY, AWVALID, WVALID, BREADY, PREADY, PSLVERR, ``irq_o``)
       is known at the end of reset and in each of the 32 cycles after it
   * - top-level test (``make gate-test``)
     - Verilator
     - netlist, the combinational cell models and ``dff.v`` of the flow, the two other flops of
       ``dv/gate/irz_gate_flops.v`` and the block array RTL
     - the test ``GATE_TEST`` of ``dv/tests/top_tests.txt`` (``spmv_hand_fp32_4x4`` by default)
       prints ``PASS`` with the testbench ``dv/gate/irz_gate_tb.sv``

In Icarus every net and flop starts at x and ``rst_ni`` is low from the first clock edge, with all
inputs at zero. Verilator is two-state and cannot read the flow's sequential cells, whose tables are
user-defined primitives, so the test runs there from random initial state, as ``make test`` does.
The gate testbench uses the host and memory models of ``dv/tb/`` and checks that the AXI and APB
control outputs stay low in reset. It leaves out the cover points and the probes of ``dv/tb/``,
which reach into the RTL hierarchy. With the RTL of ``irz_gate_top`` in place of the netlist, the
testbench passes Verilator ``--lint-only``.

The parts were synthesized with the commands of ``dv/gate/synth.sh``, started in several batches
after earlier attempts had been stopped, and not yet by one ``make gate``. Every part except
``irz_scale``, whose run was stopped by its time limit, finished, together 4,035,425 cells. Neither
check has run. The netlist is too large
for both simulators within 8 GB of memory. Icarus held more than 5 GB while still reading the
netlist without ``irz_scale`` and was stopped, and Verilator was still converting the netlist of
``irz_gemm_feed`` alone (110,567 cells) after 10 minutes with 1.1 GB. Until both checks pass, the
gate-level requirement is unmet.

Continuous integration
----------------------

``.ci/run`` installs missing apt packages (make, g++, coreutils, ccache, python3, python3-venv),
creates a virtual environment in ``build/venv`` with NumPy, SciPy, softfloatpy and ml-dtypes, and
puts it first on the path. It sets ``TMPDIR=/tmp``, and a temporary ``HOME`` when the given one is
empty or not writable. ``elab`` starts first in the background, because it runs on one core for
most of its time. ``lint``, ``test``, ``coverage``, ``mutants`` and ``formal`` then run one after the
other, so every target reports even after a failure, and the run ends with the sum of their summary
lines. A target that ends without a summary line counts as one failure. ``make perf`` is not part of
CI.
