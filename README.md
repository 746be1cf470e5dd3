# Downdraft-BRN

Downdraft-BRN is a barrier and reduction network hub for a multi-chiplet accelerator package. One hub sits on each compute chiplet. Local cores arrive at barrier groups over an AXI4 slave, hubs on neighbouring chiplets exchange flits over die-to-die ports, and the hubs together form a radix-4 combining tree of up to 64 chiplets. Every barrier can carry a 64-bit integer, FP32, bfloat16 or binary16 reduction.

Release 1.0 is commit bf6af6d. Every feature of it is built and tested, every unit of the hub passes `make pnr` on its RTL, and the missed targets and weaknesses are in Known issues. The bfloat16 and binary16 reductions were added after it, and the layouts of the units they changed have not been repeated.

```
             AXI4 (arrive, wait, result)      AXI4-Lite (config)
                        |                            |
                 +--------------+            +---------------+
   wake[63:0] <--| arrival port |            | config regs   |--> irq
                 +--------------+            +---------------+
                        | events                     | group commands
   child links  +-------v----------------------------v--------+
   0..3 rx ---->|              event scheduler                |<-- timeout scan,
   parent rx -->|                                             |    link-fault sweep
                +---------------------+-----------------------+
                                      | one event / 2 cycles
                +---------------------v-----------------------+
                | group engine: read, forward, combine, write |<--> group table SRAM
                | port map, combine ALU                       |     (1 port, 256 x 256)
                +-----------+--------------------+------------+
                     up job |                    | down job
                +-----------v------+    +--------v-----------+
                | parent link tx   |    | release fan-out    |--> results, wakes
                |                  |    | child link tx 0..3 |
                +------------------+    +--------------------+
```

## Features

- 256 barrier groups and 64 local members per hub, one sense-reversal counter and sense bit per group over a mask of local members and child ports, in one single-port 256 x 256 group table.
- AXI4 arrival slave with the member index and tenant in AWUSER and ARUSER: arrive, arrive-and-wait, result and status reads, 16 writes outstanding, B responses in order with the refusal reason recorded in the member's status, one arrival pending per member, 64 wake lines.
- Results stored once per release in a shared row of a one-read, one-write result and fold table (a 128 x 64 register-file macro in the ASAP7 flow), with a row index per member. A result read waits at most 4 cycles behind FP32 fold traffic for the table's read port.
- AXI4-Lite configuration slave: group commands executed through the engine (write, read back, enable, disable, quiesce, re-arm, re-enable, set epoch and sense), timeout registers and hub-wide link timing registers with their legal limits, per-port enable, fault status and interrupt. A command that starts an episode or sets its epoch waits until the group has no fold work and the fan-out jobs queued before it have left, so an abort still in the fan-out never meets the next episode.
- Group engine: read-modify-write pipeline taking one event every two cycles, with forwarding so back-to-back events on one group are each counted. Completion, upward arrival, release, abort with epochs and causes, stale-flit discard, timeout checks by table scan and the link-fault sweep.
- Combine ALU: ADD, MIN and MAX signed and unsigned, AND, OR, XOR, and the FP32, bfloat16 and binary16 maxima (FMAX, BMAX, HMAX) on one compare, combined as each operand arrives.
- FP32, bfloat16 and binary16 sums (FADD, BADD, HADD) in a fixed order: one pipelined adder with a format input (each add rounded once to nearest even in its own format, subnormals, canonical NaNs) and a fold sequencer without per-group state, so every group can have a sum open at once. Partials live in the fold rows of the result and fold table. The sequencer folds a balanced pairwise tree over the member slots as operands arrive, then a fixed tree over the local sum and the child partials, so results are reproducible.
- Link layer on every port: bring-up with TRAIN flits that carry alignment flags and a session bit, CRC-32 as zlib computes it, go-back-N replay from an 8-entry buffer, 8 receive credits, NULL and NAK flits, link-down at both ends. The header travels in the first beat, so a receiving hub reads the group entry while the rest of the operand and the CRC arrive, and an event whose flit then fails is killed before its write slot with its reservations returned. The parent and backup ports share one replay store and one receive store, and the port that is not the parent route exchanges only TRAIN and NULL flits.
- Timeouts by table scan on free engine slots, abort broadcast with epochs, and a link-fault sweep that aborts every group using a lost port at both ends.
- Failover: on loss of the primary parent, once the sweep has aborted the groups that used it, the route moves to the backup parent if that link is up, and both parent ports retrain.
- Reconfiguration: a quiesce aborts an open episode of one group, or waits for the release of a complete subtree, then drains its queued jobs, fold work and unacknowledged flits and lets software rewrite and re-enable it while the other groups keep running. Up to four quiesces are in progress at once, and none is refused for being busy.
- Flop arrays of eight or more rows (link stores, member state, write slots, down-job queue, fold row state) are written through integrated clock gates behind one wrapper.
- Build options: `DDB_NO_FP32` leaves out every floating-point operator, `DDB_NO_BACKUP` leaves out the backup parent port and failover, and `DDB_SIZE_PNR` selects 64 groups and 16 members.

## Layout

| Folder | Contents |
| --- | --- |
| rtl/ | SystemVerilog RTL, file list ddb_hub.f, Verilator lint waivers |
| include/ | ddb_regs.h, the register header for software |
| dv/ | testbenches, reference model, test list (tests.txt), generated test inputs and their scripts, mutant table |
| doc/ | specification (interface.rst), microarchitecture, design review, test plan, protocol models, formal proofs |
| model/ | Murphi models of the tree protocol, the link replay, the parent pair and the engine pipeline |
| syn/ | OpenROAD flow configuration, constraints, and the synthesis and layout scripts |

## Building and testing

The test command, which CI runs through `.ci/run`, is

```
make lint elab
make test COVERAGE=1
make coverage-report formal mutants
```

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every shipped build (default, `DDB_NO_FP32`, `DDB_NO_BACKUP`, both, `DDB_SIZE_PNR`) |
| `make elab` | Yosys reads every build and fails on a latch other than the clock gate's, a combinational loop, an undriven or a multiply driven net |
| `make test` | the unit testbenches and the top-level runs of set `ci` in dv/tests.txt, with assertions on and random initial state; `make test-full` runs every listed run |
| `make coverage` | the `ci` runs with line and user coverage, merged and reported against 90 % of lines and branches and the cover points of the test plan |
| `make formal` | the SymbiYosys proofs of doc/formal.rst |
| `make mutants` | the deliberate test bugs of dv/mutants/mutants.tsv, each applied to a copy and run against the test named for it |
| `make throughput`, `make latency`, `make corruption` | the measured targets, each printing its figure |
| `make model` | the Murphi models of model/ (needs rumur), not run in CI |
| `make synth` | flat and hierarchical synthesis of the default build (doc/implementation.rst) |
| `make pnr` | layout of every unit of the hub alone at the pnr size, `DDB_TOP="<units>"` for a list and `DDB_TOP=ddb_hub` for the whole hub (doc/implementation.rst) |
| `make gatesim` | the pnr build's flat netlist from X in Icarus Verilog, not run in CI |

doc/testplan.rst gives the benches, the `ci` set and the time of each part of `.ci/run`.

## Measured results

| Figure | Measured | Target | Make target |
| --- | --- | --- | --- |
| Arrivals per cycle, one hub, root of 8 groups of 8 members | 0.485 | at least 0.45 | `make throughput` |
| Last accepted leaf arrival to last wake line, 21-hub tree, 8-cycle PHY models, NONE and ADD | worst 75 cycles over random episodes, 72 for a burst of sixteen members of one leaf, 83 when every leaf completes in the same cycle, 83 for one-member leaves in lockstep (83 under NULL load), 82 with every 64-member leaf bursting together and its last arrival held until every leaf has room (82 under NULL load). The path analysis gives at most 83, or 86 with 64-member leaves | at most 120 | `make test` (the short latency runs) |
| The same for FADD | worst 92 cycles over random episodes, 96 when every leaf completes in the same cycle, 97 for one-member leaves in lockstep (97 under NULL load), 108 for the adder's worst burst at one 64-member leaf, 108 with that leaf last, 108 with every 64-member leaf bursting together and its last arrival held until every leaf has room (110 under NULL load). The path analysis gives at most 98 with one-member leaves, and for the worst burst at every 64-member leaf 126, or 152 when polling result reads take the table from the fold, over the bound | at most 120 | `make test` (the short latency runs) |
| The same for BADD and HADD | BADD and HADD: worst 96 and 94 cycles over random episodes, 96 and 96 when every leaf completes in the same cycle, 97 and 97 for one-member leaves in lockstep, 108 and 108 for the adder's worst burst at one 64-member leaf, 112 and 110 with that leaf last, 108 and 110 with every 64-member leaf bursting together and its last arrival held until every leaf has room (110 and 110 under NULL load). The path analysis is that of FADD | at most 120 | `make test` (the short latency runs) |
| Mean latency rise with one flit in 1,000 corrupted, every episode completed once | 1.1 % over 103 episodes each way (mean 73.4 against 72.7 cycles, worst 99 against 76) in the short run, which stops at 8 corrupted flits. The full run was not repeated on this release's RTL (0.9 % over 2,418 episodes on an earlier one) | at most 15 % | `make test` (latency_corrupt_short), `make corruption` |
| Standard cells of the default build, flat synthesis, macros excluded | 59,439, and 59,188 in release 1.0 | at most 60,000, and at most 59,500 with the narrow formats (specification) | `make synth` |
| Worst path at the slow corner after flat synthesis, with setup, without wires | 2,358.8 ps (slack 641.2 ps), from the parent port's `phy_tx_ready_i` into its transmit CRC, and 2,412.2 ps in release 1.0 on the same kind of path from child port 0, with the input launched on the port clock's late edge (340 ps, syn/constraints.sdc) against the ideal clock of synthesis | at most 2,550 ps of the 3,000 ps clock | `make synth` |
| Layout of every unit at the pnr size, every net routed, no router violation, no negative setup or hold slack at WC and BC | every one of the 13 units passed in release 1.0 (doc/implementation.rst, Layout runs), and the units that the narrow formats changed have not been laid out again | passes | `make pnr` |
| Gate-level test of the pnr build's flat netlist from X in Icarus | passed in release 1.0, not repeated since (54,340 standard cells and fakeram7_64x256 after flat synthesis) | passes | `make gatesim` |
| Link streaming rate, one direction | one flit per 4.0 cycles | one flit per 4 cycles | `make unit` (link_streaming) |
| FP32 fold span of the worst burst at a 64-member hub, from the grant of the third-last arrival to the sum, idle sequencer, every order of the last eight arrivals | 34 cycles | at most 34 (specification) | `make unit` (fold burst_orders) |

The `.ci/run` of 7a2ad79, whose RTL and tests are release 1.0's, passed 165 of the 166 `ci` runs and gave the other figures of the table for that release. latency_corrupt_short missed its 600 s wall-time limit under the load of layouts beside it, passed when run again alone (154 s) and gave the corruption figure above, and its coverage data were merged with the others'. Coverage came to 100.0 % of lines (2,238 of 2,238) and 99.9 % of branches (948 of 949), with every cover property of the test plan hit and every exclusion's reason in dv/coverage/exclusions.txt. The branch left is in ddb_reconfig, where the drain is never held by fold work and no test of that run held the episode-start wait for it (doc/testplan.rst, Coverage). Every proof of `make formal` passed, and `make mutants` tried its 31 deliberate test bugs, drawn across the units and half in control logic: 25 were killed by the test named for each, 4 proved equivalent to the design by eqy and 2 waived with their reasons in dv/mutants/mutants.tsv.

`make synth` ran on c9bd6f6, whose RTL is that of this tree, and for release 1.0 on cdae3f7. `make gatesim` ran on cdae3f7 and the layouts on the commits that doc/implementation.rst names, each with the RTL of release 1.0. The BADD and HADD figures come from the short latency runs on 80c5bae. The test run of the narrow formats' merge, the RTL and tests of this tree, passed all 186 `ci` runs, with 100.0 % of lines (2,284 of 2,284) and 99.9 % of branches (975 of 976), every proof of `make formal`, and `make mutants` over its 38 rows, 7 of them drawn over the lines that the narrow formats and the member-state cut changed: 31 killed, 5 proved equivalent and 2 waived. The long runs of `make latency` and `make corruption` were not repeated on it. The per-hub latency allowances and the path analysis behind the tree bound are in doc/interface.rst (Performance). The cells of each unit from the hierarchical run of `make synth` (every unit within its budget except the member state, child link 0 and the arrival port with the member state) and the layout runs are in doc/implementation.rst.

## Known issues

Each line is a missed target, a feature not yet built, a failing test or a weakness found, with its reason.

- FADD, BADD and HADD with every 64-member leaf in the fold's worst burst at once: the path analysis in doc/interface.rst (Latency path) gives 126 cycles against 120, and 152 when members that poll their results take the table's read port from the fold as often as the result-read rule allows. The burst at the first leaf takes 37 of the 126, set by the six-level climb of the last member's node on the one two-cycle adder and by the wait of the last three arrivals for the fold's three work items (doc/interface.rst, FADD latency). A schedule model with unlimited work items and the best order of adds still gives about 121, so only a one-cycle add or a second adder, which the area target cannot take, would meet the bound. No run reaches that case: the lockstep runs (latency_burst_lockstep and latency_burst_null, short runs in `ci`) hold each leaf's last W beat until every leaf has room for it, which makes the burst milder, and take at most 110 cycles for FADD and 112 for BADD and HADD.
- Area of the member state: 10,097 cells in the hierarchical run of `make synth` against its budget of 5,500, and the arrival port with it 14,007 against 9,500. The 64 release compares of group, epoch and sense, the row-drop compare and the 64-way read selection with the 2,048 flops and 320 clock gates come to about 5,750 cells before any other logic. Dropping the per-member tenant from the status word was tried and gave 9,747 cells for the unit alone against 9,095, so it was not taken. The flat total is within its target. Child link 0 (5,332 against 5,300) is also over its budget, and the other links, the parent pair included, are within theirs in this run.
- The narrow formats landed 61 cells inside the 59,500 that the specification allows them (59,439 in the flat run of `make synth`), and the flat run's total has moved by up to about 300 cells from one small change to the next, so a later change may take it over. In the hierarchical run the fold sequencer with the adder is 6,406 cells against its budget of 6,000, each child link 5,446 to 5,510 against 5,300 and the parent pair 8,580 against 8,500.
- NULL hold: an ABORT is decided in the cycle before it is queued for its port, so a NULL already started can delay its first beat by up to 2 cycles. A fan-out job that waits for another port's full replay buffer, or an abort that waits for fold work, keeps its other ports held until the overdue rule lets a NULL out, for up to NULL_HOLD_MAX (12) cycles. The path from the group table through the count test and the fold into each link's hold register was timed only in the flat run of `make synth`.
- The fold has one completion entry, so an FADD arrival that may complete its episode waits while another group's completion is in the fold. No completion waited for it in the latency cases, and a second entry was not added.
- An early header is not covered by the CRC when the scheduler acts on it, so a corrupted first beat can take an engine slot and its reservations, and hold its group for a slot, before the link kills it. Nothing of it reaches the table or an output.
- The parent pair keeps two CRC units. The unrouted port's TRAIN flits carry alignment flags and a session bit, so its content is not fixed and the units are not shared. A clock gate on the CRC state register, tried for area, made the transmit CRC miss the first word of the first TRAIN flit in the link testbench, because the testbench raises `phy_link_up_i` in the time step of a rising edge, which the flops on `clk_i` take at that edge while the gate's latch, already closed, does not.
- The link replay model (`make model`, model link) runs at a bounded size: one fault before faults stop and three messages per session, without sequence-number wrap within a session. The pair model allows one flit per wire and one route change. doc/models.rst says what each leaves out.
- A command that starts an episode waits for its group's fold work only when it reaches the hub while the group is ACTIVE, and start_wait_fold and start_wait_drain hold it there until the engine refuses it. No test has an abort of the group granted during that wait, after which the command can be executed.
- The link delivery, counted-once and release proofs are bounded, at 18 cycles after both link ends are ACTIVE (36 steps in multiclock mode) and at 28 and 21 cycles after the engine's boot. abc pdr did not close the counted-once properties in eight minutes. The CRC, stale-flit and killed-message proofs hold unbounded. The engine proofs keep every group integer, so the FADD holds are checked in simulation only.
- A non-root group whose subtree completes while its parent route is not ACTIVE is aborted with cause LINK, and its ABORT to the parent is discarded, so the parent's group keeps the old epoch and is not told. Software must align the epochs of the tree as after a link loss (doc/interface.rst, Recovery after link loss). If it re-arms the group without doing so, the group's next ARRIVE is stale at the parent and the group waits for a release until a quiesce at the parent, once the parent has the group's new epoch, aborts it. That recovery follows from the tree protocol and has no test. mid_parent_down tests the aligned recovery.
- The allowance tests of hub1_latency read five signals inside the hub (the scheduler's check grant and forced check, the table's fold ready signals and the release ready) to tell the cause of each episode's figure.
- CI time: the `.ci/run` of 7a2ad79 used 119 core-minutes of processor time (6,692 s user and 422 s system) and took 38 minutes 7 seconds on 8 cores kept busy by layouts and a second run, and latency_corrupt_short missed its 600 s wall-time limit under that load. On an idle 8-core machine the previous release took 25 minutes 31 seconds, over the 25 minutes it should take there. It has not been run on 2 cores, where its processor time needs at least an hour of the 120 minutes that CI allows and the longest runs come near their 600 s limit (doc/testplan.rst, Run time).
- Layout: `make pnr` lays out every unit of the hub alone at the pnr size, because the whole hub (54,339 cells after flat synthesis) is over 40,000 and its detailed routing needs more than the 24 GB of the project's machines. The unit layouts leave out the hub's own logic (360 cells in the hierarchical run at the pnr size), the wires between the units and the hub's clock tree. They time each unit's outputs against the ideal clock, so output hold is optimistic by up to the hub's sink skew (112 ps at WC), which is more than the smallest hold slack of the runs (+14.7 ps, ddb_fold_seq at WC). A whole-hub run of an earlier release's RTL reached 40 % of the first detailed-routing iteration at 15.4 GB (doc/implementation.rst, Layout runs). The gate-level test ran on the synthesized netlist of the pnr build, not on a routed one.
- Layout after release 1.0: the narrow formats and the member-state cut changed ddb_fold_seq, ddb_group_engine, ddb_event_sched, ddb_link, ddb_link_pair and ddb_arrival_port, and none of them has been laid out again. In release 1.0 ddb_fold_seq had +55.2 ps of setup slack at WC, and the adder's format logic lengthens its paths. The gate-level test has not been repeated either.
