htm_qm
======

The queue manager keeps every enqueued frame in its VOQ until an output
dispatches it, then walks the frame's cells into read requests. It is two
parts under the wrapper ``htm_qm``, which only connects them:

* ``htm_qm_table`` holds the VOQ table and the frame-link RAM. It does the
  enqueues, dequeues and restores, and serves the views, ``qm_nonempty`` and
  the starvation scan.
* ``htm_qm_walk`` holds the cell-link RAM, one cell walker per output and the
  reclaim walker.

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
stamp           STAMP_W      service stamp
==============  ===========  ==========================================================

The frame-link RAM has one entry per cell, indexed by a frame's first cell,
in ``NUM_BANKS`` single-port banks of ``BANK_DEPTH`` x ``DESC_W``. The entry of
frame F holds the descriptor of the frame behind F. Every frame in a VOQ
except the tail has a valid entry, so the table only ever caches the first two
frames of a queue.

Enqueue onto a VOQ that is not empty writes the link entry of the old tail
with the new descriptor and moves the tail. If nothing stood behind the head,
the descriptor is also written into ``next``. Enqueue into an empty VOQ writes
the head. A dequeue moves ``next`` into the head. If the new head is not the
tail, the slot behind it is marked not ready and its link entry is fetched.

A restore puts the rewound frame in front of the head. Its link entry is
written with the old head's descriptor, ``next`` takes the old head, and any
fetch still out for the VOQ is dropped. On an empty VOQ the restored frame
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

This section is written with the walker.

Verification
------------

The bound checker ``htm_qm_sva`` covers the table's handshakes, the ready
parity, the walker hand-off, acceptance within two cycles, dequeues only from
non-empty VOQs, no dequeue of a descriptor still being fetched, one dequeue
per VOQ per cycle and the head-before-next invariant.

The unit testbench ``dv/unit/qm/tb_htm_qm.sv`` drives ``htm_qm`` through its
ports. Its reference is a per-VOQ FIFO of descriptors written from the
specification, updated at each transfer in the order dequeue, restore,
enqueues. It checks every dispatched descriptor and walker hand-off, the views
and ``qm_nonempty`` two cycles late, and the scan stamp. Its read-path model
checks that each frame's cells arrive in chain order with the right metadata,
and its ingress model checks that the reclaim walker frees exactly the cells
of each discarded frame. Directed cases cover the same-cycle collisions above,
restores into empty and non-empty VOQs, and back-to-back dispatches of one
VOQ, which must be spaced exactly two cycles. A random phase then mixes
enqueues, discards, dispatches, closes and restores, and the test ends only
when every frame has left and every cell is back.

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
default                                                  1     pass           pass
default                                                  2     pass           pass
NUM_PORTS=4, NUM_DESTS=16, NUM_CELLS=4096                4     pass           pass
NUM_PORTS=16, NUM_DESTS=128, NUM_CELLS=4096, 32 banks    3     fail           pass
=======================================================  ====  =============  =============

In the simulator's 16-port run one port's discard is never accepted
(``qm_ing_dis_ready`` stays low for 2,000 cycles), so the drivers do not
finish and the run fails. Every other check of that run passes. Verilator
draws other random numbers for the same seed and does not meet the stall.

Verilator lint with ``-Wall`` and slang are clean on the table at the default
build, at 4 ports with 16 destinations and 4,096 cells, at 12 ports with
4,096 cells, and at 16 ports with 128 destinations and 4,096 cells.

Known limits
------------

* A fetch that loses its bank to another output's fetch delays that output's
  next dispatch by two cycles.
* ``next_valid`` in the view lags a dequeue by the fetch latency.
