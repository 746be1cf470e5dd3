=============================
Downdraft-BRN hub interface
=============================

The Downdraft-BRN hub closes barriers and reductions for the cores of one
chiplet and joins them with the hubs of other chiplets in a combining tree.
Local cores arrive at a barrier group through a 64-bit AXI4 slave. Hubs
exchange flits over four child ports, one parent port and one backup parent
port. When every local member and every child of a group has arrived, a root
hub releases the episode, and a non-root hub passes one combined arrival to
its parent and waits for the release. The release carries the reduced value
to every member of the tree.

This document specifies what is seen at the ports and registers of
``ddb_hub``. The reference model and the tests are written from it.

Builds
======

The package ``ddb_pkg`` holds the build parameters. A build is selected by a
define at compile time.

.. list-table::
   :header-rows: 1
   :widths: 18 14 14 54

   * - Parameter
     - Default
     - pnr build
     - Meaning
   * - NUM_GROUPS
     - 256
     - 64
     - Barrier groups held in the group table
   * - NUM_MEMBERS
     - 64
     - 16
     - Local member cores, each with its own status, result and wake line
   * - FP32_EN
     - 1
     - 1
     - The floating-point operators FADD, FMAX, BADD, BMAX, HADD and HMAX
       are available. Cleared by ``DDB_NO_FP32``.
   * - BACKUP_EN
     - 1
     - 1
     - Port 5 (backup parent) and failover are present. Cleared by
       ``DDB_NO_BACKUP``.

``DDB_SIZE_PNR`` selects the pnr size. The shipped builds are the default,
``DDB_NO_FP32``, ``DDB_NO_BACKUP``, both of these, and the pnr size.

Ports are numbered as follows.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Port
     - Use
   * - 0 to 3
     - Child ports, in port order
   * - 4
     - Parent port (primary route)
   * - 5
     - Backup parent port. Absent when BACKUP_EN is 0.

Top-level ports
===============

The port list of ``ddb_hub`` is the same in every build. Widths are named by
package constants, with their default value in parentheses. With BACKUP_EN
at 0, port 5 of each PHY array is tied off inside the hub (its outputs are
0 and its inputs are ignored).

Clock and reset
---------------

.. list-table::
   :header-rows: 1
   :widths: 25 10 15 50

   * - Signal
     - Dir
     - Width
     - Description
   * - clk_i
     - in
     - 1
     - Hub clock, 333 MHz. The PHY data is on this clock.
   * - rst_ni
     - in
     - 1
     - Asynchronous reset, active low

AXI4 arrival slave
------------------

.. list-table::
   :header-rows: 1
   :widths: 25 10 20 45

   * - Signal
     - Dir
     - Width
     - Description
   * - s_axi_awvalid_i
     - in
     - 1
     -
   * - s_axi_awready_o
     - out
     - 1
     -
   * - s_axi_awid_i
     - in
     - AXI_ID_W (4)
     -
   * - s_axi_awaddr_i
     - in
     - AXI_ADDR_W (16)
     - See `Address map`_
   * - s_axi_awlen_i
     - in
     - 8
     - Must be 0 for an arrival
   * - s_axi_awsize_i
     - in
     - 3
     - Must be 3 (8 bytes) for an arrival
   * - s_axi_awburst_i
     - in
     - 2
     - INCR or FIXED
   * - s_axi_awuser_i
     - in
     - AXI_USER_W (10)
     - Tenant and member, see `User field`_
   * - s_axi_wvalid_i
     - in
     - 1
     -
   * - s_axi_wready_o
     - out
     - 1
     -
   * - s_axi_wdata_i
     - in
     - 64
     - Operand
   * - s_axi_wstrb_i
     - in
     - 8
     - Must be all ones for an arrival
   * - s_axi_wlast_i
     - in
     - 1
     -
   * - s_axi_bvalid_o
     - out
     - 1
     -
   * - s_axi_bready_i
     - in
     - 1
     -
   * - s_axi_bid_o
     - out
     - AXI_ID_W (4)
     -
   * - s_axi_bresp_o
     - out
     - 2
     - OKAY or SLVERR
   * - s_axi_arvalid_i
     - in
     - 1
     -
   * - s_axi_arready_o
     - out
     - 1
     -
   * - s_axi_arid_i
     - in
     - AXI_ID_W (4)
     -
   * - s_axi_araddr_i
     - in
     - AXI_ADDR_W (16)
     -
   * - s_axi_arlen_i
     - in
     - 8
     - Must be 0 for a register read
   * - s_axi_arsize_i
     - in
     - 3
     - Must be 3 for a register read
   * - s_axi_arburst_i
     - in
     - 2
     - Not checked
   * - s_axi_aruser_i
     - in
     - AXI_USER_W (10)
     - Member selects the register. The tenant is not checked.
   * - s_axi_rvalid_o
     - out
     - 1
     -
   * - s_axi_rready_i
     - in
     - 1
     -
   * - s_axi_rid_o
     - out
     - AXI_ID_W (4)
     -
   * - s_axi_rdata_o
     - out
     - 64
     -
   * - s_axi_rresp_o
     - out
     - 2
     - OKAY or SLVERR
   * - s_axi_rlast_o
     - out
     - 1
     -

The slave has no AxLOCK, AxCACHE, AxPROT, AxQOS, AxREGION, WUSER, BUSER or
RUSER signals.

AXI4-Lite configuration slave
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 10 20 45

   * - Signal
     - Dir
     - Width
     - Description
   * - cfg_awvalid_i
     - in
     - 1
     -
   * - cfg_awready_o
     - out
     - 1
     -
   * - cfg_awaddr_i
     - in
     - LITE_ADDR_W (12)
     - See `Register map`_
   * - cfg_wvalid_i
     - in
     - 1
     -
   * - cfg_wready_o
     - out
     - 1
     -
   * - cfg_wdata_i
     - in
     - 32
     -
   * - cfg_wstrb_i
     - in
     - 4
     - Must be all ones
   * - cfg_bvalid_o
     - out
     - 1
     -
   * - cfg_bready_i
     - in
     - 1
     -
   * - cfg_bresp_o
     - out
     - 2
     - OKAY or SLVERR
   * - cfg_arvalid_i
     - in
     - 1
     -
   * - cfg_arready_o
     - out
     - 1
     -
   * - cfg_araddr_i
     - in
     - LITE_ADDR_W (12)
     -
   * - cfg_rvalid_o
     - out
     - 1
     -
   * - cfg_rready_i
     - in
     - 1
     -
   * - cfg_rdata_o
     - out
     - 32
     -
   * - cfg_rresp_o
     - out
     - 2
     - OKAY or SLVERR

Cores and interrupt
-------------------

.. list-table::
   :header-rows: 1
   :widths: 25 10 20 45

   * - Signal
     - Dir
     - Width
     - Description
   * - wake_o
     - out
     - NUM_MEMBERS (64)
     - One wake line per member, see `Wake lines`_
   * - irq_o
     - out
     - 1
     - Fault interrupt, the OR of REG_FAULT and REG_IRQ_EN

Die-to-die PHY
--------------

The PHY signals are packed arrays indexed by port.

.. list-table::
   :header-rows: 1
   :widths: 25 10 25 40

   * - Signal
     - Dir
     - Width
     - Description
   * - phy_tx_data_o
     - out
     - [NUM_PORTS-1:0][31:0]
     - Transmit beat
   * - phy_tx_valid_o
     - out
     - [NUM_PORTS-1:0]
     - Beat valid
   * - phy_tx_ready_i
     - in
     - [NUM_PORTS-1:0]
     - PHY takes the beat
   * - phy_rx_data_i
     - in
     - [NUM_PORTS-1:0][31:0]
     - Receive beat
   * - phy_rx_valid_i
     - in
     - [NUM_PORTS-1:0]
     - Beat valid. There is no receive backpressure.
   * - phy_link_up_i
     - in
     - [NUM_PORTS-1:0]
     - PHY reports the physical link up

A beat is transmitted in a cycle in which both ``phy_tx_valid_o`` and
``phy_tx_ready_i`` are high. A beat is received in every cycle in which
``phy_rx_valid_i`` is high.

Reset
=====

The hub has one clock domain, so a reset of that domain is a reset of the
whole hub. There is also a retrain of one link, which software or a link
fault applies to a single port while the rest of the hub runs.

Hub reset
---------

``rst_ni`` is asserted asynchronously and released through a two-flop reset
synchronizer. It resets all of the hub.

* Every ready output (``s_axi_awready_o``, ``s_axi_wready_o``,
  ``s_axi_arready_o``, ``cfg_awready_o``, ``cfg_wready_o``,
  ``cfg_arready_o``) is low while ``rst_ni`` is low and for the two cycles
  of the synchronizer after it rises. Every valid output, ``wake_o`` and
  ``irq_o`` are low over the same time.
* The configuration slave raises its readies in the cycle after these two,
  and the arrival slave its AWREADY and ARREADY one cycle later. Register
  reads on either slave and register writes on the configuration slave are
  served at once.
* The group table content is unknown after reset. An init sweep writes every
  group DISABLED with all fields 0, one group per cycle, so it takes
  NUM_GROUPS cycles (256 at the default size). REG_STATUS bit 0 is set
  when it ends.
* Arrivals and group commands that are accepted during the init sweep are
  held. The engine decides them after the sweep, so their B responses come
  after REG_STATUS bit 0 is set. An arrival decided then, to a group that no
  held CMD_WRITE has rewritten, is refused with OUT_REF_TENANT, or
  OUT_REF_MEMBER for tenant 0, because the sweep leaves every group with
  tenant 0 and member_mask 0.
* Timeout checks and link-fault sweeps start after the init sweep.

Everything held by the hub is lost: group configuration and episode state,
member status and pending arrivals, register values (back to their reset
values), link state with all queued flits, and counters. No member holds a
result after reset, so a result read returns 0. Transactions that are outstanding when ``rst_ni`` falls get no
response, so the AXI masters must be reset with the hub. Every link comes
up disabled, and software must program the groups, align their epochs with
the rest of each tree (SET_EPOCH) and enable the links again. The
neighbours of a reset hub see their links go down and abort the groups that
use them (see `Link retrain`_ and `Recovery after link loss`_).

Link retrain
------------

A link is retrained by writing 1 to bit 1 of its REG_LINK_CTRL, and by any
of the link-down causes in `Link down`_. A retrain resets that link alone.

* The link state, the alignment, the sequence numbers, the acknowledgment
  and credit counts and the link timers of the port return to their initial
  values. Queued and unacknowledged flits in the replay buffer and the flits
  in the receive buffer of the port are discarded.
* If the link was ACTIVE, REG_FAULT bit *p* is set and a link-fault sweep
  starts. The sweep visits every group once, in the background, and aborts
  with cause LINK every group in state ACTIVE whose map uses the port. A
  local arrival, a child ARRIVE that passes the map, state and operator
  checks, and a timeout check abort such a group in the same way before the
  sweep gets there. A RELEASE (`Tree protocol`_ rule 8), an ABORT and a
  group command are handled as usual.
* A group uses child port *p* when bit *p* of its child_mask is set. It uses
  the parent route when it is not a root group. The parent port that is not
  the current route is used by no group.
* The port is held down (state DOWN) until a sweep that started after its
  loss has visited every group and its last event has left the engine. A
  loss during a running sweep extends that sweep so that it covers every
  group again. Bring-up starts after the hold is lifted.
* Messages that the hub sends to a port that is not ACTIVE are discarded. No
  event waits for such a port, so a retrain does not stall the rest of the
  hub. A non-root group whose subtree completes while its parent route is
  not ACTIVE is aborted with cause LINK (`Tree protocol`_ rule 3), also when
  the port has never come up. Other ports keep their state and traffic, and the sweep takes engine
  slots in turn with the other event sources.
* The link counters (REG_LINK_CRC_ERR and REG_LINK_REPLAYS) and REG_LINK_CTRL
  are kept.

Arrival port
============

Address map
-----------

.. list-table::
   :header-rows: 1
   :widths: 28 10 62

   * - Address
     - Access
     - Function
   * - 0x0000 + 8 × *g*
     - write
     - Arrive at group *g* (*g* < NUM_GROUPS)
   * - 0x0800 + 8 × *g*
     - write
     - Arrive at group *g* and wait for the wake line
   * - 0x1000
     - read
     - Result of the member
   * - 0x1008
     - read
     - Status word of the member (member_status_t)

Every other address is refused with SLVERR.

User field
----------

AWUSER and ARUSER carry the same layout (axi_user_t).

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Description
   * - [5:0]
     - member
     - Member index. It must be below NUM_MEMBERS.
   * - [9:6]
     - tenant
     - Tenant tag, compared with the group's tenant on an arrival

Arrivals
--------

An arrival is a write with AWLEN 0, AWSIZE 3, AWBURST INCR or FIXED, WSTRB
all ones, an address in one of the two arrive windows with *g* below
NUM_GROUPS and a member below NUM_MEMBERS. WDATA is the operand.

The port accepts up to 16 write addresses that have not yet had their B
handshake. W beats are accepted only for a write whose address has been
accepted, and only while fewer than two accepted arrivals wait for an engine
grant. B responses are returned in the order in which the writes' last W
beats were accepted, across IDs, each with its AWID.

When the last W beat of an arrival is accepted and the member has no arrival
pending, the arrival is accepted and the member registers change as follows.

* pending is set, counted is cleared and the outcome becomes OUT_NONE.
* waiting is set for the arrive-and-wait window and cleared otherwise.
* The group and the tenant of the arrival are recorded.
* The member's wake line is cleared.

The engine then decides the arrival in grant order. It refuses the arrival
for the first reason that applies, in the order of the table below. An
arrival that is not refused is counted in the group's open episode. An
arrival to an ACTIVE group that uses a port held down after its loss
first aborts the group with cause LINK (see `Link retrain`_), whether or
not it is then refused for its mark, tenant or member, and is decided
against the aborted group.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Condition (checked in this order)
     - Outcome
     - Member registers
   * - Marked by an abort while queued
     - OUT_REF_MARKED
     - pending cleared, outcome written, B SLVERR
   * - Tenant differs from the group's tenant
     - OUT_REF_TENANT
     - as above
   * - Member not in member_mask
     - OUT_REF_MEMBER
     - as above
   * - Group DISABLED
     - OUT_REF_DISABLED
     - as above
   * - Group ABORTED
     - OUT_REF_ABORTED
     - as above
   * - Group QUIESCING or QUIESCED
     - OUT_REF_QUIESCED
     - as above
   * - None of these
     - counted
     - counted set with the episode's epoch and sense, pending stays set,
       the result is dropped, B OKAY

A refused arrival leaves the result as it was, so the last released result
stays readable. The status word keeps the epoch and sense of the member's
last counted arrival.

Two further cases are answered without the engine, and neither changes any
state of the member (result, status, waiting or wake).

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Response
   * - The member already has an arrival pending (busy)
     - SLVERR once the last W beat is accepted
   * - Decode error: an address outside the arrive windows, *g* at or above
       NUM_GROUPS, a non-zero AWADDR[2:0], AWLEN other than 0, AWSIZE other
       than 3, AWBURST WRAP or reserved, WSTRB not all ones, member at or
       above NUM_MEMBERS
     - SLVERR after the last W beat (AWLEN + 1 beats are accepted)

Decode errors and busy refusals are reported in the B response only.

Reads
-----

A read with ARLEN 0, ARSIZE 3, address 0x1000 or 0x1008 and a member below
NUM_MEMBERS returns the member's result or status word with OKAY. It needs
no engine access and checks no tenant. ARBURST is not checked.

Reads are sampled one at a time in address order, and the value returned is
the one held in the cycle in which the read is sampled. A status read is
sampled as soon as it is the oldest read and the port has room for its beat.
A result read is sampled in the cycle in which the result and fold table
grants it the read port, so the row and the status it uses are those of that
cycle (see `Result`_). With RREADY held high and no earlier read outstanding,
RVALID follows AR acceptance as below. Every earlier read that is still
outstanding adds at most 5 cycles.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Read
     - AR acceptance to RVALID
   * - Status read, or result read with the table's read port free
     - 3 cycles
   * - Result read while fold reads hold the table's read port
     - At most 7 cycles (3 plus TABLE_WAIT_MAX = 4 refusals)

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Response
   * - ARLEN above 0
     - ARLEN + 1 beats, all SLVERR with data 0, RLAST on the last
   * - Other address, ARSIZE other than 3, member at or above NUM_MEMBERS
     - One beat, SLVERR, data 0

Reads are answered in the order of their addresses, with RID equal to ARID.

Member status word
------------------

The read at 0x1008 returns member_status_t, zero extended to 64 bits. Every
field is 0 after reset.

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - Bits
     - Field
     - Description
   * - [7:0]
     - group
     - Group of the last accepted arrival
   * - [10:8]
     - epoch
     - Epoch of the episode in which the member was last counted
   * - [11]
     - sense
     - Sense of that episode
   * - [15:12]
     - outcome
     - outcome_e, see below
   * - [16]
     - pending
     - An accepted arrival is waiting for its outcome
   * - [17]
     - counted
     - The engine has counted the pending arrival
   * - [18]
     - waiting
     - The last accepted arrival used the arrive-and-wait window
   * - [19]
     - wake
     - State of the member's wake line
   * - [23:20]
     - tenant
     - Tenant of the last accepted arrival
   * - [63:24]
     - reserved
     - 0

.. list-table::
   :header-rows: 1
   :widths: 28 10 62

   * - Outcome
     - Code
     - Meaning
   * - OUT_NONE
     - 0
     - No outcome yet
   * - OUT_RELEASED
     - 1
     - The episode was released and a result read returns its result
   * - OUT_ABORT_TIMEOUT
     - 2
     - Aborted by a timeout
   * - OUT_ABORT_LINK
     - 3
     - Aborted by a link fault at this hub
   * - OUT_ABORT_REMOTE
     - 4
     - Aborted by a received ABORT or by an ARRIVE to a group that was not
       ACTIVE
   * - OUT_ABORT_RECONFIG
     - 5
     - Aborted by reconfiguration
   * - OUT_REF_TENANT
     - 8
     - Refused, wrong tenant
   * - OUT_REF_MEMBER
     - 9
     - Refused, member not in the group
   * - OUT_REF_DISABLED
     - 10
     - Refused, group DISABLED
   * - OUT_REF_ABORTED
     - 11
     - Refused, group ABORTED
   * - OUT_REF_QUIESCED
     - 12
     - Refused, group QUIESCING or QUIESCED
   * - OUT_REF_MARKED
     - 13
     - Refused, the arrival was queued when the group was aborted

Result
------

Results are stored once per release, in the result rows of the result and
fold table (one row per member slot). A release with local members writes
the episode result into one free row, and every released member records
that row. A member holds at most one row and drops it when the engine counts
its next arrival. The read at 0x1000 returns the data of the member's row,
or 0 while the member holds none.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Member
     - Result read
   * - After reset, before its first release
     - 0
   * - Released, until the engine counts its next arrival
     - The episode result
   * - Arrival accepted and not yet decided
     - The result before the arrival
   * - Counted, until the episode is released
     - 0
   * - Aborted
     - 0
   * - Arrival refused by the engine, as busy or on a decode error
     - Unchanged, so the last released result stays readable

A floating-point result holds its value in the low bits of the word, with
every bit above the format at 0, except where a non-root hub passes on its
parent's RELEASE (see `Floating-point formats`_).

The table has one read port, shared by result reads and the fold sequencer,
and one write port, shared by release writes and the fold sequencer. The
fold goes first, but the table refuses a result read or a release write for
at most TABLE_WAIT_MAX (4) cycles in a row and grants it in the next cycle.
The release of the members waits with its write, so fold writes delay a
release and its wake lines by at most 4 cycles. An abort writes no row and
never waits.

Release and abort of members
----------------------------

The release of an episode (group *g*, epoch *e*, sense *s*) applies in one
cycle to every member that is counted with exactly that group, epoch and
sense. The result is written into one free row, and each member records
that row, with outcome OUT_RELEASED, pending and counted cleared, and its
wake line set if waiting is set.

An abort of group *g* at epoch *e* applies to every member counted with
group *g* and epoch *e*, whatever its sense. Each one gets the outcome
OUT_ABORT\_ of the cause, pending and counted cleared, and its wake line set
if waiting is set. No row is written, so a result read of the member still
returns 0. When the engine writes
the abort it also marks every arrival to *g* that is accepted but not yet
granted, including one accepted in that same cycle. The engine refuses a
marked arrival with OUT_REF_MARKED in whatever state the group is by then.

Because a release and an abort match the epoch, a release or abort that is
delayed in the release fan-out never touches a member that has been counted
in a later episode of the group.

A fan-out job carries a release or abort both to the members and to the
child ports of its group. Whether its members see it before its flits are
queued for a child port that has no free replay entry is free, so software
and the far end must not rely on either order.

One arrival pending per member
------------------------------

A member can have one arrival pending at a time. A second arrival from a
pending member is refused as busy. A member that belongs to two groups
therefore cannot be counted in both at once, and members of overlapping
groups must enter them in one consistent order (for example by ascending
group index). Otherwise two members can each wait in one group for the
other, and both groups deadlock until a timeout aborts one of them.

Wake lines
----------

``wake_o[m]`` is a level.

* It is set when the release or an abort applies to member *m* while its
  waiting bit is set.
* It is cleared when an arrival of member *m* is accepted (a busy refusal or
  a decode error does not clear it).
* It is cleared by a result or status read of member *m* that was sampled
  while the member was not pending. For a status read this means the
  returned word shows pending 0.

A read sampled before the outcome does not clear the wake line, even when
its data is returned after the outcome. A read that clears the line takes
effect in the cycle after it is sampled, so the line is low from the second
cycle after that sample. A read of the same member sampled in the cycle in
between already shows wake 0.

Configuration registers
=======================

The AXI4-Lite slave is 32 bits wide with 12-bit addresses. It serves one
write at a time and one read at a time, independently. A write is executed
when both its address and its data have been accepted, and the next write is
executed only after the B handshake of the one before. Reads are served while
a write waits.

A write is refused with SLVERR, and changes nothing, when WSTRB is not all
ones, when the address is not a writable register, or when the value is
outside the register's limits. A read of an address that is not in the map
returns SLVERR with data 0. Addresses are compared whole, so an address that
is not a multiple of 4 is not in the map. Reserved bits read as 0 and are
ignored on write. A read and a write of one register that are executed in
the same cycle return the value from before the write. A read is executed in
the cycle after its AR handshake or, while the read before it waits for
RREADY, in the cycle of that R handshake. A write is executed in the cycle
after the later of its AW and W handshakes or, while the write before it has
not had its B handshake, in the cycle after that handshake.

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 12 22 10 16 40

   * - Offset
     - Register
     - Access
     - Reset
     - Description
   * - 0x000
     - REG_ID
     - RO
     - 0xDDB00001
     - Hub identifier
   * - 0x004
     - REG_BUILD
     - RO
     - build
     - Build parameters
   * - 0x008
     - REG_STATUS
     - RO
     - 0
     - Init done, current route, sweep running, quiesces in progress
   * - 0x00C
     - REG_ROUTE
     - RW
     - 0
     - Parent route
   * - 0x010
     - REG_FAULT
     - W1C
     - 0
     - Fault status
   * - 0x014
     - REG_IRQ_EN
     - RW
     - 0
     - Fault interrupt enables
   * - 0x020
     - REG_PRESCALE
     - RW
     - 256
     - Cycles per timeout tick
   * - 0x024
     - REG_TIMEOUT0
     - RW
     - 1000
     - Timeout value 0, ticks
   * - 0x028
     - REG_TIMEOUT1
     - RW
     - 1000
     - Timeout value 1, ticks
   * - 0x02C
     - REG_TIMEOUT2
     - RW
     - 1000
     - Timeout value 2, ticks
   * - 0x030
     - REG_REPLAY_TIMER
     - RW
     - 96
     - Link replay timer, cycles
   * - 0x034
     - REG_RETRY_LIMIT
     - RW
     - 4
     - Replays without progress before link-down
   * - 0x038
     - REG_KEEPALIVE
     - RW
     - 128
     - Keep-alive interval, cycles
   * - 0x03C
     - REG_IDLE_DOWN
     - RW
     - 1024
     - Receive silence before link-down, cycles
   * - 0x040
     - REG_STALE_COUNT
     - RO, write clears
     - 0
     - Stale flits dropped
   * - 0x044
     - REG_PROTO_COUNT
     - RO, write clears
     - 0
     - Protocol errors
   * - 0x048
     - REG_TIMEOUT_COUNT
     - RO, write clears
     - 0
     - Groups aborted by timeout
   * - 0x080 + 0x10 × *p*
     - REG_LINK_CTRL
     - RW
     - 0
     - Link enable and retrain of port *p*
   * - 0x084 + 0x10 × *p*
     - REG_LINK_STATUS
     - RO
     - 0
     - Link state of port *p*
   * - 0x088 + 0x10 × *p*
     - REG_LINK_CRC_ERR
     - RO
     - 0
     - CRC errors on port *p*
   * - 0x08C + 0x10 × *p*
     - REG_LINK_REPLAYS
     - RO
     - 0
     - Replays on port *p*
   * - 0x100
     - REG_GCMD
     - RW
     - 0
     - Group command
   * - 0x104
     - REG_GCFG_MASK_LO
     - RW
     - 0
     - Command member_mask [31:0]
   * - 0x108
     - REG_GCFG_MASK_HI
     - RW
     - 0
     - Command member_mask [63:32]
   * - 0x10C
     - REG_GCFG
     - RW
     - 0
     - Command configuration
   * - 0x110
     - REG_GRD_MASK_LO
     - RO
     - 0
     - Read-back member_mask [31:0]
   * - 0x114
     - REG_GRD_MASK_HI
     - RO
     - 0
     - Read-back member_mask [63:32]
   * - 0x118
     - REG_GRD_CFG
     - RO
     - 0
     - Read-back configuration
   * - 0x11C
     - REG_GRD_STATE
     - RO
     - 0
     - Read-back episode state
   * - 0x120
     - REG_GRD_ACC_LO
     - RO
     - 0
     - Read-back acc [31:0]
   * - 0x124
     - REG_GRD_ACC_HI
     - RO
     - 0
     - Read-back acc [63:32]

The link registers exist for ports 0 to 5 (offsets 0x080 to 0x0DF). With
BACKUP_EN at 0, the registers of port 5 describe a port without a link. Its
STATUS, CRC_ERR and REPLAYS read 0, and its enable bit has no effect.

Identification and status
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Register
     - Bits
     - Description
   * - REG_ID
     - [31:0]
     - HUB_ID, 0xDDB00001
   * - REG_BUILD
     - [15:0]
     - NUM_GROUPS
   * -
     - [23:16]
     - NUM_MEMBERS
   * -
     - [24]
     - FP32_EN
   * -
     - [25]
     - BACKUP_EN
   * - REG_STATUS
     - [0]
     - Init done. Set when the init sweep after reset has written every
       group.
   * -
     - [1]
     - Current parent route (0 port 4, 1 port 5)
   * -
     - [2]
     - Link-fault sweep running. Set from a link going down until the
       sweep that covers it has visited every group and its last event has
       left the engine (four cycles after the last visit is granted).
   * -
     - [3]
     - Quiesce in progress. Set by the B response of an accepted
       CMD_QUIESCE and clear once every quiesce accepted so far has ended,
       with its group QUIESCED or the quiesce dropped (see
       `Reconfiguration`_).
   * -
     - [4]
     - Quiesce places full. Set while four quiesces are in progress, from
       the B response of the fourth until one of them has ended.
   * - REG_ROUTE
     - [0]
     - Parent route. Reads 0 and ignores writes when BACKUP_EN is 0.

REG_BUILD reads 0x03400100 in the default build and 0x03100040 in the pnr
build.

The route and failover are described in `Parent route and failover`_.

Faults and interrupt
--------------------

REG_FAULT bits are set by hardware and cleared by writing 1. A bit that is
set by hardware in the cycle of a clearing write stays set. REG_IRQ_EN has
the same layout, and ``irq_o`` is high while any bit is set in both
registers.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Bit
     - Set when
   * - [5:0]
     - Link *p* left ACTIVE (bit *p*)
   * - [8]
     - A group at this hub was aborted by a timeout
   * - [9]
     - A received flit was dropped as a protocol error
   * - [10]
     - Failover done. The route moved to port 5.
   * - [11]
     - Route lost. The route port went down and the route could not move.

The three counters are 16 bits wide ([15:0]) and saturate at 0xFFFF. Any
write clears the counter. An event in the same cycle as the clearing write
is counted after the clear, so the counter then reads 1.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Counter
     - Counts
   * - REG_STALE_COUNT
     - Received ARRIVE, RELEASE and ABORT flits dropped as stale (tree rule 1)
   * - REG_PROTO_COUNT
     - Received flits dropped as protocol errors
   * - REG_TIMEOUT_COUNT
     - Aborts with cause TIMEOUT originated at this hub

Timeout registers
-----------------

.. list-table::
   :header-rows: 1
   :widths: 22 12 22 44

   * - Register
     - Bits
     - Legal values
     - Description
   * - REG_PRESCALE
     - [23:0]
     - 0, or PRESCALE_MIN to 2\ :sup:`24` - 1
     - Cycles per tick. 0 stops the tick.
   * - REG_TIMEOUT0 to 2
     - [11:0]
     - 1 to 2047
     - Timeout in ticks

A write of any other value is refused with SLVERR and leaves the register
unchanged. PRESCALE_MIN is ceil(NUM_GROUPS × 68 / 1024) cycles, which is 17
at 256 groups and 5 at 64 groups. The limits follow from the deadline check
(see `Deadlines and timeouts`_).

Link registers
--------------

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Register
     - Bits
     - Description
   * - REG_LINK_CTRL
     - [0]
     - enable. The port trains and carries traffic only while it is set.
   * -
     - [1]
     - retrain. Writing 1 retrains the link. Reads 0.
   * - REG_LINK_STATUS
     - [1:0]
     - link_state_e: 0 DOWN, 1 TRAIN, 2 ACTIVE
   * -
     - [2]
     - Receiver aligned
   * -
     - [3]
     - ``phy_link_up_i`` of the port
   * -
     - [4]
     - Held down until the port's link-fault sweep has finished
   * - REG_LINK_CRC_ERR
     - [15:0]
     - Flits received with a bad CRC while aligned, saturating
   * - REG_LINK_REPLAYS
     - [15:0]
     - Replays started, and replay timer expiries while the PHY holds a
       beat with nothing to replay, saturating

A write to REG_LINK_CTRL sets enable from bit 0 and, when bit 1 is 1, also
retrains the link. Enable and the hold-down are the only per-port settings.
REG_REPLAY_TIMER, REG_RETRY_LIMIT, REG_KEEPALIVE and REG_IDLE_DOWN are one
set for the hub, apply to every port and accept every value.

A value of 0 turns REG_REPLAY_TIMER, REG_KEEPALIVE or REG_IDLE_DOWN off.
With the replay timer off, a replay starts only on a received NAK. A NAK
that is lost is then never followed by a replay, and the port's sequenced
flits stop until the link goes down for another cause, so REG_REPLAY_TIMER
must not be 0 on a link that can lose flits. A PHY that takes no beat then
counts no expiry either, and the port goes down only for another cause in
`Link down`_, such as the TRAIN that the far end sends once its idle-down
has taken it down. With REG_IDLE_DOWN at 0 the receiver never takes the link
down for silence. REG_RETRY_LIMIT at 0 takes the link down at the first
replay trigger. Note that the far end's REG_IDLE_DOWN must be at least
REG_KEEPALIVE + NULL_HOLD_MAX + 2, and well above it on a link that can lose
flits (see `Credits and NULL`_), and REG_REPLAY_TIMER above the
acknowledgment loop of 44 cycles (32 cycles and up to NULL_HOLD_MAX cycles
of NULL hold, see `Transmit rules`_) and above the longest time for which
the PHY holds ``phy_tx_ready_i`` low, or healthy links will go down or
replay.

Groups
======

Group state
-----------

.. list-table::
   :header-rows: 1
   :widths: 18 8 74

   * - State
     - Code
     - Meaning
   * - DISABLED
     - 0
     - Not in use. Arrivals are refused.
   * - ACTIVE
     - 1
     - Episodes run
   * - ABORTED
     - 2
     - Aborted. Arrivals are refused until REARM.
   * - QUIESCING
     - 3
     - Reconfiguration drain. Arrivals are refused.
   * - QUIESCED
     - 4
     - Drained and ready to rewrite. Arrivals are refused until REENABLE.

An abort records its cause (0 TIMEOUT, 1 LINK, 2 REMOTE, 3 RECONFIG). A group
carries an epoch of three bits and a sense bit, which every flit of the
group also carries. Each episode of an ACTIVE group counts its sources down
from popcount(member_mask) + popcount(child_mask). A source is a local
member or a child port. When the count reaches zero the episode is complete
at this hub (see `Tree protocol`_).

A group whose member_mask and child_mask are both 0 never completes.

Group commands
--------------

Software sets up REG_GCFG_MASK_LO, REG_GCFG_MASK_HI and REG_GCFG and then
writes REG_GCMD. The engine executes the command in grant order, and the B
response of the REG_GCMD write is returned after it has done so, OKAY when
the command was executed and SLVERR when it was refused. No other
configuration write is executed meanwhile, so commands are executed one at a
time in the order written. A REG_GCMD write whose group is not below
NUM_GROUPS or whose command code is above 8 is refused at once with SLVERR,
and REG_GCMD keeps its value. This holds for CMD_NOP as well. A group past
NUM_GROUPS can only be written in a build with fewer than 256 groups,
because the field is 8 bits wide. CMD_NOP of a group below NUM_GROUPS is
answered OKAY at once and does nothing else. Reading REG_GCMD returns the
last command that was not refused at once, while it is in progress and
after it, whether the engine then executed it or refused it.

.. list-table::
   :header-rows: 1
   :widths: 12 12 76

   * - Register
     - Bits
     - Field
   * - REG_GCMD
     - [7:0]
     - group
   * -
     - [11:8]
     - command (cmd_e)
   * - REG_GCFG_MASK_LO
     - [31:0]
     - member_mask [31:0]
   * - REG_GCFG_MASK_HI
     - [31:0]
     - member_mask [63:32]
   * - REG_GCFG
     - [3:0]
     - child_mask
   * -
     - [4]
     - root
   * -
     - [11:8]
     - op (op_e)
   * -
     - [15:12]
     - tenant
   * -
     - [17:16]
     - timeout_sel: 0 none, 1 to 3 select REG_TIMEOUT0 to REG_TIMEOUT2
   * -
     - [22:20]
     - epoch
   * -
     - [23]
     - sense

Mask bits at or above NUM_MEMBERS are ignored by the group. REG_GCFG_MASK
and REG_GRD_MASK keep only the bits below NUM_MEMBERS and read 0 above them.
An episode is reloaded by setting the count to popcount(member_mask) +
popcount(child_mask), clearing child_arrived and armed, and setting acc to the
operator's identity. A reload keeps the epoch and the sense.

.. list-table::
   :header-rows: 1
   :widths: 14 8 26 52

   * - Command
     - Code
     - Refused when
     - Effect
   * - CMD_NOP
     - 0
     - never
     - Nothing. The engine is not involved.
   * - CMD_WRITE
     - 1
     - State ACTIVE or QUIESCING, or op not supported in this build
     - Writes member_mask, child_mask, root, op, tenant and timeout_sel.
       State, epoch, sense and episode fields are unchanged.
   * - CMD_READ
     - 2
     - never
     - Copies the entry to the REG_GRD registers
   * - CMD_ENABLE
     - 3
     - State other than DISABLED
     - ACTIVE, episode reloaded
   * - CMD_DISABLE
     - 4
     - State ACTIVE or QUIESCING
     - DISABLED
   * - CMD_QUIESCE
     - 5
     - State DISABLED or QUIESCED, or four quiesces of other groups in
       progress, unless a quiesce of the group is in progress
     - QUIESCING, then QUIESCED. See `Reconfiguration`_
   * - CMD_REENABLE
     - 6
     - State other than QUIESCED
     - ACTIVE, episode reloaded
   * - CMD_REARM
     - 7
     - State other than ABORTED
     - ACTIVE, episode reloaded
   * - CMD_SET_EPOCH
     - 8
     - State ACTIVE or QUIESCING
     - Sets epoch and sense from REG_GCFG

The supported operators are listed in `Reduction operators`_. A refused
command changes nothing.

CMD_ENABLE, CMD_REENABLE, CMD_REARM and CMD_SET_EPOCH start an episode or set
the epoch that the next one takes. Before the engine executes one of them,
the hub waits until the fold sequencer holds no work of the group, and then
until every fan-out job queued at that point has left the fan-out, with the
check that the reconfiguration drain uses. This wait comes before the state
test of the table above, so a command that is then refused waits as well.
An abort that is still in the fan-out has not yet been applied to the
members it counted, and without the wait it could match members counted
under the same epoch after software sets the epoch back. With the wait,
every such abort has been applied before the command is executed.

The wait ends once the group's fold work has ended and at most DJ_DEPTH (4)
fan-out jobs have left. Fold work of an aborted episode ends within the
fold figures of `Fold latency`_. A fan-out job leaves once each of its child
ports has a free replay entry. Every command that goes to the engine, not
only these four, is also granted only while the fan-out queue has a free
job and the parent route a free replay entry. A port gets a free replay
entry when the far end acknowledges a flit, which for a flit that waits for
credit comes only after the far end has returned a credit, or when the port
goes down (`Link down`_). A far end that acknowledges nothing, and a PHY
that takes no beat, take the port down through its replay timer (see
`Sequencing and acknowledgment`_). A conforming far end that acknowledges
every flit but holds its credits keeps the port up and holds them only
until a port that it waits for makes progress or goes down (see `Credits
and NULL`_), and the command is answered once that hold has ended. An abort
also waits for the fold work of its own group. The REG_GCMD write has no B
response during the wait, and no other group command is executed, but the
quiesce drain, the repeats of a waiting quiesce and every other group go on
while the fan-out queue and the parent route have room.

With REG_REPLAY_TIMER at 0, a far end that keeps sending NULL flits but
acknowledges nothing can hold the port's entries, and so the command,
without a bound, and with REG_IDLE_DOWN at 0 as well a silent far end can do
the same. A far end that never returns its credits holds the command in the
same way until it returns them or the port goes down. The configuration
slave executes no other write while a REG_GCMD write waits (see
`Configuration registers`_), and that includes a REG_LINK_CTRL write that
would retrain or disable the port. Software must therefore retrain or
disable such a port before it writes REG_GCMD. Once a command waits on the
port, the wait ends only when the far end returns credits, goes down or
falls silent for REG_IDLE_DOWN cycles, when ``phy_link_up_i`` falls, or at a
hub reset.

Read-back
---------

CMD_READ fills these registers before its B response. They keep their values
until the next CMD_READ.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Register
     - Bits
     - Field
   * - REG_GRD_MASK_LO, HI
     - [31:0]
     - member_mask
   * - REG_GRD_CFG
     - all
     - Layout of REG_GCFG, with the group's current epoch and sense
   * - REG_GRD_STATE
     - [2:0]
     - state
   * -
     - [5:4]
     - cause of the last abort
   * -
     - [12:6]
     - count of sources still to arrive
   * -
     - [16:13]
     - child_arrived
   * -
     - [17]
     - armed
   * -
     - [29:18]
     - deadline, in ticks
   * - REG_GRD_ACC_LO, HI
     - [31:0]
     - acc, the combined value of the open episode (for the fold
       operators, see below)

For FMAX, BMAX and HMAX, acc holds the maximum of the operands counted so
far, or the identity, in the bits of the format with every bit above them
at 0.

For the fold operators FADD, BADD and HADD (see `Fold order`_) the entry's
acc field holds no running sum, because the fold sequencer keeps the local
sum and the partials of child ports 2 and 3 in the fold rows. The field
parks the partials of child ports 0 and 1 instead, and software reads them
as follows.

.. list-table::
   :header-rows: 1
   :widths: 18 41 41

   * - Register
     - FADD group
     - BADD or HADD group
   * - REG_GRD_ACC_LO
     - The operand [31:0] of the ARRIVE counted from child port 0 in the
       open episode, or 0x80000000 (-0) when none has been counted since
       the last reload
     - The operand [31:0] of the ARRIVE counted from child port 0 in the
       open episode, of which the sum uses bits [15:0], or 0x00008000 (-0)
       when none has been counted since the last reload
   * - REG_GRD_ACC_HI
     - The operand [31:0] of the ARRIVE counted from child port 1 in the
       open episode, or 0 when none has been counted since the last reload
     - The operand [31:0] of the ARRIVE counted from child port 1 in the
       open episode, of which the sum uses bits [15:0], or 0 when none has
       been counted since the last reload

A reload sets acc to the operator's identity, so REG_GRD_ACC_LO reads
0x80000000 for FADD and 0x00008000 for BADD and HADD, and REG_GRD_ACC_HI
reads 0. Local arrivals and the ARRIVEs of child ports 2 and 3 leave both
registers unchanged. A non-root hub whose subtree is complete therefore
still shows the two partials, not the value it sent up, until the release
reloads the episode. Neither register ever holds the sum of the hub, and
nothing that software can read shows the sum of an open episode of a fold
operator.

Deadlines and timeouts
----------------------

The tick is a 12-bit counter that advances once every REG_PRESCALE cycles and
wraps. When timeout_sel is not 0, the first source counted in an episode arms
the deadline at tick + timeout. The deadline is disarmed when the subtree of
the episode is complete at this hub, by an abort and by a reload. A deadline
has expired when (tick - deadline) mod 4096 is below 2048.

The hub checks the groups in index order on engine slots that no other event
uses. A check that finds an armed and expired deadline aborts the group with
cause TIMEOUT. A check that finds nothing writes nothing. A check is forced
after 64 cycles without one, and a forced check can wait one more engine slot
behind an event on its own group. Every group is therefore checked at least
once every NUM_GROUPS × 68 cycles. With REG_PRESCALE at PRESCALE_MIN or above, that is
at most 1024 ticks, well inside the 2048-tick half range of the compare, so
an expired deadline is always seen. Timeouts above 2047 would look expired
when armed and are refused.

The abort follows the expiry by at most NUM_GROUPS × 68 cycles plus the
engine pipeline, provided no link-fault sweep runs. A sweep takes the
checker's slots ahead of the checks, so checks pause while it runs.

Reconfiguration
---------------

CMD_QUIESCE takes one group out of service while the other groups run. On
an ACTIVE group whose episode is incomplete at this hub (its count is not
zero, or no source has arrived yet), the episode is aborted with cause
RECONFIG as in rule 5 of the `Tree protocol`_. Counted members get
OUT_ABORT_RECONFIG, the epoch advances by one, the sense becomes 0 and ABORT
is sent to every neighbour of the group. The group enters QUIESCING instead
of ABORTED, and the B response of the REG_GCMD write is OKAY. A group with
member_mask and child_mask both 0 is treated as incomplete. An ABORTED group
enters QUIESCING at once, with no further abort.

A non-root group whose subtree is complete is waiting for its release. Its
quiesce is accepted with OKAY and changes nothing yet, so the release still
reaches every child. The hub repeats the quiesce on the group, with at
least 32 cycles between repeats and only when no other group command is
waiting. The first
repeat after the release finds the next episode incomplete and aborts it as
above, and the first repeat after an abort finds the group ABORTED. Either
way the group then enters QUIESCING. A local arrival counted between the
release and that repeat gets OUT_ABORT_RECONFIG. A repeat that finds the
group neither ACTIVE nor ABORTED (after CMD_DISABLE of the aborted group,
for example) drops the quiesce, which then is no longer in progress. The
group is left as software set it.

While the group is QUIESCING, local arrivals are refused with
OUT_REF_QUIESCED. The hub then drains the group. It waits until its fold
work has ended, the fan-out jobs queued at that point have left, and the
flits queued on the ports of the group's map (the child ports of child_mask
and, for a non-root group, the parent port of the current route) have been
acknowledged. A port that goes down or retrains during the drain counts as
drained. The group is then QUIESCED. CMD_WRITE and CMD_SET_EPOCH may
rewrite it, and CMD_REENABLE reloads the episode and returns it to ACTIVE.
The drain itself takes one engine slot, for the event that writes QUIESCED,
so the other groups run at full rate throughout.

Up to four quiesces can be in progress at once, each waiting for its
release, waiting to drain or draining. One group drains at a time, and the
others stay QUIESCING until their turn. REG_STATUS bit 3 is set while any
quiesce is in progress and bit 4 while four are. A CMD_QUIESCE of a group
whose quiesce is already in progress is answered OKAY at once, whatever the
group's state, and changes nothing. It takes no place of its own. A
CMD_QUIESCE of any other group while four are in progress is refused with
SLVERR and changes nothing, so the configuration slave never waits for a
release that may depend on other hubs. Software writes it again once bit 4
is clear.

The neighbours of a quiesced hub receive ABORT and end in ABORTED with cause
REMOTE. To change a tree, software quiesces one hub of the group, rewrites
every hub, writes one epoch with CMD_SET_EPOCH at every hub, re-arms the
aborted hubs from the root down and re-enables the quiesced hub last.

Reduction operators
===================

Operands and results are 64 bits wide. acc starts each episode at the
operator's identity (op_identity in the package).

.. list-table::
   :header-rows: 1
   :widths: 12 7 41 40

   * - op
     - Code
     - Result
     - Identity
   * - OP_NONE
     - 0
     - Barrier only. The result is 0.
     - 0
   * - OP_ADD
     - 1
     - Sum modulo 2\ :sup:`64` (signed and unsigned)
     - 0
   * - OP_MIN_S
     - 2
     - Signed minimum
     - 0x7FFFFFFFFFFFFFFF
   * - OP_MIN_U
     - 3
     - Unsigned minimum
     - 0xFFFFFFFFFFFFFFFF
   * - OP_MAX_S
     - 4
     - Signed maximum
     - 0x8000000000000000
   * - OP_MAX_U
     - 5
     - Unsigned maximum
     - 0
   * - OP_AND
     - 6
     - Bitwise AND
     - 0xFFFFFFFFFFFFFFFF
   * - OP_OR
     - 7
     - Bitwise OR
     - 0
   * - OP_XOR
     - 8
     - Bitwise XOR
     - 0
   * - OP_FADD
     - 9
     - FP32 sum in the fold order
     - 0x0000000080000000 (-0)
   * - OP_FMAX
     - 10
     - FP32 maximum
     - 0x00000000FF800000 (-inf)
   * - OP_BADD
     - 11
     - bfloat16 sum in the fold order
     - 0x0000000000008000 (-0)
   * - OP_BMAX
     - 12
     - bfloat16 maximum
     - 0x000000000000FF80 (-inf)
   * - OP_HADD
     - 13
     - binary16 sum in the fold order
     - 0x0000000000008000 (-0)
   * - OP_HMAX
     - 14
     - binary16 maximum
     - 0x000000000000FC00 (-inf)

Code 15 is not an operator. CMD_WRITE refuses an op that the build does not
support, which means code 15 in every build and the six floating-point
operators (FADD, FMAX, BADD, BMAX, HADD and HMAX) when FP32_EN is 0.

Every operator but the three sums FADD, BADD and HADD is associative and
commutative and is combined into acc as each operand is counted, so its
result does not depend on arrival order. The three sums are the fold
operators. They add in the fixed order of `Fold order`_.

Floating-point formats
----------------------

Each floating-point operator works in one format and takes its value from
the low bits of the operand, as the table below gives. It ignores the bits
above them in every operand, whether from a local arrival or from a child's
ARRIVE. Every value it produces has those bits at 0. This holds for the
result that members read, the operand of a RELEASE and the operand of an
ARRIVE sent to the parent. A non-root hub takes the operand of its parent's
RELEASE as received, with any bits above the format.

.. list-table::
   :header-rows: 1
   :widths: 16 14 9 21 14 12 14

   * - Format
     - Operators
     - Bits
     - Sign, exponent, fraction
     - Canonical NaN
     - -0
     - -inf
   * - FP32 (IEEE binary32)
     - FADD, FMAX
     - [31:0]
     - [31], [30:23], [22:0]
     - 0x7FC00000
     - 0x80000000
     - 0xFF800000
   * - bfloat16
     - BADD, BMAX
     - [15:0]
     - [15], [14:7], [6:0]
     - 0x7FC0
     - 0x8000
     - 0xFF80
   * - IEEE binary16
     - HADD, HMAX
     - [15:0]
     - [15], [14:10], [9:0]
     - 0x7E00
     - 0x8000
     - 0xFC00

A NaN is a value whose exponent is all ones and whose fraction is not 0,
quiet or signalling. Every NaN that an operator produces is the canonical
quiet NaN of its format (FP_QNAN, BF16_QNAN or F16_QNAN in the package),
whatever NaN it received. Subnormal inputs and results are kept and are
never flushed to zero.

FMAX, BMAX and HMAX return the canonical NaN when any input is a NaN.
Otherwise they return the largest input by value, with -0 ordered below +0,
so the maximum of +0 and -0 is +0. Subnormals are compared by value. Apart
from +0 and -0, inputs of equal value have equal encodings, so a result that
is not a NaN is exactly one of the inputs.

Fold order
----------

FADD, BADD and HADD add in an order fixed by member slot and port, never by
arrival time. Each add rounds the exact sum of its two operands once, to
nearest even in the operator's own format. A sum that rounds beyond the
largest finite value of the format (0x7F7FFFFF, 0x7F7F or 0x7BFF) is
infinity of its sign. The sum of +inf and -inf, like any add with a NaN
input, is the canonical NaN. The sum of +0 and -0 is +0.

1. The local sum is a balanced pairwise tree over member slots 0 to
   NUM_MEMBERS - 1. Level 1 adds slots 2\ *i* and 2\ *i* + 1, and each
   further level adds nodes 2\ *i* and 2\ *i* + 1 of the level below, until
   one value is left (six levels at 64 members). A slot whose member is not
   in member_mask is -0.
2. The hub's value is ((L + C0) + (C1 + C2)) + C3, where L is the local sum
   and C0 to C3 are the partials received from child ports 0 to 3. A child
   that is not in child_mask is -0.

-0 is an exact identity of this addition, so an absent input may be skipped.
A NaN that is the only input present, and so is passed on without an add,
is still returned as the canonical NaN. This holds at a hub whose only
input is a member and at a hub whose only input is a child's partial. A
root hub releases its value. A non-root hub sends it up as its ARRIVE.

Fold latency
------------

Every group of a fold operator can have an episode open at once, and no
arrival is refused for lack of fold resources. An arrival to such a group
may wait in the arrival queue while the fold sequencer's work items or its
completion entry are taken, and the arrivals behind it in the queue wait
with it.

The three fold operators share the fold sequencer and its adder, whose
latency does not depend on the format, so every figure of this section
holds for each of them. The figures were measured with FADD.

The fold runs as members are counted. The table below gives the fold's
figures in cycles. The first three count from the engine's fold job for the
last input of an episode (S3 of its event) to the cycle in which the
finished sum is offered as an ARRIVE or a release. The burst span counts
from the grant of the third last arrival of the worst member burst to the
same cycle, because in a burst the arrivals also wait for work items and
the two waits trade against each other. In the worst burst the 64 members
of a group without children arrive back to back, and the last eight
arrivals are each the last of its block of eight member slots.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Figure
     - Bound
     - Measured
   * - One member, no children
     - 3
     - 3
   * - Last input a child, at most four of the five top-tree leaves present
     - 6
     - 6
   * - Last input a child, local members and all four children present
     - 7
     - 7
   * - Burst span, sequencer idle when the last eight arrivals begin
     - 34
     - 34
   * - Burst span, work of earlier arrivals still in the sequencer
     - 36
     - 36

Each fold read or write that the table refuses adds a cycle to the first
three figures and up to 2 cycles to the burst span. A result read takes the
table's read port from the fold after TABLE_WAIT_MAX refused cycles, so for
at most one cycle in five.

The fold holds back NULL flits on the port of its offer (the parent port for
an ARRIVE, the child ports of a root's release) only over the last steps of
the fold. The hold begins when the last add of the local sum is issued, or
when a complete local sum waits for delivery to the completion entry or is
found in its fold row, and it stays up through the top-tree adds until the
sum is handed on. A completion without local members is held from the cycle
after its job. The engine holds the port up to and including the cycle of
the job.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Figure
     - Bound
     - Measured
   * - Cycles of fold hold before the offer, most
     - 8
     - 8
   * - Cycles of hold before the offer, least, the engine's included
     - 3
     - 3
   * - Of those 3 cycles, most left to the engine
     - 3
     - 3

Each fold read or write that the table refuses can add a cycle to the first
figure. The second figure is the lead that `Transmit rules`_ require. A
member last at a leaf gives the least hold of the fold alone (the last add,
the delivery of the local sum, and the offer 3 cycles after the add). A
completion by child port 0 alone at a hub without local members is offered
in the cycle after its job, so all 3 cycles are the engine's. The figures
were measured with make unit (fold testbench, test hold, which checks every
offer of every vector with a member last and with a child last).

The burst span for an idle sequencer is derived by enumeration. When the
last eight arrivals begin, each block of eight holds the partials of its
seven earlier members in fold rows (one each at levels 0, 1 and 2), so the
sequencer's behaviour depends only on the order of the eight blocks and on
the cycle of each grant. Swapping the two subtrees of any node above the
blocks changes no decision, so the 315 orders in which each node's left
subtree arrives first cover all 40,320. For each of them the engine grants
an arrival in every slot in which a work item is free, counting the items
reserved by grants not yet at the sequencer, as the scheduler does, and the
job reaches the sequencer 4 cycles after its grant. The worst order gives 34
cycles (fold unit testbench, test burst_orders). In it the last three
arrivals wait 10 cycles beyond their two slots for work items and the last
member's job is followed by 16 cycles of fold. With the earlier arrivals fed
back to back, items of those arrivals that have not yet written their rows
take slots during the last eight. Such an item has at most two adds left,
because no block of eight is complete before its last arrival, and in
2,400 rounds of test burst (seeds 1 to 100) they added at most 2 cycles.
This term is measured, not derived. With members polling their results the
spans measured up to 38 cycles with up to 6 refused fold reads.

The sequencer decides the node whose add was issued in the previous cycle
first and then the waiting node nearest the root. The sibling's row is read
while the sum is still in the adder, so a node climbs one level every 2
cycles with no row write and read between levels. The member burst completes
31 tree nodes, but the adder's issue rate does not set the span. In the
worst order of burst_orders the check stage issues 20 adds in the 34 cycles
of the span, makes 4 claims and 1 delivery, and is empty for 9 cycles, each
of them because every held node was in the adder or in the check stage. No
fold access is refused in that test. Two serial terms make up the span
instead.

* The last member's node climbs six levels. Its first add comes 2 cycles
  after its job at the earliest and the sum is offered 3 cycles after the
  last add, so its fold takes at least 15 cycles. It takes 16 in the worst
  order, because the chain of another node takes the decision once.
* The last three arrivals are granted 14 cycles apart instead of 4, because
  the three work items are held by nodes that wait for their own sums.

A fourth work item lengthened the worst span to 36 cycles, with up to 22
cycles after the last member, and deciding a waiting node nearer the root
ahead of the node in the adder left it at 34. An earlier release served the
lowest level first with a margin for the node in the adder, which held the
arrivals longer, and its span was 38 cycles. Only an add with one cycle of
latency or a second adder would shorten the climb. With a child last and all
five top-tree leaves present, three adds follow the last input and the local
sum is read from its fold row first, so 7 cycles is the least that one
two-cycle adder allows.

Flit format
===========

A flit is four 32-bit beats, sent beat 0 first. The header goes first, so
that a receiving hub can start on a message while the rest of the operand
and the CRC arrive, and ack and credit go in the last body beat, where they
are filled last.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Beat
     - Content
   * - 0
     - Header (flit_beat0_t) with operand [7:0]
   * - 1
     - operand [39:8]
   * - 2
     - operand [63:40] with ack and credit (flit_beat2_t)
   * - 3
     - CRC-32 of beats 0 to 2

.. list-table:: Beat 0
   :header-rows: 1
   :widths: 14 14 72

   * - Bits
     - Field
     - Description
   * - [31:28]
     - ftype
     - flit_type_e
   * - [27:20]
     - group
     - Group index
   * - [19]
     - sense
     - Sense of the episode
   * - [18:16]
     - epoch
     - Epoch of the group
   * - [15:12]
     - op
     - The group's operator when it is a fold operator (OP_FADD, OP_BADD
       or OP_HADD), OP_NONE otherwise. A hub sends and keeps only the fold
       format that this field names (see `Tree protocol`_)
   * - [11:8]
     - seq
     - Sequence number, modulo 16
   * - [7:0]
     - operand_lo
     - operand [7:0]

.. list-table:: Beat 2
   :header-rows: 1
   :widths: 14 14 72

   * - Bits
     - Field
     - Description
   * - [31:8]
     - operand_hi
     - operand [63:40]
   * - [7:4]
     - ack
     - Last sequence number received in order
   * - [3:0]
     - credit
     - Receive-buffer entries freed, modulo 16

.. list-table::
   :header-rows: 1
   :widths: 12 7 81

   * - Type
     - Code
     - Content
   * - NULL
     - 0
     - seq 0, current ack and credit. Beat 1 bit 3 is the echo (see
       `Bring-up`_). Every other field and operand bit is 0.
   * - TRAIN
     - 1
     - Beat 0 is TRAIN_MARKER (0x1DB57A1E), whose ftype field reads TRAIN.
       Beat 1 carries the flags below, other bits 0. Beat 2 is 0, ack and
       credit included.
   * - NAK
     - 2
     - As NULL. ack carries the last sequence number received in order.
   * - ARRIVE
     - 3
     - Sequenced. group, sense and epoch of the episode. The operand is
       the subtree value.
   * - RELEASE
     - 4
     - Sequenced. group and epoch, sense of the episode being released.
       The operand is the episode result.
   * - ABORT
     - 5
     - Sequenced. group, epoch before the abort. Sense and operand are not
       defined and are ignored by the receiver.

Codes 6 to 15 are not used. A flit with an unused code is handled as a flit
with a bad CRC. A message delivered by a link has op OP_FADD, OP_BADD or
OP_HADD when the flit's op field holds that code, and OP_NONE otherwise.

.. list-table:: TRAIN beat 1
   :header-rows: 1
   :widths: 12 22 66

   * - Bit
     - Name
     - Meaning
   * - 0
     - aligned
     - The sender's receiver is aligned.
   * - 1
     - seen aligned
     - The sender has received a good TRAIN with bit 0 set in this session.
   * - 2
     - session
     - The sender's session bit. It toggles every time the port goes DOWN.
   * - 3
     - echo
     - The session bit of the far end's latest TRAIN with bit 0 set. It is 0
       while bit 1 is 0.

CRC
---

Beat 3 is zlib's CRC-32 (reflected polynomial 0xEDB88320, initial value and
final XOR 0xFFFFFFFF) over the 12 body bytes. The bytes are taken beat 0
first, each beat least significant byte first. In Python this is
``zlib.crc32(b0.to_bytes(4, 'little') + b1.to_bytes(4, 'little') +
b2.to_bytes(4, 'little'))``.

Example: ARRIVE for group 0x2A, sense 1, epoch 3, seq 5, ack 15,
credit 2, operand 0x0123456789ABCDEF.

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - Beat
     - Value
     - Note
   * - 0
     - 0x32AB05EF
     - Header, operand [7:0]
   * - 1
     - 0x6789ABCD
     - operand [39:8]
   * - 2
     - 0x012345F2
     - operand [63:40], ack, credit
   * - 3
     - 0x44CE0209
     - CRC over bytes EF 05 AB 32 CD AB 89 67 F2 45 23 01

A TRAIN flit with both flags set and session and echo 0 has beat 3 at
0x39AE1042, and one with every flag clear at 0xB72117A1. These values were
computed with Python's zlib and are among the vectors of
``dv/tests/cases/crc32_vectors.txt`` (generated by
``dv/scripts/gen_crc32_vectors.py``), which the crc test of the link
testbench checks against ddb_crc32.

Link protocol
=============

Each port runs its own link. The link states are DOWN, TRAIN and ACTIVE.

Transmit rules
--------------

* A port starts no flit once ``phy_link_up_i`` has been low for one cycle,
  until the link is up again. The start is registered, so the first beat of
  a flit can still appear in the first two cycles with ``phy_link_up_i``
  low. A flit already started is finished, while the link is down whenever
  ``phy_tx_ready_i`` is high, or else after it is up again ahead of the
  first TRAIN, and the far end's TRAIN search skips its beats.
* A port that is DOWN or TRAIN sends only TRAIN flits, apart from the rest
  of such a flit, back to back. A port
  that is DOWN (disabled, held down or just gone down) sends them with both
  flags clear.
* An ACTIVE port sends, in this priority: a NAK that is owed, replayed
  flits, a new sequenced flit when it holds a credit, and a NULL when one is
  owed. Otherwise it sends nothing.
* A flit, once started, is sent whole. Beats of one flit may be separated by
  cycles in which ``phy_tx_ready_i`` is low.
* Every flit carries the current ack and credit, a replayed one included.
* While a message for an ACTIVE port is on its way, the port starts no NULL
  that is not overdue, whether it is owed for an ack, a credit or a
  keep-alive. The message carries the ack and credit and restarts the
  keep-alive count, in place of a NULL that could hold up its first beat. A
  message is on its way until it is queued for the port. An arrival or child
  ARRIVE that the hub cannot rule out as completing its group, and a RELEASE
  from the parent, hold the port from the cycle after their grant, and an
  arrival that turns out not to complete its group releases the hold after
  one cycle. Any other message is on its way from the cycle in which it is
  decided: an abort decided or a timeout check found expired. An event that
  sends nothing, such as a timeout check that has not expired or an arrival
  ruled out by the count of its group, starts no hold. The sum of an episode
  of a fold operator is on its way only once its local sum is complete or in
  its last add, and not from the completion (see `Fold latency`_). The hold
  does not apply while the port has no credit or no free replay entry for a
  new flit, or has not yet received a good non-TRAIN flit since it came up
  on a TRAIN.
* A NULL can still start in the first cycle of a hold. It has left the wire
  before the message can start when the hold begins at least 3 cycles before
  the message is queued for the port, which holds for every ARRIVE and
  RELEASE. An ABORT is decided in the cycle before it is queued, so a NULL
  can delay its first beat by up to 2 cycles.
* A NULL is overdue once it has been owed for NULL_HOLD_MAX (12) cycles in a
  row with no flit taking the ack and credit. The count restarts in every
  cycle in which a flit takes them (as its beat 2 is formed) and in every
  cycle in which no NULL is owed. An overdue NULL is started as soon as the
  port is free, so an event that in the end sends nothing on the port delays
  its ack, credit and keep-alive by at most 12 cycles.

Bring-up
--------

Bring-up starts when the port is enabled, not held down and
``phy_link_up_i`` is high. The state is then TRAIN.

1. The receiver looks for TRAIN_MARKER in the beat stream. A good TRAIN is
   four beats that start with the marker, have ftype TRAIN and carry a
   correct CRC. After eight good TRAIN flits in a row the receiver is
   aligned, and from then on every four beats from that boundary are one
   flit.
2. The port sends "I am aligned" once its receiver is aligned, and "I have
   seen you aligned" once it has received a good TRAIN with "I am aligned"
   set. Each TRAIN also carries the port's session bit and echoes the
   session bit of the far end's latest aligned TRAIN.
3. The port goes ACTIVE when it receives a good TRAIN with both flags set
   whose echo equals its own session bit, or, once aligned and having seen
   the far end aligned, a good NULL or NAK whose echo equals its own
   session bit. A sequenced flit never completes bring-up. Its next
   sequence number is 0, its last in-order number is 15 (none), it holds
   eight credits and its freed count is 0. The flit that completes bring-up
   is then handled as in ACTIVE.
4. A NULL is owed at ACTIVE. Every NULL and NAK carries, as its echo, the
   session bit of the far end against which the port came up. The NULL
   takes the far end to ACTIVE if it is still in TRAIN.
5. A port that came up on a TRAIN sends no new sequenced flit until it has
   received a good non-TRAIN flit, because the far end may still be in
   TRAIN and would drop it. Until then it sends only NULL and NAK, and a
   TRAIN with both flags set and its own session echoed, received while
   ACTIVE, makes another NULL owed.

A session ends when either port goes DOWN, and the session bit tells the far
end that it has. Flits of an abandoned session can still be on the wire
when the next bring-up starts. A TRAIN of the old session echoes the wrong
bit, and a sequenced flit cannot bring the port up, so none of them is
accepted into the new session. REG_KEEPALIVE must not be 0 on a link that
can lose flits, because a lost NULL can hold both the first sequenced flit
of a session and a returned credit until the next keep-alive NULL.

Sequencing and acknowledgment
-----------------------------

ARRIVE, RELEASE and ABORT are sequenced. Each new one takes the next
sequence number modulo 16 and stays in the eight-entry replay buffer until it
is acknowledged. The ack and credit fields of every good flit are applied,
even when the flit itself is dropped. An ack of *n* acknowledges every
unacknowledged flit up to and including *n*.

A receiver handles each flit in ACTIVE as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Flit
     - Action
   * - Good, sequence number is the expected one (last in-order + 1)
     - Accepted into the receive buffer. The last in-order number advances.
   * - Good, sequence number within the eight before the expected one
     - Duplicate. Dropped, and an acknowledgment is owed again.
   * - Good, any other sequence number
     - Dropped. A NAK is owed.
   * - Bad CRC or unused type
     - Dropped. A NAK is owed.
   * - Good NULL or NAK
     - Only ack and credit are applied. A NAK also starts a replay.

After a NAK the receiver sends no other NAK until the expected flit has been
accepted. The sender, on a NAK with ack *n*, replays every unacknowledged flit
after *n*, oldest first, with their original sequence numbers and bodies.
The replay and receive buffers hold ARRIVE, RELEASE and ABORT flits only.

A flit that is being replayed when an acknowledgment frees its entry is
still sent to the end. If the entry is refilled at once, the beats of that
flit that follow the refill can carry part of the new message's operand
behind the old header. The CRC covers the beats as sent, and the far end
drops the flit as a duplicate either way.

The replay timer covers a lost NAK or acknowledgment, a far end that stops
acknowledging and a PHY that stops taking beats. It runs while the port is
ACTIVE (for the parent pair, the port of the current route) and either a
sent flit is unacknowledged or the PHY holds a beat (``phy_tx_valid_o``
high and ``phy_tx_ready_i`` low). It restarts when an acknowledgment frees
an entry, when a replay is counted, and in every cycle in which neither
condition holds. A flit that waits only for a credit or a free replay entry
therefore runs no timer. When the timer reaches REG_REPLAY_TIMER cycles with
a flit unacknowledged, the port starts a replay of every unacknowledged
flit. An expiry while the PHY holds a beat and no flit is unacknowledged
replays nothing but is counted as a replay. Each replay counted, whether
started by a NAK or by an expiry, increments REG_LINK_REPLAYS. The count of
replays restarts when an acknowledgment frees an entry and when the PHY
takes a beat while no flit is unacknowledged. Once REG_RETRY_LIMIT replays
have been counted, the next NAK or expiry that would start or count a
replay takes the link down instead.

A port whose far end acknowledges nothing therefore goes down at most
(REG_RETRY_LIMIT + 1) × (REG_REPLAY_TIMER + 1) cycles after its last
acknowledgment, or after it starts the next sequenced flit if that is
later. A port with no flit unacknowledged whose PHY takes no beat while
``phy_link_up_i`` stays high goes down after REG_RETRY_LIMIT counted
expiries, (REG_RETRY_LIMIT + 1) × (REG_REPLAY_TIMER + 1) cycles after the
stall begins. This is 485 cycles at the reset values. An acknowledgment
received during a stall restarts the count, and the port then goes down
that many cycles after it. A far end that acknowledges every flit but holds
its credits never takes the port down (see `Credits and NULL`_).

Receive timing
--------------

A message is visible to the hub's units one cycle after the last beat of its
flit arrives. A hub port can also start on an in-order message one cycle
after its header beat arrives, while the rest of the flit is still on the
wire (see the microarchitecture manual, Link datapath). Nothing of a message
whose flit then fails its CRC reaches the group table or any output, so this
is invisible at the hub's ports except in the latency.

Credits and NULL
----------------

The credit field is the receiver's count of receive-buffer entries freed
since ACTIVE, modulo 16. The sender holds 8 minus (new sequenced flits sent
minus freed count) credits and sends a new sequenced flit only when it holds
a credit and a free replay entry. Because the count is cumulative, a lost
flit loses no credit.

A NULL is owed when no sequenced flit can be sent and the ack or credit value
has changed since the last flit sent or a duplicate must be acknowledged,
credit-blocked included. A NULL is also owed as a keep-alive once
REG_KEEPALIVE cycles have passed since the last flit started (0 disables the
keep-alive). A message on its way can hold an owed NULL back until it is
overdue, as `Transmit rules`_ allow.

The hold delays a keep-alive by at most NULL_HOLD_MAX cycles. While its PHY
is ready, a port therefore starts a flit at least every REG_KEEPALIVE +
NULL_HOLD_MAX + 2 cycles, and the far end's idle-down is never reached while
its REG_IDLE_DOWN is at least that. A port that waits for credit is not held,
and its keep-alive goes out on time.

Flits that wait for credit run no replay timer (see `Sequencing and
acknowledgment`_). A far end that acknowledges every flit and keeps the link
up with its NULLs can therefore hold its credits for any time without taking
the port down, and REG_LINK_REPLAYS does not change meanwhile.

A hub frees an entry of a port's receive buffer, and so returns a credit,
when its scheduler takes the message at the head of that buffer. The
scheduler takes a message only while the hub has room for everything that
the message can send. A message from the parent route needs a free fan-out
job, and a message from a child port needs a free fan-out job and a free
replay entry of the parent route. A parent route that is not ACTIVE always
has room. Once there is room, a message of a child port is taken within 63
grants (126 cycles) and one of the parent port within two, apart from the
fold waits that `Other groups`_ gives. A conforming hub therefore holds a
port's credits for longer only while its fan-out queue is full behind a job
whose child port has no free replay entry, or while its parent route has no
free replay entry. The hold ends when the port that it waits for makes
progress or goes down. If that port's far end makes no progress, the port
goes down within the holding hub's own link-down bounds, set by that hub's
REG_REPLAY_TIMER and REG_RETRY_LIMIT, which need not equal this hub's. If
its far end is a conforming hub that acknowledges every flit but holds its
credits, that hub does so only for the same reasons. A message from the
parent route needs no replay entry, so a wait on a child port never leads
back up the tree, while a wait on the parent route can lead to a wait on a
child port of the hub above. Every chain of such holds therefore ends at a
port that makes progress or goes down, provided that the parent routes of
all hubs form a tree, before and after every failover. Where two hubs are
each other's parent, directly or through a backup parent port, their
fan-out queues can wait on each other's credits, and no timer ends that
wait. How long a hold lasts depends on the
traffic and the timers of the other hubs, and no fixed bound is given for
it.

A far end that never returns its credits is not a conforming hub. The port
stays ACTIVE and its replay buffer fills with flits that are never sent. On
a child port, a fan-out job for the port waits at the head of the queue, and
once the queue is full the hub grants no event at all. On the parent route,
the hub grants no local arrival, child message, group command, timeout check
or sweep visit. This lasts until the far end returns credits or the port
goes down for a cause in `Link down`_, and a REG_GCMD write that waits
meanwhile holds every later configuration write (see `Group commands`_).

Link down
---------

A link leaves ACTIVE or TRAIN and goes DOWN on any of these causes:

* ``phy_link_up_i`` low,
* a NAK or expiry after REG_RETRY_LIMIT replays counted without progress,
  as in `Sequencing and acknowledgment`_, which covers a far end that
  acknowledges nothing and a PHY that takes no beat,
* a retrain written to REG_LINK_CTRL,
* a change of the parent route, on both parent ports,
* enable cleared or the port held down,
* a good TRAIN received while ACTIVE, unless it has both flags set and
  echoes the port's session bit (such a TRAIN is dropped, because the far
  end sends it until it sees the first non-TRAIN flit),
* no good flit received for REG_IDLE_DOWN cycles while ACTIVE.

Because a port that is down sends only TRAIN with cleared flags, a fault at
one end takes the other end down too. Going down discards the port's replay
and receive buffers and, when the link was ACTIVE, sets REG_FAULT bit *p* and
starts the link-fault sweep (see `Link retrain`_). A port is held down while
its fault sweep has not finished, so it cannot retrain before its own end has
aborted every group that uses it. The parent port that is not the current
route is not held down, and a route change retrains both parent ports (see
`Parent route and failover`_).

Tree protocol
=============

Each direction of a link carries one class of message. Child-to-parent
carries ARRIVE and upward ABORT. Parent-to-child carries RELEASE and downward
ABORT. The rules for one group at one hub are these.

1. A received ARRIVE, RELEASE or ABORT whose epoch differs from the group's
   epoch is stale. It is dropped, counted in REG_STALE_COUNT and changes
   nothing.
2. An ARRIVE from a child port in child_mask, with the current epoch and
   sense and an operator that matches the group's, in state ACTIVE, is
   counted once and its operand combined. A second ARRIVE from the same
   child in one episode, or one with the wrong sense, is a protocol error.
3. When the count reaches zero the subtree is complete and the deadline is
   disarmed. A root hub releases at once. A non-root hub sends an ARRIVE with
   its value to the current parent route and waits. If the route port is not
   ACTIVE in the cycle in which the engine grants the completing event or two
   cycles later, the ARRIVE could not be delivered, so the hub aborts the
   group with cause LINK instead (rule 5). The completing source is counted
   first, so a local member that completes the subtree gets OKAY and then the
   abort outcome with the other counted members, and a child that completes it
   gets the ABORT. For a fold operator this is decided at the count, and the
   fold gets no completion. The ABORT towards the parent route is discarded,
   so the parent is not told, and software recovers the tree as in
   `Recovery after link loss`_.
4. A RELEASE from the current parent route, with the current epoch and
   sense, at a non-root hub whose subtree is complete releases the episode.
   The hub flips the sense, reloads the episode, releases its counted members
   with the RELEASE's operand as result and sends RELEASE with that operand to
   every port of child_mask. A root hub does the same with its own value when
   it completes. A RELEASE with the current epoch in any other case is a
   protocol error.
5. An ABORT with the current epoch aborts the group, and so does every local
   cause: a timeout, a link fault, a quiesce of an incomplete episode, an
   ARRIVE with the current epoch from a mapped child to a group that is not
   ACTIVE, and an ARRIVE with the current epoch from a mapped child to an
   ACTIVE group whose operator does not match the group's. The hub sets state
   ABORTED with the cause (a DISABLED, QUIESCING or QUIESCED group keeps its
   state), advances the epoch by one modulo 8, sets the sense to 0 and applies
   the abort to its counted members. It then sends ABORT with the old epoch to
   every neighbour of the group, which means every port of child_mask and, for
   a non-root group, the current parent route. Only a received ABORT skips the
   port it came from. An abort caused by an ARRIVE is also sent back to that
   ARRIVE's sender. Hubs already past that epoch drop the ABORT, so the
   broadcast ends with every hub one epoch further and sense 0.
6. A deadline runs only while the episode is open at this hub and its
   subtree is incomplete. A hub that waits for a release cannot time out.
7. Arrivals to an ABORTED group are refused until software re-arms it. REARM
   keeps the epoch and the sense. If a re-armed child's ARRIVE reaches a
   parent that has not been re-armed yet, rule 5 aborts the whole tree again,
   the child included, and the epochs stay consistent.
8. Events from the parent ports never produce an upward message. A RELEASE
   with the current epoch is applied as in rule 4 even when a child port of
   the group is down. Nothing is sent through the down port, and the abort for
   that port is left to its link-fault sweep. An ABORT from the parent is sent
   to the children only.
9. An ARRIVE with the current epoch from a child port that is not in
   child_mask is answered with ABORT of that epoch to that port only. The
   group is unchanged and nothing is counted.

Cause REMOTE is recorded for a received ABORT and for an abort caused by an
ARRIVE. A DISABLED, QUIESCING or QUIESCED group can be aborted only by such
a flit, so it records cause REMOTE and keeps its state. The abort of rule 3
for a route that is not ACTIVE sets no REG_FAULT bit and starts no sweep.
The link-fault abort applies only to a group in state ACTIVE, so one
loss aborts a group at most once at each end.

The following received flits are protocol errors. They are dropped, counted
in REG_PROTO_COUNT and set REG_FAULT bit 9.

* An ARRIVE on a parent port, or a RELEASE on a child port
* A flit whose group is not below NUM_GROUPS
* The cases named in rules 2 and 4
* An ARRIVE with the current epoch from a mapped child to an ACTIVE group
  whose operator does not match the group's, which also aborts the group
  (rule 5)
* A RELEASE or ABORT with the current epoch on a parent port for a root
  group, and an ABORT with the current epoch from a child port that is not
  in child_mask

The port class and the group range are checked before the epoch, so the
flits of the first two items are not counted as stale. The map is checked
after the epoch, so a RELEASE or ABORT on a parent port for a root group and
an ABORT from a child port outside child_mask are counted as stale when
their epoch differs from the group's (rule 1). An ARRIVE with the current epoch is then
checked in this order: the sender in child_mask (rule 9), the state ACTIVE
(rule 5), the operator (rule 5), a fault on a port of the group (rule 5,
cause LINK), and the sense and a repeat from the same child (rule 2). An
ARRIVE that aborts its group for a fault is not counted, as stale or
otherwise.

The operator check compares fold formats, because a receive buffer keeps no
more of the op field. The fold format of an ARRIVE is FP32 for op OP_FADD,
bfloat16 for OP_BADD, binary16 for OP_HADD and none for every other code,
and that of the group follows from its operator in the same way. The two
operators match when their fold formats are equal. An FADD or a BADD ARRIVE
to an HADD group therefore aborts the group, and so does an ARRIVE without
a fold format to a group of a fold operator, or the reverse. Any two
operators without a fold format match, for example OP_ADD and OP_MAX_U, or
OP_FMAX and OP_BMAX, and the parent then combines the child's operand by
its own operator.

Recovery after link loss
------------------------

After any link loss, and after any other abort with cause LINK, the hubs of
a tree can have aborted a different number of times. Software must therefore
quiesce the group at every hub where it is still ACTIVE and write one common
epoch and sense with CMD_SET_EPOCH at every hub of each affected tree before
it re-arms them. A safe choice is the furthest-advanced epoch among the hubs of the tree
(read with CMD_READ), because every abort still in flight carries an older
one. Software should re-arm after the lost port is ACTIVE again and REG_STATUS
bit 2 reads 0 at both ends, since a group that uses a port under fault is
aborted again by its next event.

A group that is re-armed below a parent that still holds the old epoch does
not recover by itself. Its next ARRIVE is stale at the parent (rule 1), a
waiting hub never sends its ARRIVE again, and a hub that waits for a release
cannot time out (rule 6), so its members wait without a bound. Software
recovers such a tree from the top. It quiesces the group at the parent,
writes the child's epoch there with CMD_SET_EPOCH, re-enables it and
quiesces it again, which sends an ABORT with the child's epoch down the
tree, and then aligns the tree as above. A quiesce at the waiting hub
itself waits for a release that does not come and holds one of the four
quiesce places until the parent's ABORT arrives.

A link loss can give members of one episode different outcomes. When the
link between a mid hub and a leaf fails while the mid hub's ARRIVE is
travelling up, the root can still release its own members, while the
members under the mid hub see the abort with cause LINK. Every member still
sees exactly one outcome.

Epochs are 3 bits wide, so a flit whose group is aborted eight times while
the flit waits would match again. This cannot happen in the hub, because a
received flit waits at most the scheduler's starvation bound (63 grants)
after it reaches the head of its receive buffer, while every abort after the
first needs software to re-arm the group.

Parent route and failover
-------------------------

Every non-root group sends its ARRIVEs and upward ABORTs to the current
parent route and takes RELEASE and ABORT from it. The route is port 4 after
reset, is shown in REG_STATUS bit 1, and changes only by a REG_ROUTE write or
by failover. With BACKUP_EN at 0, REG_ROUTE reads 0, a write to it gets OKAY
and is ignored, and REG_FAULT bits 10 and 11 stay 0.

The parent port that is not the route is not held down. It trains and can be
ACTIVE, but it sends only TRAIN and NULL flits and never delivers a
sequenced flit. Messages offered to it are dropped. A good ARRIVE, RELEASE or
ABORT that it receives is dropped without a NAK or an acknowledgment, and a
bad flit is dropped without a NAK. A far end that sends sequenced flits to
this port therefore replays them until its retry limit takes the link down.

The two parent ports share one replay store and one receive store. A route
change, by REG_ROUTE or by failover, therefore retrains both parent ports in
the cycle in which the route changes.

* The port that loses the route discards its queued, unacknowledged and
  received flits. If it was ACTIVE, its REG_FAULT link bit is set and a link-fault
  sweep starts, as for any link loss.
* The port that gains the route carried no sequenced flit, so its retrain
  loses nothing. No REG_FAULT bit is set and no sweep starts for it.
* A far end that was ACTIVE sees TRAIN and goes down, and its hub reports a
  link loss.
* The new route carries traffic once its bring-up has completed, with
  sequence numbers from 0. No flit that either far end sent before the change
  is delivered after it.

A non-root group whose subtree completes while the route port is not
ACTIVE is aborted with cause LINK (`Tree protocol`_ rule 3), so software
must see the new route port ACTIVE in REG_LINK_STATUS before it enables or
re-arms a non-root group after a route change.

Failover follows these rules.

1. The route moves only for a loss of the port that carries it. A loss of
   the other parent port or of a child port never moves it.
2. The decision is taken on the first clock edge after the link-fault sweep
   that covers the loss has finished and its last event has left the engine.
   A further loss during the sweep extends it and delays the decision until
   the extended sweep ends.
3. If port 4 was the route and port 5 is ACTIVE at that edge, the route
   becomes port 5 and REG_FAULT bit 10 is set. Otherwise the route stays and
   bit 11 is set. A loss of port 5 while it is the route always sets bit 11,
   and the route does not move back to port 4 by itself.
4. Bits 10 and 11 are set one cycle after the decision, so every affected
   group is already aborted when software sees them.
5. Every ACTIVE non-root group is aborted with cause LINK, by the sweep or by
   its next event, whether its episode is open or not. Root groups are not
   touched.
6. A REG_ROUTE write sets the route from the next cycle and cancels a
   decision that is still waiting, including one due in the same cycle.
   Nothing is reported for a cancelled decision. A loss of the route port in
   the same cycle as the write starts no decision.
7. Software must change REG_ROUTE only while no non-root group is ACTIVE.
   The write aborts nothing, and events already granted hold up-message
   reservations taken against the old link.

After a failover, software recovers each tree in this order. It waits until
port 5 is ACTIVE again after its retrain, writes the group at the backup
parent with the new child port (CMD_WRITE), sets that group's epoch to the
leaf's with CMD_SET_EPOCH, enables or re-arms it, and then re-arms the group
at the leaf. Port 4 may retrain, but it is not used until software writes
REG_ROUTE back to 0.

Requests that meet
==================

Events on one group are applied in the order in which the engine grants them.
The table gives the outcome wherever two requests can meet on one group,
register or port.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests
     - Outcome
   * - Timeout check and the completing arrival of an episode
     - Whichever is granted first is applied first. Either the episode
       completes and the check finds the deadline disarmed, or the group is
       aborted with cause TIMEOUT and the arrival is refused with
       OUT_REF_ABORTED (OUT_REF_MARKED if it was still queued when the abort
       was written). Never both.
   * - Release of episode *n* written to the table, and a local arrival
       granted in the next engine slot
     - The arrival is counted in episode *n* + 1, with the new sense. A member
       of episode *n* is pending until the fan-out releases it, so an
       arrival it makes earlier is refused as busy.
   * - Last W beat of a member's arrival accepted in the cycle of the
       release, abort or refusal of its previous arrival
     - Busy. The pending state before that cycle's update decides.
   * - Group command and an arrival or message on one group
     - Applied in grant order. For example, an arrival granted before REARM is
       refused with OUT_REF_ABORTED, and one granted after it is counted.
   * - Result or status read sampled in the cycle of the member's release or
       abort
     - The read returns the value before the outcome (status shows pending
       1) and does not clear the wake line.
   * - Result or status read sampled in the cycle in which the member's
       arrival is accepted
     - The read returns the value before the arrival.
   * - Result read sampled in the cycle in which the engine counts or
       refuses the member's arrival
     - The read returns the result before the decision.
   * - Result read waiting for the table's read port while the member's
       arrival is counted and another release takes the row it dropped
     - The read is sampled when it is granted and returns 0. A row freed and
       reused while a read waits is never returned.
   * - Abort of a group and arrivals to it
     - Counted members get the abort outcome. Arrivals accepted but not yet
       granted, including one accepted in the cycle the abort is written, are
       marked and refused with OUT_REF_MARKED. An arrival granted before the
       abort was written and decided after it is refused with
       OUT_REF_ABORTED.
   * - Abort still in the fan-out and CMD_REARM, CMD_ENABLE or
       CMD_REENABLE of the group
     - The command waits until the abort has left the fan-out (see
       `Group commands`_). An arrival meanwhile is refused as the group's
       state says, so no member is counted in the next episode while the
       abort waits. The abort also matches only the aborted epoch.
   * - Abort still in the fan-out, CMD_SET_EPOCH back to the aborted
       epoch, and CMD_REARM
     - CMD_SET_EPOCH waits until the abort has left the fan-out, so the
       abort has been applied to the members it counted before any member
       can be counted under that epoch again. Every member of the re-armed
       episode is counted once.
   * - Quiesce and a release travelling down
     - A quiesce of a group whose subtree is complete is accepted and waits.
       The release reaches every child, and the group is then quiesced,
       aborting the next episode.
   * - Quiesce while another group drains
     - Accepted. The group enters QUIESCING and drains after the first.
   * - Quiesce of a group whose quiesce is in progress, with four in
       progress
     - Answered OKAY at once, with nothing changed.
   * - Quiesce of a fifth group, with four in progress
     - Refused with SLVERR, with nothing changed. Where one of the four
       ends within a few cycles of the write, the order is free, and the
       quiesce is either refused or accepted.
   * - Link loss during a reconfiguration drain
     - The port counts as drained.
   * - Two arrivals of one member
     - The second is refused as busy while the first is pending.
   * - Two group commands
     - Executed one at a time in the order written.
   * - Link-fault sweep and timeout checks
     - The sweep goes first. Checks resume after it.
   * - Link loss and a local arrival, a child ARRIVE that passes the map,
       state and operator checks, or a timeout check on a group that uses the
       port, before the sweep reaches the group
     - The event aborts the ACTIVE group with cause LINK first, then is
       handled against the aborted group. A RELEASE (rule 8), an ABORT and a
       group command are handled as usual.
   * - Received ABORT and a local abort cause on one group
     - The first granted sets the cause and advances the epoch. A received
       ABORT granted second is then stale.
   * - Two child ARRIVEs on one group in consecutive slots
     - Each is counted once.
   * - Arrivals of several members, or ARRIVEs from several child ports, to
       one group in the same cycle
     - The grant order is free. The outcome does not depend on it, because
       counting and every operator but the fold operators are order
       independent, and FADD, BADD and HADD add in the fixed order of `Fold
       order`_.
   * - A read and a write on the arrival slave
     - The R and B channels are independent, and the order between their
       responses is free.
   * - RELEASE from the parent while a child port of the group is down
     - Applied as usual (rule 8). Nothing is sent on the down port.
   * - RELEASE and the deadline of the same episode
     - Cannot meet (rule 6).
   * - Re-armed child's ARRIVE at a parent not yet re-armed
     - The whole tree aborts again (rule 7).
   * - Second link loss while a sweep runs
     - The sweep is extended to visit every group again. Every port lost
       meanwhile stays held down until it ends, and a failover decision
       waits for the end of the extended sweep.
   * - Loss of the route port and a REG_ROUTE write
     - The write wins, in the same cycle or while the decision waits. The
       route is as written and neither REG_FAULT bit 10 nor bit 11 is set.
   * - Loss of port 5 while a decision on the loss of port 4 waits
     - Route lost. The route stays at port 4 and REG_FAULT bit 11 is set.
   * - Local arrival to a group of a fold operator while the fold's
       completion entry or its work items are taken
     - The arrival waits at the head of the arrival queue until a work item
       is free, and until the completion entry is free unless it cannot
       complete the episode. It is never refused for it.
   * - Configuration write and read of one register in the same cycle
     - The read returns the value before the write.
   * - Clearing write to REG_FAULT or a counter and a new event in the same
       cycle
     - The event is kept. The fault bit stays set, or the counter reads 1.

Performance
===========

The hub is measured against these targets.

* In a 21-hub tree of three levels with PHY models of 8 cycles each way, at
  most 120 cycles pass from the last accepted arrival at any leaf to the last
  wake line, for every operator. The case in which every leaf completes in the
  same cycle is checked against the same bound.
* One hub, the root of 8 disjoint groups of 8 members, accepts at least 0.45
  arrivals per cycle with its 64 members arriving at random.
* With the PHY models corrupting one flit in 1,000, every episode completes
  exactly once and the mean barrier latency rises by no more than 15 %.

Per-hub allowances
------------------

The first target is checked by the path analysis of `Latency path`_,
which is built from the allowances below. They are design figures and not
part of the requirement. Each allowance is counted between two events at
the hub's own pins, at the clock edge that samples them. A wake line counts
at the edge that sets it. The first table gives the figure of an undisturbed
event, which finds the engine, the port and the result and fold table free.
It includes the cycle the event can lose to the phase of the engine, which
takes an event every second cycle.
BADD and HADD run the fold of FADD with the same figures (`Fold latency`_),
so every FADD allowance and every FADD figure of `Latency path`_ and
`Other groups`_ holds for them as well.

.. list-table::
   :header-rows: 1
   :widths: 52 16 32

   * - Allowance
     - NONE, ADD
     - FADD
   * - A, leaf, acceptance of the last W beat to the first transmitted
       beat of the ARRIVE
     - 8
     - 11 with one member, 37 in the worst burst of 64 members
   * - B, mid hub, last received beat of the last child ARRIVE to the
       first transmitted beat of the ARRIVE
     - 5
     - 11, or 12 at a hub with local members
   * - B, root, last received beat of the last child ARRIVE to the first
       transmitted beat of a RELEASE
     - 5
     - 11, or 12 at a hub with local members
   * - B, mid hub, last received beat of the RELEASE to the first
       transmitted beat of a RELEASE to a child
     - 5
     - 5
   * - C, leaf, last received beat of the RELEASE to the wake line
     - 4
     - 4

The causes below add to the figure of their hub. `Latency path`_ gives
when each can occur.

.. list-table::
   :header-rows: 1
   :widths: 52 16 32

   * - Cause
     - NONE, ADD
     - FADD
   * - Another member's arrival waiting ahead of the last one at a leaf,
       outside the burst
     - 1
     - 1
   * - Child ARRIVEs of the group queued ahead of the last one at a mid
       hub or the root
     - 2 each
     - 2 each
   * - A forced timeout check
     - 2
     - 2
   * - Any other timeout check
     - 0
     - 0
   * - A NULL flit ahead of the message
     - 3
     - 3
   * - A fold read or write that the table refuses
     -
     - 2 each in the burst, 1 each otherwise
   * - The release write at the leaf held behind fold writes
     - up to TABLE_WAIT_MAX (4)
     - up to TABLE_WAIT_MAX (4)

A hop takes 11 cycles from the first beat sent to the last beat received
(three beats after the first, and the PHY's 8 cycles).

An undisturbed integer arrival is granted 2 cycles after its W beat at
worst, and its ARRIVE starts 6 cycles after the grant, 2 cycles after the
engine's S3. The FADD figures add the fold's figure (`Fold latency`_),
counted from S3, to the integer ones: 3 cycles for one member, and 6 or 7
cycles after a last child. The figure of A in the worst burst is derived
under `Fold latency`_. It is the burst span of 36 cycles plus one, because
the last W beat is accepted in the cycle after the grant of the third last
arrival at the earliest and the sum leaves 2 cycles after the fold offers
it, so that A is the span plus 2 minus 1.

The events of one group of a fold operator are spaced by one rule. An event
that can abort or release an episode of the group, an arrival or child
ARRIVE of the group included, waits one engine slot behind an arrival or
child ARRIVE of its group granted in the slot before, unless the count that
the earlier one read had two or more sources missing, so that it cannot have
completed the episode. The hub takes that count from the earlier event's
group table read, which includes the write of the event before it, in the
slot after its grant. Four child ARRIVEs of one such group that arrive
together are therefore granted at *t*, *t* + 2, *t* + 4 and *t* + 6,
whatever group the latest table write was to. The same count decides
whether an arrival or ARRIVE of such a group takes the fold's completion
entry, which only one that may complete the episode needs. In the
slot after a counting event of its group it takes the entry unless that event
read three or more missing, and in any other slot unless the latest table
write was to its group and left two or more missing. Timeout checks, sweep
visits, commands and parent messages hold no event, and in a build without
FP32_EN the rule holds no event at all.

Latency path
------------

The path runs from the first leaf through its mid hub, the root and a mid
hub to the last leaf, whose wake line rises last. The measurement starts at
the last accepted W beat at any leaf. Every leaf's last arrival is accepted
no later than that, so every ARRIVE that a mid hub waits for leaves its leaf
within A of the start, and the first leaf is whichever leaf sends the last
of them. In the same way every ARRIVE that the root waits for leaves its mid
hub within B of that hub's last child ARRIVE.

The analysis takes the tree of the target carrying one group, with local
members only at the leaves, no flit lost or corrupted, and a build with
FP32_EN. The causes of the table above occur as follows.

* Another event of the group granted ahead of the path's event costs its
  slot. The spacing rule adds no slot in a tree that carries one group,
  because the count that the earlier event read is known in the slot after
  its grant.
* A timeout check is forced after SCAN_FORCE_CYCLES (64) cycles in which no
  check was granted, and it then takes a slot from every other source.
  Other checks take only slots that no source wants and hold no port, so
  they never delay the path.
* A NULL flit delays a message only if it is still on the wire when the
  message could start. Every ARRIVE and RELEASE holds its port for at least
  3 cycles before it is queued (`Transmit rules`_), so a NULL that started
  before the hold has left the wire in time, and during the hold a NULL
  starts only once it is overdue. A NULL is overdue only after NULL_HOLD_MAX
  (12) cycles in which it was owed and could not start, which needs the
  port held or busy for that long. On this path no hold lasts that long, as
  the hubs below show, and a port carries no other flit, so no NULL meets a
  message of the path.
* A fold read or write that the table refuses delays the member burst by up
  to 2 cycles, because a node whose read is refused in the adder's cycle
  returns to its slot and is decided again two cycles later. A result read
  takes the port after TABLE_WAIT_MAX refused cycles, so at most one fold
  access in five is refused.

.. list-table:: Causes on the path
   :header-rows: 1
   :widths: 16 54 15 15

   * - Hub
     - Cause
     - NONE, ADD
     - FADD
   * - First leaf
     - Another member's arrival waiting ahead of the last one (leaves of
       more than one member, outside the burst)
     - 1
     - 1
   * -
     - The worst burst of 64 members, in place of the row above
     -
     - 26
   * -
     - A forced timeout check (leaves of more than 32 members)
     - 2
     - 2
   * -
     - Fold reads refused during the burst
     -
     - 2 each
   * - Mid hub, up
     - The other three child ARRIVEs of the group in the same cycles (every
       leaf completes in lockstep)
     - 6
     - 6
   * - Root
     - The other three child ARRIVEs of the group in the same cycles
     - 6
     - 6
   * - Mid hub, down
     - None
     -
     -
   * - Last leaf
     - None
     -
     -

The burst row is A in the burst (37) less the undisturbed 11.

The other causes cannot occur on this path, for these reasons.

At the first leaf, the last accepted W beat starts the clock, so no arrival
of the group follows it. W beats are accepted only while fewer than two
arrivals wait for a grant, so at most one arrival is ahead, and none at a
one-member leaf. Only a leaf of more than 32 members arriving together can
keep every slot busy for the 64 cycles that force a check, and a
one-member leaf, whose engine is never full, meets none. The parent port is
held by the last arrival from the cycle after its grant until its ARRIVE is
queued, 4 cycles for NONE and ADD. For FADD the engine holds it through S3
and the fold from the cycle after its job (3 cycles with one member), or
the fold from the issue of the last add of the burst, at most 8 cycles plus
one per refused access before the offer. Each arrival of the burst that the
count does not rule out holds the port for one cycle, and the slots of a
burst are two cycles apart, so a due NULL finds a free cycle between them.
The fold of a single member reads no row, so a one-member FADD leaf meets no
refusal.

At the mid hub on the way up, each child sends one ARRIVE per episode, so at
most three events of the group can be ahead of the last. Lockstep ARRIVEs
are granted 2 cycles apart, because each one reads the count that the one
before it left. The first three cannot complete the group and hold nothing,
and the last holds the parent port for 4 cycles (NONE, ADD) or through S3
and the fold's top tree (at most 10 cycles for FADD). With no local
members, the top tree of the fold reads no row and meets no refusal (a hub
with local members counted earlier takes 7 cycles after the last child and
can meet 2 refusals). A forced check needs a full engine for 64 cycles,
which four ARRIVEs do not make. No other completion can hold the group's
completion entry.

At the root the same holds, and the RELEASE leaves on the child port of the
last mid hub. The acknowledgment of that hub's ARRIVE falls due in the cycle
after the flit's last beat. The port is not held before the last ARRIVE is
granted, so the acknowledgment leaves at once as a NULL, and from the grant
the port is held until the RELEASE is queued, for less than NULL_HOLD_MAX
cycles. A keep-alive that falls due in that time waits for the RELEASE.

At the mid hub on the way down, the subtree has been complete since its
ARRIVE went up, so the only events of the group are the RELEASE and timeout
checks. The fan-out queue is empty, so the RELEASE is sent from S3, 6 cycles
after its grant. The port to the last leaf is held for it from the cycle
after the grant, so no NULL meets it.

At the last leaf, every member of the group is counted and pending, and a
second arrival of a pending member is refused as busy without the engine,
so no event of the group can be ahead of the RELEASE. No other group has
fold writes in this tree, so the release write does not wait. Nothing is
transmitted.

.. list-table:: Latency path
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Segment
     - NONE, ADD, one-member leaves
     - NONE, ADD, 64-member leaves
     - FADD, one-member leaves
     - FADD, 64-member leaves in the burst
   * - First leaf
     - 8
     - 8 + 1 + 2 = 11
     - 11
     - 37 + 2 = 39
   * - Four hops
     - 44
     - 44
     - 44
     - 44
   * - Mid hub, up
     - 5 + 6 = 11
     - 11
     - 11 + 6 = 17
     - 17
   * - Root
     - 5 + 6 = 11
     - 11
     - 11 + 6 = 17
     - 17
   * - Mid hub, down
     - 5
     - 5
     - 5
     - 5
   * - Last leaf
     - 4
     - 4
     - 4
     - 4
   * - Path, against 120
     - 83
     - 86
     - 98
     - 126, or 152 with fold reads refused

NONE and ADD are within the bound with 37 cycles to spare, or 34 with
64-member leaves, and FADD with one-member leaves with 22. FADD with a
64-member leaf in its worst burst exceeds the bound: 124 cycles with no
forced check and no table refusal, and 126 with the check. Members that
poll their results during the burst can take the table's read port from
the fold. A refused fold read costs up to 2 cycles, and a result read takes
the port only after TABLE_WAIT_MAX (4) refused cycles, so two refused fold
reads are at least five cycles apart. The first leaf's segment of 39 cycles
then holds at most 13 refusals and grows to 65 cycles, which gives 152
cycles for the path. The fold testbench measured up to 6 refused reads in
such a burst (`Fold latency`_). The excess comes
from the burst at the first leaf, whose 64 member operands are summed on the
one adder. Its span is set by the six-level climb of the last member's node
and by the wait of the last three arrivals for the fold's work items
(`Fold latency`_), and only an add with one cycle of latency or a second
adder would shorten it. The requirement is therefore not met for FADD, BADD
and HADD at a leaf of 64 members in that burst.

Other groups
------------

The sums above hold for a tree that carries one group. Traffic of other
groups adds to them as follows, at each hub on the path.

Each event of another group that the engine grants while the path's event
is eligible and waiting adds 2 cycles. The scheduler's holds match the
group, so an event of another group never holds the path's event. The
fairness of the scheduler bounds the number of such events:

* An event at the arrival queue or at a child port (the first leaf, the
  mid hub on the way up and the root) is a round-robin source. At most
  62 events are granted ahead of it: one from each of the six other
  round-robin sources, each of them after up to eight grants to the parent
  ports, and eight parent grants before its own. This adds at most 124
  cycles.
* An event at the parent port (the mid hub on the way down and the last
  leaf) is granted first. At most one round-robin grant, after eight parent
  grants in a row, and the messages ahead of it in its own receive buffer
  are granted before it, 2 cycles each.
* A forced check adds 2 cycles, at most once in 33 slots.

Other groups also share the units after the engine. A flit of another group
ahead of the path's message in the same replay buffer adds 4 cycles, and a
message waits for a credit while the far end's receive buffer is full. An
event of a fold operator's group that can complete its episode waits while
another group's completion is in the fold, up to that completion's fold
figure, and an arrival to such a group waits while other groups' work holds
the fold's three work items, for which no bound is derived. A release write
waits behind fold writes as the allowance table gives, and a release that
finds another job in the fan-out queue is sent from the head of the queue
after that job. Events of other groups also hold child ports, so the mid
hub's RELEASE down can meet a NULL when they keep its port held.

Measured figures
----------------

The figures below were measured on the 21-hub tree with this release's
RTL. They come from seed 1 of the short latency runs of ``make test`` and
from seeds 1 and 2 of latency_burst_lockstep and latency_burst_null, long
runs of ``make latency``. The other long runs of ``make latency`` were not
run on this release. The
leaves have one to four members, one leaf has sixteen (ADD) or 64 (FADD) in
the burst cases, and every leaf has 64 in the lockstep bursts. Under NULL
load every hub's keep-alive is set to 1 to 4 cycles, so every idle port
owes a NULL almost all the time.

.. list-table::
   :header-rows: 1
   :widths: 30 26 12 32

   * - Case
     - Run
     - Measured
     - Analysis, without NULL flits and with them
   * - NONE and ADD, random arrivals
     - latency_short
     - 73, 73
     - at most 83 and 92, or 86 and 95 with 64 members
   * - ADD, sixteen members of one leaf together
     - latency_short
     - 72
     - at most 84 and 93
   * - NONE and ADD, every leaf together
     - latency_short
     - 83, 83
     - 83 and 92
   * - ADD, one-member leaves in lockstep, and under NULL load
     - latency_leaves_lockstep_short, latency_leaves_null_short
     - 83, 83
     - 83 and 92
   * - ADD, every 64-member leaf in lockstep, and under NULL load
     - latency_burst_lockstep_short, latency_burst_null_short and
       latency_burst_null
     - 84, and 84 to 86
     - 86 and 95
   * - FADD, random arrivals
     - latency_fadd_short
     - 94
     - at most 102 and 111 with one-member leaves
   * - FADD, every leaf together
     - latency_fadd_short
     - 100
     - 102 and 111
   * - FADD, one-member leaves in lockstep, and under NULL load
     - latency_leaves_lockstep_short, latency_leaves_null_short
     - 97, 99
     - 102 and 111
   * - FADD, burst at one 64-member leaf
     - latency_fadd_short
     - 110
     - 37 + 44 + 11 + 11 + 5 + 4 = 112, and 121 with NULL flits
   * - FADD, the same with that leaf's burst last
     - latency_burst_last_short
     - 102
     - 112 and 121
   * - FADD, every 64-member leaf in the burst in lockstep, and under NULL
       load
     - latency_burst_lockstep and latency_burst_null, seeds 1 and 2, and
       their short runs
     - 112, and 112
     - 128 and 137

The analysis adds 2 cycles for a forced check at a 64-member leaf, and 2 per
refused fold read in the burst. The FADD lockstep runs do not reach the
analysis' case. Every leaf accepts its last arrival in the same cycle only
because the testbench holds that W beat until every leaf has room for it,
which the B response of the leaf's write two before the last shows. The last
arrival then follows the one before it by 16 to 22 cycles instead of 2, and
the ARRIVE of leaf 5 starts 22 to 29 cycles after it instead of up to 37. The 112 cycles measured are therefore no evidence that the bound
holds for FADD at 64-member leaves in the burst, for which the analysis
gives up to 139.
