Read path
=========

``htm_rd`` turns the cell read requests of every output into bank reads,
puts the returning words back in request order, frames them onto the egress
streams and frees each cell once it has left. It also answers the drain's
start permission and close.

Structure
---------

=============  ===================================================================
module         contents
=============  ===================================================================
htm_rd         output lane arbitration, bank read ports, wiring of the parts
htm_rd_bank    one per bank: push arbitration, request queue, direct reads, head
               age and hold
htm_rd_out     one per output: reorder buffer, bank candidate, word stage, output
               register, free queue, tail queue, frame state, close, truncation,
               cut record, drain and event pulses
=============  ===================================================================

Requests and the reorder buffer
-------------------------------

Each output has a reorder buffer of ``ROB_DEPTH`` (16) slots used as a ring.
A request takes the slot at the tail when it transfers, so slots are in
request order. The cell pointer and meta of a slot are kept in flops, and the
512-bit words in an ``htm_ram_1r1w`` of 16 words. ``rd_qm_req_ready`` is the
inverted top bit of the slot count, a flop, because the count never exceeds
``ROB_DEPTH``.

Each slot has a ready flag. It is set when the slot's word returns, or when
the slot is skipped without a read, and cleared when the slot leaves the head.
A slot is released from the head only after its flag is set, so a slot is
never reused while a read for it is in flight, and every slot outside the
occupied ring has a clear flag. The flag of the head and the next head pointer
are kept ahead in flops, so the release needs neither the count nor a search.

The head slot is the cell being framed. It stays in the buffer until its last
beat is loaded into the output register. Its meta is read from the slot flops
by the head pointer for the release, drops and frees.

Words leave the data RAM through a word stage of two 512-bit registers, one
for the slots of each parity. A fetch pointer reads the slots in order, at
most two ahead of the head, so the head and the slot after it can both hold
their words. The read enable and address are flops, formed a cycle ahead, and
the sink's ready only picks between two precomputed values of the flops that
count the slots read ahead. The word is loaded into its register in the cycle
after the read, and in that cycle it can also be taken straight from the RAM
output. The beat fields of the slot (byte counts of both beats, ``sop``,
``eop``, ``seq``, ``tuser`` fields and cell) are formed from the slot flops at
the read and kept beside the word, so a beat needs no field chosen by the
head pointer.

The RAM macros drive unknown data after a cycle without a read. Every beat
therefore comes either from the RAM output in the cycle after a read of the
head slot, or from the word register that such a read loaded.
``a_word_read`` checks this in every run, also on the behavioural RAM, which
holds its word. A word returned in one cycle is read in the next, because a
read of a slot written in the same cycle returns the old word. A released
head always has its flag set, so the fetch pointer never falls behind the
head. A dropped slot may be read and its word is never used.

A second pointer walks the slots in order and loads each into the output's
bank candidate register with its bank, index, tag and ``seq``. From there the
candidate is either issued directly to its bank or pushed into the bank's
request queue, as below.

Bank reads
----------

The *head frame* of an output is the frame of its head slot: the committed
frame, or the next one to be committed when no frame is committed or the
committed one has loaded its last beat. A candidate of the head frame is a
*direct* read. Every other candidate is *queued*. Whether the candidate
belongs to the head frame is kept in a flop, compared one cycle ahead, and no
candidate is queued in the cycle after the last cell of the head frame
leaves, when that flop can be stale.

A direct read skips the bank queues. Each bank picks one direct read a cycle
by round robin over the outputs whose candidate names it, and issues it in
any cycle that no write reaches the bank. Direct reads go ahead of the queue
at the bank, and a direct read owns its output lane, which takes no queued
read while the output has one, so a direct read is never refused by its lane.

A queued candidate is pushed into the queue of its bank, eight entries, by
round robin over the outputs whose candidate names it, one push a cycle. A
bank with no direct read and no write offers its queue head to the output
lane the entry names. Each output lane grants one offer a cycle by round
robin over the banks. A bank whose offer is refused keeps it and offers it
again in the next cycle. The direct and granted reads are ``rd_buf_rd_*``.

A write seen on the buffer port in cycle w reaches its bank in w +
``BUF_WR_LAT``, and a read issued in cycle r reaches it in r + 1. The unit
therefore delays ``ing_bank_wr_mask`` by ``BUF_WR_LAT`` - 1 (two) cycles in
flops, and a bank set in the delayed mask issues nothing. No path runs from
the write mask to the buffer in one cycle.

Reservation
-----------

A write is fixed at allocation and never refused at its bank, so a read that
must win a bank cycle reserves it at the allocator with ``rd_ing_bank_hold``.
The allocator places no write in a held bank in the cycle it sees the hold,
and that write would have reached the bank ``BUF_WR_LAT`` + 1 cycles later.
A hold seen in cycle h therefore frees the bank from cycle h + 4 while it
lasts, where it freed h + 2 with the bank written in the cycle after the
port. We take the extra lead on this side of the boundary by raising the hold
earlier:

* in the cycle after the walker announces a frame's first request on
  ``qm_rd_first_valid``, for ``qm_rd_first_bank``, while the output has no
  frame committed, an empty reorder buffer and no close. The request is
  offered one cycle after the announcement, so the bank is free for the read
  issued in the cycle after the cell becomes the candidate,
* in the cycle after an output takes the request of its head frame's first
  cell while no frame is committed, for the bank of that request, before it
  is a candidate,
* in the cycle after one in which a direct read named the bank and a write
  took it,
* while the queue head has waited ``HOLD_AGE`` (4) cycles.

A direct read that only waits for other direct reads does not hold the bank.
An earlier version held it for every waiting direct read, and with every port
writing at bus rate across a boundary the ingress then found both banks of
its pair held often enough to break its enqueue-lag bound.

The hold is a flop. The allocator needs no change for the longer lead, as
long as its write leaves on ``ing_buf_wr_*`` exactly one cycle after the
allocation that saw the hold, and every allocation (the owned pair and a lent
pair alike) stays off a held bank.

Delivery of a started frame
---------------------------

The close at the deadline relies on the following, which holds by
construction and is asserted in every run.

* A frame is committed only while none of its own reads waits in a bank
  queue. A flag per slot is set when the slot's read is pushed into a queue
  and cleared when that read is issued. Reads of a frame are queued only
  before it becomes the head frame, so every read of the committed frame was
  issued before its first beat, or is a direct read.
* A direct read is issued within ``DIRECT_WAIT`` = 2 x ``NUM_OUTPUTS`` +
  ``BUF_WR_LAT`` cycles (21 at the default build, 37 at 16 ports) of being
  the candidate. Each cycle in which a write takes the bank while it waits
  raises the hold, so the bank is free four cycles later, and at most four
  written cycles of the wait have no such free cycle after them inside it.
  The round robin serves every other output's direct read at most once in the
  free cycles ahead of it, so it waits at most ``NUM_OUTPUTS`` free and
  ``NUM_OUTPUTS`` + 3 written cycles.
* Its word is written into the reorder buffer ``BUF_RD_LAT`` cycles after the
  issue, and the candidate register takes the next slot in the cycle after.

A started frame waits for a read only behind writes and the direct reads of
other outputs, never behind queued reads of later frames. The reads of frames behind the head frame are the only ones that
wait in queues, and a queue head is held from writes after ``HOLD_AGE``
cycles.

From a request transfer to the first beat on the bus takes ten cycles when
nothing waits: two to the candidate register, ``BUF_RD_LAT`` from the issue
there to the return, one to set the flag, one to read the RAM and one into the
output register. The word stage adds no cycle, because a word is taken from
the RAM output in the cycle after its read while its register is loaded.

Egress framing
--------------

A cell of more than 32 bytes leaves as two beats, otherwise as one. ``tkeep`` covers the
cell's bytes of each beat from byte 0, ``tlast`` is set on the last beat of
the frame's last cell, and ``tuser`` is ``{0, port, row, class}`` from the
meta, with the row zero-extended to ``DEST_W``.

Beats are loaded into the output register, which drives ``m_axis_*`` and
``pkt_axis_*``. A new beat is loaded in the cycle the register empties or
transfers, so an output sends one beat a cycle when the sink is ready and the
data is there. ``tvalid`` falls between beats only when the next cell is late.
The data and ``tkeep`` of a beat are held in two registers used in turn. The
register off the stream takes the head beat in every cycle, and a load only
flips the flop that selects the register on the stream. Only ``tvalid``,
``tlast``, ``tuser`` and the sideband wait for the start permission and the
close, so neither the sink's ready nor the drain's inputs reach an enable of
the wide fields. A truncating beat sets a flag with its register, which
drives zero data and keep. While ``tvalid`` is low the data may change.

The first beat of a frame is loaded only in a cycle where ``drn_rd_start_ok``
is high, ``drn_rd_start_ok_seq`` equals the frame's ``seq``,
``drn_close_req`` is low, no read of the frame waits in a bank queue and no
cut record is open (see Cut frames and tail frees). The frame is then
*committed*. Its first beat transfers in the next cycle or, if the sink is not
ready, later.
``rd_qm_busy_valid`` and ``rd_qm_busy_seq`` describe the committed frame from
the cycle after the load until the frame ends, so a close that arrives while
the first beat waits in the register keeps that frame. The next frame can be
committed in the cycle the previous frame's last beat transfers. After a
truncated frame it waits until the frame's cut record has closed.

Frees
-----

A cell is freed when the beat that completes it transfers, or, for a
truncated frame, when it reaches the head of the reorder buffer or when the
walker returns it on the tail port. Frees wait in a queue of eight entries for
``ing_rd_free_ready``. A beat that completes a cell cannot be held back once
it is in the output register, so its free takes priority, and every other
load or discard waits while the queue holds more than five entries. The queue
therefore never overflows. Nothing is freed at read time.

Close
-----

While ``drn_close_req`` is high no frame is committed. The committed frame, if
any, is kept. Every other frame of the output is dropped without a free:

* a request of another ``seq`` transfers but takes no slot,
* a slot of another ``seq`` that has not reached its bank queue is marked
  done without a read,
* a slot whose read was already queued or issued is released silently when
  its word returns.

``rd_close_ack`` is a flop. It rises when ``qm_close_ack`` is high, no request
is offered, no frame is committed, the reorder buffer and output register are
empty, and the free queue holds no free of the output's own frames. Each entry
of the free queue is marked when it comes from the tail queue, and marked
entries are not counted, so a tail still being freed does not hold the close.
It falls in the cycle after ``drn_close_req`` falls.

Truncation
----------

The committed frame is cut by ``drn_close_trunc``, which only comes with a
close (deadline), or by ``drn_rd_down``, which is high for one cycle after a
``circuit_down`` that ends the uplink's window. A cut applies when the frame's
last beat is not yet loaded, and it is kept until the frame ends:

* from the cycle that sees the cut, no plain beat of the frame is loaded,
* the next beat loaded is the truncating beat, with ``tlast``, the error
  marker, and ``tkeep`` and data zero. It is loaded in that cycle if the output
  register is empty or its beat transfers, otherwise in the cycle the held
  beat transfers,
* the frame's remaining slots are marked done without a read, and every
  remaining cell is freed as it reaches the head.

A beat already in the output register stays offered unchanged until the sink
takes it, as the stream requires. The truncated frame ends when its
truncating beat transfers, and its remaining cells are freed after that, as
below. The bytes of
a truncating beat are not counted in ``rd_ev_tx_bytes``. No first beat is
loaded in a cycle with ``drn_rd_down``, and the drain keeps the start
permission low from then until the close.

With D the deadline cycle, the drain raises the close in D+1, so the
truncating beat is offered in D+2, or in the cycle after the sink takes the
beat it holds. After ``circuit_down`` in cycle C, D is C+1 and ``drn_rd_down``
is high in D, so the truncating beat is offered in D+1 or after the held beat.
Both are within ``TRUNC_LAG`` of the interface specification.

Cut frames and tail frees
-------------------------

A cut opens a cut record with the frame's ``seq``, which the output offers to
the walker until the walker takes it. While the record is open the walker may
still send cells of the frame, during a close too. Each of them takes a slot,
is marked done without a read and is freed when it reaches the head. The
record closes once the cut has been taken and neither the head slot nor the
offered request belongs to the frame.

The cells that the walker no longer requests are freed by its tail context
in the background. They enter a tail queue of two entries and move into the
free queue in a cycle with room in which no sent cell and no head slot is
freed.

=====================  =========  ===========================================================
signal                 direction  meaning
=====================  =========  ===========================================================
rd_qm_cut_valid        out        a cut of frame ``rd_qm_cut_seq`` waits for the walker
rd_qm_cut_seq          out        ``seq`` of the cut frame
qm_rd_cut_ready        in         the walker takes the cut
qm_rd_tail_valid       in         a cell of a cut frame to free, with ``qm_rd_tail_cell``,
                                  ``qm_rd_tail_port`` and ``qm_rd_tail_class``
rd_qm_tail_ready       out        the tail queue is not full
=====================  =========  ===========================================================

Drain pulses and events
-----------------------

All of these are flops and report what happened in the previous cycle.

=====================  ============================================================
signal                 pulse
=====================  ============================================================
rd_drn_start           the first beat of frame ``rd_drn_start_seq`` transferred
rd_drn_retire          the last beat transferred, or a truncated frame ended
rd_drn_stall           a frame was in progress and no beat transferred
rd_ev_tx_frame         a beat with ``tlast`` transferred, the truncating one included
rd_ev_tx_bytes         bytes of the transferred beat, zero for a truncating beat
rd_ev_trunc            a truncating beat transferred
=====================  ============================================================

Verification
------------

The bound checker ``htm_rd_sva`` asserts the following on the unit's ports.

========================  ======================================================
property                  rule
========================  ======================================================
a_no_read_in_write_cycle  no read names a bank in ``ing_bank_wr_mask`` of
                          ``BUF_WR_LAT`` - 1 cycles before
a_one_read_per_lane       an output lane is named by at most one read a cycle
a_lane_busy               a lane with an offer and no direct read grants one
a_direct_owns_lane        a lane grants no queued read beside a direct read
a_beat_held               a beat holds until it transfers
a_keep_contiguous         ``tkeep`` runs from byte 0 without gaps
a_inner_beat_full         every beat but the last carries 32 bytes
a_error_on_last           the error marker comes only with ``tlast``
a_tx_bytes_range          at most 32 bytes a cycle are reported
a_free_held               a free holds until it transfers
a_start_permitted         a frame is committed only under a matching start
                          permission and no close
a_no_start_in_close       nothing is committed during a close
a_busy_seq_stable         the kept frame stays the same through a close
a_ack_after_walker        the acknowledge follows the walker's
a_ack_idle                and comes with no frame committed or beat waiting
========================  ======================================================

The checker ``htm_rd_out_sva`` is bound to each output part.

========================  ======================================================
property                  rule
========================  ======================================================
a_head_step               the kept-ahead pointer is the head plus one
a_head_ready              the kept-ahead flag is the flag of the head slot
a_free_slot_clear         every slot outside the occupied ring has a clear flag
a_count_bound             the slot count never exceeds ``ROB_DEPTH``
a_ready_is_room           ``rd_qm_req_ready`` is high exactly when a slot is free
a_release_forms           the release picked by the sink's ready equals its
                          plain form
a_fetch_ahead             the fetch pointer is zero to two slots ahead of the
                          head
a_fetch_read              the RAM reads exactly when the fetch slot has its
                          flag set and the stage has room
a_cut_next_beat           once a cut frame can load a beat, it loads the
                          truncating beat
a_commit_unqueued         a frame is committed only with none of its reads in a
                          bank queue
a_direct_wait             a direct read is issued within ``DIRECT_WAIT`` cycles
a_direct_not_queued       a direct read is never pushed into a queue
a_word_read               every beat is formed from a read of the head slot
                          in the cycle before, or from the word register that
                          read loaded, and the slot was not written since
a_word_meta               the ``seq`` kept with the head's word is that of the
                          head slot
a_word_cell               the cell of a loaded beat is that of the head slot
========================  ======================================================

With ``a_return_latency`` of ``htm_buf_sva`` these give the delivery bound of a
started frame above.

The unit testbench ``dv/unit/rd/tb_htm_rd.sv`` runs ``htm_rd`` with
``htm_buf``, both built with the RAM wrappers of synthesis and the macro
models. Its models write random frames into the banks through the write
port under the pair rotation and the hold, dispatch them to random outputs
with their own ``seq``, walk their cells with random gaps, announce half of
the first cells on ``qm_rd_first_valid`` one cycle before they offer them, give start
permissions (sometimes for a wrong ``seq``), close outputs with and without
truncation, raise ``drn_rd_down`` on uplinks at random, re-dispatch the
rewound frames, and drive random ``tready`` and ``ing_rd_free_ready``. The expected bytes of each frame are the words the
writer model wrote. Each frame is checked for its bytes, ``tkeep``, ``tlast``,
``tuser`` and order, each free for its cell, port and class, once, and only
after the cell's last beat or for a truncated frame. A close must leave the
rewound frames unfreed and every cell of the ended frames freed. After a cut
of a frame whose last beat was not yet offered, the first beat that the
output register takes must be the truncating beat, and no first beat may be
offered in the cycle after one with ``drn_rd_down``. The run has these phases:

* single frames on one output,
* random traffic on every output with random backpressure,
* frees taken in 5% of the cycles, so the free queue holds the egress back,
* one bank written in every cycle it is not held, for 400 cycles, while the
  reads of one output go on (hold and overtaking checked when ports equal
  bank pairs),
* a boundary: frames of 1,500 and 64 bytes dispatched to every output in one
  cycle with start permissions at once, while every port without a frame cell
  writes a scratch cell of its owned pair in every cycle that the bank is not
  held. Every first beat must come within 2 + 10 + ``DIRECT_WAIT`` cycles of
  the dispatch (two cycles of the models, ten of read latency and one full
  wait of a direct read, 33 at the default build), and with ports equal to
  bank pairs some port writes must have been held back,
* twelve 9,216-byte frames streamed on one output beside random traffic,
* random traffic with random closes.

At the end every frame must have ended, every cell must be back in the pool
and the event counts must match, and no direct read may have waited longer
than ``DIRECT_WAIT``. A read checked at the bank must not meet the write seen
on the port ``BUF_WR_LAT`` - 1 cycles before. Every wait for the models ends at a cycle
limit, and the whole run at 2,000,000 cycles, so a run that hangs still
reports its counts. The test prints ``N passed, N failed``.

==========================  ====  ==============  ======  ===========  ===========  ======
ports, dests, cells, banks  seed  frames, closes  stream  first beat   direct wait  result
==========================  ====  ==============  ======  ===========  ===========  ======
8, 64, 32768, 16            1     1915, 108       1.00    15           7 of 21      pass
8, 64, 32768, 16            2     1934, 82        1.00    17           7 of 21      pass
16, 64, 4096, 32            3     1974, 122       1.00    16           7 of 37      pass
4, 16, 4096, 16             4     1850, 67        1.00    15           5 of 13      pass
==========================  ====  ==============  ======  ===========  ===========  ======

The rows are the unit's entries in the test list (``make test-one
RUN=rd.seed1.sim`` and so on), run in the simulator. Stream is the beats a
cycle on the streaming output, from its first beat to its last. First beat is
the longest time in cycles from the boundary dispatch to a first beat, and
direct wait the longest wait of a direct read against ``DIRECT_WAIT``. The
first row also passes in Verilator (``rd.seed1.vl``). In every run no plain
beat was first offered after a cut and no truncating beat came late. A reset
in mid-traffic is not part of the unit test.

Timing
------

``make synth-unit UNIT=htm_rd`` (with ``SYN_THREADS=2``) synthesizes the unit
alone at the slow corner against 2,083 ps, with 40% of the cycle taken at
every port. Slacks are before placement and buffering.

=======================================  =========  ========  ============================================
design                                   worst      total     worst endpoint
=======================================  =========  ========  ============================================
cell stage and head copy                 -254 ps    -110 ns   cell stage meta, from ``m_axis_tready``
head slot framed in place, release       -72 ps     -1.1 ns   ``rd_buf_rd_valid``, from ``ing_bank_wr_mask``
picked by the sink's ready
no row register in the data RAM          -93 ps     -1.1 ns   ``rd_buf_rd_valid``, from ``ing_bank_wr_mask``
delayed write mask, direct reads         -134 ps    no note   a bank queue slot, from the head pointer
head-frame flag of the candidate in a    -131 ps    -26 ns    ``rd_data_ok``, from the head pointer
flop
head slot read in every cycle, address   -232 ps    no note   data RAM address pins, from the sink's ready
picked by the sink's ready
word stage, data loaded with the         -134 ps    -12 ns    ``out_tdata``, from ``drn_rd_start_ok_seq``
sideband
word stage, data and keep loaded         +16 ps     0         ``rd_ram_read``, from the head pointer
whenever the register may load
the same logic, written again            -84 ps     -5.2 ns   ``out_tdata``, from ``m_axis_tready``
two data registers, hold from the        -2.2 ps    -3.6 ps   the slot count, from ``drn_rd_down``
walker's announcement
=======================================  =========  ========  ============================================

The sink's ready arrives at 833 ps and decides whether the head slot leaves
the buffer. Before, that decision loaded the cell stage and the head copy,
about 100 flops an output. Now it drives the head pointers, the flags, the
count and the data RAM, which is picked last by the ready.
The worst path is now the combinational bank read from the write mask of the
same cycle, which the unit budgets leave 20% of the cycle. An earlier run,
before the beat selection and the release shared their conditions, missed by
168 ps at the read enable of the data RAM, which drives its twelve macros, so
that path is close to the limit as well.

A new run of the second design, with every endpoint listed, gave the row
register of the data RAM as the worst register endpoint (-70 ps from ``pkt_axis_tready``, and -35 ps in the synthesis of the
whole block). The RAM wrapper held the row of the last read for its output
select, although the sixteen words of the data RAM fit one row of macros, so
that flop only loaded the read enable. The wrapper now keeps no row register
for a RAM of one row. In the third run the read enable reaches its macros
with more than +78 ps, and every register endpoint has at least +2 ps (a
normal bank queue slot, from an output's urgent flag). The combinational bank
read keeps the unit below the clock, by an amount that moves between runs
(-72 and -93 ps for the same logic of that path).

With the write mask delayed in flops (fourth row) the bank read no longer
starts at another unit. The head pointer then reached a bank queue slot
through the head frame's sequence number, the candidate compare, the direct
and push arbitration and the push data. The flag that the candidate belongs
to the head frame is now a flop, compared one cycle ahead. The worst path of
the fifth row runs from the head pointer through the commit check into the
read enable of the data RAM, where a one-times cell drives twelve macros
(487 ps of the path). The synthesis estimate with the layout's wires, tree
and port buffers meets the clock with 3 ps to spare. The figures of the
layout are in the sign-off notes.

The sixth row read the head slot in every cycle, because the macros drive
unknown data after a cycle without a read, and the sink's ready picked the
read address between two precomputed ones. That put the ready, at 833 ps,
in front of the address pins of the twelve macros of each output. The word
stage (see Requests and the reorder buffer) takes the ready off every RAM
pin: the read address and enable are flops, and the ready only picks the
next state of the head, the fetch count and the stage flags.

In the seventh row the start permission compare of the drain's
``drn_rd_start_ok_seq`` reached the load enable of the 256 data bits of the
output register. The data and keep were then loaded in every cycle the
register empties or transfers, so that compare only gates ``tvalid`` and
about 60 sideband flops. The keep is decoded from the byte counts kept with
each word, which also removes the path from the head pointer through the
slot meta to ``tkeep``. The eighth row meets the clock, with its worst path
from the head pointer through the drop check and the release into the read
flop of the data RAM. The ninth row has the same logic with two flop inputs
written out differently, and misses at the data register. There the ready
drives the load enable of the 288 data and keep flops of an output through
a tree of two gates and three buffers. The figure moves by about 100 ps
between the two runs. In both the estimate with the layout's wires, tree and
port buffers meets the clock by 2 ps, at a bank queue read pointer.

The egress data is now held in two registers used in turn (see Egress
framing), which takes the ready off that tree. In the last row, with 112,319
cells and 27,917 flops (two threads), the worst path runs from an uplink's
``drn_rd_down`` at 40% of the cycle into the slot count, and every path of
the announced hold has more slack. The RTL just before the announcement gave
-53.9 ps in the same run, at the cell of the output register's sideband. The
three rows before it were run with three threads. The word stage costs area: 98,126 cells and 24,740 flops against
56,753 and 14,929 before, mostly the two 512-bit word registers of each of
the nine outputs and their load multiplexers. The second data register adds
about 2,600 flops.

Boundary notes
--------------

* A frame is committed in the cycle of its start permission and its first
  beat transfers one cycle later at the earliest. With the drain's permission
  flop that is two cycles, up to 5 ns of ``timebase_ns``, after the fit
  check, so a ``START_LAG_NS`` of 4 ns can be 1 ns short.
* ``rd_drn_start``, ``rd_drn_retire`` and ``rd_drn_stall`` come one cycle
  after the cycle they describe.
* ``drn_rd_down`` comes from the drain in the cycle after ``circuit_down``,
  when the drain's registered down is seen. The unit cuts on it in any cycle,
  so a later down would only move the truncating beat by the same delay.
* A first beat loaded in the cycle of ``circuit_down`` cannot be held back,
  because neither the unit nor the drain sees the down before that load. It
  is offered in the cycle after the down and its frame is cut by the next
  beat.
