Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and who were given only the requirements and the plan. They worked concrete
cases through it and reported the faults they could show. A second review of
the plan later added six cases. Each row below gives the failing case, its
severity, what the design does about it, and the test or run that covers it.
Where the covering test does not exist yet, the row says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - A fit check projected from dispatch time lets an idle uplink dispatch a
       frame that fits to within a few ns of the deadline. Its first beat
       comes 10 to 19 cycles later, so its last byte leaves after slot end
       minus guard in nearly every backlogged slot.
     - high
     - Projection is max(now + L, busy-until) + wire time, with L the
       guaranteed dispatch-to-first-beat bound. busy-until is re-based on the
       actual first beat and pushed out by egress stalls. A second check gates
       the first beat itself (``start_ok``).
     - Uplink sinks check every last beat against the deadline in every
       top-level test, with sinks at bus rate (``uniform``) and at line rate
       with backpressure (``backpressure``). The ``htm_drain`` unit test
       checks the first-beat permission to the ns.
   * - 2
     - Same-VOQ operations in one cycle: dispatch of the only frame while
       another is spliced on loses a frame and leaks cells. A splice onto the
       prefetched descriptor while its frame-link read is in flight dispatches
       a stale descriptor and frees cells twice. Two ports enqueueing into one
       VOQ in one cycle lose one frame.
     - high
     - All operations on one VOQ in a cycle are resolved in one place, in the
       order dequeue, restore, enqueues by port. A splice onto a head or
       prefetched descriptor writes the table. A restore with a descriptor
       fetch outstanding fills the prefetched descriptor itself and drops the
       returning read. A splice never meets a fetch, because a fetch never
       reads the frame link of a tail. Frame-link accesses of a bank stay in
       order, with forwarding.
     - ``htm_qm`` unit testbench, directed collision cases and random mixes.
       Bounded formal proofs of per-VOQ order (``qm_order``) and free-list
       ownership (``flist``). The queue-table pipeline model of ``make model``.
   * - 3
     - circuit_down with dispatched, unstarted frames leaves their reads in
       bank queues and the reorder buffer. They go out on the next circuit to
       the wrong rack, and their cells are freed twice. A rewound frame never
       retires, so its fence deadlocks the VOQ and its PFC class.
     - high
     - Closing is a handshake. The drain stops, the walker stops, the read
       path drops the output's requests and buffered cells without freeing
       and acknowledges, and only then are the unstarted frames restored. A
       rewound frame retires when its restore is written. The selectors skip a
       VOQ with a restore pending.
     - ``htm_rd`` and ``htm_drain`` unit testbenches (close cases). The
       top-level ``backpressure`` test loses the circuit early in 20% of slots.
       ``sched_down_first`` loses it in the cycle of a first beat and serves
       the row on another uplink in the next slot, and ``sched_down_midframe``
       sends the rest on another uplink and on the packet path.
   * - 4
     - Drain start misses 24 cycles when every uplink opens at one boundary,
       because the first read queues behind older reads and writes, and when
       circuit_ready meets a boundary with a commit, because a full selection
       after ready takes about 22 cycles.
     - medium
     - Pre-selection before the boundary with the post-boundary tables, first
       frame dispatched at the boundary so its first cells wait in the reorder
       buffer, first-cell reads urgent at their bank. A commit inside the lead
       takes the following boundary.
     - Drain start is measured in every top-level test with circuits (at
       most 8 cycles). Ready on a commit's boundary cycle is in the
       ``htm_drain`` unit test. All uplinks opening in one boundary cycle,
       measured on each uplink: ``sched_all_open``.
   * - 5
     - A threshold commit that lowers XOFF under load reclassifies shared cells
       as headroom. The MAC's in-flight data then overflows headroom and
       lossless frames are dropped.
     - medium
     - Separate shared and headroom counts per (port, lossless class).
       Headroom is charged only for cells admitted past the threshold (or
       under XOFF), and a free refunds headroom first.
     - ``adm_thr_commit``: threshold commits under lossless load with the
       MAC at its 1 us pause delay, with ``DROP_HEADROOM`` zero after each.
   * - 6
     - In small builds 8 ports x 2 classes x 480 cells exceeds a 4,096-cell
       buffer. The shared pool wraps negative and lossy admission becomes
       unbounded.
     - high
     - Default headroom derived from NUM_CELLS, shared pool saturating at
       zero, and a threshold commit that leaves less than ``MIN_SHARED`` is
       refused with ``PSLVERR``.
     - Sweep builds at 4,096 cells (``sweep_uniform``, ``sweep_errors``).
       The refused over-reservation commit is in the ``commit`` test.
   * - 7
     - With 16 banks and up to 16 ports, 65-byte frames load the banks to
       126%. Groups of NUM_BANKS / NUM_PORTS truncate at 6 or 12 ports, so some
       banks are never written.
     - high
     - NUM_BANKS is the larger of 16 and the power of two at or above
       2 x NUM_PORTS, with rotation over NUM_BANKS / 2 pairs. The VOQ table
       takes enqueues and dequeues in port-pair and output-pair slots.
     - Lint of the 4, 8, 12 and 16-port builds, the ``htm_qm`` and ``htm_rd``
       unit tests at 16 ports, and the top-level sweep at 4 ports.
       ``p12_c32k_line65`` and ``p16_line65`` load every port of the 12 and
       16-port builds with 65-byte frames at line rate. Every frame is
       accepted, and both fail only on the uplink rate of short frames.
   * - 8
     - A starved VOQ returning from the packet path to its circuit waits for a
       9,216-byte packet-path frame. The first uplink beat comes about 370
       cycles after ready and the slot loses 0.74 us.
     - high
     - Handback starts ``HANDBACK_NS`` before the boundary. The packet path
       starts nothing new from those rows and rewinds its unstarted frames,
       and the drain skips a class that is still fenced.
     - ``sched_handback``: a starved VOQ on the packet path with a maximum
       frame in flight when its circuit opens, with drain start and order
       checked. ``sched_handback_lead`` repeats it with commits near the
       handback lead and after a short slot.
   * - 9
     - Independent bank grants deliver two 512-bit words to one output in one
       cycle when an older read was held at a bank, but the crossbar has one
       lane per output.
     - medium
     - Each output accepts at most one bank grant a cycle, and a refused bank
       retries.
     - ``htm_rd`` unit testbench, with a bank held by writes while later reads
       of the same output complete, and an assertion in the ``htm_rd``
       checker.

Second review
-------------

These cases came from a reading of the plan and the requirements. They were
entered into the specification before the units were written.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - Lossy traffic takes the free shared pool down to its floor while the
       lossless counts are near zero. The floor raises XOFF, but the MACs may
       still send about 3,500 cells. The pool empties, and the next lossless
       cell is below its threshold, so the plan would charge it to a shared
       pool that is empty and lose its frame while the reserved headroom is
       unused.
     - high
     - A lossless cell goes to headroom whenever its XOFF is asserted or the
       free shared pool is empty, whatever its count.
     - ``adm_lossy_full`` top-level test: lossy traffic exhausts the shared
       pool, then lossless frames arrive and none is lost.
   * - 2
     - A commit raises XOFF_THR while a port holds 430 headroom cells under
       XOFF. XOFF falls, the MAC resumes, and when XOFF rises again only 50
       headroom cells are left for 438 cells in flight.
     - high
     - XOFF is released only when the count is below ``XON_THR``, the headroom
       count is zero and the free shared pool is at or above its floor.
     - ``adm_thr_commit`` (threshold commits under lossless load with the MAC
       at its 1 us pause delay, no headroom overflow) and ``adm_xon_release``
       (the release window of XOFF from the reference model).
   * - 3
     - A frame dispatched with a valid projection is held back by a sink stall
       and starts late enough to overrun the deadline. Closing at the deadline
       returns only unstarted frames.
     - high
     - The first beat of every frame is gated by ``start_ok``, a fit check
       against the actual time. A frame still in progress at the deadline is
       truncated with the error marker.
     - ``htm_drain`` unit testbench (``late_sink``, ``stall_and_down``) and
       the ``sched_sinks`` top-level test with sinks that stall near the
       deadline. A frame is no longer cut before the deadline, and the read
       path truncates within ``TRUNC_LAG`` cycles of the deadline or of
       ``circuit_down``. A first beat loaded in the cycle of ``circuit_down``
       is still offered after it, which is in the known issues.
   * - 4
     - The plan does not say which slot of a new schedule runs after a
       commit. If the block continued at slot 10 while the optical controller
       restarted at slot 0, frames would reach the wrong rack unnoticed.
     - medium
     - The specification fixes it. A schedule commit on a running schedule
       starts the new table at slot 0 at the boundary, and the active epoch
       reads that boundary's time.
     - ``commit`` and ``sched_commits`` top-level tests (the optical
       controller model restarts at slot 0 and reads the active epoch back
       after each of 1,000 commits) and the ``commit`` scenario of the
       ``htm_drain`` unit test.
   * - 5
     - Strict priority on the packet path lets a busy class 7 VOQ starve a
       class 0 VOQ there without limit, though every queued cell must leave
       within a bound while its output is ready.
     - medium
     - The packet path serves by deficit round robin over classes with the
       class quanta, and round robin over rows within a class.
     - ``packet_path`` scenario of the ``htm_drain`` unit test, which
       measures the share of two classes, and the ``rate_packet_bound``
       top-level test, which checks every packet-path wait against the bound
       derived from these rules.
   * - 6
     - With a fixed bank rotation, 1,230-byte frames arriving at one beat a
       cycle put 19 of every 20 cells into pairs of one parity. Half the banks
       fill while 7,800 shared cells are free, and 65-byte frames then get a
       usable pair only every second cycle, below line rate.
     - medium
     - The ingress balances occupancy. It prefers the emptier bank of a pair,
       and a port whose own pair holds more than 1/8 fewer free cells than
       the average passes it over while its cell queue is short, also when
       every port is busy. A pair passed over can be lent.
     - ``rate_bank`` top-level test: every port at line rate with 1,230-byte
       frames through a fill and a drain, with no ``tready`` drop and no loss.
       ``rate_bank65`` follows the fill with 65-byte frames at line rate
       before the circuits open, with no discard. ``ing_parity_fill`` (three
       seeds): a lossy fill on one parity of the pair rotation, then lossless
       65-byte frames at line rate on every port with the MAC stopping up to
       1 us after XOFF, no lossless frame lost and ``DROP_NOBUF`` at zero.

Review of the plan changes
--------------------------

The plan changed after the first build in three places: discarded frames are
returned by each port's own cell log, the schedule is double-buffered, and the
queue manager shows whether a head is ready so that one VOQ can go at line
rate. One reviewer who had no part in the changes worked cases through them.
The rows below keep the numbers of that review.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 10
     - One VOQ of 64-byte frames. With one frame chain the fetch of frame k+2
       needs the descriptor of frame k+1, so dispatches come one per fetch
       round trip (about every 6 cycles, 54% of line rate) however many
       descriptors the table holds. Strict priority then falls to a lower
       class in every gap.
     - high
     - Two interleaved frame chains, in which a frame links to the frame two
       behind it, so a dispatch of F starts the fetch of F+2. Refill reads go
       ahead of splice writes at a frame-link bank, and the view carries a
       head-ready bit.
     - ``rate_line64`` and ``rate_line65`` (one VOQ per uplink at line rate,
       no growing backlog), ``rate_slot64`` (busy slots of one VOQ at 95%)
       and ``rate_packet64_voq`` (one VOQ on the packet path at line rate).
       All four pass in the simulator, the uplinks at 100.04% (64 bytes)
       and 100.00% (65 bytes) of line rate.
   * - 11
     - Cell-log returns. Two ports whose frames started one cycle apart put
       cell i of both frames in the same bank pair, so both logs push to one
       free list every cycle. With eight ports staggered, eight pushes a cycle
       meet on a free list that takes one. The worst discard rate is also 2/3
       of a cell a cycle per port (65-byte frames), not 1/2.
     - high
     - Per-bank return queues with an arbiter that may stall a log, free lists
       that take at least two pushes a cycle, every free source able to wait
       without losing a cell, a log depth from the guaranteed return rate, and
       the refund when the index is pushed.
     - The ``disc_err65_*``, ``disc_err9216_*``, ``disc_runt_same`` and
       ``disc_oversize_apart`` runs: every port discarding at bus rate for
       50 us with aligned and staggered starts, ``FREE_CELLS`` back to
       NUM_CELLS, the return rate against NUM_PORTS x 2/3 cells a cycle. The
       free-list conservation proof belongs to the queue manager.
   * - 12
     - Lossy frames empty the shared pool and are dropped mid-frame, and their
       cells stay charged while the logs return them. A lossless cell below
       its XOFF threshold then finds no shared pool and is dropped with its
       headroom unused.
     - high
     - Already in the design (second review, case 1). A lossless cell is
       charged to headroom while its XOFF is asserted for any reason or the
       shared pool is empty.
     - ``disc_lossy_lossless``: the buffer full of lossy cells with lossy
       frames cut mid-frame and returned, then lossless frames at line rate,
       with no lossless frame lost and ``DROP_HEADROOM`` zero.
       ``disc_lossy_mid`` keeps every port cutting lossy frames for 50 us.
   * - 13
     - A commit written 100 cycles before a boundary loads a table that opens a
       row whose class is on the packet path, where a maximum (9,216-byte)
       frame has just started. The handback should have begun
       ``HANDBACK_NS`` before that boundary, but the row was not known to be
       served until the commit. The packet-path frame runs on past the
       boundary, and the uplink starts hundreds of cycles after
       ``circuit_ready``. A short slot (1,024 ns) before the slot of the row
       gives the same result if the handback waits for the slot entries of
       the current slot.
     - high
     - A commit on a running schedule is applied at the first boundary at
       least the larger of ``PRESELECT_NS`` and ``HANDBACK_NS`` + 32 ns after
       the ``COMMIT`` write completes, so the handback of every row of the new
       table can start a full lead ahead. Slot entries are read ahead of the
       boundary, so the lead also holds after a short slot.
     - ``sched_handback_lead`` top-level test: commits 24 ns inside and 24 ns
       outside that lead, and two rounds of a 1,024 ns slot before the slot
       of the row, each with a maximum packet-path frame of the row in flight
       at the start of the handback. Drain start at most 24 cycles, no
       packet-path frame of the row started in the lead, order kept.
   * - 14
     - With the schedule double-buffered, a commit flips to the other half and
       the new table is then copied back into the shadow half in the
       background. A commit in the cycles after the flip would flip to a
       half-copied table, whose uncopied slots still hold the table from
       before the previous commit, and uplinks would open on the wrong rows. A
       shadow write in that time would be overwritten by the copy.
     - high
     - An access to a schedule shadow entry, or a ``COMMIT`` write, during the
       copy waits with ``PREADY`` low until the copy has ended, at most
       ``SCHED_COPY_CYCLES`` (80) cycles after the boundary cycle. Every
       other APB access keeps zero wait states.
     - ``sched_copy`` top-level test: tables of 64 slots, a second commit 0
       to 88 cycles after each flip, with or without shadow writes first,
       every frame against the model's table, shadow and active tables read
       back, every wait checked against the bound and the longest printed.
       ``sched_commits`` runs 1,000 commits with the same checks on the APB
       waits.

Review of the second plan changes
---------------------------------

After release 1.0 the plan changed again, and a reviewer who had no part in
the changes worked cases through the changed plan. The rows below keep the
numbers of that review.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 15
     - Six lossy ports send a 64-byte frame every 8 cycles, each phased into
       its own pair among pairs 2 to 7, with circuits closed and the packet
       sink stalled. At alpha 4 they fill those pairs and leave the free cells
       in pairs 0 and 1. A lossless port then owns a usable pair in 2 cycles of
       8, writes 0.25 cells a cycle against 0.61 arriving, and its cell FIFO
       overflows with its headroom unused.
     - high
     - A port that cannot use its owned pair borrows a pair that its owner
       leaves unused, by a one-pass round-robin match decided a cycle ahead
       (``htm_ing_spare``). Lossy cells never take a bank's last
       ``LOSSY_FLOOR`` free cells (480 at reset in the default build, a
       register). Cell logs are fixed delay lines that return a discarded
       cell exactly 384 cycles after its write, so their pushes never meet
       each other or the spare-pair writes.
     - ``ing_row15`` top-level test: the case itself, with the MAC at its
       maximum pause delay, zero lossless loss, the spare-pair writes counted,
       no lossy cell waiting while its pair is above the floor, unless its
       port passes that pair over as low.
       ``ing_row15_all``: the same fill followed by lossless 65-byte frames on
       every port, zero lossless loss. ``ing_discard_err9184``,
       ``ing_discard_over9248_apart`` and ``ing_discard_err65_apart``:
       discards at the highest rate a port can store them, every refund
       exactly 384 cycles after its write, ``FREE_CELLS`` back to
       ``NUM_CELLS``. The bound checker asserts that no pair is written twice
       in a cycle (``a_pair_once``) and the exact return time
       (``a_log_delay``) in every top-level run, and the free-list proof
       (``make formal``) covers the delay lines and the spare-pair writes.
   * - 16
     - A VOQ holds A to E, linked A to C, B to D, C to E. After A and B leave,
       D's descriptor exists only in the table. If only VOQs in service kept
       their second descriptor, a VOQ leaving service would lose D and every
       later odd frame, and their cells would leak.
     - high
     - Every VOQ keeps both chain heads (``head`` and ``next``) in the table,
       in service or not. The VOQ table is the one flop table above 4,096
       bits.
     - ``qm`` unit testbench, out-of-service case: VOQs of five to seven
       frames, one or two taken by the owner, both chain heads checked in the
       table while no output serves the VOQ, then served again by another
       uplink and by the packet path, with order checked at every dispatch
       and the count at the end. The order proof ``qm_order`` over two chains
       and two VOQs.
   * - 17
     - At 16 ports there are 17 outputs. With dispatch turns every other
       cycle each output gets a turn every 2 cycles, and one VOQ reaches line
       rate only if the round trip of row 10's two chains holds at that size.
     - medium
     - One dispatch lane per output, so a dispatch is accepted in any cycle
       unless the output's previous frame-link fetch waits for its bank. A
       returning fetch is shown in the view at once. The round trip from the
       dispatch of F to the first cycle the uplink can dispatch F+2 is six
       cycles with up to one cycle of bank wait, and a dispatch is accepted
       within ``NUM_OUTPUTS`` cycles, asserted in every run.
     - ``p16_line65`` and ``p12_c32k_line65`` (65-byte frames on every uplink
       at line rate at 16 and 12 ports), ``rate_line64``, ``rate_line65`` and
       ``rate_slot64`` at 8 ports, and ``qm.round_trip`` with every output
       dispatching at once, which fails (see the known issues).
   * - 18
     - Making every bound behind the fit check's latency L hold by
       construction inflates L, because a first-cell read can wait behind
       about 144 requests at its bank, and the drain then refuses frames that
       fit. A started frame whose later cells wait longer than the reorder
       buffer covers (about 39 cycles) stalls past the deadline, so its last
       byte leaves late or a lossless frame is cut.
     - high
     - L only guides the selection, and the first beat is gated by a second
       fit check at the actual time. Reads of an output's head frame are
       issued from its candidate register ahead of every queued read, within
       ``DIRECT_WAIT`` (21) cycles, and a frame is committed only when none of
       its own reads waits in a bank queue. The bound is stated in the
       interface specification beside the second check.
     - ``pair_tail`` top-level test: eight ports phased into one pair with
       64-byte and 1,500-byte frames, then eight uplinks draining them in
       slots with packed tails, no last byte past the deadline and no
       truncation without ``circuit_down``. ``a_direct_wait`` and
       ``a_commit_unqueued`` of ``htm_rd_out_sva`` in every run. The read
       path unit test reports the longest direct wait.
   * - 19
     - With writes registered two or three times on their way to a bank, a
       boundary first-cell read that wins a bank over writes for that cycle
       meets a write already in the crossbar, and the next port's write can
       meet the same bank a cycle later. A cell is lost or needs a buffer of
       no stated size.
     - medium
     - A write is fixed at allocation and never refused at its bank. A read
       that must win a bank reserves it with the hold, which the read path
       raises four cycles ahead of the bank cycle (from the request of a
       head frame's first cell, before it is a candidate, and from every
       write that meets a waiting direct read), and issues against the write
       mask of two cycles before.
     - ``sched_drain_start_bus`` and ``sched_all_open_bus`` top-level tests
       (every uplink opening at one boundary while every port writes at bus
       rate), drain start at most 24 cycles. ``a_write_reaches_bank`` of
       ``htm_buf_sva`` in every run. The boundary phase of the read path unit
       test (every port writing its scratch cell while every output starts).

Review of the tail of a truncated frame
---------------------------------------

The plan changed once more after the case of row 20: a truncated frame now
ends with its truncating beat, and a second walk context of the output's
walker frees the rest of the frame while the output starts its next one. A
reviewer who had no part in the change worked cases through the changed plan
and reported rows 21 to 26.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 20
     - A frame of 9,216 bytes is truncated at the deadline with about 130
       cells unsent. The close and the frame stay open until every remaining
       cell has been walked and freed, about one cell a cycle, so the next
       window's first beat comes up to 149 cycles after its
       ``circuit_ready``. A frame cut at ``circuit_down`` holds the close the
       same way.
     - high
     - A truncated frame ends with its truncating beat, and the close waits
       only for the frees of its own frames. The walker takes the cut over a
       handshake with the read path and hands the rest of the frame to a
       second walk context that only frees, while the other context walks
       the next frame.
     - ``drain_start_after_trunc`` top-level test: cuts at the deadline, at
       ``circuit_down`` early in the slot and at ``circuit_down`` near the
       deadline, each followed by a window on another row whose first beat
       must come within 24 cycles (14 cycles in each). ``rd`` unit test,
       phase ``tail``: a maximum frame cut after eight cells with its tail
       freed slowly, the next frame's first beat while tail cells are still
       owed, every cell freed once with its port and class.
   * - 21
     - The walker loads the next frame while the last cells of the cut frame
       are still queued on its chains. Handing the whole context to the tail
       would free the first cells of the next frame, which the close then
       restores and sends from freed cells, and treating the frame as gone
       would leak its queued cells.
     - high
     - The tail frees only cells of the cut frame, found through the chain
       heads ahead of any later frame's cells, and drops the next frame's
       cells for the restore. Nothing is loaded into the context in the cycle
       it is handed over.
     - ``qm`` unit test, phase ``cut``: a cut after the walker loaded the
       next frame, the next frame restored and walked whole.
       ``a_tail_seq`` and ``a_tail_once`` of ``htm_qm_walker_sva``, and the
       cover point ``c_handoff_next_loaded``, hit in ``sched_sinks``.
   * - 22
     - A close that is still raised after the cut frame has been handed over
       abandons every walk whose frame is neither kept nor cut, which read
       literally includes the tail, so about 130 cells are never freed.
     - medium
     - The close never reaches the tail context, and ``qm_close_ack`` looks
       only at the walking context.
     - ``a_tail_all`` of ``htm_qm_walker_sva`` (cells requested and freed by
       the tail add up to the frame) in every run, cuts followed by closes in
       the ``rd`` unit test and in ``drain_start_after_trunc``.
   * - 23
     - Tail frees push into the output's free queue of eight while
       ``ing_rd_free_ready`` is low, beside frees of sent cells, and overflow
       it.
     - medium
     - A tail free needs the same room as a beat load (at most five entries
       queued), so the queue peaks at seven.
     - ``rd`` unit test, phase ``tail``: frees held for 40 cycles while the
       tail and the next frame both push. ``a_free_no_overflow`` of
       ``htm_rd_out_sva``.
   * - 24
     - A tail read that keeps a chain port until its bank grants it delays
       the next frame's first link read and slows the walker while the next
       frame streams.
     - medium
     - The tail gives a chain port back whenever the walking context asks,
       unless its read was granted, so a walking read waits at most one
       cycle for it. The tail still shares the output's requester at the
       link bank, which the reviewer proposed to give a requester of its
       own at the lowest priority. That has not been built.
     - ``qm`` unit test, phase ``cut``: a tail freed beside the streaming
       next frame while six ports write links. ``a_walk_port`` of
       ``htm_qm_walker_sva``.
   * - 25
     - The plan gave 250 cycles to free a tail, which fails when the next
       frame streams or link writes contend. A cut at the next deadline that
       meets a busy tail waited, and the window after it started late again.
     - medium
     - A cut that meets a busy tail parks the rest of its frame, from the two
       chain heads, in a queue of two that the tail works in order. No time
       bound is claimed for a tail, and the known issues give the times
       measured and the case of a third cut, which still waits.
     - ``qm`` unit test, phase ``cut``: a second cut with the tail held is
       taken within two cycles. Phase ``late close``: rests parked from
       either chain with the close one to eight cycles after the cut, and the
       next frame's first request checked to be its first cell.
   * - 26
     - The read path acknowledged a close only with its free queue empty, so
       tail frees would hold the close.
     - low
     - ``rd_close_ack`` counts only the frees of the output's own frames.
     - ``drain_start_after_trunc``, in which the next window opens about 50
       cycles after a cut that leaves about 130 cells, which a tail cannot
       have freed by then.

Review of the uplink selection and the walker against the RTL
-------------------------------------------------------------

Reviewers who had no part in the changes above read the RTL of the uplink
selection and of the walker's tail and reported rows 27 and 28.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 27
     - The search for rounds in which no class can send read
       ``WDRR_QUANTUM`` in the cycle that judges the fits and again in the
       cycle that forms the sums of one more quantum. A quantum written
       between the two (from 1,000 to 100 bytes with a head of 1,500 and no
       deficit) left the sender's deficit below zero, where it wrapped to
       about 256 KB, and that class kept its turn while the other class of
       its level was backlogged. The packet path's search could add a
       quantum written over a zero one without its length check.
     - high
     - The search is gone. Each class of an uplink now keeps its own copy
       of the quantum and takes a new value only with its deficit folded in
       the old one, at most once in 31 cycles, and the pair of its head is
       then found again with the new one. The packet path takes a new
       quantum at a turn start.
     - ``wdrr_quantum_rewrite`` top-level test: class 1 quanta flipped
       between 1,000 and 100 bytes while both classes are backlogged, every
       run of one class bounded by the round robin rule. Drain unit test,
       scenario ``quantum_rewrite``.
   * - 28
     - A park left the walking context on the odd chain when the next cell
       of the cut frame was odd. With the close late, the walker could load
       the next frame before it and request that frame's second cell first,
       without its start of frame.
     - medium
     - A park returns the walking context to the even chain, as the end of
       a frame does.
     - ``qm`` unit test, phase ``late close``. ``a_req_continue`` of
       ``htm_qm_walk_sva``.

Review of the selections by needs and the first link read
---------------------------------------------------------

Reviewers who had no part in the changes read the RTL of the uplink
selection by needs, the packet path's rounds and the first link read of a
frame, worked cases through them and reported rows 29 to 33. For the first
link read they found no fault. They checked that a first read depends only
on the link entry of cell 0, which ingress writes before the enqueue, that a
waiting write gets its bank at least every other cycle, that the
announcement comes only from the grant of the walking context and is masked
by a close, and that the earlier bank hold only frees banks, so the
``DIRECT_WAIT`` bound is unchanged.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 29
     - A ``WDRR_QUANTUM`` written while an uplink class was empty was not
       taken until the class had a head again. Class 1 with its quantum
       written from 9,216 to 100 bytes while empty was picked alone on the
       old quantum and kept a deficit of 9,152 bytes, so it sent 11,200
       bytes against 2,304 of class 2 (quantum 100, same level).
     - high
     - An empty class takes a new quantum at once, since it has no deficit
       to fold.
     - Drain unit test, scenario ``empty_write``: 89.6 rounds apart before,
       within the bound of 2.28 after.
   * - 30
     - A pick at a higher level moved the uplink's round-robin pointer, so
       when the lower level came back its last sender started a new turn
       with a quantum added instead of going on with its turn. With a
       class 7 frame every 30 cycles, class 1 of level 5 gained a quantum at
       every interruption and class 2 of the same level got nothing (108,100
       bytes against 0). This was also true of the selection before the
       change.
     - high
     - Every level keeps its own last sender. When the pointer is not at
       the top level, the last sender of the top level is loaded in a cycle
       without a pick.
     - Drain unit test, scenario ``interrupt``: within the bound of 1.2
       rounds after.
   * - 31
     - On the packet path a class whose known head missed its look was
       entered for the next turn with the round of the frame behind that
       head. With a third class coming and going, a 1,500-byte class 2 head
       was then sent after a 9,000-byte class 1 head of a later round, and
       the two classes drifted 16.05 rounds apart against the bound of 15.
     - high
     - A class whose known head is missed comes back for that head at its
       own round, from its own row.
     - Drain unit test, scenario ``packet_share``: 16.05 rounds before,
       14.23 after.
   * - 32
     - A packet-path class with a ``WDRR_QUANTUM`` of 0 was never picked,
       also when it was alone, so its VOQs were never served.
     - high
     - A class alone is picked with any quantum and sends with a deficit of
       zero. Beside other classes a zero quantum gives no rounds and does
       not hold them.
     - Drain unit test, scenario ``packet_zero``: 0 of 200 frames before,
       200 of 200 after.
   * - 33
     - A quantum written to 0 during a packet-path turn made the divider
       return all ones, which moved the class's round by 32,767 and broke
       the compares' assumption that every known round lies within 2^15 of
       the present one.
     - medium
     - A zero quantum starts no divide and gives the class no round.
     - Drain unit test, scenario ``packet_zero``, the quantum written to 0
       during a turn (the round itself is not seen at the ports).
   * - 34
     - Two packet-path classes of one row each, 128-byte frames and quanta of
       128, sent two frames in 15 cycles (75.8% of line rate), and 64- and
       65-byte frames 46% to 63%. A class learned nothing while it held the
       turn, so the dispatch of its last known head left it with no head,
       and the other class's turn ended with no pick.
     - high
     - At the look of its known head a class of one row takes the frame
       behind from the view as its head, paired at once, or two cycles later
       when that frame is not yet fetched, and the next turn is picked ahead
       from those pairs.
     - Top-level ``pkt_one_row`` and its three runs, drain unit test
       ``packet_one_row``: all fail before, pass after.
   * - 35
     - Classes of three rows or more, or one beside a class of one row, ran
       at 43% to 76% of line rate for the same reason: a class whose next
       head was not known when it sent its head left its turn with no head,
       and its one learn slot per turn went to its head.
     - high
     - The class in turn learns the head of the row after the last frame it
       knows in the slot after each of its probes, and that learn lands on
       the probe's look. A learn named before a turn still lands until the
       turn's first look.
     - Top-level ``pkt_rows_1_3``, ``pkt_rows_3_3_64``,
       ``p4_c4k_pkt_rows_3_3``, drain unit test ``packet_rows``: all fail
       before, pass after.
   * - 36
     - An own learn could name the row of a next head written a cycle
       earlier, because the search after the next head is registered, so one
       frame became both the head and the next head and the class was paired
       from a frame already sent.
     - high
     - An own learn waits a cycle after a new next head and never names the
       row of a known head.
     - Scratch drain testbench with a length check at every dispatch of a
       known head (five rows per class, refilling VOQs); the check no longer
       fails. Not a scenario of the tree.
   * - 37
     - The frame behind a lone row and the late take put a view length
       through a compare or an adder in front of the turn change and a
       class's round (-251.6 ps in the unit synthesis).
     - medium
     - The compares of the frame behind meet sums registered a cycle ahead,
       every candidate round is a prefix adder from flops, and the view only
       picks one. The late take and the own learn still subtract the view
       length into a class's pair (-207.1 ps alone, within the unit's
       -146.5 ps in the joined netlist), listed in the known issues.
     - ``make synth``.
