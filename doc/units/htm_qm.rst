htm_qm
======

The queue manager keeps every enqueued frame in its VOQ until an output
dispatches it, then walks the frame's cells into read requests. It is two
parts under the wrapper ``htm_qm``, which only connects them:

* ``htm_qm_table`` holds the VOQ table and the frame-link RAM. It does the
  enqueues, dequeues and restores, and serves the views, ``qm_nonempty`` and
  the starvation scan.
* ``htm_qm_walk`` holds the cell-link RAM and one cell walker per output.

For each accepted dispatch the table hands the descriptor, VOQ and sequence
number to the walker on ``tbl_walk_*`` in the transfer cycle. Discarded frames
never reach the unit, because each ingress port returns their cells from its
own cell log.

VOQ table
---------

The table is a flop array with one entry per VOQ (``htm_qm_entry``). An entry
holds:

==============  ===========  ==========================================================
field           width        meaning
==============  ===========  ==========================================================
head valid      1            the VOQ holds at least one frame
head            DESC_W       descriptor of the head frame
next valid      1            a frame stands behind the head
next ready      1            its descriptor is in ``next``, low while it is being fetched
next            DESC_W       descriptor of the frame behind the head
tail            CELL_W       first cell of the last frame
pretail         CELL_W       first cell of the frame ahead of the tail
stamp           STAMP_W      service stamp
==============  ===========  ==========================================================

A VOQ is held as two interleaved frame chains. The frame-link RAM has one
entry per cell, indexed by a frame's first cell, in ``NUM_BANKS`` single-port
banks of ``BANK_DEPTH`` x ``DESC_W``. The entry of frame F holds the
descriptor of the frame two behind F in its VOQ. Every frame except the last
two has a valid entry, and the table holds the first two frames of a queue and
the first cells of the last two.

Enqueue into an empty VOQ writes the head. Enqueue onto a VOQ of one frame
writes ``next``, with no link write. Onto a longer VOQ it writes the link
entry of ``pretail`` with the new descriptor. In both cases the old tail moves
into ``pretail`` and the new frame becomes the tail.

A dispatch of frame F moves ``next`` into the head. If a third frame is
queued, the slot behind the new head is marked not ready and F's own link
entry is fetched, which names the frame two behind F, the new ``next``. The
fetch address is the first cell of the dispatched head, a flop, so a dispatch
never waits for the data of the fetch before it. Two fetches of one VOQ can be
in flight, the one of the last dispatch in its data cycle while the next
dispatch issues its own.

Both chain heads, ``head`` and ``next``, are kept for every VOQ whether an
output serves it or not. The descriptor in ``next`` is the only pointer to
the second chain, so a VOQ that leaves service with five frames keeps all of
them and is served again from the same two slots by any output.

Whether a third frame is queued is decided from flops: it is exactly when
``next`` is valid and the head's first cell differs from ``pretail``. The
returned descriptor is data only. A slot that is not ready takes the return
bus every cycle, and only its ready flag waits for the hit.

A restore puts the rewound frame R in front of the head. If the VOQ holds two
or more frames, R takes the head's place in the interleaving, so R's link
entry is written with ``next``, the frame that is now two behind R. The old
head moves into ``next``, and if it was the only frame R becomes ``pretail``.
On an empty VOQ R becomes head and tail. The restore needs ``next`` in the
table, so ``qm_drn_rst_ready`` stays low while a fetch of the restored VOQ
could return in the restore's cycle: in the cycle after a dispatch of that VOQ
and while its fetch waits for or holds its bank. Ready is judged on the VOQ
presented in the cycle before, so it rises at the earliest in the cycle after
``drn_qm_rst_valid`` and falls for one cycle after every restore. Any
dispatch of the VOQ counts, whether it starts a fetch or not, which keeps the
table lookup off the ready path.

Dispatch lanes and round trip
-----------------------------

Every output has a dispatch lane of its own, so ``htm_qm`` takes a dispatch
in any cycle. ``qm_drn_disp_ready`` is low only while the output's previous
frame-link fetch waits for its bank. A fetch is issued in the cycle after its
dispatch and, with its bank free, is granted in that cycle. The descriptor
returns one cycle later, goes into the table's ``next`` slot and, in the same
cycle, into the view register of every output whose view names the VOQ. The
view therefore shows a returning fetch one cycle after its data cycle instead
of two.

One VOQ at line rate needs two frames per fetch round trip, counted from the
dispatch of F to the first cycle in which the drain can dispatch F+2. An
uplink dispatches at most every third cycle, so the round trip is at least
six cycles and the frames leave every three cycles, against 3.23 cycles for
a 64-byte frame at line rate. The table below is an uplink serving one VOQ of
64-byte frames with the fetch of F granted at once.

=====  ==============================================  ======================================
cycle  ``htm_qm``                                      ``htm_drain`` (uplink)
=====  ==============================================  ======================================
d      dispatch of F, F+1 becomes the head, fetch of
       F's link entry starts
d+1    fetch granted at its bank                       F+1 eligible from the view's ``next``
d+2    descriptor of F+2 in the table and the view     pick of F+1
       register
d+3    view shows F+2 as ``next_valid``                dispatch of F+1
d+4                                                    F+2 eligible from the view's ``next``
d+5                                                    pick of F+2
d+6                                                    dispatch of F+2
=====  ==============================================  ======================================

The drain first looks at F+2 in cycle d+4, so a fetch that waits one cycle
behind another output's fetch at its bank still keeps the round trip at six
cycles. Each further cycle of waiting adds one. A fetch waits behind at most
``NUM_OUTPUTS - 1`` others, because reads go ahead of writes and the read
arbiter is a round robin with one request per output.

The output's next dispatch is accepted only once its previous fetch has been
granted a bank, so that fetch has returned by the cycle the dispatch moves its
slot. The head is therefore always held in the table, and
``qm_drn_view_head_ready`` is high exactly when ``qm_drn_view_head_valid``
is. It also means that in the cycle after a dispatch the view holds the
frame behind the dispatched head whenever the table did, from the table or
from a fetch returning in the dispatch cycle. The drain relies on that.

A dispatch raised in cycle t transfers by cycle t + ``NUM_OUTPUTS`` (9 cycles
at 8 ports, 17 at 16): it waits only for the output's previous fetch, which
was issued at the latest in cycle t and is granted within ``NUM_OUTPUTS - 1``
further cycles, and ready follows the grant by one cycle. The bound holds by
construction and is asserted in every run (``a_accept_bound``).

Rates and ready
---------------

Ports run in pairs of cycles: port p is served in cycles whose parity is that
of its index, so the table has ceil(P/2) enqueue lanes. It has one dispatch
lane per output. Every ready is a flop.

==================  ==============================================================
ready               high unless
==================  ==============================================================
qm_ing_enq_ready    (cycles of the port's parity only) a frame-link write queue is
                    near full
qm_drn_disp_ready   the output's last descriptor fetch has not been granted a bank
qm_drn_rst_ready    no restore was presented in the cycle before, one transferred
                    then, its VOQ was dispatched then, a fetch of its VOQ waits or
                    is granted, or a frame-link write queue is near full
==================  ==============================================================

Same-cycle resolution
---------------------

All operations of one cycle on a VOQ are applied in the entry in a fixed
order: the returning fetch, the dequeue, the restore, then the enqueues in
port order. Each enqueue lane derives its splice point from the same chain, so
two ports enqueueing into one VOQ in one cycle splice one behind the other.

* Dequeue of the only frame while another is spliced on: the dequeue empties
  the VOQ first, and the enqueue then writes the head.
* Splice onto a VOQ whose head is its only frame, also after a dequeue of the
  same cycle: the descriptor goes into ``next`` in the table, and no link is
  written.
* Splice onto a VOQ of two frames: the head's link entry is written. The
  head's own dispatch comes at least one cycle later, and its fetch finds the
  write queued or in the RAM.
* A splice writes the link entry of a frame still queued, and a fetch reads
  the entry of a frame already dispatched, so a fetch in flight never meets a
  splice to its entry.
* A restore never meets a fetch of its VOQ (ready above) nor a dispatch of it
  (the drain's rule, asserted by the bound checker).

Frame-link banks
----------------

Each bank (``htm_qm_flink_bank``) has one port shared by reads and writes.
Reads come from the per-output fetch lanes, one outstanding per output, and a
round-robin arbiter picks one a cycle. Refill reads go ahead of splice writes.
Writes wait in an ordered queue of ``2 x (ceil(P/2) + 1) + 4`` entries and use
the port in cycles without a read, so a read and the writes that reach its
bank in the same cycle are served read first. A read whose address matches a
queued write takes the youngest match instead of the RAM word. Writes are
registered once before they enter the queue. Enqueue and restore ready fall
when a queue holds more than four entries, counted before a write leaves it
in the same cycle, which leaves room for the two cycles of writes that a
registered ready lets through.

Whether an enqueue writes a link, and which entry, is decided after that
register. The table passes, for each enqueue lane, the head, next and
third-frame flags of its VOQ as they stand in the table, whether the dequeue,
the restore or an earlier lane of the same cycle touches the same VOQ, and the
VOQ's tail and pretail. The frame links register these terms and run the
splice chain on them: it yields the write valid and a one-hot pick among the
pretail, the tail, the restored frame and the frames of the earlier lanes. No
path runs from an enqueue VOQ through the table lookup and the chain into a
write-queue flop.

Table timing
------------

The descriptor returning from the frame-link RAM fans out to every entry, so
nothing but data follows it. The fetch lane decodes the VOQ of its fetch into
a row one-hot and a class one-hot when the fetch starts, and an entry's hit is
one AND of two flops. It decodes the bank of the fetch in the same way, so the
read requests of a bank, and the pop of its write queue behind them, start
from flops. The dispatch, enqueue and restore VOQs are decoded once
in the same way for all entries. In a frame-link bank the fill of the write
queue is kept as a thermometer, so the first free slot is one-hot, and each
push lane's rank among the pushes of its cycle is one-hot too. A slot finds
the lane it takes from two-input terms instead of adding and comparing counts.
The pop follows the read arbitration, so the slot without a pop and the one
below it are both worked out, and the pop picks between them at the end.
The forwarding compare uses the registered index of the granted read in the
data cycle instead of the arbitrated index in the grant cycle.

Before the two chains, ``make synth-unit UNIT=htm_qm`` missed the clock by
295 ps at a frame-link write-queue slot. We then synthesized at the slow corner
against the 2,083 ps clock with the unit budgets (40% of the cycle to every
port), ideal clocks and fan-out wire loads, before any repair.

=========================================  ==============  =============================
run (``make synth-unit``)                  worst slack     worst endpoint
=========================================  ==============  =============================
``UNIT=htm_qm SYN_THREADS=2``              not measured    killed for lack of memory
                                                           after 42 minutes, in mapping
``UNIT=htm_qm_flink``, new write queue     -58 ps          ``rst_block`` port, from
                                                           ``fetch_start`` (port to port)
``UNIT=htm_qm_flink``, final               +80.5 ps        ``rst_block`` port, from
                                                           ``rst_voq`` (port to port)
=========================================  ==============  =============================

The final ``htm_qm_flink`` has 102,266 cells, 14,749 flops and 32 RAM macros,
and no negative slack. Its worst paths run port to port, so every register in
it, the write-queue slots included, has at least 80.5 ps to spare. The first
``htm_qm_flink`` run found the restore-ready path through the fetch start,
which now takes any dispatch of the VOQ instead (VOQ table above).

The synthesis of the whole block then missed the clock by 166 ps at the
register of a frame-link write (``st_cell_q``), behind the VOQ lookup of an
enqueue lane and the splice chain. We measured that path with
``htm_qm_table`` alone at 16 rows (``SYN_PARAMS=NUM_DESTS=16``, 2.5 GB), where
the unit budgets make the table's own endpoints port-bound and only the
frame-link figures mean anything.

==========================================  ==============  ==================================
run (``make synth-unit``)                   worst slack     worst endpoint
==========================================  ==============  ==================================
``UNIT=htm_qm_table``, 16 rows, before      -354 ps         ``st_cell_q``, from the
                                                            enqueue VOQ
``UNIT=htm_qm_table``, 16 rows, pick after  -84 ps          a write-queue slot, from a fetch
the write register                                          request through the queue's pop
``UNIT=htm_qm_table``, 16 rows, with the    -134 ps         ``st_valid_q``, from the enqueue
bank decode and the stall before the pop                    VOQ through the splice chain
``UNIT=htm_qm_flink``, before, again        +80.5 ps        ``rst_block`` port (registers
                                                            +309 ps)
``UNIT=htm_qm_flink``, after                +60.8 ps        ``wq_stall_next`` port (registers
                                                            +82.7 ps)
==========================================  ==============  ==================================

The pick moved the splice chain's wide select behind the register, and the
cell pointers of the write register are no longer among the failing
endpoints. The bank decode of a fetch and the stall count before the pop
then took the pop of the write queue off the request decode and off the stall
output. The worst frame-link endpoint is now the write's valid flag, which
still waits for the head and next flags of the VOQ and the whole splice
chain. In these runs the enqueue VOQ comes at 40% of the cycle, while in the
whole block it comes from a flop of the ingress. Register paths inside
``htm_qm_flink`` vary by about 200 ps between runs with the buffering of the
pop, which drives every slot of the queue. The head and next flags and the chain's matches
now pass the register in the same way, and the valid flag is formed after it
(Frame-link banks above).

With that change and a dispatch lane per output we ran the table again at
16 rows (``make synth-unit UNIT=htm_qm_table SYN_PARAMS=NUM_DESTS=16
SYN_THREADS=2``, 313,628 cells, 36,225 flops, 32 RAM macros, 2.7 GB):

====================  ==========  ==============================================
part                  worst       path
====================  ==========  ==============================================
table                 -382.3 ps   dispatch VOQ to ``tbl_walk_desc``, port to port
frame links           -63.6 ps    dispatch VOQ through the head's first cell to a
                                  fetch lane's bank one-hot, behind the fetch
                                  start's enable of 56 loads
====================  ==========  ==============================================

No enqueue path is among the failing frame-link endpoints any more. The table
figure is the head lookup of a dispatch between two ports that each take 40%
of the cycle, which the whole block does not have, as before. The fetch
registers now load in every cycle in which the lane holds no request, which
takes the enable off the second path. The unit has not been synthesized since
that change.

Views, nonempty and scan
------------------------

The view row is registered, the row of 8 entries is read in the next cycle
and registered again, so output o sees in cycle t the row named in t-2 with
the table at the end of t-2. A fetch returning in t-1 is taken into the view
register directly, so its descriptor is shown as ``next_valid`` and
``next_len`` in t. ``next_valid`` of a class is otherwise high only while the
descriptor behind the head is in the table, so after a dispatch that starts a
fetch it is low for one cycle when the fetch is granted at once. ``head_len`` and ``next_len`` are defined
while ``head_ready`` and ``next_valid`` are high. ``qm_nonempty`` is a
registered copy of the head-valid flags and so shows the same table state as
the views. The scan stamp is registered from the stamp of the named VOQ as it
stands in the cycle of the request.

The stamp is ``timebase_ns[STAMP_SHIFT +: STAMP_W]`` of the cycle of each
dequeue and of each change from empty to not empty.

Cell walkers
------------

``htm_qm_walk`` holds the cell-link RAM and one cell walker for every output.
A walker turns each dispatched frame into cell read requests, in cell order,
by following the frame's two link chains at once.

Structure
~~~~~~~~~

===============  ================================================================
module           contents
===============  ================================================================
htm_qm_walk      the cell-link RAM and the output walkers
htm_qm_clink     link write slots, per-bank arbitration, the link banks
htm_qm_walker    frame queue, two walk contexts (the walking one and the tail
                 one), park queue, request register, tail free register, cut
                 and close
htm_qm_walk_ctx  one walk context: the walk state and its two chain queues
===============  ================================================================

Cell-link RAM
~~~~~~~~~~~~~

The RAM has ``NUM_BANKS`` single-port banks of ``BANK_DEPTH`` x ``CELL_W``
bits, selected by the bank field of the cell pointer. Each ingress port has
two write slots. A link write transfers into a free slot, and
``qm_ing_link_ready`` is high when a slot will be free in the next cycle. The
readers are the two chains of every walker, ``2 x NUM_OUTPUTS`` in all.

A link read takes three cycles from request to data.

========  ======================================================================
cycle     work
========  ======================================================================
t         every held write slot and every chain with a request asks for its
          bank. A bank grants a write if one asks, and otherwise a read. The
          grants are registered.
t+1       the bank takes its address and data from the granted requester,
          which still holds them. The requester sees the grant.
t+2       the data is muxed from the bank to the requester, which can load its
          next request at the end of the cycle
========  ======================================================================

A requester granted in t still presents its request in t+1, so the bank masks
it there. A write slot is freed at the end of t+1.

Requesters are arbitrated in a tree. The two slots of a port, or the two
chains of a walker, form a pair, and two neighbouring pairs form a quad. A
round robin over the quads picks one, and below it the member that was not
granted last goes first, at each level. The pair order is kept per pair and
the quad order per bank. At 16 ports the round robin thus spans 8 write quads
and 9 read quads, where one over every requester would span 32 and 34 and
would not meet the clock.

Writes go before reads at every bank, and every held write asks for its bank,
not only the oldest one of a port. A read is therefore granted only when no
write that transferred before it waits at the same bank, which gives the
read-after-write order of the microarchitecture without address compares.
Writes never starve. Reads could wait behind a long run of writes to one bank,
but the ingress sends one link write per cell and spreads the cells over the
banks.

First reads are the exception. A walker that loads a frame of three or more
cells into empty chain queues marks the link read of cell 0 as a first read,
because that cell is the output's next request and waits for the read (Output
walkers below). When a first read is raised, the RAM notes the write slots
that hold a write to its bank. Once all of them have been granted, the read
goes ahead of every later write at the bank, by a round robin over the
walkers with a first read there. A waiting write gives way to a first read at
most every other cycle. The entry of cell 0 was written before the frame was
enqueued, so no later write can name it, and the read returns the written
value as the microarchitecture requires.

When every uplink opens at one boundary, the first reads of several walkers
can meet at one bank, and they are served in turn between the waiting writes.

Output walkers
~~~~~~~~~~~~~~

Frames from ``tbl_walk_*`` enter a queue of ``DISP_MAX`` entries, which the
drain's limit keeps from overflowing. The head frame is loaded into the walking
context when the previous frame needs no further link reads and both chain
queues have room for two cells. Loading puts cell 0 on the even chain and
cell 1 on the odd chain, and starts the link read of each when the frame has
a cell 2 or a cell 3 behind it. Every pointer that returns is queued on its
chain, and the chain then reads the link entry of that cell. The two chains
run independently, so a frame gets two cells per three-cycle round trip.

The chain queues hold four cells each. A chain reads ahead only while its
queued cells and its outstanding read fit, so a chain queue never overflows.
Cells move from the chain queues into the request register alternately,
starting with the even chain at every frame, so requests leave in frame order
and in cell order. The next frame is loaded while the last cells of the
previous one are still queued, so frames follow back to back.

The request meta is formed when a cell is queued. The last cell index is
``(length - 1) >> 6``, and ``bytes`` is 64 except on the last cell, where it
is the low six bits of the length, or 64 when they are zero.

A cell leaves only once its own link entry has been read, at the latest by
the bank access in the cycle it leaves. The read path frees a cell as soon as
its data has been read, and the ingress may then allocate it again and
rewrite its link entry.

From a dispatch to the first request of a frame takes three cycles for a
frame of one or two cells and four cycles for a longer frame, because cell 0
then waits for the grant of its own link read.

The grant of a first read is announced to the read path in the cycle the
request register loads cell 0, so the request is offered in the next cycle.
The read path raises the hold of that bank from the announcement (Read path,
Reservation).

=====================  =========  ===========================================================
signal                 direction  meaning
=====================  =========  ===========================================================
qm_rd_first_valid      out        the first request of a frame on idle chains is offered in
                                  the next cycle
qm_rd_first_bank       out        bank of its cell
=====================  =========  ===========================================================

Cuts
~~~~

The read path offers the cut of a truncated frame on ``rd_qm_cut_*``. The
walker has a second walk context, the tail context, which frees the cells of
a cut frame that were not requested and sends them on ``qm_rd_tail_*``. It
shares the two link read ports of the walker and gives each back whenever
the walking context asks, unless its own read was granted.

When the walking context holds the cut frame, because it walks it or a chain
head is one of its cells, and the tail context is free, the two contexts swap
roles and the cut is taken at once. With the tail context busy, a frame that
is still being walked is parked instead. Once both chain heads of its rest
are queued, the rest goes into the park queue of two entries as a frame of
its own, starting at those heads, and the tail context loads it when free.
The park drops the frame's queued cells from the walking context and returns
its emit chain to the even chain, and the cut is taken in the next cycle. A
cut that can neither swap nor park waits until the read path has taken the
frame's remaining cells as requests or the tail context is free. No frame is
loaded while a cut is offered.

Close
~~~~~

While ``drn_close_req`` is high the walker loads no frame and drops one queued
frame a cycle. The close acts on the walking context only, and the tail
context goes on freeing its rest. Two frames are kept: ``rd_qm_busy_seq``
while ``rd_qm_busy_valid`` is high, and ``rd_qm_cut_seq`` while
``rd_qm_cut_valid`` is high. The walk is abandoned unless its frame is one of
them. A cell at the head of a chain queue leaves only if it belongs to a kept
frame, and every other head is dropped. ``qm_close_ack`` rises once the frame
queue, the walking context, its two chain queues and the request register are
empty and no link read of the walking context is in flight. It stays high
until ``drn_close_req`` falls. It is a flop, so it falls one cycle after
``drn_close_req``.

A request that is already in the request register when the close begins is
held until it transfers, as the handshake requires. ``htm_rd`` drops it when
it belongs to another frame.

Timing
~~~~~~

Every request, grant and chain flag is a flop, and the one-hot bank of each
request is decoded when the request is loaded. The bank arbitration takes the
registered requests to registered grants in one cycle. The address mux after
the grant and the data mux after the bank each have a cycle of their own.

We synthesized the unit alone at the slow corner against the 2,083 ps clock,
with 30% of the cycle given to each port, ideal clocks and fan-out wire loads,
before any repair. These runs still had three reclaim walkers and were not
repeated after their removal, which takes six chains off the bank arbitration.

==================  =======  ======  ==========  ===========
configuration       cells    flops   RAM macros  worst slack
==================  =======  ======  ==========  ===========
8 ports, 16 banks   61,260   13,978  16          +183 ps
16 ports, 32 banks  143,636  29,329  128         +168 ps
==================  =======  ======  ==========  ===========

The worst paths run from the chain flags through the walk-load decision into
the chain queues, and their delay is mostly the fan-out of that decision. The
bank arbitration keeps +424 ps at 16 ports.

The present unit, with the first reads, was synthesized with ``make
synth-unit UNIT=htm_qm_walk SYN_THREADS=2``, which gives 40% of the cycle to
every port. At 8 ports it has 80,150 cells, 16,443 flops and 16 RAM macros.
The worst path (-270.8 ps) runs from ``rd_qm_cut_seq`` through the cut and
park decision into a chain queue slot, port to register, as it does without
the first reads (-277.4 ps in the same run). The cell-link RAM, with the
first-read notes and arbiters, keeps +422.9 ps.

Verification
~~~~~~~~~~~~

The bound checker ``htm_qm_walk_sva`` asserts the following.

========================  ======================================================
property                  rule
========================  ======================================================
a_req_start               a first cell follows a last cell, or a close
a_req_continue            a later cell continues the open frame
a_req_fields              eop, bytes, VOQ and port match the dispatched frame,
                          and the cell count stays within its length
a_req_hold                a request holds until it transfers
a_queue_room              a dispatch never meets a full frame queue
a_ack_in_close            the acknowledge follows a close request
a_ack_held, a_ack_falls   it holds through the close and falls after it
a_close_keep              a request loaded in a close is of the frame in
                          progress
a_link_hold               the ingress holds link writes
========================  ======================================================

A standalone testbench with its own model of the link contents drove the unit
in both simulators. It writes the chains of random frames (1 to 9,216 bytes)
from every port, dispatches them on every output, sometimes in the cycle of
their last link write, applies random read backpressure, closes outputs at
random with and without a frame in progress, and re-dispatches the rewound
frames. Cells are freed one by one as the egress would, and a freed cell's
link entry is often rewritten at once. Every request is checked against the
model, and no cell may leak. The table below is from the four-state simulator
and predates the removal of the reclaim walkers. Verilator ran one seed of
each of the first three configurations, with the checker bound, and passed.
Five planted faults (a wrong last cell, reads ahead of writes, a lone cell
released before its link read, no kept frame in a close, no drop in a close)
each failed the testbench.

=================================  =====  ===============  ======
ports, dests, cells, banks         seeds  frames per seed  result
=================================  =====  ===============  ======
8, 64, 32768, 16                   6      3,000            pass
16, 128, 4096, 32                  6      3,000            pass
4, 16, 4096, 4                     6      3,000            pass
4, 16, 8192, 16                    6      3,000            pass
16, 64, 32768, 32                  6      3,000            pass
5, 16, 4096, 16                    6      3,000            pass
=================================  =====  ===============  ======

With every walker busy and the ingress writing a link entry every other cycle
on every port, we measured the request rate of every output.

==================  ======  ==================  ======================
configuration       length  requests always     egress draining 0.5
                            taken               cells a cycle
==================  ======  ==================  ======================
8 ports, 16 banks   9,216   0.56                0.499
8 ports, 16 banks   256     0.67                0.43
16 ports, 32 banks  9,216   0.55                0.499
16 ports, 32 banks  256     0.58                0.41
==================  ======  ==================  ======================

Rates are in cells a cycle on the slowest output.
The last column for short frames is below 0.5 because the testbench could not
keep every walker's queue filled, and the start latency above then shows.

The unit testbench of ``htm_qm`` is the lasting test of the walker, and it
runs with this checker bound (see Results). The bounded proof
``walk_progress`` (``make formal``) of the walkers with every output busy
passes at depth 16 in 10 s.

Verification
------------

The bound checker ``htm_qm_sva`` covers the table's handshakes, the enqueue
ready parity, the walker hand-off, acceptance of a dispatch within
``NUM_OUTPUTS`` cycles of being raised and in the cycle after it is raised
when no fetch of the output is outstanding, dequeues only from
non-empty VOQs, no fetch of the link entry of either of the last two frames,
one dequeue per VOQ per cycle and the head-before-next invariant. For
restores it checks that ready falls while the write queues are backed up, that
the frame behind the head is held when a restore shifts it, and that no
dispatch of the restored VOQ comes in the same cycle. A small checker bound to
every entry asserts that a dequeue never promotes a slot whose fetch has not
returned.

The unit testbench ``dv/unit/qm/tb_htm_qm.sv`` drives ``htm_qm`` through its
ports. Its reference is a per-VOQ FIFO of descriptors written from the
microarchitecture, updated at each transfer in the order dequeue, restore,
enqueues. It knows nothing of the link chains. It checks every dispatched
descriptor and walker hand-off, the views and ``qm_nonempty`` two cycles late,
and the scan stamp. ``head_len`` is compared while ``head_ready`` is shown,
and a head or a frame behind it that stays hidden from the view for more than
12 cycles fails. Its read-path model checks that each frame's cells arrive in
chain order with the right metadata, and that a first cell announced outside
a close is the next request, in the announced bank. A run without an
announcement fails.

Dispatches follow the drain's rule. A head is taken once a view that already
shows the VOQ's last dispatch or restore has shown it ready, or has shown it
fetched as the frame behind the head that was dispatched since. A dispatch
that breaks the rule fails the run, so the testbench checks itself.

The phases are:

* same-cycle collisions: a dequeue of the only frame with a splice, splices
  from two cycles before to three after a dequeue onto VOQs of two to four
  frames, and every port of one parity enqueueing into one VOQ;
* restores: one to five frames queued, one to all of them dispatched and
  rewound by a close, restored newest first, with two frames spliced behind
  them in half of the cases, which puts restored frames into both chains;
* back to back: ten frames of one VOQ dispatched as fast as the view allows,
  three times, with the view of the output held on the VOQ's row. Every
  fetch must reach the view by cycle d+3, the gaps must not exceed three
  cycles and the ten dispatches must take at most 21 cycles;
* out of service: VOQs of five to seven frames, from which the owner takes
  one to three frames and stops. After 20 cycles with both chain heads
  checked in the table, another uplink takes as many, and after another 20
  cycles the packet path takes the rest. Order and count are checked at
  every dispatch by the reference FIFO and at the end;
* forwarding: a fetch meets a queued write to its own entry, with and without
  older writes ahead of it in the bank;
* reads meeting writes: a dispatch whose fetch reads bank b, a second
  output's fetch in bank b and a splice on every port of the dispatch's
  parity whose link write goes to bank b, all in one cycle, four times;
* cuts on output 0: a cut after the walker loaded the next frame, a tail freed
  beside the streaming next frame while six ports write links, and two cuts
  with the tail held, each taken within 12 cycles;
* late close: with the tail held on an earlier cut, a frame is cut and its
  rest parked from the even or the odd chain while the next frame's dispatch
  is in flight, and the close comes one to eight cycles after the cut. The
  next frame's first request must be its first cell;
* random mix: enqueues of 64 to 9,216 bytes, dispatches, closes and restores
  for 6,000 cycles (``+cycles``), after which every VOQ is drained.

With ``+round_trip`` the testbench runs one case instead (``qm.round_trip``).
Every output serves a VOQ of 12 frames of its own, all starting in one
cycle, as an uplink does: a frame is dispatched two cycles after the view
first showed it and at least three cycles after the output's previous
dispatch. The round trip from the dispatch of F to that of F+2 must not
exceed six cycles for any frame, over 16 rounds on VOQs of changing rows and
classes.

Every phase has a cycle budget and a run that exceeds it fails and stops. The
run ends with the coverage checks of the cases above and a check that every
cell is back.

Results
-------

Each run ends with its ``N passed, N failed`` line. The runs below are in the
simulator (``make test-one RUN=qm.<name>.sim``).

=======================================================  ====  =========  ======  ========  ======
build                                                    seed  checks     frames  restores  result
=======================================================  ====  =========  ======  ========  ======
default                                                  1     3,120,182  2,511   1,406     pass
default                                                  2     2,997,030  2,394   1,548     pass
NUM_PORTS=4, NUM_DESTS=16, NUM_CELLS=4096                4     1,427,246  1,497   741       pass
NUM_PORTS=16, NUM_DESTS=128, NUM_CELLS=4096, 32 banks    3     2,500,879  822     109       pass
=======================================================  ====  =========  ======  ========  ======

In Verilator, from random register values, seed 1 of the default build
passed with 3,180,943 checks (``make test-one RUN=qm.seed1.vl VL_JOBS=2``).

The 16-port run has ``+short`` and ``+cycles=600``: up to three frames
instead of five in the restore case, two bank rounds instead of four, and 600
cycles of the random mix.

In the back-to-back case the ten dispatches of one VOQ took 21 cycles with
gaps of at most three, and the slowest of the 24 timed fetches reached the
view three cycles after its dispatch. Before the view took returning fetches
the same case gave 26 cycles and four. The out-of-service case served six
VOQs again, each by a second uplink and the packet path, with every frame in
order.

The round-trip run (``make test-one RUN=qm.round_trip.sim``, seed 5) fails:

=============  ===============
round trip     times
=============  ===============
6 cycles       1,372
7 cycles       62
8 cycles       6
=============  ===============

All nine outputs start in one cycle and stay close to one another, so their
fetches often meet at a frame-link bank. A fetch that meets two others waits
two cycles, which the round trip does not absorb (Known limits and the known
issues). The banks are those of the frames' first cells, which the
testbench takes from a pool that its read-path model refills, so the counts
move with any change of request timing. Seeds 6, 7 and 8 give 1,350, 1,375
and 1,385 round trips of six cycles, and at most nine, eight and eight cycles.

The pipeline model (``make model``) passes with 2,714 states and checks that
no dispatch leaves the frame behind the head hidden from the view. The order
proof ``qm_order`` (``make formal``) checks the same at the view: a tracked
frame standing behind a head that is dispatched is shown as ``next`` in the
next cycle. It passes at depth 9 in 225 s alone on the shared machine,
within its time limit of 1,500 s. Its simulator twin passes seeds 1 and 2 (``make test-one
RUN=formal_qm_order.seed1.sim``), and fails at once with the view no longer
taking returning fetches.

Verilator lint with ``-Wall`` and slang, the latter also with the checkers
bound, are clean on the whole design at the default build
(``build/lint/vl-default.ok``, ``slang-default.ok`` and
``slang-sva-default.ok`` of the Makefile). The mutant rows of the changed
files, ``m02``, ``m09``, ``m22`` and ``m34``, are each killed by their test.

At the top level in the simulator, ``rate_line64`` (100.04% of line rate on
every uplink), ``rate_line65`` (100.00%), ``rate_slot64``,
``p12_c32k_line65`` (100.11% on uplink 0), ``p16_line65``,
``rate_packet64``, ``rate_packet64_voq``, ``smoke``, ``mix64``, ``mix65``,
``commit`` and every ``sched_*`` test pass, and so do the default-build
ones among them in Verilator (``make test-one RUN=top.<name>.vl
VL_JOBS=2``).

Known limits
------------

* A fetch that waits two or more cycles at its frame-link bank lengthens the
  round trip of its VOQ by a cycle for each cycle past the first. The banks
  are chosen by the first cells of the frames, so nothing keeps three
  outputs from fetching from one bank in the same cycle.
* ``qm_drn_rst_ready`` rises one cycle after ``drn_qm_rst_valid`` at the
  earliest, so restores of one close go at most every other cycle.
