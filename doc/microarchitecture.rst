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
       grant, member state, result rows and wake lines
   * - Group engine
     - ddb_group_engine, ddb_engine_update, ddb_port_map
     - Read-modify-write pipeline on the group table with forwarding,
       counting, completion, deadlines, aborts and state changes
   * - Combine ALU
     - ddb_combine_alu, ddb_fp32_add
     - Integer and logical operators, the FP32, bfloat16 and binary16
       maxima, and the two-stage adder of the three sums
   * - Fold sequencer
     - ddb_fold_seq, ddb_fold_top
     - Member tree of FADD, BADD and HADD folded in the fold rows of the
       result and fold table, and the top tree of the completed episode, on
       the shared adder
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
       abort and release transforms. The combine ALU is used here. An early
       message takes its operand and its link's decision here.
   * - S3
     - The entry is written (odd cycle). The outputs leave: arrival decision,
       abort mark, up job, down job, command response and the stale,
       protocol and timeout pulses. A killed message writes and sends
       nothing.

An event read at S0 in cycle *t* + 2 sees the table before the write of the
event granted at *t*, which lands in *t* + 3. Forwarding from the S3 write
register covers exactly that case, and the event after it reads the written
table. Back-to-back events on one group therefore need no bubble, and each is
counted.

After reset the engine writes every entry DISABLED, one per write slot, and
accepts no event before that init sweep is done.

Events
------

An event (event_t) has a kind, a group, a port, the early flag, a control
field and one 64-bit payload. The control field holds one of three structs,
chosen by the kind. Sweep visits and timeout checks use neither the control
field nor the payload.

.. list-table::
   :header-rows: 1
   :widths: 16 20 64

   * - Kind
     - Control field
     - Contents
   * - EV_ARRIVE
     - ev_arrival_t
     - Member index, tenant, wait flag, abort mark, response tag and the
       fold bit of the group (fold), set when its operator is FADD, BADD or
       HADD. The payload is the operand.
   * - EV_MSG
     - ev_msg_t
     - Flit type, sense, epoch, the fold format of the flit's operator
       (fmt, two bits) and a flag for a group index at or above NUM_GROUPS.
       The payload is the operand.
   * - EV_CMD
     - ev_cmd_t
     - Command code and every group configuration field except the member
       mask. The payload is the member mask.

A group whose operator is FADD, BADD or HADD is a fold group. The group
field is GROUP_W bits wide. A flit's group field is 8 bits, so the scheduler
keeps the out-of-range flag for the engine, which counts such a flit as a
protocol error. The arrival port leaves the fold bit at 0 and the scheduler
fills it in at the grant (see `Event scheduler`_). At S2 the engine asserts
that an arrival's fold bit is set exactly when the entry's operator has a
fold format.

The scheduler registers only the granted event, and the engine's S2 register
holds the same form. The S2 and S3 data registers have no load enable,
because each stage's data is used only in the cycle its valid bit is set and
the event stays on ``ev_o`` until the next grant. The checks of
ddb_engine_update are qualified by the S2 valid bit for that reason.

A received ARRIVE with the current epoch is checked in the order of the
interface document: the sender in child_mask, the state, the operator, a
fault on the group's ports, then the sense and a repeat. The operator check
compares the flit's fmt with op_fold_fmt of the entry's operator, so two
operators without a fold format always match. A mismatch aborts the group as
an ARRIVE to a group that is not ACTIVE does, with the ABORT sent to every
child in child_mask including the sender and up for a non-root group, and it
also raises the protocol error pulse.

Early messages
--------------

A link can offer a sequenced flit as soon as its header beat has arrived, with
``rx_early`` set for that port. The scheduler grants such a head like any
other (see `Event scheduler`_) and the event enters the engine with
``event_t.early`` set, carrying type, fold format, group, sense and epoch
from the header and no valid payload. The link decides the flit
RX_EARLY_LAG (3) cycles after the pop, which is the event's S2. In that
cycle the link raises ``rx_commit`` when the flit has arrived whole with a
good CRC, and its receive head then carries the full operand.

.. list-table::
   :header-rows: 1
   :widths: 22 20 18 40

   * - Port
     - Module
     - Width
     - Use
   * - ``rx_early_i``
     - ddb_event_sched
     - NUM_PORTS
     - Qualifies ``rx_valid_i``: the head is offered on its header
   * - ``rx_operand_i``
     - ddb_group_engine
     - NUM_PORTS × 64
     - Operand of each port's receive head (``rx_msg[port].operand``)
   * - ``rx_commit_i``
     - ddb_group_engine
     - NUM_PORTS
     - Decision of a claimed flit, sampled at S2 of an early message only

At S1 the engine registers a one-hot select of the early message's port, so
at S2 the operand path is the link's head register, an and-or port select and
the ALU into the S3 registers. The combine, the parking of a fold group's
child partials and a parent's RELEASE result all use this operand in place
of the event's payload. The commit bit reaches only the S3 enable flops and
never the 64-bit data.

An early message whose commit is low is killed. Its S3 performs no table
write, and with no write the write register is not forwarded, so the next
event on the group reads the table as it was before the killed message. It
also emits no arrival decision, abort mark, up job, down job, fold job or
stale, protocol or timeout pulse. Its up and down slots are returned at S3
exactly as for an event that produced no output, and its fold reservations
lapse because no job reaches the fold sequencer. The link keeps the flit and
offers it again as an ordinary head once it is whole, or drops it and has it
replayed when the CRC failed, so every message is applied exactly once. A
corrupt header beat can name the wrong group or type. The engine then reads
the wrong entry and the message is killed before it changes anything.

Only EV_MSG events can be early, and the engine ignores the flag on any
other kind.

The port map is combinational. For an entry it gives the parent port of the
current route (none for a root group), the child ports and whether the map
uses a port whose fault sweep is still running. The engine aborts an ACTIVE
group with cause LINK when the map reports such a port. It does the same
when a source completes a non-root group whose ARRIVE cannot leave, because
the event holds no up reservation (the route was not ACTIVE at the grant) or
the route port is not ACTIVE in S1. The source is counted, and the work item
of a fold group's member and the completion are not handed to the fold.

Count report and NULL holds
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - Port
     - Width
     - Use
   * - ``report_group_o``
     - GROUP_W
     - Group of the latest event that wrote the table, loaded at the end of
       its S2
   * - ``report_missing_o``
     - MISSING_W (2)
     - That event's count of missing sources after it, clamped to 3, for the
       scheduler's predictions (see `Event scheduler`_)
   * - ``read_missing_o``
     - MISSING_W (2)
     - The count read by the event in S1, forwarding included, clamped to 3
   * - ``ev_open_i``
     - 1
     - The scheduler knows that the event cannot complete its group
   * - ``parent_hold_o``
     - 1
     - An event in S0 to S3 will, or may yet, send a message to the parent
       route
   * - ``child_hold_o``
     - NUM_CHILDREN
     - An event in S0 to S3 will, or may yet, send a message on the child
       port

A killed early message writes nothing and leaves the report as it was. The
engine asserts that every write at S3 is the reported event.

The hold bits keep the links from starting a NULL flit ahead of a message
that the engine hands on in S3. A port is held from S2 for the message that
the update has decided to send, and in S3 while it leaves. An ARRIVE or a
RELEASE needs the port held from S0 (see `NULL hold`_), so events that may
send one also hold in S0 and S1. These are an arrival or child ARRIVE that
the scheduler does not know to be open (``ev_open_i``), and a RELEASE from
the parent. In S0 such an arrival holds the parent bit when it has an up
reservation and, like the RELEASE, every child bit, because the entry has
not been read yet. In S1 it holds on only if the count read is 1, the parent
bit for a non-root group and child_mask for a root group, and the RELEASE
holds child_mask. Timeout checks, sweep visits, commands, parent ABORTs and
arrivals known to be open hold nothing before their decision, so an ABORT is
held for one cycle before S3. From the cycle after S3 the fold or the
fan-out holds the port. The engine asserts that every ARRIVE it sends, every
RELEASE job and every completion handed to the fold had its port held in
each of the three cycles before.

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
   * - Local arrivals with the fold bit of their group set
     - One fold work item as well, and the completion entry unless the
       count report shows that the arrival cannot complete the episode
   * - Child ARRIVEs whose flit carries a fold format
     - The completion entry as well, unless the count report shows that the
       ARRIVE cannot complete the episode

An up job is written straight into the replay buffer of the current parent
route, which is also that link's transmit queue. A link that is not ACTIVE
takes and drops whatever it is given, so the up reservation must not hold an
event back while the parent route is down. The fold reservations last from
the grant until the job reaches the fold sequencer at S3. In S3 a job that
does not complete its episode gives its completion entry back at once. How
the scheduler tells that a source cannot complete its episode is given under
`Event scheduler`_, and the scheduler asserts that every completing job
reserved its entry. When an episode of a fold group completes, its up or
down reservation stays taken until the fold sequencer hands its output on,
and is then returned. A killed early message holds the reservations of its
source until S3 and returns all of them there.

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

The scheduler keeps one fold bit per group, set when the operator of the
group's last accepted CMD_WRITE is FADD, BADD or HADD. The bits are stored
in rows of 16, and each row is written through its own clock gate (16 rows
at full size). The array has a single read port, at the group of the arrival
at the head of the arrival queue, and the value read at the grant travels in
the event. An accepted CMD_WRITE is written into the array in the cycle
after its response, which is never a grant slot, through the same read port:
the row is read, its bit replaced and the row written back. A CMD_WRITE can
still be refused by the engine, so while a CMD_WRITE to the same group is
between its grant and its response the arrival is not granted. The bit it
then reads is exact, which the engine checks. A child ARRIVE's fold bit is
set when its receive store kept a fold format (FP32, bfloat16 or binary16)
for it.

The engine reports the group and the count of the latest event that wrote
the table, clamped to 3 (``report_group_o`` and ``report_missing_o``). The
report is registered from S2, so in a grant slot it covers every event
granted four or more cycles earlier. Only a write changes a count, so the
report stays exact for its group until the next write, whichever events pass
in between. An event granted two cycles earlier is in its S1 in the grant
slot, and the engine gives the count it read there (``read_missing_o``),
straight from the table output and the forwarding. The scheduler makes two
predictions from them.

* The latest grant cannot have completed its group when it is not an arrival
  or a child ARRIVE, or when it was granted two cycles earlier and read a
  count of 2 or more.
* A source cannot complete its group when the latest grant is of the same
  group and either is a counting grant two cycles earlier that read 3 or
  more, or is four or more cycles old and the report is of that group with a
  count of 2 or more. Such a source reserves no completion entry, and the
  scheduler tells the engine so with the grant (``ev_open_o``).

Four child ARRIVEs of one fold group that arrive together are therefore
granted at *t*, *t* + 2, *t* + 4 and *t* + 6, whatever group the engine's
latest write was to. Only the last of them reserves the completion entry,
and the first as well when the latest write was to another group.

With FP32_EN set, the scheduler holds an event in these cases:

* its group has a completion in the fold sequencer, or a completing fold job
  at S3, so that nothing overtakes the fold's output. Completion entries and
  completing jobs exist only for fold groups, so no operator is looked up.
  A completing job always finds an entry free, so each entry's group is
  matched, with the job's group in place of a free entry's,
* the event is behind a local arrival or child ARRIVE with the fold bit set,
  granted two cycles earlier on the same group, which may complete a fold
  episode before the sequencer shows the completion. Every kind of event
  waits, whatever its own fold bit. Only an event with the fold bit can
  complete a fold group, because a local arrival carries the group's own
  bit and a child ARRIVE without it aborts the group for its operator, so
  the bit of the earlier event tells whether the group may be a fold group.
  The hold therefore also covers an integer child ARRIVE and a child ARRIVE
  of another fold format, which abort a fold group for its operator, and an
  arrival from a member outside the group. The hold is the default and is
  released only when the first prediction above shows that the earlier
  event cannot have completed the group (DR-35),
* the event is a local arrival and a CMD_WRITE to its group is in flight.

Work items never hold a group. Because of the second hold, arrivals of one
fold group whose count is not known are granted at most in every second
slot. Nothing waits behind an integer event, and a timeout check, a sweep
visit, a command or a message from the parent never completes a group, so
nothing waits behind it either.

Because of the hold behind an earlier event a forced check can wait one
more slot, so
SCAN_GAP_MAX is SCAN_FORCE_CYCLES + 4 (68 cycles) and PRESCALE_MIN is taken
from it.

A head offered early is arbitrated, held and reserved like any head of its
port, and the holds and the fold reservations use the group, type and fold
format of its header. The pop claims the flit. The scheduler then keeps the
port out of arbitration until the decision cycle has passed, with one
three-stage shift register per port, even though the link holds ``rx_valid``
low over the same cycles. The decision falls on a cycle without a grant, so
the port can be granted again in the next slot and a port that streams early
messages still gets every second slot.

Release fan-out
===============

The fan-out keeps DJ_DEPTH (4) jobs in order. A job's member write
(member_release_t) is offered from the first cycle the job is at the head of
the queue and is taken once, when the arrival port can write the result row.
Its child flits go out on every port of the job in the same
cycle, once all of those links have a free replay entry. A release that
arrives at an empty queue while those links have room sends its flits in the
cycle it arrives and then waits at the head for its member write only. A link that is not
ACTIVE accepts and drops its flit, so a down port never holds a job. The member
write matches the epoch, and for a release also the sense, of the counted
members, so a job that waits behind a slow child link cannot touch a member
that was counted after a re-arm. An ABORT job at the head waits, member
write and flits alike, while the fold sequencer holds work of its group
(DR-26). The abort's mark cancels that work in the cycle it leaves the
engine, so the wait is at most a cycle.

Every queued job whose child flits have not gone sets its ports in
``child_hold_o``, which holds back NULL flits on those ports (see `NULL
hold`_). The bit of each entry is found from the head and tail pointers.

Arrival port
============

The arrival port keeps 16 write slots in acceptance order for the B channel
and a queue of at most two arrivals waiting for an engine grant. The operand
of an accepted arrival waits only in that queue. The queue shifts the control
fields of its two entries, while the two operands are written through a clock
gate each and read in order through one-bit pointers, so that the operand
needs no shift multiplexer. An abort mark sets the marked bit of every queued
arrival to the group, the one entering the queue in that cycle included.

Member state
------------

ddb_member_regs keeps in per-member flops only the fields that a release,
an abort, a decision, a wake line or the row drop must see for every member
at once. Each group of fields is written through its own clock gate, so no
field has a hold multiplexer except the flags, which several events share.
The flags, the outcome and the episode are reset, and their gates are open
during reset so that the gated flops see a clock edge while reset is
asserted. The arrival fields, the tenant and the row are not reset. A read
shows the arrival fields and the tenant as 0 until the member's first
accepted arrival, which leaves it pending or with an outcome from then on,
and the row is used only while row valid is set.

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Fields
     - Bits
     - Written when
   * - pending, counted, wake, row valid
     - 4
     - An arrival is accepted or decided, a release or abort applies, or a
       read clears the wake line
   * - outcome
     - 4
     - The engine refuses the arrival, or a release or abort applies
   * - waiting, group
     - 9
     - An arrival is accepted
   * - tenant
     - 4
     - An arrival is accepted
   * - epoch, sense
     - 4
     - The engine counts the arrival
   * - row
     - 6
     - A release applies

That is 31 bits and five clock gates per member in the default build. The
tenant shares the gate of the arrival fields and is read only by the status
read. It costs 256 flops and four lanes of the read multiplexer, about 450
cells, and stays so that the status word keeps its fields. A release or abort
matches its members by group, epoch and, for a release, sense, so a job that
waited in the fan-out while the group was re-armed cannot touch a member
counted in the new episode (DR-34). The outcome is not cleared when an arrival is accepted. The status
read shows OUT_NONE while the member is pending, which is what the word held
before. A refusal and a release can apply to two members in one cycle, so
each member selects the refusal's or the release's outcome, and neither
waits for the other.

The port sees the member state through two narrow paths: the busy bit of the
member named by the W beat, and the view of the member at the head of the
read queue. The head's member index comes from a register that the port
loads with the member of the next cycle's head, so the one-hot read select
is decoded from a flop and no read takes an extra cycle. The only per-member
vectors that leave ddb_member_regs are the
wake lines and the members that a release or abort applied to, which the
fold sequencer needs to clear their fold rows. The state of a queued arrival
is checked by assertions where the engine decides it.

Result rows
-----------

A free mask of NUM_MEMBERS bits, all set at reset, tracks the result rows of
the table. A release with local members takes the lowest free row, writes
the result through the table's release write port and records the row in
every released member in the same cycle. The result goes from the fan-out to
the table directly, and the arrival port drives only the row. When the engine counts the arrival
of a member that holds a row, that row is compared with the row of every
other member, and it returns to the free mask if no other member holds it.
The engine counts at most one arrival per cycle, so one comparator bank
serves every member. A counted member holds no row, so when k members
release together at most NUM_MEMBERS - k rows are held and a free row always
exists. Assertions check this and that every row is either free or held,
never both.

Reads
-----

Read addresses enter a two-entry request queue. The oldest request is
sampled when the sample stage and the two-entry R buffer have room, and a
result read only in the cycle in which the table grants it the read port.
The sample stage holds the member's status and row-valid bit for the cycle
in which the table returns the row, and the beat then enters the R buffer.
The R buffer's two entries are written through a clock gate each and read in
order through one-bit pointers. Room is counted from registers only, so
RREADY never reaches the table's arbitration.

The row index that addresses the table is read from the member state in the
grant cycle itself, with no register in between, and the member drops its
row only when the engine counts its next arrival. A count in the grant cycle
therefore frees the row only after the table has taken the read's address,
and a release that takes the row in the next cycle writes it after the read
(DR-27, and the extra-cycle case of DR-38 does not arise).

The table's read grant depends on the fold sequencer's read request in the
same cycle, and it ends at the sample register. A granted result read leaves
the request queue in the next cycle, from the sample register, and the
request behind it is the head in that cycle, so reads keep their pace. A
read that found the member not pending clears the wake line in the cycle
after it is sampled, also from the sample register. A read of the same
member in that cycle is sampled with the wake bit already clear, so the
status word is the same as if the clear had been immediate, and only the
wake line falls a cycle later. No path from the engine, the fold sequencer
or the table reaches a member clock gate except through registers of the
engine and the fan-out and the table's write grant, which the fold
sequencer drives from registers.

Combine ALU
===========

ddb_combine_alu combines an operand into acc in S2 for every operator that
is not folded. It is combinational. FMAX, BMAX and HMAX share one compare
on a 32-bit word that holds the FP32 value as it is, or the 16-bit value in
its upper half ({x[15:0], 16'h0}), where a bfloat16 or binary16 value orders
exactly as it does in its own format. The word is mapped from sign and
magnitude onto an unsigned key, so one compare covers every sign and puts -0
below +0. Apart from that placement, only the NaN test and the canonical NaN
depend on the format. The binary16 NaN test looks at exponent bits 14:10 of
the operand, and the other two test the 8-bit exponent of the word. The
larger input is returned in the bits of its format with the bits above
cleared, and BMAX and HMAX take it from bits 31:16 of the word. Without
FP32_EN the maxima are left out and return 0.

Adder
-----

ddb_fp32_add is the one adder of the fold sequencer. It takes one add per
cycle and returns the sum two cycles later. The format travels with each add
through stage 1, so adds of different formats can be in flight together.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Port
     - Width
     - Use
   * - ``in_valid_i``
     - 1
     - An add is issued
   * - ``fmt_i``
     - fold_fmt_e (2)
     - Format of the add, FOLD_F32, FOLD_BF16 or FOLD_F16 (asserted)
   * - ``a_i``, ``b_i``
     - 32
     - Operands. A bfloat16 or binary16 value is taken from bits 15:0 and
       the bits above are ignored.
   * - ``tag_i``, ``tag_o``
     - TAG_W
     - Tag that comes back with the sum
   * - ``out_valid_o``
     - 1
     - The sum of the add issued two cycles earlier
   * - ``sum_o``
     - 32
     - Sum. A bfloat16 or binary16 sum is in bits 15:0 with bits 31:16 at 0.

Both narrow formats are placed in the FP32 fields and use the 24-bit
significand datapath. A bfloat16 value becomes FP32 by appending 16 zero
bits. A binary16 value keeps its own exponent bias of 15. Its exponent goes
into the low five bits of the 8-bit exponent field, with the three bits
above at 0, and its fraction into fraction bits 22:13. A subnormal of any
format takes exponent 1 without the hidden bit. Exponent 1 is then the
smallest normal exponent of all three formats, so the normalization shift,
which stops at exponent 1, leaves a subnormal sum unnormalized in each of
them. Such a sum is always exact. Infinities and NaNs are recognized at
exponent 31 for binary16 and at 255 for the other two.

The adder rounds each sum once, to nearest even at the LSB of its format.
The guard, round and sticky bits that the aligned sum keeps below the FP32
LSB hold enough of the exact sum for that in all three formats. The LSB is
bit 16 of the FP32 fraction for bfloat16, bit 13 for binary16 and bit 0 for
FP32. Guard is the bit below the LSB and sticky the OR of every bit below
the guard. For the narrow formats the fraction bits below the LSB are forced
to ones before the rounding increment, so that the one increment at bit 0
carries into the LSB. Packing then drops those bits. A sum whose exponent
reaches that of infinity in its format (255, or 31 for binary16) is returned
as infinity of its sign, and a rounding carry out of the fraction reaches
the same encoding. A NaN result is the canonical NaN of the format.

The operands are unpacked by one AND-OR level on the format, and the sum is
packed by a multiplexer on the format registered with stage 1. The shifters,
the significand adder and the rounding increment are shared, and only masks
and exponent constants depend on the format, so the adder keeps its two
stages.

Fold sequencer
==============

ddb_fold_seq keeps no per-group state. The partial sums of open episodes
of the fold operators (FADD, BADD and HADD) live in the fold rows of the
result and fold table, one 64-bit row per member slot, and every such group
can have an episode open at once. One two-stage adder (ddb_fp32_add) serves
all groups and formats, and one completion entry (ddb_fold_top) evaluates
the top tree of the episode that has completed.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Storage
     - Size
     - Contents
   * - Fold row (table)
     - 64 bits
     - Partial in bits 31:0 (bits 15:0 for bfloat16 and binary16, with
       31:16 at 0), the level at which its node meets its sibling in bits
       34:32 (6 for a finished local sum), episode tag (group, epoch,
       sense) above it
   * - Row valid
     - 1 bit per slot
     - The row holds a partial that waits for its sibling
   * - Work item slots
     - FOLD_ITEMS (3)
     - One finished node each, with its format, from its job to its last
       claim or delivery
   * - Completion entry
     - FOLD_DONE (1)
     - Tag, format, root, send, child mask, home row, the adds still to
       issue and three 32-bit value registers

The valid bits sit on one ddb_clock_gate per slot, and the work item slots
and the registers of the completion entry are loaded through clock gates as
well. A node is represented by the lowest member of the group inside it (its
home), so the rows of different groups never collide.

When the engine counts a member operand of a fold operator it hands the
sequencer a fold_job_t with the group's member mask and fold format (fmt,
never none). The sequencer computes the member's sibling path once, by
halving the mask around the member level by level: for every level, whether
the sibling subtree holds a member and the low bits of its lowest member.
The work item carries that path (21 bits at 64 members), and the mask is not
kept.

The work item and the completion entry take the format from the job, and
every add issued to the adder takes the format of its item or entry. A row
keeps no format, because a row whose tag matches belongs to the same
episode. For bfloat16 and binary16 the job's operand and the four parked
child partials enter with bits 31:16 cleared, so a value that passes up
without an add carries no stray bits.

A work item is a finished node. Its level is the lowest level at or above
its own whose sibling subtree holds a member, so levels with an empty
sibling subtree pass the value up unchanged (-0 is an exact identity). Every
job takes a free slot, and the item stays in that slot while it climbs the
tree. A decision stage takes one item per cycle, reads the sibling's row
when its valid bit is set, and hands the item to a check stage in the next
cycle. The read of a local sum for the completion entry goes first. After it
comes the node whose add was issued in the previous cycle, and then the
waiting item of the highest level. Both orders finish the work items that
are furthest on and free their slots, which the arrivals of a member burst
wait for. The check stage has four outcomes:

* The row holds the sibling node of this episode, that is, its tag matches
  and its level equals the item's level (DR-24). The add is issued, the
  sibling's valid bit is cleared and the slot moves to the merged node. The
  sum is commutative, so the operands need no order.
* The row was not read, or holds another node. The item writes its partial
  to its home row at its level, sets the row's valid bit and frees its slot.
* The item has no level left and the group's completion entry is open. The
  value is the local sum and goes to the entry.
* The item has no level left and no entry is open. The item writes the
  local sum to its home row at level 6.

The merged node of an add goes through the decision stage while its add is
in flight, so it reaches the check stage in the cycle its sum leaves the
adder, and a chain of adds issues one add every two cycles. A node that the
decision stage does not take then waits in its slot with its sum.

Decisions are serial and take effect on the valid bits at once. A claim in
the check stage is seen by the decision stage in the same cycle, so two
siblings that finish within the adder latency always meet: exactly one of
them writes and the other adds. A claim is written to the table in the cycle
it is made. When the table refuses the write, the valid bit is not set and
the item goes back to its slot and is decided again. A sibling decided in
that cycle then claims its own row, and the two meet when the refused item
reads it. A read that the table refuses is retried.

At completion the engine hands the sequencer the parked child partials
(children 0 and 1 in acc, 2 and 3 in park, each in the low bits of a 32-bit
half). The completion entry evaluates ((L + C0) + (C1 + C2)) + C3 with absent
leaves skipped. It keeps three value registers: the left value (C0, or -0 of
the format without child 0, then L + C0, the join and the result), the right
value (C1 + C2, or the one of them present) and C3. C1 + C2 is issued from
the job in the cycle the entry opens. A sum from the adder can be used in the
cycle it arrives. The local sum is read from the group's home row, with the
first priority in the decision stage, from the cycle the completion comes
until the read is granted, and the check stage takes it only at level 6. A
completion that counts a member itself skips this read, because its local sum
cannot be finished yet. When the row is not valid, or holds a lower level,
the local sum comes later from the decision stage. L + C0 is issued in the
cycle the local sum arrives. A top-tree add always takes the adder, and a
member add in the check stage in that cycle goes back to its slot and is
decided again, so the entry never waits for the adder. Without local members
and child 0 the join adds the right value to -0 of the format, which costs
one add. The finished sum is offered on the engine's free output cycles, with
its tag, format, child mask and value, and the hub forms the ARRIVE to the
parent route or the down job from them, on the reservations of the completing
event. Their op is fold_op of the format, which is the group's own operator
(OP_FADD, OP_BADD or OP_HADD). A lone NaN that reaches the output without an
add is replaced by the canonical NaN of the format (FP_QNAN, BF16_QNAN or
F16_QNAN).

An abort's mark cancels the group's work items, adds in flight and
completion entry in the same cycle. A cancelled completion returns its
output reservation. The sequencer answers two queries, from the release
fan-out and from the reconfiguration drain, with whether it holds any work
of a group.

The row valid bits are cleared by use and by clear_members_i, which carries
the members that a release or an abort applies to in the cycle the arrival
port applies it (rel_members_o). Every valid row belongs to a counted
member, so a partial never outlives its episode, even after the group's
3-bit epoch comes round again.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Fold figure
     - Bound
     - Measured
   * - After the fold job of the last input, last input a child, at most
       four top-tree leaves
     - 6
     - 6
   * - After the fold job of the last input, last input a child, five
       top-tree leaves
     - 7
     - 7
   * - Worst member burst, from the grant of the third last arrival, idle
       sequencer at the start of the last eight
     - 34
     - 34
   * - The same with work of earlier arrivals in the sequencer
     - 36
     - 36

The figures come from the fold unit testbench with FADD. The format does not
change the fold's schedule, so they hold for BADD and HADD as well. The
testbench's engine model grants an arrival in each engine slot with a free
work item, counting the items reserved by grants that have not reached the
sequencer, and hands the job to the sequencer 4 cycles after the grant, as
the scheduler and the engine do. Test burst_orders runs every order of the
last eight arrivals up to the symmetry of the tree from an idle sequencer,
and test burst runs 24 rounds per seed, half of them with the 64 arrivals
back to back and two thirds of them with members polling their results on
the table's read port. Each fold read or write that the table refuses adds
up to 2 cycles to the span. In the burst, the last member's job is followed
by up to 20 cycles of fold without table traffic (23 with polling reads),
and its arrival waits up to 14 cycles beyond its slot for a work item. The
span is the figure that matters for the leaf (interface, Per-hub
allowances), because the two waits trade against each other: the previous
order, the lowest level first with a margin for the node in the adder,
finished the last member's fold 2 to 4 cycles sooner and gave a span of 38.
A fourth work item, tried with that order, left the span at 41 to 42 cycles
with polling reads, because the one adder limits the burst.

With five top-tree leaves and a child last, three adds are in sequence after
the last input, and the local sum, which waits in its home row, is read
first, so 7 cycles is the least without a per-group register. The adds that
do not depend on the last child cannot be done earlier either, because the
child partials reach the sequencer only with the completion.

Link datapath
=============

Each link has a transmit side, a receive side and its own CRC. The replay
buffer has REPLAY_DEPTH (8) entries and is also the transmit queue,
so there is no separate egress FIFO. The receive buffer has RX_DEPTH (8)
entries. Eight entries cover the round trip of four beats, 8 PHY cycles each
way and the turnaround at both ends, which is about 32 cycles.

The transmitter builds each beat just in time. Beat 0 carries the header
and operand [7:0], beat 1 operand [39:8], beat 2 operand [63:40] with ack and
credit in its low bits, and beat 3 the CRC, which is computed a beat per
cycle as the beats go out. Ack and credit are filled last, so that both loops
close within 32 cycles and a streaming link sends one flit every four cycles.
The receiver hunts for the TRAIN marker until it is aligned and writes each
body beat straight into the receive-buffer entry at the write pointer. It
checks the type and sequence number on beat 0 and the CRC on beat 3, and a
good in-order flit is committed on beat 3, so that it is the buffer head in
the next cycle.

The transmitter's replay timer (replay_timer_q) counts while timer_run is
high, which needs carry (ACTIVE and, in a parent pair, on the route) and
either a sent flit outstanding or phy_stall, a beat held at the PHY with
``phy_tx_ready_i`` low. It restarts on progress, on every counted trigger
(attempt) and in every cycle in which timer_run is low, so a flit that waits
only for credit or a free entry runs no timer. An expiry or a NAK with a
flit still outstanding after the cycle's acknowledgment starts a replay.
An expiry during phy_stall (stall_expired) triggers even with nothing
outstanding, and then leaves the send pointer where it is but counts in
retry_q and REG_LINK_REPLAYS as a replay would. The retry count clears on
progress and on phy_progress, a beat taken by the PHY while nothing is
outstanding, and a trigger with retry_q at the retry limit raises
retry_exceeded_o, which takes the link down. A far end that acknowledges
every flit but holds its credits therefore never takes the link down, while
a PHY that takes no beat does. tx_timer_has_cause checks that the timer is
nonzero only after a cycle with timer_run, and tx_credit_wait_not_counted
that a trigger with nothing to replay is counted only during phy_stall.

The link itself connects the message ports of its stores. The replay store
is written from ``tx_msg_i``, the receive store from ``phy_rx_data_i``
through flit_beat_msg in the package, and ``rx_msg_o`` is the receive
store's read port. The transmitter and receiver see only the store indices,
the read rows and, for the transmitter, the replay store's output. A message
passed through a unit would cost a buffer per bit in the hierarchical
netlist.

CRC unit
--------

ddb_crc32 applies one step of zlib's CRC-32 per valid word, which keeps the
streaming rate of one flit every four cycles. The step is written as the
bitwise loop over the 32 bits of the state XOR the word, which synthesis
flattens into an XOR network of the fixed linear map. The same RTL is
simulated, proved (link_crc) and synthesized.

Early heads
-----------

The receiver offers a message before its flit is complete. When the receive
buffer is empty and beat 0 of an in-order ARRIVE, RELEASE or ABORT has
arrived on an ACTIVE port, it raises ``rx_valid_o`` and ``rx_early_o`` from
the next cycle on. ``rx_msg_o`` then shows the entry at the write pointer,
whose type, operator, group, sense and epoch are valid and whose operand is
not. The early head stays offered until beat 3 of its flit has arrived or it
is claimed.

A pop of an early head claims it. The decision cycle is RX_EARLY_LAG (3)
cycles after the pop, which is when the engine takes the operand.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cycle
     - Receiver
   * - Pop (c)
     - The claim is recorded and the early head is no longer offered.
   * - c+1 to c+3
     - ``rx_valid_o`` is low, so no other pop can reach the port.
   * - c+3 (decision)
     - ``rx_commit_o`` is high if the port has been ACTIVE since the pop
       and the buffer is not empty. The head is then the claimed flit,
       received whole with a good CRC and in order, ``rx_msg_o`` carries its
       full operand and the head is removed and its credit freed, as for a
       pop.
   * - c+4
     - Offers resume.

When ``rx_commit_o`` is low the claim lapses and the receiver forgets it. A
claimed flit that completes good later is committed to the buffer as usual
and offered as an ordinary head, never as an early one again. A claimed flit
with a bad CRC, including one whose header was corrupted, is dropped and
NAKed, and its replay is offered like any other flit. A link that goes down
before the decision cycle empties the buffer, so the claim lapses. A claimed
flit is therefore delivered exactly once, either by its commit or by a later
ordinary pop.

A claim made in the cycle after beat 0 commits when no beat of the flit is
delayed, because beat 3 arrives two cycles after the pop and the flit is the
head in the next cycle. A beat held back by ``phy_tx_ready_i`` at the sender
can delay beat 3 past the decision cycle, and the claim then lapses although
the flit is good. A pop of an ordinary head (``rx_early_o`` low) is
unchanged, and ``rx_commit_o`` is meaningless for it. In ddb_link_pair the
early, commit and valid outputs of both ports are masked in the cycle of a
route change, and a claim decided in that cycle lapses because the retrain
discards its flit.

ddb_link_rx checks these rules with assertions: no pop while a claim is
undecided, every claim decided RX_EARLY_LAG cycles after its pop, a commit
only in a decision cycle and only with a head in the buffer, and no write to
the head entry in the cycle of a commit. The link testbench checks the
commit, the lapses on a bad CRC, a bad header, delayed beats and a link
loss, and random claims against its scoreboard (``make unit``).

Each link takes two configuration inputs from ddb_csr. link_cfg_t is per
port and holds only enable and hold_down, the latter driven in ddb_hub from
the port's fault sweep. link_timing_t holds the replay timer, retry limit,
keep-alive and idle-down times, and one copy of it is wired to every link.

NULL hold
---------

A NULL that starts just before a message delays the message's first beat by
up to 3 cycles. Each link therefore takes ``null_hold_i``, which is high
while a message decided for the port is on its way through the hub. The
engine, the fold sequencer's completion entry (ddb_fold_top) and the release
fan-out each drive a ``parent_hold_o`` bit and a ``child_hold_o`` bit per
child port, as listed below. ddb_hub ORs them per port and wires the child
bits to the child links and the parent bit to ddb_link_pair, which applies
it to the routed port only. A unit raises a bit from the cycle it decides
the message until it hands the message on, and the next unit takes the hold
over in the cycle after. The engine may raise a bit a stage early for an
event that can still send nothing, which the overdue rule bounds.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Unit and stage
     - ``parent_hold_o``
     - ``child_hold_o``
   * - Engine, table read issued (s0)
     - An arrival or child ARRIVE not known to be open, with an up-job
       reservation
     - Every port, for such an arrival or child ARRIVE or a RELEASE from
       the parent
   * - Engine, table read (s1)
     - As s0, if the count read is 1 and the entry is not a root
     - child_mask, for such an arrival or child ARRIVE whose count read is
       1 at a root, or a RELEASE from the parent
   * - Engine, combine (s2)
     - The ARRIVE or ABORT that S3 will send, or a completion that goes to
       the fold and will send up
     - The ports of the down job that S3 will send, or child_mask of a root
       completion that goes to the fold
   * - Engine, write (s3)
     - An up message leaves, or a completion that will send up goes to the
       fold
     - The ports of the down job, or child_mask of a root completion that
       goes to the fold
   * - Fold completion entry
     - The sum is near (below), the entry is not a root and will send its
       ARRIVE
     - The sum is near and the entry is a root, its children
   * - Release fan-out
     - Never
     - The ports of every queued job whose child flits have not gone

The completion entry's sum is near once the rest of the fold is a fixed run
of steps: the local sum has reached the entry, a fetch is pending or finds
the local sum in its row, a work item of the episode holds the local sum at
LEVEL_DONE, or the check stage issues the add that merges to LEVEL_DONE.
ddb_fold_seq drives the last three as ``local_near_i``. The hold then begins
at most 8 cycles before the offer and never for the whole member fold.

The transmitter registers the hold (null_hold_q), so it takes effect one
cycle after ``null_hold_i`` and stays off the beat and CRC path. A NULL can
therefore start in the first cycle of a hold, and it keeps the wire for four
beats. A message handed to the link 3 cycles after that still starts on
time, so the register costs no latency when the hold leads the hand-off by
NULL_HOLD_LEAD (3) cycles. The registered hold is cleared whenever the port
holds no credit or no free replay entry for a new flit, is not on the route,
or has not received a good non-TRAIN flit since it came up on a TRAIN,
because the message then cannot go when it arrives and the NULL must not
wait for it. A 4-bit counter (owed_age_q) counts the cycles in which a NULL
has been owed, for an ack, a credit or a keep-alive, since the last tail beat
was loaded, and the hold is cleared in the cycle it reaches NULL_HOLD_MAX.
One counter serves all three because the message that ends the hold carries
the ack and credit and restarts the keep-alive count. The credits of DR-10's
case therefore flow as before, and in DR-36's case the leaf, whose ARRIVE
waits for credit at a replaying mid hub, is not held and sends its
keep-alive on time, so the mid hub keeps the link up.

ddb_link_tx asserts that a NULL starts under the hold only when it is
overdue, and that an overdue NULL or keep-alive starts as soon as the port
is free. ddb_hub asserts, for each source where it hands its message on,
that every ARRIVE and RELEASE found its port held in each of the
NULL_HOLD_LEAD cycles before (a_engine_up_lead, a_fold_up_lead,
a_engine_dj_lead, a_fold_dj_lead, a_fanout_lead), and that every message,
an ABORT included, found it held in the cycle before. An ABORT is decided
only in the engine's S2, one cycle before it is handed on, and can meet a
NULL. The fold testbench checks the fold's share of the lead at every offer
(test hold), and the link testbench covers the hold with these tests.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Case
   * - link_both_saturated_hold
     - DR-10's case with both ends holding throughout, then sparse traffic
       in which each end must hold an acknowledgment NULL
   * - link_hold_credit_blocked
     - A message blocked for credit with both ends holding for three
       idle-down times, at the reset REG_RETRY_LIMIT
   * - link_hold_overdue
     - A message after an owed acknowledgment leaves first, and an
       acknowledgment that no message takes is sent exactly NULL_HOLD_MAX
       cycles late
   * - link_hold_keepalive
     - An idle end under the hold sends its keep-alive exactly
       NULL_HOLD_MAX cycles late, with the far end's REG_IDLE_DOWN at
       REG_KEEPALIVE + NULL_HOLD_MAX + 1, and a message offered while the
       keep-alive is held leaves with no NULL ahead of it
   * - link_hold_lead
     - A hold raised in the cycle a NULL falls due, with the message handed
       on 3 cycles later (no delay) and 2 cycles later (one cycle late)
   * - link_hold_keepalive_blocked
     - DR-36's case: a message blocked for credit under the hold, with the
       keep-alive sent every REG_KEEPALIVE + 1 cycles for ten idle-down
       times of REG_KEEPALIVE + 2, at the reset REG_RETRY_LIMIT

Link stores
===========

The replay and receive buffers are built from ddb_link_store. An entry holds
80 bits in three lanes, one per body beat.

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Lane
     - Bits
     - Contents
   * - Header
     - 24
     - Type (2), fold format (2), group (8), sense (1), epoch (3) and
       operand [7:0]
   * - Middle
     - 32
     - Operand [39:8]
   * - Tail
     - 24
     - Operand [63:40]

Only ARRIVE, RELEASE and ABORT are stored, so the type takes two bits.
Sequence number, ack and credit are never stored. The transmitter takes the
sequence number from the slot index and fills ack and credit from the link
state as beat 2 is built.

Of the operator only its fold format is kept (fold_fmt_e: none, FP32,
bfloat16 or binary16, from op_fold_fmt), because the receiving scheduler and
engine need nothing else. The store gives it back as fold_op of the format,
so the transmitter sends OP_FADD, OP_BADD, OP_HADD or OP_NONE in the op field
of beat 0, and the receive store presents the same code on ``rx_msg_o``. The
format is in the header lane, so an early head carries it too.

Every row is written through ddb_clock_gate, so a stored bit costs one flop
and its share of the read multiplexer, with no write-enable multiplexer. The
replay store writes a whole message in the cycle it is accepted and has one
gate per row. The receive store writes one lane per received beat, straight
from ``phy_rx_data_i``, and has one gate per lane of each row (24 gates). An
entry can be read in the cycle after it is written. The read row is one-hot
and comes from the caller's registers, which keeps the read multiplexer an
and-or tree.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Store
     - Flops
     - Clock gates
   * - Replay (8 entries)
     - 640
     - 8
   * - Receive (8 entries)
     - 640
     - 24

One consequence is visible on the wire. When an acknowledgment frees the
entry of a flit that is still being replayed and the source refills the
entry at once, the beats of that flit that are built after the refill carry
the new message. The far end drops the flit as a duplicate either way.

Parent pair
===========

ddb_link_pair holds the link state of the parent and backup parent ports and
one replay store and one receive store, which only the port on the route
uses. This saves about 3,600 cells. The ports and the stores follow the
registered route (route_q), so the port that loses the route keeps it for the
cycle in which the route changes, and its retrain at the end of that cycle
discards whatever it took in it. Its delivery is masked in that cycle,
because the hub already uses the new route.

The port off the route keeps training and can be ACTIVE, but its transmitter
holds no sequenced flit and its receiver commits none. Its receiver owes no
NAK and no repeated acknowledgment, so the port sends only TRAIN and NULL.
Its NULL flits carry ack 15 and credit 0, because it never commits or frees a
receive entry.

A route change retrains both ports for one cycle. Without the retrain of the
port that gains the route, a sequenced flit whose first beats arrived while
the port was off the route, and were therefore not written, could be
committed after the change with the beats of an older flit. The retrain
resets the port's framing and sequence state, and its TRAIN flits take the
far end down, which discards the far end's replay buffer. The port aligns
only on eight TRAIN flits in a row, which the far end sends after it has gone
down, so every sequenced flit sent before the change has left the wire by
then. The rule is checked by model/pair.m and by the link_pair_route_failover
and link_pair_route_software tests of the link testbench. The down pulse of the
port that gains the route is masked for one cycle (gained_q), because that
port held no sequenced flit and its loss would otherwise start a fault sweep
of the groups on the new route and a failover decision.

The pair takes one ``tx_msg_i``, the up message that the hub offers to both
ports, and writes it to the replay store. It gives one ``rx_msg_o``, the
head of the shared receive store, which the hub wires to both port slots.
Only the routed port raises ``rx_valid_o``, so the message is read for that
port alone.

The pair keeps four CRC units. The transmit CRC of the port off the route
could be replaced by a table of the few TRAIN and NULL check words it sends.
It is not done, because the table would have to follow every change of the
TRAIN layout. The receive CRC of that port must still check whatever its far
end sends, and both ports can receive a beat in the same cycle, so one unit
cannot serve both.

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
yet draining) and DRAIN. A software CMD_QUIESCE takes a free slot. A
CMD_QUIESCE of a group that already holds a slot is answered OKAY by the
unit without an engine slot, because the engine takes a quiesce of a
QUIESCING group as the end of its drain. While all four slots are taken, a
CMD_QUIESCE of any other group is answered SLVERR by the unit in the same
way. Both answers are decided from the registered slot states and given in
the cycle after the command reaches the unit.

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
     - The fold sequencer holds no work item, row write or completion of the
       group. The abort's mark cancels them, and the scheduler holds a
       quiesce while the group has a completion in the sequencer.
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
models. REG_STATUS bit 3 is set while any slot is in use and bit 4 while
all four are (slots_full_o). The fold step asks the fold sequencer whether
it holds work of the drained group (fold_group_o and fold_busy_i).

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
a leaf. The figures below are counted stage by stage from the RTL pipeline
for an undisturbed event. Each assumes that the event is ready in a grant
phase of an idle engine. An event that becomes ready in the other phase
waits one cycle more, and the figure includes that cycle. At a mid hub and
at the root the header of a flit is offered in the cycle after its header
beat arrives, which is two cycles before the last beat, so the event reaches
S3 two cycles after the last beat.

.. list-table::
   :header-rows: 1
   :widths: 34 44 10 12

   * - Segment
     - Counted stages
     - Cycles
     - Budget
   * - Leaf, AXI W acceptance to first transmitted beat
     - Arrival queue 1, grant and S0 1, S1 to S3 3, replay write 1, beat
       build 2
     - 8
     - 8
   * - Hop (four per path)
     - 3 beats after the first, 8 cycles of PHY
     - 11
     - 11
   * - Mid hub, last received beat to first transmitted beat of the ARRIVE
     - Early grant and S0 to S3 ending 2 after the last beat, replay write
       1, beat build 2
     - 5
     - 5
   * - Root, or mid hub on the way down, last received beat to first
       transmitted beat of the RELEASE
     - S3 2 after the last beat, replay write 1, beat build 2
     - 5
     - 5
   * - Leaf, last received beat to wake line
     - S3 2 after the last beat, fan-out queue 1, member write 1
     - 4
     - 4
   * - Path
     - 8 + 4 × 11 + 5 + 5 + 5 + 4
     - 71
     - 71

A release whose down job finds the fan-out's job queue empty sends its child
flits from S3, in the cycle the job arrives, and only its member write waits
at the head of the queue. A release behind another job, and every abort, is
sent from the head of the queue one cycle later or more.

The FADD figures add the fold: 3 cycles after a single member, 6 after the
last child with at most four top-tree inputs and 7 with all five, and the
burst span of `Fold sequencer`_ in the worst burst of 64 members.
In the 21-hub tree of the target only the leaves have members, so the mid
hubs and the root take 11 cycles for FADD. BADD and HADD have the same
figures, because the adder's latency and the fold's schedule do not depend
on the format.

The worst case along the path is derived in the specification (Performance,
Latency path), hub by hub, from the causes that can meet there once the
measurement has started at the last accepted leaf arrival. Undisturbed, with
every leaf completing in the same cycle, the path takes 71 + 6 + 6 = 83
cycles for NONE and ADD, because the last of four child ARRIVEs waits three
slots at the mid hub and at the root. For FADD the four child ARRIVEs are
granted at *t*, *t* + 2, *t* + 4 and *t* + 6 as well (see `Event scheduler`_),
because each takes the count that the one before it read, so the last waits
6 cycles at each of the mid hub and the root. The measured figures
of each case are given with ``make latency`` in the README.

Measured per hub
~~~~~~~~~~~~~~~~

The allowances of one hub are measured in the hub1_latency testbench. The
hub has a far-end link, a ddb_link driven by the testbench, on child ports 0
to 3 and on the parent port, each joined to the hub through the PHY model
with a delay of 1 cycle. Every figure is taken at the hub's own pins, so the
PHY delay is not part of it. An event is counted at the clock edge that
samples it: a W beat or a transmitted beat at its handshake, a received beat
at the edge at which ``phy_rx_valid_i`` is high, and a wake line at the edge
that sets it.

Episodes run one at a time, in random order over the groups, with random
gaps between them and between their steps. A leaf group has one to four
members (one for FADD), whose arrivals are spread over 24 cycles. A mid hub
or root group has one or two local members and all four or a random set of
children. Its local members are counted before the first child ARRIVE. In
about a third of the episodes the far ends send every child ARRIVE in the
same cycle, and otherwise 8 to 30 cycles apart, so the last input is always
a child. The far ends check every ARRIVE and RELEASE against the model, and
FADD operands are small whole numbers, whose sums are exact in any order.

The testbench sorts each episode by the causes it can see and checks it
against the undisturbed figure of the specification plus what those causes
add. A NULL is counted when its last beat went out in the cycle before the
measured flit's first beat, and it adds to the bound only where the
specification's path analysis allows a NULL (interface, Latency path). An
arrival is ahead when another member's last W beat was accepted up to 2
cycles earlier (4 for FADD). The queued events are the other child ARRIVEs
sent in the same cycle. A check is a forced timeout check of any group
granted between the header beat and the measured event, seen on the event
scheduler's grant and force signals, and refusals and release waits are
counted at the result and fold table. A cause that it cannot see would show
as a figure over its case's bound.

.. list-table::
   :header-rows: 1
   :widths: 34 14 14 14 12 12

   * - Case
     - NONE
     - ADD
     - FADD
     - Bound
     - Test
   * - A, leaf, undisturbed
     - 8 (7.4)
     - 8 (7.5)
     - 11 (10.5)
     - 8, FADD 11
     - allowance_a
   * - A, leaf, an arrival ahead
     - 9 (8.3)
     - 9 (8.1)
     -
     - 9
     - allowance_a
   * - A, leaf of 64 members in the fold's worst burst, undisturbed and
       with a NULL
     -
     -
     - 35 (32.3), 32
     - 37, 40
     - allowance_a
   * - B, mid hub ARRIVE, undisturbed
     - 5 (4.6)
     - 5 (4.6)
     - 12 (9.0)
     - 5, FADD 12
     - allowance_b
   * - B, mid hub ARRIVE, a NULL
     - 7
     - 7 (6.2)
     - 14
     - 8, FADD 15
     - allowance_b
   * - B, mid hub ARRIVE, a NULL and one or two other children in the same
       cycle
     - 9
     - 9
     -
     - 10, 12
     - allowance_b
   * - B, mid hub ARRIVE, three other children in the same cycle
     - 11 (10.4)
     - 11 (10.5)
     - 18 (17.6)
     - 11, FADD 20
     - allowance_b
   * - B, root, undisturbed
     - 5 (4.5)
     - 5 (4.4)
     - 12 (9.1)
     - 5, FADD 12
     - allowance_b
   * - B, root, a NULL that went out just before the RELEASE
     - 4
     -
     -
     - 5
     - allowance_b
   * - B, root, three other children in the same cycle
     - 11 (10.5)
     - 11 (10.6)
     - 18 (18.0), with a NULL
     - 11, FADD 23
     - allowance_b
   * - B, mid hub RELEASE, undisturbed
     - 5 (4.5)
     - 5 (4.4)
     - 5 (4.6)
     - 5
     - allowance_b
   * - C, leaf, undisturbed
     - 4 (3.4)
     - 4 (3.4)
     - 4 (3.5)
     - 4
     - allowance_c

The figures are the worst and, in parentheses where a case has more than a
few episodes, the mean over seed 1 of each test, measured on this release
with ``bash dv/scripts/run_tests.sh allowance_a allowance_b allowance_c``.
``make test`` runs all three. Each test prints every case it met with its
episode count, mean, worst, bound and the count of every figure seen, and
fails when a case is over its bound or a case without a cause was not met.
No table refusal, no wait of a release write and no forced check occurred
in these runs, because the testbench reads no result while a fold runs and
no case keeps the engine full for 64 cycles. Nor has any case every leaf's
ARRIVE at a mid hub together with a NULL on an FADD path, so those parts of
the worst cases are not measured here.

A NULL met the integer ARRIVE of a mid hub, which starts 6 cycles after its
grant. Such a NULL can only have fallen overdue under a hold that began long
before that grant, which the timeout checks granted in the idle slots give
the parent port (interface, Latency path).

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
about two cells unless its row is written through a clock gate. The target
for the default build is 60,000 standard cells with both macros left out,
checked on the flat synthesis of ``make synth``. The budgets below are in
cells of the hierarchical run of the same target, which keeps every unit as
its own module and so comes out higher than the flat run.

Each clock gate is an ICGx1_ASAP7_75t_R cell behind ddb_clock_gate. In
simulation the wrapper is a latch that is open while the clock is low, and
it reports an error when its enable changes in the time step of a rising
edge. Only a driver without delay can cause that, and the flops on
``clk_i`` would then take the new value at that edge while the gated flops
would not.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Unit
     - Budget
   * - Each child link (ddb_link with its stores and CRC units)
     - 5,300
   * - Parent and backup pair
     - 8,500
   * - Arrival port with the member state and the table's arbitration
     - 9,500
   * - The member state alone
     - 5,500
   * - Fold sequencer with the adder (the adder alone 2,300)
     - 6,000
   * - Engine with the ALU, the update logic and the port map
     - 7,000
   * - Event scheduler
     - 3,000
   * - Configuration registers
     - 3,800
   * - Release fan-out
     - 1,700
   * - Timeout, failover and reconfiguration
     - 2,100
   * - Top level
     - 500
   * - Total
     - 63,300

The budgets sum to 63,300 cells in the hierarchical run, and the member
state's budget is part of the arrival port's. The measured cells of each unit
are given in the implementation document (Cells per unit).
