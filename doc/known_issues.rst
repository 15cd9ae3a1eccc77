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
every four cycles, while a 64-byte frame lasts 3.2 cycles at line rate. The
drain takes a VOQ again as soon as the view shows its head ready and can
dispatch one frame of one VOQ every three cycles (unit testbench,
``uplink_rate``). In these runs the next dispatch of an output is accepted
only after the descriptor fetch of the previous one has returned.

* ``top.rate_line64.*`` Each uplink sends 64-byte frames at 80.6% of line rate
  and falls behind a port at line rate.
* ``top.rate_line65.*`` 65-byte frames go at 81.5% of line rate, and the
  growing backlog is then discarded by the lossy threshold.
* ``top.rate_slot64.*`` Slots with a backlog of 64-byte frames carry as little
  as 82.3% of line rate, below the 95% target.

Utilization in short slots. Classes have distinct priority levels by default,
so an uplink may end a slot with one maximum frame time (739 ns) unused. In
3 us slots that alone is more than 5% of a busy window. ``sched_util`` holds
the target with 20 us slots (lowest window 98.9%). We looked for time lost
elsewhere than the tail. The start permission of the next frame is now
raised two cycles after a start, so frames longer than three cycles leave
back to back, and the drain dispatches a VOQ again as soon as its head is
ready. In the unit testbench this raised the lowest backlogged slot from
96.8% to 98.2%. The window of ``top.uniform.sim`` below is unchanged at
94.5% (150 ns of 2,748 ns unused). Its first beat follows the ready by
4 cycles, its backlog of 3,255 ns exceeds the window, and frames of the row
were left behind, so the loss lies at the tail, where no head left in the row
fitted the time before the deadline.

* ``top.uniform.*`` One busy window at 94.5% of line rate in 3 us slots
  (6 frames, tail waste within the one maximum frame allowed).
* ``top.backpressure.*`` Two busy windows below 95% in 3 us slots with
  random sink backpressure (89.4% and 85.9%).

Discards with the buffer nearly empty. The no-buffer discard takes frames
while ``FREE_CELLS`` is far above the tests' bound of 4 x NUM_PORTS x 144
cells (4,608).

* ``top.rate_line_errors.*`` With half the frames errored, runt or oversize at
  line rate, at least 134 good frames are counted in ``DROP_NOBUF`` with
  ``FREE_CELLS`` at least 30,493.
* ``top.rate_reclaim.*`` A burst of bad frames only gives 7 to 12
  ``DROP_NOBUF`` per port with ``FREE_CELLS`` at least 30,159, where the
  reason must be the frame's own, and the cells come back at 0.988 a cycle.
* ``top.disc_err65_same.*`` With every port sending 65-byte errored frames at
  bus rate from the same cycle, the cells come back as fast as they are taken
  (5.334 a cycle, at most 43 cells out), but 4,988 of 8,000 frames a port are
  counted in ``DROP_NOBUF`` instead of ``DROP_ERROR``.
* ``top.disc_err65_apart.*`` The same with the ports one cycle apart, 4,990
  frames a port in ``DROP_NOBUF``.
* ``top.disc_err9216_same.*`` With 9,216-byte errored frames from every port
  at bus rate, the returns fall behind: the deficit grows by 1,020 cells over
  25 us (3.92 cells a cycle returned against 4.00 written), and 62 of 84
  frames a port are counted in ``DROP_NOBUF`` with ``FREE_CELLS`` at least
  29,530.
* ``top.disc_err9216_apart.*`` The same with the ports one cycle apart, the
  deficit grows by 1,484 cells (3.88 returned), 58 to 66 frames a port in
  ``DROP_NOBUF``.
* ``top.disc_oversize_apart.*`` Oversize frames from every port, one cycle
  apart: the deficit grows by 870 cells (3.87 returned against at least 3.95
  written), 64 to 65 frames a port in ``DROP_NOBUF``.
* ``top.disc_lossy_mid.*`` With lossy frames cut mid-frame at bus rate into a
  row without a circuit, 98 lossy frames of ports 2 to 7 (117 in Verilator)
  are counted in ``DROP_NOBUF`` while the shared pool is empty but
  ``FREE_CELLS`` is at least 7,698. The rules give ``DROP_LOSSY_MID`` for
  these.

Commit lead and schedule copy. The design applies a commit on a running
schedule at the first boundary at least ``PRESELECT_NS`` after the ``COMMIT``
write, and its schedule has no background copy. The interface specification
now asks for the larger of ``PRESELECT_NS`` and ``HANDBACK_NS`` + 32 ns, and
the controller model follows it, so from the first such commit the block runs
one slot ahead of the model.

* ``top.sched_copy.*`` The first commit is applied at 8,972 ns where the
  model expects 9,996 ns. Frames then leave on rows that the model's table
  does not give their uplink (the first in cycle 4,340), and ``EPOCH_LO_ACT``
  reads the earlier boundary. With the model's lead cut to ``PRESELECT_NS``
  alone the same run passes (293,115 checks), but no APB access waits,
  because the design has no copy.
* ``top.sched_handback_lead.*`` The commit written 1,025 ns before a boundary
  is applied at that boundary (``EPOCH_LO_ACT`` 7,083 ns, expected
  13,083 ns), after which the tables differ and the drain does not finish in
  60 us. With the model's lead cut to ``PRESELECT_NS`` the run shows the fault
  that the longer lead removes: for the commits 1,025 and 1,073 ns before
  their boundaries, packet-path frames of the row start 431 and 294 ns before
  the boundary, and the uplink starts 179 and 255 cycles after
  ``circuit_ready``. The short slot before the slot of the row passes (drain
  start 17 and 16 cycles).
* ``top.sched_commits.sim`` As in ``sched_copy``, ``EPOCH_LO_ACT`` reads a
  boundary one slot early from the first commit on, and 7,144 checks fail,
  among them shadow writes refused while the block held a commit the model
  had already applied.

Truncation before the deadline. A frame whose sink stalled shortly before the
deadline can be truncated a few cycles early, without ``circuit_down``.

* ``top.sched_stall_sweep.*`` Eight of the 136 frames in progress at D are
  truncated 2 to 9 ns before the deadline (the first on uplink 6, frame 1,001
  of 777 bytes, truncating beat at 8,972 ns against the deadline at
  8,977 ns). Every other frame keeps the truncation rule.

Other failing runs.

* ``top.rate_packet64.*`` The packet path carries 64-byte frames at 88.3% of
  line rate, below the line rate that the interface specification asks for.
  The drain dispatches and starts a frame every three cycles when each
  dispatch is accepted at once (unit testbench, ``packet_rate``). In this run
  the next dispatch of the output is accepted only after the descriptor fetch
  of the previous one has returned.
* ``top.sched_sinks.sim`` A frame on a stalling sink is truncated before its
  deadline and without ``circuit_down`` (uplink 5, cycle 24,492, at
  51,025 ns against the deadline at 51,033 ns). The
  Verilator run of the same seed passes. It passed in the simulator before
  the drain's second round of timing and packet-path changes.
* ``coverage`` The cover point of a truncated frame on each uplink cannot be
  judged, because Verilator merges the hits of the generate instances into one
  point (31 truncated frames in all). Lines (98.5%) and branches (98.7%) of
  rtl/ meet the 90% target.
* ``top.rate_packet_bound.vl`` Two frames of different ports into one VOQ
  leave in the opposite order of their last beats, which came one cycle
  apart (port 1 at cycle 1,762, port 0 at 1,763). The order of each flow
  (ingress port, destination, class) holds, but the interface specification
  orders the frames of one VOQ by completion unless they complete in the
  same cycle. The likely cause, not confirmed, is that enqueues are taken in
  port-pair time slots, which can swap completions one cycle apart. The
  simulator run passes.
* ``coverage`` No run truncates a frame on uplink 5. Each uplink has its own
  cover point, and ``sched_jitter``, ``sched_sinks`` and
  ``sched_down_midframe`` in Verilator hit every uplink but 5 with 31
  truncated frames. The last full run counted 31 in all, so the other tests
  most likely truncate none. Lines (98.5%) and branches (98.7%) of rtl/ meet
  the 90% target.
* ``sched_jitter`` with seeds 30 and 31 instead of 29, run in Verilator as a
  probe, fails the drain start check (two windows and one window start later
  than 24 cycles after ``circuit_ready``). These seeds are not in the test
  list, and the cause has not been looked into.
* ``qm.reclaim_rate.vl`` One reclaim burst with traffic frees 13,765 cells in
  13,766 cycles (0.9999 cells a cycle), below the one cell a cycle of the
  plan, in a cycle when every reclaim walker waited for a frame-link read.

Mutants that survive
--------------------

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
  ``htm_csr`` and ``htm_ing`` meet it. Since then ``make synth-unit
  UNIT=htm_drain`` with input delays on every data input went from -345.5 ps
  to -170.9 ps. Its worst endpoints are the packet path's deficit after a
  length from the view, the handback target, the pending wire time and the
  rooms after a dispatch (unit note of ``htm_drain``, "Timing").
* Rate from one VOQ. The drain dispatches a frame of one VOQ every three
  cycles on an uplink and on the packet path only while the view shows the
  frame behind a new head in the cycle after the dispatch. That needs the
  frame-link read of the frame two behind a dispatch to complete within two
  cycles. With reads of two to four cycles the unit testbench measures one
  frame every 3.63 cycles on an uplink and every 3.26 cycles on the packet
  path, below the line rate of one every 3.23 cycles.
* Wire time of new lengths. Each class caches the wire time of two lengths,
  and a new length takes six cycles to compute. A single VOQ whose short
  frames change length from frame to frame is therefore slower than line
  rate. Streams of one frame size hit the cache.
  ``htm_csr`` and ``htm_ing`` meet it. The full run has not been repeated
  since the schedule moved into a RAM and ``PRDATA`` into registers.
* Register read timing. ``make synth-unit UNIT=htm_csr`` misses 480 MHz by
  31 ps before repair, on the counter select from ``PADDR`` into
  ``prdata_cnt_q`` (and by 17 ps into the holding-register load), while its
  layout estimate meets the clock. The unit budget
  gives ``PADDR`` 40% of the cycle. At the top level the port budget is 30%,
  which leaves that path about 200 ps more. ``make synth-unit
  UNIT=htm_sched`` meets it (+46 ps).
* Packet path rate. Frames from several VOQs go at one every 3 cycles, but a
  single VOQ reaches one every 5.2 cycles, limited by the descriptor fetch as
  on the uplinks.
* CI time. A clean ``.ci/run`` of the earlier flow used about 11,000 CPU-s
  before the mutants, and its 16-port queue-manager run in Verilator reached
  the 900 s limit. The present flow is expected to need about 4,700 CPU-s
  with the mutants (Hartland-TM top-level verification, CI time), but no
  full run has confirmed that yet, and coverage has not been measured since
  most default-build traffic tests moved to Verilator only and ``qm.p16`` to
  the simulator only.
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
  The free-list proof is bounded at depth 12 and uses cell logs of 4 entries
  and range queues of 3, smaller than the shipped 512 and 8.

Features not built or not tested
--------------------------------

* The gate-level run has been taken at the 4-port build only. Synthesis of
  the default build ran out of memory on the shared machine, so the netlist
  of the shipped size has not been simulated.
* The byte counters wrap after about 43 ms of line rate on one port and no
  register presets them, so the wrap is not tested.
* The reference model bounds ``REWOUND`` from above only. ``STARVED`` is
  exact only in ``sched_handback``.
* Layout (``make pnr``), equivalence of a routed netlist, and a gate-level run
  of the synthesized netlist have not been set up.

Weaknesses
----------

* The schedule reads four slots ahead of the current one. With slots of the
  minimum 1,024 ns this covers a handback lead (``HANDBACK_NS`` + 32 ns) of up
  to 3 us. A longer lead with slots that short sets the handback rows of the
  fifth slot ahead late, so the packet path may still start frames of that
  row inside the lead.
* A commit decided exactly at the handback point of its boundary takes the
  handback rows of the new first slot from flop copies of shadow slot 0 and
  of the remap shadow until the refetched slot is queued. These rows are a
  superset, so for about 15 cycles the packet path may hold back rows that the
  new slot does not serve.
* The commit lead is never below 64 ns. With ``PRESELECT_NS`` below 64 and
  ``HANDBACK_NS`` below 32, a commit written less than 64 ns before a boundary
  waits for the next one.
* The VOQ table is 512 flop entries with many read ports, 43% of the gates of
  the design. Moving its views to RAM copies would remove only the view
  multiplexers, because up to 19 entries change a cycle.
* The drain does not yet take a VOQ again on the view's ``head_ready``, so it
  waits up to 12 cycles before it takes a VOQ again. This is the cause of the
  short-frame rate above.
* A MAC that ignores XOFF can pass ``HEADROOM`` by up to 3 cells a port and
  class, because the admission status lags the charges by three cycles.
* The close at the deadline waits for a dispatch in flight to be accepted.
  The fit check raises no dispatch in the last 56 ns, so the truncation
  bound holds while ``htm_qm`` accepts a dispatch within 25 cycles, which the
  microarchitecture does not promise.
* The drain testbench seldom has a frame in progress at the deadline. With
  the deadline compare of the drain moved 6 ns late, ``drain.seed1.sim``
  reported no late truncation.
* Starvation stamps wrap after about 1.07 s, so a VOQ older than that looks
  young to the scan.
* The specification does not state how many frames an output selects ahead.
  The tests bound it rather than check it exactly. The admission lag and the
  refund of a discarded frame's cells are now stated, but the reference model
  and the tests have not yet been changed to check them exactly.
* The arbitration of the free return path guarantees a waiting cell log only
  one cell every 17 cycles when every free source waits on one bank. A port
  that discards at bus rate under such contention for more than about 600
  cycles fills its cell log and then waits, so its frames can reach
  ``DROP_NOBUF``. No test forces that contention.
* The ingress keeps the enqueue of a good frame within 10 cycles of its last
  beat, which the ordering window between ports relies on, only while its
  cells find banks at once and the queue manager keeps the link and enqueue
  ready high. The bound checker asserts the bound in every top-level run, but
  nothing in the design enforces it.
