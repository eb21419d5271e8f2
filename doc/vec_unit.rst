Vector unit
===========

The vector unit (``irz_vec_unit``) runs DOT and AXPY. It reads x through the read client RdVecX and y
through RdVecY, computes with the shared FP lanes and writes through the write client WrVec. AXPY
streams one 64-byte beat of y per cycle through 16 FP32 lanes, 8 FP64 lanes or 16 INT8 lanes. DOT runs
one chain on lane 0 and presents the running sum as the late addend of the next step, so an element
costs one pass through the adder (``Fp32AddStages`` or ``Fp64AddStages`` cycles). INT8 DOT uses a
separate integer accumulator and takes one element per cycle.

The unit is built from five modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``irz_vec_unit``
     - command setup, AXPY beat join, output queue, write bursts, DOT result write, flags and idle
   * - ``irz_vec_fetch``
     - one read stream (two instances), bursts cut at 256-byte granules
   * - ``irz_vec_dot``
     - DOT element feed, issue spacing and the INT8 chain
   * - ``irz_vec_lanes``
     - 16 ``irz_fma_fp32`` lanes, 8 ``irz_fma_fp64`` lanes, 16 INT8 lanes, the y delay line and the
       DOT running sum
   * - ``irz_vec_int8_lane``
     - one INT8 AXPY lane (16 instances)

The file list is ``rtl/vec/irz_vec_unit.f``. It includes the FP lanes from ``rtl/arith``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - clock and asynchronous active-low reset
   * - ``cmd_start_i``, ``cmd_i``
     - in
     - command start pulse and the dispatched command. Only opcodes 6 (DOT) and 7 (AXPY) start the unit.
   * - ``kill_i``
     - in
     - level, held by the command processor until ``idle_o`` is high
   * - ``idle_o``
     - out
     - low from the second cycle after a DOT or AXPY start until the last write beat is accepted
   * - ``flag_invalid_o``, ``flag_overflow_o``
     - out
     - sticky flags of the command, cleared at every start
   * - ``rd_req_valid_o[1:0]``, ``rd_req_ready_i``, ``rd_req_o``
     - out, in, out
     - read requests, index 0 is RdVecX and index 1 is RdVecY
   * - ``rd_rsp_valid_i[1:0]``, ``rd_rsp_ready_o``, ``rd_rsp_i``
     - in, out, in
     - read beats of the two clients
   * - ``wr_valid_o``, ``wr_ready_i``, ``wr_o``
     - out, in, out
     - write beats of WrVec, region ``RegionOut0``
   * - ``result_o``
     - out
     - the 8 bytes written by DOT, 0 after any other start, held until the next start

The ``Cfg`` parameter is accepted for uniformity. No structure of the unit is sized by it.

``rst_ni`` passes through the unit's reset stage (``irz_rst_stage``, ``irz_pkg::UnitResetStages``
flops), and every flop of the unit is reset by its output, so the unit leaves reset two cycles after
``rst_ni`` rises, on the same edge as every other unit. The start, the command and kill enter through
``irz_cmd_reg`` and are used only from there, so the unit acts on each of them one cycle after the
command processor raises it. The command is held in that register from its start to the next one.
The only path from an input to an output inside one cycle is from the read beats to
``rd_rsp_ready_o``, both on the links with the read engine.

Command setup
-------------

At the start the unit registers the type, alpha and the output address and computes the beat counts
of both streams from m. The bases of x and y are 64-byte aligned, so a stream of b bytes covers
ceil(b/64) beats from its base.

.. list-table::
   :header-rows: 1

   * - Command
     - x stream (RdVecX)
     - y stream (RdVecY)
     - Writes
   * - DOT
     - desc_x, m e bytes
     - desc_dot_y, m e bytes
     - 8 bytes at desc_out
   * - AXPY
     - desc_x, m e bytes
     - desc_out, m o bytes
     - m o bytes at desc_out

Here e is the input element size and o the output element size. Beat counters are 29 bits wide, which
holds the 2^28 beats of a 2^31-element FP64 vector.

Read streams
------------

Each ``irz_vec_fetch`` walks its stream from the base and issues one request per cycle. A request
runs to the end of the current 256-byte granule or to the last beat, whichever comes first, so a base
that starts in the middle of a granule gets a short first burst and every later burst is 4 beats
until the tail. The two streams are independent, so x and y can start at different granule phases.

The unit does not count outstanding reads. It issues as far ahead as the read engine accepts, which
is the client's ID quota (48 IDs per port for each client), and holds data back with
``rd_rsp_ready_o`` low. This covers the 300-cycle memory and its jitter with no buffer in the unit.

AXPY
----

A y beat fires when the y beat and the matching x beat are both present, neither carries an error,
and the output queue has room for everything in flight. For FP32 and FP64 one x beat goes with each
y beat. For BF16 an x beat covers two y beats and for INT8 four, so the x beat is released after its
last part or after the last y beat. BF16 elements enter the FP32 lanes as the high half of a binary32
word.

.. list-table::
   :header-rows: 1

   * - Type
     - Lanes
     - Elements per y beat
     - Latency (cycles)
   * - FP64
     - ``irz_fma_fp64``
     - 8
     - 7
   * - FP32, BF16
     - ``irz_fma_fp32``
     - 16
     - 5
   * - INT8
     - integer lanes
     - 16
     - 5

Every lane computes fma(alpha, x, y) with alpha as a and x as b. The y beat is delayed by
``Fp32MulStages`` or ``Fp64MulStages`` cycles to meet the addend input. The INT8 lanes compute
y + alpha x in 32-bit wrap arithmetic. The x element is taken as unsigned, the product is formed from
two 16 x 8 partial products, and alpha shifted left by 8 is subtracted for a negative x.

On the last y beat only the lanes below the tail count are started (m mod 16, or m mod 8 for FP64),
so elements past m never raise a flag. Results enter a 64-beat ``irz_fifo_ram``. A counter of beats in
the lanes and the queue gates each fire, so the lanes never need backpressure.

Write bursts
------------

Write bursts follow the same granule cuts as the y reads. The write side walks its own address and
beat count. The first beat of a burst carries the address and ``len``, and ``last`` is set on beat
``len``. Every beat is fully strobed except the last beat of the vector, which is strobed up to byte
m o mod 64. A y beat is always read before its write leaves, because its result depends on it.

DOT
---

``irz_vec_dot`` holds one x beat and one y beat and shifts both right by one element per step, so the
current element always sits in the low bits. Steps are spaced by the adder depth of the type.

.. list-table::
   :header-rows: 1

   * - Type
     - Path
     - Cycles per element
   * - FP64
     - lane 0 of the FP64 lanes
     - 4 (``Fp64AddStages``)
   * - FP32, BF16
     - lane 0 of the FP32 lanes
     - 3 (``Fp32AddStages``)
   * - INT8
     - 8 x 8 product register and 32-bit accumulator
     - 1

A step presents x[i] and y[i] in cycle t and the running sum as the addend in cycle t + MulStages.
With the spacing above, the previous result leaves lane 0 in exactly that cycle and is passed straight
to the addend input. When the feed was late, the sum comes from a register that captures every lane 0
result. The register is cleared to +0 at the start, so the first step adds +0 as the chain requires.

After the last step the unit waits until no operation is in flight, takes the sum (binary64, or the
binary32 or int32 value with 32 zero bits above it) into ``result_o`` and writes it as one beat with
8 strobed bytes at the result address.

Flags
-----

``flag_invalid_o`` and ``flag_overflow_o`` are the OR of the flags of every lane operation since the
start. Lanes that are not started raise nothing, and the INT8 lanes have no flags.

Kill and reset
--------------

Kill takes effect one cycle after ``kill_i`` rises and ends one cycle after it falls. While it is in
effect both read streams stop, the output queue is flushed, ``wr_valid_o`` is low and every read beat
is accepted and dropped. Operations already in the lanes finish, and their results are discarded.
``idle_o`` rises when no lane operation is left, at most 9 cycles after ``kill_i`` rises in the
testbench. A write burst that was cut by the kill is dropped by the write engine.

A beat that carries ``rsp.err`` is never consumed. The unit waits on it until the kill that follows the
read engine's READ_ERROR, so no result computed from a failed read is written.

Reset clears the mode, the counters, the pipeline valid bits and the flags. Data registers are not
reset. Every valid and ready output is low until the reset stage releases.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Module
     - Property
   * - ``irz_vec_fetch``
     - a request is held stable until accepted, stays inside its granule, and a stream is never
       loaded while busy
   * - ``irz_vec_dot``
     - a beat is taken only into an empty or emptying register, a step has data, no beat is held
       after the last step
   * - ``irz_vec_lanes``
     - AXPY beats and DOT steps never meet, steps respect the adder spacing, lane 0 results appear
       exactly when the step pipeline predicts
   * - ``irz_vec_unit``
     - the output queue has room for every push, a write beat is held stable until accepted or
       killed, the in-flight count bounds the queue, starts arrive only when idle, the last beat of
       the vector closes its burst, results and read beats appear only in a running command

Verification
------------

The testbench in ``dv/unit/vec`` drives the unit with a read model per client (in-order return,
latency, jitter, response stalls, a 48-burst quota per port) and a write model with random ready.
The read model checks that every request is 64-byte aligned, stays inside its granule and continues
its stream exactly. The write model checks burst fields, the last flag, that every strobed byte lies
in the output region, and that every AXPY beat was read before it is written. After each case the
memory is compared byte for byte with the expected image, including guard beats around the output,
together with ``result_o`` and both flags.

Cases come from ``dv/unit/vec/gen_vectors.py``, which runs each one through the transaction-level
model and writes the initial and expected memory to ``dv/tests/cases/vec``. In the floating-point
types the bytes past the end of each vector hold a signaling NaN, so a result or flag that depends on
them is caught.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``vec_axpy_*``, ``vec_dot_*``
     - each type with m = 1, 15, 16, 17, a few thousand, and the lengths around the x beat (31, 33,
       63, 65) for BF16 and INT8, at random granule phases of x and y
   * - ``vec_special``
     - NaN, signaling NaN, infinities, subnormals and overflow in FP64, FP32 and BF16, with flags
   * - ``vec_mixed_stalls``, ``vec_mixed_slow_memory``
     - every type and command in turn, 50% stalls on every channel, or 300 to 400 cycles of latency
   * - ``vec_kill_axpy``, ``vec_kill_dot``, ``vec_reset_dot``, ``vec_reset_axpy``
     - a kill or a reset in mid-command, then the same case again from the first cycle after the
       kill or after the reset stage releases
   * - ``vec_read_error``
     - an error burst in mid-stream, which must not be consumed, followed by a kill
   * - ``vec_random_*``
     - 48 random cases (DOT on one array included), with stalls, kills and resets at random points
   * - ``vec_huge_*``
     - AXPY (FP64 with m = 2^31, INT8 with m = 2^31 - 1) and BF16 DOT with m = 2^31 over memory that
       reads as zero, killed after 3,000 cycles. The streams must still be running at the kill.
   * - ``vec_axpy_rate``, ``vec_dot_rate``
     - throughput with 300 to 400 cycles of latency and no stalls. AXPY must reach 0.99 y beats per
       cycle from the 256th write, DOT at most 3.05 (FP32, BF16) and 4.05 (FP64) cycles per element.

Measured results
----------------

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
   * - AXPY y beats per cycle from the 256th write beat, 512-beat vectors
     - 1.000 in FP64, FP32, BF16 and INT8
   * - AXPY y beats per cycle from the first write beat
     - 0.961 (FP64), 0.936 (FP32), 0.934 (BF16), 1.000 (INT8)
   * - AXPY start to idle, 512 y beats
     - 910 to 921 cycles
   * - DOT cycles per element between the first and the last read beat, 1,024 elements
     - 3.997 (FP64), 2.998 (FP32 and BF16), 1.000 (INT8)
   * - DOT start to idle, 1,024 elements
     - 4,497 (FP64), 3,467 (FP32), 3,477 (BF16), 1,359 (INT8) cycles
   * - idle after kill
     - 2 to 8 cycles

The rate from the first write includes the start of the stream, where early bursts meet the latency
jitter in turn. DOT and AXPY also run at the top level, whose figures the README gives with the
``make perf`` cases that measure them. The unit's synthesis results are given in the build and check
flow document (Synthesis, Results).
