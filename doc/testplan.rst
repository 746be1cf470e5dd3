===================
Top-level test plan
===================

The top-level testbench drives one or more ``ddb_hub`` instances through their
AXI4, AXI4-Lite and PHY ports and checks everything that software and the
cores can see against a transaction-level reference model. The model and the
tests are written from the interface specification alone. Expected values
come from the model, never from the design.

Testbench
=========

Benches
-------

Each bench is one top module under ``dv/tb`` with its own file list, and a
test is chosen at run time with ``+TEST=<name>`` and ``+SEED=<n>``.

.. list-table::
   :header-rows: 1
   :widths: 14 22 64

   * - Bench
     - File list
     - Topology
   * - tb_hub1
     - dv/tb/hub1.f
     - One hub. Its PHY ports have link-up low, or are looped back when a
       test asks for it.
   * - tb_hub5
     - dv/tb/hub5.f
     - Root hub 0 with children 1, 2 and 3 on its ports 0 to 2, and hub 4
       below hub 1 on port 0, so the chain 0-1-4 passes a mid hub. Port 5 of
       hub 4 (backup parent) is wired to port 3 of the root for failover
       tests. It trains and is ACTIVE while the route is port 4, but
       carries no sequenced flit.
   * - tb_hub21
     - dv/tb/hub21.f
     - Root hub 0, mid hubs 1 to 4 on its ports 0 to 3, and leaves 5 to 20,
       four below each mid hub on ports 0 to 3.
   * - tb_hub1_latency
     - dv/tb/hub1_latency.f
     - One hub with a far-end link on child ports 0 to 3 and on the parent
       port, each through a PHY model of 1 cycle, or of 8 cycles with its
       corruption set by the test (see `One hub with far ends`_)

Every link between two hubs passes through a PHY model (``ddb_phy_model``).

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - PHY model control
     - Effect
   * - DELAY (parameter)
     - Fixed delay of every beat in each direction, 8 cycles in every bench
       except in the allowance tests of tb_hub1_latency, where it is 1 cycle
   * - link_en
     - Link-up of both ends. Clearing it drops the link at both ends at once,
       and beats in flight are lost.
   * - skew_a, skew_b
     - Cycles from link_en to link-up at each end
   * - corrupt_ab, corrupt_ba
     - One flit in N corrupted in that direction (0 never, 1 every flit).
       The gap between two corrupted flits is drawn uniformly from N/2 to
       3N/2 flits, and one random bit of one beat of the flit is flipped.
   * - drop_ack_ab, drop_ack_ba
     - When 0 to 15, every flit of that direction except TRAIN whose ack
       field has that value is removed whole, until the other direction has
       delivered the sequenced flit with that number twice (the original and
       its replay). -1 drops nothing.
   * - toggle_ready
     - PHY-ready low in about one cycle in four instead of held high
   * - stall_a, stall_b
     - PHY-ready of that end held low from the next cycle on, whatever
       toggle_ready says, while its link-up stays high

``ddb_tb_tree`` also has a reset of its own for each hub (``hub_rst_n``),
which is combined with the common reset so that a test can reset one hub
while the others run.
The model recognizes a flit in each direction as four transmitted beats
whose last beat is the CRC of the first three, and reads the type and
sequence number from beat 0 and the ack from beat 2. It counts transmitted beats and flits, NULL flits, corrupted flits, dropped
flits and flits that were to be dropped but had partly left the delay line
(which only ready toggling can cause). It also reports the last sequence
number sent in each direction. A corrupted or dropped flit is chosen when
its last beat is sent, while its other beats are still in the delay line.

Components
----------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Class or module
     - Role
   * - ddb_model
     - Reference model of barrier and reduction semantics over a tree of
       hubs: group configuration and commands per hub, episodes, every
       integer operator, FMAX, BMAX and HMAX, the outcome of every arrival,
       result and status per member, wakes, aborts with their causes, epochs
       and sense.
       It is zero-delay: an ARRIVE, RELEASE or ABORT crosses the tree in the
       call that causes it. A quiesce of a non-root group whose subtree is
       complete is accepted and held until the release or abort that ends
       the episode, and is then applied at once, where the hub repeats it at
       least 32 cycles later. A quiesced group is QUIESCING until a read of
       REG_STATUS shows bit 3 at 0 (ddb_env::wait_drain), and QUIESCED from
       then on. A quiesce of another group is refused while four quiesces
       are in progress, counting every QUIESCING group and every group whose
       quiesce waits for its release. The model cannot time the end of a
       drain, so this count is an upper bound and only the waiting quiesces
       are certain. A read of REG_STATUS with bit 4 at 0 lets the next
       quiesce take a place. Every REG_STATUS read of
       ddb_env::read_quiesce_status and wait_drain checks bits 3 and 4
       against both counts. A child's ARRIVE whose fold format (none,
       FP32, bfloat16 or binary16) differs from the group's is a protocol
       error and aborts the group as an ARRIVE to a group that is not
       ACTIVE does, sender included.
       An ABORT with the current epoch from a child port outside child_mask,
       or from the parent for a root group, is a protocol error and changes
       nothing. A non-root group at a hub that the model joins to no parent
       completes its subtree and waits for a release that never comes.
   * - Floating-point sums
     - The model does not add floating-point values. A test sets the
       expected value of each hub for each FADD, BADD or HADD episode from a
       generated file.
       dv/scripts/gen_fp32.py writes fadd_episodes.txt, fadd_hub1_cases.txt
       (named one-hub cases) and fadd_tree_cases.txt (group configurations
       of the five-hub and 21-hub benches with the value of every hub), all
       with softfloatpy in the fixed order. dv/scripts/check_generated.sh
       regenerates them and compares. dv/scripts/gen_fp16.py writes the
       bfloat16 and binary16 cases in the same way (half_hub1_cases.txt,
       half_tree_cases.txt, half_far_cases.txt, badd_tree_episodes.txt and
       hadd_tree_episodes.txt), adding binary16 values with f16_add and
       bfloat16 values with f32_add and f32_to_bf16. Its edge cases put two
       operands where one add decides the episode, and the generator checks
       that add with exact arithmetic: it must overflow, round a tie or give
       a subnormal, as the case says. Tests that need no
       fixed case use whole-number operands below 1,000, whose sums are
       exact in any order, and compute the expected values themselves
       (ddb_model::fp32_whole).
   * - ddb_axi_master
     - AXI4 master of one hub. Members submit arrivals and reads, and the
       five channels run independently with random valid delays and
       BREADY and RREADY low spells. B responses are matched in the order of
       the last W beats and R beats by ID.
   * - ddb_lite_master
     - AXI4-Lite master for the registers and group commands, with random
       valid and ready delays
   * - ddb_env
     - Scoreboard, wake monitor, cycle watchdog and the member and
       configuration steps that the tests use
   * - ddb_tb_hub
     - One hub with its two bus interfaces
   * - ddb_tb_tree
     - The hubs and PHY models of one tree, wired from link tables

Checking rules
--------------

* An arrival is applied to the model when its last W beat is accepted. The
  model decides it there (busy, counted or refused with its reason) and the
  expected B response is queued. Every B response is compared in order,
  BID included.
* A decode error is recognized from the request alone and must get SLVERR
  with no change to any member.
* Because the model runs ahead of the hub, a status read that returns
  pending 1 is accepted while the model has the member pending or settled it
  within a lag window (64 cycles at one hub, 400 in the 5-hub tree and 600
  in the 21-hub tree). A read that returns pending 0 must match the model in
  every field. A result read inside the window may return the result before
  the model's last change of the member (the count of an arrival or the
  release) or the result after it, and after the window only the latter.
  every field.
* The model keeps, for each member, what a result read returns from each
  cycle on: the result of its last release, or 0 from the count of its next
  arrival until that episode is released. An abort leaves 0 and a refusal
  leaves the value unchanged. A result read must return a value that the
  model held between the lag window before its AR acceptance and the
  acceptance itself. After a status read has shown the member settled, the
  window starts at that read.
* Every rising wake line must match a release or abort of a waiting member
  in the model. Every falling wake line must follow an accepted arrival of
  that member or a read that the member has in flight. A status read that
  returned pending 1 must not have cleared the wake line. When traffic has
  stopped, every wake line must equal the model.
* CMD_READ fills the read-back registers, which are compared field by field.
  The deadline is never compared. After an abort the count, child_arrived
  and acc are not compared until the next reload, because the specification
  leaves them open. For FADD, BADD and HADD the model's acc holds the
  partials of child ports 0 and 1 as the specification's read-back rule
  gives them, and is compared while the episode is open.
* A timeout or link-fault abort cannot be timed by the model. The test
  tolerates wake lines rising on the affected group, waits past the bound,
  then applies the abort to the model and checks every member.
* The watchdog fails a test that runs past its cycle limit, and every wait
  for a response, wake line or link state has its own limit.
* A quiesce refused because four are in progress must be answered within
  100 cycles of its REG_GCMD write (QUIESCE_ANSWER_BOUND), because the
  configuration slave must not wait for a quiesce place. The test fails at
  that bound, because ddb_lite_master serves one access at a time and every
  later one would wait behind the write.

A test fails with ``$fatal`` after five errors or at its end. It passes when
it exits 0 and prints ``PASS <test>`` as the last line of its output, which
the bench prints from a final block.

Running
=======

``dv/tests.txt`` lists one run per line as ``<bench> <test> <seed> <set>``.
The bench may carry a build, as in ``hub1@pnr``. Runs in set ``ci`` run in
``make test``, set ``full`` in ``make test-full``, and set ``known`` runs a
listed known issue without failing CI. A bench is built from the repository
root with ``-f rtl/ddb_hub.f -f dv/tb/<bench>.f`` and ``+incdir+dv/tb``.

Every variable without a reset starts from a random value
(``+verilator+rand+reset+2`` with the run's seed). A fifth field of ``zeros``
or ``ones`` starts the run from all zeros or all ones instead
(``+verilator+rand+reset+0`` or ``1``), and the run is reported with that word
after its seed, as in ``hub5 link_lost_ack 1 ones``.

``dv/scripts/run_tests.sh`` builds the benches of the selected runs side by
side. One make shares ``JOBS`` slots (the number of cores by default) among
the Verilator passes, the C++ compiles of all benches and the runs, so a
2-core machine never runs more than two of them at once. The 21-hub bench is
started first, because its build is the longest step, and the runs of the
other benches wait until it is built. Its C++ compile then shares the slots
only with what is left of the other builds, which run beside its Verilator
pass, instead of losing them to the runs.

The runs then start longest first, by their seconds in ``dv/run_times.txt``,
and a run that is not listed there starts before the listed ones. The table
holds the seconds of each run in the coverage builds of one ``.ci/run``.
Every invocation writes the same table for its own runs to
``run_times.txt`` in its build folder, from which the list can be renewed.
The Verilator run-time library is compiled once for all benches of an
invocation and copied into each of them, and ``dv/scripts/run_mutants.sh``
likewise builds it once for all mutant rows. The model of a unit testbench is
compiled at ``-O0``, because its runs take seconds and its build a minute or
more, while the hub benches keep Verilator's ``-Os`` for their long runs. The
mutant rows set ``UNIT_OPT=-Os``, because a row runs at the lowest priority
and a mutant that the cycle watchdog stops must reach it within the 600 s.

CI set
------

The ``ci`` set holds one run per behaviour in the default build, and one
unit testbench run in each other build that changes the unit's RTL
(``unit/alu@nofp32``, ``unit/engine@minimal``, ``unit/csr@nobackup`` and the
pnr size of the engine, arrival port, table, configuration registers and
member registers). These unit builds take a small part of the time of one
hub build. Further seeds, long random runs, the top-level repeats in the
other builds and single unit tests that an ``all`` run of the same build
already contains run in ``full``. The runs below were in ``ci`` before and
are now in ``full`` only.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Run
     - Reason
   * - unit/engine early_commit 1
     - Runs inside unit/engine all 1, which stays in ``ci``
   * - unit/engine early_kill 1
     - Runs inside unit/engine all 1, which stays in ``ci``
   * - unit/engine random 11
     - A second seed of the long random test, whose seed 1 runs inside
       unit/engine all 1
   * - unit/engine@minimal early_kill 2
     - Runs inside unit/engine@minimal all 3, which stays in ``ci``
   * - unit/engine random_fadd 1, fadd_bit 1, op_mismatch 1, fadd_hold 1,
       fadd_lockstep 1, fadd_reserve 1, fault_arrival 1, parent_down 1 and
       null_hold 1
     - Each runs inside unit/engine all 1, which stays in ``ci``. The
       first six add no line, branch or cover property to the merged
       coverage of the other ``ci`` runs.
   * - unit/engine@minimal op_mismatch 1
     - Runs inside unit/engine@minimal all 3, which stays in ``ci``
   * - hub1@nofp32 arrive_back_to_back 1
     - The build without FP32 is simulated in ``ci`` by unit/alu@nofp32 and
       unit/engine@minimal, which hold its RTL changes, and the whole hub in
       it is checked by ``make lint elab``. The test runs in the default build.
   * - hub1@nobackup arrive_back_to_back 1
     - The build without the backup parent is simulated in ``ci`` by
       unit/csr@nobackup and unit/engine@minimal, and the whole hub in it
       is checked by ``make lint elab``. The test runs in the default build.
   * - hub1@minimal arrive_back_to_back 1
     - The build without both is simulated in ``ci`` by unit/engine@minimal,
       and the whole hub in it is checked by ``make lint elab``. The test runs
       in the default build.
   * - hub1@pnr arrive_back_to_back 1
     - The pnr size changes only the sizes of the package. The units that
       they size run at the pnr size in ``ci`` (unit/engine@pnr,
       unit/arrival@pnr, unit/table@pnr, unit/csr@pnr, unit/regs@pnr),
       and the test runs in the default build.
   * - hub1@pnr arrive_all_ops 1
     - As hub1@pnr arrive_back_to_back
   * - hub1@pnr reconfig_incomplete 1
     - As hub1@pnr arrive_back_to_back
   * - hub1@pnr axi_errors 1
     - The member and group past the pnr size are refused in unit/arrival@pnr
       (arrivals and status reads) and unit/csr@pnr (group commands), which
       run in ``ci``. The test runs in the default build.

Tests
=====

One hub
-------

.. list-table::
   :header-rows: 1
   :widths: 22 60 18

   * - Test
     - Covers
     - Status
   * - reset_and_init
     - Reset values of every register and link register, REG_BUILD,
       init_done. An AXI4-Lite read, an AXI4 arrival and a status read
       presented from the first cycle after reset are held and served, and a
       group command written during the init sweep executes after it. Ready
       and valid outputs, wake_o and irq_o stay low in reset and for two
       cycles after it (interface assertions).
     - passing
   * - cfg_program_readback
     - WRITE and SET_EPOCH of random configurations with read-back, refusal
       of FADD and of codes 11 to 15, ENABLE with the reloaded episode, and
       every command in the DISABLED, ACTIVE and ABORTED states, including a
       command code above 8
     - passing
   * - arrive_all_ops
     - Every integer operator and FMAX with random operands (FP32 specials,
       NaN, zeros, subnormals, random upper halves), several episodes,
       members arriving in random order with random arrive or
       arrive-and-wait, backpressure on every channel
     - passing
   * - arrive_back_to_back
     - Back-to-back arrivals on one group with no gaps and BREADY high, each
       counted, then two groups interleaved
     - passing
   * - arrive_next_episode
     - Every member arrives for episode *n* + 1 0 to 3 cycles after its wake
       for episode *n*, on groups of one to four members
     - passing
   * - arrive_refusals
     - Every refusal reason and the order in which they are checked (tenant,
       member, DISABLED, ABORTED), and re-arming an aborted group
     - passing
   * - axi_errors
     - Every decode error of the specification (address outside the
       windows, non-zero AWADDR[2:0], AWLEN above 0, partial WSTRB, AWSIZE,
       WRAP and reserved bursts, read bursts with RLAST, ARSIZE, other read
       addresses, member and group past the build size in the pnr build),
       with no change to a pending member or to a raised wake line, then
       decode errors mixed with arrivals under backpressure
     - passing
   * - busy_refusal
     - A counted member arriving again on its own group, on another group,
       with another tenant and with the other window; two arrivals of one
       member back to back; random early arrivals during traffic. Status,
       result and wake are unchanged.
     - passing
   * - result_read_race
     - Status and result reads at 24 offsets around a release, each either
       before or after the outcome and never going back
     - passing
   * - wake_read_race
     - One status read at 30 offsets around a release: after a read that
       showed pending 1 the wake line must rise and stay high, after one
       that showed pending 0 it must be low
     - passing
   * - reg_limits
     - PRESCALE and TIMEOUT limits, plain fields, REG_ROUTE with the route
       in REG_STATUS, IRQ_EN and FAULT, counters cleared by any write,
       refused writes (read-only, unmapped, unaligned, partial WSTRB),
       refused reads, REG_GCMD read-back, link enable and retrain bits with
       link-up low, and irq_o following FAULT and IRQ_EN around a timeout
     - passing
   * - timeout_abort
     - A group timing out with counted waiting and non-waiting members:
       outcome, wake, REG_FAULT bit 8, irq_o, REG_TIMEOUT_COUNT, the epoch
       and sense after the abort, then REARM and episodes at the new epoch
     - passing
   * - timeout_race
     - The completing arrival of a two-member group swept over 600 cycles
       after the first arrival armed a one-tick deadline, across the expiry
       check. Each episode either completes, with the group still ACTIVE, or
       is aborted with the late arrival refused (OUT_REF_ABORTED or
       OUT_REF_MARKED), never both. Both outcomes must occur.
     - passing
   * - abort_queued_arrivals
     - A burst of arrivals spread over a whole table scan races a timeout
       and a REARM written at a random time. In acceptance order the
       outcomes must be: counted before the abort, refused in the pipeline
       (at most two), marked while queued, refused, counted after the
       re-arm. The episode is then completed and every member is counted at
       most once.
     - passing
   * - fadd_order
     - FP32 sums of one hub in the fixed order, against the episodes that
       dv/scripts/gen_fp32.py writes with softfloatpy into
       dv/tests/cases/fadd_episodes.txt (episodes without children), with
       the directed sums +inf + -inf and +0 + -0 and a busy arrival with
       another operand from a pending member in every episode
     - passing
   * - rows_all_used
     - 64 single-member groups released once and left unread, so that every
       result row is held, then every member releasing twice more while all
       rows stay in use, with every result read against its operand. Then
       eight shared groups of eight members hold eight rows, and every
       member runs single-member episodes with reads in flight.
     - passing
   * - result_read_edges
     - Streams of back-to-back result and status reads of one member across
       the count of its next arrival and across its release, with the event
       swept over 16 offsets. Because reads are sampled one at a time in
       order and the event changes the status and the result in one cycle,
       each read is classed as before or after the event from its own data
       (last result or 0, counted 0 or 1, pending 1 or released), and the
       classes must not go back within a stream. A read accepted after the
       wake line rose must show the release. Around a refused arrival
       (tenant, member) every result read returns the last result and the
       status keeps its epoch and sense. After an abort the result is 0.
     - passing (every stream crossed its count and its release)
   * - result_read_fold_traffic
     - Result reads of released members while four FADD groups run episodes
       back to back. Every read is timed from AR acceptance to RVALID and
       checked against the bound of the specification.
     - passing (worst 4 cycles for a lone result read, 3 for a status read)
   * - result_read_same_member
     - A result read and the next arrival of the same member in cycles -3 to
       3 of each other, with the release of another tenant's group 0 to 6
       cycles after the arrival, under FADD traffic. The read returns the
       member's last result or 0, never the other tenant's result. Member
       6 still holds the row of the last release of the pair, so member
       5's count does not free it. result_read_row_reuse covers a freed
       row, without FADD traffic.
     - passing
   * - result_read_row_reuse
     - Member 5 holds a result row alone, and every other member but 6 and
       7 holds one of its own, so the only free rows when member 5's next
       arrival is counted are member 5's and the one member 7 drops. Member
       7's group (another tenant) releases right after and takes one of
       them. Three result reads of member 5 are swept from 6 cycles before
       to 8 cycles after its arrival, and member 7's arrival from 2 cycles
       before to 8 after, in 165 trials, so that the count lands in the
       cycle in which a read's row index is registered and in the cycles
       around it. Every read returns member 5's own result or 0, and no
       read returns the result after one has returned 0 (DR-38). Which of
       the two free rows the other release takes cannot be seen at the
       ports, so a single trial is not known to have reused member 5's
       row.
     - passing (165 trials, the W beat from 10
       cycles before to 7 after the AR, 388
       reads of the own result and 107 of 0)
   * - nonroot_parent_down
     - A non-root ADD group of two members with a deadline of 40 ticks, at
       a hub whose parent port never came up. The completing arrival is
       answered OKAY, and the hub aborts the group with cause LINK instead
       of sending its ARRIVE (tree rule 5). Both members get
       OUT_ABORT_LINK, the waiting member's wake line rises, the group is
       ABORTED one epoch on, and REG_TIMEOUT_COUNT, REG_PROTO_COUNT and the
       link bits of REG_FAULT stay 0, also long past the deadline. An
       arrival is refused with OUT_REF_ABORTED, the re-armed episode ends
       the same way, and a quiesce of the aborted group drains at once.
     - passing
   * - quiesce_parent_down
     - Four non-root groups of one member each complete at a hub whose
       parent port never came up and are aborted with cause LINK. A
       quiesce of each is answered OKAY, and a fifth, of a root group with
       one member counted, is written as soon as the fourth is answered.
       The four drain meanwhile, so the fifth may meet four in progress or
       one just ended, and the specification leaves its answer free. If it
       is refused, the member stays counted and the group unchanged, and it
       is written again once REG_STATUS bit 4 reads 0 and must then be
       answered OKAY. All five drain, the root group's member getting
       OUT_ABORT_RECONFIG. Every group is re-enabled and runs again.
     - passing (the RTL of this tree holds
       the fifth write until one of the four
       ends, so only the OKAY branch ran)
   * - gcmd_readback
     - REG_GCMD reads back a command that the engine refused (ENABLE of an
       ACTIVE group, REARM of a DISABLED one, DISABLE of an ACTIVE one),
       and keeps that value over a write refused at once (command code 12).
       The group is unchanged and runs two episodes.
     - passing
   * - gcmd_nop_range
     - In the pnr build, CMD_NOP and CMD_READ of groups 64 and 255 are
       refused at once with SLVERR and leave REG_GCMD as it was, while
       CMD_NOP of group 63 is answered OKAY. In the default build every
       group index is in range and only the last part runs.
     - not yet run
   * - fadd_inf_zero
     - +inf with -inf, +0 with -0, -0 with -0 in member slots that meet at
       the first, a middle and the last level of the tree, a lone NaN, and
       alternating +inf and -0 over all 64 slots
     - passing
   * - fadd_open_groups
     - 32 FADD groups with one member counted in each, all open at once,
       then completed by their second members
     - passing
   * - fadd_level_orders
     - Members 0 to 7 of one FADD group arriving in the orders 1, 0, 6, 7,
       5, 4, 2, 3 and 1, 0, 4, 5, 6, 7, 2, 3 with gaps of 0 to 18 cycles
     - passing
   * - fadd_busy_pending
     - A counted member of an FADD group arriving again in both windows,
       with a NaN and an infinity, with another tenant and to another FADD
       group. Every such arrival gets SLVERR, and the status, the result
       read, the other group and the eventual sum are unchanged.
     - passing
   * - fadd_abort_chain
     - A burst of 63 arrivals to a 64-member FADD group, all counted, then a
       quiesce 0 to 14 cycles after the last B response while the fold work
       is queued. Each member enters a second FADD group as soon as its wake
       line shows the abort. Both that group and the re-enabled first group
       must complete with the exact sum.
     - passing
   * - fadd_epoch_wrap
     - An FADD group counts its two lowest members, is quiesced, then counts
       its highest member and is quiesced seven more times, which brings
       the epoch back to its start. The next episode, highest member first,
       must give the exact sum.
     - passing
   * - throughput
     - One hub as root of 8 disjoint groups of 8 members, the 64 members
       arriving at random and again on their wake line. Accepted arrivals
       per cycle over the middle 80 % of the run must be at least 0.45.
     - passing (0.485)
   * - hub_reset_mid_traffic
     - rst_ni asserted at a random point of a cycle during random traffic,
       three times, with the masters and the model reset too. A register
       read, an arrival and a status read of a formerly pending member from
       the first cycle after reset, then traffic to the end.
     - passing
   * - release_status_early
     - A waiting and a plain member of one group, ADD and FADD in turn,
       either one completing the episode (16 trials). 48 status reads of
       the two members, alternating, stream across the release, with the
       last arrival submitted behind the seventh. A read accepted after the
       last W beat shows pending with OUT_NONE, or the release: pending and
       counted 0, OUT_RELEASED, the member's own waiting bit and the wake
       bit only in the waiting member's first settled read. Once one read
       shows settled, no later read of either member shows pending, and
       every read accepted after the wake line rose is settled (DR-33).
     - passing (each stream shows 4 to 6 reads
       pending before the release)
   * - integer_under_fadd_load
     - An ADD group of two members runs 120 episodes while seven FADD
       groups of eight members run episodes back to back with whole-number
       operands. Every result is checked, and the completing integer
       arrival must raise its wake line within 25 cycles of its W beat: the
       8-cycle leaf budget, 13 cycles behind an FADD arrival held in the
       queue and 4 cycles of fold writes ahead of the release write. At
       least 100 FADD episodes must complete meanwhile.
     - passing (worst 10 cycles, 406 FADD
       episodes alongside)
   * - fadd_op_change_race
     - One group is written and enabled as FADD, then quiesced, disabled,
       written and enabled as ADD, 24 times, while six FADD groups keep the
       fold busy. An arrival of one member is submitted 14 to 36 cycles after
       the first command register write, so that it meets the WRITE and the
       ENABLE. It must be refused with OUT_REF_DISABLED (or OUT_REF_TENANT
       ahead of the first WRITE, while the group still has its reset tenant)
       or counted in the new episode, and the episode must complete with the
       result of the new operator (DR-31).
     - passing (counted in 19 trials, refused
       in 5)
   * - half_ops
     - BADD and HADD sums of random member masks, three episodes of each
       mask, against dv/tests/cases/half_hub1_cases.txt, which
       dv/scripts/gen_fp16.py writes with softfloatpy in the fold order.
       Then the 24 edge cases of each format: overflow to infinity of either
       sign, a tie at the largest finite value that rounds to infinity, sums
       just short of that tie that round back to it, subnormal results of
       normal and subnormal operands, ties to even down, up and with a carry
       into the exponent, and overflow in the last add of 64 members or
       after the first level. BMAX and HMAX groups of random masks with
       random operands (infinities, zeros, subnormals, random values and now
       and then a NaN) against the model. The first episode of each sum mask
       and of each maximum group is read back before its last member
       arrives, when acc must hold -0 for a sum and the maximum so far for a
       maximum, with every bit above the format at 0. Then BADD, HADD, BMAX,
       HMAX and FADD groups on disjoint members run episodes side by side,
       so that adds of three formats meet in the adder. Every operand has
       random bits above its format, and every member reads its result.
       half_ops_long runs 8 masks of each format, 8 episodes of each maximum
       group and 24 episodes side by side.
     - passing (seed 1, and half_ops_long seed 2)
   * - half_inf_zero
     - +inf with -inf, +0 with -0, -0 with -0 and -0 with +0 in member
       slots that meet at the first, a middle and the last level of the
       tree, and alternating +inf and -0 over all 64 slots, each summed with
       BADD and HADD and maximized with BMAX and HMAX. The maxima are
       checked against generated values as well as against the model.
     - passing (64 episodes)
   * - half_nan
     - One member of a group whose operand is a NaN that is not canonical
       (signalling, quiet with a payload, negative), in four member slots,
       for BADD, BMAX, HADD and HMAX. Every result must be the canonical NaN
       of the format, 0x7FC0 or 0x7E00.
     - passing
   * - badd_abort_fold
     - As fadd_abort_chain for BADD. A burst of 63 arrivals to a 64-member
       BADD group, all counted, then a quiesce 0 to 14 cycles after the last
       B response (0 to 20 in the long run) while the fold works on them. Each member enters a second
       BADD group as soon as its wake line shows the abort, and that group
       must give the generated sum. The aborted group is read back after the
       drain and is then re-enabled, and it must sum a whole episode exactly.
       The fold's reads and writes of the result and fold table are
       watched, and in at least one trial the fold must still use the table
       after the quiesce was written. Eight trials, and 24 in
       badd_abort_fold_long.
     - passing (seed 1, and badd_abort_fold_long
       seed 2, the fold still used the table
       after the quiesce in 3 of 8 and 11 of 24
       trials)
   * - fp_op_refusal
     - CMD_WRITE of FADD, FMAX, BADD, BMAX, HADD and HMAX to a group written
       with ADD. With FP32_EN each is accepted and the group releases an
       episode of +0 operands, with random bits above the format, as +0. In the nofp32 build each is refused
       with SLVERR, and the group reads back its ADD configuration and runs
       ADD episodes.
     - passing in the default and nofp32 builds

Five hubs
---------

.. list-table::
   :header-rows: 1
   :widths: 22 60 18

   * - Test
     - Covers
     - Status
   * - tree_all_ops
     - One group per operator over a random subtree, members at every hub of
       it, random arrivals and backpressure
     - passing
   * - link_corrupt
     - Every link corrupted at one flit in 100, then one in 1000, in both
       directions. Every episode completes exactly once with the right
       result, REG_PROTO_COUNT and REG_STALE_COUNT stay 0, and the CRC error
       and replay counters are reported.
     - passing
   * - link_one_way_down
     - The root-to-hub-1 direction corrupted on every beat while the root
       releases. Both ends must leave ACTIVE and abort with cause LINK, hub 4
       with REMOTE, every member sees exactly one outcome, REG_FAULT records
       the port, and after healing, SET_EPOCH and REARM the group completes.
     - passing
   * - link_loss_idle_groups
     - Link 0 dropped while a group using it is idle and another group runs
       on other links. Both ends abort the idle group, the other group is
       untouched, and after SET_EPOCH and REARM the idle group completes.
     - passing
   * - rearm_leaves_first
     - A timeout at the root aborts the whole tree. Each leaf is re-armed
       before the root and its members complete, which aborts the tree
       again. Re-armed from the root down, the group then completes.
     - passing
   * - link_retrain_mid_traffic
     - A software retrain of link 1 while a group on other links runs. The
       group on link 1 is aborted at both ends, an arrival in the first
       cycles after the link is ACTIVE again is refused, and after
       realignment it completes.
     - passing
   * - tree_fp32
     - Three FMAX groups on random subtrees with random members, four
       episodes each, then six FADD groups on random subtrees with members
       at random hubs, four episodes each, against the generated sums
     - passing
   * - fadd_inf_zero
     - +inf with -inf and +0 with -0 arriving as child partials at the root
       and at hub 1, six episodes over all five hubs
     - passing
   * - fadd_all_groups
     - All 256 groups FADD, each with one member at a hub below the root and
       one at the root. Every member below the root arrives, so that every
       group is open at the root at once (checked with CMD_READ on every
       17th group), then eight root members complete the groups one by one.
     - passing
   * - fadd_abort_during_fold
     - A quiesce at the root during a burst of 68 arrivals at hub 1 and hub
       4, and during a burst of 64 arrivals at the root, whose members enter
       a root-only FADD group as soon as the abort reaches them, then the
       loss of the link between the root and hub 1 during the burst at hub 1.
       After SET_EPOCH, REARM and REENABLE every episode gives the exact sum.
     - passing
   * - release_child_down
     - The link from hub 1 to hub 4 is dropped just after the root releases
       a group over hubs 0, 1 and 4 whose subtrees are complete. When the
       RELEASE reaches hub 1 before its sweep, hub 1 releases its members
       with nothing sent down and the sweep then aborts the next episode.
       Otherwise hub 1's members see OUT_ABORT_LINK and the RELEASE is
       stale. Either way hub 4 aborts with cause LINK, the root is aborted
       by hub 1 and every hub ends one epoch further. After the link is
       back, a realignment and three episodes.
     - passing (the RELEASE came first at seeds 1 to 6)
   * - arrive_unmapped_child
     - Hub 2 keeps a group that the root does not map to port 1. Each time
       hub 2's members complete, the root answers with ABORT to port 1
       alone. Hub 2's members see OUT_ABORT_REMOTE, while the root's own
       episodes with hub 1 run on untouched, and REG_STALE_COUNT and
       REG_PROTO_COUNT stay 0. Three rounds, with hub 2 set back to the
       root's epoch each time.
     - passing
   * - abort_protocol_errors
     - Hub 2 runs a group at the root's epoch that the root maps to hub 1
       only. While the root waits for its last member, a quiesce at hub 2
       sends ABORT up, which the root must drop as a protocol error
       (REG_PROTO_COUNT 1, REG_FAULT bit 9) with its episode and hub 1's
       members untouched, and the episode then completes. Hub 3 runs a
       group as a root of its own that the root maps to port 2. With one
       member counted at each, a quiesce at the root sends ABORT down,
       which hub 3 must drop in the same way, and hub 3's member is then
       released with the rest of its episode.
     - passing
   * - abort_delayed_rearm
     - Ten RELEASEs towards hub 2 wait on a link that loses every flit, so
       the root's abort job for a group that hub 1 quiesced queues behind
       them. CMD_REARM is then written at the root. Its B response must not
       come before the corruption ends 400 to 600 cycles later, and must come
       after the wake lines of the root's counted members show the abort. A
       member that was not in the aborted episode arrives during the wait
       and must be refused with OUT_REF_ABORTED. After the B response it is
       counted once, is still counted after hub 2 has been aborted, and the
       next episode must include it. The links of the group must stay ACTIVE
       with no REG_FAULT link bit set, and every outcome must match the model.
       The test reports in how many of three trials the abort was still held
       when CMD_REARM was written, and fails if it never was.
     - passing (abort held at CMD_REARM in
       3 of 3 trials)
   * - link_loss_realign
     - Link 0 is dropped with a group idle over hubs 0, 1, 2 and 4. While
       it is down, the root side is re-armed and quiesced, so the root and
       hub 2 end one epoch ahead of hubs 1 and 4. After the link is back,
       the epochs are read back, written to the furthest one with SET_EPOCH
       and re-armed from the root down, and the group completes.
     - passing
   * - hub_reset_realign
     - Hub 1 alone is reset at a random point of a cycle with episodes open
       through it, pending arrivals on a group of its own and traffic on
       hubs 0, 2 and 3. The root and hub 4 take their links down and abort
       with cause LINK. A register read, an arrival and a status read are
       presented in the first cycle after the reset. Software reprograms
       hub 1, enables its links, realigns and the groups complete.
     - passing
   * - port_retrain_access
     - A retrain of root port 1 alone while another group runs, with an
       arrival on a group that uses the port, an arrival on a root-only
       group and a link status read presented in the first cycle after the
       retrain write. The first is refused with OUT_REF_ABORTED, the second
       is counted, and the port is not ACTIVE.
     - passing
   * - timeout_saturated
     - 56 root members arrive back to back on 8 groups while the smallest
       legal prescaler runs. A deadline of 40 ticks is armed on groups 0,
       NUM_GROUPS / 2 and NUM_GROUPS - 1 in turn. Each must abort no
       earlier than 39 ticks and no later than 41 ticks plus
       NUM_GROUPS × 68 cycles plus 200 after arming. A prescaler below the
       minimum is refused.
     - passing (aborts 6,066 to 8,348 cycles after
       arming at 0.49 arrivals per cycle)
   * - timeout_positions
     - A deadline armed only at the root, the mid hub, a leaf of the root
       and the leaf below the mid hub in turn. Each timeout aborts the
       whole tree with cause TIMEOUT at its hub and REMOTE elsewhere, sets
       REG_FAULT bit 8 and REG_TIMEOUT_COUNT there, and the group completes
       after realignment.
     - passing
   * - failover
     - Hub 4 loses its primary parent in mid-episode. Hubs 1 and 4 abort
       with cause LINK, the route moves to port 5 and REG_FAULT bit 10 is
       set. The route change retrains port 5, so the root reports a loss of
       its port 3, and software waits for port 5 to be ACTIVE again. With
       the root counting port 3, later episodes go through the backup. The backup is then lost in mid-episode (bit 11, route
       stays), the primary comes back without being used, and software
       moves the route to port 4 and later back to the healthy backup. In
       the nobackup build the loss aborts the same groups, the route stays
       at port 4, bits 10 and 11 stay 0 and REG_ROUTE ignores writes.
     - passing in the default and nobackup builds
   * - reconfig_release_in_flight
     - CMD_QUIESCE written at the mid hub and at the leaf 0 to 32 cycles
       after the root's completing arrival, while the RELEASE travels down.
       The quiesce is accepted, the release reaches every member, and the
       next episode is aborted with cause RECONFIG at the quiesced hub and
       REMOTE elsewhere.
     - passing
   * - reconfig_under_traffic
     - One group over all five hubs is quiesced at hub 4, given new members
       and re-enabled while seven other groups over all hubs run. Their
       results are checked throughout, and their releases during 5,000
       cycles from the quiesce must be at least 85 % of those in the 5,000
       cycles before.
     - passing
   * - link_lost_ack
     - Every flit from hub 1 to hub 4 that acknowledges hub 4's ARRIVE is
       dropped by the PHY model until hub 4 has replayed it, so hub 1
       receives that sequence number twice. The PHY model must see the
       ARRIVE delivered twice and hub 4 must count a replay. The duplicate
       must change nothing: the episode is released once with the right
       result, REG_PROTO_COUNT and REG_STALE_COUNT stay 0, REG_FAULT stays
       clear at both ends, and the group completes further episodes.
       Seed 1 runs in ``ci`` from random and from all-ones initial state.
     - passing
   * - credit_block_idle
     - REG_IDLE_DOWN is 1,000 at hubs 1 and 4. Every flit from hub 1 to the
       root is corrupted, so hub 1's parent link replays and hub 1 can send
       nothing up. Forty groups over hubs 0, 1 and 4 then complete at hub 4,
       whose ARRIVEs fill hub 1's receive buffer until hub 4 holds no
       credit. Hub 4 must send no new ARRIVE for 3,000 cycles, during which
       no link may go down, no hub may set a REG_FAULT link bit and hub 4's
       REG_LINK_REPLAYS of port 4 must not rise. Once
       the corruption ends every episode must be released exactly once
       with the model's result. Two rounds (DR-36).
     - passing (16 of 40 ARRIVEs sent before
       the hold and none during it, in both
       rounds)
   * - link_both_credit_blocked
     - Both ends of the link between the root and hub 1 are
       credit-blocked at once. Every flit from hub 1 to hub 4 is corrupted,
       so the RELEASEs of 24 groups over hubs 0, 1 and 4 stop at hub 1,
       which then takes no more messages from the root, and the root's
       RELEASEs wait for credit. Then 24 groups over hubs 0 and 1 complete
       at the root's members and at hub 1, so hub 1's ARRIVEs need RELEASEs
       that the root cannot send, and wait for credit too. Neither end may
       send a new sequenced flit for 3,000 cycles, three times REG_IDLE_DOWN,
       the link must stay up and the root's REG_LINK_REPLAYS of port 0 must
       not rise. Once the corruption ends every episode must complete. Two
       rounds (DR-10, DR-36).
     - passing (32 of 48 RELEASEs and 32 of 48
       ARRIVEs sent before the hold and none
       during it, in both rounds)
   * - credit_wait_unequal_timers
     - 62 groups over hubs 0, 1 and 2 have one member at each child, and
       hub 2's members are counted at the root. The root's PHY then stops
       taking beats on port 1 with link-up high, and hub 1's members arrive.
       The root's RELEASEs fill port 1, the root grants no child event and
       hub 1's ARRIVEs wait for credit beyond hub 1's own link-down bound
       (REG_REPLAY_TIMER 200 at the root, 96 at hubs 1 and 2). Only the link
       to hub 2 may go down. The link to hub 1 must stay ACTIVE with no
       REG_FAULT bit and no replay at either end, and a group over the root
       and hub 1 alone must then be released with 82 (77 from hub 1, 5 from
       the root after the loss). Hub 1's outcomes depend on whether each
       ARRIVE reached the root before the loss, so they are read from the
       hub and applied to the model, which checks everything else.
     - passing (ARRIVEs held 948 cycles,
       12 members of hub 1 released and
       50 aborted)
   * - credit_wait_mid_hub
     - 62 groups over hubs 0, 1 and 4 have one member, at hub 4, so that
       each ARRIVE of hub 4 needs room on hub 1's parent route. Hub 1's PHY
       stops taking beats on port 4 with link-up high, and hub 4's members
       arrive. The route fills, hub 1 grants no child event and hub 4's
       ARRIVEs wait for credit (REG_REPLAY_TIMER 300 at hub 1, reset values
       elsewhere). Hub 1's parent link must go down, and its link to hub 4
       must stay ACTIVE with no REG_FAULT bit and no replay at either end. A
       group rooted at hub 1 over port 0, with one member at hub 1 arriving
       during the wait and one at hub 4 arriving after the loss, must be
       released with their sum. Hub 4's outcomes are applied to the model as
       in credit_wait_unequal_timers.
     - passing (ARRIVEs held 966 cycles,
       59 members of hub 4 aborted and 3
       refused)
   * - early_arrive
     - The PHY model corrupts one beat of one chosen ARRIVE: the one a leaf
       sends when its subtree completes, to the mid hub (hub 4 to hub 1) and
       to the root (hub 2 to hub 0), with the receiving link idle, so that
       the receiver takes it on its header. The CRC beat is corrupted in one
       bit, or the header beat in an operand, the sense or an epoch bit, for
       ADD and for FADD (sums from dv/tests/cases/fadd_tree_cases.txt). In
       half of the episodes one member of the receiver arrives only after
       the replay, and the receiver's group read-back, its pending members'
       status, REG_STALE_COUNT, REG_PROTO_COUNT, REG_FAULT, irq_o and the
       wake lines must then show the ARRIVE counted once. Every episode
       must end with one release at every hub and the right result, and the
       receiver must count exactly one CRC error.
     - passing on the current design, whose receivers still wait for the
       CRC beat (seeds 1 and 2)
   * - early_release
     - The same for the RELEASE going down, from the root to the mid hub
       and from the mid hub to the leaf.
     - passing on the current design, whose receivers still wait for the
       CRC beat (seeds 1 and 2)
   * - early_group_flip
     - The header beat of a struck flit has group bit 0 flipped, so that it
       reads as the header of a second group on the same hubs. Going up,
       the second group waits at hub 1 for the same child; going down, it
       waits there for its release. The second group must not change at
       hub 1, and both groups must then complete once with the right
       results, for ADD and for FADD.
     - passing on the current design, whose receivers still wait for the
       CRC beat (seeds 1 and 2)
   * - early_back_to_back
     - The last members of leaves 2 and 3 arrive 0 to 3 cycles apart, hub 2
       first, so that their ARRIVEs reach the root back to back, and the one
       from hub 2 is corrupted in its CRC beat. The episode must complete
       once with the right result, for ADD and for FADD.
     - passing on the current design, whose receivers still wait for the
       CRC beat (seeds 1 and 2)
   * - quiesce_complete_subtree
     - CMD_QUIESCE at the mid hub while its subtree is complete and the
       root waits for one member. The quiesce is answered OKAY, the group
       stays ACTIVE with its members pending and REG_STATUS bit 3 set. The
       release from the root then reaches every member, the next episode is
       aborted with cause RECONFIG at the mid hub and REMOTE at the root and
       the leaf, and the mid hub ends QUIESCED. In a second round a quiesce
       at the root ends the episode with an abort, and the mid hub ends
       QUIESCED with cause REMOTE. The tree is realigned and runs after each.
     - passing
   * - quiesce_port_lost
     - Every flit from hub 4 to hub 1 is corrupted from the root's last
       arrival on, so hub 1's RELEASE and ABORT to hub 4 are never
       acknowledged. CMD_QUIESCE at hub 1 as soon as its members are woken
       aborts the next episode. The drain must still run, with port 0
       ACTIVE, 40, 130 and 220 cycles later (one trial each). The link is
       then dropped, the drain must end, every member has its release and
       REG_FAULT shows the loss at both ends. This is the case of cover
       property c_port_lost.
     - passing. Not yet measured in a
       coverage build.
   * - quiesce_while_draining
     - The set-up of quiesce_port_lost, with the drain held at hub 1. While
       REG_STATUS bit 3 is set, the group must read back QUIESCING, a
       second CMD_QUIESCE must be answered OKAY, CMD_REENABLE, CMD_WRITE,
       CMD_SET_EPOCH and CMD_DISABLE must be refused, and an arrival must
       be refused with OUT_REF_QUIESCED. Once the link is dropped the drain
       ends and the group reads back QUIESCED. The tree is realigned and
       runs two episodes.
     - passing
   * - op_mismatch_rearm
     - Hub 4 is quiesced, rewritten as FADD and re-enabled ahead of hub 1,
       which is ADD. Its ARRIVE reaches hub 1 first while hub 1 is ABORTED
       and then, after a realignment, while hub 1 is ACTIVE with one member
       counted. Each time the group must be aborted at every hub, hub 4
       included, with cause REMOTE. Hub 1 counts a protocol error only in
       the second case, because the state is checked before the operator.
       Every hub is then made FADD and three episodes complete (DR-32).
     - passing
   * - grd_acc_open_fadd
     - An FADD group over all five hubs. After the members of hubs 2, 3 and
       4 (in random order), of hub 1 and of the root arrive, REG_GRD_ACC at
       the root and at the mid hub must hold the partials of child ports 0
       and 1, or the halves of op_identity(OP_FADD) for a port not yet
       counted. The complete mid hub must not show its sum. Three episodes.
     - passing
   * - fadd_abort_race_child
     - An FADD group over hubs 0, 1, 2 and 4. The link between hubs 1 and 4
       is dropped, so hub 1 aborts and sends ABORT to the root, and the
       root's last member arrives from 8 cycles before to 16 cycles after
       hub 1 sends it (26 trials). The root's members show which came first,
       the model applies that order, and every member must match it: on a
       release the root and hub 2 are released, hubs 1 and 4 aborted with
       cause LINK and the root's next episode aborted, and on an abort no
       member is released. Both orders must occur, and a release-first
       trial must lie one cycle from an abort-first one, which puts the
       ABORT in the engine slot right after the completing event (DR-30,
       DR-35).
     - passing (release first in 13 trials,
       abort first in 13, the edge between 17
       and 18 cycles)
   * - fadd_abort_race_down_port
     - An FADD group over hubs 0 to 3 whose children have arrived. The
       root's link to hub 3 is dropped 2 cycles before the root's last
       member arrives (two trials), so that the last member's own event
       finds the port down, and then 3 to 6 cycles after it, with a member
       outside the group arriving 1 to 6 cycles after the last member
       (24 trials), so that its event finds the down port and aborts the
       group with cause LINK. The model applies the order the root shows,
       and the members of hubs 0, 1 and 2 must be released or aborted
       together. Both orders must occur (DR-30). An ABORT that the root
       sends to hub 1 within 60 cycles of the drop was made by an event on
       the group, because the link-fault sweep reaches the last group
       hundreds of cycles later. The test prints the release-first trials
       that still send such an ABORT with the outsider at most 3 cycles
       behind the last member, which are the trials in the window.
     - passing (release first in 18 trials,
       abort first in 8, 9 trials in the
       window)
   * - fadd_abort_race_down_port_window
     - As fadd_abort_race_down_port with 40 trials of outsiders 1 to 10
       cycles behind, and at least one trial must land in the window
       (DR-30, DR-35)
     - passing (release first in 30 trials,
       abort first in 12, 9 trials in the
       window)
   * - link_loss_event_abort
     - An ADD group over hubs 0 to 3. The root's link to hub 3 is dropped
       and, 40 cycles later, a member of the group or a member outside it
       arrives at the root. The group is the last one, so the link-fault
       sweep reaches it hundreds of cycles after the drop, and the root's
       ABORT to hub 1 must follow the arrival's W beat within 40 cycles.
       Two trials of each.
     - passing (the ABORT leaves 12 cycles
       after a member's W beat and 13 after a
       non-member's)
   * - link_loss_child_arrive
     - As link_loss_event_abort, but the event is the ARRIVE of hub 1,
       whose members all arrive 40 cycles after the drop while the root
       still waits for its own. The root's ABORT to hub 1 must follow the
       W beat of hub 1's last member within 80 cycles. Two trials.
     - passing (the ABORT leaves 29 cycles
       after the W beat in both trials)
   * - quiesce_repeated
     - The mid hub's subtree is complete and a quiesce there waits for its
       release. A second quiesce of the group is answered OKAY and changes
       nothing: the group stays ACTIVE in its episode, the member stays
       pending and REG_STATUS bit 3 stays set. The root's last member then
       releases the episode, and the group is drained and QUIESCED once,
       with bit 3 clear afterwards.
     - passing
   * - mid_parent_down
     - The link between the root and mid hub 1 is never enabled. A group
       over the root, hub 1 and leaf 4 completes at the leaf first, then at
       hub 1, which aborts it with cause LINK instead of sending its
       ARRIVE. The members of hub 1 get OUT_ABORT_LINK and the leaf's
       members, which the ABORT reaches, OUT_ABORT_REMOTE. The root is
       untouched, no REG_FAULT link bit is set at hub 1, and a group over
       the other hubs runs throughout. Re-armed from hub 1 down, the next
       episode completes at hub 1 with the leaf's ARRIVE and ends the same
       way. The root, still ACTIVE, is quiesced while the link is down, so
       its ABORT is discarded. With the link enabled and the tree realigned
       to one epoch, whole episodes run through the root.
     - passing
   * - parent_down_unaligned_rearm
     - The link between the root and hub 1 is not enabled at first. A
       group over the root, hub 1 and leaf 4, with a deadline of 100 ticks
       at hub 1 only, completes at hub 1, which aborts it with cause LINK
       while the root stays ACTIVE one epoch behind. With the link ACTIVE,
       hub 1 and the leaf are re-armed without an epoch alignment and every
       member arrives. Hub 1's ARRIVE is dropped as stale at the root and
       counted in its REG_STALE_COUNT, and every member stays pending past
       the deadline and a full round of timeout checks, with
       REG_TIMEOUT_COUNT at 0. A quiesce of the root aborts only the root's
       members (OUT_ABORT_RECONFIG), because its ABORT is one epoch behind
       hub 1 and is counted as stale there. The root is then set to hub 1's
       epoch and re-enabled, and its members arrive and wait. A second
       quiesce of the root sends an ABORT that gives the members of hub 1
       and the leaf OUT_ABORT_REMOTE. The realigned tree runs one episode,
       and every member reads the sum of all operands. REG_FAULT and
       REG_PROTO_COUNT stay 0 at every hub of the group.
     - passing
   * - quiesce_fifth_retry
     - Four groups over the root and hub 1 complete at hub 1 while the
       root holds one member back, and each is quiesced at hub 1, so four
       quiesces wait for releases from a parent that is ACTIVE and
       REG_STATUS bit 4 reads 1. A quiesce of a fifth group, with one of
       its two members counted at hub 1, must be refused with SLVERR in
       time. Every member stays pending, and the fifth group and the four
       read back unchanged. The root's last member then releases the first
       group, and once bit 4 reads 0 the fifth quiesce is written again,
       answered OKAY and aborts its group with cause RECONFIG. The other
       three are released, all five groups are drained and the tree runs
       again.
     - passing
   * - quiesce_repeat_at_limit
     - With four quiesces waiting for releases as in quiesce_fifth_retry, a
       repeated quiesce of each of the four is answered OKAY within 300
       cycles and changes nothing.
     - passing (answered in 7 to 12 cycles)
   * - abort_stale_unmapped
     - Hub 2 runs a group that the root does not map, three epochs ahead
       of the root, and quiesces it. Its ABORT reaches the root with an
       old epoch on a child port outside child_mask and is counted in
       REG_STALE_COUNT, not REG_PROTO_COUNT, with REG_FAULT bit 9 clear.
       The root's episode is unchanged and is then released.
     - passing
   * - abort_cause_kept_state
     - The root quiesces an open episode of a group over the root and hub
       2 (cause RECONFIG). The re-armed leaf completes and its ARRIVE
       aborts the QUIESCED root, which stays QUIESCED with cause REMOTE,
       while the leaf's members get OUT_ABORT_REMOTE. The same again with
       the root DISABLED after its quiesce.
     - not rerun since a testbench fix (before it, the causes matched and only a wake raised early by the quiesce was reported)
   * - quiesce_dropped_status
     - Hub 1's quiesce waits for a release when the root's quiesce sends
       ABORT down. CMD_DISABLE is written at hub 1 0 to 24 cycles after the
       abort raises a member's wake line, in 12 rounds. Where the DISABLE
       is taken before the hub repeats the quiesce, the quiesce is dropped
       and the group is DISABLED, and otherwise the DISABLE is refused and
       the group is QUIESCED. Either way REG_STATUS bit 3 reads 0 after the
       root's drain. At least one round must drop the quiesce.
     - passing (8 of 12 quiesces dropped)
   * - link_timers_zero
     - REG_KEEPALIVE, REG_IDLE_DOWN and REG_REPLAY_TIMER are 0 at every
       hub. Episodes of a group over all five hubs run, the links stay
       ACTIVE through 4,096 silent cycles, and no port counts a replay or
       sets a REG_FAULT link bit.
     - passing
   * - half_tree_ops
     - Two BMAX and two HMAX groups on random subtrees with members at
       every hub, two episodes of random operands each, against the model.
       Then the generated BADD and HADD configurations of the bench (random
       subtrees, four of each format), two episodes each, against the
       generated sum of every hub. In the first episode of a configuration
       whose root has members, one root member is held back until the root
       has counted every other source, and the root is read back: acc must
       park operand [31:0] of the ARRIVEs of child ports 0 and 1, which hold
       the children's sums with bits [31:16] at 0. half_tree_ops_long runs
       four episodes of every group.
     - passing (seed 1, and half_tree_ops_long seed 2)
   * - half_tree_edges
     - One BADD and one HADD group with a member at every hub. In each of
       the 20 episodes of a format two members carry the operands of an
       edge case (overflow of either sign, the tie at the largest finite
       value, a sum that rounds back to it, a subnormal by cancellation, a
       tie with a carry into the exponent), every other member -0, so that
       the operands meet in L + C0 or C1 + C2 at the root, in the root's
       join, or in L + C0 at hub 1, and that add decides what every member
       reads. Every fifth episode is read back at the root as in
       half_tree_ops.
     - passing
   * - half_nan_tree
     - A NaN that is not canonical at one member of hub 1 below a root
       without members, and at one member of hub 4 below hubs 1 and 0
       without members, so that every hub passes the NaN on without an
       add. Four NaNs of each format, for BADD, BMAX, HADD and HMAX, and
       every member must read the canonical NaN.
     - passing
   * - half_op_mismatch
     - A group over the root, hub 1 and hub 4, with hub 4 on another
       operator. The root and hub 1 have one member counted each when hub
       4 completes. An FADD, a BADD or an HMAX child under HADD must abort
       the group at every hub with cause REMOTE, each counted member getting
       OUT_ABORT_REMOTE, with one protocol error at hub 1 (REG_PROTO_COUNT
       and REG_FAULT bit 9), none elsewhere and no stale flit. Hub 4 is then
       written to HADD, the tree is re-armed from the root down, and two
       HADD episodes must give the generated sums. An HMAX child under ADD
       matches, because neither operator has a fold format, and the root
       releases the ADD sum with hub 4's maximum as one operand.
     - passing
   * - half_rewrite_after_abort
     - An FADD group over the root and hub 1, with all 64 members at hub 1.
       Sixty-three of them arrive back to back, and a quiesce at the root is
       written while the last 0 to 24 B responses of the burst are still to
       come, so that its ABORT reaches hub 1 while the fold holds their
       operands. The test decides the burst from the wake lines: a member
       woken by the abort was counted, and every other arrival must be
       refused with OUT_REF_ABORTED or OUT_REF_MARKED, with the matching B
       response. As soon as the abort wakes a member, hub 1 is written to
       HADD, and it is re-armed once the burst is decided. The 63 members
       then arrive with HADD operands, the root is written to HADD and
       re-enabled after its drain, the last members arrive, and every member
       must read the generated HADD sum. The group goes back to FADD before
       the next trial. Five trials with 0, 5, 10, 15 and 20 B responses to
       come, and 24 in half_rewrite_after_abort_long. At least one abort must
       come before the last arrival of its burst is counted, and in at least
       one trial hub 1's fold must still read or write the result and fold
       table after the root has answered the quiesce.
     - passing (the abort came before the last
       arrival in 3 of 5 trials, and in 15 of 24
       in half_rewrite_after_abort_long seed 2,
       the WRITE answered 10 to 16 cycles after
       the wake, hub 1's fold still used the
       table after the root's answer in 4 of 5
       and 23 of 24 trials)

One hub with far ends
---------------------

The hub1_latency bench joins a ddb_link, driven by the testbench, to child
ports 0 to 3 and to the parent port. Each far end has two PHY models, one of
1 cycle and one of 8 cycles, and a test chooses one of them before reset is
released. The other is held with its link disabled. The far ends never hold
NULLs back for a message on its way (their NULL hold input is tied low). The
model holds a parent of the hub, so that the far ends send and check the
tree's messages.

A test can make a far end keep its receive entries (``far_keep``), so that
it acknowledges every flit and sends its NULLs but returns no credit. It can
also hold the hub's ``phy_tx_ready_i`` of a port low with link-up high
(``hub_tx_stop``), and the PHY model then takes no beat from the hub.

The allowance tests use the PHY models of 1 cycle. Each runs NONE, ADD and
FADD, and prints the worst, the mean and the count of every figure of each
case (see the microarchitecture's per-hub latency figures). The stated
figures that the tests check are constants at the head of
tb_hub1_latency_tests.svh, with the fold's own figures (FOLD_LONE and
FOLD_CHILD_LAST) apart from the others.

.. list-table::
   :header-rows: 1
   :widths: 22 60 18

   * - Test
     - Covers
     - Status
   * - allowance_a
     - Leaf episodes. From the last accepted W beat to the first
       transmitted beat of the ARRIVE, each episode against the figure the
       specification states for its cause (Performance), for NONE, ADD,
       FADD with one member and 10 episodes of a 64-member leaf whose last
       eight arrivals each complete a block of eight slots.
     - passing (the 64-member burst measures up to 35 cycles against 37)
   * - allowance_b
     - Mid hub and root episodes whose last input is a child ARRIVE. From
       its last received beat to the first transmitted beat of the ARRIVE
       up or of the root's RELEASE, and from the last received beat of the
       parent's RELEASE to the first transmitted beat of a RELEASE down,
       each against the stated figure for its cause. In about a third of
       the episodes every child ARRIVE arrives in the same cycle.
     - passing
   * - allowance_c
     - Leaf episodes. From the last received beat of the RELEASE to the
       rise of a waiting member's wake line, against the stated figure for
       its cause.
     - passing

The fault tests below use the PHY models of 8 cycles, with the corruption of
each direction driven by the test. The idle-down time and retry limit of a far
end are set so that it never takes its link down, and the hub's retry limit
is 255.

A command that these tests hold behind a job for child port 0 must also be
answered after the first acknowledgment that port 0 receives once its
corruption has ended, because until then the port has no free replay entry
and no job for it can leave the fan-out. The bench counts the changes of the
ack field in the flits that the hub receives on each port.

.. list-table::
   :header-rows: 1
   :widths: 22 60 18

   * - Test
     - Covers
     - Status
   * - abort_fanout_rearm
     - Group g (ADD) has members a and b at the hub, which is its root.
       Every flit to the far end of child port 0 is corrupted, so that port
       replays and acknowledges nothing. Nine groups over the hub and child
       port 0 complete, so their RELEASEs fill the port's eight replay
       entries and the ninth waits at the head of the fan-out. Member a is
       counted and g's deadline expires, so the abort's job queues behind
       that RELEASE. Member b is refused with OUT_REF_ABORTED, and CMD_REARM
       is then written. Its B response must not come before the corruption
       ends 400 to 600 cycles later, and must come after a's wake line shows
       the abort (OUT_ABORT_TIMEOUT). An arrival of b during the wait must be
       refused with OUT_REF_ABORTED, and a member of another group is counted
       during the wait. After the B response b is counted in the new epoch
       and a second arrival of b is refused as busy, before and after the
       nine RELEASEs reach the far end in order. The next episode, completed
       by a, must hold exactly a's and b's new operands. In at least one
       trial the abort must still be queued when CMD_REARM is written. Six
       trials with deadlines of 4 to 9 ticks (DR-34).
     - passing (abort held at CMD_REARM in
       6 of 6 trials)
   * - abort_fanout_rearm_fadd
     - As abort_fanout_rearm with g an FADD group and whole-number operands.
       a's operand of the aborted episode has gone to the fold when the
       deadline expires, and the sum released in the re-armed episode must
       be exactly that of a's and b's new operands (DR-34).
     - passing (abort held at CMD_REARM in
       6 of 6 trials)
   * - four_children_together
     - A mid-hub group with two local members and child ports 0 to 3.
       After the local members, the four far ends send their ARRIVEs in
       the same cycle, so their last beats reach the hub together. The
       ARRIVE up must carry the combined value (FADD with whole-number
       operands, ADD), and the time from the last received beat of the
       last child ARRIVE to the first transmitted beat of the ARRIVE up
       must be within the stated worst case of a mid hub, 25 cycles for
       FADD (with two table refusals) and 14 for ADD. The test also prints
       the episodes above the undisturbed figure plus the wait of the
       three ARRIVEs ahead (8 for FADD, 6 for ADD) and 3 for a NULL seen
       on the parent port, because table refusals cannot be seen at the
       pins. Forty episodes, alternating FADD and ADD (DR-35).
     - passing (worst 19 cycles for FADD and
       13 for ADD, last beats in one cycle,
       none above the figure of the causes
       seen at the pins)
   * - abort_fanout_set_epoch
     - Group g (ADD) has members 0 to 3 at the hub, which is its root.
       Members 0 and 2 are counted at epoch e and sense 0 when g's deadline
       expires, while the filler RELEASEs of abort_fanout_rearm hold child
       port 0, so the abort's job waits in the fan-out behind the last of
       them. CMD_SET_EPOCH is written with epoch e and sense 0, followed by
       CMD_REARM and arrivals of members 1 and 3, and the corruption ends
       400 to 600 cycles later. The B response of CMD_SET_EPOCH must not
       come before the corruption ends, and must come after the wake lines
       of members 0 and 2 show the abort (OUT_ABORT_TIMEOUT). A member of
       another group is counted during the wait. Members 1 and 3 must be
       counted at epoch e and sense 0, before and after the fan-out drains.
       Members 0 and 2 then arrive once more, and every member must be
       released after the last of them, with exactly the four new
       operands. Four trials, each with the aborted episode at sense 0.
     - passing (abort held at the command in
       4 of 4 trials)
   * - abort_fanout_set_epoch_fadd
     - As abort_fanout_set_epoch with g an FADD group and whole-number
       operands. Member 1 is the sibling slot of member 0 in the fold, and
       the fold state of the aborted episode carries the tag that the new
       episode takes after CMD_SET_EPOCH. The released sum must be that of
       the new operands.
     - passing (abort held at the command in
       4 of 4 trials)
   * - abort_fanout_enable
     - Group g (ADD) as in abort_fanout_set_epoch, in alternate trials.
       In the first kind g's abort waits behind the held RELEASE, CMD_DISABLE
       must be answered before the corruption ends, and the B response of
       CMD_ENABLE written after it must come after the corruption ends and
       after the abort has reached members 0 and 2. In the second kind g is
       quiesced with members 0 and 2 counted (OUT_ABORT_RECONFIG), port 0
       is then held by the fillers, and CMD_REENABLE must not be answered
       before the corruption ends. In both kinds members 1 and 3 arrive after
       the command, and the episode completes as in abort_fanout_set_epoch.
       Eight trials.
     - passing (abort held at CMD_ENABLE in
       4 of 4 trials, a filler RELEASE held
       at every command)
   * - start_wait_fold
     - Group g (FADD) is a root with members 0 to 47 and child port 0.
       Each trial counts the ARRIVE of child port 0 first, then eight
       filler groups complete onto child port 0 while every flit to its far
       end is corrupted, so their RELEASEs take its eight replay entries and
       the fan-out is left empty. The 48 members then arrive in the fold's
       worst order with whole-number operands. Once the last arrival has
       been answered, 0 to 11 cycles later, CMD_SET_EPOCH, CMD_REARM,
       CMD_ENABLE or CMD_REENABLE of g is written, with another epoch and
       sense in REG_GCFG. The command must wait for g's fold work and then
       for g's RELEASE, which waits behind the full replay buffer, so its B
       response must not come before the corruption ends 300 cycles after
       the write. It must then be SLVERR, because g is ACTIVE, and must come
       after the release has reached every member. Every member must read
       exactly the sum of the 48 operands and the child's, the RELEASE to
       child port 0 must carry it after the eight filler RELEASEs, and g
       must keep its epoch with the sense of the next episode. At least one
       command must be written before the release reaches the members.
       Twelve trials, each an episode of g. The test reaches the wait for
       the group's fold work (c_start_waits_fold).
     - passing (command before the release in
       12 of 12 trials)
   * - start_wait_drain
     - Group a (ADD) is a non-root group of member 63, and group b is g of
       start_wait_fold. In each trial port 0 is held as there and b has all
       but its last member counted. Member 63 completes a, whose ARRIVE
       goes up, and CMD_QUIESCE of a is answered OKAY and waits for the
       release. The parent's RELEASE of a is sent at once, and b's last
       member arrives 0 to 45 cycles later, 3 cycles more in each trial.
       When it is answered, one of the four commands that start an episode
       is written for b, so that the repeat of a's quiesce aborts a's next
       episode and a's drain queries the fold while b's command waits for
       b's fold work. b's command is checked as in start_wait_fold. Member
       63 must be released with the parent's result, the ABORT of a's next
       episode must go up at a's epoch, and a must end QUIESCED at the next
       epoch with cause RECONFIG. a is then re-enabled and completes an
       episode at that epoch. Sixteen trials. The test reaches the wait
       while the drain queries the fold (c_start_waits_drain_query). With
       seed 1 it does so in the four trials whose last member of b comes 21
       to 30 cycles after the RELEASE is queued.
     - passing (command before the release in
       16 of 16 trials)
   * - start_wait_abort
     - Three root groups of FADD, BADD and HADD, each with members 0 to 47
       and child port 0, are taken in turn. In each trial port 0 is held by
       the fillers as in start_wait_fold, and a holder group (ADD, member
       56) then completes, so that its RELEASE waits at the head of the
       fan-out until the corruption ends. The group counts its child and
       every member but the last of the fold's worst order, with
       whole-number operands, and CMD_REARM or CMD_SET_EPOCH is written in
       alternate trials as soon as the last W beat is accepted. The far end
       of port 0 sends an ABORT at the group's epoch 8 to 19 cycles later,
       which must reach the hub after the last B response. The command must
       be answered OKAY, not before the corruption ends 300 cycles after the
       write and not before the abort has reached every counted member,
       which must read OUT_ABORT_REMOTE with result 0. Port 0 must carry
       only the filler and holder RELEASEs. After CMD_REARM the group is
       ACTIVE at the next epoch with sense 0. CMD_SET_EPOCH writes the
       aborted epoch and sense back and leaves the group ABORTED, and the
       group is then re-armed. All 48 members and the child then complete
       an episode, every member must read the exact sum and the RELEASE to
       port 0 must carry it at the group's epoch and sense. At least one
       ABORT must reach the hub after the command and while the fold still
       uses the table. Twelve trials.
     - passing (ABORT during the fold work in
       4 of 12 trials)
   * - abort_fanout_reenable
     - Group g (ADD) has members 0 to 3 and child ports 0 and 1 at the hub,
       which is its root. In alternate trials g is quiesced with members 0
       and 2 and child port 1 counted while the filler RELEASEs hold port 0,
       so that the abort's job with its ABORT for ports 0 and 1 waits in the
       fan-out, or g is QUIESCED first and an ABORT from child port 1 at g's
       epoch then sends an ABORT to port 0 alone, which waits in the same
       way. Each kind runs with nine fillers, so that the job waits behind
       the last filler RELEASE, and with eight, so that it waits at the head
       of the fan-out for a replay entry. CMD_QUIESCE must be answered while
       port 0 is held. The B response of CMD_REENABLE must not come before
       the corruption ends 400 to 600 cycles later, and must come after the
       wake lines of members 0 and 2 show OUT_ABORT_RECONFIG where the job
       still held them. After a quiesce the drain has not ended when the wait
       does, so CMD_REENABLE must be refused unless the far end of port 0 had
       received the ABORT before the B response, and it is written again
       once REG_STATUS bit 3 reads 0. After the remote ABORT it must be
       executed, with the group ACTIVE at the advanced epoch and sense 0. The
       ABORT must reach port 0 after the filler RELEASEs with the epoch
       before the abort, and port 1 only after a quiesce. The next episode,
       with ARRIVEs from both child ports, must release every member with the
       sum and send the RELEASE to both ports. The ABORT must still be held
       when CMD_REENABLE is written in every trial, and the members in at
       least one. Eight trials.
     - passing (ABORT held at CMD_REENABLE
       in 8 of 8 trials, members held in 2,
       refused while QUIESCING in 4)
   * - abort_fanout_child_set_epoch
     - As abort_fanout_set_epoch with child port 0 in g's map, so that the
       abort's job carries an ABORT at epoch e for port 0 as well as the
       abort of members 0 and 2. In alternate trials it waits behind the
       ninth filler RELEASE, its member write included, or at the head of
       the fan-out behind eight, with only its ABORT left to send.
       CMD_SET_EPOCH writes epoch e and sense 0, the epoch that the ABORT
       carries, and CMD_REARM and the arrivals of members 1 and 3 follow. The
       B response of CMD_SET_EPOCH must not come before the corruption ends.
       Exactly one ABORT of g, at epoch e, must reach port 0 after the
       filler RELEASEs, and members 1 and 3 must stay counted at epoch e.
       The child's ARRIVE and members 0 and 2 then complete the episode, and
       its release must carry exactly the operands counted after CMD_REARM,
       to every member and to port 0. The ABORT must still be held when
       CMD_SET_EPOCH is written in every trial, and the members in at least
       one. Four trials.
     - passing (ABORT held at CMD_SET_EPOCH
       in 4 of 4 trials, members held in 2)
   * - abort_fanout_other_group
     - Group g (ADD) waits at CMD_REARM as in abort_fanout_rearm, while
       eight RELEASEs of other groups already fill the replay entries of
       child port 2. During the wait group y (ADD), which is not a root and
       has members 44 and 45 and child port 2, is completed by its members
       and its child, and its ARRIVE must reach the parent port with the sum
       before CMD_REARM is answered. A member of a third group is counted,
       and the parent's RELEASE of y then queues behind g's abort. After 400
       to 600 cycles the corruption of port 0 ends while that of port 2 goes
       on. CMD_REARM must be answered within 400 cycles, while y's RELEASE
       still waits in the fan-out for port 2. The test reports whether y's
       members were released before port 2 delivered again, which the
       specification leaves open. y's RELEASE must then reach port 2 behind
       the eight others with the parent's result, y's members must get that
       result, and g's next episode completes as in abort_fanout_rearm. In
       every trial the abort must be held when CMD_REARM is written and y's
       RELEASE still queued when it is answered. Four trials.
     - passing (answered 8 or 9 cycles after
       the first acknowledgment on port 0,
       with y's RELEASE queued, in 4 of 4
       trials)
   * - credit_kept_start_wait
     - With the PHY models of 1 cycle and the link timers at their reset
       values, the far end of child port 0 acknowledges every flit and sends
       its keep-alive NULLs but frees no receive entry, so it returns no
       credit. A root group (ADD) of member 3 and child port 0 completes 17
       episodes. The far end holds the first eight RELEASEs, the next eight
       wait for credit in the replay entries and the last waits at the head
       of the fan-out. CMD_ENABLE of another, DISABLED group is written, and
       the far end keeps its entries for 1,600 more cycles, longer than the
       link-down time of the replay timer (485 cycles) and than
       REG_IDLE_DOWN, and then frees them. Through the hold port 0 must stay
       ACTIVE at both ends, with REG_FAULT bit 0 clear, REG_LINK_REPLAYS as
       it was before the episodes and no further RELEASE taken by the far
       end. CMD_ENABLE waits for the fan-out job, so it must not be answered
       during the hold, and must be answered OKAY within 214 cycles of the
       freeing. All 17 RELEASEs must then reach the far end in order with
       the model's epoch, sense and sum, and the member must read the last
       sum.
     - passing (answered 28 cycles after
       the freeing)
   * - credit_kept_cmd_read
     - The far end of the parent port keeps its entries in the same way
       while sixteen non-root groups (ADD) of one member each complete, so
       it holds eight ARRIVEs and the other eight take the port's replay
       entries. CMD_READ of one of the groups is written, and the entries
       are kept for 1,600 more cycles. The port must stay up as in
       credit_kept_start_wait. A command is granted only while the parent
       route has a free replay entry, so CMD_READ must stay unanswered
       through the hold and be answered OKAY within 214 cycles of the
       freeing, with the group's entry in the
       REG_GRD registers. The 16 ARRIVEs must then reach the far end in
       order with the model's operands.
     - passing (CMD_READ waited through the
       hold and was answered 29 cycles
       after the freeing)
   * - phy_stuck_cmd_read
     - The parent port is filled as in credit_kept_cmd_read, and REG_IRQ_EN
       is set to 0x10. The hub's ``phy_tx_ready_i`` of the port is then held
       low, with link-up high, from the cycle after the first beat of a
       flit, and CMD_READ of one group is written. irq_o must rise within 4
       cycles of (REG_RETRY_LIMIT + 1) × (REG_REPLAY_TIMER + 1) = 485 cycles
       after the last beat taken, REG_LINK_REPLAYS of the port must have
       risen by exactly REG_RETRY_LIMIT, and CMD_READ must be answered OKAY
       within 200 cycles of the link-down, with the group's configuration.
       Once REG_STATUS bit 2 reads 0, REG_FAULT must hold bit 4 and, with
       the backup port, bit 11, and every member must read OUT_ABORT_LINK
       with its group ABORTED with cause LINK. Once the PHY takes beats
       again the port must come back ACTIVE at both ends.
     - passing (irq_o 486 cycles after the
       last beat, CMD_READ answered 10
       cycles after the link-down)
   * - credit_kept_releases
     - 24 root groups (ADD) with no members and one child port, chosen from
       the seed, each complete on one ARRIVE from that port's far end, so
       the hub owes 24 RELEASEs on the port. The far end acknowledges every
       flit and sends its NULLs but frees no receive entry until 800 cycles
       after it has taken the eighth RELEASE. Through the hold the port
       must stay up as in credit_kept_start_wait. All 24 RELEASEs must then
       reach the far end in order with the model's epoch, sense and sum,
       and every group must read back as the model has it.
     - passing
   * - quiesce_fifth_refused
     - Only ports 0 and 4 are enabled, with the PHY models of 1 cycle and
       the link timers at their reset values. Four non-root ADD groups of
       one member each, chosen from the seed, complete through the
       arrive-and-wait window, and their ARRIVEs must reach the far parent,
       which never answers. With REG_IRQ_EN at 0x200, a RELEASE sent by the
       far end of child port 0 must count one protocol error, set REG_FAULT
       bit 9 and raise irq_o. The quiesce of each group is answered OKAY
       and leaves REG_STATUS bit 3 set, with bit 4 set only after the
       fourth. A root group with child port 0 is then enabled, and a quiesce
       of it, a write of 0x200 to REG_FAULT and a retrain of port 4 are
       written back to back. The quiesce must be refused with SLVERR in
       time, and the group must read back ACTIVE and unchanged. The other
       two writes are answered OKAY, and irq_o is low. The sweep must give
       the four members OUT_ABORT_LINK, and their quiesces drain, with bit 4
       never set while bit 3 is clear. Once bit 4 reads 0, the quiesce of
       the fifth group must be answered OKAY and send its ABORT, at the
       epoch before the abort, to child port 0. All five groups end QUIESCED (cause LINK for
       the four, RECONFIG for the fifth), port 4 is ACTIVE again at both
       ends, no other message has reached a far end, REG_FAULT holds bit 4
       and, with the backup port, bit 11 (route lost), and REG_STATUS shows
       the route on port 4.
     - passing

The bfloat16 and binary16 tests below use the PHY models of 1 cycle. Their
hub is not the root, and the far end of the parent port stands for a parent
that the model holds.

.. list-table::
   :header-rows: 1
   :widths: 22 60 18

   * - Test
     - Covers
     - Status
   * - half_far
     - The 28 cases of each format in dv/tests/cases/half_far_cases.txt,
       each once with BADD or HADD and once with BMAX or HMAX, on a group of
       its own with the case's members and child ports: random members and
       partials, a NaN that is not canonical from one child port alone, and
       edge cases that meet in each add of the top tree with all four
       children present. Members and far children arrive in random order
       with random bits [63:16]. Before the last source the group is read
       back: a sum's acc must hold operand [31:0] of the ARRIVEs of child
       ports 0 and 1 as they were sent, and a maximum's acc the maximum so
       far with the bits above the format at 0. The ARRIVE sent up must
       carry the generated sum or maximum with bits [63:16] at 0 and op
       OP_BADD or OP_HADD for a sum, OP_NONE for a maximum. The far parent
       then releases with a value of its own, which every child port and
       every member must receive unchanged.
     - passing (112 episodes)
   * - half_abort_rearm
     - A BADD or HADD group of all 64 members without children, the two in
       turn. Sixty-three members arrive back to back, and 0 to 15 cycles
       after the last B response the far parent sends ABORT with the
       episode's epoch, a random sense and a random operand. Every member of
       the burst must get OUT_ABORT_REMOTE, and nothing may be sent up. The
       group is re-armed, in every other trial of a format after
       CMD_SET_EPOCH has restored the epoch and sense of the aborted episode,
       so that fold state left by the abort would match the new episode. All
       64 members then arrive, and the ARRIVE sent up must carry the
       generated sum. In at least one trial the fold must still read or
       write the result and fold table after the ABORT has reached the hub.
       Eight trials, and 32 in half_abort_rearm_long.
     - passing (the fold still used the table
       after the ABORT in 4 of 8 trials, and 8
       of 32 in half_abort_rearm_long seed 2)

21 hubs
-------

.. list-table::
   :header-rows: 1
   :widths: 22 60 18

   * - Test
     - Covers
     - Status
   * - latency
     - NONE, ADD and FADD over the whole tree with members at the leaves
       only. Every episode must take at most 120 cycles from the last
       accepted leaf arrival to the last wake line, and every member must be
       released with the right result. The cases are 12 episodes of random
       arrivals for NONE and ADD and 40 for FADD, 8 bursts of the sixteen
       ADD members of one leaf arriving last, 8 episodes per operator with
       one member a leaf and every leaf completing in the same cycle, and 8
       FADD bursts at a leaf with all 64 members, whose last eight arrivals
       are each the last of their block of eight (the test checks that they
       were accepted after the rest of the leaf). FADD operands and every
       hub's expected sum come from dv/tests/cases/fadd_tree_episodes.txt,
       which dv/scripts/gen_fp32.py writes with softfloatpy in the fixed
       order. Mean and worst of each case are printed, then the worst of
       every case in one summary. latency_short
       runs 4 random episodes for NONE and ADD, 6 for FADD and 2 of every
       other case.
     - passing (worst 89 cycles for NONE, 88 for ADD and 105 for FADD over
       random arrivals, 86 for the ADD leaf burst, 116 for the FADD burst
       at a full leaf, and 99, 95 and 108 with every leaf together)
   * - latency_fadd
     - The FADD cases of latency alone. latency_fadd_short runs 6, 2 and 2.
     - latency_fadd_short passing (worst 104 cycles over random arrivals,
       108 with every leaf together, 114 for the burst at a full leaf);
       latency_fadd not rerun
   * - latency_burst_lockstep
     - FADD and ADD over a group with all 64 members at every leaf and no
       member elsewhere. In each episode every leaf gets its first 63
       arrive-and-wait writes in the same cycle, issued back to back. The
       56 other members go first in a random order, then slots 7, 15, ...,
       63 in an order drawn for the episode, so that each of the last eight
       arrivals closes its block of eight slots (the worst burst of FADD
       latency). The address of the last write goes with the rest, and
       its W beat is held back until every leaf has room for it, then
       presented at every leaf in the same cycle. A leaf has room once the
       B response of its write two before the last has come and it has
       accepted the W beat of the write before the last, because the port
       takes W only while fewer than two accepted arrivals wait for a grant
       and a B response follows the grant of its write. No later write can
       take that room back. The test checks that every leaf accepts its
       last W beat in the cycle in which it is presented. With all 16 last
       arrivals accepted together, three sibling ARRIVEs meet the last one
       at each mid hub and at the root.

       The aligned case gives up part of the worst burst of FADD latency.
       There the last W beat is accepted in the cycle after the grant of
       the third last arrival, while here it comes after that arrival's B
       response, and every leaf but the slowest waits further for the
       slowest (each episode prints the least and most cycles for which
       the beats were held after their leaves had room). The fold has
       therefore done more of the burst when the last arrival is accepted,
       and A at the first leaf is shorter than the 37 cycles of the worst
       burst by at least the time from a grant to its B response. The
       burst up to the third last arrival keeps its shape.

       Every episode must take at most 120 cycles from the last accepted
       leaf arrival to the last wake line, every leaf must accept its last
       arrival in the same cycle, each closing arrival must be accepted
       after the rest of its leaf, and every member must read the model's
       result. A failure names the episode, its figure and the leaf of the
       last arrival. Each episode also prints, for the path of that leaf,
       the cycles after the last arrival in which the last beat of the
       ARRIVE left the leaf and the mid hub and the last beat of the
       RELEASE left the root and the mid hub. The FADD operands and sums
       are group full of fadd_tree_episodes.txt. 8 episodes of each
       operator, and 2 in latency_burst_lockstep_short.
     - passing. FADD worst 110 and 112 cycles (seeds 1 and 2, means 109.0
       and 110.0) and 110 in the short run. ADD 82 in every episode. Every
       leaf accepted its last W beat in the cycle in which it was
       presented. For FADD the beats were held up to 10 cycles after a
       leaf had room, the last arrival followed the seventh closing one by
       16 to 22 cycles, and the ARRIVE of leaf 5 ended 25 to 32 cycles
       after it (latency_burst_lockstep and latency_burst_null)
   * - latency_leaves_lockstep
     - As latency_burst_lockstep, over the members of group single of
       fadd_tree_episodes.txt (one member at every leaf), whose writes are
       issued in the same cycle at every leaf. 8 episodes of each operator,
       and 3 in latency_leaves_lockstep_short.
     - passing (worst 109 cycles for FADD and 83 for ADD, seeds 1 and 2)
   * - latency_burst_null, latency_leaves_null
     - latency_burst_lockstep and latency_leaves_lockstep with the ports of
       the path kept busy with NULL flits. Before each episode
       REG_KEEPALIVE of every hub is set to 1 to 4 cycles, drawn for the
       episode, so that a port with no message to send starts a NULL that
       many cycles after its last flit. Every idle port of the tree then
       sends NULLs almost back to back, and each message of the path finds
       a NULL under way on most hops. The episode starts 1 to 40 cycles
       after the previous one, so the phase of the NULLs against each
       message changes from episode to episode. The bench cannot start a
       NULL in a chosen cycle, because NULLs are the hub's own choice, so
       the worst phase (a NULL started in the cycle before the message is
       ready) is sampled and not forced. Nor can it make a hub owe an
       acknowledgment or a credit at a chosen cycle, but with a keep-alive
       of a few cycles such a NULL would only take the place of a keep-alive
       one. Each episode prints the NULL flits that the PHY models saw. The
       short runs have 2 and 3 episodes of each operator.

       The bench also watches the beats that every hub sends on the ports
       of the tree and finds each flit by its CRC, as the PHY models do.
       For every ARRIVE and RELEASE of the group it records whether a NULL
       started in the four cycles before the message's first beat, so that
       the NULL's beats ran straight into the message. The port does not
       show when the message was ready, so this counts every NULL that can
       have held a message back, including one that started before the
       message was ready. The four messages of the latency path are the
       ARRIVEs of the first leaf and of its mid hub and the RELEASEs from
       the root and from the mid hub above the last leaf. The first leaf
       is the one whose ARRIVE its mid hub took last, below the mid hub
       whose ARRIVE the root took last, and the last leaf is the one whose
       wake line rose last. A NULL ahead is marked fresh when it started
       fewer than NULL_HOLD_MAX - 1 cycles after beat 2 of the flit before
       it, which took the ack and credit, so that it was not overdue. Each
       case prints the count for each of the four hops, with the fresh
       ones, and for every message of the group. The count is printed in
       every latency case of these runs and checked in none, and setting
       null_ahead_fails in tb_hub21_worst_tests.svh makes a nonzero count
       on the path fail the NULL-load cases. A NULL that is not overdue
       is held back for a message on its way (doc/interface.rst, Transmit
       rules), so the check applies once no NULL on the latency path can
       be overdue.
     - latency_burst_null passing (FADD worst 112 cycles in seeds 1 and
       2, means 109.5 and 110.5, every leaf in the same cycle, ADD worst
       82 and 84). latency_burst_null_short passing (FADD 110, ADD 82).
       latency_leaves_null passing (FADD worst 99 and 100 cycles, ADD 83,
       seeds 1 and 2). The NULLs ahead of path messages are in the table
       below.
   * - latency_burst_last
     - FADD and ADD over group burst of fadd_tree_episodes.txt, with all 64
       members at leaf 9 and one to four at every other leaf. Leaf 9 gets
       its 64 writes in one cycle in the burst order above. Every member of
       another leaf arrives in a window of 40 cycles that ends 6 to 60
       cycles (drawn for the episode) before the time the previous
       episode's burst took to its last arrival, and 100 cycles after the
       start in the first episode. The other leaves therefore complete just
       before the burst leaf, whose ARRIVE then finds their events at the
       mid hub and the root done or nearly done. The test fails when the
       last arrival is not at leaf 9. 8 episodes of each operator, and 2 in
       latency_burst_last_short.
     - passing (worst 110 cycles for FADD and 76 for ADD, seeds 1 and 2)
   * - latency_corrupt
     - One group over the tree with up to four members a leaf. Episodes of
       random arrivals run with every link corrupting one flit in 1000 in
       both directions until at least 200 flits are corrupted, and then
       again with the same arrivals on clean links. The corrupted flits of
       each direction must be within 10 % of one in 1000 of the flits sent,
       the mean latency may rise by at most 15 %, and every hub must have
       released every episode exactly once, with no abort and REG_FAULT
       clear. latency_corrupt_short stops at 8 corrupted flits and allows
       40 %.
     - passing (2,221 episodes each way, 109 of 102,274 flits corrupted
       down and 91 of 89,372 up, mean 84.8 against 84.1 cycles, a rise of
       0.9 %)
   * - tree_fp32
     - As in the five-hub bench, over random subtrees of the 21 hubs, with
       four generated FADD configurations
     - passing
   * - link_fault_during_release
     - The link from mid hub 1 to leaf 5 is dropped just after the root's
       completing arrival, twice, while the RELEASE travels down. Members
       under hub 1 see the release or an abort, depending on whether the
       RELEASE or hub 1's sweep comes first, and leaf 5 aborts with cause
       LINK. Every hub must end on the same epoch with sense 0, and the
       group completes after realignment.
     - passing (the RELEASE reached hub 1 before its
       sweep in both trials)
   * - timeout_positions
     - As in the five-hub tree, with the deadline at the root, at mid
       hub 2 and at leaf 13
     - passing
   * - link_drop
     - A group over the whole tree is open, with every member but one root
       member waiting, when the PHY model drops a link under a mid hub, and
       later one under the root. Both ends abort with cause LINK, the rest
       of the tree with REMOTE, every waiting member sees exactly one
       outcome, and the last root member is refused. After the link is back,
       SET_EPOCH and REARM, the group completes three episodes. A group on
       other links runs throughout and is never aborted.
     - passing
   * - half_tree_ops
     - As in the five-hub bench, over random subtrees of the 21 hubs.
       half_tree_ops_long runs three generated configurations of each format
       instead of two, in set full. The 21-hub latency runs of BADD and HADD
       mostly end in a NaN, so this is the 21-hub run that checks finite
       narrow sums in set ci.
     - passing (seed 1, and half_tree_ops_long seed 1)
   * - latency_half
     - The cases of latency_fadd for BADD and then HADD, with the operands
       and every hub's expected sum from dv/tests/cases/badd_tree_episodes.txt
       and hadd_tree_episodes.txt, which dv/scripts/gen_fp16.py writes in the
       layout of fadd_tree_episodes.txt. Every operand has random bits above
       its format. latency_half_short runs 3, 2 and 2 episodes of each
       operator. It stands for latency_fadd_short, which runs 6, 2 and 2 of
       FADD alone.
     - passing (worst 96 and 94 cycles for BADD and HADD over random
       arrivals, 96 and 96 with every leaf together, 108 and 108 for the
       burst at a full leaf, in a run of an earlier RTL). latency_half_short
       in the ``.ci/run`` of 97468f2: 94 and 90 over random arrivals, 96 and
       96 with every leaf together, 108 and 108 for the burst.
   * - latency_burst_lockstep_half, latency_leaves_lockstep_half,
       latency_burst_null_half, latency_leaves_null_half,
       latency_burst_last_half
     - The five worst-case tests with BADD and HADD in place of FADD and
       ADD, over the masks and sums of the two episode files above. Each
       short run (latency_burst_lockstep_half_short and so on) runs as many
       episodes of each operator as the short run of its case, which it
       stands for in ``ci``.
     - passing, seeds 1 and 2 and the short runs. Worst cycles for BADD
       and HADD: 108 and 110 with every 64-member leaf in lockstep, 110
       and 110 under NULL load, 97 and 97 for one-member leaves in
       lockstep with and without NULL load, 112 and 110 with the burst
       leaf last.

``make latency`` runs latency and then the full runs of the five
worst-case tests above, one test after another, and prints one summary with
the worst figure of each case over every run and seed. A figure over 120 is
marked MISS. The target fails when any of these runs fails, those listed as
known included. The figures of the five worst-case tests in the table come
from their full runs with seeds 1 and 2 and from their short runs, all run
from one build by dv/scripts/run_tests.sh with the tests named. make latency
itself and the full run of latency were not run on this release's RTL. The
first episode of a run prints no path times, because the PHY models are not
reset and the first sequenced flit of a link can go unseen.

The table gives, for the NULL-load runs, the messages of the latency path
that a NULL ran up to (it started in the four cycles before the message's
first beat), per hop and over the episodes of each case, and the same for
every ARRIVE and RELEASE of the group.

.. list-table::
   :header-rows: 1
   :widths: 28 8 10 10 10 10 12 12

   * - Run
     - Case
     - First leaf ARRIVE
     - Mid hub ARRIVE
     - Root RELEASE
     - Mid hub RELEASE
     - Path
     - Group
   * - latency_burst_null_short 1
     - FADD
     - 1
     - 1
     - 2
     - 2
     - 6 of 8
     - 30 of 80
   * -
     - ADD
     - 1
     - 2
     - 0
     - 0
     - 3 of 8
     - 10 of 80
   * - latency_burst_null 1
     - FADD
     - 3
     - 2
     - 7
     - 4
     - 16 of 32
     - 88 of 320
   * -
     - ADD
     - 2
     - 3
     - 0
     - 0
     - 5 of 32
     - 25 of 320
   * - latency_burst_null 2
     - FADD
     - 2
     - 3
     - 8
     - 5
     - 18 of 32
     - 140 of 320
   * -
     - ADD
     - 2
     - 6
     - 0
     - 1
     - 9 of 32
     - 47 of 320
   * - latency_leaves_null_short 1
     - FADD
     - 2
     - 1
     - 3
     - 1
     - 7 of 12
     - 55 of 120
   * -
     - ADD
     - 1
     - 1
     - 0
     - 1
     - 3 of 12
     - 23 of 120
   * - latency_leaves_null 1
     - FADD
     - 3
     - 4
     - 8
     - 6
     - 21 of 32
     - 129 of 320
   * -
     - ADD
     - 3
     - 3
     - 0
     - 0
     - 6 of 32
     - 44 of 320
   * - latency_leaves_null 2
     - FADD
     - 1
     - 3
     - 8
     - 4
     - 16 of 32
     - 106 of 320
   * -
     - ADD
     - 5
     - 1
     - 0
     - 1
     - 7 of 32
     - 79 of 320

Without NULL load (latency_burst_lockstep and latency_leaves_lockstep, seeds
1 and 2 and the short runs) the root's FADD RELEASE had a NULL ahead in every
episode and no other path message had one, except one mid hub ARRIVE of ADD
in latency_leaves_lockstep seed 2. In latency_burst_last one FADD mid hub
RELEASE of seed 1 had one. Every NULL ahead of a mid hub's RELEASE down was
fresh, and none of the others was. A fresh NULL there did not always delay
the RELEASE: in several FADD episodes of latency_burst_null that RELEASE
ended 15 cycles after the root's, as in episodes without one.

Corner cases of the requirements
================================

.. list-table::
   :header-rows: 1
   :widths: 45 30 25

   * - Case
     - Test
     - Status
   * - A local arrival for episode *n* + 1 landing the cycle after the
       release of *n* writes the table
     - arrive_next_episode. A member of episode *n* can arrive again only
       after its own release, so the test sweeps the delay after the wake
       from 0 to 3 cycles instead of hitting the exact cycle.
     - passing
   * - A lost acknowledgment that makes the receiver see a duplicate
       sequence number
     - link_lost_ack
     - passing
   * - A timeout on the cycle the completing arrival lands
     - timeout_race. The expiry cycle cannot be seen from the ports, so the
       arrival is swept in steps of five cycles across it.
     - passing
   * - A reconfiguration requested while a release is still travelling
       down
     - reconfig_release_in_flight, at the mid hub and at the leaf
     - passing
   * - FP32 members summing +inf with -inf, or +0 with -0
     - fadd_order (the first episodes of the generated file), fadd_inf_zero
       at one hub and in the five-hub tree
     - passing
   * - bfloat16 and binary16 members summing +inf with -inf, or +0 with -0,
       and their maxima
     - half_inf_zero
     - passing
   * - A NaN that is the only input present, passed on without an add
     - half_nan at one hub, half_nan_tree through hubs without members, and
       half_far for a NaN that is not canonical from one child port alone
     - passing
   * - bfloat16 and binary16 sums that overflow to infinity, round a tie to
       even or give a subnormal
     - half_ops (edge cases at one hub), half_tree_edges (the top tree at
       the root and a mid hub), half_far (the top tree with four children)
     - passing
   * - Bits above the format in a child's ARRIVE, and the bits above it in
       the ARRIVE and RELEASE that a hub sends
     - half_far
     - passing
   * - A quiesce of a fifth group while four quiesces are in progress
     - quiesce_fifth_refused and quiesce_fifth_retry with four quiesces
       that wait for releases, quiesce_parent_down with four that drain
     - passing

Design-review findings
======================

.. list-table::
   :header-rows: 1
   :widths: 10 30 30 30

   * - Finding
     - Test
     - Bench
     - Status
   * - DR-01
     - link_one_way_down
     - tb_hub5
     - passing
   * - DR-02
     - link_loss_idle_groups, hub_reset_realign
     - tb_hub5
     - passing
   * - DR-03
     - rearm_leaves_first
     - tb_hub5
     - passing
   * - DR-04
     - link_fault_during_release
     - tb_hub21
     - passing
   * - DR-05
     - abort_queued_arrivals
     - tb_hub1
     - passing
   * - DR-06
     - fadd_abort_during_fold
     - tb_hub5
     - passing
   * - DR-07
     - bringup_corrupt_train
     - link unit testbench
     - passing
   * - DR-08
     - latency_fadd
     - tb_hub21
     - passing
   * - DR-09
     - latency (leaf burst)
     - tb_hub21
     - passing
   * - DR-10
     - link_both_saturated, link_both_credit_blocked
     - link unit testbench, tb_hub5
     - passing
   * - DR-11
     - fadd_order (busy arrival in every episode), busy_refusal,
       fadd_busy_pending
     - tb_hub1
     - passing
   * - DR-12
     - reconfig_link_loss
     - tb_hub5
     - passing
   * - DR-13
     - timeout_saturated, reg_limits
     - tb_hub5, tb_hub1
     - passing
   * - DR-14
     - make synth
     - none
     - outside this plan
   * - DR-15
     - throughput
     - tb_hub1
     - passing
   * - DR-16
     - link_first_flit_corrupt
     - link unit testbench
     - passing
   * - DR-17
     - link_streaming
     - link unit testbench
     - passing
   * - DR-18
     - link_loss_realign
     - tb_hub5
     - passing
   * - DR-19
     - abort_delayed_rearm
     - tb_hub5
     - passing
   * - DR-20
     - release_child_down
     - tb_hub5
     - passing
   * - DR-21
     - latency_fadd (every leaf together)
     - tb_hub21
     - passing
   * - DR-22
     - wake_read_race
     - tb_hub1
     - passing
   * - DR-23
     - arrive_unmapped_child
     - tb_hub5
     - passing
   * - DR-24
     - dr24 (fold unit testbench), fadd_level_orders
     - tb_hub1
     - passing
   * - DR-25
     - burst (fold unit testbench), latency, latency_fadd, early_arrive,
       early_release, early_group_flip, early_back_to_back
     - tb_hub21, tb_hub5
     - burst and burst_orders passing against the burst span of the
       specification. latency and latency_fadd pass the 120-cycle tree
       bound.
   * - DR-26
     - cancel (fold unit testbench), fadd_abort_chain,
       fadd_abort_during_fold, fadd_epoch_wrap
     - tb_hub1, tb_hub5
     - passing
   * - DR-27
     - read_race and read_events (arrival unit testbench),
       result_read_same_member, result_read_edges, result_read_row_reuse
     - tb_hub1
     - passing
   * - DR-28
     - make synth
     - none
     - outside this plan
   * - DR-29
     - make formal
     - none
     - passing
   * - DR-30
     - fadd_hold and fault_arrival (engine unit testbench),
       fadd_abort_race_child, fadd_abort_race_down_port,
       fadd_abort_race_down_port_window
     - tb_hub5
     - passing
   * - DR-31
     - fadd_bit (engine unit testbench), fadd_op_change_race
     - tb_hub1
     - passing (counted in 19 trials, refused
       in 5)
   * - DR-32
     - op_mismatch (engine unit testbench), op_mismatch_rearm
     - tb_hub5
     - passing
   * - DR-33
     - release_status (arrival unit testbench), release_status_early
     - tb_hub1
     - passing (each stream shows 4 to 6 reads
       pending before the release)
   * - DR-34
     - abort_fanout_rearm, abort_fanout_rearm_fadd
     - tb_hub1_latency
     - passing
   * - DR-35
     - fadd_abort_race_child, fadd_abort_race_down_port,
       fadd_abort_race_down_port_window, four_children_together
     - tb_hub5, tb_hub1_latency
     - passing
   * - DR-36
     - link_hold_credit_blocked, link_hold_keepalive_blocked,
       credit_block_idle, link_both_credit_blocked
     - link unit testbench, tb_hub5
     - passing
   * - DR-37
     - latency_burst_lockstep, latency_burst_null, latency_leaves_lockstep,
       latency_leaves_null, latency_burst_last
     - tb_hub21
     - passing
   * - DR-38
     - result_read_row_reuse
     - tb_hub1
     - passing

ALU unit testbench
==================

dv/unit/alu checks ddb_combine_alu and ddb_fp32_add in a single test (all),
which also runs in the nofp32 build. In that build every maximum must be 0,
and the adder, which does not depend on FP32_EN, is checked as in the
default build. The integer operators are compared with a model of the
testbench, and the floating-point operators with generated vectors.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Check
     - Stimulus and expected value
   * - Integer operators
     - Every pair of 13 corner words and 4,000 random pairs per operator,
       against the testbench's model
   * - No combine
     - Every code that combines nothing (NONE, FADD, BADD, HADD and 15)
       must return 0 for 64 random pairs.
   * - FMAX
     - The pairs of fp32_max_vectors.txt, with random bits 63:32 in half of
       the accumulators and two thirds of the operands. The result must have
       bits 63:32 at 0.
   * - BMAX, HMAX
     - The 6,241 bfloat16 and 6,241 binary16 pairs of
       fp_formats_max_vectors.txt, with random bits 63:16 in three of four
       accumulators and four of five operands. The result must have bits
       63:16 at 0.
   * - Adder
     - The sums of fp32_add_vectors.txt and fp_formats_add_vectors.txt
       (28,660 FP32, 15,413 bfloat16 and 18,101 binary16), every vector back
       to back, 4,000 at random with idle cycles that drive a random format
       and operands, and 6,000 with every add in another format than the one
       before it. Then two adds are in flight when reset is asserted, and one
       follows in the first cycle after it. A bfloat16 or binary16 operand
       carries random bits 31:16, and every sum is matched to its vector by
       tag, bits 31:16 included.

The vectors are written by generators that use softfloatpy, with rounding to
nearest even and every NaN sum replaced by the canonical NaN of its format.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - File
     - Generator
     - Contents
   * - fp32_add_vectors.txt, fp32_max_vectors.txt
     - gen_fp32.py
     - FP32 pairs with their sum (f32_add) and FMAX result
   * - fp_formats_add_vectors.txt
     - gen_fp_formats.py
     - FP32, bfloat16 and binary16 pairs, interleaved, each with its sum in
       its own format
   * - fp_formats_max_vectors.txt
     - gen_fp_formats.py
     - bfloat16 and binary16 pairs with their maximum

A binary16 sum is taken with f16_add. A bfloat16 sum is taken with f32_add
of the two operands widened to FP32 and then converted with f32_to_bf16.
That sum is rounded twice, and it is still correctly rounded, because the 24
bits of FP32 are at least 2 × 8 + 1. Before it writes
fp_formats_add_vectors.txt, gen_fp_formats.py checks every sum of the file,
in all three formats, against exact rational arithmetic rounded once to
nearest even, and it fails on any difference. It also fails when a kind of
pair falls short of its least count in a format. The kinds are subnormal
inputs and sums, sums at the smallest normal, overflow, ties rounded down
and up, ties with a carry, after a subtraction or at the largest finite
value, cancellation, zero sums, exponents at least the precision apart,
NaNs, signalling NaNs, infinities and +inf plus -inf. The file header gives
the count of each kind. A maximum is taken from the value order of its
format, with -0 below +0, and checked against softfloatpy's comparisons
(f16_lt, and f32_lt of the widened bfloat16 values).
dv/scripts/check_generated.sh regenerates every file and compares it with
the committed copy.

Fold unit testbench
===================

dv/unit/fold drives ddb_fold_seq as the engine would, one fold job at most
every second cycle unless a test asks for more, with the real
ddb_result_table behind it. Random result-side traffic takes the table ports
away from the fold, so fold reads and writes are refused. The expected sums
are the episodes of dv/tests/cases/fold_vectors.txt (FP32) and, for the
tests of the formats, fold_format_vectors.txt. dv/scripts/gen_fp32.py writes
both in the fixed order, with each add taken in the episode's format as for
the ALU vectors (see `ALU unit testbench`_). fold_format_vectors.txt holds
20 bfloat16 and 20 binary16 episodes of each kind of fold_vectors.txt, and
in each of the three formats 40 episodes without an add, whose one input is
a lone member or child port 0. In half of these it is a NaN other than the
canonical one, and in the other half a value that is not a NaN. The inputs
of the
bfloat16 and binary16 episodes of the second half, and of half of the other
narrow episodes, have random bits 31:16, which the expected sum ignores.
Every output is checked against its vector and its format, every add at
the adder against the format of its episode, every row write against the
tag of an open episode that counted the row's member, and at the end no row
is left valid and every completion has retired its output reservation once.
In every test, the NULL hold is checked at each offer: it must name exactly
the ports of the message, reach back 3 cycles or to the cycle after the
completion's job, and begin at most 8 cycles before the offer, one more for
each refused fold access.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Stimulus
   * - orders_small
     - Every member order of 24 masks of two to four members, children
       interleaved at random, jobs one to three cycles apart
   * - dr24
     - Members 0 to 7 in the orders 1, 0, 6, 7, 5, 4, 2, 3 and 1, 0, 4, 5, 6,
       7, 2, 3, with and without table refusals
   * - siblings
     - Two sibling nodes whose last members come zero to five cycles apart,
       at levels 1 and 3
   * - burst
     - The worst burst at 64 members with the engine's grant slots and work
       item reservations and a 4-cycle lag from grant to job, settled before
       the last eight arrivals or fed back to back, quiet, with polling
       result reads or with result writes as well. The span from the grant
       of the third last arrival is checked against 34 cycles, 2 more when
       fed, and 2 per refused fold access. A last child with four and with
       five top-tree leaves is checked against 6 and 7 cycles.
   * - burst_orders
     - The worst burst from an idle sequencer for each of the 315 orders of
       the last eight arrivals that cover every order up to the symmetry of
       the tree, checked against 34 cycles from the grant of the third last
       arrival
   * - random
     - Every vector in a random order, with random job spacing, table
       refusals and output back-pressure
   * - cancel
     - A 64-member group cancelled in mid-chain, then at once a group that
       shares its members
   * - many
     - Up to 16 groups open at once on disjoint members, one in ten
       cancelled
   * - late_child
     - A group of one to six members whose local sum waits in its row is
       completed by a child while another group's chains keep the table's
       read port busy under result traffic, so that the first read of the
       local sum is refused and retried. The test fails when no such read
       was refused.
   * - hold
     - Every vector twice on the engine's slots and lag, once with a member
       last and once with a child last, quiet or under table traffic and
       output back-pressure. The test fails unless offers after a last
       member, after a last child and at a root were all seen.
   * - lone_nan
     - Every episode without an add whose expected sum is the canonical NaN
       of its format (60), one at a time with or without table traffic, then
       together in groups of their own where their members allow. The test
       fails when a format has no such episode.
   * - upper_bits
     - Every bfloat16 and binary16 episode without an add whose one input
       has bits 31:16 set, one at a time, with table traffic and output
       back-pressure at random. The sum must be bits 15:0 of the input, or
       the canonical NaN. The test fails with fewer than 20 such episodes.
   * - narrow
     - As random, over every bfloat16 and binary16 episode. The test fails
       when either format has no add.
   * - mixed_formats
     - 600 episodes of one to six members with at least one add, drawn from
       both files, on disjoint members, with up to 16 open at once and one in
       ten cancelled, under table traffic and output back-pressure. The test
       fails unless a sum of each format was seen and an add followed one of
       another format in the next cycle, so that both were in the adder at
       once.

Engine unit testbench
=====================

dv/unit/engine drives ddb_group_engine and ddb_event_sched with emulated
links, arrival queue, command path and fold sequencer, and checks every
grant, decision, abort mark, up message, down job, command response and fold
job against the model of engine_tb_pkg.
The model gives each fold job the fold format of the group's operator
(op_fold_fmt), and every fold job of the engine is compared whole with it.
The sums themselves are left to the fold unit testbench. The tests of the
fold operators are listed below. Test all runs each of them, and their
single runs are in set ``full``. The minimal build has no FP32_EN and runs
only the parts that need no fold operator.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Case
   * - fadd, hadd
     - A root group of four members and two children, a non-root group of
       two members and a root group of two members and one child, all FADD
       or all HADD. Every counted member and the completion must become fold
       jobs, with no engine output for the completion, and an arrival of the
       next episode must not be granted before the sum has left the fold.
       The fold sends the non-root group's ARRIVE, and the parent's RELEASE
       is released by the engine. A child ABORT cancels the open fold work.
   * - fadd_bit, badd_bit, hadd_bit
     - An arrival reaches the head of the queue while a CMD_WRITE to its
       group is in flight and must wait for the response. After a WRITE to
       the fold operator and CMD_ENABLE, its one-member episode must
       complete through the fold, with the completion entries held by other
       groups at first. After a quiesce and a WRITE back to ADD, under the
       same entry pressure, the arrival must take no entry and be released
       with its operand. A WRITE to the fold operator refused because the
       group is ACTIVE must leave the fold bit clear.
   * - op_mismatch
     - An ADD group counts a MIN_S ARRIVE and is aborted by an FADD ARRIVE,
       and a stale FADD ARRIVE is then counted as stale. A non-root MAX_U
       group aborted by an FADD ARRIVE sends its ABORT up as well, and an
       FADD ARRIVE of the new epoch finds it ABORTED before its operator is
       checked. An ADD ARRIVE aborts an FADD group.
   * - format_mismatch
     - An ADD group counts a BMAX ARRIVE and is aborted by an HADD ARRIVE.
       A root HADD group of four children is aborted by an FADD, a BADD and
       an HMAX ARRIVE in turn, each a protocol error with the ABORT on all
       four ports and no completion, and it is re-armed after each. Four
       HADD ARRIVEs and a member then complete it with binary16 fold jobs.
       A non-root BADD group completes on two BADD ARRIVEs and a member with
       bfloat16 jobs, the fold sends its ARRIVE, and the parent's RELEASE
       leaves with OP_BADD. An HADD ARRIVE aborts an FADD group. The minimal
       build runs the ADD group only.
   * - fadd_hold, badd_hold, hadd_hold
     - A root group of two members and one child. Each of these events is
       queued behind the completing arrival and must not be granted before
       the sum has left the fold: a child ABORT, an arrival that finds its
       port faulted, an integer ARRIVE, an arrival of a member outside the
       group, and an ARRIVE of another fold format (HADD, or FADD in
       hadd_hold). The integer ARRIVE and the ARRIVE of another format must
       then abort the group as a protocol error.
   * - fadd_lockstep, hadd_lockstep
     - Four child ARRIVEs in the same cycle to a root and to a non-root group,
       after a write to another group. They must be granted at *t*, *t* + 2,
       *t* + 4 and *t* + 6, the first and the last must reserve the
       completion entry and the others must not, and the episode completes
       once. After the non-root group's release only the last must reserve
       it.
   * - fadd_reserve, badd_reserve
     - The completion entry is held by other groups for about 150 cycles,
       and the group is aborted by a child and re-armed. Of four child
       ARRIVEs in the same cycle, the first three must be granted in
       adjacent slots before the entry is free and reserve none, and the
       last must wait for the entry and reserve it.
   * - random_fadd, random_fold
     - 40,000 cycles of random traffic on root and non-root groups, about
       half of them FADD (random_fadd) or one of FADD, BADD and HADD
       (random_fold), with early messages, timeouts, stray parent messages
       and commands. The test prints the completions per format and fails
       when no fold episode completed.

Link unit testbench
===================

dv/unit/link joins two ddb_link ends through PHY models that can corrupt
and drop flits and toggle PHY-ready, and a scoreboard at each end matches
every delivered message with the one sent. In link_random both ends send
random messages for 16,000 cycles with 2 % of the flits corrupted, 1 %
dropped and PHY-ready low in a fifth of the cycles. The op of a message is
any code from OP_NONE to OP_HMAX, and it must arrive as the operator of its
fold format (OP_FADD, OP_BADD, OP_HADD or OP_NONE) with every other field
unchanged. The test fails when a link goes down, when an end delivers fewer
than 1,000 messages, or when an end delivers no message of one of the four
fold formats, none included.

The replay timer and retry limit have these directed tests.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - link_replay_timer_longest
     - A sequenced flit that never reaches the far end is replayed after
       REG_REPLAY_TIMER at its highest value, and not before, and with
       REG_RETRY_LIMIT at 1 the next trigger takes the link down.
   * - link_retry_limit
     - A flit that never reaches the far end is sent REG_RETRY_LIMIT + 1
       times, and the link goes down after REG_RETRY_LIMIT replays.
   * - link_credit_kept
     - End B acknowledges every flit but frees no receive entry, so end A's
       replay buffer fills with flits that wait for credit, at the reset
       timing. For three times (REG_RETRY_LIMIT + 1) × (REG_REPLAY_TIMER +
       1) cycles plus REG_IDLE_DOWN, end A must stay ACTIVE with its buffer
       full, count no replay and go down at neither end, and every message
       must then be delivered once end B pops again. Next, end A's PHY stops
       with a NULL on the wire and two messages queued behind it, and end A
       must go down (REG_RETRY_LIMIT + 1) × (REG_REPLAY_TIMER + 1) cycles
       after its timer started, with REG_LINK_REPLAYS raised by
       REG_RETRY_LIMIT, expiries REG_REPLAY_TIMER + 1 cycles apart and no
       sequenced flit sent. Last, the PHY stops again, takes one beat after
       REG_RETRY_LIMIT - 1 expiries with nothing outstanding, and stops,
       and end A must count REG_RETRY_LIMIT more expiries over the same
       time before it goes down.

Coverage
========

``make coverage`` builds every bench of the ``ci`` and ``known`` runs of
dv/tests.txt with Verilator's line and user coverage
(``--coverage-line --coverage-user``), runs them as ``make test`` does and
merges the coverage data of all runs with ``verilator_coverage``. Each run
passes or fails exactly as in ``make test``. Only rtl/ is measured, because
dv/coverage/coverage.vlt turns line coverage off for the testbench, whose
cover properties are still counted. ``make test COVERAGE=1`` leaves the same
data, and ``make coverage-report`` then merges and reports it without running
anything. The report goes to build/coverage/report.txt, the uncovered lines
and branches to build/coverage/uncovered.txt and the annotated sources to
build/coverage/annotated.

Figures
-------

Verilator places a counter on every block of statements and on every arm of
an ``if``, an ``else if`` chain, a ``case`` and a conditional operator. A
source line is covered when a block or arm that contains it has run. A branch
is one such arm, including the empty ``else`` of an ``if`` that has none and
every ``case`` item. Counts are merged by source position, so a line or a
branch is covered when any instance in any build and run has reached it.
Continuous assignments and port connections carry no counter, so a file made
mostly of them (ddb_hub.sv) has few lines, while a conditional operator in
one still counts as two branches.

The target is 90 % of the lines and 90 % of the branches of rtl/ in total,
and every cover property of a corner case hit at least once. A total under
the target or a corner case not hit is printed as MISSED, and the target
still passes. The target fails when a run fails, when a passing run has
written no data, when the merge fails, or when a line of the data, the
exclusion list or the cover point list cannot be parsed.

Exclusions
----------

dv/coverage/exclusions.txt holds every exclusion as a file, a line range or a
pattern (a pair of patterns for a block) and its reason. Only code that
cannot be part of the measured design is excluded: assertion-only code that
is left out of synthesis, and the default arm of a case statement whose
states fill their encoding, which no input can reach. An exclusion that no longer matches a coverage
point fails the report, and the report lists each exclusion with the number
of points it removes.

Cover points
------------

Each corner case of the requirements has one or two cover properties,
listed with their case in dv/coverage/cover_points.txt. Those in the
testbench are bound into the RTL from dv/coverage and built only for
coverage. The report also counts every other cover property of the RTL and
of the formal property modules.

.. list-table::
   :header-rows: 1
   :widths: 26 22 52

   * - Property
     - Module
     - Hit when
   * - c_arrival_after_release
     - ddb_group_engine (testbench)
     - An arrival reads its group entry through the forwarding path while
       the release of the previous episode is written, and is counted
   * - c_duplicate_sequence
     - ddb_link_rx (testbench)
     - A good sequenced flit with a number already received is acknowledged
       again
   * - c_completion_past_deadline
     - ddb_group_engine (testbench)
     - The completing arrival is counted after the deadline has passed and
       before the check has aborted the group
   * - c_arrival_behind_timeout
     - ddb_group_engine (testbench)
     - An arrival that would complete the episode reads the entry that the
       timeout abort is writing
   * - c_waits_for_release
     - ddb_reconfig
     - A quiesce finds a complete subtree that waits for its release
   * - c_quiesce_places_full
     - ddb_hub (testbench)
     - A REG_GCMD write of CMD_QUIESCE is answered SLVERR after the last
       REG_STATUS read showed bit 4 set. The property sees only the
       configuration port, so it cannot tell this refusal from that of a
       DISABLED or QUIESCED group.
   * - c_inf_minus_inf
     - ddb_fp32_add (testbench)
     - The adder takes +inf and -inf
   * - c_zero_minus_zero
     - ddb_fp32_add (testbench)
     - The adder takes +0 and -0

Results
-------

The figures below were measured by ``make test COVERAGE=1`` and
``make coverage-report`` in the ``.ci/run`` of e116784 over all 197 ``ci``
runs, in the default, nofp32, nobackup, minimal and pnr builds. Release 1.0
(7a2ad79) gave 100.0 % of lines (2,238 of 2,238) and 99.9 % of branches
(948 of 949) in the same way.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - File
     - Lines
     - Branches
   * - rtl/ddb_arrival_port.sv
     - 100.0 % (170 of 170)
     - 100.0 % (54 of 54)
   * - rtl/ddb_clock_gate.sv
     - 100.0 % (3 of 3)
     - 100.0 % (2 of 2)
   * - rtl/ddb_combine_alu.sv
     - 100.0 % (36 of 36)
     - 100.0 % (40 of 40)
   * - rtl/ddb_crc32.sv
     - 100.0 % (13 of 13)
     - 100.0 % (6 of 6)
   * - rtl/ddb_csr.sv
     - 100.0 % (291 of 291)
     - 100.0 % (146 of 146)
   * - rtl/ddb_engine_update.sv
     - 100.0 % (243 of 243)
     - 100.0 % (88 of 88)
   * - rtl/ddb_event_sched.sv
     - 100.0 % (196 of 196)
     - 100.0 % (44 of 44)
   * - rtl/ddb_failover.sv
     - 100.0 % (27 of 27)
     - 100.0 % (13 of 13)
   * - rtl/ddb_fold_seq.sv
     - 100.0 % (162 of 162)
     - 100.0 % (60 of 60)
   * - rtl/ddb_fold_top.sv
     - 100.0 % (98 of 98)
     - 100.0 % (63 of 63)
   * - rtl/ddb_fp32_add.sv
     - 100.0 % (75 of 75)
     - 100.0 % (39 of 39)
   * - rtl/ddb_group_engine.sv
     - 100.0 % (137 of 137)
     - 100.0 % (28 of 28)
   * - rtl/ddb_hub.sv
     - 100.0 % (48 of 48)
     - 100.0 % (8 of 8)
   * - rtl/ddb_link.sv
     - 100.0 % (8 of 8)
     - 100.0 % (0 of 0)
   * - rtl/ddb_link_pair.sv
     - 100.0 % (21 of 21)
     - 100.0 % (14 of 14)
   * - rtl/ddb_link_rx.sv
     - 100.0 % (152 of 152)
     - 100.0 % (79 of 79)
   * - rtl/ddb_link_store.sv
     - 100.0 % (35 of 35)
     - 100.0 % (4 of 4)
   * - rtl/ddb_link_tx.sv
     - 100.0 % (177 of 177)
     - 100.0 % (89 of 89)
   * - rtl/ddb_member_regs.sv
     - 100.0 % (73 of 73)
     - 100.0 % (28 of 28)
   * - rtl/ddb_port_map.sv
     - 100.0 % (1 of 1)
     - 100.0 % (2 of 2)
   * - rtl/ddb_reconfig.sv
     - 100.0 % (175 of 175)
     - 99.0 % (99 of 100)
   * - rtl/ddb_regfile.sv
     - 100.0 % (11 of 11)
     - 100.0 % (6 of 6)
   * - rtl/ddb_release_fanout.sv
     - 100.0 % (53 of 53)
     - 100.0 % (16 of 16)
   * - rtl/ddb_reset_sync.sv
     - 100.0 % (5 of 5)
     - 100.0 % (2 of 2)
   * - rtl/ddb_result_table.sv
     - 100.0 % (21 of 21)
     - 100.0 % (18 of 18)
   * - rtl/ddb_sram_sp.sv
     - 100.0 % (5 of 5)
     - 100.0 % (4 of 4)
   * - rtl/ddb_timeout.sv
     - 100.0 % (48 of 48)
     - 100.0 % (23 of 23)
   * - Total
     - 100.0 % (2,284 of 2,284)
     - 99.9 % (975 of 976)

Every cover property of the corner cases was hit. c_integer_without_room
(ddb_event_sched) is hit by integer_under_fadd_load and the fold tests.
c_port_lost (ddb_reconfig) is hit by quiesce_port_lost. It used to test the
drain's record of lost ports, which a port leaves in the cycle the record is
set, so it could never be hit. It now tests a port of the map that goes down
while the drain waits for its acknowledgments.

One branch of ddb_reconfig is left uncovered in this run, the wait of the
drain's fold step (fold_busy_i set while drain_q is DRAIN_FOLD). A slot
becomes READY only from an engine answer that has aborted the group, whose
mark cancels the group's fold work in the cycle of the answer, or that has
found the group ABORTED, and a QUIESCING group takes no fold work. The fold
sequencer therefore holds no work of the group when the step is reached,
and the branch is not excluded because it is dead logic rather than a case.
The fold step of the episode-start wait is reached, by the tests and for
the reason below.

The fold sequencer holds work of a group only while the group is ACTIVE. A
group leaves ACTIVE only through an abort (a timeout, a quiesce, an ABORT
from a neighbour, an operator mismatch or a link fault), and the abort's
mark leaves the engine in the cycle of its table write. In that cycle the
fold sequencer frees every work item of the group, drops the group's adds in
flight, keeps its nodes out of the decision and frees its completion entry
(the cancel inputs of ddb_fold_seq and ddb_fold_top). An arrival or child
ARRIVE is counted only by an ACTIVE group, and only a counted source of a
fold group gives a fold job (ddb_engine_update). Fold rows are not fold work, and the
abort's member write clears those of the members it reaches. A command
written after software has seen an abort therefore never waits for fold
work, however early it is written, and neither does CMD_ENABLE of a DISABLED
group nor CMD_REENABLE of a QUIESCED one. The wait is reached by a command
that reaches the step while its group is still ACTIVE, during a member burst
or while the completion is folded. The engine then refuses the command,
because the group is ACTIVE, unless an abort of the group is granted while
it waits and leaves a state that the command accepts.

start_wait_fold and start_wait_drain reach both waits that way, and
start_wait_drain also drains another group while the command waits. In
this run they and start_wait_abort hit c_start_waits_fold in 491 cycles
and c_start_waits_drain_query in 4 cycles of start_wait_drain.

Run time
--------

CI starts four parts together: ``make test COVERAGE=1`` at normal priority,
``make lint elab`` beside it, ``make formal`` at ``nice`` 10 and every row of
``make mutants`` at ``nice`` 19. The 21-hub build of the tests and its
longest run (latency_corrupt_short) form the longest chain of the whole run,
so the other parts take the cores that the tests leave idle without
lengthening that chain. The proofs are favoured over the mutants, because
link_order_any alone takes about eight minutes of one core.
``make coverage-report`` follows the tests. The tests run once, in the
coverage builds, because the builds take most of the time and coverage adds
about 70 % to a bench's build.

The work of the run is kept down as follows.

* The model of a unit testbench is compiled at ``-O0`` (see `Running`_),
  which takes 27 % off the processor time of the unit runs of the ``ci``
  set with coverage.
* An eqy row proves the module of its file with every module below it
  except the clock gate as a black box. Gold and gate share that RTL
  unchanged, and eqy still proves every input of a box equal. Without the
  boxes, the member registers below the arrival port put about 5,600 more
  partitions into the proof of its row, and each partition is a Yosys run
  of its own.
* The tests that the simulated rows name first run once on an unchanged
  copy, which shows that each passes without its mutant and fills a
  compiler cache (ccache) shared by all rows. A row then takes from the
  cache every compiled file of its model that the mutant leaves unchanged,
  which is most of them for some mutants and none for others (see below).
* The rows run in one pool of jobs, the eqy rows first, and lint and elab
  run beside the tests instead of before them.

No test, proof or mutant row was dropped, and the proofs keep their engines
and depths.

A run of the ``ci`` set, a mutant row's run included, is stopped after 600 s of
wall time, and a run of the full set after two hours. The
tests that the rows name take at most a few seconds of processor time, so
they end well inside that limit even while the tests leave them little of it.

The processor time (user and system) of each part was measured with
``/usr/bin/time`` on the 8-core development machine while other jobs kept it
loaded, so the wall times of these runs say little. Each part ran with at
most two jobs, from a clean build folder.

.. list-table::
   :header-rows: 1
   :widths: 40 16 44

   * - Part
     - Processor time
     - Result
   * - ``make lint elab``
     - 62 s
     - passed
   * - ``make formal``, one proof at a time at ``nice`` 10
     - 757 s (link_order_any 297 s)
     - every run passed
   * - the 54 unit testbench runs of ``make test COVERAGE=1``
     - 782 s (1,072 s with the models at ``-Os``)
     - 54 passed
   * - the eqy rows, each run alone with the file that
       ``dv/scripts/run_mutants.sh`` writes
     - 363 s (M20 6 s, M35 98 s, M28 93 s, M24 166 s)
     - 4 proved equivalent
   * - ``dv/scripts/run_mutants.sh`` with rows M02, M11, M12, M13, M19,
       M20, M23, M27 and M42, their reference runs included, with the unit
       models still at ``-O0``
     - 269 s
     - 7 killed, 1 proved equivalent, 1 waived

The hub benches' part of ``make test COVERAGE=1`` and the whole mutant
table were not measured with these scripts, because the machine's build
slots were taken and the test run, started with two jobs, had not finished
the 21-hub build after 45 minutes. Their share is therefore estimated from
parts that were measured. One build and run of each unit testbench that the
rows name took 6.6 s (alu), 82 s (arrival), 66 s (csr), 117 s (engine),
6.7 s (failover), 52 s (fold) and 53 s (link) at ``-Os`` without a cache,
which puts the 25 simulated rows of the previous scripts at about 1,870 s
and the reference runs, one build of each, at about 380 s. How much a row
takes from the cache depends on its mutant. M19 left 23 of 29 compiles to
the cache and took 16 s against 77 s without it, but M27 changes the
model's header, so every file of its model was compiled again. In the run of
nine rows above, the seven simulated rows took about 73 % of their time
without the cache, so the table comes to about 1,750 s, close to the 1,870 s
of the previous scripts. The reference runs are kept for the check that they
make. The eqy rows fall from about 1,030 s (837 s for M24 alone) to 363 s,
and the unit runs of the tests by 290 s, so the run does about 1,080 s less
work.

The previous run was bound by its processor time rather than by its longest
chain, so its wall time times 8 cores, about 12,400 to 13,000 s, is at most
the work it did. Less 1,080 s, that is 11,300 to 11,900 s, or 23.5 to 24.8
minutes on 8 cores. The longest chain, the 21-hub build and
latency_corrupt_short, lies inside the 1,093 s that the previous tests took,
so it does not set the wall time. The estimate is inside the 25 minutes with
little margin and above the 22 minutes aimed at.

The ``.ci/run`` of this release took 25 minutes 31 seconds on a clean clone
on an 8-core machine with nothing else running, over the 25 minutes by 31 s.
Lint and elab took 33 s, the tests 1,158 s for 163 runs (150 and 2 known
before, the new tests of this release included), the proofs 1,304 s and the
mutant rows 1,521 s, which ended last. The estimate above left out the new
tests and the reference runs of the rows, and came out a minute short.

The ``.ci/run`` of the previous release took 25 minutes 50 seconds and 27
minutes 9 seconds in two runs on a clean clone on an 8-core machine, over
the 25 minutes that it should take there. Its tests took 1,093 s of wall
time, and the proofs, the simulated mutant rows and the eqy rows, which all
started with the tests, ended after 1,272 s, 1,538 s and 1,490 s. The eqy row
of the arrival port alone took 837 s of processor time then and 166 s with
the boxes.

The processor time of a whole ``.ci/run`` was measured with
``/usr/bin/time`` on a clean clone of 7a2ad79, the RTL and tests of release
1.0, on the 8-core machine while unit layouts and a second run kept it
loaded: 6,692 s of user and 422 s of system time, 119 core-minutes, over
2,287 s of wall time. latency_corrupt_short missed its 600 s wall-time
limit under that load (it takes about 300 s of one core on an idle
machine), so it was run again alone with the same command and seed, passed
in 154 s, and its coverage data joined the others for the coverage report.
A 2-core machine needs at least an hour for that work, inside the 120
minutes that CI allows, so no run was moved to the full set. Under the load
of a 2-core machine the longest runs can come near their 600 s limit,
latency_corrupt_short first.

The ``.ci/run`` of 97468f2, the narrow formats with the tests added after
them, took 1,177 s (19 minutes 37 seconds) on a clean clone on the 8-core
machine with nothing else running. Lint and elab took 27 s, the tests 816 s
for 196 runs, the proofs 1,169 s and the mutant rows 1,056 s, and the
proofs ended last, with link_order_any at 479 s of processor time.

The ``.ci/run`` of e116784, which adds start_wait_abort, was run the same
way under ``/usr/bin/time``. It took 1,131 s (18 minutes 51 seconds) and
7,442 s of user and 508 s of system time, 132 core-minutes. Lint and elab
took 28 s, the tests 798 s for 197 runs, the proofs 1,117 s and the mutant
rows 1,042 s. A 2-core machine needs at least 66 minutes for that work,
inside the 120 minutes that CI allows, and the run has not been tried on
2 cores.

The ``.ci/run`` of 749fc6f, whose replay timer no longer runs for flits
that wait for credit, took 60 minutes on a clean clone on the 8-core machine
while two unit layouts ran beside it on three threads each for the whole
run, and its processor time was not measured. Lint and elab took 50 s, the
tests 2,143 s for 205 runs, the proofs 2,836 s and the mutant rows 3,296 s,
which ended last. link_order_any took 2,836 s of wall time under that load.
The ``.ci/run`` of beb94cf before it took 1,955 s on the CI machine.

The proofs together use at most 0.45 GB, so memory does not limit
``FORMAL_JOBS``. On a 2-core machine the same processor time needs about an
hour and a half or more.

Known issues
============

* latency_burst_lockstep and latency_burst_null do not reach the worst
  burst at every leaf at once. The port holds W while two accepted arrivals
  wait for an engine grant, and an FADD arrival is granted only when one of
  the fold's three work items is free, so the testbench presents the last
  W beat of every leaf only once every leaf has room for it, after the B
  response of its write two before the last. By then the fold has done
  more of the burst, and the last arrival follows the seventh closing one
  by 16 to 22 cycles instead of 2. The FADD episodes take up to 112 cycles
  with and without NULL load, against up to 139 in the path analysis for
  the worst burst.

* The NULL count ahead of path messages is printed and not checked, and a
  NULL that started before the message was ready but ran up to its first
  beat is counted with the rest. The port does not show the grant of the
  event, so the testbench cannot tell whether a fresh NULL ahead of the mid
  hub's RELEASE started inside the hold. Without NULL load the root's FADD
  RELEASE has a NULL ahead in every episode, the acknowledgment of the last
  ARRIVE, which the path analysis allows.

* A result read is checked against any value that the model held during the
  lag window before its AR beat up to its R beat, because a read is sampled
  when the table grants it. The exact cycle of a read against a release or
  count is therefore not checked at the top level. The arrival unit
  testbench checks it cycle by cycle.
