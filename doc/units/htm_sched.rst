htm_sched: schedule, slots and commits
======================================

``htm_sched`` holds the active schedule, remap table, epoch and guard, runs
the slot timer against ``timebase_ns`` and applies the commits. It tells
``htm_drain`` which row every uplink serves in the current slot and, ahead of
each boundary, in the next one. The rules are those of the interface
specification, sections "Schedule and slots" and "Commits". The per-VOQ path
and fence state live in ``htm_drain``.

Structure
---------

===================  ===========================================================
module               contents
===================  ===========================================================
htm_sched            active tables (flops), slot state, commit control, the
                     next-slot pipeline
htm_sched_timer      fires in the first cycle in which the timebase reaches a
                     64-bit target, used for the boundary and for the lock
===================  ===========================================================

The active schedule is 64 x ``SLOT_ENTRY_W`` flops and is loaded from
``csr_sched_shadow`` in one cycle, as are the remap table, epoch, guard and
slot count. It stays in flops while ``sched_act_sched`` returns it whole for
readback. The RAM layout we propose for both schedule copies is in the note
"htm_csr: APB registers", section "Shadow storage".

Slot timer
----------

A full 64-bit compare of the live timebase does not fit in a cycle at
480 MHz, so the timer splits it. The sampled timebase is compared, in 32-bit
halves over two registered stages, with a registered copy of the target and
with the target less 64 ns. Once the second compare holds the target is less than 128 ns away, and
the boundary cycle is found exactly from the low 8 bits of the live timebase.
The slow compare alone fires when the target had already passed, which only
happens at a schedule start. The timer needs six cycles after its target
changes before it may fire. A slot is at least 1,024 ns, so this never delays
a boundary.

The end of the next slot is computed during the current one in a five-stage
pipeline:

#. table entry,
#. remap, and bits 15:0 of the end,
#. duplicate rows, bits 31:16 of the end and bits 15:0 of the deadline,
#. bits 63:32 of the end and bits 31:16 of the deadline,
#. bits 63:32 of the deadline.

Synthesis builds additions as ripple-carry chains, and a 32-bit chain alone
takes about 1.9 ns at the slow corner, so no stage adds more than 17 bits
except the increments and decrements of the high words. At the boundary the
current-slot outputs are loaded from the pipeline, so ``sched_drn_boundary`` and the ``cur`` signals
change in the cycle after the boundary cycle, as the boundary table of the
microarchitecture asks.

Commits
-------

* No schedule running. Remap and threshold commits are applied at once.
  A schedule commit with ``NUM_SLOTS`` of zero is loaded at once and
  starts nothing. Any other schedule commit waits for ``EPOCH``. Slot 0 starts
  at ``EPOCH``, and the tables, including the active epoch, load in that
  boundary cycle.
* Schedule running. The lock is taken in the first cycle later than the
  boundary less the lead, with the lead ``PRESELECT_NS``. The lead is
  registered twice (clamped, then less one) and the lock target is the slot
  end less it, found in three 16- and 32-bit stages, all before the lock
  timer may fire. Pending bits seen
  then are applied at that boundary. A write in the lock cycle or later waits
  for the following boundary, so a commit applies at the first boundary at
  least ``PRESELECT_NS`` after its write. The next-slot pipeline is restarted
  from the new tables at the lock, and ``sched_drn_next_locked`` rises once it
  has settled.
* A schedule commit starts its slot 0 at the boundary and the active epoch
  reads back that boundary time. ``NUM_SLOTS`` of zero stops the schedule
  there and every ``cur_valid`` falls.
* ``sched_commit_done`` pulses the applied bits, ``sched_thr_load`` the
  threshold bit, and ``sched_ev_commit`` once per boundary that loaded
  anything.

The pending bits stay visible for up to two cycles after a done pulse, so
the unit masks bits it has just applied for two cycles.

Duplicate rows are resolved in the pipeline. The lowest uplink keeps the
row, and ``sched_ev_dup_row`` pulses once per slot for every other uplink. An
entry whose destination is at or above ``NUM_DESTS`` is treated as not valid.

Departures from the specification
---------------------------------

* ``PRESELECT_NS`` below 32 is taken as 32. The next-slot pipeline and the
  drain's preselection need that lead. With the reset value of 256 nothing
  changes.
* When ``EPOCH`` has already passed at a schedule commit, slot 0 starts about
  96 ns after the commit is seen instead of in the next cycle, and the active
  epoch reads back that start time.

Timing
------

Synthesized alone at the default build and the slow corner, with the unit
port budgets of the project (inputs arrive and outputs are taken at 40% of
the period), the unit meets 480 MHz:

================  ===========  ============================================
instance          worst slack  endpoint
================  ===========  ============================================
htm_sched         +160 ps      ``nx_entry_s1``, the 64-to-1 entry select
u_bnd_timer       +616 ps      ``tmr_arm_hi_s2``
u_lock_timer      +538 ps      ``tmr_arm_hi_s2``
================  ===========  ============================================

The worst path is the entry select from ``csr_sched_shadow``, an input of the
unit, so it depends on where the register block places its shadow.

Verification
------------

The unit is checked together with ``htm_drain`` in the drain testbench,
whose reference schedule checks the boundary pulse to the cycle, the row and
deadline of every uplink at every boundary, duplicate-row events, the commit
done cycle and the active epoch. The bound checker ``htm_sched_sva`` holds
the handshake and invariant properties (done only for pending bits, one-cycle
boundary pulse, stable current slot between boundaries, locked next slot
equal to the slot that follows, no two valid uplinks on one row).
