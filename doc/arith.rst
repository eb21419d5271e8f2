Arithmetic
==========

The arithmetic of the engine is built from two fused multiply-add lanes, irz_fma_fp32 and irz_fma_fp64,
and an INT8 multiply-accumulate lane. A lane computes s = fma(a, b, c) with one rounding to nearest
even, keeps subnormal inputs and results, and returns the canonical quiet NaN (0x7FC00000,
0x7FF8000000000000) for every NaN result. Results and flags match Berkeley SoftFloat f32_mulAdd and
f64_mulAdd with round-near-even once NaN results are canonicalized.

The product is formed from a and b alone. The addend c enters at the adder, MulStages cycles after a and
b, so a chain of lanes carries its running sum through the adders only.

FMA lanes
---------

Depths are taken from irz_pkg.

.. list-table::
   :header-rows: 1

   * - Lane
     - MulStages
     - AddStages
     - a, b to result
     - c to result
   * - irz_fma_fp32
     - 2 (Fp32MulStages)
     - 3 (Fp32AddStages)
     - 5
     - 3
   * - irz_fma_fp64
     - 3 (Fp64MulStages)
     - 4 (Fp64AddStages)
     - 7
     - 4
   * - irz_mac_int8
     - 2
     - 3
     - 5
     - 3

Both FP lanes have the same ports, with W = 32 for irz_fma_fp32 and W = 64 for irz_fma_fp64. An
operation is presented in cycle t with in_valid_i high. Its addend is presented in cycle
t + MulStages, and its result appears in cycle t + MulStages + AddStages with out_valid_o high. The
lanes are fully pipelined, take one operation per cycle and have no backpressure.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Cycle
     - Description
   * - clk_i
     - in
     - 1
     -
     - clock
   * - rst_ni
     - in
     - 1
     -
     - asynchronous active-low reset of the valid pipeline
   * - in_valid_i
     - in
     - 1
     - t
     - operation valid
   * - a_i, b_i
     - in
     - W
     - t
     - multiplicands
   * - skip_i
     - in
     - 1
     - t
     - pass c through unchanged and raise no flag
   * - c_i
     - in
     - W
     - t + MulStages
     - addend
   * - out_valid_o
     - out
     - 1
     - t + MulStages + AddStages
     - result valid
   * - result_o
     - out
     - W
     - t + MulStages + AddStages
     - rounded fma(a, b, c), or c unchanged when skipped
   * - invalid_o
     - out
     - 1
     - t + MulStages + AddStages
     - invalid operation
   * - overflow_o
     - out
     - 1
     - t + MulStages + AddStages
     - the rounded result overflowed from finite operands

Only in_valid_i and the valid pipeline are reset. Data registers load when their stage is valid and
are not reset. Flags are per operation and are low when out_valid_o is low. A user that keeps sticky
flags ORs them while out_valid_o is high.

Invalid is raised by a signaling NaN in a, b or c, by infinity times zero (also when c is a NaN), and by
the sum of an infinite product and an infinite addend of opposite sign when none of a, b, c is a NaN.
Overflow is raised when the result rounds to infinity from finite operands. A skipped operation
returns c bit for bit, including a signaling NaN, and raises nothing.

An exact zero sum is +0, except that the sum of two zeros of the same sign keeps that sign.
fma(a, b, -0) therefore returns a b rounded once, including -0, which is how the scaling stage computes
y = alpha s. For y = fma(alpha, s, beta y_old) the scaling stage first computes beta y_old with
fma(beta, y_old, -0) and presents the rounded product as c of a second operation.

BF16 inputs are widened exactly to binary32 (the 16 bits become the high half of a binary32 word) and
run on the FP32 lanes. INT8 runs on irz_mac_int8, which computes c + a b in 32-bit two's-complement
wrap arithmetic with the latency of the FP32 lane and never raises a flag.

Block unit
----------

irz_block_unit computes one 4x4x4 block product per cycle in FP32, BF16 and INT8, and one every four
cycles in FP64. It holds a cascade of 16 output lanes by 4 k-stages of irz_fma_fp32 and irz_mac_int8,
and 4 output lanes by 4 k-stages of irz_fma_fp64. Element C(i, j) is one chain over kk = 0 to 3 in
ascending order, and each step is one lane operation. The k-stage kk receives its operands
kk x AddStages cycles after the product, when the running sum reaches its adder, so all four products
of a block are formed in parallel and only the adders lie on the sum path.

The operands of k-stage kk pass through kk instances of irz_block_stage_delay, each one step of
AddStages cycles that carries the 32-bit and the FP64 operands of its stage together. The six steps of
a unit are therefore the same module with the same ports, which lets the layout place them as one
block (Build and check flow, Plan).

A and B are raw memory blocks of 16 elements, row-major, with element 0 in the low bits (FP64 uses 1024
bits, FP32 512, BF16 256 and INT8 128). BF16 elements are placed in the high half of a binary32 word.
The sum block holds 16 accumulate-type elements from the low bits (FP64 16 x 64 bits, the others
16 x 32 bits). In SpMV form only column 0 of the cascade is used. x occupies the low four elements of
b, the sum holds the four row sums from the low bits, and the result returns the four rows in the same
place.

FP64 block products run one C row per cycle. Row r is issued r cycles after the product is accepted,
with B held stationary, and the block leaves with its last row. FP64 SpMV uses the four FP64 lanes as
four rows and accepts one block per cycle.

.. list-table::
   :header-rows: 1

   * - Mode
     - Accepts
     - Sum in after accept
     - Result after accept
   * - FP32, BF16, INT8 block
     - every cycle
     - 2
     - 14
   * - FP32, BF16, INT8 SpMV
     - every cycle
     - 2
     - 14
   * - FP64 block
     - every 4th cycle
     - 3
     - 22
   * - FP64 SpMV
     - every cycle
     - 3
     - 19

The sum in is SumDelay cycles after the accept (Fp32MulStages or Fp64MulStages). The sum path of the
cascade is 4 x AddStages cycles (12 for FP32, 16 for FP64).

kmask bit kk clears k-stage kk for the whole product, which then passes the chain through unchanged.
rmask bit i and cmask bit j mark row i and column j as in range. An out-of-range lane is skipped too,
so its element returns the sum in unchanged and raises no flag. Padding elements of any input
therefore never reach an in-range output element or a flag.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - dtype_i
     - in
     - irz_dtype_e
     - element type, stable while the unit is not idle
   * - prod_valid_i, prod_ready_o
     - in, out
     - 1
     - product handshake, ready is low for the three cycles after an FP64 block product
   * - prod_i
     - in
     - irz_blk_prod_t
     - a, b, kmask, rmask, cmask, spmv and tag
   * - sum_i
     - in
     - AccBlockW
     - chain sums, SumDelay cycles after the handshake
   * - res_valid_o, res_o
     - out
     - irz_blk_sum_t
     - result block and tag, no backpressure
   * - flag_invalid_o, flag_overflow_o
     - out
     - 1
     - OR of the lane flags of the previous cycle
   * - idle_o
     - out
     - 1
     - no product in flight and no flag pending

Block array
-----------

irz_block_array contains four block units, the double-buffered group operand registers and one issue
stage per unit. The A blocks of the group registers are held in 16 column slices
(irz_block_group_slice), each with 64 bits of every slot and a read multiplexer for each unit, while
the row masks and row tags stay in the array. The opcode and type are latched from the boundary register at the registered start,
and an SPMV command selects the SpMV ports. Every other command that multiplies blocks uses the group
operand ports and the accumulator ports. The sticky flags are cleared at the registered start and
collect the flags of in-range lanes of every unit. idle_o is high when no unit holds a product, no
issue stage holds a job and no group buffer is full.

In SpMV form, row i of a block computes
s_i = fma(a[i][3], x[3], fma(a[i][2], x[2], fma(a[i][1], x[1], fma(a[i][0], x[0], sum_i)))),
with masked k skipped. spmv_ready_o is high in every cycle of an SPMV command, apart from kill, so the
SpMV path can issue one product per unit per cycle in every type.

For block products the A window buffer loads a k-group's A blocks into the group buffer that is not in
use, one slot per cycle, and commits it with last. The dispatcher sends each B block (k, j) to unit
j mod 4 as a job with the member slots that need it. The issue stage holds B stationary and issues one
product per member in ascending slot order, with the tag {row of the slot, col of the job}. Each issue
stage also holds the next job in a register of its own, so bjob_ready_o is a flop (low only while that
register is full) and never follows the accumulator's ready. The next job moves up in the cycle the
current one finishes, so a unit still takes one job per cycle when every job has one member. A job with
group_done set ends the group for its unit. A group buffer is released when all four units have ended
its group, and a unit that has ended a group issues nothing more from that buffer until it is loaded
again. A product is issued when the accumulator accepts its tag on acc_req, so the hazard tracker can
hold a product back. The accumulator presents the chain sum SumDelay cycles after the handshake and
receives the result with its tag.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - cmd_start_i, cmd_i, kill_i, idle_o
     -
     -
     - common unit control
   * - spmv_valid_i, spmv_ready_o
     - in, out
     - NumUnits
     - SpMV product handshake per unit
   * - spmv_prod_i
     - in
     - irz_spmv_prod_t [NumUnits]
     - A block, x, kmask, rmask, ctx
   * - spmv_sum_i
     - in
     - RawVecW [NumUnits]
     - four row sums from the low bits, SumDelay cycles after the handshake
   * - spmv_res_valid_o, spmv_res_o
     - out
     - irz_spmv_sum_t [NumUnits]
     - four row results and ctx, no backpressure
   * - grp_valid_i, grp_ready_o, grp_i
     - in, out, in
     - irz_grp_load_t
     - group buffer slot load, ready is low while the target buffer is full
   * - bjob_valid_i, bjob_ready_o, bjob_i
     - in, out, in
     - irz_bjob_t [NumUnits]
     - stationary B job per unit
   * - acc_req_valid_o, acc_req_ready_i, acc_req_tag_o
     - out, in, out
     - irz_blk_tag_t [NumUnits]
     - product issue, the handshake starts the product
   * - acc_sum_i
     - in
     - AccBlockW [NumUnits]
     - C block sums, SumDelay cycles after the acc_req handshake
   * - acc_res_valid_o, acc_res_o
     - out
     - irz_blk_sum_t [NumUnits]
     - result block and tag, no backpressure
   * - flag_invalid_o, flag_overflow_o
     - out
     - 1
     - sticky over the command
   * - unit_busy_o
     - out
     - NumUnits
     - unit took a product or sat in an FP64 product, one cycle late

The array takes rst_ni through its own reset stage (irz_rst_stage, UnitResetStages flops) and leaves
reset with every other unit. cmd_start_i, cmd_i and kill_i pass through a boundary register
(irz_cmd_reg), so the array acts on a start or a kill one cycle after the command processor raises it,
as every other unit does, and no output depends on these inputs in the same cycle. unit_busy_o is
registered, so the PERF_BUSY count lags the units by one cycle. The only path from an input to an
output in the same cycle is grp_i to grp_ready_o, which selects the buffer of the same load.

SumDelay is Fp32MulStages (2) for FP32, BF16 and INT8 and Fp64MulStages (3) for FP64. The result
leaves the array with the latency of the block unit table above.

One cycle after kill_i the issue stages drop their jobs (the next job included), the group buffers are
emptied and no new product is accepted. Products already in the units finish and their results are
presented, so the unit that receives them must drain them.

Lane datapath
-------------

The product of the significands is formed from partial products of 12-bit (FP32) or 14-bit (FP64)
chunks in the first multiply stage and summed in the following ones. The addend enters a window of
3 x 24 + 5 bits (FP32) or 3 x 53 + 5 bits (FP64) with three bits below the product. The lowest bit
collects every bit shifted below it, so a single sticky bit stands for the bits that were dropped. The
window exponent is the larger of the product exponent, the addend exponent less 27 (FP32) or 56 (FP64),
and 1. A product below exponent 1 is shifted right in the align stage, so normalization only shifts
left. A product far below the addend is reduced to its sticky bit.

The add stage computes both the product less the addend and the addend less the product and keeps the
positive one. A single set bit at the position of the smallest normal exponent is ORed into the sum
before the leading-zero count, so the normalization shift stops at the subnormal range without a
compare. Rounding increments the packed exponent and fraction, so a carry out of the fraction moves to
the next binade or to infinity.

.. list-table::
   :header-rows: 1

   * - Stage
     - irz_fma_fp32
     - irz_fma_fp64
   * - multiply
     - 12 x 12 partial products, sum
     - 14 x 14 partial products, row sums, sum
   * - add 1
     - align addend and product
     - align addend and product
   * - add 2
     - add, leading zeros
     - add
   * - add 3
     - normalize, round
     - leading zeros, normalize
   * - add 4
     -
     - round

Verification
------------

The unit testbench (top arith_tb in dv/unit/arith, tests in tests.txt) checks the lanes, one block unit
and the block array against vectors whose expected values come from Berkeley SoftFloat through
softfloatpy, with BF16 widening from ml-dtypes. The vectors are generated at fixed seeds by
dv/unit/arith/gen_vectors.py into dv/tests/cases/arith. Running the script with --scale N and --out
writes N times more lane vectors to another directory, which the testbench reads with +cases=.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - fma_fp32_*, fma_fp64_*
     - lane results and flags, exact latency, back-to-back and with random gaps
   * - unit_block_*, unit_spmv_*
     - interleaved chains of block products in every type, each chain fed back from the unit's own
       results, every kmask, rmask and cmask value with signaling NaNs in the padding elements
   * - unit_flags_*
     - one product in flight, so the flags of every product are compared
   * - array_spmv_*
     - SpMV through the array ports on four units, sticky flags
   * - array_spgemm_*
     - group loads, stationary B jobs, accumulator handshake with a hazard stall and random
       backpressure, final C blocks and sticky flags
   * - array_kill_*, array_reset_*
     - a kill or a reset at a random cycle of the stream, then the same vectors again. Outputs stay
       low through reset and the reset stage, and the next command starts in the first cycle after
       it

The array tests instantiate irz_block_array with two units, because every lane is a separate piece
of the Verilator model and four units more than double its build time. Jobs of model units 2 and 3
go to units 0 and 1, and only the last of them ends the group.

Lane vectors cover special values against each other, random and raw bit patterns, similar
exponents, cancellation to a residual and to zero of either sign, zero signs, subnormal inputs and
results, results near the smallest normal number, overflow, far exponents in both directions, a power
of two less a tiny product, and skipped operations with signaling NaN addends.

Timing
------

Each lane is synthesized alone and turned into a Liberty timing model. The block unit is then
synthesized with its lanes as black boxes timed through those models, so the operand selection, the
cascade wiring between the lanes and the result paths are timed
(``make synth TOP=irz_block_array``). The method is described in the build and check flow document
(Synthesis, Block array), and the cells, area and worst setup slack of each lane and of the block
unit, with the block unit's worst paths, in the same document (Synthesis, Results).
