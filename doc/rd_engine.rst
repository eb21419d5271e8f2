Read engine
===========

The read engine (``irz_rd_engine``) connects the read clients of the datapath to the four AXI4 read
ports. Each client is a valid/ready channel that asks for one burst of 1 to 4 beats inside a 256-byte
granule and receives the beats of its bursts in request order. The engine keeps 128 IDs per port
(``Cfg.RdIds``) outstanding, puts R beats into a reorder buffer and returns each burst whole once all
its beats are in. An AXI ID is held only until the last beat of its burst arrives. The burst's data
waits in a reorder slot, which is allocated together with the ID but held until the client has read
the burst. The engine holds no per-command state other than kill.

The engine is built from four modules:

* ``irz_rd_engine`` holds the reset stage and the kill register of the unit boundary.
* ``irz_rd_engine_core`` instantiates one client stage and one order FIFO per client and one port
  stage per AXI port, and merges error events and the idle flag.
* ``irz_rd_engine_client`` holds the request queue, the current burst and the return path of one
  client. The order FIFO, whose depth is the only difference between clients, sits beside it in the
  core, so every client stage is the same module.
* ``irz_rd_engine_port`` holds the issue arbiter, the ID table, the slot table, the quota counters, the
  address RAM and the reorder buffer of one port.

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
   * - ``kill_i``
     - in
     - level, held by the command processor until ``idle_o`` is high
   * - ``idle_o``
     - out
     - no ID outstanding on any port and no request, burst or beat held
   * - ``err_valid_o``, ``err_o``
     - out
     - one-cycle error event with code READ_ERROR and the AXI address of the burst
   * - ``req_valid_i``, ``req_ready_o``, ``req_i``
     - in, out, in
     - one request channel per client (``irz_rd_req_t``: address, len = beats - 1)
   * - ``rsp_valid_o``, ``rsp_ready_i``, ``rsp_o``
     - out, in, out
     - one return channel per client (``irz_rd_rsp_t``: data, last, err)
   * - ``axi_req_o``, ``axi_rsp_i``
     - out, in
     - AR channel and RREADY, R channel of each port

A request address must be 64-byte aligned, and the burst must end inside its 256-byte granule. The
port of a request is address bits [9:8].

``rst_ni`` is the synchronized reset from the top. It passes through the unit's own reset stage
(``irz_rst_stage``, ``irz_pkg::UnitResetStages`` flops), and every flop of the engine is reset by the
stage's output, so the engine leaves reset two cycles after ``rst_ni`` rises, on the same edge as
every other unit. ``kill_i`` is registered at the boundary, so the engine acts on a kill one cycle
after the command processor raises it, in the same cycle as every other unit, and it acts on the
fall of kill one cycle late too. No ready or valid of the engine depends on ``kill_i`` or on any
other input of the same cycle except the channel it belongs to.

AXI use
-------

Every AR carries the fields below. Bits of ARID above the ID range of ``Cfg.RdIds`` are zero.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ARID
     - index of a free entry of the port's ID table
   * - ARLEN
     - ``len`` of the request (0 to 3)
   * - ARSIZE
     - 6 (64 bytes)
   * - ARBURST
     - INCR
   * - ARCACHE
     - 0011 (normal, non-cacheable, bufferable)
   * - ARLOCK, ARPROT, ARQOS, ARREGION
     - 0

RREADY is high from the first cycle after the reset stage releases, because every R beat already has
a place in the reorder buffer. It is driven by the stage's output. ARVALID and RREADY are low while
``rst_ni`` is low and until the stage releases, and so are every ``req_ready_o``, ``rsp_valid_o`` and
``err_valid_o``. A client request can be taken in the first cycle after reset.

Issue
-----

Each client stage has a two-entry request queue. Its head goes to the port named by the address. A
port grants one client per cycle by round robin among the clients whose head targets it, whose order
FIFO has room, which are below their ID quota on that port and which may take a slot (see below),
provided that the port has a free ID and a free slot and its AR register slice can take the request.
The granted request takes both. Its burst fields and slot number are written into the ID table, its
address into the address RAM, and (port, slot, len) is pushed into the client's order FIFO. ARVALID
follows one cycle later. Each port issues at most one AR per cycle, and
each client at most one request per cycle, so requests of one client are issued in order. A client
whose head waits on its quota or on a full port holds back its later requests too.

The order FIFO of a client holds ``irz_pkg::rd_order_depth(Cfg, client)`` entries, its ID quota
times the port count and at least 4. Because a slot is held longer than its ID, the FIFO can fill
before the quota does, and the client then issues again only after it has returned a burst.

The free ID and the free slot are each kept in a register, taken from the lowest clear bit of their
busy vector. When they are used, the next candidate is the lowest clear bit other than the one just
taken, so a new ID and slot are ready in every cycle.

IDs, slots and quotas
---------------------

An ID is busy from its AR until the last beat of its burst has arrived, so an ID is never reused
while the memory owes beats on it. It is free again in the cycle after that beat is registered. An
ID entry holds busy, discard and error flags, the beat count, the burst length, the slot and the
owning client. A slot is busy from the AR until the client reads the last beat of the burst out of
the reorder buffer. A slot entry holds busy, done and error flags. Because the data of a burst waits
in its slot and not under its ID, a burst that waits behind an older burst of its client holds no
ID. The ID hold is the memory latency and the slot hold is the latency plus the wait for the
client's in-order return.

Each client may hold at most ``irz_pkg::rd_quota(Cfg, client)`` IDs on each port. The quotas of the
clients that can be active in one command sum to at most 128 per port at ``IrzDefaultCfg``, so a
client below its quota always finds a free ID and a client that stalls holds only its own IDs. The
ID count of a client is lowered one cycle after the ID is freed, because the owner is read from the
ID table off the beat path.

Slots are shared. Each client has a reserve of ``irz_pkg::rd_slot_reserve(Cfg, client)`` slots per
port and a cap of ``irz_pkg::rd_slot_cap(Cfg, client)``. The reserves of all clients sum to at most
the slot count, and the rest forms a shared pool. A client below its reserve may always take a slot,
and a client at or past its reserve takes one from the shared pool while the pool has room and the
client is below its cap. A client therefore always finds its reserve free, and a client that stalls
keeps the others from the shared pool at most up to its cap. At ``IrzDefaultCfg`` every client
reserves 1 slot and RdMetaIdx 11, which leaves 98 shared slots per port.

.. list-table::
   :header-rows: 1

   * - Client
     - ID quota
     - Slot reserve
     - Slot cap
   * - RdMetaRow
     - 1
     - 1
     - 4
   * - RdMetaIdx
     - 11
     - 11
     - 20
   * - RdSpmvA0 to RdSpmvA3
     - 24
     - 1
     - 30
   * - RdGather0, RdGather1
     - 6
     - 1
     - 8
   * - RdYOld
     - 8
     - 1
     - 8
   * - RdMetaB, RdMetaBWalk
     - 8
     - 1
     - 12
   * - RdALoad
     - 12
     - 1
     - 16
   * - RdBcache0 to RdBcache3
     - 22
     - 1
     - 30
   * - RdConvert0, RdConvert1
     - 48
     - 1
     - 64
   * - RdVecX, RdVecY
     - 48
     - 1
     - 64

The rounding in ``rd_quota`` (at least 1 per client) makes the sums exceed ``Cfg.RdIds`` at
``IrzTestCfg``, and there the slot reserves are 0 and all slots are shared. A client can then wait for
a free ID or slot even below its quota until another client returns one, which the unit tests
exercise on purpose.

Arrivals
--------

An R beat is registered first. Its position in the burst is the ID's beat count, and the beat is
written into the reorder bank of that position at the ID's slot. The burst is done when the beat
count reaches the length or RLAST arrives. The ID is then freed and the slot marked done. The
following are protocol errors of the memory:

* a beat whose ID is not busy, which includes a beat after the last beat of a burst;
* RLAST on a beat other than the last, or missing on the last.

Each is caught by an assertion. A burst that meets one is marked with an error like DECERR. A beat for
an ID that is not busy is dropped and reported with address 0.

Reorder buffer
--------------

Each port has 128 slots of 4 beats of 64 bytes, placed in four ``irz_ram_1r1w`` banks by beat
position. Each bank has its own round-robin arbiter over the clients, so one port returns beats to up
to four clients in one cycle. When several clients wait on bursts of one port, the first cycle serves
one of them from bank 0, the next serves it from bank 1 and another client from bank 0, and from then
on they stream one beat apart.

Return order
------------

Each client returns its bursts in request order and the beats of a burst in address order, at up to
one beat per cycle. Bursts of different clients are independent. A client takes the head of its order
FIFO into a current-burst register and looks up the burst's done flag there. It starts a burst only
when all its beats have arrived, so ``rsp_o.err`` is known before the first beat leaves and is set on
every beat of a burst that had any SLVERR, DECERR or protocol error. ``rsp_o.last`` marks the last
beat of each burst. A bank read is issued only against a free place in the client's three-entry
output FIFO, which covers the one-cycle RAM read and a full-rate stream. Back-to-back bursts of one
client stream without a gap.

Errors
------

The first SLVERR or DECERR beat of a burst raises an error event on its port. The burst's address is
read from the address RAM and the event leaves on ``err_valid_o`` two cycles after the beat. When
events of several ports meet in one cycle, the lowest port is reported and the others are dropped.
The command processor keeps only the first event of a command. Errors on bursts that are being
discarded are not reported.

Kill
----

Kill takes effect one cycle after ``kill_i`` rises, through the boundary register. From then on,
while the registered kill is high, no request is accepted and no AR is issued. In its first cycle:

* every request queue, order FIFO, current burst and output FIFO is flushed;
* every busy ID is marked for discard;
* every slot is freed;
* every ID, slot and shared-pool count is cleared.

A discarded ID is freed when its last beat arrives, and its data, done and error flags are not
written, so its old slot can be reused at once. Both entries of a port's AR register slice still
leave, the presented AR because ARVALID cannot be withdrawn and the one behind it because the slice
is not flushed. ``idle_o`` rises 2 cycles after the R handshake of the last beat owed and stays low
while any ID is busy. The command processor must hold ``kill_i`` until ``idle_o`` is high. An
assumption in ``irz_rd_engine_core`` checks this on the registered kill.

Idle
----

``idle_o`` is high exactly when no ID or slot is busy on any port, no R beat, ID release or error event
is in the port pipeline, and no client holds a request, an order entry, a current burst, a bank read or an output
beat. It is a function of registered state only, so it is also high whenever nothing is outstanding
outside a kill.

Throughput
----------

A port sustains one R beat per cycle against 300 cycles of latency plus up to 100 of jitter, because
its 128 IDs and slots of 4 beats cover 512 cycles. This holds when the memory returns a ready burst within the
stated bound. A memory that serves ready bursts in random order lets some bursts wait far past 400
cycles, and their IDs and the in-order return of their clients then hold the window. With such a
memory model the rate test measured 0.90 beats per cycle per port. The testbench memory now serves
the oldest ready burst three times in four and a random one otherwise, and the test measures 1.00.

Model check
-----------

``dv/model_check/rd_engine.m`` is a Murphi model of the messages between the clients, the ID and
slot tables of one port and the memory. It runs at the smallest size where IDs run short and the
reserve, the shared pool and the cap each decide an issue: one port, 2 clients, 3 IDs and 4 slots.
Each client has an ID quota of 2, so the quotas oversubscribe the IDs as at ``IrzTestCfg``. Each
client reserves 1 slot and is capped at 2, which leaves a shared pool of 2 in which the cap binds
before the pool is empty. Bursts have 1 or 2 beats, and each order FIFO holds 3 entries.

IDs and slots are separate resources with the rules of `IDs, slots and quotas`_. A request takes any
free ID and any free slot that its reserve or the shared pool allows. Its ID is busy until the last
beat arrives and then lands. A landing ID is free in the ID table but is not issued again until its
client's ID count has been lowered, which the RTL does in the next cycle. The slot stays busy until
the client has read the last beat. The memory returns any owed beat of any ID at any time, so IDs
complete out of order and bursts interleave. A client can read a beat at any time, which covers every
backpressure, including a client that holds its data while its IDs are reused by others. Kill can
rise in any state and falls only when the engine is idle.

A message that the state does not expect is an error:

* an AR on an ID on which the memory still owes beats;
* an R beat for an ID that is not busy, which includes a landing ID and a beat after the last;
* RLAST on a beat other than the one that reaches the burst length;
* an R beat of a kept ID whose slot is free, complete or held by another client;
* a client read of a slot that the client does not hold.

Data is a tag of client, request number and beat position, written into the slot at the beat count
of the ID. The client checks every tag that it reads, so data, order and the client that asked are
checked together. A freed slot holds no data, and Murphi reports a read of it as an error.

The invariants checked in every state are:

* the memory owes beats only on busy IDs, and exactly the beats that the ID has not yet counted;
* a kept ID points to a busy, incomplete slot of its own client with the same burst length;
* a slot is written by at most one kept ID and sits exactly once in the order FIFO of its owner, and
  in no other;
* every order FIFO entry names a busy slot of that client;
* each ID count equals the busy and landing IDs of its client, and each slot count its busy slots;
* the shared pool count equals the slots drawn past the reserves;
* the free slots cover the unused reserves, so a client below its reserve always finds a slot;
* during kill every busy ID is marked for discard and no slot is busy;
* a discarded ID is still owed beats by the memory.

The model has two start states, one in which kill never rises and one in which it may. Two liveness
properties check progress. Without kill, an idle engine is reachable from every state, so every
request is issued and every burst is returned without help from kill. With kill, every kill ends.
Murphi's own deadlock check runs as well.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Rules fired
     - Time
     - Result
   * - ``make model``, 2 threads
     - 167,149
     - 800,568
     - 33 s
     - no error

The time was measured on a shared machine with a load average near 20.

The model leaves out the following:

* Ports other than the first. Two ports with 2 IDs and 3 slots each ran past the five-minute limit
  after more than 2 million states. The return order across ports uses the same order FIFO and done
  flags as within one port, where IDs already complete out of order.
* Reserves of 0 (as at ``IrzTestCfg``) and the larger reserve of RdMetaIdx, because the model's
  clients are symmetric.
* Error responses, which only set a flag and change neither ownership nor order.
* The two-entry request queue (the model has one request per client), bursts of 3 and 4 beats, the
  per-bank arbitration, the lowest-free choice of ID and slot, the AR register slice and the cycle
  timing, including the minimum distance of three cycles between the last beat on an ID and its next
  AR (interface specification, AXI usage).

These are checked by the assertions of ``irz_rd_engine_port``, the unit tests and the bounded proof
in ``dv/formal/rd_engine`` (depth 13).

The model found no error in the rules above. It settled these decisions:

* Kill must not free an ID whose burst is still owed by the memory. With kill freeing every ID at
  once, the trace request, issue, kill reaches a state where the memory still owes beats on a free
  ID, which a new issue would reuse (``rd_kill_before_data``).
* A slot is freed when the client reads the last beat, never at RLAST. With the slot freed at RLAST,
  the trace request, issue, R beat (last) leaves a queued burst in a free slot, which the next issue
  overwrites before the client has read it (``rd_slow_clients_default_cfg``,
  ``rd_slot_held_until_read``).
* A landing ID is not issued again until the count of its old owner has been lowered, because the
  owner is read from the ID table in the cycle after the last beat. Issued at once, the trace
  request, request, issue, R beat (last), issue on the same ID leaves the first client's count high
  for ever (``rd_id_reuse_held_data``).
* Kill clears every ID, slot and pool count, and discarded IDs return none, so each count always
  equals what its client holds. A complete burst has already freed its ID, so a kill with complete
  bursts held by backpressure has nothing to wait for (``rd_kill_with_held_data``).

Each check was shown to fire by changing one rule in a copy of the model, never in the model itself:

.. list-table::
   :header-rows: 1

   * - Change in the copy
     - Caught by
   * - slot freed at RLAST
     - queued bursts hold busy slots
   * - issue takes a busy ID
     - AR on an ID with beats owed
   * - kill frees every ID at once
     - the memory owes beats only on busy IDs
   * - a discarded ID writes its old slot
     - R beat of an ID whose slot it does not hold
   * - pool count not lowered when a shared slot is freed
     - shared pool count
   * - slot marked complete before its last beat
     - a kept ID points to an incomplete slot
   * - ID count never lowered
     - ID count
   * - a landing ID issued again
     - ID count
   * - a client reads only while it has no request waiting
     - deadlock
   * - a client that holds two bursts stops reading
     - liveness without kill at 3 slots, where the other client runs on alone, and deadlock at 4

``make model`` runs the model.

Verification
------------

The unit testbench in ``dv/unit/rd_engine`` drives all 19 clients against an AXI memory model per
port with 300 cycles of latency, up to 100 of jitter, ID reordering, R interleaving, ARREADY and R
stalls, and SLVERR and DECERR injection. Data is a function of the beat address, so every beat is
checked on its own. The error pattern is a function of the burst address, so each client knows which
bursts must carry ``err``. The memory model checks that no ID is issued twice while outstanding and
that every AR has the fields above. The testbench checks order and data per client, that nothing is
lost or duplicated, that every burst is returned to the memory before ``idle_o``, that ``idle_o``
rises within 2 cycles of the last R handshake after a kill, and that every valid and ready output is
low in reset.

The testbench also watches the AR and R channels of every port. It counts the IDs of each client
from AR to RLAST against its quota, and the slots of each client from AR until the client takes the
last beat against its cap and the slots of the port. A slot can be freed while its last beat still
waits in the three-entry output FIFO (``ClientOutDepth`` of ``irz_rd_engine``), so those bursts are allowed for. An ID must not return on AR
earlier than 4 cycles after its RLAST handshake, because the beat is registered, the ID is free in
the next cycle, and the owner's count is lowered and the ID becomes the free candidate in the cycle
after that, before the grant and the AR register slice.

.. list-table::
   :header-rows: 1

   * - Test
     - Configuration
     - Purpose
   * - ``rd_random_basic``
     - IrzTestCfg
     - random requests on every client, random backpressure
   * - ``rd_random_backpressure``
     - IrzTestCfg
     - ARREADY stalls, R gaps, slow clients
   * - ``rd_random_errors``
     - IrzTestCfg
     - SLVERR and DECERR on 5% of bursts
   * - ``rd_in_order_memory``
     - IrzTestCfg
     - memory without interleaving or jitter, 20-cycle latency
   * - ``rd_short_latency_full_rate``
     - IrzTestCfg
     - latency of 1 to 4 cycles, no backpressure
   * - ``rd_kill_random``, ``rd_kill_errors_backpressure``
     - IrzTestCfg
     - kills with responses outstanding, with errors and slow clients
   * - ``rd_reset_mid_traffic``
     - IrzTestCfg
     - reset under traffic, requests held across reset
   * - ``rd_kill_before_data``, ``rd_kill_with_held_data``
     - IrzTestCfg
     - kill before any beat returns, and kill with complete bursts held by backpressure
   * - ``rd_collide_one_port``
     - IrzTestCfg
     - four channels whose oldest bursts sit on one port must stream together
   * - ``rd_rate_default_cfg``
     - IrzDefaultCfg
     - one beat per cycle per port over 10,000 cycles, checked at 0.98 or more
   * - ``rd_random_default_cfg``
     - IrzDefaultCfg
     - random traffic with errors and one kill at full size
   * - ``rd_slow_clients_default_cfg``
     - IrzDefaultCfg
     - clients that take one beat in 20 cycles, so data waits in slots while the IDs are reused, and
       the slot caps of the active clients sum past the shared pool
   * - ``rd_slot_held_until_read``
     - IrzTestCfg
     - a held client fills its slot cap on one port and all its IDs land, two more held clients must
       get exactly the rest of the slots, and the first client then reads its data intact
   * - ``rd_id_reuse_held_data``
     - IrzTestCfg
     - the IDs of a held client are issued again to two streaming clients while its data waits in
       its slots, and each of the three clients then reaches its full ID quota
