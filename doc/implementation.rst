==============================
Turnings-IOCB implementation
==============================

The bridge is implemented on ASAP7 with one clock of 2.22 ns. The whole
design is synthesized and timed before placement at the release size (128
write and 128 read trackers) and at the layout size (32 and 32). It is laid
out unit by unit at the layout size, because it is far past the 40,000 cells
that the stock OpenROAD flow takes in one piece. The netlists are then
simulated from unknown state in Icarus and under the top-level testbench.

Every target on this page needs the OpenROAD flow in ``$FLOW_HOME``, and the
gate-level targets also need Icarus Verilog. None of them runs in CI.


Synthesis
=========

``make synth`` maps the release build onto the ASAP7 slow-corner RVT cells with
Yosys and times the linked netlist with OpenSTA at 2.22 ns.
``make synth SYN_SIZE=layout`` does the same at the layout size, in
``syn/layout`` of the build folder instead of ``syn/release``. The design is
elaborated once, each unit that ``tcb_iocb`` instantiates is mapped in its own
Yosys process (``SYN_JOBS`` at a time, default 3), and the top is mapped with
the units as black boxes. Every port of the bridge gives 30% of the period to
its neighbour. The CSR block captures ``PADDR`` in the APB setup phase and
decodes the access from that register, so ``PADDR`` reaches no further than
it. The figures are estimates before placement, not sign-off.

The target fails when a Yosys process fails, leaves no netlist or runs past
``SYN_UNIT_TIMEOUT`` (40 minutes), when OpenSTA fails or runs past
``SYN_STA_TIMEOUT`` (20 minutes), when a section of the report is missing or a
unit has no slack, on negative setup slack, and on any combinational path from
an input port other than ``rst_n`` to an output port. The port-to-port search
runs in OpenSTA over the linked netlist, one input bus at a time, and names
each pair of input bus and output bit.

A tracker entry is synthesized once, and its copy is used by every entry of
the array. The array is flattened before technology mapping, so that ABC sees
the real fanout of the nets into the entries and buffers them. The ABC script
leaves out ``&fraig -x`` and ``scorr``, because ``&fraig -x`` had not finished
after 9.5 minutes on the write tracker's array logic (184,000 AIG nodes) and
``scorr`` does nothing on a combinational network. ``make synth`` and
``make budgets`` start ABC with ``TERM=xterm`` and ``TMPDIR=/tmp``, and the
layout flow with ``TMPDIR=/tmp``, because it can stop at start-up when
``TERM`` is unset or ``dumb`` and the temporary folder has a long path.

Synthesis results
-----------------

Both runs were made on 2026-12-24 on the RTL of commit 6e23206. The
128/128 run took 11 minutes from the start of mapping to the end of timing,
with ``SYN_JOBS=3`` on eight cores beside ``make budgets``. The 32/32 run
timed the netlists that ``make budgets`` had mapped with ``SYN_JOBS=4``.
Neither has a port-to-port path. Each unit's own Yosys time is printed by
``make synth``.

.. list-table:: Cells and worst setup slack per unit at 2.22 ns, slow corner
   :header-rows: 1
   :widths: 24 19 19 19 19

   * - Unit
     - Cells, 128/128
     - Slack, 128/128
     - Cells, 32/32
     - Slack, 32/32
   * - ``tcb_wr_tracker``
     - 218,324
     - +100.2 ps
     - 55,190
     - +506.2 ps
   * - ``tcb_rd_tracker``
     - 133,431
     - +132.9 ps
     - 27,053
     - +614.4 ps
   * - ``tcb_order``
     - 131,491
     - +415.3 ps
     - 96,455
     - +405.2 ps
   * - ``tcb_conflict_cam``
     - 112,937
     - +833.5 ps
     - 28,313
     - +1,165.4 ps
   * - ``tcb_ingress``
     - 94,812
     - +287.0 ps
     - 45,425
     - +580.0 ps
   * - ``tcb_rd_return``
     - 55,771
     - +307.9 ps
     - 18,802
     - +431.9 ps
   * - ``tcb_fabric_if``
     - 53,019 and 2 macros
     - +148.7 ps
     - 32,276
     - +636.7 ps
   * - ``tcb_qos_arb``
     - 50,124
     - +183.2 ps
     - 18,853
     - +509.4 ps
   * - ``tcb_line_buffer``
     - 32,857 and 16 macros
     - +138.9 ps
     - 32,618 and 16 macros
     - +793.4 ps
   * - ``tcb_atomic``
     - 19,799
     - +396.5 ps
     - 19,553
     - +426.3 ps
   * - ``tcb_csr``
     - 3,697
     - +537.1 ps
     - 3,695
     - +562.3 ps
   * - ``tcb_progress``
     - 13,255
     - +1,238.4 ps
     - 13,277
     - +1,220.2 ps
   * - ``tcb_snoop``
     - 726
     - +966.4 ps
     - 348
     - +1,113.9 ps
   * - Top-level glue
     - 25
     -
     - 25
     -
   * - Total
     - 920,268
     - +100.2 ps
     - 391,883
     - +405.2 ps

At 128/128 the ten worst paths run inside the write tracker, from its window
tick count (``tick_reg[1]``) to the ownership registers of ten entries
(+100.2 to +132.1 ps), through the copy offer, the line buffer's release-read
ready and the fabric interface's write release ready. At 32/32
the worst run between the ordering engine's stream contexts, from one
stream's issue or commit request register to another stream's fetch
register (+405.2 ps), and from the line buffer's write array read data to
the atomic unit's write data register (+426.3 ps).


Single units
------------

``make synth-units`` maps single units (``SYN_UNITS`` chooses them) with the
port budgets of `Port budgets`_, at the release size or, with
``SYN_SIZE=layout``, at the layout size. A unit that ``syn/syn.mk`` gives no
parameters (the read tracker, QoS arbiter, R return unit, atomic unit and
progress monitor) is mapped at its module defaults, which are the release
size. The budgets are taken from the layout size, so at the release size they
are an estimate only.

Port budgets
------------

A path between two units is timed whole only in the whole-design timing, so
each unit's own runs need a share of the period at every port, and the two
shares of a boundary must add up to one period. ``make budgets`` derives them
from the layout synthesis and writes them to ``syn/port_boundaries.tcl``, a
generated table that is committed with its generator ``syn/port_maxmin.py``.
Each entry gives a port (or a whole bus) of a unit and its boundary time, the
time after the clock at which the signal crosses the boundary. The driving
unit's output delay is the period less the boundary time, and the receiving
unit's input delay is the boundary time, so the two budgets of a boundary add
up to one period, less the delay of any top-level gate between them.
``syn/unit_ports.tcl`` applies the table in both unit SDCs and stops on an
entry that is not a time. Every port of a unit thus has a maximum delay, and
both unit SDCs give every port a minimum delay of 20 ps. A port that no timed
path of the bridge uses (an unused output, a constant output bit or a tied
input) gets half the period, and so does a port of a hardened block, which
has no entry.

The boundary times are set so that the smallest slack per unit port on any
path is as large as it can be. Each unit netlist is timed alone, with the
driving cell and load of the unit SDCs, for three kinds of segment: from each
input bit to the registers it reaches (``syn/unit_segments.tcl``), from the
registers to each output bit, and from each input bit to each output bit it
reaches without a register (``syn/unit_feeds.tcl``, 7,241 pairs, mostly in
the ordering engine, the atomic unit, the ingress and the line buffer). The
top-level links between unit ports, with the delays of the top-level gates,
come from the whole design (``syn/unit_links.tcl``). A segment that starts or
ends at a register needs the common slack once, and a segment through a unit
without a register needs it twice, because its input and its output are both
buffered after placement and the wire crosses the unit between them. Bridge
inputs arrive and bridge outputs are required at 30% of the period from the
outside (``syn/top_timing.sdc``). The generator finds the largest common
slack by bisection with a longest-path pass over these difference
constraints, raises the segments that are not on a binding path in turn, up
to 200 ps per port (``BUDGET_CAP``), and places every port in the middle of
its remaining window. The times are whole picoseconds, and the generator
checks every constraint on the rounded table.

The largest common slack for the RTL of commit 6e23206 is 106.5 ps per port.
It is set by one loop of the release path: the write tracker's copy offer
(``m_copy_valid``, 879.6 ps from its register) through the line buffer's
release-read ready and the fabric interface's write release ready back to the
write tracker's release state. The next paths to bind are the read-side twin
of that loop, which ends in the read tracker's release pick (115 ps per port),
and the progress monitor's ordered mode through the ordering engine's issue
vector and the write tracker's issue advance back to the engine (119 ps).

``make budgets`` then checks the table with ``syn/port_check.tcl``, which
reads the whole design again and fails when a unit port that connects to a
bridge port or lies on a timed path has no maximum delay, or when any entry
is not a time (``make budgets-check BUDGET_TABLE=<file>`` checks any table).
Last, it times every unit netlist alone with its budgets and fails on
negative slack. The committed table comes from the layout synthesis of the
RTL at commit 6e23206, in which the whole design has +405.2 ps, and the table
below from the same run. The columns split each unit's paths into those from
an input to an output without a register, from an input to a register, and
from a register to an output.

.. list-table:: Worst setup slack of each unit alone with its budgets, 32/32, before placement
   :header-rows: 1
   :widths: 25 15 20 20 20

   * - Unit
     - Worst
     - Input to output
     - Input to register
     - Register to output
   * - ``tcb_wr_tracker``
     - +106.2 ps
     - +238.2 ps
     - +106.2 ps
     - +107.4 ps
   * - ``tcb_rd_tracker``
     - +115.7 ps
     - +336.0 ps
     - +115.7 ps
     - +226.1 ps
   * - ``tcb_ingress``
     - +270.1 ps
     - +270.1 ps
     - +299.9 ps
     - +273.1 ps
   * - ``tcb_order``
     - +119.3 ps
     - +239.7 ps
     - +119.3 ps
     - +127.0 ps
   * - ``tcb_conflict_cam``
     - +241.4 ps
     - none
     - +530.1 ps
     - +241.4 ps
   * - ``tcb_qos_arb``
     - +160.4 ps
     - none
     - +160.4 ps
     - +161.0 ps
   * - ``tcb_rd_return``
     - +136.1 ps
     - none
     - +136.1 ps
     - +145.0 ps
   * - ``tcb_atomic``
     - +180.5 ps
     - +248.8 ps
     - +180.5 ps
     - +278.6 ps
   * - ``tcb_csr``
     - +133.0 ps
     - +400.0 ps
     - +133.0 ps
     - +133.4 ps
   * - ``tcb_fabric_if``
     - +159.9 ps
     - +212.4 ps
     - +267.9 ps
     - +159.9 ps
   * - ``tcb_line_buffer``
     - +124.1 ps
     - +213.1 ps
     - +128.5 ps
     - +124.1 ps
   * - ``tcb_progress``
     - +119.6 ps
     - none
     - +603.5 ps
     - +119.6 ps
   * - ``tcb_snoop``
     - +242.9 ps
     - +400.3 ps
     - +242.9 ps
     - +404.5 ps

Alone, each unit sees a driving cell at its inputs and a fixed load at its
outputs in place of its neighbours, which makes a path through a unit slower
than in the whole design.


Layout
======

``make pnr`` takes each unit that ``tcb_iocb`` instantiates through the stock
OpenROAD flow on ASAP7, one unit at a time, at the parameters of
``rtl/tcb_layout.f`` (32 write and 32 read trackers, 64 streams, 512 ring
entries). ``make pnr PNR_UNIT=<unit>`` runs one unit, and ``NUM_CORES``
(default 2) sets the threads of the flow. Every unit uses the configuration in
``syn/pnr/config.mk`` and the SDC in ``syn/pnr/constraint.sdc``. A hardened
block has its own configuration in ``syn/pnr/<block>/config.mk``, which
includes the unit's. Results are written under the build folder's ``pnr/``.

A unit without a hardened block starts from its netlist of the layout
synthesis, the one that ``make budgets`` times against the port budgets, with
its module renamed to the unit's, so ``make pnr`` runs that synthesis first
where it is missing. The flow's own synthesis maps the logic without the port
delays. Its CSR block netlist had the ring context read-back
(``ctx_rd_base`` to the ``s_apb_prdata`` register) seven cells deep, mostly
x1 cells, 258 ps before placement against 96 ps in the layout synthesis. It
had +3.9 ps against the budgets of commit b358b5d, where the layout synthesis
netlist had +139.7 ps. The ordering engine keeps the flow's synthesis, because its parent
netlist is synthesized against the ports of its hardened stream context.

The clock is 2.22 ns at the slow (WC) and fast (BC) corners. Every port has
its budget from `Port budgets`_ as its maximum delay and 20 ps as its minimum,
measured from the clock at one of the unit's own registers, so a neighbouring
unit is modelled on a balanced clock tree. Reset comes from the bridge's own
port and has 30% of the period. It is untimed until placement has buffered it,
and is timed from clock tree synthesis on. No wire between units is modelled
in either budget.

After the flow, a check reads the routed database, its extracted parasitics
and the router's report. It fails on an unrouted net, a router DRC violation,
negative setup or hold slack at either corner, or a missing result. The routed
netlist is then simulated in Icarus from unknown state, by the unit's own
netlist testbench where it has one (``tcb_snoop`` and ``tcb_progress``) and by
the shared gate-level testbench (see `Gate-level checks`_).

Settings by unit
----------------

One setting differs between the flat units. The line buffer is laid out at
30% core utilization, and every other unit at 40%. The line buffer has about
3,600 port bits (1,926 in and 1,641 out), and at 40% detailed placement could
not place two of its port buffers beside their pins. ``syn/pnr/config.mk``
sets the utilization by unit name.

The ordering engine is laid out hierarchically. Its stream context
(``tcb_order_stream``) is hardened once by its own run of the flow, and the
unit's run places it as a macro at each of the 64 stream instances through the
flow's ``BLOCKS`` setting. The block is built with the unit SDC and with the
parameters that ``tcb_order`` gives every stream at the layout size (32
trackers, 512 ring entries, a reset ring of 8 entries). The stream's reset
ring base is an input (``reset_base``) that ``tcb_order`` ties to a constant
of each stream, so one block serves all 64 streams. ``PNR_BLOCK`` chooses the block of
``PNR_UNIT``. ``PNR_BLOCK=tcb_wr_entry`` lays out the write tracker the same
way, which is meant for the case where its flat run runs out of memory, and
an empty ``PNR_BLOCK`` lays the ordering engine out flat.

``make pnr PNR_UNIT=order`` takes these steps before the unit's own run:

#. It elaborates the unit with the block as a black box and requires every
   instance to have the same parameters, and the block's parameters where the
   block's configuration sets them.
#. It lays out the block and runs the layout check on it.
#. It writes the block's abstract (a LEF and a Liberty model per corner) and
   a declaration of the block's ports, read from its routed netlist.

The unit's check then prints the macros with the cells of the block's routed
netlist, and the unit's cells with every macro filled in. The X check compiles
the block's routed netlist with the unit's. The flow's ``BLOCKS`` setting
finds these files only after ``make pnr`` has written them, so start the
unit's run with ``make pnr`` and not from the flow's own makefile.

These settings differ from the flat units:

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Setting
     - Run
     - Value and reason
   * - ``PDN_TCL``
     - Block
     - The platform's ``BLOCK_grid_strategy.tcl``, whose ring and straps end
       on M5, so that the parent's M6 straps connect to each macro.
   * - ``MAX_ROUTING_LAYER``
     - Block
     - M5. The abstract blocks every layer the block uses, so the parent
       routes over the macros on M6 and M7.
   * - ``VERILOG_FILES``
     - Parent
     - The block's port declaration in place of its RTL, and
       ``SYNTH_SLANG_ARGS`` lets the instances' parameters go unmatched.
       Synthesis stops on an instance that sets parameters its module lacks,
       and the block's Liberty cell has none. The first step above checks
       those parameters instead.
   * - ``PDN_TCL``
     - Parent
     - The platform's ``BLOCKS_grid_strategy.tcl``, its default when
       ``BLOCKS`` is set, which adds a core ring and a grid over the macros.
   * - ``CORE_MARGIN``
     - Parent
     - 2 um instead of 1 um, to leave room for that core ring.
   * - ``PRE_CTS_TCL``
     - Parent
     - ``syn/pnr/cts_blocks.tcl``, which runs the reset timing step of every
       unit and lets the legalizer search 100 um for a cell's site. A leaf
       clock buffer of a group of block clock pins can be put over the macro
       array, farther from a free row than the default search of 500 sites by
       100 rows.
   * - ``WC_LIB_FILES``, ``BC_LIB_FILES``
     - Parent
     - The block's own model of each corner. The block's run with two corners
       writes ``<block>_WC.lib`` and ``<block>_BC.lib``, while ``BLOCKS``
       reads ``<block>_typ.lib``, so ``make pnr`` copies the WC model to that
       name for the parent's synthesis.

The parent keeps flat synthesis, because the block is already a Liberty cell
there and the remaining logic is small. Macro placement is left to the flow's
automatic macro placer with the 2 um halo of every unit.

The block's ports have no entries in the budget table, so each has half the
period. A path that leaves one stream, passes through the engine's
arbiters and ring and enters another stream is timed end to end only in the
parent's run, against the block's model.

In the flow's synthesis the block has 1,214 cells (151.8 um², 106 flops and
185 port bits), so the 64 streams hold about 77,700 cells. The write tracker
entry has 1,055 cells (150.5 um²). These figures come from the
synthesis step of each block alone, which took about a minute.

The routed stream context has 1,329 cells (160.1 um²), setup slack of
+747.8 / +824.0 ps and hold slack of +48.8 / +33.8 ps at WC / BC, and no
router DRC violation. The ordering engine itself has not passed. Its first
run stopped in clock tree synthesis, because the legalizer found no site for
one leaf clock buffer within its default search (DPL-0036), which led to the
``PRE_CTS_TCL`` setting above. In the second run every clock buffer was
placed (the farthest 78.8 um from where clock tree synthesis put it), but the
worst setup slack at WC after clock tree synthesis was -184.3 ps (total
-6,490.9 ps). The clock skew report gives a latency of 660.5 ps at a register
of the issue arbiter and -336.3 ps at a block clock pin, a setup skew of
319.7 ps, so the skew between the parent's registers and the blocks sets the
worst paths. Global routing still had overflow in 451 grid cells after 15 of
its 30 extra iterations (2,046 after 5), and the run was stopped 35 minutes
into global routing.

Layout results
--------------

No unit has been laid out with the committed budgets. The units below were
laid out on 2026-12-24 from the layout synthesis of the RTL of commit
5b2b49c, with the port budgets of commit b358b5d (the table that the same
synthesis gave), one at a time with ``NUM_CORES=8`` on an 8-core machine,
beside testbench builds at two jobs. Each routed netlist passed the X check
of ``make pnr``, run with ``make pnr-sim-<unit>`` where the layout check
failed. The RTL has since moved the read fence into the write tracker and the
stream map into the ingress, which removed the crossings of the ordering
engine and the CSR block from the read tracker's and the CSR block's worst
paths below, and the budgets were made again.

.. list-table:: Layout at 32/32 trackers, 2.22 ns, from the layout synthesis netlists
   :header-rows: 1
   :widths: 16 10 11 14 13 7 8 8 9

   * - Unit
     - Cells
     - Area
     - Setup WC / BC
     - Hold WC / BC
     - Router DRC
     - Flow time
     - Peak memory
     - Netlist from X
   * - ``tcb_snoop``
     - 566
     - 90.1 um²
     - +232.9 / +278.4 ps
     - +10.2 / +17.3 ps
     - 0
     - 4 min
     - 1.6 GB
     - passes
   * - ``tcb_csr``
     - 14,731
     - 2,142.5 um²
     - +2.1 / +151.7 ps
     - +35.9 / +25.6 ps
     - 0
     - 20 min
     - 7.5 GB
     - passes
   * - ``tcb_rd_tracker``
     - 26,035
     - 3,563.0 um²
     - -68.5 / +242.1 ps
     - +28.4 / +19.4 ps
     - 0
     - 21 min
     - 10.7 GB
     - passes
   * - ``tcb_wr_tracker``
     - 52,036
     - 7,129.8 um²
     - -23.1 / +197.3 ps
     - +40.4 / +27.8 ps
     - 0
     - 55 min
     - 19.5 GB
     - passes

The read tracker misses on the fence vector from the ordering engine to its
replay register (``fence_vec[16]`` to ``replay_reg``, -68.5 ps). Its budget
left +109.5 ps on that path before placement, and placement added an input buffer and two
buffers of the fence bit's fanout (150 ps) in front of twelve gate levels.
Timing repair after clock tree synthesis took the path from -114.8 to
-63.8 ps and stopped there. The write tracker misses on a path through it
without a register (``m_copy_slot_free`` to ``m_aexe_valid``, -23.1 ps, from
+244.9 ps before placement), on
its copy offer (``tick_reg`` to ``m_copy_valid``, -1.7 ps) and on the
release ready into the entries' ownership (``m_rel_ready`` to ``own_reg``,
-0.4 ps). The last two are the ends of the release loop that sets the common
slack of the budgets. After global routing its timing repair had reached
+2.2 ps, and detailed routing lost the rest. The CSR block passes with
+2.1 ps on its write stream map lookup (``wmap_id`` to ``wmap_stream``),
which had +191.6 ps before placement. A path thus loses 80 to 270 ps of its
slack before placement, most of it in the buffers of wide fanouts and
in x1 cells that the layout synthesis sized for a full period.

The ingress, QoS arbiter, progress monitor, atomic unit, R return unit,
conflict CAM, line buffer and fabric interface have not been laid out from
the layout synthesis. A run of the CSR block with ``SETUP_SLACK_MARGIN=40``
(timing repair aiming 40 ps above zero) ended at -10.2 ps on reset to
``s_apb_pready``, worse than the run without it, so the setting is not used. The ordering engine has not
passed ``make pnr``. Its last run (2026-12-22, with 30% of the period on
every port and the flow's own synthesis) reached global routing with
-184.3 ps of WC setup slack after clock tree synthesis and routing overflow,
and was stopped (see `Settings by unit`_). Earlier layouts used the flow's
own synthesis and earlier budget tables, and do not hold for this RTL. Their
results are kept in the history of this document.

The ingress and the R return unit size their burst table and R order table
by the tracker counts, so both are under 40,000 cells at 32/32 and can be laid
out flat. The write tracker and the ordering engine are over 40,000 cells at
32/32 (see `Synthesis results`_). The ordering engine is therefore laid out
with a hardened stream context. The write tracker is laid out flat, which
peaked at 19.5 GB of the machine's 24 GB, and can be laid out with a hardened
entry where that does not fit (see `Settings by unit`_).


Gate-level checks
=================

The shared gate-level testbench is generated from the module header of any
unit netlist by ``dv/gate/gate_tb.py``. It starts every register at X in
Icarus with the platform's RVT cell models and the register file macro model,
holds ``rst_n`` low with random known values on every input, and requires
every output to be known at the end of reset. It then releases reset, drives
random known inputs for 200 cycles and requires every output to stay known.
Reset is held for the specification's minimum of one rising edge.

The rules in ``dv/gate/gate_rules.tsv`` give each exception with its reason:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Rule
     - Effect
   * - ``exclude``
     - An output need not be known while a condition on the ports holds. A
       payload output is excluded only while its valid is low (for example
       ``m_acq_addr`` while ``!m_acq_valid``). A lookup output is excluded
       while its lookup is unused (``ret_beats`` while
       ``!ret_ready_vec[ret_idx]``). Control outputs are never excluded.
   * - ``qualify``
     - Only the fields whose bit is set in a valid vector must be known
       (``acq_stream_bus`` of the trackers by ``acq_req_vec``).
   * - ``drive``
     - An input is recomputed after each random draw, to keep the random
       stretch within an interface rule of the unit.
   * - ``track``
     - A testbench register, updated once a cycle from the ports, which drive
       and exclude conditions can read (for example the transactions that have
       sent an acquire).

Random inputs alone are not legal traffic, and in six units they broke an
interface rule and made outputs unknown. These drive rules keep the random
stretch legal:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Unit
     - Interface rule kept
     - Unknown outputs without it
   * - ``tcb_conflict_cam``
     - Only the head of a line chain leaves.
     - ``head_w``, ``head_r``, because a leave of another entry reads an
       unwritten successor link
   * - ``tcb_ingress``
     - A stream is busy only after a write was allocated on it.
     - ``m_ralloc_fence_valid`` with ``m_ralloc_valid`` high, because an AR's
       fence is read from an unwritten last-write entry
   * - ``tcb_fabric_if``
     - The home answers and sends data only for a transaction whose acquire it
       has received.
     - Valids, readies, credits and ``ev_timeout``, because a Retry resends an
       unwritten request and data reads an unwritten coherent bit, which then
       sets a CompAck owed bit to X
   * - ``tcb_rd_return``
     - The first line op of a burst names a return table entry that an AR or
       atomic has written.
     - ``s_axi_rid`` with ``s_axi_rvalid`` high
   * - ``tcb_atomic``
     - An execution names an operand entry that was allocated and written.
     - ``m_awr_data``, ``m_awr_mask`` and ``aret_data`` with their valids high
   * - ``tcb_wr_tracker``
     - The W beats of a tracker are reported once, after its allocation.
     - ``fill_mask``, because a report for a tracker that is not allocated
       writes no byte mask

The line buffer's R beat data (``m_rbeat_data``) is checked whenever its valid
is high and the read found a read-side slot that a fill had written after
reset. Three tracked values follow the written slots and the read of the
previous cycle. The write array's outputs (``m_ard_data``, ``m_rdat_data``)
are excluded in every cycle, because random reads reach words that were never
written, and telling a known word from an unknown one would need a byte-level
model of an array that W beats, fills, atomics and copies write under byte
masks. The line buffer's ``fill_mask_idx`` is excluded while the fill buffer
is empty, and the rule counts a fill pushed in the current cycle only while
``rst_n`` is high, because a fill offered in a reset cycle is not taken.

Unit netlists from X
--------------------

``make gate-x`` runs the shared testbench on every unit netlist of the layout
synthesis (``make synth SYN_SIZE=layout``, in the build folder's ``gate/``),
and ``GATE_SEED`` sets the seed. ``make gate-x-netlist U=<unit>`` runs it on
one netlist, and ``make pnr`` on each routed netlist.
``make gate-x-rtl-<unit>`` runs the same check on the unit's RTL in Icarus at
the layout size, with the rules of the netlist.

``make gate-x`` at seed 1 passed for all 13 unit netlists of the layout
synthesis of commit 6e23206 on 2026-12-24, on the netlists of the ``make
budgets`` run of that commit, which the same synthesis wrote and which were
copied into the gate build folder. The routed netlist of each unit laid out
on 2026-12-24 passes (see `Layout results`_). Seeds 2 and 3 were not run on
the netlists. ``make gate-x-rtl-<unit>`` passed at seeds 1 to 3 for the
ingress and the read tracker on the RTL of 2026-12-23, and was not run for
the other units or on the current RTL.

.. list-table:: Rules per unit
   :header-rows: 1
   :widths: 40 60

   * - Unit
     - Exclusions, qualified vectors and drives
   * - ``tcb_csr``, ``tcb_order``, ``tcb_progress``
     - none
   * - ``tcb_snoop``
     - 5 exclusions
   * - ``tcb_qos_arb``
     - 2 exclusions
   * - ``tcb_atomic``
     - 5 exclusions, 1 drive
   * - ``tcb_conflict_cam``
     - 6 exclusions, 2 drives
   * - ``tcb_fabric_if``
     - 16 exclusions, 3 drives
   * - ``tcb_ingress``
     - 36 exclusions, 1 drive
   * - ``tcb_line_buffer``
     - 6 exclusions (and the tracked values above)
   * - ``tcb_rd_return``
     - 10 exclusions, 1 drive
   * - ``tcb_rd_tracker``
     - 16 exclusions, 2 qualified vectors
   * - ``tcb_wr_tracker``
     - 25 exclusions, 2 qualified vectors, 1 drive

Unit testbenches on netlists
----------------------------

``make gate-unit-tb U=<unit>`` runs a unit testbench on a netlist at the layout
size, without the unit's RTL and its bound checker. It takes the routed
netlist by default, and ``GATE_NETLIST`` and ``GATE_MODULE`` select another
(for example ``GATE_NETLIST=build/syn/layout/u_<unit>.v`` and
``GATE_MODULE='tcb_<unit>$$tcb_iocb.u_<unit>'`` for a netlist of the layout
synthesis). The runs below were made at seed 1 on the netlists of the layout
synthesis of the RTL before review cases RV-1 to RV-6, the table depths that
follow the tracker counts and the shared CAM insert flag, and were not run
again on the release RTL. The line buffer, whose RTL has not changed since,
also passes on its routed netlist (see
`Layout results`_). The last column gives the time of the whole target
and the peak memory of its largest process.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Unit
     - Result
     - Flatten, build and run
   * - ``tcb_snoop``
     - 499,938 checks passed, 0 failed in 100,000 cycles
     - 16 s, 0.3 GB
   * - ``tcb_atomic``
     - 498,261 passed, 0 failed
     - 82 s, 0.9 GB
   * - ``tcb_fabric_if``
     - 3,645,209 passed, 0 failed
     - 117 s, 0.8 GB
   * - ``tcb_line_buffer``
     - 521,325 passed, 0 failed, with 16 macros
     - 87 s, 0.4 GB

Top-level tests on the netlist
------------------------------

``make gate-test`` runs top-level tests under the C++ harness, built for 32
write and 32 read trackers, with each unit's netlist of the layout synthesis
in place of its RTL. The tests are ``random_writes``, ``random_reads``,
``atomic_ops``, ``snoop_bound``, ``reset_all_busy`` and ``error_mid_stream``
(``GATE_TESTS``), each with the plusargs of its list line, the pass criteria
of the RTL runs and a random register start (``--x-initial unique`` with a
random reset seed, which the summary prints). The top's own logic (the gating
of outputs with ``rst_n``) stays in RTL, and the bound checkers are left out
because they cannot bind into a netlist. ``GATE_RTL_UNITS`` keeps the named
units in RTL.

On 2026-12-24, on the RTL of commit 6e23206 with all 13 units as netlists of
the layout synthesis (the netlists of ``make gate-x`` above), ``make
gate-test`` took 19 minutes from flattening to the last test, beside a CI
run, and every test passed:

.. list-table::
   :header-rows: 1
   :widths: 30 20 30 20

   * - Test
     - Result
     - Reset seed
     - Run time
   * - ``random_writes``
     - pass
     - 1304072802
     - 9 s
   * - ``random_reads``
     - pass
     - 1089563635
     - 21 s
   * - ``atomic_ops``
     - pass
     - 484067239
     - 1 s
   * - ``snoop_bound``
     - pass
     - 1862573781
     - 1 s
   * - ``reset_all_busy``
     - pass
     - 1345617041
     - 2 s
   * - ``error_mid_stream``
     - pass
     - 1128627244
     - 1 s
