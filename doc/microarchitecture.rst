========================================
Downdraft-BRN hub microarchitecture
========================================

The hub turns every arrival, received flit, timeout check, link-fault visit
and group command into an event. The event scheduler grants one event every
second cycle to the group engine. The engine reads the group's entry from the
single-port group table, applies the event with the combine ALU, writes the
entry back and emits at most one up job towards the parent and one down job
towards the children and the local members. The release fan-out turns a down
job into member register writes, wake lines and child flits. One link per
port carries the flits to and from the PHY.

The whole hub runs on ``clk_i``. The PHY delivers and takes its beats on
that clock, so the hub has no clock domain crossing. The external behaviour is
specified in the interface document, which this one does not repeat.

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - Unit
     - Modules
     - Role
   * - Package and configuration
     - ddb_pkg, ddb_csr
     - Types and build parameters, AXI4-Lite registers, group commands,
       fault status and interrupt
   * - Arrival port
     - ddb_arrival_port, ddb_member_regs
     - AXI4 decode, outstanding writes, the queue of arrivals waiting for a
       grant, member status, result registers and wake lines
   * - Group engine
     - ddb_group_engine, ddb_port_map
     - Read-modify-write pipeline on the group table with forwarding,
       counting, completion, deadlines, aborts and state changes
   * - Combine ALU
     - ddb_combine_alu, ddb_fp32_add
     - Integer, logical and FP32 max operators. The FP32 adder and the fold
       sequencer serve FADD.
   * - Event scheduler
     - ddb_event_sched
     - Merges the event sources, holds output reservations and keeps the
       table cadence
   * - Release fan-out
     - ddb_release_fanout
     - Job queue, member release writes, child RELEASE and ABORT flits
   * - Link layer
     - ddb_link, ddb_link_tx, ddb_link_rx, ddb_crc32
     - Bring-up, CRC, go-back-N replay, credits and link-down, one per port
   * - Timeout and abort
     - ddb_timeout
     - Tick, deadline scan and the link-fault sweep
   * - Failover
     - ddb_failover
     - Parent route switch on loss of the primary parent (BACKUP_EN only)
   * - Reconfiguration
     - ddb_reconfig
     - Quiesce, drain, rewrite and re-enable of one group
   * - Wrappers
     - ddb_sram_sp, ddb_reset_sync
     - Group table RAM and the reset synchronizer

The fold sequencer with FADD, failover and reconfiguration are not built yet.
Until they are, CMD_WRITE refuses OP_FADD, CMD_QUIESCE is refused, REG_ROUTE
is changed only by software, and the parent and backup ports each have their
own link stores.

Block diagram
=============

::

      AXI4 arrivals and reads             AXI4-Lite
              |                               |
      +-------v--------+              +-------v-------+
      | arrival port   |--> wake_o    | csr           |--> irq_o
      | member regs    |              | group command |
      +-------+--^-----+              +-------+--^----+
      arrivals|  |decisions, marks    commands|  |responses
              |  |                            |  |
      +-------v--+----------------------------v--+----+     +-----------+
      |               event scheduler                 |<----| timeout   |
      |  parent first, round robin, reservations      |     | scan and  |
      +----------------------+------------------------+     | sweep     |
              ^  ^           | one event per 2 cycles       +-----------+
     child rx |  | parent rx |
              |  |  +--------v-----------------------+      +-----------+
              |  |  | group engine  S0 S1 S2 S3      |<---->| group     |
              |  |  | port map, combine ALU          |      | table     |
              |  |  +--------+---------------+-------+      | 1 port    |
              |  |    up job |               | down job     +-----------+
              |  |  +--------v------+  +-----v------------+
              |  |  | parent route  |  | release fan-out  |--> member regs
              |  |  | link tx       |  | child link tx    |
              |  |  +-------+-------+  +-----+------------+
              |  |          |                |
      +-------+--+----------v----------------v-------------+
      |   links 0 to 5: rx buffer, replay buffer, CRC      |
      +------------------------+---------------------------+
                               |
                    PHY, 32 bits per port

Group table and engine
======================

The group table holds one entry_t per group (240 bits at full size) in one
256-bit word of a single-port RAM without a write mask. In the ASAP7 flow
ddb_sram_sp maps to fakeram7_256x256 in the full build and fakeram7_64x256 in
the pnr build. Every write is a full-entry write, so every change is a
read-modify-write through the engine, configuration commands included.

Reads are issued on even cycles and writes land on odd cycles, so each event
occupies one read slot and one write slot and the engine takes one event every
two cycles.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - S0
     - The scheduler grants the event and the table read is issued (even
       cycle).
   * - S1
     - Read data arrives. When the event in S3 writes the same group, its
       write register replaces the read data.
   * - S2
     - Combine. Rule checks, counting, completion, deadline arming and the
       abort and release transforms. The combine ALU is used here.
   * - S3
     - The entry is written (odd cycle). The outputs leave: arrival decision,
       abort mark, up job, down job, command response and the stale,
       protocol and timeout pulses.

An event read at S0 in cycle *t* + 2 sees the table before the write of the
event granted at *t*, which lands in *t* + 3. Forwarding from the S3 write
register covers exactly that case, and the event after it reads the written
table. Back-to-back events on one group therefore need no bubble, and each is
counted.

After reset the engine writes every entry DISABLED, one per write slot, and
accepts no event before that init sweep is done.

The port map is combinational. For an entry it gives the parent port of the
current route (none for a root group), the child ports and whether the map
uses a port whose fault sweep is still running. The engine aborts an ACTIVE
group with cause LINK when the map reports such a port.

Reservations
============

An event that can produce output is granted only while it holds a slot for
everything it can produce, so the units after the engine never stall it.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Event source
     - Reserves
   * - Parent ports (RELEASE, ABORT from above)
     - One fan-out job slot
   * - Local arrivals, child messages, timeout checks, sweep visits, group
       commands
     - One free replay entry of the parent route link and one fan-out job
       slot, and one fold slot for an FADD group once FADD is built

An up job is written straight into the replay buffer of the current parent
route, which is also that link's transmit queue. A link that is not ACTIVE
takes and drops whatever it is given, so the up reservation must not hold an
event back while the parent route is down. While a group has fold work
outstanding, the scheduler will hold every event on that group, so a group's
outputs leave in engine order and an abort never overtakes a release.

Event scheduler
===============

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Source
     - Event kind
     - Grant rule
   * - Parent ports 4 and 5
     - EV_MSG
     - First, at most eight grants in a row while another source waits
   * - Arrival queue
     - EV_ARRIVE
     - Round robin
   * - Child ports 0 to 3
     - EV_MSG
     - Round robin
   * - Link-fault sweep
     - EV_SWEEP
     - Round robin, ahead of the checks
   * - Group commands
     - EV_CMD
     - Round robin
   * - Timeout checks
     - EV_CHECK
     - Slots that no other source wants, and a forced slot after 64 cycles
       without one

Only one of the two parent ports carries sequenced traffic at a time, because
the port off the route is held down. The forced check is granted ahead of
every other source. While a sweep runs it takes the checker's place, so
checks pause until it ends. At most eight parent grants precede each
round-robin grant and at most six other round-robin sources are ahead of a
waiting one, so an eligible round-robin source is granted within 63 grants,
not counting forced checks (at most one in 33 slots).

Release fan-out
===============

The fan-out keeps DJ_DEPTH (4) jobs in order. A job's member write
(member_release_t) is issued once, in the first cycle the job is at the head
of the queue. Its child flits go out on every port of the job in the same
cycle, once all of those links have a free replay entry. A link that is not
ACTIVE accepts and drops its flit, so a down port never holds a job. The member
write matches the epoch, and for a release also the sense, of the counted
members, so a job that waits behind a slow child link cannot touch a member
that was counted after a re-arm.

Arrival port
============

The arrival port keeps 16 write slots in acceptance order for the B channel
and a queue of at most two arrivals waiting for an engine grant. An abort mark
sets the marked bit of every queued arrival to the group, the one entering
the queue in that cycle included. The member registers hold the status and
result of each member. The result registers are 4,096 flops at full size and
have no reset. The fold sequencer will read parked operands through the same
multiplexer that serves result reads.

Fold sequencer
==============

The fold sequencer is planned and not built. It will fold the local FADD tree
as operands arrive, keeping each finished node in the result register of the
node's lowest present member, and will park child partials in acc and park
of the entry. When the episode completes it finishes the local tree, evaluates
the small tree ((L + C0) + (C1 + C2)) + C3 and hands the job on. After the last
input at most six adder latencies remain at a 64-member hub without children,
and three at a hub whose last input is a child. The FP32 adder (ddb_fp32_add)
has a latency of two cycles. An abort cancels the group's outstanding fold
work.

Link datapath
=============

Each link has a transmit side, a receive side and its own CRC. The replay
buffer has REPLAY_DEPTH (8) entries of msg_t and is also the transmit queue,
so there is no separate egress FIFO. The receive buffer has RX_DEPTH (8)
entries. Eight entries cover the round trip of four beats, 8 PHY cycles each
way and the turnaround at both ends, which is about 32 cycles.

The transmitter builds each beat just in time. Beats 0 and 1 carry the
operand, beat 2 the header with ack and credit in its low bits, and beat 3 the
CRC, which is computed a beat per cycle as the beats go out. Ack and credit are
filled last, so that both loops close within 32 cycles and a streaming link
sends one flit every four cycles. The receiver hunts for the TRAIN marker
until it is aligned, checks the CRC a beat per cycle, checks the sequence
number and writes good in-order flits to the receive buffer.

Parent and backup stores
========================

Only one of the parent and backup parent ports carries sequenced traffic at a
time, and a route change discards the old route's queue. The two ports will
therefore share one replay store and one receive store while each keeps its
own link state. This saves about 3,600 cells. Until that step is done both
ports have full stores of their own.

Timeout and sweep
=================

ddb_timeout divides the clock by REG_PRESCALE into the 12-bit tick and walks
the group indices for the checks. A link-down pulse sets that port's fault and
starts a sweep over every group. A pulse during a sweep reloads its count so
that every group is visited after the newest pulse. The faults of the swept
ports clear four cycles after the last sweep grant, when that event has left
the engine. The top level holds a faulted port down until then.

Budgets
=======

Latency
-------

The path of the latency target is a leaf, a mid hub, the root, a mid hub and
a leaf. Each stage below is a budget for the design, and the sum is checked
by the latency test.

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Segment
     - Work
     - Cycles
   * - Leaf, last W beat to first transmitted beat
     - Queue 1, grant and S0 1, S1 to S3 3, replay write 1, beat build 2
     - 8
   * - Hop (four per path)
     - 3 beats after the first, 8 cycles of PHY
     - 11
   * - Mid hub or root, last received beat to first transmitted beat (three
       per path)
     - Receive buffer 1, grant and S0 1, S1 to S3 3, replay or fan-out 1,
       beat build 2
     - 8
   * - Leaf, last received beat to wake line
     - Receive buffer 1, grant and S0 1, S1 to S3 3, member write 1
     - 6
   * - Path
     - 8 + 4 × 11 + 3 × 8 + 6
     - 82

FADD adds at most 12 cycles at the leaf and 6 at each of the mid hub and the
root on the way up, which gives 106. When every leaf completes in the same
cycle, the four ARRIVEs at a mid hub and the four at the root queue for the
engine, and the last of each waits three slots (6 cycles). That gives 94
cycles for the other operators and 118 for FADD, within the bound of 120.
A 10-cycle turnaround would bring FADD to 124 (DR-21).

Throughput
----------

The engine takes at most 0.5 events per cycle, so the target of 0.45 arrivals
per cycle needs 90 % of the slots. In the target's scenario the hub is the
root of every group and releases in the completing write, so each arrival
costs one slot. Result and status reads do not use the engine. Checks take
idle slots and at most one forced slot in 33, which leaves a ceiling of about
0.48 arrivals per cycle.

Area
----

ASAP7 in this flow has no enable flop and no mux cell, so a stored bit costs
about two cells. The budget for the default build is 60,000 standard cells,
SRAM excluded.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Unit
     - Cells
   * - Child links 0 to 3, about 4,700 each
     - 18,800
   * - Parent and backup links with shared stores
     - 6,200
   * - Arrival port with the result registers
     - 17,000
   * - Group engine and port map
     - 6,000
   * - Combine ALU with the FP32 adder
     - 5,000
   * - Scheduler, fan-out, registers, timeout, failover, reconfiguration
     - 6,000
   * - Total
     - 59,000

Without the shared parent stores the six links come to about 28,600 cells,
which leaves no room. The design is synthesized early with a cell count per
unit, so that long paths and overruns are found before the units grow.
