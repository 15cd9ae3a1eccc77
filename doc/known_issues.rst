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
cycles after its dispatch (unit testbench, ``uplink_rate``). When the unit
testbench takes an output's dispatch only in every other cycle, as ``htm_qm``
does, the same uplink sends one frame every 4.00 cycles (80.8%) even with
reads of two cycles, so the dispatch phase alone accounts for the figures
below.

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

Drain start with reads and writes meeting at the banks. Two runs miss the
24-cycle drain start in one or two windows. Both pass every other check, and
no last beat passes its deadline.

* ``top.pair_tail.*`` With the cells of rows 0 to 7 in four neighbouring bank
  pairs, uplinks 5 and 7 send their first beat 32 and 39 cycles after
  ``circuit_ready`` (32 on uplink 5 before the crossbars were registered). In
  a run of an earlier version of the read path the first read request of
  uplink 5 reached the read path 37 cycles after the ready and the first
  beat followed it by 10 cycles, so most of the time is spent before the read
  path. That part was not traced further.
* ``top.sched_drain_start_bus.*`` With every port at bus rate across each
  boundary, one window starts 25 cycles after ``circuit_ready``, as before the
  crossbars were registered. In the window traced the first request came 13
  cycles after the ready, its direct read waited two cycles for writes
  already allocated, and the read path took 12 cycles in all.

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

Starvation count after the packet-path turn change. On the final design
``make stress`` passed 91 of its 92 runs. The one failure is a counter: every
frame left whole and in order, but ``STARVED`` read one below the lowest
count the reference model allows. The same seed passed before a class turn of
the packet path was made to end at its last dispatch, which also drops the
deficit of a class without an eligible row at once. The cause has not been
looked into.

* ``stress.stress_reset_s142.sim`` A ``make stress`` run (``+test=stress_reset
  +seed=142 +traffic_ns=45000``). 217,573 checks pass, and ``STARVED`` reads
  95 against the model's range of 96 to 139.

Mutants that survive
--------------------

* mutant ``m37`` The fault sets a fetch stage of the slot read-ahead out of
  reset, so the mutant pushes one empty entry before any schedule runs.
  Induction on the miter of ``htm_sched`` proved the row equivalent on the
  schedule table as it was before its read stage kept the register address
  apart from the fetch and copy address. Since that change stage 1 of the
  fetch loads from the fetch registers in every cycle, and these hold the
  times of the extra push in the mutant only. The earlier invariant therefore
  fails induction where it compares the fetch stages (``same_always``). The
  invariant now compares the times and slot
  of a stage only while the stage holds a fetch of the original. With it the
  base case passes at depth 2, but induction was still undecided after 29
  minutes (25 minutes of solver CPU time, 1.1 GB), so the row is not proved.

Missed targets
--------------

* Clock. ``make synth`` of the default build at the slow corner, before
  placement, missed 480 MHz by 166 ps in its last run (295 ps and 422 ps in
  the two rounds of pipelining before it). The worst endpoint of each unit
  in that run: ``htm_qm`` -166 ps (a frame-link store cell, ``st_cell_q``),
  ``htm_sched`` -100 ps (the read pair of the table RAM, ``rd_pair_q``),
  ``htm_ing`` -78 ps (the ready of an output free, ``rd_ready_q``),
  ``htm_rd`` -35 ps (the row register of a reorder-buffer RAM) and
  ``htm_drain`` -12 ps (the packet-path deficit). ``htm_csr`` (+20 ps),
  ``PRDATA`` (+190 ps), ``htm_adm`` and ``htm_buf`` met it. Every one of
  these paths has been reworked since, and the whole block has not been
  synthesized again. The units alone, with 40% of the cycle at every port
  (``make synth-unit``), now give ``htm_ing`` +95 ps, ``htm_adm`` +36 ps,
  ``htm_sched`` +64 ps, ``htm_rd`` -93 ps (the combinational bank read, port
  to port, with every register endpoint at +2 ps or more), ``htm_csr``
  -31 ps and ``htm_drain`` -184.9 ps. These figures move by up to about
  85 ps between runs of nearly the same source. ``htm_qm`` alone ran out of
  memory in synthesis on the shared machine, and ``htm_qm_table`` at 16 rows
  gives -134 ps at the valid flag of a frame-link write, from an enqueue VOQ
  taken at 40% of the cycle.
* Packet-path clock. Since a class turn ends at the dispatch that leaves less
  than a minimum frame, ``make synth-unit UNIT=htm_drain`` gives -184.9 ps at
  the packet path's probe row (``pkt_view_row``), against -74 ps before. The
  path runs from the view's length through the three compares of the look
  and the turn-end decision (htm_drain: uplink and packet-path drain, Timing).
* Rate from one VOQ. Line rate from one VOQ needs the fetch of the frame two
  behind a dispatch to reach the drain within about two cycles of the
  dispatch. This is the second attempt (one frame chain gave 64.5%, two
  chains give 80.6%). A third chain, or a view without lag for the output's
  own VOQ, would be needed, and also a dispatch taken in any cycle or an
  uplink that can dispatch two cycles after the previous dispatch, because
  the dispatch phase alone holds one output to a frame every four cycles.
* Utilization in 3 us slots. Lowest busy window 94.5% after two rounds of
  changes to the fit check and the start permission (``top.uniform.vl``).
* Formal depth. The proofs are bounded. The order proof runs on two VOQs at
  depth 9 in ``make formal`` and at depth 11 in ``make formal-deep``. It
  catches the planted restore fault from depth 8 through its view checks,
  while its dispatch checks alone need depth 10. The free-list proof is
  bounded at depth 12 with cell logs of 4 entries and range queues of 3,
  smaller than the shipped 512 and 8. Unbounded proofs did not converge
  (``abc pdr``, five minutes on the free lists, ten on the order proof).
* Drain progress proof. At its CI depth of 21 no frame is yet in progress at
  D, so the truncation bound is proved only by ``make formal-deep`` (depth
  26), and only after a down. After the deadline it needs a depth of about 33,
  and a planted fault that drops the truncation at the deadline passes at
  depth 26. That case and the bound for an uplink to empty after its close
  (88 cycles) are checked only in simulation. The progress bound covers
  the first dispatch of a slot, because the read-side model does not make a
  frame last its wire time. The proof uses deadlines below 256 ns, four frame
  lengths and timebase steps of 2 or 3 ns.
* CI time. A full ``.ci/run`` on a clean clone, alone on the 8-core machine,
  passed in 1,874 s and 10,665 CPU-s, above the 7,200 CPU-s (an hour on two
  cores) we aim at. The same jobs took about 45% more CPU time than in the
  run before (``vl-default`` lint 131 against 91 CPU-s, the top-level model
  build 1,529 against 936), and the proofs grew from 309 to 887 CPU-s, most
  of it the free-list proof after the change of the return arbitration
  (646 CPU-s). At this rate a two-core machine needs about 90 minutes, inside
  the two hours of CI but above the half hour it aims at.
* Layout. ``make pnr`` lays out the whole block at the reduced build
  NUM_PORTS=2, NUM_DESTS=2, NUM_CELLS=32, NUM_BANKS=4, which lies below the
  legal parameter ranges of the interface. Its netlist has 242,592 cells,
  above the 50,000 to 150,000 we aimed for, because the 256-bit data path
  keeps its width at every build. The second of two runs passes the layout
  check (every one of 317,279 nets routed, no route DRC or antenna violation,
  setup +161.0 ps and hold +43.2 ps at WC, setup +745.1 ps and hold +18.3 ps
  at BC, a minimum and a maximum delay on all 1,942 ports). The first run
  missed setup at WC by 18.2 ps on an input path that the hold repair had
  filled with buffers (``timebase_ns`` to ``dl_hit_q`` of an uplink in the
  drain). No proof of the routed netlist against the RTL at this build has
  given an answer (``make eq-top``, also the last step of ``make pnr``).
  Without a reset the proofs of the two routed netlists ended after 70 and 44
  minutes with exit 2, and the synthesized netlist gave none in 30 minutes.
  The checker then found no relation between the registers and asked for the
  reset to be named. With ``rst_n`` held at 0 for 4 cycles the proof of the
  second run, against the RTL it was laid out from, ended after 33 minutes
  with exit 2 at 5.5 GB.
* Layout of units alone. ``make pnr-unit UNIT=<module>`` lays out one unit at
  the default size. ``htm_adm`` and ``htm_sched`` pass (every net routed, no
  route DRC, setup and hold met at both corners) and their routed netlists are
  proved equal to the RTL. The results of ``htm_buf`` and ``htm_rd`` after the
  crossbars were registered are in the sign-off notes. ``htm_buf`` with the
  registered crossbars was laid out twice, at 20% utilization, and both runs
  were stopped in the repair after clock-tree synthesis, at 17.7 GB and
  14.9 GB. The best figures come before that: setup slack after placement of
  -1,883 ps (recovery of a reset pin from ``rst_n``) in the first run, and a
  tree of 1,743 to 1,785 ps with 42 ps of skew in the second, which gave its
  ports that latency and loaded the wide registers without enables. No
  routed netlist of the unit exists. ``htm_rd`` routes with no DRC at 20% utilization and
  300 to 450 ps on its port clock, but misses setup at WC by 81.6 ps (from
  ``m_axis_tready``) and hold by 84.3 ps at WC and 97.6 ps at BC, after its
  hold repair reached the buffer limit. A second attempt with a 10 ps hold
  margin failed global routing on congestion near the ports. Both units are
  described in the sign-off notes. ``htm_csr``, ``htm_ing``, ``htm_drain`` and ``htm_qm`` have not
  been laid out alone, and ``htm_qm`` (about 700,000 cells) is beyond what
  the flow takes in one run here.
* Gate-level run. The synthesized netlist of the 4-port build (825,212 cells)
  passes ``smoke``, ``errors`` and ``reset`` in the simulator from unknown
  values with every control output known after reset. The synthesized and
  routed netlists of the layout build pass ``smoke`` the same way (145 checks
  each, as at the RTL). The default build has not been simulated at gate
  level, because its synthesis ran out of memory on the shared machine.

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
* A ready that comes while an uplink returns frames dispatched before it
  that no longer fit starts its first frame late, because the close, the
  restores and the new frames take about 40 cycles. The uplink now does this
  as soon as such a frame stops fitting, so only a ready in those cycles is
  late. ``sched_jitter`` with seeds 29 to 31 has no such window.
* Frames returned by a close for a new selection can leave in the same
  window. The reference model bounds ``REWOUND`` by the frames of the row that
  did not leave in the window, so such a frame counts against a bound that
  does not include it. The projection is now rebased when a late ready finds
  frames dispatched before it, which ended the one case seen
  (``sched_jitter`` seed 30, ``REWOUND`` 7 against 5 on uplink 1), but a sink
  that stalls a frame until the one behind it no longer fits can still cause
  it.
* The second fit check at the first beat assumes that the egress never waits
  for a cell of a started frame. The read path bounds that wait by
  construction (a direct read is issued within ``DIRECT_WAIT``, 21 cycles at
  the default build, and is back ``BUF_RD_LAT`` later), but the check keeps no
  margin for it, so a frame whose reads meet the full bound near the end of a
  packed window can end past its deadline and be truncated. No run has shown
  it.
* The bound on a direct read relies on the allocator keeping every write off
  a held bank in the cycle it sees the hold, on the owned pair and on a lent
  pair alike, and on the write leaving on ``ing_buf_wr_*`` in the next cycle.
  ``a_direct_wait`` fails in any run where that stops being so.
* Starvation stamps wrap after about 1.07 s, so a VOQ older than that looks
  young to the scan.
* The specification does not state how many frames an output selects ahead.
  The tests bound it rather than check it exactly.
* The return arbitration keeps output frees from slowing a cell log, but the
  logs can slow each other. A waiting log is guaranteed only one cell every 8
  cycles when all eight logs wait on its bank. A port discarding at bus rate
  whose every cell met all the other logs at its bank would fill its cell log
  after about 976 cycles and then wait, so its frames could reach
  ``DROP_NOBUF``. Each bank is written at most once a cycle, which bounds the
  logs together but not one log. No test arranges such a meeting, and the
  top-level ports cannot force one, because the ingress picks every cell's
  bank (``formal_flist.contend`` forces output frees onto the bank of one log).
* The discard tests count every cell of a frame as written, but the ingress
  does not store the cell that holds the last beat of an errored frame or a
  runt. So ``disc_err65_same`` and ``disc_err65_apart`` store one cell every
  three cycles a port, half the rate their description and printed figure
  give, and no test discards at more than half a cell a cycle a port.
* The ingress keeps the enqueue of a good frame within 10 cycles of its last
  beat, which the ordering window between ports relies on, only while its
  cells find banks at once and the queue manager keeps the link and enqueue
  ready high. The bound checker asserts the bound in every top-level run, but
  nothing in the design enforces it.
* ``REWOUND`` counts frames that an output gives back outside a close or a
  handback start. In ``stress_reset`` seed 122 uplink 3 counted two returns in
  the middle of a window, in the cycles in which it started a frame, with one
  other frame of its row waiting. In seed 104 the packet path counted returns
  in the middle of slots that served their rows, together with moves that
  ``STARVED`` counts. Every such frame left later, whole and in order. The
  stress tests print ``REWOUND`` against the bound of the schedule tests and
  do not check it.
* The 16-port build of the queue-manager testbench runs in the simulator
  only, because its Verilator model is 170 MB of C++, so coverage does not
  see branches taken only at 16 ports.
