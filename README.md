# Turnings-IOCB

Turnings-IOCB is an I/O-coherent bridge between one 512-bit AXI4 slave port
and a CPU's coherent fabric. It splits AXI bursts into 64-byte line
operations, claims unique ownership of many lines at once from the home node,
and makes the writes of one ordering stream visible strictly in arrival order,
at one line per cycle. Reads run ahead of older writes as tracked shared
copies, and PCIe-style atomics execute in the line buffer. The RTL is
Verilog-2005, the assertions are bound SystemVerilog checkers, and the
testbenches run on Verilator.

This is release 1.0. It has every feature of the specification, and no test,
model or review has shown a hang. It is not tagged yet, because not every
unit has passed `make pnr` and because a non-relaxed write can still commit
after its stream has entered the error state (see Known issues).

```
              +--------------------------------------------------------------+
  AXI4 AW/W/B |  tcb_ingress ---> tcb_wr_tracker ---> tcb_qos_arb            | m_req  acquire/release
  ----------->|   | split, B order  | acquire, commit,  | reservations,      |------------------->
  AXI4 AR/R   |   | AR split        | window, atomics   | acquire order      | m_rsp  CompAck/snoop rsp
  <---------->|   v                 v                   v                    |------------------->
              |  tcb_rd_return   tcb_rd_tracker ---> tcb_fabric_if           | m_dat  line data out
              |  per-ID R order  fence, replay,      credits, retry,         |------------------->
              |                  CleanEvict          timeout                 |
              |  tcb_order       tcb_conflict_cam <-- tcb_snoop <------------| s_snp  snoops
              |  rings, heads    line chains          7-cycle answer         |<-------------------
              |  tcb_progress    tcb_line_buffer <--- tcb_atomic             | s_rsp  responses
  APB4        |  ordered mode    write/read slots     operands, ALU          |<-------------------
  ----------->|  tcb_csr         (fakeregfile macros)                        | s_dat  line data in
              |  registers, irq                                              |<-------------------
              +--------------------------------------------------------------+
```

## Interface

The ports, the registers and every rule you need to verify the bridge are
specified in "Turnings-IOCB interface". Software sees the registers through
`include/tcb_regs.h`. The microarchitecture is described in "Turnings-IOCB
architecture", the synthesis, layout and gate-level results in
"Turnings-IOCB implementation", the review findings and the tests that cover
them in "Turnings-IOCB design review", the tests and cover points in
"Turnings-IOCB test plan", and the known issues outside layout in
"Turnings-IOCB known issues". The two protocol models have their own guides,
"Fabric protocol model" and "Snoop pipeline model". All of them are in `doc/`.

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
| `rtl/tcb_layout.f` | 32 / 32 | 64 | `make pnr`, `make synth SYN_SIZE=layout`, gate-level runs |
| `rtl/tcb_formal.f` | 4 / 4 | 4 | formal proofs |

The bridge is far past the 40,000 cells that the OpenROAD flow takes in one
piece, so `make pnr` lays it out unit by unit at the layout size, from one
configuration (`syn/pnr/config.mk`) and one SDC (`syn/pnr/constraint.sdc`).
Each unit port takes its delay from a table of boundary times
(`syn/port_boundaries.tcl`), which `make budgets` derives from the layout
synthesis so that the driver's and the receiver's budgets of every boundary
add up to one period and the smallest slack per unit port is as large as it
can be. A unit is laid out from its netlist of that synthesis, except the
ordering engine, which is laid out with a hardened block and reads the
block's configuration in `syn/pnr/<block>/`.

## Features

- AXI4 write and read ports that split INCR, WRAP and FIXED bursts (narrow
  beats included) into line ops at every line boundary, and return B and R in
  per-ID order.
- 128 write trackers that claim lines with ClaimUnique or ReadUnique, commit
  non-relaxed writes in stream order at one line per cycle, let relaxed writes
  pass, merge writes to one line and hold committed lines for the combining
  window.
- 128 read trackers that read ahead of older writes as tracked shared copies,
  replay a read whose copy is taken before its fence opens, and drop the copy
  with CleanEvict.
- Fetch-add and swap on 4 and 8 bytes and compare-and-swap on 4, 8 and 16
  bytes, executed in the line buffer under unique ownership, with the old
  value on R.
- 64 ordering streams on a shared 512-entry ring pool, and a progress monitor
  that puts a stream whose lines keep being taken into ordered mode.
- Tracker reservations per class, and an 8-slot round robin among
  latency-class streams.
- A conflict CAM with line chains across all trackers, and a snoop pipeline
  that answers every snoop 7 cycles after it arrives.
- Credits per message class, Retry with backoff, and per-request timeouts with
  quarantine and a per-stream error state.
- APB registers for the stream map, ring contexts, reservations, slot table,
  loss threshold, first-error log, counters and `irq`.

## Results

| Target | Required | Measured | Make target |
|---|---|---|---|
| Ordered full-line writes, one stream, 80-cycle grant, 20,000 lines | 0.9 lines per cycle | 0.945 (20,000 lines in 21,160 cycles) | `make test` (`top_perf_write`) |
| Reads, one stream, 100-cycle memory latency, 20,000 lines | 0.9 lines per cycle | 0.994 (20,000 lines in 20,120 cycles) | `make test` (`top_perf_read`) |
| Writes and reads together, 20,000 lines each | 0.9 lines per cycle each | writes 0.941, reads 0.993 | `make test` (`top_dr6_writes_reads`) |
| Latency-class write under bulk saturation, last W beat to commit, maximum over seeds | 120 cycles | 100 at the listed seeds (`qos_latency_all_streams`, where the earlier of B and WriteBack bounds the commit), and at most 103 over 28 fresh seeds of each QoS and CompAck test on earlier RTL | `make test` (`top_qos_latency*`, `top_dr9_*`, `top_dr10_*`, `top_compack_credit_one`), `make regress` |
| Snoop answer under any request backpressure | 8 cycles | 7 cycles, and proved at 4 trackers (k-induction, unbounded) | `make test` (`top_snoop_bound*`), `make formal` |
| Lint | clean, every waiver with a reason | clean on the release, layout and formal builds | `make lint` |
| Elaboration | no latch, loop, undriven or multiply driven net | clean | `make elab` |
| Unit and top-level tests | every test passes | 143 passed (22 unit testbench builds and the 121 top-level runs of 102 tests), `compack_rules` included, which is still listed as known (see Known issues) | `make test COVERAGE=1` |
| Coverage | 90% of lines and branches, every cover point | line 100.0% (414 of 414), branch 100.0% (840 of 840), 2 points excluded with reasons, 78 of 78 cover points | `make test COVERAGE=1`, `make coverage` |
| Formal | commit order and snoop bound proved at 4 trackers | 11 proofs and 2 covers pass at 4 trackers. Commit order, the snoop bound and the head bound are unbounded, and the covers reach the commit events and the longest head waits the proof allows. Issue order is unbounded under the write trackers' append rules and bounded at 7 cycles in a wider environment | `make formal` |
| Mutants | 30 one-line faults at least, each killed or proved equivalent, at most two waived | 34 rows: 33 killed, M17 proved equivalent with eqy, none waived | `make mutants` |
| Protocol models | no violation | fabric model clean at four sizes (3,756,697, 4,587,595, 9,498,364 and 110,015 states), snoop pipeline model clean (120,648 states) | `make model` |
| Synthesis, 128/128, 2.22 ns, slow corner | no negative setup slack, no port-to-port path | +100.2 ps, 920,268 cells, no port-to-port path (2026-12-24) | `make synth` |
| Synthesis, 32/32, 2.22 ns, slow corner | no negative setup slack, no port-to-port path | +405.2 ps, 391,883 cells, no port-to-port path (2026-12-24) | `make synth SYN_SIZE=layout` |
| Unit port budgets | driver's and receiver's budgets add up to one period at every unit boundary, every unit meets its budgets before placement | every unit meets them, worst +106.2 ps (write tracker), with a common slack of 106.5 ps per unit port, and every port of every unit has a maximum delay (2026-12-24) | `make budgets` |
| Layout of every unit at 32/32 | routed, no router DRC, no negative setup or hold slack at WC and BC | missed: no unit has been laid out with the committed budgets. With the budgets and RTL just before the fence and stream map moves, the CSR block (+2.1 ps) and the snoop handler passed, and the read tracker (-68.5 ps) and write tracker (-23.1 ps) missed WC setup (2026-12-24, see Known issues) | `make pnr` |
| Netlist from unknown state | every control output known after reset | 13 of 13 unit netlists of the layout synthesis pass at seed 1, and the four routed netlists of the last layouts pass (2026-12-24) | `make gate-x`, `make pnr` |
| Netlist under a top-level test | passes | 6 of 6 tests pass with all 13 unit netlists of the layout synthesis (2026-12-24) | `make gate-test` |

The latency figures are taken at B, which follows the commit. In
`qos_latency_all_streams` a CPU agent loads every latency line with a snoop
that reaches the bridge 120 cycles after the last W beat, and all 1,536 loads
saw the write. The conditions of the target runs are given in "Turnings-IOCB
architecture", section "Budgets".

## Running

You need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with
Yices and Bitwuzla, eqy, Verible, Icarus Verilog, g++ and Python 3. rumur is needed only
for `make model`, and the OpenROAD flow in `$FLOW_HOME` only for the
synthesis, layout and gate-level targets.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall`, slang and Icarus (`-g2005`) on each build |
| `make elab` | Yosys reads the release build and fails on a latch, loop, undriven or multiply driven net |
| `make test [COVERAGE=1]` | every unit testbench and top-level test, `TEST_JOBS` at a time, with `COVERAGE=1` on instrumented builds |
| `make coverage` | merges the coverage data and fails below 90% line or branch coverage or on an unhit cover point |
| `make formal` | the SymbiYosys proofs at the formal build's sizes |
| `make mutants` | every row of the mutant table against its unit testbench, `MUTANT_JOBS` at a time, with as many builds at once as fit in memory |
| `make closure` | `make test COVERAGE=1`, `make coverage` and `make mutants` in turn |
| `make regress SEEDS=<n>` | every randomized top-level test at `n` fresh seeds, with the rerun command of each failing seed |
| `make model` | the rumur protocol models |
| `make unit U=<unit> [F=<list>]` | one unit testbench |
| `make top-selftest` | the top-level tests against a behavioural bridge with planted faults that must fail |
| `make synth [SYN_SIZE=layout]` | Yosys and OpenSTA on the whole release (or layout) build |
| `make synth-units`, `make synth-area` | single units, and the cells of each sub-module |
| `make budgets` | the unit port budgets from the whole-design timing at the layout size, then each unit alone against them |
| `make pnr [PNR_UNIT=<unit>]` | each unit through the OpenROAD flow, checked at both corners and simulated from X |
| `make gate-x` | the gate-level X check on every unit netlist of the layout synthesis |
| `make gate-unit-tb U=<unit>` | a unit testbench on the unit's netlist |
| `make gate-test` | top-level tests with the unit netlists in place of the RTL |

`.ci/run` runs `make lint`, `make elab`, `make test COVERAGE=1`,
`make coverage`, `make formal` and `make mutants` (the whole mutant table),
with every job count taken from `nproc`. On 2026-12-24 it passed in 967 s at
commit 5163867 on an 8-core machine, beside `make gate-test`: lint 60 s,
elab 40 s, tests 430 s, coverage 2 s, formal 63 s and mutants 368 s. The
mutant builds share the machine's memory, four at a time there. Pinned to two
cores of the same machine (`nproc` gave 2), with other jobs on the other six,
it passed in 2,147 s on 2026-12-23 at commit 3b3d809, before the atomic path
change and the RTL changes since: lint 42 s, elab 33 s, tests 1,265 s, coverage
1 s, formal 114 s and mutants 689 s. It has not been run on two cores since.
`make regress`, `make model` and the synthesis, layout and gate-level targets
run outside CI.

## Known issues

`compack_rules` is the one test listed in `dv/tests/known_issues.txt`. It
passes its checks in 77 s alone and took 103.6 s in the last CI run, beside a
gate-level test run, but ran past the harness's 120 s wall-clock limit beside
seven other tests in an earlier CI run (120.9 s).

A non-relaxed write whose inheritance copy is read in the cycle in which a
WriteBack timeout puts its stream in the error state, or in the cycle before,
commits when the copy lands. It gets B OKAY instead of SLVERR and its data
reaches memory. This was shown on a copy of the write tracker testbench and
is not fixed (see "Turnings-IOCB known issues").

The layout has these open points:

- No unit has been laid out with the committed port budgets, because the RTL and the budgets changed after the last runs. With the budgets of commit b358b5d and the RTL of 5b2b49c, laid out from the layout synthesis netlists on 2026-12-24, the CSR block (+2.1 ps) and the snoop handler passed. The read tracker missed WC setup by -68.5 ps on the fence vector to its replay register, a path that then crossed the ordering engine, and the write tracker by -23.1 ps on `m_copy_slot_free` to `m_aexe_valid`, a path through it without a register. The fence is now formed in the write tracker, which takes the ordering engine off the read tracker's path, and the stream map is held in the ingress, which takes the CSR block off the stream map lookup. Together they raised the common slack of the budgets from 82.9 to 106.5 ps per unit port. The other nine units have not been laid out from the layout synthesis.
- A path lost 80 to 270 ps of its slack before placement in those runs, most of it in the buffers of wide fanouts and in x1 cells that the layout synthesis sized for a full period, while the budgets leave 106.5 ps per unit port on the tightest paths. The release loop from the write tracker's copy offer through the line buffer and the fabric interface back to the write tracker sets that figure. Cutting that loop alone would raise it only to 109.6 ps, where the path from the progress monitor's ordered mode through the ordering engine and the write tracker's issue advance binds next.
- The ordering engine has not passed `make pnr`. Its hierarchical layout (2026-12-22, with 30% port budgets and the flow's own synthesis) reached global routing with -184.3 ps of setup slack at WC after clock tree synthesis, with routing overflow left when the run was stopped (see "Turnings-IOCB implementation", section "Settings by unit"). It still starts from the flow's own synthesis, because its parent netlist is synthesized against the ports of the hardened stream context. The skew report of that run (319.7 ps between the engine's registers and the hardened stream contexts) comes from the flow's `report_clock_skew` without `-include_internal_latency`, so it leaves out the blocks' internal clock latency, and the unit SDC measures port delays from the first register clock pin that `all_registers` returns, which can be a block's. Neither has been checked on a run.

Every other known issue, and how `make test` treats a listed test, is given in
"Turnings-IOCB known issues".
