==========================
Turnings-IOCB interface
==========================

Turnings-IOCB connects one 512-bit AXI4 slave port to a CPU's coherent fabric.
Writes that arrive on AXI are split into 64-byte line operations, the bridge
takes unique ownership of many lines at once from the home node, and it makes
the writes of one ordering stream visible in arrival order. This document
specifies what you see at the ports and in the registers. It is written so that
you can build a reference model and a testbench without reading the RTL.

The top module is ``tcb_iocb``. Widths and encodings are defined in
``rtl/tcb_defines.vh``, and software sees the registers through
``include/tcb_regs.h``.

.. list-table:: Parameters of ``tcb_iocb``
   :header-rows: 1
   :widths: 20 12 68

   * - Parameter
     - Default
     - Meaning
   * - ``NUM_WT``
     - 128
     - Write trackers, and entries of the burst table. Fabric transaction
       IDs 0 to ``NUM_WT``-1.
   * - ``NUM_RT``
     - 128
     - Read trackers, and entries of the R order table, equal to
       ``NUM_WT``. Both counts must be powers of two. Transaction IDs 128 to
       128+``NUM_RT``-1.
   * - ``NUM_STREAMS``
     - 64
     - Ordering streams.
   * - ``RING_ENTRIES``
     - 512
     - Entries in the ring pool shared by the streams.

Three builds are used: 128/128 trackers for release, 32/32 for layout and 4/4
for formal proofs. The release and layout builds have 64 streams and a
512-entry ring pool, and the formal build has 4 streams and 32 ring entries.


Clock and reset
===============

.. list-table::
   :header-rows: 1
   :widths: 18 8 8 66

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - The only clock. Every port, the APB port included, is sampled on its
       rising edge. The target is 450 MHz on ASAP7.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low.

No output of the bridge depends combinationally on an input, with one
exception. While ``rst_n`` is low, the ready, valid and credit outputs and
``irq`` are forced low, and that gating is the only combinational path from an
input port to an output port. Reset is described in `Reset`_.


AXI4 slave port
===============

The port follows AMBA AXI4 with the widths below. Every handshake is
valid/ready and a transfer happens in a cycle in which both are high. No valid
output depends combinationally on a ready input.

Write address
-------------

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Signal
     - Dir
     - Width
     - Use
   * - ``s_axi_awid``
     - in
     - 8
     - ID. Selects the ordering stream through the stream map.
   * - ``s_axi_awaddr``
     - in
     - 48
     - Byte address.
   * - ``s_axi_awlen``
     - in
     - 8
     - Beats minus one (up to 256 beats).
   * - ``s_axi_awsize``
     - in
     - 3
     - Bytes per beat, 1 to 64 (0 to 6).
   * - ``s_axi_awburst``
     - in
     - 2
     - FIXED, INCR or WRAP.
   * - ``s_axi_awlock``
     - in
     - 1
     - Ignored. See `Exclusive access and unused signals`_.
   * - ``s_axi_awcache``
     - in
     - 4
     - Ignored.
   * - ``s_axi_awprot``
     - in
     - 3
     - Ignored.
   * - ``s_axi_awqos``
     - in
     - 4
     - Ignored. The class comes from AWUSER.
   * - ``s_axi_awuser``
     - in
     - 8
     - Attributes, see `AxUSER`_.
   * - ``s_axi_awvalid``
     - in
     - 1
     -
   * - ``s_axi_awready``
     - out
     - 1
     - Driven from a register, and low while ``rst_n`` is low. It falls when
       two accepted bursts are waiting to be split, for example while the
       burst table is full, a ring has no space or an atomic waits for
       admission (see `Atomics`_). It never depends on the AW payload.

Write data
----------

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Signal
     - Dir
     - Width
     - Use
   * - ``s_axi_wdata``
     - in
     - 512
     - Data, byte lane *n* in bits 8\ *n*\ +7 to 8\ *n*.
   * - ``s_axi_wstrb``
     - in
     - 64
     - Byte strobes, masked to the beat's lanes (see `Bursts and line
       operations`_).
   * - ``s_axi_wlast``
     - in
     - 1
     - Last beat. The bridge counts beats from AWLEN and does not check WLAST.
   * - ``s_axi_wvalid``
     - in
     - 1
     -
   * - ``s_axi_wready``
     - out
     - 1
     - High only for a beat whose line op has a write tracker, or whose
       burst was refused. A beat is taken no earlier than 3 cycles after the
       AW handshake of its burst, also for the first burst after reset.

Write response
--------------

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Signal
     - Dir
     - Width
     - Use
   * - ``s_axi_bid``
     - out
     - 8
     - AWID of the burst.
   * - ``s_axi_bresp``
     - out
     - 2
     - OKAY or SLVERR. EXOKAY and DECERR are never returned.
   * - ``s_axi_bvalid``
     - out
     - 1
     -
   * - ``s_axi_bready``
     - in
     - 1
     -

Read address
------------

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Signal
     - Dir
     - Width
     - Use
   * - ``s_axi_arid``
     - in
     - 8
     - ID. Selects the stream through the same stream map as AWID.
   * - ``s_axi_araddr``
     - in
     - 48
     - Byte address.
   * - ``s_axi_arlen``
     - in
     - 8
     - Beats minus one.
   * - ``s_axi_arsize``
     - in
     - 3
     - Bytes per beat, 1 to 64.
   * - ``s_axi_arburst``
     - in
     - 2
     - FIXED, INCR or WRAP.
   * - ``s_axi_arlock``
     - in
     - 1
     - Ignored.
   * - ``s_axi_arcache``
     - in
     - 4
     - Ignored.
   * - ``s_axi_arprot``
     - in
     - 3
     - Ignored.
   * - ``s_axi_arqos``
     - in
     - 4
     - Ignored.
   * - ``s_axi_aruser``
     - in
     - 8
     - Attributes, see `AxUSER`_.
   * - ``s_axi_arvalid``
     - in
     - 1
     -
   * - ``s_axi_arready``
     - out
     - 1
     - Driven from registers, and low while ``rst_n`` is low. It falls when
       two accepted ARs are waiting in ingress, or when the R order table has
       fewer than two free entries.

Read data
---------

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Signal
     - Dir
     - Width
     - Use
   * - ``s_axi_rid``
     - out
     - 8
     - ARID of the read, or AWID of the atomic.
   * - ``s_axi_rdata``
     - out
     - 512
     - Read data, or the old value of an atomic.
   * - ``s_axi_rresp``
     - out
     - 2
     - OKAY or SLVERR.
   * - ``s_axi_rlast``
     - out
     - 1
     - Last beat of the burst. An atomic has one beat with RLAST high.
   * - ``s_axi_rvalid``
     - out
     - 1
     - Driven from a register, and low while ``rst_n`` is low. It never
       depends on ``s_axi_rready``.
   * - ``s_axi_rready``
     - in
     - 1
     -

AxUSER
------

AWUSER and ARUSER have the same layout.

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Field
     - Meaning
   * - 0
     - Relaxed
     - 1 lets the write become visible ahead of older writes of its stream.
       Ignored on AR and on atomics.
   * - 1
     - No-snoop
     - 1 makes the access non-coherent (WriteNoSnoop, ReadNoSnoop).
   * - 3:2
     - Class
     - QoS class 0 to 3. Class 3 is the latency class. The class selects
       tracker reservations and acquire priority and has no effect on order.
   * - 6:4
     - Atomic opcode
     - On AW: 0 none, 1 fetch-add, 2 swap, 3 compare-and-swap, 4 to 7
       reserved. Ignored on AR.
   * - 7
     - Reserved
     - Ignored. Drive 0.

Bursts and line operations
--------------------------

Every burst is cut into line operations (line ops). Beat addresses follow the
AXI equations, and a new line op starts at every beat whose line (byte address
bits 47:6) differs from the previous beat's line. So an INCR burst is split at
each line boundary, and a burst that crosses a 4 KB boundary is accepted and
split there like at any other line boundary. An INCR burst that passes the top
of the 48-bit space wraps to address 0. A FIXED burst is always one line op, and
where its beats overlap, the last beat's bytes are written. A WRAP burst is
split in beat order, so a wrap larger than 64 bytes that starts inside a line
gives two line ops for that line.

The strobes of every beat are masked to the lanes from the beat address up to
the end of the beat's size-aligned group of 2\ :sup:`AWSIZE` lanes. For
example, the unaligned first beat of a full-width INCR burst loses its strobes
below AWADDR. A masked strobe is neither written nor part of the byte mask. A
WRAP burst whose AWADDR is not aligned to AWSIZE, which AXI does not allow, is
accepted. Its first beat uses the lanes from AWADDR up, and later beats are
aligned.

The byte mask of a line op is the union of the masked strobes of its beats. A
line op whose mask is empty still takes its place in stream order and is
answered like any other write. WLAST is not checked, because AWLEN gives the
beat count.

The burst table holds ``NUM_WT`` write bursts. Two more can wait in the AW
skid buffer and one B in its output register, so up to ``NUM_WT`` + 3 bursts
can be accepted and not yet answered on B.
Line ops are allocated one per cycle in AW acceptance order, across every
stream.

Streams
-------

The stream of a burst is ``STREAM_MAP[ID]``, read in the cycle in which the
address is accepted. A map write takes effect at the end of its APB access, so
an AW accepted in the same cycle still uses the old entry. After reset the
stream of ID *i* is *i* mod ``NUM_STREAMS``. Every line op of a burst belongs
to the stream of its burst. A burst keeps the stream it was given at acceptance
while it waits in ingress, so a map write does not move AWs or ARs that were
accepted before it, and the bursts of the ID accepted after it use the new
stream. Change the map entry of an ID only while that ID has no outstanding
transaction. Otherwise the order between its transactions on the old and the
new stream is not defined.

Each stream has a ring in the ring pool, and a write line op takes one ring
entry from allocation until its stream's commit pointer passes it. Read line
ops take no ring entry. After reset every stream has 8 entries. A burst waits
while the ring of its stream is full, which can hold AWREADY low.

Write responses
---------------

A burst gets one B once every one of its line ops has become visible or has
failed, every one of its W beats has been taken, and every older burst of its
AWID has been answered. BRESP is SLVERR if any line op failed, else OKAY. The
line ops of a burst that did not fail keep their effect when another line op of
the burst fails. B responses of one AWID leave in AW acceptance order. When
bursts of several IDs are ready, the IDs are served round robin, at most one B
per cycle. BVALID is driven from a register.

Reads
-----

A read burst is split into line ops like a write, at every line boundary (see
`Bursts and line operations`_). Each line op carries the beats that fall on its
line. A FIXED burst, and a WRAP burst whose container is at most 64 bytes, is
one line op whatever its beat count.

A read returns, for each of its lines, the value of the line at one instant
that lies after every older write of its stream has become visible and before
the first R beat of that line leaves. A write is older than a read when its AW
was accepted in an earlier cycle, or in the same cycle. A non-snooped read
(ARUSER bit 1) uses ReadNoSnoop and is issued only after every older write of
its stream is visible. A failed read returns SLVERR with zero data on every
beat of the line op that failed.

An AR waits in ingress until every older AW of its stream has allocated its
last line op. AWs accepted after the AR never hold it back in ingress and
never become its fence, so a stream of writes cannot starve a read. A younger
write to the read's own line whose line op is allocated first is ahead of the
read in the line's chain (see `Lines and trackers`_). Read line ops are allocated one per cycle in AR
acceptance order, across every stream.

Every accepted AR, and every atomic, takes one of the ``NUM_RT`` entries of the
R order table and keeps it until the bridge starts to issue the R beats of its
last line op, which is before the first of them is shown on R. ARREADY needs
two free entries, so ARs alone take at most ``NUM_RT`` - 1 entries. The entries
are taken in acceptance order, so an AR accepted behind an atomic that has not
yet been admitted (see `Atomics`_) waits in ingress for its entry, and it takes
the entry in the cycle of the atomic's admission at the earliest. The R output
stages hold up to four more one-beat ARs whose issue has begun and whose
entries have been freed. So in every build up to ``NUM_RT`` + 3 ARs can be
accepted and not yet answered on R, and ``NUM_RT`` + 4 when two of them wait in
ingress for their entries behind an atomic. Fewer are accepted while ARs wait
for read trackers. With the reset value of ``RESV_RD``, for example, one-beat
ARs of a bulk class reach ``NUM_RT`` + 2 in the release and layout builds.

R responses of one ID leave in acceptance order, counting reads (AR) and
atomics (AW with an atomic opcode) together. When an AW and an AR are accepted
in the same cycle, the AW is older. The beats of one burst leave contiguously.
When bursts of several IDs are ready, they are served round robin at burst
boundaries, over the read trackers that hold their first line ops and the R
order entries of refused ARs and atomics. An ID can therefore be served more
than once while another ID waits, but a ready burst waits for at most one burst
of each other read tracker and entry, besides the bursts already picked when it
became ready. With ``s_axi_rready`` held high, the bridge can return one beat
per cycle, also when every burst is one beat long.

There is one exception to contiguous bursts. A burst that has begun on R can
find every read tracker busy when its next line op is to be allocated. While
any read line op is quarantined, or has failed behind a quarantined op and has
not yet left its line's chain (see `Timeout and quarantine`_), such a burst
gives up R, and bursts of other IDs are returned meanwhile. The burst takes R
back at the first burst boundary after its next line op is allocated, ahead of
any burst that has not begun, and then waits for that line op's data as any
burst does. Its beats stay in order, and R responses of its ID still leave in
acceptance order. AXI4 allows read data of different IDs to be interleaved.
Without the exception, a quarantined tracker could leave a begun burst without
a tracker for its next line op, while every other tracker waits for R, and R
would stop for every ID.

Atomics
-------

An atomic is an AW with a nonzero atomic opcode in AWUSER bits 6:4. It is one
beat (AWLEN 0) whose address is aligned to 2\ :sup:`AWSIZE` bytes, and an
atomic that breaks these rules is refused (see `Refused bursts`_). The operand
sits in the W byte lanes that this address selects, lanes ``AWADDR[5:0]`` to
``AWADDR[5:0] + 2^AWSIZE - 1``. WSTRB is ignored for an atomic. Values are
little-endian.

.. list-table:: Atomic operations
   :header-rows: 1
   :widths: 16 10 10 14 50

   * - Operation
     - Opcode
     - Size N (bytes)
     - AWSIZE
     - Effect on the N bytes at AWADDR
   * - Fetch-add
     - 1
     - 4 or 8
     - 2 or 3
     - Memory becomes old + operand, modulo 2\ :sup:`8N`.
   * - Swap
     - 2
     - 4 or 8
     - 2 or 3
     - Memory becomes the operand.
   * - Compare-and-swap
     - 3
     - 4, 8 or 16
     - 3, 4 or 5
     - If old equals the compare value, memory becomes the swap value.
       Otherwise memory is unchanged.

A compare-and-swap of N bytes has AWSIZE for 2N bytes, and AWADDR is aligned to
2N. The 2N-byte window at AWADDR holds the compare value in its lower N bytes
and the swap value in its upper N bytes. The memory location is the lower N
bytes of the window, at AWADDR.

.. list-table:: Lane layout examples (line offset = AWADDR[5:0])
   :header-rows: 1
   :widths: 30 10 12 24 24

   * - Atomic
     - AWSIZE
     - Line offset
     - W lanes
     - Location and R lanes
   * - Fetch-add, 4 bytes
     - 2
     - 0x08
     - 8 to 11 operand
     - 8 to 11
   * - Swap, 8 bytes
     - 3
     - 0x30
     - 48 to 55 operand
     - 48 to 55
   * - Compare-and-swap, 4 bytes
     - 3
     - 0x18
     - 24 to 27 compare, 28 to 31 swap
     - 24 to 27
   * - Compare-and-swap, 8 bytes
     - 4
     - 0x10
     - 16 to 23 compare, 24 to 31 swap
     - 16 to 23
   * - Compare-and-swap, 16 bytes
     - 5
     - 0x20
     - 32 to 47 compare, 48 to 63 swap
     - 32 to 47

An atomic returns the old value of its location on R in one beat with RLAST,
RID equal to AWID and RRESP OKAY. The old value is placed in the lanes of the
location and every other lane of RDATA is zero. The atomic also gets one B, in
per-ID AW order. B and R of one atomic may leave in either order.

An atomic is ordered like a non-relaxed write of its stream (the relaxed bit is
ignored), uses the class in AWUSER bits 3:2, and executes once, on the value the
line holds when the atomic becomes visible.

Up to 8 atomics that are not refused can be outstanding. Each holds an entry
of the operand buffer from its admission until its W beat has been taken and
its R beat has been issued. Plain writes and refused atomics need no entry.

An atomic is accepted like any other AW, on room in the AW skid buffer alone.
It is admitted when it reaches the front of the AW queue in ingress, where it
takes its R order entry and, unless it is refused, an operand buffer entry. The
atomic waits at the front of the queue while any of these holds:

* every operand buffer entry is held and the atomic is not refused;
* the R order table has fewer than two free entries;
* an AR accepted before the atomic has not yet taken its R order entry.

Every AW behind the atomic waits with it, whatever its ID, because AWs are
split in acceptance order. So a plain write waits behind an atomic that is
waiting for admission, and AWREADY falls once two accepted AWs are waiting.
A plain write never waits for the operand buffer or the R order table
otherwise.

The W beat of an atomic is taken once its line op has a write tracker, like any
other write beat, but it is not written into the line. Only the 32-byte half of
the beat that holds the operand is kept, bytes 32 to 63 when ``AWADDR[5]`` is 1
and bytes 0 to 31 otherwise. The line op completes with an empty byte mask, so
the bridge reads the line with ReadUnique before the atomic executes.

Exclusive access and unused signals
-----------------------------------

The bridge has no exclusive monitor. AxLOCK is ignored, an exclusive access is
performed as a normal access and is answered OKAY (or SLVERR on error), never
EXOKAY. AxCACHE, AxPROT and AxQOS are ignored.


Ordering and visibility
=======================

A write is *visible* when it commits. From that cycle on, a snoop for its line
returns data that contains the write, and a CPU agent that reads the line
through the home sees it. The bridge may keep the committed line for the
combining window before it writes it back, so your observer must treat the
bridge as the owner of the line and take the latest committed write as the
line's visible value. A non-snooped write is visible when its NsComp arrives.

A reference model of the contract implements these rules.

.. list-table:: Ordering rules
   :header-rows: 1
   :widths: 8 92

   * - Rule
     - Statement
   * - O1
     - A burst is split into line ops at line boundaries, and every line op
       belongs to the stream ``STREAM_MAP[AWID]``.
   * - O2
     - A non-relaxed write becomes visible only after every older write of its
       stream, relaxed or not, is visible or has failed. So the non-relaxed
       writes of one stream become visible in AW arrival order, and in beat
       order within a burst.
   * - O3
     - A relaxed write may become visible before older writes of its stream.
   * - O4
     - A non-snooped write is written with WriteNoSnoop and is visible at its
       NsComp. No younger non-relaxed write of its stream becomes visible
       before that.
   * - O5
     - An atomic is ordered like a non-relaxed write and becomes visible, with
       its new value, when it executes.
   * - O6
     - Writes to one line take effect in allocation order, which is AW
       acceptance order and beat order, whatever their streams and relaxed
       bits. Every write takes effect once.
   * - O7
     - A read waits for every older write of its stream (see `Reads`_).
   * - O8
     - Writes of different streams to different lines have no order between
       them.
   * - O9
     - B for a burst leaves after every line op of the burst is visible or has
       failed. B responses follow per-ID AW order.
   * - O10
     - A failed line op is never visible. It puts its stream in the error
       state, which fails younger writes (see `Stream error state`_).

A write whose B has returned is visible, so an AR accepted after that B, on any
ID, reads the written data or a newer value.

Ordered mode
------------

Each stream counts the ownership losses of its uncommitted writes. A loss is a
snoop answered with SnpRespI by a write that held the line. When the count
reaches ``LOSS_THRESHOLD``, the stream enters ordered mode. Its bit in
``ORDERED_LO`` or ``ORDERED_HI`` is set, and ``CNT_ORDERED`` counts the entry.
A threshold of 0 acts as 1. In ordered mode the stream sends an acquire,
re-acquires included, only for the write at its commit pointer. Its losses do
not add to its count, and ``CNT_LOSSES`` still counts them. Writes that held
lines when the mode began may lose them once more and re-acquire when they
become oldest.

On entering ordered mode the stream saves its allocate pointer as the exit
mark. It leaves ordered mode, and its count clears, when the commit pointer
reaches the mark, that is once every write allocated before the mode began has
passed. In normal mode the stream saves its allocate pointer when the first
loss after a clear is counted, and the count clears when the commit pointer
reaches that mark. A stream that always has an uncommitted write therefore
leaves ordered mode once the writes that were contended have drained. An
applied ring context write ends any mark of the stream, and reset clears every
count and ordered bit.

Ordered mode changes only which acquires are sent. It never changes the order
rules above.


Where requests meet
===================

This section gives the outcome wherever two requests can meet on one address or
resource. Where an outcome depends on timing, every allowed outcome is listed.

Lines and trackers
------------------

At most one tracker per line holds or requests fabric state for the line. It is
the head of the line's chain. Every later line op for the same line, read or
write, of any stream, links behind the chain's tail in allocation order and
waits. Only the head acquires, and a successor becomes head only after its
predecessor has left the chain.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Case
     - Outcome
   * - Two writes to one line, same stream
     - The younger waits for the older. If the older has committed, still
       holds the line and has not sent its WriteBack, the younger inherits
       the line without an acquire and the older is released without
       WriteBack. If the older has sent its WriteBack, the younger waits for
       the WbAck and then acquires. If the older has lost the line, the
       younger acquires for itself once it is head. The line ends with both
       writes applied in order.
   * - Two writes to one line, different streams
     - As above, in allocation order. The younger write cannot commit before
       the older one has committed, so each stream's order also holds.
   * - Write behind a read of the same line
     - The write waits until the read has finished and sent CleanEvict, then
       acquires for itself.
   * - Read, non-snooped op or atomic behind a write
     - The write's combining window ends. The younger op waits until the write
       has been released and then acquires for itself.
   * - Write behind an atomic of the same line
     - The write waits until the atomic has executed and its new bytes have
       landed. It can then inherit the line like a write behind a committed
       write.
   * - Any op behind a quarantined or chain-failed op
     - Fails with SLVERR (see `Timeout and quarantine`_).
   * - AW and AR accepted in the same cycle
     - The AW is older, for stream order, chain order and per-ID R order.
   * - WriteBack and the home
     - The line belongs to the home from the moment the home takes the
       WriteBack. WbAck only ends the tracker's wait, and the home may serve
       other agents from memory while the WbAck is in flight. Until the WbAck
       the tracker answers snoops with SnpRespData.
   * - Releases and acquires in the same cycle
     - Releases are ordered before acquires on the request channel. A release
       by a line's head is never sent after an acquire by its successor.
   * - Commit pointers of different streams
     - Independent. Each stream passes at most one entry per cycle.
   * - Partial write and the fabric data of its ReadUnique
     - The fabric data is written under the inverse of the write's byte mask,
       so the bytes from W are kept and every other byte comes from the
       fabric. A line that a CPU held dirty arrives with the CPU's data,
       because the home writes it to memory before granting the line.
   * - CPU store and a bridge write to one line
     - The home orders them. If the store takes the line before the write
       commits, the write re-acquires and its bytes land over the store's
       data. If the store comes after the commit, its snoop takes the
       committed line and the store lands over it.
   * - Two responses in one cycle
     - They name different transaction IDs and are taken together. Their
       order is free.

Snoops
------

A snoop is decided against the state of the line's head at the snoop's decide
stage. The head is taken from the current chain, so a head that changed after
the snoop's address compare is followed.

.. list-table::
   :header-rows: 1
   :widths: 38 16 46

   * - State of the head
     - Answer
     - Effect
   * - No tracker holds the line
     - SnpRespI
     - None.
   * - Acquire outstanding (no Grant or data yet)
     - SnpRespI
     - None. The acquire stays outstanding.
   * - Quarantined acquire or WriteNoSnoop
     - SnpRespI
     - None.
   * - Uncommitted write holding the line
     - SnpRespI
     - Ownership is given up, a loss is counted, and the write re-acquires.
   * - Committed write in its window
     - SnpRespData
     - The line is released with no WriteBack and the tracker leaves the
       chain.
   * - Write-back pending (WriteBack sent, no WbAck), quarantined or not
     - SnpRespData
     - The tracker waits for its WbAck.
   * - Read holding a shared copy, older writes not all visible
     - SnpRespI
     - The copy is dropped and the read replays.
   * - Read holding a shared copy, older writes all visible
     - SnpRespI
     - The read keeps the data it returns on R and leaves the chain without
       CleanEvict.

When a snoop decides on a tracker in the same cycle as another event for that
tracker, the events take effect in this order:

1. A commit whose condition holds in that cycle. The snoop then sees a
   committed line and takes its data, so the oldest write of a stream never
   gives its ownership up.
2. The snoop.
3. A Grant, data flit or other response that arrives in that cycle. The home
   sent the snoop before it, so the snoop finds the acquire still outstanding.
   A home that keeps the obligations below never lets a snoop and a Grant for
   one line meet this way.

A WriteBack send accepted in the snoop's decide cycle takes place as well. The
snoop gets SnpRespData and the tracker waits for its WbAck.

A snoop can also meet a same-line inheritance, in which a committed write A
holds the line and a younger write B takes it over by copy. The copy reads A's
slot in cycle *t* and lands in B's slot in cycle *t*\ +2, at the end of which B
becomes head and committed and A is released. The snoop has two outcomes:

* If its decide stage falls in cycle *t*\ +1 or earlier, A is the head. The
  snoop returns A's data and cancels the copy. A is released, B stays
  uncommitted, becomes head when A leaves, and acquires for itself.
* If its decide stage falls in cycle *t*\ +2 or later, the head change is
  forwarded to it and it finds B committed. The snoop returns the line with
  B's bytes merged over A's.

B takes effect once in both cases, and the line never goes back to a value
without A's bytes. A sends no WriteBack while a copy from it is in flight, even
if its window ends.

An atomic commits in cycle *t* whether or not a snoop reads the line buffer,
and its result lands two cycles after its read of the line. The read goes in
*t*, or later if a snoop reads another line, and at the latest together with
the first snoop that finds the atomic committed. An atomic that is the oldest
write of its stream and holds its line and data counts as committed for a
snoop even before its execution is granted. A snoop that meets an atomic has
these outcomes:

* If its decide stage falls before the atomic holds its line and data as the
  oldest write, the atomic is uncommitted. An atomic that holds the line gives
  it up (SnpRespI and a loss), re-acquires, and executes later on the value it
  gets back.
* Otherwise the atomic is committed and the snoop is answered SnpRespData with
  the atomic's new value, 7 cycles after the snoop as usual.

An atomic that races a CPU store to its line executes once, either before or
after the store.


Quality of service
==================

Every burst carries a class in AxUSER bits 3:2. Classes 0 to 2 are bulk classes
and class 3 is the latency class. The class sets how many trackers the burst's
line ops may hold and in which order their acquires are sent. It has no effect
on ordering.

Tracker reservations
--------------------

``RESV_WR`` and ``RESV_RD`` reserve write and read trackers for each class. A
line op of a bulk class gets a tracker only while the free trackers outnumber
the unused reservations of the other three classes. The unused reservation of
a class is its reservation minus the trackers it holds, and never less than
zero. A line op of class 3 gets a tracker only while class 3 holds fewer
trackers than its reservation. With the reset values, bulk line ops leave the
last 4 free trackers of each side to class 3, and class 3 holds at most 4
trackers of each side.

The decision is registered. The decision for cycle *t*\ +1 is made in cycle
*t* and counts every allocation up to and including cycle *t* as held, so
allocations in consecutive cycles never pass a reservation. A tracker freed in
cycle *t* can be given to a new line op from cycle *t*\ +2. A ``RESV_WR`` or
``RESV_RD`` write takes effect from the second cycle after its APB access.
A read line op that the R channel is waiting for, because earlier line ops of
its burst have already been returned, gets a tracker even when the
reservations refuse it. Reservations therefore never stall a burst that has
started on R. Keep the sum of the reservations below the tracker count,
because bulk line ops otherwise wait until the trackers drain below it.

Acquire order
-------------

Each side sends at most one acquire per cycle, chosen in this order:

1. A latency-class acquire goes before every bulk acquire.
2. Among latency-class acquires, the stream in the current slot of the slot
   table goes first, its longest-waiting acquire first.
3. If the current slot is empty, or its stream has no latency-class acquire
   waiting, the longest-waiting latency-class acquire goes.
4. Bulk acquires share the remaining cycles round robin by stream, so a stream
   with many waiting acquires gets the same share as a stream with one.
   Within a stream, trackers are served round robin by index. A stream whose
   picked acquire is withdrawn before it is taken keeps its turn.

The slot table holds eight slots in ``SLOT_TABLE_LO`` and ``SLOT_TABLE_HI``. In
the first cycle after reset the current slot is slot 0 and reads as empty.
After that the slot advances by one every cycle, whether or not an acquire is
sent. A stream may be placed in several slots to get a larger share. A slot
table write is used from the second cycle after its APB access.

One latency-class acquire enters the age queue of its side per cycle, the
lowest tracker index among those not yet queued. The queue holds 8 acquires,
which covers every waiting acquire while class 3 is reserved at most 8
trackers. Further acquires wait outside the queue and enter as it drains.

A latency-class acquire is offered one cycle after its request and a bulk
acquire two cycles after. While the fabric interface accepts latency-class
acquires, a latency-class acquire is picked at most 9 + *n* cycles after its
request, where *n* is the number of latency-class acquires of that side
already waiting. With class 3 held to its reservation of 4, *n* is at most 3.

The bound also holds while bulk acquires are refused. A bulk acquire that has
been picked but is refused by the fabric interface, for example because its
bulk queue is full, gives way to a latency-class pick in the same cycle and is
picked again in its stream's next turn. A refused latency-class acquire keeps
its place.


Fabric port
===========

The bridge is one agent of the home node. Every fabric channel carries
valid-only flits under credits. A sender holds one credit per flit and never
sends without one. The receiver returns credits on a count input or output,
where the value in a cycle is the number of credits returned in that cycle.

Channels
--------

.. list-table::
   :header-rows: 1
   :widths: 22 12 18 22 26

   * - Channel
     - Direction
     - Flits per cycle
     - Credit return (width)
     - Initial credits
   * - Request, acquire
     - out
     - 2 (``wacq``, ``racq``)
     - ``m_req_acq_credit`` (2)
     - given by the home
   * - Request, release
     - out
     - 2 (``wrel``, ``rrel``)
     - ``m_req_rel_credit`` (2)
     - given by the home
   * - Response, CompAck
     - out
     - 2 (``ack0``, ``ack1``)
     - ``m_rsp_ack_credit`` (2)
     - given by the home
   * - Response, snoop
     - out
     - 1
     - ``m_rsp_snp_credit`` (1)
     - given by the home
   * - Data out
     - out
     - 1
     - ``m_dat_credit`` (1)
     - given by the home
   * - Snoop in
     - in
     - 1
     - ``s_snp_credit`` (1)
     - up to 8, given by the bridge
   * - Response in
     - in
     - 2 (``rsp0``, ``rsp1``)
     - ``s_rsp_credit`` (2)
     - 16, given by the bridge
   * - Data in
     - in
     - 1
     - ``s_dat_credit`` (1)
     - 8, given by the bridge

The two acquire slots share the acquire credits, the two release slots share the
release credits, and the two CompAck slots share the CompAck credits. When one
shared credit is left and both slots want it, the slots take turns.

Flit fields
-----------

.. list-table:: Request out
   :header-rows: 1
   :widths: 28 8 64

   * - Signal
     - Width
     - Meaning
   * - ``m_req_wacq_valid``, ``m_req_racq_valid``
     - 1
     - Acquire flit, write side and read side.
   * - ``m_req_wacq_op``, ``m_req_racq_op``
     - 2
     - Acquire opcode.
   * - ``m_req_wacq_txn``, ``m_req_racq_txn``
     - 8
     - Transaction ID.
   * - ``m_req_wacq_addr``, ``m_req_racq_addr``
     - 42
     - Line address (byte address bits 47:6).
   * - ``m_req_wrel_valid``, ``m_req_rrel_valid``
     - 1
     - Release flit, write side and read side.
   * - ``m_req_wrel_op``, ``m_req_rrel_op``
     - 2
     - Release opcode.
   * - ``m_req_wrel_txn``, ``m_req_rrel_txn``
     - 8
     - Transaction ID.
   * - ``m_req_wrel_addr``, ``m_req_rrel_addr``
     - 42
     - Line address.
   * - ``m_req_acq_credit``
     - 2
     - Acquire credits returned by the home.
   * - ``m_req_rel_credit``
     - 2
     - Release credits returned by the home.

.. list-table:: Response out
   :header-rows: 1
   :widths: 28 8 64

   * - Signal
     - Width
     - Meaning
   * - ``m_rsp_ack0_valid``, ``m_rsp_ack1_valid``
     - 1
     - CompAck flit.
   * - ``m_rsp_ack0_txn``, ``m_rsp_ack1_txn``
     - 8
     - Transaction ID being acknowledged.
   * - ``m_rsp_snp_valid``
     - 1
     - Snoop response flit.
   * - ``m_rsp_snp_op``
     - 1
     - 0 SnpRespI, 1 SnpRespData.
   * - ``m_rsp_snp_id``
     - 8
     - ID of the snoop answered.
   * - ``m_rsp_ack_credit``
     - 2
     - CompAck credits returned by the home.
   * - ``m_rsp_snp_credit``
     - 1
     - Snoop response credits returned by the home.

.. list-table:: Data out
   :header-rows: 1
   :widths: 28 8 64

   * - Signal
     - Width
     - Meaning
   * - ``m_dat_valid``
     - 1
     - Data flit.
   * - ``m_dat_kind``
     - 2
     - 0 WriteBack data, 1 WriteNoSnoop data, 2 snoop data.
   * - ``m_dat_id``
     - 8
     - Transaction ID of the release, or the snoop ID for snoop data.
   * - ``m_dat_data``
     - 512
     - The line, byte *n* in bits 8\ *n*\ +7 to 8\ *n*.
   * - ``m_dat_be``
     - 64
     - Bytes valid. All ones for WriteBack and snoop data, the write's byte
       mask for WriteNoSnoop.
   * - ``m_dat_credit``
     - 1
     - Data-out credits returned by the home.

.. list-table:: Snoop in
   :header-rows: 1
   :widths: 28 8 64

   * - Signal
     - Width
     - Meaning
   * - ``s_snp_valid``
     - 1
     - Snoop flit.
   * - ``s_snp_op``
     - 1
     - 0 SnpInv. The bridge always ends the snoop with the line invalid.
   * - ``s_snp_id``
     - 8
     - Snoop ID, unique among the home's outstanding snoops to the bridge.
   * - ``s_snp_addr``
     - 42
     - Line address.
   * - ``s_snp_credit``
     - 1
     - Snoop credits returned by the bridge.

.. list-table:: Response in
   :header-rows: 1
   :widths: 28 8 64

   * - Signal
     - Width
     - Meaning
   * - ``s_rsp0_valid``, ``s_rsp1_valid``
     - 1
     - Response flit.
   * - ``s_rsp0_op``, ``s_rsp1_op``
     - 3
     - Response opcode.
   * - ``s_rsp0_txn``, ``s_rsp1_txn``
     - 8
     - Transaction ID of the request answered.
   * - ``s_rsp_credit``
     - 2
     - Response credits returned by the bridge.

.. list-table:: Data in
   :header-rows: 1
   :widths: 28 8 64

   * - Signal
     - Width
     - Meaning
   * - ``s_dat_valid``
     - 1
     - Data flit.
   * - ``s_dat_txn``
     - 8
     - Transaction ID of the acquire answered.
   * - ``s_dat_status``
     - 1
     - 0 OK, 1 Error. Error data carries no valid line.
   * - ``s_dat_data``
     - 512
     - The line.
   * - ``s_dat_credit``
     - 1
     - Data-in credits returned by the bridge.

Opcodes
-------

.. list-table::
   :header-rows: 1
   :widths: 22 10 22 46

   * - Message
     - Code
     - Field
     - Answer expected
   * - ReadShared
     - 0
     - acquire op
     - Data (OK or Error), Retry or Error. Read side only.
   * - ReadUnique
     - 1
     - acquire op
     - Data (OK or Error), Retry or Error. Write side, for a partial mask or
       an atomic.
   * - ClaimUnique
     - 2
     - acquire op
     - Grant, Retry or Error. Write side, for a full mask.
   * - ReadNoSnoop
     - 3
     - acquire op
     - Data (OK or Error), Retry or Error. Read side only.
   * - WriteBack
     - 0
     - release op
     - WbAck.
   * - CleanEvict
     - 1
     - release op
     - None.
   * - WriteNoSnoop
     - 2
     - release op
     - NsComp or Error.
   * - Grant
     - 0
     - response op
     -
   * - WbAck
     - 1
     - response op
     -
   * - NsComp
     - 2
     - response op
     -
   * - Retry
     - 3
     - response op
     - Acquires only.
   * - Error
     - 4
     - response op
     - Acquires and WriteNoSnoop.

Response opcodes 5 to 7 are reserved and the home must not send them.

Transaction IDs
---------------

The transaction ID of a request is its tracker index. Write trackers use IDs 0
to ``NUM_WT``-1 and read trackers use 128 plus their index, so bit 7 tells the
side. One transaction ID has at most one request outstanding at a time. A
retried acquire is resent with the same opcode, ID and address.

Credits
-------

Every sender starts from zero credits after reset. Each receiver hands out its
initial credits through the normal credit returns, starting in the first cycle
after reset. The bridge hands out 16 response-in credits and 8 data-in credits
this way. A response credit comes back two cycles after its flit. A data-in
credit comes back once the line has been written into the line buffer, at the
earliest four cycles after the flit for write-side data.

The bridge hands out a snoop credit only after it has set aside one data-out
credit and one snoop-response credit for that snoop, and never has more than 8
snoop credits outstanding. Releases use only the data-out credits beyond the
reserve. Give the bridge at least 9 data-out credits and 8 snoop-response
credits, so that 8 snoops and a release can be in flight together. The target
runs give it 16 credits of every class. The bridge counts each class in 6 bits,
so the home must never give it more than 63 credits of one class. Credit
returns presented while ``rst_n`` is low are ignored.

Bridge behaviour
----------------

* Acquires. A write line op acquires with ClaimUnique when its byte mask is
  full and with ReadUnique when it is partial. A line op with an empty byte
  mask is handled as a partial write. It acquires with ReadUnique, or sends
  WriteNoSnoop with no byte enabled when it is non-snooped, and it is counted
  in ``CNT_COMMITS``. An atomic always uses ReadUnique. A coherent read uses
  ReadShared and a non-snooped read uses ReadNoSnoop. Only the head of a line's
  chain acquires, so a line has at most one acquire in flight, and the bridge
  never acquires a line that the home still records it as holding. A home model
  may treat such an acquire as a protocol error.
* Acquire priority. Each side sends its acquires in the order given in
  `Quality of service`_. A bulk acquire is sent only while more than
  ``CREDIT_RESERVE`` acquire credits are free besides the credit of any
  acquire that the other side sends in the same cycle. When one side offers a
  latency-class acquire and the other a bulk one, the latency-class acquire
  is sent first and the turn for the last credit does not pass. The acquire
  slots take turns only between acquires of one class, with one credit left
  for that class. A slot that cannot send for another reason (a resend within
  2 cycles of the last resend of its side, or an acquire that waits for a
  CompAck) does not contest the credit, and the turn does not pass.
* Retry. The bridge resends a retried acquire no earlier than
  max(``BACKOFF``, 1) + 5 cycles after the Retry arrives, and sends at most one
  resend every 2 cycles on each side. A ``BACKOFF`` write applies at once to
  the retried acquires still waiting out their backoff, which goes on counting
  from their Retry. A Retry that arrives after the acquire has timed out is
  taken as Error, and the acquire is not resent.
* CompAck. The bridge sends CompAck for every Grant and for every OK data flit
  of ReadShared or ReadUnique, late ones after a timeout included. It sends no
  CompAck for ReadNoSnoop data or for Error data. A CompAck leaves 3 or more
  cycles after its Grant or data flit, on ``ack0`` for a write-side
  transaction and on ``ack1`` for a read-side one. A release of the same
  transaction, and a new acquire that reuses its transaction ID, leave only
  after its CompAck has left.
* Releases. A committed line is written back with WriteBack (all bytes) after
  its window. A non-snooped write sends WriteNoSnoop with its byte mask when it
  commits. A line that the bridge holds but drops unchanged is released with
  CleanEvict. Releases are never refused by the home.
* Release data. The data flit of a WriteBack or WriteNoSnoop leaves on
  ``m_dat`` in the cycle after its release flit, so the data flits of releases
  follow release order and no snoop data falls between a release and its
  data.
* Snoops. The bridge answers every snoop on ``m_rsp_snp``. For SnpRespData the
  line leaves on ``m_dat`` (kind snoop, ID of the snoop, all bytes) in the same
  cycle as the response. A snoop presented in cycle *t* is answered in cycle
  *t*\ +7, whatever the backpressure on any other channel. This also holds
  for a snoop that meets an atomic. The specified bound is 8 cycles.
  Snoops are answered in the order they arrive.

Home obligations
----------------

The home, and any model of it, must:

* send no flit without a credit;
* answer each acquire with exactly one response or data flit, each WriteBack
  with WbAck and each WriteNoSnoop with NsComp or Error, and send nothing for a
  CleanEvict;
* send no response or data for a transaction ID that has no request
  outstanding;
* give each outstanding snoop to the bridge its own snoop ID;
* send no snoop for a line to the bridge between granting the line (Grant or
  OK data) and receiving the bridge's CompAck for it;
* grant no line to the bridge while a snoop it sent the bridge for that line is
  unanswered;
* accept every release, and process the bridge's messages for one line in
  request-channel order, with the releases of a cycle before its acquires;
* accept a release of a line whose grant's CompAck, sent under another
  transaction ID, has not yet arrived, because after an inheritance the
  younger write releases the line under its own ID;
* take over the line when it takes a WriteBack from the bridge as the owner;
* record that it took SnpRespData for a line, clear the record at its next
  grant of the line to the bridge, and, while the record is set, drop a
  WriteBack for the line (its sender is no longer the owner) and still answer
  it with WbAck;
* accept a CleanEvict from a unique clean holder as well as from a sharer;
* write a dirty CPU copy to memory before granting the line to the bridge.

Acquires may be answered Retry. Releases must not be.


Errors
======

.. list-table::
   :header-rows: 1
   :widths: 24 18 22 36

   * - Event
     - AXI response
     - Stream
     - Fabric action and log type
   * - Error response to an acquire or WriteNoSnoop
     - SLVERR on B (or R for a read)
     - error state (writes)
     - No CompAck. Logged as fabric error (1).
   * - Error data flit
     - SLVERR on B (or R for a read)
     - error state (writes)
     - No CompAck. Logged as data error (2).
   * - Acquire or WriteNoSnoop timeout
     - SLVERR on B (or R)
     - error state (writes)
     - Tracker quarantined. Logged as timeout (3).
   * - WriteBack timeout
     - none (the line op has already retired)
     - error state
     - Tracker quarantined, still answers snoops with data. Logged as
       timeout (3).
   * - Younger write in a stream in the error state
     - SLVERR on B
     - stays in error state
     - Held line released with CleanEvict. Not logged.
   * - Op behind a quarantined or chain-failed op
     - SLVERR on B (or R)
     - error state (writes)
     - No fabric message. Not logged.
   * - Refused AW burst
     - SLVERR on B, and on R for an atomic
     - unchanged
     - None. Logged as refused (4).
   * - Refused AR
     - SLVERR on every R beat
     - unchanged
     - None. Logged as refused (4).
   * - Ring context write while busy
     - none (APB write completes)
     - unchanged
     - Write ignored. Logged as context ignored (5).
   * - Exclusive access
     - OKAY
     - unchanged
     - Performed as a normal access.
   * - Burst crossing 4 KB
     - normal
     - unchanged
     - Split at the boundary.

A failed line op has no memory effect, is never visible and retires in stream
order. Its burst's B is SLVERR. A failed read returns zero data with SLVERR,
and a failed atomic answers SLVERR on both B and R, with zero data on R.

Stream error state
------------------

A stream enters the error state in the cycle in which a failed write or atomic
of the stream retires at its commit pointer, or when a WriteBack of the stream
times out. From then on every write and atomic of the stream that has not yet
committed fails with SLVERR and no memory effect, and a line that such a write
already holds is released with CleanEvict. The next write of the stream reaches
its commit pointer in the cycle after the retirement at the earliest and fails
there, even when it already holds its line. Reads are not affected.

A relaxed write that commits before the failed write retires, or in the
retirement cycle, stays visible, as rule O3 allows. So does a relaxed write
whose inheritance copy has been read by the retirement cycle. It commits when
the copy lands, up to two cycles after the retirement. The fabric protocol
model sets the error state when the failure is detected instead, and its guide
explains why both points keep the ordering properties.

Only the write whose own failure starts the error state is logged. The writes
that fail because of it are counted in neither ``CNT_ERRORS`` nor the log.

Each stream's error bit in ``STREAM_ERR_LO`` and ``STREAM_ERR_HI`` is set while
the stream is in the error state, and reads as 1 from the cycle after the
retirement. Software clears it by writing 1 to the bit.
Clear it only after every write of the stream has received its B, because a
write that is outstanding when the bit clears may either fail or complete. If a
new failure of the stream retires in the cycle of the clearing write, the bit
stays set.

Timeout and quarantine
----------------------

Every acquire, WriteBack and WriteNoSnoop has an age that starts at its first
flit and runs through retries. The age counts ticks of a period *P*, which is
``TIMEOUT``/8 rounded up, and the request times out at the ninth tick after its
first flit. With ``TIMEOUT`` = *T*, the request times out between
8\ *P*\ +2 and 9\ *P*\ +1 cycles after its first flit. This lies between
*T*\ +2 and *T*\ +\ *P*\ +8 cycles, so a timeout never comes early and comes
late by at most an eighth of *T* plus 9 cycles. At the reset value of 4096
cycles a request times out between 4098 and 4609 cycles after its first flit.
At most one timeout is handled per cycle across both sides, so a timeout comes
one cycle later for every other timeout handled ahead of it. ``TIMEOUT`` = 0
disables the timeout. An acquire that is still waiting for an acquire credit
has sent no flit, so it never times out.

A new ``TIMEOUT`` value takes effect at once for the requests already
outstanding, and the ticks they have counted are kept. While ``TIMEOUT`` is 0,
ages go on counting in ticks of 8,192 cycles, so when you enable the timeout, a
request that has been outstanding for more than 65,536 cycles times out at the
next tick.

A timeout is counted in ``CNT_TIMEOUTS`` from the cycle after it. Its tracker
reports it 2 cycles after the timeout at the earliest, and the error log,
``ERR_TYPE.VALID``, ``irq`` and, for a write, the stream's error bit change in
the cycle after the report. At ``TIMEOUT`` = 8, for example, a request times
out 10 cycles after its first flit and ``irq`` rises 13 cycles after that flit.
A write whose line op fails at the timeout reports it only when the line op
retires at its stream's commit pointer. Each tracker array sends at most one
report per cycle, so a report also waits one cycle for each report of its array
picked ahead of it. The read trackers pick their failed reads round robin, so a
read waits at most ``NUM_RT`` - 1 cycles for its pick. The write trackers pick
among every retirement, latency class first but a bulk report at least every
fifth pick, so a write waits at most 5 × ``NUM_WT`` - 1 cycles for its pick.

When an acquire or WriteNoSnoop times out, its line op fails with SLVERR, and a
write or atomic puts its stream in the error state. A write that has already
failed and retired when its request times out leaves the error state of its
stream as it is, although its timeout is still counted and logged. A timed-out
acquire has no memory effect, while a timed-out WriteNoSnoop may still have
written the line (see the late NsComp below). The stream's commit pointer may
pass the failed entry, so the AXI port goes on. The tracker is quarantined. It
stays allocated as the head of its line with its transaction ID until the late
answer arrives or until reset, so the bridge never has two requests for one
line on the fabric. A snoop to a line whose quarantined head is an acquire or a
WriteNoSnoop is answered SnpRespI.

The failure passes along the line's chain. An op fails when the tail it links
behind is a quarantined tracker or an op that has itself failed this way. This
holds for reads and writes alike, for an op that linked before the timeout and
for one that links later, also after the late answer. Such an op fails without
waiting for the late answer, in the same way as a timed-out one. A write
answers SLVERR on B, an atomic SLVERR on B and on R, and a read SLVERR on R with
zero data. None of them has a memory effect. A failed write or atomic puts its
stream in the error state, and a failed read leaves its stream alone. For
example, a write behind a timed-out read fails and puts its stream in the error
state, and a read that links behind that write fails as well.

An op failed this way sends no fabric message and is not logged. It keeps its
tracker until it is head of its line and its successor, if it has one, has been
sent the failure, and it then leaves the chain. The quarantined tracker leaves
in the same way once its late answer has been handled. The line therefore goes
on failing every op that links into it until the last quarantined or failed
tracker has left, and an op that links after that acquires as usual. If the
late answer never comes, the quarantined tracker and every tracker failed
behind it stay until reset, and every later op to that line fails.

The late answer ends the quarantine. It changes no AXI response and is not
logged. An acquire that times out while it waits for its resend is still
resent, and the answer to the resend is its late answer.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Late answer
     - Effect
   * - Grant, or OK data of ReadShared or ReadUnique
     - Acknowledged with CompAck. The line is then released with CleanEvict,
       which leaves after the CompAck.
   * - Data of ReadNoSnoop
     - None.
   * - NsComp
     - None on the fabric. The home wrote the line after all, so the memory
       effect of the timed-out WriteNoSnoop is unknown to software even
       though its B was SLVERR.
   * - Retry, Error or error data
     - None. The acquire is not resent.
   * - WbAck, after a WriteBack timeout
     - None.

After a late answer that needs no fabric message, the quarantined tracker
leaves the chain within 4 cycles of the answer. After a late Grant or OK data it
leaves within 1 cycle of the CleanEvict flit that releases the line, or of its
answer to a snoop that takes the line first. Each op failed behind it leaves
within 2 cycles of the op ahead of it leaving. While a tracker waits to leave,
these times grow by the delays in the table below, where the side of a tracker
is the write tracker array or the read tracker array.

.. list-table:: Delays of a failed tracker's leave
   :header-rows: 1
   :widths: 80 20

   * - Event while the tracker waits
     - Added cycles
   * - Another tracker of its side leaves its chain, other than at an
       inheritance landing
     - 1
   * - A write leaves its chain at an inheritance landing (write side only)
     - 2
   * - Its side sends a failure to a successor while its own successor has not
       yet been sent the failure
     - 1
   * - A line op of either side to the same line is allocated while the
       tracker has no successor
     - 2

Line ops to other lines delay a failed tracker only through the leaves,
landings and failure sends of its side. For example, when a late Error ends
the quarantine of a write with six failed writes behind it and no other event
of the table comes on the write side, a write to the line that is accepted
more than 16 cycles after the Error links behind none of them, however many
reads of other lines are allocated in that time. It gets OKAY unless its own
stream is in the error state.

A WriteBack that times out belongs to a line op that has already become
visible and retired, so no AXI response changes and the line op keeps its
memory effect. The stream still enters the error state, and the tracker is
quarantined as the head of its line, with the same effect on the ops behind it.
Unlike other quarantined trackers it stays write-back pending and keeps
answering snoops with SnpRespData until its WbAck, because the WriteBack may
never reach the home and the tracker may hold the only copy of the line.

Refused bursts
--------------

A burst is refused when any of these holds:

* AWBURST is 3 (reserved);
* AWSIZE is 7, above the 64-byte bus;
* AWBURST is WRAP and AWLEN is not 1, 3, 7 or 15;
* it is an atomic that is malformed.

An atomic is malformed when any of these holds:

* the opcode is reserved (4 to 7);
* AWUSER bit 1 (no-snoop) is set;
* AWLEN is not 0;
* AWSIZE is not allowed for the opcode (see `Atomics`_);
* AWADDR is not aligned to 2\ :sup:`AWSIZE` bytes.

A refused burst takes no tracker and no ring entry. Its W beats (AWLEN + 1 of
them) are accepted in W order and dropped. It gets B with SLVERR in per-ID AW
order. It has no memory effect and does not change the stream's error state.
It is logged once as refused (type 4), with its stream, AWID and the full
AWADDR.

A refused atomic, whatever the reason, also gets one R beat with SLVERR, RLAST
and zero data in per-ID R order.

An AR is refused when any of these holds:

* ARBURST is 3 (reserved);
* ARSIZE is 7, above the 64-byte bus;
* ARBURST is WRAP and ARLEN is not 1, 3, 7 or 15.

ARUSER bits 6:4 are ignored, so an atomic opcode on AR does not refuse it. A
refused AR takes no tracker. It returns ARLEN + 1 beats with SLVERR and zero
data, RLAST on the last one, in per-ID R order. It is logged once as refused
(type 4), with its stream, ARID and the full ARADDR.


APB port and registers
======================

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Signal
     - Dir
     - Width
     - Use
   * - ``s_apb_psel``
     - in
     - 1
     -
   * - ``s_apb_penable``
     - in
     - 1
     -
   * - ``s_apb_pwrite``
     - in
     - 1
     -
   * - ``s_apb_paddr``
     - in
     - 12
     - Byte offset. Bits 1:0 are ignored.
   * - ``s_apb_pwdata``
     - in
     - 32
     -
   * - ``s_apb_pstrb``
     - in
     - 4
     - Byte strobes of a write. A byte without its strobe is not written.
   * - ``s_apb_pprot``
     - in
     - 3
     - Ignored.
   * - ``s_apb_prdata``
     - out
     - 32
     - Read data, driven from a register. Valid in the cycle in which a read
       completes. Zero after reset until the first read completes.
   * - ``s_apb_pready``
     - out
     - 1
     - Driven from a register, and low while ``rst_n`` is low. Low in the
       first access cycle of a read, and high otherwise.
   * - ``s_apb_pslverr``
     - out
     - 1
     - Always low.

A write has no wait state and takes effect at the end of its access phase. A
read has one wait state. It returns the register values of its first access
cycle, which are loaded into the read data register, and it completes in the
second access cycle. The bridge captures ``PADDR`` in the setup phase, so it
must be held into the access phase as the protocol requires. Offsets not in
the map read as zero and ignore writes. Fields and bits not listed read as
zero. The access types are RW (read and write), RO (read only, writes ignored)
and W1C (write 1 to clear).

An access with ``rst_n`` low in its setup phase or in any of its access cycles
overlaps reset and is not performed. It writes no register and loads no read
data. ``PREADY`` is high in the first cycle after reset, so an access still in
its access phase in that cycle completes there, and a read returns zero. An
access set up in the first cycle after reset is performed as usual.

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 14 22 34 16 14

   * - Offset
     - Register
     - Fields
     - Reset
     - Access
   * - 0x000
     - ``VERSION``
     - 31:0 version
     - 0x00010000
     - RO
   * - 0x004
     - ``CTRL``
     - 0 DRAIN, 1 IRQ_EN
     - 0
     - RW
   * - 0x008
     - ``STATUS``
     - 0 IDLE
     - 1
     - RO
   * - 0x010
     - ``STREAM_ERR_LO``
     - 31:0 streams 0 to 31
     - 0
     - W1C
   * - 0x014
     - ``STREAM_ERR_HI``
     - 31:0 streams 32 to 63
     - 0
     - W1C
   * - 0x018
     - ``ORDERED_LO``
     - 31:0 streams 0 to 31
     - 0
     - RO
   * - 0x01C
     - ``ORDERED_HI``
     - 31:0 streams 32 to 63
     - 0
     - RO
   * - 0x020
     - ``WINDOW``
     - 15:0 cycles
     - 16
     - RW
   * - 0x024
     - ``TIMEOUT``
     - 15:0 cycles
     - 4096
     - RW
   * - 0x028
     - ``BACKOFF``
     - 7:0 cycles
     - 16
     - RW
   * - 0x02C
     - ``LOSS_THRESHOLD``
     - 7:0 losses
     - 8
     - RW
   * - 0x030
     - ``CREDIT_RESERVE``
     - 3:0 acquire credits
     - 2
     - RW
   * - 0x040
     - ``ERR_TYPE``
     - 3:0 type, 31 VALID
     - 0
     - RO, 31 W1C
   * - 0x044
     - ``ERR_STREAM``
     - 5:0 stream
     - 0
     - RO
   * - 0x048
     - ``ERR_ID``
     - 7:0 AXI ID
     - 0
     - RO
   * - 0x04C
     - ``ERR_ADDR_LO``
     - 31:0 address bits 31:0
     - 0
     - RO
   * - 0x050
     - ``ERR_ADDR_HI``
     - 15:0 address bits 47:32
     - 0
     - RO
   * - 0x060
     - ``RESV_WR``
     - four 8-bit fields, class *c* in bits 8\ *c*\ +7 to 8\ *c*
     - 0x04000000
     - RW
   * - 0x064
     - ``RESV_RD``
     - as ``RESV_WR``
     - 0x04000000
     - RW
   * - 0x070
     - ``SLOT_TABLE_LO``
     - slots 0 to 3, one byte each
     - 0
     - RW
   * - 0x074
     - ``SLOT_TABLE_HI``
     - slots 4 to 7, one byte each
     - 0
     - RW
   * - 0x100
     - ``CNT_COMMITS``
     - 31:0 count
     - 0
     - RO
   * - 0x104
     - ``CNT_WRITEBACKS``
     - 31:0 count
     - 0
     - RO
   * - 0x108
     - ``CNT_SNOOPS``
     - 31:0 count
     - 0
     - RO
   * - 0x10C
     - ``CNT_LOSSES``
     - 31:0 count
     - 0
     - RO
   * - 0x110
     - ``CNT_REPLAYS``
     - 31:0 count
     - 0
     - RO
   * - 0x114
     - ``CNT_RETRIES``
     - 31:0 count
     - 0
     - RO
   * - 0x118
     - ``CNT_TIMEOUTS``
     - 31:0 count
     - 0
     - RO
   * - 0x11C
     - ``CNT_ERRORS``
     - 31:0 count
     - 0
     - RO
   * - 0x120
     - ``CNT_ORDERED``
     - 31:0 count
     - 0
     - RO
   * - 0x400 to 0x4FC
     - ``STREAM_MAP``
     - four IDs per word, see below
     - ID mod ``NUM_STREAMS``
     - RW
   * - 0x600 to 0x6FC
     - ``RING_CTX``
     - base (see below), 19:16 size_log2
     - 0x00030000 + 8\ *s*
     - RW

Register fields
---------------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Field
     - Meaning
   * - ``CTRL.DRAIN``
     - While set, every combining window ends at once, so committed lines are
       written back without delay. Traffic is still accepted.
   * - ``CTRL.IRQ_EN``
     - Enables ``irq``.
   * - ``STATUS.IDLE``
     - 1 when every tracker is free and no AXI response is pending. A
       quarantined tracker keeps it at 0.
   * - ``WINDOW``
     - Combining window in cycles, counted from commit. 0 writes a line back
       in the cycle after it commits. The window ends early when an allocation
       waits for a write tracker, while fewer than a quarter of the write
       trackers are free, when an op that does not inherit waits on the line,
       or while ``CTRL.DRAIN`` is set.
   * - ``TIMEOUT``
     - Request timeout in cycles. 0 disables it.
   * - ``BACKOFF``
     - Least delay in cycles before a retried acquire is resent.
   * - ``LOSS_THRESHOLD``
     - Ownership losses that put a stream in ordered mode, see `Ordered
       mode`_.
   * - ``CREDIT_RESERVE``
     - Acquire credits held back for latency-class acquires. A bulk acquire
       is sent only while more than this many acquire credits are free.
   * - ``ERR_TYPE``
     - Type of the first error logged: 1 fabric error, 2 data error, 3
       timeout, 4 refused burst, 5 ring context write ignored. ``VALID``
       (bit 31) is set with the log. Write 1 to bit 31, with its byte strobe,
       to clear the log. Clearing zeroes every field of the log.
   * - ``ERR_STREAM``, ``ERR_ID``
     - Stream and AXI ID of the first error. For an ignored ring context write,
       ``ERR_STREAM`` holds the context's stream and ``ERR_ID`` is zero.
   * - ``ERR_ADDR_LO``, ``ERR_ADDR_HI``
     - Byte address of the first error. It is the line address with bits 5:0
       zero for a failed line op, AWADDR or ARADDR for a refused burst and
       zero for an ignored ring context write.
   * - ``RESV_WR``, ``RESV_RD``
     - Write and read trackers reserved for each class, see `Quality of
       service`_.
   * - ``SLOT_TABLE``
     - Latency-class slot table, eight slots. Each slot byte holds a valid bit
       (bit 7) and a stream (bits 5:0), and bit 6 reads as zero. An empty slot
       has bit 7 clear. See `Quality of service`_.
   * - ``CNT_*``
     - 32-bit event counters that wrap. They count line ops committed (a
       non-snooped write at NsComp), WriteBacks sent, snoops received,
       ownership losses, read replays, Retry responses (up to two a cycle),
       timeouts, error reports (up to four a cycle) and entries of a stream
       into ordered mode.
   * - ``STREAM_MAP``
     - The word at 0x400 + (ID & 0xFC) holds the streams of four IDs. ID *i*
       uses byte *i* mod 4, with the stream in its low log2(``NUM_STREAMS``)
       bits (bits 5:0 at 64 streams). The other bits of each byte read as
       zero.
   * - ``RING_CTX``
     - The word at 0x600 + 4\ *s* holds the ring of stream *s*: base entry in
       the pool, in bits log2(``RING_ENTRIES``)-1:0 (bits 8:0 at 512
       entries), and size 2\ :sup:`size_log2` (size_log2 0 to min(8,
       log2(``RING_ENTRIES``))). Reads return the context in use.

The error log holds the first error after it was last cleared. Up to four
errors can reach the log in one cycle, one each from the write trackers, the
read trackers, ingress (a refused AW or AR) and the ring context (an ignored
write). The log takes them in that order of precedence, and ``CNT_ERRORS``
counts every one of them. A tracker or ingress report reaches the log in the
cycle in which it is made. An ignored ring context write reaches it in the
second cycle after its APB access, one cycle after the ordering engine ignores
it. The log, ``ERR_TYPE.VALID``, ``irq`` and ``CNT_ERRORS`` change in the cycle
after an error reaches the log, so an ignored context write shows from the
third cycle after its access.

When a write tracker and a read tracker report in the same cycle and the log is
empty, for example, the write tracker's error is logged and ``CNT_ERRORS``
grows by 2. A tracker error reported in the second cycle after the access of an
ignored context write also meets it at the log and is logged ahead of it, while
one reported a cycle earlier is logged because it reaches the log first. A
tracker reports an Error or error data 3 cycles after the flit at the earliest,
and a write reports it only when it retires at its stream's commit pointer.
When a write and a read are answered with Error in the same cycle, the log
therefore takes the earlier of their two reports, or the write's when they come
in one cycle. They do when the write is already at its commit pointer and
neither report waits for its pick (see `Timeout and quarantine`_). Later errors
are counted in ``CNT_ERRORS`` but do not change the log. The clear is applied
first, so an error that reaches the log in the cycle in which software clears
it is logged. ``CNT_ERRORS`` counts every report, and not the follow-on
failures of a stream in the error state or of a line chain behind a timeout.

A ``RING_CTX`` write is passed to the ordering engine in the cycle after the
APB access. Bytes without a strobe are taken from the context in use, and a
write with no strobe set passes nothing. The engine applies the context only if
no stream has an entry in its ring and no write line op is allocated in that cycle.
An applied context restarts the stream's pointers at its base, and a size_log2
above min(8, log2(``RING_ENTRIES``)) is clamped to that value. The new context
reads back from the second cycle after the access. Any other context write is
ignored, leaves the old context in use and is logged as context ignored.

Ring entries are taken modulo ``RING_ENTRIES``, so a region may wrap past the
end of the pool. The bridge does not check that regions overlap. Give each
stream a region of its own, because overlapping regions corrupt the rings.


Interrupt
=========

.. list-table::
   :header-rows: 1
   :widths: 18 8 8 66

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``irq``
     - out
     - 1
     - Level, driven from a register and forced low while ``rst_n`` is low.
       High while ``ERR_TYPE.VALID`` and ``CTRL.IRQ_EN`` are both set. It
       rises together with ``VALID`` and falls in the cycle after the
       clearing write.


Reset
=====

The bridge has one clock domain, and the AXI master, the APB master and the
fabric home are reset together with it. Hold ``rst_n`` low for at least one
rising edge of ``clk``.

While ``rst_n`` is low, every ready and valid output of the bridge is low, every
credit return is zero, ``irq`` is low, and credit returns from the home are
ignored. No port accepts a transfer during reset.

Reset discards every tracker, ring, credit and queue, and returns every
register to its reset value. Committed lines that were not written back are
lost. To avoid losing data, drain the bridge before a planned reset: set
``CTRL.DRAIN`` and wait until ``STATUS.IDLE`` reads 1. The home must drop the
bridge from its directory when it is reset.

In the first cycle after reset (the first rising edge at which ``rst_n`` is
high), AWREADY and ARREADY are high. Both sides of every fabric channel start
from zero credits, and the bridge begins to return its initial credits from
that cycle on.
