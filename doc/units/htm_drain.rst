htm_drain: uplink and packet-path drain
=======================================

``htm_drain`` chooses the frames that leave on every uplink and on the packet
path, dispatches them to ``htm_qm``, tells ``htm_rd`` when each may start,
closes outputs and returns unstarted frames to their VOQs. It also keeps the
per-VOQ path state (circuit or packet path), the fences between outputs and
the starvation scan. The rules are those of the interface specification,
sections "Circuits and uplink windows", "Service order on an uplink" and
"Packet path".

Structure
---------

====================  ============================================================
module                contents
====================  ============================================================
htm_drain             timebase and circuit event registers,
                      wire time table, restore arbiter, one uplink part per
                      uplink
htm_drain_uplink      window state, selection, fit check, start permission,
                      close and rewind of one uplink
htm_drain_wire        wire time of one class's head frame, multiply and cache
htm_drain_list        dispatch list of one output, indexed by sequence number
htm_drain_pkt         packet-path selection and its close for handback
htm_drain_fence       path bits, fences, starvation scan, handback rows
====================  ============================================================

Every output keeps its dispatched frames in a 16-entry list indexed by the
sequence number. An entry holds the VOQ, descriptor, wire time and the latest
start time that still fits. Frames start and retire in list order. After a
close the unstarted tail is restored newest first through the one restore
port, so every VOQ ends in its original order, and the sequence numbers of
the restored frames are given out again. The list never holds more than
``DISP_MAX`` frames.

Uplink window
-------------

Each uplink part works on one context, a row and a deadline, taken from the
current slot or, once ``sched_drn_next_locked`` is high and the previous slot
is finished, from the next one. The states are idle, preselected (loaded for
the next slot, waiting for its boundary), active, closing, rewinding and
draining (the kept frame still in progress).

* ``circuit_ready`` and ``circuit_down`` are registered once. The uplink is
  open from a ready in the slot while its entry is valid until a down, the
  deadline or the end of the slot. A ready with a down in the same cycle, or a
  down at any time after the ready, ends the slot for the uplink.
* At most two frames are dispatched before the ready. They are dispatched in
  the cycle after the boundary from the preselected candidates, so their
  first cells wait in ``htm_rd`` when the circuit comes up.
* The uplink closes at the deadline, at a down, at the boundary and when the
  schedule stops. Every uplink close asserts ``drn_close_trunc``.
  ``htm_rd`` cuts the frame in progress only when there is one. A dispatch in
  flight is accepted before the close is raised.
* The close after a down comes a few cycles late. A registered down that
  ends an open window therefore raises ``drn_close_trunc`` alone in the cycle
  after ``circuit_down``, and ``drn_rd_start_ok`` is dropped in that cycle
  from the unregistered down.
* A frame dispatched early can stop fitting, for example when the ready
  comes late. It would block every frame behind it, so after three cycles in
  that state the uplink closes without truncation, restores its unstarted
  frames and selects again in the same slot.
* A frame in progress whose projected end, start time plus wire time plus
  every reported stall, lies past the deadline is cut 16 ns before it. A frame
  that started in time and did not stall is never cut.

Selection
---------

The view of the uplink's row trails the VOQ table by two cycles. For the
class dispatched in the previous cycle the view's ``next`` fields stand for
the head. They stay low for a few cycles after a dequeue while the table
fetches the descriptor behind the new head, so such a class is passed over for
one cycle and taken up again from the head fields. A class counts as empty,
and loses its deficit, only when the view's head is low. Per class the part
registers an eligibility bit: a head exists, the class is not fenced, its wire
time is known and the fit check passes. The pick takes the highest ``PRIO``
among eligible classes and then runs deficit round robin inside that level. A
class gets ``WDRR_QUANTUM`` bytes when its turn starts and keeps the turn
while its head fits its deficit. A class that does not fit is simply not
eligible, so the next one that fits is served. The part keeps, per class, the
deficit plus a quantum less the head, so a turn that starts with a head that
fits dispatches in the same pick. A class alone at its level whose head no
longer fits its deficit starts its next turn at once.

After a dispatch the part waits one cycle for the eligibility to catch up,
so an uplink dispatches at most one frame every three cycles. That is line
rate down to 64-byte frames while the frames behind the heads are known.

A class dequeued while the frame behind its head was not yet fetched may
have a head whose descriptor is still on its way. Such a class waits until
the view shows that frame or the one behind it fetched, or for 12 cycles.
While it waits it holds back the lower levels, and it keeps its turn.

The wire time ``ceil((len + WIRE_OVERHEAD) x TIME_PER_BYTE / 65536)`` is
computed per class in five stages: sum, look-up of each 4-bit digit of the
sum in a table of the 16 multiples of ``TIME_PER_BYTE``, two digit pairs,
the bits below 2^16, and the high part with its carry and round up. The
table is kept once in ``htm_drain`` and rebuilt one multiple a cycle after
a change of ``TIME_PER_BYTE`` or ``WIRE_OVERHEAD``. Every cache is empty
until the table is complete, 17 cycles after the change. Each class keeps
the results for two lengths, the head and the frame behind it, so the wire
time is ready when a dispatch shifts the head.

Fit check
---------

A frame is dispatched only if

``max(now + DISPATCH_NS, busy_until) + wire_ns(len) <= deadline - START_LAG_NS``

``busy_until`` is the projected end of the frames already dispatched. It is
moved to the reported first beat plus the wire times of the frames still
unstarted at each ``rd_drn_start``, and pushed out by the length of every
cycle reported in ``rd_drn_stall``. The check is kept as two rooms, deadline
less ``now + DISPATCH_NS`` and deadline less ``busy_until``, and a class is
eligible when its wire time fits both. Both rooms less the dispatched wire
time are registered in the transfer cycle and the smaller one is taken in
the next, when no pick can happen, so the eligibility of that cycle already
sees it.

``DISPATCH_NS`` is 48 ns (23 cycles) and covers dispatch to first beat
without a sink stall. We count two cycles for ``htm_qm`` to accept, two for
the walker to issue the first read, up to three of bank arbitration,
``BUF_RD_LAT`` of three, two for the reorder buffer and egress register, and
four cycles of the drain's own lag from sampling the timebase to the dispatch
request. That is 16 cycles, and we keep 7 cycles of margin. The bound does
not guard correctness, which the start permission does. A late first beat
only costs a rewind.

``START_LAG_NS`` is 8 ns. ``drn_rd_start_ok`` is a flop, and ``htm_rd`` loads
the first beat into its egress register in the cycle it sees the permission,
so the beat leaves two cycles after the fit check. The timebase may move up
to 4 ns a cycle, so two cycles are covered. The permission is high for the
oldest unstarted frame exactly when the uplink is open, no close is pending
and ``timebase + 8 + wire_ns(len) <= deadline`` held in the previous cycle.
Times in the part are kept modulo 2^34 ns, twice the longest slot.

Packet path
-----------

The packet path serves VOQs whose path bit is set. It picks a class by
deficit round robin with ``WDRR_QUANTUM`` and within the class the next row in
round-robin order. A probe names the row, and two cycles later the view shows
its heads. The probe then dispatches the head when it fits the deficit, and in
the same cycle the next probe of the class names its row, so a frame can be
dispatched every three cycles. The round-robin pointer moves past every row
probed. A head that does not fit ends the turn of the class, unless the class
is the only one with frames, which then starts its next turn at once.

The last four dispatches are remembered with their age. A VOQ dispatched in
the last two cycles is not yet in the view, so its next fields stand for its
head. A VOQ dispatched less than 12 cycles ago is taken again only if the
frame behind its earlier head was seen fetched, or the view now shows the
frame behind its head fetched. A probe waits while the previous dispatch is
not accepted or the list is full.

The start permission is high for the next unstarted frame unless a close is
pending, and follows the start pointer in the cycle after a start, so frames
can start every other cycle. The packet path never truncates.

With 64-byte frames over eight rows the packet path dispatches and starts a
frame every 3.0 cycles, above the line rate of one every 3.23 cycles. A single
VOQ is limited by the descriptor fetch of the queue manager, since the frame
behind a new head is known two to four cycles after the dequeue and seen two
cycles later. It reaches one frame every 5.2 cycles.

Fences and path changes
-----------------------

* An uplink never serves a VOQ whose path bit is set, nor a class of its row
  for which another uplink still holds frames (dispatched and not retired or
  restored). The fence masks are registered, so a restore is in the view
  before the VOQ becomes eligible again.
* The starvation scan reads one stamp a cycle. A nonempty circuit-path VOQ
  whose age in 64-ns units exceeds ``STARVE_NS`` / 64 moves to the packet
  path, unless its row is served or about to be served by an uplink or an
  uplink still holds frames of it.
* The rows in ``sched_drn_hb_rows`` are blocked for the packet path.
  ``htm_sched`` sets a row's bit ``HANDBACK_NS`` plus 32 ns before the
  boundary of a slot that serves it, however many short slots come first. The
  32 ns cover the seven cycles from the timebase to a withdrawn start
  permission, so no frame of the row starts after ``HANDBACK_NS`` before the
  boundary. If the packet path holds
  unstarted frames of a blocked row it closes without truncation and restores
  them. A row's path bits return to
  the circuit path once an uplink works on that row and the packet path holds
  none of its frames.

Verification
------------

The testbench ``dv/unit/drain/tb_htm_drain.sv`` runs ``htm_sched`` and
``htm_drain`` with behavioural models of the register shadows, the queue
manager (VOQ queues, views two cycles behind, the frame behind a new head
known two to four cycles after a dequeue, one dequeue in ten waiting up to six
more cycles for its bank and holding the output's dispatch ready meanwhile,
dispatch otherwise accepted within two cycles, restores, stamps) and the read side (start after a random latency,
line-rate frame times, random stalls, truncation and close acknowledge). Its
reference model is written from the specification: slot boundaries, rows,
windows, wire times and commit timing. It checks every first beat (open
uplink, row of the slot, ``t_first + wire_ns <= deadline``) and the start
permission to the nanosecond in both directions: it is never high when the
frame would overrun if its first beat left in the next cycle, as it does
from the egress register of ``htm_rd``, and it is high whenever
``timebase + 8 + wire_ns`` of the previous cycle is within the deadline. The
model's first beats leave one cycle after the permission is seen. The
fit check at dispatch depends on the drain's internal time, so it is checked
as a bound (no frame is dispatched that could not fit even if started at
once) and through the utilization and rewind results. The testbench also
checks that no frame ends after its deadline untruncated, per-VOQ
order at every start and every restore, no dispatch of a head whose
descriptor is still being fetched, one output per VOQ, ``DISP_MAX``, the
sequence numbers and one rewind event per restore. Except with the late sink,
every slot in which a frame of the row still fitted 600 ns before the
deadline when the uplink opened must send at least one frame. In basic and
stall_and_down, with a read latency of 6 to 15 cycles from dispatch to first
beat, the first beat must follow the ready by no more than 24 cycles.

===============  ===============================================================
scenario         stimulus and expectation
===============  ===============================================================
basic            four 3 us slots, all uplinks, mixed lengths, random ready delay
stall_and_down   as basic with 15% sink stalls and downs in 30% of the slots,
                 frames are truncated and rewound
late_sink        the sink holds every frame until it barely fits, exercising
                 the edge of the start permission
priority_wdrr    prio 7, 7, 3, 1 on one uplink, quanta 6000 and 2000, the
                 lower levels get nothing and the byte ratio is 3.0 within 5%
short_slot       a slot shorter than every head frame, nothing starts and every
                 dispatched frame is restored
commit           six commits at random times, ready in the boundary cycle of
                 each, schedule, remap and threshold bits, then a stop
dup_row          duplicate rows by schedule and by remap
rotate_fence     every row moves to the next uplink at each boundary with no
                 guard and slow close acknowledges, so the fences hold
late_ready       ready up to 900 cycles late, big frames of the top class are
                 dispatched at the boundary and no longer fit, small ones must
                 still be sent
utilization      two uplinks on backlogged rows, at least 95% of line rate and at
                 most one maximum frame time unused at the tail of every slot
                 whose queued wire time exceeds the window
packet_path      starvation of two classes in four rows, packet-path byte ratio
                 2.0 within 10%, then handback of two rows to uplinks
packet_rate      64-byte frames in eight starved rows of one class, dispatch
                 accepted at once: over 3,000 cycles a dispatch at least every
                 3 cycles and first beats at line rate (one per 6.72 ns). One
                 VOQ alone and the queue manager with bank waits are measured
                 and printed, not checked
handback         a row starved onto the packet path in a 10 us slot and served
                 by an uplink in the next 3 us slot, ``HANDBACK_NS`` 2000, nine
                 rounds. No packet-path first beat of the row at or after
                 ``HANDBACK_NS`` before the boundary or in the serving slot,
                 a packet-path start of the row within 300 ns before the
                 handback, and a frame of the row on its uplink in the slot
===============  ===============================================================

The testbench ends with "N passed, N failed", one count per scenario, and
prints the stimulus, expected and seen values of every failure. It runs with
``+seed=N`` and ``+only=NAME``.

Results
-------

==================  ==============================  =========  ======================
simulator           parameters                      seeds      result
==================  ==============================  =========  ======================
the simulator       default (8 ports, 64 rows)      1, 2       13 passed, 0 failed
the simulator       4 ports, 16 rows                1          13 passed, 0 failed
==================  ==============================  =========  ======================

In seed 1 at the default size the lowest utilization of a backlogged slot is
96.8% with at most 443 ns unused at the tail (one maximum frame is 739 ns),
the longest drain start is 19 cycles, the WDRR byte ratio is 3.01 for
quanta in ratio 3 and the packet-path ratio is 2.04 for quanta in ratio 2.
The packet path dispatches and starts a 64-byte frame every 3.00 cycles over
eight rows, every 3.07 cycles with bank waits, and every 5.21 cycles from a
single VOQ.

Mutations were used to check that the testbench can fail: a start lead of
0 ns and of 4 ns, uplink fences removed, duplicate rows not resolved and the
reselect close removed are each reported by at least one scenario. A handback
window computed with the wrong sign stops the packet path from serving the
row at all, and handback reports it. Without the 32 ns lead a packet-path
frame of the row starts 2 ns after the handback began, which handback also
reports. Clearing the deficit whenever the ``next`` fields are low is not
reported, it only moves the WDRR byte ratio to 3.14, inside the 5% tolerance.
Setting a list entry invalid at its push, so that the fences no longer see
the frames an output holds, is not reported in seed 1 after these changes.

Not covered here: a change of ``TIME_PER_BYTE`` while frames are queued,
schedule starts with ``EPOCH`` already passed, ``PRESELECT_NS`` below 32 ns,
and, after these changes, the 16-port build and a Verilator run.

Timing
------

Synthesis of the unit alone at the slow corner, before placement, with the
unit constraints:

=====================================  ==========  =====================================
run                                    worst       worst endpoint
=====================================  ==========  =====================================
before these changes                   -36 ps      ``sel_deficit_q`` of an uplink
after                                  -170 ps     room after a dispatch in an uplink
=====================================  ==========  =====================================

The unit still misses 480 MHz. The wire time stages now meet it with at
least 60 ps to spare, and so do the packet path and the fences. The paths
that miss are 34-bit subtracts of times and rooms in the uplink
(``xfer_room_now_q``, ``room_busy_q``, ``room_init_q``, ``lst_pend_count``),
which synthesis builds as ripple adders of about 60 ps a bit, with misses of
50 to 170 ps that move from run to run. Carry-select halves or rooms
saturated to fewer bits would be the next step.

The unit constraints do not set the input delays, because synthesis does not
know ``remove_from_collection``, so paths from input ports are not timed
there. With the input delays set (a copy of the constraints that builds the
list of data inputs with a loop), the paths from the view, ``rd_drn_start``
and ``sched_drn_next_start`` miss by up to about 300 ps.

Boundary notes
--------------

* ``drn_close_trunc`` is also raised without ``drn_close_req`` for one cycle
  after ``circuit_down``. This widens its meaning in the microarchitecture
  note, where it is only given with the close.
* A first beat loaded in the cycle of ``circuit_down`` is offered in the next
  cycle. If the sink holds it past that cycle it transfers later than the
  specification allows, because the stream cannot withdraw a beat once
  offered. The frame is then truncated by its next beat.
* ``htm_rd`` does not know the deadline. A stall reported in the last 16 ns
  before the deadline makes the frame late at once, and the close with
  truncation follows three cycles after the stall report, so a frame whose
  last beat falls within those cycles still ends untruncated up to about
  8 ns past the deadline. A first beat held in the egress register by a sink
  that is not ready is also not bounded, so its ``t_first`` can lie past the
  latest start that the permission checked. A per-output latest start and
  "end by" time given to ``htm_rd`` would make both exact.
* With ``PRIO`` at its reset values every class has a level of its own, so
  the order of service on an uplink is fixed. A slot can then end with up to
  one maximum frame unused because the next head in line does not fit. In
  3 us slots with 9,216-byte frames that is up to a quarter of the window,
  and the top-level target of 95% of line rate over every backlogged slot
  cannot be met in every slot by any order that the specification allows.
