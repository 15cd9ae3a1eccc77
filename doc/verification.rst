Hartland-TM top-level verification
==================================

The top-level testbench drives ``htm_top`` at its ports. Two bound checkers
also observe unit-boundary signals named in the microarchitecture. Its
reference model and its tests were written from the interface specification
alone, without reading the RTL. Where the design and the specification disagree, the
specification decides, and the test keeps failing until the design is fixed.

Testbench
---------

The testbench is plain SystemVerilog that runs in the simulator and in
Verilator. Every model keeps its own random generator seeded from ``+seed``,
so a seed gives the same stimulus in both. The clock runs at 480 MHz and
``timebase_ns`` is floor(cycle x 25 / 12).

==============================  ============================================================
file                            role
==============================  ============================================================
``htm_tb_pkg.sv``               frame record, payload pattern, wire time, check counters
``htm_tb_ref_model.sv``         reference model: frame fates, windows, register map, refunds
``htm_tb_scoreboard.sv``        checks every output beat and the order after the run
``htm_tb_mac.sv``               MAC model, one per ingress port
``htm_tb_sink.sv``              uplink and packet-path sinks
``htm_tb_optical.sv``           optical controller: slot table, circuit events
``htm_tb_apb.sv``               APB4 master
``htm_tb_pfc_monitor.sv``       XOFF events, pause quanta and XOFF latency
``htm_tb_bank_monitor.sv``      cell writes per bank, bound to ``htm_ing``
``htm_tb_rewind_monitor.sv``    dispatches, starts, closes and give-backs of every
                                output, bound to ``htm_drain``
``tb_htm_top.sv``               clock, reset, test sequences, counter checks, measurements
``dv/sva/htm_top_sva.sv``       bound checker on the ports of ``htm_top``
==============================  ============================================================

The MAC model sends frames of 64 to 9,216 bytes at a set fraction of line rate
(12.5 bytes/ns with 20 bytes of overhead per frame). The first 16 bytes of a
frame hold its identifier, its flow sequence number, port, destination, class
and length, and every later byte is a function of the identifier and the byte
offset. A sink can therefore check each byte without a copy of the frame. On
request the MAC adds frames with the error bit, runts of 1 to 63 bytes,
oversize frames of 9,217 to 9,416 bytes and, where ``DEST_W`` leaves room,
destinations at or above ``NUM_DESTS``. It stops starting frames of a class a
set delay after that class's XOFF rises and finishes the frame in progress.
The delay can instead be drawn at each rise from a range, by a generator of
its own so that the frames sent do not depend on it. A port can also be given
one frame length of its own, for all its frames or a share of them, and can
start its frames in fixed cycles, one every N cycles from a given cycle plus a
skew of its own, in place of the paced load. A port can be limited to a
number of frames.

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
deadline. Four more patterns serve the schedule tests. One paces to line rate
and stalls once a window, from a planned offset before the deadline cycle, on
the next first, middle or last beat. Another holds the first beat offered in
each window for one cycle. The third, in the last 150 ns before each
deadline, holds the first beat of the next frame until that frame has a set
time to spare (0 to 9 ns, one more at each hold) and lets every other beat
there wait a cycle. The fourth holds ``tready`` low over a set range of
cycles, both ends included. Sinks drive ``tready`` low in the reset period
unless a test asks for them to hold it high there too, which AXI4-Stream
allows.

Each uplink sink checks the truncation rule of the specification exactly. D
is the first cycle at or past the deadline, or the cycle after
``circuit_down``, whichever comes first. For every frame in progress at D
(its first beat offered before D):

* no first beat is offered from D on,
* a beat first offered later than D + 4 (``TRUNC_LAG``) is the truncating
  beat, with ``tlast`` and the error marker,
* that beat is offered no later than the later of D + 5 and the cycle after
  the sink takes the beat offered at D + 4. If no beat was offered at D + 4,
  the bound is D + 5.

The sinks count the frames in progress at D, those truncated, and the latest
truncating beat relative to D and to its bound, and the schedule tests print
them.

The APB master accepts wait states where the register map allows them. A
transfer may wait only if it reads or writes a schedule shadow entry or writes
``COMMIT``, and it must complete no later than 80 cycles
(``SCHED_COPY_CYCLES``) after the boundary cycle of a schedule commit that the
controller model applied. A schedule commit with none running counts twice,
from the cycle its ``COMMIT`` write completes and from the start of slot 0.
Every other transfer must complete with zero wait states. The master keeps the
longest wait and its address, which the schedule tests print. PADDR bits [1:0]
are left out of the address decode of these checks, as the register map
ignores them. A test can also hand the master a list of transfers, which it
runs back to back with each setup phase in the cycle after the previous access
completed, or ask for the setup phase of a transfer in a given cycle. The controller
model times a commit from the cycle in which the ``COMMIT`` write completed.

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
  the deadline. A first beat that the sink held is judged by the window, cycle
  and time of its first offer,
* a complete frame's last beat is at or before the deadline unless the sink
  held a beat of it before the deadline, and a truncated frame ends at or
  after ``circuit_down`` or the deadline,
* the packet path carries only classes with a nonzero ``STARVE_NS``, and no
  frame of a row starts there within ``HANDBACK_NS`` before a slot that
  serves the row,
* no VOQ has frames in progress on two outputs at once.

After the drain, the frames of each VOQ, taken in the order they left, must
each end before the next starts. Every pair of them is checked against the
order rule of the reference model. Frames of one port must leave in the order
of their last beats, which is the per-flow order of the specification. Frames
of two ports may leave in either order, because the specification leaves the
order between ports free.

The testbench also watches the ingress boundary (``ing_buf_wr_*``,
``ing_adm_ref_*`` and the enqueue handshake). Each cell written is tied to its
frame by its bytes: a cell that carries a frame header starts that frame, and
any other cell continues the last frame of its port and must match its bytes.
Once a test has drained, the model knows which frames were discarded (those
that stored cells and never left). Every cell of a discarded frame must then
have been refunded on its port's log lane (lane NUM_OUTPUTS + p) exactly 384
cycles after its write, with the class of its frame, and no other refund may
appear on a log lane. The check is exact in both directions, one port and
cycle at a time, and runs with the counter checks of every test from the
last reset on. A netlist has no such boundary, so a gate-level run prints
that the check was not made.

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

=================  ===================================================================
test               stimulus
=================  ===================================================================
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
                   a schedule started with a past epoch, and a remap and schedule
                   commit in one write with none running, ``COMMITS`` read before
                   and after its slot 0
reset              reset during traffic, an APB read and ``s_axis_tready`` in the
                   first cycle after the reset period, then traffic again
pfc                a lossless class to a row without a circuit until XOFF has held
                   3 us, then a schedule and a drain
backlog            one VOQ filled for 12 us before any schedule runs, then drained
starve             two rows without a circuit and ``STARVE_NS`` of 2 us on every class
sweep_uniform,     uniform and errors at NUM_PORTS=4, NUM_DESTS=16,
sweep_errors       NUM_CELLS=4096
=================  ===================================================================

Schedule and circuit tests
~~~~~~~~~~~~~~~~~~~~~~~~~~

These are listed in ``dv/tb/tests_sched.txt``. Each one drains itself and
then, besides the checks above, compares ``COMMITS`` with the controller
model, checks ``REWOUND`` and bounds ``STARVED`` (see below). It also checks that
no packet-path frame of a row starts within ``HANDBACK_NS`` before a slot
that serves the row, which the scoreboard cannot see at the first beat.

=======================  ===================================================================
test                     stimulus and checks
=======================  ===================================================================
sched_util               two uplinks into line-rate sinks, slots of 20 us, four ports
                         at 100% and then 50% to the four rows they serve. Utilization
                         and tail waste, at least six windows with backlog over capacity
sched_commits            1,000 schedule commits under 20% load, each a table of one to
                         three slots of 1,024 to 1,280 ns whose rows move on. Every frame
                         against the expected table, ``EPOCH_LO_ACT`` after each commit,
                         the number applied
sched_drain_start        ``circuit_ready`` of every uplink in the boundary cycle, and a
                         commit every third slot that turns the rows by one uplink.
                         Drain start over all windows and over those at commit
                         boundaries
sched_short_slot         slots of 1,024 ns (written as 500) with a guard of 400 ns and
                         heads of 7,400 bytes or more, then short frames of class 0
                         behind them, then long slots. Nothing sent that does not fit,
                         the short frames passed to, no long frame in a short slot
sched_down_midframe      row 5 with frames of four classes, circuit lost three beats
                         into a frame on uplink 0, then uplink 3 (through the remap
                         table) and a long slot in which two classes starve. One
                         truncation, the rest leave later on uplink 3 and the packet
                         path, in order
sched_handback           maximum frames of one VOQ, starved onto a packet path ready
                         40% of cycles, ``HANDBACK_NS`` of 300, a 12 us slot without the
                         row and a 16 us slot with it. ``STARVED`` exactly 2, a window
                         opening with a packet-path frame in flight, the row back on its
                         uplink
sched_remap              default schedule at 40% load with 16 remap commits, some with
                         two destinations of one slot on one row. Rows of every frame,
                         ``DUP_ROW``, ``COMMITS``
sched_sinks              eight uplinks with six sink patterns, rows loaded past what the
                         uplinks carry in 10 us slots. No complete frame whose beats the
                         sink never held ends after its deadline, frames stalled into it
                         are truncated
sched_jitter             ready 0 to 5 us after the boundary of 5 us slots, loss within
                         400 ns of ready or mid-frame, downs before ready, second
                         readies, ready with down. Every frame against its window
sched_stall_sweep        port p fills row p at line rate, uplink u serves row u in slots
                         of 1,200 ns, sinks paced to line rate. Each sink stalls once a
                         window for 1 to 64 cycles, from 0 to 48 cycles (100 ns) before
                         the deadline cycle, on a first, middle or last beat, two
                         passes over every offset and kind. The truncation rule on
                         every frame, a stall begun at every offset and at 20 or more
                         offsets for each kind
sched_copy               tables of 64 slots, half written as 100 to 156 ns. Twelve
                         rounds of a table that changes every entry, then a second
                         commit 0 to 88 cycles after its flip, alone or after writes
                         to slots 0 and 1. Every frame against the model's table,
                         shadow slots 0, 1, 31 and 63 read back as the live table at
                         once, the whole active table every third round,
                         ``EPOCH_LO_ACT``, every APB wait within the bound
sched_handback_lead      row 6 class 2 with maximum frames from two ports, starved onto
                         a packet path paced to line rate. A table opening the row is
                         committed 24 ns inside and 24 ns outside the commit lead
                         (``HANDBACK_NS`` + 32 ns), then a 1,024 ns slot comes before
                         the slot of the row for two rounds, circuits up in the
                         boundary cycle. Per case a maximum packet-path frame of the
                         row in flight at the handback start, drain start, the
                         boundary at which each commit applied
sched_down_first         row 5 with frames of 1,500 to 3,000 bytes. The sink of uplink 0
                         holds the first beat one cycle and ``circuit_down`` comes in
                         the cycle it is taken. One frame, truncated, on uplink 0, the
                         row on uplink 4 in the next slot, order kept
sched_no_ready           row 6 starved onto the packet path, a slot that gives it to
                         uplink 2 without ``circuit_ready``. No uplink frame, no
                         packet-path frame of the row started from the handback lead
                         to the end of that slot, the packet path serving the row again
                         in the next slot
sched_all_open           two slots of 2 us give uplink u rows u and u + 8, every
                         circuit up in the boundary cycle. All uplinks of a slot open in
                         one cycle, drain start on each uplink over at least eight
                         windows with a frame waiting
sched_handback_idle      row 9 class 7 starved onto the packet path (``STARVE_NS`` 200) by
                         every port at 25% with frames of 64 to 200 bytes, then a table of
                         one 1,500 ns slot giving the row to uplink 0, committed with no
                         schedule running and its epoch 208 to 508 ns ahead (drawn from
                         the seed), inside the handback lead of 1,180 ns. No packet-path
                         frame of the row starts after the ``COMMIT`` write until that slot
                         ends
commit_alias             the default schedule under 20% load. Three rounds commit the live
                         table, then write ``COMMIT`` at 0x0011, 0x0012 and 0x0013 with the
                         schedule and remap bits 0 to 3 cycles after that commit applies,
                         during the schedule copy. The write must wait, then the pending
                         bits, ``EPOCH_LO_ACT`` and the remap swap it commits as for 0x0010
copy_read_last           two-slot tables that differ in every word of their slots,
                         committed 41 times. After each flip one shadow word is read with
                         its setup phase 16 to 56 cycles after the boundary cycle, one
                         offset per commit. Every read returns the live table, and the
                         sweep must cross the end of the copy (some reads wait, some not)
p4_close_stall           NUM_PORTS=4, NUM_DESTS=16, NUM_CELLS=4096. Port p sends frames of
                         64 to 1,700 bytes to row p at 50%, uplink p serves it in slot 0
                         of 1,100 and 1,024 ns, so every window ends with a backlog. Each
                         uplink sink holds the first beat offered in the last 150 ns until
                         the frame has 0 to 9 ns to spare. Every time to spare reached
                         twice or more, the truncation rule, fit and deadline of every frame
drain_start_after_trunc  uplink 0 serves row 3 in slot 0 and row 5 in slot 1, both of 2 us
                         with a guard of 100 ns, ready 4 ns after each boundary. A
                         9,216-byte frame of row 3 starts in slot 0 three times and is
                         cut at the deadline while the sink holds ``tready`` low from 40
                         cycles after the boundary to 3 past the deadline, by
                         ``circuit_down`` 200 beats in, and by ``circuit_down`` 50 ns
                         before the deadline while the sink holds it as before until 8
                         cycles after the down. Each time a 64-byte frame of row 5 waits
                         for slot 1. Each long frame truncated, the first beat of slot 1
                         within 24 cycles of its ``circuit_ready``, ``TRUNCATED`` 3
sched_*_bus              ``sched_drain_start_bus`` and ``sched_all_open_bus`` are
                         ``sched_drain_start`` and ``sched_all_open`` with every port at
                         bus rate (back-to-back beats) from 300 ns before to 200 ns
                         after each slot boundary, so first-cell reads meet a write on
                         every port. The same checks, and every port has a beat valid
                         in every cycle from 8 cycles before the boundary cycle to 24
                         after it at 16 boundaries (8 in ``sched_all_open_bus``) or
                         more
sched_start_bus60        two slots of 2 us with a guard of 100 ns, uplink u serving one
                         of 16 distinct rows in each (drawn from the seed), every port
                         at 60% with frames of 64 to 1,500 bytes of random classes to
                         those rows, and at bus rate from 300 ns before to 200 ns after
                         each boundary, 32 us of traffic. Every ready in the boundary
                         cycle. Each window whose row holds, at the ready, a frame that
                         fits as the Targets define it must send its first beat within
                         24 cycles, and at least 64 windows must qualify. Seeds 56, 53,
                         61, 52, 45, 23 and 24
=======================  ===================================================================

Every schedule test prints the cycles it took from the start of the test
sequence. Each new test line sets ``+max_cycles`` above that figure plus the
drain limit, so a test that hangs ends at the watchdog.

An output gives frames back to their VOQs only at a close: an uplink that
closes for the slot or whose oldest selected frame can no longer start in
time, and the packet path when a handback begins. It then gives back every
frame it dispatched and had not started, and restores them before its next
dispatch. A bound checker on ``htm_drain`` follows this at the unit boundary:

* a dispatch of output o is ``drn_qm_disp_valid`` with ``qm_drn_disp_ready``,
  and a start is ``rd_drn_start``,
* at the first cycle of each close acknowledgement (``drn_close_req`` with
  ``rd_close_ack``) the frames dispatched and not started are due to be given
  back, a start in that cycle counting as started,
* each ``drn_ev_rewind`` pulse must fall between a close acknowledgement of
  its output and the next dispatch of that output,
* every give-back is a restore at a VOQ head (``drn_qm_rst_valid`` with
  ``qm_drn_rst_ready``).

After the drain ``REWOUND`` of every output must equal the frames due at its
closes and also its dispatches less its starts, and the sum over the outputs
must equal the restores. The counts restart with ``rst_n``, as the counters
do, so a test that sets ``CTRL.COUNTER_CLEAR`` cannot use this check.

``STARVED`` is bounded on both sides. A VOQ moves at most once between two
slots that serve its row, and only while it holds a frame, which gives the
upper bound. For the lower bound, two packet-path frames of a VOQ needed two
moves when an uplink opened on the row between them and no packet-path frame
of the VOQ was in progress through that whole window. A slot whose uplink
never opened leaves the VOQ on the packet path. ``sched_handback`` also checks
the exact count, which follows from its stimulus.

The handback of a slot begins ``HANDBACK_NS`` before its boundary in these
checks. For the first slot of a schedule started from rest whose ``COMMIT``
write came later than that, it begins in the cycle after the write, because
the rows were not known before it.

Tests whose slots are too short for the target by design print the
utilization and tail waste without checking them. The traffic tests with 3 us
slots check them, and miss 95% where a window ends with up to one maximum
frame time unused.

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
its cells until 64 cycles after its last beat plus the 384 cycles of the cell
log. A lossy cell may also be refused when both banks of the pair its port
owns hold at most ``LOSSY_FLOOR`` + 3 free cells in some cycle from 2 before
to 8 after its beat. The bank counts come from the writes and frees seen at the
ingress boundary, with a write counted 4 cycles early and a cell going back 8
cycles late, so the count is never above the bank's. The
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
csr_clear_read         errored and good frames to one row, then each of six counters
                       read while it holds a count and again in the access right after
                       a ``COUNTER_CLEAR`` write, with no idle cycle between them. The
                       same for a W1C bit, two RW registers, a shadow and ``CTRL``
reset_ready_sinks      the reset test with every uplink and packet-path sink holding
                       ``tready`` high from the power-up reset on, reset periods
                       included (``+sink_ready_in_reset``). Every check of the reset
                       test, and the cycles of each reset with every sink ready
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

In ``make test`` these tests give the figures below. The column "in" gives
the runs of each test, ``top.<test>.sim`` in the simulator (sim) or
``top.<test>.vl`` in Verilator (vl), and "both" stands for the two runs with
the same figures.

=====================  ====  =======  ======  =============================================
test                   in    passed   failed  figures
=====================  ====  =======  ======  =============================================
adm_lossy_full         vl    167,872  0       0 of 422 fates outside the rules, 365 exact,
                                              headroom 291 of 480 cells, no lossless loss
adm_xon_release        both  31,084   0       4 releases inside windows of 113 cycles, XOFF
                                              latency 6 cycles
adm_thr_commit         vl    281,535  0       6 commits applied under load, headroom 340 of
                                              480 cells, no lossless loss
adm_zero_loss          vl    251,997  0       no lossless loss, headroom 339 of 480 cells,
                                              XOFF latency 6 cycles over 16 events
adm_alpha              vl    14,197   0       0 of 400 fates outside the rules, 370 exact
adm_refuse             vl    878      0
adm_sweep4_xon         sim   6,693    0       4 releases inside windows of 113 cycles, XOFF
                                              latency 6 cycles
adm_sweep4_zero_loss   sim   31,193   0       no lossless loss, headroom 197 of 256 cells,
                                              XOFF latency 6 cycles over 8 events
adm_sweep4_refuse      sim   878      0
adm_sweep16_zero_loss  sim   312,587  0       no lossless loss, headroom 373 of 480 cells,
                                              no XOFF latency event
adm_sweep16_refuse     sim   878      0
csr_counter_clear      both  64,469   0
csr_reset_traffic      both  169,808  0
csr_clear_read         both  1,375    0       six counters read 0 in the access right after
                                              the clear
reset_ready_sinks      both  156,789  0       every sink ready in 5 cycles of the power-up
                                              reset and 4 of the reset in traffic
=====================  ====  =======  ======  =============================================

In the mutant table of ``make ci``, ``top.adm_xon_release.sim`` kills m06
(the XOFF release) and m16 (the reset of the headroom count), and
``top.csr_counter_clear.sim`` kills m21, m24, m27 and m38 (the byte
counters).

Open points of these tests:

* The lag of the admission status is not specified in cycles the replay can
  use, because the replay works from beats, not from writes. Its 16 and 64
  cycles are our own. The refund time itself is checked exactly at the
  ingress boundary (see Reference model and scoreboard).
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
* The register bits outside a field are not defined, so only field bits are
  compared.
* "t_first + wire_ns(L) <= deadline" does not say whether t_first is the time
  a first beat is offered or the time it is taken, while a first beat that a
  sink holds must stay offered. We use the time of the first offer.
* Whether the schedule copy, and so its wait, follows a schedule commit that
  starts a schedule with none running is not stated. The APB master allows
  the wait after the ``COMMIT`` write and after the start boundary.
* Whether the starvation time of a VOQ that has just returned to its circuit
  counts from its last uplink frame, possibly long before, or from the return
  is not stated. ``sched_handback`` expects one move per slot without the row.
* When a ``COUNTER_CLEAR`` write takes effect is not stated. The Counters
  section gives the lag of counted events, but not of the clear.
  ``csr_clear_read`` expects a read whose setup phase follows the access phase
  of the write to return zero, as a read after a write to any other register
  returns the new value.
* The reset rules name the outputs and the circuit inputs, but not
  ``m_axis_tready`` and ``pkt_axis_tready``. AXI4-Stream leaves them free in
  reset, and ``reset_ready_sinks`` holds them high.

Test flow
---------

``make test`` runs every line of the test lists in the simulator and in
Verilator, and each Verilator run writes the coverage data that
``make coverage`` reads. A line that runs in one simulator only carries
``+sim_only`` or ``+vl_only`` and gives its reason in a comment at the end of
the line. The flow refuses a marked line without a reason, and writes the
one-simulator runs with their reasons to ``build/test/one_simulator.txt``.
The top-level sweep builds (4, 12 and 16 ports) run in the simulator only
without a mark, because each would add a long Verilator build for a few runs.

These top-level tests of the default build run in both simulators:

* ``smoke``, ``random_init``, ``regs``, ``commit``, ``reset`` and
  ``csr_reset_traffic``, which check reset, the register map and the start
  from unknown values, where the four-state simulator and the random start of
  Verilator see different things,
* ``mix64``, ``mix65``, ``adm_xon_release``, ``csr_counter_clear`` and
  ``sched_handback``, which the mutant table runs in the simulator,
* ``sched_sinks``, ``sched_stall_sweep`` and ``sched_copy``, for the
  truncation rule under sink stalls and the wait during the schedule copy,
* ``disc_err65_apart``, ``disc_err9216_apart``, ``disc_lossy_lossless`` and
  ``ing_discard_err65_apart``, for the return of discarded cells through the
  cell logs.
* ``ing_parity_fill`` on its three seeds, which checks lossless frames at
  the ports after a lossy fill and takes about 33 to 39 s a run in the simulator.
* ``prio_strict``, ``prio_strict_wdrr``, ``drain_start_deficit``,
  ``drain_start_deficit_q1611``, ``wdrr_small_quanta``,
  ``wdrr_quantum_rewrite``, ``wdrr_empty_rounds`` and
  ``drain_start_after_trunc``, which are short.
* ``csr_clear_read``, ``reset_ready_sinks``, ``sched_handback_idle``,
  ``commit_alias`` and ``copy_read_last``, which check corner cases at the
  ports and in the bound checkers in short runs. ``p4_close_stall``,
  ``p4_c4k_wdrr_small_quanta`` and the two ``p4_c4k_wdrr_empty_rounds_*``
  runs are 4-port builds and run in the simulator only, and so do
  ``wdrr_empty_rounds_q22_21`` and ``wdrr_empty_rounds_q38_47``.

The 48 other top-level tests of the default build run in Verilator only:
``uniform``, ``backpressure``, ``errors``, ``pfc``, ``backlog``, ``starve``,
the five ``adm_*`` tests not named above, the six ``disc_*`` tests not named
above, the four ``ing_*`` tests not named above, the eleven ``rate_*`` tests, ``sched_util``, ``sched_drain_start``,
``sched_short_slot``, ``sched_down_midframe``, ``sched_remap``,
``sched_jitter``, ``sched_jitter_s30``, ``sched_jitter_s31``,
``sched_handback_lead``, ``sched_down_first``, ``sched_no_ready``,
``sched_all_open``, ``sched_drain_start_bus``, ``sched_all_open_bus``,
``line_all64`` and ``pair_tail``. Their Verilator runs are needed for
coverage, and a second run of the same stimulus in the simulator costs more
than the first (45.5 against 16.1 CPU-s for ``mix64`` in ``make test``),
while the start from unknown values is checked by the tests kept in both. Any
of them runs in the simulator with ``make test-one RUN=top.<name>.sim``.

========================  ==========  ================================================
runs                      simulator   reason
========================  ==========  ================================================
48 top-level tests        Verilator   default build, to save CPU time
``sched_commits``         simulator   1.2 ms of simulated time, longer than the
                                      wall-clock limit in Verilator
the sweep builds          simulator   no Verilator build at these sizes
``qm.p16``                simulator   Verilator writes separate code for each of the
                                      1,024 VOQ entries, 169 MB of C++
the stress tests          simulator   their seeds are judged in the simulator, and a
                                      second run would add CPU time to CI
``sched_start_bus60``     simulator   its seeds were chosen in the simulator
========================  ==========  ================================================

The other sweep builds of the unit testbenches (``qm.p4``, ``rd.p16`` and
``rd.p4``) also run in the simulator only, so only their default builds run
in Verilator, and coverage loses the branches that are taken at the other
sizes alone. In ``make ci`` the coverage of ``rtl/`` is 98.8% of lines and
98.9% of branches, and every cover point of the test plan is hit.

Verdicts
~~~~~~~~

A run passes when it exits with status 0, reports no error and no failed
check, prints its pass line (``N passed, 0 failed``) and the watchdog's cycle
count. A time-out, a watchdog stop, a crash or a missing line fails it. The
failing lines of a log are those that begin with ``ERROR``, ``FATAL``,
``FAIL``, ``%Error`` or ``%Fatal`` and those that report a failed assertion.
Verilator runs are given a high error limit, because a Verilator model
otherwise stops at its first ``$error`` and the later checks of the run
never run.

A test that fails stays in the suite only with an entry in the known issues
that names the run and the message of the check it fails, as described at the
head of that list. The summary counts a listed run as known failing only when
all of these hold:

* the run ended by itself, with exit status 0 or 1 and a pass line, and with
  no time-out and no watchdog stop,
* every failing line matches the pattern of one of the run's entries, and at
  least one line does,
* the failed count of the pass line equals the lines matched. In the drain
  testbench it equals the failed scenarios instead, and each scenario's
  ``FAIL <scenario>: N errors`` must equal its lines matched.

A testbench that stops printing failures after a limit therefore cannot be
excused past it. The closing lines that only repeat the outcome are not
matched against the patterns: ``N checks failed`` of the top-level
testbench, which must equal the failed count, the drain testbench's closing
error and the stop that Verilator reports after a ``$fatal``. Any other
failure of a listed run fails ``make test``, and the summary prints the first
line that was not excused. A listed run that passes is reported as
passing now, so that its entry can be taken off. The coverage step applies the
same rule to each missed figure and cover point, and the mutant flow excuses a
listed row only when it survives.

Cycle limits
~~~~~~~~~~~~

Every run has a limit in clock cycles. The flow passes ``+max_cycles`` to
every run, 400,000 for a top-level test and 1,000,000 for a unit testbench
unless the test line gives its own, and binds the watchdog of
``dv/common/htm_tb_watchdog.sv`` into the top of every testbench. The watchdog
stops the run 1,000 cycles after the limit, so the top-level testbench's own
watchdog, which reads the same plusarg, reports first. At the end of a run it
prints the cycles used, which the summary shows, and a run without that line
fails. The longest unit run, ``drain.seed1``, takes 791,084 cycles in the
simulator and 791,670 in Verilator. The wall-clock limit (``TEST_TIMEOUT``)
remains for a simulator that hangs.

The mutant flow counts a mutant as killed only when its run ended by itself
with a failed check, a failed assertion or a watchdog. A run that reaches the
wall-clock limit counts as a timeout, and a mutant that does not build as not
built, and neither is a kill. In ``make ci`` mutant ``m14`` is killed in
``rd.seed1.sim`` by the assertion ``a_direct_not_queued`` of the read-path
checker after 1.0 CPU-s (``python3 scripts/mutants.py run m14`` runs it
alone).

Verilator models
~~~~~~~~~~~~~~~~

Every task of the top-level testbench carries ``/*verilator no_inline_task*/``,
and a new task must carry it too. Without it, Verilator inlines the test
sequences into one C++ function of about 340,000 lines, which takes four
minutes to compile at -O0 and over half an hour at -O1. Out of line, the
largest file has 40,000 lines and Verilator itself runs in 67 s instead of
219 s. Verilator reports IMPURE for tasks that read module variables, which
``lint/verilator.vlt`` waives for the testbench files. In ``make test``
``smoke``, ``mix64``, ``mix65``, ``random_init`` and ``regs`` give the same
check counts in Verilator as in the simulator.

The top-level and queue-manager models (``VL_OPTIMIZED`` in the Makefile)
are compiled with the run code at -O1 and the construction code at -O0. The
other unit models stay at -O0, because their runs take seconds. The CPU figures below are user plus system time on the shared
eight-core machine at two jobs. The first two rows ran the ``vl_build`` and
``vl_run`` command lines of the Makefile by hand, the others are from
``make test-one`` (``RUN=top.smoke.vl``, ``top.mix64.vl`` and
``qm.seed1.vl``):

=====================================  ==============  ==============
model                                  build CPU-s     run CPU-s
=====================================  ==============  ==============
top level, out of line, -O0            67 + 446        95.0 (uniform)
top level, out of line, -O1            67 + 694        32.7 (uniform)
top level, -O1, ``make test-one``      620 (714 s)     13.7 (mix64)
queue manager, default build, -O0      199             113 (seed1)
queue manager, default build, -O1      384             42 (seed1)
=====================================  ==============  ==============

The two top-level runs of ``uniform`` ran side by side, so the -O1 model runs
2.9 times faster, and the queue-manager model 2.7 times. The figures of this
table are from an earlier revision and were not repeated. In ``make ci``, alone
on the 8-core machine, the top-level model builds in 1,178.3 s and 1,501.5
CPU-s and the queue-manager model in 439.6 s and 555.9 CPU-s.

CI time
~~~~~~~

CI must finish inside 7,200 CPU-s, which is an hour on two cores. ``make ci``
records the wall and CPU time of every lint job, proof, model build, test run
and later step under ``build/steps``, and prints the table of the steps at
the end. ``.ci/run`` prints the CPU time of the whole run.

The table gives the step table that ``make ci`` printed in a full
``.ci/run`` on a clean clone of commit ``07205cc``, alone on the 8-core
machine.

==============  ====  ======  ==================================
step            jobs  wall s  CPU s
==============  ====  ======  ==================================
lint            22    1,156   1,005
formal          4     499     783
model builds    5     1,029   2,367
simulator runs  104   783     3,087
Verilator runs  93    432     2,014
mutant proofs   6     573     1,440
coverage, elab  2     9       9
mutant runs     1     258     1,592, 39 rows
reports         3     0       0
total           240           12,298 in the steps, 12,328 in all
==============  ====  ======  ==================================

``.ci/run`` printed ``ci: finished in 1736 s and 12328 CPU-s with status 0``,
and its lint, proof and test jobs took 1,468 s. Of its 197 test runs, 190
pass and 7 are known failing. The run is over the 7,200 CPU-s of an hour on
two cores, which the known issues list with the reasons. The formal harness
tests run in the simulator only, so they add no Verilator model, and the
mutant proofs run in the first pool of jobs beside the tests.

The 16-port build of the queue-manager unit testbench (``qm.p16``) runs every
directed case, with fewer rounds of the restore and bank cases (``+short``),
and 600 cycles of the random mix (``+cycles=600``) instead of 6,000.

Gate-level run
--------------

``make gls`` runs one top-level test on the netlist that ``make synth`` wrote
into the same build folder. The testbench is compiled with ``HTM_GLS``
defined, which instantiates ``htm_top`` without parameter overrides, so the
testbench must be given the size of the netlist. ``SYN_PARAMS`` does this for
both targets, as in the command below. The run uses:

* the RVT cell models of the ASAP7 platform, and its ``empty.v`` for the
  physical-only cells,
* the RAM macro models of ``dv/models``,
* four-state values from unknown register and memory contents,
* no specify blocks, so there are no timing checks and no cell delays,
* no bound checkers, because they name internal signals of the RTL.

The reference model and the scoreboard judge the run as in every other test.
The test is ``smoke`` (``GLS_TEST``), which lasts 15.2 us (7,314 cycles) at the
4-port build and 19.0 us (9,121 cycles) at the default build.

Every top-level test also checks the control outputs after reset, at the RTL
as well as on a netlist. On each falling edge from the release of ``rst_n``
until the block has run for one cycle (four edges), every ``tvalid``,
``tready`` and ``tlast``, ``pfc_xoff``, ``PREADY``, ``PSLVERR`` and ``irq``
must be 0 or 1. An X or Z fails the run. The simulator runs the RTL in four
states as well, so ``top.smoke.sim`` checks the same rule at the RTL, and it
passes in ``make test`` with 1,474 checks. In Verilator the check cannot fail,
because the values are two-state.

``make gls`` is not part of CI. The figures below are from an earlier
revision and were not repeated. The 4-port build was run with::

    make synth gls BUILD=build/p4 SYN_THREADS=3 SYN_PARAMS="NUM_PORTS=4 NUM_DESTS=16 NUM_CELLS=4096"

=============================  ============================================
item                           result
=============================  ============================================
build                          NUM_PORTS=4, NUM_DESTS=16, NUM_CELLS=4096
netlist                        825,212 cells, 189,560 flops, 172 macros
synthesis                      34 minutes on the loaded machine
test                           ``smoke``, seed 1
simulated                      15,239 ns, 7,314 cycles
wall time                      71 s and 273 s in two runs, compile included
speed                          27 to 103 cycles a second
checks                         1,286 passed, 0 failed
control outputs after reset    known at every edge checked
=============================  ============================================

The RTL of the same build runs the same test to the same end time with the same
1,286 checks. ``errors`` with seed 12 (the stimulus of ``sweep_errors``) was
also run on this netlist with ``GLS_TEST=errors GLS_SEED=12``. It passed with
12,671 checks over 27,243 ns (13,076 cycles) in 91 s. ``reset`` with seed 8,
which resets the block in the middle of frames and sends traffic again, passed
on this netlist with 49,385 checks over 32,232 ns (15,471 cycles) in 156 s.
The control outputs were therefore known after a reset from X and after a
reset from a running state. To show that the run can fail, one inverter that
drives ``m_axis_tdata[261]`` (uplink 1, which carries the smoke traffic) was
replaced by a buffer in a copy of the netlist. The scoreboard then failed the
run because frames on uplink 1 matched no ingress frame.

The default build (about 1.6 million cells) has not been run at gate level,
because its synthesis ran out of memory (10.5 GB) on the shared machine.

Results
-------

The results below are those of ``make test`` in a full CI run on a clean
clone. The column "in" is as in the admission results, and a cycle count is
the one the test prints. The Verilator runs start from random register
values. The simulator runs start from zero, so ``random_init`` is a random
start only in Verilator.

=============  ====  =======  ======  ============================================
test           in    passed   failed  figures
=============  ====  =======  ======  ============================================
smoke          both  1,474    0
uniform        vl    147,364  1       one busy window at 94.5% of line rate (known
                                      failing)
mix64          both  322,158  0
mix65          both  371,214  0
backpressure   vl    89,352   1       two busy windows below 95%, the lowest 85.9%
                                      (known failing)
errors         vl    23,513   0
random_init    both  6,998    0
regs           both  5,637    0
commit         both  205      0
reset          both  156,786  0
pfc            vl    9,026    0
backlog        vl    15,965   0
starve         vl    8,010    0
sweep_uniform  sim   35,039   0
sweep_errors   sim   12,559   0
=============  ====  =======  ======  ============================================

In these runs the drain start is at most 4 cycles, the tail waste at most
515 ns (``uniform``) and the XOFF latency 6 cycles over one event (``pfc``).
The synthesis-view runs ``syn.smoke.sim``, ``syn.mix65.sim`` and
``syn.backpressure.sim`` give the check counts of the RTL runs of their tests,
``backpressure`` with the same known failure.

The schedule and circuit tests give:

===================  ====  =========  ======  ================================================
test                 in    passed     failed  figures
===================  ====  =========  ======  ================================================
sched_util           vl    300,098    0
sched_commits        sim   4,527,168  0
sched_drain_start    vl    288,144    0
sched_short_slot     vl    26,166     0       160 short frames passed to, no long frame in a
                                              short slot
sched_down_midframe  vl    9,896      0       one truncation, 10 frames of the row on uplink 3
                                              and 7 on the packet path
sched_handback       both  34,651     0       2 moves to the packet path, the exact count
                                              expected, 27 frames of the row on its uplink
                                              after the handback
sched_remap          vl    365,624    0       17 commits applied, 2 duplicate rows seen
sched_sinks          sim   405,610    0       5 frames truncated at the deadline
sched_sinks          vl    404,298    0       6 frames truncated at the deadline
sched_jitter         vl    109,922    0       24 frames truncated
sched_jitter_s30     vl    108,416    0       31 frames truncated
sched_jitter_s31     vl    108,872    0       25 frames truncated
===================  ====  =========  ======  ================================================

Measured in these runs:

====================================  ==========================  ============  =================
figure                                result                      target        test
====================================  ==========================  ============  =================
utilization, 20 us slots              98.9% lowest of 9 windows   95%           sched_util
tail waste, 20 us slots               231 ns                      739 ns        sched_util
drain start, one common boundary      22 cycles                   24 cycles     sched_drain_start
drain start, commit boundaries        22 cycles over 60 windows   24 cycles     sched_drain_start
schedule commits applied              1,000                       1,000         sched_commits
frames started that cross a deadline  0                           0             sched_short_slot
latest complete frame vs. deadline    83 ns before it (86 in vl)  not after it  sched_sinks
====================================  ==========================  ============  =================

The sinks check the truncation rule given under Testbench. Every truncating
beat of ``sched_down_midframe`` and of the three ``sched_jitter`` seeds comes
at most 1 cycle after D, and no truncating beat of ``sched_sinks`` comes after
its bound. The two runs of ``sched_sinks`` differ in the cell-log refunds (72
in the simulator, 186 in Verilator) and so in their check counts.
``sched_commits`` takes 703.4 s of wall time and 760.3 CPU-s in the simulator,
and ``sched_util`` 62.0 s in Verilator.

Truncation rule, commit lead and copy wait
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The six tests below give:

===================  ====  =======  ======  ======  ==========================================
test                 in    passed   failed  cycles  figures
===================  ====  =======  ======  ======  ==========================================
sched_stall_sweep    sim   540,504  0       32,490  139 frames in progress at D, 80 truncated,
                                                    truncating beat at most 50 cycles after D
                                                    and never after its bound, 57 stalls past
                                                    D+4
sched_stall_sweep    vl    540,389  0       32,247  146 frames in progress at D, 88 truncated,
                                                    at most 52 cycles after D and never after
                                                    its bound, 62 stalls past D+4
sched_copy           both  362,189  0       57,382  25 commits applied as the model, 18 APB
                                                    accesses waited, the longest 35 cycles
sched_handback_lead  vl    97,860   0       45,083  5 commits applied as the model, a
                                                    9,216-byte packet-path frame in flight at
                                                    each handback start, drain start 17 cycles
                                                    in all four cases
sched_down_first     vl    4,178    0       10,365  ``circuit_down`` in the cycle the held
                                                    first beat was taken, truncating beat 1
                                                    cycle after D, one frame on uplink 0, 17
                                                    frames of the row on uplink 4 in the next
                                                    slot
sched_no_ready       vl    15,225   0       15,183  two slots without a circuit and with
                                                    frames waiting, no packet-path frame of
                                                    the row in them, the row served again at
                                                    most 573 ns after each
sched_all_open       vl    156,683  0       13,476  drain start 18 to 22 cycles on each
                                                    uplink, 12 windows each
===================  ====  =======  ======  ======  ==========================================

In both runs of ``sched_stall_sweep`` a stall begins at every offset from 0
to 48 cycles before the deadline cycle. In the simulator it begins on first
beats at 37 offsets, on middle beats at 36 and on last beats at 31, and in
Verilator at 37, 36 and 36. A middle beat in the last cycles is rare, because
an uplink paced to line rate ends its frames by the deadline, and neither run
stalls one in the last 8 cycles.

The schedule copy makes APB accesses wait in ``sched_copy``, in
``sched_commits`` (1,000 accesses, the longest 35 cycles), in
``copy_read_last`` (21, the longest 35) and in ``commit_alias`` (3, the
longest 32). In every run the latest waited access completes at most 38
cycles after its boundary, within the bound of 80.

Not covered yet
---------------

``STARVED`` is exact only in ``sched_handback``. Service order by
``PRIO`` and ``WDRR_QUANTUM`` is checked only on one uplink and one row (Service
order on an uplink). The packet-path service bound and 64-bit byte-counter
wrap are not checked yet.

Line-rate tests
---------------

These are listed in ``dv/tb/tests_rate.txt``. They drive ports at 100% of
line rate and measure the rates at the ports from the stimulus and the
scoreboard records, so nothing inside the block is read. In the full-rate
tests one slot of 1 ms, longer than the run, gives uplink u destination u, and
port p sends to destination p + 1. Every uplink then carries the load of one
port with its circuit open for the whole run, and every sink is always ready.

===================  =================================================================
test                 stimulus and checks
===================  =================================================================
rate_line64,         every port at 100% for 30 us with 64-byte or 65-byte frames of
rate_line65          class 0 only, so each uplink drains exactly one VOQ. Each port
                     accepts at least 99.9% of line rate, ``s_axis_tready`` is never
                     low, no frame is lost, truncated, discarded or out of flow
                     order, no uplink falls more than two maximum frame times plus
                     500 ns behind its ingress, and the dequeue rate keeps up with
                     the enqueue rate
rate_line_mix,       the same with 64 to 9,216-byte or 65-byte frames of every
rate_line65_all      class
rate_line_errors     as ``rate_line_mix`` with half the frames errored, runt or
                     oversize. Discard reasons exact, the good frames as above, no
                     good frame in ``DROP_NOBUF`` above the free-count bound
rate_slot64          64-byte frames of class 0 for 8 us before slots of 3 us open,
                     uplink u on destination u, then 10 us more. The 95%
                     utilization target in every window whose backlog exceeds its
                     capacity
rate_bank            1,230-byte frames (20 cells, 14 bytes in the last) for 8 us
                     before the circuits open, then 40 us more. Ingress rate and
                     ``tready``, no loss, lowest ``FREE_CELLS``
rate_bank65          the same fill, then 65-byte frames at line rate for 2 us with
                     the circuits still closed, then 1,230-byte frames for 10 us
                     with them open. About 19,000 cells are in use when the
                     circuits open, which leaves every port and class far below
                     the dynamic threshold, so no frame may be discarded
rate_packet_bound    ports 0 and 1 at 100% to rows 1 to 4, which no slot serves,
                     64 to 512 bytes, ``STARVE_NS`` of 2 us and ``WDRR_QUANTUM`` of
                     512 for every class. Every frame on the packet path within the
                     bound below
rate_packet64        the same with 64-byte frames. Packet-path rate at least line
                     rate
rate_packet64_voq    ports 0 and 1 at 100% into one VOQ (row 1, class 0) with
                     64-byte frames. Packet-path rate from one VOQ at least line rate
pkt_empty_rounds     two classes of one PRIO with quanta below their frames, 200
                     frames each in two rows, moved to the packet path by
                     ``STARVE_NS``. Packet-path rate while both hold frames at line
                     rate, byte shares within the round robin bound
pkt_one_row,         160 frames of 128 bytes of each of classes 1 and 2 into one
pkt_rows_*           row from the ports in turn, with only ``WDRR_QUANTUM`` written
                     (128). In ``pkt_rows_*`` a class has one or three rows of its
                     own and sends to them in turn. Every VOQ moves to the packet
                     path 100 cycles after the last ingress beat. The same checks
                     as ``pkt_empty_rounds``
pkt_small_quantum,   no schedule, every port at 25% for 36 us with 6,000 to 9,216-byte
pkt_small_quantum64  frames of classes 0 to 2 in rows 0 and 1, ``STARVE_NS`` of 128 ns
                     and ``WDRR_QUANTUM`` of 256 or 64 for every class. Over the
                     backlogged interval (12 us after the first packet-path start to
                     the end of the traffic) the packet-path rate is at least line
                     rate, and each class sends its equal share of the bytes within
                     one maximum frame plus one quantum at each end of the interval
rate_reclaim         every port at 100% with errored, runt and oversize frames only
                     for 10 us, no schedule. ``FREE_CELLS`` read over APB through the
                     burst and until it is back at NUM_CELLS, cells returned per
                     cycle, discard reasons exact while ``FREE_CELLS`` stays above
                     the free-count bound
p12_c4k_*,           ``rate_line_mix``, ``rate_errors`` (the ``errors`` test with the
p12_c32k_*,          discard counters printed) and ``backpressure``, at 12 ports with
p16_*,               4,096 and 32,768 cells, 16 ports with 128 destinations, and 4
p4_c32k_*            ports with 32,768 cells. ``p12_c32k_line65`` and ``p16_line65``
                     run ``rate_line65_all`` for 10 us, full load of 65-byte frames
                     on the 12-port and 16-port bank counts
===================  =================================================================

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
and 2,436 ns for 64-byte frames. The interface specification gives no rate
for the packet path. It is a 100 Gb/s port, so we take line rate at every
frame size as its target, from one VOQ and from many.

The specification does not yet give the exact condition of ``DROP_NOBUF``.
Until it does, the tests hold the block to a bound of their own: a lossless
frame within its headroom is never discarded, and no good frame is discarded
for no buffer while ``FREE_CELLS`` stays above 4 x NUM_PORTS x 144 cells (the
cells of a maximum frame), 4,608 in the default build. ``FREE_CELLS`` is read
over APB every few cycles through the run. Because the counter holds good
and bad frames alike, the test takes as the good frames in it the larger of
two lower bounds: ``DROP_NOBUF`` less the bad frames not counted under their
own reason, and the good frames lost less the other buffer reasons. Where all
discards come from the stimulus, every reason must be exact while the bound
holds.

The line-rate runs give:

=====================  ====  =======  ======  ==============================================
test                   in    passed   failed  figures
=====================  ====  =======  ======  ==============================================
rate_line64            vl    649,641  0       ingress 100.00%, every uplink at 100.00 to
                                              100.02% of line rate from one VOQ and at most
                                              58 ns behind, dequeue 2.4807 against enqueue
                                              2.4807 frames a cycle
rate_line65            vl    747,897  0       uplinks at 99.90 to 99.98% from one VOQ and at
                                              most 148 ns behind, dequeue 2.4490 against
                                              enqueue 2.4516 frames a cycle
rate_line_mix          vl    297,294  0       uplinks at most 663 ns behind
rate_line_errors       vl    155,373  0       lowest ``FREE_CELLS`` 31,573, uplinks at most
                                              669 ns behind
rate_slot64            vl    388,130  0       48 busy windows of one VOQ, the lowest at
                                              100.0%
rate_bank              vl    506,510  0       lowest ``FREE_CELLS`` 18,070, uplinks at
                                              115.73 to 116.38%
rate_bank65            vl    239,628  0       no discard, lowest ``FREE_CELLS`` 13,492,
                                              uplinks at 115.49 to 116.08%
rate_packet_bound      vl    31,717   0       packet path at 124.70% of line rate, wait at
                                              most 3,652 ns against 3,940 ns
rate_packet64          vl    48,166   0       packet path at 106.70% of line rate (0.3308
                                              frames a cycle), wait at most 1,483 ns against
                                              2,436 ns
rate_packet64_voq      vl    48,166   0       packet path at 107.50% of line rate from one
                                              VOQ (0.3333 frames a cycle), wait at most
                                              1,067 ns
rate_reclaim           vl    2,934    0       3.194 cells a cycle offered, a deficit of 899
                                              cells after the last beat returned in 384
                                              cycles (2.341 a cycle), lowest ``FREE_CELLS``
                                              31,475
pkt_small_quantum      sim   89,100   0       packet path at 122.65% of line rate with a
                                              quantum of 256 bytes, each class within 18,944
                                              bytes of its share
pkt_small_quantum      vl    89,100   0       122.63%, the same class bytes
pkt_small_quantum64    both  88,377   0       122.57% with a quantum of 64 bytes, each class
                                              within 18,560 bytes of its share
p12_c32k_line65        sim   373,869  0       uplinks at 99.81 to 100.06% and at most 231 ns
                                              behind
p16_line65             sim   497,752  17      uplinks at 94.10 to 96.19%, 2,365 to 5,044 ns
                                              behind against 514 ns, dequeue 4.6120 below
                                              4.6653 frames a cycle (known failing)
p12_c4k_line_mix       sim   296,729  0       every uplink at most 657 ns behind
p12_c4k_errors         sim   8,309    0
p12_c4k_backpressure   sim   14,248   2       one lossless frame of port 6 in
                                              ``DROP_HEADROOM`` (known failing)
p12_c32k_line_mix      sim   296,391  0       every uplink at most 659 ns behind
p12_c32k_errors        sim   13,428   0
p12_c32k_backpressure  sim   45,105   0
p16_line_mix           sim   239,076  0       every uplink at most 658 ns behind
p16_errors             sim   13,747   0
p16_backpressure       sim   62,862   0
p4_c32k_line_mix       sim   101,559  0       every uplink at most 654 ns behind
p4_c32k_errors         sim   4,537    0
p4_c32k_backpressure   sim   15,860   0
=====================  ====  =======  ======  ==============================================

In every run above that measures the ingress, ``s_axis_tready`` is high in
every cycle and every port accepts 100.00 to 100.02% of line rate. With 64-byte frames of one VOQ every
uplink keeps pace with its port (``rate_line64``). The packet path takes
0.3333 frames a cycle from one VOQ (``rate_packet64_voq``) and 0.3308 from
many (``rate_packet64``), while a port delivers a 64-byte frame every 3.2
cycles. No run counts a good frame in ``DROP_NOBUF``.

Every output at once
--------------------

These are listed in ``dv/tb/tests_line.txt``. They load every output together,
so that the fetches and reads of nine outputs meet at the frame-link and
buffer banks.

``line_all64`` feeds each uplink and the packet path from one VOQ of 64-byte
frames. One slot of 1 ms gives uplink u row u, and row NUM_DESTS - 1 is left
to the packet path (class 1, ``STARVE_NS`` 1,000 ns). Eight ports cannot feed
nine outputs at line rate, so the packet-path VOQ is filled first, with every
port at bus rate for 3 us. Every port then sends to row p + 1 (class 0) at
bus rate for 1 us, which leaves each uplink a backlog, and at line rate for
the rest of the run. The window measured starts 1 us after the ports fall
back to line rate and lasts ``+traffic_ns``. Over it:

* every output carries at least 99.5% of line rate, measured as in the
  line-rate tests (wire bytes of every frame but the last over the time from
  the first start to the last). The 0.5% covers the rounding of a start to a
  cycle and is not a waiver of the target,
* the backlog of every uplink at the end of the window is at most 8 frames
  above that at its start, and the packet-path VOQ still holds frames at the
  end,
* the checks of the line-rate tests hold: ``tready`` high, no loss, discard
  or truncation, flow order.

``pair_tail`` is the case of the design review in which eight ports fill one
bank pair and eight uplinks then drain it with the tails of their slots
packed. Port p starts a frame only in a cycle t with (t + p) mod NUM_PAIRS
fixed, and the MAC model leaves NUM_PAIRS - 2 idle cycles between the cells of
a frame (``traffic.cell_gap``, one more before a last cell of one beat), so
that every cell ends in a cycle in which its port owns the same pair. Each of
rows 0 to 7 receives 1,500-byte frames of class 1 and three times as many
64-byte frames of class 0, 85% of what two banks hold in all. Slots of 1,500
ns with a guard of 100 ns then give uplink u row u, into sinks that are always
ready and with no ``circuit_down``. Class 1 goes first, and when its head no
longer fits the 64-byte frames fill the tail. A bound checker on ``htm_ing``
counts the writes of each bank from ``ing_bank_wr_mask`` during the fill. The
test checks:

* the fill wrote exactly its cells, once each,
* no last beat after the deadline of its window, and no uplink frame
  truncated,
* at least NUM_PORTS windows whose last frame ends less than one 1,500-byte
  wire time before the deadline,
* drain start in every window with a frame waiting.

The utilization target is not checked here, because two banks read at most
two cells a cycle, less than eight uplinks take at line rate. The design does
not keep every cell in the pair its port owned when the cell ended. In
``pair_tail`` the fill writes its 3,456 cells over 12 banks, with 893 in the
busiest even and odd bank. The interface lets a cell wait and lets a port
write a pair that its owner leaves unused, so the banks are printed and not
checked.

These runs give:

=====================  ==  =======  ======  ==============================================
test                   in  passed   failed  figures
=====================  ==  =======  ======  ==============================================
line_all64             vl  486,147  0       every uplink and the packet path at 107.52% of
                                            line rate, uplink backlog 169 or 170 frames at
                                            the window start and 21 or 22 at its end,
                                            2,808 frames left on the packet path
pair_tail              vl  26,967   0       drain start at most 4 cycles, 8 packed tails
                                            (smallest 5 ns), no late last beat, no
                                            truncation, 5 frames rewound
sched_drain_start_bus  vl  556,542  1       drain start 25 cycles in one window (uplink
                                            6), 24 boundaries with every port at bus rate
                                            (known failing)
sched_all_open_bus     vl  285,604  2       drain start 33 cycles in one window (uplink
                                            2), 11 boundaries with every port at bus rate
                                            (known failing)
=====================  ==  =======  ======  ==============================================

Discard and reclaim tests
-------------------------

These are listed in ``dv/tb/tests_discard.txt``. They keep every port busy
with frames that the block must discard, and check that the cells come back
as fast as they are taken, that none is lost or returned twice, and that
good frames, lossless ones above all, are not hurt meanwhile. Bus rate means
one beat a cycle with no gap between frames, 122.9 Gb/s, which is more than
line rate and so the worst a port can offer.

====================  ================================================================
test                  stimulus and checks
====================  ================================================================
disc_err65_same,      every port at bus rate for 50 us with 65-byte frames with the
disc_err65_apart      error bit (two cells every three cycles a port, the worst
                      discard rate), every port starting in the same cycle or each
                      one cycle after the one before
disc_err9216_same,    the same with 9,216-byte errored frames
disc_err9216_apart
disc_runt_same        the same with runts of 1 to 63 bytes
disc_oversize_apart   the same with frames of 9,217 to 9,416 bytes
disc_lossy_mid        lossy frames of 9,216 bytes at bus rate with ``ALPHA`` 15 into
                      row 0, which no circuit serves, for 50 us. The shared pool
                      empties after about 13 us and later frames are cut mid-frame.
                      Then the circuits open and row 0 drains
disc_error_port       port 0 at bus rate with errored frames of 64 to 9,216 bytes and
                      every class, ports 1 to 7 at line rate with lossless frames to
                      every row, on the default rows with a 10 us slot without
                      circuits in each round, MAC delay 1 us, for 34 us
disc_lossy_lossless   every port fills row 0 with lossy frames at bus rate and
                      ``ALPHA`` 15. With 4,000 shared cells left, ports 4 to 7 turn to
                      lossless frames at line rate to their own rows, while ports 0
                      to 3 go on, for 10 us. Then the circuits open
====================  ================================================================

In every run of ``disc_reclaim`` (the first seven), ``FREE_CELLS`` is read
over APB every few cycles through the burst, must never exceed NUM_CELLS and
must be back at NUM_CELLS within 20 us of the last beat (200 us for
``disc_lossy_mid``, whose row 0 must drain on its uplink). Then every port
sends good frames of 64 to 2,000 bytes at 30% load for 5 us on open
circuits, which are drained and checked as in every traffic test, so a cell
returned twice would show as a corrupt or duplicated frame. Discard reasons
must be exact while the free-count bound holds.

The return rate is measured over the second half of the burst. The stimulus
gives the cells written in that time (a cell is complete at every second beat
and at the last beat, and an oversize frame stores 144 or 145 cells), and the
cells returned are those less the growth of the ``FREE_CELLS`` deficit. The
figure is printed against NUM_PORTS x 2/3 cells a cycle, the worst discard
rate. The raw deficit also holds the cells of frames in progress, which can
go back only after their last beat, so with long frames it rises and falls by
up to a frame a port, and its growth over the window depends on where the
window ends. The check therefore takes the cells held past their earliest
return: the deficit less the fewest cells that the interface lets the block
still hold, computed from the stimulus. Those are every cell complete before
the last beat of a frame in progress, and for an ended frame all but one for
each cycle from 9 cycles after its last beat. The test fails if this
excess grows by more than 16 cells a port between the two ends of the window,
or between its largest value in the first and in the second half of the
window, at 32 evenly spaced reads. The 16 cells cover the uncertainty of a
read's cycle and of the write pipeline. Where frames are cut short by ``DROP_NOBUF`` the cells
written are fewer than the stimulus offers, so the printed return rate is then
an upper bound. For ``disc_lossy_mid`` no return rate is computed, because the
admission decides how many cells each frame stores. There the test counts
the frames cut mid-frame, which must be more than zero.

``disc_error_port`` and ``disc_lossy_lossless`` must lose no lossless frame
and count no ``DROP_HEADROOM``. ``disc_lossy_lossless`` also checks that the
shared pool emptied, that lossless frames started after it had, and that lossy
frames were cut mid-frame while they arrived. Both leave out the drain-start
and utilization measurements, which belong to the line-rate and schedule
tests.

These runs give:

===================  ====  =======  ======  ======  ================================================
test                 in    passed   failed  cycles  figures
===================  ====  =======  ======  ======  ================================================
disc_err65_same      vl    34,662   0       28,828  5.333 cells a cycle returned (target 5.333),
                                                    cells held past their earliest return 992 at the
                                                    start of the window and 1,008 at its end
disc_err65_apart     both  34,672   0       28,838  5.333 cells a cycle returned, 1,001 cells held
                                                    past their earliest return at both ends
disc_err9216_same    vl    34,603   0       29,018  4.000 cells a cycle written and returned, raw
                                                    deficit grew by 0 cells, 776 and 400 cells held
                                                    past their earliest return
disc_err9216_apart   both  34,791   0       29,025  4.000 cells a cycle, raw growth -2 cells, 764
                                                    and 390 held
disc_runt_same       vl    34,320   0       28,447  ``FREE_CELLS`` never left NUM_CELLS
disc_oversize_apart  vl    34,892   0       29,055  3.972 cells a cycle written, 3.950 returned, 482
                                                    and 397 held
disc_lossy_mid       vl    221,238  0       75,523  256 frames cut mid-frame, lowest ``FREE_CELLS``
                                                    8,788
disc_error_port      vl    203,146  0       37,770  no lossless frame lost, 106 errored frames all
                                                    in ``DROP_ERROR``, lowest ``FREE_CELLS`` 17,536
disc_lossy_lossless  sim   185,014  0       57,802  13 lossless frames started with the pool empty,
                                                    75 lossy frames cut meanwhile, lowest
                                                    ``FREE_CELLS`` 6,833, no lossless frame lost
disc_lossy_lossless  vl    185,014  0       57,802  the same, lowest ``FREE_CELLS`` 6,832
===================  ====  =======  ======  ======  ================================================

No run counts a ``DROP_NOBUF``, every cell comes back in every run, and
``FREE_CELLS`` never reads above NUM_CELLS. The raw deficit of the long frames
rises and falls with every frame, which is why the check takes the cells held
past their earliest return.

Service order and drain start
-----------------------------

These tests are listed in ``dv/tb/tests_line.txt``. In the two service-order
tests one slot repeats, in which uplink 0 serves a single row, and
``circuit_ready`` comes about three cycles (6 ns) after each boundary. ``STARVE_NS`` stays 0, so the packet path
takes nothing, and the sinks are always ready.

=================  =====================================================================
test               stimulus and checks
=================  =====================================================================
prio_strict        reset ``PRIO`` and quanta. Port c sends six frames of 64 to 1,200
                   bytes of class c to row 14, which settle for 2 us before a slot of
                   20 us opens on it. No uplink frame of the row may start while a
                   class of a higher level holds a head that was enqueued by then and
                   meets the selection rule, and all 48 frames leave on uplink 0
prio_strict_wdrr   classes 1 and 2 at ``PRIO`` 6 with ``WDRR_QUANTUM`` of 2,000 and
                   6,000 bytes. Port 0 sends 128-byte frames of class 1 and port 1
                   frames of 64 to 1,200 bytes of class 2, both to row 20 at line rate
                   for 6 us, then slots of 4 us open on the row. In the first window
                   both classes must stay backlogged, and the rounds each was served
                   (its bytes over its quantum) may differ by at most one round and
                   one maximum frame of each class in rounds of its quantum
drain_start\_      classes 1 and 2 at ``PRIO`` 6 with ``WDRR_QUANTUM`` of 2,132 and
deficit            4,264 bytes. Port u sends three frames of 6,000 to 9,216 bytes of
                   class 1 or 2 to a random row of its own, which wait 5 us. A
                   schedule then starts from idle with one slot of 4,636 ns that gives
                   uplink u that row, with ``circuit_ready`` 3 to 6 cycles after the
                   boundary. The first beat of every first window must come at most
                   24 cycles after its ``circuit_ready``
drain_start\_      the same with quanta of 1,611 and 3,222 bytes, heads of 5,600 to
deficit_q1611      5,800 bytes, and both classes in the row of uplink 0
wdrr_small_quanta  classes 1 and 2 at ``PRIO`` 6 with ``WDRR_QUANTUM`` of 20 and 87
                   bytes. Uplink u serves a random row of its own, which holds two
                   frames of 6,000 to 9,216 bytes of each class (class 1 from port u,
                   class 2 from port u + 1), all fitting one slot of 4,636 ns. Every
                   frame leaves on its uplink, and frames leave in the order of their
                   rounds. A frame that meets the selection rule at the last beat of
                   the frame before, with that frame's wire time counted from its
                   first beat, follows it within the larger of the read path (2 x
                   ``NUM_OUTPUTS`` + 8) and 24 cycles, and each of the three gaps
                   of every uplink is judged.
                   Also run at NUM_PORTS=4, NUM_DESTS=16, NUM_CELLS=4096
wdrr_quantum\_     classes 1 and 2 at ``PRIO`` 6, class 7 at 5. Uplink u serves a random
rewrite            row of its own in one slot of 40 us. Port u sends 62 frames of class
                   1 to that row and 26 of class 2 to the row of uplink u - 1, 1,000 to
                   1,500 bytes at bus rate, so both classes stay backlogged. From the
                   schedule commit until every frame has left, ``WDRR_QUANTUM`` of
                   class 1 flips between 1,000 and 100 and, in a quarter of the writes,
                   that of class 2 between 300 and 150, with 0 to 7 idle APB cycles
                   between writes. Every run of one class between two frames of the
                   other is bounded, writes must land at every cycle offset within the
                   shortest frame after a first beat, and at least 40 runs of each
                   class must be measured
wdrr_empty\_       classes 1 and 2 at ``PRIO`` 6 with ``WDRR_QUANTUM`` of 21 and 34
rounds             bytes. Uplink u serves a random row of its own, which holds 159
                   frames of class 1 and 256 of class 2, all of 64 bytes, sent from
                   the ports in turn before a schedule starts from idle with one slot
                   of 2,400 ns (``GUARD_NS`` 100). ``circuit_ready`` comes 3 to 6
                   cycles after the boundary. Every window whose backlog exceeds it
                   must carry at least 95% of line rate with a tail of at most one
                   maximum frame, frames of the first window must leave in the order
                   of their rounds, and over every stretch of an uplink's frames in
                   which both classes had frames waiting the classes may differ by at
                   most 1 + L_A/Q_A + L_B/Q_B rounds. Also run with quanta 22/21 and
                   38/47, and at NUM_PORTS=4, NUM_DESTS=16, NUM_CELLS=4096 with
                   45/34 and 50/24, with frame counts given as plusargs
=================  =====================================================================

The judgement is made from the frames the testbench sent and saw leave. The
head of a class at the first beat of a frame is its oldest frame that had
arrived ``EnqueueAllowance`` (64) cycles before and had not started, which is
its VOQ order because one port feeds each class. The head meets the selection
rule if it would with the frame in progress, that is if max(t + 48, t + the
frame's wire time) plus the head's wire time is at most the deadline less
8 ns, t the frame's first beat. The specification states
weighted deficit round robin without a bound on its error, so the bound of
``prio_strict_wdrr`` (1.26 rounds here) is our own. It allows the round in
progress at the end of the window and a deficit of up to one frame in each
class. Both tests keep every end check of the schedule tests, and leave the
drain start and utilization unchecked, since other tests own them.

The drain-start tests judge a window by the measurement of the schedule tests
(a frame of the row that arrived 64 cycles before the ready and fits), check
that all eight first windows had such a frame, and keep every end check,
drain start included. They print, for every uplink, the ready cycle after the
boundary, the drain start and the class and length of the oldest head.

All four pass in both simulators. In ``prio_strict`` the first frames on
uplink 0 are six of class 7 and then six each of classes 6, 5 and 4, and none
of the 48 uplink frames of row 14 starts past a higher level that had a frame
fitting. In ``prio_strict_wdrr`` class 1 is served 15,488 bytes (7.74 rounds)
and class 2 41,796 bytes (6.97 rounds) in the window of 3,894 ns, both
backlogged to its end, 0.78 rounds apart against the bound of 1.26.
``drain_start_deficit`` has a drain start of at most 16 cycles over its eight
first windows, and ``drain_start_deficit_q1611`` at most 14 cycles in the
simulator and 15 in Verilator. Each run takes under 10,000 cycles.

``wdrr_small_quanta`` judges 24 gaps in both simulators, none over 26 cycles
and the largest 5 cycles, with no frame out of round order. Its 4-port run
``p4_c4k_wdrr_small_quanta.sim`` judges 12 gaps, the largest 1 cycle.

In ``wdrr_empty_rounds`` each class holds more frames than it can send in a
window at line rate by the share bound, so both classes stay backlogged
through a first window that runs at line rate. Its rounds are exact in the
first window because both deficits start at zero with every frame waiting,
so the k-th frame of a class goes in round ceil(bytes of its first k frames /
quantum). Every run passes, with no frame out of round order and the share
within its bound:

=================================  ===============  =================================
run                                busy windows     first window of an uplink
=================================  ===============  =================================
wdrr_empty_rounds (21/34)          108.8 to 109.3%  first beats 3 cycles apart
wdrr_empty_rounds_q22_21           108.9 to 109.1%  first beats 3 cycles apart
wdrr_empty_rounds_q38_47           108.7 to 109.3%  first beats 3 cycles apart
p4_c4k_wdrr_empty_rounds_q45_34    108.9 to 109.1%  first beats 3 cycles apart
p4_c4k_wdrr_empty_rounds_q50_24    108.4 to 109.1%  first beats 3 cycles apart
=================================  ===============  =================================

Before the selection kept needs, the same runs gave 57.2%, 44.0%, 86.7%,
79.4% and 83.0%. ``wdrr_empty_rounds`` gives the same figures in Verilator,
and each run takes about 4,500 to 6,000 cycles.

``pkt_empty_rounds`` moves the VOQs of two classes with quanta below their
frame (in two rows, by ``STARVE_NS`` of 300 ns) to the packet path and
measures its rate over the span in which both classes hold frames, from the
first beats of the frames that start in it. It must reach line rate less two
cycles for the edges of the span, and the byte shares must stay within the
round robin bound. The rates are 120.69% with 200-byte frames (quanta 117
and 66, and 40 and 59 at 4 ports) and 106.41%, 107.41% and 107.52% with
64-byte frames (20 and 59, and 40 and 59 and 57 and 54 at 4 ports). Before
the packet path kept needs they were 91.07%, 46.96%, 66.40%, 83.30% and
93.51%.

``pkt_one_row`` runs the same checks with one VOQ of each class, both in one
row and fed from the ports in turn, and with no register written but
``WDRR_QUANTUM`` before the ``STARVE_NS`` writes. The ``pkt_rows_*`` runs give
class 1 one row and class 2 three, or each class three rows, set by
``+pkt_rows1`` and ``+pkt_rows2``. The rows of class 2 then follow those of
class 1, so no row holds both classes, and each class sends its frames to its
rows in turn. The VOQ count that the checks expect is the sum of the rows.
Every run passes in the simulator, and ``pkt_one_row`` and ``pkt_rows_1_3``
also in Verilator with the same rates. The rows are given for class 1 and then
class 2, and the frame in bytes:

=======================  ====  =====  =======  =======  =======  =====
run                      rows  frame  quanta   rate     before   CPU-s
=======================  ====  =====  =======  =======  =======  =====
pkt_one_row              1, 1  128    128/128  142.08%  75.92%   16
pkt_one_row64            1, 1  64     64/86    107.39%  50.55%   15
p4_c4k_pkt_one_row128    1, 1  128    128/128  142.08%  75.97%   6
p4_c4k_pkt_one_row64     1, 1  64     64/82    107.35%  49.99%   7
pkt_rows_1_3             1, 3  128    128/128  142.08%  75.89%   15
pkt_rows_3_3_64          3, 3  64     64/64    107.52%  43.07%   14
p4_c4k_pkt_rows_3_3      3, 3  128    128/128  142.08%  75.93%   7
=======================  ====  =====  =======  =======  =======  =====

The rate column is the packet-path rate over the span in which both classes
hold frames, and the before column the same run on the code before the packet
path took the frame behind as the class's head. There the classes take turns
at about 15 cycles for two frames, whatever the rows. Now the first beats are
4 cycles apart with 128-byte frames and 3 cycles apart on average with 64-byte
frames. The rounds of the two classes stay at most 0.66 apart, and each run
takes 1,900 to 2,900 cycles.

The bound of ``wdrr_quantum_rewrite`` follows from the round robin rule. A
turn sends at most its deficit plus one quantum, and the deficit a turn leaves
is below the largest frame L. While the other class needs k turns to reach its
next frame (k = ceil(L / its smallest quantum), 1 if that quantum is at least
L), a run of one class is at most k x its largest quantum + L. The test allows
one frame more, and one turn more where the measure starts after the first
frame of a run because the other class had nothing waiting before. Quanta
count from 512 cycles before the previous frame of the other class, and that
class counts as waiting at a first beat if it holds a frame enqueued 512
cycles before and not yet started.

The class 2 quanta are kept below a frame, so that rounds occur in which
neither class can send and the uplink counts them while quanta are written.
With class 2 at or above a frame no round is empty and the test would not
reach that count. ``wdrr_quantum_rewrite`` is not in the CI run that the
other results come from. In ``make test-one`` runs it takes about 6,000
cycles and 10 to 15 s in the simulator, and seeds 1 to 4 and 69 measure no
run over its bound and a drain start of at most 4 cycles.

Ingress allocation and cell-log tests
-------------------------------------

These are listed in ``dv/tb/tests_ingress.txt``. The first two build the
case in which a few bank pairs hold every free cell. Six lossy ports each
start a 64-byte frame every 8 cycles, phased so that port p writes pair
p + 2, with frames of all six lossy classes to row p. No schedule runs, so
every circuit is closed, and the packet-path sink never takes a beat. A lone
64-byte frame of port 0 first gives the write lag that the phasing needs, and
its bank must lie in the pair that port 0 owns in its write cycle, taking t
as 0 in the first cycle after the reset period. The fill ends when
``FREE_CELLS`` has not fallen for 2 us. At ``ALPHA`` 4 each lossy port may
store about 4,068 cells, more than the 3,136 its pair keeps above
``LOSSY_FLOOR`` (480 a bank), so the lossy ports must also write pairs 0 and 1
as spares.

===========================  =================================================================
test                         stimulus and checks
===========================  =================================================================
ing_row15                    the fill, then port 6 sends lossless 65-byte frames of class 3 to
                             row 6 at line rate for 6 us with the MAC delay at 1 us, while
                             the lossy ports go on. Then the circuits open and everything
                             drains
ing_row15_all                the same fill, then every port sends lossless 65-byte frames of
                             both lossless classes to its own row at line rate for 6 us
ing_discard_err9184          every port at bus rate for 20 us with 9,184-byte errored frames,
                             all starting in the same cycle
ing_discard_over9248_apart   the same with 9,248-byte oversize frames, each port one cycle
                             after the one before
ing_discard_err65_apart      the same with 65-byte errored frames for 10 us
ing_parity_fill              port p starts a 1,230-byte lossy frame every 48 cycles from cycle
                             c + p, 86 frames of random lossy class and row, so every cell is
                             written while its port owns a pair of one parity. Then every port
                             sends lossless frames (80% of 65 bytes, the rest 64 to 200) of
                             classes 3 and 4 to random rows at line rate for 8 us, with the
                             MAC delay drawn from 0 to 1 us at each XOFF rise. Seeds 66 to 68
===========================  =================================================================

Both row-15 tests must lose no lossless frame and count no ``DROP_HEADROOM``.
Every early cell of a lossy port must land in its own pair, the spare-pair
writes of the fill (a write whose bank is not in the pair its port owns in
that cycle) must be more than zero, and every counter is checked after the
drain as in the admission tests. They print the spare-pair writes of the fill
and of the whole run.

The fill also checks the allocation rules cell by cell. Each lossy frame is
one cell, ready 3 cycles after its last beat (the lag of the lone frame), and
the free cells of every bank follow from the writes, since the fill frees
nothing. The checks are:

* a lossy cell written after its ready cycle must have had, in that cycle,
  both banks of its own pair at no more than ``LOSSY_FLOOR`` + 3 free cells,
  or at least 3 frame ends of its port stored and not yet enqueued (the
  specification allows 4, and one is given for the enqueue of the frame just
  written),
* in the ready cycle of a lossy cell whose own pair was at the floor, while a
  pair of the idle ports 6 and 7 had a bank more than 3 cells above the floor,
  some port must write a spare pair,
* no lossy cell, in the fill or while the lossless frames arrive, may be
  written to a bank that holds ``LOSSY_FLOOR`` or fewer free cells.

``ing_parity_fill`` writes every lossy cell while its port owns a pair of one
parity, so an ingress that kept each cell in that pair would leave that parity
at ``LOSSY_FLOOR`` and the other almost empty. The interface specification
says that a lossless frame within its headroom is not discarded with
``DROP_NOBUF`` because of lossy traffic, so the test requires ``DROP_NOBUF``
of zero and no lossless frame lost on every port, besides ``DROP_HEADROOM`` of
zero and the end checks of the admission tests. The drain runs on the default
schedule. The test prints the cells the fill wrote to each pair, the first
lossless frame lost, with ``FREE_CELLS`` at that time, and the lowest
``FREE_CELLS`` of the burst.

The discard tests run at the highest rate a port can discard at. The cell
that holds the last beat of an errored frame or a runt is not stored, so a
9,184-byte (287-beat) errored frame stores 143 cells in 287 cycles and a
9,248-byte (289-beat) oversize frame stores 144 in 289, both 0.498 cells a
cycle. No port can discard more than half a cell a cycle, because cells come
every second beat. The 65-byte errored frames store one cell in three cycles.
Each test checks that every refund comes exactly 384 cycles after its write,
that each port returns exactly as many cells as it wrote over the burst (its
refunds counted one delay later), and that ``FREE_CELLS`` reads NUM_CELLS
within 5 us of the last refund. Good frames then run on open circuits as in
the discard tests, and the refund check is repeated over the whole run, so an
enqueued frame whose cells were refunded would fail it.

These runs give:

==========================  ====  =======  ======  ======  ============================================
test                        in    passed   failed  cycles  figures
==========================  ====  =======  ======  ======  ============================================
ing_row15                   vl    448,598  0       55,597  3,904 spare-pair writes in the fill, no
                                                           lossless frame lost
ing_row15_all               vl    472,306  0       55,534  3,915 spare-pair writes in the fill, no
                                                           lossless frame lost
ing_discard_err9184         vl    24,780   0       14,392  4,781 cells a port in 9,600 cycles (0.4980 a
                                                           cycle), 38,896 refunds all on time
ing_discard_over9248_apart  vl    24,690   0       14,275  0.4927 to 0.4939 cells a cycle a port,
                                                           38,016 refunds all on time
ing_discard_err65_apart     both  24,585   0       9,445   0.3326 to 0.3330 cells a cycle a port,
                                                           12,815 refunds all on time
ing_parity_fill             both  220,460  0       21,039  seed 66, no lossless frame lost,
                                                           ``DROP_NOBUF`` 0 on every port, lowest
                                                           ``FREE_CELLS`` 6,543
ing_parity_fill_s67         both  220,889  0       21,039  seed 67, the same, lowest ``FREE_CELLS``
                                                           6,501
ing_parity_fill_s68         both  217,427  0       21,039  seed 68, the same, lowest ``FREE_CELLS``
                                                           6,854
==========================  ====  =======  ======  ======  ============================================

In both row-15 fills no lossy cell is needy (0 with an unused pair above the
floor), so the lending check has no cell to judge there, and the spare-pair
count is what shows the lending. Each fill writes 3,478 lossy cells later than
their ready cycle, 3,470 of them behind a passed low pair and none without a
hold-off. The fewest free cells a lossy write leaves in a bank is 482 in both.

In each run of ``ing_parity_fill`` the fill leaves 13,760 cells in use with no
lossy frame refused, and writes 2,016 to 2,018 cells to each odd pair and
1,366 to 1,511 to each even pair.

The oversize runs measure less than 144/289 because each port starts a cycle
after the one before and the burst ends inside a frame. ``FREE_CELLS`` reads
NUM_CELLS 5 cycles after the last refund was due in each discard run. In
``make test`` the row-15 runs take 42.9 and 44.3 s of wall time in Verilator
and the discard runs 8.3 to 12.1 s.

Stress tests
------------

The stress tests run the checks of every traffic test over a long random mix
of what the other tests do one at a time. They are listed in
``dv/tb/tests_stress.txt``. A run is a string of phases of 600 to 3,000 ns.
Each phase draws its own settings from the seed:

* frame lengths of 64, 65 or 9,216 bytes only, 64 to 256 bytes or 64 to 9,216
  bytes, with up to 60% of the frames turned into 64, 65 or 9,216-byte frames,
* every row, or one to four rows that all ports share, so that several ports
  and destinations meet in one VOQ,
* one class, or a random set of classes, lossless ones included, with the MAC
  contract (frames start for 1 us after XOFF),
* 0 to 30% errored, runt or oversize frames,
* the load of each port, 10 to 100% of line rate or off,
* the pattern of each sink (always ready, line rate, random ready, random
  stalls, or nearly stopped around each deadline on the uplinks),
* circuit faults: ``circuit_ready`` up to 3 us after the boundary, early
  loss, loss a set number of beats into a frame, downs before ready, second
  readies and ready with down,
* at most one table event: a schedule commit of one to six slots of 1,024 to
  6,000 ns (some written as 500) with random rows, invalid entries and
  duplicate rows, a remap commit with swapped rows and sometimes two
  destinations on one row, both at once, or a stop, after which a later phase
  starts a new table.

``STARVE_NS`` (half the classes, 1.5 to 8 us), ``PRIO``, ``WDRR_QUANTUM`` and
``HANDBACK_NS`` (300 to 1,024 ns) are drawn once after each reset. A new
commit is written only when none is pending, and with no schedule running a
remap commit and a schedule commit are written apart, because the remap then
applies at once and the schedule at its epoch. A schedule started from rest
gets an epoch 1.5 to 3 us ahead, longer than the handback lead.

Through the traffic a second process reads ``FREE_CELLS``, the port and
output counters (byte counters low then high), the global counters,
``STATUS``, ``COMMIT`` and ``ERR_STATUS`` at random times. Every read must
complete without wait states and without ``PSLVERR``, counters must never
decrease, ``FREE_CELLS`` must never exceed NUM_CELLS, ``ERR_STATUS.HEADROOM``
must stay clear, and bits outside the fields must read zero.
``s_axis_tready`` must be high in every cycle outside the reset period.

``stress_reset`` resets the block after a third to two thirds of its traffic,
with the ports still sending, checks ``FREE_CELLS``, ``STATUS`` and
``NUM_SLOTS_ACT``, draws the class registers again and runs a full second
part of ``+traffic_ns``.

After the traffic the testbench loads the default schedule with slots of
3 us and the identity remap in one commit, with circuits up 40 to 200 ns
after each boundary and every sink always ready, and drains. Then it makes
the checks of the schedule tests, the free-count bound of the line-rate tests
and these:

* ``DROP_ERROR``, ``DROP_RUNT`` and ``DROP_OVERSIZE`` of each port at most the
  frames of that kind it sent (a frame may be counted under an earlier
  reason),
* ``ERR_STATUS.HEADROOM`` clear at the end, and no lossless frame lost.

The drain must end within a bound, or the run counts as hung. In a window of
its row an uplink can use the slot less the guard, the latest ready (200 ns),
the drain start (25 cycles) and one maximum frame of tail, 1,909 ns with the
guard of 100 ns. We let it carry half of line rate over that time, well below
the 95% target, so that a rate shortfall alone is not taken for a hang. A row
then needs its backlog (the wire time of its eligible frames that have not
left) over 954 ns a window, plus one round of the schedule to reach its first
window. The slowest row sets the bound, and 5 us are added for the return of
the last cells and the polls of ``FREE_CELLS``.

The drain start, the utilization and the tail waste are printed but not
checked, because random sinks, late circuits and short slots leave them
without meaning. ``REWOUND`` is checked as in the schedule tests.

With no schedule running, a remap commit and a schedule commit written in one
``COMMIT`` write load their tables at different times, the remap in the cycle
after the write and the schedule at the start of its slot 0. ``COMMITS``
counts each cycle in which any table is loaded, so such a write counts two,
and the controller model does the same. The stress tests write both bits
together whenever they commit a table with no schedule running.

Every run prints the settings of each phase and each table it commits.
``+stress_watch=ADDR`` makes every read of the second process read ADDR
instead, with the same timing, and prints each change of its value. At the
end it prints every commit, every slot entry with its window and the frames
of its row, and every uplink frame that started without fitting its window.
The stimulus is the same as without it, so a failing seed can be traced.
``+stress_short_pct=N`` writes N% of the slots as 500 ns instead of 10%.

Stress runs
~~~~~~~~~~~

``dv/tb/tests_stress.txt`` holds one short seed for CI, ``stress_reset_s2``
with 6 us of traffic in each part. ``dv/tb/stress_seeds.txt`` holds the long
seeds, which ``make stress`` runs in the simulator outside CI, two at a time
(``STRESS_JOBS``). A run there is named ``stress.<name>.sim`` and leaves its
log and status in ``build/test`` as ``make test-one`` does, and the target
fails if any run fails.

The first row below is from ``make test``. The other rows are from an earlier
revision of the design and were not repeated.

=========================  =======  =======  ======  ======  ==============================
runs                       seeds    traffic  passed  failed  failures
=========================  =======  =======  ======  ======  ==============================
``stress_reset_s2`` (CI)   2        6 us     1       0       25,559 checks, 19,489 cycles,
                                                             72.8 CPU-s
``make stress``            101-135  30 us    34      1       seed 108, a frame started in a
                                                             short slot without fitting
``make stress``            136-141  60 us    5       1       seed 138, the same
listed, run one at a time  142-151  45 us    10      0
listed, run one at a time  152-171  30 us    19      1       seed 154, the same
listed, run two at a time  172-191  30 us    18      2       seeds 173 and 185, the same
``+stress_short_pct=50``   201-208  30 us    6       2       seeds 202 and 207, the same
=========================  =======  =======  ======  ======  ==============================

In ``make ci`` ``stress_reset_s2`` takes 57.6 s of wall time on the shared
machine. It runs 7 phases with 2 schedule commits, 1 remap commit and 1 reset,
and 257 frames leave the block. The runs with ``+stress_short_pct=50``, which
writes half the slots as 500 ns, are not in the list, except seed 207 with
8 us of traffic (``stress_short_s207``), the shortest case that failed.

Over the 91 runs of seeds 101 to 191 the stress tests made 13.6 million
checks over 2,119 phases, with 631 schedule commits, 304 remap commits, 41
stops, 45 resets in traffic and 134,689 register reads during traffic. 91,410
frames left the block, 744 of them truncated. No run lost or duplicated a
frame, reordered a flow, corrupted a byte or missed a counter, and every drain
ended, at most 38% into its bound (106.8 us the longest). The five failing
runs failed only the fit rule of the scoreboard, once or twice each. Nothing
in the stress runs pointed at a hang.

The fit failures came from frames dispatched before a late ``circuit_ready``
that no longer fitted after it. The drain returns such frames before the
ready and waits for a settled view before its next pick. With that drain
``make stress`` passed 91 or all of its 92 runs on later revisions, and seeds
104, 122 and 142 of ``stress_reset`` passed with ``REWOUND`` checked exactly
(``make build/test/run/stress.stress_reset_s<seed>.sim.status``). None of
these runs has been repeated on this revision.
