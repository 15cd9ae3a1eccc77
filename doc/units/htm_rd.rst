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
htm_rd_bank    one per bank: push arbitration, urgent and normal request queues,
               head age and hold
htm_rd_out     one per output: reorder buffer, bank candidate, cell stage, output
               register, free queue, frame state, close, drain and event pulses
=============  ===================================================================

Requests and the reorder buffer
-------------------------------

Each output has a reorder buffer of ``ROB_DEPTH`` (16) slots used as a ring.
A request takes the slot at the tail when it transfers, so slots are in
request order. The cell pointer and meta of a slot are kept in flops, and the
512-bit words in an ``htm_ram_1r1w`` of 16 words. ``rd_qm_req_ready`` is the
inverted top bit of the slot count, a flop, because the count never exceeds
``ROB_DEPTH``. A slot is released from the head only after its word has
returned, so a slot is never reused while a read for it is in flight.

The release decision is the longest path of the unit, so it starts from flops.
The head slot's pointer and meta are copied into a register of their own, and
its ready bit and the next head pointer are kept ahead in flops as well. When
a request lands in the slot that becomes the head, the copy is taken from the
request port.

A second pointer walks the slots in order and loads each into the output's
bank candidate register with its bank, index and tag. From there the
candidate is pushed into the request queue of its bank.

Bank queues and read issue
--------------------------

Each bank takes at most one push a cycle, by round robin over the outputs
whose candidate names it. A bank has a normal queue of eight entries and an
urgent queue of two. A candidate is urgent when it is the first cell of a
frame, no frame is in progress on its output, and it is the oldest slot of the
buffer. It goes to the urgent queue if that has room.

A bank that is not in ``ing_bank_wr_mask`` offers the head of its urgent
queue, or else the head of its normal queue, to the output lane the entry
names. Each output lane grants one offer a cycle: an urgent offer first
(lowest bank), otherwise by round robin over the banks. A bank whose offer is
refused keeps it and offers it again in the next cycle. The granted offers are
``rd_buf_rd_*``.

``rd_buf_rd_valid`` depends on ``ing_bank_wr_mask`` of the same cycle, because
``htm_buf`` performs the reads and writes that appear in one cycle together.
This is the one combinational path of the unit across a boundary. It runs from
the ingress write registers through the mask decode, the offer and the lane
round robin (up to 32 banks) into the read registers of ``htm_buf``.

A bank whose head has waited ``HOLD_AGE`` (6) cycles, or whose urgent queue
holds an entry that was not issued this cycle, raises ``rd_ing_bank_hold`` in
the next cycle, and the ingress stops allocating cells there. The hold is
needed when one bank is written in every cycle, which happens when the number
of ports equals the number of bank pairs.

From a request transfer to the first beat on the bus takes nine cycles when
nothing waits: two to the bank queue, one to issue, ``BUF_RD_LAT`` to the
return, one to mark the slot, one into the cell stage and one into the output
register.

Egress framing
--------------

The head slot is read from the data RAM when its word is back and the cell
stage will be free. The RAM output register is the cell stage. A cell of more
than 32 bytes leaves as two beats, otherwise as one. ``tkeep`` covers the
cell's bytes of each beat from byte 0, ``tlast`` is set on the last beat of
the frame's last cell, and ``tuser`` is ``{0, port, row, class}`` from the
meta, with the row zero-extended to ``DEST_W``.

Beats are loaded into the output register, which drives ``m_axis_*`` and
``pkt_axis_*``. A new beat is loaded in the cycle the register empties or
transfers, so an output sends one beat a cycle when the sink is ready and the
data is there. ``tvalid`` falls between beats only when the next cell is late.

The first beat of a frame is loaded only in a cycle where ``drn_rd_start_ok``
is high, ``drn_rd_start_ok_seq`` equals the frame's ``seq`` and
``drn_close_req`` is low. The frame is then *committed*. Its first beat
transfers in the next cycle or, if the sink is not ready, later.
``rd_qm_busy_valid`` and ``rd_qm_busy_seq`` describe the committed frame from
the cycle after the load until the frame ends, so a close that arrives while
the first beat waits in the register keeps that frame. The next frame can be
committed in the cycle the previous frame's last beat transfers.

Frees
-----

A cell is freed when the beat that completes it transfers, or, for a
truncated frame, when it is dropped from the cell stage or the head of the
reorder buffer. Frees wait in a queue of eight entries for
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
  its word returns,
* a cell of another frame in the cell stage is discarded.

``rd_close_ack`` is a flop. It rises when ``qm_close_ack`` is high, no request
is offered, no frame is committed, and the reorder buffer, cell stage, output
register and free queue are empty. It falls in the cycle after
``drn_close_req`` falls.

Truncation
----------

``drn_close_trunc`` comes with a close, or alone for one cycle after a
``circuit_down`` that ends the uplink's window. Either way it cuts the
committed frame if its last beat is not yet loaded, and the cut is kept until
the frame ends:

* without a close, a beat of the frame that is offered for the first time in
  that cycle, and is not its first beat, is marked at once with ``tlast`` and
  the error marker, and stays marked if the sink holds it,
* otherwise the next beat loaded is a truncating beat with ``tlast``, the
  error marker, and ``tkeep`` and data zero,
* the frame's remaining slots are marked done without a read, and every
  remaining cell is freed as it reaches the cell stage or the head.

A beat that the sink held from an earlier cycle is not changed, because the
stream must keep a held beat as offered. A close keeps the truncating beat of
its own, so the timing of a cut at the deadline is as before. The truncated
frame ends when its marked beat has transferred and its last cell has been
freed. The bytes of a marked beat are not counted in ``rd_ev_tx_bytes``.
Without ``drn_close_trunc``, or when the last beat was already loaded, the
frame ends normally.

With ``circuit_down`` in cycle D the flag is high in D+1, so the first beat of
a frame in progress that is offered after D is its end. A first beat offered
in D+1 is permitted, and ``drn_rd_start_ok`` is already low in D+1, so no
later first beat is loaded. A first beat loaded in D and held by the sink past
D+1 is the one exception, see the boundary notes of the drain unit.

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
a_no_read_in_write_cycle  no read names a bank in ``ing_bank_wr_mask``
a_one_read_per_lane       an output lane is named by at most one read a cycle
a_urgent_first            a lane with an urgent offer grants an urgent offer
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

The unit testbench ``dv/unit/rd/tb_htm_rd.sv`` runs ``htm_rd`` with
``htm_buf``. Its models write random frames into the banks through the write
port under the pair rotation and the hold, dispatch them to random outputs
with their own ``seq``, walk their cells with random gaps, give start
permissions (sometimes for a wrong ``seq``), close outputs with and without
truncation, cut uplink frames with ``drn_close_trunc`` alone for one cycle,
re-dispatch the rewound frames, and drive random ``tready`` and
``ing_rd_free_ready``. The expected bytes of each frame are the words the
writer model wrote. Each frame is checked for its bytes, ``tkeep``, ``tlast``,
``tuser`` and order, each free for its cell, port and class, once, and only
after the cell's last beat or for a truncated frame. A close must leave the
rewound frames unfreed and every cell of the ended frames freed. The run
has these phases:

* single frames on one output,
* random traffic on every output with random backpressure,
* frees taken in 5% of the cycles, so the free queue holds the egress back,
* one bank written in every cycle for 400 cycles while the reads of one
  output go on (hold and overtaking checked when ports equal bank pairs),
* twelve 9,216-byte frames streamed on one output beside random traffic,
* random traffic with random closes.

At the end every frame must have ended, every cell must be back in the pool
and the event counts must match. The test prints ``N passed, N failed``.

==========================  ====  ==========  ==============  ======  ======
ports, dests, cells, banks  seed  simulators  frames, closes  stream  result
==========================  ====  ==========  ==============  ======  ======
8, 64, 32768, 16            1     both        1944, 104       1.00    pass
8, 64, 32768, 16            2     both        1817, 90        1.00    pass
16, 64, 4096, 32            3     both        1962, 117       1.00    pass
4, 16, 4096, 16             4     both        1790, 75        1.00    pass
8, 64, 32768, 16            3-6   first       about 1,900     1.00    pass
12, 128, 32768, 32          3-6   first       about 1,900     1.00    pass
16, 64, 32768, 32           3-6   first       about 1,900     1.00    pass
==========================  ====  ==========  ==============  ======  ======

The first four rows are the unit's entries in the test list. Frames and closes
are from the first simulator. Stream is the beats a cycle
on the streaming output, from its first beat to its last. Lint was run at the
default build, at 4 ports, 16 dests and 4,096 cells, and at 16 ports and 128
dests. A reset in mid-traffic is not part of the unit test. The priority of
urgent reads is checked by the bound checker, but no test measures what it
gains.

Synthesized alone at the slow corner against 2,083 ps, the unit meets the
clock with 46 ps to spare. Before the head copy it missed by 263 ps, from the
head pointer through the 16-way read of the head slot and the release into
the cell stage. The port budgets of the unit constraints were not applied in
that run, so paths through the ports were not timed.

Boundary notes
--------------

* ``rd_buf_rd_*`` are combinational on ``ing_bank_wr_mask``, as described
  above, although the microarchitecture row does not mark them so.
* A frame is committed in the cycle of its start permission and its first
  beat transfers one cycle later at the earliest. With the drain's permission
  flop that is two cycles, up to 5 ns of ``timebase_ns``, after the fit
  check, so a ``START_LAG_NS`` of 4 ns can be 1 ns short.
* ``rd_drn_start``, ``rd_drn_retire`` and ``rd_drn_stall`` come one cycle
  after the cycle they describe.
