# Turnings-IOCB

Turnings-IOCB is an I/O-coherent bridge between one 512-bit AXI4 slave port
and a CPU's coherent fabric. It splits AXI bursts into 64-byte line
operations, claims unique ownership of many lines at once from the home node,
and makes the writes of one ordering stream visible strictly in arrival order.
The RTL is Verilog-2005, the assertions are bound SystemVerilog checkers, and
the testbenches run on Verilator.

```
              +------------------------------------------------------------+
  AXI4 AW/W/B |  tcb_ingress ----> tcb_wr_tracker ------> tcb_fabric_if    | m_req  acquire/release
  ----------->|   | split,            | acquire, commit,     | credits,   |------------------->
  AXI4 AR/R   |   | burst table       | window, write-back   | retry,     | m_rsp  CompAck/snoop rsp
  (idle)      |   v                   v                      | timeout    |------------------->
              |  tcb_order        tcb_conflict_cam <--+      |            | m_dat  line data out
              |  rings, commit    line chains         |      |            |------------------->
              |  and issue heads                      |      |            | s_snp  snoops
              |                   tcb_line_buffer <---+-- tcb_snoop <-----|<-------------------
  APB4        |  tcb_csr          write/read slots        6-stage answer  | s_rsp  responses
  ----------->|  registers, irq   (fakeregfile_128x64)                    |<-------------------
              |                                                           | s_dat  line data in
              +------------------------------------------------------------+<-------------------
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

You need Verilator 5.052, slang, Yosys with `read_slang`, g++ and Python 3.
rumur is needed only for `make model`.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make test` | every unit testbench and the top-level test list |
| `make elab` | Yosys reads the release build and fails on latches, loops, undriven or multiply driven nets |
| `make model` | the rumur protocol models (outside CI) |
| `make unit U=<unit> [F=files_4.f]` | one unit testbench |
| `make top-selftest` | the top-level tests against a behavioural bridge in C++, with planted faults that must fail |
| `make synth-units` | synthesis estimates of each unit on ASAP7 (needs the OpenROAD flow's platform files) |

The test command is `make lint elab test`, which `.ci/run` calls.

## Features

Built and tested today, for the write path:

- AW, W and B with a skid buffer, splitting of INCR, WRAP and FIXED bursts
  (narrow beats included) into line ops at every line boundary, so a 4 KB
  crossing splits there, and a 128-entry burst table returning B in per-ID
  order with SLVERR when a line failed.
- 128 write trackers that claim lines from the home (ClaimUnique for a full
  mask, ReadUnique for a partial one), commit non-relaxed writes in stream
  order at one line per cycle, let relaxed writes pass, merge writes to one
  line by slot copy, hold committed lines for the combining window and write
  them back with write-back pending until WbAck.
- 64 ordering streams on a shared 512-entry ring pool, with ring contexts
  that software can resize while the bridge is idle.
- The conflict CAM with line chains across all trackers, and a six-stage
  snoop pipeline that answers every snoop 6 cycles after it arrives.
- Credits per message class with returns by count, Retry with backoff,
  per-request timeouts with quarantine, the stream error state, and
  non-snooped writes completed at NsComp.
- The APB register file with the stream map, ring contexts, first-error log,
  counters and `irq`.

Not built yet: the read path (AR is never ready, R never valid, and the
read-side acquire and release slots stay idle), the
atomic unit (every atomic is refused with SLVERR), the QoS arbiter (a plain
free-tracker check stands in for the reservations, and acquires are picked
round robin) and the progress monitor (no stream enters ordered mode).

## Results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Ordered full-line writes, one stream, 80-cycle grant, 20,000 lines | 0.9 lines per cycle | 0.926 lines per cycle (20,000 lines in 21,605 cycles) | `make test` (`top_perf_write`) |
| Snoop answer, maximum over the run with back-to-back data snoops | 8 cycles | 6 cycles | `make test` (`top_snoop_bound`) |
| Reads at 100-cycle memory latency | 0.9 lines per cycle | not measured, read path not built | |
| Latency-class write after its last W beat | 120 cycles | not measured, QoS arbiter not built | |
| Fabric protocol model, four sizes | no violation | 3,756,697 / 4,587,595 / 9,498,364 / 110,015 states, clean | `make model` |
| Snoop pipeline model | no violation | 90,127 states, clean | `make model` |

The throughput run uses a home that grants in 80 cycles, returns read data in
100 cycles, acknowledges WriteBack within 20 cycles, accepts every request and
returns credits within 4 cycles, with the stream's ring resized to 128 entries
and at least 16 credits per class.

`make synth-units` gives synthesis estimates at the ASAP7 slow corner before
placement, with 30% of the 2.22 ns period given to each neighbouring unit.
They are not sign-off.

| Unit | Cells | Worst setup slack |
|---|---|---|
| `tcb_ingress` | 57,503 | +505 ps |
| `tcb_order` | 119,549 | +295 ps |
| `tcb_csr` | 15,444 | +314 ps |
| `tcb_line_buffer` | 23,271 (16 macros) | +692 ps |
| `tcb_fabric_if` | 72,519 | +293 ps |
| `tcb_conflict_cam` | 110,584 | +810 ps |
| `tcb_snoop` | 710 | +500 ps |
| `tcb_wr_tracker` | 222,736 | +31 ps |

## Known issues

Each line is a missed target, a feature not built yet, a check not run, or a
weakness found by a test, a model or review. No test of the current list
fails; `dv/tests/known_issues.txt` would name one that does.

- Read path not built: AR is never ready. The read throughput target (0.9
  lines per cycle at 100-cycle memory latency) and the review cases DR-3,
  DR-4 (a write behind a read of the same line) and DR-6 (writes and reads
  together) have no test yet.
- Atomic unit not built: every atomic is refused with SLVERR. DR-8 (a
  compare-and-swap racing a CPU store) and the per-ID R order of reads and
  atomics (second review, R2-3) have no test yet.
- QoS arbiter not built: tracker reservations per class are not enforced
  (a plain free-tracker check stands in), acquires are picked round robin,
  and the latency-class target (120 cycles after the last W beat) is not
  measured. DR-9, DR-10 and DR-16 have no test yet.
- Progress monitor not built: no stream enters ordered mode. The exit rule
  of the second review (R2-4) is in the specification only.
- The coverage, formal and mutation targets are not in CI yet. DR-2 has no
  formal commit-order proof yet.
- `make synth` (full-size synthesis and timing) and `make pnr` (the 32-tracker
  layout) are not set up yet. Only the unit estimates above exist.
- The units add up to about 623,000 cells at 128 trackers in the estimates,
  against the plan's estimate of about 250,000. The write tracker alone is
  about 222,000 and the conflict CAM about 111,000.
- The write tracker meets 2.22 ns in the unit estimate with a margin of only
  31 ps.
- A younger write of a stream sees the stream error state exactly in the cycle
  it first becomes oldest after a failed write retires. Nothing is left
  between the two, so a later change of the ordering engine's head latency
  would reopen the DR-12 case that `error_mid_stream` and `random_errors`
  test.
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
