Butwal-GNN layout
=================

The block is far past the 40,000 cells up to which a block is laid out whole,
so it is laid out on ASAP7 one unit at a time. Each unit is synthesized alone, placed and routed by the router under the stock
OpenROAD flow scripts, timed at the slow (WC) and fast (BC) corners, and its
routed netlist is proved equal to its RTL by the equivalence checker. Its
synthesized netlist is also started from unknown values in the simulator to
check that reset leaves every control output known. The tools behind each step
are listed in ``tools/README.rst``.

Running the layout
------------------

You run every unit of ``PNR_UNITS`` with ``make pnr``, or one unit with, for
example, ``make pnr UNIT=bw_mpu``. ``FLOW_HOME`` must name the flow scripts.
The target runs outside CI. It prints one line per unit and fails unless
every unit passes the rules below. Each unit's synthesis, layout, figures and
proof are kept in ``build/pnr/UNIT``. With ``PNR_LAYOUT=0`` the target stops
each unit after synthesis and the reset check, and the unit then fails.

.. list-table::
   :header-rows: 1

   * - Rule
     - How it is read
   * - Every net routed
     - ``pnr/signoff.tcl`` counts the signal nets of ``6_final.odb`` with pins on two or more cells or ports and no wire, which must be none.
   * - No router DRC violation
     - Both the violations listed in ``5_route_drc.rpt`` and the flow's count after detailed routing must be 0.
   * - No negative setup or hold slack at WC and BC
     - The worst endpoint of each check at each corner, timed on the extracted parasitics of the final layout.
   * - Routed netlist equal to its RTL
     - The equivalence checker ends with exit status 0.
   * - Control outputs known after reset
     - ``dv/netlist/test_netlist_reset.py`` (below).

``pnr/check.py`` reads the reports and fails a unit on a missing report, a
line it cannot parse, a report without exactly one endpoint, or a proof that
did not run.

Unit sizes
----------

A unit whose synthesis stays below 40,000 cells is laid out whole, and a
larger unit is meant to be laid out at reduced sizes. The sizes that can shrink (lanes, rows, banks and
entries) are the macros of the size section of ``rtl/bw_defs.vh``. A build
that defines ``BW_SIZE_REDUCED`` takes every one of them from
``syn/bw_size_reduced.vh`` instead of the full values below it, so the full
size stays the default and no RTL body changes between the two. Both branches
must define the same macros. A size shared by two units has one value in the
reduced header, so the reduced units still join in a reduced ``bw_gnn``.

``syn/bw_gnn_reduced.f`` is the one file list of every reduced build. It sets
the define, adds ``syn`` to the include path and reads ``syn/bw_gnn_macros.f``,
so RAM arrays over 4,096 bits still map to the platform macros. ``make pnr``
synthesizes the units of ``PNR_REDUCED`` from that list and every other unit
from ``syn/bw_gnn_macros.f``. ``make lint`` lints the reduced build beside
the full ones, and ``top_reduced`` and ``top_smoke`` in ``make test`` run it
against the reference model.

The shared group of the reduced header sets 64 lanes (``BW_LANES``), 64-byte
feature chunks, a 128-byte memory beat, 16-element pipe granules, 32-value
output tiles, halves of 512 granules, 512 input-buffer slots and a work-unit
cap of 512 edges. Each engine unit adds sizes of its own.

.. list-table::
   :header-rows: 1

   * - Unit
     - Laid out at
   * - bw_mpu, bw_rob, bw_host, bw_marb
     - Full size
   * - bw_cmd
     - Full size, although past 40,000 cells (see below)
   * - bw_edge
     - Four slots, work units of at most 128 vertices, queue lanes of 256 rows
   * - bw_gather
     - 512 slots on 8 buffer banks, 4 tag banks, 64 fill entries and 64 read credits
   * - bw_agg
     - Four SIMD16 cores (64 lanes), 4 partial-row slots
   * - bw_pipe
     - Halves of 512 granules (32 KB) on 4 banks
   * - bw_comb
     - A 16 by 32 INT8 array (512 multipliers) and 8 by 16 BF16 clusters
   * - bw_post
     - 32 INT8 and 16 BF16 lanes, readout rows of 32 tiles of 32 values

Eight contexts set the size of bw_cmd (two descriptors, the planner state and
eight colptr beats per context), and the context count can not shrink,
because the context fields of the work-unit info and of every unit port have
fixed widths. A trial elaboration at four contexts failed its width checks in
nearly every unit. bw_cmd sizes its interval divider from the half size and
cuts work units at the vertex count of bw_edge, so it follows the reduced
engine without a size of its own.

Several reduced units stay far above 120,000 cells, because their logic
scales with the shared lane and tile sizes rather than with any depth of the
unit. In the synthesis of ``make pnr UNIT=name``, the reduced bw_comb holds 1,124,286 cells, of which the BF16
clusters, the INT8 modules and the two input stages hold most registers. The
reduced bw_agg keeps 350,809 cells in the fold registers of its 64 lanes, its
partial rows in flip-flops and its item queue. The reduced bw_post keeps
263,702 cells and 608 register files, 512 of them in the 64 byte banks of its
output buffer, which follow the 64-byte beat of a tile row.

Constraints and settings
------------------------

``pnr/unit.sdc`` is the one set of constraints for every unit top. It sets a
2,353 ps clock (425 MHz) and times each port against a register of a
neighbouring unit on the same clock tree. That register is clocked by the
virtual clock ``clk_far``, whose source latency of 155 ps stands for the
insertion delay of the tree. Until the tree is built, the core clock carries
the same latency as an ideal network latency, so synthesis and placement time
the ports as they will be after the tree. From the clock tree on, the core
clock is propagated and keeps its own latency, while the source latency of the
virtual clock stays. A virtual clock with a network latency alone would lose
it at that step.

The clock trees of the four whole units below have an insertion delay of 137
to 205 ps at WC and 76 to 119 ps at BC (``make pnr``). One set of constraints
serves both corners and can give the virtual clock one latency only, so
155 ps lies between the two, and the minimum delays below cover the
difference of up to 80 ps at either corner.

.. list-table::
   :header-rows: 1

   * - Port
     - Maximum delay
     - Minimum delay
     - Reason
   * - Input
     - 40% of the period (941 ps) after the ``clk_far`` edge
     - 5% (118 ps) after that edge
     - The far register and its logic take up to 40% of the period. Its
       output changes no earlier than its clock-to-output time and the wire
       to the port, budgeted at 5%.
   * - Output
     - 40% of the period before the next ``clk_far`` edge
     - 5%
     - The logic ahead of the far register takes up to 40%, and its wire and
       logic at least 5%.

Setup checks take 50 ps of uncertainty for jitter and for the skew before the
tree is built. Hold checks take 20 ps, because a hold check compares a clock
edge with itself, so it has no jitter, and the skew is timed once the tree is
built. Inputs are driven by ``BUFx2_ASAP7_75t_R`` and outputs are loaded with
2.0 fF. The reset is timed like any other input, because the flow builds its
buffer tree before the figures are taken.

The earlier constraints timed the ports against the ideal clock. Every input
bit that landed on a register then missed hold by the tree latency less the
5% minimum delay, and bw_rob took 5,671 hold buffers in the flow's repair and
10,458 more in a second repair. Against ``clk_far`` with 50 ps of uncertainty
on hold, bw_rob took 8,082, nearly all of them between registers of the
unit with no logic in between. With 20 ps on hold it takes 879, and bw_mpu,
bw_host and bw_marb take 5, 1 and 423.

Note that the two sides of a port do not add up for hold. A unit assumes that
its inputs change no earlier than 5% after the far clock edge, while its
neighbour may change its outputs 5% before that edge. A path from a register
of one unit straight to a register of the next is therefore held only by the
clock-to-output time of the first register, which the unit layouts do not
check.

``make synth`` synthesizes the full-size block with its RAMs on macros and
times it at the slow corner before layout. It works one unit at a time, so
that no step needs more than 16 GB and several units can run side by side.
Each unit is synthesized alone with the port budgets below, and the top level
is then synthesized around the units with bw_host inside it. Each unit's own
synthesis also times its paths between registers and macros, which no port
budget touches. The netlists are then joined, without a change to any cell,
and timed against ``syn/bw_gnn.sdc`` in two pieces, because the whole joined
netlist would need about 35 GB. The large units connect only in the chain
bw_edge, bw_gather, bw_agg, bw_pipe, bw_comb, bw_post (and from bw_post back
to bw_pipe), so one piece holds bw_edge, bw_gather, bw_agg and bw_pipe and the
other bw_pipe, bw_comb and bw_post. A large unit enters a piece as its
interface netlist, the cells between its ports and its first registers, and
the small units enter both pieces whole. Every path between two units is thus
timed on the cells that the unit steps built, and the slacks of the block are
those of the joined pieces and of the paths within each unit. The run prints the peak memory of every step and a
summary of cells, flip-flops, macros, area, worst slack and failing endpoints
per unit with the twenty worst paths, and fails on negative setup slack or a
missing report. Its steps, their scheduling by memory and the settings that
control them are described in ``tools/README.rst``.

``make synth UNIT=name`` runs the first step for one unit and times the unit
alone with ``syn/unit.sdc``. It prints the same summary for the unit and fails
on negative slack. These budgets follow the block rather than ``pnr/unit.sdc``.

.. list-table::
   :header-rows: 1

   * - Port
     - Budget
   * - Reaches a port of the block (``s_axil_*``, ``m_axi_*``, ``irq``)
     - 40% of the period outside the unit, as in ``syn/bw_gnn.sdc``
   * - Input driven straight from a flip-flop of another unit
     - Arrives at 15% of the period, so the unit gets the rest
   * - Input driven from logic in another unit, or in the top level
     - Arrives at 50% of the period
   * - Output to another unit
     - Must arrive by 50% of the period, which a registered output meets at once

The inputs driven from logic are listed per unit in ``syn/unit_inputs.sdc``,
which ``syn/port_drivers.py`` writes from an elaboration of the RTL by Yosys. An
input counts as registered only when every bit of it comes straight from a
flip-flop, so a valid gated with the reset or a field passed through another unit
counts as logic. Run ``python3 syn/port_drivers.py`` again when ports change
between units. The reset is untimed, as in the full-size constraints.

``pnr/config.mk`` is the one flow configuration for every unit. These settings
differ from the flow's defaults.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``CORE_UTILIZATION``
     - 35 (bw_mpu 25)
     - The units have up to 6,000 port bits, and the pins need the perimeter. bw_mpu takes 25%, see Results.
   * - ``PLACE_PINS_ARGS``
     - ``-min_distance 1 -min_distance_in_tracks``
     - At the default of every second track, bw_mpu's 5,952 pins did not fit.
   * - ``HOLD_SLACK_MARGIN``
     - 10 ps
     - Leaves room for the difference between the parasitics of global and detailed routing.
   * - ``MACRO_PLACE_HALO``
     - 8 um on each side
     - With 2 um, the 16 register files of bw_cmd were packed into one block, and the setup and hold repairs after global routing ran for 35 minutes against each other.
   * - ``POST_MACRO_PLACE_TCL``
     - ``pnr/macro_snap.tcl``
     - The register file pins are 24 nm wide on M4, 24 nm from the macro's own M4 supply straps. Where an M5 track crossed a pin column, detailed routing left 290 to 420 violations at that column. The hook moves each macro by less than one track so that the tracks pass 12 nm outside each edge of the pins, and blocks M5 over the two tracks inside the column, because vias dropped there put M4 against the straps. With the shift alone bw_cmd kept 9 violations, and with the tracks 22 nm outside the outer edge and 2 nm past the inner edge it kept 318, all on M4 inside three pin columns.

The config lists the four macros that the RAM wrappers map to
(``fakeram7_256x256``, ``fakeram7_2048x39``, ``fakeram7_256x32`` and
``fakeregfile_128x64``). Each has one Liberty file, which the flow reads at
both corners.

Netlist reset check
-------------------

``dv/netlist/test_netlist_reset.py`` runs on a unit's synthesized netlist with
the platform's cell models and their timing switched off, so every register
starts unknown. It drives every input but the clock low, holds reset for 16
cycles, releases it and checks every control output at the last reset cycle
and for 16 cycles after. Control outputs are those whose names end in
``valid``, ``ready``, ``idle`` or ``irq``, and the further outputs named for
each unit in ``dv/netlist/netlist.mk``, such as the ``last`` flags. The test
logs the data outputs that stay unknown, which is allowed. A ``last`` flag that
travels in the payload of an AXI channel is data, because AXI reads it only
with the channel's valid, so ``m_axi_wlast`` of bw_rob is not named. It is held
with the write data in a skid buffer without reset. You run one check
with ``make bench-netlist_bw_mpu`` after ``make pnr`` has synthesized that
unit.

Top-level netlist test
----------------------

``make netlist-top`` synthesizes the reduced ``bw_gnn`` from
``syn/bw_gnn_reduced.f`` with ``pnr/unit.sdc`` and runs the smoke test
described in ``dv/README.rst`` twice: on the reduced RTL (``top_smoke``) and
on the netlist (``netlist_top``), started from unknown values with the
platform's cell models and their timing switched off. It runs outside CI,
prints the cells and peak memory of each synthesis and the time of the
synthesis and of the netlist test, and fails unless both benches pass.

Each unit of the block is synthesized alone, and the top level is then
synthesized with those units as black boxes, so the synthesis needs the memory
of the largest unit rather than that of the whole block. bw_host is
synthesized with the top level, because it takes parameters from it. The
netlist test runs on the top-level netlist joined with the unit netlists.
At the reduced sizes, ``make netlist-top`` synthesized the block in 247 s at
three threads, with a peak of 3.8 GB in bw_comb (1,129,623 cells), and
2,384,222 cells in all, with the bw_host and top-level logic at 42,273 cells.
The smoke test passed on the reduced RTL (``top_smoke``, one test, the layer
done in 1,587 cycles). The netlist test did not run to its end. The simulator
was stopped by the host's out-of-memory killer at 13.6 GB while it built the
joined netlist, which holds 2,406,828 cells with the two bw_rob instances, so
you must give it well over 14 GB. The memory goes with the testbench's access
to the design rather than with the cells. The netlist of the reduced bw_comb
alone (1,129,623 cells) built in 1.4 GB without the cocotb interface, and
passed 7 GB within 26 s with it, where it was stopped by hand.

As a step toward it, ``make bench-netlist_top_UNIT`` runs the same test on the
reduced RTL with one unit of ``PNR_REDUCED`` replaced by the netlist that
``make pnr UNIT=UNIT`` synthesized, from unknown values and without cell
timing. It passes with the netlist of bw_edge (168 s) and with that of
bw_gather (134 s), each in the same 1,399 cycles as the RTL.

Results
-------

``make pnr`` gives these figures. Cells are counted after layout, without
fill and tap cells, and the area is the standard-cell area. Slacks are the
worst endpoint of each check in picoseconds.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Cells (synthesis)
     - Cells (layout)
     - Area (um2)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Equivalence
     - Reset check
     - Result
   * - bw_mpu
     - full
     - 18,799
     - 22,752
     - 3,053
     - 82.5
     - 52.8
     - 258.2
     - 12.7
     - passed
     - passed
     - passed
   * - bw_rob
     - full
     - 23,269
     - 27,830
     - 3,832
     - 294.7
     - 55.9
     - 358.5
     - 12.4
     - passed
     - passed
     - passed
   * - bw_host
     - full
     - 39,426
     - 45,672
     - 5,934
     - 253.1
     - 54.4
     - 341.4
     - 14.7
     - passed
     - passed
     - passed
   * - bw_marb
     - full
     - 34,740
     - 40,844
     - 5,252
     - 68.6
     - 56.0
     - 278.2
     - 14.4
     - passed
     - passed
     - passed
   * - bw_cmd
     - full
     - 117,412
     - 146,642
     - 20,166
     - 89.6
     - 43.0
     - 285.0
     - 8.4
     - inconclusive
     - passed
     - failed
   * - bw_edge
     - reduced
     - 162,765
     - 230,181
     - 29,188
     - 46.7
     - 39.6
     - 239.3
     - 2.8
     - inconclusive
     - passed
     - failed
   * - bw_gather
     - reduced
     - 168,153
     - 249,586
     - 30,975
     - 73.8
     - 28.9
     - 248.2
     - 12.1
     - out of memory
     - passed
     - failed
   * - bw_agg
     - reduced
     - 350,809
     - 445,117
     - 58,114
     - 74.1
     - 26.2
     - 255.6
     - 9.8
     - inconclusive
     - passed
     - failed
   * - bw_pipe
     - reduced
     - 82,989
     - 127,832
     - 15,432
     - 142.1
     - 46.1
     - 284.5
     - 12.1
     - passed
     - passed
     - passed
   * - bw_comb
     - reduced
     - 1,124,286
     - not laid out
     - 
     - 
     - 
     - 
     - 
     - not run
     - passed
     - failed
   * - bw_post
     - reduced
     - 263,702
     - not routed
     - 
     - -509.9 (global route)
     - 
     - 
     - 
     - not run
     - passed
     - failed

Every unit laid out to the end has every net routed, and bw_mpu, bw_rob,
bw_host, bw_marb and bw_pipe pass every rule. The rows of bw_mpu, bw_rob, bw_host and bw_marb were measured with ``make pnr UNIT="bw_mpu bw_rob bw_host bw_marb"`` on the RTL of commit 4256c41, which is the delivered RTL of these units, with the constraints above, at two cores, where each unit took a few minutes
from synthesis to the proof. bw_mpu is laid out on a core of 25% utilization (``pnr/config.mk``). At 35% its layout of this RTL, whose window offsets are four bits wider, left 88 cut spacing violations between the vias of neighbouring pins on one edge. The cell count grows in layout by the buffers of
the clock tree, the timing repair and the hold buffers (see Constraints and settings). bw_mpu, bw_host and bw_marb hold no
macro, so the macro halo and ``pnr/macro_snap.tcl`` do not change their
layouts. With the 8 um halo alone, bw_rob failed with 713 router violations,
all at the pin columns of its two register files.

bw_cmd is laid out whole. ``make pnr UNIT=bw_cmd`` routes every net with no
router violation and meets setup and hold at both corners, with 14,142 hold
buffers in the clock tree step and 1,819 after global routing, because its
tree is deeper than the others (214 to 423 ps at WC), so its registers are
clocked well after the 155 ps of the virtual clock and its inputs need hold
buffers. Synthesis, layout and figures took
6 minutes at three cores, with a peak of 2.4 GB. The unit still fails,
because the equivalence checker gave no verdict on its routed netlist within
the 1,200 s budget of ``make pnr`` (exit status 2, at a peak of 4.0 GB). It
reported that it found no relation between the registers of the two designs,
which hold 27,906 and 27,170 registers. A second proof of the same routed
netlist with both designs started from four cycles of reset and a 3,000 s
budget (``PNR_EQUIV_WALL=3000 PNR_EQUIV_RESET=4``, run by hand on the results
of ``make pnr UNIT=bw_cmd``) ended the same way after 2,660 s of search, at a
peak of 4.6 GB, and a third, which also let the registers that no reset sets
start in any state after the reset, after 2,072 s with 736 registers of the
reference left without a partner. A proof of its submodules one by one after hierarchical
synthesis has not been tried. The layout was made before the merge that sizes
the interval divider of bw_cmd from the half size and cuts work units at the
vertex count of bw_edge, which changes its RTL slightly at full size. The earlier layouts, with a 2 um halo
and no hook, with the 8 um halo alone, with the tracks 22 nm outside the pins,
with the tracks 12 nm outside each edge of the pins and with the tracks 22 nm
outside the outer edge, left 4,578, 1,787, 390, 9 and 318 router violations.

The rows of the reduced engine units come from ``make pnr UNIT=name`` with
the constraints and macro hook above, each run on the unit's reduced RTL just
before it was merged, and bw_comb from ``make pnr UNIT=bw_comb PNR_LAYOUT=0``,
which stops after synthesis and the reset check. Every reduced unit passes the
reset check.

* bw_pipe passes every rule.
* bw_gather routes every net with no router violation and meets timing at
  both corners, but the equivalence checker was stopped by the host's
  out-of-memory killer at 15.7 GB after 12 minutes (exit status 2). Its tree
  measured 383 to 632 ps at WC.
* bw_edge and bw_agg route every net with no router violation and meet
  timing at both corners, but the equivalence checker gave no verdict within
  1,200 s (exit status 2). On bw_edge it left 35,480 compare points undecided
  and 1,135 registers without a partner. The bw_edge tree measured 286 to
  563 ps at WC, and its layout took 24,415 hold buffers in the clock tree
  step and 5,137 after global routing. The bw_agg tree reaches its registers
  at 530 to 552 ps at WC.
* bw_post stopped in detailed routing with 20,764 violations and nets left
  unrouted, after -509.9 ps of setup slack at WC after global routing, so it
  has no routed netlist and no proof.
* bw_comb was not laid out. At 1,124,286 cells with 764 macros it is nearly
  ten times the 120,000 cells aimed at for a reduced unit.

The rows of bw_cmd and of the reduced engine units were not measured again on
the delivered RTL. bw_cmd was laid out on the RTL of commit daab034, and bw_edge,
bw_gather, bw_agg, bw_pipe, bw_comb and bw_post on the RTL of commit aeb20b9 or of
their branches just before they were merged into it. The RTL of every one of them
has changed since (bw_pipe by 22 added lines, the others by hundreds), so these
rows describe that older RTL only.

The engine units' clock trees are two to four times deeper than the 155 ps of
the virtual clock, so their inputs take tens of thousands of hold buffers, as
the ports did before on the small units. A latency for each unit, taken from
its own tree, would model the neighbouring unit better for these units.
