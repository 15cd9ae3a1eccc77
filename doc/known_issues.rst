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

Uplink rate from one VOQ. An uplink takes a new 64-byte frame of one VOQ
about every four cycles, while such a frame lasts 3.23 cycles at line rate.
The two frame chains give a dispatch of frame F the fetch of frame F+2, so the
fetch has two dispatch intervals (6.5 cycles) to reach the drain. That budget
has to hold the queue manager's acceptance of the dispatch, the frame-link
read behind the output's previous fetch, the two cycles of view lag and the
drain's two cycles from view to dispatch, about eight cycles in all. The drain
alone dispatches one frame every three cycles when each fetch is seen two
cycles after its dispatch (unit testbench, ``uplink_rate``).

* ``top.rate_line64.vl`` Each uplink sends 64-byte frames of one VOQ at 80.6%
  of line rate and falls 7.3 us behind its port.
* ``top.rate_line65.vl`` 65-byte frames go at 81.5% of line rate, 6.9 us
  behind.
* ``top.rate_slot64.vl`` Slots with a backlog of 64-byte frames of one VOQ
  carry 82.5% to 82.8% of line rate, below the 95% target.
* ``top.p12_c32k_line65.sim`` The 12-port build with 65-byte frames of every
  class at full load: every frame is accepted, but each uplink runs at 81.4%
  of line rate.
* ``top.p16_line65.sim`` The same at 16 ports, 81.4% on each uplink.

Utilization in short slots. Classes have distinct priority levels by default,
so an uplink may end a slot with up to one maximum frame time (739 ns) unused.
In 3 us slots that alone is more than 5% of a busy window. ``sched_util``
holds the target with 20 us slots (lowest window 98.9%). The start permission
of the next frame is now raised two cycles after a start and the drain takes a
VOQ again as soon as its head is ready, which raised the lowest backlogged
slot of the drain unit testbench from 96.8% to 98.2%, but the window below is
unchanged. Its first beat follows the ready by 4 cycles, its backlog exceeds
the window, and frames of the row were left behind, so the loss lies at the
tail, where no head left in the row fitted the time before the deadline.

* ``top.uniform.vl`` One busy window at 94.5% of line rate in 3 us slots
  (6 frames, 150 ns of 2,748 ns unused).
* ``top.backpressure.vl`` Two busy windows below 95% in 3 us slots with
  random sink backpressure (89.4% and 85.9%).

Returns of long discarded frames. Every port discarding 9,216-byte frames at
bus rate writes 4.0 cells a cycle, and the cell logs return 3.97 a cycle. The
ports write the same bank pairs in turn, so their returns meet on one free
list, which takes two a cycle. No frame is counted in ``DROP_NOBUF``, and the
free count is back 346 cycles after the burst, but the deficit grows by about
375 cells in 12,000 cycles.

* ``top.disc_err9216_same.vl`` Ports starting together: 3.969 cells a cycle
  returned, the deficit grows by 376 cells.
* ``top.disc_err9216_apart.*`` Ports one cycle apart: the same figures.

Mutants that survive
--------------------

* mutant ``m23`` The changed reset value of a walker's chain flag is never
  read before it is written. Induction had not closed at length 9 after 15
  minutes.
* mutant ``m34`` After a close that only returns the unstarted frames of a
  stuck uplink, the mutant no longer resets the view age, the start time and
  the reselect flag when no unstarted frame is left at the acknowledge. That
  needs the stuck frame to start between the close and its acknowledge, which
  no test arranges.
* mutant ``m37`` A fetch stage of the slot read-ahead that is valid out of
  reset pushes an entry of unknown slot data before any schedule runs. The
  queue is reloaded when a schedule starts, so no test sees it. No proof by
  eqy or mcy has been run.

Missed targets
--------------

* Clock. ``make synth`` of the default build at the slow corner, before
  placement, missed 480 MHz by 166 ps in its last run (295 ps and 422 ps in
  the two rounds of pipelining before it). The worst endpoint of each unit:
  ``htm_qm`` -166 ps (a frame-link store cell, ``st_cell_q``), ``htm_sched``
  -100 ps (the read pair of the table RAM, ``rd_pair_q``), ``htm_ing`` -78 ps
  (the ready of an output free, ``rd_ready_q``), ``htm_rd`` -35 ps (the row
  register of a reorder-buffer RAM), ``htm_drain`` -12 ps (the packet-path
  deficit). ``htm_csr`` (+20 ps), ``PRDATA`` (+190 ps), ``htm_adm`` and
  ``htm_buf`` meet it. The paths of ``htm_qm``, ``htm_sched``, ``htm_rd`` and
  ``htm_drain`` have been reworked since, and the whole block has not been
  synthesized again. The units alone, with 40% of the cycle at every port
  (``make synth-unit``), give ``htm_ing`` +52 ps, ``htm_adm`` +36 ps,
  ``htm_sched`` +64 ps, ``htm_rd`` -93 ps (the combinational bank read, port
  to port, with every register endpoint at +2 ps or more), ``htm_csr``
  -31 ps and ``htm_drain`` -74 ps (the packet-path deficit). These figures
  move by up to about 85 ps between runs of nearly the same source.
  ``htm_qm`` alone ran out of memory in synthesis on the shared machine.
  ``htm_qm_table`` at 16 rows gives -134 ps at the valid flag of a frame-link
  write, from an enqueue VOQ taken at 40% of the cycle.
* Packet-path clock. Since a class turn ends at the dispatch that leaves less
  than a minimum frame, ``make synth-unit UNIT=htm_drain`` gives -184.9 ps at
  the packet path's probe row (``pkt_view_row``), against -74 ps before. The
  path runs from the view's length through the three compares of the look
  and the turn-end decision (htm_drain: uplink and packet-path drain, Timing).
* Rate from one VOQ. Line rate from one VOQ needs the fetch of the frame two
  behind a dispatch to reach the drain within about two cycles of the
  dispatch. This is the second attempt (one frame chain gave 64.5%, two
  chains give 80.6%). A third chain, or a view without lag for the output's
  own VOQ, would be needed.
* Utilization in 3 us slots. Lowest busy window 94.5% after two rounds of
  changes to the fit check and the start permission (``top.uniform.vl``).
* Formal depth. The order proof runs at depth 8 and misses a planted restore
  fault that needs depth 9. Depth 9 with ``abc bmc3`` was still open after
  25 minutes, and with ``smtbmc yices`` after 20 minutes. The free-list proof
  is bounded at depth 12 with cell logs of 4 entries and range queues of 3,
  smaller than the shipped 512 and 8. Unbounded proofs did not converge.
* Layout. ``make pnr`` lays out each unit alone at the default size.
  ``htm_adm`` and ``htm_sched`` pass (every net routed, no route DRC, setup
  and hold met at both corners) and their routed netlists are proved equal to
  the RTL. ``htm_rd`` routes with no DRC at 20% utilization but misses setup
  by 224 ps and hold by 272 ps (first attempt at 35% failed global routing).
  ``htm_buf`` failed global routing at 35% utilization, with the read
  crossbar far over the tracks. Its second attempt at 20% was stopped during
  clock-tree repair, at 17 GB of memory, with a setup slack of -2.7 ns on the
  read-crossbar outputs (``buf_rd_ret_data``). The crossbar needs a register
  stage near the banks before it can be laid out alone. ``htm_csr``, ``htm_ing``, ``htm_drain`` and ``htm_qm`` have not
  been laid out, and ``htm_qm`` (about 700,000 cells) is beyond what the flow
  takes in one run here.
* Gate-level run. The synthesized netlist of the 4-port build (825,212 cells)
  passes ``smoke``, ``errors`` and ``reset`` in the simulator from unknown
  values with every control output known after reset. The default build has
  not been simulated at gate level, because its synthesis ran out of memory on
  the shared machine.

Features not built or not tested
--------------------------------

* The byte counters wrap after about 43 ms of line rate on one port and no
  register presets them, so the wrap is not tested.
* The reference model bounds ``REWOUND`` from above only. ``STARVED`` is
  exact only in ``sched_handback``.
* The admission lag and the refund of a discarded frame's cells are stated in
  the interface specification, but the reference model checks them as bounds,
  not exactly.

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
* The VOQ table is 512 flop entries with many read ports, 44% of the gates of
  the design. Moving its views to RAM copies would remove only the view
  multiplexers, because up to 19 entries change a cycle.
* Each class caches the wire time of two frame lengths, and a new length takes
  six cycles to compute, so one VOQ whose short frames change length from
  frame to frame is slower than a stream of one size.
* A MAC that ignores XOFF can pass ``HEADROOM`` by up to 3 cells a port and
  class, because the admission status lags the charges by three cycles.
* The close at the deadline waits for a dispatch in flight to be accepted.
  The fit check raises no dispatch in the last 56 ns, so the truncation
  bound holds while ``htm_qm`` accepts a dispatch within 25 cycles, which the
  microarchitecture does not promise.
* The drain testbench seldom has a frame in progress at the deadline. With
  the deadline compare of the drain moved 6 ns late, ``drain.seed1.sim``
  reported no late truncation. The top-level ``sched_stall_sweep`` covers the
  rule with 136 frames in progress at the deadline.
* ``sched_jitter`` with seeds 30 and 31 instead of 29, run in Verilator as a
  probe, fails the drain start check (two windows and one window start later
  than 24 cycles after ``circuit_ready``). These seeds are not in the test
  list, and the cause has not been looked into.
* Starvation stamps wrap after about 1.07 s, so a VOQ older than that looks
  young to the scan.
* The specification does not state how many frames an output selects ahead.
  The tests bound it rather than check it exactly.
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
* The 16-port build of the queue-manager testbench runs in the simulator
  only, because its Verilator model is 170 MB of C++, so coverage does not
  see branches taken only at 16 ports.
