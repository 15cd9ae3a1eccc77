Hartland-TM top-level verification
==================================

The top-level testbench drives ``htm_top`` at its ports only. Its reference
model and its tests were written from the interface specification alone,
without reading the RTL. Where the design and the specification disagree, the
specification decides, and the test keeps failing until the design is fixed.

Testbench
---------

The testbench is plain SystemVerilog that runs in the simulator and in
Verilator. Every model keeps its own random generator seeded from ``+seed``,
so a seed gives the same stimulus in both. The clock runs at 480 MHz and
``timebase_ns`` is floor(cycle x 25 / 12).

==========================  ==========================================================
file                        role
==========================  ==========================================================
``htm_tb_pkg.sv``           frame record, payload pattern, wire time, check counters
``htm_tb_ref_model.sv``     reference model: frame fates, windows, register map
``htm_tb_scoreboard.sv``    checks every output beat and the order after the run
``htm_tb_mac.sv``           MAC model, one per ingress port
``htm_tb_sink.sv``          uplink and packet-path sinks
``htm_tb_optical.sv``       optical controller: slot table, circuit events
``htm_tb_apb.sv``           APB4 master
``htm_tb_pfc_monitor.sv``   XOFF events, pause quanta and XOFF latency
``tb_htm_top.sv``           clock, reset, test sequences, counter checks, measurements
``dv/sva/htm_top_sva.sv``   bound checker on the ports of ``htm_top``
==========================  ==========================================================

The MAC model sends frames of 64 to 9,216 bytes at a set fraction of line rate
(12.5 bytes/ns with 20 bytes of overhead per frame). The first 16 bytes of a
frame hold its identifier, its flow sequence number, port, destination, class
and length, and every later byte is a function of the identifier and the byte
offset. A sink can therefore check each byte without a copy of the frame. On
request the MAC adds frames with the error bit, runts of 1 to 63 bytes,
oversize frames of 9,217 to 9,416 bytes and, where ``DEST_W`` leaves room,
destinations at or above ``NUM_DESTS``. It stops starting frames of a class a
set delay after that class's XOFF rises and finishes the frame in progress.

The optical controller programs the slot table and the remap table over APB
and keeps its own copy of the shadow and active tables. From that copy it
follows the slot boundaries, raises ``circuit_ready`` for every valid entry a
random 40 to 200 ns after the boundary and, when asked, raises
``circuit_down`` early, a second ``circuit_ready`` after a loss (which must be
ignored), or ready and down in the same cycle. Each opening it expects is
recorded as a window with its row, deadline and down cycle. A schedule
committed with an epoch less than 128 ns ahead starts when the block says, so
the controller reads the start back from ``EPOCH_LO_ACT`` and ``EPOCH_HI_ACT``
and checks that it lies within 128 ns of the write. A test may also have the
controller raise ``circuit_ready`` in the boundary cycle itself, lose the
circuit a few beats into a frame, lose it within a set time of ready, or pulse
``circuit_down`` before ready, which closes nothing. The controller logs every
valid entry of every slot with its uplink and row, and every boundary at which
a commit was applied.

Sinks hold ``tready`` high (bus rate), pace it to line rate, drop it at random,
stall for random runs of cycles, or nearly stop it from 300 ns before each
deadline. Each uplink sink also checks the close rule. Once an uplink has
closed by ``circuit_down`` or at the deadline, a beat first offered two or
more cycles later must be the last beat, with the error marker. A beat offered
earlier was already on its way, and a stalled beat must be held as offered.

Reference model and scoreboard
------------------------------

The model decides at each frame's last beat whether the stimulus alone
discards it (destination, oversize, error, runt, in the order of the
specification). Every other frame is eligible. Buffer discards are not
predicted, so an eligible frame that never leaves counts as a buffer discard
of its port, and a lossless one counts as lost.

The scoreboard checks each output beat as it is transferred:

* the header names an eligible frame of the current reset, which has not left
  before and whose last beat has arrived,
* ``tuser`` carries the frame's port, destination and class and does not
  change within the frame, and the error marker is only on the last beat,
* every byte and ``tkeep`` matches the frame up to its length,
* on an uplink, the first beat falls inside a recorded window of a row equal
  to the frame's destination, after its ``circuit_ready`` and no later than
  the cycle after its ``circuit_down``, and its wire time ends at or before
  the deadline,
* a complete frame's last beat is at or before the deadline, and a truncated
  frame ends at or after ``circuit_down`` or the deadline,
* the packet path carries only classes with a nonzero ``STARVE_NS``, and no
  frame of a row starts there within ``HANDBACK_NS`` before a slot that
  serves the row,
* no VOQ has frames in progress on two outputs at once.

After the drain, the frames of each VOQ, taken in the order they left, must
each end before the next starts and must have arrived in the same order
(last beats in the same cycle may swap). This covers the per-flow order of
the specification.

At the end of every traffic test the testbench reads over APB and compares:

=====================  ======================================================
register               expected
=====================  ======================================================
FREE_CELLS             NUM_CELLS
RX_FRAMES, RX_BYTES    frames of the port seen at an output, and their bytes
discard counters       RX_FRAMES plus all discards equals the frames sent,
                       DROP_DEST exact, DROP_HEADROOM zero, and at low load
                       every reason exact and no buffer discard
XOFF_EVENTS            rises seen on ``pfc_xoff``
TX_FRAMES, TX_BYTES    frames and bytes seen at the output
TRUNCATED              frames seen with the error marker
DUP_ROW                extra uplinks counted by the controller model
=====================  ======================================================

The bound checker asserts the AXI4-Stream rules on every ingress and egress
port (payload and ``tvalid`` held while ``tvalid`` and not ``tready``, full
beats before the last, contiguous ``tkeep`` on a last beat), the quiet outputs
and inputs in the reset period, ``s_axis_tready`` high outside it, the APB4
phase rules with zero wait states, zero read data with ``PSLVERR``,
``pfc_quanta`` zero without XOFF, and the steps of ``timebase_ns``.

Tests
-----

Tests are listed in ``dv/tb/tests.txt`` and chosen with ``+test``. Traffic
tests run 15 us of traffic on a schedule whose slots of 3 us give every
destination one uplink once per round, then drain with circuits open until
``FREE_CELLS`` is back and no frame is in progress. The drain gives up after
``+drain_ns`` (60 us by default). A test that queues a large backlog for one
row needs a longer limit, because that row gets one window per round of the
schedule: ``pfc`` and ``backlog`` use 150 us.

=================  ================================================================
test               stimulus
=================  ================================================================
smoke              port 0 at 20% load, 64 to 1,500 bytes, one destination
uniform            every port at 100%, 64 to 9,216 bytes, every destination and class
mix64, mix65       every port at 100% with 64-byte or 65-byte frames
backpressure       60% load, sinks at line rate or 60% random ready, early circuit
                   loss in 20% of slots, repeated ready pulses, ready with down
errors             30% load, 30% of frames errored, runt, oversize or out of range
random_init        a short reset from a random start state, the register map, smoke
regs               reset value and access type of every register, unmapped
                   addresses, PSTRB lanes, ``ERR_STATUS`` and ``irq``
commit             immediate remap and threshold commits, a refused threshold
                   commit, a duplicate row, a schedule commit while running,
                   refused shadow writes, ``PRESELECT_NS``, stopping the schedule,
                   a schedule started with a past epoch
reset              reset during traffic, an APB read and ``s_axis_tready`` in the
                   first cycle after the reset period, then traffic again
pfc                a lossless class to a row without a circuit until XOFF has held
                   3 us, then a schedule and a drain
backlog            one VOQ filled for 12 us before any schedule runs, then drained
starve             two rows without a circuit and ``STARVE_NS`` of 2 us on every class
sweep_uniform,     uniform and errors at NUM_PORTS=4, NUM_DESTS=16,
sweep_errors       NUM_CELLS=4096
=================  ================================================================

Schedule and circuit tests
~~~~~~~~~~~~~~~~~~~~~~~~~~

These are listed in ``dv/tb/tests_sched.txt``. Each one drains itself and
then, besides the checks above, compares ``COMMITS`` with the controller
model and bounds ``REWOUND`` and ``STARVED`` (see below). It also checks that
no packet-path frame of a row starts within ``HANDBACK_NS`` before a slot
that serves the row, which the scoreboard cannot see at the first beat.

===================  ================================================================
test                 stimulus and checks
===================  ================================================================
sched_util           two uplinks into line-rate sinks, slots of 20 us, four ports
                     at 100% and then 50% to the four rows they serve. Utilization
                     and tail waste, at least six windows with backlog over capacity
sched_commits        1,000 schedule commits under 20% load, each a table of one to
                     three slots of 1,024 to 1,280 ns whose rows move on. Every frame
                     against the expected table, ``EPOCH_LO_ACT`` after each commit,
                     the number applied
sched_drain_start    ``circuit_ready`` of every uplink in the boundary cycle, and a
                     commit every third slot that turns the rows by one uplink.
                     Drain start over all windows and over those at commit
                     boundaries
sched_short_slot     slots of 1,024 ns (written as 500) with a guard of 400 ns and
                     heads of 7,400 bytes or more, then short frames of class 0
                     behind them, then long slots. Nothing sent that does not fit,
                     the short frames passed to, no long frame in a short slot
sched_down_midframe  row 5 with frames of four classes, circuit lost three beats
                     into a frame on uplink 0, then uplink 3 (through the remap
                     table) and a long slot in which two classes starve. One
                     truncation, the rest leave later on uplink 3 and the packet
                     path, in order
sched_handback       maximum frames of one VOQ, starved onto a packet path ready
                     40% of cycles, ``HANDBACK_NS`` of 300, a 12 us slot without the
                     row and a 16 us slot with it. ``STARVED`` exactly 2, a window
                     opening with a packet-path frame in flight, the row back on its
                     uplink
sched_remap          default schedule at 40% load with 16 remap commits, some with
                     two destinations of one slot on one row. Rows of every frame,
                     ``DUP_ROW``, ``COMMITS``
sched_sinks          eight uplinks with six sink patterns, rows loaded past what the
                     uplinks carry in 10 us slots. No complete frame ends after its
                     deadline, frames stalled into it are truncated
sched_jitter         ready 0 to 5 us after the boundary of 5 us slots, loss within
                     400 ns of ready or mid-frame, downs before ready, second
                     readies, ready with down. Every frame against its window
===================  ================================================================

``REWOUND`` cannot be predicted exactly, because the specification does not
say how many frames an output selects ahead. We bound it from above. A frame
returned unstarted leaves later, so an uplink can have returned at most the
frames of its slot's row that arrived before the slot ended and had not left
before it began, other than those it sent. The packet path returns frames
only at a handback. ``STARVED`` is bounded on both sides. A VOQ moves at most
once between two slots that serve its row, and only while it holds a frame,
and every run of packet-path frames of a VOQ that no such slot splits needed
a move. ``sched_handback`` also checks the exact count, which follows from its
stimulus.

The tests other than ``sched_util`` print the utilization and tail waste but
do not check them, because their slots are too short for the target.

Measured targets
----------------

Each traffic test prints these and fails when a target is missed.

=========================  ======================================================
measure                    target
=========================  ======================================================
drain start                at most 24 cycles from ``circuit_ready`` to the first
                           beat, in windows with a frame that arrived at least
                           64 cycles before and fits, with ``tready`` always high
uplink utilization         at least 95% of line rate over windows whose backlog
                           at opening exceeds the time to the deadline
tail waste                 at most one maximum frame time (739 ns)
lossless frames lost       zero
XOFF latency               at most 32 cycles from the ingress beat that completes
                           cell ``XOFF_THR`` to ``pfc_xoff`` (pfc test only)
=========================  ======================================================

The utilization is the wire time of the complete frames sent in a window over
the time from its ``circuit_ready`` to its deadline. The backlog counts only
frames that fit in the window. Windows of sinks with random ready or stalls
are left out. The tail counts as waste only if a frame of the row that was
waiting before the last frame ended was left for a later window. A sink that
takes a beat every cycle lets the uplink run faster than line rate, so
``sched_util`` uses sinks paced to line rate. The XOFF bound is our own, because the
specification gives 8 cycles from the cell write, which the ports do not show.

Admission, flow control and counter tests
-----------------------------------------

These tests are listed in ``dv/tb/tests_adm.txt`` and ``dv/tb/tests_csr.txt``.
They leave out the uplink measurements above, which belong to the line-rate
tests, and keep every other end-of-test check.

For a test in which nothing leaves the block while frames arrive, the model
replays admission cell by cell from the stimulus, with the thresholds as
committed. A cell is charged at the beat that completes it. The specification
says only that the admission status lags the charges by a few cycles, so we let
a decision see any count of the last 16 cycles, and let a discarded frame hold
its cells until 64 cycles plus two cycles a cell after its last beat. The
replay keeps a lower and an upper bound of every count for this reason. After
the drain, a frame that never left counts as discarded. Its fate must be one
that the rules allow, and each discard counter of each port must lie between
the frames that must and the frames that may have been discarded for its
reason. A fate is exact when the rules allow only one.

For the XON release, the model frees each cell of a lossless class between 64
cycles before the output beat that carries it and 32 cycles after that beat.
It finds the cycles in which the count of the class drops below ``XON_THR``,
and XOFF must fall in them or within 16 cycles after.

=====================  ================================================================
test                   stimulus and checks
=====================  ================================================================
adm_lossy_full         lossy classes at ``ALPHA`` 15 from every port until the floor
                       asserts XOFF of every lossless class, then lossless frames for
                       1.5 us, then every class. No XOFF of a class with headroom in
                       use falls before cells leave. Every fate and discard counter
                       against the replay, no lossless frame lost.
adm_xon_release        two ports with both lossless classes to rows without a circuit
                       until XOFF has held 3 us, then a schedule. Each XOFF falls
                       inside the window of the model. XOFF latency.
adm_thr_commit         every port at line rate with lossless classes, six threshold
                       commits at random times in a slot while running: pending bit,
                       refused shadow write, active copies after the boundary,
                       ``DROP_HEADROOM`` and ``ERR_STATUS.HEADROOM`` zero
adm_zero_loss          every port at line rate, lossless frames of 64 to 9,216 bytes
                       to every row, a schedule that ends each round with a 10 us
                       slot without circuits, MAC delay 1 us
adm_alpha              400 lossy frames one at a time, ``ALPHA`` of 0 to 8 by class,
                       a shared pool of NUM_CELLS/16. At least 90% exact fates.
adm_refuse             threshold commits at the ``MIN_SHARED`` limit and one cell a
                       port over it, a class made lossless, ``MIN_SHARED`` itself
csr_counter_clear      counters after a run from power-up, then ``COUNTER_CLEAR`` in
                       mid-traffic in a cycle with no output busy and no last beat
                       near, then every counter from that cycle against the model,
                       byte counters read low then high
csr_reset_traffic      reset during traffic with the ports sending through it, a
                       counter read and beats in the first cycle after the reset
                       period, reset values of thresholds and tables, traffic again
adm_sweep4_*           xon_release, zero_loss and refuse at NUM_PORTS=4,
                       NUM_DESTS=16, NUM_CELLS=4096 (headroom 256, MAC delay 326 ns)
adm_sweep16_*          zero_loss and refuse at NUM_PORTS=16 (headroom 480)
=====================  ================================================================

Peak headroom use is bounded from above by the cells of a port and class that
arrived while its XOFF was asserted, in one assertion. The XOFF latency is
measured from the ingress beat that completes cell ``XOFF_THR``, so it bounds
the specification's 8 cycles from the cell write from above, and it is checked
against 8 cycles. At 16 ports the shared pool (17,408 cells) is smaller than
the shared counts of every lossless class at ``XOFF_THR``, so the floor asserts
XOFF first and no crossing is measured.

Results of ``make test-one`` of each run in the simulator, on one commit:

=====================  ==========  ======  ===================================================
run                    checks      failed  figures
=====================  ==========  ======  ===================================================
adm_lossy_full         169,527     0       422 fates within the rules, 368 exact, headroom 255
                                           of 480 cells, no lossless loss
adm_xon_release        31,520      0       4 releases inside windows of 113 cycles, XOFF
                                           latency 6 cycles
adm_thr_commit         275,783     0       6 commits, headroom 332 of 480 cells, no lossless
                                           loss
adm_zero_loss          251,668     0       no lossless loss, headroom 339 of 480 cells, XOFF
                                           latency 6 cycles (16 crossings)
adm_alpha              14,557      0       400 fates within the rules, 388 exact
adm_refuse             1,307       0
adm_sweep4_xon         6,802       0       4 releases inside their windows, XOFF latency 6
                                           cycles
adm_sweep4_zero_loss   31,308      0       no lossless loss, headroom 197 of 256 cells, XOFF
                                           latency 7 cycles
adm_sweep4_refuse      1,307       0
adm_sweep16_zero_loss  315,566     0       no lossless loss, headroom 379 of 480 cells
adm_sweep16_refuse     1,307       0
csr_counter_clear      64,931      0
csr_reset_traffic      170,242     0
=====================  ==========  ======  ===================================================

Every run except the two at 16 ports also passed in Verilator with the same
check counts. The 16-port Verilator model was not built. In the mutant table,
``adm_xon_release`` kills the rows of the XOFF release and of the headroom
count's reset value, and ``csr_counter_clear`` kills the rows of the byte
counters' carry and high-word reset values.

Open points of these tests:

* The lag of the admission status and the time at which a discarded frame's
  cells are refunded are not specified. The replay's 16 and 64 cycles are our
  own.
* The carry of a byte counter into its high word needs 4 GiB at one port,
  about 43 ms at line rate, far past a simulation, and no register presets a
  counter. The high words are checked at zero after reset and after a clear.
* Whether the holding register of the high word is one for all byte counters
  or one per counter is not stated. With every high word at zero the tests
  cannot tell.
* The moment at which an increment reaches a counter after its event at the
  ports is not stated, so the clear test picks a cycle far from any counted
  event rather than checking the same-cycle rule.

Cover points
------------

The bound checker covers a truncated frame on each uplink, an uplink stall,
ready and down in the same cycle, back-to-back frames on an uplink, a frame on
the packet path, a rise of XOFF, a ``PSLVERR`` and ``irq``.

Open points in the specification
--------------------------------

* With NUM_CELLS of 4,096 the reset ``HEADROOM`` is 60 cells, less than one
  maximum frame, so the MAC contract cannot be met at every frame size as the
  Admission section claims. The sweep tests keep the check.
* ``XOFF_EVENTS`` may count each rising bit, each cycle in which a bit of the
  port rises, or each rise of the port's XOFF as a whole. The testbench
  accepts all three.
* Whether a schedule commit with a future ``EPOCH`` stays pending until the
  epoch is not stated. The testbench does not read the pending bit then.
* "Carries at least 95% of line rate" does not say over which interval. We
  take the time from ``circuit_ready`` to the deadline, which makes the target
  hard to meet in 3 us slots when the tail may waste up to one maximum frame.
* Whether ``COMMITS`` counts an immediate commit with no schedule running as
  one event is inferred, not stated.
* The register bits outside a field are not defined, so only field bits are
  compared.
* "Its next beat ends it with the error marker" does not allow for the beat of
  the cycle after ``circuit_down``, although a first beat in that cycle is
  allowed. We allow that one beat, and a beat stalled by the sink before the
  close.
* Whether the starvation time of a VOQ that has just returned to its circuit
  counts from its last uplink frame, possibly long before, or from the return
  is not stated. ``sched_handback`` expects one move per slot without the row.
* How many frames an output selects ahead, and so ``REWOUND``, is not stated.

Test flow
---------

``make test`` runs every line of the test lists in the simulator. In
Verilator it runs the unit testbenches and the top-level tests of the default
build, and each of those runs writes the coverage data that ``make coverage``
reads. The top-level sweep builds (4, 12 and 16 ports) run in the simulator
only, because each would add a long Verilator build for two or three runs.
``sched_commits`` also runs in the simulator only (``+sim_only`` in its test
line), because its 1.2 ms of simulated time take about an hour in the
Verilator model.
The 16-port build of the queue-manager unit testbench (``qm.p16``) runs every
directed case, with fewer rounds of the restore and bank cases (``+short``), and 600 cycles of the random mix (``+cycles=600``) instead of
6,000, so that its Verilator build and run stay short.

Results
-------

Every test was run in the simulator and in Verilator on the same commit of
the design. The ``pfc``, ``backlog`` and ``sweep_uniform`` rows were run again
in the simulator after their drain limit and the headroom of small builds were
changed. Both give the same check counts, because the stimulus depends only
on the seed. The Verilator runs start from random register values. The
simulator runs start from zero, so ``random_init`` is a random start only in
Verilator.

===============  =========  ======  =====================================================
test             checks     failed  failures
===============  =========  ======  =====================================================
smoke            1,704      0
uniform          147,636    1       one busy window at 94.5% of line rate
mix64            322,459    0
mix65            371,518    0
backpressure     89,646     1       two busy windows below 95%, the lowest 85.9%
errors           23,760     0
random_init      10,017     0
regs             8,443      0
commit           255        0
reset            157,142    0
pfc              9,363      0
backlog          16,395     0
starve           8,165      0
sweep_uniform    40,557     0
sweep_errors     12,667     0
===============  =========  ======  =====================================================

Measured in these runs: the drain start was at most 8 cycles, the tail waste
at most 549 ns, and the XOFF latency 6 cycles. From random register values,
the reset assertions of the admission and register-block checkers fail at the
first clock edge, before ``rst_n`` has acted, and stop a Verilator run unless
its error limit is raised. The counts above were taken with the limit raised.

The schedule and circuit tests were run in the simulator on the design as
committed when this group was added, and in Verilator with the same check
counts, except 406,550 in ``sched_sinks``. That Verilator run was made before
the stalling sink read the controller's slot at the falling edge, and was not
repeated because the model build then ran out of memory. Verilator stops at the first failed check, which is the same one in
``sched_down_midframe`` and ``sched_jitter``. ``sched_commits`` was not run in
Verilator. The Verilator model simulates 280 to 470 ns a second on the loaded
machine, so its 1.2 ms would take about an hour, past the time limit of the
test flow. The two failing tests and ``sched_handback`` were run again in the
simulator on a later commit of the drain unit, with the same results.

===================  =========  ======  ================================================
test                 checks     failed  failures
===================  =========  ======  ================================================
sched_util           300,383    0
sched_commits        2,518,923  0
sched_drain_start    289,041    0
sched_short_slot     26,325     0
sched_down_midframe  10,068     2       two beats after the close before the marked end
sched_handback       34,798     0
sched_remap          366,804    0
sched_sinks          406,547    0
sched_jitter         108,879    58      beats after the close, first beats two cycles
                                        after ``circuit_down``
===================  =========  ======  ================================================

Measured in these runs:

====================================  ==========================  ============
figure                                result                      target
====================================  ==========================  ============
utilization, 20 us slots              98.9% lowest of 9 windows   95%
tail waste, 20 us slots               231 ns                      739 ns
drain start, one common boundary      21 cycles                   24 cycles
drain start, commit boundaries        21 cycles over 60 windows   24 cycles
schedule commits applied              1,000                       1,000
frames started that cross a deadline  0                           0
latest complete frame vs. deadline    11 ns before it             not after it
====================================  ==========================  ============

With the close rule in the sinks, ``backpressure`` also fails it, four beats in
two windows. The circuit is lost in cycle D and the frame goes on with normal
beats in cycles D+2 and D+3, sometimes D+4, before the marked end. In the same
way a first beat can come in cycle D+2. ``sched_commits`` takes about 11 minutes
of wall time on the loaded machine and ``sched_util`` about 3.

Not covered yet
---------------

``REWOUND`` is bounded but not predicted exactly, and ``STARVED`` is exact
only in ``sched_handback``. Service order by
``PRIO`` and ``WDRR_QUANTUM``, the packet-path service bound and 64-bit
byte-counter wrap are not checked yet.

Line-rate tests
---------------

These are listed in ``dv/tb/tests_rate.txt``. They drive ports at 100% of
line rate and measure the rates at the ports from the stimulus and the
scoreboard records, so nothing inside the block is read. In the full-rate
tests one slot of 1 ms, longer than the run, gives uplink u destination u, and
port p sends to destination p + 1. Every uplink then carries the load of one
port with its circuit open for the whole run, and every sink is always ready.

===================  ================================================================
test                 stimulus and checks
===================  ================================================================
rate_line64,         every port at 100% for 30 us with 64-byte, 65-byte or 64 to
rate_line65,         9,216-byte frames of every class. Each port accepts at least
rate_line_mix        99.9% of line rate, ``s_axis_tready`` is never low, no frame is
                     lost, truncated, discarded or out of flow order, no uplink
                     falls more than two maximum frame times plus 500 ns behind its
                     ingress, and the dequeue rate keeps up with the enqueue rate
rate_line_errors     as ``rate_line_mix`` with half the frames errored, runt or
                     oversize. Discard reasons exact, the good frames as above
rate_slot64          64-byte frames for 8 us before slots of 3 us open, uplink u on
                     destination u, then 10 us more. The 95% utilization target in
                     every window whose backlog exceeds its capacity
rate_bank            1,230-byte frames (20 cells, 14 bytes in the last) for 8 us
                     before the circuits open, then 40 us more. Ingress rate and
                     ``tready``, no loss, lowest ``FREE_CELLS``
rate_packet_bound    ports 0 and 1 at 100% to rows 1 to 4, which no slot serves,
                     64 to 512 bytes, ``STARVE_NS`` of 2 us and ``WDRR_QUANTUM`` of
                     512 for every class. Every frame on the packet path within the
                     bound below
rate_packet64        the same with 64-byte frames. Packet-path rate at least line
                     rate
rate_reclaim         every port at 100% with errored, runt and oversize frames only
                     for 10 us, no schedule. ``FREE_CELLS`` read over APB through the
                     burst and until it is back at NUM_CELLS, cells returned per
                     cycle, discard reasons exact while the deficit stays under an
                     eighth of the buffer
p12_c4k_*,           ``rate_line_mix``, ``rate_errors`` (the ``errors`` test with the
p12_c32k_*,          discard counters printed) and ``backpressure``, at 12 ports with
p16_*,               4,096 and 32,768 cells, 16 ports with 128 destinations, and 4
p4_c32k_*            ports with 32,768 cells
===================  ================================================================

The ingress rate of a port is the wire bytes of every frame but the last over
the time from the first frame's first beat to the last frame's first beat. The
egress rate is taken the same way on the output. The packet path has a backlog
for the whole of both packet-path runs, because two ports feed it at line rate
each.

The specification says that every packet-path VOQ is served within a bound
but gives no figure. We derive one from its rules, with the packet path at
line rate. A class turn of deficit round robin sends at most its quantum plus
one frame, a round is one turn of every class, and a VOQ waits at most one
round for each packet-path row of its class. A frame must start within that
wait plus 500 ns of the later of its arrival plus ``STARVE_NS`` and the end of
the frame before it in its VOQ. This is 3,940 ns for frames up to 512 bytes
and 2,436 ns for 64-byte frames. The specification gives no rate for the packet
path and none for reclaim, so we take line rate as the packet-path target and
print the reclaim rate without one.

Simulator results, each run with ``make test-one RUN=top.<test>.sim`` as
``make test`` runs it:

======================  =======  ======  ==============================================
test                    passed   failed  figures
======================  =======  ======  ==============================================
rate_line64             643,850  9       ingress 100.00%, every uplink at 64.5% of line
                                         rate (0.2 frames a cycle) and up to 41.1 us
                                         behind, dequeue 1.60 against enqueue 2.48
                                         frames a cycle
rate_line65             737,327  18      uplinks at 65.3% and up to 40.5 us behind, 227
                                         frames discarded by ``DROP_LOSSY_SOP`` as the
                                         backlog grew
rate_line_mix           291,422  0       uplinks at 99.0 to 100.5%, at most 670 ns behind
rate_line_errors        90,273   26      134 good frames (37 lossless) lost to
                                         ``DROP_NOBUF`` with the buffer nearly empty
rate_slot64             388,359  2       72 busy windows, the lowest at 65.5%
rate_bank               511,096  0       lowest ``FREE_CELLS`` 18,074, uplinks at 123%
rate_packet_bound       31,894   0       packet path at 124.7% of line rate, wait at
                                         most 2,302 ns against 3,940 ns
rate_packet64           48,339   1       packet path at 88.0% of line rate (0.273 frames
                                         a cycle), wait at most 1,552 ns against 2,436 ns
rate_reclaim            6,325    24      3.19 cells a cycle offered, 0.988 returned a
                                         cycle after the burst, 7 to 12 ``DROP_NOBUF`` a
                                         port with at most 2,609 cells in use
p12_c4k_line_mix        292,814  0       every uplink at most 670 ns behind
p12_c4k_errors          8,705    0
p12_c4k_backpressure    15,532   2       uplink beats after ``circuit_down`` that are not
                                         the marked end (the close rule of the sinks)
p12_c32k_line_mix       292,475  0       every uplink at most 669 ns behind
p12_c32k_errors         13,826   0
p12_c32k_backpressure   45,462   6       as ``p12_c4k_backpressure``
p16_line_mix            236,732  0       every uplink at most 663 ns behind
p16_errors              14,311   0
p16_backpressure        -        -       timed out at 900 s on a loaded machine, after
                                         close-rule failures as above
p4_c32k_line_mix        97,571   0       every uplink at most 659 ns behind
p4_c32k_errors          4,792    0
p4_c32k_backpressure    16,202   5       as ``p12_c4k_backpressure``
======================  =======  ======  ==============================================

``tready`` was high in every cycle of every run, and every port accepted 100%
of line rate. The short frames show that an uplink takes one frame at most
every five cycles and the packet path one every 3.7 cycles, while a port
delivers a 64-byte frame every 3.2 cycles. Errored frames at line rate are
returned at about one cell a cycle, and cells of good frames are refused with
``DROP_NOBUF`` meanwhile. The specification does not say what "in time" means
for ``DROP_NOBUF``. We count these discards as failures, because
``FREE_CELLS`` showed more than 90% of the buffer free.

Verilator was run only on an earlier commit of the design and testbench.
There ``rate_line_mix`` and the three ``p4_c32k`` runs passed with the same
check counts as the simulator on that commit, and ``rate_line64``,
``rate_line65``, ``rate_line_errors`` and ``rate_slot64`` stopped at the same
first failed check. The other runs have not been taken in Verilator.
