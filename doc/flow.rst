Build and check flow
====================

Every check of the block is started from the Makefile at the repository root and writes only
under ``build/``. The tools are Verilator 5, slang, Verible, Yosys with its built-in slang frontend,
SymbiYosys and eqy with the bitwuzla and ABC engines, ccache, Python 3 with the standard library,
GNU coreutils ``shuf``, rumur and the OpenROAD flow scripts with the ASAP7 PDK (``$FLOW_HOME``).
Continuous integration runs ``make lint elab test coverage mutants formal`` through ``.ci/run``.

.. list-table::
   :header-rows: 1

   * - Target
     - Checks
     - Output
   * - ``lint``
     - Verilator ``-Wall --lint-only`` and slang ``-Wextra -Werror`` on each shipped build, and the
       Verible format of every RTL file
     - ``build/lint/<top>.log``
   * - ``elab``
     - Yosys reads the design and finds no latch, combinational loop, undriven or multiply driven net
     - ``build/elab/<top>.log``
   * - ``test``
     - every unit testbench, the model self-check and the top-level CI set with the three
       performance targets, from random initial state with assertions on
     - ``build/unit-<name>/``, ``build/top/``
   * - ``test-unit UNIT=<name>``
     - the tests of one unit testbench (``top`` for the CI set of the top level)
     - as ``test``
   * - ``regress``
     - the top-level tests outside the CI set, and the top-level tests at the reduced
       configuration, run outside CI
     - ``build/top/``, ``build/top-small/``
   * - ``perf``
     - the long performance cases outside the CI set, run outside CI, each figure beside its
       requirement
     - ``build/top/``
   * - ``coverage``
     - line, branch and cover-point figures of the coverage files that ``make test`` left
     - ``build/coverage/``
   * - ``mutants``
     - each mutant of the table must be caught by its test, run on a build shared by the rows of
       its testbench, or be proved equivalent by eqy
     - ``build/mutants/<bench>/``, ``build/mutants/<id>/``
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
     - layout of each unit and block at the layout configuration, run outside CI, with one table
       row per run
     - ``build/pnr-<name>/``
   * - ``gate``
     - synthesis of the top by parts (``gate-synth``), then the reset check (``gate-reset``) and one
       top-level test (``gate-test``) on the netlist, run outside CI
     - ``build/pnr-gate/``
   * - ``sta-top``
     - timing of the whole top at ``IrzTestCfg`` from its synthesized parts and their timing models,
       run outside CI
     - ``build/sta-top/``

Every target except ``synth``, ``pnr``, ``gate`` and ``sta-top`` prints one line per build, test, figure or row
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

Every ``.sv`` file under ``rtl/`` must be left unchanged by ``verible-verilog-format`` with its
default settings. The check runs the formatter with ``--verify`` on each file and reports on one
more line, ``lint format``, which names the files that would change. The line fails when the
formatter is missing. ``.ci/run`` installs it from the ``verible`` Python package when it is not on
the path.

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

``dv/run_tests.py`` builds every testbench of a target once and runs its tests in parallel.
Builds, tests and the model scripts share one pool of ``TEST_JOBS`` workers (else make's ``-j``,
else 2). The top-level build starts first, then the unit builds by their last build time, and the
model's self-check and case generator run beside them. The tests of a testbench start as soon as
its build ends, longest first by the times of their last passing run
(``build/<bench>/durations.json``), and the top-level tests also wait for the generated cases. The
case generator writes only the cases that the selected tests read (``gen_cases.py --only``), so a
case outside the run costs nothing. ``make test`` adds ``--coverage`` (see the Coverage section
of the verification document).

The top-level tests are the lines of ``dv/tests/top_tests.txt`` and ``dv/tests/perf_tests.txt``.
Three targets divide them, and no test runs in two of them.

.. list-table::
   :header-rows: 1

   * - Target
     - Top-level tests
     - Build
   * - ``make test`` (CI)
     - the tests named in ``dv/tests/ci_tests.txt``, with their lines taken from either list, as
       well as every unit testbench and the model self-check
     - default configuration with coverage
   * - ``make regress``
     - every other line of ``top_tests.txt``, and the tests of ``dv/tests/top_small_tests.txt`` at
       ``irz_pkg::IrzTestCfg`` as ``small_<name>``
     - default and reduced configuration, without coverage
   * - ``make perf``
     - every other line of ``perf_tests.txt``
     - default configuration, without coverage

``ci_tests.txt`` holds test names only, in groups, and the comment above each group says what it
covers. A name that neither list holds fails ``make test``. A test added to ``top_tests.txt``
runs in ``make regress`` until it is named in ``ci_tests.txt``. The CI set takes every command in
every type, every status code that can reach a record, every reset case and the covering test of
every design review row that the top level runs (the test plan of the verification document marks
them). ``dv/run_tests.py --test <name>`` finds a test of any list and testbench, which is how the
mutant runner starts the test that must catch a mutant.

When ``ccache`` is installed, Verilator's makefiles compile through it, with the cache in
``build/ccache``. Sources are named relative to the repository root, so a mutant copy generates
the same C++ as the repository for every unchanged module and only the mutated code is compiled. A
successful build leaves ``build-stamp.txt``, a digest of the Verilator command, the Verilator
version and every file in the folders of its sources and include paths. A build whose digest is
unchanged is skipped, so ``make perf`` after ``make regress`` reuses its top-level build. A change
of ``TEST_JOBS`` alone does not rebuild.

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
     - ``dv/tests/top_tests.txt``, ``dv/tests/perf_tests.txt``
   * - top level, reduced configuration (``top_small``)
     - ``dv/tb/files.f`` with ``+define+IRZ_TEST_CFG``
     - ``irz_tb``
     - ``dv/tests/top_small_tests.txt``

A file list may nest other lists with ``-f`` and may hold ``+incdir+`` and ``+define+`` entries.
``rtl/common.f`` is always read first and a file named twice is read once. The build is
``verilator --binary --timing --assert -Wall -Wno-fatal --x-initial unique --x-assign unique -j 2``
with ``OPT_FAST=-O1`` and ``OPT_SLOW=-O0`` and the waivers of ``rtl/lint/verilator.vlt`` and of
``dv/lint/tb.vlt``, which only covers files under ``dv/``. Code that runs once (constructors and the
coverage point tables) is not optimized, because the coverage table of the top-level testbench alone
took more than 20 minutes to compile at ``-O1``. Unit testbenches add ``--output-split-cfuncs
1000``, which cuts their compile time by about a fifth at the same simulation speed, and the
top-level build, which ends last, compiles with ``TEST_JOBS`` jobs. A run with ``TEST_JOBS=1``
compiles one file at a time. Warnings are printed but do not stop a test build, because ``make lint``
is the check that enforces them on the RTL. The top-level build adds ``--hierarchical``, so the block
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

``dv/tests/perf_tests.txt`` lists the performance cases of the top-level testbench, in the format
of ``dv/tests/top_tests.txt``. The three targets of the requirements (``spmv_perf_fp32_8192``,
``spgemm_perf_fp32_banded_4096`` and ``convert_perf_fp32_8192``) are in the CI set and run in
``make test``, on the coverage build, whose cycle counts are those of any other build. The long
cases (FP64 CONVERT, DOT, AXPY, the SPMM cases on a 4,096-square A and the long command streams) run
in ``make perf``. Each case prints one line per measured figure:

.. code-block:: text

   PERF <name> cycles=<n> <counter>=<n> ... ratio=<fraction> [target=<percent> | aim=<percent>]

Every such line is reported as ``MET`` or ``MISS`` with the ratio in percent beside its
requirement, in whichever target the case runs. The requirement is the line's ``target`` field when
it has one, and otherwise the last field of the ``perf_end <name>`` action of the case script. A
case whose simulation passes fails when a figure misses its requirement or when it prints no
``PERF`` line, and ``dv/tests/known_failing.txt`` does not excuse it.

A figure that has an aim but no requirement carries an ``aim`` field instead of ``target``. It is
reported as ``INFO`` with the ratio beside the aim, met or missed, and never fails the case. The
SPMM busy figures are of this kind.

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

``make mutants`` runs the rows of the units listed in ``dv/mutants/units.txt``. The rows whose
tests belong to one testbench share one copy of the repository, ``build/mutants/<bench>/``, in which
all of them are applied at once. Each mutated line keeps its old and its new text behind a select
that the simulator evaluates at run time. Row m004, for example, becomes

.. code-block:: systemverilog

   if ((irz_mutant_pkg::selected == 4) ? (!(drop)) : (drop)) begin

The select wraps the smallest parenthesized expression of the line that holds the change, or else
the right side of an assignment statement. The package ``irz_mutant_pkg`` exists only in the copies,
where it is placed first in ``rtl/common.f``. It reads the row number from the plusarg
``+mutant=m004`` and holds 0 when the plusarg is absent, so without it a copy behaves as the
repository.

The testbench is built once in its copy. The tests that its rows name then run once with no mutant
selected, and they must all pass. After this sanity run every row runs its own test with its own
plusarg, and the log is kept as ``logs/<id>.log`` in the build folder of the copy. A build error or a
failed sanity run fails every row of that copy and is never counted as a kill. A line that cannot
take a select (a declaration, a parameter, a generate condition, or a change that lies outside one
expression of the line) is applied alone to a copy of its own, ``build/mutants/<id>/``, whose
testbench is built for that row only. ``dv/mutants/run_mutants.py --plan`` prints how each row
will run, with its guarded line, and builds nothing.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Row
   * - the test fails on an assertion, a mismatch or the testbench's cycle watchdog
     - killed, passes
   * - the test passes
     - survived, passes only with a waiver
   * - crash, simulator error (such as a region that does not converge), ``TEST_TIMEOUT`` reached
     - fails
   * - build error, failed sanity run, old text no longer on the line
     - fails

``TEST_TIMEOUT`` (2400 seconds by default) is kept only as a guard against a hung simulator. A
mutant that stops a test from finishing is caught by the cycle watchdog of its testbench.

``TEST_JOBS`` is the number of cores that the runner uses (2 by default). A build holds one of
them, or two when ``TEST_JOBS`` is 4 or more and the testbench took ``HEAVY_SECONDS`` (300 by
default) or more to build in the last run. A test run or a proof holds one. Builds start longest
first, by the times kept in ``build/mutants/durations.json``. Without them the last build time of the
testbench in ``make test`` (``build-seconds.txt`` in its build folder) is used, and then the size of
its sources. The rows of a copy start as soon as its sanity run has passed, and every copy compiles
through the cache in ``build/ccache``. A mutant build may take ``BUILD_TIMEOUT`` seconds (5400 by
default in this target), because on two busy cores the SpMV testbench alone has taken more than the
usual 1800.

The table gives the wall time of ``make mutants`` started from an empty ``build/mutants/`` and an
empty compiler cache, with the target held to its cores by ``taskset``, on an eight-core machine
shared with other jobs. The SpMV testbench (build and sanity run) is the longest single task in
both runs.

.. list-table::
   :header-rows: 1

   * - Cores
     - ``TEST_JOBS``
     - Wall time
     - Load average during the run
     - Result
   * - 2
     - 2
     - 14.1 min
     - 2.7 to 10.3
     - 40 passed, 0 failed
   * - 4
     - 4
     - 11.5 min
     - 3.5 to 7.3
     - 40 passed, 0 failed

Equivalence proofs
~~~~~~~~~~~~~~~~~~

A row whose waiver names an eqy configuration (``dv/mutants/eqy/<id>/<id>.eqy``) is proved instead
of tested. The mutant is applied alone to a copy of its own, and eqy runs in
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
     - ``irz_rd_engine_client``, default configuration
     - ``cur_done_q``, ``cur_valid_q``
     - 107 s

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

A block unit flattened into one netlist, whose cells are mostly those of its 144 lanes (Results),
does not finish technology mapping in reasonable time. ``make synth TOP=irz_block_array`` (or
``TOP=irz_block_unit``) therefore runs ``syn/arith/block_array.sh``, which synthesizes every module
of the array once, from the bottom up, with ``syn/arith/config.mk``.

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
bits, 33,056 flops) and, for each unit, a 32-to-1 read multiplexer of them, which give most of the
module's cells (Results). The multiplexers belong to the array and its group buffer slices and not
to the issue stages, so keeping ``irz_block_issue`` as a hierarchy would not map them once for the
four units.

Each level reports its worst setup slack, cells and area. The area is that of the level's own
logic. The cell count also holds one cell for each black-box instance (144 in the block unit, four
in the array), which the tables below leave out. Yosys keeps parameter lists on black-box instances,
which OpenSTA does not read, so ``syn/arith/sta.sh`` strips them from a copy of the netlist before
timing. ``REUSE=1`` keeps the netlists already built and only times the levels again. Outputs are
under ``build/arith-synth/<module>/``.

Results
~~~~~~~

The full-size design is synthesized unit by unit, because as one run it would not map in reasonable
time. The table gives the worst setup slack at the WC corner, the cell count and the area of each
run, macros included.

.. list-table::
   :header-rows: 1

   * - Module
     - Command
     - Cells
     - Area (um2)
     - Worst setup slack (ps)
   * - irz_cmd_proc
     - ``make synth TOP=irz_cmd_proc``
     - 106,699
     - 18,646
     - +1,383.3
   * - irz_rd_engine
     - ``make synth TOP=irz_rd_engine``
     - 736,046
     - 124,524
     - +173.4
   * - irz_wr_engine
     - ``make synth TOP=irz_wr_engine``
     - 56,796
     - 10,629
     - +692.3
   * - irz_meta_fetch
     - ``make synth TOP=irz_meta_fetch``
     - 356,302
     - 75,369
     - +880.8
   * - irz_bcache
     - ``make synth TOP=irz_bcache``
     - 280,847
     - 125,606
     - +512.9
   * - irz_gemm_feed
     - ``make synth TOP=irz_gemm_feed``
     - 116,567
     - 39,264
     - +1,319.3
   * - irz_accum
     - ``make synth TOP=irz_accum``
     - 183,825
     - 93,431
     - +1,050.5
   * - irz_out_asm
     - ``make synth TOP=irz_out_asm``
     - 51,538
     - 7,739
     - +1,562.1
   * - irz_convert (both directions)
     - ``make synth TOP=irz_convert``
     - 436,430
     - 79,600
     - +1,466.8
   * - irz_scale, with its 40 lanes, the SPMM output packer and the old C reader
     - ``make synth TOP=irz_scale`` (19 minutes)
     - 1,134,202
     - 141,176
     - +328.1
   * - irz_spmv_unit
     - ``make synth TOP=irz_spmv_unit``
     - 184,566
     - 55,640
     - +262.3
   * - irz_spmv_gather
     - ``make synth TOP=irz_spmv_gather`` (9 minutes)
     - 724,877
     - 103,017
     - +297.2
   * - irz_spmv_dispatch
     - ``make synth TOP=irz_spmv_dispatch``
     - 2,116
     - 216
     - +394.3
   * - irz_spmm_src
     - ``make synth TOP=irz_spmm_src``
     - 40,338
     - 8,002
     - +1,459.4
   * - irz_spmm_gather
     - ``make synth TOP=irz_spmm_gather``
     - 112,426
     - 15,080
     - +1,315.4
   * - irz_vec_unit
     - ``make synth TOP=irz_vec_unit``
     - 612,007
     - 72,522
     - +1,217.7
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
     - 70,119
     - 10,850
     - +498.8
   * - irz_block_array, without its four block units
     - ``make synth TOP=irz_block_array`` (13 minutes, the array level 8 minutes and 8.3 GB)
     - 458,203
     - 52,927
     - +557.6

The lanes and the block unit are mapped flat with the speed script, the flow's default, by
``syn/arith/config.mk``. The output assembler is run with ``SYNTH_MEMORY_MAX_BITS=8192``, because
the four-entry FIFO of its value queue (4 x 1,089 bits) is over the flow's 4,096-bit limit for
inferred memories. Every row of the table comes from a run of the same RTL.

In the read engine the worst path stays inside a port: it runs from the ID of the registered R beat
through the ID table (slot, beat count and burst length of that ID) to the done flag of the beat's
reorder slot. In the metadata fetcher the worst path runs from the fill row of the k-merge row
queues to a read address pin of their key RAM, whose net drives the address pins of many regfile
macros and is not buffered before placement. In the B cache the worst path runs from the read
pointer of the pin queue's output stage through the delivery walk and the data banks to
``fill_rd_rsp_ready_o``.

In the accumulator the worst path runs from the FP64 mode flag through the panel width and the drain
slot selection to a read address pin of a RAM macro. The write address of each RAM is gated with
that RAM's write enable, so that no single net drives the write address pins of all 64 macros of a
unit, because such a net is not buffered before placement.

In the block unit the worst path runs from the ``prod_i`` input through the FP64 operand selection
to a lane's ``b_i``. A whole block unit holds about 1,351,600 cells and 164,570 um2. At the array
level the worst path runs from the pending members of an issue stage (``members_q``) through the
choice of the next slot and the group buffer read multiplexer to ``prod_i`` of the unit, whose model
requires that input 1,516.4 ps before the clock edge.

In the gather cache of the SpMV path the worst path runs from the line of a lookup
(``look_line_i``) through the set read and the tag compare to the slot returned in the same cycle
(``look_slot_o``). Each of its eight groups keeps a registered copy of the directory events that
fall in it, so that no flop drives all 128 sets, because such a net is not buffered before
placement.

The units above, with four SpMV units, four block units and the array level, sum to about
11,554,000 cells and 1,849,000 um2. The SpMV path is taken by its modules, and its own logic (two
round-robin arbiters and the connections) has no run of its own.

Timing of the whole top
-----------------------

``make sta-top`` times the top at ``IrzTestCfg`` at the slow corner, before placement, against
``syn/constraint.sdc``, the constraints of the layout flow. It starts from the parts of the
gate-level synthesis (Synthesis by parts, below), which keep every unit as a module of its own, and
from the block array as the timing model that ``syn/arith/block_array.sh`` writes from its own
synthesis. The whole netlist would hold about 5.2 million cells and needed about 15 GB in OpenSTA,
so the top is timed by parts and no run reads more than one large part. ``syn/sta_top.sh`` runs the
steps below, with ``STA_JOBS`` parts (2) at once. ``STA_REUSE=1`` keeps the netlists that are
already built.

1. Each part that holds no other part is timed alone by ``syn/sta_part.tcl``, with the port budgets
   of the SDC (560 ps) on its inputs and outputs. Its worst path lies inside the part or runs from
   or to one of its ports.
2. The same run writes the part as a Liberty timing model with ``write_timing_model``.
3. ``syn/sta_top.tcl`` times the gates of ``irz_gate_top`` and of ``irz_spmv_path``, the two
   modules that hold parts, with every part and the block array as its model. Every path at this
   level starts or ends at a pin of a model, or in the gates of those two modules.

The worst path between units is the worst path of step 3 that leaves a model, enters one, or runs
from the gates of one of the two modules to those of the other. It is found by one search for the
worst path of each kind, restricted by ``-from`` and ``-to``, so no list of endpoints is searched. A
path from or to a top port does not count, because the memory or host stands behind it. The worst
path overall is the worst of all runs, the levels of the block array included.

A model keeps what a neighbouring unit sees at the ports. It loses what lies behind them.

.. list-table::
   :header-rows: 1

   * - Kept
     - Lost
   * - a setup and a hold margin on every input bit, the largest over every flop and macro that the
       bit reaches through the logic in front of them
     - every path from a flop to a flop inside the part, which step 1 times
   * - a clock-to-output delay on every output bit, as a table over the load on the pin, and every
       combinational delay from an input to an output in the same form
     - the names of the flops behind a pin, so a report of step 3 names the pin of the model
   * - the capacitance of every input pin, which is the load inside the part
     - the slew at an input, because a margin is one number taken with a sharp input edge
   * - the clock pin, with the ideal clock of the SDC
     - the port budgets of the SDC, which ``write_timing_model`` sets aside

At the top, each input of a part therefore carries the delay of the driving part's output as that
part's model gives it, at the load of the net, in place of the 560 ps budget. Paths from a reset
stage are false when the model is written, so they do not reach its arcs. A path through a part
from one unit to another is timed through the combinational arc of the model, but it is not named
as a crossing.

Because the margins ignore the input slew, the top is optimistic where a slow edge reaches a model
input, and step 3 reports the slowest such edge, leaving out the reset inputs. Before placement that
is an unbuffered net of high fanout. The kill of the SpMV path reaches the clear inputs of the SpMV
units and of the gather with an edge of about 1,080 ps (Results). A flat run of the whole netlist,
synthesized from an earlier commit, gave +303.6 ps from that kill flop to the staging of a SpMV
unit, against +645.6 ps from the models to the same unit. Placement would buffer such a net, but
the top is laid out only by pieces, so no layout times it.

The target prints one line per run with its worst slack and worst path, the worst path between
units, the slowest edge at a model input, the run time and peak memory of each OpenSTA run, and
the worst slack of all runs. It prints ``PASS`` only when every run ended with its figures and no
slack is negative. A run that ends without a report line, a part without its model and a line that
cannot be parsed fail the target.

Before placement the staged reset of a unit is one unbuffered net to every flop of the unit, so the
timing reports of synthesis (``make synth``, the block array and ``make sta-top``) take paths from
the reset stages as false paths. The layout buffers that net and times it with the other paths.

Results
~~~~~~~

The last run synthesized the parts of the present RTL (5,200,062 cells, 20 minutes with
``GATE_SYNTH_JOBS=3``, 2.7 GB in the largest Yosys run) and took the block array from the netlists
of ``make synth TOP=irz_block_array`` with ``STA_REUSE=1``. With ``STA_JOBS=3`` the timing then took
11 minutes, 31 minutes in all, and the largest OpenSTA run (``irz_accum``) held 3.2 GB. Most of the
time of the large parts goes into ``write_timing_model``, which searches from every input bit alone.
The target printed ``PASS``.

.. list-table::
   :header-rows: 1

   * - Run
     - Worst slack (ps)
     - Worst path
     - Run time (s)
     - Peak memory (MB)
   * - ``irz_rd_engine``
     - +383.7
     - ``kill_q`` to ``slot_busy_q[2]`` of read port 0
     - 47
     - 1,774
   * - ``irz_gate_top`` and ``irz_spmv_path`` with the models
     - +413.4
     - ``cblk_ready_o`` of ``u_spmv_path.u_scale`` to ``cblk_ready_i`` of ``u_accum``
     - 15
     - 696
   * - ``irz_block_unit`` (block array level)
     - +498.8
     - ``prod_i[17]`` to the FP64 lane model of k-stage 0
     -
     -
   * - ``irz_block_array`` (block array level)
     - +557.6
     - job members of issue stage 0 to the block unit model of unit 0
     -
     -
   * - ``irz_scale``
     - +566.6
     - output FIFO read pointer to ``read_addr_q[1]`` of the SpMV output
     - 156
     - 3,025
   * - ``irz_bcache``
     - +603.7
     - command register to ``fill_rd_rsp_ready_o[0]``
     - 17
     - 563
   * - ``irz_spmv_gather``
     - +605.6
     - ``look_line_i[66]`` to ``look_slot_o[6]``
     - 226
     - 1,058
   * - ``irz_spmv_unit_3``
     - +666.9
     - ``a_rsp_valid_i`` to the staging (``arrived_o[33]``)
     - 15
     - 431
   * - ``irz_spmv_unit_2``
     - +685.9
     - ``a_rsp_valid_i`` to the staging (``arrived_o[20]``)
     - 15
     - 431
   * - ``irz_spmv_unit_1``
     - +706.8
     - ``clear_i`` to the staging (``arrived_o[84]``)
     - 15
     - 430
   * - ``irz_spmv_unit_0``
     - +738.0
     - ``a_rsp_valid_i`` to the staging (``arrived_o[98]``)
     - 15
     - 431
   * - ``irz_wr_engine``
     - +759.2
     - write pointer of port 1 to ``beat_ready_o[0]``
     - 13
     - 385
   * - ``irz_meta_fetch``
     - +848.7
     - command register to ``c_last_beat_q`` of the B fetch's column index stage
     - 28
     - 1,125
   * - ``irz_vec_unit``
     - +1,179.8
     - element type register to an FP64 lane
     - 199
     - 1,857
   * - ``irz_fma_fp64`` (block array level)
     - +1,230.0
     - ``c_i[53]`` to the alignment register
     -
     -
   * - ``irz_gemm_feed``
     - +1,238.6
     - member FIFO read pointer to an A buffer RAM address
     - 13
     - 545
   * - ``irz_accum``
     - +1,260.6
     - drain word register to a bank read register
     - 380
     - 3,206
   * - ``irz_spmm_src``
     - +1,301.8
     - ``breq_ready_i`` to the beat buffer read address
     - 5
     - 239
   * - ``irz_spmm_gather``
     - +1,306.8
     - ``breq_i[57]`` to the address product
     - 14
     - 487
   * - ``irz_convert``
     - +1,354.2
     - kill of the command register to the credit count of a lane's index walk
     - 34
     - 1,392
   * - ``irz_fma_fp32`` (block array level)
     - +1,382.6
     - ``c_i[25]`` to the alignment register
     -
     -
   * - ``irz_cmd_proc``
     - +1,383.3
     - head pointer of queue 4 to the in-flight count of queue 1
     - 9
     - 442
   * - ``irz_out_asm``
     - +1,562.1
     - ``cblk_i[1]`` to ``cblk_ready_o``
     - 9
     - 327
   * - ``irz_mac_int8`` (block array level)
     - +1,911.0
     - ``a_i[6]`` to the product pipeline
     -
     -

The block array levels are timed by ``syn/arith/block_array.sh``, whose run time and memory are given
in the Synthesis section. The worst path between units is the path of step 3, from the block ready
of the scale stage of the SpMV path to the accumulator, at +413.4 ps. The worst path overall is
inside the read engine, at +383.7 ps. No slack is negative. The slowest edge at a model input was
1,081.7 ps, on the kill of the SpMV path at the clear of the SpMV gather.

Layout
------

``make pnr`` lays out the units of ``irz_spgemm_top`` with the stock OpenROAD flow on ASAP7, from
``syn/config.mk`` and ``syn/constraint.sdc``, the files that ``make synth`` uses, at the layout
configuration ``irz_pkg::IrzLayoutCfg``. A unit of up to about 40,000 cells is laid out whole. A
larger unit is laid out around its largest children, which are laid out first as blocks of their own
and then placed in the unit as macros, so that each run places and routes the unit's own logic with
its children as blocks. ``make pnr`` runs the units and blocks of ``PNR_UNITS`` one after another,
blocks before their parent, and ``make pnr UNIT=<name>`` runs one. A unit or block is named by its
module without the ``irz_`` prefix, and ``PNR_TOP_<name>`` names a module whose name differs.

The limit follows from the machine. About 30,000 cells route in an hour on three cores, detailed
routing takes 7 to 11 GB for 30,000 to 40,000 cells, and a run of 60,000 cells took 18 GB.

The flow sets ``Cfg`` through its top-level parameter override (``VERILOG_TOP_PARAMS``), which slang
takes for a struct parameter, and a module without ``Cfg`` ignores it. ``PNR_PARAMS_<name>`` adds
parameters that the parent sets to other values than the defaults. The RAM wrappers map to the same
macros as in ``make synth``. The flow floorplans a run without blocks at 40% core utilization with a
placement density of 0.60 and a halo of 2 um around each RAM macro, and repairs setup and hold at both
corners after clock tree synthesis and again after global routing. A run with blocks is floorplanned
as described under Levels of blocks, below. ``PNR_FLOW_<name>`` holds the flow settings of one
run, such as pins one track apart (``PLACE_PINS_ARGS``) for a block whose pins the die edge at 40%
cannot hold, or a lower utilization.

After the flow ends, ``syn/pnr_report.tcl`` loads the final database with the extracted parasitics
and writes ``build/pnr-<name>/pnr.rpt``. ``syn/pnr_table.py`` then prints one row per run from that
report and from the last iteration of the detailed router. A run meets the layout checks when every
signal net has a wire, the router leaves no DRC violation and neither setup nor hold slack is
negative at WC or BC. A missing report, a missing figure, a figure given twice, a slack of OpenSTA's
infinity (a corner without constrained paths) or a line that cannot be parsed fails the target, as
does a run that misses a check.

Each run writes a digest of its inputs to ``build/pnr-<name>/inputs.sha256`` before the flow starts.
It covers the content of every source file of the run's file list, ``Cfg``, ``PNR_PARAMS_<name>``,
``PNR_FLOW_<name>``, the routing layer, the blocks and their halo, ``syn/config.mk`` and
``syn/constraint.sdc``. ``make pnr-digest-<name>`` prints the digest of the present tree, and
``syn/pnr_table.py`` compares the two in its last column (``same``, ``changed`` or ``no digest``). A
run whose digest is the same still stands for the present tree, so results can be gathered over
several commits. The digest takes the whole file list of the unit that holds a block, so a change
anywhere in that list marks the block as changed.

Layout configuration
~~~~~~~~~~~~~~~~~~~~

``IrzLayoutCfg`` is ``IrzTestCfg`` with three fields lowered to the smallest values that the units
accept. Tests do not run at this configuration. Each value passes the parameter checks of the units
in synthesis.

.. list-table::
   :header-rows: 1

   * - Field
     - ``IrzTestCfg``
     - ``IrzLayoutCfg``
     - Units that shrink
   * - ``WrOutstanding``
     - 16
     - 8
     - write engine (B tag queues)
   * - ``StageBlocksPerCtx``
     - 8
     - 4, the least that holds a 4-beat burst
     - SpMV units (staging)
   * - ``Lookahead``
     - 16
     - 8
     - SpMV units (index lookahead), B cache (lookahead queue)

The other fields stay at their ``IrzTestCfg`` values. The queue and ring counts are fixed by the
register map, the port counts by the port lists, and ``NumUnits`` by the column-to-unit map of the
A feed. The remaining sizes set RAMs that become flops once they fall to 4,096 bits or less, so a
smaller value gives more cells. At ``RdIds`` 8 the read engine synthesized to 875,343 cells against
521,779 at 16, because the reorder banks of each port left their macros. At ``BcacheLines`` 16 the
B cache came to 325,170 cells, and at ``AwinBytes`` 1,024 the A feed to 167,396. The RTL rejects
``GatherLines`` 32 (the set select of the gather cache needs 8 sets) and ``SpmvCtxPerUnit`` 2 (the
done queue of the row sum stage needs a FIFO RAM of four entries). ``AccumBlocks`` 256 is already
the smallest size that the accumulator drain accepts. The rest of the design is datapath of fixed
width (64-byte beats, 4x4 blocks, FMA lanes), which no field changes.

Blocks
~~~~~~

``PNR_BLOCKS_<unit>`` lists the children that a unit places as macros. Each block run ends with the
flow's ``do-generate_abstract`` step, which writes the block's abstract LEF and a liberty timing
model at each corner (``<module>.lef``, ``<module>_WC.lib``, ``<module>_BC.lib``) from the final
database and its extracted parasitics. The parent run adds the abstracts to ``ADDITIONAL_LEFS``, the
models to ``WC_LIB_FILES`` and ``BC_LIB_FILES``, and the final layouts to ``ADDITIONAL_GDS``
(``IRZ_BLOCK_*`` in ``syn/config.mk``). A parent run fails at its start when a block's abstract is
missing. A block can hold blocks of its own (Levels of blocks, below). The metadata fetcher takes
the children of its row scan and k-merge as its blocks directly, which keeps it to one level.

Synthesis elaborates the blocks with the rest of the parent, and ``syn/block_cells.tcl`` then reads
their slow models and retypes each instance of a block to the cell of its abstract, after the
hierarchy check. The slang frontend's own black boxes are not used, because they carry every
parameter and local parameter of the module onto the instance, which the hierarchy check rejects
against a liberty cell, and because they refuse a module with a type parameter (the write port). The
steps up to the power grid were checked on the command processor with its 16 command queues as
blocks, from an abstract taken from a queue's floorplan (63,920 cells after synthesis, the 16 block
cells included), and synthesis alone on the write engine with its two ports (19,885 cells). No parent
has been laid out to the end.

``make pnr-stage-<name> STAGE="<targets>"`` reruns targets of the OpenROAD flow in the folder of one
run, for example ``do-3_3_place_gp do-3_4_place_resized`` after a change of the placement settings.

A block is chosen by module name, and one abstract serves every instance of that module in the
parent. A child can therefore be a block only when all its instances in the parent have the same
parameters. The write ingress stages (``Port``) and the packers of the output assembler
(``EntryBytes``, ``Region``) differ by parameter, so they stay in their parent's run. The 20 read
clients are one module, because their order FIFOs, which differ in depth, sit in the read engine's
core. The three CSR packers of the converter are one module whose region is an input. The lanes
inside the lane groups of the scaling stage (``irz_fma_fp32``, ``irz_fma_fp64`` and the INT8 lane
``irz_scale_int8``) are blocks of the scaling stage, although the lane groups differ by
``HasFp64``, because a block is found at any depth below its parent. The accumulator units take
their unit number on an input (``unit_i``) that the accumulator ties to a constant, so the four are
one block. Each unit also selects the drain's read data from its own eight RAMs, and the accumulator
keeps only a 4-to-1 select of 1,024 bits, which brought its own run from 45,043 to 22,146 cells.

Levels of blocks
~~~~~~~~~~~~~~~~

A block can itself be a parent, and each level of blocks routes on its own layers. The abstract of a
block obstructs every layer up to its top routing layer, so its parent's nets and straps cross it only
on the layers above. A run without blocks routes up to M6 under the platform's power grid. The top
(``spgemm_top``) routes up to M9, and every other run with blocks up to one layer below its own
parent. The Makefile derives the layer from the ``PNR_BLOCKS_<name>`` lists (``pnr_layer``), and
``PNR_LAYER_<name>`` overrides it.

.. list-table::
   :header-rows: 1

   * - Run
     - Top routing layer
     - Straps added to the platform grid
     - Its parent crosses it on
   * - a run without blocks (``wr_engine_port``, ``spmm_src``)
     - M6
     - none
     - M7 and the layers above that its parent routes
   * - a unit of the SpMV path (``spmv_unit``, ``spmv_gather``, ``scale``), and the block unit
       (``block_unit``) in the block array
     - M7
     - M7
     - M8
   * - a unit of the top with blocks (the block array among them), and the SpMV path
     - M8
     - M7, M8
     - M9
   * - the top
     - M9
     - M7, M8, M9
     -

The grid of a run with blocks (``syn/pdn_parent.tcl``) is the platform's with straps added on every
layer from M7 up to the run's top layer, which also carries the run's power pins. Each block is
connected from the strap layer just above its own power pins, and the RAM macros keep their M4 pins
tied to M5, as in the platform grid. The M7 straps are 0.16 um wide in pairs 10.8 um apart, half the
width and twice the pitch of the platform's M6 straps, to leave M7 to the signals that cross the
blocks. The M8 and M9 straps are 0.32 um wide, 10.8 and 21.6 um apart. ``define_pdn_grid`` matches
its cell names as patterns, so each block's name is anchored, or the grid of the write engine
would also take the write port. The grid was checked on two levels with the power grid step alone:
an abstract of the write engine taken after its global placement (power pins on M8) and a write
port (M6) placed side by side in a run up to M9. The M9 straps reach the engine's M8 pins with 224
vias on each net and stop at its edges on M7 and M8, and the port takes 242 vias on VDD and 253 on
VSS from the M7 straps, which pass over it with the M8 and M9 straps. A grid for blocks that stopped
at M5 was tried first, and the flow's power grid check found the cells in the last 2 um of every row
of the write port without a path to VDD (Layout results, below).

The core of a run with blocks is sized by ``syn/floorplan_parent.tcl`` before the flow's
floorplan. It packs the blocks and RAM macros, each with its halo, in rows, tallest first, adds the
run's own cells at ``CORE_UTILIZATION`` (40%), takes the aspect ratio between 0.5 and 2 that gives the
smallest core, and adds 10% for the macro placer. It then sets the flow's utilization and aspect
ratio to that core. A block therefore counts once, with its own die and its halo, and the die does
not grow by 2.5 at each level. The halo of a parent's blocks is 15 um (``PNR_HALO``), which keeps a
channel of 30 um between blocks and 15 um from the core edge, and the placer leaves no standard cell
in it.

The first run of the write engine around its two ports, with the earlier flow (routing up to M7, M7
straps as wide as the M6 straps, 40% over all instances and a halo of 2 um), ended global placement
after 31 routability iterations and 40 minutes with 36.6% of its routing tiles overflowed. The
macro placer had put both ports against the bottom edge of a 285 um die, and the pin placer put
3,900 of the 6,557 ports of the run on that edge, below the blocks. Global routing of its placed
database showed 347,787 overflows, almost all in tiles over the two blocks. Over a block only M7 is
free, and M7 is vertical, so no net can cross a block horizontally. With the same placement,
routing up to M8 left 77,174 overflows and routing up to M9 7,630. The trials below each ran the floorplan and a global placement
without the timing and routability modes, and then global routing with two congestion iterations on
the placed database.

.. list-table::
   :header-rows: 1

   * - Write engine, same netlist
     - Core (um)
     - Global routing overflow
     - Where
   * - earlier flow, up to M7, after 31 routability iterations
     - 283 x 283
     - 347,787
     - over the blocks, no horizontal capacity
   * - core sized from the blocks, halo 10 um, thin M7 straps, up to M7
     - 298 x 171
     - 31,897
     - over the blocks, nets that cross them horizontally
   * - as above, up to M8 with M8 straps
     - 298 x 171
     - 4,318
     - spread over the blocks, at their edges and outside on M2 to M8
   * - as above, after the flow's global placement with its timing and routability modes, and 30
       congestion iterations
     - 298 x 171
     - 67
     - a few tiles, most at the edges of the blocks
   * - as above, the flow's own global routing after clock tree synthesis (30 iterations)
     - 298 x 171
     - 77
     - one spot between a block's corner and the die edge 11 um away
   * - halo 15 um, up to M8
     - 319 x 180
     - 2
     -
   * - halo 20 um, up to M8
     - 339 x 190
     - 23
     -
   * - halo 15 um, up to M8, after the flow's global placement, 30 congestion iterations
     - 319 x 180
     - 0
     -

In the flow's own global placement with the halo of 10 um, 4.1% of the tiles overflowed after 21
routability iterations, against 37.2% after 31 in the first run, and the step took 12 minutes
instead of 40. The flow's own global routing with the halo of 10 um stopped with 77 overflows left
(``GRT-0116``) after 32 minutes at 1.3 GB, all of them where a port's corner comes within 11 um of
the die edge. The halo is therefore 15 um. With it, the flow's global placement ended with 1.6% of
the tiles overflowed after 13 routability iterations in 12 minutes, and global routing of that
placement left no overflow after 15 seconds at 0.8 GB. The flow then ran on through resizing,
detailed placement and clock tree synthesis to its own global routing, which left no overflow
after 5 minutes at 1.5 GB, with a setup slack of +644.7 ps at WC after repair. The steps from
floorplan to global routing took 26 minutes on two cores. Detailed routing was not run.

A run with blocks therefore needs two free layers over them, one in each direction, and the layer
plan above gives them to every unit of the top. The SPMM source was laid out whole up to M7 before
the levels were introduced, so it must be laid out again up to M6 before it can serve as a block.
The units of the SpMV path and the block unit keep only M7 over their blocks, because four levels
(block, unit, SpMV path or block array, top) need M6 to M9, and their runs are expected to need the
channels to carry every horizontal crossing.

Plan
~~~~

The table gives each unit in the order of its size, with the blocks that its run places and the cells
of the run itself. Cells come from ``make synth`` at ``IrzLayoutCfg``, and for the units that no field
of the layout configuration changes, from the gate-level synthesis at ``IrzTestCfg`` (Synthesis by
parts, below) or the full-size synthesis of the lanes. A run's own cells are the unit's cells less
those of its blocks, and include its flop FIFOs and RAM wrappers.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - ``UNIT``
     - Blocks (instances, cells each)
     - Cells of the run
     - Route
   * - ``irz_spgemm_top``, own logic
     - 3,911
     - ``glue``
     - none, every unit is cut out and its links are ports of the run
     - 3,894
     - whole, without the units (Parent runs of the SpMV path and the top, below)
   * - ``irz_spmv_path``, own logic
     - 9,370
     - ``spmv_path``
     - ``spmv_unit`` (4), ``spmv_gather``, ``scale``
     - about 10,300 with the row dispatch
     - waits for the scaling stage
   * - ``irz_spmm_src``
     - 29,038
     - ``spmm_src``
     - none
     - 29,038
     - whole
   * - ``irz_out_asm``
     - 51,538
     - ``out_asm``
     - ``out_value_queue`` (20,143)
     - 30,914
     - blocks
   * - ``irz_wr_engine``
     - 62,894
     - ``wr_engine``
     - ``wr_engine_port`` (2, 20,959)
     - 20,976
     - blocks
   * - ``irz_spmv_unit``
     - 84,826
     - ``spmv_unit``
     - ``spmv_idx_buf`` (21,439), ``spmv_unit_issue`` (27,714)
     - 35,673
     - blocks
   * - ``irz_cmd_proc``
     - 106,699
     - ``cmd_proc``
     - ``cmd_queue`` (16, 2,664), ``cmd_check`` (40,287)
     - 23,739
     - blocks
   * - ``irz_spmm_gather``
     - 115,761
     - ``spmm_gather``
     - ``spmm_gather_pack_row`` (4, 10,677), ``spmm_gather_pack_emit`` (12,402), ``spmm_gather_addr`` (22,205)
     - 38,428
     - blocks
   * - ``irz_bcache``
     - 116,307
     - ``bcache``
     - ``bcache_tags`` (25,860), ``bcache_deliver`` (20,571), ``bcache_data`` (34,639)
     - 35,913
     - blocks
   * - ``irz_gemm_feed``
     - 116,435
     - ``gemm_feed``
     - ``gemm_feed_job_queue`` (4, 13,179), ``gemm_feed_member`` (27,709)
     - 36,010
     - blocks
   * - ``irz_spmv_gather``
     - 265,664
     - ``spmv_gather``
     - ``spmv_gather_bank`` (16, ``irz_ram_sp`` of 16 x 128 bits in flops, 11,755), ``spmv_gather_group`` (2, 19,095)
     - 39,389
     - blocks
   * - ``irz_meta_fetch``
     - 337,200
     - ``meta_fetch``
     - ``gemm_scan_win`` (5,385), ``gemm_scan_req`` (5,431), ``gemm_scan_tag`` (8,180), ``gemm_scan_walk`` (14,032), ``gemm_scan_idx`` (20,390), ``gemm_scan_bfetch_rowptr`` (26,574), ``gemm_scan_bfetch_colidx`` (22,807), ``gemm_scan_bfetch_fill`` (23,580), ``gemm_merge_load`` (5,210), ``gemm_merge_out`` (11,508), ``gemm_merge_walk`` (28,952), ``gemm_merge_rows`` (33,088), ``gemm_merge_emit`` (18,854), ``meta_rowptr`` (2, 34,698), ``meta_colidx`` (21,548)
     - 21,878
     - blocks
   * - ``irz_convert``
     - 436,359
     - ``convert``
     - ``convert_bcsr_lane`` (4, 32,096), ``convert_bcsr_rowptr`` (38,072), ``convert_bcsr_merge`` (11,980), ``convert_bcsr_write`` (30,735), ``convert_bcsr_wport`` (2, 35,379), ``convert_csr_pack`` (3, 16,368), ``convert_csr_core`` (36,732), ``meta_rowptr`` (35,000, the block of the metadata fetcher)
     - 35,593
     - blocks
   * - ``irz_block_array``, without its block units
     - 450,652
     - ``block_array``
     - ``block_unit`` (4), ``block_issue`` (4, 10,722), ``block_group_slice`` (16, 23,871)
     - 25,852
     - waits for the block unit, which holds blocks of its own
   * - ``irz_rd_engine``
     - 523,037
     - ``rd_engine``
     - ``rd_engine_port`` (4, 16,341), ``rd_engine_client`` (20, 22,114)
     - 15,397 with the 20 order FIFOs
     - blocks
   * - ``irz_vec_unit``
     - 585,544
     - ``vec_unit``
     - ``fma_fp32`` (16, 12,126), ``fma_fp64`` (8, 38,047), ``vec_dot`` (10,778), ``vec_int8_lane`` (16, 3,409)
     - 21,871 with the lane group
     - blocks
   * - ``irz_accum``
     - 920,916
     - ``accum``
     - ``accum_ram`` (32, ``irz_ram_1r1w`` of 8 x 512 bits in flops, 24,233), ``accum_unit`` (4, 25,087), ``accum_drain`` (23,477)
     - 22,146
     - blocks
   * - ``irz_scale``
     - about 1,104,000
     - ``scale``
     - ``fma_fp32`` (32, 12,126), ``fma_fp64`` (8, 38,047), ``scale_int8`` (16, 9,214), ``spmm_out_pack_row`` (4, 29,097), ``spmm_out_read_c_row`` (4, 15,579), ``spmm_out_read_c_walk`` (10,191), ``spmv_scale`` (9,860), ``spmv_ywrite`` (31,754)
     - 33,843
     - blocks
   * - ``irz_block_unit`` (one of four)
     - 1,578,746
     - ``block_unit``
     - ``fma_fp32`` (64, 12,126), ``fma_fp64`` (16, 38,047), ``mac_int8`` (64, 1,646), ``block_stage_delay`` (6, 9,593)
     - 31,178
     - blocks

Within the limit, the plan holds 72 runs: the top's glue, the SPMM source whole, and the output
assembler, the write engine, the SpMV unit, the command processor, the SPMM gather, the A feed, the
B cache, the gather cache, the metadata fetcher, the vector unit, the block unit, the accumulator,
the scaling stage, the converter and the read engine with their blocks. The scaling stage has no
``Cfg``, so its blocks were synthesized alone and its own run with the blocks as black boxes
(``SYNTH_BLACKBOXES``), and its total is their sum.


The output assembler, the data store of the B cache and the k-merge core were above the limit until
their RTL was changed as follows. The output assembler places its value queue
(``irz_out_value_queue``, four entries of 1,089 bits) as a block and keeps its two packers, which
differ by parameter, in its own run. The value queue brings out 2,188 pins, and a trial of its run
up to pin placement placed them in 3,660 slots two tracks apart on its 89 um die, so it keeps the
default pin spacing. The data store of the B cache picks its write data by the index of the winning
channel and holds each bank as two slices of 256 bits (``irz_bcache_data_slice``). Both changes
bring it from 53,212 to 34,639 cells, so it is laid out whole. The k-merge core is split into its
row queues with the min tree (``irz_gemm_merge_rows``) and its group queue with the member emit and
output queue (``irz_gemm_merge_emit``), which the metadata fetcher places as blocks. The 35 cells of
window sequencing left in the core go to the metadata fetcher's own run.

The converter reuses the row pointer block of the metadata fetcher. The read engine's own run routes
the 8,192 reorder bank bits of the four ports to each of its 20 client blocks, so a client block has
9,014 pins and its die is sized by them (``PNR_FLOW_rd_engine_client``).

Parent runs of the SpMV path and the top
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The SpMV path's own run holds its reset stage, command register, row dispatch
(``irz_spmv_dispatch``), the arbiters of the index requests and of the finished rows, and the
connections between its children, about 10,300 cells. It places six blocks: the four SpMV units, the
gather cache and the scaling stage, each laid out around blocks of its own and routed up to M7. The
SpMV path routes up to M8, and the run waits for the scaling stage, which cannot be laid out yet.

Sized as a parent's core is (Levels of blocks, above), from the synthesized areas at
``IrzLayoutCfg`` and the scaling stage's die at 40% of its full-size area, the SpMV path comes to
about 1.5 mm2 (1,230 um on a side). The same rule gives each SpMV unit about 51,500 um2 and the
gather cache about 162,700 um2. Counted at 40% on every level, as the flow did before, the SpMV path
came to about 3.05 mm2.

.. list-table::
   :header-rows: 1

   * - Block
     - Area of cells and macros (um2)
     - Core (um2)
   * - ``irz_spmv_unit`` (one of four), around ``spmv_idx_buf`` (4,863) and ``spmv_unit_issue``
       (3,798)
     - 14,436
     - about 51,500
   * - ``irz_spmv_gather``, around 16 banks (1,650 each) and two groups (2,170 each)
     - 34,773
     - about 162,700
   * - ``irz_scale``, around its 40 lanes, packers, old C readers and y writer
     - about 141,650
     - about 740,000 at 40%

The top with every unit as a block is beyond this machine. The block array alone, whose four block
units hold 164,492 um2 each with their lanes, comes to several mm2, and a floorplan-only trial of a
die 1,770 um square (the row dispatch alone with the earlier parent grid) took 1.56 GB and 3 min 33 s
up to the power grid, most of it in the grid. Routing a die ten times that size with every unit as a
block was not tried.

The top's own run (``make pnr UNIT=glue``) therefore lays out the glue alone. Synthesis elaborates
the whole top at ``IrzLayoutCfg``, and ``syn/glue_ports.tcl`` then cuts out every unit of
``PNR_BLOCKS_spgemm_top`` and turns each of its connections into a port of the run, named after the
instance and the unit's port (``u_wr_engine.beat_i[12]``). A bit that passes from one port to another
with no cell between them leaves the run, as do the units' clock pins and any input that no cell
reads. The run keeps the reset synchronizer, the glue's reset stage, the gates that hold the AXI and
APB handshakes low in reset and the multiplexers that route the shared links by opcode: 3,894 cells
and 5,267 ports. It routes up to M9 on a core at 3% utilization, whose edge holds the ports one track
apart, with the port delays of every other run.

The run meets every check (Layout results, below). Its cells include a buffer at each port, which
the flow inserts. Detailed routing took 51 of its 83 minutes and 7.0 GB, because the 5,267 ports sit
one track apart on a die of 108 um. The run shows that the glue's logic meets timing at both corners,
with a fifth of the period taken outside at each port, and that it places and routes with no
violation. It does not show the length of
the links between units, which the floorplan of the units sets, nor the links that pass through the
top with no cell, nor the clock tree across the units, nor any crossing of a unit by a net of the top.
Those need the top with every unit as a block, routed up to M9 over units that stop at M8.

The block unit places its 144 lanes and its six operand delay steps (``irz_block_stage_delay``) as
blocks. K-stage kk reaches its adder through kk steps, and each step carries the 32-bit and the FP64
operands of its stage for one pass through the adder, so the six steps are one module. They hold
57,558 of the 88,586 cells of the unit's own logic. The vector unit places its 24 FP lanes, the DOT
feed and its 16 INT8 lanes (``irz_vec_int8_lane``) as blocks, and its lane group (``irz_vec_lanes``)
is laid out in the unit's own run. The cells of these two runs come from the flow's synthesis run
flat with the blocks as black boxes (``SYNTH_HIERARCHICAL=0`` and ``SYNTH_BLACKBOXES``), because
hierarchical mapping needs an area for every black box, and they include one cell per block
instance. A unit's cells in the table are those of its run and its blocks together. The FP lanes are
laid out once and serve both units. ``fma_fp64`` (38,047 cells) sits at the limit. Laid out alone as
a piece at 36,882 cells, it met every check in 39 minutes.

The block array keeps the A blocks of its two group buffers in 16 column slices
(``irz_block_group_slice``), which hold 381,936 of its 450,652 cells and are all the same module.
With the slices, its four issue stages and its four block units as blocks, its own run holds 25,852
cells and routes up to M8 over block units that route up to M7. That run and the runs of the issue
stage and the slice are not in ``PNR_UNITS``, and the run waits for the block unit, which places
blocks of its own. A product is read from a slice and enters its block unit in the cycle that the
issue stage picks the slot, so that path crosses an issue stage, a slice and a block unit.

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
from a flop to an output, and 1,660 ps for a path from an input straight to an output. The minimum
delay stands for a flop of the neighbour that drives the port directly, so hold is checked at BC
with no margin from outside.

The neighbour's flops hang off the same balanced clock tree as the run's own, so every port delay
is taken from the clock arrival at one flop of the run (``-reference_pin``, the first clock pin
that ``all_registers`` returns). Before clock tree synthesis the clocks are ideal and the delays
count from the edge at ``clk_i``. After it, the delays move with the insertion delay of the tree.
Counted from the ideal edge instead, the minimum input delay arrives a whole insertion delay ahead of
the capturing clock. The first layout of ``block_issue`` with those constraints stopped in clock
tree synthesis, when hold repair on the flops that take the B operand from the ports reached the
buffer limit of the resizer after 1,349 buffers, with -133.0 ps of hold slack left. The pieces laid out
before this change (``bcache_tags``, ``mac_int8``, ``fma_fp32`` and ``spmv_unit_idx_req``) met hold
under the earlier constraints, which are stricter for hold at the ports. The reset is timed like any input, because
the flow buffers its net after placement, and its recovery and removal checks at the flops with
asynchronous reset are part of the setup and hold slack.


Layout results
~~~~~~~~~~~~~~

``syn/pnr_table.py`` prints the figures below, cells and area without fill and tap cells, for the runs
at ``IrzLayoutCfg``. A block's macros count as one cell each in its parent's row. Every run used
three cores (``PNR_CORES``).

.. list-table::
   :header-rows: 1

   * - ``UNIT``
     - Cells
     - Area (um2)
     - Setup WC, BC (ps)
     - Hold WC, BC (ps)
     - Unrouted nets
     - DRC
     - Run time
   * - ``wr_engine_port``
     - 23,657
     - 4,720.3
     - +985.7, +1,559.5
     - +36.0, +19.5
     - 0
     - 0
     - 41 min
   * - ``cmd_queue (two cores)``
     - 3,032
     - 341.0
     - +924.6, +1,338.0
     - +15.1, +16.8
     - 0
     - 0
     - 15 min
   * - ``spmv_idx_buf``
     - 24,630
     - 5,644.2
     - +1,248.3, +1,564.4
     - +33.1, +3.1
     - 0
     - 0
     - 44 min
   * - ``cmd_check``
     - 41,080
     - 4,903.0
     - +930.7, +1,639.2
     - +15.4, +13.0
     - 0
     - 0
     - 98 min
   * - ``mac_int8``
     - 1,686
     - 204.7
     - +1,410.1, +1,851.1
     - +25.0, +21.0
     - 0
     - 0
     - 5 min
   * - ``vec_int8_lane``
     - 3,445
     - 403.0
     - +1,282.8, +1,780.0
     - +71.7, +44.5
     - 0
     - 0
     - 5 min
   * - ``block_stage_delay``
     - 10,099
     - 1,520.1
     - +1,563.7, +1,903.3
     - +13.4, +15.9
     - 0
     - 0
     - 14 min
   * - ``out_value_queue``
     - 21,633
     - 3,275.0
     - +1,226.1, +1,705.5
     - +13.2, +14.3
     - 0
     - 0
     - 34 min
   * - ``glue``
     - 8,868
     - 704.7
     - +1,194.1, +1,525.6
     - +7.5, +10.9
     - 0
     - 0
     - 35 min

The first attempt at the write port, at 40% with the grid and routing stopped at M5, ended in global
routing with 946 overflows (537 on M4 and 290 on M2) around its 14 ``fakeregfile_32x46`` macros,
with 24% of the routing resources used. The second, at 30% with a macro halo of 4 um, routed with no
violation left after 26 minutes of detailed routing at a peak of 9.2 GB. Its final report then
stopped at the flow's power grid check (``PSM-0069``), which found the cells in the last 2 um of every
row unconnected to VDD under that grid, so the flow wrote no final layout and no abstract. Its final
database (22,220 cells, 4,564.5 um2, no unrouted net and no DRC violation) missed hold at BC by
4.0 ps on the write data of one register file macro, whose hold time is 50 ps. The third attempt, in
the row above, keeps the platform grid, routes up to M6 and repairs hold with a margin of 10 ps
(``HOLD_SLACK_MARGIN``), and met every check before write merging was added. With write merging
the port synthesizes to 20,959 cells. Its first run at halos of 4 um routed with no violation, and its
final report stopped at the power grid check (``PSM-0069``) on cells in the 8 um between two
register file macros at the bottom edge, where the M5 straps are kept 2 um from each macro and none
was left to reach the rows. With halos of 6 um, in the row above, the macros are at least 12 um apart
and the run meets every check, with a peak of 9.5 GB.

The command check met every check at its second attempt, with a peak of 11.0 GB in detailed routing,
which took 83 of its 98 minutes. Its first attempt was ended by the machine's memory limit in
detailed routing, while other jobs held memory.

The second attempt at the write engine, the first with the present flow for parents, placed and
routed globally with no overflow, and setup slack after repair was +644.7 ps at WC. Detailed routing
was then ended by the memory limit at 12.3 GB, a fifth of the way through its first pass, while the
command check was routed beside it at 10.9 GB. The router's memory grew from 5.4 GB to 11.5 GB
between the first and second tenths of that pass, against 2.7 GB and 5.2 GB for the SpMV index
buffer. A parent's core holds its blocks with their halos, so its routing grid is about four times
that of a block with as many nets (562 by 320 gcells against 213 by 213 for the write port), and the
router's memory grows with its threads. The write engine and the command processor, whose core holds
17 blocks, therefore route on two threads (``NUM_CORES`` in ``PNR_FLOW_<name>``), and no other
detailed routing should run beside a parent.

The command processor's core came to 282 by 433 um at 29.5% utilization, from 32,678 um2 of blocks and
3,303 um2 of its own cells. Its global routing left no overflow, with +416.9 ps of setup slack at WC
after repair. Detailed routing on two threads then held 19.7 GB a tenth of the way through its first
pass, with no other layout routing beside it, so the memory of a parent's routing follows the size
of its core more than its threads or its own cells. Halving the halo or the channels between blocks
would shrink that core, at the cost of the routing margin that the halo of 15 um was chosen for.

Earlier layouts of pieces
~~~~~~~~~~~~~~~~~~~~~~~~~

Before the layout configuration and blocks were used, each unit above 40,000 cells was split into
submodule pieces, 69 in all, laid out alone at ``IrzTestCfg`` with the platform's power grid and
routing up to M7. A piece does not lay out its parent's logic, and its layout cannot serve as a
block. The 17 pieces below met every check. The tag array, the fill stage of the B cache and the
operand issue stage were laid out on four cores, the first attempt at the scaling stage and the FP64
lane on three, and the other pieces on two, from the delivery stage of the B cache on three at a
time. The first four rows were laid out with the port delays taken from the ideal clock edge, and
the others with the delays taken from the clock arrival at a flop of the piece (Port delays, above).
The scaling stage (``spmv_scale``) missed hold at BC by 0.8 ps at its first attempt, on the path from
``read_addr_q`` of its pending queue to the read address of one ``fakeregfile_32x46`` macro, and met
every check at the second with a hold margin of 5 ps in repair (``HOLD_SLACK_MARGIN``). A margin of
20 ps had stopped clock tree synthesis at the resizer's buffer limit after 2,597 hold buffers.

.. list-table::
   :header-rows: 1

   * - ``UNIT``
     - Cells
     - Area (um2)
     - Setup WC, BC (ps)
     - Hold WC, BC (ps)
     - Unrouted nets
     - DRC
     - Run time
   * - ``bcache_tags``
     - 30,268
     - 3,973.2
     - +506.4, +1,141.2
     - +82.4, +36.7
     - 0
     - 0
     - 2 h 12 min
   * - ``mac_int8``
     - 1,729
     - 207.8
     - +1,517.4, +1,901.9
     - +4.9, +11.4
     - 0
     - 0
     - 9 min
   * - ``fma_fp32``
     - 12,038
     - 1,346.7
     - +1,077.2, +1,733.3
     - +29.8, +14.0
     - 0
     - 0
     - 61 min
   * - ``spmv_unit_idx_req``
     - 5,250
     - 615.2
     - +633.9, +1,279.3
     - +4.9, +5.5
     - 0
     - 0
     - 32 min
   * - ``bcache_fill``
     - 4,301
     - 564.7
     - +1,373.9, +1,526.0
     - +12.2, +8.2
     - 0
     - 0
     - 31 min
   * - ``block_issue``
     - 5,739
     - 809.3
     - +912.6, +1,496.2
     - +34.0, +26.5
     - 0
     - 0
     - 40 min
   * - ``spmv_scale``
     - 14,298
     - 2,952.9
     - +640.7, +1,140.2
     - +27.1, +6.6
     - 0
     - 0
     - 111 min
   * - ``spmv_dispatch``
     - 930
     - 86.6
     - +1,170.0, +1,436.0
     - +0.1, +8.5
     - 0
     - 0
     - 5 min
   * - ``vec_fetch``
     - 1,268
     - 160.4
     - +1,472.0, +1,882.0
     - +12.0, +16.6
     - 0
     - 0
     - 7 min
   * - ``convert_csr_req``
     - 1,585
     - 172.0
     - +907.1, +1,324.6
     - +22.2, +20.9
     - 0
     - 0
     - 7 min
   * - ``convert_bcsr_rdch``
     - 1,594
     - 185.1
     - +1,226.6, +1,470.3
     - +20.9, +18.7
     - 0
     - 0
     - 20 min
   * - ``spmm_gather_issue``
     - 2,416
     - 317.2
     - +1,463.8, +1,606.1
     - +28.8, +19.9
     - 0
     - 0
     - 13 min
   * - ``bcache_deliver``
     - 20,962
     - 3,023.4
     - +1,012.4, +1,361.7
     - +6.1, +8.8
     - 0
     - 0
     - 87 min
   * - ``cmd_queue``
     - 3,028
     - 340.7
     - +927.2, +1,340.2
     - +23.8, +20.7
     - 0
     - 0
     - 14 min
   * - ``cmd_apb``
     - 4,062
     - 434.8
     - +1,406.5, +1,563.8
     - +17.5, +16.9
     - 0
     - 0
     - 23 min
   * - ``spmm_gather_pack_emit``
     - 13,634
     - 1,872.7
     - +1,181.6, +1,462.5
     - +21.6, +16.2
     - 0
     - 0
     - 82 min
   * - ``fma_fp64``
     - 36,882
     - 4,475.8
     - +596.5, +1,471.3
     - +23.2, +19.4
     - 0
     - 0
     - 39 min

Four piece runs were stopped in detailed routing and not run again: the read engine port at 25%
utilization (by the kernel at 11.1 GB while two other layouts shared the machine, after a first
attempt at 43% had stopped in global routing with congestion), the A buffer of the A feed after 70
minutes at 9.2 GB and the flop RAM of the accumulator after 33 minutes at 6.9 GB (both to free the
machine), and the send stage of the SPMM output packer (by the kernel at 5.3 GB).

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
frontend gives every instance a module of its own (about 1,150 in ``irz_gate_top``). The parts below
took 3,419 s of CPU time together, and the longest (``irz_scale``) 1,099 s, so parts that run side by
side finish in a fraction of the time of one run of the whole top.

The flow first reads ``irz_gate_top`` once with ``SYNTH_BLACKBOXES = irz_block_array``.
``dv/gate/irz_gate_synth.tcl`` gives that black box a nominal cost, which the flow's hierarchy
selection needs for every instance. The script then renames the module of each part in the table
below and retypes its instance, and writes the design once. Each part is synthesized as a top of its
own from a copy in which every other part is a black box of nominal cost. ``GATE_SYNTH_JOBS`` parts
(3) run at once, and each is stopped after ``GATE_SYNTH_SECONDS`` (7,200). A black box instance keeps
the name of its part, so the netlists are joined by concatenation. A part that fails or runs out of
time fails the target.

.. list-table::
   :header-rows: 1

   * - Part
     - Instance under ``irz_spgemm_top``
     - Cells
     - CPU time (s)
     - Wall time (s)
   * - ``irz_scale``
     - ``u_spmv_path.u_scale``
     - 1,108,701
     - 1,099
     - 1,066
   * - ``irz_vec_unit``
     - ``u_vec_unit``
     - 614,619
     - 629
     - 608
   * - ``irz_rd_engine``
     - ``u_rd_engine``
     - 523,813
     - 314
     - 313
   * - ``irz_accum``
     - ``u_accum``
     - 921,128
     - 257
     - 252
   * - ``irz_convert``
     - ``u_convert``
     - 432,975
     - 248
     - 246
   * - ``irz_meta_fetch``
     - ``u_meta_fetch``
     - 337,120
     - 202
     - 199
   * - ``irz_cmd_proc``
     - ``u_cmd_proc``
     - 106,699
     - 113
     - 110
   * - ``irz_spmv_gather``
     - ``u_spmv_path.u_gather``
     - 267,522
     - 95
     - 94
   * - ``irz_bcache``
     - ``u_bcache``
     - 135,513
     - 65
     - 66
   * - ``irz_gemm_feed``
     - ``u_gemm_feed``
     - 116,425
     - 58
     - 59
   * - ``irz_spmm_gather``
     - ``u_spmm_gather``
     - 115,730
     - 56
     - 56
   * - ``irz_spmv_unit_3``
     - ``u_spmv_path.gen_unit[3].u_unit``
     - 89,324
     - 53
     - 54
   * - ``irz_spmv_unit_2``
     - ``u_spmv_path.gen_unit[2].u_unit``
     - 89,552
     - 51
     - 53
   * - ``irz_spmv_unit_1``
     - ``u_spmv_path.gen_unit[1].u_unit``
     - 89,398
     - 49
     - 50
   * - ``irz_spmv_unit_0``
     - ``u_spmv_path.gen_unit[0].u_unit``
     - 89,556
     - 47
     - 48
   * - ``irz_wr_engine``
     - ``u_wr_engine``
     - 68,611
     - 34
     - 35
   * - ``irz_out_asm``
     - ``u_out_asm``
     - 51,057
     - 21
     - 22
   * - ``irz_spmm_src``
     - ``u_spmm_src``
     - 29,038
     - 17
     - 18
   * - ``irz_gate_top``
     - the top, its reset synchronizer and glue
     - 3,911
     - 6
     - 7
   * - ``irz_spmv_path``
     - ``u_spmv_path`` around its parts
     - 9,370
     - 5
     - 7
   * - all parts
     -
     - 5,200,062
     - 3,419
     - 1,155 (whole script)

The cells count standard cells and macros, without the block array. The CPU time is that of the
Yosys run of the part, and the wall time runs from the copy of the part to the end of its
synthesis. The run used ``GATE_SYNTH_JOBS=3`` on six cores of its own, so each Yosys run had a
core. The largest Yosys run (``irz_scale``) peaked at 2.7 GB.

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
     - the cone of the control outputs in the netlist (``reset_gates.v``), the RAM macro models,
       and the block array as the word-level Verilog that Yosys writes from its RTL
     - every control output (ARVALID, RREADY, AWVALID, WVALID, BREADY, PREADY, PSLVERR, ``irq_o``)
       is known at the end of reset and in each of the 32 cycles after it
   * - top-level test (``make gate-test``)
     - Verilator
     - the gates of every part, the RAM macro models and the block array RTL
     - the test ``GATE_TEST`` of ``dv/tests/top_tests.txt`` (``spmv_hand_fp32_4x4`` by default)
       prints ``PASS`` with the testbench ``dv/gate/irz_gate_tb.sv``

Both simulators read the netlist as ``dv/gate/cells.py`` writes it (``gates.v``), Icarus the cone
of the control outputs as one file and Verilator one part at a time. Each standard
cell instance is replaced by the function of its outputs from the typical-corner RVT liberty files
of the kit, as continuous assignments on the netlist's own nets, and each flop by an always block on
a register named after the instance. Nets, connections and flops are those of the netlist, and a
flop with an unknown clear or preset goes to x. The kit's Verilog models are not used. Verilator
cannot read their user-defined primitives, and in Icarus some of their flops went to x at a clock
edge with a known D. A module per cell would also take Icarus 1.7 times the memory of ``gates.v``.
Over 400 cycles of random inputs to ``irz_spmm_src`` (22,560 cells), ``gates.v`` gave exactly the
outputs, x included, of the netlist simulated with the kit's combinational models and flop models
written from the liberty files.

The reset check does not simulate the whole netlist, which would need more memory in Icarus than
the machine has. ``dv/gate/cone.py`` first keeps the cone of the control outputs: every cell, RAM
macro and instance that can reach one of them through any number of cells and flops. The rest of
the netlist cannot change a control output in any cycle, so the check is the same as on the whole
netlist. The script follows single bits through the hierarchy of the netlist. A module with several
instances keeps the union of what its kept instances need, and a kept black box (a RAM macro or the
block array) needs all of its inputs. ``cells.py --primitives`` then writes ``reset_gates.v`` from
the cone, with every combinational cell as an instance of a user-defined primitive made from its
liberty function. A row of the primitive's table holds 0, 1 or ? for each input, and the table
lists every row whose output does not change for any value of its ? inputs, so an x input leaves
the output known where the function does not depend on that input. An assignment of the same
function can give x there, and takes Icarus about 1.6 times the memory (401 MB against 256 MB for
the cone of ``irz_rd_engine`` below, with the same outputs over 300 cycles of random inputs). Flops
stay always blocks as in ``gates.v``. On
``irz_rd_engine`` alone, the cone of its idle, request ready, response valid and error valid outputs
held 49,740 of its 521,488 cells, and over 300 cycles of random inputs after a reset, Icarus gave
the same values on those outputs for the cone as for the whole part.

In Icarus every net and flop starts at x and ``rst_ni`` is low from the first clock edge, with all
inputs at zero. Verilator is two-state, so the test runs there from random initial state, as
``make test`` does. Every part that holds no other part (all but ``irz_gate_top`` and
``irz_spmv_path``) is converted and compiled from its own netlist as a Verilator library
(``--lib-create``) in ``lib/<part>/``, and ``GATE_JOBS`` parts (1) are built at once. The library's
wrapper module takes the name of the part and evaluates the part on every change of its inputs, so
paths from inputs to outputs settle within the time step, and on every change of ``clk_i`` or
``rst_ni``. The test build then reads the gates of ``irz_gate_top`` and ``irz_spmv_path``, the
wrappers, the block array RTL and the testbench, and links the libraries, so that no step reads
more than one large part. Every simulator step runs under a virtual memory limit of
``GATE_MEMORY`` kB (16,777,216), and a step that exceeds it fails the check. The limit is set by
the Icarus compile of the reset check (11.5 GB) and by the conversion of ``irz_scale`` (8.1 GB).
The gate testbench uses the host and memory models of ``dv/tb/`` and, as the top-level testbench
does, checks that the AXI and APB control outputs stay low in reset and up to the fourth rising edge
after ``rst_ni`` rises. It leaves out the cover points and the probes of ``dv/tb/``,
which reach into the RTL hierarchy. With the RTL of ``irz_gate_top`` in place of the netlist, the
testbench passes Verilator ``--lint-only``.

Results
~~~~~~~

``make gate-test`` passes on the netlist of the table above. The test ``spmv_hand_fp32_4x4`` ran
4,000 cycles on the gates of every part and the RTL of the block array and printed ``PASS``, in
112 s of simulation at about 36 cycles a second. The build of the test and its run took 258 s once
the libraries were in place. The 18 part libraries were built two at a time (``GATE_JOBS=2``) in
2,640 s (9.0 GB on disk), and the whole target took 2,898 s. The largest library, ``irz_scale``,
took 1,012 s and 8.1 GB, the most that any step of ``make gate-test`` needed, and ``irz_accum`` took
622 s and 6.9 GB. On the netlist of an earlier run, three parts (``irz_spmm_src``, ``irz_out_asm``,
``irz_gemm_feed``) gave the same outputs cycle by cycle over 2,000 cycles of random inputs with
resets as a Verilator build of the same netlists without libraries.

``make gate-reset`` passes on the netlist of the table above. The cone of the control outputs holds
3,061,975 of the 5,200,062 cells, because data reaches the control outputs in this design: a zero
result changes the structure of a sparse output, and the contents of the accumulator's RAMs and of
the block array's operands reach the valid signals of their outputs. Started from x with every
input at zero, every control output was known at the end of reset and in each of the 32 cycles
after it, and after reset they read 0 for ARVALID, AWVALID, WVALID, PREADY, PSLVERR and ``irq_o``
and 1 for RREADY and BREADY. The target took 385 s, with a peak of 11.5 GB in Icarus.

Two earlier forms of the cone did not compile in Icarus. With assignments for the cells, ``iverilog`` ran out
of memory at 16 GB after 235 s. With primitives but one always block per flop, it held 9.8 GB and
was still in its ``nodangle`` pass after more than 13 minutes of CPU time, removing the duplicate
event of each flop's always block from the clock's net one at a time. ``cells.py --primitives``
therefore puts all flops of a module with the same events into one always block. Over 300 cycles of
random inputs on the cone of ``irz_rd_engine``, that form gave the same outputs as the assignments
with one always block per flop.

The figures below were measured on single parts of an earlier run, before the cone and the part
libraries were used:

.. list-table::
   :header-rows: 1

   * - Step
     - ``irz_spmm_src`` (22,560 cells)
     - ``irz_gemm_feed`` (110,567 cells)
     - Whole netlist, scaled
   * - Icarus compile (``iverilog``)
     - 145 MB, 12 s
     - 653 MB, 3 min 9 s
     - about 30 GB
   * - Icarus load (``vvp``)
     -
     - 235 MB, 13 s
     - about 11 GB
   * - Verilator conversion
     -
     - 820 MB, 131 s of CPU time
     - about 38 GB, or about 8.4 GB for ``irz_scale`` alone
   * - Verilator hierarchical build with C++ at ``-O0``
     - 313 MB, 3 min 53 s
     -
     -

With the whole netlist, ``make gate-reset`` failed when ``iverilog`` ran out of memory at a 7 GB
limit, and a hierarchical Verilator build of the test failed the same way after 78 s, because its
first pass reads and links the whole netlist before it hands each part to a build of its own. With
empty modules in place of the parts, ``make gate-test`` built and ran the testbench on the gates of
``irz_gate_top`` and failed the test, as it must.

Continuous integration
----------------------

``.ci/run`` installs missing apt packages (make, g++, coreutils, ccache, python3, python3-venv),
creates a virtual environment in ``build/venv`` with NumPy, SciPy, softfloatpy and ml-dtypes, and
puts it first on the path. It sets ``TMPDIR=/tmp``, and a temporary ``HOME`` when the given one is
empty or not writable. ``elab`` starts first in the background, because it runs on one core for
most of its time. ``lint``, ``test``, ``coverage``, ``mutants`` and ``formal`` then run one after the
other, so every target reports even after a failure, and the run ends with the sum of their summary
lines. A target that ends without a summary line counts as one failure. ``make regress`` and
``make perf`` are not part of CI.
