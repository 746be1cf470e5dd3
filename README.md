# Downdraft-BRN

Downdraft-BRN is a barrier and reduction network hub for a multi-chiplet accelerator package. One hub sits on each compute chiplet. Local cores arrive at barrier groups over an AXI4 slave, hubs on neighbouring chiplets exchange flits over die-to-die ports, and the hubs together form a radix-4 combining tree of up to 64 chiplets. Every barrier can carry a 64-bit integer or FP32 reduction.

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
- AXI4-Lite configuration slave: group commands executed through the engine (write, read back, enable, disable, quiesce, re-arm, re-enable, set epoch and sense), timeout registers and hub-wide link timing registers with their legal limits, per-port enable, fault status and interrupt.
- Group engine: read-modify-write pipeline taking one event every two cycles, with forwarding so back-to-back events on one group are each counted. Completion, upward arrival, release, abort with epochs and causes, stale-flit discard, timeout checks by table scan and the link-fault sweep.
- Combine ALU: ADD, MIN and MAX signed and unsigned, AND, OR, XOR and FP32 max, combined as each operand arrives.
- FP32 sum in a fixed order: a pipelined FP32 adder (round to nearest even, subnormals, canonical NaN) and a fold sequencer without per-group state, so every group can have an FP32 sum open at once. Partials live in the fold rows of the result and fold table. The sequencer folds a balanced pairwise tree over the member slots as operands arrive, then a fixed tree over the local sum and the child partials, so results are reproducible.
- Link layer on every port: bring-up with TRAIN flits that carry alignment flags and a session bit, CRC-32 as zlib computes it, go-back-N replay from an 8-entry buffer, 8 receive credits, NULL and NAK flits, link-down at both ends. The header travels in the first beat, so a receiving hub reads the group entry while the rest of the operand and the CRC arrive, and an event whose flit then fails is killed before its write slot with its reservations returned. The parent and backup ports share one replay store and one receive store, and the port that is not the parent route exchanges only TRAIN and NULL flits.
- Timeouts by table scan on free engine slots, abort broadcast with epochs, and a link-fault sweep that aborts every group using a lost port at both ends.
- Failover: on loss of the primary parent, once the sweep has aborted the groups that used it, the route moves to the backup parent if that link is up, and both parent ports retrain.
- Reconfiguration: a quiesce aborts an open episode of one group, or waits for the release of a complete subtree, then drains its queued jobs, fold work and unacknowledged flits and lets software rewrite and re-enable it while the other groups keep running. Up to four quiesces are in progress at once, and none is refused for being busy.
- Flop arrays of eight or more rows (link stores, member state, write slots, down-job queue, fold row state) are written through integrated clock gates behind one wrapper.
- Build options: `DDB_NO_FP32` leaves out FP32 max and sum, `DDB_NO_BACKUP` leaves out the backup parent port and failover, and `DDB_SIZE_PNR` selects 64 groups and 16 members.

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
| `make pnr` | layout of the whole hub at the pnr size, `DDB_TOP=<unit>` for one unit (doc/implementation.rst) |
| `make gatesim` | the pnr build's flat netlist from X in Icarus Verilog, not run in CI |

doc/testplan.rst gives the benches, the `ci` set and the time of each part of `.ci/run`.

## Measured results

| Figure | Measured | Target | Make target |
| --- | --- | --- | --- |
| Arrivals per cycle, one hub, root of 8 groups of 8 members | 0.485 | at least 0.45 | `make throughput` |
| Last accepted leaf arrival to last wake line, 21-hub tree, 8-cycle PHY models, NONE and ADD | worst 75 (NONE) and 77 (ADD) cycles over random episodes, 74 for a burst of sixteen members of one leaf, 83 when every leaf completes in the same cycle | at most 120 | `make latency` |
| The same for FADD | worst 99 cycles over random episodes, 110 for the adder's worst burst at a 64-member leaf, 110 when every leaf completes in the same cycle | at most 120 | `make latency` |
| Mean latency rise with one flit in 1,000 corrupted, every episode completed once | 1.1 % over 251 episodes each way (mean 73.1 against 72.3 cycles) in the short run of `make test`. The full run was not repeated on this release's RTL (0.9 % over 2,418 episodes on the previous one). | at most 15 % | `make test` (latency_corrupt_short), `make corruption` |
| Standard cells of the default build, flat synthesis, macros excluded | 61,730 | at most 60,000 | `make synth` |
| Worst path at the slow corner after flat synthesis, with setup, without wires | 2,253.5 ps (slack 746.5 ps) | at most 2,550 ps of the 3,000 ps clock | `make synth` |
| RTL line and branch coverage over the `ci` runs, every exclusion with its reason in dv/coverage/exclusions.txt | 99.6 % of lines (2,194 of 2,202), 99.3 % of branches (928 of 935), every cover property of the test plan hit | at least 90 % | `make coverage` |
| Gate-level test of the pnr build's flat netlist from X in Icarus | passed, on this release's RTL (56,684 standard cells and fakeram7_64x256 after flat synthesis) | passes | `make gatesim` |
| Link streaming rate, one direction | one flit per 4.0 cycles | one flit per 4 cycles | `make unit` (link_streaming) |
| Result read behind continuous FP32 fold traffic, AR accepted to R valid | worst 4 cycles | at most 7 cycles (specification) | `make test` (result_read_fold_traffic) |

The per-hub latency allowances and the path analysis behind the tree bound are in doc/interface.rst (Performance). The cells of each unit from the hierarchical run of `make synth` and the layout runs are in doc/implementation.rst. `make pnr` has not yet completed on the whole hub (see the known issues). `make mutants` tries 31 deliberate test bugs drawn across the units, half in control logic: 25 are caught by the test named for them, 4 are proved equivalent to the design by eqy and 2 are waived with their reasons in dv/mutants/mutants.tsv.

## Known issues

Each line is a missed target, a feature not yet built, a failing test or a weakness found, with its reason.

- Area: the default build synthesizes flat to 61,730 standard cells against a target of 60,000 (`make synth`, which fails on it), down from 76,855 before this release's area pass (compact engine event, scheduler holds without operator state, leaner member state, rebuilt fold sequencer with one completion entry and three work items, link stores written directly). In the hierarchical run the arrival port with the member state is 5,765 cells over its budget, the fold sequencer 1,660, the scheduler 887, the parent pair 143 and each child link up to 92. In the member state, the per-member flops and clock gates come to about 2,370 cells, the release match and the row-drop compare of every member to about 1,130 and the status and result read selection to about 1,400. A second round of cuts in the fold sequencer, the member state and the scheduler (347, 232 and 252 cells in the hierarchical run) gave flat totals of 62,518, 61,640 and 61,763, within the variation of the flow's mapping from one small change to the next, so it was not taken.
- FADD worst case against the tree bound: the path analysis of doc/interface.rst (Performance) comes to 132 cycles for FADD with one-member leaves and 171 with 64-member leaves in the fold's worst burst, against 120. With nothing else in the way, every leaf completing in the same cycle takes 110 cycles with one-member leaves, because the last child ARRIVE waits 12 cycles at the mid hub and 12 at the root, and 135 with 64-member leaves in the burst. The timeout checks, keep-alive NULL flits and table refusals that can meet on the path add the rest. The burst figure also leaves out the last arrival's wait for a fold work item, which has no derived bound. `make latency` runs the burst at one leaf and the every-leaf case separately (110 worst), and no test has run a path with every 64-member leaf in the burst. For NONE and ADD the analysis gives 99 cycles (102 with 64-member leaves).
- Timeout checks hold releases: in a build with FP32_EN the scheduler holds a RELEASE of any operator, an ABORT and every FADD event for one slot behind any event of its group granted in the slot before, a timeout check included, although a check never completes an episode and an integer group has no fold output to wait for. On the tree path this costs 2 cycles at the mid hub on the way down and at the leaf for every operator, and 2 more at each of the first leaf, the mid hub and the root for FADD (doc/interface.rst, Latency path; measured 7 and 6 against 5 and 4 by hub1_latency).
- FADD fold latency: in the worst burst at a 64-member hub (the last eight arrivals each the last of its block of eight) the fold finishes up to 23 cycles after the last member, against the 21 that one adder allows (fold testbench, test burst, listed as known). A hub with five top-tree inputs takes 7 cycles after a last child. The fold has one completion entry, so an FADD arrival that may complete its episode waits while another group's completion is in the fold, and FADD arrivals to one group are granted at most every second engine slot.
- An integer ARRIVE (FADD bit clear) reaching an FADD group is not held behind the group's completing event, so in a tree whose hubs disagree on the operator its abort can leave before the fold's release of the episode that has just completed.
- DR-30 at a down port: the five-hub test fadd_abort_race_down_port sweeps the timing but was not seen to put the abort between the root's count and its release. That case rests on the engine testbench's fadd_hold.
- An early header is not covered by the CRC when the scheduler acts on it, so a corrupted first beat can take an engine slot and its reservations, and hold its group for a slot, before the link kills it. Nothing of it reaches the table or an output.
- The parent pair keeps two CRC units. The unrouted port's TRAIN flits carry alignment flags and a session bit, so its content is not fixed and the units are not shared. A clock gate on the CRC state register, tried for area, made the transmit CRC miss the first word of the first TRAIN flit in simulation, and the cause in the clock gate's latch model was not found. The register keeps its enable multiplexer.
- The link replay model (`make model`, model link) runs at a bounded size: one fault before faults stop and three messages per session, without sequence-number wrap within a session. The pair model allows one flit per wire and one route change. doc/models.rst says what each leaves out.
- The link delivery, counted-once and release proofs are bounded, at 18 cycles after both link ends are ACTIVE (36 steps in multiclock mode) and at 28 and 21 cycles after the engine's boot. abc pdr did not close the counted-once properties in eight minutes. The CRC, stale-flit and killed-message proofs hold unbounded. The same properties run as bound SVA in the engine and link testbenches. The engine proofs leave out FADD commands, so the DR-30 and DR-31 holds are checked in simulation only.
- The allowance tests of hub1_latency read four signals inside the hub (the scheduler's check grant, the table's fold ready signals and the release ready) to tell the cause of each episode's figure.
- CI time on 2 cores: `.ci/run` took 23 minutes on 8 cores (table above), within the 25 it should take there. Its processor time, about 123 minutes, needs at least an hour on a 2-core machine, within the 120 minutes at which CI is stopped but well over the half hour that CI aims at.
- Layout: the whole pnr build did not complete `make pnr` on this machine, because detailed routing ran out of memory at 17.8 GB (above), and it has not been laid out on this release's RTL. Of the units laid out alone, only ddb_csr, ddb_timeout and ddb_failover have been routed. The full build has not been laid out. The gate-level test (`make gatesim`) has been run on the synthesized netlist of the pnr build, not on a routed one.
