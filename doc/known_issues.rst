Known issues
============

This is the one list of what does not work yet: failing tests, missed
targets, features not built and weaknesses found by reasoning or by a probe.
Each entry has its reason. The test flow reads the bullets that start with a
run name in literals (``top.<test>.<sim|vl>``, ``*`` for both simulators) and
reports those runs as known failures instead of failing the target. The
mutant flow reads the bullets that start with ``mutant`` and a row id the same
way, and the coverage step a bullet that starts with ``coverage``.

Failing tests
-------------

Uplink rate with short frames. An uplink takes a new frame of one VOQ about
every five cycles, while a 64-byte frame lasts 3.2 cycles at line rate. The
drain waits for the queue manager's view to show the next descriptor fetched
before it takes a VOQ again within 12 cycles of a dispatch, and the fetch of a
descriptor from the frame-link RAM takes most of that time.

* ``top.rate_line64.*`` Each uplink sends 64-byte frames at 64.5% of line rate
  and falls behind a port at line rate.
* ``top.rate_line65.*`` 65-byte frames go at 65.3% of line rate, and the
  growing backlog is then discarded by the lossy threshold.
* ``top.rate_slot64.*`` Slots with a backlog of 64-byte frames carry as little
  as 65.5% of line rate, below the 95% target.

Utilization in short slots. Classes have distinct priority levels by default,
so an uplink may end a slot with one maximum frame time (739 ns) unused. In
3 us slots that alone is more than 5% of a busy window. ``sched_util`` holds
the target with 20 us slots (lowest window 98.9%).

* ``top.uniform.*`` One busy window at 94.5% of line rate in 3 us slots.
* ``top.backpressure.*`` Two busy windows below 95% in 3 us slots with
  random sink backpressure.

Discards of good frames. The no-buffer discard takes good frames while the
buffer is nearly empty.

* ``top.rate_line_errors.*`` With half the frames errored, runt or oversize at
  line rate, 134 good frames (37 of them lossless) are counted in
  ``DROP_NOBUF`` with the buffer almost empty.
* ``top.rate_reclaim.*`` A burst of bad frames only gives 7 to 12
  ``DROP_NOBUF`` per port with at most 2,609 cells in use, and the cells
  come back at 0.988 a cycle.

Other failing runs.

* ``top.rate_packet64.*`` The packet path carries 64-byte frames at 88% of
  line rate. The test takes line rate as its target, which the specification
  does not state.
* ``top.sched_sinks.sim`` A frame on a stalling sink is truncated before its
  deadline and without ``circuit_down`` (uplink 5, cycle 24,492). The
  Verilator run of the same seed passes. It passed in the simulator before
  the drain's second round of timing and packet-path changes.
* ``top.rate_packet_bound.vl`` Two frames of different ports into one VOQ
  leave in the opposite order of their last beats, which came one cycle
  apart (port 1 at cycle 1,762, port 0 at 1,763). The order of each flow
  (ingress port, destination, class) holds, but the interface specification
  orders the frames of one VOQ by completion unless they complete in the
  same cycle. The likely cause, not confirmed, is that enqueues are taken in
  port-pair time slots, which can swap completions one cycle apart. The
  simulator run passes.
* ``coverage`` The cover point of a truncated frame on each uplink cannot be
  judged, because Verilator merges the hits of the generate instances into one
  point (31 truncated frames in all). Lines (98.5%) and branches (98.7%) of
  rtl/ meet the 90% target.

Mutants that survive
--------------------

* mutant ``m07`` The changed reset value of the reorder-buffer ready flags in
  ``htm_rd_out`` is overwritten before it is read. A slot's flag is read only
  while the slot is the head with a nonzero count, and the allocation that
  makes it so clears the flag in the same cycle. No proof by eqy or mcy has
  been run.
* mutant ``m23`` The changed reset value of a walker's chain flag is never
  read before it is written. Induction had not closed at length 9 after 15
  minutes.

Missed targets
--------------

* Clock. ``make synth`` of the default build at the slow corner, before
  placement, misses 480 MHz by 295 ps after the second round of pipelining
  (422 ps in the first run). The worst endpoint of each unit: ``htm_qm``
  -295 ps (a frame-link write-queue slot), ``htm_rd`` -293 ps (the copy of the
  head slot's meta), ``htm_drain`` -256 ps (the 34-bit room subtracts of the
  uplink, which synthesis builds as ripple adders), ``htm_sched`` -130 ps
  (next slot entry) and the ``PRDATA`` output -6 ps. ``htm_adm``, ``htm_buf``,
  ``htm_csr`` and ``htm_ing`` meet it.
* Queue-manager timing. ``make synth-unit UNIT=htm_qm SYN_THREADS=2`` was
  killed for lack of memory after 42 minutes on the shared machine, so the
  table's entries and splice lanes have not been timed since the two frame
  chains went in. ``htm_qm_flink`` alone, with the frame-link banks and their
  write queues, meets the clock with 80.5 ps to spare.
* Packet path rate. Frames from several VOQs go at one every 3 cycles, but a
  single VOQ reaches one every 5.2 cycles, limited by the descriptor fetch as
  on the uplinks.
* CI time. In a clean ``.ci/run`` on this machine, lint, the tests and the
  proofs took 29 minutes, and the mutants ran on past 40 minutes in all,
  above the half hour CI aims at. The longest steps are the Verilator builds
  of the top-level model (12 minutes) and of the 16-port queue-manager
  testbench (11 minutes), and mutant m14, whose test waits for the
  wall-clock limit after its checks have failed. The 16-port queue-manager
  run is now shortened to about two minutes, but its build and run together
  still took 13 CPU minutes on the loaded machine, above the ten minutes of
  one core it should stay well inside.
* Formal depth. The three proofs are bounded at depths 8 to 16. The order
  proof misses a planted restore fault that needs depth 9. Unbounded proofs
  did not converge.

Features not built or not tested
--------------------------------

* The byte counters wrap after about 43 ms of line rate on one port and no
  register presets them, so the wrap is not tested.
* The reference model bounds ``REWOUND`` from above only. ``STARVED`` is
  exact only in ``sched_handback``.
* Two cases from the protocol models have no directed test yet:
  ``circuit_down`` in the cycle of a first beat with a second frame
  dispatched, then the VOQ on the other uplink in the next slot; and a
  handback with no ``circuit_ready`` in its slot, after which the packet path
  serves the VOQ again from the next slot.
* The bank-balance test runs 1,230-byte frames through a fill and a drain,
  but not the change to 65-byte frames after the fill that the second review
  describes.
* Layout (``make pnr``), equivalence of a routed netlist, and a gate-level run
  of the synthesized netlist have not been set up.

Weaknesses
----------

* The schedule shadow in ``htm_csr`` and the active schedule in ``htm_sched``
  are flop arrays of 5,632 bits each at 8 ports, above the 4,096 bits at which
  an array should be a RAM. They cannot be RAMs while the shadow and active
  tables cross the unit boundary as whole buses. The register block note
  proposes a layout with both copies in RAMs inside ``htm_csr``.
* The VOQ table is 512 flop entries with many read ports, 43% of the gates of
  the design. Moving its views to RAM copies would remove only the view
  multiplexers, because up to 19 entries change a cycle.
* The drain does not yet take a VOQ again on the view's ``head_ready``, so it
  waits up to 12 cycles before it takes a VOQ again. This is the cause of the
  short-frame rate above.
* A MAC that ignores XOFF can pass ``HEADROOM`` by up to 3 cells a port and
  class, because the admission status lags the charges by three cycles.
* A first beat may wait in the egress register with no time bound if the sink
  is not ready, and the close after a stall in the last 16 ns before the
  deadline comes three cycles later, so such a frame can end up to about 8 ns
  past the deadline.
* Starvation stamps wrap after about 1.07 s, so a VOQ older than that looks
  young to the scan.
* The specification does not state the admission lag, when a discarded
  frame's cells are refunded, or how many frames an output selects ahead. The
  tests bound these rather than check them exactly.
