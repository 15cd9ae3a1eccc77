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
htm_drain_uplink      window state, start permission, close and rewind of one
                      uplink, with its room and selection parts
htm_drain_room        rooms before the deadline and the projection of the
                      uplink's dispatched frames
htm_drain_select      eligibility, deficits and the pick of one uplink
htm_drain_need        rounds of quantum a head needs, by iterative division
htm_drain_recip       reciprocal of a quantum, by restoring division
htm_drain_mult        radix-4 multiply and add in carry-save form
htm_drain_wire        wire time of one class's head frame, multiply and cache
htm_drain_add         prefix adder of the time, room and deficit arithmetic
htm_drain_list        dispatch list of one output, indexed by sequence number
htm_drain_pkt         packet-path selection and its close for handback
htm_drain_pkt_sums    a deficit plus 0 to 2 or 0 to 4 quanta less a head length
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
* The close at the deadline is raised in the first cycle that sees the
  deadline reached, one cycle after the deadline cycle D, together with the
  move to the closing state. The read path then offers the truncating beat in
  D+2, or in the cycle after the sink takes the beat it holds.
* The close after a down comes a few cycles late, so the registered down of
  an open window is passed to ``htm_rd`` as ``drn_rd_down`` in the cycle after
  ``circuit_down``, from an active or closing context. ``drn_rd_start_ok`` is
  dropped in that cycle from the unregistered down.
* A frame dispatched early can stop fitting, for example when the ready
  comes late. It would block every frame behind it, so after three cycles in
  that state the uplink closes without truncation, restores its unstarted
  frames and selects again in the same slot. This also happens before the
  ready, and the two frames allowed before the ready may then be dispatched
  again, so a late ready finds frames that still fit waiting in ``htm_rd``.
  A ready that comes while such a close and its restores are in progress
  waits for them. Before this change a ready that found both early frames
  no longer fitting had its first beat 41 cycles later
  (``make test-one RUN=top.sched_jitter_s30.sim``).
* If the frame in progress ends before that close is acknowledged and
  nothing is left to restore, selection resumes at the acknowledge with the
  projection restarted from the timebase, because the kept frame has ended
  by then.
* A frame is never cut before the deadline or the down. A frame that
  started in time and whose sink did not stall ends before the deadline, and
  one held by its sink may end untruncated within ``TRUNC_LAG`` cycles after
  it, as the interface specification allows.

Selection
---------

The view of the uplink's row trails the VOQ table by two cycles. For the
class dispatched in the previous cycle the view's ``next`` fields stand for
the head, because a known frame behind the head is held in the table and is
ready once it becomes the head. Otherwise a class is taken only when the view
shows ``head_ready``. The length of a head that is not ready is not known, so
such a class waits. A ready head whose wire time is not yet in the class's
cache waits in the same way, because its fit is not known. A waiting class
holds back the lower levels, and a round of its own level that would send it
holds, so it keeps its turn or its place in the round. A class just dispatched whose ``next`` is low has no
frame behind the dispatched head, because ``htm_qm`` shows that frame in the
cycle after the dispatch whenever its table held it. Such a class neither
waits nor counts as empty in that cycle, and the next view shows whether a
frame has arrived since. A class counts as empty, and loses its deficit, only when the view's
head is low. Per class the part registers an eligibility bit: a head exists
and is ready, the class is not fenced, its wire time is known and the fit
check passes. The pick takes the highest ``PRIO``
among eligible classes and then runs deficit round robin inside that level. A
class gets ``WDRR_QUANTUM`` bytes when its turn starts and keeps the turn
while its head fits its deficit. A class whose head does not fit the window is
not eligible, so the next one that fits is served.

Per class the part keeps a deficit and, for the class's head, a pair of
numbers: the need, the quanta still to be given before the head fits the
deficit (zero when it fits already), and the left, the deficit that the
class keeps after sending the head. The left does not depend on the other
classes, so it is fixed as soon as the head is known. A pick works on the
needs alone. A class whose turn starts takes max(need, 1) turns, and the
sender of a round is the first class in round-robin order with the fewest
turns, m. Every class that the round passes before the sender gets m quanta,
every class after it gets m - 1, and the sender gets m and takes its left as
the new deficit. This is what m - 1 rounds in which no class sends and the
passes before the first send would do, so the byte shares are those of
deficit round robin, and the rounds take no time. The quanta given are
subtracted from the needs. The left of a class does not change when it is
given quanta, because its need falls by as many.

A round starts at the class at the pointer. When the class at the pointer
ends its turn, the round starts at the class after it and the class at the
pointer comes last. A class whose turn goes on sends again while its head
fits its deficit, with no quantum added.

The needs are compared in pairs and the results registered, so the pick
selects from flops and computes nothing wide. A need written at the end of a
cycle reaches the pick two cycles later, and a round with a class whose
compares are stale holds for that cycle. The quanta of a pick and the
sender's new deficit are written in the cycle after it, from the pick's
registers, and picks are at least three cycles apart, so the compares are up
to date at the next pick. The one exception is the last sender. Its
next head reaches the view only in the cycle before the next pick
(round trip below), so its need is found from the view directly. Its deficit
is exact after the send, and the part keeps that deficit plus 0 to 4 quanta
in registers. The view's length is compared with these five sums in the
cycle it arrives, which gives the need of a head of up to four quanta and its
left. The pick keeps the turn of the last sender when its head fits the
deficit, and otherwise lets it send before the first class of the round only
when it needs fewer turns than that class.

A larger need of the last sender comes from a multiply. Every class keeps
M = ceil(2^S / Q) for its quantum Q, with S = 15 + ceil(log2 Q), formed by
``htm_drain_recip`` when the class takes the quantum. In the cycle the head
arrives the part registers X - 1, with X the head less the deficit, and in
the pick's cycle ceil(X/Q) = floor(((X - 1) x M + 2^S) / 2^S), which is exact
for every X below 2^15. The need is registered, and the part writes it and
the left, ceil(X/Q) x Q - X, into the pair a cycle later. The pick does not
wait for the need. Against each class d of the level the part registers, in
the cycle before, the limit turns(d) x Q + D + 1 - Q of the last sender (D its
deficit), and the head needs fewer turns than d when it is below that limit.
Each limit has its own registered copy of the last sender's quantum. The pick
compares the head with the limit of the round's first class, so it only
compares a length. The quanta given by such a pick come from the registered
need in the cycle after the pick, and a give that lands in the cycle the need
is written starts from it. The class counts as stale in both cycles in any
case, so no pick waits longer. A limit whose need and quantum have top bits
that add up to 18 or more is beyond any head, so the limits are summed in 20
bits.

Any other class with a new head has its pair in the compares two cycles
after it becomes eligible, and counts one turn with no exact need until then.
A head of such a class that needs more than four quanta is divided by
``htm_drain_need`` (Rounds of quantum below) in the background. Until the
division ends the class counts a lower bound of five turns, less the quanta
given since, and a round whose sender would be such a class holds. These
heads were seen as ``next`` long before they are needed, so the division
ends in time when the classes alternate. The last sender also falls back to
the division for the 19 cycles after it takes a new quantum, while its
reciprocal is formed.

The quanta that a pick gives a class are counted, not added, because adding
k quanta would need a multiply. The deficit itself is needed only when a
head changes without a dispatch of its class (a new row at a window change,
the restores after a close, a head that comes after an empty class) or when
the quantum changes. The part then folds the count into the deficit, one
shift-add a cycle from the low bit, at most 14 cycles, and finds the pair
again from the sums or the division. The class waits meanwhile, as a class
whose wire time is not known. A class that becomes empty loses its deficit.
A preselected context loads its row at least ``PRESELECT_NS`` before its
boundary, so its pairs are ready at the boundary.

A class alone at its level has no rounds to weigh. When its head no longer
fits the deficit it starts its next turn at once. A head within the deficit
plus one quantum leaves its left, and a larger head is dispatched at once and
leaves a deficit of zero. Deficit round robin leaves a deficit between zero
and one quantum after such a head, so the share bound of the interface
specification still holds once a second class of the level is backlogged.

Every class keeps its own copy of ``WDRR_QUANTUM``, which its sums, its needs
and its count of given quanta use. When the register differs from the copy,
the class drops its pair, folds its count with the old quantum, takes the new
one and finds its pair again. A class takes a new quantum at most once in 31
cycles, so writes that follow each other every few cycles cannot keep it from
its pair. A write takes effect within 48 cycles, and each change can hold
the class's level for up to 22 cycles, or 33 when the head then needs more
than four quanta and the division stands in for the reciprocal. A class
whose quantum is zero and whose head exceeds its deficit is never the sender
of a round, and a level whose classes are all in
that state holds until a quantum is written. A ``PRIO`` write reaches the
priority compares a cycle late.

Two classes of one level with 64-byte frames and a queue manager that takes
every dispatch at once start a frame every 3.0 cycles in the unit testbench
(``small_rounds``), against 3.23 cycles for line rate, with any of these
pairs of quanta in bytes:

* 20 and 87, 20 and 30, 21 and 34, 22 and 21, 38 and 47, 45 and 34, 50 and 24
* 1 and 34, 1 and 1, 1 and 2, 5 and 1
* 3 and 5, 7 and 9, 13 and 17

The eligibility is registered, so in the first cycle of a new context or
after the restores of a close it still describes the old view. No pick is
made until the view is two cycles old.

After a dispatch the part waits one cycle for the eligibility to catch up,
so an uplink dispatches at most one frame every three cycles. One VOQ keeps
that pace when the view shows the frame two behind a dispatch as ``next`` of
the new head four cycles after the dispatch, which ``htm_qm`` does with one
cycle of bank wait to spare. The drain's side of that round trip is:

=====  ==========================================================
cycle  uplink part
=====  ==========================================================
d      dispatch of F transfers
d+1    eligibility of F+1 from the view's ``next`` fields
d+2    pick of F+1, ``upl_disp_valid`` registered
d+3    dispatch of F+1 transfers
d+4    eligibility of F+2 from the view's ``next`` fields
d+5    pick of F+2
d+6    dispatch of F+2 transfers
=====  ==========================================================

A frame whose fetch waits two or more cycles at its bank makes the class wait
for ``head_ready`` and costs one cycle per extra cycle of waiting.

The wire time ``ceil((len + WIRE_OVERHEAD) x TIME_PER_BYTE / 65536)`` is
computed per class as ``floor((len x TIME_PER_BYTE + offset) / 65536)``,
where the offset ``WIRE_OVERHEAD x TIME_PER_BYTE + 65535`` is kept once per
uplink. The length then goes to the table look-up without an add in front of
it, and the 65535 turns the floor into the round up. The table of the 16
multiples of ``TIME_PER_BYTE`` is kept once in ``htm_drain`` and rebuilt one
multiple a cycle after a change of ``TIME_PER_BYTE`` or ``WIRE_OVERHEAD``.
Each uplink forms its offset from two table entries in three registered
steps, so every cache is empty until 20 cycles after the change, and for
three cycles after reset. The multiply has three stages:

=====  ==================================================================
stage  contents
=====  ==================================================================
s0     the length from the view, registered
s1     look-up of the four 4-bit digits of the length in the table, and the
       four products and the offset reduced to a sum and a carry word by
       three levels of full adders
s2     the final add, the bits from 2^16 up of both words with and without
       a carry in, selected by the carry out of the low 16 bits, written
       into the cache
=====  ==================================================================

A wire time is known three cycles after its length is in the view, and the
class's eligibility is registered a cycle later. Each class keeps the
results for two lengths, the head and the frame behind it, so the wire time
is ready when a dispatch shifts the head. The frame two behind a dispatch
reaches the view only when its class takes it, so a new length makes the
class wait up to three cycles. One VOQ whose frames all differ in length is
then dispatched twice every nine cycles, against three times with equal
lengths. A VOQ alone loses nothing else to that wait, because no other class
could be served in those cycles, but a higher class with a new length holds
the lower levels for as long.

Rounds of quantum
-----------------

``htm_drain_need`` works out how many quanta a head still needs and what
deficit its class keeps after sending it. With X the head length less the
deficit and Q the quantum, it returns ceil(X/Q) and ceil(X/Q) x Q - X. It
divides X - 1 by Q in radix 4 and starts at the digit of msb(X - 1) less
msb(Q), so small quotients take few steps. X <= 0 and X <= Q are answered
without steps. A start drops any division in progress.

================  =====  ======  ===========================================
port              dir    width   meaning
================  =====  ======  ===========================================
``need_start``    in     1       load ``need_over`` and ``need_quantum``
``need_over``     in     19      X, signed, below 2^15 when positive
``need_quantum``  in     16      Q, zero gives all ones as the rounds
``need_busy``     out    1       a division is in progress
``need_done``     out    1       one cycle, results valid from then on
``need_rounds``   out    15      ceil(X/Q), zero when X <= 0
``need_left``     out    18      rounds x Q - X
================  =====  ======  ===========================================

``need_done`` is high 3 cycles after the start cycle when X <= Q, and 4 + j
cycles after it otherwise, with j = floor((msb(X - 1) - msb(Q)) / 2), at most
11 cycles. The results hold until the next start. The widths are parameters
(``OVER_W``, ``QUANTUM_W``, ``ROUNDS_W``, ``LEFT_W``).

``htm_drain_recip`` forms M = floor((2^S - 1) / Q) + 1 by restoring division,
one quotient bit a cycle. Because M x Q - 2^S is below Q and 2^S is at least
2^15 x Q, floor(Y x M / 2^S) = floor(Y / Q) for every Y below 2^15.

=================  =====  =====  ==========================================
port               dir    width  meaning
=================  =====  =====  ==========================================
``recip_start``    in     1      load ``recip_quantum``, dropping any run
``recip_quantum``  in     16     Q, at least 1
``recip_done``     out    1      one cycle, results valid from then on
``recip_mult``     out    16     M
``recip_shift``    out    5      S = 15 + ceil(log2 Q)
=================  =====  =====  ==========================================

``recip_done`` is high 18 cycles after the start cycle, and the results hold
until the next start. ``htm_drain_mult`` returns a x b + addend + late modulo
2^``P_W``. Its rows come from radix-4 digits of a, with 3b given from a
register, and go through a tree of carry-save adders into one prefix adder.
With ``LATE`` set the late input joins the tree a level after the rows.

Fit check
---------

A frame is dispatched only if

``max(now + DISPATCH_NS, busy_until) + wire_ns(len) <= deadline - START_LAG_NS``

``busy_until`` is the projected end of the frames already dispatched. It is
moved to the reported first beat plus the wire times of the frames still
unstarted at each ``rd_drn_start``, and pushed out by the length of every
cycle reported in ``rd_drn_stall``. Frames dispatched before the ready are
projected from the start of the slot, so when the uplink opens with such
frames unstarted, ``busy_until`` is moved to the timebase plus their wire
times, and selection waits the four cycles until that is in place. Without
this, frames were dispatched behind one that no longer fitted after a late
ready and were returned with it. The move is made only once the context's
view is in place. The list's oldest entry trails its count by a cycle, so a
ready in the cycle after the load of the next slot saw the last frame of the
slot before, and the move to the old deadline left no room for the whole
slot (rotate_fence, uplink 7 of ``drain.seed1.vl`` and 7 of 37 seeds of the
scenario alone in the simulator). The check is kept as two rooms, deadline
less ``now + DISPATCH_NS`` and deadline less ``busy_until``, and a class is
eligible when its wire time fits both. Both rooms less the dispatched wire
time are registered in the transfer cycle and the smaller one is taken in
the next, when no pick can happen, so the eligibility of that cycle already
sees it.

``DISPATCH_NS`` is 48 ns (23 cycles) and covers dispatch to first beat
without a sink stall. We count one cycle for ``htm_qm`` to accept while the
output has no fetch waiting for its bank, two for the walker to issue the
first read, up to three of bank arbitration, ``BUF_RD_LAT`` of three, two for
the reorder buffer and egress register, and four cycles of the drain's own
lag from sampling the timebase to the dispatch request. That is 15 cycles,
and we keep 8 cycles of margin. The bound does
not guard correctness, which the start permission does. A late first beat
only costs a rewind.

``START_LAG_NS`` is 8 ns. ``drn_rd_start_ok`` is a flop, and ``htm_rd`` loads
the first beat into its egress register in the cycle it sees the permission,
so the beat leaves two cycles after the fit check. The timebase may move up
to 4 ns a cycle, so two cycles are covered. The permission is high for the
oldest unstarted frame exactly when the uplink is open, no close is pending
and ``timebase + 8 + wire_ns(len) <= deadline`` held in the previous cycle.
That check compares the latest start less the registered timebase, formed
from flops, with the step of the live timebase in its low three bits, so it
stays exact to the nanosecond.

After a start the permission moves to the frame behind the one that started
in the next cycle. The list's oldest entry follows the start pointer only a
cycle later, so the part keeps the wire time of every dispatched frame by
sequence number and forms the latest start of the frame behind the oldest
from flops ahead of the start. ``htm_rd`` loads that frame's first beat as
the last beat of the frame before leaves, so frames of 64 and 65 bytes start
every third cycle.

=====  ==============================================================
cycle  event
=====  ==============================================================
s      first beat of frame n leaves
s+1    ``rd_drn_start`` of n, the permission of n+1 is registered
s+2    ``drn_rd_start_ok`` names n+1, ``htm_rd`` loads its first beat
s+3    first beat of n+1 leaves
=====  ==============================================================

With the permission of n+1 a cycle later, 64-byte frames started every fourth
cycle (80.6% of line rate in ``top.rate_line64.sim``).

Times in the part are kept modulo 2^34 ns, twice the longest slot. The room,
time and deficit subtracts on critical paths go through ``htm_drain_add``,
which writes the carries out as a Kogge-Stone tree and whose carry out
serves as the compare. The fit check compares both cached wire times of a class with both rooms
every cycle, and the length from the view only picks the result.

Two updates of the projection come a cycle late. A stall reaches it one cycle
after its report, and the dispatch list counts the wire time of its
unstarted frames from registered push, start and pop signals, so the rebase
after a start waits for that count. Both only affect the fit at dispatch.

Packet path
-----------

The packet path serves VOQs whose path bit is set. It picks a class by
deficit round robin with ``WDRR_QUANTUM`` and, within the class, the next
eligible row in round-robin order. A class holds the turn while its heads
fit its deficit. A probe names a row, the view shows the row's heads two
cycles later, and in that look cycle the head is dispatched if it fits and
the next probe is named, so a frame can be dispatched every three cycles.

Rounds are numbered, and the present round is the round of the turn. Every
class keeps up to two known heads, its head and the frame that follows it in
its service order (the next head). For each known head it keeps a pair:

* the round in which the head fits,
* the deficit left after the head is sent in that round.

A head's pair is worked out from the deficit the class has before it, which
for the next head is the deficit left after the head. When the head needs
few enough quanta, the signs of deficit + kQ - length give the pair
(``htm_drain_pkt_sums``). How many quanta depends on who writes the head:

* A head or next head learned out of turn, and a next head taken late, is
  paired by the class's job with k = 0, 1 and 2. The signs are registered,
  and the pair is written two cycles after the head is known.
* A head written in the course of the class's own turn is paired in the
  cycle it is written, with k = 0 to 4. This covers the frame behind a
  dispatched head, at the next head's row or at a class's only row, the
  frame taken late at that row and an own learn (Known heads).

A longer head goes to the class's divider (``htm_drain_need``), which gives
ceil((length - deficit) / Q) and the deficit left five cycles after the head
is known.

Turn changes
~~~~~~~~~~~~

When a turn ends, the next turn goes to the waiting class whose head fits in
the earliest round. The key of a class is its head's round less the present
round, then the class number, and the smallest key wins, so a lower class
goes first within a round. The rounds of all waiting classes are compared in
pairs every cycle from flops. The class of the turn that ends competes with
the head it will come back for when that head's pair is known, and otherwise
waits for it. That head is the next head after a head that fits, and the
probed head itself when its round is later than the present one, because the
look then misses it. The winner starts its turn in its head's round, with
the head's length plus the deficit left as its deficit, so the rounds in
which no class can send are skipped in that step. They cost no probe and no
search between one dispatch and the next.

A turn change is decided in the look cycle of the last dispatch when the
flops already show the end. That holds for every turn of 64-byte frames, for
any turn whose class knows the round of its next head, and for most looks
of a class's only row, described below. Otherwise the change is decided a cycle
later from the registered look, once every waiting class has a known head
with its pair.

A class whose only eligible row is that of its known head has no next head
in another row to weigh. When that head is paired, fits in the present round
and other classes hold frames, its look weighs the frame behind it, which
the view shows. The deficit the head leaves plus 0 to 4 quanta is registered
a cycle ahead of the look (``wrap_sums_q``), so the head must have its pair
by then, and the view's length is compared with these sums:

* When the frame fits the deficit left, it becomes the class's head with
  that pair, and the next probe of the turn is a probe of a known head.
* When it does not fit, the turn ends at this dispatch and the next turn is
  picked in the look, with the class itself among the candidates. Its key
  holds its exact round when the frame needs up to four quanta, and a bound
  of five rounds ahead otherwise. When no other key comes before that
  bound, the change waits for the registered look. The frame becomes the
  class's head in the next cycle, paired with up to four quanta or sent to
  the divider.

A next head learned behind the head in the same VOQ and not yet paired does
not stop this. The frame behind replaces it when it needs up to four quanta.
When the frame needs more, the learned next head moves up as at any
dispatch, together with its divide if one is in progress.

A turn ends at a head that does not fit, at the dispatch that leaves less
than ``MIN_FRAME`` (64 bytes) of deficit, at the dispatch of a known head
whose next head fits only in a later round, or at the dispatch of a head at
a class's only row whose frame behind does not fit the deficit left. With
less than two minimum frames (128 bytes) of deficit every head ends the
turn, and a flag registered ahead of the look says so.

Known heads
~~~~~~~~~~~

A class out of turn learns its head and then its next head from views of its
own. A learn takes the view row in the cycle after a probe is named, and the
probe's row is named again for its look, so a dispatch still leaves from the
row that the view showed. A VOQ with a dispatch that the view does not show
yet is learned later. A learn named before a class's turn still lands until
the first look of that turn.

The class in turn learns as well, in the slot after each of its probes,
ahead of the learns of other classes. It names the first eligible row after
the last frame it knows, which is its next head when that lies in another
row and the probe's row otherwise. These rows come from registered searches.
Such an own learn lands in the cycle in which its
probe's look is applied, and only when that look dispatched:

* Without a known next head the learned frame becomes the head, paired from
  the deficit the dispatch leaves.
* After a next head it becomes the new next head once that one moves up,
  paired from the deficit the moved head leaves.

A probe of the learned row that is already in flight then counts as a probe
of a known head.

At the dispatch of a known head the next head moves up with its pair. The
frame behind the dispatched head, which the look's view shows, becomes the
new next head when the class serves that row next. When it needs four quanta
or fewer, its pair is written with it, from the deficit and quantum
registered at the look. If the look finds that frame not yet fetched, it is
taken from the view two cycles later, which shows the row again from before
the dispatch, and the class's job pairs it. A divide in progress for the
next head goes on as the divide of the head when the head moves up.

A turn that ends at a class's only row without the frame behind becoming the
head leaves the class with no head, for example when that frame is not yet
fetched at the look. The frame is then taken as the head from the view two
cycles after the look, unless the class has a head again or holds the turn.
It is paired at once from the deficit and round that the dispatch left, or
sent to the divider. The registered pick terms see the new head a cycle later, so
the look of the next cycle weighs it from flops written at the take
(``fresh_*``), as long as the present round holds.

Rules
~~~~~

* A class's row pointer moves only when the class sends a frame or the row
  of its head stops being eligible. A head that does not fit stays the
  class's head until it is sent, so every packet-path VOQ is served within a
  bound.
* A class with no eligible row loses its deficit, the class of the turn only
  once its probe has come back. Its round then follows the present round.
* A class whose head is withdrawn keeps its deficit. A new head that would
  fit in a round before the class's next turn waits for that turn.
* A class alone on the packet path never ends its turn and has no rounds to
  weigh, so it sends every head in the look that finds it. A head that does
  not fit the deficit is sent with the deficit plus one quantum when that
  reaches it, and otherwise leaves a deficit of zero, as at the uplinks
  (Selection). Each such head moves the present round on by one. Deficit
  round robin would leave between zero and one quantum, so the share bound
  holds from the turn change after a second class arrives.
* A ``WDRR_QUANTUM`` write is taken at the next turn start, or a cycle after
  no class waits, and every pair is then worked out again. The picks wait
  for those pairs, which holds a turn change for at most one divide after
  each turn start.
* A class whose ``WDRR_QUANTUM`` is zero gets no pairs and no round, so it
  waits while another class on the packet path holds frames and never holds
  the others back. Alone on the packet path it is picked in the present
  round with a deficit of zero and sends as any class alone does. A quantum
  written to zero during a turn leaves the heads of that class without pairs
  from then on, so the present round never moves by more than one a frame.

Views and dispatch
~~~~~~~~~~~~~~~~~~

The last two dispatches are remembered with their age. A VOQ dispatched in
the last two cycles is not yet in the view, so its ``next`` fields stand for
its head. Otherwise the head is taken when the view shows it ready. A probe
that finds the head of its VOQ not yet ready, or the frame behind a just
dispatched head not yet known, stays on that row and looks again in the
next cycle. A probe also waits while the previous dispatch is not accepted
or the list is full.

In the look the view's length reaches the fit compares, the compares of a
class's only row, the dispatch and a few registers of the look. The fit
compares subtract the length from the low bits of the deficit and of the
deficit plus a quantum with prefix adders, and the high bits are tested for
zero. The compares of an only row do the same with the registered sums. The
class's own state is written a cycle after the look, and the deficit left is
subtracted in that cycle from the registered length and deficits. Outside
the look the view's length is written into a class as a learned or late
head, and into the pair of a frame taken late at an only row or learned by
the class in turn.

The start permission is high for the next unstarted frame unless a close is
pending, and follows the start pointer in the cycle after a start, so frames
can start every other cycle. The packet path never truncates.

Rates
~~~~~

The interface specification asks for the line rate of 100 Gb/s for every
frame size, from one VOQ as from many. That is one 64-byte frame every 3.23
cycles and one 200-byte frame every 8.45 cycles. We measure it with classes 1
and 2 of one level in two rows and quanta below the frame size, so most
rounds find no class that can send. The unit testbench counts starts while
both classes hold frames (scenario ``packet_rounds`` in
``drain.seed1.sim``), and the top-level runs count first beats over the same
span.

==========  =========  ==============  ========================================
quanta      frames     unit testbench  top level
==========  =========  ==============  ========================================
117 and 66  200 bytes  105.5%          120.69% (``pkt_empty_rounds``)
20 and 59   64 bytes   107.6%          106.41% (``pkt_empty_rounds64``)
40 and 59   200 bytes  105.6%          120.69% (``p4_c4k_pkt_empty_rounds200``)
40 and 59   64 bytes   107.6%          107.41% (``p4_c4k_pkt_empty_rounds_q40``)
57 and 54   200 bytes  105.7%          not run
57 and 54   64 bytes   107.6%          107.52% (``p4_c4k_pkt_empty_rounds_q57``)
==========  =========  ==============  ========================================

Class 1 alone in the same two rows, with class 2 empty, keeps line rate for
every quantum, because no head waits for a divide:

=======  =========  ==========
quantum  64 bytes   200 bytes
=======  =========  ==========
1        107.5%     105.7%
20       107.7%     105.6%
66       107.5%     105.7%
=======  =========  ==========

The top-level runs of quanta 40/59 and 57/54 use the 4-port build (4 ports,
16 rows, 4,096 cells). Rates above 100% come from the read path, which runs
ahead of line rate while the frames are backlogged. First beats of 200-byte
frames are 7 cycles apart. Those of 64-byte frames are 3 cycles apart with
one or two gaps of 10 or 11 cycles in a run, where a class sends again before
the frame behind its last head is fetched. With frames of 6,000 to 9,216
bytes in three classes and quanta of 64 and 256 bytes (``pkt_small_quantum``
and ``pkt_small_quantum64``) the packet path measures 122.5%, and each class
stays within 6 KB of its share of about 121 KB.

Classes of level 6 with rows of their own also keep line rate, with one row
each (scenario ``packet_one_row``) and with several rows per class
(``packet_rows``), in the same run. The rates below are starts while every
class holds frames. With two classes the first two quanta apply.

=======  ======  =============  ===========  =============
rows     frames  quanta         two classes  three classes
=======  ======  =============  ===========  =============
1 each   128     128 each       113.7%       113.6%
1 each   64      64, 86, 75     107.7%       107.7%
1 each   64      173, 64, 100   107.7%       107.7%
1 each   64      64 each        107.6%       107.7%
1 each   64      38, 47, 41     107.6%       107.7%
1 each   65      162, 65, 97    108.3%       108.5%
1 each   64      20, 24, 22     107.6%       107.5%
1, 3     128     128 each       113.7%
3, 3     64      64 each        107.6%
3, 3     128     128 each       113.8%
3, 3     64      192, 64        107.5%
2, 3, 1  64      64 each                     107.6%
5, 5, 5  64      64 each                     107.7%
=======  ======  =============  ===========  =============

Every pair of classes stays within its share bound. The closest is classes 1
and 3 with quanta 173 and 100, whose bytes over quantum spread by 1.83 rounds
against a bound of 2.01.

Timing
~~~~~~

Synthesis of the unit alone (the ``htm_drain`` run of ``make synth``) misses
480 MHz on the packet path by 207.1 ps. Its worst endpoint is the round of a
class's head (``hd_fin_q``), reached from a view length through the sums of
a late take or an own learn. The unit budget gives every input 40% of the
cycle, while the view comes straight from flops of ``htm_qm``, and in the
joined netlist the worst path of the unit is in an uplink's selection
(-146.5 ps), so the packet path is within that there.

The view's length meets arithmetic on its way into the rounds and deficits
of a class in two places, and the other operands there come from flops:

* In the look of a class's only row the length is compared with the
  registered sums of the deficit left plus 0 to 4 quanta. The signs pick
  the round, the deficit and the key compare of the pick ahead, all formed
  from flops.
* A frame taken late at an only row or learned by the class in turn
  subtracts the length from a deficit with one carry-save layer and one prefix adder per multiple
  of the quantum, and the signs pick the pair written into the class. The
  deficit is registered, except for an own learn that becomes the head,
  whose deficit is the one the dispatch leaves. That one is subtracted in
  the same cycle from the registered length and deficits.

We keep the rest of the arithmetic off these paths as follows:

* The round a pair counts from (the head's reference round, or the round of
  the head for the next head) is registered when its job starts. It holds
  until the pair is written, and keeps its value when the head moves up
  during a divide.
* Every increment of a round is a prefix adder, and the next round is
  subtracted as the inverted present round with no carry in. Synthesis
  builds a written increment as a ripple chain.
* The divided round is compared with the present round through one
  carry-save layer and one adder.
* The deficit left after a dispatch is subtracted a cycle after the look,
  from the registered length and deficits.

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
  them, with every other unstarted frame it holds. A VOQ's path bit returns
  to the circuit path while an uplink works on its row (preselected or
  active), no probe or dispatch of the packet path on the row is in flight,
  and the packet path's list holds no frame of that VOQ. Frames of other
  classes of the row do not keep it, because such a frame can wait for the
  packet path's close, and with it its own return, until after the window.
  Before this was checked per VOQ, a VOQ of ``stress_reset`` seed 142 stayed
  on the packet path through a window that opened on its row while a frame of
  another class of the row waited for its return, and ``STARVED`` read one
  below the reference model's range.
* The packet path's start permission is also masked while
  ``csr_sched_commit`` and ``sched_drn_idle`` are both high, or
  ``sched_drn_start_hold`` is high. A schedule started from idle inside the
  handback lead thus starts no frame on the packet path from its ``COMMIT``
  write on, before its handback rows arrive (unit note of ``htm_sched``,
  section "Handback rows").

Verification
------------

The testbench ``dv/unit/drain/tb_htm_drain.sv`` runs ``htm_sched`` and
``htm_drain`` with behavioural models of the register shadows, the queue
manager (VOQ queues, views two cycles behind, two frame chains in which a
dispatch makes the known next frame the head and starts the read of the frame
two behind it, known two to four cycles later, a head that is not ready shown
with a random length, one dequeue in ten waiting up to six more cycles for its
bank and holding the output's dispatch ready meanwhile, dispatch otherwise
accepted within two cycles, an uplink's next dispatch held until the read
behind its previous one is in the view, as ``htm_qm`` holds it, restores,
stamps) and the read side (start after a random latency,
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
checks that a frame in progress is truncated within ``TRUNC_LAG`` cycles of
the deadline or of the cycle after the down, that no frame ends untruncated
later than that, that ``drn_rd_down`` follows ``circuit_down`` by one cycle,
per-VOQ
order at every start and every restore, no dispatch of a head whose
descriptor is still being fetched, one output per VOQ, ``DISP_MAX``, the
sequence numbers, the wire time of every uplink dispatch against the
reference model, one rewind event per restore, and that a close raised
after the deadline asks for truncation. Every phase of a scenario
has a cycle budget, and a phase that overruns it stops the run with an error. Except with the late sink,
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
priority_order   six frames of 64 to 1,200 bytes of every class at its reset
                 level in one row, one 20 us slot. All 48 are sent and the
                 classes of the first beats never rise
wdrr_equal       two classes of one level, quanta in ratio 3, lengths that
                 change every frame (64 to 127 bytes with quanta 1,200 and 400,
                 then 64 to 1,200 bytes with quanta 300 and 100). At the end
                 of a 20 us window both are backlogged and their rounds (bytes
                 over quantum) differ by at most 1 + longest frame / smaller
                 quantum
drain_start\_    classes 1 and 2 at level 6, quanta 2,132 and 4,264, rows of
deficit          frames of 6,000 to 9,216 bytes queued 8 us before the start,
                 eight uplinks in a repeated 4,636 ns slot. The first beat
                 follows the ready by at most 24 cycles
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
                 3 cycles and first beats at line rate (one per 6.72 ns). The
                 same rates over eight rows of two classes with a quantum of
                 512 bytes, whose bytes in the window differ by at most two
                 quanta, and from one VOQ with frame-link reads of two
                 cycles.
                 One VOQ with reads of two to four cycles, eight rows with
                 bank waits, and eight rows with bank waits whose dispatch is
                 taken only in the output's phase (every other cycle, as
                 ``htm_qm`` does) are measured and printed, not checked
uplink_rate      64-byte frames of one VOQ on uplink 0 in a 40 us slot, first
                 beats at line rate over 6,000 cycles with reads of two
                 cycles. Reads of two to four cycles, bank waits, and the
                 dispatch taken only in the output's phase are measured and
                 printed, not checked. Then frames of 65 to 96 bytes whose
                 length changes every frame, with ``TIME_PER_BYTE`` and
                 ``WIRE_OVERHEAD`` drawn at random (1,000 to 5,243 and 0 to
                 20): dispatches at most 4.5 cycles apart over 6,000 cycles
quantum_rewrite  classes 1 and 2 of one level on one uplink, heads of 1,400 to
                 1,600 bytes, quanta of 1,000. The quantum of class 2 is written
                 between 1,000 and 100 after every dispatch, at offsets that
                 sweep 0 to 63 cycles with both values at every offset. While
                 class 1 is backlogged no run of class 2 frames in the order
                 of first beats carries more than two quanta and two longest
                 frames (5,200 bytes)
handback         a row starved onto the packet path in a 10 us slot and served
                 by an uplink in the next 3 us slot, ``HANDBACK_NS`` 2000, nine
                 rounds. No packet-path first beat of the row at or after
                 ``HANDBACK_NS`` before the boundary or in the serving slot,
                 a packet-path start of the row within 300 ns before the
                 handback, and a frame of the row on its uplink in the slot
held_first_beat  one 9,216-byte frame in a 3 us slot, whose first beat the sink
                 holds past its fit. The uplink must close without truncation,
                 the sink takes the beat two cycles into that close and then a
                 beat a cycle, and 24 frames of 64 bytes are queued. With
                 nothing to restore at the acknowledge, a 64-byte frame must
                 leave within ``DISPATCH_NS`` plus 8 ns of it
packet_rounds    classes 1 and 2 of level 6 in two rows starve onto the packet
                 path with quanta below their frames: 117 and 66 with 200-byte
                 frames, 20 and 59 with 64-byte frames, 40 and 59 and 57 and
                 54 with both sizes. While both classes hold frames the
                 starts keep one frame per (length + 20) x 8 / 100 ns, with
                 one frame of slack for the ends of the window. The same
                 holds for class 1 alone with quanta of 1, 20 and 66 bytes
                 and frames of 64 and 200 bytes
packet_share     classes 1 and 2 of level 6 in rows 20 and 21 with quanta 1000
                 and 300, frames of 9000, 64, 64 and 1500, 100 repeating, and
                 class 3 (quantum 200) given 64, 364 and 664 bytes in row 23
                 every 700 cycles, so it empties and comes back. Also quanta
                 64 and 1000 with 9216 and 1500 bytes, 300 and 70 with 1500
                 and 700 bytes, and the first case without class 3. At every
                 cycle while both classes hold frames, bytes / quantum of
                 classes 1 and 2 stay within 1 + L1 / Q1 + L2 / Q2 rounds
                 of each other
packet_zero      class 1 with quantum 0 sends all 200 of its 64-byte frames
                 alone and beside class 2 (quantum 64), which sends all 100.
                 With quanta 100 and 300 and 200-byte frames, class 1's
                 quantum is written to 0 for 1500 cycles: class 1 starts at
                 most ``DISP_MAX`` + 1 frames and both classes together keep
                 line rate less two frames. With the quantum back, the starts
                 keep the 1 to 3 share within six frames, counted from the
                 start of the last frame chosen under the zero quantum
packet_one_row   classes 1 and 2, then 1 to 3, of level 6 each starve onto the
                 packet path from one VOQ in a row of its own, with frame-link
                 reads of two cycles: 128-byte frames and quanta 128 each,
                 64-byte frames and quanta 64 and 86, 173 and 64, 64 and 64,
                 38 and 47, 20 and 24, and 65-byte frames with quanta 162 and
                 65 (class 3 takes 128, 75, 100, 64, 41, 22 and 97). While
                 every class holds frames the starts keep line rate as in
                 packet_rounds, and bytes / quantum of every two classes stay
                 within 1 + L / Q_A + L / Q_B rounds
packet_rows      the same checks with several rows per class: rows 1 and 3
                 and rows 3 and 3 with 128-byte frames and quanta 128, rows 3
                 and 3 with 64-byte frames and quanta 64 and 64, 192 and 64,
                 and three classes of 64-byte frames and quanta 64 in rows
                 2, 3 and 1 and in rows 5, 5 and 5
===============  ===============================================================

The testbench ends with "N passed, N failed", one count per scenario, and
prints the stimulus, expected and seen values of every failure. It runs with
``+seed=N`` and ``+only=NAME``.

Results
-------

The runs below are ``make test-one RUN=drain.seed1.sim`` and the same
testbench in the simulator with another seed or size.

==================  ==============================  =========  ======================
simulator           parameters                      seeds      result
==================  ==============================  =========  ======================
the simulator       default (8 ports, 64 rows)      1, 2       14 passed, 0 failed
the simulator       4 ports, 16 rows                1          14 passed, 0 failed
==================  ==============================  =========  ======================

After the change of the close at the deadline and the ``drn_rd_down`` output,
only seed 1 at the default size was run again (13 passed, 0 failed). After
the close before the ready, the pick held back for a new view, the rebase at
a late ready and the held-first-beat case, seeds 1, 2 and 3 at the default
size were run (15 passed, 0 failed each). In held_first_beat with seed 1 the
beat was taken at 3,664 ns, the close acknowledged at 4,277 ns, the next
first beat left at 4,304 ns and 5 frames started before the deadline. Mutant ``m34``, which keeps the old
projection at such an acknowledge, sends none and fails the case.

After the hold for a pending wire time, the empty rounds in one pick and the
uplink's dispatch held for the read behind it in the model, seeds 1, 2 and 3
at the default size and seed 1 at 4 ports and 16 rows were run (18 passed, 0
failed each). The longest drain start in drain_start_deficit is 18 to 20
cycles (31 in seed 1 with the selection before these changes). With that
selection priority_order and the first phase of wdrr_equal fail in seed 1
(first beats of classes 7, 7, 6, 6, 7, 7, and 78.5 against 235.1 rounds). The model change lowers the lowest backlogged slot of utilization
to between 95.1% and 97.0% over these seeds, with the selection before these
changes as well, because a dispatch now waits for a read of three or four
cycles. Before it, a dispatch passed such a read and the uplink then saw no
frame behind the head, which served a lower class while the top level was
backlogged.

In seed 1 at the default size the lowest utilization of a backlogged slot is
98.2% with at most 300 ns unused at the tail (one maximum frame is 739 ns),
the longest drain start is 19 cycles, the WDRR byte ratio is 3.01 for quanta
in ratio 3 and the packet-path ratio is 2.04 for quanta in ratio 2.

Cycles between 64-byte first beats in seed 1 (line rate is 3.23):

===========================================  ===========  =================  ====================
queue-manager model                          uplink,      packet path,       packet path,
                                             one VOQ      one VOQ            eight rows
===========================================  ===========  =================  ====================
accepted at once, reads of two cycles        3.00         3.00               not run
accepted at once, reads of two to four       3.63         3.25               3.00
bank waits, reads of two to four             4.62         not run            3.05
output's phase, reads of two cycles          4.00         not run            not run
output's phase, bank waits                   not run      not run            3.04
two classes, quantum 512, at once            not run      not run            3.99
===========================================  ===========  =================  ====================

Over eight rows of two classes with a 512-byte quantum, accepted at once with
reads of two to four cycles, the packet path dispatches and starts one
64-byte frame every 3.00 cycles. Before a turn ended at the dispatch that
leaves less than a minimum frame, the same case gave 4.00 cycles between first
beats (3.99 between dispatches), because every turn end cost a probe that
found the deficit short and then a cycle for each class passed over before
the next probe.

Top-level runs in the simulator (``make test-one RUN=top.<name>.sim``) with a
dispatch taken in any cycle, the start permission moved on in the cycle
after a start and a class just dispatched holding nothing back when its
``next`` is low:

=====================  ======  ==================================================
run                    result  measured
=====================  ======  ==================================================
rate_line64            PASS    100.04% of line rate on every uplink (80.6% with
                               dispatch turns every other cycle)
rate_line65            PASS    100.00% of line rate
rate_slot64            PASS    lowest backlogged window 100.0% (82.3% before)
p12_c32k_line65        PASS    100.11% on uplink 0 (93.9% with the class wait
                               after every dispatch)
p16_line65             PASS
rate_packet64          PASS    packet path at 106.67% of line rate
rate_packet64_voq      PASS    packet path at 107.51% from one VOQ
uniform                FAIL    one window at 94.5%, tail waste at most 549 ns
backpressure           FAIL    two windows at 89.4% and 85.9%
sched_util             PASS    lowest window 98.9%, tail waste at most 231 ns
sched_drain_start      PASS    drain start at most 20 cycles
=====================  ======  ==================================================

The unit testbench was run again at seed 1 at the default size after these
changes (15 passed, 0 failed).

Before these changes, after the packet path's turn end was taken from flops,
``rate_packet64`` gave 106.65%, ``rate_packet64_voq`` 107.51% from one VOQ,
and ``rate_packet_bound``, ``sched_handback``, ``starve`` and ``smoke``
passed. In ``drain.seed1.sim`` the packet-path figures of the table above did
not change, and the packet path took 113 late turn ends.

Mutations were used before the head-ready changes to check that the
testbench can fail: a start lead of 0 ns and of 4 ns, uplink fences removed,
duplicate rows not resolved and the reselect close removed are each reported
by at least one scenario. A handback window computed with the wrong sign
stops the packet path from serving the row at all, and handback reports it.
Without the 32 ns lead a packet-path frame of the row starts 2 ns after the
handback began, which handback also reports. Clearing the deficit whenever
the ``next`` fields are low is not reported, it only moves the WDRR byte
ratio to 3.14, inside the 5% tolerance. Setting a list entry invalid at its
push, so that the fences no longer see the frames an output holds, is not
reported in seed 1. These mutations have not been repeated since.

With that change ``drain.seed1.vl`` passes (18 passed, 0 failed), and
rotate_fence alone passes seeds 1 to 70 in the simulator.

Not covered here: a change of ``TIME_PER_BYTE`` while frames are queued,
schedule starts with ``EPOCH`` already passed, ``PRESELECT_NS`` below 32 ns
and the 16-port build.

Timing
------

Synthesis of the unit alone at the slow corner, before placement, with the
unit constraints of ``syn/unit.sdc``, which now give every data input 40% of
the period (``make synth-unit UNIT=htm_drain SYN_THREADS=2``):

=====================================  ==========  ==========  =====================================
run                                    worst       total       worst endpoint
=====================================  ==========  ==========  =====================================
before these changes                   -345.5 ps   -146.2 ns   ``lst_pend_count`` of an uplink list
after                                  -170.9 ps   -8.9 ns     ``pkt_deficit_q`` of the packet path
the same source again                  -180.1 ps   -18.6 ns    ``pkt_deficit_q`` of the packet path
packet path, low subtracts as prefix   -49.3 ps    -0.1 ns     ``pkt_row_pick_q`` of the packet path
adders
packet path, row search as a tree      -74.3 ps    -3.1 ns     ``pkt_deficit_q`` of the packet path
packet path, turn end at the last      -184.9 ps   -2.8 ns     ``pkt_view_row`` of the packet path
dispatch
the same source again, 3 threads       -169.3 ps   -10.8 ns    ``pkt_view_row`` of the packet path
packet path, turn end known from       -2.3 ps     -0.01 ns    ``room_busy_q`` of an uplink
flops, 3 threads
=====================================  ==========  ==========  =====================================

The unit still misses 480 MHz. The synthesis of the second row, with every
failing endpoint listed, gave these groups:

============================  ==========  ==================================================
endpoints                     worst       path
============================  ==========  ==================================================
``pkt_deficit_q``             -171 ps     view length to the deficit, 14-bit subtract
``hb_target_q``               -102 ps     next slot start to the handback target
``lst_pend_count``            -86 ps      pending wire time, 28-bit add from flops
``xfer_room_now_q``, busy     -84 ps      room less the dispatched wire time
``lst_oldest_wire``           -75 ps      ``rd_drn_start`` selecting the next oldest entry
``lst_oldest_latest``         -40 ps      the same for the latest start
``room_busy_q``               -37 ps      rebase of the projection
``sel_turn_ok_q``             -5 ps       view length against deficit plus quantum
============================  ==========  ==================================================

The last three rows were made with the unit's other parts unchanged. In the
packet path the low subtracts of the deficit and of the renewed deficit were
written subtracts, which became ripple chains of 15 full adders behind the
view's length. They are now the prefix adders that gave only the fits
before, and their carries give the borrows into the high bits. Of the
packet path, the deficit write led by 3 ps in the first of those runs, when
the row round robin was the worst (-49 ps), a search that kept the last
match and so became a chain through all 64 rows. That search is now a tree
of pairs. In the last run the deficit is the worst endpoint again, at
-74 ps, with three full adders left on its path and most of the time in the
fan-out of the dispatch decision to the eight deficits. The uplinks' worst
endpoint in these runs moved between -158 ps and -18 ps with their source
unchanged.

The turn end at the last dispatch adds a third compare of the view's length
and a choice between two classes to the look, which now steers the next probe
row, the class and the turn. In its first run the quantum of the next class
was added in the look, and ``pkt_deficit_q`` was at -110.5 ps behind the
registered class pick and an 18-bit add. Three changes followed, each
synthesized once: the quantum is added in the cycle after the turn end
(-232.1 ps, the dispatch decision to the deficits), the deficit after a
dispatch and the row pointer after a probe are written a cycle late from
registers (-256.2 ps, the turn end to ``pkt_view_row``), and the probe row
and the turn end are selected by the three compares last (-184.9 ps, the
row above). In every run the path starts at the view's length, at 40% of the
cycle, and about 0.8 ns of gates lie between the compares and the probe row.
The spread between runs is of the size of these changes. Registering the
view's lengths would take the look off these paths at the cost of a cycle per
probe, unless the probe of the next row is named before the look.

The last row is the present source. The probe row and the class no longer
depend on the view's length, which now reaches only the dispatch, the deficit
update and the late turn-end flag. The packet path's worst endpoint there is
+85.7 ps, ``renew_high_less_q``, behind the class register, the deficit
multiplexer and the 18-bit add of the quantum, all from flops. The rest of
the unit misses by 2.3 ps at the rebase room of an uplink, with 9.3 ps of
total negative slack, and the run before it, on the source before this
change, had an uplink list's ``lst_pend_count`` at -113.3 ps. Both runs took
about 2.3 GB of memory and under 2.5 minutes with 3 threads
(``/usr/bin/time -v make synth-unit UNIT=htm_drain SYN_THREADS=3``).

The selection, fit check, wire time and starvation scan now meet the clock.
Synthesis builds every add and compare here as a chain of full adders of
about 55 ps a bit, also where the source writes out a prefix tree, so what
helped was to keep late inputs away from wide carries: both cached wire
times are compared with the rooms ahead of the view, the start permission
uses a registered margin and three bits of the live timebase, deficits are
split at the length's width with the high bits less one from flops, and
push, start and pop reach the pending count through registers. Results move
by up to about 170 ps between builds of nearly the same source (an earlier
build had ``pkt_deficit_q`` at -1 ps). The next steps would be to register
the view's lengths in the packet path's look, to keep the pending count in
carry-save form, and to read both candidates of the oldest entry from flops.
Synthesis has not been run since the close before the ready, the pick after
a new view and the rebase at a late ready were added. They add terms from
flops to the pick enable and one 34-bit add from flops into the rebase room.

Synthesis was run again on the source with a search for empty rounds and
the wire time in three stages (``make synth-unit UNIT=htm_drain
SYN_THREADS=2``, 3 minutes 40 seconds, 1.9 GB). The worst endpoint is
``second_latest_q`` of an uplink at -155.1 ps, with -7.0 ns of total negative
slack, against -152.7 ps (``top_rest_q``) and -9.6 ns for the source before
with the wire time in seven stages. Timed as written with the wide nets
ideal, the wire time paths keep these slacks:

================================  ==========  ====================================
endpoint                          slack       path
================================  ==========  ====================================
``mul_len_s0``                    +19.6 ps    view length, cache compare, length
                                              select
``mul_sum_s1``, ``mul_carry_s1``  +833.5 ps   digit look-up and three full-adder
                                              levels
``wc_wire_q``                     +66.6 ps    carry select of the final add and
                                              the way select
``ovh_product_q``                 +70.7 ps    28-bit add of the offset from flops
================================  ==========  ====================================

The unit has 52,990 flops, 15,228 fewer than with seven stages, because each
class keeps two words of 40 bits where the multiply held about 330 bits.

The selection now keeps needs in place of that search (Selection). We timed
the unit as written with the wide nets ideal and took the worst endpoint
inside the selection, for both sources on one day (``make synth-unit
UNIT=htm_drain SYN_THREADS=2``, about 3 minutes and 2.4 GB):

=====================  ==========  ==========  =========  ===============================
source                 unit worst  unit total  selection  selection's worst endpoint
=====================  ==========  ==========  =========  ===============================
search for empty       -142.7 ps   -18.9 ns    -69.5 ps   ``sel_deficit_q``, 127 failing
rounds                                                    endpoints
needs                  -178.6 ps   -19.9 ns    -50.8 ps   ``disp_wire_q``, 54 failing
                                                          endpoints
=====================  ==========  ==========  =========  ===============================

Both unit worst endpoints are ``second_latest_q`` of an uplink, outside the
selection. The selection alone meets the clock with 8.9 ps to spare, with 40%
of the period on its inputs. Three changes brought its paths in. The view's
length meets the deficit plus 0 to 4 quanta in compares alone, and the left
of a head is formed a cycle later from registers. The decisions of a pick
(the sender's deficit, its head and two flags a class for the quanta given)
are registered and applied in the next cycle, so the pick reaches no enable of
the class state. The divider's start loads its inputs and phase only.

The unit grew from 54,123 to 71,847 flops and from 302,251 to 398,727 cells.
Per class of an uplink the needs add the five sums of 20 bits and their
multiples of the quantum, the divider, the pair and the count of given
quanta, about 280 flops.

With the last sender's need by multiply, the unit's worst endpoint was
``need_q`` of an uplink, behind the registered X - 1, the multiply and the
shift. We then registered the need before it reaches the pair and the quanta
given (Selection) and synthesized the unit again (``make synth-unit
UNIT=htm_drain``, about 2.5 minutes and 3.8 GB):

==================================  ==========  ==========  =====================================
source                              unit worst  unit total  worst endpoint
==================================  ==========  ==========  =====================================
need applied in the pick's cycle    -191.4 ps   -144.9 ns   ``need_q``, from ``rr_dividend_q``
need applied from a register        -168.4 ps   -31.1 ns    ``fast_sum_q``, from ``big_need_q``
the same, a copy of the need for    -152.0 ps   -24.7 ns    ``rr_high_q``, from ``rr_triple_q``
the gives and the pair
==================================  ==========  ==========  =====================================

The second row shows the left's multiply reaching the sender's sums through
the pick's deficit once the registered need also fed the gives, so the gives
and the pair take their own copy. The worst path of the selection is now the
limit of the last sender against a class, where the registered quantum and
its triple drive the rows of all eight limit multipliers (fan-out 32, about
540 ps before the first row). Eight copies of the same register are merged
into one by synthesis, and a copy that holds while the pointer is at its own
class put the pointer's decode on the pick's path (-218.8 ps at
``give_more_q``). Copies loaded from a registered one-hot of the next
pointer would avoid both.

Boundary notes
--------------

* ``drn_rd_down`` is high in the cycle after ``circuit_down``, which is the
  cycle in which the drain's own registered down is seen.
* An uplink can raise ``drn_close_req`` without ``drn_close_trunc`` before its
  ``circuit_ready``, when a frame dispatched for the slot no longer fits. No
  frame is in progress then, and ``htm_rd`` and ``htm_qm`` treat it as any
  other close.
* The drain reads a head's length only when ``head_ready`` is high, and it
  takes ``next_valid`` to mean that the frame behind the head is held in the
  table, so that it is ready as soon as a dispatch makes it the head.
* ``htm_qm`` takes a dispatch in any cycle unless the output's previous
  frame-link fetch waits for its bank. One VOQ then keeps one dispatch every
  three cycles as long as each fetch waits at most one cycle at its bank
  (round trip under Selection). The drain's own path from the view to a
  dispatch is two cycles.
* ``drn_close_trunc`` is also raised without ``drn_close_req`` for one cycle
  after ``circuit_down``. This widens its meaning in the microarchitecture
  note, where it is only given with the close.
* A first beat loaded in the cycle of ``circuit_down`` is offered in the next
  cycle, which is D of the interface specification. The rule that no first
  beat is offered from D on cannot be met there, because the start
  permission and the egress register are flops and only a combinational path
  from ``circuit_down`` to the load in ``htm_rd`` could stop that beat. No
  first beat is offered from D+1 on, and the frame is truncated by its next
  beat.
* The close at the deadline waits for a dispatch in flight to be accepted.
  The fit check raises no dispatch in the last 56 ns before the deadline
  (``DISPATCH_NS`` and ``START_LAG_NS``), and ``htm_qm`` accepts a dispatch
  within ``NUM_OUTPUTS`` cycles of being raised, at most 17 cycles (35.4 ns)
  at 16 ports. The close therefore never waits past the deadline.
* With ``PRIO`` at its reset values every class has a level of its own, so
  the order of service on an uplink is fixed. A slot can then end with up to
  one maximum frame unused because the next head in line does not fit. In
  3 us slots with 9,216-byte frames that is up to a quarter of the window,
  and the top-level target of 95% of line rate over every backlogged slot
  cannot be met in every slot by any order that the specification allows.
