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
       A directed top-level case that then serves the same VOQs on another
       uplink and on the packet path: not written yet.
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
       ``htm_drain`` unit test. All uplinks opening together at the top level:
       not written yet.
   * - 5
     - A threshold commit that lowers XOFF under load reclassifies shared cells
       as headroom. The MAC's in-flight data then overflows headroom and
       lossless frames are dropped.
     - medium
     - Separate shared and headroom counts per (port, lossless class).
       Headroom is charged only for cells admitted past the threshold (or
       under XOFF), and a free refunds headroom first.
     - Threshold commits under lossless load with the MAC at its longest
       pause delay: not written yet.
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
       unit tests at 16 ports, and the top-level sweep at 4 ports. Full-load
       top-level tests at 12 and 16 ports: not written yet.
   * - 8
     - A starved VOQ returning from the packet path to its circuit waits for a
       9,216-byte packet-path frame. The first uplink beat comes about 370
       cycles after ready and the slot loses 0.74 us.
     - high
     - Handback starts ``HANDBACK_NS`` before the boundary. The packet path
       starts nothing new from those rows and rewinds its unstarted frames,
       and the drain skips a class that is still fenced.
     - Not written yet. A planted fault in the handback window survives the
       current tests.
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
     - The ingress balances occupancy. It prefers the emptier bank of a pair
       and may pass over a pair that is fuller than average while its FIFO has
       room.
     - ``rate_bank`` top-level test: every port at line rate with 1,230-byte
       frames through a fill and a drain, with no ``tready`` drop and no loss.
       The change to 65-byte frames after the fill is not in the test yet.
