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
     - ddb_group_engine, ddb_engine_update, ddb_port_map
     - Read-modify-write pipeline on the group table with forwarding,
       counting, completion, deadlines, aborts and state changes
   * - Combine ALU
     - ddb_combine_alu, ddb_fp32_add
     - Integer, logical and FP32 max operators, and the two-stage FP32
       adder
   * - Fold sequencer
     - ddb_fold_seq
     - FADD local and top trees in four contexts on the shared adder
   * - Event scheduler
     - ddb_event_sched
     - Merges the event sources, holds output reservations and keeps the
       table cadence
   * - Release fan-out
     - ddb_release_fanout
     - Job queue, member release writes, child RELEASE and ABORT flits
   * - Link layer
     - ddb_link, ddb_link_pair, ddb_link_tx, ddb_link_rx, ddb_link_store,
       ddb_crc32
     - Bring-up, CRC, go-back-N replay, credits and link-down. One link per
       child port and one pair for the two parent ports.
   * - Timeout and abort
     - ddb_timeout
     - Tick, deadline scan and the link-fault sweep
   * - Failover
     - ddb_failover
     - Parent route decision after a loss of the route port (BACKUP_EN
       only)
   * - Reconfiguration
     - ddb_reconfig
     - Quiesce, drain, rewrite and re-enable of one group
   * - Wrappers
     - ddb_sram_sp, ddb_reset_sync
     - Group table RAM and the reset synchronizer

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
              |  |  | port map, ALU, fold sequencer  |      | table     |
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
       slot
   * - FADD local arrivals and child ARRIVEs to a group without a fold
       context
     - One fold context as well, from the grant until the job reaches the
       fold sequencer at S3

An up job is written straight into the replay buffer of the current parent
route, which is also that link's transmit queue. A link that is not ACTIVE
takes and drops whatever it is given, so the up reservation must not hold an
event back while the parent route is down. When an FADD episode completes,
its up or down reservation stays taken until the fold sequencer hands its
output on, and is then returned.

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

Only the parent port on the route carries sequenced traffic, because the
other one drops and refuses sequenced flits. The forced check is granted ahead of
every other source. While a sweep runs it takes the checker's place, so
checks pause until it ends. At most eight parent grants precede each
round-robin grant and at most six other round-robin sources are ahead of a
waiting one, so an eligible round-robin source is granted within 63 grants,
not counting forced checks (at most one in 33 slots).

The scheduler keeps one bit per group that is set when the group's operator
is FADD. It is written from the engine's command responses. A CMD_WRITE that
sets FADD counts as FADD while it is in flight, so that an older response to
the same group cannot clear the bit for one slot. With FP32_EN set, the
scheduler holds an event in these cases:

* its group has a fold context with a finished sum, or a completing fold job
  at S3, so that nothing overtakes the fold's output,
* the event granted two cycles earlier is on the same group, and that group
  has a fold context or that event reserved one, because a context it opens
  is not visible yet,
* the event is a check or a sweep visit behind an event on its own group
  granted two cycles earlier, because that event can be the only source of
  its episode and complete it before the fold holds a context.

Because of the last hold a forced check can wait one more slot, so
SCAN_GAP_MAX is SCAN_FORCE_CYCLES + 4 (68 cycles) and PRESCALE_MIN is taken
from it.

The scheduler also counts the open FADD episodes, which are the contexts
without a finished sum plus the local arrivals on their way to open one. At
FOLD_CTX - 1 (3), a local FADD arrival to a group without a context is still
granted, with a flag that makes the engine refuse it with OUT_REF_FOLD after
every other refusal reason. The arrival queue is therefore never held up by
the limit. A child ARRIVE needs only a free context, so the fourth context
remains for child ARRIVEs that complete a group without local members.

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
have no reset.

Result writes go through one write stage, and every write lands in the
result register one cycle after the park or release that makes it. There are
two write buses, because a park and a release can meet in one cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Bus
     - Writes
   * - Single-member bus
     - The parked operand of an accepted arrival
   * - Episode bus
     - Episode results from the fan-out, to every matching member at once,
       and fold node values, one member at a time

Each result bit selects one of the two buses or keeps its value. A read in
the cycle after a write takes the staged value, so the stage is not visible
at the AXI port. A park cannot wait, because the W beat is already accepted,
and the fold adder cannot stall. Fold writes therefore take the episode bus
and the fan-out waits a cycle while the fold writes.

Fold reads use the result-read multiplexer. In a cycle in which the fold
reads, the AXI read address is not accepted, so an AXI read is still sampled
in the cycle in which its address is accepted.

Fold sequencer
==============

ddb_fold_seq has FOLD_CTX (4) contexts, one per FADD group with fold work,
and one two-stage FP32 adder (ddb_fp32_add) shared by all of them. The engine
hands it a fold_job_t at S3 for every counted FADD member operand and for the
completion of an episode. The first job of a group takes a free context,
which is released when the context's output leaves or when an abort of the
group cancels it.

The member tree is folded as members are counted. Each context keeps one
toggle bit per tree node. The first input of a node sets the toggle and
stays in the result register where it already is. The second input reads
that value through the result-read multiplexer, is added to it, and the sum
is written to the result register of the node's lowest present member. The
sum then becomes the input of the next node up, and levels whose other half
has no member in member_mask are passed without an add. Leaves that cannot
get the read port or the adder at once wait in a four-entry leaf queue.
Member adds have a fixed adder slot, and the top trees of all contexts share
the others.

Child partials are parked in the entry, children 0 and 1 in acc[31:0] and
acc[63:32], children 2 and 3 in park[31:0] and park[63:32]. At completion
the context finishes the local sum L and evaluates ((L + C0) + (C1 + C2)) +
C3, skipping absent inputs because -0 is an exact identity. A lone NaN that
reaches the output without an add is replaced by FP_QNAN there. Finished
sums leave in completion order, as an ARRIVE to the parent route or as a
down job, on the reservations taken by the completing event. An ARRIVE whose
parent link was down at completion is dropped, as the engine drops its own.

After the last input, 14 cycles remain at a 64-member hub without children
when a member is last, and 7 when the last input is a child.

Link datapath
=============

Each link has a transmit side, a receive side and its own CRC. The replay
buffer has REPLAY_DEPTH (8) entries and is also the transmit queue,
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

Link stores
===========

The replay and receive buffers are built from ddb_link_store. An entry is
82 bits wide (operand [31:0], operand [63:32] and an 18-bit header of
type, group, sense, epoch and op) in three lanes. Sequence number, ack and
credit stay with the link. Only ARRIVE, RELEASE and ABORT are stored, so the
type takes two bits.

The write selects are one-hot per row and lane and are registered, each with
its own inverted copy, so that every stored bit costs one and-or cell. A
write therefore lands one cycle after it is requested. The read row is
one-hot and comes from the caller's registers, which keeps the read
multiplexer an and-or tree as well. The receive store is written a lane per
received beat. A new flit can start from its entry in the cycle after the
entry is written, and it reads only operand [31:0] then.

One consequence is visible on the wire. When an acknowledgment frees the
entry of a flit that is still being replayed and the source refills the
entry at once, beat 1 of that flit can carry the new operand. The far end
drops the flit as a duplicate either way.

Parent pair
===========

ddb_link_pair holds the link state of the parent and backup parent ports and
one replay store and one receive store, which only the port on the route
uses. This saves about 3,600 cells. The other port keeps training and can be
ACTIVE, but it sends only TRAIN, NULL and NAK and answers a sequenced flit
with NAK. A port that loses the route is retrained, because its entries in
the shared stores now belong to the other port.

Note that the pair has an open finding. If the port off the route is ACTIVE
and a sequenced flit reaches it across a route change, the flit can be
committed with lanes it never wrote. This is listed as a known issue.

Failover
========

ddb_failover holds the route. A link-down pulse of the port that carries the
route sets a pending decision. The decision is taken once that port's fault
has cleared, which is when the link-fault sweep covering the loss has
finished and its last event has left the engine. The route is kept until
then because the port map finds the groups to abort through the current
route, and the sweep would abort none if the route had already moved.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - At the decision
     - Result
   * - Route on port 4 and port 5 ACTIVE
     - Route to port 5, failover pulse (REG_FAULT bit 10)
   * - Any other case
     - Route kept, route-lost pulse (REG_FAULT bit 11)

The pulses are registered, so the fault bits are set one cycle after the
decision. A REG_ROUTE write sets the route from the next cycle, clears a
pending decision and suppresses a report due in the same cycle. Child ports
have their own sweeps and never reach the unit. With BACKUP_EN at 0 the unit
is left out and the route is tied to port 4.

Reconfiguration
===============

ddb_reconfig sits on the command path between ddb_csr and the scheduler's
command source, which it shares with the drain. It passes one command at a
time to the engine and routes the answer back to the register block, except
for its own drain event and its repeats, whose answers it keeps. Every
quiesce in progress holds one of four slots, with its group, child_mask and
root bit and one of the states WAIT (for a release), READY (QUIESCING, not
yet draining) and DRAIN. A software CMD_QUIESCE takes a free slot and is
held on the command path while none is free. A CMD_QUIESCE of a group that
already holds a slot is answered OKAY by the unit without an engine slot,
because the engine takes a quiesce of a QUIESCING group as the end of its
drain.

The engine executes CMD_QUIESCE on an ACTIVE group. An episode whose counter
is not zero, or a group with no sources at all, is aborted with cause
RECONFIG as for any other abort, and the group is written QUIESCING. An
ABORTED group is written QUIESCING with no abort. A non-root group whose
counter is zero waits for its release, so the engine refuses the command and
leaves the entry as it is. The unit answers software OKAY for such a refusal
of an ACTIVE group and keeps the slot in WAIT. Once the retry timer has run
32 cycles, and no software command or drain event wants the command path,
the unit repeats the quiesce of the next slot in WAIT. A repeat that the
engine accepts moves the slot to READY, and one refused with the group
neither ACTIVE nor ABORTED frees it. When no drain runs, the lowest READY
slot starts one. The unit takes the group's map from the slot (child_mask,
and the parent port of the current route for a non-root group) and drains
in these steps.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Step
     - Waits until
   * - Fold
     - No fold context still holds the group. The abort's mark cancels them,
       and the scheduler holds a quiesce while the group has a finished sum
       on its way out.
   * - Jobs
     - Every job in the fan-out queue at the start of the step has left. The
       queue is in order, so these jobs are gone once the queue holds no
       more jobs than were pushed after the start.
   * - Links
     - Every flit in the replay buffer of each port of the map at the start
       of the step has been acknowledged, counted the same way from tx_free
       and the accepted flits. A port that leaves ACTIVE at any time during
       the drain counts as drained, because going down or retraining drops
       its replay buffer.
   * - Issue
     - The drain event, a CMD_QUIESCE on the QUIESCING group, has been
       granted and answered. The engine writes QUIESCED.

The steps run one after another so that the links are sampled only after
the group's last jobs have handed their flits to the child links. The drain
costs about one link round trip, 32 cycles on a link with 8-cycle PHY
models. REG_STATUS bit 3 is set while any slot is in use. The fold step
reads fold_ctx_valid and fold_ctx_group only, so it can follow a change of
the fold sequencer's context outputs without touching the other steps.

Timeout and sweep
=================

ddb_timeout divides the clock by REG_PRESCALE into the 12-bit tick and walks
the group indices for the checks. A link-down pulse sets that port's fault and
starts a sweep over every group. A pulse during a sweep reloads its count so
that every group is visited after the newest pulse. The faults of the swept
ports clear four cycles after the last sweep grant, when that event has left
the engine. The top level holds a faulted port down until then, and
REG_STATUS bit 2 shows the sweep over the same time.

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

When every leaf completes in the same cycle, the four ARRIVEs at a mid hub
and the four at the root queue for the engine, and the last of each waits
three slots (6 cycles). That gives 94 cycles for the operators other than
FADD.

The budget allowed FADD 12 cycles at the leaf and 6 at each of the mid hub
and the root on the way up, which gave 106, and 118 when every leaf completes
in the same cycle. As built, the fold takes longer than that (see `Fold
sequencer`_). The margin of FADD under the bound of
120 is therefore smaller than budgeted. A 10-cycle turnaround
would cut it further (DR-21).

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
