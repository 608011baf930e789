===========================
Turnings-IOCB architecture
===========================

Turnings-IOCB turns AXI4 bursts into 64-byte line operations, holds unique
ownership of many lines at once, and commits the writes of each stream in order.
A write line lives in a write tracker from the cycle it is allocated until its
WriteBack is acknowledged and its stream's commit pointer has passed it. A read
line lives in a read tracker until its last R beat has been issued and it has
left its line chain. Trackers exchange data only through the line buffer, and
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
     - Accepts AW, W and AR, looks up the streams in the stream map it holds,
       splits bursts into line ops, writes W beats into the line buffer,
       refuses malformed bursts, takes the fence of each AR, and returns B in
       per-ID order from its burst table.
     - Stream map (256 entries), skid buffers, AR buffer, write and read split
       state, last write of each stream, burst table (``NUM_WT`` entries)
   * - ``tcb_wr_tracker``
     - 128 write trackers: acquire, fill, commit, combining window,
       WriteBack, re-acquire after a loss, inheritance, hand-off of atomic
       execution, failure and quarantine. Drives the fence events.
     - Per-entry state, byte mask, window deadline
   * - ``tcb_line_buffer``
     - Write-side and read-side data arrays with bit-mask writes, the fill
       buffer and the port arbitration.
     - Two 128 x 512-bit arrays, fill buffer (8)
   * - ``tcb_order``
     - One ring of write tracker indices per stream with allocate, issue and
       commit pointers. Drives the oldest and issue vectors.
     - 512-entry 2R1W ring pool, 64 contexts
   * - ``tcb_fabric_if``
     - Flit formatting, credits, acquire retry with backoff, per-request age
       and timeout, response routing and CompAck.
     - Credit counters, acquire queues, two 128 x 64-bit request tables,
       4-bit ages and one prescaler
   * - ``tcb_snoop``
     - Snoop pipeline of six register stages. The response leaves in a
       seventh, in the fabric interface.
     - Pipeline registers
   * - ``tcb_conflict_cam``
     - One line address per tracker, line chains and three search ports (write
       insert, read insert, snoop).
     - 256 x 42-bit CAM, chain links, head bits
   * - ``tcb_csr``
     - APB register file, error log, stream error bits and counters. It
       passes ``STREAM_MAP`` writes to the map in ``tcb_ingress`` in the
       access cycle and reads the map back through the same port.
     - Registers
   * - ``tcb_ram_1r1w``
     - RAM wrapper that maps an array onto register file macros, or onto
       flops when it is small.
     -
   * - ``tcb_rd_tracker``
     - 128 read trackers: ReadShared without waiting for the fence, replay,
       fence wait for non-snooped reads, CleanEvict, failure and quarantine.
     - Per-entry state, fence index, next line op link
   * - ``tcb_rd_return``
     - Keeps the R order per ID for reads, refused ARs and atomics, and drives
       the R channel from the read-side line buffer.
     - R order table (``NUM_RT`` entries), line op and beat stages, R output
       queue (3)
   * - ``tcb_atomic``
     - Operand buffer, ALU, execution on the write-side line buffer port at
       commit, old value to the R return unit.
     - Operand buffer (8 x 256 bits and location decode), two pipeline stages
   * - ``tcb_progress``
     - Loss counters, exit marks and ordered mode per stream.
     - 64 counters, marks and ordered bits
   * - ``tcb_qos_arb``
     - Tracker reservations per class and acquire arbitration with the
       latency slot table, for both sides.
     - Class allow registers, slot pointer, latency age queues (8 per side),
       bulk candidates and round-robin pointers

Shared widths and encodings are in ``rtl/tcb_defines.vh``. The tracker counts
and the stream count are parameters of ``tcb_iocb``. The rule of latency first
with one bulk turn after a run of latency picks is kept by one module,
``tcb_turn_count``, in the ring refill arbiter (a run of 3), the write-side
CompAck pick and the report pick (4 each).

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
     - 4
     - Proofs of commit order and snoop bound


Write path
==========

Ingress and allocation
----------------------

AW passes through a two-entry skid buffer, whose ready comes from a register
and is the only condition on AWREADY, for atomics too. The stream map gives the
stream of AWID at the port in the handshake cycle, and the refusal checks, the
format checks of atomics included, are made there too. Both travel with the AW
through the skid buffer.

An atomic is admitted at the skid buffer's output. A good atomic takes an
operand entry from the atomic unit and an ATOMIC entry in the R order table. A
refused atomic takes a REFUSED entry of one beat through the same atomic port
of the table, flagged as refused, so the AR port carries ARs only. The output
is held while the table has no room, while a good atomic finds no free operand
entry, or while an AR accepted before the atomic still waits for its own R
order entry (see `Read ingress`_). Every AW behind a held atomic waits with it.
An admitted atomic that the split register cannot take yet keeps its operand
entry in a register beside the skid output, so it is admitted once. The opcode
and the operand entry travel with the AW into the split register.

The split register counts the line ops of the burst from its address, size
and length, and offers one line op per cycle, starting a new one on every line
the beats enter, so a 4 KB crossing needs no special case. The W data path
walks the beats of the same burst separately, from its own queue. The split
register therefore frees in the cycle in which the last line op of its burst
is allocated, however many beats are still to come.
Each line op is offered to the write tracker array on the allocation handshake.
It is offered only when its stream's ring has space and its burst holds a burst
table entry. An atomic is one line op that carries its opcode and operand
entry, with the relaxed bit cleared. At most 16 line ops are allocated ahead
of their W data.

The write tracker array presents a free index from registered state. It raises
``s_alloc_ready`` only while a tracker is free and ``class_allow`` holds the
bit of the offered class, so the QoS arbiter decides the reservations. The
array registers the trackers held per class in ``class_held`` and the free
trackers in ``free_count``, both taken from the trackers' valid bits. In the
cycle in which the allocation fires, the same index and line address are
appended to the stream's ring and inserted into the CAM. One line op is
allocated per cycle. An allocation that is refused, for lack of a tracker or
because its class is not allowed, stays visible to the tracker array, which
ends combining windows early to free trackers.

The free index is taken from a tracker whose transaction owes no CompAck
whenever one is free. A tracker that handed its line to a younger write leaves
without a fabric message and can be freed before its CompAck has left. The
fabric interface holds the next acquire of that transaction ID until the
CompAck leaves (see `Fabric interface`_), which takes hundreds of cycles when
the home returns few CompAck credits. The array reads the owed CompAcks on
``ack_due_vec`` and takes a tracker that still owes one only when every free
tracker does. Two find-first trees over the free trackers that owe nothing sit
beside the two over all free trackers, and a select between their results is
the only level this adds before the index register.

W beats are accepted only for line ops that have a tracker. A beat is written
into the tracker's line buffer slot in its accept cycle, under its lane-masked
strobes, and the tracker's byte mask is the union of those strobes. The beat
of an atomic is not written and does not wait for the line buffer. In its
accept cycle the 256-bit half of the beat that AWADDR bit 5 selects is sent to
the atomic's operand entry. One cycle after the last beat has been taken,
ingress reports the line complete with its mask, even when the mask is empty.
The mask of an atomic is always empty, so its tracker acquires with
ReadUnique. A refused burst takes no tracker, and ingress accepts and drops its
W beats.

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
whose data is not complete unless that entry needs no acquire.

Every tracker that wants an acquire from either source shows it in
``acq_req_vec``, with its latency-class bit and its stream. The QoS arbiter
picks one per cycle, and the array captures the pick in its acquire hold
register (``tcb_acq_hold``, the same module in both arrays) while
``acq_pick_ready`` is high. The held tracker is left out of ``acq_req_vec``, so
it cannot be picked twice. Because the arbiter offers its pick from registers,
a pick whose tracker has stopped requesting is dropped at capture. The hold
register offers the acquire to the fabric interface for as long as its tracker
still wants it, and the fabric interface then owns it until its answer.

The hold register loads when it is empty, when its acquire is taken, or when
it holds a bulk acquire that the fabric interface refuses while the arbiter
offers a latency-class pick. In the last case the latency pick replaces the
bulk acquire, and the bulk tracker shows its request again. A held
latency-class acquire is never replaced. The fabric interface keeps no state
for a refused acquire, so nothing has to be undone.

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

Only the oldest burst of each AWID can be ready, so the ready bursts have
distinct IDs. The burst table picks the ready burst whose ID comes first after
the last ID served, wrapping at the top ID, in a tree of four-way nodes that
compare a 9-bit key (a wrap flag and the ID). The picked entry, and the link
of its successor, are cleared in the next cycle from the registered pick.
In that cycle the ready logic passes over the leaving entry and treats its
successor as ready, so one ID can still send a B in every cycle.

Retirement and error reports go to the burst table one per cycle. The report
pick takes latency-class trackers first and goes round robin within each
level. After 4 latency-class reports in a row have passed over a waiting bulk
report, the next pick is bulk. A report is picked in every cycle in which one
waits. Class 3 holds at most its reservation (4 trackers by default), so a
latency-class report waits at most 4 cycles, 3 latency-class reports and one
bulk report. A bulk report waits for at most 5 *B* - 1 picks, where *B* is the
number of bulk reports waiting.

Window and WriteBack
--------------------

A committed line stays in the tracker for ``WINDOW`` cycles. The window ends
early when an allocation waits for a tracker, while fewer than a quarter of the
trackers are free, when an op that will not inherit links behind the line, or
while ``CTRL.DRAIN`` is set. The second rule matters under load, because a
WriteBack frees its tracker only after its WbAck, about 25 cycles later, and
ending the windows only once an allocation waits lets the pool run dry. The tracker then sends
WriteBack on the write release slot, with the data read from its slot, and stays
in the CAM as write-back pending, answering snoops with its data, until the
WbAck.

The window is timed against one 16-bit cycle count that the array shares. At
the commit, or at an inheritance landing, the tracker stores the count plus
``WINDOW`` plus one as its deadline. The window ends when the count reaches the
deadline, and a flag keeps it ended after the count has moved on. This gives
the same end cycle as a counter per tracker for every ``WINDOW`` up to 65,535.

Atomic execution
----------------

An atomic takes a write tracker like any line op and commits like a
non-relaxed write. A tracker asks for the execution grant when its atomic is
oldest, holds its line with the fill landed, and its stream is not in the error
state. The request is taken from registered state, and the array grants the
lowest requesting tracker in the next cycle. No grant is given in the cycle
after an execution, so atomics execute at most every other cycle. The granted
atomic commits once its commit condition holds and ``m_copy_slot_free`` is
high, which is at the earliest two cycles after it has become oldest. That
signal is the line buffer's copy ready as it is with no copy offered, so it is
low only while an earlier atomic still waits for its read, and a snoop read
never holds off the commit. It leaves out the copy valid, which keeps the copy
offer out of the commit path. The commit condition of an atomic takes the
oldest flag of the cycle before, so that the execution read does not wait for
the ordering engine's oldest vector. The grant was asked for with the flag
up, and the flag stays up until the entry passes, so no commit moves, and the
atomic commit checker asserts that both flags give the same commit. A snoop that decides
on an oldest atomic holding its line and data without the grant commits it in
that cycle. The tracker then sends the execution in the next cycle with the
snoop's read of the slot, and the ring entry is passed in the cycle after. In the commit
cycle the tracker sends ``m_aexe_valid`` with its slot and operand entry, and
the atomic unit reports the landing of the new bytes with
``s_aexe_done_valid`` (see `Atomic unit`_).

No inheritance copy is offered while a grant is up, because the copy and the
atomic share one port. From the commit to the landing, no WriteBack, copy or
inheritance reads the slot and the tracker is not freed, so a write behind the
atomic inherits only after the landing. A snoop that decides on the atomic in
or after its commit cycle is answered with data. A snoop before the commit
takes the line, and the atomic re-acquires like any uncommitted write. A failed
atomic retires with SLVERR, and in its retirement cycle the tracker sends
``m_afail_valid`` with the operand entry.


Read path
=========

Read ingress
------------

AR passes through a two-entry buffer whose ready comes from registers. The
stream map gives the stream of ARID at the port in the handshake cycle, and the
refusal checks are made there too. ARREADY is held low while the R order table
has fewer than two free entries, which leaves room for an AR and an atomic
taking entries in one cycle.

ARs and atomics take their R order entries in acceptance order, which fixes
the order of the R channel. Each AR records how many atomics accepted before it
are still unadmitted. It counts an unadmitted atomic in either entry of the
AW skid buffer (its output and its second entry) and an atomic accepted in the
same cycle, but not an atomic at the skid output that was already admitted
and waits for the write split, and the count falls with every admission.
The oldest AR without an entry takes one once its count is zero, which can be
in its handshake cycle or in the cycle of the last such admission, where the
table places the atomic first. While an AR with a zero count has no entry, the
atomic at the skid output waits, because it is younger. The AR buffer keeps
the tag of each entry taken, and an AR leaves the buffer only with its tag.

Each AR records how many AWs must still allocate their last line op before it
may leave the buffer. The count runs up to and including the youngest older AW
of the AR's stream, and AWs of other streams ahead of that one are counted as
well, because AWs leave the write split in order. It covers the write split
register, both entries of the AW skid buffer and an AW accepted in the same
cycle. It counts down each time the write split allocates the last line op of a
burst. The split register is counted only while its AW has a line op left to
allocate, because the register frees with that last allocation. An AR accepted
in the cycle of that allocation has the count-down of the same cycle applied.
Refused AWs are not counted, because they leave the AW skid buffer ahead of the
split register. An atomic that waits at the skid output for its admission is
counted like any other AW. Its admission does not depend on the count, so it
cannot hold the AR forever. The byte mask plays no part in the allocation, so a
burst whose byte mask stays empty counts down like any other. The AR leaves the
buffer only when its count is zero, so its first read line op is allocated at
least two cycles after the last line op of the youngest older write. A refused
AR leaves the buffer without a line op and raises its error report in the next
cycle. It waits one cycle if a refused AW reports in that cycle, so ingress
never reports two refusals at once.

Each AR carries a fence, the write tracker of the youngest write of its stream
that is older than the AR by acceptance and whose entry the commit pointer
has not yet passed. The fence is
taken in the cycle in which the AR's count reaches zero, from the write
tracker that the write split allocates in that cycle, which holds the last
line op of the youngest older AW. An AR whose count is zero at its handshake
has no older AW left in ingress. It reads a table of the last write tracker
allocated in each stream in the next cycle and takes that tracker as its fence
if ``stream_busy`` of its stream is high and the tracker has no fence event in
that cycle. The table read is placed one cycle after the handshake to keep it
off the AR port. No write of the AR's stream can allocate in the handshake
cycle or the next, so the table still holds the youngest older write. AWs
accepted after the AR never become its fence, also when they alone hold
``stream_busy`` high.

The ordering engine registers ``stream_busy`` from its allocation and commit
pointers. In the cycle after the handshake it therefore shows every allocation
and every commit event up to the handshake cycle, and ``fence_vec`` adds the
events of the table read cycle itself. A tracker that passed in the handshake
cycle or earlier is never taken as a fence.

The AR buffer and the read split drop a fence in the cycle of its fence event.
A write tracker is freed only after its fence event, so a fence never names a
tracker that a younger write has taken since. The read split loads the fence
that the AR buffer presents in the cycle the AR moves, which already has that
cycle's fence event applied. For an AR that moves in the cycle after its
handshake, it is the result of that cycle's table read.

The read split takes one AR at a time and offers one line op per cycle to the
read trackers, each with the AR's fence as it stands in that cycle. It counts
the beats left in the burst. A line op holds the beats that fit between its
start and the end of the line, so the first line op of an unaligned or narrow
burst is shorter, and the line op that revisits the first line of a WRAP burst
gets the beats that are left. A FIXED burst, and a WRAP burst whose container
is at most one line, stays one line op. A line op carries the burst's R order
tag and its first and last flags.

Read trackers
-------------

A read line op is allocated when a read tracker is free and either the QoS
arbiter allows its class or the R channel is waiting for that line op (see
`R channel`_). At allocation the tracker records the fence that ingress offers
with the line op (see `Read ingress`_). A fence event of that write in the
allocation cycle is bypassed, so the read then has no fence. The fence opens in
the first later cycle in which ``fence_vec`` shows the write.

A coherent read sends ReadShared as soon as it is head of its line chain, and
its data lands in its slot of the read-side array. The data is in the slot from
the cycle after its arrival, which is the cycle of its fill done. The read is
linearized once its fence is open and its data is in the slot. From then on a
snoop no longer affects its data, also a snoop that decides in the fill done
cycle. It is offered to the R return unit, sends CleanEvict and
leaves the chain when the CleanEvict is accepted. If a snoop takes the line
first, it leaves without CleanEvict. A snoop that arrives while the fence is
still closed drops the data, and the read sends ReadShared again (a replay,
counted in ``CNT_REPLAYS``). A fence event and a snoop in the same cycle count
as an open fence, so the read keeps its data. A non-snooped read waits for its
fence, sends ReadNoSnoop and leaves the chain when its data has landed.

Acquires are picked outside the array in the same way as on the write side.
The array shows its requests with their class and stream, the QoS arbiter gives
the pick, and the same hold register as on the write side keeps it until the
fabric interface takes it.

The R return unit reads the beat count, last flag, error flag and next line op
of a line op from the tracker. The line ops of a burst are allocated one after
another among the read allocations, so each new line op's index is written into
the previous read allocation. A tracker is freed once it has left its chain and
the R return unit has reported its last beat issued, in either order.

.. list-table:: Read tracker states
   :header-rows: 1
   :widths: 16 84

   * - State
     - Meaning
   * - ALLOC
     - Allocated with its fence recorded, waiting for the CAM link.
   * - WAIT
     - Behind an older op of its line, or head and waiting to be picked. A
       non-snooped read also waits here for its fence.
   * - ACQ
     - ReadShared or ReadNoSnoop outstanding.
   * - SHARED
     - A coherent read holds the line while its fence is closed. A snoop drops
       the data and the read goes back to WAIT.
   * - LIN
     - Fence open and data in the slot. Offered to R. Sends CleanEvict, or
       leaves without it after a snoop. A non-snooped read leaves at once.
   * - FAILED
     - Error response, error data or failure behind a quarantined head.
       Offered to R with an error, and leaves the chain as head with no
       message.
   * - QUAR
     - Timed out. Failed toward R, and head of its line until the late
       answer, which it releases with CleanEvict if it is OK data of a
       ReadShared.

R order table
-------------

The table in ``tcb_rd_return`` has one entry per outstanding read burst,
refused AR or atomic. Every entry holds its ID and a flag that marks the
youngest entry of that ID. A new entry compares its ID with the flagged live
entries, links behind the one that matches unless it leaves in the same cycle,
and takes the flag over. An AR takes the lowest free entry and an atomic AW the
highest, so both can be taken in one cycle. The AR then links behind the
atomic when the IDs are equal, and only the AR keeps the flag.

The allocation handshake of a first line op records the read tracker of the
burst. A burst is offered to the R channel while it is the oldest of its ID. A
burst leaves the table when its last line op moves to the beat stage, and the
next burst of its ID is offered from the following cycle.
A read is offered once its first line op is ready in the read tracker, a
refused AR at once, and an atomic once its operand entry holds the old value or
has failed. The offers are registered per read tracker and per entry and picked
round robin. When a burst leaves in a cycle in which the round robin has no
offer, its successor goes straight to the line op stage if it is ready. One-beat
bursts of one ID then follow each other on R without an idle cycle.

R channel
---------

The R channel has two stages ahead of a three-entry output queue. The line op
stage holds the read tracker of the next line op and reads its beat count,
error, last flag and successor through the tracker lookup port. When the line
op is ready and the beat stage frees, the line op moves on, and the line op
stage takes the successor, or the next burst after the last line op. If the
successor is not allocated yet, the stage waits for the allocation handshake
with the burst's tag, and ingress marks that line op so that it is allocated
even when the class reservations would refuse it. The burst waiting for it
holds the R channel, and the tracker freed by its previous line op lets the
waiting line op allocate, so reservations cannot deadlock a long burst.

That tracker may not free. A quarantined read tracker stays allocated after
its SLVERR beats, and so does a read that failed behind a quarantined op until
that op leaves the chain. If every other read tracker then holds a read that
waits for R, the waiting burst holds R for ever. The read tracker array
therefore exports a flag, registered from next-cycle state, that is high while
any of its trackers is held by a quarantine in this way. When the line op
stage waits for an allocation, the free count is zero and the flag is high,
the burst moves to a park register, and in the same cycle the stage takes the
next burst from the R order table. The order table clears a burst's offer when
the stage takes it, so a parked burst is not offered again, and the later
bursts of its ID wait for it as before. The park register catches the
allocation handshake of the burst's next line op by its R tag, also in the
cycle of the park, and ``m_rcur_valid`` names the parked burst while it waits.
At the first burst boundary after the allocation, the parked burst returns to
the line op stage ahead of the order table and waits there for the line op's
data as usual.

The parked burst does not wait for the data before it returns, because a
burst that began after the allocation could be partly allocated itself and
then wait for a tracker while the park register is full. One park register is
enough. Read line ops are allocated one AR at a time in acceptance order, so
until the parked burst's next line op is allocated, every other burst with an
allocated line op is fully allocated and never waits for an allocation. From
the cycle after the allocation, no burst begins before the parked one returns.
While no tracker is held by a quarantine, the flag is low, no burst is parked,
and the R channel has the same timing as without the park register.

The beat stage issues one beat per cycle while the queue has room for the beat
and for the beat in flight. A good read beat reads the tracker's slot of the
read-side array, and its data arrives in the next cycle. A failed line op and a
refused AR give zero data and SLVERR without a read. An atomic beat takes the
old value of its operand entry in the cycle after the issue. The done of a line
op, or of an operand entry, is signalled in the cycle after its last beat was
issued, when its data is already in the queue, and does not wait for RREADY.
The queue drives R from its first entry, so RVALID comes from a register.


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


Atomic unit
===========

``tcb_atomic`` holds the operands of up to 8 atomics and executes each atomic
in the line buffer when its write tracker commits it.

The unit offers its lowest free operand entry to ingress, which takes it with
an atomic AW that is not refused (see `Ingress and allocation`_). The entry
records the opcode and, decoded from AWSIZE and the line offset, the 32-byte
half of the line that holds the location, the location's byte mask in that
half, the add width and the distance from the compare value to the swap value.
The operand half of the W beat is stored in the entry when ingress takes the
beat.

In the commit cycle *t* (see `Atomic execution`_) the unit offers the read of
the slot on the copy port. The read goes in *t* unless a snoop reads another
slot. Such an execution waits in a hold register and is offered again every
cycle until the read port is free or a snoop reads its slot, and that snoop
read is then also the atomic's read. An execution offered together with a
snoop read of its own slot goes ahead of a held one. In the read cycle *r* the
unit takes the operand, the swap value moved down onto the location, and the
mask from the entry. It computes in *r*\ +1 on the array output and writes the
new bytes in *r*\ +2 under the location mask, with the copy's priority on the
write port. The landing is signalled to the write tracker in *r*\ +2, and
reads from *r*\ +3 find the result in the array. The old value of the
location is written over the operand at the end of *r*\ +1.

.. list-table:: ALU operations
   :header-rows: 1
   :widths: 24 76

   * - Operation
     - New bytes
   * - Fetch-add, 4 or 8 bytes
     - Old value plus operand, wrapping. The half line is added in four 64-bit
       lanes of carry-select adders, and a 4-byte add stops the carry at the
       middle of the lane.
   * - Swap
     - The operand.
   * - Compare-and-swap, 4, 8 or 16 bytes
     - The swap value if the location equals the compare value. Otherwise the
       old bytes are written back unchanged.

A failed atomic marks its entry failed and does not touch the line buffer. The R
return unit sees an entry in ``s_aret_ready_vec`` once it has landed or failed,
reads it by index, and frees it with ``m_aret_done_valid``. The data is the old
value in the location's lanes with every other lane zero, or zero with
``aret_err`` for a failure. An entry is freed only once its W beat has also
arrived, because a failed atomic can return before its operand, and a late W
beat must not land in a reused entry.

While an execution waits, the line buffer keeps ``m_copy_ready`` low.
Back-to-back snoop reads of other lines can delay a committed atomic's read,
its landing and every copy, but not the answer to a snoop of the atomic's
line.

The ALU is about 1.55 ns of logic at the slow corner after the area recovery
of the estimate flow, so it fits the 2.22 ns stage behind the register file
macro's clock-to-output.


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

The pool holds 512 entries in flops, each a 7-bit tracker index and the
latency-class bit of its write, with one write port for appends and two read
ports, one to refill the issue heads and one to refill the commit heads. Each
read port has its own refill arbiter (see `Refill arbitration`_), and the
grant and the pool address are registered before the pool is read, so a refill
lands two cycles after its grant. To cover that latency the engine keeps three
entries per side in registers (the entry at the pointer and the two after it),
so the pointer can pass one entry per cycle per stream. The ordering engine
testbench measures 1.0 passes per cycle for one stream. An append in cycle *t*
to a stream whose head registers already hold every older entry and have room
goes straight into them and reaches the oldest and issue heads at *t*\ +1.
Other entries wait for a refill. A latency write whose stream's older writes
have committed goes straight into the head registers and never waits for a
refill.

A stream has ring space while its occupancy (allocate pointer minus commit
pointer, modulo 512) is below its size. The ring space is a register per
stream, loaded with the space that the pointers and size of the next cycle
give, so an append, a pass or a context write in cycle *t* shows in it at
*t*\ +1. Because the append and the context write arrive late in the cycle,
they only select among spaces compared from registers. The register is reset
to the space of the reset layout and the output is gated with ``rst_n``, so
the space reads zero during reset and one in the first cycle after it.

The engine drives a one-hot oldest vector and an issue vector to the trackers.
The fence event of an entry is raised in the cycle in which the commit pointer
passes it, with that tracker index, for ingress and the read trackers. The
write tracker raises it as the AND of the oldest vector and its pass vector, so
that the path from the oldest vector through the pass logic reaches the read
trackers without going back through the engine. The engine forms the same
vector on an output that the bridge leaves unconnected, for its checker and
formal proofs. When the commit pointer passes the issue head, it pushes the
issue pointer along. In ordered mode the issue head is offered only while the
issue pointer equals the commit pointer.

A ring context write is applied only if no stream has an entry and no append
happens in that cycle. An applied write restarts the stream's pointers at its
base. The CSR block logs any other context write as ignored.

The engine exports the allocate and commit pointers of every stream, 9 bits
each, to the progress monitor.

Refill arbitration
------------------

A stream is urgent while it holds an uncommitted latency-class write, that is
while at least one entry between its commit and allocate pointers belongs to a
class 3 write. Each stream counts these entries. The count rises at the append
of a class 3 write and falls when the commit pointer passes one, so a write
that fails and retires is counted out like one that commits. Reset and an
applied ring context write clear it. The urgent bit is registered from the
next count, so a stream is urgent from the cycle after the append to the cycle
after the pass, and both arbiters take their urgent inputs from flops. The
commit head registers carry the latency bit of each entry, which tells the
count what the commit pointer passes.

Each arbiter keeps two round-robin pointers. While any requesting stream is
urgent, the grant goes round robin among the urgent requesters. After three
urgent grants in a row, the next grant goes round robin over every requester,
urgent or not, with the second pointer, so the streams that are not urgent
still move forward. Without urgent requests every grant is of this second kind,
and the arbiter is a plain round robin. A refill request stands until it is
granted, and its bound counts from the first cycle in which the arbiter sees
it, that cycle included.

.. list-table:: Refill grant bounds at 64 streams
   :header-rows: 1
   :widths: 60 40

   * - Request
     - Granted within
   * - Urgent, while no other stream is urgent and requesting
     - 2 cycles
   * - Urgent, while the same one other stream is urgent and requesting
     - 3 cycles
   * - Any, while no request is urgent
     - ``NUM_STREAMS`` cycles (64)
   * - Any
     - 4 × ``NUM_STREAMS`` cycles (256)

The last bound holds because at most three urgent grants come between two
round-robin grants over every requester, and a request waits for at most
``NUM_STREAMS`` - 1 of those to go to other streams. It holds as well for a
stream that becomes urgent or stops being urgent while it waits. With more
urgent streams, an urgent request waits for the others in turn and for a
round-robin grant after every three of theirs. The entry at a commit pointer
therefore shows as oldest within ``NUM_STREAMS`` + 3 cycles while no stream is
urgent and within 4 × ``NUM_STREAMS`` + 3 cycles otherwise, counting the
request register and the two-cycle refill.


Progress monitor
================

``tcb_progress`` keeps, for each stream, an 8-bit saturating loss count, an
ordered bit and a 9-bit exit mark. A loss reported by the write tracker is
counted against its stream unless the stream is in ordered mode. The first
loss after a clear saves the stream's allocate pointer as the mark. When the
count reaches ``LOSS_THRESHOLD``, the stream enters ordered mode, saves its
allocate pointer again and raises ``ev_ordered`` for one cycle.

The mark is passed when it no longer lies among the entries that are allocated
and not committed, that is when (mark - commit) mod 512 is zero or larger than
(alloc - commit) mod 512. The count then clears and the stream leaves ordered
mode. A loss in the same cycle counts as the first after the clear. Because the
test looks at the span, a ring context write that restarts the pointers at zero
also ends any mark. The pointers come straight from the ordering engine's
registers, and the ordered bits are registered, so the trackers and the
ordering engine see a change in the cycle after the loss or the pass.


Fabric interface
================

The fabric interface owns the credit counters of every outbound class and
hands out the bridge's own credits on the inbound channels. Each side has two
latency-class and two bulk acquire queue entries, and a request table that
records every outstanding acquire for resends. An acquire accepted in cycle *t*
leaves at *t*\ +2 or later, latency-class acquires first. A Retry marks it for
resend after the backoff. When both sides offer an acquire of the same class
and one credit is left for that class, the side that lost the last such
contest sends. When the sides offer acquires of different classes, the
latency-class acquire is sent first and the turn does not pass. The bulk
acquire then needs more than ``CREDIT_RESERVE`` credits beyond the one just
taken, so two acquires never leave on one credit. A side offers an acquire
only when nothing but credits holds it back. The next resend is loaded from
the request table in the cycle after the last resend of its side leaves, and
the side offers no resend during the load. An acquire whose transaction still
owes a CompAck is refused at the queue. Neither takes part in a contest, so the
turn stays where it was. Every outstanding request has a 4-bit age that starts
at its first flit and runs through retries. All ages count the ticks of one
shared prescaler, which cuts ``TIMEOUT`` into eight periods. The first tick
after a request's first flit ends a partial period, so it is not counted
toward the timeout. On timeout
the interface reports the tracker once and keeps the transaction tracked, so
the late answer still reaches the tracker.

A release is accepted when a release credit is free, when no CompAck of its
transaction is still owed and, for WriteBack and WriteNoSnoop, when a data-out
credit outside the snoop reserve is free and the line buffer's release read is
free. A release accepted in cycle *t* reads the line buffer in *t*, its flit
leaves at *t*\ +1 and its data flit at *t*\ +2. The two release slots, and
the two CompAck slots, take turns for a last credit in the same way, and a
release that cannot be accepted for another reason keeps its turn. The
releases of a cycle are placed ahead of its acquires. A response on ``s_rsp``
in cycle *c* reaches the trackers at *c*\ +1, and data on ``s_dat`` in cycle
*c* gives the fill and the arrival event at *c*\ +1. Responses are routed by
transaction ID bit 7 to the write or read trackers, two per cycle.

Every Grant and every coherent OK data flit sets an owed CompAck bit for its
tracker, and each CompAck slot sends one owed CompAck per cycle while a CompAck
credit is free. The interface records the latency bit of each write-side
acquire as its flit leaves and keeps a second owed vector for latency-class
transactions. The bit is taken from the acquire and not from the tracker,
because a tracker can be freed and allocated to another class before its
CompAck leaves. While a latency-class acquire is held because its
transaction still owes a CompAck, that CompAck is raised to the latency level.
This covers a write tracker that was allocated while every free tracker owed
a CompAck. Because a transaction owes at most one CompAck and the held
acquire belongs to a latency-class tracker, the latency level holds no more
than one raised CompAck per class 3 tracker. Only the order of the write-side
sends changes. The write-side pick takes latency-class CompAcks first, round
robin within each level, and after 4 latency-class CompAcks in a row have
passed over an owed bulk CompAck, the next send is bulk. With class 3 at its
reservation of 4 trackers, a latency-class CompAck waits for at most 4 sends
(3 latency-class and one bulk), so it leaves at most 7 cycles after its Grant
while credits are free. A bulk CompAck waits for at most 5 *B* - 1 sends, where
*B* is the number of bulk CompAcks sent up to and including its own. Bulk
CompAcks go round robin by tracker, so every other tracker sends at most one
ahead of it, and *B* is at most the number of write trackers, so the wait is
at most 639 sends at 128 trackers. Bulk
CompAcks owed after it can count in *B*, so the number owed when it became
owed does not bound its wait. The read-side slot picks round robin
over its own owed bits and has no levels, because read data goes to the R
channel without waiting for its CompAck.

The write-side owed bits, with the Grants and data taken in the current cycle
included, go to the write tracker array as ``ack_due_w``. They are the bits
that hold an acquire back, and the allocation sees a tracker as owing from the
cycle its answer reaches it. The vector is formed from registers and the
registered response inputs and adds no path from a port.


QoS arbiter
===========

``tcb_qos_arb`` sits beside the two tracker arrays. For each side it decides
which classes may take a tracker and whose acquire goes next. It holds no
per-line state. The rules you see at the ports are in "Turnings-IOCB
interface", section "Quality of service".

The reservation block of each side counts the allocation of the current cycle
as already held, computes the allow of every class and registers it. Both
tracker arrays take ``free_count`` and ``class_held`` from their trackers'
next-cycle state, with an allocation counted under its class, so the counts
hold every allocation before the current cycle and the result is exact. A
tracker freed in cycle *t* is counted free from *t*\ +1 and reaches the allow
in *t*\ +2.

Each tracker array exports its acquire requests, leaving out the entry in its
hold register, with the latency bit and stream of every tracker. It reports on
``acq_pick_take`` when the hold register loads, also when it drops a stale pick
(see `Acquire sources`_). The pick is offered from registers.

The slot table is a fixed-cycle service after "A Predictable Communication
Assist", section 3, where the memory arbiter visits each buffer context in turn
in the same number of cycles every time. The slot pointer advances one slot
per cycle whether or not an acquire is sent, and the slot it reaches is
registered, so a latency acquire waits at most 8 cycles for its stream's slot.
Latency-class acquires enter an 8-entry age queue in the cycle after their
request, one per cycle. An entry leaves when its pick is taken or its request
drops. The pick is the oldest queued tracker of the current slot's stream,
else the oldest queued tracker. Searching 8 entries instead of 128 keeps this
cheap, and it is enough because class 3 holds at most its reservation.

The bulk pick has two stages. The first registers which streams have a bulk
request other than the current candidate. The second chooses the next such
stream after the last one served, then that stream's next tracker after the
last tracker served, and loads it as the candidate. The candidate stays until
it is taken or its request drops, and the pointers move only when a candidate
is loaded. If the candidate's request drops, the stream choice restarts from
the pointer that chose it, so that stream keeps its turn when it has another
request. A waiting stream therefore sees at most one turn of each other
stream, plus the candidate chosen before its request was seen.

A bulk acquire in a hold register that the fabric interface refuses gives way
to a latency pick (see `Acquire sources`_). The arbiter sees a take of the
latency pick, and the bulk tracker requests again.

.. list-table:: QoS arbiter at 128/128 trackers
   :header-rows: 1
   :widths: 60 40

   * - Measure
     - Value
   * - Latency class, request to pick
     - 1 cycle
   * - Bulk class, request to pick
     - 2 cycles when idle, then one pick per cycle
   * - Setup slack of the class allow registers
     - +394.6 ps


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
     - The slot data arrives and the line buffer registers it.
   * - S6
     - Hand the response to the fabric interface. The line buffer hands over
       the slot data, with the result of an atomic whose read went with this
       snoop's read merged in.
   * - S7
     - Drive ``m_rsp_snp`` and, for data, ``m_dat``.

A snoop presented in cycle *t* is answered in cycle *t*\ +7. The CAM match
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

A snoop that decides on an atomic from its commit cycle on finds it committed
and reads its slot in S4. If the atomic's read is still waiting, the snoop's
read is also the atomic's read, and the line buffer merges the result in S6,
the cycle in which it is written. The snoop is answered with the new value in
7 cycles like any other. A snoop that decides on an oldest atomic that holds
its line and data but has no execution grant yet finds it committed too. The
snoop commits it, the tracker sends the execution in the next cycle with the
snoop's read of the slot, and the ring entry is passed in the cycle after.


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
       WriteNoSnoop reads. A waiting atomic is read by a snoop read of its
       slot.
   * - Read side
     - Read data from the fabric
     - R beats

The slot of a tracker is its index. Each array is a ``tcb_ram_1r1w`` with one
512-bit line per tracker, a bit-mask write and read data one cycle after the
read. A read and a write of one address in the same cycle return the old data.

The wrapper places every array of more than 4,096 bits in register file
macros of the ASAP7 platform, one macro per 64 bits of width, side by side.
An array of up to 64 words uses ``fakeregfile_64x64`` and one of up to 128
words uses ``fakeregfile_128x64``, with the upper rows unused when the array
is shorter. The 64-word macro is chosen whenever it fits, because it is
smaller (8.36 x 28.0 um against 8.36 x 33.6 um). Arrays of 4,096 bits or less
are flops inside the wrapper, and an array over 4,096 bits that no macro fits
(more than 128 words, or a width that is not a multiple of 64) stops
elaboration. Both macros have the pins ``rclk``, ``wclk``, ``ren_in``,
``wen_in``, ``raddr_in``, ``waddr_in``, ``wdata_in``, ``wmask_in`` and
``rdata_out``, with active-high enables, and differ only in the address width
(6 and 7 bits).

.. list-table:: Register file macros per build
   :header-rows: 1
   :widths: 25 25 25 25

   * - Build
     - Line buffer
     - Fabric interface request tables
     - Total
   * - Release, 128/128
     - 16 ``fakeregfile_128x64``
     - 2 ``fakeregfile_128x64``
     - 18
   * - Layout, 32/32
     - 16 ``fakeregfile_64x64``
     - flops (32 x 64 bits each)
     - 16
   * - Formal, 4/4
     - flops
     - flops
     - 0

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

The atomic read shares the copy port and its pipeline, and the write tracker
offers at most one of them per cycle. The copy ready is low while a snoop reads
and a copy is offered, and while an atomic waits for its read. The atomic
ready is low while a snoop reads another slot. Release data is handed over one
cycle after its read and snoop data two cycles after, so a release read is
refused in the cycle after a snoop read. A release read is also refused while
an atomic read is armed. The write tracker arms it from flops in every cycle
with an execution grant or a snooped commit, and the atomic unit while it
holds an execution, so the release path does not wait for the commit. A grant
that does not commit costs a release read one cycle. An atomic writes its 32-byte result
into both halves of the write data, under a mask that selects the location.
A read of an atomic's slot in the cycle after the atomic's read, or in its
landing cycle, would return the old line, so the data of that read is merged
with the atomic's result held in registers. This applies to snoop, WriteBack and copy reads alike. A read in an
atomic's landing cycle is the only case in which the line buffer reads and
writes one slot in one cycle, and its checker asserts that such a read is
bypassed. The copy done signal does not pulse for atomics.


Errors and quarantine
=====================

An Error response or error data fails the line op. A failed write retires in
stream order with SLVERR and puts its stream in the error state, in which every
younger write and atomic fails and releases any line it holds with CleanEvict.
A failed read is returned on R with SLVERR and zero data and leaves the stream
error state alone.

Each write tracker reads its stream's bit of the error vector and of the
ordered-mode vector through one row and one column decode of its stream, and
registers both bits. The error vector that the trackers see is the CSR register
with the error set of the current cycle added, because the register shows a set
one cycle late. A failed write that retires in cycle *r* sets the error in *r*
and is passed by the commit pointer in *r*. The next write of its stream is
oldest from *r*\ +1, which is also the first cycle in which its registered bit
shows the error, so this rule has no cycle of margin.

A relaxed write can commit up to cycle *r*. An inherited write is judged at its
copy read, and a relaxed write whose copy is read in cycle *r* commits at its
landing in *r*\ +2. The tracker checker asserts that no non-relaxed write or
atomic commits while its stream's register bit is set or a failed write of the
stream retires. It allows a relaxed write to commit, or to have its copy read,
up to two cycles after the retirement cycle.

A timed-out request fails its line op in the same way. A write tracker is
marked done for the ring, so the commit pointer passes it, and a read tracker
is offered to R at once. Either tracker stays head of its line with its
transaction ID until the late answer. Ops linked behind it fail at once and
leave the chain, with no fabric message, when they become head. This keeps a
lost response from hanging the AXI port without ever putting two requests for
one line on the fabric.

Each tracker array walks the failure along its successors, one successor per
cycle. A write tracker records its successor with a read bit, as a read tracker
does, and a successor in the other array is reached through the poison ports in
the table below. An op failed from the other array fails in the same way as one
failed from its own array. A write puts its stream in the error state when it
retires, and a read is offered to R with SLVERR. A failed head leaves its chain
only after its successor has been sent the failure, so the successor cannot
become head and acquire first. An op that links after the head has left is not
failed and acquires as usual. A link returned in the head's leave cycle was
resolved before the leave, so that op is linked behind the head and must fail.

A tracker sees a link only when the CAM returns it. An insert made in cycle
*i* is compared with the table in *i*\ +1, finds its tail and sees the leaves
of *i*\ +2, and returns its link in *i*\ +3. A tracker that picks its leave
in cycle *p* leaves in *p*\ +1. A link that names it in *p* is recorded only
at the end of the pick cycle, and one in *p*\ +1 arrives as it leaves, so in
either case the failure would reach the new successor late or never. These
links belong to inserts made in *p*\ -3 and *p*\ -2. An insert made in
*p*\ -1 resolves in the leave cycle and becomes head, and a later one no
longer finds the tracker in the table.

A chain-failed read or write that has no successor yet therefore picks its
leave only when no insert to its line was made two or three cycles before the
pick. The CAM flags these inserts per entry on ``insert_match_w`` and
``insert_match_r``. An entry is flagged in the resolve stage of an insert
whose compare matched it in the table, and again in the next cycle, in which
the insert returns its link. A linked tracker has been in the table since
before its link, so every insert to its line matches it. The predecessor that
the compare stage bypasses is an insert of the cycle before, which is not yet
linked and cannot pick a leave. Inserts to other lines do not delay the
tracker. An insert to its line links behind it, or behind an op whose link to
it is on its way, so the wait lasts two cycles and then the tracker waits for
its failure to be sent. A tracker that has not failed ignores the flags, so
they change nothing until a request times out.

In the write tracker a copy landing takes the leave port ahead of a picked
leave. A picked leave of a chain-failed write that a landing holds back is
dropped and picked again, because the insert check covers only a leave in the
cycle after the pick.

The leave bound of the interface comes from these stages. A late answer on the
fabric port in cycle *c* reaches the tracker at *c*\ +1, and the quarantine
ends at the next edge. The leave request is up at *c*\ +2, the pick loads the
leave register, and the CAM takes the leave at *c*\ +3. Read data that ends a
quarantine holds the read tracker until its fill done, one cycle more, which
gives the 4 cycles. A tracker that holds a line after its late answer sends its
CompAck first, because the fabric interface holds its release until then, and
then its CleanEvict. The line is let go at the edge after the CleanEvict is
accepted, in the cycle its flit leaves, and the leave follows a cycle later.

When a failed head leaves in cycle *L*, the CAM makes its successor head at
*L*\ +1, and the successor leaves at *L*\ +2 if the failure of its own
successor has already been sent. The walker does not wait for a tracker to be
head, so along a chain linked before the late answer the failures are sent
ahead of the leaves. A send in cycle *P* fails its target at *P*\ +2, while
the sender leaves at *P*\ +2 at the earliest and makes the target head at
*P*\ +3, so the successor always knows of the failure before it is head.

The delays come from three shared resources. Each side leaves one tracker per
cycle through a round-robin pick, so a waiting tracker loses a cycle for every
other leave of its side, and a read tracker waits for at most ``NUM_RT`` - 1 of
them. On the write side a landing takes the leave port first, and a chain-failed
leave that a landing drops is picked again, which costs it a second cycle. Each
side's walker sends one failure per cycle, round robin, so a tracker whose
successor links late waits a cycle for its own send and one for every other
send, of which there are at most one fewer than the trackers of the side. A
tracker without a successor waits two cycles after each insert to its line,
and the op of that insert then fails behind it. The landings and the
allocations to the line have no limit of their own, so no fixed number of
cycles holds for every traffic pattern. The tracker checkers count each of
these delays as it happens and assert the bound for every chain-failed
tracker, counted from the end of its quarantine, from the release of its line,
or from the cycle in which it becomes head.

The CSR block has an error port for each tracker array. It counts every report
of a cycle in ``CNT_ERRORS`` and logs the first by a fixed order: write
trackers, read trackers, ingress, ring context. The ring context report passes
through a register first, because the ordering engine forms it from a write
allocation of the same cycle and it arrives too late for the counter.

.. list-table:: Chain failure and error ports between the trackers and the CSR block
   :header-rows: 1
   :widths: 30 22 8 40

   * - Signal
     - Unit
     - Dir
     - Meaning
   * - ``m_poison_valid``, ``m_poison_idx``
     - ``tcb_wr_tracker``
     - out
     - A timed-out or chain-failed write fails its read successor, given by
       read tracker index.
   * - ``s_poison_valid``, ``s_poison_idx``
     - ``tcb_wr_tracker``
     - in
     - The write tracker behind a failed read, from ``m_poison_*`` of
       ``tcb_rd_tracker``.
   * - ``s_rlink_idx``
     - ``tcb_wr_tracker``
     - in
     - Read tracker of a read link, recorded as the successor of its write
       predecessor.
   * - ``insert_match_w``, ``insert_match_r``
     - ``tcb_conflict_cam``
     - out
     - Entries whose line a write or read insert of two or three cycles
       before matched in the table, while its link is still to come. They
       drive ``insert_match_vec`` of the write and of the read tracker array.
   * - ``m_poison_valid``, ``m_poison_idx``
     - ``tcb_rd_tracker``
     - out
     - A timed-out or chain-failed read fails its write successor, given by
       write tracker index.
   * - ``s_poison_valid``, ``s_poison_idx``
     - ``tcb_rd_tracker``
     - in
     - The read tracker behind a failed write, from ``m_poison_*`` of
       ``tcb_wr_tracker``.
   * - ``s_wtrk_err_*``, ``s_rtrk_err_*``
     - ``tcb_csr``
     - in
     - Error reports of the write trackers and of the read trackers, logged in
       that order.


Deadlock freedom
================

The design is deadlock free for four reasons.

* Every wait in the bridge points at an older allocation. A line op waits
  behind the older ops of its line chain, a non-relaxed write waits for the
  older entries of its ring, a read waits for older writes of its stream, an
  AR or atomic waits for the R order entries of older atomics and ARs, and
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
  ordered mode limits how often. An oldest atomic that holds its line and
  data counts as committed for a snoop before its execution grant.
* Reservations keep bulk classes from taking every tracker, so a latency write
  can always allocate. Windows end early when an allocation waits, so held
  trackers return to the pool. The read line op that the R channel waits for
  is allocated past the reservations, so a burst that has started on R
  finishes unless a quarantine keeps the tracker of its previous line op. In
  that case the burst is parked and gives up R while every read tracker is
  busy, so the reads of other IDs return and free their trackers, and the
  burst finishes after its next line op is allocated.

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

The pipeline model follows one line through the seven snoop stages clock by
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


Formal proofs
=============

``make formal`` runs SymbiYosys at the formal build's sizes: 4 write
trackers, 4 streams and a 32-entry ring pool, with 4 read trackers on the
snoop path. Every property is also a concurrent assertion in a bound
checker, so every simulation that loads the checkers checks it too. The
ordering engine's properties are in ``tcb_order_prop_chk``, the helper
invariants of the inductive proofs in ``tcb_order_inv_chk`` (ordering
engine), ``tcb_wr_inv_chk`` (write tracker array, which also asserts commit
order and the freeing rule) and ``tcb_wr_order_inv_chk`` (both units), and
the snoop bound in ``tcb_snoop_prop_chk``. The three invariant checkers scan
every pair of trackers and every ring position each cycle, so the top-level
build leaves them out. The first two run in the ordering engine and write
tracker unit testbenches, and the third is checked by the proofs alone, as
are the helper invariants of the head bound, which are in its harness. The
target fails on a failed, undecided or timed-out proof and on a missing
tool. With 2 jobs it took 2.2 minutes on a machine loaded about three times
over, and no proof took more than 60 s.

.. list-table::
   :header-rows: 1
   :widths: 16 22 18 44

   * - Proof
     - Units
     - Engine and depth
     - Properties
   * - Commit order
     - ``tcb_order``
     - 1-induction, unbounded
     - The oldest flag and the fence name a tracker only while its own entry
       is at the commit pointer. A live entry stays between the commit and
       allocate pointers and is passed only with its fence. The entries of a
       stream pass in allocation order. Ring space, busy and the context
       write rule.
   * - Issue order
     - ``tcb_order``
     - BMC, 7 cycles
     - An entry is offered once, in allocation order, and in ordered mode
       only at the commit pointer.
   * - Issue order under the append rules
     - ``tcb_order``
     - 1-induction, unbounded
     - The issue order above for every tracker, under the environment of the
       commit proof, with the issue-side invariants of ``tcb_order_inv_chk``.
   * - Head bound
     - ``tcb_order``
     - 1-induction, unbounded
     - The entry at the commit pointer is shown as oldest within
       ``NUM_STREAMS`` + 3 cycles until a latency-class write is appended,
       and within 4 × ``NUM_STREAMS`` + 3 cycles after that. It is also shown
       within ``NUM_STREAMS`` + 3 cycles in any wait during which no stream
       holds a latency-class write.
   * - Head wait reachability
     - ``tcb_order``
     - cover, 40 cycles
     - On fixed input schedules from reset, the longest waits that the head
       bound proof allows are reached: 3 cycles before any latency-class
       write, 5 cycles in a wait after the last one has passed, and 15
       cycles while a stream is urgent.
   * - Commit reachability
     - ``tcb_order``
     - cover, 16 cycles
     - Under the commit proof's assumptions, a fence, a head that waits,
       fences on two streams and back to back, a reused tracker, a wrapped
       ring and a ring resized by a context write are each reached from
       reset.
   * - Write commit once
     - ``tcb_order``, ``tcb_wr_tracker``
     - abc pdr, unbounded
     - No write commits twice. Commits at the commit point, at an
       inheritance landing and at NsComp all count.
   * - Write commit order
     - ``tcb_order``, ``tcb_wr_tracker``
     - 1-induction, unbounded
     - A non-relaxed write never commits while an older non-relaxed write of
       its stream is uncommitted and not failed, and no write commits twice.
       Every kind of commit counts. Every assertion of ``tcb_wr_inv_chk``.
   * - Freeing rule
     - ``tcb_order``, ``tcb_wr_tracker``
     - 1-induction, unbounded
     - A tracker is freed only after its stream's commit pointer has stepped
       past its ring entry, as seen from the pointers alone (review case
       DR-2), and a tracker is appended only while it has no live entry.
       Every assertion of ``tcb_wr_order_inv_chk``.
   * - Snoop bound
     - ``tcb_snoop``, ``tcb_line_buffer``, ``tcb_fabric_rel``
     - k-induction, unbounded
     - Every accepted snoop is answered within 8 cycles under any request
       backpressure, and exactly once. Snoop data leaves with its SnpRespData.
       No flit leaves without a credit, and at most 8 snoop credits are out.

The ordering engine proofs assume what the tracker array and software
guarantee. A tracker is appended only while it has no live entry, to a
stream with ring space, and an append never lands on a pool entry that holds
a live entry of another stream, which is what a region of its own per stream
gives. The commit proof allows any context write, and the bounded proofs keep
every ring inside its stream's share of the pool. The write tracker proof
connects the engine to the array and leaves W completions, links, chain
heads, snoops, picks, readies, control inputs and context writes free. Fabric
responses, data, timeouts, fill and atomic landings and read-side poison are
constrained only as the interface specification and the fabric interface
allow: a response or data flit only for a request outstanding on its ID,
never two for one ID in a cycle, and no timeout in the cycle of its answer.
The snoop proof assumes the home obligations of the interface
specification, and leaves the CAM, the trackers, releases and every
request-side credit free.

The commit proof closes by k-induction of depth 1 over the commit-side
invariants of ``tcb_order_inv_chk``, split into ``order_commit`` and
``order_commit_ring`` (see `Split induction`_). Its base case checks only
the reset state, so the proof rests on the induction step, and the step is
known not to be vacuous. The reachability proof reaches every commit event
above under the same assumptions. The step failed once the invariant
checker's assertions were removed, and it failed on an added assertion that
is false in a reachable state, both before the split. A fault planted in a
copy of the stream context, which lands a commit refill in the slot given by
the count before a pass of the same cycle, has a counterexample from reset
at step 7 and fails both induction steps. Note that
``read_slang`` flattens the design into one module, so a ``chformal``
selection by the checker's module name or by an instance name without the
``dut.`` prefix matches no cell and removes nothing, without a warning.

The head bound closes by induction over its helper invariants. Each commit
refill request has an age, the cycles it has waited for its grant, and a
rank, the number of streams that the round-robin mask of the refill arbiter
puts ahead of it. The age plus four times the rank is at most 12 plus the
arbiter's count of urgent grants in a row, so a request is granted within 16
cycles, and within 4 before any latency-class write. A request rises only
with a ring read landing or two entries buffered, so the wait of an entry at
the commit pointer with an empty head buffer is at least two cycles shorter
than the age of its stream's request. While no stream holds a latency-class
write, every grant goes round robin and the rank of the waiting stream falls
each cycle. The harness also restates the head buffer, ring window
and latency count invariants for its own environment. The entry at the
commit pointer is therefore shown as oldest within 3 cycles before any
latency-class write, within 5 cycles in a wait without a latency-class write
held and within 15 cycles otherwise, against 7 and 19 cycles in `Refill
arbitration`_. The reachability proof reaches each of these waits.

The induction step fails on three faults planted in copies of the refill
arbiter: no round-robin turn after three urgent grants, a round-robin mask
that never moves, and five urgent grants in a row. With the mask that never
moves, a bounded run of the bound alone fails from reset at step 19, which
the earlier bounded proof of 16 cycles could not reach.

Note that the bound harness lets trackers other than the two watched ones be
appended again while live. A stream can then hold more latency-class entries
than its 3-bit count at 4 trackers can hold, and the count wraps, so the
reachability schedule gives a stream at most seven of them. A free input of
a harness must be a port. ``prep`` folds logic on an undriven internal net to
x, and ``setundef`` then turns the enable of every assumption that depends on
it into a free input, without a warning.

Split induction
---------------

One induction step over all three invariant checkers did not return within
15 minutes, nor within 25 minutes with the engine's commit-side invariants
assumed, and abc pdr proved 68 of their 236 assertions in 13 minutes.
The commit proof of the engine alone took up to 7 minutes and timed out at
480 s on a loaded machine. The proofs therefore split the assertions into
groups. Each proof checks its own group in the last step of a depth-1
induction and assumes every other group one cycle late, that is, in the
step before. Together the proofs form the induction step over every
assertion, and each base case starts from reset. A proof may assume a group
in the same cycle only if that group is proved without it.

.. list-table::
   :header-rows: 1
   :widths: 20 16 40 24

   * - Proof
     - Model
     - Checks
     - Assumes
   * - ``order_commit``
     - engine
     - the commit-side invariants of ``tcb_order_inv_chk`` and the commit
       proof's own assertions, less the ring contents (82)
     - the append rules, the rest one cycle late
   * - ``order_commit_ring``
     - engine
     - the ring contents: the window assertion, ``a_live_entry`` and the
       commit head buffers (32)
     - the append rules, the rest one cycle late
   * - ``order_issue_inv``
     - engine
     - the issue-side invariants, less the issue head buffers (29)
     - the append rules, the rest one cycle late
   * - ``order_issue_buf``
     - engine
     - the issue head buffers (12)
     - the append rules, the rest one cycle late
   * - ``order_issue_offer``
     - engine
     - the issue order of every tracker (16)
     - the append rules, the rest in the same cycle
   * - ``wr_commit_order``
     - both units
     - every assertion of ``tcb_wr_inv_chk`` (86)
     - the rest one cycle late
   * - ``wr_order``
     - both units
     - every assertion of ``tcb_wr_order_inv_chk`` and the append rules of
       ``tcb_order_inv_chk`` (32)
     - the rest one cycle late

The proofs of the engine alone take the append rules as their environment.
``wr_order`` proves those rules in the connected model from the state of the
cycle before, so the engine proofs hold for the engine inside it. The
connected proofs leave the issue-side invariants out, because none of their
groups needs them.

``chformal -delay`` adds one register per delayed assumption. The proofs map
these registers to gates, because the model script of SymbiYosys runs
``chformal -assume -early``, which would move a delayed assumption back into
the current cycle and let two proofs assume each other in the same cycle.
The groups are selected by source file and by label. A selection that
matches nothing changes nothing without a warning, so after you change one,
compare the count of ``yosys-smt2-assert`` lines in the proof's
``model/design_smt2.smt2`` with the table.

Each split proof fails on a fault planted in a copy of the RTL:

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Fault
     - Result
   * - A write commits as chain head as well as when it is oldest
     - ``wr_commit_order`` fails its induction step at ``a_commit_order``,
       and a bounded run of the commit order assertions fails from reset at
       step 9
   * - A tracker is freed without its fence
     - ``wr_order`` fails its induction step at ``a_free_after_pass``, and
       a bounded run of every assertion fails from reset at step 6
   * - The issue head is offered in ordered mode away from the commit
       pointer
     - ``order_issue_offer`` fails its induction step at ``a_issue_live``,
       and ``order_issue`` fails from reset at step 3
   * - The commit pointer no longer pushes the issue pointer when it
       passes the issue head
     - ``order_issue_inv`` fails its induction step at ``a_iss_lead``
   * - An issue refill lands in the slot given by the count before a shift
       of the same cycle
     - ``order_issue_buf`` fails its induction step at ``a_iss_buf``
   * - A commit refill lands in the slot given by the count before a pass
       of the same cycle
     - ``order_commit`` fails its induction step at
       ``a_oldest_at_commit``, and ``order_commit_ring`` at ``a_cmt_buf``

The commit-once proof runs abc pdr on the commit-once assertions alone,
without helper invariants. The model that pdr reads must hold no undefined
bits, so the proof maps the netlist to gates and makes those bits free,
which only widens what the proof covers. The line release part of the
freeing rule follows from the tracker's own free condition and is checked in
simulation only.


Mutation testing
================

The unit testbenches are checked against 34 one-line faults in the mutant
table (``dv/mutants/table.tsv``). Thirty of them are shared among the twelve
units by their statement lines, and 15 of those are placed in control logic.
The R return unit and the acquire hold register were added later at the same
density, which gives the R return unit three rows. The hold register's share
rounds to none, and it has one row so that no unit is left without one. Of
the 34 faults, 17 are in control logic. Each fault is a deliberate test bug.
It is applied to a copy of the sources in the build folder, and the sources
themselves are not changed.

A unit's share is drawn with ``dv/mutants/draw.py`` once the unit's own tests
pass. The lines are drawn with ``shuf`` from a fixed random source, so the same
sources always give the same draw, and each line takes the first fault from a
fixed list of operators that changes it. A draw only appends rows to the
mutant table, and the table is fixed before any run. A row is matched by its
exact old text, and its line number is only a hint, so a row still applies
after an edit has moved its line.

A row leaves the table only when it does not build or its line is gone. It is
then commented out with its reason, so that no later draw takes its line
again. Two rows have left, both because their lines are gone. Both were
killed in the runs before they left:

.. list-table::
   :header-rows: 1
   :widths: 12 60 28

   * - Row
     - Reason
     - Drawn in its place
   * - M06
     - The write tracker now chooses its next free tracker with and without
       the allocation of the cycle.
     - M32 (write tracker, control)
   * - M26
     - The acquire hold register moved out of the read tracker into
       ``tcb_acq_hold``.
     - M31 (read tracker, data)

No row has been drawn again or had its fault changed. Edits since the draws
have changed only line-number hints, and the file of M17, which was renamed
with its module from ``tcb_fabric_rr_pick.v`` to ``tcb_rr_pick.v``.

The mutation run (``make mutants``) builds every mutant against the unit
testbench and file list that its row names, with up to ``MUTANT_JOBS`` builds
at a time (default ``nproc``), and CI runs the whole table. A mutant is killed
when the testbench fails on a check, an assertion or its cycle watchdog. A
build error or a wall-clock time-out is not a kill and fails the run, as does
a survivor. A survivor is settled by a new unit test, by an equivalence proof
that the run repeats, or by a waiver with its reason. At most two rows may be
waived, and no row is waived.

M17 survives its testbench. It changes a padding leaf of the round-robin pick,
which is elaborated only when the entry count is not a power of two, and
``dv/mutants/M17.eqy`` proves it equivalent with eqy at the shipped size of
128. M33 and M34 are killed by assertions of the R return unit's bound checker
(``tcb_rd_return_chk``).

.. list-table:: Mutant table
   :header-rows: 1
   :widths: 50 12 38

   * - Units
     - Faults
     - Result
   * - Ingress 4, write tracker 4, line buffer 2, ordering engine 2, fabric
       interface 6, snoop pipeline 1, conflict CAM 1, CSRs 2
     - 22
     - 21 killed, M17 proved equivalent
   * - Read tracker 4, progress monitor 1, atomic unit 2, QoS arbiter 1
     - 8
     - 8 killed
   * - R return 3, acquire hold register 1
     - 4
     - 4 killed

These counts come from a full ``.ci/run`` on 2026-12-21 with six cores, in which
``make mutants`` took 602 s.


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
     - 1 (W port) + 3 (line complete) + 1 (arbiter register) + 8 (slot
       table) + 3 (latency acquires ahead, class 3 capped at 4 trackers) + 2
       (send) + 80 (Grant) + 3 (response, commit) = 101 cycles. The CompAck
       leaves at most 7 cycles after the Grant, at 105 cycles, and the line
       can be snooped from then on. Two acquire credits are held back for the
       latency class, so it never waits for bulk credits. CompAck credits are
       not held back, so the CompAck figure assumes a free CompAck credit.
       The bound holds for a line that no other stream holds, with the
       stream's older writes committed, an acquire that the home does not
       refuse, a fabric interface that accepts latency-class acquires, and a
       free write tracker that owes no CompAck when the write is allocated.
       Because the allocation prefers such a tracker, the last condition
       fails only when every free tracker owes a CompAck. The acquire then
       waits for that CompAck at the latency level, which with one CompAck
       credit returned every 40 to 60 cycles can exceed the budget. A
       refused bulk acquire gives way to a latency pick and adds nothing.
       Under these conditions the write goes straight into its stream's head
       registers and never waits for a ring refill. Behind uncommitted writes
       of its own stream it also waits for their commits and is outside the
       bound, but its stream is urgent meanwhile, so the refills of its head
       registers follow the urgent bounds of `Refill arbitration`_ instead of
       a round of the refill arbiter.
   * - Snoop answer
     - at most 8 cycles
     - Seven stages with resources set aside before admission. The stage
       after the data lets an atomic whose read goes with the snoop's read
       merge its result, so 1 cycle is spare.

The target runs use a home model that grants in 80 cycles, returns read data in
100 cycles, acknowledges WriteBack within 20 cycles, accepts every request and
returns credits within 4 cycles. They resize the stream's ring to 128 entries
and give the bridge at least 16 credits of every class.

Traces of those runs put a write tracker's life at about 130 cycles from one
allocation to the next into the same tracker, and a read tracker's at about
131. Both are longer than the budget, because the QoS pick, the release and
leave picks and the count registers each add a few cycles, but shorter than
the 138 cycles at which 124 trackers still give 0.9 lines per cycle. A read
burst also leaves R idle for one cycle at its end, which caps 16-line bursts
at 16/17 lines per cycle.

Cell counts and slack in this document are synthesis estimates before
placement at the ASAP7 slow corner, not sign-off. ``make synth`` synthesizes
the whole release build with Yosys and times it with OpenSTA. Each unit is
kept as one module, so cells are counted per unit and no logic is optimized
across unit boundaries. The register file macros are black boxes timed from
their liberty models. The run reports each unit's worst path, the ten worst
endpoints and every port-to-port path, and fails on negative setup slack or a
port-to-port path. The cells and slack of every unit at 128/128 and 32/32 are
given in "Turnings-IOCB implementation", section "Synthesis results".
