=====================
Formal verification
=====================

Five properties of the hub are proved with SymbiYosys on the formal build
(``DDB_SIZE_FORMAL``: 4 groups, 4 members). Each harness instantiates the RTL
units unchanged, drives their inputs freely within the assumptions listed
below and states the property as immediate assertions, because Yosys reads
SystemVerilog through ``read_slang`` and proves only immediate assertions or a
clocked ``assert property`` of one expression. Every property is also written
as concurrent SVA in a checker module that Verilator binds into the unit and
top-level testbenches.

Running the proofs
==================

``make formal`` runs every proof and fails if any run fails or cannot start.
The proofs are the tasks of three SymbiYosys files in dv/formal, and a run is
named after its file and task (``engine_once`` is task ``once`` of
``engine.sby``). ``dv/formal/run_proof.sh`` starts one run from the
repository root::

   sby -f -d build/formal/<run> dv/formal/<file>.sby <task>

and leaves its log in ``build/formal/<run>.log``. The runs are started
``FORMAL_JOBS`` at a time (three, or the number of cores if fewer), the
longest first, and ``FORMAL_RUNS`` selects a subset. CI runs ``make formal``
beside ``make test``, at a lower priority.
RTL is read with ``SYNTHESIS`` defined, so the units' own concurrent
assertions are left out of the proofs (they run in simulation).

Results
=======

A bounded run (mode bmc) checks every input sequence up to its depth, counted
from the start state that is described with each harness, and says nothing
about longer traces. A proof (mode prove) holds in every reachable state. A
cover run finds the shortest trace to each cover statement and fails if one
is not reached within its depth. The cover runs show that the bounded runs
are deep enough to contain the behaviour that their properties are about.

The link stores are written through ``ddb_clock_gate``, whose latch model
needs SymbiYosys's multiclock mode, so link_order, link_order_any and
link_cover are multiclock runs.
There the clock is an input, and a wrapper (``ddb_formal_link_clock``) toggles
it in every step, so one clock cycle takes exactly two steps. The engine
contains no clock gate and runs in the ordinary mode, one step per cycle.

Times are the wall-clock and CPU times of each run, from the SymbiYosys
summary, in the ``.ci/run`` of 97468f2 on an 8-core machine, where the
proofs ran three at a time at ``nice`` 10 beside the tests. The CPU time is
what a 2-core CI machine will take.

.. list-table::
   :header-rows: 1
   :widths: 16 30 12 14 12 8 8

   * - Run
     - Assertions or covers
     - Mode
     - Depth
     - Engine
     - Wall
     - CPU
   * - link_crc
     - p_crc_detects_beat_error
     - prove
     - k-induction
     - smtbmc bitwuzla
     - 285 s
     - 51 s
   * - link_order
     - p_link_in_order, p_link_claim_header, p_link_claim_quiet,
       p_link_commit_decision, p_link_reverse_quiet
     - bmc, multiclock
     - 36 steps (18 cycles) from ACTIVE
     - abc bmc3
     - 155 s
     - 40 s
   * - link_order_any
     - as link_order
     - bmc, multiclock
     - 36 steps (18 cycles) from ACTIVE
     - abc bmc3
     - 1,168 s
     - 479 s
   * - link_cover
     - c_replay_delivery, c_commit, c_lapsed_pop, c_narrow_delivery
     - cover, multiclock
     - 40 steps
     - smtbmc yices
     - 362 s
     - 47 s
   * - engine_once
     - p_member_once, p_member_in_mask, p_member_episode, p_child_once,
       p_child_in_mask, p_child_episode, p_job_frees_episode
     - bmc
     - 28 cycles after boot
     - abc bmc3
     - 394 s
     - 71 s
   * - engine_release
     - p_decision_at_write, p_release_complete, p_up_complete,
       p_root_release_bound, p_up_bound, p_blocked_aborts
     - bmc
     - 21 cycles after boot
     - abc bmc3
     - 450 s
     - 75 s
   * - engine_stale
     - p_stale_no_write, p_stale_no_output, p_stale_reported
     - prove
     - unbounded
     - abc pdr
     - 9 s
     - 8 s
   * - engine_kill
     - p_killed_no_write, p_killed_no_output, p_killed_returns_slots
     - prove
     - unbounded
     - abc pdr
     - 3 s
     - 3 s
   * - engine_cover
     - c_root_release, c_up_arrive, c_second_episode, c_second_release,
       c_stale_flit, c_killed, c_early_counted, c_blocked_abort
     - cover
     - 24 cycles
     - smtbmc yices
     - 8 s
     - 8 s

Every run passed. The whole of ``make formal`` took 532 s on the development
machine, and the CPU times add up to 674 s. Started two at a time in the
order of ``FORMAL_RUNS``, they keep two cores busy for about 340 s, so a
2-core machine that runs nothing else needs about 6 minutes. The five engine
runs were repeated one at a time with ``dv/formal/run_proof.sh`` after
p_blocked_aborts and c_blocked_abort were added, and all passed, in 241 s
(engine_once), 196 s (engine_release), 30 s, 13 s and 19 s wall time. The
link runs were not repeated, and the times above are those of the full run.

The cover runs reached every cover statement at these depths.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Cover
     - Trace
     - Reached at
   * - c_replay_delivery
     - a message accepted before a flit arrives corrupted is delivered after
       the replay that follows
     - step 25 (cycle 13)
   * - c_commit
     - a claimed early head is committed
     - step 25 (cycle 13)
   * - c_lapsed_pop
     - a claim lapses and its message is popped later as a whole head
     - step 25 (cycle 13)
   * - c_narrow_delivery
     - an HADD message is delivered after a replay
     - step 25 (cycle 13)
   * - c_root_release
     - release job of group 0, after both members and the child
     - cycle 9
   * - c_up_arrive
     - ARRIVE sent up for group 1, after both members and the child
     - cycle 9
   * - c_blocked_abort
     - a member completes group 1 while the parent link is not ACTIVE
     - cycle 9
   * - c_second_episode
     - the member of group 2 counted in its second episode
     - cycle 13
   * - c_second_release
     - the second release job of group 0
     - cycle 13
   * - c_stale_flit
     - a stale flit at the write stage
     - cycle 5
   * - c_killed
     - an early message killed at the write stage
     - cycle 5
   * - c_early_counted
     - a committed early ARRIVE from the child counted
     - cycle 5

abc pdr was also tried on engine_once for eight minutes and did not converge,
so the counted-once and release properties stay bounded. It closes the
stale-flit and killed-message properties in seconds. link_crc is proved
faster by bitwuzla than by yices or abc pdr.

Link delivery
=============

Property
--------

Messages accepted by one end of a link are delivered at the other end in the
order in which they were accepted, with none lost, duplicated or changed,
while the channel between the ends stalls, drops whole flits and corrupts
at most one beat of any flit. Messages discarded because a link left ACTIVE
are outside the property, since the link reports them by going down.

A message is delivered either by a pop of a whole head or by the commit of a
claimed early head. A pop of an early head (``rx_early_o`` high) is a claim.
The link must hold ``rx_valid_o`` low from the claim to its decision cycle,
RX_EARLY_LAG (3) cycles later, and ``rx_commit_o`` may rise only in that
decision cycle, with the whole message on ``rx_msg_o`` and the header that
was shown at the claim. A claim that lapses delivers nothing, and
its message is delivered later by a pop, so every message is delivered
exactly once whether it was claimed or not.

Harness
-------

``ddb_formal_link`` joins two ``ddb_link`` instances with a channel in each
direction. The sending end numbers its messages with an 8-bit tag that
restarts at 0 whenever the end is not ACTIVE, and every field of the message
that a link carries (type, group, sense, epoch, the fold format of the
operator and both operand words) is a function of the tag, except the fold
format of the first message of a session, which the solver picks. Every
later message takes the next format in the order none, FP32, bfloat16 and
binary16 (OP_NONE, OP_FADD, OP_BADD and OP_HADD), so each of the four values
that a link store keeps can be delivered within the depth of the bounded
runs. The receiving end expects tag 0 in
each of its own ACTIVE periods and the next tag on every delivery, and it
compares the whole message. On a commit it compares the type, group, sense,
epoch and operator with those shown at the claim
(p_link_claim_header), and it checks the quiet window (p_link_claim_quiet)
and the commit cycle (p_link_commit_decision) against its own count of the
cycles since the claim. The reverse direction carries only NULL and NAK
flits, which return the acknowledgments and credits, so no whole head and no
commit may ever appear at the sending end (p_link_reverse_quiet).

The header of an early head is not yet covered by the CRC, so a corrupted
header beat can raise an early head with a header that was never sent, at
either end. Such a claim always lapses, which is why p_link_claim_header
compares the claimed header at the commit and not at the claim.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Freedom
   * - ``send_valid_i``
     - a message is offered in any cycle
   * - ``rx_pop_i``
     - each end pops or claims in any cycle
   * - ``phy_ready_i``
     - each direction stalls in any cycle, which delays flits arbitrarily
   * - ``drop_i``
     - each direction drops any whole flit
   * - ``flip_i``
     - each direction XORs a value into at most one beat of any flit

Both ends use one configuration: enabled, replay timer 16 cycles, retry limit
1, keep-alive 128 cycles and idle limit 1,024 cycles. The PHY stays up and
software never retrains, so a link goes down only by its own rules (retry
limit, idle limit or a TRAIN from the far end).

Bring-up takes 51 cycles before both ends are ACTIVE, which is beyond the
depth that the solver reaches. The proof script therefore simulates reset and
bring-up on a clean channel with no traffic (``sim -n 52 -w``) and starts the
search from that state, with every input free. Bring-up under corruption is
left to the link unit testbench. ``ddb_formal_link_clock`` is read after the
simulation with ``read_verilog -formal``, because it drives the clock from
``$global_clock``, which ``read_slang`` does not accept.

A corrupted flit must be rejected whatever the corruption, which is a
question about the CRC alone. ``ddb_formal_crc`` proves it for
``ddb_crc32``: for any 12-byte body and any nonzero error confined to one of
the three body beats, the CRC differs from that of the clean body. An error
in the CRC beat itself is detected by the compare directly. Once this holds,
the receiver handles every corrupted flit in the same way (it is dropped, the
CRC error count rises and a NAK is owed), so ``link_order`` corrupts a beat by
inverting it (``DDB_FORMAL_INVERT_BEAT``), which keeps the search free of CRC
arithmetic. ``link_order_any`` runs the same harness with any 32-bit error
value.

The shortest trace in which a message is delivered through a replay after a
corruption takes 13 cycles (c_replay_delivery), and so do the shortest with
a commit (c_commit) and with a lapsed claim popped later (c_lapsed_pop). The
18 cycles of the bounded runs contain each of them.

Engine properties
=================

Harness
-------

``ddb_formal_engine`` instantiates ``ddb_event_sched`` and
``ddb_group_engine`` (with ``ddb_engine_update``, ``ddb_port_map``,
``ddb_combine_alu`` and ``ddb_sram_sp``). The arrival queue, the receive
buffers of child port 0 and of the parent port, the timeout scanner, the
link-fault sweep and the command queue are free inputs at the scheduler, as
are the free-slot counts of the parent link and the fan-out queue, and the
link state of ports 0 and 4. Each of the two receive buffers can offer an
early head, and the commit bit of each link is free in every cycle. The
assumptions are these.

* Arrivals are of kind EV_ARRIVE and name a member below NUM_MEMBERS, and
  commands are of kind EV_CMD.
* A member that has an arrival pending presents no new arrival. The harness
  keeps the arrival port's member registers: an arrival is pending from its
  grant until it is refused, or until the down job that releases or aborts
  its recorded group, epoch and sense. The fan-out is taken to apply a job in
  the cycle it leaves the engine.
* Configuration writes use child port 0 at most and never select OP_FADD,
  only ports 0 and 4 receive flits, the parent route is the primary port,
  and the other ports are neither active nor faulted. The fold sequencer's
  inputs to the scheduler stay idle with every context free.
* An early head is also a valid head, and it is an ARRIVE, RELEASE or ABORT.
* The tick starts at any value and moves forward by at most one per cycle,
  and the three timeout values are constant.

The ``marked`` flag of an arrival, its tenant, the operands, the message
fields and the command fields are otherwise free. The operand that the engine
takes for an early message in its decision cycle is the free operand of that
port's head in the same cycle.

The proofs run on one clock, so ``ddb_formal_engine_gate`` is read in place
of ``ddb_clock_gate`` and passes the clock through. The only gated flops in
the harness are the rows of the scheduler's FADD array, which load in every
cycle there. No group is FADD, so every row holds zero, and every run
asserts that it does (p_fadd_rows_clear). A row therefore loads the value it
already holds, and the model without the gate behaves as the design does.

``ddb_formal_engine_shadow`` follows the engine from its outputs alone. It
delays each event by the three cycles from the engine input to the write
stage, where every output of the event appears, and keeps per group the
member and child masks and the root flag of the last accepted CMD_WRITE, the
epoch and sense (set by CMD_SET_EPOCH, the sense flipped by a release, the
epoch advanced and the sense cleared by an abort), and the members and
children counted in the open episode. A member is counted when its decision
says so. A child ARRIVE is counted when it leaves no stale or protocol-error
pulse, no abort mark and no abort job. Both sets are cleared by the group's
release job or abort mark. An early message is killed when the commit bit of
its port is low in the cycle before its write stage, and a killed message
counts nothing and changes no shadow state. The shadow takes this from the
commit bits and the event, not from the engine.

The engine takes about 33 cycles from reset to finish its table sweep and
execute a CMD_WRITE and a CMD_ENABLE on each group. The proof script
simulates this boot (``sim -n 33 -w``) and starts the search with every group
ACTIVE in the configuration below. Commands stay free from then on, so any
group can be reconfigured after an abort.

.. list-table::
   :header-rows: 1
   :widths: 10 20 15 10 15

   * - Group
     - member_mask
     - child_mask
     - root
     - timeout_sel
   * - 0
     - 0011
     - 0001
     - 1
     - 1
   * - 1
     - 1100
     - 0001
     - 0
     - 0
   * - 2
     - 0001
     - 0000
     - 1
     - 0
   * - 3
     - 1110
     - 0000
     - 0
     - 2

Counted once per episode
------------------------

A counted arrival comes from a member of the group's mask that has not been
counted in the open episode, and its decision carries the group's current
epoch and sense. A counted child ARRIVE comes from a port of child_mask that
has not been counted and carries the current epoch and sense. Every release
or abort job for local members carries the group's current epoch (and, for a
release, its sense), so it frees exactly the members counted in the episode.

Release after every arrival, within a bound
-------------------------------------------

A release job, and an ARRIVE sent up, appear only when every member of
member_mask and every port of child_mask has been counted in the episode,
counting the event that produces them. Every arrival decision appears at the
write stage of its event, four cycles after the scheduler grants it. When
the counted source completes the subtree, the root's release job, or at a
non-root hub the ARRIVE to the parent (when the event holds its up
reservation and the parent link was ACTIVE as the event was read), appears in
that same cycle. The bound is therefore 4 cycles from the grant of the last
counted arrival to the down job. FADD groups are left out of the bound in the
concurrent checker, because their fold sequencer sends the release or the
ARRIVE once the sum is done. When a member completes a non-root subtree whose
ARRIVE cannot leave (no up reservation, or the parent link not ACTIVE as the
event was read), an abort job with cause LINK appears in that same cycle and
nothing is sent up (p_blocked_aborts), FADD included, so no completed subtree
is left waiting for a release that cannot come.

The release job of group 0, which needs both members and the child, can
appear 9 cycles after boot, and its second release 13 cycles after boot
(c_root_release, c_second_release). The depths of engine_once (28 cycles)
and engine_release (21 cycles) therefore contain traces with two complete
episodes of a group.

A killed message changes nothing
--------------------------------

An early message that its link does not commit writes no group table entry
at its write stage (``s3_write_q`` stays low, so no later event is forwarded
from it), and it produces no decision, mark, up job, down job, fold job,
command response, stale, protocol-error or timeout pulse. It returns exactly
the up and down-job reservations that its event held, in its write stage. abc
pdr proves this for every reachable state of the harness.

No stale-epoch flit changes state
---------------------------------

A received ARRIVE, RELEASE or ABORT whose group is below NUM_GROUPS and whose
epoch differs from the group's epoch does not write the group table (the
write-stage register ``s3_write_q`` of ``ddb_group_engine``) and produces no
decision, mark, up job, down job or command response. It raises the stale
pulse when its port class is legal (no ARRIVE from the parent, no RELEASE
from a child) and the protocol-error pulse otherwise. abc pdr proves this for
every reachable state of the harness, not only to a depth.

Negative checks
===============

Each property was run against a copy of the RTL of this release with one line
changed, in the build folder, with the run of its table row. Every run
below failed at the step given, counted like the depths above (two steps a
cycle for the link runs). These runs are not part of ``make formal``.

.. list-table::
   :header-rows: 1
   :widths: 14 20 30 22 14

   * - Run
     - File
     - Change
     - Failed assertion
     - Step
   * - link_order
     - ddb_link_rx.sv
     - CRC compare removed from ``good``
     - p_link_in_order
     - 25
   * - link_order
     - ddb_link_rx.sv
     - ``in_order`` tied to 1
     - p_link_in_order
     - 33
   * - link_order
     - ddb_link_rx.sv
     - commit without a whole head in the store
     - p_link_in_order
     - 25
   * - link_order
     - ddb_link_rx.sv
     - ``rx_valid_o`` not held low during a claim
     - p_link_claim_quiet
     - 25
   * - engine_once
     - ddb_engine_update.sv
     - duplicate child check removed
     - p_child_once
     - 7
   * - engine_once
     - ddb_group_engine.sv
     - member mask ignored in ``s1_member_in``
     - p_member_in_mask
     - 5
   * - engine_once
     - ddb_engine_update.sv
     - an ARRIVE from a child outside the map also frees the local members
     - p_member_once
     - 13
   * - engine_release
     - ddb_group_engine.sv
     - reload count one short
     - p_root_release_bound
     - 5
   * - engine_release
     - ddb_engine_update.sv
     - every counted source completes the episode
     - p_release_complete
     - 5
   * - engine_stale
     - ddb_engine_update.sv
     - a stale flit also writes the table
     - p_stale_no_write
     - 5
   * - engine_stale
     - ddb_engine_update.sv
     - ``current_epoch`` tied to 1
     - p_stale_no_write, p_stale_no_output, p_stale_reported
     - 5
   * - engine_kill
     - ddb_group_engine.sv
     - a killed message still writes the table
     - p_killed_no_write
     - 5

Concurrent checkers
===================

``ddb_link_sva`` checks one direction of a link with a scoreboard of the
messages that the sending end accepted while ACTIVE. It retires the messages
lost by design when the receiving end leaves ACTIVE, together with those the
sender accepts before it notices. In the link unit testbench the two
directions of the first link are bound with:

.. code-block:: systemverilog

   bind tb_link ddb_link_sva u_link_sva_ab (
     .clk_i     (clk),
     .tx_rst_ni (rst_n[0]),
     .rx_rst_ni (rst_n[1]),
     .tx_valid_i(tx_valid[0]),
     .tx_ready_i(tx_ready[0]),
     .tx_msg_i  (tx_msg[0]),
     .tx_state_i(status[0].state),
     .rx_valid_i((rx_valid[1] && !rx_early[1]) || rx_commit[1]),
     .rx_pop_i  ((rx_pop[1] && !rx_early[1]) || rx_commit[1]),
     .rx_msg_i  (rx_msg[1]),
     .rx_state_i(status[1].state)
   );

and the same with ends 0 and 1 exchanged. An early head is not yet a message,
so the checker sees whole heads only, and a commit as a pop. A top-level
testbench binds it in the same way to the ports of two hubs that face each
other. The claim checks of the proof are made in simulation by the
receiver's own assertions (``rx_no_pop_while_claimed``,
``rx_commit_in_decision_cycle``), except the header compare of a claim,
which only the proof makes.

``ddb_engine_sva`` reuses ``ddb_formal_engine_shadow`` and states the engine
properties with implications and sequences, including the killed-message
checks (p_killed_no_write, p_killed_no_output). It binds into every
``ddb_group_engine``:

.. code-block:: systemverilog

   bind ddb_group_engine ddb_engine_sva u_engine_sva (
     .clk_i           (clk_i),
     .rst_ni          (rst_ni),
     .ev_valid_i      (ev_valid_i),
     .ev_i            (ev_i),
     .ev_up_i         (ev_up_i),
     .route_i         (route_i),
     .link_active_i   (link_active_i),
     .write_i         (s3_write_q),
     .arr_dec_valid_i (arr_dec_valid_o),
     .arr_dec_i       (arr_dec_o),
     .mark_valid_i    (mark_valid_o),
     .up_valid_i      (up_valid_o),
     .up_msg_i        (up_msg_o),
     .dj_valid_i      (dj_valid_o),
     .dj_i            (dj_o),
     .cmd_resp_valid_i(cmd_resp_valid_o),
     .cmd_resp_i      (cmd_resp_o),
     .stale_i         (stale_o),
     .proto_err_i     (proto_err_o),
     .rx_commit_i     (rx_commit_i)
   );

The member part of the counted-once check (``p_member_once``) relies on the
arrival port keeping one arrival pending per member. A unit testbench that
drives the engine without that rule binds the checker with
``#(.CHECK_MEMBERS(1'b0))``.

With the engine checker bound, every engine unit test (test ``all``, seed 1)
passes, including 512 committed and 371 killed early messages. Against the
RTL copy in which a killed message still writes the table, the checker stops
the early_kill test at p_killed_no_write. The top-level testbench
``tb_hub1`` elaborates in Verilator with both checkers bound. The link unit
tests were not rerun with the checker for this manual.

Limits
======

link_order, link_order_any, engine_once and engine_release are bounded, so
they say nothing about traces longer than their depth, and no run proves
progress. Link bring-up under corruption, link
retrain, loss of PHY link-up, the backup parent port and child ports 1 to 3
are left to simulation, as are the arrival port, the release fan-out and the
timeout scanner, which the engine harness replaces with free inputs and the
member model above. FADD episodes, which complete through the fold
sequencer, are not covered, because the engine harness has no fold
sequencer.
