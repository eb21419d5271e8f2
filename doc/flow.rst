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

Every target except ``synth`` prints one line per build, test, figure or row and ends with the line
``N passed, N failed``. It exits with a non-zero status when anything failed. A check that cannot
run (a missing file, a build error, a time-out) counts as failed.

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
     - no input delay
   * - corners
     - WC (slow, setup) and BC (fast)

The reset net is not buffered before placement, so ``rst_ni`` is left out of the input delays and
only data pins are timed. Its recovery and removal checks belong to the layout run. After synthesis,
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
     - 86,233
     - 16,135
     - +1,384.0
   * - irz_rd_engine
     - ``make synth TOP=irz_rd_engine``
     - 705,861
     - 119,807
     - +336.2
   * - irz_wr_engine
     - ``make synth TOP=irz_wr_engine``
     - 54,097
     - 9,767
     - +956.3
   * - irz_meta_fetch
     - ``make synth TOP=irz_meta_fetch``
     - 341,580
     - 72,929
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
   * - irz_spmm_out
     - ``make synth TOP=irz_spmm_out``
     - 1,079,981
     - 133,700
     - +433.5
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

The units above, with four block units and the array level, sum to about 9,888,900 cells and
1,492,000 um2. The SpMV path is not in that sum, because its run was not completed.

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
