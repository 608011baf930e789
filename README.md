# Turnings-IOCB

Turnings-IOCB is an I/O-coherent bridge between one 512-bit AXI4 slave port
and a CPU's coherent fabric. It splits AXI bursts into 64-byte line
operations, claims unique ownership of many lines at once from the home node,
and makes the writes of one ordering stream visible strictly in arrival order.
The RTL is Verilog-2005, the assertions are bound SystemVerilog checkers, and
the testbenches run on Verilator.

```
              +--------------------------------------------------------------+
  AXI4 AW/W/B |  tcb_ingress ---> tcb_wr_tracker ---> tcb_qos_arb           | m_req  acquire/release
  ----------->|   | split, B order  | acquire, commit,  | reservations,    |------------------->
  AXI4 AR/R   |   | AR split        | window, atomics   | acquire order    | m_rsp  CompAck/snoop rsp
  <---------->|   v                 v                   v                  |------------------->
              |  tcb_rd_return   tcb_rd_tracker ---> tcb_fabric_if        | m_dat  line data out
              |  R order, R      fence, replay,      credits, retry,      |------------------->
              |                  CleanEvict          timeout              |
              |  tcb_order       tcb_conflict_cam <-- tcb_snoop <---------| s_snp  snoops
              |  rings, fences   line chains          6-stage answer      |<-------------------
              |  tcb_progress    tcb_line_buffer <--- tcb_atomic          | s_rsp  responses
  APB4        |  ordered mode    write/read slots     operands, ALU       |<-------------------
  ----------->|  tcb_csr         (fakeregfile_128x64)                     | s_dat  line data in
              |  registers, irq                                           |<-------------------
              +--------------------------------------------------------------+
```

The specification is in `doc/`: `interface.rst` (everything seen at the ports
and registers), `architecture.rst` (the microarchitecture), `design_review.rst`
(review findings and the tests that cover them) and the guides of the two
protocol models. Software sees the registers through `include/tcb_regs.h`.

## Builds

| File list | Write / read trackers | Streams | Use |
|---|---|---|---|
| `rtl/tcb_release.f` | 128 / 128 | 64 | simulation, lint, elaboration |
| `rtl/tcb_layout.f` | 32 / 32 | 64 | place and route (macros as black boxes) |
| `rtl/tcb_formal.f` | 4 / 4 | 4 | formal proofs |

## Running

You need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with
Yices, eqy, g++ and Python 3. rumur is needed only for `make model`, and the
OpenROAD flow in `$FLOW_HOME` only for the synthesis and layout targets.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make test` | every unit testbench and the top-level test list |
| `make test COVERAGE=1` | the same tests on builds instrumented for line, branch and cover-point coverage, one data file per test in the build folder's `coverage/` |
| `make coverage` | merges those files, reports line and branch coverage per RTL file and every cover point, and fails below 90%, on an unhit cover point or on a missing data file |
| `make formal` | SymbiYosys proofs of commit order and the snoop bound at the formal build's sizes |
| `make elab` | Yosys reads the release build and fails on latches, loops, undriven or multiply driven nets |
| `make mutants` | every row of the mutant table against its unit testbench, in copies of the sources |
| `make model` | the rumur protocol models (outside CI) |
| `make unit U=<unit> [F=files_4.f]` | one unit testbench |
| `make top-selftest` | the top-level tests against a behavioural bridge in C++, with planted faults that must fail |
| `make synth-units` | synthesis estimates of each unit on ASAP7 |
| `make synth` | Yosys and OpenSTA on the whole release build at the ASAP7 slow corner, each unit mapped in its own process (`SYN_JOBS`, default 4), with cells per unit, every unit's worst path and every failing endpoint; fails on negative setup slack |
| `make pnr [PNR_UNIT=<unit>]` | each unit through the OpenROAD flow at the layout size, checked at both corners and simulated from X (outside CI) |
| `make pnr-sim-<unit>` | the gate-level simulations of `make pnr` on a routed netlist that is already in the build folder |
| `make gate-x` | the shared gate-level testbench on every unit netlist of the layout build's synthesis (outside CI) |
| `make gate-unit-tb U=<unit>` | a unit testbench on the unit's routed netlist, or on `GATE_NETLIST` (outside CI) |
| `make gate-test` | top-level tests on the synthesized netlist of the layout build (outside CI) |

`.ci/run` runs `make lint`, `make elab`, `make test COVERAGE=1`,
`make coverage`, `make formal` and `make mutants`. The test plan, with the
test and cover point of every feature, corner case and review case, is in
`doc/test_plan.rst`.

## Features

All twelve units are built and run at the top level:

- AW, W and B with a skid buffer, splitting of INCR, WRAP and FIXED bursts
  (narrow beats included) into line ops at every line boundary, so a 4 KB
  crossing splits there, and a 128-entry burst table returning B in per-ID
  order with SLVERR when a line failed.
- AR and R: the same split for reads, an AR that waits for the older AWs of
  its stream, 128 read trackers that read ahead of older writes as tracked
  shared copies, replay a read whose copy a snoop takes before its fence
  opens, and drop the copy with CleanEvict, and one per-ID R order for reads,
  refused bursts and atomics.
- 128 write trackers that claim lines from the home (ClaimUnique for a full
  mask, ReadUnique for a partial one), commit non-relaxed writes in stream
  order at one line per cycle, let relaxed writes pass, merge writes to one
  line by slot copy, hold committed lines for the combining window and write
  them back with write-back pending until WbAck.
- Atomics (fetch-add and swap on 4 and 8 bytes, compare-and-swap on 4, 8 and
  16 bytes) executed in the line buffer under unique ownership at their
  commit, with the old value on R and malformed atomics refused.
- 64 ordering streams on a shared 512-entry ring pool, with ring contexts
  that software can resize while the bridge is idle, and a progress monitor
  that puts a stream whose lines keep being taken into ordered mode and takes
  it out at its exit mark.
- Tracker reservations per class and an acquire arbiter with the latency
  class first and an 8-slot table among latency streams. A latency acquire
  takes the place of a bulk acquire that the fabric interface refuses.
- The conflict CAM with line chains across all trackers, and a seven-stage
  snoop pipeline that answers every snoop 7 cycles after it arrives.
- Credits per message class with returns by count, Retry with backoff,
  per-request timeouts with quarantine that fail every op behind the
  quarantined line in both tracker arrays, the stream error state, and
  non-snooped writes completed at NsComp.
- The APB register file with the stream map, ring contexts, reservations,
  slot table, loss threshold, first-error log, counters and `irq`.

## Results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Ordered full-line writes, one stream, 80-cycle grant, 20,000 lines | 0.9 lines per cycle | 0.945 lines per cycle (20,000 lines in 21,160 cycles) | `make test` (`top_perf_write`) |
| Reads, one stream, 100-cycle memory latency, 20,000 lines | 0.9 lines per cycle | 0.936 lines per cycle (20,000 lines in 21,376 cycles) | `make test` (`top_perf_read`) |
| Writes and reads together, 20,000 lines each | 0.9 lines per cycle each | writes 0.941, reads 0.936 lines per cycle | `make test` (`top_dr6_writes_reads`) |
| Latency-class write, commit after its last W beat, maximum over 8 seeds | 120 cycles | 111 cycles, taken at B, which never leaves before the commit | `make test` (`top_qos_latency`) |
| Snoop answer, maximum over the run with back-to-back data snoops | 8 cycles | 7 cycles | `make test` (`top_snoop_bound`) |
| Snoop answer with acquire and release credits withheld | 8 cycles | 7 cycles | `make test` (`top_snoop_bound_credit_stall`) |
| Snoop answer, every accepted snoop under any request backpressure, 4 trackers | 8 cycles | proved, unbounded (k-induction) | `make formal` |
| Line and branch coverage of `rtl/*.v`, unit and top-level runs merged | 90% each | line 100.0% (374 of 374), branch 99.9% (737 of 738), 4 points excluded with reasons | `make coverage` |
| Test plan cover points | every point hit | 68 of 68 | `make coverage` |
| Commit order at 4 trackers (oldest flag and fence only at the commit pointer, allocation order, no skipped entry) | proved | bounded proofs, 9, 7 and 16 cycles | `make formal` |
| Unit mutants killed or proved equivalent | 30 of 30, at most two waived | 30 of 30, none waived (M17 proved equivalent with eqy) | `make mutants` |
| Fabric protocol model, four sizes | no violation | 3,756,697 / 4,587,595 / 9,498,364 / 110,015 states, clean | `make model` |
| Snoop pipeline model | no violation | 90,127 states, clean | `make model` |

The throughput runs use a home that grants in 80 cycles, returns read data in
100 cycles, acknowledges WriteBack within 20 cycles, accepts every request and
returns credits within 4 cycles, with the stream's ring resized to 128 entries
and at least 16 credits per class. The class reservations keep their reset
values, so bulk traffic has 124 trackers of each side.

## Synthesis

`make synth` maps the release build (128 write and 128 read trackers) onto the
ASAP7 slow-corner RVT cells with Yosys, one process per unit, and times the
linked netlist with OpenSTA at 2.22 ns before placement. Every port of the
bridge gives 30% of the period to its neighbour. The APB read path from
`PADDR`, `PSEL` and `PWRITE` to `PRDATA` has two cycles, because the protocol
holds the request from the setup phase and the master takes `PRDATA` at the
end of the access phase. This is the only timing exception. The figures are an
estimate before placement, not sign-off.

The first complete run was made on the tree at the start of the work that
added the chain failure across the arrays, the shared acquire hold register
and the snoop-forced atomic commit. It failed in four places, and each was
fixed in the RTL:

| Unit | Cells | Worst setup slack | Path and fix |
|---|---|---|---|
| `tcb_wr_tracker` | 214,969 | -874 ps | ring space through the allocation into next-cycle popcounts of the free and class counts; the counts are now taken from the trackers that stay and the allocation only selects |
| `tcb_rd_return` | 64,308 | -89 ps | AWLEN through the refused-atomic decode into the R order table's per-ID lookup; a refused atomic now takes its entry on the atomic port |
| `tcb_qos_arb` | 67,575 | -77 ps | the fabric interface's acquire ready through the hold register's take into the latency age queue; the queue is packed with and without the taken entry and the take only selects, and the class allows likewise with and without the allocation |
| ports | | -23 ps | `PADDR` to `PRDATA`, now the two-cycle APB read path above |
| `tcb_rd_tracker` | 135,787 | +93 ps | |
| `tcb_order` | 119,696 | +286 ps | |
| `tcb_conflict_cam` | 111,046 | +821 ps | |
| `tcb_ingress` | 63,400 | +448 ps | |
| `tcb_fabric_if` | 50,109 (2 macros) | +343 ps | |
| `tcb_line_buffer` | 29,193 (16 macros) | +405 ps | |
| `tcb_atomic` | 19,221 | +417 ps | |
| `tcb_csr` | 15,713 | +13 ps | |
| `tcb_progress` | 13,118 | +1,229 ps | |
| `tcb_snoop` | 709 | +957 ps | |
| total | 905,004 | -874 ps, total negative slack -33.2 ns | |

A second run, with the new units linked against the earlier write tracker
netlist, showed two more failing paths, which were fixed as well: the bulk
picker's restart for a dropped candidate (-386 ps, now chosen from both
stream masks) and `CNT_ERRORS` with an ignored context write (-89 ps, now a
late select between two sums).

A run on the final tree has mapped twelve units (ingress 65,380 cells,
ordering engine 121,267, conflict CAM 109,694, QoS arbiter 92,273, R return
65,670, fabric interface 49,994, line buffer 32,311, atomic unit 19,656, CSR
15,872, progress monitor 13,359, snoop handler 726, read tracker 148,680 with
one mapped entry shared by its 128 entries). The QoS arbiter grew by
about 25,000 cells for its two timing fixes and the latency displacement. The
write tracker was still in technology mapping after 50 minutes when these
results were written, so the whole-design slack of the final tree has not
been measured.

## Layout

`make pnr` takes each unit that `tcb_iocb` instantiates through the stock
OpenROAD flow on ASAP7, one unit at a time, at the parameters of
`rtl/tcb_layout.f` (32 write and 32 read trackers, 64 streams, 512 ring
entries). The bridge is far past the 40,000 cells that the flow takes in one
piece, so it is laid out unit by unit. Every unit uses the one configuration
in `syn/pnr/config.mk` and the one SDC in `syn/pnr/constraint.sdc`, and
`make pnr PNR_UNIT=snoop` runs a single unit. Results are written under the
build folder's `pnr/`.

The clock is 2.22 ns at the slow (WC) and fast (BC) corners. Every port has
30% of the period as its maximum delay and 20 ps as its minimum, measured
from the clock at one of the unit's own registers, so a neighbouring unit is
modelled on a balanced clock tree. Reset is untimed until placement has
buffered it and is timed from clock tree synthesis on. After the flow, a
check reads the routed database, its extracted parasitics and the router's
report, and fails on an unrouted net, a router DRC violation, negative setup
or hold slack at either corner, or a missing result. The routed netlist is
then simulated in Icarus from unknown state, by the unit's own netlist
testbench where it has one and by the shared gate-level testbench described
below.

| Unit | Cells | Area | Setup WC / BC | Hold WC / BC | Router DRC | Netlist from X |
|---|---|---|---|---|---|---|
| `tcb_snoop` | 534 | 88.7 um² | +608 / +762 ps | +10 / +16 ps | 0 | own testbench pass, shared testbench pass |
| `tcb_progress` | 20,096 | 2,392 um² | +427 / +1,038 ps | +42 / +27 ps | 0 | failed (see known issues) |

`tcb_snoop` was laid out from its final RTL. `tcb_progress` was laid out
before its marks were given a reset, which was the fix for the failed netlist
check, and it has not been laid out again. The `make synth` netlist of the
final `tcb_progress` passes the same gate-level testbench from X in Icarus
(run by hand, not by a make target).

## Gate-level checks

The shared gate-level testbench is generated from the module header of any
unit netlist by `dv/gate/gate_tb.py`. It starts every register at X in Icarus
with the platform's RVT cell models and the register file macro model, holds
`rst_n` low with random known values on every input, and requires every output
to be known at the end of reset. It then releases reset, drives random known
inputs for 200 cycles and requires every output to stay known. Reset is held
for the specification's minimum of one rising edge.

The rules in `dv/gate/gate_rules.tsv` give each exception with its reason:

| Rule | Effect |
|---|---|
| `exclude` | An output need not be known while a condition on the ports holds. A payload output is excluded only while its valid is low (for example `m_acq_addr` while `!m_acq_valid`). A lookup output is excluded while its lookup is unused (`ret_beats` while `!ret_ready_vec[ret_idx]`). Control outputs are never excluded. |
| `qualify` | Only the fields whose bit is set in a valid vector must be known (`acq_stream_bus` of the trackers by `acq_req_vec`). |
| `drive` | An input is recomputed after each random draw, to keep the random stretch within an interface rule of the unit. |
| `track` | A testbench register, updated once a cycle from the ports, which drive and exclude conditions can read (for example the transactions that have sent an acquire). |

The random inputs alone are not legal traffic. In six units they broke an
interface rule, and the unknown outputs that followed came from that. These
drive rules keep the random stretch legal:

| Unit | Interface rule kept | Unknown outputs without it |
|---|---|---|
| `tcb_conflict_cam` | Only the head of a line chain leaves. | `head_w`, `head_r`, because a leave of another entry reads an unwritten successor link |
| `tcb_rd_tracker` | A stream is busy only after a write was allocated on it. | `acq_req_vec`, because the read's fence index is read from an unwritten last-write entry |
| `tcb_fabric_if` | The home answers and sends data only for a transaction whose acquire it has received. | valids, readies, credits and `ev_timeout`, because a Retry resends an unwritten request and data reads an unwritten coherent bit, which then sets a CompAck owed bit to X |
| `tcb_rd_return` | The first line op of a burst names a return table entry that an AR or atomic has written. | `s_axi_rid` with `s_axi_rvalid` high |
| `tcb_atomic` | An execution names an operand entry that was allocated and written. | `m_awr_data`, `m_awr_mask` and `aret_data` with their valids high |
| `tcb_wr_tracker` | The W beats of a tracker are reported once, after its allocation. | `fill_mask`, because a report for a tracker that is not allocated writes no byte mask |

The RAM read data outputs of the line buffer (`m_ard_data`, `m_rdat_data`,
`m_rbeat_data`) are still excluded in every cycle, because random reads reach
words that were never written.

`make gate-x` runs the testbench on the unit netlists of the layout build's
synthesis (`syn/syn.mk` called with the parameters of `rtl/tcb_layout.f`), and
`make pnr` runs it on each routed netlist. With seed 1 and the rules above, on
2026-12-21, it gave these results on the synthesized netlists:

| Unit | Result | Rules |
|---|---|---|
| `tcb_csr`, `tcb_order`, `tcb_progress` | pass | none |
| `tcb_snoop` | pass (the routed netlist also passes) | 5 exclusions |
| `tcb_qos_arb` | pass | 2 exclusions |
| `tcb_atomic` | pass | 5 exclusions, 1 drive |
| `tcb_conflict_cam` | pass | 6 exclusions, 2 drives |
| `tcb_fabric_if` | pass | 16 exclusions, 3 drives |
| `tcb_ingress` | pass | 29 exclusions |
| `tcb_line_buffer` | pass | 6 exclusions (3 of them the RAM read data) |
| `tcb_rd_return` | pass | 10 exclusions, 1 drive |
| `tcb_rd_tracker` | pass | 16 exclusions, 2 qualified vectors, 1 drive |
| `tcb_wr_tracker` | pass | 25 exclusions, 2 qualified vectors, 1 drive |

Seeds 2 and 3 pass as well on the ten units that have rules.

No RTL change was needed. Every unknown control output of a netlist traced
back to a random input that broke an interface rule, and the RTL under the
same stimulus gave the same unknown outputs. Before the drive rules, the
fabric interface netlist had more unknown outputs than its RTL (the timeout
and acquire valids), which the gate models' X pessimism spread from the same
unknown CompAck state. With the rules, the RTL of the units that had failed
passes in Icarus as well (the line buffer's RTL was not run), except the
write tracker, whose
`m_leave_valid` and `m_leave_idx` become unknown in simulation only. Its
`decode` function shifts a one-bit hit by an index, and Verilog makes the
whole result unknown for an unknown index even when the hit is low. The copy
pipeline's source index has no reset and is unknown while the pipeline is
empty, so every entry sees an unknown `copy_src_busy`. The gates AND the hit
into the decoder, and the netlist passes.

`make gate-unit-tb U=<unit>` runs a unit testbench on a netlist at the layout
size (`GATE_NETLIST` and `GATE_MODULE` select a netlist other than the routed
one), without the unit's RTL and its bound checker:

| Unit | Netlist | Result |
|---|---|---|
| `tcb_snoop` | routed | 499,938 checks passed, 0 failed in 100,000 cycles |
| `tcb_atomic` | synthesized | 498,261 passed, 0 failed |
| `tcb_fabric_if` | synthesized | 3,642,343 passed, 0 failed |
| `tcb_line_buffer` | synthesized | not run, Verilator was killed for lack of memory at 7 GB |

`make gate-test` runs top-level tests under the C++ harness, built for 32
write and 32 read trackers, with each unit's synthesized netlist of the layout
build in place of its RTL. The tests are `random_writes`, `random_reads`,
`atomic_ops`, `snoop_bound`, `reset_all_busy` and `error_mid_stream`, each
with the plusargs of its list line, the pass criteria of the RTL runs and a
random register start (`--x-initial unique` with a random reset seed, which
the summary prints). The top's own logic (the gating of outputs with `rst_n`)
stays in RTL, and bound checkers are left out because they cannot bind into a
netlist. `GATE_RTL_UNITS` keeps the named units in RTL. The whole netlist has
not been run, because the line buffer alone did not fit in the memory of the
shared machine. These runs, each with the named unit netlists in an otherwise
RTL bridge, were made on 2026-12-21:

| Unit netlists | Result |
|---|---|
| atomic unit, CSR, progress monitor, QoS arbiter, snoop handler | 6 of 6 pass |
| conflict CAM, fabric interface, read tracker | 6 of 6 pass |
| write tracker | 6 of 6 pass |

The ingress, ordering engine, R return and line buffer netlists have not run
under the harness.

## Known issues

Each line is a missed target, a check not run, or a weakness found by a test,
a model or review. A failing test would be listed in
`dv/tests/known_issues.txt` and reported by `make test` without failing it.
No test is listed there now.

- The ordering engine's refill arbiters do not serve latency-class streams
  first. A latency write behind three uncommitted writes of its stream can
  wait up to one round of the refill arbiter (`NUM_STREAMS` cycles) for its
  commit head.
- For an atomic, AWREADY depends combinationally on the AW payload, because
  the operand buffer and the R order table must have room for it. The path
  runs from port to port and is timed by `make synth` with both port budgets.
- `make synth` has not completed on the final tree: the write tracker's
  technology mapping alone runs for more than 50 minutes. The four failing
  paths of the first complete run and the two of a second run were fixed in
  the RTL, but no run has shown the final tree free of negative slack.
- The design is about 0.9 million cells at 128/128 trackers, against the
  plan's 250,000. The write tracker, the read tracker, the ordering engine and
  the conflict CAM are three quarters of it.
- `make pnr` has been run on `tcb_snoop` and `tcb_progress` only, and the
  progress monitor's marks were given a reset after its gate-level check
  failed, without a second layout run. The other units have not been laid
  out by `make pnr` in this tree.
- The shared gate-level testbench passes on every synthesized unit netlist
  and on the routed snoop handler only with one seed (1) and 200 random
  cycles. Its random stretch is kept legal by drive rules for six units, so
  it covers less than fully random traffic (responses to releases are not
  sent to the fabric interface). The line buffer's RAM read data is excluded
  in every cycle, not only while its valid is low. Each unit is checked on
  its own with known inputs, so an excluded payload that is unknown when it
  reaches a neighbouring unit is checked only by `make gate-test`. The
  routed netlists of the other units have not been checked, because they
  have not been laid out.
- `make gate-test` has not run on the whole netlist. The line buffer netlist
  is too large for a Verilator build on the shared machine, so only subsets of
  unit netlists have run in the otherwise RTL bridge.
- At the layout size (32 trackers) the line buffer's arrays are flops, not the
  register file macro, which is used only at 128 entries. The unit netlist has
  220,239 cells, and a Verilator build of it did not fit in memory.
- The ordering engine proofs are bounded (9, 7 and 16 cycles), and the write
  tracker's freeing rule (DR-2) has no formal proof.
- The snoop pipeline model of `make model` still follows six stages. The RTL
  has seven since the stage that merges an atomic's result into snoop data.
- Verilator's line coverage counts blocks of statements, so logic written as
  plain `assign` equations is measured only where it uses `?:`. A unit
  testbench that stops on an assertion writes no coverage data, so
  `make coverage` also fails while any unit test fails.
- The write trackers end their combining windows while fewer than a quarter
  of them are free, so under load a line is written back without waiting out
  `WINDOW`.
- The R return files and the shared acquire hold register are outside the
  twelve units' mutant shares. The R return unit testbench runs at 32
  trackers only.
- The stream-error rule for the next write (DR-12) has no cycle of margin.
  The write tracker checker asserts it in every test.
- A fabric response that never comes holds its quarantined tracker, and the
  trackers of every op failed behind it on that line, until reset
  (`r2_lost_response` shows the AXI port going on meanwhile).
- A WriteNoSnoop that times out is answered SLVERR, but a late NsComp shows
  that the home wrote it after all. The interface document tells software to
  treat its memory effect as unknown.
- A write of a stream that is already in the error state may still acquire
  its line before it fails at its commit point and releases it with
  CleanEvict. This is legal but costs fabric traffic.
- The landing write of a cancelled inheritance copy still reaches the
  destination slot. It is harmless because the destination cannot acquire
  until the copy pipeline has passed.
- `.ci/run` took 27 minutes in a fresh clone on a shared 8-core machine (test
  with coverage 14, mutants about 10, lint, elab, coverage and formal
  together about 3). A 2-core machine will take several times as long, past
  the half hour that CI aims at.
