Cell walkers
============

``htm_qm_walk`` holds the cell-link RAM, one cell walker for every output and
the reclaim walker. A walker turns each dispatched frame into cell read
requests, in cell order, by following the frame's two link chains at once.
The reclaim walker does the same for discarded frames and frees their cells.

Structure
---------

==============  ================================================================
module          contents
==============  ================================================================
htm_qm_walk     discard holding registers, the output walkers, two reclaim walkers,
                the free register
htm_qm_clink    link write slots, per-bank arbitration, the link banks
htm_qm_walker   frame queue, walk context, two chain queues, request register,
                close
==============  ================================================================

A reclaim walker is an ``htm_qm_walker`` with a queue of two frames. The class
of a discarded frame travels in the class field of the VOQ, and a reclaim
walker never sees a close.

Cell-link RAM
-------------

The RAM has ``NUM_BANKS`` single-port banks of ``BANK_DEPTH`` x ``CELL_W``
bits, selected by the bank field of the cell pointer. Each ingress port has
two write slots. A link write transfers into a free slot, and
``qm_ing_link_ready`` is high when a slot will be free in the next cycle. The
readers are the two chains of every walker, ``2 x NUM_OUTPUTS + 4`` in all.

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
--------------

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
-----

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
-------

Each ingress port has one holding register for a discard, and
``qm_ing_dis_ready`` is high while it is empty. One held discard a cycle moves
to a reclaim walker, by round robin over the ports. The two reclaim walkers
take frames in turn, or whichever has room. Each frees the cells of its frames
in cell order, with the port of the descriptor and the class of the discard,
and the two alternate into the free register behind ``qm_free_*``. One walker
frees a long frame at two cells per three-cycle link round trip, so two are
needed to come near the one cell a cycle that the free port takes.

Timing
------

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
------------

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
at its four builds with this checker bound. In its 16-port build, with the
discards backed up, the two reclaim walkers freed about 0.75 cells a cycle,
where one walker had freed 0.6 and the build had timed out.
