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

Fetch timing
------------

A fetch is issued in the cycle after its dispatch and, with its bank free, is
granted in that cycle. The descriptor returns one cycle later and is
forwarded into a dequeue of the same cycle. The view shows it two cycles after
that.

===========  ============================================================
cycle        event
===========  ============================================================
d            dispatch of F, ``next`` becomes the head
d+1          link read of F granted
d+2          descriptor in the table, or forwarded into a dispatch of d+2
d+4          ``next_valid`` of the new head at the view
===========  ============================================================

The microarchitecture bounds this at cycle d+6, which leaves two cycles for a
fetch that waits behind other fetches at its bank. The unit testbench holds a
VOQ's view on its row while it is dispatched as fast as the view allows and
fails any fetch that reaches the view later than d+6.

An output's next dispatch is accepted only once its previous fetch has been
granted a bank, so that fetch has returned by the cycle the dispatch moves its
slot. The head is therefore always held in the table, and
``qm_drn_view_head_ready`` is high exactly when ``qm_drn_view_head_valid``
is. The drain may still wait for it as the microarchitecture describes. With
the drain taking a VOQ again as soon as the view allows, the gaps between its
dispatches alternate between two and four cycles, one every third cycle on
average.

Rates and ready
---------------

Ports and outputs run in pairs of cycles: port p and output o are served in
cycles whose parity is that of their index. The table therefore has
ceil(P/2) enqueue lanes and ceil((P+1)/2) dispatch lanes. Every ready is a
flop.

==================  ==============================================================
ready               high in a cycle of its parity, unless
==================  ==============================================================
qm_ing_enq_ready    a frame-link write queue is near full
qm_drn_disp_ready   the output's last descriptor fetch has not been granted a bank
qm_drn_rst_ready    (any cycle) no restore was presented in the cycle before, one
                    transferred then, its VOQ was dispatched then, a fetch of its
                    VOQ waits or is granted, or a frame-link write queue is near
                    full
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

The link entry that an enqueue writes is picked after that register. The
table passes, for each enqueue lane, the tail and pretail of its VOQ as they
stand in the table and a one-hot pick among them, the restored frame and the
frames of the lanes before it, and the frame links form the entry from the
registered values. The splice chain then works on picks of a few bits instead
of cell pointers.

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
pop, which drives every slot of the queue. The next step would be to pass the
head and next flags and the chain's matches in the same way and form the
valid flag after the register too.

Views, nonempty and scan
------------------------

The view row is registered, the row of 8 entries is read in the next cycle
and registered again, so output o sees in cycle t the row named in t-2 with
the table at the end of t-2. ``next_valid`` of a class is high only while the
descriptor behind the head is in the table, so it is low for two cycles after
a dispatch that starts a fetch. ``head_len`` and ``next_len`` are defined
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

==============  ================================================================
module          contents
==============  ================================================================
htm_qm_walk     the cell-link RAM and the output walkers
htm_qm_clink    link write slots, per-bank arbitration, the link banks
htm_qm_walker   frame queue, walk context, two chain queues, request register,
                close
==============  ================================================================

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

Output walkers
~~~~~~~~~~~~~~

Frames from ``tbl_walk_*`` enter a queue of ``DISP_MAX`` entries, which the
drain's limit keeps from overflowing. The head frame is loaded into the walk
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

Close
~~~~~

While ``drn_close_req`` is high the walker loads no frame and drops one queued
frame a cycle. The walk context is abandoned unless its sequence number is
``rd_qm_busy_seq`` while ``rd_qm_busy_valid`` is high. A cell at the head of a
chain queue leaves only if it belongs to that frame, and every other head is
dropped. ``qm_close_ack`` rises once the frame queue, the context, both chain
queues and the request register are empty and no link read is in flight. It
stays high until ``drn_close_req`` falls. It is a flop, so it falls one cycle
after ``drn_close_req``.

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
runs with this checker bound (see Results).

Verification
------------

The bound checker ``htm_qm_sva`` covers the table's handshakes, the ready
parity, the walker hand-off, acceptance within two cycles, dequeues only from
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
chain order with the right metadata.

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
  fetch must reach the view by cycle d+6, the gaps must not exceed four
  cycles and the ten dispatches must take at most 27 cycles;
* forwarding: a fetch meets a queued write to its own entry, with and without
  older writes ahead of it in the bank;
* reads meeting writes: a dispatch whose fetch reads bank b, a second
  output's fetch in bank b and a splice on every port of the dispatch's
  parity whose link write goes to bank b, all in one cycle, four times;
* random mix: enqueues of 64 to 9,216 bytes, dispatches, closes and restores
  for 6,000 cycles (``+cycles``), after which every VOQ is drained.

Every phase has a cycle budget and a run that exceeds it fails and stops. The
run ends with the coverage checks of the cases above and a check that every
cell is back.

Results
-------

Each run ends with its ``N passed, N failed`` line. The simulator runs below
are of the final RTL (``make test-one RUN=qm.<name>.sim``).

=======================================================  ====  =========  ======  ========  ======
build                                                    seed  checks     frames  restores  result
=======================================================  ====  =========  ======  ========  ======
default                                                  1     2,570,177  2,493   1,447     pass
default                                                  2     2,461,436  2,482   1,619     pass
NUM_PORTS=4, NUM_DESTS=16, NUM_CELLS=4096                4     985,204    1,435   961       pass
NUM_PORTS=16, NUM_DESTS=128, NUM_CELLS=4096, 32 banks    3     1,235,097  740     161       pass
=======================================================  ====  =========  ======  ========  ======

In every run the back-to-back case gave ten dispatches of one VOQ in 26
cycles with gaps of at most four, and the slowest of the 24 timed fetches
reached the view four cycles after its dispatch, against the bound of six. In
the bank case each round had a read and the writes of two to eight splices
reach one bank in the same cycle. At seed 1, 693 restores went in front of two
or more frames and wrote a link, and 102 splices wrote the link entry of a
restored frame. Fetches forwarded from a queued write were two to four a run.
The 16-port run has ``+short`` and ``+cycles=600``: up to three frames
instead of five in the restore case, two bank rounds instead of four, and 600
cycles of the random mix.

In Verilator, from random register values (``+verilator+rand+reset+2``), the
same tests passed: seed 1 of the default build with 2,473,053 checks, the
4-port build with 1,051,250 and the 16-port build with 1,330,457
(``make test-one RUN=qm.<name>.vl VL_JOBS=1``). On the shared machine, under
load averages of 13 to 60, the default build and run took 354 CPU seconds and
the 16-port build and run 780 CPU seconds, of which the run was about 112 s.
The 16-port figure is above the ten minutes of one core that the plan allows
for it (see the known issues).

Three planted faults each failed the default run at seed 1: a restore that
writes the head instead of the frame behind it into the restored frame's link
entry (40 failed checks), a splice that writes the tail's link entry instead
of the pretail's (27,627), and a frame-link bank that never forwards from its
write queue (18).

The formal proofs ``qm_order`` and ``walk_progress`` (``make formal``) pass,
in 91 s and 41 s, and so do the simulator runs of their harnesses.

Verilator lint with ``-Wall`` is clean on the whole design at the default
build. slang is clean on the whole design with the checkers bound at the
default build, and on the unit testbenches of the queue manager and the two
proofs.

At the top level, in this tree and in the simulator, ``smoke`` (1,704 checks)
and ``mix64`` (322,459) pass. ``rate_line64`` and ``rate_line65`` still fail
as the known issues describe (64.5% and 65.3% of line rate on every uplink),
because the drain in this tree does not yet take a VOQ again on
``head_ready``.

Known limits
------------

* A fetch that loses its bank to another output's fetch delays that output's
  next dispatch by two cycles, and can delay the fetched frame at the view
  past cycle d+6.
* ``next_valid`` in the view lags a dispatch that starts a fetch by four
  cycles, so the drain takes one VOQ every third cycle on average.
* ``qm_drn_rst_ready`` rises one cycle after ``drn_qm_rst_valid`` at the
  earliest, so restores of one close go at most every other cycle.
