Fabric protocol model
=====================

The bridge, the home directory and the CPU caches agree on line ownership only
through fabric messages, so the fabric protocol is model-checked message by
message before the tracker and snoop RTL is written. ``dv/murphi/tcb_fabric.m``
is that model. It is written in Murphi and checked with rumur. The cycle-level
snoop pipeline has a model of its own (see the snoop pipeline model guide).

One Murphi rule is one message taken or one decision made by an agent. Every
channel is a message store between two agents, and a message that its receiver
does not expect in its current state stops the run with an ``error``.

Model contents
--------------

The model holds the bridge as one fabric agent, one CPU cache and a home
directory per line. The home and the CPU cache follow the home obligations of
the interface specification (Fabric port, Home obligations). The home handles
one transaction per line at a time, and a CPU miss reaches the bridge as a
SnpInv.

.. list-table::
   :header-rows: 1
   :widths: 26 30 44

   * - Channel
     - Messages
     - Model
   * - Request (bridge to home)
     - ReadShared, ReadUnique, ClaimUnique, WriteBack, CleanEvict
     - In order per line, three entries. A step that releases and then
       acquires puts the release first.
   * - Response out (bridge to home)
     - CompAck, SnpRespI, SnpRespData
     - One CompAck and one snoop response per line.
   * - Data out (bridge to home)
     - WriteBack data, snoop data
     - One WriteBack flit per write tracker and one snoop flit per line,
       taken in any order relative to their headers.
   * - Snoop in (home to bridge)
     - SnpInv
     - One per line.
   * - Response in (home to bridge)
     - Grant, WbAck, Retry, Error
     - One per transaction ID.
   * - Data in (home to bridge)
     - ReadShared and ReadUnique data
     - One per transaction ID.

The AXI master allocates line ops in any order, up to a fixed count. A write
chooses its line, stream, byte mask (full, low half, high half) and, where the
run allows it, the relaxed attribute. A read chooses its line and stream. The
CPU cache takes lines in S or E with a miss, stores to a line it holds in E or
M, and evicts, writing M data back.

A write tracker goes through these states. Its transaction ID is its index, and
its slot holds the buffered bytes, the fill and the inheritance copy.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - State
     - Meaning
   * - ``W_WAIT``
     - Linked behind the head of its line.
   * - ``W_READY``
     - Head, needs an acquire (first time, after a Retry or after a loss).
   * - ``W_ACQ``
     - ClaimUnique (full mask) or ReadUnique (partial mask) outstanding.
   * - ``W_HELD``
     - Holds the line and its data, not committed.
   * - ``W_COPY``
     - Inheritance copy from the committed head in flight.
   * - ``W_COMMIT``
     - Committed and holding the line, combining window open.
   * - ``W_WBP``
     - WriteBack sent, waiting for WbAck.
   * - ``W_DONE``
     - Left the chain, waiting for its stream's commit pointer.

Flags on the tracker record a failed line op, a quarantine and a write-back
pending line that a snoop has already taken. A read tracker waits in its chain,
issues ReadShared as head whether or not its fence is open, holds a speculative
copy, and is linearized when the fence opens with the copy valid. It then sends
CleanEvict and leaves the chain.

Commits are applied at the end of every step in which their condition holds,
before any other message is taken, which is the same-cycle precedence of the
protocol rules. Fence events, inheritance copy starts and commit pointer steps
are applied the same way.

Sizes
-----

Each run is selected by the constant ``CONFIG``. Data is two bytes per line.
Every byte value names the write or CPU store that produced it, so a stale
byte is always seen.

.. list-table::
   :header-rows: 1
   :widths: 10 8 8 10 8 8 8 10 10 10 10

   * - Run
     - Lines
     - Streams
     - Write trackers
     - Writes
     - Reads
     - CPU stores
     - CPU misses
     - Retries
     - Errors
     - Relaxed
   * - 1 order
     - 2
     - 1
     - 2
     - 2
     - 1
     - 1
     - 2
     - 1
     - 1
     - no
   * - 2 streams
     - 2
     - 2
     - 2
     - 2
     - 1
     - 1
     - 1
     - 0
     - 0
     - yes
   * - 3 chain
     - 1
     - 2
     - 3
     - 3
     - 1
     - 1
     - 2
     - 0
     - 0
     - yes
   * - 4 liveness
     - 1
     - 1
     - 2
     - 2
     - 1
     - 1
     - 2
     - 1
     - 1
     - no

Every run has one read tracker and allows one timeout, which can hit an
acquire, a WriteBack or a ReadShared. Lines and streams are scalarsets, so
rumur reduces their symmetry.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Check
   * - Single writer
     - Per line, at most one of the CPU cache (E or M) and the bridge trackers
       owns the line. A tracker owns it in ``W_HELD`` and ``W_COMMIT``, and in
       ``W_WBP`` until the home takes the WriteBack or a snoop takes the data.
       No bridge shared copy exists while the CPU holds E or M.
   * - Data values
     - A ghost memory holds the latest visible write of every line. The CPU
       copy always equals it. A read returns it when linearized. Home memory
       equals it whenever no dirty copy is outside the home. A commit merges
       only current bytes, and every write takes effect at most once.
   * - Stream order
     - A ghost record per write holds its stream, relaxed attribute and status.
       Neither the ghost memory nor the CPU copy ever holds a non-relaxed
       write of a stream while an older write of that stream is not visible. A
       read is linearized only after every older write of its stream is
       visible or failed.
   * - Deadlock freedom
     - Every count is bounded, so every run ends. rumur's ``stuck`` deadlock
       check fails on any state without an enabled rule, and the only rule
       enabled in a drained state keeps it from failing there. Run 4 also
       proves the liveness property that a drained state is reachable from
       every state.
   * - Message checks
     - Unexpected messages, a tracker freed with a message in flight, an
       acquire while the home records the bridge as a holder, and a WriteBack
       the home can neither take nor drop stop the run.

The cover statements below must be hit, so a run in which a scenario cannot
happen fails. Runs 3 and 4 have one line, so the two covers marked
``-- two lines`` are deleted for them. Runs 2 and 3 have no Retry or Error, so
the cover marked ``-- retries`` is deleted for them.

* An inheritance copy lands, and a snoop cancels one.
* An uncommitted write gives ownership back, and a speculative read replays.
* A snoop takes data from a write-back pending line, and the home drops the
  WriteBack data after SnpRespData.
* A unique clean holder sends CleanEvict.
* A late Grant, fill, WbAck, read data and read response each end a
  quarantine, and an op behind a quarantined head fails at once.

Running the model
-----------------

Build in a folder outside the repository. For run *N*, generate the verifier
with the run's deletions (none for run 1, ``-e '/-- retries$/d'`` for run 2,
both for run 3, ``-e '/-- two lines$/d'`` for run 4), compile it and run it::

  sed -e 's/^  CONFIG: .*/  CONFIG: 3;/' -e '/-- two lines$/d' -e '/-- retries$/d' \
      dv/murphi/tcb_fabric.m > tcb_fabric_3.m
  rumur --threads 2 --deadlock-detection stuck --set-capacity 1073741824 \
      tcb_fabric_3.m --output tcb_fabric_3.c
  gcc -O2 -mcx16 -pthread tcb_fabric_3.c -o tcb_fabric_3 -lpthread
  ./tcb_fabric_3

A clean run ends with ``No error found``. Each run needs at most 700 MB.

Results
-------

All four runs were made with rumur v2025.02.02 on two threads.

.. list-table::
   :header-rows: 1
   :widths: 14 62 12 12

   * - Run
     - rumur result line
     - Wall time
     - Memory
   * - 1 order
     - ``3756697 states, 15999405 rules fired in 72s.``
     - 73 s
     - 284 MB
   * - 2 streams
     - ``4587595 states, 15731387 rules fired in 75s.``
     - 75 s
     - 359 MB
   * - 3 chain
     - ``9498364 states, 27212699 rules fired in 118s.``
     - 118 s
     - 667 MB
   * - 4 liveness
     - ``110015 states, 317542 rules fired in 2s.``
     - 2 s
     - 24 MB

Every run reported ``No error found`` with every cover hit. To confirm that the
checks can fail, eight faults were seeded one at a time into run 1. Seven were
caught. The eighth is a rule that the model cannot observe.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Seeded fault
     - Result
   * - Timed-out acquire leaves its chain at once
     - Tracker freed with its Grant in flight
   * - Uncommitted holder answers SnpRespData
     - CPU copy differs from the ghost memory
   * - Speculative read keeps its copy on a snoop
     - Single writer (shared copy beside a CPU owner)
   * - Non-relaxed write commits before it is oldest
     - Stream order
   * - Snoop does not cancel the inheritance copy
     - Copy lands without its source
   * - Write-back pending line answers SnpRespI
     - Single writer
   * - No CompAck for a late Grant
     - Deadlock
   * - Op behind a quarantined head waits instead of failing
     - Not caught. The model's home always answers in the end, so waiting is
       safe here. The rule bounds the wait when the home never answers.

What the model leaves out
-------------------------

* Non-snooped reads and writes (ReadNoSnoop, WriteNoSnoop, NsComp), atomics,
  ordered mode and the progress monitor, QoS and reservations.
* Credits, channel widths and timing. The snoop pipeline, its CAM match vector
  and the same-cycle cases are left to the snoop pipeline model.
* AXI IDs, bursts, B and R responses. The W beats of a line op arrive with its
  allocation, so the state between allocation and the last beat is not
  modeled.
* Error data on the data-in channel, which is modeled as an Error response.
* Software clearing a stream error. Once set, it stays set for the run.
* A second CPU cache, CPU-side messages and snoops other than SnpInv. The home
  serves a CPU miss in one step unless it has to snoop the bridge.
* Reset.
* More than three writes, two lines, two streams or one read tracker.

Decisions the specification must state
--------------------------------------

The model needed these rules beyond the protocol rules. The first one changes
a rule, and the rest complete them.

#. A quarantined tracker whose WriteBack timed out keeps answering snoops with
   SnpRespData and stays write-back pending until the late WbAck. The rule
   that every quarantined head answers SnpRespI loses the line's only copy
   (``model_wb_timeout_snoop.txt``). Quarantined acquires keep SnpRespI.
#. A WriteBack timeout still puts the stream in the error state and fails the
   ops behind the tracker at once. The write itself stays visible, and its B
   has already been sent.
#. Ownership passes to the home when the home takes the WriteBack. WbAck only
   ends the tracker's wait, and the home serves other agents from memory
   without snooping the bridge while the WbAck is in flight.
#. The home records that it took SnpRespData for a line and clears the record
   at its next grant of that line to the bridge. A WriteBack from a bridge
   that is no longer the owner is dropped and acknowledged when the record is
   set. Without the record it is a protocol error, which a correct bridge
   never causes.
#. A write inherits only from a committed write whose WriteBack has not been
   sent. The older write does not send its WriteBack while a copy from it is
   in flight. A write behind a write-back pending line waits for WbAck and
   then acquires.
#. A read whose copy a snoop drops after it was linearized leaves the chain
   without CleanEvict and returns the data it linearized.
#. A read failed behind a quarantined head returns SLVERR and leaves its
   stream's error state alone.
#. A late Retry or Error of a quarantined acquire ends the quarantine and the
   acquire is not resent. A late Grant or data is acknowledged before its
   CleanEvict is sent.
#. The model puts the stream in the error state when the failure is
   detected, and the younger uncommitted writes of the stream fail then. The
   RTL sets the state later, when the failed write retires at the commit
   pointer, as the interface specification states (Stream error state). The
   difference matters only for relaxed writes, which may commit in between
   and may pass the failed write anyway, so the later rule keeps every
   ordering property the model checks.
#. The home answers a CPU read miss without snooping the bridge when the
   bridge holds only a shared copy. A CPU write miss invalidates the copy.
#. An acquire from the bridge while the home still records the bridge as a
   holder of the line is a protocol error. Chain order and request-channel
   order rule it out, so the home model may check for it.

Counterexamples
---------------

Each counterexample is kept in ``dv/tests/cases/`` as a numbered message
sequence that a directed test can replay.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Trace file
     - What happened
     - Change
   * - ``model_wb_timeout_snoop.txt``
     - A WriteBack timed out and its quarantined tracker answered a snoop
       with SnpRespI. The CPU read stale memory while the WriteBack still
       carried ownership.
     - Rule changed (decision 1). Setting ``QUARANTINED_WBP_ANSWERS_I`` to
       ``true`` brings the failure back in run 4.
   * - ``model_wback_ack_in_flight.txt``
     - The CPU took the line after the home took an inherited write's
       WriteBack and before the WbAck arrived. The first single-writer check
       counted the waiting tracker as an owner.
     - Check corrected (decision 3). No rule changed.
