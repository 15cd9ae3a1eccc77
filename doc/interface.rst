Hartland-TM interface specification
===================================

Hartland-TM is a shared-buffer traffic manager for a hybrid optical-circuit
top-of-rack switch. Frames arrive on ``NUM_PORTS`` ingress ports, wait in one
of ``NUM_DESTS`` x 8 virtual output queues (VOQs), and leave on the uplink whose
optical circuit reaches their destination rack in the current slot of a
schedule, or on the packet-path port toward the electrical switch when they
waited too long. This document is what is seen at the ports and registers of
``htm_top``. It is written so that the reference model and the tests can be
built from it alone.

Parameters
----------

=============  =========  ===================  ===============================================
parameter      default    legal values         meaning
=============  =========  ===================  ===============================================
NUM_PORTS      8          4 to 16              ingress ports, and also uplinks
NUM_DESTS      64         16 to 128, power 2   destination racks (VOQ rows)
NUM_CELLS      32768      4096 to 32768, pow2  64-byte buffer cells
NUM_BANKS      derived    power of 2           the larger of 16 and the power of two at or
                                               above 2 x NUM_PORTS
=============  =========  ===================  ===============================================

Derived widths used below: ``DEST_W`` is the larger of 6 and log2(NUM_DESTS),
``PORT_W`` is log2(NUM_PORTS) and ``ROW_W`` is log2(NUM_DESTS). A VOQ is named
by ``{row, class}`` with row the frame's destination and class its traffic
class. There are 8 classes.

Clock and reset
---------------

Every port is synchronous to ``clk``, one core clock near 480 MHz. There is no
other clock domain, so the reset below is the block's only reset.

``rst_n`` is active low. Its assertion acts asynchronously. Its release is
synchronized inside the block, so the block leaves reset on the second rising
edge of ``clk`` at which ``rst_n`` is sampled high. We call the cycles from the
assertion of ``rst_n`` until then the reset period. During the reset period:

* every ``s_axis_tready``, ``m_axis_tvalid`` and ``pkt_axis_tvalid`` is low,
* ``pfc_xoff`` and ``pfc_quanta`` are zero and ``irq`` is low,
* ``PREADY`` is low, so no APB transfer completes,
* ``circuit_ready`` and ``circuit_down`` are ignored.

``m_axis_tready`` and ``pkt_axis_tready`` may take any value in the reset
period.

No port accepts a transfer in the reset period. In the first cycle after it
every port works normally: ``s_axis_tready`` is high and an APB access
completes with zero wait states. After any reset, whether at power-up or in
the middle of traffic, the block is in this state:

* every VOQ is empty, and the free-cell count (register ``FREE_CELLS``) is
  NUM_CELLS,
* every register, shadow table and active table holds its reset value, no
  commit is pending and no schedule is running,
* every counter is zero and no XOFF is asserted,
* frames that were in progress on any port are lost without being counted.

The buffer RAMs are not cleared and need not be. Nothing in the block relies
on the initial value of any storage element.

Ports
-----

========================  ======================  =====  ===================================================
port                      width                   dir    meaning
========================  ======================  =====  ===================================================
clk                       1                       in     core clock
rst_n                     1                       in     asynchronous active-low reset
s_axis_tdata              NUM_PORTS x 256         in     ingress data, port p in bits [256p+255:256p]
s_axis_tkeep              NUM_PORTS x 32          in     ingress byte enables
s_axis_tlast              NUM_PORTS               in     last beat of a frame
s_axis_tuser              NUM_PORTS x (4+DEST_W)  in     {error, destination, class}, see below
s_axis_tvalid             NUM_PORTS               in     beat valid
s_axis_tready             NUM_PORTS               out    high whenever the block is out of reset
m_axis_tdata              NUM_PORTS x 256         out    uplink data
m_axis_tkeep              NUM_PORTS x 32          out    uplink byte enables
m_axis_tlast              NUM_PORTS               out    last beat of a frame
m_axis_tuser              NUM_PORTS x TUO         out    {error marker, source port, destination, class}
m_axis_tvalid             NUM_PORTS               out    beat valid
m_axis_tready             NUM_PORTS               in     uplink sink ready
pkt_axis_tdata            256                     out    packet-path data
pkt_axis_tkeep            32                      out    packet-path byte enables
pkt_axis_tlast            1                       out    last beat of a frame
pkt_axis_tuser            TUO                     out    as ``m_axis_tuser``
pkt_axis_tvalid           1                       out    beat valid
pkt_axis_tready           1                       in     packet-path sink ready
circuit_ready             NUM_PORTS               in     one-cycle pulse, circuit of uplink u is up
circuit_down              NUM_PORTS               in     one-cycle pulse, circuit of uplink u is lost
timebase_ns               64                      in     nanosecond time
pfc_xoff                  NUM_PORTS x 8           out    XOFF per ingress port and class
pfc_quanta                NUM_PORTS x 8 x 16      out    pause quanta per port and class
irq                       1                       out    level, any enabled bit of ``ERR_STATUS``
PSEL, PENABLE, PWRITE     1 each                  in     APB4
PADDR                     16                      in     byte address, bits [1:0] ignored
PWDATA                    32                      in
PSTRB                     4                       in     byte enables of a write
PPROT                     3                       in     ignored
PRDATA                    32                      out
PREADY                    1                       out
PSLVERR                   1                       out
========================  ======================  =====  ===================================================

``TUO`` is 4 + PORT_W + DEST_W. Vectors of several ports are packed with port
0 in the least significant position, and ``pfc_quanta`` of port p and class c
sits at bits [128p+16c+15 : 128p+16c]. The tuser fields are packed with the
class in the low bits: ingress ``{error, destination, class}`` and egress
``{error marker, source port, destination, class}``.

Ingress ports
-------------

Each ingress port is an AXI4-Stream slave with 256-bit beats. A frame is a run
of beats ending with ``tlast``. Every beat but the last carries 32 bytes
(``tkeep`` all ones). The last beat's ``tkeep`` is contiguous from byte 0, and
bytes are numbered from bit 0 upward. The frame length is the number of bytes
the frame carries. The block assumes this packing and does not check it.

The class and destination are taken from ``tuser`` on the first beat of the
frame. The error bit is taken from ``tuser`` on the beat with ``tlast``.

``s_axis_tready`` is high in every cycle outside the reset period. The ingress
takes one beat a cycle on every port indefinitely and never applies
backpressure. A frame the block cannot keep is discarded and counted, never
stalled.

A frame is discarded for exactly one of the reasons below, and the counter of
that reason for its ingress port increments once. Where several apply, the
reason counted is the first to occur in the frame. Within one beat the order
is the order of the table.

===================  ===========================================================================
reason               condition
===================  ===========================================================================
DROP_DEST            destination at or above NUM_DESTS (first beat)
DROP_LOSSY_SOP       lossy class, refused by the dynamic threshold at the first cell
DROP_HEADROOM        lossless class, a cell finds its headroom exhausted
DROP_LOSSY_MID       lossy class, a later cell finds the free shared pool empty
DROP_NOBUF           a cell finds no free buffer cell in time
DROP_OVERSIZE        the frame passes 9,216 bytes
DROP_ERROR           error bit set on the last beat
DROP_RUNT            fewer than 64 bytes at the last beat
===================  ===========================================================================

A discarded frame's beats are still accepted until ``tlast``. The cells it had
stored are returned to the free pool in the order they were stored, and each
stays charged until it is back (see Admission and flow control). A frame that
is not discarded is *enqueued*: ``RX_FRAMES`` and ``RX_BYTES`` of its port
count it.

A cell is stored when it reaches the head of its port's cell queue, which
holds 15 cells and frame-end markers, unless it has to wait. In every cycle a
port may write the two banks of the pair it owns in that cycle, and also the
two banks of one pair that another port owns and leaves unused in that cycle
and that is lent to it. The ownership rotates (see "Hartland-TM
microarchitecture", section "htm_ing and htm_buf"). A port passes its own
pair over when, two cycles before, that pair held more than 1/8 fewer free
cells than the average over pairs, the port's cell queue held fewer than 8
entries and its frame in progress had been open for fewer than 256 cycles. A
pair is lent only when its owner cannot have a cell to store in that cycle or
passes the pair over. It is lent to a port that could not use its own pair,
or whose own pair held clearly fewer free cells than the average, two cycles
before. A port uses its own pair whenever that pair can take its cell and is
neither lent nor passed over, except that it may take a lent pair instead. A
cell waits only while one of these holds:

* its port passes its own pair over and no pair lent to it can take the cell,
* no bank open to its port in that cycle has a free cell that is not held
  back for an urgent read (for a lossy cell, a free cell above the lossy floor,
  see Admission and flow control),
* the queue manager has held off the port's cell links or enqueues until 8
  links or 4 frame ends wait.

A frame none of whose cells waits is enqueued no later than 64 cycles after
its last beat.

A good frame is discarded with DROP_NOBUF in exactly two cases:

* one of its cells waits while its port's cell queue is full,
* its last cell has not been stored 376 cycles after its first cell was
  written to the buffer. This bounds the time a frame can hold its cells
  undecided, and comes into play only when ``tvalid`` falls for long inside a
  frame or a cell waits for long. A frame of 9,216 bytes sent at one beat a
  cycle stores its last cell about 286 cycles after its first.

Lossy cells never take the last ``LOSSY_FLOOR`` cells of a bank, and at reset
``LOSSY_FLOOR`` spreads the headroom reserve of every port over the banks. A
port that cannot use its own pair borrows an unused one, and the cell log that
returns discarded cells never makes a cell wait. So a lossless frame within
its headroom is not discarded with DROP_NOBUF because of lossy traffic or of
discards. Passing low pairs over keeps the free cells spread over the pairs
while every port is busy, so such a frame is not discarded with DROP_NOBUF
because of where earlier cells were stored either, lossy or lossless. It can
still be if the queue manager holds the port off.

The cells a discarded frame had stored are returned to the free pool by its
port exactly 384 cycles after each was written (see Admission and flow
control). Because the last cell of an errored frame or a runt is not stored, a
port stores at most one cell every two beats of frames that it then discards.
This rate, half a cell a cycle, is reached by long frames (a 9,216-byte frame
with the error bit stores 143 cells in 288 beats). A 65-byte frame with the
error bit stores one cell in three beats.

Egress ports
------------

Each uplink and the packet-path port is an AXI4-Stream master with the same
packing as the ingress. A frame leaves with the bytes it arrived with, in
order, one frame at a time on each port. ``tvalid`` may fall between two beats
of a frame when the read path is late. ``tdata`` and ``tkeep`` are not defined
while ``tvalid`` is low. ``tuser`` is constant over the beats of
a frame except for the error marker, which is set only on the last beat of a
truncated frame. The destination and class fields are the frame's own, and the
source port is its ingress port.

A truncated frame ends with a beat that has ``tlast`` and the error marker set.
The bytes and ``tkeep`` of that beat are not defined. Every byte before that
beat is the frame's own, from its start.

Ordering
--------

Frames of one flow, that is one (ingress port, destination, class), leave in
the order in which they arrived, across all outputs. If frame A of a flow
arrived before frame B and both leave (on any outputs), the last beat of A is
transferred before the first beat of B. A frame that is truncated is not sent
again, and a later frame of its flow may follow it.

Frames of one VOQ from different ingress ports may leave in any order. The
block keeps no order between ingress ports, because the time from a frame's
last beat to its enqueue depends on how long its cells wait for a bank.

A frame is never duplicated. Every enqueued frame leaves exactly once, in full
or truncated, unless a reset intervenes.

Schedule and slots
------------------

The schedule is a table of up to 64 slots. Slot s has a duration in ns and,
for each uplink u, an entry with a valid bit and a destination. The schedule
repeats from slot 0 after slot ``NUM_SLOTS - 1``. Slot 0 of the first cycle
begins at the epoch. Each slot ends where the next begins. Durations below
1,024 ns are taken as 1,024 ns.

The remap table maps a schedule destination d to a VOQ row, ``remap[d]``. An
uplink whose entry in the current slot is valid with destination d serves row
``remap[d]`` in that slot. If two or more valid entries of one slot resolve to
the same row, the lowest-numbered uplink serves that row and the others are
closed for that slot. Each time such a slot begins, ``DUP_ROW`` counts one
for each extra uplink and ``ERR_STATUS.DUP_ROW`` is set.

All times are values of ``timebase_ns`` as sampled by the block. The boundary
cycle of a slot is the first cycle in which ``timebase_ns`` is at or past the
end of the previous slot. ``timebase_ns`` must never decrease and must advance
by at most 4 ns a cycle. The testbench drives floor(cycle x 25 / 12).

The deadline of a slot is its end minus ``GUARD_NS``.

Circuits and uplink windows
---------------------------

``circuit_ready[u]`` and ``circuit_down[u]`` are one-cycle pulses. An event
sampled in a boundary cycle belongs to the new slot.

* Uplink u *opens* on the first ``circuit_ready[u]`` of the slot that finds a
  schedule running and its entry in the current slot valid and not closed as
  a duplicate. Every later ready pulse in the slot is ignored.
* An open uplink *closes* on ``circuit_down[u]``, at the deadline, or at the
  end of the slot. It does not open again in that slot. If the ready that
  would open it comes with a down in the same cycle, the uplink stays closed
  for the rest of the slot.
* While open, the uplink sends frames of the VOQs of its row. It selects each
  frame ahead of its first beat, and selects a frame of length L only if
  ``max(t + 48, busy_until) + wire_ns(L) <= deadline - 8``, in ns, with t
  the time of the selection. ``busy_until`` is the time of the first beat of
  the frame in progress plus the wire times of that frame and of the frames
  selected behind it. Each cycle in which that frame transfers no beat, as
  when the sink holds a beat, moves ``busy_until`` on by the advance of
  ``timebase_ns`` in that cycle. Before the first frame of the slot starts,
  ``busy_until`` counts from the slot start, or from ``circuit_ready`` if
  that is later.
* ``wire_ns(L)`` is ceil((L + ``WIRE_OVERHEAD``) x ``TIME_PER_BYTE`` / 65536).
  With the reset values this is the time of L + 20 bytes at 100 Gb/s.
* A selected frame's first beat is transferred only while the uplink is open
  and only if ``t_first + wire_ns(L) <= deadline``, with t_first the time of
  that beat. After it, the block delivers each cell of the frame to the egress
  within a bound that holds by construction: every cell was read from the
  buffer before the first beat, or is read within 2 x ``NUM_OUTPUTS`` + 3
  cycles (21 at the default build) of being the output's next read and is at
  the egress 5 cycles later.
* A frame in progress at ``circuit_down`` is truncated: its next beat ends it
  with the error marker. A frame still in progress when ``timebase_ns``
  reaches the deadline is truncated the same way. ``TRUNCATED`` of the uplink
  counts each. A beat that was already offered when ``circuit_down`` arrived,
  a first beat included, stays offered unchanged until the sink takes it, as
  AXI4-Stream requires, and the truncation comes with the beat after it.
* A frame is in progress from the cycle its first beat is offered. Let D be
  the first cycle in which ``timebase_ns`` is at or past the deadline, or the
  cycle after ``circuit_down`` is sampled. No first beat is first offered after
  D.
  A beat of a frame in progress that is first offered later than
  D + ``TRUNC_LAG`` cycles is the frame's truncating beat (``tlast`` and the
  error marker), and it is offered no later than the later of
  D + ``TRUNC_LAG`` + 1 and the cycle after the sink takes the beat that was
  offered at D + ``TRUNC_LAG``. ``TRUNC_LAG`` is 4. This is the one case in
  which a frame ends after the deadline: the sink held a beat that the block
  had already offered. A beat offered at D + ``TRUNC_LAG`` that carries
  ``tlast`` ends its frame without the error marker.
* At the close, the frames of the row that were selected but had not started
  are given back to their VOQs in their original order and leave later
  (Counters, Frames given back).

It follows that on every uplink whose sink takes every beat it is offered
before the deadline, the last beat of every frame that is not truncated is
transferred no later than the deadline of the slot in which it started.

The selection rule also keeps the last byte of every frame on the wire by the
deadline, because ``busy_until`` follows the wire time and not the bus. With
``TIME_PER_BYTE`` above its reset value the bus runs well ahead of the wire,
and an open uplink may then wait for its deadline with a head frame that would
pass the check at the first beat.

Service order on an uplink
--------------------------

Among the classes of its row that have a frame and are not fenced, an open
uplink picks by strict priority on ``PRIO`` (higher first). A class is fenced
while its VOQ is served by the packet path or while a frame that another
output took from it has not ended (Packet path). Classes of equal priority
share by weighted deficit round robin, with ``WDRR_QUANTUM`` bytes added per
round and frame bytes charged. Rounds in which no class of the level can send
take no time, so a head larger than its deficit plus one quantum does not
delay the frame that is sent next. A ``WDRR_QUANTUM`` write takes effect
within 48 cycles, and each change of a class's quantum can hold back the
frames of its level for up to 33 cycles. Over any interval in which two
classes A and B of one level stay backlogged, the bytes sent of each, over its
quantum, differ by at most 1 + L_A/Q_A + L_B/Q_B rounds, with L the largest
frame and Q the quantum of each. A class whose head frame does not meet the
selection rule (Circuits and uplink windows) is passed over and the next
candidate is tried. A class whose head's wire time is not yet known holds the
lower levels back until it is.

Targets at the top level, each measured by ``make test``:

* The first beat on an uplink leaves no more than 24 cycles after the
  ``circuit_ready`` that opened it, when its sink is ready from that
  ``circuit_ready`` on, no ``circuit_down`` comes in the window, and at the
  ready its row holds a frame that fits, whatever the sink did in earlier
  windows. A frame fits here if its last beat came at least 64 cycles before
  the ready while none of its cells waited, and it meets the selection rule
  at the ready with nothing selected before it (``t + 48 + wire_ns(L) <=
  deadline - 8``, t the time of the ready).
* A window runs from ``circuit_ready`` to the deadline. Over every window
  whose backlog exceeds that time, with no ``circuit_down`` and a sink that
  takes beats at least at line rate, the uplink carries at least 95% of line
  rate, and the time left unused at the tail of the window is at most one
  maximum frame time. The backlog is the wire time of the frames of the row
  that were waiting at the ready as above, each no longer than the window.
  The rate is the wire time of the frames that started in the window and
  were not truncated, over the time from ``circuit_ready`` to the deadline.

Packet path
-----------

A VOQ that is not empty moves to the packet path when more than its class's
``STARVE_NS`` has passed since its last service. Its last service is the
later of the last selection of one of its frames by any output and the last
time it became non-empty. A selection counts from the cycle it is made, which
can be before that frame's first beat, and still counts if the frame is given
back. Times are taken in steps of 64 ns: the VOQ moves once
floor(t / 64) - floor(t_s / 64) exceeds floor(``STARVE_NS`` / 64), with t the
present time and t_s its last service, and a scan checks each VOQ once every
8 x NUM_DESTS cycles. ``STARVE_NS`` of zero disables this for the class.

The packet-path port sends the frames of packet-path VOQs whenever its sink is
ready, with no deadline. While those VOQs hold frames and the sink is ready,
it sends at the 100 Gb/s line rate for every frame size, whether the frames
come from one VOQ or from many, with one exception. While every uplink also
carries one VOQ of 65-byte frames, one packet-path VOQ of 65-byte frames is
carried at 94.7% to 98.8% of line rate, because a fetch from it can take up to
ten cycles when three or more outputs meet at one frame-link bank. It serves
those VOQs by deficit round robin over classes with the ``WDRR_QUANTUM`` of
each class, and round robin over rows within a class, so every packet-path VOQ
is served within a bound. Rounds in which no class can send take no time, so a
head larger than its deficit plus one quantum does not delay the frame that is
sent next.

A packet-path VOQ returns to the circuit path when a slot begins in which an
uplink serves its row. The handback starts at the handback lead
(``HANDBACK_NS`` + 32 ns) before that slot's boundary, or at the COMMIT write
of a schedule that starts with that slot inside the lead, and lasts until the
end of that slot. The packet path's selected frames of that row that have not
started are then returned to their VOQs. The stop of new starts takes effect
within those 32 ns, so a first beat of the row can still come up to 32 ns
after the handback starts. Unless the handback starts at a COMMIT write, none
comes from ``HANDBACK_NS`` before the boundary on.

A COMMIT write that sets SCHEDULE while no schedule runs or waits to start
holds back the packet-path frames of every row while the handback of the rows
of slot 0 takes over. No packet-path first beat is first offered from the
second cycle after the write's setup phase to the 17th cycle after the last
cycle of its access phase. A first beat offered in the first cycle of the
access phase comes from a start taken in the setup phase.

If no uplink opens on the row in its slot, the VOQ stays on the packet path,
which serves it again from the next slot. A VOQ is never served by two
outputs at once. Before a VOQ moves from one output to another, every frame
that the first output took from it has ended.
This is what keeps the ordering rule above across a change of path.

Commits
-------

Software writes the schedule, the remap table and the thresholds into shadow
copies, then sets bits of ``COMMIT``. A commit is applied in one cycle, the
boundary cycle of a slot, or for the commits applied at once below, a cycle
shortly after the ``COMMIT`` write. The schedule and remap active copies load
at the end of that cycle. The threshold active copies load, and the
``COMMIT`` bits of the applied commits clear, at the end of the next cycle.
So a read of ``COMMIT`` whose setup phase is the cycle after the
one in which a commit is applied still shows its bit, and a shadow write whose
access phase is that cycle is refused.

* If no schedule is running, a pending schedule commit starts the schedule.
  Slot 0 begins at ``EPOCH`` if that is at least 128 ns after the ``COMMIT``
  write, and otherwise no later than 128 ns after the write. The active
  ``EPOCH`` reads back the actual start. The schedule commit is applied in the
  boundary cycle of slot 0. Pending remap and threshold commits are applied at
  once when no schedule is running, also while a committed schedule waits for
  slot 0, and so is a schedule commit with ``NUM_SLOTS`` of zero while no
  schedule is running or waiting. Such commits are applied in the cycle after
  the access phase of the ``COMMIT`` write, or up to two cycles later if a
  commit of the same table was applied in one of the two cycles before that
  access phase.
* If a schedule is running, pending commits are applied at the first boundary
  that is at least the commit lead after the ``COMMIT`` write completes. The
  commit lead is the largest of 64 ns, ``PRESELECT_NS`` and the handback lead
  (``HANDBACK_NS`` + 32 ns). A boundary is decided at its decision point, the
  boundary less the commit lead in force when that point is passed, and takes
  every commit whose ``COMMIT`` write completed no later than that point. A
  change of ``PRESELECT_NS`` or ``HANDBACK_NS`` therefore moves the decision
  point of every boundary not yet decided. A ``COMMIT`` write less than 16
  cycles after a write to either register may be applied one boundary earlier
  or later than this rule gives. A schedule commit starts the new table at its
  slot 0 at that boundary, and the active ``EPOCH`` reads back that boundary's
  time.
* A schedule committed with ``NUM_SLOTS`` of zero stops the schedule at that
  boundary. Every uplink closes.
* ``circuit_ready`` in the boundary cycle of a commit belongs to the new slot
  of the new table.

After a schedule commit is applied, the block copies the new active schedule
into the shadow, so that the shadow reads back as the live table. An access to
a schedule shadow entry, or a ``COMMIT`` write, that arrives during the copy
waits with ``PREADY`` low until the copy has ended, at most
``SCHED_COPY_CYCLES`` = 80 cycles after the boundary cycle. Every other APB
access completes with zero wait states.

A write to a shadow entry whose commit is pending is refused with
``PSLVERR`` and changes nothing. A threshold commit is refused with
``PSLVERR`` when its reservations leave less than ``MIN_SHARED`` cells in the
shared pool, and ``ERR_STATUS.THR_REFUSED`` is set.

``COMMITS`` counts the cycles in which commits are applied, that is in which
one or more active tables start to load. Their ``COMMIT`` bits clear one cycle
later, as above. Commits applied in the same cycle count once. The count
therefore follows what software sees change in the active registers. With a
schedule running, every commit pending at its boundary is applied there and
counts once together. With no schedule running, a ``COMMIT`` write that sets
``SCHEDULE`` and ``REMAP``, with ``NUM_SLOTS`` above zero, counts two: one for
the remap, applied at once, and one for the schedule when slot 0 begins. With
``NUM_SLOTS`` of zero the same write counts one, because both are applied at
once.

Admission and flow control
--------------------------

Every cell stored is charged to its (ingress port, class) and refunded when it
is freed. A lossless class has two counts per port: shared and headroom.

The shared pool is NUM_CELLS minus the reservations, where the reservations
are NUM_PORTS x the sum of ``HEADROOM`` over lossless classes. It saturates at
zero. The free shared pool is the shared pool minus every shared charge, also
saturating at zero.

* A frame of a lossy class is admitted at its first cell if the port and
  class's count is below alpha times the free shared pool, alpha being
  2^(``ALPHA``-4). Each later cell needs a free shared pool above zero.
* A cell of a lossless class is charged to the shared count when the port and
  class's XOFF is not asserted, its shared count is below ``XOFF_THR`` and the
  free shared pool is above zero. Otherwise it is charged to headroom while the
  headroom count is below ``HEADROOM``. Otherwise its frame is discarded
  (``DROP_HEADROOM``, and ``ERR_STATUS.HEADROOM`` is set).
* A free refunds the headroom count first, then the shared count.
* XOFF of (port, lossless class) is asserted when its shared count reaches
  ``XOFF_THR``, or the free shared pool falls below ``SHARED_FLOOR``. It is
  asserted no more than 8 cycles after the cell write that crosses. It is
  released when the sum of its counts is below ``XON_THR``, its headroom count
  is zero and the free shared pool is at or above ``SHARED_FLOOR``, no more
  than 8 cycles after the refund that meets the last of these conditions.
* A threshold commit that makes a class lossy releases the XOFF of that class
  on every port at once, whatever its counts. ``pfc_xoff`` falls in the ninth
  cycle after the cycle in which the commit is applied (see Commits).
* ``pfc_xoff[8p+c]`` is the XOFF of (p, c). ``pfc_quanta`` of (p, c) is the
  class's ``PAUSE_QUANTA`` while XOFF is asserted and zero otherwise.

A cell is charged in the cycle it is written to the buffer. It is refunded in
the cycle its index is back on a free list, never earlier, so cells on their
way back stay charged and the free shared pool never counts a cell that cannot
be handed out. A cell that left on an output is back a few cycles after the
read path frees it. A stored cell of a discarded frame is back, and refunded,
exactly 384 cycles after the cycle in which it was written, whatever the other
ports and outputs do, so a port returns cells exactly as fast as it wrote them.

A lossy cell is stored in a bank only while that bank holds more than
``LOSSY_FLOOR`` free cells, so it never takes the bank's last ``LOSSY_FLOOR``
cells. The block judges this from a free count up to 3 cycles old with a
margin for the cells taken since, so it may treat a bank that holds up to
``LOSSY_FLOOR`` + 3 free cells as being at the floor. A lossy frame whose
next cell finds no bank above the floor in the pairs open to its port in the
cycle it is handled (its owned pair, unless lent or passed over, and a pair lent to it) is
discarded like a frame that finds the free shared pool empty, with
DROP_LOSSY_SOP at its first cell and DROP_LOSSY_MID at a later one.

The admission status lags the charges by 3 cycles and the refunds by 7
cycles: a charge or refund in cycle t is seen by every admission decision from
cycle t + 3 or t + 7 on. To keep the charge lag from taking cells that belong
to headroom, the block treats the free shared pool as empty while it holds
fewer than 4 x NUM_PORTS cells, so lossy frames may be refused slightly
earlier than the rules above say. The refund lag only makes the pool look
smaller.

The MAC contract is that after XOFF a MAC may start frames for 1 microsecond
and then finishes the frame in progress. In the default build the reset
headroom covers this at any frame size, so a lossless frame is never discarded
for lack of headroom under that contract. Smaller builds reserve at most half
the buffer for headroom, so they cover a shorter MAC delay: the headroom must
hold one maximum frame (144 cells) plus what a MAC sends in its delay, 0.294
cells a ns at the worst packing. At 4,096 cells and 4 ports the reset headroom
of 256 cells covers a delay of about 300 ns. At 4,096 cells and 16 ports it is
64 cells, less than one maximum frame, so such a build cannot keep lossless
frames of maximum size.

Register map
------------

APB accesses complete with zero wait states, except during the schedule copy
after a commit (see Commits). Registers are 32 bits. A write
applies the byte lanes enabled by ``PSTRB``. ``PSLVERR`` is returned, and
nothing changes, for an unmapped address, a write to a read-only register, a
write to a shadow entry whose commit is pending, and a refused threshold
commit. Reads of unmapped addresses return zero with ``PSLVERR``.
``ERR_STATUS.APB`` is set on every ``PSLVERR``.

Access types: RW read-write, RO read-only, SH shadow (read-write, loaded into
the active copy at a commit), W1C write one to clear, W1S write one to set.
Bits outside the fields of a register read as zero, and writes to them are
ignored.

Global registers
~~~~~~~~~~~~~~~~

======  ================  ======  ============  ===================================================
offset  name              access  reset         fields
======  ================  ======  ============  ===================================================
0x0000  ID                RO      0x48544D31    block identifier
0x0004  CONFIG            RO      from params   [4:0] NUM_PORTS, [15:8] NUM_DESTS-1,
                                                [19:16] log2 NUM_CELLS, [25:20] NUM_BANKS
0x0008  CTRL              RW      0             [0] COUNTER_CLEAR, reads 0 (self-clearing)
0x000C  STATUS            RO      0             [0] RUNNING, [13:8] current slot
0x0010  COMMIT            W1S     0             [0] SCHEDULE, [1] REMAP, [2] THRESHOLDS,
                                                reads the pending bits
0x0014  ERR_STATUS        W1C     0             [0] DUP_ROW, [1] THR_REFUSED, [2] HEADROOM,
                                                [3] APB
0x0018  ERR_ENABLE        RW      0             same bits, enable for ``irq``
0x001C  FREE_CELLS        RO      NUM_CELLS     cells in the free pool
0x0020  EPOCH_LO          SH      0             [31:0] epoch bits [31:0], ns
0x0024  EPOCH_HI          SH      0             [31:0] epoch bits [63:32]
0x0028  GUARD_NS          SH      100           [31:0] guard, ns
0x002C  NUM_SLOTS         SH      0             [6:0] slots in the schedule, 0 to 64
0x0030  TIME_PER_BYTE     RW      5243          [23:0] wire time of a byte, 2^-16 ns
0x0034  WIRE_OVERHEAD     RW      20            [7:0] bytes added to each frame
0x0038  PRESELECT_NS      RW      256           [15:0] commit and pre-selection lead, ns,
                                                below 32 acts as 32 for pre-selection,
                                                commit lead never below 64 (Commits)
0x003C  HANDBACK_NS       RW      1024          [15:0] packet-path handback lead, ns
0x0040  SHARED_FLOOR      SH      C/128         [15:0] cells (threshold table)
0x0044  MIN_SHARED        SH      C/32          [15:0] cells (threshold table)
0x0048  LOSSY_FLOOR       RW      see below     [15:0] free cells of a bank that lossy cells
                                                never take
0x0060  EPOCH_LO_ACT      RO      0             active copies of the shadows above
0x0064  EPOCH_HI_ACT      RO      0
0x0068  GUARD_NS_ACT      RO      100
0x006C  NUM_SLOTS_ACT     RO      0
0x0070  SHARED_FLOOR_ACT  RO      C/128
0x0074  MIN_SHARED_ACT    RO      C/32
======  ================  ======  ============  ===================================================

The epoch and guard are part of the schedule commit. ``SHARED_FLOOR`` and
``MIN_SHARED`` are part of the threshold commit. ``MIN_SHARED`` is checked
against the shadow values at the ``COMMIT`` write. C is NUM_CELLS.
``LOSSY_FLOOR`` is a plain register that applies from the third cycle after
its write. Its reset value is 2 x NUM_PORTS x ``HEADROOM`` / NUM_BANKS, with
the reset ``HEADROOM`` of the per-class registers, rounded down: 480 in the
default build, 128 at 4,096 cells and 4 ports, 64 at 4,096 cells and 16
ports.

``FREE_CELLS`` no longer counts a cell from the cycle after the cycle in
which it is written, and counts it again from the second cycle after its
refund. A read returns the count as it stood in its setup phase. For a cell
of a discarded frame the count therefore rises 385 cycles after it fell.

Per-class registers
~~~~~~~~~~~~~~~~~~~

Class c has a block of plain registers at 0x0100 + 0x20 x c:

======  ================  ======  ============  ===================================================
offset  name              access  reset         fields
======  ================  ======  ============  ===================================================
+0x00   PRIO              RW      c             [2:0] strict-priority level, 7 is served first
+0x04   WDRR_QUANTUM      RW      9216          [15:0] bytes per round
+0x08   STARVE_NS         RW      0             [31:0] starvation bound in ns, 0 disables
+0x0C   PAUSE_QUANTA      RW      0xFFFF        [15:0] quanta sent with XOFF
======  ================  ======  ============  ===================================================

It has a block of threshold shadows at 0x0200 + 0x20 x c, and the active
thresholds, read-only with the same layout, at 0x0300 + 0x20 x c:

======  ================  ======  ============  ===================================================
offset  name              access  reset         fields
======  ================  ======  ============  ===================================================
+0x10   LOSSLESS          SH      c in {3, 4}   [0] class is lossless
+0x14   XOFF_THR          SH      see below     [15:0] shared cells of one port at which XOFF rises
+0x18   XON_THR           SH      see below     [15:0] cells of one port below which XOFF falls
+0x1C   ALPHA_HEADROOM    SH      see below     [3:0] ALPHA, [31:16] HEADROOM cells per port
======  ================  ======  ============  ===================================================

The words at +0x10 to +0x1C of a plain block, and at +0x00 to +0x0C of a
threshold block, are unmapped.

Reset values of the thresholds follow the buffer size: ``HEADROOM`` is the
smaller of 480 and NUM_CELLS / (4 x NUM_PORTS) (480 in the default build, 256
at 4,096 cells and 4 ports),
``XOFF_THR`` is NUM_CELLS / 32 (1024), ``XON_THR`` is three quarters of that
(768) and ``ALPHA`` is 4. The headroom of a lossy class is not reserved.

Remap table
~~~~~~~~~~~

The shadow entry of schedule destination d is at 0x0800 + 4d, and its active
copy, read-only, at 0x0A00 + 4d, for d below NUM_DESTS. Field [ROW_W-1:0] is
the row. The reset value of entry d is d. Destinations at or above NUM_DESTS
are unmapped addresses.

Schedule table
~~~~~~~~~~~~~~

Slot s (0 to 63) has its shadow at 0x4000 + 0x80 x s and its active copy,
read-only, at 0x6000 + 0x80 x s.

======  ================  ======  ======  =========================================================
offset  name              access  reset   fields
======  ================  ======  ======  =========================================================
+0x00   DURATION_NS       SH      0       [31:0] slot duration in ns
+0x04   ENTRY[u]          SH      0       at +0x04 + 4u, [31] valid, [DEST_W-1:0] destination,
                                          for u below NUM_PORTS
======  ================  ======  ======  =========================================================

An entry whose destination is at or above NUM_DESTS, which can be written
where ``DEST_W`` exceeds ``ROW_W``, is not valid whatever its valid bit.

Counters
~~~~~~~~

Counters are read-only and 32 bits wide, and wrap. Byte counters are 64 bits
wide. A read of the low word of a byte counter copies its high word into a
holding register, and a read of the high word returns the holding register, so
reading low then high is atomic. A counter increment in the cycle of a clear
is lost. A read returns the counter as it stood at the end of the setup
phase, before any increment of that cycle.
``CTRL.COUNTER_CLEAR`` clears every counter at the end of the access phase of
its write, so an access whose setup phase is the next cycle reads zero.

A counter takes its event at the second rising edge of ``clk`` after the edge
at which the event is seen at the ports or registers: the transfer of a beat,
the rise of a ``pfc_xoff`` bit, or the end of a boundary cycle or of a cycle
in which commits are applied. A read whose setup phase follows that second
edge returns the new value. ``TX_BYTES`` adds the bytes of each beat as it is
transferred, and ``TX_FRAMES`` and ``TRUNCATED`` count at the transfer of a
frame's last beat. The other counters count events inside the block and have
no fixed lag from the ports.

Ingress port p has its counters at 0x1000 + 0x40 x p:

======  ================  =============================================
offset  name              counts
======  ================  =============================================
+0x00   RX_FRAMES         frames enqueued
+0x04   RX_BYTES_LO       bytes of enqueued frames, low word
+0x08   RX_BYTES_HI       high word, from the holding register
+0x0C   DROP_ERROR        discarded frames, one counter per reason
+0x10   DROP_RUNT
+0x14   DROP_OVERSIZE
+0x18   DROP_DEST
+0x1C   DROP_LOSSY_SOP
+0x20   DROP_LOSSY_MID
+0x24   DROP_HEADROOM
+0x28   DROP_NOBUF
+0x2C   XOFF_EVENTS       cycles in which one or more XOFF bits of the
                          port rise
======  ================  =============================================

Output o, uplinks 0 to NUM_PORTS-1 and then the packet path at o = NUM_PORTS,
has its counters at 0x1800 + 0x20 x o:

======  ================  =============================================
offset  name              counts
======  ================  =============================================
+0x00   TX_FRAMES         frames whose last beat was transferred,
                          truncated ones included
+0x04   TX_BYTES_LO       bytes transferred, beat by beat, truncating
                          beat excluded
+0x08   TX_BYTES_HI
+0x0C   TRUNCATED         frames ended with the error marker
+0x10   REWOUND           frames returned to their VOQ unstarted
======  ================  =============================================

Global counters at 0x1C00: ``COMMITS`` (+0x00), ``DUP_ROW`` (+0x04) and
``STARVED`` (+0x08, VOQ moves to the packet path).

Frames given back
~~~~~~~~~~~~~~~~~

An output selects frames from its VOQs ahead of their first beats. A selected
frame whose first beat has not been offered can be given back to its VOQ,
where it keeps its place in the original order, and it leaves later.
``REWOUND`` of the output counts every frame it gives back, once each time.
An output gives frames back only at the events below, and at each one it gives
back every frame that it has selected and not started, of every VOQ. A frame
whose first beat has been offered is never given back.

* An uplink closes for the slot: at ``circuit_down`` after its ready, at the
  deadline, at the end of the slot, or when the schedule stops. This includes
  an uplink that never opened in the slot, which gives back the frames it
  selected before ``circuit_ready``. If the sink still holds a frame of the
  uplink at the close, the uplink gives back its other selected frames only
  when that frame ends, and no other output takes them meanwhile.
* The oldest frame that an uplink has selected and whose first beat has not
  been transferred can no longer start in time
  (``timebase_ns + 8 + wire_ns(L) > deadline``) for three consecutive cycles
  while the uplink is open or waits for its ready. This happens when the
  ready comes late, and when the sink holds that first beat past the fit. The
  uplink then selects again in the same slot.
* The packet path holds a selected frame that has not started of a row whose
  handback has begun. The handback of a row begins at the handback lead
  (``HANDBACK_NS`` + 32 ns) before the boundary of a slot in which an uplink
  serves the row, or earlier when that uplink starts to preselect for the
  slot. A commit decided inside the handback lead starts it for every row
  that the first slot of the commit may serve. The packet path also gives back
  the frames of other rows that it has selected and not started.

Nothing else gives a frame back, and a reset discards the selected frames
without counting them.

Requests that meet
------------------

======================================================  ==========================================
requests in the same cycle                              outcome
======================================================  ==========================================
``circuit_ready`` in a boundary cycle                   belongs to the new slot
``circuit_ready`` and ``circuit_down`` on one uplink    the uplink stays closed for the slot
``circuit_down`` in the cycle of a first beat, or the    the frame has started and is truncated
cycle before it
``COMMIT`` write in a boundary cycle                    applies at a later boundary
shadow write while its commit is pending                refused with ``PSLVERR``
two uplinks of one slot resolve to one row              lowest uplink serves, others closed
frames of two ports complete into one VOQ               order between them is free
counter increment and ``COUNTER_CLEAR``                 counter reads zero
APB read of a counter as it increments                  value before the increment
lossless and lossy cells compete for the last cells     admission rules above, lossless keeps its
                                                        headroom
======================================================  ==========================================
