htm_qm
======

The queue manager keeps every enqueued frame in its VOQ until an output
dispatches it, then walks the frame's cells into read requests. It is two
parts under the wrapper ``htm_qm``, which only connects them:

* ``htm_qm_table`` holds the VOQ table and the frame-link RAM. It does the
  enqueues, dequeues and restores, and serves the views, ``qm_nonempty`` and
  the starvation scan.
* ``htm_qm_walk`` holds the cell-link RAM, one cell walker per output and the
  reclaim walkers.

For each accepted dispatch the table hands the descriptor, VOQ and sequence
number to the walker on ``tbl_walk_*`` in the transfer cycle.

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
next ready      1            its descriptor is in ``next``; low while it is being fetched
next            DESC_W       descriptor of the frame behind the head
tail            CELL_W       first cell of the last frame
pretail         CELL_W       first cell of the frame ahead of the tail
stamp           STAMP_W      service stamp
==============  ===========  ==========================================================

The frame-link RAM has one entry per cell, indexed by a frame's first cell,
in ``NUM_BANKS`` single-port banks of ``BANK_DEPTH`` x ``DESC_W``. The entry of
frame F holds the descriptor of the frame behind F. Every frame in a VOQ
except the tail has a valid entry, so the table only ever caches the first two
frames of a queue.

Enqueue onto a VOQ that is not empty writes the link entry of the old tail
with the new descriptor, moves the old tail into ``pretail`` and the new frame
into the tail. If nothing stood behind the head, the descriptor is also written
into ``next``. Enqueue into an empty VOQ writes the head. A dequeue moves
``next`` into the head. If the new head is not the tail, the slot behind it is
marked not ready and its link entry is fetched.

Whether the new head is the tail is decided from the old head: a third frame
is queued exactly when ``next`` is valid and the head's first cell differs from
``pretail``. Both are flops, so the decision never waits for a descriptor that
returns from the frame-link RAM in the same cycle. The returned descriptor is
data only. A slot that is not ready takes the return bus every cycle, and only
its ready flag waits for the hit.

A restore puts the rewound frame in front of the head. Its link entry is
written with the old head's descriptor, ``next`` takes the old head, and any
fetch still out for the VOQ is dropped. If the old head was the only frame,
the restored frame becomes ``pretail``. On an empty VOQ the restored frame
becomes head and tail.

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
qm_drn_rst_ready    a frame-link write queue is near full (any cycle)
==================  ==============================================================

A dispatch is accepted within two cycles unless the fetch of the output's
previous dispatch is still waiting for its bank. A fetch is issued the cycle
after its dequeue and returns one cycle later, and the returning descriptor is
forwarded into a dequeue of the same cycle. Dispatches of one VOQ from its
output therefore run every other cycle with no gap, as long as no other
output's fetch meets the same bank.

Same-cycle resolution
---------------------

All operations of one cycle on a VOQ are applied in the entry in a fixed
order: the returning fetch, the dequeue, the restore, then the enqueues in
port order. Each enqueue lane derives its splice point from the same chain, so
two ports enqueueing into one VOQ in one cycle splice one behind the other.
The cases that were known to lose frames resolve as follows:

* Dequeue of the only frame while another is spliced on: the dequeue empties
  the VOQ first, and the enqueue then writes the head.
* Splice onto a tail that is the head: the descriptor goes into ``next``,
  and no fetch is issued, because a fetch is only issued when the new head is
  not the tail.
* A fetch in flight never reads the link entry that a splice of the same or
  a later cycle writes, because that entry belongs to the tail.
* A restore while a fetch is out fills ``next`` itself and cancels the fetch
  lane, so the returning read is dropped.

Frame-link banks
----------------

Each bank (``htm_qm_flink_bank``) has one port shared by reads and writes.
Reads come from the per-output fetch lanes, one outstanding per output, and a
round-robin arbiter picks one a cycle. Writes wait in an ordered queue of
``2 x (ceil(P/2) + 1) + 4`` entries and use the port in cycles without a read.
A read whose address matches a queued write takes the youngest match instead
of the RAM word. Writes are registered once before they enter the queue.
Enqueue and restore ready fall when a queue holds more than four entries,
which leaves room for the two cycles of writes that a registered ready lets
through.

Table timing
------------

The descriptor returning from the frame-link RAM fans out to every entry, so
nothing but data follows it. The fetch lane decodes the VOQ of its fetch into
a row one-hot and a class one-hot when the fetch starts, and an entry's hit is
one AND of two flops. The dispatch, enqueue and restore VOQs are decoded once
in the same way for all entries. In a frame-link bank the pop of the write
queue follows the read arbitration, so each push lane's slot is counted
without the pop, and the pop picks between two candidate slots at the end.
The forwarding compare uses the registered index of the granted read in the
data cycle instead of the arbitrated index in the grant cycle.

Synthesis at the slow corner against the 2,083 ps clock, with ideal clocks
and fan-out wire loads, before any repair, gave the following worst slack.
The unit runs give 40% of the cycle to every port.

=========================================  ===========  =============================
run                                        worst slack  worst endpoint
=========================================  ===========  =============================
whole design, before the change            -352 ps      ``ent_next_q`` of an entry
``htm_qm`` alone, pretail and hit decode   -64 ps       frame-link write queue slot
``htm_qm_flink`` alone, before the bank    -57 ps       frame-link forwarding register
``htm_qm_flink`` alone, after the bank     +71 ps       ``ret_desc`` port
=========================================  ===========  =============================

The ``htm_qm`` run after the pretail change took 63 minutes and was not
repeated after the bank change. In it the entries met timing, the walk met it
with 449 ps to spare, and ``qm_drn_disp_desc``, which is combinational from
``drn_qm_disp_voq`` through the table, met it with 57 ps. It has 956,114
cells, 109,731 flops and 48 RAM macros.

Views, nonempty and scan
------------------------

The view row is registered, the row of 8 entries is read in the next cycle
and registered again, so output o sees in cycle t the row named in t-2 with
the table at the end of t-2. ``next_valid`` of a class is high only while the
descriptor behind the head is in the table, so it can be low for a few cycles
after a dequeue while the fetch is out. ``qm_nonempty`` is a registered copy
of the head-valid flags and so shows the same table state as the views. The
scan stamp is registered from the stamp of the named VOQ as it stands in the
cycle of the request.

The stamp is ``timebase_ns[STAMP_SHIFT +: STAMP_W]`` of the cycle of each
dequeue and of each change from empty to not empty.

Cell walkers
------------

``htm_qm_walk`` holds the cell-link RAM, one cell walker for every output and
three reclaim walkers. A walker turns each dispatched frame into cell read
requests, in cell order, by following the frame's two link chains at once.
The reclaim walkers do the same for discarded frames and free their cells.

Structure
~~~~~~~~~

==============  ================================================================
module          contents
==============  ================================================================
htm_qm_walk     discard holding registers, the output walkers, three reclaim
                walkers, the free register
htm_qm_clink    link write slots, per-bank arbitration, the link banks
htm_qm_walker   frame queue, walk context, two chain queues, request register,
                close
==============  ================================================================

A reclaim walker is an ``htm_qm_walker`` with a queue of two frames. The class
of a discarded frame travels in the class field of the VOQ, and a reclaim
walker never sees a close.

Cell-link RAM
~~~~~~~~~~~~~

The RAM has ``NUM_BANKS`` single-port banks of ``BANK_DEPTH`` x ``CELL_W``
bits, selected by the bank field of the cell pointer. Each ingress port has
two write slots. A link write transfers into a free slot, and
``qm_ing_link_ready`` is high when a slot will be free in the next cycle. The
readers are the two chains of every walker, ``2 x NUM_OUTPUTS + 6`` in all.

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
and 10 read quads, where one over every requester would span 32 and 38 and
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

Reclaim
~~~~~~~

Each ingress port has one holding register for a discard, and
``qm_ing_dis_ready`` is high while it is empty. One held discard a cycle moves
to a reclaim walker, by round robin over the ports. The three reclaim walkers
take frames in round-robin order among those with room. Each frees the cells
of its frames in cell order, with the port of the descriptor and the class of
the discard, and a round robin over the walkers with a cell loads the free
register behind ``qm_free_*``.

The free port takes one cell a cycle, which is the most the unit can reclaim.
One walker frees a long frame at two cells per three-cycle link round trip.
Two walkers reach the port's rate only while their link reads find the banks
idle. With the output walkers and the link writes busy, their reads wait for
grants, and two walkers freed 0.942 to 0.969 cells a cycle (see Results). A
third walker keeps enough reads in flight to fill every cycle of the port.
With an even number of ports the walkers before it leave one read quad half
used, and the third walker's chains fill it, so the bank arbitration does not
grow.

Timing
~~~~~~

Every request, grant and chain flag is a flop, and the one-hot bank of each
request is decoded when the request is loaded. The bank arbitration takes the
registered requests to registered grants in one cycle. The address mux after
the grant and the data mux after the bank each have a cycle of their own.

We synthesized the unit alone at the slow corner against the 2,083 ps clock,
with 30% of the cycle given to each port, ideal clocks and fan-out wire loads,
before any repair.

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
a_req_hold, a_free_hold   a request and a free hold until they transfer
a_queue_room              a dispatch never meets a full frame queue
a_ack_in_close            the acknowledge follows a close request
a_ack_held, a_ack_falls   it holds through the close and falls after it
a_close_keep              a request loaded in a close is of the frame in
                          progress
a_free_count              each reclaim walker frees its frames in order, each
                          exactly ceil(length / 64) cells, first and last
                          marked, with the frame's port
a_link_hold, a_dis_hold   the ingress holds link writes and discards
========================  ======================================================

A standalone testbench with its own model of the link contents drove the unit
in both simulators. It writes the chains of random frames (1 to 9,216 bytes)
from every port, dispatches them on every output, sometimes in the cycle of
their last link write, applies random read and free backpressure, closes
outputs at random with and without a frame in progress, and re-dispatches the
rewound frames. Cells are freed one by one as the egress would, and a freed
cell's link entry is often rewritten at once. Every request and free is
checked against the model, and no cell may leak. The table below is from the
four-state simulator. Verilator ran one seed of each of the first three
configurations, with the checker bound, and passed. Five planted faults (a
wrong last cell, reads ahead of writes, a lone cell released before its link
read, no kept frame in a close, no drop in a close) each failed the testbench.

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

The unit testbench of ``htm_qm`` is the lasting test of the walker. It passes
at its four builds with this checker bound, and it measures the reclaim rate
(see Results).

Verification
------------

The bound checker ``htm_qm_sva`` covers the table's handshakes, the ready
parity, the walker hand-off, acceptance within two cycles, dequeues only from
non-empty VOQs, no dequeue of a descriptor still being fetched, no fetch of
the link entry of a tail, one dequeue per VOQ per cycle and the
head-before-next invariant. The tail check compares the fetched cell with the
VOQ's tail, so it also checks the ``pretail`` decision against the full
compare that it replaced.

The unit testbench ``dv/unit/qm/tb_htm_qm.sv`` drives ``htm_qm`` through its
ports. Its reference is a per-VOQ FIFO of descriptors written from the
specification, updated at each transfer in the order dequeue, restore,
enqueues. It checks every dispatched descriptor and walker hand-off, the views
and ``qm_nonempty`` two cycles late, and the scan stamp. Its read-path model
checks that each frame's cells arrive in chain order with the right metadata,
and its ingress model checks that the reclaim walker frees exactly the cells
of each discarded frame. Directed cases cover the same-cycle collisions above,
restores into empty and non-empty VOQs, and back-to-back dispatches of one
VOQ, which must be spaced exactly two cycles. Five reclaim bursts follow. In
each, every port keeps two discards waiting until 16,384 cells have been
discarded, the free port always takes, and in two of them frames are enqueued
and dispatched meanwhile. The rate counts frees in the cycles where a port's
discard has been held off for two cycles or more, after 64 cycles of warm-up,
so that the unit and not the testbench sets the pace. Each burst prints its
rate and fails below 0.999 cells a cycle. The free port takes at most one cell
a cycle, so this allows one missed cycle in a thousand for a moment when every
walker waits for a link read. A random phase then mixes enqueues,
discards, dispatches, closes and restores, and the test ends only when every
frame has left and every cell is back.

The case of a restore meeting a descriptor fetch in flight is not reached,
because every restore follows a close handshake that outlasts the fetch. The
entry drops a late fetch on its own in that case, and the fetch lane cancels
it as well.

Results
-------

Each run ends with its ``N passed, N failed`` line. Verilator ran with random
initial state (``+verilator+rand+reset+2``).

=======================================================  ====  =============  =============
build                                                    seed  simulator      Verilator
=======================================================  ====  =============  =============
default                                                  1     pass           not run
default                                                  2     pass           not run
NUM_PORTS=4, NUM_DESTS=16, NUM_CELLS=4096                4     pass           fail
NUM_PORTS=16, NUM_DESTS=128, NUM_CELLS=4096, 32 banks    3     pass           not run
=======================================================  ====  =============  =============

The Verilator run at 4 ports passes every check except the coverage check of a
fetch forwarded from a queued frame-link write, which it never met. Such a
fetch is rare, one to eight in each simulator run, and the reclaim bursts
shift the random draws of the phases after them. The default and 16-port
builds were not run in Verilator after these changes.

The reclaim rate of each burst, in cells a cycle over the backlogged cycles,
was as follows in the simulator. The last column is the default build, seed 1,
with two reclaim walkers, which is how the third walker was found to be needed.

====================  =========  =========  ======  =======  ================
burst                 default 1  default 2  4-port  16-port  two walkers
====================  =========  =========  ======  =======  ================
mixed lengths         1.0000     1.0000     1.0000  1.0000   1.000
9,216 bytes           1.0000     1.0000     1.0000  1.0000   1.000
64 to 256 bytes       1.0000     1.0000     1.0000  1.0000   1.000
mixed, with traffic   1.0000     1.0000     1.0000  1.0000   0.969 (fails)
9,216, with traffic   0.9999     1.0000     1.0000  1.0000   0.942 (fails)
====================  =========  =========  ======  =======  ================

Verilator lint with ``-Wall`` is clean on ``htm_qm`` at the default build, at
4 ports with 16 destinations and 4,096 cells, at 12 ports with 4,096 cells and
32 banks, and at 16 ports with 128 destinations, 32,768 cells and 32 banks.
slang is clean on the whole design with the checkers bound at the four lint
builds, and on the unit testbenches of the table and the two proofs.

Known limits
------------

* A fetch that loses its bank to another output's fetch delays that output's
  next dispatch by two cycles.
* ``next_valid`` in the view lags a dequeue by the fetch latency.
