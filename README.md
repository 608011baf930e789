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
Yices and Bitwuzla, eqy, g++ and Python 3. rumur is needed only for `make model`, and the
OpenROAD flow in `$FLOW_HOME` only for the synthesis and layout targets.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make test` | every unit testbench and the top-level test list |
| `make test COVERAGE=1` | the same tests on builds instrumented for line, branch and cover-point coverage, one data file per test in the build folder's `coverage/` |
| `make coverage` | merges those files, reports line and branch coverage per RTL file and every cover point, and fails below 90%, on an unhit cover point or on a missing data file |
| `make formal` | SymbiYosys proofs of commit order, the write tracker's freeing rule and the snoop bound at the formal build's sizes |
| `make elab` | Yosys reads the release build and fails on latches, loops, undriven or multiply driven nets |
| `make mutants` | every row of the mutant table against its unit testbench, in copies of the sources |
| `make model` | the rumur protocol models (outside CI) |
| `make unit U=<unit> [F=files_4.f]` | one unit testbench |
| `make top-selftest` | the top-level tests against a behavioural bridge in C++, with planted faults that must fail |
| `make regress SEEDS=<n> [REGRESS_JOBS=<j>] [REGRESS_BASE=<b>]` | every top-level test that takes `+seed=` at `n` seeds drawn from a printed base, `j` at a time (default `nproc`), with the rerun command of every failing seed (outside CI) |
| `make synth-units` | synthesis estimates of each unit on ASAP7 |
| `make synth [SYN_SIZE=layout]` | Yosys and OpenSTA on the whole release build (or the layout build) at the ASAP7 slow corner, each unit mapped in its own process (`SYN_JOBS`, default 3), with cells, run time and worst slack per unit, the ten worst paths and every port-to-port path; fails on negative setup slack, on a port-to-port path, on a time-out and on a missing report section |
| `make synth-area` | cells per sub-module of the QoS arbiter, the R return unit and the ordering engine (`SYN_AREA_UNITS`) |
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
- 64 ordering streams on a shared 512-entry ring pool, refilled with the
  streams that hold an uncommitted latency-class write first, with ring
  contexts that software can resize while the bridge is idle, and a progress
  monitor that puts a stream whose lines keep being taken into ordered mode
  and takes it out at its exit mark.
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
| Commit order at 4 trackers (oldest flag and fence only at the commit pointer, allocation order, no skipped entry) | proved | proved, unbounded (k-induction); issue order and head bound bounded at 7 and 16 cycles | `make formal` |
| Write commit order end to end, ordering engine and 4 write trackers (no non-relaxed commit ahead of an older open write of its stream, no second commit) | proved | bounded proof, 9 cycles, too shallow for a younger write to acquire and commit | `make formal` |
| Write tracker freeing rule (DR-2) at 4 trackers | proved | bounded proof, 9 cycles | `make formal` |
| Unit mutants killed or proved equivalent | 34 of 34, at most two waived | 34 of 34, none waived (M17 proved equivalent with eqy) | `make mutants` |
| Fabric protocol model, four sizes | no violation | 3,756,697 / 4,587,595 / 9,498,364 / 110,015 states, clean | `make model` |
| Snoop pipeline model, seven stages | no violation | 120,648 states, clean | `make model` |
| Setup slack of the linked 128/128 netlist at 2.22 ns, ASAP7 slow corner, before placement | no negative slack | +75.6 ps | `make synth` |

The throughput runs use a home that grants in 80 cycles, returns read data in
100 cycles, acknowledges WriteBack within 20 cycles, accepts every request and
returns credits within 4 cycles, with the stream's ring resized to 128 entries
and at least 16 credits per class. The class reservations keep their reset
values, so bulk traffic has 124 trackers of each side.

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

The table is from the `make synth` runs of 2026-12-21 with `SYN_JOBS=2`,
one after the other. The 128/128 run started at 02:03 UTC and took 12
minutes from the start of mapping to the end of timing, and the 32/32 run
started at 02:22 UTC and took 6 minutes. Both passed, with no negative slack
and no port-to-port path. Each unit's own Yosys time is in the `make synth`
output. The line buffer has no register-file macros at
32/32, because the macro is used only for 128-entry arrays, so its slot
arrays are flops there.

| Unit | Cells, 128/128 | Worst setup slack, 128/128 | Cells, 32/32 | Worst setup slack, 32/32 |
|---|---|---|---|---|
| `tcb_wr_tracker` | 216,769 | +89.0 ps | 54,596 | +357.6 ps |
| `tcb_rd_tracker` | 136,011 | +109.7 ps | 28,747 | +415.5 ps |
| `tcb_order` | 128,247 | +323.0 ps | 92,559 | +363.9 ps |
| `tcb_conflict_cam` | 109,594 | +976.3 ps | 27,727 | +1,157.1 ps |
| `tcb_rd_return` | 67,357 | +222.7 ps | 59,601 | +402.8 ps |
| `tcb_ingress` | 65,064 | +508.4 ps | 65,386 | +481.9 ps |
| `tcb_fabric_if` | 50,305 (2 macros) | +75.6 ps | 31,612 | +327.7 ps |
| `tcb_qos_arb` | 50,124 | +250.4 ps | 18,853 | +581.5 ps |
| `tcb_line_buffer` | 32,303 (16 macros) | +159.1 ps | 220,484 | +323.9 ps |
| `tcb_atomic` | 19,563 | +445.6 ps | 19,556 | +441.5 ps |
| `tcb_csr` | 16,096 | +259.6 ps | 16,096 | +278.0 ps |
| `tcb_progress` | 13,264 | +1,248.9 ps | 13,318 | +1,240.6 ps |
| `tcb_snoop` | 726 | +1,030.1 ps | 349 | +1,166.1 ps |
| top-level glue | 24 | | 24 | |
| total | 905,447 | +75.6 ps | 648,908 | +278.0 ps |

The ten worst endpoints of the 128/128 netlist:

| | Slack | Startpoint | Endpoint |
|---|---|---|---|
| 1 | +75.6 ps | `u_order/gen_stream[17].u_stream.cmt_head_reg[1]` | `u_fabric_if/rin0_reported_reg/D` |
| 2 | +87.2 ps | `u_order/gen_stream[17].u_stream.cmt_head_reg[1]` | `u_fabric_if/rin1_reported_reg/D` |
| 3 | +89.0 ps | `u_order/gen_stream[17].u_stream.cmt_head_reg[1]` | `u_wr_tracker/g_entry[112].u_entry.own_reg[1]/D` |
| 4 | +105.3 ps | `u_order/gen_stream[17].u_stream.cmt_head_reg[1]` | `u_wr_tracker/g_entry[123].u_entry.own_reg[1]/D` |
| 5 | +105.5 ps | `u_order/gen_stream[17].u_stream.cmt_head_reg[1]` | `u_wr_tracker/g_entry[62].u_entry.own_reg[1]/D` |
| 6 | +108.2 ps | `u_order/gen_stream[17].u_stream.cmt_head_reg[1]` | `u_wr_tracker/g_entry[95].u_entry.own_reg[1]/D` |
| 7 | +108.5 ps | `u_order/gen_stream[17].u_stream.cmt_head_reg[1]` | `u_wr_tracker/g_entry[23].u_entry.own_reg[1]/D` |
| 8 | +109.7 ps | `u_rd_return/op_valid_reg` | `u_rd_tracker/class_held_reg[14]/D` |
| 9 | +110.2 ps | `u_order/gen_stream[17].u_stream.cmt_head_reg[1]` | `u_fabric_if/u_rel.dat_free_reg[5]/D` |
| 10 | +110.3 ps | `u_order/gen_stream[17].u_stream.cmt_head_reg[1]` | `u_rd_tracker/g_entry[62].u_entry.own_reg[1]/D` |

The worst path is still the chain from a stream's commit head in the
ordering engine through the write tracker's atomic commit and execution
valid, the atomic unit's read request, the line buffer's release-read ready
and the fabric interface's release accept, now with 75.6 ps to spare. The
CSR block has 259.6 ps. At 32/32 the worst path (+278.0 ps) runs from a
stream's allocation in the ordering engine to the CSR block's error counter.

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
captured address. An access set up while `rst_n` is low now has a wait
state in the first cycle after reset instead of loading in its setup cycle.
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

The R return unit is 65,998 cells, of which the R order table is 61,172 in the
sub-module report, and 10,006 of the unit's cells are flops: the table's 128
entries (4,992 bits of kind, ID, predecessor, length, operand and first line
op), the youngest entry of each of the 256 AXI IDs (2,048), the tag of each
read tracker's first line op (896) and the three-beat R queue (1,569). The
logic is mostly the write decode of these fields from the AR and atomic AW
ports and the lookups by tag and by ID. The per-ID youngest entry could be
found from the IDs that the table's entries already hold, with a flag per
entry, which would remove the 2,048 flops and three 256-way lookups. It moves
the AR and atomic AW linking, whose path failed in an earlier run, so it was
not made in this round.

The ordering engine is 120,225 cells. The 64 stream blocks are 90,613 of them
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
`dv/tests/known_issues.txt` and reported by `make test` without failing it. It
lists three seeds of `reset_under_reads`, where an assertion of the line
buffer checker fails after a one-cycle reset taken with reads outstanding, and
three seeds of `qos_latency`, where a latency write commits 121 or 122 cycles
after its last W beat against the 120-cycle target. `make regress` found them.
It also lists `qos_latency_all_streams`, whose latency writes exceed the
120-cycle target with bulk writes on 60 other streams.

- `qos_latency_all_streams` loads each latency line from a CPU agent 120
  cycles after its last W beat. In 12 of 1,536 writes over 8 seeds no pin
  showed the commit by then: the Grant came at most 94 cycles after the last
  W beat, but the write-side CompAck, picked round robin among all owed
  CompAcks, left up to 167 cycles after it, and the home may not snoop the
  line before the CompAck. B and WriteBack (which follows the CompAck) were
  up to 153 cycles after the last W beat.
- An R order table entry is freed before the last R beat of its burst is
  taken at the port, so up to 128 reads and 130 reads and atomics were seen
  outstanding at once (`atomic_r_order_full`).
- `make synth` passes with +75.6 ps at 128/128 and +278.0 ps at 32/32 (runs
  of 2026-12-21, started at 02:03 and 02:22 UTC, 12 and 6 minutes). The
  128/128 margin is on the chain from the ordering engine through the write
  tracker, the atomic unit, the line buffer and the fabric interface. All
  figures are estimates before placement.
- `make synth` maps each unit in its own process, so a unit's outputs are
  sized for a fixed load (3.9 fF) whatever they drive in other units.
- The design is about 0.9 million cells at 128/128 trackers (905,447), against
  the plan's 250,000. The write tracker, the read tracker, the ordering engine
  and the conflict CAM are two thirds of it.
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
- The issue order and head bound proofs of the ordering engine are bounded (7
  and 16 cycles). The end-to-end write commit order and the freeing rule
  (DR-2) are proved for 9 cycles from reset only, because k-induction over
  their helper invariants did not return within 25 minutes. Nine cycles
  reach a freed tracker but not a younger write that acquires and commits
  after an older one, so commit order across the two units rests on
  simulation, where `tcb_wr_inv_chk` asserts it in every test.
- The snoop pipeline model has no atomics, so the merge of an atomic's result
  into snoop data in S6 is not model-checked.
- Verilator's line coverage counts blocks of statements, so logic written as
  plain `assign` equations is measured only where it uses `?:`. A unit
  testbench that stops on an assertion writes no coverage data, so
  `make coverage` also fails while any unit test fails.
- The write trackers end their combining windows while fewer than a quarter
  of them are free, so under load a line is written back without waiting out
  `WINDOW`.
- The acquire hold register has one mutant row, although its share by
  statement lines rounds to none. Two of the three R return mutants (M33,
  M34) are caught only by assertions of its bound checker, not by the
  testbench's comparison with its model.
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
  the half hour that CI aims at. That run predates the unbounded commit
  proof and the write tracker proof, and `make formal` alone now takes
  4 minutes on two jobs and 6 minutes on one.
