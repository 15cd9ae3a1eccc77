Known issues
============

This is the one list of what does not work yet: failing tests, missed
targets, features not built and weaknesses found by reasoning or by a probe.
Each entry has its reason. The test flow reads the bullets that start with a
run name in literals (``top.<test>.<sim|vl>``, ``*`` for both simulators),
followed by ``fails on`` and the message of the failing check in literals.
The message is a regular expression (Python syntax) searched in each failing
line of the run's log, as the testbench prints it, and may wrap at a space.
A run may have more than one entry. A listed run is a known failure only when
it ran to its end and every failing line matches one of its entries, with as
many failed checks as lines matched (Hartland-TM top-level verification,
Verdicts). Any other failure fails ``make test``. The coverage step reads the
bullets that start with ``coverage`` the same way, with the message matched
against each missed figure and cover point. The mutant flow reads the bullets
that start with ``mutant`` and a row id, and excuses that row only when it
survives.

Failing tests
-------------

Round trip of one VOQ with every output fetching at once. The two frame
chains give a dispatch of frame F the frame-link read of F+2, and one VOQ
keeps an uplink at line rate when the drain can dispatch F+2 six cycles after
F. That holds when the read waits at most one cycle at its frame-link bank.
The banks follow the frames' first cells, so three or more outputs can meet
at one bank, and a read that waits two cycles or more adds a cycle to the
round trip for each cycle past the first. The top-level rate tests pass
(``rate_line64`` at 100.00% to 100.02% of line rate on every uplink), because an uplink
dispatches a frame every 3 cycles against 3.23 for a 64-byte frame and most
round trips keep to six cycles.

* ``qm.round_trip.*`` fails on ``FAIL cycle [0-9]+: output [0-9]+ VOQ [0-9]+
  round trip of [0-9]+ cycles from the dispatch``. Every output serves a VOQ
  of its own, all starting in one cycle, for 16 rounds of 12 frames. Of 1,440
  round trips 1,372 take six cycles, 62 seven and 6 eight,
  against the target of six (``make test-one RUN=qm.round_trip.sim``). The
  longest leaves two cycles of bank wait above the design's one. The Verilator
  run, from a random initial state, has 1,371 of six cycles, 60 of seven and
  9 of eight.

Packet path below line rate in four cases. A class paired a new head at
once only when it needs up to four quanta, so a head of a class of one row
that needs more waits for the divider, and the next turn is picked late. A
class of one row that sends in rounds that follow each other ends its turn
before the frame behind is fetched, and comes back three cycles late. With
three rows per class the learn of the class in turn gives its next head a
cycle after the look, so a turn that goes back to the same class, or a
70-byte frame whose turn end the flops cannot foresee, ends late.

* ``drain.packet_limits.sim`` fails on ``FAIL \[packet_limits\] cycle [0-9]+
  tb [0-9]+: 2 classes, quanta [0-9]+ and [0-9]+, [0-9]+-byte frames: [0-9]+
  starts in [0-9]+ ns, below line rate``. In the drain testbench
  (``make test-one RUN=drain.packet_limits.sim``) one row per class with
  64-byte frames and quanta 20 and 59 reaches 84.8% of line rate, quanta 8
  and 16 74.7%, three rows per class with quanta 38 and 47 86.1%, and 70-byte
  frames with quanta 128 87.9%. The share bound holds in all four.

Line rate at 16 ports. The 16-port build has 17 outputs and 32 banks. Every
uplink carries 65-byte frames of one VOQ at 93.46% to 96.50% of line rate
(``make test-one RUN=top.p16_line65.sim``) and falls behind its ingress,
while the 8-port and 12-port builds keep line rate. Traced per frame, the
bank candidate of an output pauses for a cycle after the last cell of the
head frame leaves, because the flag that says whether the candidate belongs
to the head frame is a cycle late there, and with two-cell frames that costs
about one push cycle in three. A flag formed a cycle ahead from the head frame
and the frame behind it removes the pause, but with it a frame starts while
its uplink closes in ``sched_stall_sweep``, so the design keeps the late flag.
A head of unknown wire time holds the lower levels back for up to three
cycles, which a wire time known at once hardly changes, so the remaining loss
is in the read path.

* ``top.p16_line65.sim`` fails on ``check failed: uplink [0-9]+ falls [0-9]+
  ns behind its ingress$``. Every uplink at 93.5% to 96.5% of line rate, up
  to 5.1 us behind its ingress (``make test-one RUN=top.p16_line65.sim``).
  The selection by needs moved these from 94.1% to 96.2%, because its pick
  comes at other cycles. Its cause was not traced.
* ``top.p16_line65.sim`` fails on ``check failed: dequeue rate 4\.5824 below
  4\.6653 frames/cycle$``. The outputs together carry 4.582 frames a cycle
  (4.612 with the selection before the needs), below the 4.665 that the
  enqueue rate over the run and the lag limit allow.

Lossless loss at 12 ports and 4,096 cells. The headroom of that build is 85
cells a port and lossless class, less than one maximum frame (144 cells).
The cells of a discarded frame now stay charged for exactly 384 cycles after
their writes, so under heavy lossy discards the free shared pool stays empty
for longer, and a lossless frame that starts then is charged to headroom
from its first cell. The cause was reasoned from the counters and has not
been traced cycle by cycle.

* ``top.p12_c4k_backpressure.sim`` fails on ``check failed: (port 6
  DROP_HEADROOM 1|1 lossless frames lost)$``. One lossless frame of port 6
  (class 3, 7,092 bytes, 111 cells) is discarded with ``DROP_HEADROOM``, with
  no XOFF event measured before it, and counts as lost (``make test-one
  RUN=top.p12_c4k_backpressure.sim``). The run passed before the delay-line
  logs and the lossy floor.

Utilization in short windows. Frames leave each VOQ in FIFO order, so a
window can end with every head left in its row needing more time than remains
before the deadline, and no selection can use that time. Up to one maximum
frame time (739 ns) can therefore be left unused at the tail of a busy window,
which is within the tail-waste target but more than 5% of every window shorter
than about 14.8 us. The 95% target can be missed in every such window. In the
window of ``uniform`` below, the first beat follows the ready by 4 cycles, the
backlog exceeds the window, and frames of the row were left behind because no
head left fitted the time before the deadline. ``sched_util`` holds the
target in 20 us slots (lowest window 98.9%, tail waste at most 231 ns, ``make
test``). The lowest busy windows measured are in the 3 us slots of the
traffic tests (``make test-one RUN=top.uniform.sim``, ``top.backpressure.sim``).

* ``top.uniform.*`` fails on ``check failed: 1 busy windows below 95% of line
  rate$``. In 3 us slots one busy window is at 94.5% of line rate (uplink 7,
  row 59, 6 frames, 150 ns of 2,748 ns unused), in both simulators, with tail
  waste at most 515 ns.
* ``top.backpressure.*`` fails on ``check failed: 2 busy windows below 95%
  of line rate$``. Two busy windows below 95% in 3 us slots with random sink
  backpressure (89.4% and 85.9%, tail waste at most 386 ns).
* ``syn.backpressure.sim`` fails on ``check failed: 2 busy windows below 95%
  of line rate$``. The same test in the synthesis view gives the same two
  windows.

Missed targets
--------------

* Clock. ``make synth`` of the default build misses 480 MHz at the slow
  corner, before placement. The block is synthesized unit by unit and the
  joined netlist is timed as a whole (Sign-off notes, Synthesis). On the RTL
  of commit ``8531a3d`` the worst slack is -645.8 ps. The paths that remain,
  by unit:

  - ``htm_qm`` -645.8 ps. The enqueue valid leaves an ingress enqueue FIFO
    (``fifo_rd_ptr``) without a register, and
    the queue table decodes the enqueue into an entry (``ent_next_q``) in
    the same cycle. The fix is a register on the enqueue with the table's
    same-VOQ forwarding moved one stage, which has not been made.
  - ``htm_drain`` -146.5 ps from the quantum register of an uplink's last
    sender (``rr_quantum_q``, with its triple) into the rows of its eight
    limit multipliers (``rr_high_q``), a fan-out of 32 that costs about
    540 ps before the first row. Alone the unit gives -207.1 ps, where the
    worst path runs from a packet-path view length through the sums of a
    late take or an own learn into the round of a class's head
    (``hd_fin_q``). Two attempts on the packet path (prefix adders for every
    candidate round, then the lone-row sums and the learn rows registered
    ahead) brought it from -251.6 ps to -65.4 ps before the own learns and
    the four-quanta pairs were added. Registering the view length at the
    take and pairing a cycle later would remove it, at a cycle of the turn
    change after a late take. Copies of
    the register loaded from a registered one-hot of the next pointer would
    split the fan-out. Two attempts on this path brought the unit from
    -191.4 ps to -152.0 ps in the unit synthesis and stopped there.
  - ``htm_rd`` -59.2 ps from an output's read candidate through the issue
    into a bank request queue. Alone the unit gives -2.2 ps.
  - ``htm_ing`` -112.3 ps at a free-list read pointer from the return queue.
  - ``htm_sched`` -92.5 ps at the start compare of a schedule started from
    idle (``start_past_s2``). The layout of the unit alone meets it.
  - ``htm_csr`` +94.2 ps, ``htm_adm`` +203.6 ps, ``htm_buf`` +817.7 ps and
    ``PRDATA`` +440.2 ps meet it.

  ``htm_qm`` keeps its queue entry as one module built for all 512 places,
  so that it fits the memory of a job, which makes paths into an entry
  slower than a flat build would. The joined netlist does not time the
  buffer trees of its wide nets. Unit figures move by up to about 150 ps
  between runs of nearly the same source.
* Rate from one VOQ. Line rate from one VOQ needs the fetch of the frame two
  behind a dispatch to reach the drain four cycles after the dispatch. After
  one frame chain (64.5%) and two chains with dispatch turns every other
  cycle (80.6%), every output now has a dispatch lane of its own, a
  returning fetch is shown in the view at once, and the start permission
  moves on in the cycle after a start. Every uplink carries one VOQ at line
  rate at 8, 12 and 16 ports, but the round trip exceeds six cycles when a
  fetch waits two or more cycles at its bank (Failing tests).
* Utilization in windows shorter than about 14.8 us. Up to one maximum
  frame time can be unused at the tail of a busy window, which is more than
  5% of such a window. Lowest busy window 94.5% in the 3 us slots of
  ``top.uniform`` and 85.9% with random sink backpressure in
  ``top.backpressure`` (Failing tests).
* Formal depth. The proofs are bounded. The order proof runs on two VOQs at
  depth 9 in ``make formal`` and at depth 11 in ``make formal-deep``. It
  catches the planted restore fault from depth 8 through its view checks,
  while its dispatch checks alone need depth 10. The free-list proof is
  bounded at depth 10 with delay-line logs of 4 slots, smaller than the
  shipped 383. Unbounded proofs did not converge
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
* CI time. A full ``.ci/run`` on a clean clone of commit ``07205cc``, alone
  on the 8-core machine, took 1,736 s and 12,328 CPU-s. Its steps took 1,005
  CPU-s of lint, 783 of proofs, 2,367 of Verilator model builds, 3,087 of
  simulator runs, 2,014 of Verilator runs, 1,440 of mutant proofs and 1,592
  of mutant runs. At this rate a two-core machine needs about 103 minutes
  (12,328 CPU-s over two cores), below the 110 minutes at which ``.ci/run``
  stops itself (``CI_TIMEOUT``) but far above the half hour it aims at. The
  Verilator lint jobs of the whole block run one at a time, because four of
  them together passed the machine's 23 GB, so lint alone takes about 17
  minutes of wall time. Two
  earlier runs beside synthesis and a layout were stopped for memory in
  lint and in the build of the top-level model. The drain testbench's
  Verilator model is compiled at -O1. Its scenarios run in six parts
  (``drain.seed1_1.vl`` to ``drain.seed1_6.vl``), because the whole bench
  in one run passed the limit of 900 s in a full CI run of the present RTL,
  at the eleventh of 30 scenarios. The cause of that slowdown was not
  measured.
  The sweep builds of the unit testbenches (``qm.p4``, ``rd.p16`` and
  ``rd.p4``) run in the simulator only, so CI builds five Verilator models.

  The top-level model build was measured with ``/usr/bin/time -v`` on
  ``make -j1 -f Makefile -f build/test/runs.mk build/test/vl/top/Vtb_htm_top``
  beside another build. It took 846 CPU-s (782 user, 65 system), of which Verilator itself took
  136 CPU-s. Alone at two jobs on a quieter machine it took 802 CPU-s. Two
  changes to it were measured the same way and not kept:

  * The testbench files taken out of the line coverage, which counts only
    ``rtl/`` and the cover points of ``dv/sva``, cut the C++ from 174 to
    171 MB and gave 836 CPU-s, within the spread of two runs.
  * With that, the queue-manager entry kept out of line (``no_inline`` on
    ``htm_qm_entry``) cut the C++ to 141 MB and the build to 686 CPU-s, but
    ``top.mix64.vl`` then took 14.9 and 17.8 CPU-s in two runs against 9.8
    and 11.4 for the present model run just before each, about half as much
    again, so the 40 top-level Verilator runs would cost more than the build
    saves.
* Layout of the whole block. ``make pnr-top`` lays out the whole block at
  the reduced build NUM_PORTS=2, NUM_DESTS=2, NUM_CELLS=32, NUM_BANKS=4,
  which lies below the legal parameter ranges of the interface, for the
  paths between units. The second of two runs, from the RTL before the
  latest timing changes, passes the layout check (every one of 317,279 nets
  routed, no route DRC or antenna violation, setup +161.0 ps and hold
  +43.2 ps at WC, setup +745.1 ps and hold +18.3 ps at BC). Its proof
  against the RTL is not done: no proof of a netlist of the whole block has
  given an answer (``make eq-top``, exit 2 after 30 to 70 minutes, the last
  one from the reset). The block has not been laid out again on the present
  RTL.
* Layout of units. ``make pnr`` lays out each unit alone and proves its routed
  netlist (Sign-off notes, Results of the units). On the RTL of this
  revision ``htm_csr`` passes the layout check at the default size with the
  port clock on its own tree, and its routed netlist is proved equal to the
  RTL. ``htm_sched`` passed the same way on the RTL it still has, and
  ``htm_adm`` on the RTL of commit ``d728c92``, which it still has, with a
  fixed latency of the port clock. The others miss:

  - ``htm_drain`` on the RTL of commit ``8531a3d`` (``make pnr-unit``,
    635,416 cells, 25 minutes, 6.4 GB) routes with no DRC and its routed
    netlist is proved, but it misses setup by 103.6 ps at WC and 1.7 ps at
    BC, and hold by 42.2 ps at WC and 119.2 ps at BC.
  - ``htm_rd`` on the same RTL at 20% routes with no DRC and its routed
    netlist is proved, but it misses setup by 82.8 ps at WC (``buf_rd_ret_tag``
    into ``rd_head_ready``, through about 450 ps of hold buffers) and hold by
    182.5 ps at WC (``buf_rd_ret_data`` into a reorder-buffer RAM) and
    117.6 ps at BC (an egress register to ``m_axis_tdata``).
  - ``htm_qm``, laid out at the reduced build, misses setup at WC by 66.0 ps
    on paths from ``drn_qm_disp_voq`` straight to ``qm_drn_disp_desc``. The
    proof of its routed netlist from the reset gave no answer (exit 2).
  - ``htm_ing`` at 20% stopped in the flow with no routed netlist. The route
    DRC violations of its earlier layouts are spacing faults on M4 at the
    supply strips of the 128-word macros of the cell logs, which start too
    close to their pins for the router when every pin is wired.
  - ``htm_buf`` has a macro floorplan of its own and a core fitted to it
    (Sign-off notes, htm_buf), but ``make pnr-unit`` has not been run on those
    settings, so no routed netlist of it exists.

  Most of the hold misses at the ports, and the setup misses behind their
  hold buffers, come from the port virtual clock. It follows the unit's own
  tree, but with both corners in one mode it takes the earliest arrival at BC
  and the latest at WC (205 to 444 ps in ``htm_rd``), a spread that no
  neighbour on the die can show. Timed with one mode for each corner, the
  routed ``htm_rd`` above misses hold by 43.5 ps at WC and 53.7 ps at BC
  instead (by hand, on the routed design, without a new repair). A layout
  run with a mode for each corner at every step has not yet been completed.
* Gate-level run. The joined netlist of ``make synth`` at the default build
  (1,956,208 cells, RTL of commit ``15ed9e9``) passes ``smoke`` in the
  simulator from unknown values (``make gls``, 1,473 checks, 9,118 cycles), with macro models whose
  read data is unknown after every cycle without a read, and every control
  output known after reset. The synthesized netlist of the 4-port build
  (``smoke``, ``errors`` and ``reset``) and the synthesized and routed
  netlists of the 2-port layout build (``smoke``) passed on earlier RTL with
  macro models that held their read data, and were not run again. The
  netlist of ``8531a3d`` was synthesized but not simulated. The routed
  netlists of the units have not been simulated.

Features not built or not tested
--------------------------------

* The byte counters wrap after about 43 ms of line rate on one port and no
  register presets them, so the wrap is not tested.
* ``STARVED`` is checked against bounds and is exact only in
  ``sched_handback``.
* The admission lag is stated in the interface specification, but the
  reference model checks it as a bound, not exactly. The refund of a
  discarded cell is checked exactly (384 cycles after its write) at the
  boundary of the ingress, which a gate-level run does not have.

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
* The VOQ table is 512 flop entries with many read ports, 44% of the gates of
  the design. Moving its views to RAM copies would remove only the view
  multiplexers, because up to 19 entries change a cycle.
* Each class caches the wire time of two frame lengths, and a new length takes
  three cycles to compute, so one VOQ whose short frames change length from
  frame to frame is dispatched about once in 4.5 cycles, slower than a stream
  of one size (drain unit testbench, ``make test-one RUN=drain.seed1.sim``).
  A class waits for it and holds the lower levels back for those cycles.
* Cells of a truncated frame stay charged until the tail context of the
  output's walker has freed them, and no time bound holds for that. The
  tail's link reads wait behind every link write at their bank and take only
  the walking context's gaps on each chain port, and its frees wait while
  ``ing_rd_free_ready`` is low. In the top-level tests a tail is freed within
  180 cycles, and in the queue manager unit test, with six ports writing
  links and the next frame streaming, within 331 cycles. A cut that meets a
  busy tail parks the rest of its frame, up to two rests an output. A third
  cut on the same output while a tail is freed and two rests are parked
  waits, and that frame's remaining cells (up to 143) then leave as requests,
  which delays the output's next first beat by about a cycle a cell.
* A class of one packet-path row takes the frame behind its last frame from
  the view two cycles after the look, once. With frame-link reads of three
  or four cycles, as when outputs meet at a frame-link bank, that frame is
  often not there yet, and the class then learns its head later. In the
  drain testbench with reads of two to four cycles, 9 of the 14 cases of
  ``packet_one_row`` ran at 74% to 90% of line rate (measured in a copy of
  the scenario, not in the tree).
* A check of a scratch drain testbench compared every paired head of the
  packet path with its base deficit plus whole quanta of the quantum in use.
  After ``WDRR_QUANTUM`` writes in mid-traffic it found heads that did not
  match in 3 of 5 phases (up to 361 cycles of a phase), on classes of several
  rows. Whether the check or the RTL is at fault was not traced. The
  project's quantum-write tests (``wdrr_quantum_rewrite``, drain scenarios
  ``quantum_rewrite`` and ``packet_zero``) pass.
* The frame behind a class's only row is taken only while that row was the
  class's only eligible row a cycle earlier. A second row that becomes
  eligible in that cycle waits one more frame of the class.
* A ``WDRR_QUANTUM`` write clears the pairs of the packet path's known heads
  at the next turn start, and the turn change after it waits until they are
  worked out again, up to five cycles for a head of more than two quanta.
  Quantum writes that follow each other closely can cost that at every turn.
  Found by reading the RTL, not measured.
* A class whose ``WDRR_QUANTUM`` is zero waits on the packet path as long as
  another class there holds frames, because deficit round robin gives it no
  bytes. It sends once it is alone there. Seen in the drain unit testbench
  (``packet_zero``).
* A ``WDRR_QUANTUM`` of zero gives a class no share of its level, as in
  deficit round robin, but a class alone at its level sends at once with any
  quantum. When every backlogged class of the top level of an uplink has a
  quantum of zero, that uplink sends nothing, and its lower levels wait too,
  until a quantum is written. Found by reading the RTL, not measured.
* The selection rule keeps 8 ns before the deadline, so the time left unused
  at the tail of a busy window can reach one maximum frame time plus 8 ns
  (747 ns), above the tail-waste target, when the only heads left miss by
  less than 8 ns. Found by reasoning, no run has shown it (largest tail
  waste measured 598 ns, ``make test``).
* A ``HANDBACK_NS`` write makes the handback alarm settle again for about 12
  cycles. A handback point that falls in those cycles is taken when the alarm
  has settled, up to about 25 ns late, so the packet path can start a frame of
  that row after the point ``HANDBACK_NS`` before the boundary. Found by
  reading the RTL, not measured.
* ``sched_start_bus60`` tells that a cell waited from the cell writes at the
  ingress boundary. The smallest lag from the beat that completes a cell to
  its write is taken as the lag of a cell that did not wait (3 cycles in every
  run). A cell queued behind one that waited is written late too, so its
  frame is also left out. This can only leave a window unjudged. A netlist
  has no such boundary, and there every frame is taken as one whose cells
  did not wait.
* The drain start with every port at bus rate across a boundary has no bound
  by construction. After the dispatch, the first link read of a frame waits
  for the link writes held at its bank when it is raised and for the first
  reads of other walkers there, and its first cell can wait at its buffer
  bank for the direct reads of other outputs. Over the windows of
  ``sched_start_bus60`` with seeds 52, 53, 56 and 61 in the simulator, the
  dispatch comes three cycles after ``circuit_ready``, the first request 3 to
  8 cycles after the dispatch and the first beat 10 to 13 cycles after the
  request, 22 cycles at most against the target of 24.
  ``sched_drain_start_bus`` and ``sched_all_open_bus`` give 21 cycles at most
  in Verilator. A sweep of seeds 1 to 20 and 62 to 80 of the same test in
  the simulator, outside ``make test``, gave 20 to 23 cycles and 24 cycles in
  one window of seed 11, so the margin is small.
* The uplink's bounds for a ``WDRR_QUANTUM`` write (it takes effect within
  48 cycles, and each change of a class's quantum holds its level for up to
  33 cycles) come from reading the RTL. The drain unit testbench checks that
  writes every 2 to 9 cycles neither stop the selection nor break the byte
  shares (``quantum_rewrite``), but no run measures either bound.
* A COMMIT write that sets SCHEDULE while no schedule runs holds back the
  packet-path first beats of every row for 17 cycles after its access phase,
  also when slot 0 starts outside the handback lead, and a refused COMMIT
  write does the same. While such a
  schedule waits to start, a row that slot 0 would serve under the other
  remap table is also held back.
* The behavioural RAM wrappers hold their read word, so only the
  synthesis-view runs (``syn.*``) and the read path's own checker
  (``a_word_read``) catch a use of a RAM word after the cycle of its read.
* ``sched_drain_start_bus`` with its first drain limit of 60 us reported a
  lost frame and 142 leaked cells. Traced cycle by cycle, that frame (port 7,
  row 8, class 0, 9,033 bytes) was stored and enqueued correctly and was still
  in its VOQ when the drain ended, because every window of row 8 served its
  higher classes first and then had no room for it. With a drain of 200 us it
  leaves in the next window of the row, ``FREE_CELLS`` returns to NUM_CELLS
  and every log refund comes on time. A class that never fits the tail of a
  window its higher classes fill waits for a window they leave room in.
* A MAC that ignores XOFF can pass ``HEADROOM`` by up to 3 cells a port and
  class, because the admission status lags the charges by three cycles.
* The drain testbench seldom has a frame in progress at the deadline. With
  the deadline compare of the drain moved 6 ns late, ``drain.seed1.sim``
  reported no late truncation. The top-level ``sched_stall_sweep`` covers the
  rule with 136 frames in progress at the deadline.
* A ready that comes while an uplink returns frames dispatched before it
  that no longer fit starts its first frame late, because the close, the
  restores and the new frames take about 40 cycles. The uplink now does this
  as soon as such a frame stops fitting, so only a ready in those cycles is
  late. ``sched_jitter`` with seeds 29 to 31 has no such window.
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
* The rule that passes low pairs over keeps the free cells spread over the
  pairs in ``ing_parity_fill`` at 4, 8, 12 and 16 ports. Its margins at 16
  pairs were argued, not measured.
* A lossy cell whose open pairs are at the floor ends its frame even when
  other pairs are above the floor, which it would own a few cycles later,
  unless its own pair is low and its cell queue short, when it waits instead.
  So lossy frames are discarded somewhat before the buffer as a whole reaches
  the floor.
* The discard tests count every cell of a frame as written, but the ingress
  does not store the cell that holds the last beat of an errored frame or a
  runt. So ``disc_err65_same`` and ``disc_err65_apart`` store one cell every
  three cycles a port, half the rate their description and printed figure
  give. The ``ing_discard_*`` tests discard at the highest rate a port can,
  0.498 cells a cycle.
* A VOQ whose own frame the packet path has selected and not started returns
  to the circuit path only after the packet path's close has given that frame
  back, and the close waits for the packet path's frame in progress, of any
  row, to end. A sink that holds that frame through a whole window keeps the
  VOQ on the packet path for the slot, although an uplink opened on its row.
* A VOQ returns to the circuit path when an uplink starts to preselect for a
  slot that serves its row, before it is known whether the uplink opens. If
  it does not open, the starvation scan moves the VOQ back after the slot and
  ``STARVED`` counts that move, where the interface specification keeps the
  VOQ on the packet path. Its frames are served as the specification says.
* The scoreboard sees only slots that have begun, so a packet-path start
  inside a handback is reported at the end of the run.
* The 16-port build of the queue-manager testbench runs in the simulator
  only, because its Verilator model is 170 MB of C++, so coverage does not
  see branches taken only at 16 ports.
