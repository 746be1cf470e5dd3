==============================================
Downdraft-BRN synthesis, layout and gate level
==============================================

The hub is implemented with the OpenROAD flow for ASAP7 from one
configuration (syn/config.mk) and one constraint file (syn/constraints.sdc).
Every setting that differs from the platform's default is given with its
reason in the configuration, and every port delay with its reason in the
constraints.

Synthesis
=========

``make synth`` synthesizes the default build twice, with only the hierarchy
setting changed. The flat run (SYNTH_HIERARCHICAL = 0, the flow's default) is
the one checked, because its netlist is the one that placement starts from.
The target prints the worst slow-corner path of the flat netlist and its
standard-cell total, and names the two macros left out of the count
(fakeram7_256x256 for the group table and fakeregfile_128x64 for the result
and fold table). It fails when the total is over 60,000 cells, when the
worst path with its setup time takes more than 2,550 ps of the 3,000 ps
clock, or when a report, a section or one of the two macros is missing. The
450 ps kept back are for wires and clock skew in layout.

The hierarchical run (SYNTH_HIERARCHICAL = 1) keeps every unit as its own
module and gives the cells of each unit against its budget
(microarchitecture, Area). It cannot optimize across unit boundaries and
keeps a buffer wherever a unit's output port also drives another port, so
its total is higher than the flat one. A unit over its budget is listed
without failing the target. With ``SYNTH_PATHS=450`` the flat run also lists
the worst path of each of the 40 worst endpoint groups and every path
between two top-level units with less than 450 ps of slack
(synth_paths.txt in the flat run's reports).

Cells per unit
--------------

The table gives the cells of each unit in the hierarchical run of the
default build, from ``make synth`` on this release, which came to 65,209
cells against the flat run's 59,232. The two macros are left out of both
counts. The failover unit is below the size at which the hierarchical run
keeps a module, so its cells are counted in the top level.

.. list-table::
   :header-rows: 1
   :widths: 52 28 20

   * - Unit
     - Cells
     - Budget
   * - Child link 0
     - 5,370
     - 5,300
   * - Child link 1
     - 5,315
     - 5,300
   * - Child link 2
     - 5,315
     - 5,300
   * - Child link 3
     - 5,315
     - 5,300
   * - Parent and backup pair
     - 8,509
     - 8,500
   * - Arrival port with the member state and the table's arbitration
     - 13,485
     - 9,500
   * - The member state alone
     - 9,575
     - 5,500
   * - Fold sequencer with the FP32 adder
     - 5,618
     - 6,000
   * - The FP32 adder alone
     - 1,742
     - 2,300
   * - Engine with ALU, update and port map
     - 6,431
     - 7,000
   * - Event scheduler
     - 2,323
     - 3,000
   * - Configuration registers
     - 3,571
     - 3,800
   * - Release fan-out
     - 1,674
     - 1,700
   * - Timeout, failover and reconfiguration
     - 1,906
     - 2,100
   * - Top level
     - 377
     - 500
   * - Total
     - 65,209
     -

The timing of the synthesized netlist leaves out the paths from the reset
synchronizer, because that net is unbuffered until placement.

Layout
======

``make pnr`` lays out the hub unit by unit at the pnr size (64 groups,
16 members, ``DDB_SIZE_PNR``). Every unit instantiated in ddb_hub goes
through the OpenROAD flow alone, from the same syn/config.mk and
syn/constraints.sdc, with DDB_TOP naming the unit as the top of the flow.
The hub at this size is 54,644 cells after synthesis, over the 40,000 above
which the requirements allow a block to be laid out unit by unit, and its
detailed routing needs more memory than the 24 GB machines of the project
have (15 to 17 GB at 30 to 60 % of the first iteration, see Layout runs).
The four child links are one module and are laid out once as ddb_link.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Instances in ddb_hub
   * - ddb_reset_sync
     - u_reset_sync
   * - ddb_csr
     - u_csr
   * - ddb_timeout
     - u_timeout
   * - ddb_failover
     - g_failover.u_failover
   * - ddb_result_table
     - u_result_table
   * - ddb_reconfig
     - u_reconfig
   * - ddb_arrival_port
     - u_arrival
   * - ddb_link_pair
     - g_parent_pair.u_links
   * - ddb_link
     - g_child_link[0..3].u_link
   * - ddb_event_sched
     - u_sched
   * - ddb_group_engine
     - u_engine
   * - ddb_fold_seq
     - g_fold.u_fold
   * - ddb_release_fanout
     - u_fanout

Each unit is built in its own folder (pnr-<unit>-pnr under BUILD) from
synthesis on, and is reported by syn/pnr_report.py. The report gives the
cells after synthesis and after layout, utilization, the hold buffers
inserted after clock-tree synthesis and in global routing, the worst setup
and hold slack at the slow (WC) and fast (BC) corners, unrouted nets and
router violations. A unit fails on negative slack, an unrouted net or a
router violation, and on any report or section that cannot be found or
read. ``make pnr`` ends with one line per unit (result, run time and peak
memory of the flow) and fails if any unit failed.

``DDB_TOP`` takes a list of units, for example
``make pnr DDB_TOP="ddb_link ddb_fold_seq"``, and ``DDB_TOP=ddb_hub`` lays
out the whole hub, which needs a machine with more memory. The group table
macro (fakeram7_64x256) of the hub and of the group engine is placed at the
lower left corner of the core inside a 2 um halo, with its pins facing the
core. The result and fold table of the pnr size is 32 rows and stays in
flops. ``PNR_STAGE=<stage>`` stops the flow early (for example ``cts``), in
which case the target fails, because its report needs the finished layout.
``NUM_CORES`` sets the flow's thread count.

Floorplan
---------

The core of a unit is sized for 45 % utilization, and that of the result
table for 20 %, because the register file of the full build is 33.6 um
tall. Some units have more ports than the edge of such a core can take, and
these get a square core instead, with a side that leaves their pins less
than half of the M4 and M5 slots at the pin placer's spacing of two
tracks. The release fan-out gets more than its pins need, because hold
repair after clock-tree synthesis reached its buffer limit on a 45 % core.
The group engine has 1,173 pins, but the group table macro makes its 45 %
core large enough for them.

The arrival port's core is sized for 35 %, and its pins are placed at least
four tracks apart. At 45 % and the default spacing, its detailed routing
ran 100 minutes without finishing, although global routing uses no layer
above a third of its tracks. In that floorplan the pin placer packs 115
pins at the minimum spacing into the first 12 um of one edge, and after
hold and repair buffering some 5 um squares of the core are above 90 %
cell density. Both leave the router little room in a few spots. The
present floorplan halves the densest pin spacing, but the densest spot of
the core stays above 90 %, and its detailed routing has not completed
(Layout runs).

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Unit
     - Pins
     - Core
   * - ddb_reset_sync, ddb_failover
     - 3, 25
     - 10 um square, for the power grid and hold buffers
   * - ddb_reconfig
     - 651
     - 36 um square
   * - ddb_release_fanout
     - 531
     - 36 um square
   * - ddb_event_sched
     - 1,084
     - 56 um square

Port constraints
----------------

The ports of a unit laid out alone are internal nets of the hub, which are
given a fifth of the cycle (600 ps) on each side, with a minimum input delay
of 40 ps and a hold time of 20 ps at the outputs. Inputs are timed from a
virtual clock (port_clk) whose source latency is 120 ps early and 340 ps
late, because the flops that drive them are on the hub's clock tree (see
Hold repair). Outputs are timed against the ideal clock. The wires between
units, and the clock tree of the whole hub, are not checked by the unit
runs.

Layout runs
-----------

The first table gives the runs of ``make pnr`` on this release, one
``make pnr DDB_TOP=<unit> NUM_CORES=2`` each, on a machine shared with other
builds and with a whole-hub layout. Cells are counted after synthesis and
after layout, where tap cells and repair buffers are included and fill is
not. Slack is the worst of each corner after detailed routing, in ps, and
hold buffers are those inserted after clock-tree synthesis and in global
routing. Time runs from synthesis to the final report, and memory is the
peak of the flow.

.. list-table::
   :header-rows: 1
   :widths: 18 13 9 15 15 9 8 13

   * - Unit
     - Cells
     - Utilization
     - WC setup / hold
     - BC setup / hold
     - Hold buffers
     - Router violations
     - Time, memory
   * - ddb_reset_sync
     - 5 / 84
     - 3.6 %
     - +2,217.5 / +74.1
     - +2,315.3 / +33.7
     - 0 + 0
     - 0
     - 20 min, 0.9 GB
   * - ddb_failover
     - 24 / 113
     - 6.7 %
     - +1,937.3 / +120.9
     - +2,007.6 / +54.3
     - 0 + 0
     - 0
     - 4 min, 0.9 GB
   * - ddb_timeout
     - 497 / 739
     - 53.2 %
     - +1,367.2 / +77.0
     - +1,416.9 / +34.5
     - 0 + 0
     - 0
     - 7 min, 1.1 GB
   * - ddb_reconfig
     - 1,211 / 2,300
     - 16.7 %
     - +848.6 / +71.8
     - +1,190.8 / +38.8
     - 0 + 0
     - 0
     - 13 min, 1.8 GB

Every unit in the table passed. ddb_reset_sync ran while every call of
the flow's make still took half a minute to read the configuration, which
accounts for most of its time.

ddb_link (5,068 cells after synthesis) was stopped in detailed routing to
free the machine, 60 % through the first iteration with 452 violations
open, 25 minutes after synthesis. Up to that point its core was 52 %
used after clock-tree synthesis, which inserted 297 hold buffers (global
routing none), and the worst slow-corner setup slack after global routing
was +884.7 ps with hold met at +12.1 ps. Global routing used 29.6 % of M2
and 25.7 % of M3.

ddb_arrival_port (5,273 cells) was first run to global routing with a
45 % core and the default pin spacing, to find why it routes slowly.
Clock-tree synthesis inserted 358 hold buffers and left a worst setup slack
of +1,359.6 ps, global routing used 32.2 % of M2 and 29.6 % of M3 with no
overflow, and pin access took 4 minutes. The pin and density figures of
Floorplan come from this run, where the densest 2 um of edge held 21 pins
and the densest 5 um square of the core was at 96 % cell density.

It was then run with its present floorplan (35 %, pins four tracks apart,
a 51.4 um die). Clock-tree synthesis inserted 377 hold buffers and left
+1,342.1 ps of setup slack at the slow corner, and global routing used
26.8 % of M2 and 22.1 % of M3, with +1,338.3 ps of setup and +11.7 ps of
hold slack and no further hold buffer. The densest 2 um of edge held 11
pins, but the densest 5 um square of the core was still at 98 % cell
density, so the lower utilization did not remove the local hot spot. That
square holds 26 BUFx16f and BUFx24 clock buffers beside six clock gates
and 32 flops. They are the first two levels of the trees behind the 16
member clock gates (entry_clk of u_members) and two leaf buffers of clk_i,
so the spot is where clock-tree synthesis drives the gated member state,
not logic. Smaller clock buffers (CTS_BUF_LIST) or clock gates spread
next to their members have not been tried.
Detailed routing was stopped when the machine ran short of memory (beside
a whole-hub layout), 80 % through its first iteration with 1,082
violations open, after 17 minutes of routing and 35 minutes after
synthesis, at 2.4 GB.

A second round laid out ddb_link, ddb_arrival_port and ddb_link_pair
from the merged RTL, three at a time on two threads each, and then
ddb_group_engine and ddb_fold_seq, two at a time. Each reached detailed
routing. ddb_link finished its first iteration with 1,180 violations,
ddb_link_pair reached 90 % of it with 1,162 and ddb_arrival_port 80 % with
1,082, and the group engine and the fold reached 40 and 50 % with 300 and
282, when the session ended. ddb_csr, ddb_result_table, ddb_event_sched and
ddb_release_fanout were not laid out. ``make pnr`` has therefore not passed
on this release.


The second table gives the earlier layout runs, of the whole hub at the
pnr size and of single units with the earlier constraints, which timed
every port against the ideal clock. The whole hub has not completed
detailed routing, and the full build has not been laid out.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Design
     - Cells after synthesis
     - Result
   * - Whole hub, pnr size, RTL of the previous release, earlier
       constraints
     - 54,373
     - Placement at 46 % utilization, 53 % after clock-tree synthesis, whose
       hold repair inserted 9,553 buffers for 5,781 endpoints. Worst setup
       slack +237.0 ps after clock-tree synthesis. Global routing with no
       overflow (M2 at 39.7 % and M3 at 34.4 %), 68,432 nets and +117.4 ps,
       in 47 minutes on six threads, 38 of them in pin access. Detailed
       routing with ``-no_pin_access`` on three threads reached 40 % of its
       first iteration after 40 minutes with 3,991 violations open at
       15.4 GB, and was stopped to free the machine for the unit layouts.
   * - Whole hub, pnr size, RTL of the previous release before its
       retry-limit fix (one comparison in ddb_link_tx)
     - 54,644
     - Placement at 46 % utilization, 53 % after clock-tree synthesis, whose
       hold repair inserted 9,465 buffers for 5,778 endpoints. Worst setup
       slack +282.4 ps after clock-tree synthesis. Global routing with no
       overflow (M2 at 39.5 % and M3 at 34.6 % of their tracks), 68,685
       nets, worst setup slack +201.2 ps and no hold violation, in 53
       minutes on six threads, nearly all of them in pin access. Nothing
       moved after pin access, so detailed routing was started with
       ``-no_pin_access`` instead of the flow's repeat of it, and began
       routing after 2 minutes. On three threads it reached 30 % of its first
       iteration after 19 minutes, with 3,823 violations open and 15.4 GB in
       use, and was stopped there to free the machine for the tests.
   * - Whole hub, pnr size, an earlier build of the previous release's RTL
     - 54,933
     - Placement at 46 % utilization. Clock-tree synthesis with a worst
       setup slack of +294.4 ps at the slow corner. Global routing with no
       overflow and no setup or hold violation after its repair (+178.1 ps),
       in 62 minutes, 53 of them in pin access, on four threads beside other
       builds. Detailed routing on three threads repeated the 53-minute pin
       access and reached 60 % of its first iteration after 63 minutes,
       with 8,360 violations open and 17.0 GB in use. The session ended
       before the route finished.
   * - Whole hub, pnr size, RTL of the release before the previous one
     - 56,685
     - Floorplan at 52 % utilization after global routing, placement, and
       clock-tree synthesis with a worst setup slack of +44.8 ps at the slow
       corner. Global routing completed in 56 minutes with no overflow, and
       repair during it ended with +2.1 ps. The worst paths at that point
       end in the parent pair's receive CRC registers. Detailed routing ran
       with three threads and was stopped 50 % into its first iteration,
       after 31 minutes, at 17.2 GB and with 4,181 violations open, to free
       the machine for other work. The run had taken 2 hours 32 minutes.
   * - Whole hub, pnr size, RTL before the third area pass
     - 65,031
     - Floorplan, placement and clock-tree synthesis completed, with a worst
       setup slack of +19.3 ps at the slow corner after clock-tree synthesis,
       and global routing completed. Detailed routing was stopped when the
       machine ran out of memory, 30 % into its first iteration at 17.8 GB,
       with 4,585 violations open. Eight threads, other builds running.
   * - ddb_csr alone
     - 4,786
     - Routed, no router violation. Slow corner +1,468.8 ps setup, +17.4 ps
       hold. Fast corner +1,965.3 ps, +31.2 ps. Earlier constraints.
   * - ddb_timeout alone
     - 663
     - Routed, no router violation. Slow corner +1,707.3 ps, +15.3 ps. Fast
       corner +1,756.9 ps, +33.5 ps. Earlier constraints.
   * - ddb_failover alone
     - 60
     - Routed, no router violation, no unrouted net. Slow corner +2,186.5 ps,
       +18.7 ps. Fast corner +2,303.6 ps, +26.9 ps. Earlier constraints.
   * - ddb_result_table alone, pnr and full size
     - 7,695 and 1,123
     - Clock-tree synthesis completed, every check passed.
   * - ddb_arrival_port alone
     - 6,528
     - Detailed routing stopped after 100 minutes with 193 violations left,
       when the machine ran out of memory.
   * - ddb_release_fanout alone
     -
     - Clock-tree synthesis stopped, because repair reached its buffer limit
       on the small die.
   * - ddb_reconfig alone
     -
     - Floorplan stopped, because 881 I/O pins do not fit the die at 45 %
       utilization.


Hold repair
-----------

The hold repair after clock-tree synthesis is the largest single addition
to the layout. In the run of this release it inserted 9,465 buffers, 17 %
of the cells, and took utilization from 46 % to 53 %. The clock reaches the
hub's flops 227 to 339 ps after clk_i at the slow corner and 123 to 183 ps
at the fast corner, and the flops behind the clock gates are among the
latest. The constraint file times every port against the ideal clock, so an
input's earliest arrival is 40 ps after the edge at clk_i and must be
delayed past the latest capturing flop. 4,406 of the buffers stand in
chains that start at 390 of the 441 inputs, and the rest repair paths
between flops across the skew of the gated branches.

The flops outside the hub that launch and capture its ports are on the
same chiplet clock tree, so their clock also arrives after clk_i, and
inside the hub every unit's ports are driven by flops of the hub's own
tree. The input delays are therefore taken from a virtual clock, port_clk,
with a source latency of 120 ps early and 340 ps late. The early value is
the hub's earliest sink at the fast corner and the late value its latest
sink at the slow corner, so one pair serves both corners. OpenSTA launches
an input's setup path on the late edge and its hold path on the early edge
at both corners. This was checked with ``report_checks`` on the routed
ddb_failover, where an input setup path starts at 340 ps plus the 600 ps
input delay and an input hold path at 120 ps plus 40 ps, at WC and at BC.
Input setup is thus more pessimistic than with the ideal clock, and input
hold is checked against a launch that no flop of the hub sees earlier.

Outputs stay on the ideal clock, whose capture edge is at clk_i at both
corners. A late capture edge would be checked against the launch of the
unit's own clock tree, which is far shorter alone than in the hub, so hold
repair would delay every output for a skew the hub does not have. Output
hold is therefore optimistic by up to the hub's sink skew (60 ps at BC and
112 ps at WC), and only a layout of the whole hub checks it.

Before the port clock, ddb_link laid out alone to clock-tree synthesis
needed 1,005 hold buffers, and 388 with a single 100 ps source latency. The
hold buffers of each unit with the port clock are given in Layout runs. The
whole hub has not been laid out with it. The clock tree's own skew between
gated and ungated branches was not changed: ``-balance_levels`` gave the
same 1,005 buffers on ddb_link.

Gate level
==========

``make gatesim`` simulates the flat netlist of the pnr build in Icarus Verilog
with the ASAP7 cell models and the macro models of dv/models, from X and
without initial values. The netlist is the synthesized one, not a routed one,
because no layout of the whole hub has completed. Its plain testbench
(dv/gate/tb_gate.sv) drives the top ports only. It configures two groups over
AXI4-Lite, arrives at both, checks the wake lines of each release and reads
every result against the sum and minimum it computes from the operands. In
every cycle after reset it checks that the wake lines, the interrupt, the AXI
valid and ready outputs and the PHY transmit valids are known. CI does not run
it.
