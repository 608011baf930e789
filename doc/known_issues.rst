==========================
Turnings-IOCB known issues
==========================


Design
======

- The 120-cycle latency bound is not guaranteed when every free write tracker
  owes a CompAck and the home returns few CompAck credits, because the latency
  acquire reuses the tracker's transaction ID and waits for that CompAck.
- ``qos_latency_bulk_backpressure`` took 152 cycles to B at seed 692295908,
  because its home also withholds acquire credits, which the bound does not
  cover. If you count only the cycles with a free acquire credit, it took 95.
- A latency CompAck leaves within 7 cycles of its Grant only while a CompAck
  credit is free, because latency CompAcks have no credits of their own.
- With one CompAck credit returned slowly, the next acquire of a line whose
  bulk CompAck is owed can time out at the reset value of ``TIMEOUT``, because
  the home holds that acquire until the CompAck arrives, which can take
  thousands of cycles. ``compack_credit_one`` keeps that value of
  ``TIMEOUT``, so it could fail at such a seed.
- Under load a line can be written back before ``WINDOW`` has passed, because
  the write trackers end their combining windows while fewer than a quarter of
  them are free.
- A bulk stream's commit head may wait up to 4 x ``NUM_STREAMS`` + 3 cycles,
  because every refill of a stream that holds an uncommitted latency-class
  write is urgent, bulk entries included.
- A plain write waits behind an atomic that waits for admission, whatever its
  ID, because AWs are split in acceptance order.
- A fabric response that never comes holds its quarantined tracker, and the
  trackers of the ops failed behind it on that line, until reset, because the
  tracker keeps its transaction ID for a late answer.
- A WriteNoSnoop that times out is answered SLVERR although a late NsComp can
  show that the home wrote it, because the write may already have reached the
  home.
- A write of a stream in the error state may still acquire its line before it
  fails and releases the line with CleanEvict, because the error is applied at
  its commit point.
- The landing write of a cancelled inheritance copy still reaches its
  destination slot. This is harmless, because the destination cannot acquire
  until the copy pipeline has passed.
- The stream-error rule for the next write (review case DR-12) holds with no
  cycle of margin, so the write tracker checker asserts it in every test.
- A non-relaxed write can commit after its stream has entered the error
  state. When its inheritance copy is read in the cycle in which a WriteBack
  timeout of an older write puts the stream in the error state, or in the
  cycle before, the write commits when the copy lands two cycles later. It
  gets B OKAY instead of SLVERR, and its data is visible and reaches memory
  with the line's WriteBack. "Turnings-IOCB interface", section "Stream error
  state", allows a commit at the landing only to a relaxed write. A directed
  case on a copy of the write tracker testbench showed the fault in two of
  its eight timings of the timeout. The write tracker checker misses it,
  because ``a_err_land`` judges an inherited write at its copy read, relaxed
  or not, and its error state follows the stream's error bit, which rises a
  cycle after a WriteBack timeout. The case is not in the repository,
  because a unit testbench that fails writes no coverage data and
  ``make coverage`` then fails CI. Blocking the copy read in the error cycle
  puts the error report on the copy offer, the path that binds the port
  budgets (see "Turnings-IOCB implementation", section "Port budgets").
- ``s_apb_prdata`` comes from a register, so it keeps the last read's data and
  reads zero after reset until the first read.


Reference model and tests
=========================

A test that fails for a known reason is listed in
``dv/tests/known_issues.txt``, and ``make test`` reports it without failing.
The test listed now is given with its reason in the Turnings-IOCB README,
section "Known issues".

- The reference model lets an op that reaches a line after a late answer fail
  within a window that counts every delay of the interface's leave bound from
  the AXI acceptances, because the leaves, landings and failure sends that
  make up the delays are not visible on the pins. The window can be much
  longer than the bridge needs under traffic.
- The reference model can credit an empty WriteNoSnoop to an older empty
  no-snoop line op of the same line that may fail and whose burst has not been
  answered yet, because the two cannot be told apart at the pins.
- The AXI master of the top-level testbench accepts a begun R burst giving up
  R whenever a request of either side may have timed out, because the pins do
  not show whether every read tracker is busy or whether the burst resumed
  ahead of every new burst. The R return checker asserts both.
- A read whose count of older AWs never reaches zero would be found only by
  the testbench's watchdog, because the ingress checker has no liveness
  assertion for it.
- ``mixed_traffic_faults`` does not time out WriteBacks, because its home
  withholds only acquires and WriteNoSnoops.
- ``r_round_robin`` expects strict turns by ID, which is more than the
  interface's turns by read tracker and R order entry, so a fresh seed could
  fail it without a fault.
- ``pipe_free_read`` does not check that a round reached the cycle in which
  the snooped tracker is released, because that cycle is not visible at the
  pins.
- ``stream_err_clear_race`` and ``window_zero_writeback`` find the retirement
  and commit cycles from register reads at every cycle, because neither is
  visible at the pins. ``window_zero_writeback`` also assumes that
  ``CNT_COMMITS`` and ``CNT_WRITEBACKS`` are read with the same delay.
- ``read_no_fence_snooped`` may meet a read whose copy was already dropped by
  CleanEvict. It therefore checks the outcomes at the pins (no replay, one
  ReadShared, R on time with the data from before the store) and prints
  whether the snoop met the copy, rather than requiring it.
- ``release_slot_turns`` blocks a write release (by holding back its data-out
  credit) only right after the write side has won a contest. A blocked write
  release while the turn is its own is covered only by the fabric interface
  testbench and ``a_rel_turns``.
- An atomic's grant request and its grant are a cycle apart, and with legal
  fabric answers only two events change its commit terms in between: a snoop
  that commits the atomic, and a stream error set in the request cycle. The
  write tracker testbench meets the snoop in its random traffic. It meets the
  stream error only in one trial of a directed case, which moves a WriteBack
  timeout over eight cycles around the atomic's landing, because its random
  traffic at seed 1 never sets the error in that one cycle.
- The report pick's bulk bound is reached only by the 128-tracker build of the
  write tracker testbench, because the 4-tracker build cannot hold enough
  latency-class reports at once.


Coverage, mutants and CI
========================

- Under heavy load ``unit_ingress``, ``unit_order``, ``mixed_traffic`` and
  ``compack_rules`` can exceed their wall-clock limits, because the builds and
  some tests have wall-clock limits besides their cycle watchdogs.
- CI runs every unit testbench at seed 1 only, because each build runs once
  per list. Seeds 1 to 20 passed on both R return builds of the R return
  unit's current RTL, and the other builds passed them on earlier RTL and
  were not run again.
- ``make regress`` at 100 seeds was not completed. Only its first 1,645 runs
  (28 or 29 fresh seeds of each of the 58 randomized tests) were made, on the
  RTL before the fence and stream map moves, because the run was stopped for
  CI. It has not been run on the current RTL. The two that failed (a CompAck
  count and the reference model's NsComp matching, both testbench faults) are
  in the top-level test list and pass.
- The two-core CI time was measured on the tree before the atomic path
  change, with other jobs on the remaining cores of an 8-core machine, and
  not on the current tree, whose 8-core run took 967 s against 828 s before.
- Logic written as plain ``assign`` equations is measured by line coverage
  only where it uses ``?:``, because Verilator counts blocks of statements.
- If you make an edit that moves a line with a coverage exclusion, you must
  move its exclusion with it, because the exclusions name lines.
- The branch of a write entry that clears a pending WriteBack on an error
  (``rtl/tcb_wr_entry.v``, line 544) is reached by no legal stimulus. An
  entry sees an error while its WriteBack is pending only when the home
  answers the WriteBack's transaction ID with Error, or with Retry after the
  WriteBack has timed out, which the fabric interface passes on as Error. The
  home must answer every WriteBack with WbAck alone (see "Turnings-IOCB
  interface", section "Fabric port"), so the branch ends a WriteBack that an
  illegal answer would otherwise leave pending. The top-level list hits it
  only in the first cycles of ``snoop_answer_cycle``, from the random register
  values before reset, so the branch coverage figure depends on the reset
  randomization of the build. The write tracker testbench never reaches it,
  with random or zeroed values before reset.
- The mutant shares are those of each unit's first draw, because the table is
  drawn once and later draws only add rows. The ingress has grown from 330 to
  574 statement lines since.


Formal and protocol models
==========================

- The split unbounded proofs hold only together, because each assumes the
  other groups one cycle late.
- ``tcb_wr_order_inv_chk`` is checked only by the proofs, because the
  invariant checkers are left out of the top-level build, where their scans
  over every pair of trackers made runs about five times slower.
- The head bound's auxiliary invariants are checked by the proofs alone,
  because they are in the proof's harness rather than in a bound checker.
- A failed induction step in a split proof is reported as ERROR rather than
  UNKNOWN, because yosys-smtbmc stops while it writes the witness file. You
  will still find the failing assertion named in the log.
- The merge of an atomic's result into snoop data is not model-checked,
  because the snoop pipeline model has no atomics.


Synthesis and gate-level checks
===============================

The layout issues are given in the Turnings-IOCB README, section "Known
issues".

- The design is about 0.9 million cells at 128/128 trackers against the
  250,000 planned, mostly in the tracker arrays, the ordering engine and the
  conflict CAM.
- The burst table takes about 31% more cells (46,543 against 35,655 at 128
  entries, mapped alone), because it picks B round robin by ID.
- ``make synth`` sizes the outputs of each unit for a fixed load of 3.9 fF,
  because every unit is mapped in its own process.
- The gate-level X check is narrower than fully random traffic, because it
  keeps its random stretch within six interface rules and excludes payload
  outputs while their valid is low.
- The line buffer's two write array data outputs are excluded from the X check
  in every cycle, because random reads reach words that were never written.
