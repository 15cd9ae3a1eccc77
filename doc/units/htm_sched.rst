htm_sched: schedule, slots and commits
======================================

``htm_sched`` holds both copies of the schedule, the active remap table,
epoch and guard, runs the slot timer against ``timebase_ns`` and applies the
commits. It tells ``htm_drain`` which row every uplink serves in the current
slot and in the next one, and which rows are inside the handback lead. The
rules are those of the interface specification, sections "Schedule and
slots" and "Commits". The per-VOQ path and fence state live in
``htm_drain``.

Structure
---------

===================  ===========================================================
module               contents
===================  ===========================================================
htm_sched            slot state, commit control, leads, table loads, next slot
htm_sched_ahead      read-ahead queue, its pointers and the fetch pipeline
htm_sched_hb         handback rows and their candidates
htm_sched_tbl        table RAM with both schedule copies, register port, copy
                     after a flip
htm_sched_alarm      fires when the timebase reaches a queued time less a lead
htm_sched_timer      fires in the first cycle in which the timebase reaches a
                     64-bit target
===================  ===========================================================

Table RAM
---------

Both copies sit in one ``htm_ram_1r1w`` of 64 words. A word holds an even and
an odd slot of one copy, so it is ``2 x SLOT_ENTRY_W`` bits wide (176 at eight
ports), and the address is ``{half, slot / 2}``. The active-copy bit selects
the live half. A schedule commit flips it in its boundary cycle. Two slots
share a word so that the copy below needs 32 reads, which fits its bound even
while register reads of the active copy take every other cycle of the read
port.

The RAM has no reset. A flag per slot and half records that the slot was
written, and a slot never written reads as zero, which is the reset value of
the shadow. The flags of the inactive half are all set at a flip, because the
copy rewrites every word of it.

The read port serves three requesters in a fixed order:

#. register accesses (``csr_sch_rd``), which have no wait state to spare,
#. slot reads of the fetch pipeline,
#. the copy.

A register write reads its word in the setup phase, merges its byte lanes into
the field in the access phase and writes the whole word back at the end of
it. The word view is that of the register map (duration in word 0, ``{valid,
destination}`` at bits 31 and ``DEST_W``-1:0 of word 1 + u).

After a flip the new active half is copied into the inactive one, a word a
cycle, and ``sched_csr_busy`` is high until the last word is written. The copy
takes 34 cycles when nothing else reads. Register reads leave every other
cycle free, and at most a few slot reads fall into a copy, so it ends within
about 72 cycles. The bound checker asserts that ``sched_csr_busy`` falls within
``SCHED_COPY_CYCLES`` - 3 cycles of rising. A slot read of the inactive half
waits for the end of the copy.

The shadow entry of slot 0 is also kept in flops, updated by every write of
RAM word 0 of the shadow half, for the handback rows below.

``csr_sch_rd`` comes late in the cycle, through the register block's decode
of ``PADDR``. The read stage therefore keeps the register address and the
address of a slot read or copy in separate flops and picks between them in
the data cycle, and the first stage of the fetch pipeline loads in every
cycle instead of on the grant. The request then drives only the RAM's
address and enable, the grant, the copy pointer and the read flags.

Read-ahead queue
----------------

The slots after the current one are read ahead into a queue of four entries.
A fetch reads one entry from the RAM and computes, in six stages:

#. RAM read,
#. entry register,
#. remap, and bits 15:0 of the end,
#. duplicate rows, bits 31:16 of the end and bits 15:0 of the deadline,
#. bits 63:32 of the end, bits 31:16 of the deadline and the row mask,
#. push, with bits 63:32 of the deadline.

The start of an entry is the end of the one before it. Synthesis builds adds
as ripple chains, so no stage adds more than 17 bits except the increments
and decrements of the high words. A fetch is started whenever the queue has
room, one at a time, so the queue is full a few tens of cycles after each
boundary.

Each queued entry passes two points in time:

* Commit decision, at its start less the commit lead, the larger of
  ``PRESELECT_NS`` (at least 32) and ``HANDBACK_NS`` + ``HB_MARGIN_NS``. The
  pending commits seen in that cycle are attached to the entry. A schedule or
  remap commit discards the entry and every entry behind it, and the fetch
  starts again at the same start time, from slot 0 of the shadow half or from
  the same slot under the remap shadow.
* Handback, at its start less ``HANDBACK_NS`` + ``HB_MARGIN_NS``. From then
  its rows are in ``sched_drn_hb_rows``.

Both points are found by ``htm_sched_alarm``, which subtracts the lead from
the start in four registered stages and hands the result to
``htm_sched_timer``. Because the entries are in time order, one alarm per
point serves the whole queue. A pointer marks the first entry that has not
passed it, and the alarm is armed again for the next entry after each fire.
A third alarm on the head entry, with the lead ``PRESELECT_NS``, raises
``sched_drn_next_locked``.

The boundary timer compares with the end of the current slot. In the boundary
cycle the head entry is popped into the ``cur`` registers and its commits are
applied, so ``sched_drn_boundary`` and the ``cur`` signals change in the cycle
after, as the microarchitecture asks. The ``next`` signals are registered from
the head entry.

Commits
-------

* No schedule running. Remap and threshold commits are applied at once. A
  schedule commit with ``NUM_SLOTS`` of zero is applied at once and starts
  nothing. Any other schedule commit waits for ``EPOCH``, with slot 0 fetched
  from the shadow half and decided as it is queued. At the start the halves
  flip and the active epoch reads back the start.
* Schedule running. The decisions above apply a commit at the first boundary
  at least the commit lead after the ``COMMIT`` write. A write in the cycle of
  the decision or later waits for the next entry.
* ``NUM_SLOTS`` of zero stops the schedule at the boundary of the decided
  entry and every ``cur_valid`` falls.
* ``sched_commit_done`` pulses the applied bits, ``sched_thr_load`` the
  threshold bit, and ``sched_ev_commit`` once per boundary that loaded
  anything. A decided bit is masked from the pending bits until two cycles
  after its done pulse, because the register block clears it a cycle late.

Duplicate rows are resolved in the fetch pipeline. The lowest uplink keeps
the row, and ``sched_ev_dup_row`` pulses at the boundary for every other
uplink. An entry whose destination is at or above ``NUM_DESTS`` is not valid.

Handback rows
-------------

``sched_drn_hb_rows`` is registered from four sources:

* the rows of the current slot,
* the row masks of the queued entries that have passed their handback point,
* while a commit decision has discarded queued entries and the new first
  entry has not yet passed its handback point, the candidate rows,
* from the cycle a schedule commit is seen with no schedule running until
  its slot 0 begins, the candidate rows, while the start of slot 0 is inside
  the handback lead.

The candidate rows cover the cycles in which a commit decided right at the
handback point refetches its first slot. They are the rows of shadow slot 0
under both remap tables and the rows of the decided entry under the remap
shadow, all kept up to date in flops, so they are ready in the decision
cycle. They may name more rows than the new slot serves, which only holds
back the packet path for those rows for a few cycles.

A schedule that starts from idle has its slot 0 queued about ten cycles
after the commit is seen, and fetched again during the wait when a remap
commit or an ``EPOCH`` already passed moves it. The queue alone would
therefore leave the rows of slot 0 out for those cycles. The start of slot 0
is instead compared with the timebase in two registered stages, from the
shadow ``EPOCH`` in the cycle the commit is seen and from the start of the
wait after it. The shadow ``EPOCH`` is written at least two cycles before the
``COMMIT`` write, so the comparison is current when the pending bit is first
seen. The handback rows then hold the rows of slot 0 from the second cycle
after the access phase of the ``COMMIT`` write. The timebase compared is
three cycles old, so a start that enters the lead during the wait is seen up
to three cycles late, well within the 32 ns margin of the handback lead.

The packet path needs four more cycles from the handback rows to its start
permission, through the blocked rows and the handback close of
``htm_drain``. A frame of the row whose dispatch began before the rows were
blocked can also reach the packet path's list a few cycles after that. To
cover these cycles we stop every packet-path start from the access phase of
the write:

* ``htm_csr`` decodes the setup phase of a ``COMMIT`` write that sets
  ``SCHEDULE`` into ``csr_sched_commit``, which is high in each of its
  access-phase cycles.
* While no schedule is running or waiting (``sched_drn_idle``), each such
  cycle loads a hold counter with ``HOLD_CYCLES`` (16), and
  ``sched_drn_start_hold`` is high while the counter is not zero.
* ``htm_drain`` masks the packet path's ``drn_rd_start_ok`` while
  ``csr_sched_commit`` and ``sched_drn_idle`` are both high, or
  ``sched_drn_start_hold`` is high. The mask is formed from flops in a few
  gates, because ``htm_rd`` uses the permission late in its cycle.

With the access phase of the write in cycle t and no wait state:

=====  ===================================================================
cycle  event
=====  ===================================================================
t-1    setup phase, decoded into ``csr_sched_commit``
t      ``csr_sched_commit`` masks the packet-path start permission
t+1    pending bit set, hold counter at 16 and masking the permission
t+2    handback rows hold the rows of slot 0
t+3    blocked rows in ``htm_drain``
t+4    handback close
t+5    start permission low from the handback close
t+16   last cycle of the hold
=====  ===================================================================

``htm_rd`` offers a first beat in the cycle after it sees the permission, so
the packet path offers no first beat from t+1 to t+17, and the handback rows
hold the rows of slot 0 back after that. A write that waits for the schedule
copy stops the packet path from its first access-phase cycle on.

The stop does not depend on ``EPOCH``, ``NUM_SLOTS`` or the rows of slot 0.
These can be written two cycles before the ``COMMIT`` write, so the rows and
the compare above are not current before the pending bit is set. The stop
therefore also holds frames of other rows, and it also comes when slot 0
starts outside the handback lead. It costs the packet path 17 cycles at each
such write. The 16 cycles of the hold cover the regular handback, and a
dispatch started just before the rows were blocked that then waits up to
about ten cycles for ``htm_qm``.

Departures from the specification
---------------------------------

* ``PRESELECT_NS`` below 32 is taken as 32, as before.
* The commit lead is at least 64 ns, so that the first slot of a new table is
  queued before its boundary. It differs from the specification only when
  ``PRESELECT_NS`` is below 64 and ``HANDBACK_NS`` below 32.
* When ``EPOCH`` has already passed at a schedule commit, slot 0 starts about
  64 ns after the commit is seen.
* A ``COMMIT`` write that sets ``SCHEDULE`` while no schedule is running or
  waiting stops every packet-path start for 17 cycles from its access phase
  (Handback rows). The specification holds back only the rows of slot 0, and
  only when slot 0 starts inside the handback lead.
* The queue holds four slots ahead. With 1,024 ns slots this covers a
  handback lead up to 3 us. A longer ``HANDBACK_NS`` with slots that short
  sets the rows of the fifth slot late.

Timing
------

Synthesized alone at the default build and the slow corner, with the unit
port budgets of the project, by ``make synth-unit UNIT=htm_sched`` (with
``SYN_THREADS=3``), the unit meets 480 MHz with a worst slack of +73.5 ps.
The table RAM is three macros.

================  ===========  ============================================
instance          worst slack  endpoint
================  ===========  ============================================
u_tbl             +73.5 ps     ``slot_written_q``, set at a flip
htm_sched         +106 ps      ``act_epoch_q``, loaded at a flip
u_presel_alarm    +134 ps      its timer's fire
u_ahead           +151 ps      ``fe_slot_q``, from the live timebase
                               through the boundary fire
u_hb_alarm        +260 ps      its timer's fire
u_lock_alarm      +294 ps      its timer's fire
u_bnd_timer       +343 ps      ``tmr_arm_hi_s2``
u_hb              +425 ps      ``cand_active_q``
================  ===========  ============================================

These are slacks before repair, with wires estimated by fan-out. The layout
estimate of the same run meets the clock by 1 ps, on the path from the read
stage of the table RAM to ``sched_csr_rdata``, which feeds ``PRDATA`` through
one select in ``htm_csr``. The figures move by up to 85 ps between runs of
nearly the same source.

Every endpoint in the table but ``u_bnd_timer`` is reached from the live
timebase through the boundary fire. The paths from ``csr_sch_rd`` were the
worst of the unit in the synthesis of the whole block (``rd_pair_q``, the read
address flop, at -100 ps), where the request is decoded from ``PADDR`` and its
fan-out is loaded with the wires of the whole die. They have not been timed in
the whole block since the read stage was changed.

The stop at a schedule start has not been through synthesis. It adds the
five-bit counter ``sch_hold_cnt_q`` here, one flop decoded from the setup
phase in ``htm_csr`` like the counter clear, and a few gates from these flops
and ``sch_running_q`` and ``sch_wait_q`` to the packet path's
``drn_rd_start_ok``, a path that crosses from ``htm_csr`` and ``htm_sched``
into ``htm_drain`` and on to ``htm_rd``.

Verification
------------

The bound checker ``htm_sched_sva`` holds the handshake and invariant
properties (done only for pending bits, one-cycle boundary pulse, stable
current slot between boundaries, locked next slot equal to the slot that
follows, no two valid uplinks on one row, the rows of the current slot in the
handback rows, the rows of slot 0 in the handback rows while a starting
schedule waits with its start inside the lead, the copy length, and register
requests at most every other cycle during the copy). The bound checker of
the block, ``htm_top_sva``, asserts the stop at a schedule start
(``a_pkt_commit_stop``). From each access-phase cycle of a ``COMMIT`` write
that sets ``SCHEDULE`` while no schedule runs or waits, no new first beat is
offered on the packet path in the next 17 cycles. The drain testbench
writes the shadow half of the RAM directly and checks the schedule against its
reference as before. It ties ``csr_sched_commit`` low. The register port and
the copy are covered by the top-level tests.

The runs below were made one by one in the simulator, with the command lines
of ``make test-one``, on the current RTL:

==============================  ======  ============
run                             result  checks
==============================  ======  ============
top.commit.sim                  pass    205
top.commit_alias.sim            pass    65,768
top.sched_handback.sim          pass    34,651
top.sched_handback_idle.sim     pass    40,707
top.sched_copy.sim              pass    362,189
top.copy_read_last.sim          pass    2,246
top.sched_commits.sim           pass    4,527,168
top.sched_stall_sweep.sim       pass    540,591
top.sched_sinks.sim             pass    405,552
==============================  ======  ============

``sched_handback_idle`` starts a one-slot schedule from idle with ``EPOCH``
208 to 508 ns ahead and a handback lead of 1,180 ns, while the packet path
serves the row of that slot. With the handback rows alone, one frame of the
row started on the packet path 2, 3 and 5 cycles after the ``COMMIT`` write
in seeds 38, 138 and 238. With the stop none does, and the test passes on
all three seeds (40,707, 39,762 and 40,265 checks). The first frame of the
row on the packet path after the write starts about 4,600 cycles later,
after the first slot. With the mask taken out of ``htm_drain``, seed 38 fails
both the test and ``a_pkt_commit_stop``.

After the stop was added, ``sched_handback`` (seed 26, 34,651 checks),
``sched_handback_lead`` (97,860), ``starve`` (8,010), ``rate_packet64``
and ``rate_packet64_voq`` (48,134 each, 106.7% and 107.5% of line rate on
the packet path), ``regs`` (5,637), ``smoke`` (1,474) and
``drain.seed1.sim`` also pass in the simulator. The Verilator runs of the
schedule list were not repeated.

``sched_commits`` applied 1,000 schedule commits under traffic (1,002
commits in all, as the model expects), with every copy inside its bound. The
drain testbench and the reference models of the top-level testbench follow
the commit lead of the specification, the larger of ``PRESELECT_NS`` and
``HANDBACK_NS`` + 32 ns.

``top.sweep_uniform.sim`` (4 ports, 35,717 checks) passes on the current
RTL, and so does ``drain.seed1.sim`` (15 scenarios), whose testbench writes
the table RAM through ``u_tbl``.

The commit and register tests never access the shadow during a copy. A
scratch change to the commit test, not kept, read and wrote the shadow in the
cycles after a flip.
The accesses waited for the copy (35 wait cycles in all) and read back the
new table and the written entry.
