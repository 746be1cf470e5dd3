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
default build, from ``make synth`` on a copy of 704f4e0 with the
ddb_link_tx.sv of e80464a, whose RTL is that of this tree. It came to 67,883
cells against the flat run's 59,447. The two macros
are left out of both counts. The failover unit is below the size at which
the hierarchical run keeps a module, so its cells are counted in the top
level. Release 1.0 (cdae3f7) gave 65,934 cells in this run, with the fold
sequencer and adder at 5,804, the adder at 1,742 and the member state at
10,097.

.. list-table::
   :header-rows: 1
   :widths: 52 28 20

   * - Unit
     - Cells
     - Budget
   * - Child link 0
     - 5,500
     - 5,300
   * - Child link 1
     - 5,538
     - 5,300
   * - Child link 2
     - 5,538
     - 5,300
   * - Child link 3
     - 5,538
     - 5,300
   * - Parent and backup pair
     - 8,764
     - 8,500
   * - Arrival port with the member state and the table's arbitration
     - 13,726
     - 9,500
   * - The member state alone
     - 9,816
     - 5,500
   * - Fold sequencer with the adder
     - 6,406
     - 6,000
   * - The adder alone
     - 2,227
     - 2,300
   * - Engine with ALU, update and port map
     - 6,828
     - 7,000
   * - Event scheduler
     - 2,375
     - 3,000
   * - Configuration registers
     - 3,578
     - 3,800
   * - Release fan-out
     - 1,674
     - 1,700
   * - Timeout, failover and reconfiguration
     - 2,033
     - 2,100
   * - Top level
     - 385
     - 500
   * - Total
     - 67,883
     -

The timing of the synthesized netlist leaves out the paths from the reset
synchronizer, because that net is unbuffered until placement. The unit
layouts time the reset at each unit's input (Port constraints).

Narrow formats
--------------

The bfloat16 and binary16 operators (BADD, BMAX, HADD and HMAX) added about
540 cells to the flat run of the default build, most of them in the
adder's format logic (1,742 to 2,227 cells in the hierarchical run), the
ALU's two maxima and the two format bits of every link store entry. Three
changes to the member state pay for them, measured on the RTL before the
formats, where they took the flat run from 59,382 to 58,626 cells with the
ports and registers unchanged.

* The flags, outcome and episode gates of each member are opened during
  reset through the test enable of the gate cell, which ORs it into its
  enable latch, so no enable needs an OR term for reset.
* Every refusal code has bit 3 set and no release or abort code has, so
  bit 3 of the stored outcome is the refusal select itself and only the low
  three bits have a multiplexer in each member. Assertions check both code
  ranges.
* Every event that opens the flags gate except a release leaves the wake
  bit clear, and a decision finds it clear already, so the wake bit takes
  the release's waiting bit with no hold term.

With the formats and the cut, ``make synth`` gave 59,543 cells. A narrow
value then had its upper bits cleared at each of the fold's five inputs
(the operand and the four parked child partials). The adder ignores those
bits, so they are now cleared once, at the fold's output, and ``make synth``
gave 59,087 cells. Merged with the episode-start wait of release 1.0, the
RTL of c9bd6f6 gives 59,439 cells against the 59,500 within which the
formats were to land, with a worst path of 2,358.8 ps. The flat run maps the whole hub in
one pass, and one small change has moved its total by up to about 300 cells
in either direction, so part of that step is variation. In the hierarchical
run the fold sequencer with the adder is 6,406 cells against its budget of
6,000, the member state 9,816 against 5,500, and each child link 5,446 to
5,510 against 5,300. The refusal of a fifth quiesce and the replay timer
that also runs while the PHY holds a beat take the flat run to 59,447
cells, with a worst path of 2,380.7 ps into the replay counter of a child
link. Counting REG_LINK_REPLAYS one cycle late, from a registered copy of
the trigger, took that path to 2,358.1 ps but the flat run to 59,695 cells,
and to 59,760 with the retry count narrowed as well, so it was not kept.

The candidates that were measured and not taken, each added to the three
changes above on the RTL before the formats, are these.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Candidate
     - Flat cells
     - Worst path, ps
   * - Read select held as a one-hot register in the arrival port
     - 58,944
     - 2,358
   * - Park and release hits formed without the busy and write-ready
       reductions
     - 59,196
     - 2,459
   * - Counted bit with no hold term
     - 58,794
     - 2,412
   * - Outcome select taken from the decision hit
     - 58,762
     - 2,433
   * - Lowest free row taken as a one-hot mask
     - 58,658
     - 2,322
   * - Tenant removed from the member state (the status word would change)
     - 58,577
     - 2,408

Layout
======

``make pnr`` lays out the hub unit by unit at the pnr size (64 groups,
16 members, ``DDB_SIZE_PNR``). Every unit instantiated in ddb_hub goes
through the OpenROAD flow alone, from the same syn/config.mk and
syn/constraints.sdc, with DDB_TOP naming the unit as the top of the flow.
The hub at this size is 54,339 cells after flat synthesis, over the 40,000 above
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
present floorplan halves the densest pin spacing. With it alone the
densest spot of the core stayed above 90 % and detailed routing did not
complete, and with the clock tree built from smaller buffers as well the
layout passes (Layout runs).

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
Hold repair). Outputs are timed against the ideal clock. The constraint
file takes the hub's port list when the design is ddb_hub and the unit
list for every other design. At the end of each layout the flow's
check_setup lists the ports without an input or output delay in
6_port_delays.rpt, and a unit with any such port fails ``make pnr``.

The rst_ni input of a unit is the output of the reset synchronizer, a
synchronous signal, so it has the unit input delays like any other input.
Its release is checked for recovery and removal at every asynchronously
reset flop, and its paths as data (the readies of the configuration slave
and the test enables of the clock gates) are timed for setup and hold. Only
the rst_ni port of ddb_hub and of ddb_reset_sync, which carries the
asynchronous assertion into the synchronizer, is a false path.

The unit runs do not check the wires between units, the clock tree of the
whole hub, or the reset net from the synchronizer's last flop to the units
with its buffer tree. Each unit assumes that its reset arrives within the
600 ps input delay at both corners, and no run checks that every flop of the
hub leaves reset in the same cycle, because the whole hub is not laid out.

Layout runs
-----------

The first table gives the layout of every unit of this tree under the
constraints of Port constraints, one ``make pnr DDB_TOP=<unit>`` each on a
copy of the commit named in the table, up to seven units at a time on one or
two threads each, on a machine shared with simulation builds. The commits
differ only in files that the unit does not contain. ddb_link and
ddb_link_pair were laid out from e80464a, two at a time on three threads
each beside a ``.ci/run``. Cells are counted
after synthesis and after layout, where tap cells and repair buffers are
included and fill is not. Slack is the worst of each corner after detailed
routing, in ps, and hold buffers are those inserted after clock-tree
synthesis and in global routing. Time runs from synthesis to the final
report, and memory is the peak of the flow.

.. list-table::
   :header-rows: 1
   :widths: 16 9 12 8 14 14 8 7 12

   * - Unit
     - Commit
     - Cells
     - Utilization
     - WC setup / hold
     - BC setup / hold
     - Hold buffers
     - Router violations
     - Time, memory
   * - ddb_reset_sync
     - fb4a160
     - 5 / 84
     - 3.6 %
     - +2,217.5 / +74.1
     - +2,315.3 / +33.7
     - 0 + 0
     - 0
     - 3 min, 0.9 GB
   * - ddb_failover
     - fb4a160
     - 24 / 113
     - 6.7 %
     - +1,937.3 / +102.7
     - +2,007.6 / +54.3
     - 0 + 0
     - 0
     - 3 min, 0.9 GB
   * - ddb_timeout
     - fb4a160
     - 497 / 738
     - 53.0 %
     - +1,367.5 / +77.2
     - +1,416.8 / +35.0
     - 0 + 0
     - 0
     - 7 min, 0.9 GB
   * - ddb_reconfig
     - d377ae0
     - 1,278 / 2,347
     - 17.1 %
     - +980.7 / +53.6
     - +1,238.0 / +38.2
     - 0 + 0
     - 0
     - 14 min, 1.3 GB
   * - ddb_csr
     - d377ae0
     - 3,146 / 4,364
     - 53.3 %
     - +1,263.6 / +25.4
     - +1,353.5 / +36.0
     - 1 + 0
     - 0
     - 25 min, 1.6 GB
   * - ddb_result_table
     - fb4a160
     - 6,582 / 8,138
     - 22.8 %
     - +1,169.1 / +20.0
     - +1,344.9 / +53.2
     - 197 + 0
     - 0
     - 170 min, 4.2 GB
   * - ddb_release_fanout
     - fb4a160
     - 1,652 / 2,413
     - 22.2 %
     - +943.7 / +15.9
     - +1,202.4 / +44.7
     - 215 + 14
     - 0
     - 27 min, 1.3 GB
   * - ddb_event_sched
     - fb4a160
     - 1,872 / 3,561
     - 11.7 %
     - +459.3 / +23.9
     - +1,004.0 / +28.9
     - 0 + 0
     - 0
     - 31 min, 2.1 GB
   * - ddb_fold_seq
     - fb4a160
     - 5,037 / 6,057
     - 50.6 %
     - +65.5 / +15.4
     - +821.2 / +31.1
     - 215 + 18
     - 0
     - 77 min, 2.0 GB
   * - ddb_group_engine
     - fb4a160
     - 5,825 / 7,351
     - 47.0 %
     - +627.2 / +34.0
     - +1,081.5 / +16.2
     - 118 + 0
     - 0
     - 74 min, 2.7 GB
   * - ddb_link
     - e80464a
     - 5,270 / 6,657
     - 51.2 %
     - +834.3 / +19.4
     - +1,428.7 / +36.4
     - 263 + 0
     - 0
     - 53 min, 3.0 GB
   * - ddb_link_pair
     - e80464a
     - 8,351 / 10,256
     - 50.2 %
     - +709.1 / +29.6
     - +1,289.3 / +36.3
     - 294 + 0
     - 0
     - 63 min, 4.1 GB
   * - ddb_arrival_port
     - fb4a160
     - 5,039 / 7,156
     - 42.1 %
     - +593.5 / +19.3
     - +1,038.3 / +20.9
     - 659 + 35
     - 0
     - 110 min, 3.0 GB

Every unit passed at its first attempt, with every net routed, no router
violation, no negative setup or hold slack at either corner and a delay on
every port. With its internal ports timed, the arrival port's worst WC
setup slack is +593.5 ps, against +1,379.7 ps when they had no delays.
Under the same constraints, the transmitter of c922612 (the ddb_link_tx.sv
of dca66dd), whose replay timer also ran for flits that wait for credit,
gave ddb_link 5,191 / 6,629 cells, +839.2 / +19.5 ps at WC and +1,428.7 /
+35.8 ps at BC, and ddb_link_pair 8,450 / 10,466 cells, +811.5 / +18.5 ps
at WC and +1,300.2 / +35.8 ps at BC.

The second table gives the layouts of the tree before, under the earlier
constraints, which took the hub's port list for the arrival port, so that
its internal ports had no delays, and made rst_ni a false path in every
unit. They ran six units at a time on two threads each.

.. list-table::
   :header-rows: 1
   :widths: 16 9 12 8 14 14 8 7 12

   * - Unit
     - Commit
     - Cells
     - Utilization
     - WC setup / hold
     - BC setup / hold
     - Hold buffers
     - Router violations
     - Time, memory
   * - ddb_reset_sync
     - cdae3f7
     - 5 / 84
     - 3.6 %
     - +2,217.5 / +74.1
     - +2,315.3 / +33.7
     - 0 + 0
     - 0
     - 3 min, 0.9 GB
   * - ddb_failover
     - cdae3f7
     - 24 / 113
     - 6.7 %
     - +1,937.3 / +120.9
     - +2,007.6 / +54.3
     - 0 + 0
     - 0
     - 2 min, 0.9 GB
   * - ddb_timeout
     - cdae3f7
     - 497 / 739
     - 53.2 %
     - +1,367.2 / +77.0
     - +1,416.9 / +34.5
     - 0 + 0
     - 0
     - 5 min, 0.9 GB
   * - ddb_reconfig
     - cdae3f7
     - 1,237 / 2,323
     - 16.9 %
     - +853.5 / +67.3
     - +1,188.2 / +37.5
     - 0 + 0
     - 0
     - 8 min, 1.3 GB
   * - ddb_csr
     - 72f5e25
     - 3,132 / 4,308
     - 52.5 %
     - +1,374.2 / +17.9
     - +1,767.2 / +35.7
     - 1 + 0
     - 0
     - 35 min, 1.8 GB
   * - ddb_result_table
     - 72f5e25
     - 6,582 / 8,135
     - 22.8 %
     - +1,173.2 / +33.8
     - +1,344.9 / +53.2
     - 194 + 0
     - 0
     - 119 min, 4.4 GB
   * - ddb_release_fanout
     - 72f5e25
     - 1,652 / 2,411
     - 22.1 %
     - +943.3 / +16.0
     - +1,203.1 / +44.6
     - 214 + 13
     - 0
     - 18 min, 1.7 GB
   * - ddb_event_sched
     - 1916707
     - 1,872 / 3,560
     - 11.7 %
     - +526.0 / +34.5
     - +1,028.3 / +29.2
     - 0 + 0
     - 0
     - 33 min, 2.4 GB
   * - ddb_fold_seq
     - 1916707
     - 5,037 / 6,059
     - 50.6 %
     - +54.7 / +13.6
     - +812.9 / +31.1
     - 213 + 9
     - 0
     - 54 min, 2.2 GB
   * - ddb_group_engine
     - 1916707
     - 5,825 / 7,359
     - 47.0 %
     - +590.4 / +29.9
     - +1,062.5 / +20.2
     - 130 + 0
     - 0
     - 56 min, 3.3 GB
   * - ddb_link
     - 1916707
     - 5,255 / 6,631
     - 51.1 %
     - +784.4 / +18.0
     - +1,421.9 / +37.0
     - 263 + 1
     - 0
     - 67 min, 3.4 GB
   * - ddb_link_pair
     - 1916707
     - 8,196 / 10,173
     - 50.5 %
     - +710.5 / +22.1
     - +1,308.0 / +35.6
     - 352 + 0
     - 0
     - 77 min, 3.6 GB
   * - ddb_arrival_port
     - 1916707
     - 5,039 / 6,871
     - 41.3 %
     - +1,379.7 / +15.3
     - +1,598.2 / +21.6
     - 406 + 6
     - 0
     - 88 min, 2.9 GB

In those runs every unit passed, with every net routed, no router violation and no
negative setup or hold slack at either corner. In release 1.0 the reports
of ddb_group_engine, ddb_link_pair and ddb_result_table were read again
after their runs, because syn/pnr_report.py did not take a synthesis cell
count whose area is printed in exponent form. The reader was mended and
those layouts were not repeated. Several units had more than a thousand
router violations open after the first iteration of detailed routing
(ddb_result_table, ddb_link and ddb_link_pair in release 1.0, and
ddb_arrival_port with 1,600 in the later run), and later iterations
cleared them all. The arrival port's clock tree is built from BUFx4 to BUFx8
buffers (syn/config.mk), because with the full list the tree drove the
member clock gates from a cluster of BUFx16f and BUFx24 cells that brought
one 5 um square to 98 % density, and that floorplan had not finished
detailed routing in two earlier runs.

The six units that the narrow formats changed passed at their first attempt in the second table. Their layouts
of release 1.0 (72f5e25) are given below. The narrow formats added 157
cells to the fold sequencer after synthesis and took 0.5 ps from its slack
at WC. Its worst path at WC runs from a cancel input through the choice of
the next work item to the read request of the fold rows, a path inside the
unit whose ports are given a fifth of the cycle each.

.. list-table::
   :header-rows: 1
   :widths: 16 9 12 8 14 14 8 7 12

   * - Unit
     - Commit
     - Cells
     - Utilization
     - WC setup / hold
     - BC setup / hold
     - Hold buffers
     - Router violations
     - Time, memory
   * - ddb_event_sched
     - 72f5e25
     - 1,780 / 3,483
     - 11.4 %
     - +583.7 / +49.6
     - +1,062.4 / +30.9
     - 0 + 0
     - 0
     - 57 min, 2.5 GB
   * - ddb_fold_seq
     - 72f5e25
     - 4,880 / 5,757
     - 49.8 %
     - +55.2 / +14.7
     - +821.0 / +30.9
     - 237 + 43
     - 0
     - 94 min, 2.2 GB
   * - ddb_group_engine
     - 72f5e25
     - 5,531 / 7,079
     - 47.2 %
     - +729.0 / +31.2
     - +1,085.5 / +20.2
     - 129 + 0
     - 0
     - 94 min, 3.2 GB
   * - ddb_link
     - 72f5e25
     - 5,068 / 6,571
     - 51.9 %
     - +917.2 / +21.4
     - +1,428.7 / +36.4
     - 297 + 0
     - 0
     - 130 min, 3.5 GB
   * - ddb_link_pair
     - 72f5e25
     - 8,155 / 10,202
     - 50.9 %
     - +688.2 / +28.6
     - +1,294.6 / +35.6
     - 363 + 0
     - 0
     - 140 min, 3.7 GB
   * - ddb_arrival_port
     - 72f5e25
     - 5,273 / 7,208
     - 41.4 %
     - +1,346.3 / +26.1
     - +1,584.7 / +21.4
     - 424 + 0
     - 0
     - 172 min, 3.1 GB


The unit layouts leave out the hub's own logic, the wires between the units
and the hub's clock tree. The hub's own logic is 360 cells in the
hierarchical run of ``DDB_SIZE=pnr make synth`` on cdae3f7, whose flat run
gives 54,339 cells. The outputs of a unit are timed against the ideal
clock, so their hold is optimistic by up to the hub's sink skew, 60 ps at
BC and 112 ps at WC. The worst hold slack in the first table, +15.4 ps in
ddb_fold_seq at WC, is below that skew, so these runs do not show that every
output of a unit meets hold in the hub. Only a layout of the whole hub
checks it.

The last table gives the earlier layout runs, of the whole hub at the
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
(dv/gate/tb_gate.sv) drives the top ports only. It configures the eight root
groups of the table below over AXI4-Lite and runs their episodes one after
another, except the two integer episodes, whose arrivals are interleaved.
Every member arrives through the arrive-and-wait window. At each release the
testbench checks that exactly the wake lines of the group are set, reads the
result of every member and checks that the wake lines are clear again. In
every cycle after reset it checks that the wake lines, the interrupt, the AXI
valid and ready outputs and the PHY transmit valids are known. CI does not run
it.

.. list-table::
   :header-rows: 1
   :widths: 8 10 20 34 28

   * - Group
     - Operator
     - Member slots
     - Operands
     - Expected result
   * - 5
     - ADD
     - 0 to 2
     - Random
     - Sum computed by the testbench
   * - 40
     - MIN_S
     - 3 to 5
     - Random, one of them negative
     - Minimum computed by the testbench
   * - 12
     - FADD
     - 0, 1, 2, 3, 6, 9
     - Halves, then ties
     - 0x42D70000 (107.5), then 0x35000000
   * - 27
     - BADD
     - 1, 4, 5, 6, 7, 13
     - Halves, then ties
     - 0x424C (51), then 0x3D00
   * - 63
     - HADD
     - 3, 8, 9, 10, 11, 14
     - Halves, then ties
     - 0x5A4C (201.5), then 0x1C00
   * - 0
     - FMAX
     - 0, 5, 10, 15
     - -1.5, -0.5, -4, -0.75
     - 0xBF000000 (-0.5)
   * - 33
     - BMAX
     - 2, 7, 12, 14
     - -0, +0, -0, -3
     - 0x0000 (+0)
   * - 50
     - HMAX
     - 1, 6, 11, 13
     - 0.25, -100, 1000, 999.5
     - 0x63D0 (1000)

The floating-point operands are written in the testbench as real values and
encoded by its own function, which reports an error for a value that the
format does not hold exactly. The bits above the format are random in every
operand (bits [63:32] for FP32 and [63:16] for bfloat16 and binary16), and
every result must have them at 0. Members arrive from the highest slot down,
so the order of arrival is not the fold order.

Each sum group runs two episodes. In the first the operands are multiples of
1/2 whose magnitudes add up to less than 2\ :sup:`f`, where *f* is the
fraction width of the format, so every partial sum of the fold is exact and
the expected result is the encoded sum of the reals. Two of the BADD
operands cancel to +0 in a level 1 add. In the second episode the operands
are 1, *u*, 1 + 2\ *u*, *u*, 2\ *u* and -2, where *u* is half an ulp of 1,
placed so that both level 1 adds and the level 3 add are ties. Rounded to
nearest even at every add, the fold gives 8\ *u*. Truncation would give 0,
rounding ties away from zero 12\ *u*, and a single rounding of the exact
sum 6\ *u*. The testbench holds 8\ *u* of each format as a constant, which
agrees with the fold of dv/scripts/fp32_fold.py.

Each maximum group runs one episode, whose expected result the testbench
takes from the real values with +0 ordered above -0. The FMAX operands are
all negative, so an integer compare of the encodings would pick another
operand. The BMAX zeros arrive as -0, +0 and -0, so a compare that keeps
either operand of an equal pair returns -0.
