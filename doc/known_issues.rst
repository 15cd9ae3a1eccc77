Known issues
============

This is the one list of what does not work yet: failing tests, missed
targets, features not built and weaknesses found by reasoning or by a probe.
Each entry has its reason. The test flow reads the bullets that start with a
run name in literals (``top.<test>.<sim|vl>``, ``*`` for both simulators) and
reports those runs as known failures instead of failing the target. The
mutant flow reads the bullets that start with ``mutant`` and a row id the same
way.

Failing tests
-------------

* ``top.uniform.*`` Uplink utilization below 95% of line rate in one busy
  window (94.5%). The test uses 3 us slots. Classes have distinct priority
  levels by default, so an uplink may end a slot with one maximum frame time
  (739 ns) unused, which alone is more than 5% of a 2.75 us window. The target
  is kept. A test with slots long enough for the target to be reachable has
  not been written.
* ``top.backpressure.*`` The same utilization check, with sinks at line rate
  and random backpressure: two windows below 95%, the lowest 85.9%.

Mutants that survive
--------------------

* mutant ``m07`` The changed reset value of the reorder-buffer ready flags in
  ``htm_rd_out`` is overwritten before it is read. No test can see it, and a
  bounded equivalence check ran out of memory. An invariant proof is needed.
* mutant ``m19`` A real fault: the packet-path handback window starts at the
  wrong time. No test yet runs packet-path frames of a row up to a slot that
  serves the row with a nonzero ``HANDBACK_NS``.
* mutant ``m23`` The changed reset value of a walker's chain flag is never
  read before it is written. Induction had not closed at length 9 after 15
  minutes.

Missed targets
--------------

* Clock. ``make synth`` of the default build at the slow corner, before
  placement, misses 480 MHz by 422 ps (first attempt, no path fixed yet). The
  worst endpoint of each unit: ``htm_drain`` -422 ps (the wire-time multiply
  stage), ``htm_qm`` -352 ps (VOQ entry next descriptor), ``htm_rd`` -267 ps
  (request ready), ``htm_sched`` -202 ps, ``htm_buf`` -141 ps (bank macro
  address), ``htm_csr`` -77 ps and ``htm_adm`` -5 ps. ``htm_ing`` meets it
  with 66 ps to spare.
* CI time. A clean ``make ci`` takes far longer than ten minutes, mostly the
  C++ compile of the top-level Verilator models at the default size.
* Reclaim rate. The reclaim walkers free about 0.75 cells a cycle under
  backlog, below the one cell a cycle of the plan.
* Packet path rate. The packet-path selector takes about 6 cycles a frame,
  below line rate for frames under about 120 bytes.
* Coverage. ``make coverage`` exists but no full figure has been measured,
  because the top-level coverage build did not finish on the loaded machine.
  It is not part of CI.
* Formal depth. The three proofs are bounded at depths 8 to 16. The order
  proof misses a planted restore fault that needs depth 9. Unbounded proofs
  did not converge.

Features not built or not tested
--------------------------------

* Top-level tests of the 1,000 safe commits target, of all uplinks opening at
  one boundary, of circuit_down in mid-frame followed by service on another
  uplink and on the packet path, of a starved VOQ returning to its circuit
  with a maximum frame in flight, of threshold commits under lossless load,
  of a buffer full of lossy cells when lossless frames arrive, of sink
  stalls near the deadline, of the packet-path service bound, of bank
  balancing after 1,230-byte frames, and of ports at 12 and 16. The
  full-rate tests do not yet print enqueue and dequeue rates.
* The reference model does not predict ``REWOUND`` or ``STARVED``, service
  order by ``PRIO`` and ``WDRR_QUANTUM`` at the top level, or XON release.
* Layout (``make pnr``), equivalence of a routed netlist, and a gate-level run
  of the synthesized netlist have not been set up.

Weaknesses
----------

* The schedule shadow in ``htm_csr`` and the active schedule in ``htm_sched``
  are flop arrays of 5,632 bits each at 8 ports, above the 4,096 bits at which
  an array should be a RAM. A slot-indexed read port would let the shadow be a
  RAM.
* The VOQ table is 512 flop entries with many read ports. It is 43% of the
  gates of the design and dominates synthesis and simulator build time.
* A MAC that ignores XOFF can pass ``HEADROOM`` by up to 3 cells a port and
  class, because the admission status lags the charges by three cycles.
* ``drn_rd_start_ok`` allows a first beat that then waits in the egress
  register with no time bound if the sink is not ready. A sink stall in the
  last cycles of a frame that ends right at the deadline can push its last
  beat a few ns past it. The drain truncates a frame 16 ns early when its
  projected end passes the deadline, which closes most but not all of this.
* Starvation stamps wrap after about 1.07 s, so a VOQ older than that looks
  young to the scan.
