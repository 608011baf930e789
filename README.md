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

You need Verilator 5.052, slang, Yosys with `read_slang`, eqy, g++ and
Python 3. rumur is needed only for `make model`, and the OpenROAD flow's
ASAP7 platform files only for the synthesis targets.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make test` | every unit testbench and the top-level test list |
| `make elab` | Yosys reads the release build and fails on latches, loops, undriven or multiply driven nets |
| `make mutants` | every row of the mutant table against its unit testbench, in copies of the sources |
| `make model` | the rumur protocol models (outside CI) |
| `make unit U=<unit> [F=files_4.f]` | one unit testbench |
| `make top-selftest` | the top-level tests against a behavioural bridge in C++, with planted faults that must fail |
| `make synth-units` | synthesis estimates of each unit on ASAP7 |
| `make synth` | Yosys and OpenSTA on the whole release build at the ASAP7 slow corner, with cells per unit and the 20 worst paths; fails on negative setup slack |

`.ci/run` runs `make lint`, `make elab`, `make test` and `make mutants`.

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
  class first and an 8-slot table among latency streams.
- The conflict CAM with line chains across all trackers, and a six-stage
  snoop pipeline that answers every snoop 6 cycles after it arrives.
- Credits per message class with returns by count, Retry with backoff,
  per-request timeouts with quarantine, the stream error state, and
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
| Snoop answer, maximum over the run with back-to-back data snoops | 8 cycles | 6 cycles | `make test` (`top_snoop_bound`) |
| Snoop answer with acquire and release credits withheld | 8 cycles | 6 cycles | `make test` (`top_snoop_bound_credit_stall`) |
| Unit mutants killed or proved equivalent | 30 of 30, at most two waived | 30 of 30, none waived (M17 proved equivalent with eqy) | `make mutants` |
| Fabric protocol model, four sizes | no violation | 3,756,697 / 4,587,595 / 9,498,364 / 110,015 states, clean | `make model` |
| Snoop pipeline model | no violation | 90,127 states, clean | `make model` |

The throughput runs use a home that grants in 80 cycles, returns read data in
100 cycles, acknowledges WriteBack within 20 cycles, accepts every request and
returns credits within 4 cycles, with the stream's ring resized to 128 entries
and at least 16 credits per class. The class reservations keep their reset
values, so bulk traffic has 124 trackers of each side.

`make synth-units` gives synthesis estimates at the ASAP7 slow corner before
placement, with 30% of the 2.22 ns period given to each neighbouring unit.
They are not sign-off. Rows marked with a dagger were measured on an earlier
version of the unit, as the known issues say.

| Unit | Cells | Worst setup slack |
|---|---|---|
| `tcb_ingress` † | 57,503 | +505 ps |
| `tcb_order` † | 119,549 | +295 ps |
| `tcb_csr` † | 15,444 | +314 ps |
| `tcb_line_buffer` | 29,191 (16 macros) | +658 ps |
| `tcb_fabric_if` | 50,235 | +237 ps |
| `tcb_conflict_cam` | 110,584 | +810 ps |
| `tcb_snoop` | 710 | +500 ps |
| `tcb_wr_tracker` † | 204,442 | +77 ps |
| `tcb_qos_arb` | 68,305 | +59 ps |
| `tcb_atomic` | 19,205 | -1 ps (+447 ps with the macro's clock-to-output as the launch) |
| `tcb_progress` | 13,142 | +695 ps |
| `tcb_rd_tracker`, `tcb_rd_return` | not measured | not measured |

## Known issues

Each line is a missed target, a check not run, or a weakness found by a test,
a model or review. The failing tests are listed in `dv/tests/known_issues.txt`
and reported by `make test` without failing it.

- A read that links behind a write whose request timed out, or a write behind
  such a read, waits for the late answer instead of failing at once, because
  the chain failure does not cross between the write and read tracker arrays
  (review case R3-7, `read_errors` fails and is listed).
- A read tracker error in the same cycle as a write tracker error is lost from
  both the error log and `CNT_ERRORS`, because the CSR block has one tracker
  error port.
- A stream's oldest write that is an atomic can lose its line to a snoop that
  reads the write-side array in the cycle the atomic would commit (review case
  R3-8). The atomic re-acquires and executes once, but the rule that the
  oldest write never gives up its line does not hold for atomics. No test
  exercises it.
- A held bulk acquire that the fabric interface's full bulk queue refuses
  keeps the hold register, so a latency-class pick waits behind it. With
  request backpressure the latency pick has no fixed bound (the QoS unit
  testbench saw 163 cycles at ready rates down to 10%); the 120-cycle target
  is stated and measured without backpressure.
- The ordering engine's refill arbiter does not serve latency-class streams
  first; its input for that is tied off.
- For an atomic, AWREADY depends combinationally on the AW payload, and
  ARREADY is low in the cycle a refused atomic is accepted, so it depends on
  the AW inputs. Both paths are untimed.
- `make synth` did not complete on the release build (a first run was still
  in technology mapping after an hour), so there is no whole-design cell count
  or slack yet. `make pnr` is not set up. The coverage and formal targets are
  not in CI, and DR-2 has no formal commit-order proof.
- The unit estimates above add up to well over 600,000 cells at 128 trackers,
  against the plan's 250,000. The write tracker figure predates its QoS and
  atomic hooks and its next-cycle counts, whose four 128-entry counts on the
  next-state path are not timed. The ingress, ordering engine and CSR figures
  predate this round's changes, the read tracker and R return unit have no
  estimate, and the atomic unit misses by 1 ps in the unit flow (its ALU is
  fed from the macro's 0.22 ns clock-to-output in the design, which gives
  +447 ps).
- The write trackers end their combining windows while fewer than a quarter
  of them are free, so under load a line is written back without waiting out
  `WINDOW`.
- The R return files are outside the twelve units' mutant shares; their unit
  testbench runs at 32 trackers only.
- The stream-error rule for the next write (DR-12) has no cycle of margin;
  the write tracker checker now asserts it in every test.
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
- `.ci/run` took about 25 minutes on an 8-core machine (lint, elab and test
  about 15, mutants about 9). A 2-core machine will take several times as
  long, past the half hour that CI aims at.
