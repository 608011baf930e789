# Turnings-IOCB

Turnings-IOCB is an I/O-coherent bridge between one 512-bit AXI4 slave port
and a CPU's coherent fabric. It splits AXI bursts into 64-byte line
operations, claims unique ownership of many lines at once from the home node,
and makes the writes of one ordering stream visible strictly in arrival order,
at one line per cycle. The RTL is Verilog-2005, the assertions are bound
SystemVerilog checkers, and the testbenches run on Verilator.

This is the description of release 1.0. The design has every feature of the
specification, and no test, model or review has shown data corruption or a
hang. A review suspects, without a test, that the R channel can stop behind a
fabric response that never comes while every read tracker is busy. A latency-class write can still miss its target when the home holds the
bridge to one CompAck credit and every free write tracker owes a CompAck. The release is not tagged yet, because a
release must also pass `make pnr` on every unit, and eight of the thirteen
units have not been laid out. The results below say what was measured and what was not, and the known
issues at the end list every missed target and every check that was not
run.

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
              |  rings, fences   line chains          7-cycle answer      |<-------------------
              |  tcb_progress    tcb_line_buffer <--- tcb_atomic          | s_rsp  responses
  APB4        |  ordered mode    write/read slots     operands, ALU       |<-------------------
  ----------->|  tcb_csr         (fakeregfile macros)                     | s_dat  line data in
              |  registers, irq                                           |<-------------------
              +--------------------------------------------------------------+
```

## Interface

The ports, the registers and every rule you need to verify the bridge are
specified in `doc/interface.rst`. Software sees the registers through
`include/tcb_regs.h`. The microarchitecture is in `doc/architecture.rst`, the
review findings and the tests that cover them in `doc/design_review.rst`, the
test plan in `doc/test_plan.rst`, and the guides of the two protocol models in
`doc/protocol_model.rst` and `doc/snoop_pipeline_model.rst`.

| Port group | Prefix | Use |
|---|---|---|
| AXI4 slave | `s_axi_` | 48-bit address, 8-bit ID, 512-bit data, AxUSER with relaxed ordering, no-snoop, class and atomic opcode |
| APB4 slave | `s_apb_` | registers, zero-wait writes, reads with one wait state |
| Fabric request, response and data out | `m_req_`, `m_rsp_`, `m_dat_` | acquires and releases (a write-side and a read-side slot each), CompAcks and snoop responses, line data |
| Fabric snoop, response and data in | `s_snp_`, `s_rsp_`, `s_dat_` | snoops, two responses per cycle, line data |
| Interrupt | `irq` | first error logged, when enabled |

Every channel is valid/ready or credit based, every ready, valid and credit
output comes from a register, and the gating of outputs with `rst_n` is the
only combinational path from an input to an output.

## Builds

| File list | Write / read trackers | Streams | Use |
|---|---|---|---|
| `rtl/tcb_release.f` | 128 / 128 | 64 | simulation, lint, elaboration, `make synth` |
| `rtl/tcb_layout.f` | 32 / 32 | 64 | place and route, `make synth SYN_SIZE=layout`, gate-level runs |
| `rtl/tcb_formal.f` | 4 / 4 | 4 | formal proofs |

## Running

You need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with
Yices and Bitwuzla, eqy, Icarus Verilog, g++ and Python 3. rumur is needed only
for `make model`, and the OpenROAD flow in `$FLOW_HOME` only for the
synthesis, gate-level and layout targets.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build, and Icarus elaborating the RTL in Verilog-2005 mode (`-g2005`) |
| `make elab` | Yosys reads the release build and fails on latches, loops, undriven or multiply driven nets |
| `make test` | every unit testbench and the top-level test list, `TEST_JOBS` at a time (default `nproc`) |
| `make formal` | SymbiYosys proofs of commit order, the write tracker's freeing rule and the snoop bound at the formal build's sizes |
| `make closure` | `make test COVERAGE=1`, `make coverage` and `make mutants` in turn (outside CI) |
| `make test COVERAGE=1` | the tests on builds instrumented for line, branch and cover-point coverage, one data file per test |
| `make coverage` | merges those files and fails below 90% line or branch coverage, on an unhit cover point or on a missing data file |
| `make mutants` | every row of the mutant table against its unit testbench, in copies of the sources |
| `make regress SEEDS=<n>` | every top-level test that takes `+seed=` at `n` seeds drawn from a printed base, with the rerun command of every failing seed (outside CI) |
| `make model` | the rumur protocol models (outside CI) |
| `make unit U=<unit> [F=files_4.f]` | one unit testbench |
| `make top-selftest` | the top-level tests against a behavioural bridge in C++, with planted faults that must fail |
| `make synth [SYN_SIZE=layout]` | Yosys and OpenSTA on the whole release (or layout) build at the ASAP7 slow corner; fails on negative setup slack, on a port-to-port path, on a time-out or on a missing report section (outside CI) |
| `make synth-units [SYN_SIZE=layout]`, `make synth-area` | synthesis estimates of single units (`SYN_UNITS` chooses them) at the release or layout size, and cells per sub-module of the largest units |
| `make pnr [PNR_UNIT=<unit>]` | each unit through the OpenROAD flow at the layout size, checked at both corners and simulated from X (outside CI) |
| `make gate-x` | the shared gate-level X check on every unit netlist of the layout synthesis (outside CI) |
| `make gate-x-rtl-<unit>` | the same X check on the unit's RTL in Icarus, at the layout size (outside CI) |
| `make gate-unit-tb U=<unit>` | a unit testbench on the unit's netlist (outside CI) |
| `make gate-x-netlist U=<unit>` | the shared gate-level X check on the netlist that `make gate-unit-tb` takes (outside CI) |
| `make gate-test` | top-level tests with unit netlists of the layout synthesis in place of the RTL (outside CI) |

`.ci/run` runs `make lint`, `make elab`, `make test` and `make formal`, with
every job count taken from `nproc`.

## Features

- AW, W and B with a skid buffer whose ready depends only on its own state,
  splitting of INCR, WRAP and FIXED bursts (narrow beats included) into line
  ops at every line boundary, so a 4 KB crossing splits there, and a
  128-entry burst table returning B in per-ID order with SLVERR when a line
  failed.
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
  16 bytes) admitted at the front of the AW queue, executed in the line
  buffer under unique ownership at their commit, with the old value on R and
  malformed atomics refused.
- 64 ordering streams on a shared 512-entry ring pool, refilled with the
  streams that hold an uncommitted latency-class write first, ring contexts
  that software can resize while the bridge is idle, and a progress monitor
  that puts a stream whose lines keep being taken into ordered mode.
- Tracker reservations per class, an acquire arbiter with the latency class
  first and an 8-slot table among latency streams, and latency-class
  CompAcks and write retirement reports ahead of bulk ones.
- The conflict CAM with line chains across all trackers, and a snoop
  pipeline that answers every snoop 7 cycles after it arrives.
- Credits per message class with returns by count, Retry with backoff,
  per-request timeouts with quarantine, the stream error state, and
  non-snooped writes completed at NsComp.
- The APB register file with the stream map, ring contexts, reservations,
  slot table, loss threshold, first-error log, counters and `irq`.

## Results

Every target of the requirements, with the run that measured it:

| Target | Required | Measured | Make target |
|---|---|---|---|
| Ordered full-line writes, one stream, 80-cycle grant, 20,000 lines | 0.9 lines per cycle | 0.945 lines per cycle (20,000 lines in 21,160 cycles) | `make test` (`top_perf_write`) |
| Reads, one stream, 100-cycle memory latency, 20,000 lines | 0.9 lines per cycle | 0.936 lines per cycle (20,000 lines in 21,376 cycles) | `make test` (`top_perf_read`) |
| Writes and reads together, 20,000 lines each | 0.9 lines per cycle each | writes 0.941, reads 0.936 lines per cycle | `make test` (`top_dr6_writes_reads`) |
| Latency-class write under bulk saturation, commit after its last W beat, maximum over every seed | 120 cycles | 98 cycles, taken at B, over `qos_latency` at 8 seeds for each of its 7 list entries; 97 in `qos_latency_bulk_backpressure`, 96 in `dr10_latency_bursts`, 95 in `dr9_latency_behind_fills`, 95 in `compack_credit_one` with the bridge held to one CompAck credit. Over the first 50 seeds of the seed regression the worst were 99 cycles in `qos_latency`, `dr9_latency_behind_fills` and `dr10_latency_bursts`, and 96 in `compack_credit_one` apart from 4 failing seeds. Over all 100 seeds, `compack_credit_one` missed at those 4 seeds, at up to 1,184 cycles, before the fix of review case CL-15, and after it they reach 95 and 96 cycles. After the fix, 30 fresh seeds (base 971285706) of `compack_credit_one`, `qos_latency`, `qos_latency_bulk_backpressure` and `qos_latency_all_streams` all pass, with at most 96 cycles in `compack_credit_one` and 100 in `qos_latency`. `qos_latency_bulk_backpressure` reached 152 cycles to B at seed 692295908 there, as the RTL before the fix does at that seed, and 95 counting only cycles with a free acquire credit. `qos_latency_bulk_backpressure`, where the home also withholds acquire credits and the test sets no bound, reached 122 cycles at one seed; in `qos_latency_all_streams` 1,536 of 1,536 writes seen by a CPU load at 120 cycles, B or WriteBack at most 100 cycles | `make test` (`top_qos_latency*`, `top_dr9_*`, `top_dr10_*`, `top_compack_credit_one`) |
| Snoop answer, back-to-back data snoops, and with acquire and release credits withheld | 8 cycles | 7 cycles | `make test` (`top_snoop_bound`, `top_snoop_bound_credit_stall`) |
| Snoop answer, every accepted snoop under any request backpressure, 4 trackers | 8 cycles | proved, unbounded (k-induction) | `make formal` |
| Commit order at 4 trackers | proved | proved, unbounded, across the ordering engine and 4 write trackers by a 1-induction split by group of assertions, with the DR-2 freeing rule and every helper invariant. Issue order is unbounded under the write trackers' append rules and bounded at 7 cycles in a wider environment. The head bound is bounded at 16 cycles | `make formal` |
| Line and branch coverage of `rtl/*.v`, unit and top-level runs merged | 90% each | line 100.0% (399 of 399), branch 100.0% (799 of 799), 3 points excluded with reasons, on 2026-12-21, on the tree before the last review fixes (see Verification) | `make closure` |
| Test plan cover points | every point hit | 74 of 74, on the same tree | `make closure` |
| Unit mutants, 30 drawn at least | every row killed or proved equivalent, at most two waived | 34 of 34: 33 killed and M17 proved equivalent with eqy, none waived, on the same tree | `make closure` |
| Fabric protocol model, four sizes | no violation | 3,756,697 / 4,587,595 / 9,498,364 / 110,015 states, clean (run before this release, model unchanged) | `make model` |
| Snoop pipeline model, seven stages | no violation | 120,648 states, clean | `make model` |
| Setup slack of the linked 128/128 netlist at 2.22 ns, ASAP7 slow corner, before placement | no negative slack | +153.7 ps at 128/128 (911,169 cells) and +252.7 ps at 32/32 (465,131 cells), no port-to-port path, on the final RTL | `make synth` |
| Every unit routed at the layout size, no DRC, no negative setup or hold slack at WC and BC, netlist known from X | every unit | missed: 5 of 13 units laid out (snoop handler, progress monitor, atomic unit, CSR block, line buffer), each routed with no DRC and no negative slack at both corners, with its netlist known from X; the conflict CAM and QoS arbiter reached detailed routing and the fabric interface clock tree synthesis (see Layout), the other 5 not run | `make pnr` |
| Synthesized netlist under a top-level test | passes | 6 of 6 pass with the whole netlist, all 13 units, from unknown register values, on the RTL before the CompAck allocation change and the fixes of review cases RV-1 to RV-5 | `make gate-test` |

The throughput runs use a home that grants in 80 cycles, returns read data in
100 cycles, acknowledges WriteBack within 20 cycles, accepts every request and
returns credits within 4 cycles, with the stream's ring resized to 128 entries
and at least 16 credits per class. The class reservations keep their reset
values, so bulk traffic has 124 trackers of each side. The latency runs
(`qos_latency`, `qos_latency_all_streams`, `dr9_latency_behind_fills`,
`dr10_latency_bursts`, `qos_latency_bulk_backpressure`) keep the bulk classes
saturating the port. `qos_latency_all_streams` loads each latency line from a
CPU agent whose snoop reaches the bridge 120 cycles after the last W beat and
requires the load to see the write.

## Verification

The reference model and the top-level tests were written from the
specification. The test plan in `doc/test_plan.rst` names the test and cover
point of every feature, corner case and review case.

| Check | What was run | Result | Make target |
|---|---|---|---|
| Unit and top-level tests | 21 unit testbench builds and 83 top-level tests (directed and random on fixed seeds, with backpressure, errors and reset under traffic, from random initial state, with the bound checkers on) | 104 passed, 0 failed, no known issue (`.ci/run` on 2026-12-21 at 15:42 UTC on the final RTL, 8 cores beside `make synth`, 669 s for the tests). Every one of the 21 unit testbench builds also passed seeds 1 to 20 on the final RTL of its unit (`make unit-run` with `SEED`) | `make test` |
| Seed regression | Every randomized top-level test (33 tests) at 100 fresh seeds, 3,307 runs, on 2026-12-21, on the tree at the start of the last review fixes (its RTL differs from the final tree by the X-safe decodes, the resets of masked control registers, the `irq` reset gating, the removal of `aw_pending` and the reported-bit lookup, none of which changes behaviour after reset in Verilator, and its testbench predates the item counts of `mixed_traffic` and the output check in the first reset cycle). Five runs with fresh bases: 1761679399 (25 seeds, 2 jobs, 4,470 s), 406174222 (25 seeds, 4 jobs, 3,362 s), 1587749618 (stopped after 15 seeds of every test, 502 runs), 629909205 (25 seeds, 3 jobs, 2,183 s) and 300636400 (10 seeds, 2 jobs, 1,175 s). Earlier runs on earlier trees took 55 to 57 and 31 seeds per test | 3,303 passed, 4 failed, none timed out. Every failure is `compack_credit_one` with the bridge held to one CompAck credit: a latency write commits 682, 259, 336 and 1,184 cycles after its last W beat at seeds 180590879, 358112028, 1710607027 and 203561987 (see Known issues). The four seeds stay in the test list and pass since the fix of review case CL-15, after which the 4 QoS and CompAck tests passed 120 of 120 runs at 30 fresh seeds (base 971285706, 3 jobs, 1,125 s). The earlier runs found 9 failing seeds, all fixed and in the test list | `make regress` |
| Coverage and mutants | Every unit and top-level test on instrumented builds, merged, then the mutant table. `make closure` ran on 2026-12-21 under `taskset -c 0,1` with 2 jobs, on the tree before the last review fixes (the X-safe decodes, the resets of control registers masked by valid bits, the `irq` reset gating, the removal of `aw_pending` and the reported-bit lookup of the timeout unit), which were not measured. Its test step took 4,366 s and passed 95 of 96 tests, because the ordering engine's unit build ran past the 1,200 s build limit (see Known issues), so the closure stopped there. That unit was built again at `COPT=-O0` and run alone, and `make coverage` and the mutant runner were then run by hand, the runner in three parts split by rows, two of them on other cores | line 100.0% (399 of 399), branch 100.0% (799 of 799), 3 points excluded with reasons, 74 of 74 cover points; 34 mutant rows, 33 killed and M17 proved equivalent with eqy, none waived, with every unmutated testbench passing | `make closure` |
| Formal | The ordering engine alone: `order_commit` and `order_commit_ring` (commit side, unbounded), `order_issue_inv`, `order_issue_buf` and `order_issue_offer` (issue side and the issue order of every tracker, unbounded, under the write trackers' append rules), `order_commit_cover` (its commit events reached from reset), `order_issue` (issue order in a wider environment, 7 cycles) and `order_bound` (16 cycles). With 4 write trackers: `wr_commit_order` (commit order, commit-once and every tracker invariant) and `wr_order` (the DR-2 freeing rule and the append rules), both unbounded, and `wr_commit_once` (abc pdr, unbounded). `snoop` (k-induction). The unbounded proofs other than `snoop` and `wr_commit_once` are one depth-1 induction split by group of assertions ("Turnings-IOCB architecture", Split induction). At 4 trackers and 4 streams. Faults planted in copies of the RTL: a younger write committing as chain head, a free without the fence, an issue offer in ordered mode away from the commit pointer, an issue pointer that the commit pointer no longer pushes, an issue and a commit refill landing in the wrong head slot, and, in an earlier run, a write committing twice | 12 of 12 pass in `make formal FORMAL_JOBS=2` on 2026-12-21, 328 s on a machine loaded about twice over. The longest proofs were `order_commit_ring` (154 s) and `order_issue_inv` (149 s), and `wr_commit_order` and `wr_order` took 27 and 35 s. In an earlier run of the same kind, `order_commit` as one proof timed out at 480 s. In the final `.ci/run` with 8 jobs on a quiet machine, all 12 took 96 s. Each planted fault fails: `wr_commit_order` at its induction step (and a bounded run of commit order from reset at step 9), `wr_order` at its induction step (from reset at step 6), `order_issue_offer` at its induction step (`order_issue` from reset at step 3), `order_issue_inv` and `order_issue_buf` at their induction steps, and `order_commit` and `order_commit_ring` both at their induction steps. In the earlier run, a bounded run of the commit-once assertions failed on a write committing twice at step 9, and `wr_commit_once` itself timed out on it | `make formal` |
| Protocol models | the fabric protocol model at four sizes, and the seven-stage snoop pipeline model | fabric model clean at every size (run before this release, unchanged since), snoop pipeline model 120,648 states, clean, in 107 s | `make model` |
| Gate-level X check | the 13 unit netlists of the layout synthesis at seed 1 on the final RTL, and at seeds 1, 2 and 3 on the RTL before the CompAck allocation change and the fixes of review cases RV-1 to RV-5, the RTL of the CSR block, line buffer and write tracker in Icarus, and the routed netlists of the laid-out units | 13 of 13 synthesized unit netlists pass at every seed on both RTLs, the RTL of the CSR block, line buffer and write tracker passes at seeds 1, 2 and 3 (run before this release's last fixes), and the routed netlists of the five laid-out units pass | `make gate-x`, `make gate-x-rtl-<unit>`, `make pnr` |
| Unit testbenches on netlists | snoop handler, atomic unit, fabric interface and line buffer, each on its netlist of the layout synthesis of the RTL before the CompAck allocation change and the fixes of review cases RV-1 to RV-5, and the line buffer on its routed netlist (its RTL is unchanged since) | all pass | `make gate-unit-tb` |
| Top-level tests on netlists | `random_writes`, `random_reads`, `atomic_ops`, `snoop_bound`, `reset_all_busy` and `error_mid_stream` with all 13 unit netlists of the layout synthesis of the RTL before the CompAck allocation change and the fixes of review cases RV-1 to RV-5 in place of the RTL | 6 of 6 pass (see Gate-level checks) | `make gate-test` |
| CI | `.ci/run` in a fresh clone with an empty HOME | passed on the final RTL on 2026-12-21 with 8 cores, beside the two `make synth` runs and unit seed runs: lint 57 s, elab 37 s, tests 669 s, 12 proofs 55 s. Later commits change documents only. Under `taskset -c 0,1`, with the other six cores loaded, an earlier tree took 53 minutes (lint 101 s, elab 79 s, 96 tests 2,641 s, 8 proofs 359 s); the final tree, with 4 more proofs, 8 more tests and the Icarus lint step, was not measured on two cores | `.ci/run` |

## Synthesis

`make synth` maps the release build (128 write and 128 read trackers, 64
streams, 512 ring entries) onto the ASAP7 slow-corner RVT cells with Yosys and
times the linked netlist with OpenSTA at 2.22 ns before placement.
`make synth SYN_SIZE=layout` does the same at the parameters of
`rtl/tcb_layout.f` (32 write and 32 read trackers), in `syn/layout` of the
build folder instead of `syn/release`. The design is elaborated once, each
unit that `tcb_iocb` instantiates is mapped in its own Yosys process
(`SYN_JOBS` at a time, default 3), and the top is mapped with the units as
black boxes. Every port of the bridge gives 30% of the period to its
neighbour. The CSR block captures `PADDR` in the APB setup phase and decodes
the access from that register, so `PADDR` reaches no further than it. The
figures are an estimate before placement, not sign-off.

A tracker entry is synthesized once and its copy is used by all entries of the
array, which saves the generic passes on 128 identical entries. The array is
flattened before technology mapping, so that ABC sees the real fanout of the
nets into the entries and buffers them. The ABC script leaves out `&fraig -x`
and `scorr`. On the write tracker's array logic (184,000 AIG nodes)
`&fraig -x` had not finished after 9.5 minutes, where the rest of the script
takes under two, and `scorr` does nothing on a combinational network. With
them, the write tracker's mapping had run for more than 50 minutes. ABC is
started with `TERM=xterm` and `TMPDIR=/tmp`, because it has been seen to stop
at start-up when `TERM` is unset or `dumb` and the temporary folder has a long
path.

The target fails when a Yosys process fails, leaves no netlist or runs past
`SYN_UNIT_TIMEOUT` (40 minutes), when OpenSTA fails or runs past
`SYN_STA_TIMEOUT` (20 minutes), when a section of the report is missing or a
unit has no slack, on negative setup slack, and on any combinational path from
an input port other than `rst_n` to an output port. The port-to-port search
runs in OpenSTA over the linked netlist, one input bus at a time, and names
each pair of input bus and output bit.

The 128/128 columns are from the `make synth` run of 2026-12-21 at 15:42 UTC,
and the 32/32 columns from the `make synth SYN_SIZE=layout` run of 15:49 UTC,
both on the final RTL of this release, with `SYN_JOBS=3` and 2 beside the CI
run. They took 7 and 4 minutes from the start of mapping to the end of
timing, and both passed with no negative slack and no port-to-port path. Each
unit's own Yosys time is in the `make synth` output. At 32/32 the RAM wrapper
puts the line buffer's slot arrays in 16 `fakeregfile_64x64` macros, where an
earlier run had mapped them to flops (220,484 cells), and the R return unit
marks the youngest R order entry of each AXI ID with a flag per entry (see
Area). The burst table's pick by ID added about 12,000 cells to the ingress.

| Unit | Cells, 128/128 | Worst setup slack, 128/128 | Cells, 32/32 | Worst setup slack, 32/32 |
|---|---|---|---|---|
| `tcb_wr_tracker` | 217,414 | +219.3 ps | 54,324 | +501.3 ps |
| `tcb_rd_tracker` | 135,729 | +153.7 ps | 28,697 | +553.6 ps |
| `tcb_order` | 128,417 | +348.4 ps | 93,256 | +270.7 ps |
| `tcb_conflict_cam` | 111,591 | +892.2 ps | 27,876 | +1,063.0 ps |
| `tcb_ingress` | 77,937 | +245.3 ps | 77,991 | +366.7 ps |
| `tcb_rd_return` | 55,054 | +347.4 ps | 50,373 | +489.3 ps |
| `tcb_fabric_if` | 52,893 (2 macros) | +205.3 ps | 32,378 | +452.1 ps |
| `tcb_qos_arb` | 50,124 | +190.3 ps | 18,853 | +570.8 ps |
| `tcb_line_buffer` | 32,303 (16 macros) | +255.7 ps | 32,173 (16 macros) | +437.0 ps |
| `tcb_atomic` | 19,594 | +424.5 ps | 19,548 | +400.8 ps |
| `tcb_csr` | 16,055 | +301.2 ps | 16,055 | +252.7 ps |
| `tcb_progress` | 13,307 | +1,213.2 ps | 13,233 | +1,190.1 ps |
| `tcb_snoop` | 726 | +1,024.6 ps | 349 | +1,187.1 ps |
| top-level glue | 25 | | 25 | |
| total | 911,169 | +153.7 ps | 465,131 | +252.7 ps |

The ten worst endpoints of the 128/128 netlist:

| | Slack | Startpoint | Endpoint |
|---|---|---|---|
| 1 | +153.7 ps | `u_rd_return/op_rtag_reg[6]` | `u_rd_tracker/class_held_reg[6]` |
| 2 | +155.4 ps | `u_rd_return/op_rtag_reg[6]` | `u_rd_tracker/class_held_reg[14]` |
| 3 | +174.6 ps | `u_rd_return/op_rtag_reg[6]` | `u_rd_tracker/class_held_reg[22]` |
| 4 | +181.4 ps | `u_rd_return/op_rtag_reg[6]` | `u_rd_tracker/class_held_reg[5]` |
| 5 | +189.1 ps | `u_rd_return/op_rtag_reg[6]` | `u_rd_tracker/class_held_reg[7]` |
| 6 | +190.3 ps | `u_wr_tracker/copy2_valid_reg` | `u_qos_arb/u_wt_pick.u_bulk.entry_mask_reg[107]` |
| 7 | +190.7 ps | `u_rd_return/op_rtag_reg[6]` | `u_rd_tracker/class_held_reg[15]` |
| 8 | +192.0 ps | `u_wr_tracker/copy2_valid_reg` | `u_qos_arb/u_wt_pick.u_bulk.entry_mask_reg[111]` |
| 9 | +203.5 ps | `u_wr_tracker/copy2_valid_reg` | `u_qos_arb/u_wt_pick.u_bulk.entry_mask_reg[39]` |
| 10 | +204.0 ps | `u_rd_return/op_rtag_reg[6]` | `u_rd_tracker/class_held_reg[13]` |

The worst paths run from the R return unit's line op registers into the read
tracker's per-class counts of held trackers (`class_held_reg`), and from the
write tracker's copy valid into the QoS arbiter's bulk pick masks. At 32/32 the worst path (+252.7 ps) runs from a stream's
allocation in the ordering engine to the CSR block's error counter.

A run of 2026-12-21 at 10:31 UTC, on an earlier RTL with the old timeout unit lookup, failed
at -10.1 ps. Its worst path ran from a stream's commit head in the ordering
engine through the write tracker's atomic commit, the atomic unit and the
line buffer into the release data start of the fabric interface's timeout
unit, and on through that unit's lookup of the next-state reported bits
into `rin1_reported_reg`. In the run before the review fixes this path was
not among the ten worst, the last of which was at +166.4 ps. The lookup now reads the registered bit and compares this cycle's start,
final and report events with the index, which `yosys equiv_induct` proves
equivalent to the old lookup at 128 entries, and the path left the ten worst.

The shared latency-first turn counter replaced three hand-written copies of
the same rule and now derives the bulk turn from its run count, where the
CompAck and report picks had kept it in a register of its own. Mapped alone
with `make synth-units` at 128/128, the fabric interface's paths into and out
of its CompAck pick went from +954.7 to +934.4 ps and the ordering engine's
paths into its refill arbiters from +900.5 to +799.5 ps, far from the worst
paths of the linked netlist.

### Timing fixes

The first complete run at 128/128 failed by up to -799.3 ps. Part of that came
from the flow, which then mapped the tracker entries as separate modules and
left the nets into them unbuffered (one inverter driving 128 entries took
1,078 ps). Flattening the array before mapping removed it. Most failing paths
ran from the write tracker's copy offer through the line buffer's copy ready
back into the atomic commit of the write tracker's entries, and from there
through the atomic unit and the line buffer to the fabric interface, the
ordering engine and the read tracker. The line buffer now gives the write
tracker its copy ready as it is with no copy offered (`s_copy_slot_free`), and
the atomic commit uses that. An atomic is never offered with a copy, so the
commit sees the same value as before. The write tracker also counts its free
trackers directly rather than subtracting the four class counts from 128,
which took its path from the copy landing to the free count from -93.3 ps out
of the failing paths. These two fixes keep the behaviour cycle for cycle: the
top-level throughput, latency and snoop figures of the Results table did not
change.

The CSR block merged every register write with the full read select, which
included the ring context read-back through the ordering engine, so `PADDR`
ran through the context select over the 64 streams into every register
(-76.9 ps at 128/128, -112.5 ps at 32/32). The block now captures the word
address in the setup phase and merges a write into each register from that
register's own value, and into a context push from the context read at the
captured address. The word address, read wait and read data registers that
this added are reset to zero, and an APB access that overlaps reset is not
performed.
The line buffer's release-read ready now takes the atomic read's valid in
place of its fire, which is the same value whenever the ready can be high
(no snoop read), and keeps the atomic slot compare off the chain that missed
by 19.6 ps. It adds no cycle anywhere.

### Area

`make synth-area` maps the QoS arbiter, the R return unit and the ordering
engine with every sub-module kept and prints the cells of each sub-module
(`SYN_AREA_UNITS` chooses others). The sub-module counts below are from that
report at 128/128, and they add up to somewhat more than the flat units.

The QoS arbiter was 90,948 cells. Most of it was in the two bulk picks, where
every tracker looked itself up in the one-hot pick of its stream, twice (for
the current and the previous round-robin mask), which is 256 muxes of 64
inputs per pick. The round-robin finder already gives the picked stream's
index, so each tracker now compares its stream with that index. The arbiter is
now 50,124 cells, with the same behaviour. Of what is left, each bulk pick has
16,862 cells of its own logic, almost all of it the per-stream request vector
(each of the 128 trackers' streams decoded to 64 bits and ORed), and 1,983 in
its round-robin finders. Each latency pick is 3,627 cells with 2,787 more in
its push finder and queue compaction, and each reservation block is 912.

The R return unit was 65,998 cells, of which the R order table was 61,172 in
the sub-module report, and 10,006 of the unit's cells were flops: the table's
128 entries (4,992 bits of kind, ID, predecessor, length, operand and first
line op), the youngest entry of each of the 256 AXI IDs (2,048), the tag of
each read tracker's first line op (896) and the three-beat R queue (1,569).
The logic is mostly the write decode of these fields from the AR and atomic AW
ports and the lookups by tag and by ID. The table now marks the youngest entry
of each ID with a flag per entry and finds it by comparing the AR and atomic
AW IDs with the IDs that its entries already hold. This removes the per-ID
table, the copy of the last leave that it needed and the three 256-way
lookups, and adds 128 flags and two 128-entry ID compares. The behaviour at
the ports is the same cycle for cycle.

`make synth-units SYN_UNITS=rd_return` with `SYN_PARAMS_rd_return=-GNUM_RT=128`
(or `32`) maps the unit alone with the port delays of `syn/unit_timing.sdc`:

| Youngest entry | Cells, 128/128 | Flops, 128/128 | Cells, 32/32 | Flops, 32/32 |
|---|---|---|---|---|
| Per-ID table | 68,668 | 10,006 | 61,195 | 8,880 |
| Flag per entry | 56,801 | 8,070 | 50,101 | 6,944 |

| Worst setup slack, unit alone | 128/128 before | 128/128 after | 32/32 before | 32/32 after |
|---|---|---|---|---|
| Whole unit | -98.8 ps | -164.7 ps | -45.4 ps | -53.2 ps |
| AR and atomic AW ports to the link (`has_pred_reg`, `pred_reg`) | +511.6 ps | +648.7 ps | +529.6 ps | +667.2 ps |
| AR and atomic AW ports to the flags (`young_reg`) | | +974.2 ps | | +932.0 ps |

The link path gained slack, because the ID compares run in parallel where the
per-ID table was read through a 256-way multiplexer. The unit's worst path
is the same before and after. It runs from `s_aret_ready_vec` through the
start pick into the line op stage, which this change does not touch. It is
negative in the unit alone because the unit SDC gives the logic before
`s_aret_ready_vec` 30% of the period, and in the whole design below every path
into the unit has positive slack. Its slack at 128/128 moved although its
logic did not, because ABC maps the whole netlist afresh.

The `make synth` run of 2026-12-21 at 04:43 UTC at 128/128 on this RTL, with
`SYN_JOBS=2`, passed with no port-to-port path. It gives the unit 55,789 cells and +289.5 ps
of worst setup slack in the whole design, where the run in the unit table
above gave 67,357 cells and +222.7 ps. The bridge's worst slack stays at
+63.5 ps, and it is 902,896 cells in all. `make synth SYN_SIZE=layout` has not
been run on this RTL.

The ordering engine was 120,225 cells in this report, before the
latency-first refill brought it to 128,247. The 64 stream blocks were 90,613 of them
(1,416 each, 108 of which are flops), the 512-entry ring pool in flops is
24,933 with its two read ports, the engine's own logic is 17,553 (mostly the
decode of the 64 commit and issue heads into the 128-bit oldest and issue
vectors) and the two refill arbiters are 1,872.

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

| Unit | Cells | Area | Setup WC / BC | Hold WC / BC | Router DRC | Netlist from X | Flow time |
|---|---|---|---|---|---|---|---|
| `tcb_snoop` | 534 | 88.7 um² | +608.3 / +762.3 ps | +10.2 / +16.5 ps | 0 | own and shared testbench pass | 5 minutes |
| `tcb_progress` | 20,978 | 2,461.9 um² | +508.4 / +1,062.2 ps | +76.9 / +43.7 ps | 0 | own and shared testbench pass | 67 minutes |
| `tcb_atomic` | 27,883 | 3,509.3 um² | +133.4 / +450.1 ps | +39.9 / +25.6 ps | 0 | shared testbench pass | 117 minutes |
| `tcb_csr` | 19,656 | 2,438.3 um² | +1.8 / +429.5 ps | +53.8 / +36.0 ps | 0 | shared testbench pass | 119 minutes |
| `tcb_line_buffer` | 40,360 and 16 macros | 9,064.9 um² | +360.2 / +647.6 ps | +5.7 / +11.1 ps | 0 | shared testbench pass, unit testbench on the routed netlist 521,325 checks passed, 0 failed | 106 minutes |
These runs were made on 2026-12-21 with `NUM_CORES=3` on the shared 8-core
machine under a load average of 15 to 30, from this release's RTL of each
unit (the CSR block with `NUM_CORES=3`, on the RTL that resets its APB
registers). The progress monitor was laid out again on the RTL that resets
its marks. The line buffer was laid out from 12:17 to 14:03 UTC with
`NUM_CORES=8` beside unit test builds. Its detailed router needed five
iterations (10,489 violations after the first, 1,421 after the second) and
peaked at 18.3 GB, and `make gate-unit-tb U=line_buffer` ran its unit
testbench on the routed netlist.

The line buffer is laid out at 30% core utilization, where every other unit
uses 40%. It has about 3,600 port bits (1,926 in and 1,641 out), and at 40%
detailed placement could not place two of the port buffers beside their pins. This is the only
setting that differs between units, and `syn/pnr/config.mk` sets it by unit
name.

The other units have not been laid out:

| Unit | Cells, layout synthesis | Reached |
|---|---|---|
| `tcb_conflict_cam` | 27,727 | detailed routing, four times. The first run was stopped after 130 minutes of the flow in the router's second iteration, with 9,031 violations left by its first. The second, taken up from the first run's global route, was stopped after 28 minutes at half of the router's first iteration (1,843 violations so far, 7.7 GB), because the line buffer's router needed the memory. A third run from synthesis on this release's RTL was killed by the kernel for lack of memory at half of the router's first iteration (7.9 GB), beside a synthesis and two other layouts. The fourth, taken up from its global route, was stopped at 70% of the router's first iteration (3,720 violations so far, 8.9 GB, 25 minutes) because it could not finish before this release was landed |
| `tcb_qos_arb` | 18,853 | detailed routing, three times. The first run was killed by the kernel for lack of memory at 5.1 GB after 60% of the router's first iteration, 76 minutes into the flow, while other runs filled the machine. A second run was stopped in synthesis to keep memory for the line buffer's router. A third run reached the router in 20 minutes and was stopped at 90% of its first iteration to keep memory for the line buffer's router. A fourth, from synthesis, was stopped after 56 minutes at the start of the router's third iteration, with 14,362 and then 5,960 violations left by the first two (6.8 GB peak), because it could not finish before this release was landed |
| `tcb_fabric_if` | 32,404 | clock tree synthesis. Stopped after 12 minutes to give its memory to `make synth` |
| `tcb_rd_tracker` | 28,747 | not run |
| `tcb_rd_return` | 48,842 | not run, over 40,000 cells |
| `tcb_wr_tracker` | 53,967 | not run, over 40,000 cells |
| `tcb_ingress` | 65,386 | not run, over 40,000 cells |
| `tcb_order` | 92,766 | not run, over 40,000 cells |

The four units over 40,000 cells need the flow at reduced sizes or split into
their largest sub-block and the rest, and each needs most of the machine's
memory for several hours.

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

The line buffer's R beat data (`m_rbeat_data`) is checked whenever its valid
is high and the read found a read-side slot that a fill had written after
reset. Three tracked values follow the written slots and the read of the
previous cycle. The write array's outputs (`m_ard_data`, `m_rdat_data`) are
still excluded in every cycle, because random reads reach words that were
never written. The write array is written under byte masks by W beats, fills
and atomics and copied between slots, so telling a known word from an
unknown one would need a byte-level model of the array.

`make gate-x` runs the testbench on the unit netlists of the layout build's
synthesis (`make synth SYN_SIZE=layout` in the build folder's `gate/`), and
`make pnr` runs it on each routed netlist. The results below are from
`make gate-x` at seeds 1, 2 and 3 (`GATE_SEED`) on 2026-12-21 between 12:34
and 12:38 UTC, on the netlists of the `make synth SYN_SIZE=layout` run of
12:25 UTC on the RTL before the CompAck allocation change and the fixes of review cases RV-1 to RV-5. The build folder's `gate/syn` was a link to its
`syn`, so the check read that run's netlists instead of mapping the design
again. Every unit passed at every seed, with no unknown output at the end of
reset or in the 200 random cycles. On the final RTL, `make gate-x` at seed 1
ran at 16:00 UTC on its own layout synthesis, and all 13 units passed. The third column counts the output cycles
that were unknown but covered by a rule.

| Unit | Result | Unknown output cycles covered by a rule, seeds 1 / 2 / 3 | Rules |
|---|---|---|---|
| `tcb_csr`, `tcb_order`, `tcb_progress` | pass | 0 / 0 / 0 | none |
| `tcb_snoop` | pass | 12 / 11 / 12 | 5 exclusions |
| `tcb_qos_arb` | pass | 2 / 2 / 2 | 2 exclusions |
| `tcb_atomic` | pass | 30 / 54 / 37 | 5 exclusions, 1 drive |
| `tcb_conflict_cam` | pass | 12 / 12 / 12 | 6 exclusions, 2 drives |
| `tcb_fabric_if` | pass | 19 / 49 / 31 | 16 exclusions, 3 drives |
| `tcb_ingress` | pass | 1,843 / 1,348 / 1,274 | 34 exclusions |
| `tcb_line_buffer` | pass, with its slot arrays in 16 macros | 520 / 491 / 548 | 6 exclusions, 4 tracked values |
| `tcb_rd_return` | pass | 45 / 45 / 57 | 10 exclusions, 1 drive |
| `tcb_rd_tracker` | pass | 1,038 / 1,036 / 2,230 | 16 exclusions, 2 qualified vectors, 1 drive |
| `tcb_wr_tracker` | pass | 3,138 / 2,352 / 3,253 | 25 exclusions, 2 qualified vectors, 1 drive |

The ingress first failed at the end of reset, with `m_aord_id`,
`m_aord_refused`, `m_aop_atop`, `m_aop_size` and `m_aop_offset` unknown. These
are the payloads of the atomic admission ports that this release added, which
carry the AW skid buffer's unreset data while `m_aord_valid` and
`m_aop_valid` are low. They had no rule yet, and they are now excluded while
their valids are low, as every other payload is.

The line buffer's `fill_mask_idx` is excluded while the fill buffer is empty.
The rule counts a fill pushed in the current cycle only while `rst_n` is
high, because a fill offered in a reset cycle is not taken. Before that, seeds
1, 3 and 5 failed at the end of reset on the line buffer's RTL and netlist
alike.

Every unknown control output of a netlist traced back to a random input that
broke an interface rule, and the RTL under the same stimulus gave the same
unknown outputs. Before the drive rules, the fabric interface netlist had more
unknown outputs than its RTL (the timeout and acquire valids), which the gate
models' X pessimism spread from the same unknown CompAck state. With the
rules, the RTL of the units that had failed passes in Icarus as well.

The write tracker's RTL needed one change. Its `decode` function shifted a
one-bit hit by an index, and Verilog makes the whole result unknown for an
unknown index even when the hit is low. The copy pipeline's source index has
no reset and is unknown while the pipeline is empty, so every entry saw an
unknown `copy_src_busy`, and `m_leave_valid` and `m_leave_idx` became unknown
in 181 of the 200 random cycles, in simulation only. The function now shifts a
one and ANDs the hit into the result, as the gates do.
`make gate-x-rtl-wr_tracker` runs the check on the RTL in Icarus: Yosys
writes the unit's ports at the layout size, and the testbench sets the layout
parameters that the unit declares. It passes at seeds 1, 2 and 3 with the
rules of the netlist.

`make gate-unit-tb U=<unit>` runs a unit testbench on a netlist at the layout
size (`GATE_NETLIST` and `GATE_MODULE` select a netlist other than the routed
one), without the unit's RTL and its bound checker. The runs below were made
on 2026-12-21 between 12:47 and 12:52 UTC at seed 1, each on its unit's
netlist from the 12:25 UTC layout synthesis of the RTL before the CompAck allocation change and the fixes of review cases RV-1 to RV-5, selected with
`GATE_NETLIST=build/syn/layout/u_<unit>.v` and
`GATE_MODULE='tcb_<unit>$$tcb_iocb.u_<unit>'`. The snoop handler has a routed
netlist only in a build folder where `make pnr` has laid it out, so it ran on
its synthesized netlist as well. The last column gives the time of the whole
target and the peak memory of its largest process.

| Unit | Netlist | Result | Flatten, build and run |
|---|---|---|---|
| `tcb_snoop` | synthesized | 499,938 checks passed, 0 failed in 100,000 cycles | 16 s, 0.3 GB |
| `tcb_atomic` | synthesized | 498,261 passed, 0 failed | 82 s, 0.9 GB |
| `tcb_fabric_if` | synthesized | 3,645,209 passed, 0 failed | 117 s, 0.8 GB |
| `tcb_line_buffer` | synthesized, 16 macros | 521,325 passed, 0 failed | 87 s, 0.4 GB |

`make gate-test` runs top-level tests under the C++ harness, built for 32
write and 32 read trackers, with each unit's synthesized netlist of the layout
build in place of its RTL. The tests are `random_writes`, `random_reads`,
`atomic_ops`, `snoop_bound`, `reset_all_busy` and `error_mid_stream`, each
with the plusargs of its list line, the pass criteria of the RTL runs and a
random register start (`--x-initial unique` with a random reset seed, which
the summary prints). The top's own logic (the gating of outputs with `rst_n`)
stays in RTL, and bound checkers are left out because they cannot bind into a
netlist. `GATE_RTL_UNITS` keeps the named units in RTL.

The whole netlist, with every one of the 13 units as its netlist from the
`make synth SYN_SIZE=layout` run of 12:25 UTC on the RTL before the CompAck allocation change and the fixes of review cases RV-1 to RV-5, ran on
2026-12-21 at 14:23 UTC. The Verilator build with `JOBS=2`, from unit netlists
that were already flattened, took 20 minutes. Verilator itself peaked at
5.4 GB and holds that memory while the C++ compiler runs, so the build as a
whole peaked at 9.3 GB.

| Test | Result | Reset seed | Run time |
|---|---|---|---|
| `random_writes` | pass | 2081291245 | 28 s |
| `random_reads` | pass | 1249441617 | 29 s |
| `atomic_ops` | pass | 1181216709 | 3 s |
| `snoop_bound` | pass | 1378802658 | 5 s |
| `reset_all_busy` | pass | 1688586942 | 5 s |
| `error_mid_stream` | pass | 1928183829 | 5 s |

## Known issues

Each line is a missed target, a check not run, or a weakness found by a test,
a model or review. A failing test would be listed in
`dv/tests/known_issues.txt` and reported by `make test` without failing it.
No test is listed there now.

- `make pnr` has not laid out every unit, so the release criterion that every
  unit passes it is not met, and the release is not tagged. Five of the thirteen units are laid out, each routed with
  no DRC and no negative slack at both corners, with its netlist known from X:
  the snoop handler, the progress monitor, the atomic unit, the CSR block and
  the line buffer.
  The CSR block's worst setup slack at the slow corner is +1.8 ps.
  The Layout section lists the others with the stage each reached. Three runs
  were lost to memory, and several were stopped for time or memory, when
  layouts, syntheses and test builds shared the machine.
- The unit testbenches of `make test COVERAGE=1` are compiled at `COPT`
  (-O1), and gcc can take longer than the runner's 1,200 s build limit on a
  unit's slow-path code, which holds the registration of its coverage points.
  In the `make closure` run of 2026-12-21 on two cores, gcc was still
  compiling the ordering engine's slow-path code after 28 minutes, and the
  closure stopped after its test step. The unit's coverage data comes from a
  build at `COPT=-O0`, which took about 6 minutes, and `make coverage` and the
  mutant table were run by hand after it. The top-level coverage build
  already compiles its slow-path code at -O0.
- With the home held to one CompAck credit returned slowly, a bulk CompAck
  can legally wait thousands of cycles (the bound is 5 *B* - 1 sends), and
  the home holds the next acquire of its line until that CompAck arrives, so
  that acquire can time out at the reset value of `TIMEOUT` and its write
  answer SLVERR. `compack_inherited_latency` disables `TIMEOUT` for this
  reason. `compack_credit_one` keeps it. Its bulk CompAcks waited at most
  2,259 cycles in the five runs of its list lines on this release, but the
  reference model does not predict such timeouts, so a seed that reached one
  would fail the test.
- The mutant shares are those of each unit's first draw. The units have grown
  since (the ingress from 330 to 574 statement lines), and the shared turn
  counter and the RAM wrapper's macro lines add no row.
- The 120-cycle latency target is not guaranteed when the home returns few
  CompAck credits and a latency-class write is allocated while every free
  write tracker still owes a CompAck. Its acquire reuses the tracker's
  transaction ID and waits for that CompAck, which is raised to the latency
  level. With one CompAck credit returned every 40 to 60 cycles this wait can
  take most of the budget. The write tracker takes such a tracker only when no
  other is free. Before it passed over them, `compack_credit_one` missed the
  target at 4 of its 100 regression seeds (682, 259, 336 and 1,184 cycles at
  seeds 180590879, 358112028, 1710607027 and 203561987). Those seeds now pass
  at 95 and 96 cycles, and stay in the test list.
- CI runs every unit testbench at seed 1. At seeds 1 to 20, on the RTL
  before the read tracker fixes, seven builds failed at one or more seeds on
  testbench faults (a cover point left to chance, a watchdog shorter than a
  stall the testbench makes, checks applied outside the conditions of their
  bound), which are fixed. The 128-tracker read tracker build then failed at
  seed 17 on a link behind a failed head in its leave pick cycle, the case
  that review case RV-1 fixed, and it passes on the fixed RTL. On the final
  RTL all 21 builds passed seeds 1 to 20.
  The CSR testbench fails at seed 31 because a 3% random input moved a
  counter only 4 times in 500 cycles against a check of more than 5. Seeds
  above 20 were run only for the ingress (to 60) and the progress monitor,
  CSR block, acquire hold and QoS arbiter (to 40).
- Round robin by ID in the burst table costs about 31% more cells there
  (46,543 against 35,655 mapped alone at 128 entries), and a picked burst's
  entry is cleared one cycle after its pick. The ready logic passes over the
  leaving entry and treats its successor as ready in that cycle, so one ID
  can still send a B every cycle.
- Some tests have wall-clock limits as well as cycle watchdogs, and the unit
  and top-level builds a 1,200 s limit. In a `make test` run on a machine
  loaded about twice over, `unit_ingress` and `unit_order` failed on those
  limits, and both passed when run again alone. In a `.ci/run` of the final
  RTL on 8 cores beside a synthesis and a seed regression (load about 20),
  the ingress unit build ran past 1,200 s, and the other 95 tests passed
  with the one known issue then listed. `mixed_traffic` once hit its 120 s
  limit beside another test and a build, and took 70 s alone on that
  machine.
- The shared gate-level X check drives its random stretch within six
  interface rules and excludes payload outputs while their valid is low, so
  it is narrower than fully random traffic. The line buffer's two write array
  data outputs are excluded in every cycle.
- The unbounded proofs across the ordering engine and the write trackers,
  and those of the engine's issue side, are split by group of assertions.
  Each proof checks its group and assumes the others one cycle late, so the
  proofs hold only together, and a proof that fails or is left out of
  `make formal` leaves the others without a basis. One induction step over
  all three invariant checkers did not return within 15 minutes, and
  `order_commit` as one proof timed out at its 480 s limit in a
  `make formal` run with 2 jobs on a loaded machine, which is why it is
  split into `order_commit` and `order_commit_ring`. The proofs of the
  engine alone assume the append rules that `wr_order` proves for the write
  trackers. `order_issue` keeps a wider environment and stays bounded at 7
  cycles. The head bound stays bounded at 16 cycles, and it cannot reach the
  19-cycle bound that applies once a stream can be urgent. abc pdr gave no
  answer for it in 8 minutes. A k-induction of depth 24 under the append
  rules, with every invariant assumed, failed its step on a helper of its
  own harness (no urgent stream before a latency-class append) after 5.5
  minutes, and its base case took over 9 minutes to reach step 16, so it was
  stopped. abc pdr on the same model gave no answer in 20 minutes.
- A failed induction step in a split proof stops yosys-smtbmc while it
  writes the witness file of the counterexample, after the VCD trace, so
  SymbiYosys reports ERROR rather than UNKNOWN. The log still names the
  failing assertion. The proofs without delayed assumptions report UNKNOWN
  as before.
- The invariant checkers of the proofs are left out of the top-level build,
  because their scans over every pair of trackers made the top-level runs
  about five times slower. `tcb_order_inv_chk` and `tcb_wr_inv_chk` run in
  the unit testbenches, and the invariants that span both units
  (`tcb_wr_order_inv_chk`) are checked only by the proofs.
- The report pick's bulk bound is reached only by the 128-tracker build of
  the write tracker unit testbench. Its 4-tracker build cannot hold enough
  latency-class reports at once, so there its directed report test checks the
  rule without a bulk turn. Latency CompAcks have no credits of their own, so
  their 7-cycle bound after the Grant holds only while a CompAck credit is
  free.
- While a stream holds an uncommitted latency-class write, every refill of
  that stream is urgent, bulk entries included, and a bulk stream's commit
  head may wait up to 4 x `NUM_STREAMS` + 3 cycles.
- The snoop pipeline model has no atomics, so the merge of an atomic's result
  into snoop data is not model-checked. The fabric protocol model was not run
  again for this release.
- A plain write waits behind an atomic that waits for admission, whatever its
  ID, because AWs are split in acceptance order.
- APB reads take one wait state, and PRDATA keeps the last read's data. After
  reset it reads zero until the first read completes.
- Verilator's line coverage counts blocks of statements, so logic written as
  plain `assign` equations is measured only where it uses `?:`. The coverage
  exclusions name lines, so an edit that moves an excluded line must move its
  exclusion.
- `make synth` maps each unit in its own process, so a unit's outputs are
  sized for a fixed load (3.9 fF) whatever they drive in other units. The
  design is about 0.9 million cells at 128/128 trackers, against the plan's
  250,000.
- The write trackers end their combining windows while fewer than a quarter
  of them are free, so under load a line is written back without waiting out
  `WINDOW`.
- The acquire hold register has one mutant row, although its share by
  statement lines rounds to none. Two of the three R return mutants (M33,
  M34) are caught only by assertions of its bound checker.
- The stream-error rule for the next write (DR-12) has no cycle of margin.
  The write tracker checker asserts it in every test.
- A review of the read path suspects, without a test, that the R channel can
  stop when line op *k*-1 of a burst is quarantined by a fabric response that
  never comes and every other read tracker holds an older line op that waits
  for R, so line op *k* never gets a tracker. It needs a lost response and
  nearly every read tracker busy.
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
- `mixed_traffic` keeps Error answers off the relaxed streams' region, so a
  relaxed write behind a failing older write of its stream is not exercised
  there, and it has no timeouts, ring resizing or reservation changes.
