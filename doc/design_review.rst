===========================
Turnings-IOCB design review
===========================

Before design work started, the architecture plan was checked against the
requirements by working concrete cases through it cycle by cycle: requests that
meet on one line, full queues and rings, errors and timeouts in mid-stream, and
the budgets recomputed. Every finding below comes with a failing case, and the
plan was changed as the table states before the RTL was written. The last column
names the test or run that covers the case. A test marked "not yet written"
does not exist yet and is on the known-issues list.

The protocol models are run with ``make model``. They are not part of CI.


Architecture plan
=================

.. list-table::
   :header-rows: 1
   :widths: 7 33 9 29 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A committed line's window ends. The tracker sends WriteBack and is
       freed at once. A snoop for the line then misses the CAM and is answered
       SnpRespI, which overtakes the backpressured WriteBack. The home serves
       the CPU from memory and drops the WriteBack, which held the only copy.
     - serious
     - The home acknowledges every WriteBack with WbAck. Until then the tracker
       stays in the CAM as write-back pending and answers snoops with
       SnpRespData. The home drops WriteBack data only after it has taken
       SnpRespData for the line.
     - ``dr1_writeback_crosses_snoop``, fabric protocol model
   * - DR-2
     - A relaxed write commits early, is written back and frees its tracker
       while its ring entry is still ahead of the commit pointer, behind an
       older write that keeps being retried. Another stream reuses the index,
       and the stale ring entry later drives that tracker's oldest flag and
       fence event. Freeing the source of an inheritance early does the same.
     - serious
     - A write tracker is freed only after its line is released and its
       stream's commit pointer has passed its ring entry.
     - ``dr2_relaxed_behind_retried``. ``make formal`` proves at 4 trackers,
       unbounded, that the oldest flag and the fence name a tracker only
       while its own entry is at the commit pointer, given that no tracker is
       appended while its entry is live. With the write tracker array
       connected it proves, also unbounded, that a tracker is freed only
       after its stream's commit pointer has passed its ring entry, that no
       tracker is appended while its entry is live, and that writes of a
       stream commit in order. ``tcb_order_prop_chk`` asserts these in every
       simulation and ``tcb_wr_inv_chk`` in the write tracker unit
       testbenches.
   * - DR-3
     - A 64-line AW is accepted, but only 8 of its line ops fit the ring. An AR
       of the same stream to line 62 finds neither a CAM entry nor a fence,
       issues ReadShared and returns data older than the write.
     - serious
     - An AR waits at ingress while an older AW of its stream still has line
       ops to allocate. An AW and an AR accepted in the same cycle are ordered
       AW first.
     - ``dr3_long_aw_small_ring``, ``tb_ingress`` (every read line op after the
       last line op of each older AW of its stream)
   * - DR-4
     - A write links behind a read of the same line. The issue pointer passes
       the write while the read is head. When the read leaves, the write is
       head and oldest but has no path to the acquire slot, and the stream
       hangs. A re-acquire after a loss could also put two acquires for one
       line on the fabric.
     - serious
     - A re-acquire set feeds the acquire slot next to the issue heads. Only a
       chain's head acquires, and a successor acquires only after its
       predecessor has left the chain. Ordered mode gates every acquire of its
       stream.
     - Re-acquire after a loss: ``dr4_reacquire_after_loss``, fabric protocol
       model and snoop pipeline model. A write behind a read of its line, and
       a read behind a write in its window: ``dr4_read_write_same_line``.
       Losses in ordered mode: ``progress_younger_loss``,
       ``progress_ordered_mode``.
   * - DR-5
     - Three partial writes A, B and C to one line commit in consecutive
       cycles. C's inheritance copy reads B's slot before A's bytes have
       landed there, and a snoop that decides on B reads B's slot too early.
       A's write is lost.
     - serious
     - A stays head and answers snoops until the copy has landed in B's slot.
       Only then is B head and committed. Copy and atomic writes have the top
       priority on the write-side write port and a fixed latency.
     - ``dr5_partial_chain_snoop``, snoop pipeline model
   * - DR-6
     - A credit return of one per cycle per class caps acquires, releases and
       CompAcks at one per cycle, so writes and reads running together get
       about 0.5 lines per cycle each.
     - serious
     - Credit returns carry a count. Request and CompAck have a write-side and
       a read-side slot, and two responses come in per cycle.
     - ``perf_write``, ``perf_read`` and ``dr6_writes_reads``, each failing
       below 0.9 lines per cycle (see R3-6).
   * - DR-7
     - Back-to-back snoops that need data share one reserved data-out credit.
       The second waits for a credit round trip and is answered after about
       11 cycles.
     - serious
     - The bridge hands out a snoop credit only while it can set aside one
       data-out credit and one snoop-response credit for that snoop.
     - ``snoop_bound``, and ``snoop_bound_credit_stall`` with acquire and
       release credits withheld for long stretches
   * - DR-8
     - A compare-and-swap commits and a CPU store's snoop finds it executing.
       The atomic's result write waits behind 16 fills on the write port, so
       the snoop is answered after about 24 cycles.
     - serious
     - Copy and atomic writes have the top priority on the write-side write
       port and land at a fixed latency. The snoop takes the result by bypass
       or reads after it lands.
     - ``dr8_cas_store_race``, ``atomic_snoops``
   * - DR-9
     - A latency-class W beat waits behind about 64 fills from bulk partial
       writes, and its line commits about 160 cycles after its last beat.
     - serious
     - Fills pass through a fill buffer covered by data-in credits and
       alternate with W beats, so a W beat waits at most one cycle.
     - ``dr9_latency_behind_fills``, ``qos_latency``
   * - DR-10
     - Five latency writes of one stream each get one slot per 8-cycle
       rotation, so the fifth commits 123 cycles after its last W beat.
     - serious
     - Class 3 holds at most its reservation (4 after reset). Latency acquires
       win over bulk acquires in every cycle, and the slot table only orders
       the latency streams.
     - ``dr10_latency_bursts``. The class 3 cap: ``qos_reservations``.
   * - DR-11
     - A ReadUnique times out and its line op fails, so the next write in the
       chain acquires while the first request is still live. The late data is
       released with CleanEvict after the second grant, and the home drops the
       bridge while it holds the line in M, so two agents own the line. A late
       WriteNoSnoop after SLVERR does the same.
     - serious
     - A timed-out tracker stays head of its line with its transaction ID,
       quarantined until the late answer or reset. Its line op fails and its
       stream enters the error state.
     - ``dr11_late_response``, fabric protocol model. A read answered late,
       with a write and a read behind it: ``read_errors``.
   * - DR-12
     - Line 10 of a 4 KB buffer gets an Error. It retires, the younger writes go
       on, and the flag and the MSI become visible while line 10 never does.
     - serious
     - A failed write puts its stream in the error state. Every younger write
       and atomic of the stream fails with no memory effect until software
       clears the stream's error bit.
     - ``error_mid_stream``
   * - DR-13
     - A refused burst makes no line op, so its W beats are never accepted and
       the W channel hangs. Refusing bursts that cross 4 KB also went against
       the requirement to split there.
     - minor
     - A refused burst's W beats are accepted and dropped, and its responses
       leave in per-ID order. A burst that crosses 4 KB is split at the
       boundary.
     - ``dr13_refused_then_write`` (refused atomic, then bursts across a 4 KB
       boundary), ``flag_msi_after_page``, ``refused_ar``, ``atomic_refused``,
       ``tb_ingress``
   * - DR-14
     - Software resizes the ring of idle stream 0 over entries that busy stream
       3 still uses, which corrupts stream 3's ring.
     - minor
     - A ring context write takes effect only while no write is outstanding.
       Any other context write is ignored and logged.
     - ``tb_order`` (context write while busy is ignored), ``tb_csr`` (the
       ignored write is logged), ``dr14_ctx_write_busy``
   * - DR-15
     - One refill read port shared by the issue and commit heads limits a
       stream to 0.5 lines per cycle.
     - minor
     - The ring pool has two read ports.
     - ``perf_write``
   * - DR-16
     - A latency write whose line is held by another stream's uncommitted
       write can wait for that stream and for a CPU snoop, so no bound covers
       it.
     - minor
     - None in the design. The 120-cycle bound is stated for a latency write
       whose line no other stream holds, whose stream's older writes have
       committed, and whose acquire the home does not refuse. The latency run
       generates such writes and takes the maximum over all seeds.
     - ``dr16_latency_line_held``, ``qos_latency``



Specification
=============

The rules added while the interface was specified (inheritance during a snoop,
timeouts, atomics and ordered mode) were reviewed in the same way.

.. list-table::
   :header-rows: 1
   :widths: 7 27 8 26 16 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Status
     - Covered by
   * - R2-1
     - Two rules disagree on a snoop that meets an inheritance copy. One lets
       the snoop take the older write's data while the copy is still in
       flight, the other makes the younger write head and committed once the
       copy lands. Followed together, the younger write either takes effect
       twice or is lost.
     - serious
     - The line-chain rule wins. Before the copy lands, the snoop takes the
       older write's data and cancels the copy, and the younger write acquires
       for itself later. From the landing cycle on, the snoop finds the
       younger write. The decide stage uses the current head bits, so a head
       change after the compare is followed.
     - Fixed in the specification, the write tracker and the snoop handler.
       In the landing cycle the tracker names the younger write's slot to the
       snoop.
     - ``pipe_land_head``, ``dr5_partial_chain_snoop``, ``tb_wr_tracker``,
       snoop pipeline model
   * - R2-2
     - One fabric response is lost. The timed-out tracker stays quarantined at
       its stream's commit pointer, so every later write of the stream and
       every op behind it on the line waits for ever, and the AXI port hangs
       despite the timeout.
     - serious
     - The commit pointer passes a timed-out entry. Every op queued behind a
       quarantined head, and every op that links behind it later, fails at
       once with SLVERR.
     - Fixed in the specification and the write tracker. A response that
       never comes still holds the quarantined tracker, and the trackers of
       the ops failed behind it, until reset.
     - ``r2_lost_response``, ``dr11_late_response``, fabric protocol model
   * - R2-3
     - An atomic and a read with the same ID are both outstanding. With
       separate return orders, the master can take the atomic's old value for
       the read's data.
     - serious
     - Reads and atomics of one ID share one R order, set by acceptance. An AW
       and an AR accepted in the same cycle are ordered AW first.
     - Built in the R return unit, which keeps one order table for reads,
       refused bursts and atomics.
     - ``atomic_read_r_order``, ``atomic_refused``, ``r_order_one_id``,
       ``tb_rd_return``
   * - R2-4
     - A busy stream enters ordered mode and is to leave it when it has no
       uncommitted write. Its traffic never lets the ring empty, so it stays
       in one-line-at-a-time mode for ever.
     - serious
     - On entering ordered mode the stream saves its allocate pointer. It
       leaves ordered mode and clears its loss count when the commit pointer
       reaches that mark. In normal mode the count clears when the commit
       pointer reaches a mark saved at the first loss.
     - Built in the progress monitor.
     - ``progress_ordered_mode``, ``tb_progress``


Read path, atomics and QoS
==========================

The read tracker, the R return unit, the atomic unit, the progress monitor and
the QoS arbiter changed the architecture, so their interfaces were worked
through in the same way before and while they were integrated. Cases marked
open are on the known-issues list.

.. list-table::
   :header-rows: 1
   :widths: 7 27 8 26 16 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Status
     - Covered by
   * - R3-1
     - A long read burst holds the R channel while its next line op waits for
       a read tracker. Every other tracker holds data that waits for R, and
       the last free trackers are reserved for class 3, so the bulk line op
       never allocates and R never moves.
     - serious
     - The line op that the R channel waits for is allocated past the class
       reservations. Read line ops allocate in AR order, so it is the oldest
       unallocated one.
     - Fixed in ingress, the read tracker and the R return unit.
     - ``tb_rd_return`` (a reserve that only that line op may pass),
       ``tb_ingress``
   * - R3-2
     - A read and a younger write of its stream allocate in the same cycle.
       If the read took its fence from the table after the write's update, it
       would wait for a write that it must not wait for, and a write whose
       fence event falls in the read's allocation cycle would leave the read
       waiting for an event that has passed.
     - serious
     - The fence is read from the table as it stood before the allocation
       cycle, and a fence event in the allocation cycle is bypassed.
     - Fixed in the read tracker.
     - ``tb_rd_tracker``
   * - R3-3
     - The QoS arbiter offers its pick from registers, one or two cycles after
       the request. A tracker that failed or lost its line in between would
       still be held and send an acquire it no longer wants.
     - serious
     - The tracker's hold register drops a pick whose tracker has stopped
       requesting, and the write tracker checker asserts it.
     - Fixed in the write tracker. The read tracker did so already.
     - ``random_errors``, ``random_read_errors``, ``progress_ordered_mode``
   * - R3-4
     - The tracker arrays count held trackers from registered valid bits, two
       cycles behind an allocation. Back-to-back allocations let every class
       take one tracker past its reservation.
     - minor
     - The arbiter counts the allocations of the current and the previous
       cycle as held.
     - Fixed in the QoS arbiter.
     - ``qos_reservations``, ``tb_qos_arb``
   * - R3-5
     - A failed atomic returns SLVERR on R before its W beat has arrived. If
       its operand entry were freed at R, the late W beat would land in the
       entry of a younger atomic.
     - serious
     - An operand entry is freed only after both its R beat and its W beat.
     - Fixed in the atomic unit.
     - ``tb_atomic``
   * - R3-6
     - The reservations leave 124 trackers of each side to bulk classes, and
       the arbiter adds a cycle or two to each acquire. A tracker then lives
       about 140 cycles in the target runs, against the 138 cycles at which
       124 trackers still give 0.9 lines per cycle.
     - serious
     - Combining windows end early while fewer than a quarter of the
       trackers are free, and both tracker arrays count held trackers from
       next-cycle state, so the arbiter sees a freed tracker at once.
     - Fixed in the tracker arrays.
     - ``perf_write``, ``perf_read``, ``dr6_writes_reads``
   * - R3-7
     - A read links behind a write that times out, or a write behind a read
       that times out. The chain failure reaches only the successors in the
       same tracker array, so the op waits for the late answer instead of
       failing at once.
     - serious
     - Pass the chain failure between the arrays. The read tracker has the
       ports for it.
     - Fixed in the write tracker and at the top level. The write tracker
       passes the failure to a read successor and takes it from the read
       trackers, and a failed head leaves its chain only after its successor
       has been told.
     - ``read_errors``, ``tb_wr_tracker`` (a timed-out write with a read, a
       write and a read behind it), ``tb_rd_tracker``
   * - R3-8
     - A stream's oldest write is an atomic that holds its line. A snoop reads
       the write-side array in the cycle the atomic would commit, so the
       atomic waits, and a snoop deciding in that cycle takes its line.
     - minor
     - A snoop read no longer holds off an atomic's commit. The atomic
       commits, and its read waits in the atomic unit until the read port is
       free or a snoop reads its slot, which is then also its read. Snoop
       data is handed over two cycles after the read with the result of such
       a shared read merged in, so every snoop is answered in 7 cycles. A
       snoop that finds an oldest atomic holding its line and data without
       the execution grant commits it, and its execution goes with the
       snoop's slot read in the next cycle.
     - Fixed in the line buffer, the atomic unit, the snoop handler and the
       write tracker.
     - ``r38_atomic_snoop_commit``, ``r38_atomic_becomes_oldest``,
       ``atomic_snoops`` (the atomic commit checker asserts the rule in every
       test), ``tb_atomic``, ``tb_line_buffer``
   * - R3-9
     - A bulk acquire sits in a tracker array's hold register while the
       fabric interface's bulk queue is full. A latency write's acquire is
       picked behind it and waits until the queue drains, so under request
       backpressure the latency wait has no bound (343 cycles from the last
       W beat to the acquire in ``qos_latency_bulk_backpressure``).
     - serious
     - A latency pick replaces a held bulk acquire that the fabric interface
       refuses, and the bulk tracker requests again. A bulk candidate whose
       request drops no longer costs its stream the turn.
     - Fixed in the acquire hold register and the QoS arbiter.
     - ``tb_acq_hold``, ``tb_qos_arb`` (latency first under bulk refusals),
       ``qos_latency_bulk_backpressure``


Closure changes
===============

Four late changes were worked through from the interface and architecture
documents alone: urgent refill arbitration, latency-first CompAck and report
picks, atomic admission at the front of the AW queue, and the APB wait state.
The RTL was not read for this review and no simulation was run for it. A row
with severity none records a case that was checked and found sound.

.. list-table::
   :header-rows: 1
   :widths: 7 33 9 29 22

   * - ID
     - Failing case or case checked
     - Severity
     - Fix or reason for none
     - Covered by
   * - CR-1
     - Refill grant bounds recomputed. One urgent stream after three urgent
       grants in a row loses one grant to the round robin over every
       requester and wins the next, so 2 cycles. With one other urgent stream
       the worst order is the other stream, the round-robin grant, then its
       own, so 3 cycles. A request that is not urgent, with the other 63
       streams urgent, waits for at most 63 round-robin grants to others,
       each after at most three urgent ones, so 256 cycles, and the oldest
       entry shows within 259 cycles. A failed write leaves the urgent count
       through the commit pointer like one that commits.
     - none
     - The bounds in the table hold as stated. The urgent inputs come from
       flops and a context write is applied only to an empty stream, so the
       count starts from zero.
     - ``tb_order``, ``qos_latency``, ``dr10_latency_bursts``,
       ``c_refill_urgent_first``
   * - CR-2
     - Latency-first CompAck and report picks. A latency CompAck owed from
       cycle *c*\ +3 meets a bulk turn counter at three. It waits for a
       latency CompAck that completes the four, the bulk turn and the two
       other latency CompAcks, and leaves at *c*\ +7. A bulk CompAck waits
       for the other bulk ones, each behind at most four latency sends, and
       its own four, so 5 *B* - 1 sends. The report pick gives the same
       counts with four class 3 trackers.
     - none
     - The bounds hold under the stated conditions, a free CompAck credit and
       class 3 at its default reservation. A tracker freed before its CompAck
       leaves keeps its latency owed bit, so more than four latency CompAcks
       can be owed only while CompAck credits are short, which the budget
       already excludes.
     - ``qos_latency`` (CompAck pick), ``compack_credit_one`` (bulk
       CompAck bound with one CompAck credit), ``tb_wr_tracker`` (report
       pick, bulk bound, and the bulk turn behind a backlog of latency
       reports)
   * - CR-3
     - An atomic at the front of the AW queue waits with the R order table
       full, two ARs in the AR buffer behind it and plain AWs behind it.
       Every entry it waits for belongs to an AR or atomic accepted before
       it, and each of those waits only for AWs ahead of it in the queue and
       for W beats that come before its own. An older AR takes its R order
       entry before it leaves the AR buffer, so it never waits for the
       atomic. An AR and an atomic that take entries in one cycle find the
       two free entries that ARREADY and admission both require.
     - none
     - There is no cycle between the AW queue, the AR buffer and the R order
       table, and an atomic waits for at most two older ARs.
     - ``atomic_r_order_full``, ``atomic_read_r_order``,
       ``atomic_operand_full``, ``c_ar_behind_atomic``
   * - CR-4
     - The count of unadmitted atomics in "Read ingress" names the skid
       output and the skid hold entry. "Ingress and allocation" uses a hold
       register for an atomic that is already admitted. Read that way, an
       atomic in the second skid entry behind a plain AW held by a full ring
       is not counted, and an AR of the same ID accepted next takes its R
       order entry first, so its R leaves before the atomic's. An admitted
       atomic in the hold register is counted but is never admitted again,
       so the AR's count never reaches zero and every later atomic waits for
       that AR. If that register holds the AW itself, the AW count of an AR
       of its stream misses it too, and the read can pass the atomic.
     - minor
     - Name both entries of the AW skid buffer in the count and state that an
       admitted atomic is not counted, as "Read ingress" in the architecture
       document now does. The RTL follows that reading. The count adds an
       unadmitted atomic at the skid output and an atomic in the skid hold
       entry, and leaves out an atomic at the skid output that was already
       admitted.
     - ``tb_ingress``, which checks that the R order entries are taken in
       acceptance order. Two planted faults, applied to a copy, fail it. A
       count without the skid hold entry lets an AR take its entry ahead of
       an older atomic, and a count that includes an admitted atomic stops
       all progress.
   * - CR-5
     - An APB read followed at once by a write to the same register, and a
       write followed at once by a read of it. The read's address is
       captured in its setup phase and its values in its first access cycle,
       and a write takes effect at the end of its only access cycle, before
       the next setup phase.
     - none
     - Each access sees the register as the one before it left it.
     - ``csr_regs``, ``tb_csr``
   * - CR-6
     - An APB write set up in the last cycle with ``rst_n`` low. "APB port and
       registers" gives it a wait state in the first cycle after reset, but
       "Reset" says that an APB transfer in its access phase completes in that
       cycle. A write set up two cycles before the end of reset is in its
       access phase in the last reset cycle. The ``s_apb_pready`` row holds
       it low in the first cycle after reset because it was set up during
       reset, but the paragraph gives a wait state only to a setup in the
       last reset cycle and to a read, so it completes at once.
     - minor
     - Fixed. "APB port and registers" now states the only rule. An access
       that overlaps reset is not performed, and one still in its access
       phase in the first cycle after reset completes there, because
       ``PREADY`` is high in that cycle. The CSR block resets its word
       address, read wait and read data registers and blocks the write of
       that cycle.
     - ``tb_csr`` (reset in the setup phase and in the access phase of reads
       and writes, one and two reset cycles), ``first_cycle_after_reset``,
       ``a_overlap_no_write``, ``a_ready_after_reset``
   * - CR-7
     - An APB read of ``CNT_COMMITS`` has its first access cycle while the
       count is nonzero, and then ``rst_n`` is low for one cycle. The read is
       still in its access phase, so it waits in the first cycle after reset
       and completes in the second. It is said to return the values of its
       first access cycle, which came before the reset, while the register
       now reads zero. A testbench cannot tell which value to expect.
     - minor
     - Fixed. The read is not performed and completes in the first cycle
       after reset with ``PRDATA`` zero. ``PRDATA`` reads zero from reset
       until the first read completes.
     - ``tb_csr`` (a read with reset in its access phase for one cycle),
       ``a_prdata_after_reset``


Code review of the closure release
==================================

A code review of the RTL and the flow of the closure release found the cases
below. Each was fixed in the RTL or the flow, and the last column names the
test or run that covers it. CL-15 was found by the seed regression.

.. list-table::
   :header-rows: 1
   :widths: 7 33 9 29 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CL-1
     - At 32 write and 32 read trackers the RAM wrapper built the line
       buffer's two 32 x 512 slot arrays from flops, because it used the
       register file macro only for 128-entry arrays. The unit netlist had
       220,484 cells, which did not fit in memory under Verilator and could
       not be laid out, so the layout build was not the release design.
     - serious
     - Every array over 4,096 bits is mapped to a register file macro at
       every size (``fakeregfile_64x64`` up to 64 words, with unused rows),
       and an array over 4,096 bits that no macro fits stops elaboration.
     - ``tb_line_buffer`` at 4, 32 and 128 slots, ``make gate-unit-tb
       U=line_buffer``, ``make pnr PNR_UNIT=line_buffer``
   * - CL-2
     - No top-level test had run with every unit netlist at once. The
       ingress, ordering engine, R return and line buffer netlists had
       never run under the harness.
     - minor
     - The whole layout netlist runs under ``make gate-test``.
     - ``make gate-test``
   * - CL-3
     - The word address, read data and read wait registers of the APB path
       had no reset, and the read wait register loaded an input-dependent
       value while ``rst_n`` was low. The routed CSR netlist left reset with
       ``s_apb_prdata`` and ``ctx_rd_stream`` unknown. See also CR-6 and
       CR-7.
     - serious
     - The registers reset to zero, and an access that overlaps reset is
       not performed.
     - ``tb_csr``, ``apb_reset_overlap``, ``first_cycle_after_reset``,
       ``make gate-x-rtl-csr``, ``make pnr PNR_UNIT=csr``
   * - CL-4
     - The write tracker's ``decode`` shifted a one-bit hit by the copy
       pipeline's source index, which has no reset. Verilog makes the result
       unknown for an unknown index even with the hit low, so the RTL gave
       an unknown ``m_leave_valid`` in simulation while the netlist did not.
     - minor
     - The decode shifts a one and ANDs the hit into the result.
     - ``make gate-x-rtl-wr_tracker``
   * - CL-5
     - The rule "latency first, one bulk turn after a run of latency picks"
       was written three times with small differences, in the refill
       arbiter, the CompAck pick and the report pick, and two of them kept a
       register that always equalled the run compare.
     - minor
     - One module, ``tcb_turn_count``, serves all three, with its bound
       asserted once in ``tcb_turn_count_chk``. The behaviour is the same
       cycle for cycle.
     - ``tb_order``, ``tb_fabric_if``, ``tb_wr_tracker``, ``make synth``
   * - CL-6
     - The report pick's bulk bound was asserted, but no unit test reached
       it, so a planted fault that never gave the bulk turn passed both
       write tracker builds. No test reached the bulk CompAck bound either.
     - minor
     - A directed unit test saturates the latency reports, and a top-level
       test holds the bridge to one CompAck credit under continuous latency
       writes. The planted fault, applied to a copy, fails the unit test.
     - ``tb_wr_tracker`` (128 trackers), ``compack_credit_one``
   * - CL-7
     - The R return unit kept the youngest R order entry of each of the 256
       AXI IDs in a table of 2,048 flops with three 256-way lookups, which
       duplicated the IDs that the entries already hold.
     - minor
     - Each entry carries a flag that marks it the youngest of its ID, and
       the AR and atomic ports compare their ID with the flagged entries.
       The ports behave the same cycle for cycle.
     - ``tb_rd_return``, ``r_order_one_id``, ``random_reads``,
       ``make synth``
   * - CL-8
     - Four decodes shifted a valid bit by an index register without reset:
       the write tracker's stream error decode (``err_stream_reg``), the
       acquire hold register's mask (``hold_idx_reg``), the read tracker's
       ``decode`` and the hold pick's mask. In 4-state simulation the whole
       vector was unknown while the valid was low. The write tracker's
       ``stream_err_seen`` was unknown for about 110 cycles after reset, so
       an entry reaching its commit point with the grant in that time would
       give an unknown ``commit`` and ``pass_vec`` bit. ``acq_req_vec`` and
       ``m_acq_valid`` were unknown until the QoS arbiter first loaded a
       bulk pick. The netlists were correct.
     - minor
     - Each decode shifts a one and ANDs the valid into the result, as in
       CL-4.
     - ``tb_acq_hold``, ``tb_wr_tracker`` and ``tb_rd_tracker`` (4 and 128
       trackers), ``make gate-x-rtl-wr_tracker`` and ``make
       gate-x-rtl-rd_tracker``. These X checks drive every input with known
       values and passed before the fix as well. The unknown outputs were
       shown, and their fix checked, in one-off Icarus runs of the same
       testbenches with the arbiter's pick index unknown while its valid
       is low.
   * - CL-9
     - The fabric interface's timeout period and enable registers
       (``period_last_reg``, ``timeout_on_reg``) drive the timeout tick and
       the age counters' enable but had no reset. With a one-cycle reset
       they loaded the CSR's ``TIMEOUT`` register before it was reset, and
       the tick counter stayed unknown in 4-state simulation.
     - minor
     - Both reset to the values of the ``TIMEOUT`` reset value of 4096
       cycles (a period of 512 cycles, enabled). A longer reset behaves as
       before.
     - ``tb_fabric_if``, ``make gate-x-rtl-fabric_if`` (which drives a
       known ``TIMEOUT`` in reset and passed before the fix as well),
       ``reset_all_busy``, ``apb_reset_overlap``. The unknown tick counter
       was shown in a one-off Icarus run with ``TIMEOUT`` unknown at the
       reset edge.
   * - CL-10
     - ``irq`` came straight from the CSR block's register, which clears
       only at the first reset edge, so it could be high in the first cycle
       with ``rst_n`` low. The top-level testbench checked the outputs in
       reset only from the second reset cycle.
     - minor
     - The top gates ``irq`` with ``rst_n`` like the valids, readies and
       credit returns. The testbench checks those outputs and ``irq`` in
       every cycle with ``rst_n`` low.
     - ``apb_reset_overlap`` (a one-cycle reset while ``irq`` is high), the
       self-test fault ``irq_in_reset``
   * - CL-11
     - Five checker assertions required the outputs of the fabric
       interface, atomic unit, line buffer, progress monitor and snoop
       handler to be known. The checkers are compiled only into Verilator
       builds and the proofs, which are 2-state, so these assertions could
       not fail.
     - minor
     - The assertions are removed. Unknown outputs are checked by the
       gate-level X checks in Icarus.
     - ``make gate-x``, ``make gate-x-rtl-<unit>``
   * - CL-12
     - The R return unit's youngest-entry encoders OR the tags of the
       matching entries together, which is right only if each ID has at
       most one live entry flagged youngest. Nothing asserted that, nor
       that a new entry links behind that entry.
     - minor
     - ``tcb_rd_return_chk`` asserts in every cycle that the IDs on the AR
       and atomic ports match at most one live youngest entry, and that a
       new entry links behind the live youngest entry of its ID unless that
       entry leaves in the same cycle (an AR behind an atomic of its ID
       taken in the same cycle links behind the atomic).
     - ``tb_rd_return`` (32 and 128 read trackers), ``random_reads``.
       Planted faults, applied to a copy, fail ``tb_rd_return``. An AR that
       does not link behind the youngest entry of its ID fails
       ``a_ar_link``. A youngest flag that a newer AR does not clear fails
       ``a_pred_not_young`` and, with that assertion left out,
       ``a_aw_one_youngest``.
   * - CL-13
     - The ingress output ``aw_pending`` (64 stream compares) had no
       consumer, and the top's comment on its unconnected outputs said
       their consumers were not built yet.
     - minor
     - ``aw_pending`` and the testbench model behind its check are removed.
       The comment gives the reasons for the outputs still left
       unconnected (``rbeat_valid``, ``aexe_ready``, ``aord_tag``), which
       their checkers and the X rules use.
     - ``make lint``, ``tb_ingress``
   * - CL-14
     - Control registers without reset, masked by valid bits: the R order
       table's picked and first line op flags, the AR buffer's wait and
       order counts, and the burst table's W done flags and line op counts.
       They were safe in simulation and in the gates, but control state
       must be reset.
     - minor
     - The registers reset to zero.
     - ``tb_rd_return``, ``tb_ingress``, ``make gate-x-rtl-rd_return``,
       ``make gate-x-rtl-ingress``
   * - CL-15
     - A write tracker can hand its bulk line to a younger write while its
       own bulk CompAck is still owed, and then take a latency-class line
       op. The new acquire reuses the transaction ID and waits for that
       CompAck, which the CompAck pick still treats as bulk. With one
       CompAck credit the latency write committed 682 cycles after its last
       W beat, and every acquire waited behind it in acquire order.
     - serious
     - Fixed. The fabric interface exports its owed write-side CompAcks
       (``ack_due_w``), and the write tracker allocation takes a free
       tracker that owes one only when every free tracker does. An owed
       CompAck is raised to the latency level while a latency-class acquire
       waits on its transaction, which shortens the wait when every free
       tracker owes a CompAck. That case can still miss the budget with one
       CompAck credit ("Turnings-IOCB architecture", section "Budgets").
     - ``compack_credit_one`` at seeds 180590879, 358112028, 1710607027 and
       203561987 (95 and 96 cycles), ``tb_wr_tracker`` (directed allocation
       among free trackers that owe a CompAck, ``a_alloc_owes_no_ack``),
       ``tb_fabric_if`` (owed CompAcks every cycle, directed promotion,
       ``a_ack_latency_level``)


Tape-out review
===============

A review of the RTL for tape-out found the cases below. Each was first shown
by a test or an assertion that failed on the RTL of the time. Where the
testbench model had the same timing as the RTL, the model was corrected to
the rule as well.

.. list-table::
   :header-rows: 1
   :widths: 7 33 9 29 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RV-1
     - A read times out, and its late Error frees the line while a write to
       the same line links behind it. If the link arrives in the cycle in
       which the read's leave is picked, the read leaves one cycle before the
       failure is sent to the write. If it arrives in the leave cycle, the
       failure is never sent, so the write gets OKAY instead of SLVERR and
       its stream does not enter the error state.
     - minor
     - A chain-failed read with no successor picks its leave only when no
       CAM insert to its line was made two or three cycles before, because
       the link of such an insert can still arrive in the pick or the leave
       cycle. An op that links behind it ends the wait, and the read leaves
       after the failure has been sent. The entry checker asserts that a
       chain-failed read leaves only after its successor was sent the failure
       and that no op links behind it in its leave cycle
       (``a_leave_after_failure``).
     - ``tb_rd_tracker`` at 4 and 128 trackers (a link in the pick cycle and
       in the leave cycle, and on every leave of the random traffic the
       model checks that a write behind a failed read was sent the failure)
   * - RV-2
     - Three writes on ID 1 are followed by one on ID 2, and the first B of
       ID 1 is held on the port until the ID 2 write has committed. The burst
       table picked B round robin over its entries from a pointer, and the
       later bursts of ID 1 sat in the entries above it, so ID 1 was answered
       three times in a row before ID 2 (B in cycles 4052, 4053 and 4054 for
       ID 1, 4055 for ID 2). A ready ID could wait for as many B as the table
       has entries, where "Write responses" in the interface serves the IDs of
       ready bursts round robin.
     - minor
     - The pick is a tree over the ready bursts, which have distinct IDs. Its
       key puts the IDs up to the last one served behind the others, so the
       first ready ID after the last one served is answered, wrapping at the
       top ID. To meet the period the tree has four-way nodes and an
       eight-way root, and the picked burst is cleared from the table in the
       next cycle, so the tree ends at registers. The burst table alone
       synthesizes to 46,543 cells with +290.7 ps of setup slack, against
       35,655 cells and +494.8 ps before.
     - ``b_id_turns``, ``tb_ingress`` (the case of the finding, with the
       order worked out from the rule), ``a_bt_turn``. The old pick, applied
       to a copy, fails ``tb_ingress`` and ``a_bt_turn``.
   * - RV-3
     - A read with no fence gets its data, and a snoop of its line decides
       in the next cycle, when the fill done arrives. The data is already in
       the slot and the fence is open, but the tracker counted the data only
       from the cycle after the fill done. It dropped the data, sent a second
       ReadShared and counted a replay in ``CNT_REPLAYS``.
     - minor
     - Good data counts as in the slot from the cycle after its arrival, in
       which the read array has been written. The entry checker asserts that
       a read that holds its line and has not failed has valid data
       (``a_held_data``), and that a snoop drops data only while the fence is
       closed (``a_drop_fence_closed``).
     - ``tb_rd_tracker`` at 4 and 128 trackers (a snoop in the fill done
       cycle with the fence open)
   * - RV-4
     - The write tracker had the fault of RV-1. A write times out and its
       late Error frees the line while a write or a read links behind it. A
       link in the leave pick cycle reaches the successor one cycle after the
       failed write has left, and a link in the leave cycle is never sent
       the failure, so a younger write acquires, commits, gets OKAY and its
       stream does not enter the error state.
     - minor
     - The conflict CAM flags the entries of the line of an insert of either
       tracker made two or three cycles before (``insert_match_w``,
       ``insert_match_r``), and the write tracker takes that flag as the read
       tracker does. A chain-failed write with no successor picks its leave
       only when no insert to its line was made two or three cycles before. A
       picked leave of a chain-failed write that a copy landing holds back is
       dropped and picked again. The entry checker asserts
       ``a_leave_after_failure`` as on the read side.
     - ``unit_wr_tracker_leave_link`` and ``unit_wr_tracker_leave_link_4``
       (a write or a read linking in the pick cycle and in the leave cycle)
   * - RV-5
     - A write that links behind a committed holder of its line, in the
       cycle in which another chain's tracker leaves with the index that the
       write's entry still holds as its predecessor from an earlier
       occupant (0 after a head link, or its start value), loses its
       write-predecessor flag. It then does not inherit the line, waits out
       the holder's combining window and acquires the line itself. Found by
       a top-level run with every register starting at zero.
     - minor
     - The leave is compared with the predecessor that the link of the same
       cycle writes, so a stale field is never read, and a predecessor that
       leaves in the link cycle also clears the flag.
     - ``tb_wr_tracker`` at 128 trackers (``directed_inherit_leave``: tracker
       0 leaves at a copy landing in the cycle a write links behind tracker
       1, and the write must inherit), at every register start value
   * - RV-6
     - A read line op times out while every other read tracker holds a read
       of another ID. Its SLVERR begins its burst on R, and the burst's next
       line op waits for a tracker. The quarantined tracker is not freed
       before the late answer, the other reads wait for R behind the burst,
       and R stops for every ID. A read failed behind a quarantined op holds
       its tracker in the same way.
     - serious
     - The R return unit parks such a burst. While a read tracker is
       quarantined, or holds a read failed behind a quarantined op, a begun
       burst whose next line op finds no read tracker free moves to a park
       register and gives up R. It takes R back at the first burst boundary
       after that line op is allocated, ahead of any burst that has not
       begun. The interface allows this one exception to contiguous bursts.
       Returning at the allocation rather than at the data keeps a second
       burst from waiting for a tracker while one is parked. The R
       return checker asserts the cause of a park, that no other burst waits
       for an allocation meanwhile, that a burst that begins meanwhile goes
       whole, and that the parked burst resumes before a new burst.
     - ``r_stall_lost_response``, ``r_stall_lost_middle``,
       ``r_stall_lost_last``, ``tb_rd_return`` at 32 and 128 read trackers
       (the stall built with a kept tracker and the flag first low, then
       high, and random traffic with trackers held out and the flag
       toggling), ``tb_rd_tracker`` at 4 and 128 trackers (the flag against
       the model's quarantined and chain-failed reads). A park without the
       flag, no park, or a resume behind new bursts, each applied to a
       copy, fails ``tb_rd_return``, and a flag without the chain-failed
       reads fails ``tb_rd_tracker``.
   * - RV-7
     - Working out the leave bound of failed trackers after a late answer
       showed that a chain-failed tail without a successor waited while an
       insert to any line was pending. A write times out, six writes fail
       behind it, and its late Error comes while reads of other lines
       allocate a line op in nearly every cycle. The last failed write never
       leaves, and a write to the line accepted long after the Error still
       gets SLVERR.
     - serious
     - The conflict CAM flags, for two cycles, the entries that an insert
       matched in the table (``insert_match_w``, ``insert_match_r``), and a
       chain-failed tail waits only while its own flag is high. An op that
       links in the pick or leave cycle still matched the tail in the table,
       so the rule of RV-1 and RV-4 holds. The CAM checker recomputes the
       flags from the insert addresses (``a_insert_match``), and the tracker
       checkers assert the leave bound of the interface (``a_leave_bound``).
     - ``late_answer_under_load`` (fails on the earlier RTL at seeds 1 to 8),
       ``tb_conflict_cam``, ``tb_wr_tracker`` and ``tb_rd_tracker``
   * - RV-8
     - A write and a read of one stream are accepted in the same cycle, and
       three more writes of the stream in the next three cycles. The read
       line op is allocated two cycles after ingress lets its AR go, and by
       then a younger write has allocated, so the read fences on it. With the
       younger write's Grant withheld, R waits as long. A read with no older
       write that is snooped after a younger write allocated replays and
       waits for that write too.
     - serious
     - Ingress takes each AR's fence at the point where it knows the
       acceptance order: from the allocation of the youngest older write, or
       from the per-stream table in the cycle after the handshake, and drops
       it at its fence event. The read tracker records the fence offered with
       each line op (``a_ralloc_fence`` in the ingress checker).
     - ``read_fence_older_only``, ``read_no_fence_snooped``,
       ``tb_rd_tracker`` (fails on the earlier RTL), ``tb_ingress``
   * - RV-9
     - Ten writes and ten reads of one class wait for acquires with
       ``CREDIT_RESERVE`` 0, and the home returns one acquire credit every 12
       cycles. The acquire preference flipped in every cycle in which both
       slots held a candidate, so the parity of the return interval chose the
       winner, and one slot took every credit while the other waited.
     - minor
     - The preference passes only when exactly one of two same-class
       candidates is sent (``a_acq_turns``).
     - ``acquire_slot_turns`` (fails on the earlier RTL), ``tb_fabric_if``
   * - RV-10
     - With one release credit left, a write release that could not be
       accepted (its CompAck owed, no data-out credit outside the snoop
       reserve, or the line buffer's release read busy) still passed the
       release turn, so the read release could take two contested credits in
       a row.
     - minor
     - The release turn passes only when both releases could be accepted
       (``a_rel_turns``).
     - ``release_slot_turns`` (fails on the earlier RTL), ``tb_fabric_if``
       random traffic (the assertion fails on the earlier RTL at seed 1)
