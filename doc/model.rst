Reference model and top-level cases
===================================

The reference model is a transaction-level Python model of the engine, written from the interface
specification alone. It takes descriptors and a memory image and returns the memory image after the
command together with the completion record. Every arithmetic step goes through Berkeley SoftFloat
(softfloatpy) with round-to-nearest-even, so expected results are bit-exact. The model runs every
command of the specification in all four types. The set of opcodes present in the build is a
parameter (every opcode by default), and an opcode outside it completes as BAD_DESCRIPTOR.

The model needs Python 3.11 with NumPy, SciPy, softfloatpy and ml-dtypes and nothing else.

Files
-----

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/model/irz_numeric.py``
     - type sizes, FMA chains, the alpha and beta finish, canonical NaN, invalid and overflow flags
   * - ``dv/model/irz_memory.py``
     - sparse byte memory held as 64-byte beats
   * - ``dv/model/irz_model.py``
     - descriptor layout and check, metadata checks, the seven commands, queues and records
   * - ``dv/model/irz_matrix.py``
     - BCSR4 and CSR construction from ``scipy.sparse`` patterns, padding garbage
   * - ``dv/model/irz_case.py``
     - case builder: memory placement with guard bytes, host script, expected records and memory
   * - ``dv/model/gen_cases.py``
     - cases of this build (SPMV, queues and errors), the performance case and the test lists
   * - ``dv/model/gen_spgemm.py``
     - SPGEMM and SYMBOLIC cases, their memory-timing variants and the SPGEMM performance case
   * - ``dv/model/gen_commands.py``
     - CONVERT, DOT, AXPY and SPMM cases, their SciPy checks, the descriptor check and partial-beat
       output cases, and the CONVERT performance cases
   * - ``dv/model/gen_cover.py``
     - directed cases for cover points that the other cases leave unhit
   * - ``dv/model/irz_replay.py``
     - reads a case back, replays its script through the model and compares with ``expect.txt``
   * - ``dv/model/check_model.py``
     - self-check against hand-computed chains, SciPy and exact integers, and the case replay

Usage
-----

.. code-block:: sh

   .venv/bin/python dv/model/check_model.py build/model/cases
   .venv/bin/python dv/model/gen_cases.py --out build/cases
   .venv/bin/python dv/model/gen_cases.py --out build/cases --perf
   .venv/bin/python dv/model/gen_cases.py --out build/cases --lists dv/tests
   .venv/bin/python dv/model/irz_replay.py build/cases/spmv_fp32_37x45

``check_model.py`` prints one line per check and ends with ``PASS``. Cases of this build take about
5 seconds and the performance case about 20 seconds more. The SPMM performance case with ncols
128 takes about a minute and 220 MB on its own. ``--lists`` writes every case and
regenerates the lines of ``dv/tests/top_tests.txt`` and ``dv/tests/perf_tests.txt`` that it makes,
keeping the others. The three hand-computed
directed cases are also committed under ``dv/tests/cases``.

Model
-----

Arithmetic
~~~~~~~~~~

A chain starts at +0 and calls ``f32_mul_add`` or ``f64_mul_add`` once for every stored product in
ascending k, skipping padding columns. BF16 inputs are widened by ml-dtypes, which keeps every bit
pattern including signaling NaNs, and the chain, alpha and beta are binary32. INT8 chains add exact
products and wrap to 32 bits. SoftFloat's flags are cleared at the start of a command and read at
its end, and only INVALID and OVERFLOW are reported. NaN payloads inside a chain are left as
SoftFloat produces them, because they can never change a later flag or the NaN-ness of a result,
and every NaN that is written or reported becomes the canonical quiet NaN.

Commands write through a staging image. A command that ends with READ_ERROR, WRITE_ERROR, BAD_ROWPTR
or BAD_COLIDX leaves memory untouched in the model, and its output regions are excluded from the
memory check.

Metadata errors
~~~~~~~~~~~~~~~

The model collects every metadata error it can find and reports the first. Cases with malformed
metadata are built so that exactly one error exists, and the generator asserts this.

Errors injected on the bus are modelled by beat address. Each command records the beats that it
must read, as the interface specification lists them. A command that must read a listed beat ends
with READ_ERROR, and one that writes a listed beat ends with WRITE_ERROR. A listed beat that the
command may read but need not (another beat of a 256-byte granule that holds a byte of one of its
operand arrays) gives two permitted outcomes: the result without the error, and READ_ERROR at that
beat. The model returns the first as the command's outcome and the second beside it. Dense B of
SPMM has no may-read beats.

.. list-table::
   :header-rows: 1

   * - Command
     - Must-read beats in the model
   * - SPMV
     - A's row pointers, column indices and values, the x beats of the element columns that stored
       blocks touch (clipped to k), and y when beta is not zero
   * - SPMM
     - A whole, the B rows that stored blocks reference (columns below n), and C when beta is not zero
   * - SPGEMM
     - A's row pointers and column indices, the B row pointer pairs, indices and values of every B row
       that A references, and the A value blocks whose B row holds at least one block
   * - SYMBOLIC
     - as for SPGEMM without values
   * - CONVERT, DOT, AXPY
     - every operand array whole

The descriptor check also bounds the operand arrays of each command, with the sizes of the interface
specification, so an array that ends past 2^64 - 1 gives BAD_DESCRIPTOR like an output region does.

Queues
~~~~~~

``CommandQueues`` keeps per queue the enable bit, weight, halt, pending descriptors, sequence
counter and completion ring, and dispatches by the weighted round robin of the specification. The
n-th record of a queue since its ring was programmed goes to slot n mod size with phase 1 on even
passes and 0 on odd ones. A non-OK status halts the queue and an abort completes the pending
descriptors as ABORTED in ring order. Timing is not modelled, so the host is taken to consume
records as they arrive.

Readings of the specification
-----------------------------

The model takes these readings where the specification leaves room:

* B's row pointers are checked pair by pair for the rows that A references. Entry 0 is checked only
  when block row 0 of B is referenced and the last entry only when the last block row is.
* The descriptor check applies the count limits only to the fields that the command uses, so SPMV's
  beta never counts as a B nnzb. The leading dimensions of SPMM are checked against n only.
* Alignment is checked only for the arrays that the command uses. SYMBOLIC ignores its type field,
  so every value from 0 to 15 gives the same P, count and reads, and never fails a check.
* Flags and the error address low bits are free for READ_ERROR and WRITE_ERROR records because the
  burst that carries an error beat can start anywhere in its 256-byte granule.
* The DOT result field is not checked after an error status.
* OVERFLOW halts the queue like any other status that is not OK.
* In SPGEMM the chains of padding rows and columns are not computed, so they raise no flag, and
  flags include the chains of dropped blocks.

Cases
-----

A case is a directory with ``mem.txt``, ``script.txt`` and ``expect.txt``. Every array sits at its
own address with at least one free beat around it. The bytes after the end of an input array in its
last beat hold garbage, and padding elements of BCSR4 inputs hold NaN, signaling NaN, infinity or
ordinary values, so a design that lets them through fails. Every output region, completion ring
included, has a beat of random guard bytes on each side plus the rest of its own last beat. These
bytes are listed in ``mem.txt`` and checked unchanged in ``expect.txt``.

A record with two permitted outcomes is written to ``expect.txt`` as a ``record`` line for the
outcome without the error and a ``record_other`` line for READ_ERROR. The bytes of that command's
output regions are written as ``mem`` lines that carry the queue and index of the record, and the
testbench checks them only when the record matched its ``record`` line. A record with two outcomes
must be the last of its queue in the case, because READ_ERROR halts the queue. Records are checked
in full except where the outcome is free:

.. list-table::
   :header-rows: 1

   * - Record
     - Bits not checked
   * - READ_ERROR, WRITE_ERROR
     - flags, error address bits 7:6
   * - BAD_ROWPTR, BAD_COLIDX
     - flags
   * - issued before a reset
     - every field except sequence number, tag and opcode
   * - READ_ERROR or WRITE_ERROR that more than one error beat can cause
     - flags and the whole error address, because which error is reported is free

Cases of this build
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Cases
     - Purpose
   * - ``spmv_hand_fp32_4x4``, ``spmv_nan_inf_fp32_4x4``, ``spmv_cancel_fp32_4x4``
     - hand-computed chains (fused rounding, ties to even, inf times zero, signaling NaN, overflow,
       exact cancellation, -0 from alpha -1)
   * - ``spmv_<type>_37x45``, ``spmv_alpha_beta_<type>``
     - random matrices in every type with alpha and beta
   * - ``spmv_beta0pos_nan_<type>``, ``spmv_beta0neg_nan_<type>``
     - beta +0 and -0 over a y full of NaN, which must never be read
   * - ``spmv_dim_<type>_m<m>_k<k>``, ``spmv_clip_m5_<type>``
     - m and k of 1 to 13, every residue mod 4, and y clipped inside its beat
   * - ``spmv_empty_rows_fp32``, ``spmv_no_blocks_fp64``, ``spmv_one_block_<type>``,
       ``spmv_dense_<type>_<n>``
     - empty block rows, a matrix without blocks, one block and fully dense
   * - ``spmv_long_rows_<type>_<m>x<k>``, ``spmv_wrap_int8``
     - rows of up to 1,500 blocks and INT32 wrap
   * - ``spmv_cancel_<type>``, ``spmv_special_<kind>_<type>``
     - exact cancellation, and subnormal, infinite, NaN and near-overflow inputs
   * - ``spmv_high_index_<type>_k<k>``
     - k from 2^31 - 3 to 2^31 with blocks in the highest block columns and x at 2^46, of which only
       the touched beats are listed
   * - ``spmv_bad_rowptr_<kind>``, ``spmv_bad_colidx_<kind>``
     - one malformed entry each, with its address
   * - ``spmv_bad_descriptor``
     - each descriptor check alone, the six opcodes outside the build, ERR_STATUS and resume
   * - ``spmv_write_error_fp64``
     - SLVERR on a y write
   * - ``queue_weights_mixed``
     - four queues with weights 1, 2, 3 and 15 and mixed types, interrupt set and cleared
   * - ``queue_read_error_abort``
     - SLVERR in the middle of A's values on one queue while a disabled queue with three pending
       descriptors is aborted, then resume of the halted queue
   * - ``queue_abort_running``, ``queue_abort_pending``
     - abort of a running command with one pending behind it, and of five pending descriptors
   * - ``queue_ring_full_drop``
     - window writes to a full ring, the drop flag, and refused retries that must not commit mixed words
   * - ``queue_cpl_ring_full``
     - a completion ring of four that nobody reads, so dispatch stops after three records
   * - ``queue_reset_mid_traffic``
     - reset during a command, an APB read in the first cycle after reset, then new traffic
   * - ``spmv_perf_fp32_8192``
     - the SPMV read-efficiency target, written only with ``--perf``

The cases that rely on timing use margins. ``queue_abort_running`` writes the abort 100 cycles after
the second doorbell, while its first command has 8,192 value beats to read. ``queue_cpl_ring_full``
waits 20,000 cycles before it reads Q_CPL_WRITE, and it expects the host to consume records only
inside ``wait_records``.

Useful beats of the performance case
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The matrix is ``scipy.sparse.random(8192, 8192, density=0.005)`` with seed 8192, converted to
BCSR4. Its useful beats are the least read traffic of the command: the 64-byte beats covered by
A's row pointers, by its column indices and by its values, plus the distinct beats of x that hold
the element columns of at least one stored block. Each beat counts once. Beta is zero, so y is
not read. The case expects at least 80% of four beats per cycle between ``perf_begin`` and
``perf_end``.

Cases of the other commands
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The SPGEMM and SYMBOLIC cases of ``gen_spgemm.py``, the CONVERT, DOT, AXPY and SPMM cases of
``gen_commands.py`` and the cover-point cases of ``gen_cover.py`` run in ``make test``. They are
described in the verification document.
