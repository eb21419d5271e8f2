Formal proofs
=============

Each proof wraps one unit, or one stage of a unit, in a harness under ``dv/formal``. The harness
drives the unit from free inputs, restricts them with assumptions that restate the unit's input
rules, and checks its properties with immediate assertions under ``FORMAL``. The configuration is
reduced in the harness itself (an ``irz_cfg_t`` built from ``IrzTestCfg``), never in the product.
``read_slang`` reads the RTL with ``SYNTHESIS`` defined, so the RTL's own concurrent assertions are
not part of a proof. Every proved property also exists as a concurrent assertion at the end of the
RTL module and runs in that unit's Verilator testbench.

A proof by k-induction (``smtbmc bitwuzla`` with ``mode prove``) checks the properties for every
trace from reset up to the given depth and then shows that any run of that many cycles that keeps
all assertions leads to a cycle that keeps them too, so the result is unbounded. The assertions
include invariants that tie the unit's state to the harness's record of what entered it. They are
part of what is proved.

Accumulator and B cache
-----------------------

Run times are wall-clock times from one run of these proofs and the read and write engine proofs,
two at a time, as ``make formal`` runs them.

.. list-table::
   :header-rows: 1
   :widths: 16 24 36 12 12

   * - Proof
     - Unit and size
     - Properties
     - Engine
     - Result
   * - ``accum_unit_fp32``
     - ``irz_accum_unit`` (unit 0 of 2) at 32 blocks and 4 banks, so a half holds 16 slots, 8 of
       them the unit's own, FP32 timing (sum after 2 cycles, result after 14)
     - see below
     - k-induction, depth 6
     - unbounded, 20 s
   * - ``accum_unit_fp64``
     - as ``accum_unit_fp32`` with FP64 timing (sum after 3 cycles, result after 22, one product
       every fourth cycle)
     - see below
     - k-induction, depth 6
     - unbounded, 27 s
   * - ``accum_drain``
     - ``irz_accum`` with 2 units, 4 banks and 128 slots per half (the smallest half the drain
       accepts), FP32 SPGEMM
     - see below
     - k-induction, depth 4
     - unbounded, 31 s
   * - ``bcache_tags``
     - ``irz_bcache_tags`` with 8 lines in 4 sets of 2 ways, a lookahead of 4 keys, 12 lines of B
       and a 4-entry pin queue
     - see below
     - k-induction, depth 6
     - unbounded, 5 s

In the two unit proofs the harness is the block unit, the window control and the RAM. The block
unit is a delay line of the unit's own latency that returns the sum it was given plus one, with the
product's tag. The window control opens and closes each half freely, changes a half's panel width
only while it is closed, and clears the written flags of a half only when it is closed and every
result of that half has returned. Kill is free and held until the unit is empty. Products carry any
tag of the unit's own slots and are held while stalled. One slot is watched (any slot, chosen
freely and held). The harness keeps its RAM word and written flag and the last result returned for
it. Every other RAM word and flag reads as a free value.

* The sum presented for a product of the watched slot equals the last result of that slot (0 when
  none since its flags were cleared), and no other result of the slot is in flight at that time.
  Because each result is the sum plus one, every product is applied exactly once and in
  handshake order.
* The RAM is never read for the watched slot while one of its results is in flight.
* No product is taken into a closed half or during kill, and the unit is idle only when no product
  of either half is in flight.

In ``accum_drain`` the harness is the dispatcher and both block units, which return every product
after 14 cycles. Windows start on alternate halves from half 0 with 1 to 8 rows and a panel width
of 8 to 64 columns. A finish names a started window and carries any product count not below the
products already sent, and products of a finished window are offered only up to that count. Kill
is free and held until the accumulator is idle, and a command starts only while it is idle.

* The drain reads a half only when no product of that half is in flight, so it never reads a sum
  that is still owed.

In the B cache proof the harness drives the line checks (lines 0 to 11 of B with 2-bit keys, held
while stalled), the lookahead keys, the pin queue with delivery, and the fill channels. A fill
channel holds one fill and completes it at any later cycle. Delivery pops the head of the pin queue
and releases its pin at any cycle once the line is filled. The harness records the line of every
pin queue entry and the line each slot was last filled for.

* A line with a pin, or with a fill outstanding, is never chosen as the victim of a fill.
* The pin count of every slot equals the number of pin queue entries that name it, and a pin is
  released only by the delivery that pops its entry.
* A delivery pops an entry whose slot holds the line that entry was checked for, so a delivered
  block never comes from another B row.
* A fill completes only into a valid line that is not yet filled, and a valid line is unfilled
  exactly while its fill is outstanding.

The concurrent forms run in the unit testbenches. ``irz_accum_check`` checks the sum and RAM read
properties on every slot of every unit (``sum_not_owed_a``, ``sum_is_last_result_a``,
``read_not_owed_a``). ``irz_accum`` counts the products of each half still without a result and
checks that a drain never reads a half while that count is nonzero
(``drain_reads_settled_half_a``), the concurrent form of ``accum_drain``. ``irz_bcache_tags``
already checks that a victim has no pin, that an unpin finds a pin and a filled line, and that a
fill completes into an unfilled line. ``irz_bcache`` keeps a shadow of the pin queue with the line
of each check and of the line of each slot, and checks the pin counts, the line of every delivery
and that no fill is issued to a slot whose fill is outstanding (``p_pins_match_queue``,
``p_delivery_line``, ``p_victim_not_filling``). On copies of the RTL with the ``accum_drain``
fault and the second ``bcache_tags`` fault below, ``accum_random_fp32`` stops at
``drain_reads_settled_half_a`` and ``bc_random_fp32`` at ``p_pins_match_queue``.

Each proof was shown to fail on the faults below, each applied to a copy of the RTL outside the
tree. The failing property was found by BMC of the same harness (20 cycles for FP32 and the B cache,
28 for FP64, 26 for the drain).

.. list-table::
   :header-rows: 1
   :widths: 14 30 30 26

   * - Proof
     - Original line
     - Planted fault
     - Property that failed
   * - ``accum_unit_fp32``
     - ``stall_mask[d] = fp64_i ? (d < Live64) : (d < Live32);``
     - ``... : (d < Live32 - 1);``
     - RAM never read for a slot with a result in flight
   * - ``accum_unit_fp32``
     - ``sum_q <= res_q;`` (registered bypass)
     - ``sum_q <= ram_block;``
     - sum equals the last result of the slot
   * - ``accum_unit_fp64``
     - ``stall_mask[d] = fp64_i ? (d < Live64) : (d < Live32);``
     - ``fp64_i ? (d < Live64 - 1) : ...``
     - RAM never read for a slot with a result in flight
   * - ``accum_drain``
     - ``complete_q[h] <= open_q[h] & finish_q[h] & (returned_q[h] == products_q[h]);``
     - ``... & (returned_q[h] + 1'b1 >= products_q[h]);``
     - every product of a complete half has returned (the invariant behind the drain property)
   * - ``bcache_tags``
     - ``candidate[w] = b_way_valid_q[w] && !b_pinned[w];``
     - ``candidate[w] = b_way_valid_q[w];``
     - a pinned line is never a victim
   * - ``bcache_tags``
     - ``pin_dec[l] = unpin_valid_i && (unpin_slot_i == SlotW'(l));``
     - ``... && (unpin_slot_i[SlotW-1:1] == SlotW'(l) >> 1);``
     - pin count equals the pin queue entries of the slot
   * - ``bcache_tags``
     - ``filled_q[use_slot] <= 1'b0;`` (on a miss)
     - ``filled_q[use_slot] <= 1'b1;``
     - a valid line is unfilled exactly while its fill is outstanding

Not proved
~~~~~~~~~~

* ``accum_drain`` leaves out SPMM and FP64 timing, and its sums are all zero, so every block is
  dropped. ``drain_reads_settled_half_a`` checks the same property in every unit test.
* The B cache proof covers the directory alone. The fill channels' order queues, the data banks and
  the delivery walk over units are covered by the unit testbench, which checks every delivered
  block against memory.

Read and write engines
----------------------

The read and write engine proofs are bounded (``rd_engine`` at 13 cycles, ``wr_engine`` at 14 and
``wr_engine_region`` at 10, all with ``abc bmc3``). Their harnesses, sizes and properties are
described below (Queues, read engine and write engine).

The harnesses shrink the engines' queues so that they fill and wrap within those depths. Each read
client keeps a 2-beat output queue instead of 3. The write engine port stages 4 beats instead of 32
and queues 2 AWs instead of 8 and 2 W beats instead of 3, and it holds an open burst for 3 idle
cycles instead of 8. These sizes are parameters of the engines (``ClientOutDepth`` of
``irz_rd_engine``, ``BeatBufDepth``, ``AwQueueDepth``, ``WOutDepth`` and ``MergeHold`` of
``irz_wr_engine``), and their defaults are the sizes the product is built with. Four beats is the
smallest staging buffer that works, because a burst is committed only after all its beats are
staged. With a hold of 3 cycles a burst can still be joined by single-beat bursts that follow it
back to back, and the hold runs out well within the depth.

The harnesses instantiate ``irz_rd_engine_core`` and ``irz_wr_engine_core``, the modules below each
engine's boundary, so the reset stage would not take two cycles of each bound. The harness's reset
drives the core's reset and its enable input, as the staged reset does in the product, and the
harness's kill stands for the registered kill. The boundary itself (the reset stage, the kill and
command registers and the record register) is left to the unit testbenches and to the ``skid``
proof.

Two cover runs show which full and wrapped states the proofs reach. ``rd_engine_reach`` and
``wr_engine_reach`` read the same harnesses with ``REACH`` defined and must reach every cover within
the depth of the matching proof. Cycles are counted from the first cycle of reset (cycle 0), so a
proof of N cycles checks cycles 0 to N - 1. Run times are processor times.

.. list-table::
   :header-rows: 1
   :widths: 20 56 12 12

   * - Proof
     - State reached
     - First cycle
     - Run time
   * - ``rd_engine_reach``
     - both IDs of a port busy, both reorder slots of a port busy
     - 4
     - 9 s
   * - ``rd_engine_reach``
     - the output queue of a client full
     - 10
     -
   * - ``rd_engine_reach``
     - a third burst issued on a port, which reuses an ID and a reorder slot
     - 11
     -
   * - ``rd_engine_reach``
     - a third beat written to the output queue of a client, past the wrap of its write pointer
     - 11
     -
   * - ``wr_engine_reach``
     - an AXI burst closed over two client bursts
     - 4
     - 10 s
   * - ``wr_engine_reach``
     - the AW queue full
     - 5
     -
   * - ``wr_engine_reach``
     - an open burst closed by the end of its hold, and a record sent on W
     - 6
     -
   * - ``wr_engine_reach``
     - all 4 bursts of the port outstanding, the staging buffer full, a fifth beat written to its
       slot 0, the W queue full, and an AXI burst closed over three client bursts
     - 7
     -
   * - ``wr_engine_reach``
     - a third AW sent, past the wrap of the AW queue, and a third beat written to the W queue,
       past its wrap
     - 8
     -
   * - ``wr_engine_reach``
     - the B tag queue full (4 entries)
     - 9
     -
   * - ``wr_engine_reach``
     - a fifth W beat sent, read past the wrap of the staging buffer
     - 12
     -

``rd_engine`` and ``wr_engine`` reach every state of their tables. ``wr_engine_region`` reaches
every state up to cycle 9, so it leaves out only the W beat read past the wrap of the staging buffer.

``abc pdr`` closed neither harness at the reduced sizes (the write engine then still with a 3-beat
W queue, and before bursts were merged). In 10 minutes it proved 7 of the 16 write engine
properties (without the region check), and in 15 minutes 22 of the 47 read engine properties. k-induction with ``smtbmc yices`` at depth 14
did not finish the write engine's induction step in 10 minutes. Each BMC frame past the depths
above takes two to four times as long as the one before (in ``wr_engine`` the last frame takes
93 of its 129 seconds), so the proofs stay bounded at these depths.

At the proof's configuration (2 IDs per port, clients ``RdMetaRow`` and ``RdMetaIdx``), the quota of
each client rounds up to 1 ID per port, so the quotas sum to the ID count and every property holds
without the quota rounding case. The slot cap of each client also rounds up to 1 reorder slot per
port, so the order queue of a client (4 entries, the smallest ``irz_fifo_ram``) holds at most 2
bursts and never fills.

The proofs fail within their depth on these faults. Each is a deliberate test bug, applied to a copy
of the RTL outside the tree, and each was run at the sizes above. The read engine's failing cycles
were found with the harness at the engine's top module, where the readies rose one cycle later than
at the core, and were not measured again. The write engine faults were run on the present harness,
at the core.

.. list-table::
   :header-rows: 1
   :widths: 14 30 30 26

   * - Proof
     - Original line
     - Planted fault
     - Property that failed
   * - ``rd_engine``
     - ``if (!(id_cand_valid_q && (id_cand_q == IdW'(i)))) begin`` (next free ID)
     - ``if (1'b1) begin``
     - no ARID is reused while the memory owes beats on it (cycle 5)
   * - ``rd_engine``
     - ``discard_d = id_busy_d;`` (kill)
     - ``id_busy_d = '0;``
     - while idle, the memory owes nothing (cycle 5)
   * - ``rd_engine``
     - ``assign out_in.data = bank_rdata_i[rd_port_q][rd_beat_q];``
     - ``assign out_in.data = bank_rdata_i[rd_port_q][0];``
     - every beat is returned to the client that requested it (cycle 12)
   * - ``wr_engine``
     - ``assign commit = write_beat && s2_q.last;``
     - ``assign commit = write_beat;``
     - the AW stays inside its granule, and while idle every committed data beat is sent (cycle 5)
   * - ``wr_engine``
     - ``last_q[write_ptr_q[BufAddrW-1:0]] <= commit && close;`` (WLAST flag)
     - ``last_q[write_ptr_q[BufAddrW-1:0]] <= commit;``
     - WLAST on beat AWLEN only (cycle 7)
   * - ``wr_engine``
     - ``stage_o.abandon = abandon;`` (kill marker)
     - ``stage_o.abandon = 1'b0;``
     - WLAST on beat AWLEN only (cycle 8)
   * - ``wr_engine``
     - ``(aw_cnt_q < AwCntW'(AwQueueDepth));`` (burst room)
     - ``(aw_cnt_q <= AwCntW'(AwQueueDepth));``
     - AWVALID once MergeHold cycles have passed since the last commit (cycle 9)
   * - ``wr_engine``
     - ``localparam int unsigned BufPtrW = BufAddrW + 1;`` (staging pointers)
     - ``localparam int unsigned BufPtrW = BufAddrW;``
     - WLAST on beat AWLEN only, and a record is a burst of its own (cycle 12)
   * - ``wr_engine``
     - ``assign beat_room_o = used_beats < (BufPtrW + 2)'(BeatBufDepth);``
     - ``assign beat_room_o = used_beats <= (BufPtrW + 2)'(BeatBufDepth);``
     - WLAST on beat AWLEN only, and each W beat at its own line (cycle 12)
   * - ``wr_engine``
     - ``assign s2_writes = s2_valid_q && !s2_q.abandon;`` (staging bound)
     - ``assign s2_writes = 1'b0;``
     - WLAST on beat AWLEN only, and each W beat at its own line (cycle 12)
   * - ``wr_engine``
     - ``(s1_q.burst_addr[irz_pkg::AxiAddrW-1:GranuleLog2] ==`` (join in one granule)
     - ``(s1_q.burst_addr[irz_pkg::AxiAddrW-1:GranuleLog2] !=``
     - each W beat at its own line (cycle 8)
   * - ``wr_engine``
     - ``assign s1_continues = !s1_q.rec && (s1_q.region == chain_region) &&``
     - ``assign s1_continues = !s1_q.rec &&``
     - every beat of an AW is of one region (cycle 8)
   * - ``wr_engine``
     - as above, and ``- CntW'(merge)`` in ``data_cnt_q``
     - ``assign s1_continues = (s1_q.region == chain_region) &&``, and ``- CntW'(merge && !s2_q.rec)``
     - a record is a burst of its own (cycle 8)
   * - ``wr_engine``
     - ``assign hold_over = open_q && !commit && (hold_q == HoldW'(MergeHold - 1));``
     - ``... (hold_q == HoldW'(MergeHold));``
     - AWVALID once MergeHold cycles have passed since the last commit (cycle 7)
   * - ``wr_engine``
     - ``commit ? open_len_q + s2_q.len + 1'b1 : open_len_q`` (merged length)
     - ``commit ? open_len_q + s2_q.len : open_len_q``
     - AWVALID once MergeHold cycles have passed since the last commit (cycle 8)
   * - ``wr_engine``
     - ``(chain_rec || chain_end[BeatIdxW] || (s1_first && !s1_continues) || hold_over);``
     - ``(chain_rec || chain_end[BeatIdxW] || hold_over);``
     - while idle every committed data beat is sent (cycle 5)
   * - ``wr_engine``
     - ``release_ptr_q <= commit ? write_ptr_q + 1'b1 : commit_ptr_q;``
     - ``release_ptr_q <= write_ptr_q;``
     - WVALID within 4 cycles of a taken AW (cycle 9)
   * - ``wr_engine_region``
     - ``assign s1_high_addr = {s1_beat_line, last_strobe(s1_q.strb)};``
     - ``assign s1_high_addr = {s1_beat_line, first_strobe(s1_q.strb)};``
     - the watched byte lies at or below the limit of the burst's region (cycle 6)

The ``beat_room_o`` fault passes every write engine unit test at the product sizes, because no unit
test fills the 32-beat buffer. With a 3-beat W queue its first failure comes in cycle 15, past the
depth of the proof, which is why the harness holds 2 W beats.

Not proved
~~~~~~~~~~

* The read engine's return bound is asserted in ``rd_engine`` but cannot fail within 13 cycles,
  because a and b must both be issued, a must be returned and every beat of b must arrive before
  the count starts. It is checked in simulation only, by ``p_return_within_bound``.
* An output queue that takes one beat too many (``credit_q <= CreditW'(OutDepth)`` in
  ``fetch_valid_o``) leaves a watched burst unreturned while the engine is idle, first in cycle 14
  (BMC of depth 15), so the 13-cycle proof does not catch it. The unit testbench catches it at
  ``p_out_room`` in ``rd_random_backpressure``.

Command queues and records
--------------------------

The times in this section and the next are the elapsed times of each proof in one run of
``make formal``, two proofs at a time.

.. list-table::
   :header-rows: 1
   :widths: 16 24 36 12 12

   * - Proof
     - Unit and size
     - Properties
     - Engine
     - Result
   * - ``cmd_queue``
     - queues 0 and 1 (``irz_cmd_queue``), ``irz_cmd_seq`` with its arbiter and
       ``irz_cmd_record`` with its 8-entry queue of issued records; 8 descriptor slots per queue,
       completion rings of up to 4 slots
     - see below
     - k-induction with yices, depth 2
     - unbounded, 19 s

The harness stands in for the rest of the command processor. Register accesses reach one queue at
a time and at least 4 cycles apart, which is the spacing of the APB sequence. Offsets, write data,
RAM grants and RAM data are free. The descriptor check answers once for each start with a free bad
flag. Idle, error events, flags and cap overflow of the units are free. Record ready and record
errors are free, and a B response arrives only for a record that was issued. The other 14 queues
are disabled and empty. Software may write any completion ring size up to 4 and moves Q_CPL_READ
only over records whose B response has arrived, which is the reading rule of the completion ring.
Reset may be asserted in any cycle.

Two queues are enough to interleave records and B responses of different queues in the record
queue, and a ring of 4 holds 3 records. The proof covers every reachable state, which includes full
descriptor rings, full completion rings, a full record queue and every pointer wrapped. Enable,
weight, halt, resume and abort are reached through the free accesses, as are ring-full doorbells
and dropped window writes.

The checker (``irz_cmd_ring_sva``) counts what software committed and what came out for each
queue. Sequence numbers are compared on their low 5 bits in the proof, which is unambiguous because
no more than 9 descriptors of a queue are outstanding, and on all 32 bits in simulation.

* Every record of a queue carries the sequence number of the next descriptor committed to it, so
  records leave in commit order and none is skipped or repeated. No record leaves a queue without a
  committed descriptor, and at most 9 are outstanding.
* A read of Q_SEQ returns the number of commits, and the pending count in Q_STATUS equals the
  commits less the records issued and the descriptor the sequencer holds, so no committed
  descriptor is lost.
* A record follows its own queue's reservation and fetch, and the sequencer holds one descriptor
  at a time.
* Records go to consecutive slots at Q_CPL_BASE + 32 slot with the phase of the pass, and the
  records issued and not yet read never fill more than size - 1 slots.
* The completion ring registers are accepted only when the queue has no reservation and no record
  waiting for its B response, and every B response belongs to a record of that queue.

The assertions include lemmas that tie these counts to the queues' pointers, reservations and ring
registers, to the sequencer's state and to the entries of the record queue.

``irz_cmd_ring_bind.sv`` binds the checker into ``irz_cmd_proc`` for all 16 queues in the unit
testbench, where it runs as concurrent assertions (``record_in_order_a``, ``record_committed_a``,
``outstanding_bound_a``, ``seq_register_a``, ``pending_register_a``, ``record_of_held_a``,
``take_after_reserve_a``, ``reserve_alone_a``, ``record_slot_a``, ``ring_not_overrun_a``,
``reconfig_quiet_a``, ``ack_after_issue_a``). A testbench that moves Q_CPL_READ past unwritten
records turns ``ring_not_overrun_a`` off for that queue until the ring is programmed again.

Output assembler
----------------

.. list-table::
   :header-rows: 1
   :widths: 16 24 36 12 12

   * - Proof
     - Unit and size
     - Properties
     - Engine
     - Result
   * - ``out_asm``
     - ``irz_out_asm`` with its packers and value queue, at full widths (64-bit cap and
       addresses, 30-bit mb)
     - entries handed to the packers and the value queue, see below
     - k-induction, depth 6
     - unbounded, 19 s
   * - ``out_pack_rowptr``
     - ``irz_out_pack`` with 8-byte entries (8 lanes)
     - beats written from the entries taken, see below
     - k-induction, depth 2
     - unbounded, 41 s
   * - ``out_pack_colidx``
     - ``irz_out_pack`` with 4-byte entries (16 lanes)
     - as ``out_pack_rowptr``
     - k-induction, depth 2
     - unbounded, 28 s

The proofs split the assembler at its packers. In ``out_asm`` the command is held from its
start, a start comes only while the unit is idle, and the arrays are aligned. The C records are
blocks or row ends, are held while stalled, rise in column within a row and bring no row end past
mb. A command has fewer than 2^63 blocks. Kill and write ready are free, and reset may be asserted
in any cycle, as in every harness of this section.

* Row pointer entry r is written at C rowptr + 8 r with r at most mb. Entry 0 is 0, and no entry is
  below the one before it or above the block count.
* Column index entry k is written at C colidx + 4 k with k below cap, and within a row each index
  is above the one before it. SYMBOLIC writes none.
* A value block goes with every column index entry, at C values + 64 k (128 k for FP64), so no
  index or value is written at or past cap.

In the packer proofs the entries come at consecutive aligned addresses that never wrap the address
space, and each carries its own address as data. Nothing is offered after drain until clear.
Clear, drain and ready are free.

* Each beat holds a run of whole entries that starts at the oldest entry not yet written, and only
  entries that were taken. Every lane carries the data taken for its address.
* Beats are 64-byte aligned single-beat bursts of the packer's region.
* Once the packer reports drained, every entry taken has been written.

Together the proofs show that the row pointer and column index beats carry these arrays exactly.
Lemmas in the packer proofs follow the entries owed from the head of the beat queue through the
open beat.

``irz_out_asm_bind.sv`` and ``irz_out_pack_bind.sv`` bind the checkers into the unit testbench
(``rowptr_address_a``, ``rowptr_in_array_a``, ``rowptr_starts_at_zero_a``,
``rowptr_not_decreasing_a``, ``count_covers_rowptr_a``, ``colidx_address_a``,
``colidx_below_cap_a``, ``colidx_increasing_a``, ``kept_within_cap_a``, ``value_with_colidx_a``,
``value_address_a`` and, for each packer, ``beat_has_entries_a``, ``beat_data_a``,
``beat_starts_at_next_entry_a``, ``beat_taken_entries_a``, ``beat_shape_a``,
``drained_all_written_a``). In simulation the packer checker keeps the data of every entry taken
instead of relying on address-valued data.

Command processor and output assembler faults
---------------------------------------------

Each proof was run on a copy of the RTL with one line changed, outside the tree, and failed. Where
the failure is given with a cycle, a counterexample from reset was found, by the proof's own base
case for ``out_asm`` and by BMC of depth 7 of the same harness for the packer. The command
processor faults need many register accesses to reach, so they show as a failed induction step at
the assertion named.

.. list-table::
   :header-rows: 1
   :widths: 12 30 30 28

   * - Proof
     - Original line
     - Planted fault
     - Property that failed
   * - ``cmd_queue``
     - ``assign commit = wr_doorbell && (&mask_q) && !drop_q && !ring_full && !abort_q;``
     - ``!ring_full &&`` removed
     - pending count at most 8 (induction step)
   * - ``cmd_queue``
     - ``assign ring_claim = ring_used + CplSizeW'(inflight_q) + 1'b1;``
     - ``assign ring_claim = ring_used + 1'b1;``
     - unread records and reservations leave one slot of the ring free (induction step)
   * - ``cmd_queue``
     - ``assign head_seq_o = seq_q - 32'(pending);``
     - ``assign head_seq_o = seq_q - 32'(pending) + 1'b1;``
     - the held descriptor's sequence number is the next record's (induction step)
   * - ``out_asm``
     - ``assign keep = !symbolic_q && (room_q != '0);``
     - ``assign keep = !symbolic_q;``
     - column index below cap, cycle 3
   * - ``out_asm``
     - ``assign rowptr_data = init_q ? 64'd0 : count_q;``
     - ``assign rowptr_data = init_q ? 64'd0 : room_q;``
     - row pointer not above the block count, cycle 4
   * - ``out_asm``
     - ``.entry_valid_i(cblk_valid_i && need_colidx && can_take),`` (column index packer)
     - ``.entry_valid_i(cblk_valid_i && need_colidx),``
     - a value block with every column index entry, cycle 2
   * - ``out_pack_rowptr``
     - ``cur_lanes_q <= cur_lanes_q | (Lanes'(1) << entry_lane);``
     - ``cur_lanes_q <= Lanes'(1) << entry_lane;``
     - the open beat holds the entries owed, cycle 3
   * - ``out_pack_rowptr``
     - ``assign drained_o = !cur_valid_q && (queue_count == '0);``
     - ``assign drained_o = (queue_count == '0);``
     - every entry written once drained, cycle 2
   * - ``out_pack_colidx``
     - ``cur_lanes_q <= cur_lanes_q | (Lanes'(1) << entry_lane);``
     - ``cur_lanes_q <= Lanes'(1) << entry_lane;``
     - the open beat holds the entries owed (induction step)

Not proved
~~~~~~~~~~

* The command processor proof leaves out the APB block, the descriptor RAM and the descriptor
  check, runs two live queues and completion rings of at most 4 slots, and does not check the
  weighted round robin order, halt timing, interrupts or the error register. Those are covered by
  the unit testbench.
* The output assembler's output register and its choice among row pointer, column index and value
  beats, and the second beat of an FP64 value block, are not proved. The unit testbench checks the
  memory image of every case.

Queues, read engine and write engine
------------------------------------

The times in the table below are the processor time of each proof. In every proof the assertions
compare the unit against a reference of what entered it (a queue in simulation, sequence numbers or
watched entries in the proofs), never against the unit's own state.

Every harness starts in reset and may assert reset again in any later cycle.

.. list-table::
   :header-rows: 1
   :widths: 14 26 30 14 16

   * - Proof
     - Unit and size
     - Properties
     - Engine
     - Result
   * - ``fifo``
     - ``irz_fifo`` with 1, 2, 3 and 4 entries
     - order kept, nothing lost or repeated, count equal to pushes minus pops, ready exactly when
       not full, valid exactly when not empty, output held while stalled, flush empties
     - ``abc pdr``
     - unbounded, 6 s
   * - ``fifo_ram``
     - ``irz_fifo_ram`` with 4 and 5 entries
     - as ``fifo``, and an entry is shown at most 2 cycles after the queue stops being empty
     - ``abc pdr``
     - unbounded, 22 s
   * - ``skid``
     - ``irz_skid``
     - order kept, nothing lost or repeated, at most 2 entries, ready exactly when the skid entry
       is free, output held while stalled
     - ``abc pdr``
     - unbounded, under 1 s
   * - ``rd_engine``
     - ``irz_rd_engine_core`` with 2 ports, 2 IDs per port and 2 clients, each with a quota of 1 ID per
       port and a 2-beat output queue, bursts of 1 to 4 beats, kill, SLVERR
     - see below
     - ``abc bmc3``
     - bounded, 13 cycles from reset, 80 s
   * - ``wr_engine``
     - ``irz_wr_engine_core`` with 1 port, 2 clients, 4 bursts outstanding, 4 staged beats, 2 queued AWs
       and 2 queued W beats, a merge hold of 3 cycles, records, kill
     - AW form, merging and records, W beat count and place, W after AW, kill and idle, reset (see
       below)
     - ``abc bmc3``
     - bounded, 14 cycles from reset, 129 s
   * - ``wr_engine_region``
     - as ``wr_engine``
     - as ``wr_engine``, and every strobed byte inside the burst's region
     - ``abc bmc3``
     - bounded, 10 cycles from reset, 55 s

The read engine time was taken one proof at a time on a machine loaded with other jobs (a load
average of about 30 on 8 cores). The write engine times come from one run of ``make formal``
restricted to the three write engine proofs, two at a time, at a load average of about 10.

The entries of the queue proofs carry their push number as data (one bit wider than the count), so
a lost, repeated or reordered entry shows at the output.

In the read engine proof the harness is the memory and both clients. The memory answers any owed
burst of either ID of a port in any cycle, so IDs reorder and bursts interleave, and it may return
SLVERR on any beat. It returns the beat address as data. The request address carries the client, the
beat position and two watch bits: the harness marks one accepted request freely (a) and the next
request of the same client (b). Because a is any request, the properties below hold for every
burst.

* Every beat is returned to the client that requested it.
* A watched burst is returned once, after all its beats arrived, with its beats in address order,
  ``last`` on beat ``len`` only, and ``err`` on every beat when any of its beats had SLVERR.
* No beat of b is returned before the last beat of a, so bursts of one client return in request
  order and none is lost or repeated.
* No ARID is reused while the memory still owes beats on it, every AR is well formed and held while
  stalled, and RREADY is high in every cycle out of reset.
* While ``idle_o`` is high, the memory owes nothing and no watched burst is outstanding.
* While reset is asserted, every ready and valid output is low.
* Once a is returned and every beat of b has arrived, b is returned within 10 cycles while the
  client is ready.

The proof assumes what the engine's users guarantee: requests stay inside a 256-byte granule and are
held until taken, and ``kill_i`` falls only after ``idle_o`` was high. The concurrent assertions at
the end of ``irz_rd_engine_core`` check the same properties on every burst of every client against a
model of the bursts in flight, with a return bound of ``NumClients + 8`` cycles.

In the write engine proofs the harness is both clients, a record source, the command's region table
and the AXI slave. Every field of a client beat is free, and so are the valid and address of a
record, except that a record is aligned to 32 bytes. The harness writes three tags into the low data
bits of every beat: the region index of its burst (bits 1 and 0), a record flag (bit 2) and the low
4 bits of the line the beat is written to (bits 6 to 3), which it works out from the first beat's
address and the beat's place in its burst. So the slave knows which client burst a W beat came from
without knowing how the port merged it. The region table is free and changes only in reset or while
``kill_i`` and ``idle_o`` are both high. The slave takes W beats only of a burst whose AW it has
taken, holds at most two such bursts and returns B, with any response, only for bursts it has whole.
One byte lane, chosen freely and held for the whole trace, is watched, so the region property holds
for every lane. The staging RAM wrapper is replaced by a model that keeps the low 72 bits of each
word (the tags, strobes and ``last`` of a beat, all of a B tag). The data bits above them reach no
checked signal and read back as zero. From the port's commit stage the harness counts the committed
beats that no taken AW covers yet, the committed data beats not yet sent on W, and the cycles since
the last commit.

* Every AW is an aligned INCR burst of 64-byte beats, AWLEN is at most 3, the burst stays inside
  one 256-byte granule, and it covers only committed beats.
* While committed beats have no taken AW and MergeHold cycles have passed since the last commit,
  AWVALID is high, so an open burst closes within MergeHold idle cycles.
* WLAST is set on beat AWLEN of each burst and on no other beat.
* Every W beat is written to its own line (the line bits it carries equal those of AWADDR plus its
  place in the burst).
* A record is an AXI burst of its own. Every data beat of an AXI burst has the region of the
  burst's first beat, and that region is valid, so a merged burst never spans two regions or a
  record.
* No W beat is presented before its AW is queued, and WVALID is high within 4 cycles whenever a
  taken AW still owes W beats, so a kill never leaves an AW without its W beats.
* No more data beats are sent than were committed. While ``idle_o`` is high, every committed data
  beat has been sent and no data burst is owed a B response. Records do not count in ``idle_o``.
* While reset is asserted, every client ready, the record ready, AWVALID and WVALID are low.
* In ``wr_engine_region`` only: when a data beat strobes the watched byte, the byte address lies
  between the base and the limit of the region of its burst.

``kill_i`` is free and falls only after ``idle_o`` was high. The bind module
``irz_wr_engine_port_sva`` in ``dv/formal/wr_engine`` carries the concurrent form and is compiled
into the write engine testbench. It reads the port's commit stage and AXI signals only, and on every
port it keeps the committed client bursts in AW order and in W order. It checks that every AW covers
a run of one or more committed bursts from the head of its queue that continue each other in one
granule and one region, all of them data, or exactly one record (``p_aw_committed``,
``p_aw_form``). W beats may come before their AW, so it checks that WLAST falls only at the end of a
client burst and that W runs on only into a burst that may join it (``p_w_burst_end``), and it
compares the W grouping with the AWs once both are known (``p_w_count``, ``p_w_grouping``). It also
checks that every strobed byte of a data beat is inside the region its burst was checked against,
that W follows a taken AW within 4 cycles, that an AW is presented once MergeHold cycles have passed
since the last commit while a committed burst has none (``p_merge_closes``), and that no data burst
is open, from commit to its B response, while the port is idle. Two covers count AXI bursts of two
and of three client bursts.

Not proved in the queue and engine proofs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The error event (``err_valid_o``, ``err_o``), the quota counts, memory protocol errors and
  progress of the request side are not part of the proof.
* The second port, the error event, record completion (``rec_done_o``, ``rec_err_o``) and W beats
  taken before their AW are not part of the write engine proofs.
* Only the low 4 bits of each W beat's line are compared, so a fault that changes only the higher
  address bits of a beat is left to ``p_aw_committed``, which compares whole addresses, and to the
  unit testbench.

Each queue proof was shown to fail on a copy of the RTL with a one-line fault. The engine faults are
listed with their lines under Read and write engines.

.. list-table::
   :header-rows: 1

   * - Proof
     - Fault
     - Result
   * - ``fifo``
     - ``pop`` without ``out_valid_o``
     - fails
   * - ``fifo_ram``
     - RAM read issued when the output stage is full
     - fails
   * - ``skid``
     - skid entry dropped when the main register frees
     - fails
