=================
Protocol models
=================

The tree protocol, the link replay rules and the group engine pipeline are
modelled in Murphi and checked with rumur. Each model is built at the smallest
size at which requests collide, and every state variable that is not in use is
set to undefined so that idle fields do not multiply the state count. A message
or flit that its receiver does not expect in its current state is an error in
the model, never a silent drop, unless the hub drops it by rule (stale epoch,
duplicate sequence number).

Each model is run from the repository root as follows (``make model`` does the
same for ``tree``, ``link``, ``engine`` and ``pair``)::

   rumur --output build/model/NAME.c model/NAME.m
   cc -O2 -mcx16 -o build/model/NAME build/model/NAME.c -lpthread
   build/model/NAME

No extra flag is needed. The generated checker takes no options and uses as
many threads as the machine that generated it has cores. A one-core run is
obtained with ``rumur --threads 1``, which is how the times below were taken.

.. list-table:: Results
   :header-rows: 1

   * - Model
     - Size
     - States
     - Time on one core
     - Result
   * - ``tree.m``
     - 3 hubs, 1 group, 2 members per hub, channel depth 1, one link loss
     - 2,992,563
     - 128 s (82 s on 8 threads)
     - no error
   * - ``link.m``
     - 2 ends, 2-bit sequence numbers, 2 replay entries, 2 credits, wires of
       2 flits, 3 messages per session, 1 fault
     - 3,886,281
     - 177 s on 8 threads (see below)
     - no error
   * - ``engine.m``
     - 2 groups, 3 members, 1 child, root hub, early child messages
     - 3,532
     - below 1 s
     - no error
   * - ``pair.m``
     - 2 parent ports with their far ends, 1 shared receive row, 1-bit
       sequence numbers, 1 flit per wire, one route change
     - 543,655
     - 7 s
     - no error

Tree protocol
=============

``tree.m`` models one group over a root, a mid hub and a leaf. The leaf's
backup parent is the root, on the root's second child port, so failover moves
the leaf from the mid hub to the root. Each hub holds the group entry (state,
epoch, sense, counted members, arrived children, child_mask, parent route), one
down-job slot of the release fan-out, the member registers (pending, recorded
epoch and sense) and the sweep state of each port. Each direction of a link is
an in-order reliable channel of depth 1, and a link can go down at any time,
which discards both channels. The engine applies one event atomically, while
the fan-out takes its job in a later step, so a delayed down job can meet
later events on the group.

The events are member arrivals, ARRIVE, RELEASE and ABORT flits, deadline
expiry, quiesce, re-enable, re-arm, the link-fault sweep at both ends of a lost
link, retrain, failover of the leaf's parent route and the realignment of
epochs by software. The deadline may expire at any step while the group is
ACTIVE, open and incomplete. An event that can emit needs a free down-job slot
and room in the channel to its parent, as the scheduler's reservations
require. A hub with its subtree complete cannot be quiesced, because the
command waits for the release or abort.

.. list-table:: Checks of tree.m
   :header-rows: 1

   * - Check
     - Meaning
   * - release before every member of the tree arrived
     - Every ARRIVE carries the set of hubs that it stands for. The root
       releases only when that set covers every hub of the tree in this
       episode and all its own members are pending in this episode.
   * - release reaches a member that did not arrive
     - A release job writes only members pending with the episode's epoch and
       sense, and every member of the hub must be one of them.
   * - member counted twice
     - An arrival is never counted for a member that is already counted.
   * - no member waits for an outcome that cannot come
     - When nothing is in flight, every pending member is counted by an ACTIVE
       group at its recorded epoch and sense.
   * - no hub waits for a release that cannot come
     - When nothing is in flight, a non-root hub whose subtree is complete has
       a live link to its parent, and the parent is ACTIVE at the same epoch and
       sense with this child counted.
   * - epochs and senses agree once the tree is quiet
     - When nothing is in flight and no realignment is owed, every hub has the
       same epoch and sense.
   * - hubs at one epoch agree on the sense
     - When nothing is in flight, two hubs with the same epoch have the same
       sense, whether or not a realignment is owed.
   * - unexpected flits
     - RELEASE on an up channel, ARRIVE on a down channel, a down flit from a
       port that is not the route, a RELEASE to a group that is not ACTIVE or
       not complete, and a current-epoch flit with the wrong sense or from a
       child counted already are errors.

Rumur's deadlock check (no step changes the state) is on but cannot fire,
because a link can always go down. The two waiting checks above take its
place.

The model leaves out the member tenant and mask checks, the operand and
combine, the arrival queue and marking of queued arrivals, FADD fold work,
hub reset, a second group, the reconfiguration drain (quiesce goes straight
to QUIESCED) and the return of the route to the primary parent. It allows one
link loss per run, which is enough for every finding below. Two link losses
did not finish within the limit.

Settled rules
-------------

The model applies these rules and every check holds with them.

* After a link loss, software writes one common epoch and sense at every hub of
  the tree before any re-arm. The model lets software do this only when every
  link of the tree is up, no flit is in flight, no sweep is running and no hub
  is ACTIVE. SET_EPOCH is refused on an ACTIVE group, so software must quiesce
  an idle ACTIVE hub first. The common epoch is the root's, with sense 0, and
  after a failover the same step moves the leaf from the mid hub's child_mask
  to the root's.
* A delayed abort job at the fan-out touches only members counted at the
  aborted epoch. The model applies the rule but does not reach the case it
  guards: its fan-out holds one job and every arrival reserves a job slot, so
  the abort job always leaves before the group's next arrival is counted. A
  fan-out queue of two jobs is needed to reach it and was left out to stay
  within the time limit.
* Events from the parent never produce an upward message. A RELEASE with the
  current epoch is applied even when a child port is down, and the sweep does
  the abort. The model reaches a release job with a child port down.
* A current-epoch ARRIVE from a port that is not in child_mask is answered with
  ABORT to that port only, and the group is unchanged. The model reaches this
  after a failover, when the leaf's route has moved to the root and a leaf
  arrival completes the leaf's subtree before the leaf's sweep reaches the
  group. The root answers, the leaf aborts, and its sweep aborts it once more.
  The realignment that follows repairs the epochs.

Design review findings
----------------------

Each constant below brings back the rule that the design review found broken.
Every one fails, and with all of them false the model passes. Lengths are
counted in rules fired from the start state, from a one-thread run, which
gives a shortest counterexample.

.. list-table:: Findings shown by tree.m
   :header-rows: 1

   * - Constant
     - Old rule
     - Check that fails
     - Length
     - Counterexample
   * - ``OLD_DR01``
     - a link can go down at the parent end only
     - no hub waits for a release that cannot come
     - 7
     - Both leaf members arrive and the leaf sends ARRIVE. The mid-leaf link
       goes down at the mid end only. The mid hub sweeps and aborts, the root
       aborts, and the leaf waits for ever.
   * - ``OLD_DR02``
     - the child end sweeps only open groups, and software cannot realign
     - epochs and senses agree once the tree is quiet
     - 4
     - The root-mid link goes down with the group idle. The root aborts and
       moves to the next epoch, and the mid hub stays where it was.
   * - ``OLD_DR03``
     - an abort caused by an ARRIVE skips its sender
     - no hub waits for a release that cannot come
     - 13
     - The root is quiesced and the whole tree aborts. The leaf is re-armed
       first, its members arrive and it sends ARRIVE. The mid hub, still
       ABORTED, aborts again but does not tell the leaf, which waits for ever.
   * - ``OLD_DR04``
     - an abort keeps the sense
     - hubs at one epoch agree on the sense
     - 16
     - Every member arrives and the root releases. The root-mid link goes down
       with the RELEASE in flight. The root aborts with sense 1, and the mid
       hub and leaf abort with sense 0 at the same epoch.

Note that the realignment after a link loss also repairs the sense split of
DR-04, so with software realigning every time the split does no harm. It is
caught here by the stricter check that hubs at one epoch agree on the sense
even before software has realigned.

Other findings
--------------

* An episode can end released at some hubs and aborted at others. The mid hub
  sends its ARRIVE, the mid-leaf link then goes down, and the mid hub and leaf
  abort while the root, which counts the ARRIVE in flight, releases. Within one
  hub all members of an episode see the same outcome. The specification must
  say which outcomes software may see together, and the release check was
  written to accept this case.
* Epochs are 3 bits wide, so a flit aliases a later epoch if it waits while its
  group advances eight times. The first model found this with the root
  quiesced and re-enabled eight times while the mid hub's ARRIVE waited for it.
  The model now requires a hub to take a waiting flit before its group moves
  two epochs past the flit. The specification must state the bound that makes
  this true of the hardware, from the scheduler's grant bound and the rate at
  which one group can be aborted.

Decisions for the specification
-------------------------------

* A quiesce of an ACTIVE group whose subtree is not complete aborts it, an
  idle group included, so the tree moves to the next epoch together.
* The link-fault sweep aborts every group that uses the port whatever its
  state, so an ABORTED or QUIESCED group advances its epoch once more.
* An ABORT from a port outside the group's map (not in child_mask and not the
  route) is dropped as a protocol error and changes nothing. It occurs after a
  failover, when the leaf's own abort goes up its new route before the root
  has been given the leaf's port.
* An event on a group whose map uses a down or faulted port aborts the group
  at once, with the route as it is at that moment. After a failover the leaf's
  map no longer contains the lost port, so the leaf's arrivals go up the new
  route until its sweep aborts the group.

Link replay
===========

``link.m`` models two link ends and the two wires between them. It keeps the
ratio that makes go-back-N correct: 2-bit sequence numbers over a 2-entry
replay buffer and 2 receive credits, the same ratio as 4 bits over 8 entries.
Credits are a cumulative count modulo 4 and ack is the last in-order number,
which is 3 (none) at ACTIVE. Each wire holds two flits in order. Each end
sends three sequenced flits per session, numbered by a ghost payload that
checks delivery order independently of the sequence numbers. Before the step
named "faults stop", one fault may occur: a flit lost or corrupted at
delivery in either direction, an early expiry of the replay timer, or an
ACTIVE end going down on its own (silence, retrain). Other link-downs (the
retry limit, a TRAIN received while ACTIVE) are not counted. After faults
stop, the replay timer and the keep-alive interval expire only when both
wires are empty and the peer owes nothing. The idle-down timer is covered by
the free link-down step.

Sequence numbers do not wrap within a session of three flits, so the wrap is
left to the link testbench. The link time above was taken by ``make model``
on a shared 8-core machine with a load average near 25, so it is not a
one-core figure. The fault budget and the message count
are what keep the run short. With an
unlimited number of faults or messages the state count grows past 40 million
without converging. A second configuration, with wires of one flit, an
alignment run of 2 and two faults, has also been run to completion with no
error (6,001,588 states). It does not reach the stale-session case, which
needs a wire that holds a sequenced flit and a TRAIN at once, so the shipped
configuration is the one above.

.. list-table:: Checks of link.m
   :header-rows: 1

   * - Check
     - Meaning
   * - flit delivered out of order, lost or twice
     - Each accepted flit carries the next payload of the sender's session.
   * - receive buffer overflow
     - No flit is accepted into a full receive buffer.
   * - credit returned for a flit that was never sent
     - A credit count never runs ahead of the flits sent in the session.
   * - credits are conserved
     - With both ends ACTIVE and no TRAIN in flight, the credits a sender has
       used equal the receiver's occupied entries plus its flits not yet
       accepted, and never exceed the receive buffer.
   * - link went down twice after faults stopped
     - After faults stop each end goes down at most once.
   * - bring-up and traffic complete once faults stop (liveness)
     - From every state a state can be reached in which faults have stopped,
       both ends are ACTIVE, and each end has sent its three flits, had them
       acknowledged and received the peer's three.

The model states one assumption: an end that went down does not go ACTIVE
again before its peer has taken one of its TRAIN flits of the new training
run. Eight TRAIN flits in a row are needed to align, during which the end sends
about as many, and not all of them are lost. The model does not couple the
rates of the two ends, so this is held in a ghost variable.

Rules added by the model
------------------------

The literal bring-up rules failed, and the model uses the rules below
instead. The specification has adopted them, and the hub calls the run bit
the session bit. Each ``OLD_`` constant of the model restores the rule that
failed.

* An end counts good TRAIN flits toward alignment only after it has sent a
  TRAIN of its own in this training run, and it needs more of them in a row
  than a wire can hold (3 here, where eight TRAINs against about three flits in
  flight holds in the hub). Without this, the peer's TRAIN flits still in the
  wire from before a link-down align the end again at once.
* The "I have seen you aligned" flag is taken from the latest TRAIN, not kept
  once set.
* TRAIN beat 1 carries a training run bit, which toggles at every link-down,
  and echoes the run bit of the peer that was seen aligned. An end goes ACTIVE
  on a TRAIN only if it is aligned, the TRAIN has both flags set and the echo
  equals its own run. Without the echo, an end that goes down while its peer is
  still training comes straight back up on the peer's old flags, and the two
  ends run different sessions.
* An ACTIVE end ignores a TRAIN that has both flags set and echoes its run,
  because the peer sent it before it saw this end ACTIVE. Any other TRAIN takes
  the ACTIVE end down. Without this, the TRAIN flits behind the one that
  brought an end up take it down again, and the link flaps with no fault.
* NULL and NAK carry, as an echo, the run bit of the peer against which the
  end came up. A sequenced flit never brings an end up, and a NULL or NAK
  does only if its echo equals the end's own run bit. Without this, a
  flit of an abandoned session brings up a peer that is aligned and still
  training, and is accepted with a sequence number and a credit count from
  that session (``credit returned for a flit that was never sent``, found
  with ``OLD_STALE`` set after 35 steps and 255,689 states).
* An end that came up on a TRAIN sends no new sequenced flit until it has
  received a good non-TRAIN flit. A TRAIN with both flags set and its own
  session echoed, received while ACTIVE, makes a NULL owed. Without the hold,
  the first flits of a session are dropped by a peer that still trains, and
  each costs a replay against the retry limit, so the link goes down again
  after faults have stopped.
* A lost NULL can hold a credit or the first NULL of a session, and only the
  keep-alive NULL recovers it. Without the keep-alive the model deadlocks
  with both ends credit-blocked, so REG_KEEPALIVE must not be 0.

Parent pair
===========

``pair.m`` models the two parent ports of one hub, which share one receive
row, their two far ends and the four wires between them. It covers the
receive direction, where the shared store is written a beat at a time, and
leaves out the hub's transmit direction, CRC errors, replay and credits, which
``link.m`` covers for a single link. A flit is a header beat followed by the
rest of the flit, and a hub port takes the two in separate steps, so the route
can change between them. The row has a lane for each, every beat that reaches
the routed port is written to its lane, as in the RTL, and the last step
commits the flit from the row.
A far end sends TRAIN while training and NULL or DATA once ACTIVE, with
consecutive sequence numbers and no replay. An end aligns on two good TRAIN
flits in a row, one more than a wire holds, and goes ACTIVE on a TRAIN with the
aligned flag set or, once aligned, on any other good flit. An ACTIVE end goes
down on a TRAIN without the flag. A retrain in the middle of a flit leaves the
rest of it to fail its CRC. The route changes once, at any step.

.. list-table:: Checks of pair.m
   :header-rows: 1

   * - Check
     - Meaning
   * - flit delivered with a beat it never received
     - A committed flit finds its own beats in both lanes of the row, not
       the junk of a TRAIN or NULL.
   * - flit delivered with another flit's beat
     - Both lanes hold beats of the same far end and sequence number.
   * - flit sent before the route change delivered after it
     - After the change, a flit is committed only if the far end sent it in a
       session that began after the change.
   * - the routed port comes up (liveness)
     - From every state a state with the routed port and its far end ACTIVE
       can be reached.

The model is cut down to one flit per wire and one route change. With two
flits per wire and three TRAIN flits to align it ran past five minutes.
Setting ``OLD_PAIR``, which retrains only the port that loses the route,
fails with ``flit delivered with a beat it never received``: the port that
gains the route is ACTIVE off the route, takes the header beat of a DATA
flit without writing it, and commits the flit from the row after the change.

Group engine pipeline
=====================

``engine.m`` steps the engine one clock cycle per rule. A read is issued on
an even cycle (S0) and its data arrives on the next cycle (S1), where it is
taken from the S3 write register instead when that register holds the same
group. S2 combines on the following even cycle, and S3 writes the table on the
odd cycle three cycles after the read. The state holds every pipeline
register, the table and a reference table. At every even cycle a
nondeterministic scheduler grants one waiting event or none. Group 0 counts
members 0 and 1 and the child, and group 1 counts member 2 and the child. The
hub is a root, so the completing write is the release. The release writes the
members in the same cycle, which is earlier than the fan-out can, so a member
may arrive again in the next grant.

A child ARRIVE may be granted as an early message that its link kills. The
grant chooses the link's decision, and the pipeline reads it only at S2. A
killed message still reads and combines, but S3 writes nothing and its write
register is not forwarded. The child's flit comes again whole, so the child
may be granted again from the cycle after the kill, and the reference table
leaves the killed message out.

The reference table applies each event at its grant, in grant order. At S3
the written entry and the release decision must equal the reference, and the
episode a member is counted in must be the reference's. A release must find
every member of the group counted in the released episode and the child
arrived.

.. list-table:: Covers of engine.m
   :header-rows: 1
   :widths: 70 30

   * - Cover
     - Hits
   * - arrival read the cycle after a release was written
     - 164
   * - read data forwarded from the write register
     - 228
   * - killed message read forwarded from the write register
     - 64
   * - read after a killed message on the same group not forwarded
     - 76

Setting ``FORWARD`` to false fails after 6 cycles with ``table entry differs
from the events applied in grant order``: members 0 and 1 of group 0 are
granted on cycles 0 and 2, the read of member 1 returns counter 3 in cycle 3
while member 0's write of counter 2 lands in the same cycle, and member 1
writes counter 2 in cycle 5, so member 0's arrival is lost.

Setting ``KILL_GATES_FORWARD`` to false forwards from the write register of a
killed message and fails after 6 cycles with the same error. The child of
group 0 is granted in cycle 0 and killed, member 0 is granted in cycle 2 and
takes counter 2 from the killed message's write register in cycle 3 instead
of counter 3 from the table, so the child is counted although its flit comes
again.

The model leaves out timeout checks, commands, parent events, the up and down
reservations (which never stall in the plan outside FADD), the hold on groups
with fold work, and the operand and epoch fields. Early messages that commit
behave as whole ones here, because the operand is not modelled, and a
corrupt header is left out.

Tests from the counterexamples
==============================

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected
     - Seen with the old rule
   * - DR-01
     - Leaf members arrive, then the mid-leaf link fails at the mid end only
       (replays of the mid hub past the retry limit)
     - both ends go down, all three hubs abort with cause LINK, every member
       gets one outcome
     - leaf waits with no outcome
   * - DR-02
     - Root-mid link fails with the group idle, then retrain and a fresh
       episode
     - both ends abort, software realigns, the episode completes
     - mid hub one epoch behind, its ARRIVE dropped as stale
   * - DR-03
     - Abort the tree, re-arm the leaf first, leaf members arrive
     - the tree aborts again, the leaf included
     - leaf waits with no outcome
   * - DR-04
     - All members arrive, the root-mid link fails while the RELEASE is in
       flight
     - every hub aborts to sense 0
     - root at sense 1, mid hub and leaf at sense 0
   * - mixed outcome
     - All members arrive, the mid-leaf link fails while the mid hub's ARRIVE is
       in flight
     - root members released, mid and leaf members aborted with cause LINK,
       the root's RELEASE dropped as stale at the mid hub
     - (model, first run)
   * - epoch alias
     - A child ARRIVE waits while its group is aborted repeatedly
     - the flit is taken before the group advances two epochs past it
     - stale ARRIVE counted seven epochs later (model, first run)
   * - settled rule (d)
     - Primary link of the leaf fails, a leaf arrival completes before the
       leaf's sweep
     - root answers ABORT on that port only and is unchanged
     - (rule holds)
   * - TRAIN straggler
     - Bring-up with the peer's TRAIN flits queued behind the one that brings
       an end up
     - the end stays ACTIVE
     - the end goes down again (model, literal rules)
   * - stale seen flag
     - One end goes down while the other is still training
     - the two ends start one new session together
     - the end comes back up on old flags (model, literal rules)
   * - stale session (``link_stale_session``)
     - One end comes up and retrains while the peer is aligned and still
       training, with its TRAIN flits and NULL still on a long wire
     - no flit of an abandoned session is accepted
     - the peer's flit from an abandoned session accepted (model, current
       rules)
   * - pair route change
     - The route moves while the far end of the other port sends DATA at it
     - no flit from before the change is delivered, and none with a wrong
       body
     - flit committed with a body it never received (model, ``OLD_PAIR``),
       and in the link testbench a flit from before the change delivered
       after it (link_pair_route_failover, link_pair_route_software)
   * - forwarding
     - Two members of one group granted on consecutive engine slots
     - counter decremented twice
     - counter decremented once
   * - killed message (``early_kill``)
     - A killed early child ARRIVE between two events on its group, then the
       flit again whole
     - the event after the kill sees the entry before it, and the child is
       counted once
     - child counted twice (model, ``KILL_GATES_FORWARD`` false)
