Snoop pipeline model
====================

The snoop unit reads write tracker state in one cycle and changes it a few
cycles later, while commits, inheritance copies, grants and WriteBacks change
the same trackers. ``dv/murphi/tcb_snoop_pipe.m`` models that pipeline clock by
clock and checks it with rumur. One Murphi rule is one clock edge. It advances
every stage at once, and the only nondeterminism is in the inputs: snoop
arrival, grant or fill, oldest flag, window end with the release slot free,
WbAck, credit returns, WriteBacks of other lines and CPU stores.

The model holds one line, three write trackers that chain on it, the seven
snoop stages, the inheritance copy, the WriteBack send and the credit pools of
the snoop path. It follows the Turnings-IOCB architecture plan (Snoop
handler, Line chains and the conflict CAM, Write path, Line buffer) and the
design review findings on write-back pending lines, back-to-back partial
writes, snoop credits and atomic latency. Where the plan turned out to be
incomplete, the model carries the added rule under a constant, so you can see
the failure by setting it to ``false``.

Running the model
-----------------

Generate the verifier, compile it and run it from a build folder outside the
repository::

  rumur --threads 2 --pack-state off -o tcb_snoop_pipe.c dv/murphi/tcb_snoop_pipe.m
  gcc -O2 -mcx16 -pthread -o tcb_snoop_pipe tcb_snoop_pipe.c
  ./tcb_snoop_pipe

The run ends with the line ``No error found`` and a list of cover properties,
each of which must be hit. Deadlock detection is left at the rumur default. The
liveness property (every tracker of the line can become free) is checked after
the search and takes most of the run time.

Pipeline
--------

A snoop presented on ``s_snp`` in cycle c sits in S1 in cycle c+1 and is
answered on ``m_rsp`` in cycle c+7. No stage ever stalls.

===== ============== ============================================ ==============================================
Stage Name           Reads                                        Writes
===== ============== ============================================ ==============================================
S1    capture        ``s_snp``                                    snoop register, uses one snoop credit
S2    CAM compare    line address of every valid CAM entry        match vector (every entry with the line)
S3    decide         match vector AND head bits, tracker state    tracker state, chain links, copy cancel,
                     after this cycle's commit and landing        answer type and source slot
S4    slot read      write-side read port, source slot            data register
S5    data           data register                                data register
S6    handover       data register                                data handed to the fabric interface
S7    response       answer type, data, reserved credits          ``m_rsp`` (SnpRespI or SnpRespData), ``m_dat``
===== ============== ============================================ ==============================================

In the RTL the line buffer merges an atomic's result into the snoop data at the
S6 handover when the atomic's read went with the snoop's read. The model has no
atomics, so S6 only moves the data on.

The decision in S3 follows the protocol rules against the head of the line.

===================================== ============ ================================================
Head found at decide                  Answer       Tracker afterwards
===================================== ============ ================================================
none, ready or acquiring              SnpRespI     no change
held, not committed                   SnpRespI     gives ownership up, re-acquires as head
committed                             SnpRespData  released, successor becomes head, copy cancelled
committed, WriteBack sent this cycle  SnpRespData  write-back pending
write-back pending                    SnpRespData  write-back pending until WbAck
===================================== ============ ================================================

Write-side line buffer ports
----------------------------

========== ==================================================================
Port       Users by priority
========== ==================================================================
Read       S4 snoop read, inheritance copy read, WriteBack data read
Write      inheritance copy landing, fill, W beats
========== ==================================================================

Snoops for other lines that need data also take the read port in S4, so a copy
or WriteBack of the modelled line can lose the port to them. WriteBack data is
handed over one cycle after its read and snoop data two cycles after, so a
WriteBack read is also refused in the cycle after any snoop read. The model
asserts that snoop data and WriteBack data are never handed over in the same
cycle.

Latencies
---------

================================== =========================================
Event                              Timing
================================== =========================================
Snoop answer                       7 cycles after ``s_snp``, 6 after S1
Inheritance copy                   read in cycle t, write in cycle t+2 (L = 2)
Copy promotion                     end of cycle t+2, successor committed head
Commit of the oldest holder        the cycle after the grant or fill lands
Acquire                            the cycle after the tracker becomes head
Tracker free after release         same edge, or one cycle later (see below)
Ring entry passed                  in the commit cycle (the earliest case)
================================== =========================================

Same-cycle precedence
---------------------

Everything that can act on one tracker in one cycle is applied in this order.

===== ========================================================================
Order Event
===== ========================================================================
1     Commit of the oldest holder, copy landing and promotion, copy read start
2     Snoop decision (sees the result of step 1)
3     Grant or fill, then WbAck
4     WriteBack send (a committed tracker the snoop took becomes write-back
      pending instead of released)
5     Acquire from a head that was ready at the start of the cycle
6     Allocation, linked behind the tail left after steps 1 to 4
7     Free of released trackers whose slot no snoop still has to read
===== ========================================================================

Credits
-------

The home holds at most two snoop credits, and the bridge has two data-out and
two snoop-response credits. A snoop credit goes back to the home only while a
data-out credit and a snoop-response credit can be set aside for it and for
every snoop credit or snoop already outstanding. A WriteBack, of this line or
another, takes only a data-out credit that is not set aside. A SnpRespI frees
its data-out reservation unused.

Properties
----------

================================================== ===============================================
Property                                           How it is checked
================================================== ===============================================
Every snoop answered exactly once within 8 cycles  S6 always sends, asserted credits, no stall
SnpRespData carries the latest committed value     ghost tag on every slot and data in flight
A committed write takes effect exactly once        commit only from held or copied data over the
                                                   latest value, no uncommitted bytes leave
Never two heads for a line                         invariant on the head bits
Chain complete                                     every CAM entry reachable from the head
Single owner                                       home directory against held or committed state
Tracker never freed before its snoop read          asserted at every free
Snoop and WriteBack data never meet at handover    asserted at every S6 handover
Latest value never lost                            held by home, a tracker or data in flight
Line can drain                                     liveness
================================================== ===============================================

Each slot holds an abstract value: the writer's own bytes alone, its own bytes
over the latest or a stale line, or a whole line that is the latest or stale.
A commit or a CPU store makes every other copy stale. A commit must find its
own bytes over the latest line, and SnpRespData and WriteBack must carry the
latest line.

Result
------

The clean run with three trackers, on 2 threads, reports::

  No error found.
  120648 states, 829441 rules fired in 107s.

``make model-snoop-pipe`` took 114 s of wall time on a loaded machine,
generation and compilation included. Every cover property was hit, including a
snoop deciding in the landing cycle (360 states), a copy cancelled in its read
cycle (270) and in flight (540), a snoop reading a write-back pending line
(684), a released tracker waiting for a snoop read (1788) and WriteBack data
handed over in the cycle after snoop data (60). With the WriteBack read allowed
in the cycle after a snoop read, the run fails on the handover assertion after
12,239 states.

Rules added by the model
------------------------

Each rule below was missing from the plan. The counterexample is kept as a
directed test in ``dv/tests/cases``.

=================== ===================================================== ==========================
Constant            Failing case and rule added                           Trace
=================== ===================================================== ==========================
``FIX_LAND_HEAD``   A committed with flag 1, B copying flag 2, and a      ``pipe_land_head.txt``
                    CPU swap's snoop decides in the landing cycle. It
                    took A while B became the committed head, so the
                    CPU swapped flag 1 and B would later overwrite it.
                    Rule: in the landing cycle S3 sees B as the head
                    and takes B's data, read after the landing.
``FIX_WB_COPY``     A's window ends while B's copy reads from A. A sent   ``pipe_wb_copy.txt``
                    WriteBack and the home took the line back while B
                    became the committed head. Rule: a tracker sends no
                    WriteBack from its copy read until the landing.
``FIX_FREE_READ``   A snoop takes a committed line whose ring entry is    ``pipe_free_read.txt``
                    passed. The tracker was freed in the decide cycle
                    and could be reused before S4 read its slot. Rule:
                    a tracker released in the cycle a snoop decides to
                    read it stays allocated until that read (one cycle).
``FIX_LINK_TAIL``   WbAck and a new write for the line in one cycle.      ``pipe_link_tail.txt``
                    The new write linked behind the leaving tail and
                    never became head. Rule: a write that links behind
                    a tail leaving in the same cycle becomes head.
``RESERVE``         Snoop credit returned while one data-out credit was   ``pipe_credit.txt``
                    present but not set aside. A WriteBack of another
                    line took it and the data answer had to wait. This
                    is the design review's snoop credit finding, and the
                    rule is the one the review added.
=================== ===================================================== ==========================

Decisions the specification must state
--------------------------------------

* The inheritance copy reads in cycle t and writes in cycle t+2. Its source
  stays head until the end of cycle t+2.
* In the landing cycle the snoop decision treats the copy's destination as the
  head and reads its slot in the next cycle, so no snoop stall or data bypass is
  needed for copies.
* A snoop that releases the copy's source cancels the copy, including one whose
  read starts in the same cycle. A cancelled copy promotes nothing. The model
  lets its write land, which is harmless only because the destination cannot
  get its own fill before cycle t+3. The RTL should drop the write.
* A tracker sends no WriteBack while a copy reads from it, and the copy has the
  read port ahead of WriteBack data.
* A released tracker is freed no earlier than the cycle after a snoop's S4 read
  of its slot.
* The match vector is one cycle old at decide. A freed tracker cannot be
  allocated again within that cycle, or its match bit must be cleared on free.
* A write linking behind a tail that leaves in the same cycle becomes head.
* WriteBack data is handed over one cycle after its read and snoop data two
  cycles after, so no WriteBack read is made in the cycle after a snoop read.
  The model checks the handover but not ``m_dat`` beyond it.
* The home never grants a line to the bridge while a snoop it sent for that
  line is unanswered. Under that obligation a snoop and a Grant for one line
  never meet at decide, so the snoop-before-grant precedence is in the model
  but never reached.

Trace files
-----------

A trace lists events by cycle. An event under cycle n is presented in cycle n
and acts at its closing edge. Lines starting with ``expect`` give what the
bridge must do, and ``#`` starts a comment.

=================== ==========================================================
Event               Meaning
=================== ==========================================================
``credit data``     the home returns one data-out credit
``credit rsp``      the home returns one snoop-response credit
``alloc T L m``     write T to line L gets a tracker with all W beats buffered
``oldest T``        T becomes its stream's oldest uncommitted write
``fill T``          ReadUnique data for T lands
``snoop L``         SnpInv for line L on ``s_snp``
``snoop_data L``    SnpInv for another line held committed
``window_end T``    T's window ends and the release slot is free
``wback_ack T``     WbAck for T
``wback_other``     a WriteBack of another line wants a data-out credit
=================== ==========================================================

What the model leaves out
-------------------------

* One line. Other lines appear only as snoops that may need the read port and
  data out, and as WriteBacks that use data-out credits but neither the read
  port nor the handover.
* Partial masks only. A full-mask write has no fill and an empty copy write.
* Read trackers, atomics (with the S6 merge of an atomic's result),
  non-snooped writes, errors, timeouts, quarantine and Retry, which is folded
  into the grant delay.
* The ordering engine. The oldest flag is an input that stays set until
  commit, and a ring entry is passed in its commit cycle.
* The window counter, W beat timing (all beats land at allocation), the fill
  buffer, CompAck, request credits other than the release slot, and ``m_dat``
  collisions.
* Snoop transit delay, and more than one snoop for the line at a time.
* At most one of these per cycle: a credit return, an other-line WriteBack, a
  CPU store, an oldest flag.
* Two snoop credits, two data-out credits and two snoop-response credits.
