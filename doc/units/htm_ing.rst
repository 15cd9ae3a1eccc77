htm_ing: ingress, bank allocation and free lists
================================================

``htm_ing`` takes one beat a cycle on every ingress port, cuts each frame into
64-byte cells, asks ``htm_adm`` whether each cell may be stored, picks a bank
and a free cell for it, writes it through ``htm_buf`` and hands a good frame
to ``htm_qm`` as cell links followed by an enqueue. Every port passes the
cells it stores through a fixed delay line, its cell log, and a discarded
frame's cells go back to the free lists as they leave it. The unit also keeps
the free lists of every bank, fed by the logs and by the free ports of
``htm_rd``, and raises a refund to ``htm_adm`` for every index it pushes. The behaviour at the ports is that of "Hartland-TM interface
specification", sections "Ingress ports" and "Admission and flow control".

Structure
---------

===============  ================================================================
module           contents
===============  ================================================================
htm_ing          ready, wiring, bank pop merge, write mask
htm_ing_port     one per port: cell FIFO, pair counter, admission, bank choice,
                 lossy floor, frame state and age, link queue, end queue, events
htm_ing_seg      beat register, byte count, drop checks on the beat, cell assembly
htm_ing_spare    spare-pair match over all ports
htm_ing_log      one per port: delay line RAM and frame outcome RAM
htm_ing_free     output free queues, per-bank push lanes and output arbitration,
                 refund lanes, free count, pair occupancy, lossy floor flags
htm_ing_flist    one per bank: never-used counter, returned indices two to a
                 RAM word, odd index register, head cache
===============  ================================================================

``s_axis_tready`` is the synchronized reset itself, so it is low through the
reset period and high from the first cycle after it.

Per-port pipeline
-----------------

========  ==================================================================
cycle     work
========  ==================================================================
b         beat register
b+1       byte count, drop checks, cell or marker pushed into the cell FIFO
b+2       entry reaches the head register (earliest)
a         allocation decision on the head: store, drop or wait
a+1       ``ing_buf_wr_*`` and ``ing_adm_chg_*`` for the stored cell, link
          and end entries in their queues
========  ==================================================================

A cell is complete on the second beat of a pair or on ``tlast``. The class
and destination are kept from the first beat and the error bit is taken from
the ``tlast`` beat. Frames are counted in beats, because every beat but the
last carries 32 bytes: a frame is oversize when a beat arrives with 288 beats
already taken, and a runt when ``tlast`` comes on beat 0, or on beat 1 with
``tkeep[31]`` low.

The seg stage pushes one entry per beat at most. A data entry carries the
cell, its byte count and its position in the frame. A marker entry carries no
data and ends the frame early with ``DROP_DEST`` (on the first beat) or
``DROP_OVERSIZE`` (on beat 288). The rest of such a frame is swallowed until
``tlast``. The cell holding byte 9,217 is never offered for storage.

Cell FIFO
---------

The cell FIFO holds up to 15 of its ``CF_DEPTH`` (16) slots. The 512-bit
data sits in an ``htm_ram_1r1w`` and the metadata (about 25 bits) in flops.
Every beat writes its cell candidate into the data slot at the write
pointer, the metadata slot is written in every cycle, and only a real push
moves the pointer. That slot is never a live entry, so the write enables do
not wait for the checks of the seg stage. The RAM is read at the head slot
every cycle, so the word of a cell popped in cycle a is on the RAM output,
which drives ``ing_buf_wr_data``, in cycle a+1. The control bits of the head
entry (first, last, store, late) have a register of its own, loaded from the
slot behind it or from the push, together with one-hot selects of the admit
bit it will sample. The other fields are read from the head's slot, which
stays live until the pop. The level register takes a pop one cycle late, and
its users subtract that pop from flops.

Allocation decision
-------------------

Each cycle the head entry is handled in this order:

#. The frame is already being dropped: the entry is dropped. On the last
   entry the frame ends.
#. A marker: the frame ends with the marker's reason.
#. The admit bit (``adm_ing_admit_sop`` for the first cell, ``adm_ing_admit_cell``
   otherwise) is low: the frame is dropped with ``DROP_HEADROOM`` if the class
   is lossless, otherwise ``DROP_LOSSY_SOP`` or ``DROP_LOSSY_MID``.
#. The last cell of a frame with the error bit or a runt: the frame ends with
   ``DROP_ERROR``, else ``DROP_RUNT``. The cell is not stored.
#. A lossy cell whose open pairs (below) have no bank above the lossy floor:
   the frame is dropped with ``DROP_LOSSY_SOP`` or ``DROP_LOSSY_MID``.
#. A bank of an open pair can take it and the queues have room: the cell is
   stored and charged.
#. The FIFO holds ``NOBUF_LEVEL`` (15) entries or more: the frame is dropped
   with ``DROP_NOBUF``.
#. Otherwise the entry waits.

Entries reach this stage in beat order, so the reason counted is the first to
occur in the frame, and within one beat the order is that of the
specification's table. Above ``NOBUF_LEVEL`` every head is resolved in its
cycle, and the seg stage adds at most one entry a cycle, so the FIFO never
overflows and ``tready`` never needs to fall.

The end queue entry of a frame is reserved when its first cell is stored, so
the end of a frame never waits. The link queue (8 entries) is checked for
each cell that writes a link.

Bank choice
-----------

The write bus is registered, so the choice made in cycle a is for pair
``(p + a + 1) mod NUM_PAIRS``, the pair port p owns in cycle a+1. Each port
keeps its own pair counter, reset to ``p + 1``, to avoid one counter fanning
out to every port. A bank of
the pair qualifies if its free list can pop and it is not in
``rd_ing_bank_hold``. When both qualify the one with more free cells is
taken.

A fixed rotation alone can let a periodic traffic pattern fill half the
pairs. A 1,230-byte frame every 48 cycles writes cells at one parity of t,
and with the ports' start phases aligned every port writes the same half of
the pairs. The spare pairs and the low pairs passed over (both below) spread
such patterns. The FIFO depth covers the holds and the short bursts of a full
cell followed by a short last cell.

Spare pairs
-----------

The rotation alone ties a port's write rate to where the free cells are. Six
lossy ports that each send a 64-byte frame every 8 cycles, phased so that
each lands in its own pair among pairs 2 to 7, fill those pairs, and a
lossless port then owns a usable pair in 2 cycles of 8. It writes 0.25 cells a
cycle against 0.61 arriving, and its cell FIFO overflows with its headroom
unused. So a port that cannot use its own pair borrows one that its owner
leaves unused.

``htm_ing_spare`` decides, in cycle a-1, the loans for the decisions of cycle
a. It works from registered status of cycle a-2, so it adds no path to the
decision:

* idle: the port's cell FIFO is empty and neither a push nor a beat is on its
  way, so no entry can reach the head by cycle a. Busy is the rest, so a cell
  whose last beat arrives in cycle a-2 can already ask for a pair,
* lossy: the class of the oldest entry is lossy,
* shallow: the cell FIFO holds fewer than ``SKIP_LEVEL`` (8) entries, and the
  frame in progress has been open for fewer than ``PASS_AGE`` (256) cycles,
* per bank: the free list can pop and the bank is not held, and the bank is
  above the lossy floor; per pair: the pair is low (below).

A port passes its pair over when it is busy and shallow and its pair of cycle
a is low. A port is needy when it is busy and its pair of cycle a has no bank
it may use, or when that pair is low and the port is shallow. A pair is spare
when its owner is idle or passes it over. Every needy port asks for every
spare pair with a bank it may use, and a port needy only because its pair is
low asks only for pairs that are not low. Each spare pair grants one of the
ports that ask, and each port accepts one of its grants, each from a
round-robin pointer, the pair's kept per owner and the port's own. Both
pointers move one past the other side of an accepted grant, as in one pass of
iSLIP. A pointer that moved with time only would alias with periodic traffic:
with six ports that send a cell every 8 cycles, a rotation over 8 positions
served the same two ports every time. The result is registered:
``port_closed`` tells the owner that its pair is lent or passed over for
cycle a, and ``port_borrow_oh`` and ``port_borrow_pair`` give the borrower
the pair.

In cycle a a port uses its own pair unless it is closed, or the borrowed pair
when its own cannot take the cell. Both are checked against the current free
lists and holds, so a loan made on old status only costs the pair for that
cycle. A closed pair is never written by its owner and only one port borrows
it, so a bank still takes at most one write a cycle. Pairs that no port owns
(fewer ports than pairs) are never lent, so they still serve reads only.

The low marks steer cells towards the emptier pairs. A pair is low when its
free cells are more than 1/8 below the average over pairs. The marks and the
within-pair preference are computed from registered counts and are two cycles
old, which only delays the steering.

Low pairs passed over
---------------------

With every port busy no owner is idle and nothing is lent, so the rotation
alone decides where cells go. Take a lossy fill of 1,230-byte frames, one
every 48 cycles, with port p starting in cycle p. Every port writes at the
same parity of pairs, and that parity ends at the lossy floor while the
other holds about four times as many free cells. Lossless 65-byte frames at
line rate on every port then take cells from both parities at the same rate,
the low parity runs out of free cells first, and from then each port stores
a cell only in the cycles it owns a pair of the other parity. That is half a
cell a cycle against the 0.61 that arrive, so the cell FIFO overflows while
the port is still within its headroom.

A busy port whose pair is low therefore passes it over while it is shallow,
and the cell waits for a pair that is not low. The pair passed over is spare
and can be lent to a port that cannot use its own. At 0.61 cells a cycle a
port stores about half a cell a cycle in the pairs that are not low, its FIFO
deepens to ``SKIP_LEVEL``, and it stores the rest in its own pair whatever
its mark. The low pairs take fewer cells than the others until they are
within 1/8 of the average again, for lossy and lossless cells alike.

Notes on the rule:

* A cell can now wait while its own pair could take it, but only while the
  FIFO is shallow. The shallow bit is two cycles old and the FIFO takes one
  entry a cycle, so a port that passes its pair over holds at most
  ``SKIP_LEVEL`` + 1 entries, far from ``NOBUF_LEVEL``. Above that level the
  port stores as it did before the rule.
* The pair with the most free cells is never low, and a port owns it once in
  every ``NUM_PAIRS`` cycles, so without holds a cell waits at most
  ``NUM_PAIRS`` - 1 cycles for a pair that is not low. The last seven cells
  of a frame could add up to 105 cycles at 16 pairs, so a frame open for
  ``PASS_AGE`` cycles passes nothing over and its last cells keep the margin
  to the age limit.
* A lossy cell whose pair is passed over has no open pair and waits rather
  than ending its frame at the floor.
* Pass and loan reach the port as one flop, ``port_closed``. The earlier
  rule, which passed a low pair in the decision only when a borrowed pair
  could take the cell, is gone, and with it the FIFO level and the borrowed
  pair's banks from the term that selects the owned pair.

In the case above after the fill, the free shared pool holds about 11,500
cells and falls below ``SHARED_FLOOR`` after about 2,300 cycles of the burst
(4.9 cells a cycle). With the low parity passed over, the other pairs take
about one cell a cycle each and the low ones about a quarter. Even from a
fill as uneven as before the rule (960 and 3,800 free cells a pair), a pair
then holds about 1,500 or 440 free cells when XOFF rises and 1,000 or 330
after the 480 cycles a MAC may go on sending.

Lossy floor
-----------

Lossy cells never take a bank's last ``LOSSY_FLOOR`` free cells
(``csr_lossy_floor``, 480 at reset in the default build). ``htm_ing_free``
keeps a flag per bank, registered from the bank's free count and the floor
plus a margin of 2. The head's lossy flag is registered too, so it follows a
change of the lossless flags one cycle late. The count takes pops a cycle late and the flag adds a
register, so up to three pops are not yet seen when a lossy cell takes the
bank, and the margin covers them. A lossy head counts a bank as usable only
while its flag is set.

The open pairs of a head are its own pair, unless it is closed, and the
borrowed pair. A lossy cell whose open pairs have no bank above the floor
ends its frame with ``DROP_LOSSY_SOP`` or ``DROP_LOSSY_MID``, as if the
shared pool were empty. A port with no open pair waits instead.

Links and frame end
-------------------

The stored cell k of a frame, for k of 2 or more, pushes the link
``(cell k-2, cell k)`` into the link queue, so the two chains of
"Hartland-TM microarchitecture", section "Formats", are written in cell
order. The end of a good frame pushes one entry into the end queue, an
enqueue with ``{port, length, second, first}`` and ``{row, class}``. A
discarded frame has no entry and sends nothing to ``htm_qm``.

Each end entry records how many links had been pushed when it was written.
The end queue head is offered only when that many links have transferred,
and while it waits no further link is offered. Links and enqueues of a port
therefore leave in the order they were made, one a cycle, and the enqueues in
the order of the frames' last beats.

The link and end queues are ``htm_fifo`` instances with ``WRITE_AHEAD`` set. They write the
free slot at the write pointer in every cycle and move the pointer on a push,
so the decision drives no storage enable.

Enqueue lag
-----------

A good frame's enqueue transfers 3 cycles after its last beat at the earliest:
beat register, cell FIFO, decision, end queue. Each cell that waits ahead of
the last one, and each link still queued, adds a cycle, and so does every
cycle that ``htm_qm`` holds the link or enqueue ready low. A cell can wait
for a bank for as long as the cell FIFO is below ``NOBUF_LEVEL``, so the lag
has no bound that holds under every bank occupancy. The interface
specification therefore keeps no order between frames of one VOQ from
different ports. The bound checker prints the lag range of every port. In the
top-level runs listed under Verification it was 3 to 5 cycles.

Frame age
---------

The cell log needs the outcome of a frame before its first cell leaves the
log. So a frame that has stored cells and is still open ``LOG_DELAY`` - 8
(376) cycles after its first cell was written is dropped with
``DROP_NOBUF``: ``fr_expire_q`` rises, the frame is marked dropped, and its
outcome goes to the log. The rest of the frame is skipped as for any drop. A
9,216-byte frame at one beat a cycle stores its last cell about 286 cycles
after its first, so this happens only when ``tvalid`` falls for long inside a
frame, or a cell waits for long.

Events
------

``ing_ev_drop`` carries one bit in the cycle after the frame's last entry is
handled, so one reason per discarded frame. ``ing_ev_rx_frame`` and
``ing_ev_rx_bytes`` pulse in the cycle after the enqueue transfers, and the
byte count is zero in other cycles.

Cell log
--------

Every cell a port stores enters its cell log, a delay line of
``LOG_DELAY`` - 1 (383) slots in an ``htm_ram_1r1w``. Slot s is written in
every cycle, with the cell, its class and whether it is the first cell of its
frame, or with an empty entry. The slot that will be written next is read at
the same time, so an entry leaves the RAM exactly 383 cycles after its write.
The RAM holds no reset state, so nothing leaves until the line has been
written round once after reset.

The outcome of a frame, discarded or not, is written into a second RAM of one
bit a slot, at the slot of the frame's first cell, one cycle after the
decision that ends the frame (the enqueue, the first drop, or the age limit).
It is read with the first cell and held in a flop for the later cells of the
frame, which follow it in the line.

A cell of a discarded frame is pushed onto its bank's free list on lane 0 in
the cycle after it leaves the RAM, and refunded on the lane of its port in the
same cycle, ``LOG_DELAY`` (384) cycles after its write. A cell of a good frame
leaves the line unused. A bank takes at most one write a cycle, so the cells
that leave the logs in one cycle are in different banks and lane 0 never
needs arbitration. Every log returns exactly as fast as its port wrote. The
cells of a discarded frame stay charged until they are back, so the free pool
seen by admission never counts a cell the free lists cannot hand out. A port
that discards every frame at bus rate holds up to 192 cells in its log.

Return path
-----------

Output frees use lane 1. Each output has a two-entry queue. Its ready is a
flop that is high while an entry is free, so ``ing_rd_free_ready`` falls only
while frees wait for their bank. Every queue entry carries its bank as a
one-hot and the head is picked by the read pointer, so a grant moves only a
pointer and a count. Each bank grants one output a cycle, the first that
requests from a position that steps every cycle over ``NUM_OUTPUTS`` values,
so the grants do not feed back into the arbiter. A full output free queue has
room again within ``NUM_OUTPUTS - 1`` cycles (8).

The grants and the log returns load two registered lanes per bank, which the
free list takes in the next cycle. In that cycle refund lane o carries the
port and class of the cell of output o, and lane ``NUM_OUTPUTS + p`` the cell
of the log of port p, so ``REF_LANES`` is ``NUM_OUTPUTS + NUM_PORTS`` and a
refund never comes before its push.

Free lists
----------

A bank's free list takes two pushes and one pop a cycle and never refuses a
push, which is what lets the return queue be two registers. Pops come from an
eight-entry head cache, or from the counter of never-used indices while the
cache is empty. Pushes go straight into the cache while it has room, keeping
two entries for a RAM word in flight, and a waiting odd index goes with them.
Otherwise two pushes are written as one RAM word, one push is paired with the
odd index, or it becomes the odd index. The single-port RAM holds
``BANK_DEPTH / 2`` words of two indices. A pair write goes first. A refill
reads one word when the cache holds 2 entries or fewer, a word in flight
included, so a pop in every cycle never empties the cache. Reset clears the
counters only, and the RAM is never read at a word that was not written
since. The never-used counter steps one cycle after its pop, so no adder
follows the pop.

``ing_free_count`` adds the pushes and subtracts the pops of the previous
cycle, so it lags them by two cycles. It is ``NUM_CELLS`` after reset. Cells
in the return path are not counted yet, because they are still charged. The
per-bank count behind the pair balance takes pops a cycle late.

Parameters and limits
---------------------

* The unit needs ``NUM_PORTS`` at most ``NUM_BANKS / 2``, which the derived
  ``NUM_BANKS`` of ``htm_top`` always gives. With more ports two ports would
  own one pair.
* Local sizes: ``CF_DEPTH`` 16, ``SKIP_LEVEL`` 8, ``NOBUF_LEVEL`` 15,
  ``PASS_AGE`` 256, link queue 8, end queue 4, ``LOG_DELAY`` 384, head cache
  8, output free queue 2.
  They are localparams of ``htm_ing``, ``htm_ing_port``, ``htm_ing_flist``
  and ``htm_ing_free``. The shared constants are ``REF_LANES`` and
  ``RST_LOSSY_FLOOR``.
* A port that ``htm_qm`` holds off for long fills its queues and then drops
  frames with ``DROP_NOBUF``, counted, rather than stalling the port.
* Bytes of a cell past the end of the frame are not defined.

Timing
------

The long paths start at the admit and hold inputs, which the unit synthesis
gives 40% of the cycle as a budget, and run through the decision into the
bank pop and the free list of the chosen bank. They are kept short in these
ways:

* The admit bits are selected by one-hot flops loaded with the head entry,
  and the hold bits by a one-hot copy of the owned pair.
* ``cf_pop`` is written with the admit and bank terms last.
* Counts that a late pop or store would step (cell FIFO level, frame bytes,
  head cache count, free count, RAM word count) take it from a flop in the
  next cycle, or have both steps ready before it. Synthesis otherwise turns a
  late select into the carry input of a ripple adder.
* The link and end queues and the cell FIFO metadata write their free slot in
  every cycle, so no decision or beat flag drives a storage enable.
* The output arbitration reads only flops: each queue head carries its bank
  one-hot, the rotating position does not depend on the grants, and the
  find-first is a prefix tree. The log lane is an OR of the log exits, which
  come from RAM outputs.
* The spare-pair match reads only registered status and is registered itself,
  so the decision sees a loan as three flops. A pass joins the OR of the
  accepted grants in front of the closed flop, as an early input. The
  borrowed pair adds one select level to the bank choice in front of the pop.
* The shallow bit that decides a pass is formed from the FIFO level and the
  frame age two cycles ahead, so the decision sees no level compare.

Sums over ports and banks (free count, pair occupancy, averages) are
registered before use.

``make synth-unit UNIT=htm_ing`` with ``SYN_THREADS=2`` meets 2,083 ps at the
slow corner with 10.7 ps to spare, its worst path ending in the count of a
port's link queue. The free path has 88.1 ps to spare and the spare-pair match
69.2 ps. The unit has 84,196 cells, 20,753 of them flops. Two paths needed
changes on the way. The lossless flags of ``htm_adm`` come late, and through
the lossy test of the head, the bank choice and the borrowed pair they missed
by 177.7 ps into the end queue, so the head's lossy flag is now a register.
The age limit first took the decision's close terms and missed by 190.8 ps,
so it is now set from flops and cancelled by ``fr_open_q``. Before the spare
pairs, the lossy floor and the delay-line logs the unit had 95.2 ps to spare
(``SYN_THREADS=1``). The synthesis of the whole block (``make synth``) was not
rerun. These figures are from the RTL before the low pairs were passed over,
and the unit has not been synthesized since.

Verification
------------

The bound checker ``htm_ing_sva`` asserts:

=========================  ===========================================================
property                   meaning
=========================  ===========================================================
a_tready                   ``s_axis_tready`` equals the reset state
a_no_bank_conflict         no two ports write one bank in a cycle
a_wr_mask                  ``ing_bank_wr_mask`` is the decode of the writes
a_pair_once                no two ports write one pair in a cycle
a_pair_owned               every pair written is owned by a port in that cycle
a_charge_with_write        a charge comes with every write and only then
a_closed_unused            a port does not write its owned pair in the cycle after
                           the match closed it (lent or passed over)
a_link_hold, a_enq_hold    payloads hold while valid waits for ready
a_enq_desc                 port field, enqueue length 64 to 9,216
a_one_at_a_time            a port offers one link or enqueue at a time
a_log_delay                a log refund comes exactly ``LOG_DELAY`` cycles after the
                           write of the same cell by the same port, with its class
a_log_push                 a cell leaving a log is pushed on lane 0 of its bank
a_one_reason               at most one drop reason per port per cycle
a_cell_fifo_room           the cell FIFO never reaches ``CF_DEPTH`` entries
a_out_full_wait            ``ing_rd_free_ready`` is low for at most ``NUM_OUTPUTS - 1``
                           cycles in a row
a_refund_with_push         as many refunds as free-list pushes in every cycle
a_free_hold                the output free ports hold their payload
a_list_no_overflow,        the RAM of a free list never holds more than
a_list_no_underflow        ``BANK_DEPTH / 2`` words and is never read empty
a_pop_available            a bank is popped only when it can pop
a_free_count_max           ``ing_free_count`` never exceeds ``NUM_CELLS``
a_free_count_reset         it is ``NUM_CELLS`` after reset
a_no_double_free           (deep) a cell is not freed while free, by an output or a log
a_alloc_free_cell          (deep) a write uses a free cell
=========================  ===========================================================

The deep properties keep a shadow bit per cell and are built with
``HTM_SVA_DEEP``. At the end of a run the checker prints, for each port, the
enqueue lag range, the spare-pair writes, the log returns and the cycles in
which it passed its pair over.

Free-list conservation proof
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make formal`` runs the bounded proof of ``formal/flist.sby`` on the
harness ``htm_formal_flist`` at 2 ports, 4 banks and 32 cells. The harness
holds two cell logs with delay lines of 4 slots, the spare-pair match, the
push lanes and the free lists. Its environment stores cells by popping a
free list that offers one, in the owned pair when it is not closed or in the
pair lent to the port, as the ports do. The match gets free busy, idle,
lossy and shallow status, low marks, holds and floor flags, so every loan
and pass it can make is tried. The
environment ends frames as good or discarded at random, discards a frame
still open 3 cycles before its first cell would leave the log, as the ports
do for their age limit, and frees the cells of good frames on random output
free ports that may be held off. It keeps the state and the age of every
cell: on a free list, in the frame in progress of a port, in a port's log
after a discard, enqueued, offered on an output free port, or in the return
path. The checks are:

* no two ports pop one bank in a cycle,
* a cell is handed out only while it is on a free list,
* an index is pushed only while its cell is in the return path,
* a log returns only cells of its own discarded frames, each exactly 4 cycles
  after its write, and no discarded cell stays in a log past that,
* the refund lanes carry as many refunds as there are pushes, the log lanes
  with their own port and in the cycle after the cell leaves the log,
* ``ing_free_count`` equals the cells on the lists, two cycles late,
* a bank that holds free cells offers one within 4 cycles, and while cells
  wait in the return path some index is pushed within 3 cycles.

Together these keep every cell in exactly one place. ``make formal`` proves
the checks to a depth of 10 cycles (``abc bmc3``), in 120.7 CPU-s on the
present revision (187.6 to 243.3 CPU-s in earlier runs). A cell
handed out in the first cycle after reset is discarded, leaves its log and is
back on its free list within that depth. The proof is bounded, so it says
nothing about longer runs.

The same checks run as concurrent assertions in ``htm_formal_flist_sva``,
bound to the harness in the simulator testbench ``dv/unit/formal_flist``
(runs ``formal_flist.seed1``, ``seed2`` and ``p4``, the last at 4 ports, 16
banks and 4,096 cells). ``formal_flist.contend`` makes output frees meet the
returns of one log at its bank: port 0 discards every frame, the others
store good frames, and the outputs hold their frees for 200 cycles and then
free enqueued cells of the bank that log 0 returns to a few cycles later. It
fails unless log 0 meets two or more output frees at its bank in at least
1/100 of the cycles. It met them in 121 of 8,000 cycles. The bound was 1/40
while the run tested the return arbitration, which is gone. Before loans were
limited to idle owners the same run gave 201 meetings. We did not look into
the difference.

Top-level runs
~~~~~~~~~~~~~~

All runs below are in the simulator at the default build unless named
otherwise, with every bound checker on, on the present revision of the unit.
They were run with ``make test-one``, and those listed for Verilator only
with the simulator's command of the test flow and the same arguments.

======================================  ======  ===============================================
run                                     result  figures
======================================  ======  ===============================================
``top.smoke.sim``                       pass
``top.errors.sim``                      pass    enqueue lag 3 to 5 cycles, 318 to 599 log
                                                returns a port
``top.mix65.sim``                       pass    enqueue lag 3 to 5 cycles
``top.ing_parity_fill.sim``             pass    seeds 66 to 70: no lossless loss, no
                                                ``DROP_NOBUF``, no lossy frame refused in the
                                                fill, 891 to 1,069 passes a port, lowest
                                                ``FREE_CELLS`` 6,308 to 6,854
``top.disc_lossy_lossless.sim``         pass    no lossless loss, 0 to 40 spare-pair writes a
                                                port, lowest ``FREE_CELLS`` 6,833
``top.disc_error_port.sim``             pass    8,082 log returns on port 0
``top.ing_row15.sim``                   fail    no lossless loss, 3,904 spare-pair writes in
                                                the fill, 3,470 lossy cells of the fill
                                                written after their cycle with their own pair
                                                above the floor (below)
``top.ing_row15_all.sim``               fail    no lossless loss, 3,915 spare-pair writes,
                                                the same 3,470 cells
``top.ing_discard_err9184.sim``         pass    38,896 refunds, each exactly 384 cycles after
                                                its write, return rate 3.9842 cells a cycle,
                                                equal to the write rate
``top.ing_discard_over9248_apart``      pass    38,016 refunds exactly on time, 3.9471 cells a
                                                cycle both ways
``top.ing_discard_err65_apart.sim``     pass    12,815 refunds exactly on time, 2.6624 cells a
                                                cycle both ways
``top.rate_line_errors.sim``            pass    no ``DROP_NOBUF`` on any port
``top.rate_reclaim.sim``                pass    largest ``FREE_CELLS`` deficit 1,293 cells, the
                                                last 899 back in 384 cycles
``formal_flist.contend.sim``            pass    log 0 met two or more output frees at its bank
                                                in 112 of 8,000 cycles
======================================  ======  ===============================================

Before the low pairs were passed over, ``top.ing_parity_fill`` lost 382, 352
and 334 lossless frames on seeds 66 to 68, all with ``DROP_NOBUF``, the first
about 1,920 cycles into the burst with more than 10,500 cells free. The fill
then wrote 209 to 276 cells to each even pair and 3,068 to 3,135 to each odd
one. With the rule the fill writes 1,366 to 1,511 and 2,016 to 2,018.

The two ``ing_row15`` runs fail only the testbench's check of the earlier wait
rule, under which a cell never waited while its own pair could take it. In
the fill of those runs pairs 2 to 7 are low, and the lossy ports pass them
over while pairs 0 and 1 hold more. Every other check of both runs passes.

These runs pass as well: ``top.mix64``, ``top.reset``, ``top.sweep_errors``,
``top.csr_reset_traffic``, ``top.p4_c32k_errors``, ``top.p12_c4k_errors``,
``top.rate_bank``, ``top.rate_bank65``, ``top.rate_line_mix``, ``top.pfc``,
``top.backlog``, ``top.regs``, ``top.random_init``, every ``top.adm_*`` run,
every ``top.disc_*`` run, ``top.ing_parity_fill`` at 4 ports with 4,096 and
32,768 cells and at 12 and 16 ports (seed 66), and ``formal_flist.seed1``,
``seed2`` and ``p4``, all in the simulator. ``top.p12_c4k_backpressure``
still fails as before, with the same frame discarded for headroom. No
Verilator run (``.vl``) was repeated.

Lint with Verilator ``-Wall`` is clean at the default build and at 4, 12 and
16 ports, and slang is clean at the same builds, with the bound checkers at
each of them, and on the testbench and the unit testbench ``formal_flist``.

Not done: no coverage measurement of the new modules, no unbounded proof, no
synthesis of the unit since the low pairs were passed over and none of the
whole block.
