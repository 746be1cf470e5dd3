# Downdraft-BRN

Downdraft-BRN is a barrier and reduction network hub for a multi-chiplet accelerator package. One hub sits on each compute chiplet. Local cores arrive at barrier groups over an AXI4 slave, hubs on neighbouring chiplets exchange flits over die-to-die ports, and the hubs together form a radix-4 combining tree of up to 64 chiplets. Every barrier can carry a 64-bit integer, FP32, bfloat16 or binary16 reduction.

Release 1.0 is commit bf6af6d. The bfloat16 and binary16 reductions (BADD, BMAX, HADD and HMAX) were added after it. Every feature of this tree is built and tested, every unit of the hub passes `make pnr` on its RTL, and the missed targets and weaknesses are in Known issues.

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
- Link layer on every port: bring-up with TRAIN flits that carry alignment flags and a session bit, CRC-32 as zlib computes it, go-back-N replay from an 8-entry buffer, 8 receive credits, NULL and NAK flits, link-down at both ends after a run of failed replays or of timer expiries while the PHY takes no beat. A far end that only holds its credits keeps the link up. The header travels in the first beat, so a receiving hub reads the group entry while the rest of the operand and the CRC arrive, and an event whose flit then fails is killed before its write slot with its reservations returned. The parent and backup ports share one replay store and one receive store, and the port that is not the parent route exchanges only TRAIN and NULL flits.
- Timeouts by table scan on free engine slots, abort broadcast with epochs, and a link-fault sweep that aborts every group using a lost port at both ends.
- Failover: on loss of the primary parent, once the sweep has aborted the groups that used it, the route moves to the backup parent if that link is up, and both parent ports retrain.
- Reconfiguration: a quiesce aborts an open episode of one group, or waits for the release of a complete subtree, then drains its queued jobs, fold work and unacknowledged flits and lets software rewrite and re-enable it while the other groups keep running. Up to four quiesces are in progress at once. A quiesce of a fifth group is refused with SLVERR, and REG_STATUS bit 4 shows while all four places are taken, so the configuration slave never waits for a release from another hub.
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
| Last accepted leaf arrival to last wake line, 21-hub tree, 8-cycle PHY models, NONE and ADD | worst 75 cycles over random episodes, 83 when every leaf completes in the same cycle, 83 for one-member leaves in lockstep, 82 with every 64-member leaf bursting in lockstep | at most 120 | `make test` (latency_short and the lockstep short runs) |
| The same for FADD | worst 92 over random episodes, 96 with every leaf together, 97 for one-member leaves in lockstep, 108 for the adder's worst burst at one 64-member leaf, 110 with every 64-member leaf bursting in lockstep under NULL load | at most 120 | `make test` (latency_fadd_short and the lockstep short runs) |
| The same for BADD and HADD | worst 94 and 90 over random episodes, 96 and 96 with every leaf together, 97 and 97 for one-member leaves in lockstep under NULL load, 108 and 108 for the worst burst at one leaf, 108 and 112 with every 64-member leaf bursting in lockstep | at most 120 | `make test` (latency_half_short and the lockstep short runs) |
| Mean latency rise with one flit in 1,000 corrupted, every episode completed once | 1.1 % over 103 episodes each way (short run) | at most 15 % | `make test` (latency_corrupt_short), `make corruption` |
| Standard cells of the default build, flat synthesis, macros excluded | 59,447 | at most 60,000, and at most 59,500 with the narrow formats (specification) | `make synth` |
| Worst path at the slow corner after flat synthesis, with setup, without wires | 2,380.7 ps (slack 619.3 ps) | at most 2,550 ps of the 3,000 ps clock | `make synth` |
| Layout of every unit at the pnr size, every net routed, no router violation, no negative setup or hold slack at WC and BC | all 13 units pass, with a delay on every port and the unit reset timed, the worst slack +65.5 ps setup and +15.4 ps hold (ddb_fold_seq at WC) | passes | `make pnr` |
| Gate-level test of the pnr build's flat netlist (54,800 cells) from X in Icarus, integer and floating-point episodes | passes | passes | `make gatesim` |
| Link streaming rate, one direction | one flit per 4.0 cycles | one flit per 4 cycles | `make unit` (link_streaming) |
| FP32 fold span of the worst burst at a 64-member hub, idle sequencer, every order of the last eight arrivals | 34 cycles | at most 34 (specification) | `make unit` (fold burst_orders) |

The `.ci/run` on 749fc6f, on a clean clone with an empty HOME, passed all 205 `ci` runs, with 100.0 % of lines (2,288 of 2,288) and 99.9 % of branches (976 of 977) covered, every cover point of the test plan hit and every proof of `make formal` passed. Of its 46 deliberate test bugs in `make mutants`, 39 were killed, 5 proved equivalent by eqy and 2 waived. The latency, throughput and corruption figures are from that run's short runs. `make synth` ran on a copy of 704f4e0 with the ddb_link_tx.sv of e80464a and `make gatesim` on a copy of e80464a, each with the RTL of this tree, and the layouts ran on the commits that doc/implementation.rst (Layout runs) names, each with the RTL of this tree. The long runs of `make latency` and `make corruption` were not repeated on this RTL. doc/testplan.rst and doc/implementation.rst give each run and the release 1.0 figures.

## Known issues

Each line is a missed target, a feature not yet built, a failing test or a weakness found, with its reason.

- FADD, BADD and HADD latency with every 64-member leaf in the fold's worst burst at once: the path analysis gives 126 cycles against 120, or 152 when polling result reads take the table's read port from the fold (doc/interface.rst, Latency path). Only a one-cycle add or a second adder would meet it, and the area target cannot take either. No run reaches that case, and the lockstep runs take at most 112 cycles.
- Hierarchical area budgets: in `make synth` the member state is 9,816 cells against 5,500 (the arrival port with it 13,726 against 9,500), the fold sequencer with the adder 6,406 against 6,000, the child links 5,500 to 5,538 against 5,300 and the parent pair 8,764 against 8,500 (doc/implementation.rst, Cells per unit). The flat total meets its target.
- The flat total is 53 cells inside the 59,500 that the specification allows with the narrow formats, and the flat total has moved by up to about 300 cells from one small change to the next, so a later change may take it over.
- NULL hold: a NULL already started can delay an ABORT by up to 2 cycles, and a fan-out job that waits for another port's full replay buffer holds its other ports for up to NULL_HOLD_MAX (12) cycles. The path from the group table into each link's hold register was timed only in the flat synthesis.
- The fold has one completion entry, so an FADD arrival that may complete its episode waits while another group's completion is in the fold. No latency case waited for it.
- An early header is not covered by the CRC when the scheduler acts on it, so a corrupted first beat can hold an engine slot before the link kills it. Nothing of it reaches the table or an output.
- The parent pair keeps two CRC units, because the unrouted port's TRAIN flits carry their own flags. A clock gate on the CRC state, tried for area, lost the first word of the first TRAIN flit in the link testbench.
- The Murphi models run at bounded sizes (one fault and three messages per session for the link, one flit per wire and one route change for the pair), as doc/models.rst gives.
- The link delivery, counted-once and release proofs are bounded (18 cycles after both link ends are ACTIVE, and 28 and 21 cycles after the engine's boot), and the engine proofs keep every group integer, so the fold holds are checked in simulation only.
- A command that starts an episode waits for fold work only while its group is ACTIVE, where the engine then refuses it. start_wait_abort lets an ABORT reach the group while such a command waits, after which the command is executed, but the ABORT comes within 0 to 2 cycles of the fold's last table access, so the runs do not show that it was granted before the fold work had ended.
- The drain's fold step in ddb_reconfig is never held by fold work, so one branch stays uncovered (doc/testplan.rst, Coverage).
- The reference model aborts every ACTIVE group that uses a port as soon as the link goes down, where the hub applies a RELEASE that reaches such a group before the link-fault sweep does (doc/interface.rst, Link retrain). No test sends a RELEASE in that window, so the model would mispredict it.
- A group command waits while the hub's fan-out queue or parent route is full, which lasts as long as the far end of the port waited for holds its credits. A conforming hub ends such a hold within its own link-down bounds, so no fixed bound is given. A far end that never returns its credits holds the REG_GCMD write, and every configuration write after it, until the port goes down or the far end returns them, so software must retrain or disable such a port first (doc/interface.rst, Credits and NULL).
- Credit holds end only where the parent routes of all hubs form a tree. Two hubs that are each other's parent, directly or after failover to crosswise backup ports, can wait on each other's credits with no timer to end it.
- A group re-armed below a parent that still holds the old epoch waits without a bound until software recovers it from the parent (doc/interface.rst, Recovery after link loss). parent_down_unaligned_rearm tests that recovery.
- The allowance tests of hub1_latency read five signals inside the hub to tell the cause of each episode's figure, and the narrow-format abort tests read the fold's table requests.
- CI time: the last `.ci/run` took 60 minutes on an 8-core machine that was laying out two units on six threads beside it for the whole run, and its processor time was not measured. The run before it used 214 core-minutes. A 2-core machine would need well over an hour and a half of the 120 minutes that CI allows, and it has not been run on 2 cores (doc/testplan.rst, Run time).
- Layout: `make pnr` lays out each unit alone at the pnr size, because the whole hub (54,800 cells after flat synthesis) is over 40,000 and its detailed routing needs more than 24 GB. The unit layouts leave out the hub's own logic, the wires between the units and the hub's clock tree, and their output hold is optimistic by up to the hub's sink skew (112 ps at WC), more than the smallest hold slack of the runs (+15.4 ps, ddb_fold_seq). The gate-level test runs on the synthesized netlist, not a routed one.
- Reset timing: each unit layout times its rst_ni input, with recovery and removal at every asynchronously reset flop, but no run times the reset net from the synchronizer's last flop to the units, because the whole hub is not laid out. So no run shows that every flop of the hub leaves reset in the same cycle, and `make synth` leaves that net out because it is unbuffered before placement (doc/implementation.rst, Port constraints).
