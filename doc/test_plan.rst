==========================
Turnings-IOCB test plan
==========================

The bridge is verified in simulation at two levels, both on Verilator. Each of
the harder units has a SystemVerilog testbench of its own under ``dv/unit``.
The top-level testbench in ``dv/tb`` drives ``tcb_iocb`` from C++ with an AXI
master, an APB master and a directory home with two to four CPU cache agents.
It checks every AXI response and every value a CPU agent sees against the
transaction-level reference model of the ordering contract. The bound
checkers under ``rtl/checkers`` assert the handshakes, FIFOs and invariants
of every unit in every run, and a failed assertion fails the test.

Every test runs on a fixed seed from random initial state. The top-level tests
are listed in ``dv/tests/top_tests.txt``, and tests that fail for a known
reason are listed in ``dv/tests/known_issues.txt``. A random test that fails
at another seed is listed again with that seed, and the runner then names it
``top_<test>_seed<n>``.


Running
=======

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Command
     - What it does
   * - ``make test``
     - Builds and runs every unit testbench and every top-level test.
   * - ``make test COVERAGE=1 BUILD=<dir>``
     - The same runs on builds instrumented for line, branch and cover-point
       coverage. Each test writes its own data file into ``<dir>/coverage``.
   * - ``make coverage BUILD=<dir>``
     - Merges the data files of the last ``make test COVERAGE=1`` in
       ``<dir>``, prints line and branch coverage per RTL file and in total
       and the count of every cover point, and fails if a figure is below
       90%, a cover point was never hit, or a test left no data file.
   * - ``make regress SEEDS=<n>``
     - Runs every top-level test of the list that takes ``+seed=`` at *n*
       seeds drawn from a base it prints (``REGRESS_BASE`` repeats a set),
       ``REGRESS_JOBS`` at a time (default ``nproc``). It lists every
       failing or timed-out seed with its rerun command and fails if there
       is one. It is not run in CI.

A coverage build uses its own top-level binary (``Vtb_top_cov``), but the
unit testbenches use the same folders as a plain build, so keep coverage runs
in a build folder of their own to avoid rebuilding the units every time you
switch. A unit testbench takes about a third longer to
build with coverage, and a test runs about a fifth longer. The top-level
testbench builds no slower, because its cold code, which registers the
coverage points, is compiled without optimization. The top-level
testbench writes its data file at the end of every test, also of a test that
fails, but a unit testbench that stops on an assertion writes none, so a
failing unit test also fails ``make coverage``.

``make coverage`` also writes ``<dir>/coverage/uncovered.txt``, which lists
every point that no test reached, and the annotated sources in
``<dir>/coverage/annotated``.


Coverage goals
==============

Coverage is counted over the RTL files ``rtl/*.v``. The simulation model of
the register file macro, the checkers and the testbenches are not counted.
Both figures must be at least 90%:

* Line coverage counts Verilator's line points, one for each block of
  statements that runs together.
* Branch coverage counts both arms of every ``if`` and of every conditional
  operator, and every arm of every ``case``.

A point counts as hit when any instance of its module reaches it in any unit
or top-level run, at any parameter size.

The cover points below (``cov_`` prefix) are ``cover property`` statements in
``rtl/checkers/tcb_iocb_cover.sv``, which is bound into ``tcb_iocb`` and
watches its ports and the signals between its units. The unit checkers add
25 ``cover property`` statements of their own (``c_`` prefix). Every cover
point of the checkers must be hit at least once over the same runs.

A point that cannot be reached is excluded in
``dv/coverage/exclusions.txt``, one line per point or range of lines, with
the reason. Typical reasons are a parameter that every build sets to the same
value, an input that the top level ties off, and an answer that the home
never sends. An excluded point that a test reaches fails ``make coverage``,
and so does an exclusion that names no point, so an exclusion whose reason
no longer holds, or whose line has moved, is found at once. Never exclude a
point only because no test reaches it yet.


Features
========

.. list-table::
   :header-rows: 1
   :widths: 34 36 30

   * - Feature
     - Tests
     - Cover points
   * - INCR, WRAP and FIXED bursts, narrow beats, split at every line
     - ``random_writes``, ``tb_ingress``
     - ``cov_aw_wrap``, ``cov_aw_fixed``, ``cov_aw_narrow``
   * - ClaimUnique for a full mask, ReadUnique for a partial one
     - ``random_writes``, ``partial_write_cpu_dirty``
     - ``cov_acq_claim_unique``, ``cov_acq_read_unique``
   * - Ordered commit, relaxed writes passing
     - ``random_writes``, ``dr2_relaxed_behind_retried``
     - ``cov_aw_relaxed``
   * - Combining window, WriteBack, drain
     - ``perf_write``, ``snoop_bound``
     - ``cov_rel_writeback``, ``cov_drain_busy``
   * - Same-line writes merged by inheritance
     - ``dr5_partial_chain_snoop``, ``pipe_land_head``, ``pipe_wb_copy``
     - ``cov_inherit_copy``
   * - Non-snooped writes and reads
     - ``random_writes``, ``random_read_errors``, ``read_errors``
     - ``cov_rel_write_no_snoop``, ``cov_acq_read_no_snoop``
   * - Reads ahead of older writes, CleanEvict, replay
     - ``random_reads``, ``read_replay``, ``read_fence_older_only``,
       ``read_no_fence_snooped``
     - ``cov_acq_read_shared``, ``cov_rel_read_clean_evict``,
       ``cov_read_replay``
   * - Per-ID R order for reads, refused ARs and atomics
     - ``r_order_one_id``, ``atomic_read_r_order``, ``tb_rd_return``
     - ``cov_atomic_and_ar_one_id``, ``cov_r_backpressure``
   * - Round robin by ID on B, and on R at burst boundaries
     - ``b_id_turns``, ``b_round_robin``, ``r_round_robin``
     - none
   * - Atomics of every opcode and size
     - ``atomic_ops``, ``atomic_counter``, ``tb_atomic``
     - ``cov_atomic_fetch_add``, ``cov_atomic_swap``,
       ``cov_atomic_cas_16``, ``cov_atomic_execute``
   * - Snoop answers, ownership loss and re-acquire
     - ``random_writes``, ``dr4_reacquire_after_loss``, ``tb_snoop``
     - ``cov_snoop_resp_data``, ``cov_snoop_resp_inv``,
       ``cov_snoop_loss``
   * - Ordered mode
     - ``progress_ordered_mode``, ``tb_progress``
     - ``cov_ordered_mode``
   * - Reservations and latency-class acquire order
     - ``qos_reservations``, ``qos_latency``, ``tb_qos_arb``
     - ``cov_aw_latency_class``, ``cov_acq_latency``,
       ``cov_alloc_class_refused``
   * - Retirement reports with the latency class first, and a bulk report
       after 4 latency-class reports have passed over it
     - ``tb_wr_tracker``
     - none
   * - Allocation of a free write tracker that owes no CompAck ahead of one
       that owes, and an owed CompAck raised to the latency level while a
       latency-class acquire waits on its transaction
     - ``tb_wr_tracker``, ``tb_fabric_if``, ``compack_credit_one``
     - none
   * - Ring refills with urgent streams first, and the refill grant bounds
     - ``tb_order``, ``qos_latency``, ``dr10_latency_bursts``
     - ``c_refill_urgent_first`` (ordering engine checker)
   * - Credits, Retry, two responses in one cycle. The home checks every
       resend of a retried acquire against the least ``BACKOFF`` value in
       force since the Retry, taken from the reset value and from the APB
       writes it sees on the pins
     - ``random_writes``, ``random_errors``, ``dr2_relaxed_behind_retried``,
       ``tb_fabric_if``
     - ``cov_rsp_retry``, ``cov_rsp_two``, ``cov_snoop_no_acquire_credit``
   * - Registers, error log and ``irq``
     - ``csr_regs``, ``csr_full_map``, ``tb_csr``
     - ``cov_irq_rise``, ``cov_ctx_write_ignored``
   * - Backpressure on AW and R
     - ``random_writes``, ``r_order_one_id``, ``read_replay``
     - ``cov_aw_backpressure``, ``cov_r_backpressure``


Corner cases
============

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Case
     - Tests
     - Cover points
   * - A snoop takes a younger uncommitted line while the oldest awaits
       ownership
     - ``progress_younger_loss``, ``dr4_reacquire_after_loss``
     - ``cov_snoop_loss``
   * - A partial write to a line that a CPU holds dirty
     - ``partial_write_cpu_dirty``
     - ``cov_acq_read_unique``
   * - A write links behind a committed write that holds its line, in the
       cycle that write tracker 0 leaves another chain at an inheritance
       landing. The younger write's tracker has linked as a head before, which
       leaves index 0 in its predecessor field. The younger write must inherit
       the line without an acquire (write tracker unit testbench, 8 trackers
       or more)
     - ``tb_wr_tracker``
     - none
   * - A write that links behind the last write of its line in the cycle in
       which that write leaves. A write of ID 0 is followed 0 to 5 cycles
       after its WriteBack by a write of ID 1 to the same line, with
       ``WINDOW`` 0 and the WbAck 1 to 3 cycles after the WriteBack, over 48
       rounds on four lines. The younger write must get OKAY
     - ``pipe_link_tail``
     - ``cov_rel_writeback``
   * - A snoop whose data is read from a write tracker that is released in
       the snoop's decide cycle and taken again at once by a waiting write.
       Every write tracker is busy and 16 more writes wait. The home answers
       the acquire of the snooped line in 2 cycles and every other acquire in
       300, and a CPU load of the line is issued once its data has arrived.
       ``WINDOW``, the CompAck delay and the CPU latency are swept over 24
       rounds, and the load and every B are checked against the reference
       model. The test does not check that a round reached the release cycle
     - ``pipe_free_read``
     - ``cov_wt_all_busy``
   * - A flag and an MSI after 4 KB of data crossing a page
     - ``flag_msi_after_page`` (the buffer in 1 KB bursts),
       ``dr13_refused_then_write`` (one burst across the boundary)
     - ``cov_aw_incr_cross_4k``
   * - Compare-and-swap racing a CPU store to the same line
     - ``dr8_cas_store_race``, ``atomic_snoops``
     - ``cov_atomic_snooped_in_flight``
   * - Two atomics on one ID behind two writes of that ID, with the older
       write's acquire held for 300 cycles. One atomic is on the younger
       write's line and one on a line of its own, and in every other round
       both have the AWUSER relaxed bit set. While the older write is held,
       CPU loads must see neither the younger write nor either atomic, and
       loads that end after its Grant mean the test has not reached the case
       and fails. Every B must then be OKAY, each atomic must return the old
       value left by the writes ahead of it, and the CPU must see both
       results. The test runs eight rounds
     - ``atomic_behind_writes``
     - none
   * - A fabric error in mid-stream
     - ``error_mid_stream``, ``random_errors``, ``random_read_errors``
     - ``cov_rsp_error``, ``cov_dat_error``, ``cov_stream_error``,
       ``cov_b_slverr``, ``cov_r_slverr``
   * - A write and a read that fail a few cycles apart. The read's failure
       reaches the fabric port from 4 cycles before to 3 cycles after the
       write's, with Error responses on both, a write Error with read error
       data, and write error data with a read Error. Both must answer SLVERR
       and count in ``CNT_ERRORS``, and only the write's stream may enter the
       error state. The error log must hold exactly one of the two. Either
       one is accepted, because the cycle in which the bridge reports a
       failure is not tied to the fabric port
     - ``errors_same_cycle``
     - ``cov_rsp_error``, ``cov_dat_error``, ``cov_stream_error``
   * - Timeouts and quarantine. In ``r2_lost_response`` and ``read_errors``
       no other timeout is handled ahead of the lost request, so its SLVERR
       must come between 8\ *P*\ +2 and 9\ *P*\ +1 cycles after its first
       flit, with *P* = ``TIMEOUT``/8 rounded up and 64 cycles more for the B
       or R path. The home uses the same window to tell the reference model
       when a withheld request has timed out
     - ``dr11_late_response``, ``r2_lost_response``, ``read_errors``,
       ``late_answer_chain`` (a write or WriteNoSnoop head, ops before,
       across and after the late answer)
     - ``cov_write_timeout``, ``cov_read_timeout``,
       ``cov_rel_write_clean_evict``
   * - Ops that link into a line after its late answer. An op accepted while
       the failed trackers may still be in the chain may fail or not, and an
       op accepted after that must not fail. The reference model bounds the
       last leave with the figures of "Turnings-IOCB interface", section
       "Timeout and quarantine". It starts 4 cycles after an answer that needs
       no fabric message, or 1 cycle after the CleanEvict flit or snoop answer
       that releases a line held after a late Grant or OK data. It adds 2
       cycles for every op behind the quarantined tracker and 2 for every line
       op that may be allocated after the answer. For each side in the chain
       it adds the leaves and failure sends of that side, one of each for
       every tracker that may be held at the answer or allocated since, where
       a write leave counts 2 for a landing. The trackers of a chain wait to
       leave in turn, so each delay is counted once. The bound grows with
       every line op accepted on AW or AR
     - ``late_answer_chain``, ``dr11_late_response``, ``read_errors``,
       ``atomic_errors``, ``timeout_rewritten``, ``model_wb_timeout_snoop``,
       ``tb_conflict_cam``
     - ``cov_rel_write_clean_evict``
   * - A write times out with six writes failed behind it, and its late Error
       comes while reads of other lines allocate a line op in nearly every
       cycle. Read acquires must come at most 2 cycles apart from the Error
       until a write to the line that is accepted more than 16 cycles after
       the Error, and that write must get OKAY. The line is then read back
       against the reference model
     - ``late_answer_under_load``
     - ``cov_write_timeout``
   * - ``TIMEOUT`` written by software while acquires are outstanding. It is
       set to 120, then to 0 while an acquire is answered after 300 cycles,
       and to 120 again while an acquire sent at 0 waits. After a reset the
       reset value of 4096 applies. The home takes every timeout window from
       the ``TIMEOUT`` writes it sees on the APB pins and from the reset
       value, and each SLVERR must fall inside the window, with 64 cycles more
       for the B path
     - ``timeout_rewritten``
     - ``cov_write_timeout``
   * - A write's acquire gets Error, and the acquire of the next write of its
       stream is withheld, so that write fails in the error state and answers
       SLVERR before its acquire times out. Software clears ``STREAM_ERR`` and
       the log after both B. The late timeout must be counted in
       ``CNT_TIMEOUTS`` and ``CNT_ERRORS`` and logged with its stream and
       line, ``STREAM_ERR`` must stay 0, and a write of the stream to a fresh
       line must get OKAY. The write tracker checker asserts that a stream
       error set without a failed retirement comes from a committed write
       (``a_err_set_writeback``)
     - ``timeout_after_failure``, ``mixed_traffic_faults`` (seed 127)
     - ``cov_write_timeout``, ``cov_stream_error``
   * - The WriteBack timeout of an older write is reported in the cycle in
       which an atomic of the same stream, oldest and holding its landed
       line, asks for its execution grant, so the grant arrives after the
       stream has entered the error state. The atomic must neither execute
       nor commit on that grant, and it must fail and send its failure to
       the atomic unit. The write tracker unit testbench moves the timeout
       over eight cycles around the atomic's landing, and it fails if no
       grant arrives in the error state. In every run it also checks that no
       write or atomic commits at its commit point after the cycle in which
       its stream entered the error state
     - ``tb_wr_tracker``
     - ``c_granted_atomic_blocked`` (atomic commit checker)
   * - A read line op whose response never comes while the other 127 read
       trackers hold reads of one stream. Their fence is kept closed by a write
       whose W beat is held back. The lost response falls on the first, a
       middle or the last line op of a burst of 4 to 8 lines, and reads of
       other IDs wait behind it. Every read transaction ID must be between its
       ReadShared and its CleanEvict throughout the timeout window of the lost
       acquire, or the test has not reached the case and fails. The W beat is
       then released. Every R beat is checked against the reference model, the
       quarantined line op must answer SLVERR, and R must not stay idle for
       5,000 cycles while a read is outstanding. With ``+ids=1`` the 127 reads
       use one ID instead of four, and with ``+resv=reset`` the reset value of
       ``RESV_RD`` is kept and class 3 is filled instead
     - ``r_stall_lost_response``, ``r_stall_lost_middle``,
       ``r_stall_lost_last``
     - ``cov_read_timeout``
   * - A begun read burst that gives up R to other IDs while a read line op is
       quarantined. The AXI master accepts an R beat of another ID inside a
       begun burst only between two line ops of that burst, and only if a read
       acquire could have timed out at some cycle since the burst's latest
       beat. It counts a ReadShared or ReadNoSnoop as possibly timed out from
       the lower end of its timeout window ("Turnings-IOCB interface", section
       "Timeout and quarantine") until its answer or reset, with the age
       counted from the first flit through retries and ``TIMEOUT`` taken from
       the APB writes. After a change of ``TIMEOUT`` the shortest tick period
       wins, and an acquire that was outstanding while ``TIMEOUT`` was 0 may
       time out as soon as it is set again. The paused burst keeps the head of
       its ID, so no younger response of the ID can pass it
     - ``r_stall_lost_response``, ``r_stall_lost_middle``,
       ``r_stall_lost_last``
     - none
   * - Refused bursts and malformed atomics
     - ``dr13_refused_then_write``, ``atomic_refused``, ``refused_ar``
     - ``cov_aw_refused_burst``, ``cov_atomic_malformed``,
       ``cov_ar_refused``
   * - Reset with every tracker busy
     - ``reset_all_busy``
     - ``cov_wt_all_busy``, ``cov_reset_all_busy``
   * - Reset with every read tracker holding a ReadShared that the home never
       answers, with ``TIMEOUT`` 0 and latency-class reads first, so that no
       class reservation keeps a tracker free. The home drives random credit
       returns during the reset. After it ``STATUS.IDLE`` must be set and
       ``TIMEOUT`` and ``CNT_ERRORS`` must read their reset values. Reads and
       writes to the same lines, with CPU traffic on them, must then complete
       against the reference model
     - ``reset_all_reads_busy``
     - none
   * - Reset in mid-traffic
     - ``reset_mid_traffic``, ``reset_under_reads``, ``tb_line_buffer``
     - ``cov_reset_mid_traffic``
   * - Reset in mid-traffic of atomics. Atomics, writes and reads on eight
       IDs go to 16 lines that three CPU agents load and store, with random
       fabric timing and AXI pacing, and the bridge is reset three times in
       the traffic for 1 to 20 cycles. At least one reset must come while
       writes are outstanding, or the test fails
     - ``reset_atomics_mid_traffic``
     - ``cov_reset_mid_traffic``
   * - An atomic held for admission by a full operand buffer, by a full R
       order table and by an older AR, with plain writes of other IDs behind it
     - ``tb_ingress``
     - ``c_atomic_stall``, ``c_plain_behind_atomic``, ``c_atomic_behind_ar``,
       ``c_ar_behind_atomic`` (ingress checker)
   * - A stream map write while AWs of the ID are in flight
     - ``tb_ingress``
     -
   * - A ``STREAM_MAP`` write that moves an ID between a clean stream and one
       in the error state, with AWs of the ID from the write's setup cycle to
       two cycles after its access. An AW accepted up to the access cycle must
       be answered for the old stream, and a later one for the new stream, as
       BRESP tells
     - ``stream_map_same_cycle``
     - none
   * - An AW and an AR accepted in one cycle, as an atomic and a read of its
       line on one ID, a write and a read of one line on two streams, and a
       write and a read of one line on two IDs of one stream. The read must
       return the AW's data, R must return the atomic first, and the
       ReadShared must not leave before the write's WriteBack. At least a
       sixth of the rounds of each kind must have both in one cycle
     - ``aw_ar_same_cycle``
     - none
   * - A read that fences only on the writes of its stream whose AW was
       accepted before its AR or in the same cycle. On ID 61, a full-line
       write W0 is accepted with the AR of line L, one or two cycles ahead of
       it, or not at all, and writes to lines Y, Y+1 and Y+2 are accepted in
       the three cycles after the AR. The home answers W0 and L in 10 cycles
       and holds the Grants of Y to Y+2 for 400. R must come within 100
       cycles of the AR, after W0's Grant and W beat, with the value of L. In
       a fifth round L is W0's line, and R must return W0's data within 150
       cycles
     - ``read_fence_older_only``
     - none
   * - A read with no older write whose line a CPU store takes while R is
       stalled. Every read tracker is reserved for class 3, so that a bulk AR
       of line L on ID 61 waits for a tracker. In the second of two rounds a
       write of ID 61 to another line is accepted 2 cycles after the AR and
       sends its ClaimUnique, whose Grant the home holds for 3,000 cycles.
       ``RESV_RD`` is then restored with RREADY low, and a CPU store to L is
       queued behind the read's ReadShared, so that its snoop reaches the
       bridge in the cycle after the read's CompAck, the earliest the home
       may send it. The snoop must be answered SnpRespI, ``CNT_REPLAYS`` must
       not change, and the bridge must send no second ReadShared of L and no
       CleanEvict of L after the snoop. R must return the data of L before
       the store within 8 cycles of RREADY rising, and before the write's
       Grant. The test prints whether the snoop met the read's copy, because
       a read with no fence may release its copy before the home can snoop it
     - ``read_no_fence_snooped``
     - none
   * - W offered ahead of AW for full-line, narrow, FIXED, refused and atomic
       bursts, from the first cycle after a reset. No W beat may be taken
       earlier than 3 cycles after the AW of its burst
     - ``w_after_aw``
     - none
   * - The burst table and the R order table filled, at 32 and at 128
       entries. With BREADY low, AWs must stop exactly at the write limit of
       the interface and be taken again after the first B. With RREADY low and
       only reads offered, R order entries must stop exactly at the limit for
       ARs alone and be taken again once R moves
     - ``tb_ingress``, ``tb_rd_return``
     - ``c_table_full`` (ingress and R return checkers)
   * - The burst table and the R order table filled at the top level. With
       BREADY low, exactly ``NUM_WT`` + 3 bursts must be accepted and not
       answered, and each B taken must let exactly one more AW in. With RREADY
       low, the reads have 64 one-byte beats each, so that none can have its
       last beat issued. Between ``NUM_RT`` - 1 and ``NUM_RT`` + 1 ARs must
       then be accepted and not answered, because up to two can wait in
       ingress, and ARs must be taken again as reads complete. ``RESV_RD`` is
       cleared so that every read finds a tracker
     - ``aw_accept_limit``, ``ar_accept_limit``
     - none
   * - B and R of three to eight IDs, every response ready before BREADY or
       RREADY rises, with BREADY or RREADY paced in half the rounds. R is
       first held by a 256-beat burst, so that the other bursts are ready by
       the next pick. Between two turns of one ID, every other ID that still
       has a response must be served exactly once
     - ``b_round_robin``, ``r_round_robin``
     - none
   * - RREADY held high while every read burst is ready, with bursts of 1 to
       8 beats, and in the last rounds one-beat bursts only. No cycle may pass
       without an R beat between the first beat and the last
     - ``r_beat_per_cycle``
     - none
   * - RVALID low while a burst can go, at 32 and at 128 read trackers. The
       testbench decides in each cycle from its own model whether a beat can
       go. That is the case when the begun burst's next line op is ready, when
       a parked burst's line op is allocated and ready, or, with no burst
       begun, when the oldest burst of some ID can start. A refused AR can
       start at once, an atomic once its operand entry is ready, and a read
       once its first line op is allocated and ready. RVALID must then not
       stay low for more than 5 cycles in a row, one each for the offer
       register, the line op stage, the beat stage, the data read and the
       output queue
     - ``tb_rd_return``
     - none
   * - An APB read with its wait state, and reads and writes that overlap reset
     - ``csr_regs``, ``first_cycle_after_reset``, ``tb_csr``
     - ``c_overlap_read``, ``c_overlap_write`` (CSR checker)
   * - An access in the first cycle after reset
     - ``first_cycle_after_reset``, ``ar_first_cycle_after_reset``
     - ``cov_first_cycle_aw``, ``cov_first_cycle_ar``,
       ``cov_first_cycle_apb``
   * - An APB write or read of ``WINDOW`` cut by a reset of one to five
       cycles in its setup or its access phase, the read after its first
       access cycle. The access must have no effect, PREADY must be low while
       ``rst_n`` is low and the same in the first cycle after every reset, and
       PRDATA must read zero from that cycle until the first read completes.
       A write or read set up in the first cycle after reset must complete in
       its usual number of cycles
     - ``apb_reset_overlap``
     - none
   * - A one-cycle reset while ``irq`` is high. The testbench checks in every
       cycle with ``rst_n`` low, the first one included, that every ready,
       valid and credit output and ``irq`` are low
     - ``apb_reset_overlap``, and every test that resets the bridge
     - none
   * - Inputs replaced in every cycle of mixed traffic and through a reset,
       one channel's inputs at a time or all of them, while the bridge is
       evaluated again before the clock edge. No output may change. With
       ``rst_n`` taken low instead, the ready, valid and credit outputs and
       ``irq`` must fall and every other output must hold
     - ``no_comb_path``
     - none
   * - Latency-class writes on four streams, in bursts of four, while bulk
       bursts keep uncommitted writes in the other 60 streams, over 8 seeds.
       A CPU load whose snoop reaches the bridge 120 cycles after the last W
       beat must see the write, unless its B or WriteBack left by then. The
       earlier of B and WriteBack at ``WINDOW`` 0 is printed as well
     - ``qos_latency_all_streams``
     - ``cov_acq_latency``
   * - Latency-class writes back to back on four streams with bulk writes,
       while the home holds the bridge to one CompAck credit and returns it
       after 40 to 60 cycles. Each bulk CompAck must leave within 5 *B* - 1
       write-side CompAck sends, where *B* counts it and the bulk CompAcks
       sent while it waited. Each latency CompAck must leave within 4 sends,
       and each latency write must commit within 120 cycles of its last W
       beat. A bulk CompAck must follow 4 latency ones in a row at least once
     - ``compack_credit_one``
     - none
   * - Latency-class writes on write trackers that handed their line to a
       younger write and were freed while their bulk CompAck was still owed.
       The home holds the bridge to one CompAck credit and returns it 150 to
       250 cycles after each send. In each of six rounds, bulk writes acquire
       one line per eight write trackers, and younger bulk writes of the same
       IDs take the lines over after their Grants. Latency writes then run one
       at a time on lines of their own, and each must commit within 120
       cycles of its last W beat. At least half of the bulk Grants must be
       handed over before their CompAck leaves, or the test has not reached
       the case and fails. No acquire may leave while its transaction ID still
       owes a CompAck
     - ``compack_inherited_latency``
     - none
   * - ``CREDIT_RESERVE`` from 0 to 15 against 1 to 63 acquire credits, with
       every credit return withheld after the first. Bulk writes and reads
       must send exactly the credits above the reserve, and latency-class
       writes and reads queued after them must take every credit still free.
       In every cycle, here and in random traffic with credits returned at
       random, the bulk acquire flits must leave at least ``CREDIT_RESERVE``
       of the credits free at the pins. At least 20 bulk acquires must leave
       exactly the reserve and 20 latency acquires must take a reserved credit
     - ``acquire_credit_reserve``
     - none
   * - Ten full-line writes and ten reads of class 0, each on a stream and
       line of its own, queued with ``CREDIT_RESERVE`` 0 while the home
       withholds every acquire credit, and then four writes and four reads of
       class 3 the same way. The home then returns one acquire credit every 12
       cycles, once from an even and once from an odd cycle after reset, and
       every 13 cycles in a third run. Each credit must be taken before the
       next one comes. While both acquire slots have acquires waiting, every
       two consecutive acquires must come from different slots, which are told
       apart by opcode. Every acquire must leave once, and every access must
       complete with the data of the reference model
     - ``acquire_slot_turns``
     - none
   * - Ten full-line writes and ten reads of class 0, each on a stream and
       line of its own, complete with ``WINDOW`` 0 while the home withholds
       every release credit, so that a WriteBack and a CleanEvict wait for
       every line. The home then returns one release credit every 12 cycles,
       once from an even and once from an odd cycle after reset, and every 13
       cycles in a third run. In four more runs with 18 reads, from both
       parities at 12 and at 13 cycles, the bridge has 9 data-out credits, so
       one is free beyond the snoop reserve, and the home holds back the
       data-out credit of some WriteBacks across one or two release credits.
       Those release credits must go to the read slot without passing the
       turn. Each credit must be taken before the next one comes. Every two
       consecutive contested releases must come from different slots, and
       every line must be released once with WriteBack or CleanEvict. Each
       run that holds data-out credits back must have at least 3 read
       releases taken while the write release lacked a data-out credit, and at
       least 2 contests right after an odd number of them
     - ``release_slot_turns``
     - none
   * - Ten full-line writes and ten reads of class 0, each on a stream and
       line of its own, are granted while the home withholds every CompAck
       credit. The home then returns one CompAck credit every 12 or 13 cycles,
       from an even and from an odd cycle after reset. Each credit must be
       taken before the next one comes, and while both CompAck slots have
       CompAcks waiting, every two consecutive CompAcks must come from
       different slots. Every Grant and read data flit must get one CompAck on
       its own side's slot
     - ``compack_slot_turns``
     - none
   * - ``BACKOFF`` from 0 to 255 with writes and reads answered Retry one to
       three times, so that Retries of one side arrive in adjacent cycles.
       Each resend must leave max(``BACKOFF``, 1) + 5 cycles or more after its
       Retry, with the opcode and line of the retried acquire, and the resends
       of one side must be at least 2 cycles apart. A Retry that arrives
       after a ``TIMEOUT`` of 64 must not be resent, on either side. At least
       30 pairs of Retries of one side must arrive within a cycle of each
       other
     - ``retry_backoff``
     - none
   * - Random writes and reads with Retry, Error and error data while the
       home holds the bridge to one or two CompAck credits, write trackers
       filled so that new writes get trackers that still owe a CompAck, and
       late Grants, OK data, ReadNoSnoop data and error data after a
       ``TIMEOUT`` of 200. Every Grant and every OK data flit of ReadShared or
       ReadUnique must get one CompAck 3 or more cycles later, on ``ack0`` for
       a write-side ID and ``ack1`` for a read-side one, and no other answer
       may get one. No release or acquire of the ID may leave until the cycle
       after its CompAck, and a late Grant or OK data must be followed by a
       CleanEvict after its CompAck. At least 5 releases and one acquire must
       leave within 3 cycles of a CompAck that waited 8 cycles or more
     - ``compack_rules``
     - none
   * - Snoops under random stretches of withheld acquire, release, CompAck and
       data-out credits, with BREADY and RREADY mostly low, CPU stores back to
       back on lines the bridge holds, and snoops that meet an atomic as the
       oldest write of its stream and behind an older write. Every snoop
       presented in cycle *t* must be answered in cycle *t* + 7, in arrival
       order, with its data flit beside SnpRespData. At least 4 snoops that
       meet an atomic must be answered with data and 4 with SnpRespI
     - ``snoop_answer_cycle``
     - none
   * - Atomics arriving while eight atomics hold the operand buffer. Plain
       writes and reads on other streams accepted ahead of them must be
       answered, and writes, atomics and reads accepted behind them must wait
       until an entry can have freed
     - ``atomic_operand_full``
     - none
   * - Atomics, one of them refused, arriving while reads and refused ARs
       hold the R order table. Plain writes ahead of them must be answered,
       and writes and reads behind them must wait until an entry can have
       freed
     - ``atomic_r_order_full``
     - none
   * - Refused atomics of every kind (no-snoop, misaligned, AWLEN above 0,
       reserved size or opcode) while the operand buffer is full, and a good
       atomic behind them whose later writes wait with it
     - ``atomic_refused_when_full``
     - ``cov_atomic_malformed``
   * - Every kind of traffic at once: writes, reads and atomics on many IDs
       and streams, relaxed, no-snoop and latency-class writes, partial and
       full lines across 4 KB, CPU loads, stores, evictions and atomics on
       the same lines, Retry, Error and error data. The test prints a count
       for each of these items and fails when one of them is zero, or when
       fewer than two IDs or streams carried writes, reads or atomics. Every
       snoop must also be answered within the bound of 8 cycles.
       ``mixed_traffic_faults`` adds Error answers on every region, relaxed
       streams included, and acquires and WriteNoSnoops that the home
       withholds past a lowered ``TIMEOUT`` and answers late or only at the
       end of a segment. It also changes the reservations under load and the
       ring layout on the idle bridge, and checks that a ring context write
       is ignored while a write holds a ring entry and that ``CNT_TIMEOUTS``
       counts exactly the withheld requests
     - ``mixed_traffic``, ``mixed_traffic_faults``
     - none of its own
   * - AWLOCK and ARLOCK high on half the bursts, with random AxCACHE,
       AxPROT and AxQOS: an exclusive read, locked and plain writes of one ID
       to its lines, and an exclusive read of them all, then locked bursts
       whose acquire gets Error, then random traffic with CPU agents. Every
       exclusive burst must be answered OKAY, or SLVERR where its acquire got
       Error, and no response may be EXOKAY or DECERR. B must follow AW order
       on the ID, the read-back must return every write before it, and every
       line must read back the writes in AW order
     - ``axlock_ignored``
     - none
   * - ``LOSS_THRESHOLD`` 0. Writes without a loss must leave ``ORDERED_LO``,
       ``ORDERED_HI`` and ``CNT_ORDERED`` unchanged. Then the oldest write of
       a stream waits for ownership while a younger one holds its line, and
       one CPU store takes that line. The stream must be in ordered mode after
       that one loss, as at a threshold of 1, and ``CNT_ORDERED`` must count
       one entry. The younger write must re-acquire only after the oldest is
       granted, and a write allocated after the loss only after that. With the
       threshold at 2, the same single loss must not enter ordered mode
     - ``loss_threshold_zero``
     - ``cov_ordered_mode``
   * - A ``STREAM_ERR`` clear in the cycle in which a new failure of the
       stream retires. A lone write's ClaimUnique gets Error on an idle
       bridge. Reads of ``STREAM_ERR`` with their first access cycle at every
       cycle after the Error find the retirement, the cycle before the bit
       first reads 1. Clearing writes then take effect from three cycles before
       the retirement to three cycles after, three times each. A clear up to
       and in the retirement cycle must leave the bit set, and a later one
       must clear it
     - ``stream_err_clear_race``
     - ``cov_stream_error``
   * - ``WINDOW`` 0, for a full and a partial write. A lone write on an idle
       bridge commits at a fixed time after its acquire. Reads of
       ``CNT_WRITEBACKS`` at every cycle around the WriteBack flit give the
       delay of a counter, and reads of ``CNT_COMMITS`` with the same delay
       give the commit cycle. The WriteBack flit must leave in the cycle after
       the commit, and not after BVALID. With ``WINDOW`` 16 it must leave at
       least 16 cycles after the commit
     - ``window_zero_writeback``
     - ``cov_rel_writeback``
   * - Ring regions that wrap past the top of the pool: stream 63 at entries
       508 to 511 and 0 to 3 beside stream 0 at entries 4 to 7, then stream 5
       at 256 entries from entry 400 with every other stream at one entry.
       ``RING_CTX`` must read back each context. With the oldest write of a
       stream held, exactly as many line ops as its ring has entries must
       acquire and take their W beat. Traffic with CPU agents then goes round
       the rings many times, and every value is checked by the reference model
       and read back by CPU loads
     - ``ring_region_wraps``
     - none
   * - WRAP bursts whose address is not aligned to their size, sizes 2 to 64
       bytes and every WRAP length, with the strobes below AWADDR of the first
       beat set over data that differs from the line. Each must be answered
       OKAY and, unless a line op has an empty mask, commit one line op per
       line change in beat order (``CNT_COMMITS``), three for
       the example of 32-byte beats from line offset 0x28 in a 128-byte
       container. The bytes below AWADDR must keep their value, and an AR of
       the same shape must return OKAY and the written data. The error log
       and ``CNT_ERRORS`` must stay clear
     - ``wrap_unaligned``
     - ``cov_aw_wrap``
   * - A read whose fence is a write accepted with its AR, while younger
       writes of its stream are allocated between the AR and each of its line
       ops and stay uncommitted. Every line op, of a one-line and of a
       three-line burst, must be returned once the older write commits. A
       read with no older write must keep its data when snooped before R
       runs, with no replay and no second ReadShared, and a non-snooped read
       must send ReadNoSnoop at once. A fence that commits before the line op
       is allocated, with its write tracker taken by a younger write, must
       leave the read without a fence. The ingress checker asserts the fence
       offered with every read line op (``a_ralloc_fence``)
     - ``tb_rd_tracker``, ``tb_ingress``
     - none


Design review cases
===================

The cases of the design review are covered as follows. Where the table of the
review names a model run, the simulation test below covers the same case in
the RTL.

.. list-table::
   :header-rows: 1
   :widths: 12 48 40

   * - Case
     - Tests
     - Cover points
   * - DR-1
     - ``dr1_writeback_crosses_snoop``, ``snoop_bound``,
       ``model_wback_ack_in_flight``
     - ``cov_snoop_writeback_pending``
   * - DR-2
     - ``dr2_relaxed_behind_retried``
     - ``cov_aw_relaxed``, ``cov_rsp_retry``
   * - DR-3
     - ``dr3_long_aw_small_ring``, ``tb_ingress``
     - ``c_ar_wait`` (ingress checker)
   * - DR-4
     - ``dr4_reacquire_after_loss``, ``dr4_read_write_same_line``,
       ``tb_conflict_cam``
     - ``cov_snoop_loss``
   * - DR-5
     - ``dr5_partial_chain_snoop``, ``pipe_land_head``
     - ``cov_inherit_copy``
   * - DR-6
     - ``perf_write``, ``perf_read``, ``dr6_writes_reads``
     - ``cov_rsp_two``
   * - DR-7
     - ``snoop_bound``, ``snoop_bound_credit_stall``, ``pipe_credit``
     - ``cov_snoop_resp_data``
   * - DR-8
     - ``dr8_cas_store_race``, ``atomic_snoops``
     - ``cov_atomic_snooped_in_flight``
   * - DR-9, DR-10, DR-16
     - ``dr9_latency_behind_fills``, ``dr10_latency_bursts``,
       ``dr16_latency_line_held``, ``qos_latency``
     - ``cov_acq_latency``
   * - DR-11, R2-2
     - ``dr11_late_response``, ``r2_lost_response``
     - ``cov_write_timeout``
   * - DR-12
     - ``error_mid_stream``
     - ``cov_stream_error``
   * - DR-13
     - ``dr13_refused_then_write``, ``atomic_refused``, ``refused_ar``
     - ``cov_aw_refused_burst``, ``cov_atomic_malformed``
   * - DR-14
     - ``dr14_ctx_write_busy``, ``tb_order``, ``tb_csr``
     - ``cov_ctx_write_ignored``
   * - DR-15
     - ``perf_write``
     - none
   * - R2-1
     - ``pipe_land_head``, ``dr5_partial_chain_snoop``, ``tb_wr_tracker``,
       ``tb_snoop``
     - ``cov_inherit_copy``
   * - R2-3
     - ``atomic_read_r_order``, ``r_order_one_id``, ``tb_rd_return``
     - ``cov_atomic_and_ar_one_id``
   * - R2-4
     - ``progress_ordered_mode``, ``tb_progress``
     - ``cov_ordered_mode``
   * - R3-1
     - ``tb_rd_return``, ``tb_ingress``
     - ``c_rcur`` (R return checker)
   * - R3-2
     - ``tb_rd_tracker``
     - none
   * - R3-3
     - ``random_errors``, ``random_read_errors``
     - none
   * - R3-4
     - ``qos_reservations``, ``tb_qos_arb``
     - ``cov_alloc_class_refused``
   * - R3-5
     - ``tb_atomic``
     - none
   * - R3-6
     - ``perf_write``, ``perf_read``, ``dr6_writes_reads``
     - none
   * - R3-7
     - ``read_errors``, ``tb_wr_tracker``
     - ``cov_read_timeout``
   * - R3-8
     - ``r38_atomic_snoop_commit``, ``r38_atomic_becomes_oldest``,
       ``atomic_snoops``, ``tb_atomic``, ``tb_line_buffer``
     - ``c_oldest_atomic_snooped`` (atomic commit checker)
   * - R3-9
     - ``qos_latency_bulk_backpressure``, ``tb_acq_hold``, ``tb_qos_arb``
     - none
   * - RV-1
     - ``tb_rd_tracker``
     - none
   * - RV-2
     - ``b_id_turns``, ``tb_ingress``
     - none
   * - RV-3
     - ``tb_rd_tracker``
     - none
   * - RV-4
     - ``tb_wr_tracker`` (its leave link runs, at 128 and at 4 trackers)
     - none
   * - RV-5
     - ``tb_wr_tracker``
     - none
   * - RV-6
     - ``r_stall_lost_response``, ``r_stall_lost_middle``,
       ``r_stall_lost_last``, ``tb_rd_return``, ``tb_rd_tracker``
     - ``cov_read_timeout``, ``c_park``, ``c_resume`` (R return checker)
   * - RV-7
     - ``late_answer_under_load``, ``tb_conflict_cam``, ``tb_wr_tracker``,
       ``tb_rd_tracker``
     - ``cov_write_timeout``
