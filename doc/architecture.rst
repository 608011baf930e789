===========================
Turnings-IOCB architecture
===========================

Turnings-IOCB turns AXI4 bursts into 64-byte line operations, holds unique
ownership of many lines at once, and commits the writes of each stream in order.
A write line lives in a write tracker from the cycle it is allocated until its
WriteBack is acknowledged and its stream's commit pointer has passed it. A read
line lives in a read tracker until its data has left on R and its shared copy
has been dropped. Trackers exchange data only through the line buffer, and
every decision that touches one line is serialized by the conflict CAM.

The whole design runs on ``clk`` (450 MHz on ASAP7, 2.22 ns) with the
synchronous active-low reset ``rst_n``. What you see at the ports is specified
in the interface document. This document explains how the units produce it.


Units
=====

.. list-table::
   :header-rows: 1
   :widths: 20 54 26

   * - Module
     - Job
     - State
   * - ``tcb_ingress``
     - Accepts AW and W, looks up the stream, splits bursts into line ops,
       writes W beats into the line buffer, refuses malformed atomics, and
       returns B in per-ID order from its burst table.
     - Skid buffers, split state, burst table (128 entries)
   * - ``tcb_wr_tracker``
     - 128 write trackers: acquire, fill, commit, combining window,
       WriteBack, re-acquire after a loss, inheritance, failure and
       quarantine.
     - Per-entry state, byte mask, window timer
   * - ``tcb_line_buffer``
     - Write-side and read-side data arrays with bit-mask writes, the fill
       buffer and the port arbitration.
     - Two 128 x 512-bit arrays, fill buffer (8)
   * - ``tcb_order``
     - One ring of write tracker indices per stream with allocate, issue and
       commit pointers. Drives the oldest and issue vectors and the fence
       events.
     - 512-entry 2R1W ring pool, 64 contexts
   * - ``tcb_fabric_if``
     - Flit formatting, credits, acquire retry with backoff, per-request age
       and timeout, response routing and CompAck.
     - Credit counters, acquire queues, two 128 x 64-bit request tables,
       age counters
   * - ``tcb_snoop``
     - Six-stage snoop pipeline.
     - Pipeline registers
   * - ``tcb_conflict_cam``
     - One line address per tracker, line chains and three search ports (write
       insert, read insert, snoop).
     - 256 x 42-bit CAM, chain links, head bits
   * - ``tcb_csr``
     - APB register file, stream map, error log, stream error bits and
       counters.
     - Registers
   * - ``tcb_ram_1r1w``
     - RAM wrapper with a behavioural model for simulation.
     -
   * - ``tcb_rd_tracker``
     - 128 read trackers: speculative ReadShared, replay, fence wait, R in
       per-ID order, CleanEvict. Not built yet.
     - Per-entry state, fence tag, ID predecessor
   * - ``tcb_atomic``
     - Operand buffer, ALU, execution in the line buffer, old value to R. Not
       built yet.
     - Operand and result buffer (8)
   * - ``tcb_progress``
     - Loss counters and ordered mode per stream. Not built yet.
     - 64 counters and exit marks
   * - ``tcb_qos_arb``
     - Tracker reservations per class and acquire arbitration with the
       latency slot table. Not built yet.
     - Slot pointer, round-robin pointers, class counters

Shared widths and encodings are in ``rtl/tcb_defines.vh``. The tracker counts
and the stream count are parameters of ``tcb_iocb``.

.. list-table:: Builds
   :header-rows: 1
   :widths: 20 16 16 16 32

   * - Build
     - Write trackers
     - Read trackers
     - Streams
     - Use
   * - Release
     - 128
     - 128
     - 64
     - Simulation, synthesis, the throughput and latency targets
   * - Layout
     - 32
     - 32
     - 64
     - Place and route
   * - Formal
     - 4
     - 4
     - 64
     - Proofs of commit order and snoop bound


Write path
==========

Ingress and allocation
----------------------

AW passes through a two-entry skid buffer, whose ready comes from a register.
The stream map gives the stream of AWID at the port in the handshake cycle, and
the refusal checks are made there too. The split logic then walks the burst one
beat at a time and starts a line op whenever a beat enters a new line, so a 4 KB
crossing needs no special case. Each line op is offered to the write tracker
array on the allocation handshake. It is offered only when its stream's ring has
space and its burst holds a burst table entry. At most 16 line ops are allocated
ahead of their W data. The per-stream flag that tells the read path an AW still
has line ops to allocate rises in the cycle after the AW handshake and falls in
the cycle after the last line op is allocated.

The write tracker array presents a free index from registered state. In the
cycle in which the allocation fires, the same index and line address are
appended to the stream's ring and inserted into the CAM. One line op is
allocated per cycle. An allocation that waits for a tracker stays visible to
the tracker array, which ends combining windows early to free trackers.

W beats are accepted only for line ops that have a tracker. A beat is written
into the tracker's line buffer slot in its accept cycle, under its lane-masked
strobes, and the tracker's byte mask is the union of those strobes. One cycle
after the last beat has landed, ingress reports the line complete with its
mask, even when the mask is empty. A refused burst takes no tracker, and
ingress accepts and drops its W beats.

Write tracker states
--------------------

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - State
     - Meaning
   * - ALLOC
     - W beats arriving.
   * - READY
     - Data complete. The tracker waits to be head of its line and to be
       picked for an acquire.
   * - ACQ
     - ClaimUnique (full mask) or ReadUnique (partial mask) outstanding.
   * - HELD
     - Ownership held, after Grant or after the fill data has landed under the
       inverse byte mask. A snoop in this state takes the line (a loss) and the
       tracker goes back to READY.
   * - COMMITTED
     - Visible. The combining window runs.
   * - WBP
     - WriteBack sent with its data, waiting for WbAck.
   * - FAILED
     - Failed. Retires in stream order with SLVERR, releases any line it holds
       with CleanEvict.
   * - QUAR
     - Timed out and quarantined until the late response.

A tracker returns to the free pool when its line is released (WbAck, hand-over
to an inheriting write, snoop or CleanEvict) and its ring entry has been passed.
This keeps a ring entry from ever naming a reused tracker.

Acquire sources
---------------

Two sources feed the write acquire slot. The issue head of each stream walks the
ring in order and passes entries that need no acquire (not head, non-snooped,
failed or inheriting). The re-acquire set holds trackers that need an acquire
after the issue pointer has passed them, either because they became head later
or because a snoop took their line. The issue pointer never passes an entry
whose data is not complete unless that entry needs no acquire. One acquire is
handed to the fabric interface per cycle, which then owns it until its answer.

Commit
------

A non-relaxed write commits in the cycle in which it is at its stream's commit
pointer, holds ownership and has its data. A relaxed write commits as soon as it
holds ownership and data. In the commit cycle the tracker may also report its
entry done, so the commit pointer advances at the same clock edge and a run of
held lines commits at one line per cycle. A non-snooped write sends
WriteNoSnoop when it reaches its commit point and counts as committed when its
NsComp arrives.

Each line op retires once, committed or failed, and the burst table returns B
when every line op of the burst has retired.

Window and WriteBack
--------------------

A committed line stays in the tracker for ``WINDOW`` cycles. The window ends
early when an allocation waits for a tracker, when an op that will not inherit
links behind the line, or while ``CTRL.DRAIN`` is set. The tracker then sends
WriteBack on the write release slot, with the data read from its slot, and stays
in the CAM as write-back pending, answering snoops with its data, until the
WbAck.


Line chains and inheritance
===========================

The bridge is one agent to the home, so at most one tracker per line holds or
requests fabric state. That tracker is the line's head. The CAM keeps a chain
per line in allocation order. An insert in cycle *t* returns its link in cycle
*t*\ +3, either "head at once" or the tracker it links behind, and the entry is
in the table from *t*\ +3. Inserts that are still in the CAM pipeline are
bypassed, so an insert never misses an older allocation to the same line. A read
insert and a write insert to one line in the same cycle link the read behind
the write. Removal happens only at the head. When the head leaves in cycle *L*,
the successor is head and the leaving entry is invalid from *L*\ +1, and the
index may be inserted again from *L*\ +1. An insert whose line had no chain, or
whose last entry left while the insert resolved, becomes head.

The CAM requires ``NUM_WT`` equal to ``NUM_RT`` and a power of two. At 128/128
Yosys with ABC estimates it at about 99,000 cells, with a worst flop-to-flop
path of 0.97 ns at the slow corner before wires.

A write B that links behind a write A does not acquire. At B's commit point (B
oldest if non-relaxed, data complete, A committed and still holding), A's slot
is read and written into B's slot under the inverse of B's mask. The copy read
happens in cycle *t* and the write lands in cycle *t*\ +2. At the end of the
landing cycle B becomes head and committed, its window restarts, and A is
released without WriteBack. Until then A stays head and answers snoops with its
own data. A snoop that decides in the landing cycle is forwarded to B and reads
B's slot in the next cycle, when the copy is visible. A snoop that takes the
line from A before the landing cycle cancels the copy, and B acquires for itself
once A has left. A is never written back while its copy is in flight.
Same-stream writes merge this way, and writes of different streams are
serialized the same way.

Reads, non-snooped ops and atomics that link behind a write end its window and
wait for its release. Any op behind a read waits for the read's CleanEvict. A
chain never has two acquires in flight.


Ordering engine
===============

Each stream owns a circular region of the ring pool, described by a context of
base, size (a power of two from 1 to 256), allocate pointer, issue pointer and
commit pointer. This is the circular buffer context with separate start and end
pointers of "A Predictable Communication Assist", section 2, with a third
pointer added for issue. Reset splits the pool evenly. With a share of
``RING_ENTRIES`` / ``NUM_STREAMS`` entries, stream *s* starts at *s* times the
share and gets the largest power of two that fits the share, at most 8. In
every build this gives stream *s* the 8 entries from 8\ *s*.

The pool holds 512 tracker indices of 7 bits in flops, with one write port for
appends and two read ports, one to refill the issue heads and one to refill the
commit heads. Each read port is shared round robin by the streams, and the
grant and the pool address are registered before the pool is read, so a refill
lands two cycles after its grant. To cover that latency the engine keeps three
entries per side in registers (the entry at the pointer and the two after it),
so the pointer can pass one entry per cycle per stream. The ordering engine
testbench measures 1.0 passes per cycle for one stream. An append in cycle *t*
shows in the stream's ring space at *t*\ +1, and the space reads zero during
reset. An append to a stream whose head registers already hold every older
entry and have room goes straight into them and reaches the oldest and issue
heads at *t*\ +1. Other entries wait for a refill, up to one round of the
refill arbiter (``NUM_STREAMS`` cycles) under contention. An input that would
let latency-class streams refill first is tied off until the QoS arbiter is
built.

The engine drives a one-hot oldest vector and an issue vector to the trackers.
The fence event of an entry is raised in the cycle in which the commit pointer
passes it, with that tracker index, for the read trackers. When the commit
pointer passes the issue head, it pushes the issue pointer along. In ordered
mode the issue head is offered only while the issue pointer equals the commit
pointer.

A ring context write is applied only if no stream has an entry and no append
happens in that cycle. An applied write restarts the stream's pointers at its
base. The CSR block logs any other context write as ignored.


Fabric interface
================

The fabric interface owns the credit counters of every outbound class and
hands out the bridge's own credits on the inbound channels. Each side has two
latency-class and two bulk acquire queue entries, and a request table that
records every outstanding acquire for resends. An acquire accepted in cycle *t*
leaves at *t*\ +2 or later, latency-class acquires first. A Retry marks it for
resend after the backoff. Every outstanding request has an age counter in
16-cycle ticks that runs through retries. On timeout the interface reports the
tracker once and keeps the transaction tracked, so the late answer still
reaches the tracker.

A release is accepted when a release credit is free, when no CompAck of its
transaction is still owed and, for WriteBack and WriteNoSnoop, when a data-out
credit outside the snoop reserve is free and the line buffer's release read is
free. A release accepted in cycle *t* reads the line buffer in *t*, its flit
leaves at *t*\ +1 and its data flit at *t*\ +2. The releases of a cycle are
placed ahead of its acquires. A response on ``s_rsp`` in cycle *c* reaches the
trackers at *c*\ +1, and data on ``s_dat`` in cycle *c* gives the fill and the
arrival event at *c*\ +1. Responses are routed by transaction ID bit 7 to the
write or read trackers, two per cycle.


Snoop pipeline
==============

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - S1
     - Capture the snoop flit.
   * - S2
     - Present the line address to the CAM snoop port. The CAM registers the
       vector of every entry with that line, corrected for inserts and leaves
       of the same cycle.
   * - S3
     - Decide. AND the vector with the current head bits, which gives at most
       one target. A write tracker target answers at once whether it gives
       data and updates its state at the clock edge. A read tracker target is
       marked for replay and the answer is SnpRespI.
   * - S4
     - Read the target's slot on the write-side read port, if data is due.
   * - S5
     - Hand the response to the fabric interface. The slot data arrives in the
       same cycle.
   * - S6
     - Drive ``m_rsp_snp`` and, for data, ``m_dat``.

A snoop presented in cycle *t* is answered in cycle *t*\ +6. The CAM match
registered in S2 shows the valid entries of the line in the next cycle, so an
entry inserted one cycle before the snoop's S2 or later is not seen. Such an
entry holds no fabric state yet. The pipeline never stalls on the request side,
because it owns the CAM snoop port and the top priority on the write-side read
port, and because the fabric interface hands out a snoop credit only after a
data-out credit and a snoop-response credit are set aside for it. Because the
decide stage uses the current head bits, a head change between S2 and S3 (a
promotion or an inheritance landing) is followed.

At S3 the events on the target tracker have a fixed precedence. A commit whose
condition holds in that cycle comes first, then the snoop, then a Grant, fill
or response arriving in that cycle. A WriteBack send accepted in the same cycle
also takes place. A tracker that answered with data while committed leaves its
chain without WriteBack, and it is not freed before S4 has read its slot.


Line buffer
===========

.. list-table::
   :header-rows: 1
   :widths: 18 41 41

   * - Array
     - Write port, by priority
     - Read port, by priority
   * - Write side
     - Inheritance copies and atomic results (fixed latency), then fills and W
       beats, alternating when both wait
     - Snoop reads, then copy and atomic reads, then WriteBack and
       WriteNoSnoop reads
   * - Read side
     - Read data from the fabric
     - R beats

The slot of a tracker is its index. Each array is a ``tcb_ram_1r1w`` of
128 x 512 bits with a bit-mask write and read data one cycle after the read. A
read and a write of one address in the same cycle return the old data, and the
line buffer never reads and writes one slot in the same cycle, which its
checker asserts. At 128 entries the wrapper maps each array onto eight
``fakeregfile_128x64`` macros side by side, 16 macros for the line buffer. The
request tables of the fabric interface add two more, so the release build has
18 macros. The macro pins are ``rclk``, ``wclk``, ``ren_in``, ``wen_in``,
``raddr_in``, ``waddr_in``, ``wdata_in``, ``wmask_in`` and ``rdata_out``, with
active-high enables. Other sizes, such as the layout build, use a behavioural
array inside the wrapper.

Write-side fills go through a fill buffer of 8 entries. Its space is covered by
the 8 data-in credits, so fabric data is always accepted. A fill that reaches
the line buffer in cycle *c* is written at *c*\ +1 or later, under the inverse
of its tracker's byte mask, so the bytes written from W are kept. Fill done and
the freed entry are signalled together one cycle after the write, and the
fabric interface then returns the credit. Error data is written the same way
and also signals fill done. Read-side data is written into the read array in
its arrival cycle, and its done signal follows one cycle later. A W beat waits
at most one cycle for fills, plus one cycle for each copy write.

A copy read in cycle *t* writes its destination and signals copy done in cycle
*t*\ +2, and reads see the result from *t*\ +3.


Errors and quarantine
=====================

An Error response or error data fails the line op. It retires in stream order
with SLVERR and puts its stream in the error state, in which every younger write
and atomic fails and releases any line it holds with CleanEvict.

A timed-out request fails its line op in the same way. Its tracker is marked
done for the ring, so the commit pointer passes it, but it stays head of its
line with its transaction ID until the late answer. Ops linked behind it fail at
once and leave the chain, with no fabric message, when they become head. This
keeps a lost response from hanging the AXI port without ever putting two
requests for one line on the fabric.


Deadlock freedom
================

The design is deadlock free for four reasons.

* Every wait in the bridge points at an older allocation. A line op waits
  behind the older ops of its line chain, a non-relaxed write waits for the
  older entries of its ring, a read waits for older writes of its stream, and
  responses wait for older responses of their ID. Allocation order is total,
  so the wait graph has no cycle, and the oldest allocation waits only on the
  fabric.
* Snoops and fabric data never wait on the request channel. Snoop credits are
  handed out only with their response resources set aside, fills land in a
  buffer covered by data-in credits, and responses are taken two per cycle
  without a ready. The home can always take a line back from the bridge.
* The oldest write of a stream never gives up ownership. It commits in the
  cycle in which it holds both ownership and data, and a snoop in that cycle
  sees it committed. Younger writes may lose their lines and re-acquire, and
  ordered mode limits how often.
* Reservations keep bulk classes from taking every tracker, so a latency write
  can always allocate. Windows end early when an allocation waits, so held
  trackers return to the pool.

A tracker lost to a missing fabric response stays quarantined. Its ring entry
is passed, so its stream goes on, and only later ops to that line fail.


Protocol models
===============

The fabric protocol and the snoop pipeline were model-checked with rumur before
the tracker and snoop RTL was written.

The message model holds the bridge as one agent, a home directory and one CPU
cache, with up to three writes, one read, two lines and two streams. It checks
single ownership of every line, that every value seen is the latest visible
write, stream order for writes and reads, freedom from deadlock, and that no
agent receives a message its state does not expect. Its guide is "Fabric
protocol model".

The pipeline model follows one line through the six snoop stages clock by
clock, with three chained write trackers, the inheritance copy, the WriteBack
send and the snoop credit reserve. It checks that every snoop is answered once
within 8 cycles with the latest committed value, that a committed write takes
effect once, that a line never has two heads or an unreachable entry, that no
tracker is freed before its snoop read, and that the line can always drain. Its
guide is "Snoop pipeline model".

The rules the models added are part of the interface specification. One of
them is placed differently in the RTL. The message model puts a stream in the
error state when the failure is detected, and the RTL does so when the failed
write retires at the commit pointer. Only relaxed writes can commit in between,
and they may pass the failed write anyway, so the later point keeps every
property the model checks.


Budgets
=======

.. list-table::
   :header-rows: 1
   :widths: 24 14 62

   * - Target
     - Figure
     - How the design meets it
   * - Ordered full-line writes, one stream, Grant after 80 cycles
     - at least 0.9 lines per cycle
     - A tracker lives about 15 cycles (allocation, W beat, CAM link, issue)
       plus 80 (Grant) plus 4 (commit, window ended by allocation pressure,
       WriteBack sent) plus 20 (WbAck), so 119 cycles. With 124 trackers left
       to bulk classes, 124 / 119 gives 1.04 lines per cycle. Each line needs
       one acquire, one release, one CompAck, two responses and one data-out
       flit, which fit the write-side slots. The 2R1W ring pool lets the
       commit pointer pass one entry per cycle.
   * - Reads at 100-cycle memory latency
     - at least 0.9 lines per cycle
     - A read tracker lives about 10 + 100 + 6 = 116 cycles, and 124 / 116
       gives 1.07 lines per cycle. The 8 data-in credits carry one flit per
       cycle while the credit loop is at most 8 cycles.
   * - Writes and reads together
     - one line per cycle each
     - Separate write-side and read-side acquire, release and CompAck slots,
       two responses per cycle, and credit returns carried as counts.
   * - Latency-class write under bulk load
     - committed at most 120 cycles after its last W beat
     - 1 (W port) + 3 (line complete) + 8 (slot table) + 3 (latency acquires
       ahead, class 3 capped at 4 trackers) + 2 (send) + 80 (Grant) + 3
       (response, commit) = 100 cycles. Two acquire credits are held back for
       the latency class, so it never waits for bulk credits. The bound holds
       for a line that no other stream holds, with the stream's older writes
       committed and an acquire that the home does not refuse.
   * - Snoop answer
     - at most 8 cycles
     - Six stages with resources set aside before admission. The remaining 2
       cycles cover a snoop that must wait for an atomic's result write to
       land.

The latency-class bound uses the slot table, a fixed-cycle round-robin service
with backpressure in place of a handshake, after "A Predictable Communication
Assist", section 3. It advances one slot per cycle, so a latency acquire waits
at most 8 cycles for its slot. Latency acquires win over bulk acquires in every
cycle, and the stream named in the current slot wins among them.

The target runs use a home model that grants in 80 cycles, returns read data in
100 cycles, acknowledges WriteBack within 20 cycles, accepts every request and
returns credits within 4 cycles. They resize the stream's ring to 128 entries
and give the bridge at least 16 credits of every class. The read and latency
targets depend on the read tracker and the QoS arbiter, which are not built
yet.

At 128/128 the design is estimated at about 250,000 cells, mostly the CAM
(about 99,000), the tracker arrays and the 512-bit data multiplexers. At
2.22 ns a 64-bit add or a 128-bit compare fits in one stage, and the CAM
compare has its own stage.
