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
- AXI4-Lite configuration slave: group commands executed through the engine (write, read back, enable, disable, re-arm, re-enable, set epoch and sense), timeout and link registers with their legal limits, fault status and interrupt.
- Group engine: read-modify-write pipeline taking one event every two cycles, with forwarding so back-to-back events on one group are each counted. Completion, upward arrival, release, abort with epochs and causes, stale-flit discard, timeout checks by table scan and the link-fault sweep.
- Combine ALU: ADD, MIN and MAX signed and unsigned, AND, OR, XOR and FP32 max, combined as each operand arrives.
- FP32 sum in a fixed order: a pipelined FP32 adder (round to nearest even, subnormals, canonical NaN) and a fold sequencer that folds a balanced pairwise tree over the member slots as operands arrive, then a fixed tree over the local sum and the child partials, so results are reproducible.
- Link layer on every port: bring-up with two-flag TRAIN flits, CRC-32 as zlib computes it, go-back-N replay from an 8-entry buffer, 8 receive credits, NULL and NAK flits, link-down at both ends. The parent and backup ports share one replay store and one receive store.
- Timeouts by table scan on free engine slots, abort broadcast with epochs, and a link-fault sweep that aborts every group using a lost port at both ends.
- Failover: on loss of the primary parent, once the sweep has aborted the groups that used it, the route moves to the backup parent if that link is up.
- Reconfiguration: a quiesce aborts an open episode of one group, drains its queued jobs and unacknowledged flits, and lets software rewrite and re-enable it while the other groups keep running.
- Build options: `DDB_NO_FP32` leaves out FP32 max and sum, `DDB_NO_BACKUP` leaves out the backup parent port and failover, and `DDB_SIZE_PNR` selects 64 groups and 16 members.

## Layout

| Folder | Contents |
| --- | --- |
| rtl/ | SystemVerilog RTL, file list ddb_hub.f, Verilator lint waivers |
| include/ | ddb_regs.h, the register header for software |
| dv/ | testbenches, reference model, test list (tests.txt), generated test inputs and their scripts |
| doc/ | specification (interface.rst), microarchitecture, design review, test plan, protocol models |
| model/ | Murphi models of the tree protocol, the link replay, the parent pair and the engine pipeline |
| syn/ | OpenROAD flow configuration, constraints and the synthesis report script |

## Building and testing

The test command, which CI runs, is

```
make lint elab test mutants
```

`make lint` runs Verilator `-Wall` and slang on every shipped build: the default, without FP32 (`DDB_NO_FP32`), without the backup parent (`DDB_NO_BACKUP`), with both left out, and the layout size of 64 groups and 16 members (`DDB_SIZE_PNR`). `make elab` reads every build with Yosys and fails on a latch, a combinational loop, an undriven or a multiply driven net. `make test` builds and runs the unit testbenches and the top-level runs marked `ci` in dv/tests.txt, with assertions on and Verilator's random initial state. `make test-full` runs every listed run. `make model` runs the protocol models (needs rumur). `make formal` runs the SymbiYosys proofs of doc/formal.rst, about 19 minutes. `make mutants` applies each deliberate test bug of dv/mutants/mutants.tsv to a copy of the tree and runs the test named for it. `make synth` synthesizes the full default build with the OpenROAD flow for ASAP7, prints the cells of every unit against its budget, names the macros it leaves out and reports the slow-corner slack. It fails when the total is over 60,000 cells, the slack is negative, or a report or an expected macro is missing. `make pnr` takes the pnr build through the OpenROAD flow at the slow and fast corners and fails on negative slack, an illegal placement or a router violation. `PNR_STAGE=cts` stops it after clock-tree synthesis, and `DDB_TOP=ddb_result_table` lays out the result and fold table alone, at `DDB_SIZE=full` with its register-file macro.

## Measured results

| Figure | Measured | Target | Make target |
| --- | --- | --- | --- |
| Arrivals per cycle, one hub, root of 8 groups of 8 members | 0.485 | at least 0.45 | `make throughput` |
| Last accepted leaf arrival to last wake line, 21-hub tree, 8-cycle PHY models, NONE and ADD | worst 89 cycles over random episodes, 86 for a burst of sixteen members of one leaf, 99 when every leaf completes in the same cycle | at most 120 | `make latency` |
| The same for FADD | worst 106 cycles over random episodes, 116 for the adder's worst burst at a 64-member leaf, 108 when every leaf completes in the same cycle | at most 120 | `make latency` |
| Mean latency rise with one flit in 1,000 corrupted, the same 2,221 episodes each way, every episode completed once | 0.9 % (mean 84.8 against 84.1 cycles, 200 of 191,646 flits corrupted) | at most 15 % | `make corruption` |
| Standard cells of the default build, SRAM excluded | 117,435 | at most 60,000 | `make synth` |
| Worst setup slack at the slow corner, after synthesis, without wires | +584 ps | at least 0 ps at 3,000 ps | `make synth` |
| Mean latency rise with one flit in 1,000 corrupted, 200 episodes each way, every episode completed once | 1.3 % (mean 85.4 against 84.3 cycles, 22 of about 40,900 flits corrupted) | at most 15 % | `make corruption` |
| Standard cells of the default build, SRAM excluded | 88,685 | at most 60,000 | `make synth` |
| Worst setup slack at the slow corner, after synthesis, without wires | +456 ps | at least 0 ps at 3,000 ps | `make synth` |
| Worst setup and hold slack of the pnr build after clock-tree synthesis, slow corner | +68.7 ps, +49.9 ps | at least 0 ps | `make pnr PNR_STAGE=cts` |
| Worst setup and hold slack of the pnr build after clock-tree synthesis, fast corner | +1,393 ps, +0.6 ps | at least 0 ps | `make pnr PNR_STAGE=cts` |
| Link streaming rate, one direction | one flit per 4.0 cycles | one flit per 4 cycles | `make unit` (link_streaming) |

The synthesis slack leaves out the paths from the reset synchronizer, because that net is unbuffered before placement. The table below gives the cells of each unit from the same run. The group table macro (fakeram7_256x256) and the result and fold table macro (fakeregfile_128x64) are left out of the count. The failover unit is below the synthesis size at which a module keeps its hierarchy, so its cells are counted in the top level.

| Unit | Cells | Budget |
| --- | --- | --- |
| Each child link (4) | 5,489 to 5,519 | 5,200 |
| Parent and backup links | 9,227 | 7,800 |
| Arrival port with the member state and the table's arbitration | 16,441 | 6,000 |
| Fold sequencer with the FP32 adder | 16,635 | 5,000 |
| Engine with ALU, update and port map | 8,279 | 6,500 |
| Event scheduler | 8,866 | 3,500 |
| Configuration registers | 3,714 | 3,500 |
| Release fan-out | 1,466 | 2,000 |
| Timeout, failover and reconfiguration | 1,548 | 2,500 |
| Top level | 463 | 1,000 |

The layout runs stopped after clock-tree synthesis, and nothing has been routed. The hub was taken through floorplan, placement and clock-tree synthesis at the pnr size before the result and fold table was wired into it, so that run contains the group table macro (fakeram7_64x256) but no clock gate. It ran before the 10 ps hold repair margin was added to the configuration. It has 96,184 standard cells after clock-tree synthesis, 10,505 of them hold buffers. The worst hold violations before repair (-445 ps) were on paths from input ports, whose minimum delay of 60 ps does not include the clock insertion delay. The result and fold table was laid out alone to the same stage at both sizes, and both runs passed every check of `make pnr` at both corners. At the pnr size it contains 32 row clock gates (ICGx1_ASAP7_75t_R) and 7,695 standard cells, and at the full size the fakeregfile_128x64 macro and 1,123 standard cells.

`make mutants` tries the 30 deliberate test bugs of dv/mutants/mutants.tsv, drawn across the units with half in control logic. 26 are caught by the test named for them, 3 are proved equivalent to the design by eqy, and 1 is waived with its reason in the table.

## Known issues

Each line is a missed target, a feature not yet built or a failing test, with its reason.

- Area: the default build synthesizes to 117,680 standard cells against a target of 60,000 (`make synth`). Two rounds of rework brought the member registers from 43,000 to 25,000 cells and each link from 9,500 to 7,500. The fold sequencer with its four contexts was 22,000 cells. It now keeps its partials in the fold rows of the result and fold table and has not been synthesized since, against its budget of 5,000 cells. Every stored bit needs a flop and a select cell in this library, and the read multiplexers and fan-out buffering come on top, so the target needs fewer stored bits (narrower link stores) rather than cheaper logic.
- FADD latency: in the worst burst at a 64-member hub (the last eight arrivals each the last of its block of eight) the fold finishes up to 27 cycles after the last member (23 without table refusals), against 18, and a hub with local members and four children takes 7 cycles after a last child, against 6 (fold testbench, test burst, listed as known). Five top-tree leaves need four adds, so 7 is the least one adder allows. The 21-hub tree still meets the 120-cycle bound with FADD (`make latency`).
- The fold rows of an aborted FADD episode are cleared only by their members' next arrivals, because the member state does not yet tell the fold sequencer which members an abort applies to. A stale row is rejected by its episode tag until the group's 3-bit epoch wraps with the same sense.
- Area: the default build synthesizes to 117,680 standard cells against a target of 60,000 (`make synth`). Two rounds of rework brought the member registers from 43,000 to 25,000 cells and each link from 9,500 to 7,500. The fold sequencer with its four contexts is 22,000 cells. Every stored bit needs a flop and a select cell in this library, and the read multiplexers and fan-out buffering come on top, so the target needs fewer stored bits (fewer fold contexts, narrower link stores) rather than cheaper logic.
- Area: the default build synthesizes to 117,435 standard cells against a target of 60,000 (`make synth`). Two rounds of rework brought the member registers from 43,000 to 25,000 cells and each link from 9,500 to 7,500. The fold sequencer with its four contexts is 22,000 cells. Every stored bit needs a flop and a select cell in this library, and the read multiplexers and fan-out buffering come on top, so the target needs fewer stored bits (fewer fold contexts, narrower link stores) rather than cheaper logic.
- FADD latency: with one member at every leaf and every leaf completing in the same cycle, the 21-hub tree takes 121 cycles against 120 (`make latency`, latency_fadd, and latency_fadd_short in `make test`). Random arrivals and the adder's worst burst at a 64-member leaf stay within the bound. The fold sequencer takes 14 cycles after the last member at a 64-member hub and 7 after the last child (`make unit`, fold testbench), against the plan's six and three adder latencies (12 and 6 cycles).
- Area: the default build synthesizes to 88,685 standard cells against a target of 60,000 (`make synth`, which fails on it). Every unit but the release fan-out, the timeout group and the top level is over its budget, most of all the member state (12,002 cells), the fold sequencer (16,635) and the event scheduler (8,866).
- FADD latency: the fold sequencer takes 14 cycles after the last member at a 64-member hub and 7 after the last child (`make unit`, fold testbench), against the plan's six and three adder latencies (12 and 6 cycles). The 120-cycle tree bound has not been measured with FADD, and the latency test runs NONE and ADD only.
- At most three FADD episodes can be open at one hub. A local arrival that would open a fourth is refused with OUT_REF_FOLD, and software must retry it.
- A quiesce of a non-root group whose subtree is complete is refused, and software must retry it after the release. Only one group drains at a time, and the drain waits for every job and flit queued when it starts, those of other groups included.
- The link replay model (`make model`, model link) fails: a flit left over from an abandoned bring-up can bring the peer up and be accepted with a stale sequence number and credit. The TRAIN flit needs a training-run field to close it. The tree, engine and pair models pass.
- The formal proofs are bounded, at depths of 16 to 40 cycles, except the CRC lemma, and they cover neither bring-up under corruption nor FADD episodes. `make formal` runs all six in about 19 minutes and is not run in CI. The same properties run as bound SVA in the engine and link testbenches.
- The layout has been taken to clock-tree synthesis only, at the pnr size, and has not been routed. The full build has not been laid out, and there is no coverage target yet.
