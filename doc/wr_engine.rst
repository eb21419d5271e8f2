Write engine
============

The write engine (irz_wr_engine) carries every memory write of the block. It takes data bursts from the
datapath clients and completion records from the command processor, checks each data burst against the
output regions of the running command, and issues the bursts on the two AXI4 write ports. A data burst
that would strobe a byte outside its region, or that has a beat lying wholly outside it, is never
issued.

The engine is built from one ingress (irz_wr_engine_ingress) and one port pipeline
(irz_wr_engine_port) per write port, and a small record and error block in irz_wr_engine_core. The
top module irz_wr_engine holds the unit boundary: the reset stage, the command register and the
record register. Sizes and AXI attributes are localparams of irz_wr_engine_pkg.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - clk_i, rst_ni
     - in
     - logic
     - clock, asynchronous active-low reset
   * - cmd_start_i, cmd_i
     - in
     - logic, irz_cmd_t
     - command start and the dispatched command; only ``cmd_i.region`` is used
   * - kill_i
     - in
     - logic
     - level, stops the command (see `Kill`_)
   * - idle_o
     - out
     - logic
     - no data burst is in the pipeline, buffered, waiting for its AW or waiting for its B. It does
       not fall on ``cmd_start_i``, only when a first beat is accepted.
   * - err_valid_o, err_o
     - out
     - logic, irz_err_t
     - one-cycle error event with status and address
   * - beat_valid_i, beat_ready_o, beat_i
     - in, out, in
     - NumClients streams of irz_wr_beat_t
     - client bursts
   * - rec_valid_i, rec_ready_o, rec_i
     - in, out, in
     - irz_rec_req_t
     - completion records
   * - rec_done_o, rec_err_o
     - out
     - logic
     - one pulse per record at its B response, rec_err_o with it on SLVERR or DECERR
   * - rec_idle_o
     - out
     - logic
     - no record is waiting in the record register, for its B response or for its rec_done_o pulse
   * - axi_req_o, axi_rsp_i
     - out, in
     - axi_req_t, axi_rsp_t [Cfg.NumWrPorts]
     - AXI4 write masters (AW, W, B)

``rst_ni`` passes through the unit's reset stage (``irz_rst_stage``, ``irz_pkg::UnitResetStages``
flops), and every flop of the engine is reset by its output, so the engine leaves reset two cycles
after ``rst_ni`` rises, on the same edge as every other unit. The region table and kill enter through
``irz_cmd_reg``. The table is loaded with ``cmd_start_i`` and is used from the next cycle until the
next start, and kill takes effect one cycle after ``kill_i`` rises and ends one cycle after it falls.
Records enter through a two-entry registered stage (``irz_skid``), so ``rec_ready_o`` comes from a
flop and a record reaches its port one cycle after it is accepted, at one record per cycle. No ready
of a client depends on ``kill_i``, on the record channel or on another client in the same cycle.

Client bursts
-------------

A burst is 1 to 4 beats of 64 bytes inside one 256-byte granule. Address, length and region are taken
from the first beat and ignored on the others. Data and strobes are taken from every beat. The first
beat address must be 64-byte aligned, and ``last`` must be set on beat ``len`` exactly. A client holds
``beat_valid_i`` and the beat stable until it is accepted, except while ``kill_i`` is high.

The port is address bit 8. Each port is parked on one client and takes a first beat only from that
client, and only when the beat targets the port, so a client's ready depends on its own beat and on
registered state alone. A client whose first beat waits on a port (valid, not taken, not in a burst
on either port) moves the park to it at the next clock edge, round robin among the waiting clients,
once the parked client is no longer waiting. Because a waiting client holds its beat, the park has
moved by the time the current burst ends, and the next burst starts without a gap. A client that
becomes valid while the port is parked on another idle client waits one cycle. A record in the record
register takes the port ahead of a client's first beat. Once a port has taken the first beat of a
burst it takes only that client's beats until the last one, so beats of different bursts never
interleave on one port. A client in the middle of a burst is not seen by the other port. Both ports
can be parked on the same client, so one client streams back-to-back bursts on alternating ports with
no idle cycle between them, and each port takes one beat per cycle.

Region check
------------

Every data beat is checked on its own strobes. The lowest and highest strobed byte of the beat are found
with two priority encoders and compared with the base and limit of the burst's region (``limit`` is the
last byte). Because a region is one contiguous range, a beat is inside exactly when both bytes are inside,
whatever the strobe pattern. The clients' strobes need not be contiguous. For a beat with no strobe set
the encoders give the beat's last byte as the lowest and its first byte as the highest, so the same two
comparisons pass it exactly when at least one of its 64 bytes lies in the region. Such a beat writes
nothing, but an AW is never issued for an address range that misses the region.

A burst is out of bounds when any of its beats is outside, its region index is 3 or names an invalid
region, or its first beat address and length cross a 256-byte granule. Beats are staged until the last
beat of the burst has been checked. Only then is the burst committed, its AW queued and its W beats
released, so a burst is dropped whole and no AW is issued for it. The drop is reported with
StatusBounds and the burst address when its last beat is checked.

Records are not region-checked. The command processor computes their addresses from its own
completion-ring registers.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
   * - t
     - arbitration, beat accepted
   * - t + 1
     - region check
   * - t + 2
     - beat written to the staging buffer, and on the last beat the burst is committed or dropped
   * - t + 3
     - earliest AWVALID and earliest staging buffer read
   * - t + 4
     - earliest WVALID

Each port stages beats in a 32-beat irz_ram_1r1w (BeatBufDepth). Its word is padded to 598 bits
(StageWordW), so that it maps to thirteen 32x46 register-file macros. A write pointer, a commit pointer
and a read pointer track it. Only committed beats are read, and a dropped burst returns the write pointer to
the commit pointer. Room is reserved when a beat is accepted, counting the beats in the two stages, so
the pipeline itself never stalls. W data leaves through a 3-entry queue (WOutDepth), AW through an
8-entry queue (AwQueueDepth). These sizes and the 32-beat staging buffer (BeatBufDepth) are parameters
of irz_wr_engine, and the values given here are their defaults. The formal harness makes them small.

Merging
-------

A port merges client bursts that continue each other into one AXI burst, because most clients write
their results one beat at a time and a port can only have Cfg.WrOutstanding bursts waiting for B. When a
data burst is committed, it is held open instead of being queued for AW. The next burst to reach the
check stage on the same port joins it when it is a data burst of the same region whose first beat
address is the address that follows the open burst in the same 256-byte granule. The joined burst is
checked and committed as before, and the open burst then covers both. The open burst is closed and its
AW queued in the cycle in which any of these holds:

- it ends at the end of its granule;
- the first beat of a burst that does not continue it reaches the check stage, a record included;
- MergeHold (8) cycles have passed since it was last extended without a continuing burst being committed.

So an AXI burst of a port covers one or more client bursts, back to back in address order, all of one
region and one granule, and a record is always a burst of its own. A client burst that is dropped (out
of bounds or abandoned on kill) never joins. The open burst stays as it was and closes by the rules
above. Its W beats are released when it closes, and WLAST is set on its final beat. An open burst counts
as one committed data burst in ``idle_o``, in the Cfg.WrOutstanding and AwQueueDepth limits and in the
kill rules, and a joining burst stops counting once it has joined.

W beats of a committed burst can be presented before its AW is accepted, which AXI4 allows. The engine
never waits for AWREADY before WVALID, so it works with a slave that waits for WVALID before AWREADY.

AXI usage
---------

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - AWID
     - 0 on both ports
   * - AWLEN
     - 0 to 3
   * - AWSIZE
     - 6 (64 bytes), AWADDR 64-byte aligned
   * - AWBURST
     - INCR
   * - AWCACHE
     - 0011
   * - AWLOCK, AWPROT, AWQOS, AWREGION
     - 0
   * - WSTRB
     - the client's strobes, or 32 bytes for a record

With one ID per port, B responses return in AW order. Each port keeps the address and kind (data or
record) of every committed burst in an irz_fifo_ram of Cfg.WrOutstanding entries, and pops it on each
B response. An entry is padded to 64 bits, so the default configuration uses one 128x64 register-file
macro per port. BREADY is high from the first cycle after the reset stage releases, so every B response
is accepted at once.

A port admits a new burst only while fewer than Cfg.WrOutstanding bursts (data and records together)
are between acceptance and their B response, and fewer than AwQueueDepth are between acceptance and
their AW handshake, where bursts that have joined an open burst count once. With the default
configuration and 4-beat AXI bursts a port sustains one beat per cycle against a B latency of up to
about 500 cycles. Single-beat bursts that cannot be merged reach 128 bursts per B latency.

Records
-------

A record is one beat. Its AWADDR is the record address rounded down to 64 bytes, the 32 record bytes are
placed in the half selected by address bit 5, and only that half is strobed. A record leaves the record
register for the port of its address bit 8, ahead of any client's first beat there. Up to RecOutstanding (16) records can be in flight.

``rec_done_o`` pulses once per record in the order the records were accepted, one cycle after the
record's B response at the earliest, and ``rec_err_o`` is high with the pulse when the response was
SLVERR or DECERR. A record's B response never changes ``idle_o`` or the data burst counts. Records are
accepted and completed while ``kill_i`` is high.

Errors
------

.. list-table::
   :header-rows: 1

   * - Status
     - Cause
     - Address
   * - StatusBounds
     - a data burst is out of bounds (see `Region check`_)
     - AWADDR the burst would have had (first beat address)
   * - StatusWriteError
     - SLVERR or DECERR on a data burst
     - AWADDR of the AXI burst, which after merging can be that of an earlier client burst in the same
       granule

``err_valid_o`` is registered and pulses for one cycle per event. When events meet in one cycle only
one is reported, port 0 before port 1 and a bounds error before a write error on the same port. The
engine keeps working after an error until the command processor kills the command.

Kill
----

Kill takes effect one cycle after ``kill_i`` rises, through the boundary register, and from then on
every ``beat_ready_o`` is low until one cycle after ``kill_i`` falls. A burst whose last beat had been
accepted before the kill took effect is finished normally, and an open burst closes by the merging
rules. It is written when it passed the check, and its B response is
collected. A burst that was only partly accepted is discarded. Its staged beats are dropped and no AW
is issued for it, and no error is reported for it. ``idle_o`` rises once every committed data burst
has its B response. No per-command RAM state needs clearing, because the staging buffer is emptied by
its pointers.

Reset
-----

While ``rst_ni`` is low, and until the reset stage releases two cycles after it rises, every valid and
ready output is low. From the first cycle after that BREADY is high, and a client beat or a record can
be accepted. Bursts and records outstanding at reset are abandoned.

Verification
------------

The testbench (``dv/unit/wr_engine``) runs the engine with IrzDefaultCfg or IrzTestCfg (``+cfg=test``).
Five clients send random bursts into three random regions with unaligned bases and limits, with full,
contiguous, scattered and empty strobe patterns, and burst fields randomized on the beats that do not
carry them. Some bursts leave their region by one byte at either edge, name region 3 or an invalid
region, lie outside every region, cross a granule, or carry beats without strobes outside their region. A record source sends records throughout,
including during kill.

Each port has its own AXI write memory with random AWREADY and WREADY stalls, an option to hold WREADY
until an AW has arrived, B latency of 300 cycles plus up to 100 cycles of jitter, SLVERR and DECERR
injection, and windows in which AWREADY or WREADY is held low for a set number of cycles in every
period. The memory takes the AWs of a port in the order in which the port took its bursts and records.
A record AW must be the next record, and a data AW must start at the next data burst and cover it
and the bursts that continue it up to the AW length. Data under strobe, exact strobes and WLAST are
checked over the whole AXI burst, and every strobed byte must lie inside the region of its own client
burst. Each covered burst must be a data burst of the same region that starts where the one before it
ends, in the same granule, and its first beat must be accepted at most MergeHold + 2 cycles after the
last beat of the one before. Only a refused burst that itself continues the open burst may lie
between two of them, so an AXI burst never spans a record or two regions. A burst that continues the
last one of an AW and whose beats were all accepted within MergeHold - 2 cycles of it must have joined
it. The margins of two cycles allow for the stages between acceptance and the check, whose timing
against the hold is not specified to the cycle. SLVERR and DECERR are drawn per AXI burst, so the
expected error address is its AWADDR. At the end
the memory image is compared byte for byte with the image expected from the accepted bursts and
records, so bytes around every region must be unwritten. Error events, ``rec_done_o`` order and
``rec_err_o``, ``idle_o`` against the bursts open in the memory and ``rec_idle_o`` are checked every
cycle, and idle must follow every kill within 40,000 cycles. A watchdog ends a run after 3,000,000
cycles. The clients see kill one cycle after the testbench raises it, as the engine does, and a
command starts only after the reset stage has released.

The testbench also counts, per port and from the handshakes, the beats accepted but not yet taken on
W and the bursts accepted but not yet taken on AW. A record is counted when it leaves the record
register. Out-of-bounds bursts are left out of both counts. A burst that continues the burst before
it on the port while that one waits for its AW is counted with it, because it may have joined it, so
the burst count never exceeds the engine's own.
The first count must never exceed BeatBufDepth plus WOutDepth (35 beats) and the second never
AwQueueDepth (8). The tests that fill the buffer also require each port to reach 35 beats while a
client waits, and 8 bursts where AWREADY is held. At the end no AW or W beat may be left unmatched in
the memory.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - wr_smoke
     - short random traffic
   * - wr_random_stalls, wr_random_stalls_heavy
     - AW and W stalls, client gaps, records
   * - wr_w_waits_for_aw
     - WREADY only after an AW has arrived
   * - wr_bounds, wr_bounds_stalls
     - out-of-bounds bursts, drop and report, kill after the error, at least one BOUNDS event
   * - wr_bounds_unstrobed, wr_testcfg_bounds_unstrobed
     - bursts without strobes below, just before and just past a region, and bursts whose last
       strobed beat is the region's last while later beats have no strobes, all refused with BOUNDS
   * - wr_bresp_errors
     - SLVERR and DECERR on data and records
   * - wr_kill_outstanding, wr_kill_records
     - kills with bursts open and bursts cut, records during kill
   * - wr_reset_midtraffic
     - reset with bursts and records in flight
   * - wr_mixed
     - every source of error and stall together
   * - wr_throughput_burst4
     - 4-beat bursts, no stalls, 300-cycle B latency, at least 0.98 beats per cycle per port
   * - wr_throughput_single_beat
     - 1-beat bursts, 20-cycle B latency, at least 0.98 AW per cycle per port
   * - wr_testcfg_random, wr_testcfg_outstanding, wr_testcfg_errors_kill
     - IrzTestCfg (16 bursts outstanding per port) with stalls, errors, kills and resets
   * - wr_stage_full_w_hold, wr_stage_full_strobes
     - 4-beat bursts from every client on both ports while WREADY is held low, until each port
       holds 35 beats with a client waiting, then release and check every beat
   * - wr_stage_wrap_random_wready
     - short WREADY holds under 60% random WREADY stalls, at least 20 turns of the staging buffer
       per port
   * - wr_stage_full_aw_hold
     - AWREADY held low until 8 bursts wait for their AW, and WREADY held low until the buffer is
       full
   * - wr_stage_full_w_after_aw, wr_testcfg_stage_full
     - the full buffer with WREADY only after an AW, and at IrzTestCfg
   * - wr_kill_stage_full, wr_testcfg_kill_stage_full
     - a kill a few cycles after a port holds 35 beats under a WREADY hold while a client is part
       way through a 4-beat burst to it, in every command, at both configurations
   * - wr_merge_walk, wr_merge_walk_bounds
     - one client writes 1-beat bursts through the three regions in turn, with 0 to 10 idle cycles
       between bursts and region 1 starting where region 0 ends inside a granule, among records,
       kills and AW and W stalls. The second adds out-of-bounds bursts and SLVERR and DECERR.
   * - wr_testcfg_merge_walk
     - two clients walk the regions with bursts of 1 to 4 beats at IrzTestCfg, with errors and kills
   * - wr_throughput_merge_single_beat
     - one client per port writes consecutive 1-beat bursts, B latency of 300 to 400 cycles, at least
       0.95 beats per cycle per port

The throughput tests measured 1.000 beats per cycle on each port with 4-beat bursts, 0.995 to 1.000
with 1-beat bursts and a 20-cycle B latency, and 0.999 to 1.000 with 1-beat bursts that merge against a
B latency of 300 to 400 cycles. In wr_merge_walk a 1-beat burst joined when its beat was accepted up to
8 cycles after the one before, and never at 9 or more.
