Build and check flow
====================

Every check of the block is started from the Makefile at the repository root and writes only
under ``build/``. The tools are Verilator 5, slang, Yosys with its built-in slang frontend,
Python 3 with the standard library, GNU coreutils ``shuf``, rumur and the OpenROAD flow scripts
with the ASAP7 PDK (``$FLOW_HOME``). Continuous integration runs ``make lint elab test mutants``
through ``.ci/run``.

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
   * - ``mutants``
     - each mutant of the table is applied to a copy and must be caught by its test
     - ``build/mutants/<id>/``
   * - ``model``
     - Murphi models under ``dv/model_check/``, run outside CI
     - ``build/model/``
   * - ``synth TOP=<module>``
     - synthesis of one module through the reference flow, with its worst setup slack
     - ``build/synth-<module>/``

Every target except ``synth`` prints one line per build, test or row and ends with the line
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

Yosys reads each build with ``read_slang -D SYNTHESIS --ignore-assertions --unroll-limit=65536``
(the reset loops of the gather directory exceed the default unroll tally), so assertions and
simulation-only code are left out, and then runs ``hierarchy -check``, ``proc``, ``flatten`` and
``opt_clean``. The build fails on any of the following:

* a latch cell (``$dlatch``, ``$adlatch``, ``$dlatchsr``, ``$sr``) left by ``proc``,
* a warning of ``check -assert``, which covers combinational loops, multiple drivers and undriven
  cell inputs,
* an ``x`` constant on a module-level connection in the elaborated netlist, which is how the slang
  frontend drives bits that nothing in the RTL drives.

Note that an explicit ``'x`` assignment in the RTL is reported as an undriven bit. When
``rtl/irz_spgemm.f`` exists, only the whole design is elaborated.

Tests
-----

``dv/run_tests.py`` builds every testbench once and then runs its tests in parallel. The number of
parallel tests is ``TEST_JOBS``, else make's ``-j``, else 2.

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
``verilator --binary --timing --assert -Wall -Wno-fatal --x-initial unique --x-assign unique -j 2
-CFLAGS -O1`` with the waivers of ``rtl/lint/verilator.vlt`` and of ``dv/lint/tb.vlt``, which only
covers files under ``dv/``. Warnings are printed but do not stop a test build, because ``make lint``
is the check that enforces them on the RTL. The top-level build adds ``--hierarchical``, so the block
unit is verilated once for its four instances.

A test line is a name followed by plusargs. The simulation runs in the repository root with
``+verilator+rand+reset+2`` and ``+verilator+seed+N``, where N is taken from the test's
``+seed=N`` (1 when absent). A test passes when the simulation exits with status 0 and the last
non-empty line of its output contains ``PASS``. Verilator's own closing lines, which begin with
``- ``, are not counted. A test fails on any other exit, on a build error or a crash, and after
``TEST_TIMEOUT`` seconds (2400 by default). Logs are kept in ``logs/`` under the build folder.

Tests named in ``dv/tests/known_failing.txt`` (one line each, the name then the reason) are still
run. When they fail they are listed as ``KNOWN-FAIL`` with their reason, counted apart from the
summary line, and do not fail the target.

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
     - empty, or the reason a surviving mutant is accepted

``dv/mutants/draw.py --unit <unit> --count N`` draws new rows for a unit whose tests all passed in
its last ``make test-unit`` run. The candidate lines are drawn with ``shuf`` and the fixed random
source ``dv/mutants/random-source.bin``, so a draw is reproducible. The operator list and the rule
that separates control from data lines are given in the script's usage text. Rows are only added.

``make mutants`` runs the rows of the units listed in ``dv/mutants/units.txt``. Each row is applied
to a copy of the repository in ``build/mutants/<id>/`` and its test is built and run there. The row
passes when the test fails, or when the mutant survives and the row has a waiver. A survivor without
a waiver, a build error, a crash, a time-out and a line that no longer holds the old text all fail
the row.

Model checking
--------------

Each ``dv/model_check/<name>.m`` is translated by rumur (with ``MODEL_THREADS`` threads, 2 by
default), compiled with ``gcc -O2 -mcx16`` and run with a limit of five minutes. rumur is installed
with apt when it is missing.

Synthesis
---------

``make synth TOP=<module>`` runs the synthesis step of the OpenROAD flow for one module of a shipped
build, with ``syn/config.mk`` and the constraints of ``syn/constraint.sdc``. ``PARAMS="Name value"``
overrides top-level parameters. The flow reads the RTL with slang and ``SYNTH_ARGS = -noabc``, and
defines ``IRZ_MACROS``, so the RAM wrappers map to macros.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - clock ``clk_i``
     - 2,780 ps (360 MHz)
   * - input and output delay, maximum
     - 560 ps on every port except the clock
   * - input and output delay, minimum
     - 20 ps on every port except the clock
   * - corners
     - WC (slow, setup) and BC (fast)

After synthesis, ``syn/report_slack.tcl`` loads the netlist with the WC libraries only and reports
the worst setup slack and total negative slack. Paths from ``rst_ni`` are left out of this report
only, because the reset net is not buffered before placement.

RAM macros
~~~~~~~~~~

With ``IRZ_MACROS`` defined, ``irz_ram_sp`` and ``irz_ram_1r1w`` build each RAM from the first
macro in the tables below whose width and depth divide the RAM's own. Words are spread over macros
side by side, and address bits above the macro's depth select a bank. A shape that no macro tiles is
built from flops, and the wrapper reports it with ``$info`` in simulation and lint. Synthesis
refuses flop memories over 4,096 bits, so such a shape fails ``make synth``.

.. list-table:: irz_ram_sp
   :header-rows: 1

   * - Macro
     - Words
     - Bits
   * - ``fakeram7_256x256``
     - 256
     - 256
   * - ``fakeram7_64x256``
     - 64
     - 256
   * - ``fakeram7_128x64``
     - 128
     - 64
   * - ``fakeram7_256x32``
     - 256
     - 32

.. list-table:: irz_ram_1r1w
   :header-rows: 1

   * - Macro
     - Words
     - Bits
   * - ``fakeregfile_128x64``
     - 128
     - 64
   * - ``fakeregfile_64x64``
     - 64
     - 64
   * - ``fakeregfile_32x46``
     - 32
     - 46

Continuous integration
----------------------

``.ci/run`` installs missing apt packages (make, g++, coreutils, python3, python3-venv), creates a
virtual environment in ``build/venv`` with NumPy, SciPy, softfloatpy and ml-dtypes, and puts it first
on the path. It sets ``TMPDIR=/tmp``, and a temporary ``HOME`` when the given one is empty or not
writable. It then runs ``lint``, ``elab``, ``test`` and ``mutants`` one after the other, so every
target reports even after a failure, and ends with the sum of their summary lines. A target that
ends without a summary line counts as one failure.
