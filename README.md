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
- Combine ALU: ADD, MIN and MAX signed and unsigned, AND, OR, XOR and FP32 max. A pipelined FP32 adder and the fixed-order fold sequencer are built and tested as units but not yet wired into the hub (see known issues).
- Link layer on every port: bring-up with two-flag TRAIN flits, CRC-32 as zlib computes it, go-back-N replay from an 8-entry buffer, 8 receive credits, NULL and NAK flits, link-down at both ends. The parent and backup ports share one replay store and one receive store.
- Build options: `DDB_NO_FP32` leaves out FP32 max (and FADD), `DDB_NO_BACKUP` leaves out the backup parent port, and `DDB_SIZE_PNR` selects 64 groups and 16 members.

## Layout

| Folder | Contents |
| --- | --- |
| rtl/ | SystemVerilog RTL, file list ddb_hub.f, Verilator lint waivers |
| include/ | ddb_regs.h, the register header for software |
| dv/ | testbenches, reference model, test list (tests.txt), generated test inputs and their scripts |
| doc/ | specification (interface.rst), microarchitecture, design review, test plan, protocol models |
| model/ | Murphi models of the tree protocol, the link replay and the engine pipeline |
| syn/ | OpenROAD flow configuration, constraints and the synthesis report script |

## Building and testing

The test command, which CI runs, is

```
make lint elab test
```

`make lint` runs Verilator `-Wall` and slang on every shipped build: the default, without FP32 (`DDB_NO_FP32`), without the backup parent (`DDB_NO_BACKUP`), with both left out, and the layout size of 64 groups and 16 members (`DDB_SIZE_PNR`). `make elab` reads every build with Yosys and fails on a latch, a combinational loop, an undriven or a multiply driven net. `make test` builds and runs the unit testbenches and the top-level runs marked `ci` in dv/tests.txt, with assertions on and Verilator's random initial state. `make test-full` runs every listed run. `make model` runs the protocol models (needs rumur). `make synth` synthesizes the full default build with the OpenROAD flow for ASAP7 and reports cells and slow-corner slack.

## Measured results

| Figure | Measured | Target | Make target |
| --- | --- | --- | --- |
| Arrivals per cycle, one hub, root of 8 groups of 8 members | 0.485 | at least 0.45 | `make throughput` |
| Standard cells of the default build, SRAM excluded | 98,300 | at most 60,000 | `make synth` |
| Worst setup slack at the slow corner, after synthesis, without wires | +1,242 ps | at least 0 ps at 3,000 ps | `make synth` |
| Link streaming rate, one direction | one flit per 4.0 cycles | one flit per 4 cycles | `make unit` (link_streaming) |

The synthesis slack leaves out the paths from the reset synchronizer, because that net is unbuffered before placement. No layout has been run.

## Known issues

Each line is a missed target, a feature not yet built or a failing test, with its reason.

- Area: the default build synthesizes to 98,300 standard cells against a target of 60,000 (`make synth`). The links (about 9,700 cells each, 13,500 for the parent pair) and the member registers of the arrival port (about 25,000) are over their shares, because every stored bit needs a flop and a select cell in this library and the read multiplexers and fan-out buffering come on top.
- FADD: the FP32 adder and the fold sequencer are built and pass their own tests, but they are not wired into the hub, so a group configured with FADD is refused.
- Failover to the backup parent is not built. The route is set by software in REG_ROUTE, and fault bits 10 and 11 read 0.
- Reconfiguration is not built. QUIESCE is refused, so a group cannot be rewritten while its tree keeps running.
- No layout has been run (`make pnr` does not exist yet), and there are no formal proofs, coverage or mutant runs in CI yet.
