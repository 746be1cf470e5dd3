=============
Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it. Each row is a failing case that they showed, the fix that was made, and
the test or run that covers it. DR-18 to DR-23 come from a second review of
the fixed plan, DR-24 to DR-29 from the review of the storage revision,
DR-30 to DR-33 from the review of the second area pass (flat cell count,
compact engine event, scheduler holds without operator state, member and
fold budgets, timing margin), DR-34 to DR-38 from the review of the
third area pass and the worst-case latency bound, DR-39 to DR-42 from the
review of the abort of an ARRIVE that cannot leave and of the NULL hold by
decision, and DR-43 to DR-47 from the review of the decision on the FADD
worst-burst case and of the bfloat16 and binary16 sums, and DR-48 and
DR-49 from the review of the waits of the configuration slave. DR-50 is a
fault of the first fix of DR-49. Tests are top-level
tests unless a make target or a unit testbench is named, and each runs in
the ``ci`` set of dv/tests.txt unless the row names another set. The unit
tests that a row names run in ``ci``, by name or inside the ``all`` run of
their testbench. The status column
says whether the covering test is in the suite yet.

.. list-table::
   :header-rows: 1
   :widths: 7 30 9 32 14 8

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - DR-01
     - One direction of a link fails past the retry limit. The sending end
       takes the link down and aborts, but the other end still sees link-up,
       has nothing to replay and waits for a release forever.
     - serious
     - Link-down is two-sided. A port that is down or training sends only
       TRAIN, and an ACTIVE receiver goes down on such a TRAIN or after a
       programmed time without a good flit.
     - link_one_way_down
     - passes (link testbench and five-hub tree)
   * - DR-02
     - A link drops while the child end is idle in a group. The parent aborts
       and its tree moves one epoch on, the child stays behind, and its later
       ARRIVEs are stale everywhere. A hub reset splits epochs in the same
       way.
     - serious
     - The child end aborts every non-root group on the lost route, open or
       idle. Software can set the epoch and sense of a group that is
       DISABLED, ABORTED or QUIESCED with CMD_SET_EPOCH.
     - link_loss_idle_groups, hub_reset_realign
     - both pass (five-hub tree)
   * - DR-03
     - After a timeout, a leaf that is re-armed before the root completes and
       sends ARRIVE. The root aborts again but skips the port of that ARRIVE,
       so the leaf waits forever with no deadline running.
     - serious
     - Only a received ABORT skips the port it came from. An abort caused by
       an ARRIVE goes to every neighbour, the sender included.
     - rearm_leaves_first
     - passes
   * - DR-04
     - An abort kept the sense. A link fault below a mid hub while a release
       travels down leaves that subtree at the old sense and the rest of the
       tree at the new one, so the mid hub's ARRIVEs are dropped in every
       later episode.
     - serious
     - An abort sets the sense to 0 at every hub. REARM keeps epoch and
       sense.
     - link_fault_during_release (``full``)
     - passes (21-hub tree)
   * - DR-05
     - An abort cleared a member whose arrival was still queued. After a
       re-arm, both the queued arrival and the member's retry could be
       counted.
     - serious
     - An abort clears only counted members and marks queued arrivals. The
       engine refuses a marked arrival in any group state.
     - abort_queued_arrivals
     - passes
   * - DR-06
     - A link fault aborts an FADD group while the root is still folding. The
       abort reaches the members first, and the release that follows
       overwrites their aborted status and wakes them again.
     - serious
     - The scheduler holds every event on a group with fold work
       outstanding, and an abort cancels that work.
     - fadd_abort_during_fold
     - passes
   * - DR-07
     - A corrupted TRAIN delays one end's alignment, and the other end goes
       ACTIVE before its partner has seen it aligned. The partner never goes
       ACTIVE and the link cycles through replays and link-downs.
     - serious
     - TRAIN carries "I am aligned" and "I have seen you aligned". An end
       goes ACTIVE on a TRAIN with both set, or on a good non-TRAIN flit once
       aligned.
     - bringup_corrupt_train
     - passes in the link testbench
   * - DR-08
     - FADD folded serially at completion. A 64-member leaf spends 126 cycles
       folding before its ARRIVE can leave, far beyond the latency target.
     - serious
     - A fixed pairwise tree over the member slots, folded as operands
       arrive, and a fixed tree of at most three levels over the local sum
       and the children.
     - latency (make latency, ``full``), latency_fadd (``full``)
     - passes for NONE, ADD and FADD
   * - DR-09
     - A burst of arrivals queued deep before the engine grant and added
       about 28 cycles after the last accepted arrival. Simultaneous
       completions add queueing at the mid hubs and the root.
     - serious
     - W is accepted only while fewer than two accepted arrivals wait for a
       grant. The simultaneous case is checked against the bound.
     - latency (burst of sixteen members at one leaf, every leaf together,
       ``full``)
     - passes
   * - DR-10
     - Both ends of a link are credit-blocked. NULL went out only when nothing
       else was queued and replays carried stale ack and credit, so credits
       could starve.
     - moderate
     - NULL is sent whenever an ack or credit change is owed and no
       sequenced flit can go, credit-blocked included. Every flit carries the
       current ack and credit.
     - link_both_saturated
     - passes in the link testbench
   * - DR-11
     - A busy refusal overwrote the parked FADD operand and the status of a
       pending member.
     - moderate
     - A busy refusal changes nothing for the member and parks nothing. It is
       reported only in the B response.
     - fadd_busy_pending
     - passes
   * - DR-12
     - The reconfiguration drain could wait forever on a link that went down,
       or on one that retrained and restarted its sequence numbers.
     - moderate
     - The drain waits only on the ports of the group's map, and a port that
       goes down or retrains during the drain counts as drained.
     - reconfig_link_loss
     - passes (reconfig_link_loss)
   * - DR-13
     - With a short prescaler and a saturated engine, the 12-bit deadline
       wrapped before the scan reached the group, so an expired episode was
       never aborted.
     - moderate
     - Expiry is a half-range compare. REG_PRESCALE and the timeout registers
       refuse values outside the limits derived from the forced scan rate.
     - timeout_saturated, reg_limits
     - both pass (timeout_saturated in the five-hub tree)
   * - DR-14
     - At about two cells per stored bit, six links came to about 28,600
       cells and the arrival port to about 17,800, over their shares.
     - moderate
     - The parent and backup ports share one replay store and one receive
       store, and the fold reads parked operands through the result-read
       multiplexer.
     - make synth, cells per unit
     - runs. The flat total is within its target, and the child links and
       the arrival port are over their budgets (README, known issues).
   * - DR-15
     - A hub with a parent spends an engine slot on each RELEASE and cannot
       reach 0.45 arrivals per cycle. Overlapping groups can deadlock under
       one pending arrival per member.
     - moderate
     - None for the target, whose scenario is one root hub that releases in
       the completing write. The test uses 8 disjoint groups of 8 members,
       and the specification requires overlapping groups to be entered in a
       consistent order.
     - throughput (make throughput)
     - passes
   * - DR-16
     - Starting ACTIVE with last in-order number 0 acknowledged flit 0 before
       it arrived, so a corrupted flit 0 was lost.
     - minor
     - The last in-order number is 15 (none) at ACTIVE.
     - link_first_flit_corrupt
     - passes in the link testbench
   * - DR-17
     - Eight credits cover 32 cycles, but the credit loop could take 36 at
       bad phases, which cuts a streaming link to 8/9 of its flit rate.
     - minor
     - ack and credit are filled last and beats are built just in time, so
       both loops close within 32 cycles.
     - link_streaming
     - passes in the link testbench
   * - DR-18
     - The two ends of a failed link abort a group a different number of
       times, so the tree is left on different epochs and later ARRIVEs are
       stale.
     - serious
     - After any link loss, software writes one common epoch and sense with
       SET_EPOCH at every hub of each affected tree before re-arming. A port
       is held down until its fault sweep has finished.
     - link_loss_realign
     - passes
   * - DR-19
     - An abort job waits in the fan-out behind a slow child link while the
       group is re-armed and a member is counted in the new episode. The job
       matched by group alone and cleared that member.
     - serious
     - The fan-out applies an abort only to members counted at the aborted
       epoch and a release only to members counted in its epoch and sense.
       Since DR-44 the re-arm itself also waits until the abort has left
       the fan-out.
     - abort_delayed_rearm
     - passes (the re-arm was answered only after the abort reached the
       old episode's members, in every trial)
   * - DR-20
     - A RELEASE from the parent meets a down child port. Aborting for that
       port needs an up slot, which events from the parent ports do not
       reserve, so the engine could stall.
     - serious
     - Events from the parent ports never produce an upward message. The
       RELEASE is applied, nothing is sent on the down port, and the
       link-fault sweep aborts for it.
     - release_child_down
     - passes (the RELEASE met the down port at seeds 1 to 6)
   * - DR-21
     - Every leaf completes in the same cycle. Engine queueing at the mid hubs
       and the root brings an FADD episode to 124 cycles, over the 120-cycle
       target.
     - moderate
     - The turnaround at a mid hub or the root is budgeted at 8 cycles instead
       of 10, which gives 118 cycles. The per-hub allowances of the
       specification (interface, Performance) have since replaced this
       budget.
     - latency_fadd (every leaf together, ``full``)
     - passes
   * - DR-22
     - A status read sampled just before the release returns pending 1, but
       its wake clear lands after the release has set the wake line. The core
       misses its wake.
     - serious
     - A read clears the wake line only when it was sampled while the member
       was not pending.
     - wake_read_race
     - passes
   * - DR-23
     - A child removed from a group's map still sends ARRIVE with the current
       epoch. The parent drops it, and the child waits for a release that
       never comes.
     - moderate
     - The parent answers with ABORT of that epoch to that port only and
       leaves the group unchanged.
     - arrive_unmapped_child
     - passes, and in the engine testbench (child_errors)
   * - DR-24
     - A fold row did not say which level its partial belonged to. Members 0
       to 7 arriving as 1, 0, 6, 7, 5, 4, 2, 3 add {0,1} where {0..3} belongs,
       and in the order 1, 0, 4, 5, 6, 7, 2, 3 a stale {4,5} is read.
     - serious
     - A level beside each row valid bit. A sibling counts only with valid,
       the episode's tag and exactly the sibling node's level.
     - fold testbench dr24 (make unit), fadd_order, fadd_level_orders
     - passes
   * - DR-25
     - One adder cannot finish the worst burst at a 64-member leaf in 12
       cycles. The last eight arrivals, each the last of its block of eight,
       complete 31 nodes.
     - serious
     - Nearest-the-root-first service, the leaf budgeted at 18 cycles, and a
       beat layout that lets a receiving hub read the entry early. The
       sequencer decides the node in the adder first and then the waiting
       node nearest the root. The leaf's allowance for the worst burst is
       now derived from the fold's burst span (interface, Performance).
     - fold testbench burst and burst_orders (make unit), latency_fadd
       (``full``), latency_burst_last (``full``, and its short run in
       ``ci``)
     - passes. The fold testbench checks the burst span against the
       specification (34 cycles from the grant of the third-last arrival
       over every order of the last eight, 37 with the work-item
       reservation) and a last child with five top-tree leaves against 7
       cycles. The sum leaves 19 cycles after the last member without table
       traffic and 22 with polling result reads (make unit, burst).
   * - DR-26
     - An abort overtook fold work in flight, whose late write landed in a
       row that another episode was using.
     - serious
     - The fan-out applies an abort to the members only once the fold
       sequencer holds no work of the group. The abort's mark cancels that
       work, its queued row writes included.
     - fold testbench cancel (make unit), fadd_abort_chain,
       fadd_abort_during_fold, fadd_epoch_wrap
     - passes
   * - DR-27
     - A result read that waited for the table's read port could return
       another tenant's result, because the row it had latched was freed by
       the member's next arrival and taken by another release.
     - serious
     - A read takes the member's row and status in the cycle in which the
       port is granted, and a member drops its row only when the engine
       counts its next arrival.
     - result_read_same_member, result_read_edges, arrival testbench
       (read_race, read_events)
     - passes
   * - DR-28
     - The parent pair's budget was below what the child-link figures imply,
       and the write-slot array and the fold work queue were missing from
       the clock-gated arrays.
     - moderate
     - The pair's budget is 7,800 cells (58,600 in all), and both arrays are
       written through clock gates. The budgets have since been raised
       (microarchitecture, Area).
     - make synth
     - runs. The flat total is within its target, and the member state, the
       child links and the parent pair are over their budgets (README, known
       issues).
   * - DR-29
     - The clock gate's latch model puts latches into the formal proofs,
       which then need SymbiYosys's multiclock mode.
     - minor
     - link_order, link_order_any and link_cover, whose link stores are
       written through the clock gate, run in multiclock mode and state
       their depths in its steps. The engine proofs read a gate model that
       passes the clock through and run in the ordinary mode.
     - make formal
     - passes (the link order runs in multiclock mode, in CI)
   * - DR-30
     - A child ABORT, or a local arrival that aborts at once because a port
       of the group is down, is granted two cycles after the event that
       completes an FADD group at the root, before the completion is
       visible in the fold sequencer. The abort and the fold's release then
       leave in either order, and the root can report the episode released
       while the other hubs report it aborted.
     - serious
     - Every event waits two cycles behind an FADD arrival or ARRIVE on
       its group that may have completed it, whatever its own FADD bit, so
       the hold also covers an integer ARRIVE that aborts the group for its
       operator and an arrival from outside the group.
     - engine testbench fadd_hold and fault_arrival,
       fadd_abort_race_child, fadd_abort_race_down_port,
       fadd_abort_race_down_port_window
     - passes. A local arrival aborts the group at once even when it is
       refused for its member, so the top-level down-port case lands in
       the window (9 of 42 trials). fadd_hold also times the integer
       ARRIVE and the outsider's arrival into the slot after the
       completing event.
   * - DR-31
     - A local arrival's FADD bit is stale when a WRITE that makes its group
       FADD is granted just before it, so a completion reaches the fold
       sequencer without a reserved completion entry and its group hangs.
     - serious
     - The bit is read from a one-bit-per-group array at the grant and
       travels in the event, and the engine asserts that it agrees with the
       entry. An arrival waits while a WRITE to its group is in flight,
       because a WRITE can be refused or can clear the bit again.
     - engine testbench fadd_bit, fadd_op_change_race
     - passes
   * - DR-32
     - A leaf re-armed with FADD completes and sends ARRIVE to a parent that
       is still ADD. Dropping the ARRIVE leaves the leaf waiting with its
       subtree complete and no deadline running.
     - serious
     - State and epoch are checked before the operator, and a current-epoch
       ARRIVE whose FADD bit differs from the group's aborts the group as
       rule 5 does, with ABORT to every neighbour including the sender, and
       counts a protocol error.
     - engine testbench op_mismatch, op_mismatch_rearm
     - passes
   * - DR-33
     - The per-member flops left out the wait flag and the outcome, which a
       release sets for every member in one cycle, so a status read could
       show pending cleared with an earlier refusal.
     - minor
     - Waiting and outcome stay in the per-member flops that a release
       writes in parallel.
     - release_status_early, arrival testbench release_status
     - passes
   * - DR-34
     - A timeout aborts group G while member A is counted and member B has
       not arrived. The abort waits in the fan-out behind another group's
       release on a replaying port. B is refused, software re-arms G and B
       is counted in the new episode. A late abort that matched members by
       group alone would clear B, which could then be counted twice.
     - serious
     - A release or abort matches its members by group, epoch and sense, so
       a late abort leaves a member of the re-armed episode untouched.
     - abort_fanout_rearm, abort_fanout_rearm_fadd, arrival testbench
       late_abort
     - passes. In the FADD variant B's fold work has finished when the
       abort reaches the head, so a wait for fold work is not forced.
   * - DR-35
     - A hold that waits only for the engine's report that the previous
       event of the group completed it leaves DR-30's case open, because
       the report reaches the scheduler after the next grant slot. An
       arrival that finds a down port two cycles after the root's completing
       event aborts the group ahead of the fold's release.
     - serious
     - The hold stays the default and is released only when the count that
       the earlier event read shows two or more sources missing, or when
       that event cannot count. The engine gives that count from the table
       read in the slot after the grant. The same count decides whether an
       FADD arrival or ARRIVE reserves the completion entry. Four lockstep
       child ARRIVEs take 6 cycles at a hub instead of 12.
     - engine testbench fadd_hold, fadd_lockstep and fadd_reserve,
       fadd_abort_race_child, fadd_abort_race_down_port,
       fadd_abort_race_down_port_window, four_children_together
     - passes
   * - DR-36
     - NULL flits held back while a message waits to be sent starve credits
       and keep-alive. A mid hub's parent link is replaying, so the mid hub
       takes no up job and its receive buffer from a leaf stays full. The
       leaf's ARRIVE waits for credit and holds back every NULL, keep-alive
       included, and after the idle-down time the mid hub takes the healthy
       link down and aborts its groups.
     - serious
     - A message on its way holds back NULL flits only while the port has a
       credit and a free replay entry for it. An ack, credit or keep-alive
       owed for NULL_HOLD_MAX (12) cycles is overdue and sent regardless.
     - link testbench link_both_saturated_hold, link_hold_credit_blocked,
       link_hold_overdue, link_hold_keepalive and
       link_hold_keepalive_blocked, credit_block_idle,
       link_both_credit_blocked
     - passes
   * - DR-37
     - With the plan's own figures, FADD with every 64-member leaf in the
       fold's worst burst in lockstep came to 121 cycles before any NULL
       flit, and NULL suppression did not count the time a message spends
       in the fold. Result reads of polling members were not in the fold
       figure.
     - serious
     - The bound is derived as a path analysis (interface, Latency path).
       The hold on NULL flits runs from the grant of the event that will
       send the message, and the fold serves its burst with the result
       reads of polling members included.
     - latency_burst_lockstep, latency_burst_null, latency_leaves_lockstep,
       latency_leaves_null and latency_burst_last (``full``, short runs
       ``ci``), all in make latency
     - passes. The lockstep burst runs present the last W beat of every
       leaf in one cycle once every leaf has room for it, which makes the
       burst milder than the worst one (README, known issues), and the path
       analysis puts the FADD lockstep burst over 120.
   * - DR-38
     - An extra cycle in the read selection before the table's read grant
       would let a row be freed and reused between the registered index and
       the grant, reopening DR-27.
     - serious
     - The read selection is decoded from a register that holds the member
       of the request at the head in the next cycle, so no read takes an
       extra cycle and the row index is still taken at the grant.
     - result_read_row_reuse, arrival testbench read_drop
     - passes
   * - DR-39
     - A non-root group that completes while its parent route is not ACTIVE
       is aborted with cause LINK, but its ABORT to the parent is discarded,
       so the parent's group keeps its epoch while this hub moves on. If
       software then re-arms this hub without aligning the epochs, its next
       ARRIVE is stale at the parent and the group waits for a release
       again, with no deadline.
     - serious
     - The specification says that the parent is not told and that software
       recovers as after a link loss: quiesce the group where it is still
       ACTIVE, write one epoch with CMD_SET_EPOCH at every hub and re-arm.
       No fault bit was added, because the members' LINK outcome already
       starts the recovery. A group left waiting by a skipped alignment is
       freed by a quiesce at the parent once the parent has this hub's epoch.
     - mid_parent_down, nonroot_parent_down, quiesce_parent_down,
       parent_down_unaligned_rearm
     - passes
   * - DR-40
     - A hold raised only at the engine's decision in S2 comes too late for
       an integer ARRIVE queued at S3, because the link registers the hold
       and a NULL started in the meantime is still on the wire. NONE and
       ADD ARRIVEs and RELEASEs would keep up to 3 cycles of NULL delay.
     - minor
     - An arrival or child ARRIVE that the scheduler cannot rule out as
       completing, and a RELEASE from the parent, hold from the cycle after
       the grant. The count read in S1 ends the hold of an arrival that
       does not complete. ARRIVE and RELEASE get 5 cycles of lead to the
       first beat, and an ABORT, decided one cycle before it is queued, can
       meet a NULL.
     - engine testbench null_hold, link testbench link_hold_lead, the
       lead assertions of ddb_hub in every hub run
     - passes
   * - DR-41
     - An FADD completion that needs no add (a one-member leaf) has no last
       add to start the fold's hold, so nothing holds the port between the
       engine's hand-off and the offer.
     - minor
     - The engine holds through S3 and the fold holds every completion
       from the cycle after its job when the local sum is complete or no
       members are counted, and otherwise from the issue of the last add.
     - fold testbench hold, the fold's lead assertions in every hub run
     - passes
   * - DR-42
     - Dropping the exception for a port that came up on a TRAIN and has
       not yet received a good non-TRAIN flit would let a hold keep back the
       NULLs that bring the link to where it can carry a message, and the
       message would wait until they are overdue.
     - minor
     - The exception is kept.
     - link testbench link_hold_bringup
     - passes
   * - DR-43
     - The reason given for keeping the FADD worst-burst case as a missed
       target overstated the floor of the fold. A schedule model that
       served the deepest add first with five work items found 19 cycles
       after the last grant and a path of about 116, but it let an add issue
       at its grant and spaced the member arrivals like lockstep child
       ARRIVEs.
     - serious
     - Rechecked with the hand-off of this design (job 4 cycles after the
       grant, first add 2 cycles after the job, offer 3 cycles after the
       last add), a grant in every slot and unlimited work items, over all
       40,320 orders of the last eight blocks: deepest first gives 31
       cycles from the third-last grant, oldest first 32 and nearest the
       root first 35, against 34 with three work items, so the path stays
       at about 121. The specification gives the listed figure as a number
       with the refused fold reads bounded by the result-read rule.
     - fold testbench burst_orders
     - passes, the case stays a listed miss
   * - DR-44
     - An abort waiting in the fan-out is told from the next episode only by
       its epoch, and CMD_SET_EPOCH can set the epoch back. Member 0 of an
       ADD or FADD group is counted at epoch 0 when a timeout aborts the
       group, and the abort waits behind another group's release on a
       replaying port. Software sets the epoch to 0 and the sense to 0 and
       re-arms. Member 1 is counted in the new episode, the delayed abort
       then matches it, and it is refused, arrives again and is counted
       twice. For FADD its add can read member 0's stale fold row.
     - serious
     - CMD_ENABLE, CMD_REENABLE, CMD_REARM and CMD_SET_EPOCH wait until
       the fold holds no work of the group and the fan-out jobs queued at
       that point have left, with the check of the reconfiguration drain,
       and are answered after that.
     - abort_fanout_set_epoch, abort_fanout_set_epoch_fadd,
       abort_fanout_enable, abort_fanout_reenable,
       abort_fanout_child_set_epoch, abort_fanout_other_group
     - passes
   * - DR-45
     - A non-canonical NaN could pass a BADD or HADD fold unchanged where
       every sibling on its path is empty (a one-member root, or a child hub
       forwarding it), although any NaN result must be the format's
       canonical NaN. FADD already makes a lone NaN canonical.
     - minor
     - The same rule for every fold format.
     - half_nan, half_nan_tree, fold testbench lone_nan
     - passes
   * - DR-46
     - The budget of the bfloat16 and binary16 sums spent the margin kept
       for mapping variation. About 600 cells of headroom and 550 cells of
       new logic would leave the flat total within one observed mapping
       swing of 60,000.
     - serious
     - The feature lands with the flat total at most 59,500 and a named,
       measured cut, and BMAX and HMAX share the FP32 maximum's compare on
       the value in the upper half of the word.
     - make synth
     - passes (59,439 cells, with the member-state cut of
       doc/implementation.rst)
   * - DR-47
     - One FADD bit per receive store entry cannot tell FADD, BADD and HADD
       apart, so an FADD child under an HADD parent would be summed as the
       low 16 bits of its FP32 partial, with no abort.
     - serious
     - The receive stores keep the fold format in two bits, and the
       engine's operator check compares it with the group's.
     - half_op_mismatch, engine testbench format_mismatch
     - passes
   * - DR-48
     - Four non-root groups wait for a release that their parent never
       sends, and each is quiesced. A quiesce of a fifth group was held
       until a slot freed, and the configuration slave executes one write
       at a time, so no later write was answered. A fault could not be
       cleared and the port could not be retrained.
     - serious
     - A quiesce of a fifth group is refused with SLVERR while four are in
       progress, and REG_STATUS bit 4 shows when all four places are
       taken.
     - quiesce_fifth_refused, quiesce_fifth_retry, quiesce_parent_down
     - passes
   * - DR-49
     - A far end that acknowledges every flit but returns no credit, while
       its NULLs keep the link up, filled the port's replay buffer with
       flits that were never sent. The replay timer ran only for sent
       flits, so the link never went down. The fan-out head or the parent
       route stayed full, the engine stopped granting group commands, and
       the configuration slave was held for good. A PHY that never became
       ready did the same.
     - serious
     - A hub holds a port's credits only while its fan-out queue or its
       parent route has no room, and the hold ends when the port that it
       waits for makes progress or goes down within that hub's own
       link-down bounds. A REG_GCMD write that waits on such a hold is
       therefore answered within the link-down bounds of the far end and
       of the hubs along its chain of holds. The replay timer also runs
       while the PHY holds a beat, and that expiry counts as a replay with
       nothing to replay, so a PHY that takes no beat takes the port down.
       A far end that never returns its credits is not a conforming hub,
       and software retrains or disables its port before it writes
       REG_GCMD.
     - link testbench link_credit_kept, credit_kept_start_wait,
       credit_kept_cmd_read, phy_stuck_cmd_read and credit_kept_releases
       (one hub), credit_wait_unequal_timers and credit_wait_mid_hub
       (five-hub tree)
     - passes
   * - DR-50
     - A port whose far end held its credits while it waited for another
       of its ports went down after (REG_RETRY_LIMIT + 1) ×
       (REG_REPLAY_TIMER + 1) cycles, because the replay timer ran for
       flits that waited for credit. With unequal timers (REG_REPLAY_TIMER
       200 at the root and 96 at its children), a child took its healthy
       link to the root down while the root still waited for another
       port, and a group that used only that link was aborted with cause
       LINK.
     - serious
     - Flits that wait only for credit run no replay timer. The timer runs
       while a sent flit is unacknowledged or the PHY holds a beat, and a
       beat taken with nothing unacknowledged ends the run of counted
       expiries. A far end that holds its credits is then waited for until
       its own port makes progress or goes down, within its own link-down
       bounds.
     - credit_wait_unequal_timers and credit_wait_mid_hub (five-hub tree),
       credit_kept_releases
     - passes
