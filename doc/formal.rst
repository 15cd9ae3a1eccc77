Hartland-TM formal proofs
=========================

We prove, on small builds, four properties that random simulation is most
likely to miss: that the free lists never hand out a cell twice or lose one,
that a VOQ dispatches its frames whole and in order through restores, that
a cell walker keeps issuing requests, and that an uplink of the drain
dispatches, truncates and closes within stated bounds. Each proof has a harness in ``formal/``
that wraps one unit, drives it with a legal environment, keeps a small model
of what the unit must do and states the properties as immediate assertions.
SymbiYosys reads the harness with ``read_slang`` and checks it with the ABC
``bmc3`` engine.

The same properties are written as concurrent SVA in
``dv/sva/htm_formal_<proof>_sva.sv``. The unit tests ``dv/unit/formal_<proof>``
bind that checker to the harness and drive the harness inputs with random legal
traffic, so every property also runs in both simulators as part of
``make test``.

Build
-----

Every proof uses the formal build of the block.

==============  =====  ==========================================================
parameter       value  note
==============  =====  ==========================================================
NUM_PORTS       2      three outputs: uplinks 0 and 1, packet path 2
NUM_DESTS       2
NUM_CELLS       32     eight cells per bank
NUM_BANKS       4      two bank pairs
classes         2      ``NUM_CLASSES`` stays 8, the harness uses classes 0 and 1
==============  =====  ==========================================================

Reset is asserted in the first cycle and held off afterwards. Inputs that the
harness treats as constants (the tracked cell, the tracked VOQ, the VOQ
owners) are free in the first cycle and then assumed stable.

Free lists
----------

``formal/htm_formal_flist.sv`` wraps ``htm_ing_free``, which holds the
free ports, the per-bank push lanes and the four ``htm_ing_flist`` banks,
together with one ``htm_ing_log`` per port and the spare-pair match
``htm_ing_spare``. The harness stores cells for each port from its owned pair,
unless that pair is lent, or from the pair lent to it, in banks that show a
free cell. The match sees free busy, idle and lossy status, holds and floor
flags. The harness ends frames as good or discarded, discards a frame still
open when its first cell is 3 cycles from leaving the log, as the ports do,
and frees the cells of good frames on the output free ports, holding each
free until it transfers. Every cell of the build is tracked exactly: each has
one state (on a free list, stored by the frame in progress, in the log of a
discarded frame, enqueued, offered on an output free port, or taken by the
return path) and the cycles since its write, and every move checks the state
it leaves. The delay lines are 4 slots long, against 383 in the shipped
build.

=====================  ===============================================================
property               meaning
=====================  ===============================================================
no collision           no two ports pop one bank in a cycle
no bad pop             a bank hands out only cells that are on its free list
no bad push            a free list takes only cells that the return path holds
no bad return          a log returns only cells of its port's discarded frames
log delay              a log returns each such cell exactly 4 cycles after its write
no leak                no cell of a discarded frame stays in a log past that
no bad refund          a refund lane is valid exactly when an index of its source
                       and class is pushed, a log lane in the cycle after the cell
                       leaves the log
free count             ``ing_free_count`` equals the pushes and pops seen at the banks,
                       two cycles late, starting from ``NUM_CELLS``
push progress          while a cell waits in the return path, some index reaches a free
                       list within 3 cycles
avail progress         a bank that holds free cells offers one within 4 cycles
=====================  ===============================================================

Since every cell has exactly one state and each move is checked, no cell is
owned twice and none is lost across the logs, the return queues and the free
lists. The refund property ties each charge given back to the cycle its index
is pushed.

Per-VOQ order
-------------

``formal/htm_formal_qm_order.sv`` wraps ``htm_qm_table``, which holds the VOQ
entries, the frame-link banks and the fetch lanes. The harness models the
ingress and the drain on two VOQs, VOQ 0 and the VOQ of row 1 and class 1, so
both the row and the class decode are in play:

* A frame's first cell is not the first cell of any frame queued, waiting to
  be enqueued or dispatched. The other descriptor fields follow from the first
  cell, so a field taken from the wrong frame shows as a mismatch.
* Each VOQ is served by one output, chosen freely at reset. An output
  dispatches a VOQ only while the VOQ holds a frame, and keeps at most two
  frames of a VOQ dispatched.
* A restore takes the newest dispatched frame of its VOQ and a retire the
  oldest. Neither starts while a dispatch of that VOQ waits, and no dispatch
  starts while a restore of the VOQ waits.
* Enqueues, dispatches and restores are offered in the cycle the harness
  starts them and held until they transfer. They may come in any cycle the
  rules allow, including the cycle after the frame's dispatch.
* Output 0 views the row of the tracked VOQ, the other outputs view row 0.

The table only compares first cells and uses them as link addresses, so a
renaming of the cell indices within a bank turns every trace into another
legal trace. The harness uses this to cut the search: a new frame takes an
index already used in its bank (when that cell is free again) or the lowest
unused one. The bank is free. This removes no trace up to the renaming, and
reuse of a cell after its frame was retired stays in.

Two frames of one VOQ are tracked: A, the first frame enqueued with a chosen
first cell, and B, a later frame with another chosen first cell. For each the
harness keeps the number of frames ahead of it in the VOQ, which an enqueue
leaves alone, a dequeue lowers and a restore raises, and its place among the
dispatched frames.

=====================  ===============================================================
property               meaning
=====================  ===============================================================
a_head_whole_a, _b     a dispatch of the tracked VOQ with A (B) at the head returns
                       exactly A's (B's) descriptor
a_only_head_a, _b      A (B) does not leave while frames stand ahead of it or while it
                       is dispatched
a_order                B does not leave while A waits in the VOQ
a_disp_queued          every dispatched first cell belongs to a frame in the table
a_nonempty             ``qm_nonempty`` equals the model's VOQ counts, one cycle late,
                       for all 16 VOQs
a_view_head_a, _b      with A (B) at the head, the view of output 0 shows a head of A's
                       (B's) length one cycle later
a_view_next_a, _b      with A (B) second in the VOQ, a next slot that the view shows
                       valid one cycle later has A's (B's) length
a_view_shift_a, _b     with A (B) second in the VOQ and its head dispatched, the view
                       shows A (B) as the next slot one cycle later
=====================  ===============================================================

The length field holds the first cell, so the views tell the frames apart.
In the proof the checks look at the current cycle, which finds a fault in the
cycle it shows and not one cycle later. The concurrent checker states them at
the clock edge as usual.

Walker progress
---------------

``formal/htm_formal_walk_progress.sv`` wraps ``htm_qm_walk``: the cell-link
banks and three output walkers. Every walker can be given frames of 1 to
9,216 bytes (first and second cells differ), at most ``DISP_MAX`` outstanding
per output. The link RAM holds arbitrary contents, so chains follow arbitrary
cells. Output 0 takes every request it is offered. The other outputs take
theirs at random.

=====================  ===============================================================
property               meaning
=====================  ===============================================================
a_first_request        a frame dispatched to an idle walker 0, while no other walker
                       has had work, is requested within 5 cycles
a_first_is_sop         that request is the frame's first cell
a_request_gap          while walker 0 holds frames, no more than 15 cycles pass
                       without a request, whatever the other walkers do
=====================  ===============================================================

The first bound is 5 and not the 4 of the walker notes. When cells 0 and 1 of
a long frame sit in one bank, both chains ask that bank in the same cycle, and
after reset the odd chain wins the pair, so cell 0 waits one more cycle. The
ingress can place both cells in one bank at the 4-bank build, because a port
owns the same pair every other cycle.

Drain progress
--------------

``formal/htm_formal_drain_progress.sv`` wraps ``htm_drain_uplink`` with its
dispatch list, wire time units and adders, for one uplink in one slot. The
harness stands in for the rest of the block:

* Slot timer. The timebase starts at 0 and steps a bounded number of ns a
  cycle. The deadline is a constant and the slot ends ``GUARD_NS`` (100 ns)
  after it. The boundary, and the next slot with no entry for the uplink,
  reach the uplink one cycle after the boundary cycle, as ``htm_sched`` gives
  them. No next slot is preselected.
* ``circuit_ready`` and ``circuit_down`` are free pulses, registered once as in
  ``htm_drain``.
* Queue manager. Classes 0 and 1 of the row take up to three frames each by
  enqueue. The table keeps per class the count, the head and the frame behind
  it, and a frame's length is chosen when the frame becomes known. A dispatch
  makes the frame behind the head the new head, ready if it was known. A
  restore puts the frame in front of the head, ready. The view of cycle t
  shows the table at the end of cycle t-2 for the row named in t-2, and a head
  that is not ready shows any length. Restores pass through one register, as
  in the restore port of ``htm_drain``.
* Read side. A first beat is loaded under ``drn_rd_start_ok`` with the
  sequence number it expects and no close, and offered until the sink takes
  it. Frames last 1 to 31 beats. A close with ``drn_close_trunc``, or
  ``drn_rd_down``, makes the beat after the one offered the truncating beat.
  ``rd_close_ack`` waits for the kept frame to end, and after a down no frame
  starts until the close is acknowledged.
* ``PRIO`` and ``WDRR_QUANTUM`` are at their reset values, ``TIME_PER_BYTE``
  is 5243 and ``WIRE_OVERHEAD`` 20 with the table complete, and no class is
  fenced.

The environment keeps these bounds, which the properties rely on. The fetch
bound follows from the frame-link read reaching the view by the sixth cycle
after a dispatch (microarchitecture note, section "htm_drain and htm_qm"),
less the two cycles of the view. The accept bound is the one of the queue
manager model in the drain's unit testbench. The others are our choice.

=================================  ========  ==========================================
bound                              cycles    meaning
=================================  ========  ==========================================
``FETCH_BOUND``                    4         a head or next frame becomes known after
                                             at most this many cycles of waiting
``ACCEPT_BOUND``                   8         a dispatch is accepted within this many
                                             cycles
``RESTORE_BOUND``                  4         a restore is accepted within this many
                                             cycles
``SINK_STALL``                     3         the sink holds an offered beat at most
                                             this many cycles in a row
``ACK_BOUND``                      4         ``rd_close_ack`` follows the end of the
                                             kept frame within this many cycles
=================================  ========  ==========================================

D is the cycle of the interface specification: the first cycle in which the
timebase is at or past the deadline, or the cycle after a ``circuit_down``
that closed the open uplink. The window is open from the cycle after the
ready that opened it until D.

=====================  =================================================================
property               meaning
=====================  =================================================================
a_disp_head            a dispatch names a class of the slot's row whose head is ready
                       in the table
a_disp_fit             a dispatch is raised only if the fit check passes with the
                       timebase of four cycles earlier:
                       ``tb + DISPATCH_NS + wire_ns(L) <= deadline - START_LAG_NS``
a_disp_progress_0, _1  while class 0 (1) has a ready head that fits with the current
                       timebase (``tb + DISPATCH_NS + START_LAG_NS + wire_ns(L) <=
                       deadline``), the slot has had no dispatch and D has not come,
                       the first dispatch is raised within 14 cycles. The wait
                       starts again when a ready head of a higher class appears,
                       which holds the lower classes until its wire time is known
a_start_open           ``drn_rd_start_ok`` is high only while the window is open
a_trunc_lag            a frame still in progress in D + ``TRUNC_LAG`` + 1 has been
                       told to truncate, so its next beat is the truncating one
a_idle                 from D + 89 on the uplink holds no frame, raises no close and
                       has no restore pending
a_disp_max             the uplink holds at most ``DISP_MAX`` frames
=====================  =================================================================

``wire_ns`` is written in the harness from the formula of the specification.
The four cycles in a_disp_fit are the drain's own lag from sampling the
timebase to the dispatch request, which the unit note counts in
``DISPATCH_NS``. The progress bound of 14 cycles was taken from the unit
note when the wire time took six stages and a cache write: the view trails
the table by one cycle from the table's own update, then the wire time, the
eligibility a register and the dispatch a flop, which was 10 cycles, and a
class of higher ``PRIO`` whose head is still being fetched holds the lower
levels back, which adds ``FETCH_BOUND``. The wire time now takes two stages
and a cache write, so the same count gives 6 cycles plus ``FETCH_BOUND``, and
the property keeps the looser bound of 14.
The idle bound of 88 cycles, counted from D + 1, is ``TRUNC_LAG``,
``ACCEPT_BOUND`` for a dispatch in flight at a down, two beats at
``SINK_STALL`` (the first beat still offered and the truncating beat),
``ACK_BOUND``, ``DISP_MAX`` restores of ``RESTORE_BOUND`` and one cycle each,
and four cycles of registers.

The progress property covers only the first dispatch of a slot. The read-side
model does not make a frame last its wire time, so the drain's projection of
the end of the frames already sent, which rightly holds later dispatches back,
has no counterpart in the harness. For the same reason a_disp_fit checks only
the half of the fit check that uses the timebase, not the one that uses
``busy_until``.

The proof narrows the environment to keep the solver within budget: the
deadline is below 256 ns, lengths are 64, 65, 1,500 or 9,216 bytes, and the
timebase steps 2 or 3 ns a cycle, as the testbench timebase does. These are
parameters of the harness (``DL_W``, ``SMALL_LENGTHS``, ``STEP_MIN``,
``STEP_MAX``). The unit test ``formal_drain_progress`` keeps their defaults,
so it drives lengths of 1 to 9,216 bytes and steps of 0 to 4 ns, with
deadlines of 60 to 2,299 ns.

The depth in CI is 21 cycles. The earliest ready head is in the table in
cycle 3, so the progress check can first fail in cycle 18, and the fit, head
and permission checks from the first dispatch in cycle 13. A frame can first
be in progress in cycle 17. After a down the truncation check can first fail
in cycle 23, beyond the CI depth. ``make formal-deep`` runs the same proof to
depth 26, outside CI, and reaches it (see the faults below). After the deadline the check
falls no earlier than cycle 32, because a frame is dispatched only with at
least 63 ns of room before the deadline, so that case is checked only by the
unit test. The idle bound lies beyond both depths and is also checked only by
the unit test.

Results
-------

``make formal`` runs the proofs in parallel and fails if any of them
fails, times out or ends undecided. Each run is logged in
``build/formal/<proof>.log``. The times below are wall-clock times of one
``make formal`` on the shared 8-core build machine, which other jobs were
loading at the time, and include the netlist preparation (about half of each).

================  ================  ========  =====  ==========  ======
proof             unit              engine    depth  run time    result
================  ================  ========  =====  ==========  ======
flist             htm_ing_free,     bmc3      10     142 s       pass
                  htm_ing_log,
                  htm_ing_spare
qm_order          htm_qm_table      bmc3      9      484 s       pass
walk_progress     htm_qm_walk       bmc3      16     19 s        pass
drain_progress    htm_drain_uplink  bmc3      21     420 s       pass
================  ================  ========  =====  ==========  ======

The run times are those of one ``make formal`` on an otherwise quiet 8-core
machine, the four proofs side by side (8 min 5 s in all, 1,082 CPU-s). In a
``make ci`` beside synthesis, a layout and a proof, ``drain_progress`` and
``qm_order`` reached their time limits then of 1,200 s (at depth 20) and
1,500 s (at depth 8) and failed. Their limits in the files are now 1,700 s,
below the 1,800 s that the Makefile gives every proof, and a run that
reaches a limit fails.
``make formal-deep`` passed the same proof at depth 26 on earlier RTL, in
383 CPU-s (559 s wall) and 214 MB, and has not been run on this revision.

After the two frame chains went in and the reclaim walkers were removed, we
ran ``qm_order`` and ``walk_progress`` again, one at a time: they passed in
91 s and 41 s. After the return arbitration gave the logs and the outputs a
lane each, ``flist`` passed again in 8 min 7 s (445 CPU-s), run alone with
``make build/formal/flist.ok``. With the delay-line logs and the spare-pair
match it passes at depth 10 in 187.6 and 243.3 CPU-s in two runs (4 min 22 s
and 5 min 6 s wall, each with one other job of ours running beside it), as
measured by the step record of ``make build/formal/flist.ok``. A cell handed out in the first
cycle after reset is back on its free list in cycle 7, inside that depth. With
delay lines of 6 slots at depth 12 the eleventh step was still open after 5
minutes and we stopped it, so the lines were shortened to 4 slots and the
depth to 10.

Most of the time of ``qm_order`` is in its last step: step 7 ended after
58 s of solver time and step 8, the last of the nine, after 459 s.

``make formal-deep`` runs the proofs in ``formal/deep`` one at a time, outside
CI. For the order proof it is the same harness at depth 11 with ``smtbmc``
and Bitwuzla, which passed in 9 minutes (490 CPU-s, 540 MB), 4.4 of them for
the last step. At depth 10 it took 4 minutes (230 CPU-s), where ``bmc3``
needed 15 minutes (540 CPU-s), 13 of them for the last step. At depth 12
the last step was still open after 20 minutes, and we stopped it.

All three are bounded proofs: no property fails in any trace of the stated
number of cycles from reset, the reset cycle included. The depths are set by
the five-minute budget. The proof time grows about fourfold per cycle beyond
them. We tried full proofs of the free lists with ``abc pdr``, all properties
together for five minutes and each property alone for two, and none converged,
so they are not part of the target. A full proof of the order harness with
``abc pdr`` reached frame 7 in its ten minutes (490 CPU-s) without a result.
At depth 8 on an earlier form of the two-VOQ order harness, ``smtbmc`` with
Bitwuzla and with Yices used 1.7 and 1.9 times the CPU time of ``bmc3``.

To check that the harnesses can fail, we planted faults in copies of the
RTL (not committed).

=============================================  =======================  ===================
fault                                          simulator, both checks   bmc3
=============================================  =======================  ===================
restore writes the restored frame into the     fails, seed 1            fails at step 7,
slot behind the head instead of the old head                            needs depth 8
head cache of a bank never pops                fails, seed 1            fails at step 7
the wait bit of an uplink class ignores        fails, seed 1            fails at step 19
``head_ready``, so a ready head that does not  (a_disp_progress_0)      (progress check)
fit holds the lower levels back
the start permission ignores ``circuit_down``  fails, seed 1            fails at step 17
                                               (a_start_open)           (a_start_open)
``drn_close_trunc`` is never raised            the simulator fails,     passes at depth 26
                                               seed 1 (a_trunc_lag),
                                               Verilator not run
``drn_close_trunc`` is never raised and        not run                  fails at step 23
``drn_rd_down`` is held low                                             (a_trunc_lag), depth 26
=============================================  =======================  ===================

The restore fault is one line of ``htm_qm_entry``: a restore onto a VOQ that
holds a head loads ``next`` with the restored descriptor instead of the old
head, so the old head is lost and the restored frame leaves twice. We planted
it in a copy of ``rtl/`` under ``build/`` and ran ``formal/qm_order.sby`` with
its files taken from the copy. The shortest trace enqueues two frames,
dispatches and restores the first and dispatches it again. With the two frame
chains the wrong ``next`` reaches a dispatch two cycles later than it did
before, so the dispatch checks alone first fail at step 9 and need depth 10.
The view checks fail at step 7, in ``a_view_next_a``, and so ``make formal``
at depth 9 catches the fault. Without the view checks, the same copy failed
``a_head_whole_a`` and ``a_disp_queued`` at step 9.

The drain faults were run with the CI depth for the wait bit and the start
permission, and with the depth of ``make formal-deep`` for the truncation.
Without ``drn_close_trunc`` alone, a down still truncates through
``drn_rd_down``, and the deadline case lies beyond depth 26.

Simulation of the twins
-----------------------

Every run below passed in both simulators.

=============================  ===================================  =====  ===================
unit test                      build                                seed   checked events
=============================  ===================================  =====  ===================
formal_flist                   formal build                         1, 2   46,000 to 52,000
                                                                           pops and frees
formal_flist                   4 ports, 16 dests, 4,096 cells,      3      89,000 and 100,000
                               16 banks
formal_flist (contend)         as above, 8,000 cycles, output       4      16,000 and 18,000
                               frees forced onto the bank of log 0
formal_qm_order                formal build, 60 runs of 400 cycles  1, 2   3,900 to 4,200
                                                                           dispatches and 430
                                                                           to 560 next-slot
                                                                           view checks
formal_walk_progress           formal build                         1, 2   15,600 to 17,700
                                                                           requests
formal_walk_progress           4 ports, 2 dests, 32 cells, 8 banks  3      about 7,000
                                                                           requests
formal_drain_progress          formal build, 40 slots of 1,500      1, 2   475 to 691
                               cycles                                      dispatches, 8 to 16
                                                                           truncations
=============================  ===================================  =====  ===================

The drain test uses 49 CPU-s for its two runs in each simulator, 42 of them
for the Verilator model build.

The simulations reset the harness in the middle of traffic, which the proofs
do not. Each test ends with a count of the pops and frees, dispatches and
restores, or requests it saw, and fails if the traffic was too thin to
exercise the checks. With the restore fault planted, the order test fails in
both simulators with seed 1, every property of its checker firing in the
team simulator. The walker test loads the link banks with random pointers
through the hierarchy, because the harness holds the link writes off and a
four-state simulator would otherwise walk unknown pointers.

Not covered
-----------

* The depths are short. They cover a cell's trip from pop to free to a second
  pop, and a VOQ's enqueue, dispatch and restore of two frames, but not long
  queues, full lists or a walker's long frames.
* The free-list proof starts at the free ports and the bank pops, not at the
  ingress ports. The bank choice and the write-pair rotation of ``htm_ing_port``
  are outside it.
* The order proof keeps each VOQ with one owner for the whole run, so a
  change of owner at a slot boundary is not covered. It drives two of the 16
  VOQs, so an interaction that needs a third VOQ is not tried.
  Of the views only that of output 0 on the tracked row is checked, and only
  for the tracked frames. The scan stamp and the walker hand-off are not
  checked.
* The progress proof holds the link writes and closes off. A link write goes
  ahead of every read at its bank, so a stream of writes to one bank can delay
  a walker without bound at this level.
  With no cut, the tail context of each walker stays idle and nothing is
  parked, so its sharing of the link ports is checked only in simulation
  (``htm_qm_walker_sva`` in the queue manager unit test and every top-level
  run).
* The drain proof covers one uplink part in one slot. The packet path, the
  fences, the restore arbiter shared by the outputs, preselection for the next
  slot, schedule commits and ``htm_drain`` itself are outside it (see Drain
  progress).
