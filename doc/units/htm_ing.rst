htm_ing: ingress, bank allocation and free lists
================================================

``htm_ing`` takes one beat a cycle on every ingress port, cuts each frame into
64-byte cells, asks ``htm_adm`` whether each cell may be stored, picks a bank
and a free cell for it, writes it through ``htm_buf`` and hands a good frame
to ``htm_qm`` as cell links followed by an enqueue. Every port logs the cells
it stores, and a discarded frame's cells go back to the free lists from that
log. The unit also keeps the free lists of every bank, fed by the logs and by
the free ports of ``htm_rd``, and raises a refund to ``htm_adm`` for every
index it pushes. The behaviour at the ports is that of "Hartland-TM interface
specification", sections "Ingress ports" and "Admission and flow control".

Structure
---------

===============  ================================================================
module           contents
===============  ================================================================
htm_ing          ready, wiring, bank pop merge, write mask
htm_ing_port     one per port: cell FIFO, pair counter, admission, bank choice,
                 frame state, link queue, end queue, events
htm_ing_seg      beat register, byte count, drop checks on the beat, cell assembly
htm_ing_log      one per port: cell log RAM, ranges of discarded frames, reader,
                 output queue
htm_ing_free     output free queues, per-bank two-grant arbitration, return
                 queues, refund lanes, free count, pair occupancy status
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
#. A bank of the owned pair can take it, the queues have room and the cell log
   has room: the cell is stored and charged.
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
the pairs. Once those fill, 65-byte frames find a usable pair only every
other cycle and fall below line rate. To prevent this a pair is marked low
when its free cells are more than 1/8 below the average over pairs, and a
port passes a low pair while its cell FIFO holds fewer than ``SKIP_LEVEL``
(8) entries. The low marks and the within-pair preference are computed from
registered counts and are two cycles old, which only delays the steering.
The remaining FIFO depth covers the wait for a good pair, the holds and the
short bursts of a full cell followed by a short last cell.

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
cycle that ``htm_qm`` holds the link or enqueue ready low. The interface
specification lets frames of one VOQ from two ports leave in either order
only when their last beats are fewer than ``ORDER_WINDOW`` (8) cycles apart,
so the enqueue lag must stay between 3 and 10 cycles. The bound checker
asserts this (``a_enq_lag``). In the top-level runs listed under
Verification the lag was 3 to 5 cycles on every port.

Events
------

``ing_ev_drop`` carries one bit in the cycle after the frame's last entry is
handled, so one reason per discarded frame. ``ing_ev_rx_frame`` and
``ing_ev_rx_bytes`` pulse in the cycle after the enqueue transfers, and the
byte count is zero in other cycles.

Cell log
--------

Every cell a port stores is written, in order, into the port's cell log, an
``htm_ram_1r1w`` of ``LOG_DEPTH`` (512) entries of ``CELL_W`` bits. The write
comes from the registered write bus, one cycle after the decision, together
with a registered frame end (good or discarded, and the class). The log keeps
three pointers: the tail, the first entry of the frame in progress, and the
reader.

* The end of a good frame moves the frame pointer to the tail. Its entries
  are released without a read.
* The end of a discarded frame pushes the range ``{class, end, start}`` into
  the range queue (``RQ_DEPTH``, 8 entries) and moves the frame pointer too.
* The reader takes one range at a time and reads one entry a cycle while its
  output queue (4 entries) has room. The head of that queue is the log's
  free source.

The oldest live entry is the reader position, else the start of the next
range, else the frame pointer. The room flag that the decision sees is a
flop. It falls when fewer than 2 entries are free or more than 6 ranges wait,
because two more stores and one more discard can be decided before the flag
follows. So a discard always finds space in the range queue and no store
overwrites an entry that is still to be read.

Return path
-----------

The free sources are the ``NUM_OUTPUTS`` read-path outputs and the
``NUM_PORTS`` logs, 17 in the default build. Each output has a two-entry
queue. Its ready is a flop that is high while an entry is free, so
``ing_rd_free_ready`` falls only while frees wait for their bank. A log just
stops reading while its head waits. Every queue entry carries its bank as a
one-hot and the head is picked by the read pointer, so a grant moves only a
pointer and a count.

Each bank grants up to two sources a cycle, from flops only. The sources are
put in one order: the logs, starting from a rotating log position, then the
outputs, starting from a rotating output position. Lane 0 takes the first
requester in that order and lane 1 the last. So a waiting log always has lane
0 and a waiting output always has lane 1, and when only one kind waits it has
both. Both positions step every cycle, over ``NUM_PORTS`` and
``NUM_OUTPUTS`` values, and do not depend on the grants, to keep the grants
off the arbiter state. An output's grant then depends only on the outputs'
requests and on whether any log requests, which keeps the log arbitration off
the ready of the output queues. The grants load the bank's return queue, two
registered lanes, which the free list takes in the next cycle. In that cycle
refund lane s carries the port and class of the cell of source s, so
``REF_LANES`` is ``NUM_OUTPUTS + NUM_PORTS`` and a refund never comes before
its push.

The arbitration guarantees the following return rates:

* A bank with two or more waiting sources takes two cells a cycle.
* A log that no other log meets at its bank is taken in the cycle it waits,
  however many outputs wait there.
* A waiting log is granted within ``NUM_PORTS`` cycles (8), however many
  others wait for the same bank. So every log returns at least 1/8 of a cell a
  cycle, and one a cycle while no other log returns to its banks.
* A full output free queue has room again within ``NUM_OUTPUTS - 1`` cycles
  (8), so ``ing_rd_free_ready`` is never low for longer.

The bound checker asserts the last three (``a_log_alone_taken``,
``a_log_wait``, ``a_out_full_wait``).

We size the log from a maximum frame and the guaranteed rate. One maximum
frame in progress takes 144 entries, and 2 are kept for the room flag, so 366
entries are left for the cells of discarded frames. A port stores at most
half a cell a cycle of frames that it discards, because every cell but the
last of a frame takes two beats and a discarded frame never stores the cell of
its last beat. The outputs never slow a log, so only the other logs can hold
it below one cell a cycle. A bank is written at most once a cycle, so the logs
together never need more than the one cell a cycle that lane 0 gives them at
each bank over time. That bounds the logs as a group and not one log: a port
whose every cell met all the other logs at its bank would return only 1/8 of a
cell a cycle, and its spare entries would last 976 cycles. Only a port whose
log fills waits, and only its frames can then reach ``DROP_NOBUF``.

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
* Local sizes: ``CF_DEPTH`` 16, ``SKIP_LEVEL`` 8, ``NOBUF_LEVEL`` 15, link
  queue 8, end queue 4, ``LOG_DEPTH`` 512, ``RQ_DEPTH`` 8, log output queue
  4, head cache 8, output free queue 2. They are localparams
  of ``htm_ing``, ``htm_ing_port``, ``htm_ing_log``, ``htm_ing_flist`` and
  ``htm_ing_free``. The only shared constant is ``REF_LANES``.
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
* The return arbitration reads only flops: each source head carries its bank
  one-hot, the rotating positions do not depend on the grants, and the
  find-first is a prefix tree. An output's grant and the ready of its queue
  see the logs only through one OR of their requests at the bank.

Sums over ports and banks (free count, pair occupancy, averages) are
registered before use.

``make synth-unit UNIT=htm_ing`` with ``SYN_THREADS=1`` meets 2,083 ps at
the slow corner with 95.2 ps to spare, its worst path ending in the end queue
of a port. The worst path of the free path has 136.9 ps to spare and ends at
the RAM write pointer of a free list. The unit has 84,096 cells, 20,099 of
them flops, and 192 RAM macros. With one rotating position over all sources
the worst path of the unit ended in the count of an output free queue, with
52.2 ps to spare (``SYN_THREADS=2``). Before the cell logs it missed by
151 ps alone. The synthesis of the whole block (``make synth``) was not
rerun.
Verification
------------

The bound checker ``htm_ing_sva`` asserts:

=========================  ===========================================================
property                   meaning
=========================  ===========================================================
a_tready                   ``s_axis_tready`` equals the reset state
a_no_bank_conflict         no two ports write one bank in a cycle
a_wr_mask                  ``ing_bank_wr_mask`` is the decode of the writes
a_owned_pair               each write is to the pair ``(p + t) mod NUM_PAIRS``
a_charge_with_write        a charge comes with every write and only then
a_link_hold, a_enq_hold    payloads hold while valid waits for ready
a_enq_desc                 port field, enqueue length 64 to 9,216
a_one_at_a_time            a port offers one link or enqueue at a time
a_one_reason               at most one drop reason per port per cycle
a_cell_fifo_room           the cell FIFO never reaches ``CF_DEPTH`` entries
a_enq_lag                  an enqueue transfers at most 10 cycles after the last
                           beat of its frame
a_log_bound                a cell log never holds more than ``LOG_DEPTH`` entries
a_log_pop_valid,           a log is taken only while its head is valid, and the
a_log_ret_hold             head holds until it is taken
a_log_refund               a cell taken from a log is refunded in the next cycle
                           on the lane of its port, with its class
a_refund_with_push         as many refunds as free-list pushes in every cycle
a_log_alone_taken          a log that no other log meets at its bank is taken at once
a_log_wait                 a waiting log is taken within ``NUM_PORTS`` cycles
a_out_full_wait            ``ing_rd_free_ready`` is low for at most ``NUM_OUTPUTS - 1``
                           cycles in a row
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
``HTM_SVA_DEEP``. At the end of a run the checker prints each port's enqueue
lag range and the peak use of its cell log.

Free-list conservation proof
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make formal`` runs the bounded proof of ``formal/flist.sby`` on the
harness ``htm_formal_flist`` at 2 ports, 4 banks and 32 cells. The harness
holds two cell logs, the return path and the free lists. Its environment
stores cells by popping a free list that offers one, as the ports do, ends
frames as good or discarded at random, and frees the cells of good frames on
random output free ports that may be held off. It keeps the state of every
cell: on a free list, in the frame in progress of a port, in a port's log
after a discard, enqueued, offered on an output free port, or in the return
path. The checks are:

* a cell is handed out only while it is on a free list,
* an index is pushed only while its cell is in the return path,
* a log returns only cells of its own discarded frames,
* the refund lanes carry as many refunds as there are pushes, the log lanes
  with their own port,
* ``ing_free_count`` equals the cells on the lists, two cycles late,
* a bank that holds free cells offers one within 4 cycles, and while cells
  wait in the return path some index is pushed within 3 cycles,
* no log holds more than its depth.

Together these keep every cell in exactly one place: the logs, the return
queues or the free lists. The proof uses logs of 4 entries and range queues of
3, smaller than the shipped 512 and 8, so that a cell can go round once,
from pop through a discard and its return to the next pop, within the bound.
``make formal`` proves the checks to a depth of 12 cycles (``abc bmc3``),
which took 4 to 7 minutes on this machine. The proof is bounded, so it says
nothing about longer runs.

The same checks run as concurrent assertions in ``htm_formal_flist_sva``,
bound to the harness in the simulator testbench ``dv/unit/formal_flist``
(runs ``formal_flist.seed1``, ``seed2`` and ``p4``, the last at 4 ports, 16
banks and 4,096 cells), together with the three arbitration properties of the
table above. Two planted faults were each caught there: a log that also
returned the cells of good frames (``a_return_discarded``), and a free list
that dropped a pair of pushes when its cache was full (``a_avail_progress``).

``formal_flist.contend`` forces the contention that the top-level ports cannot
arrange, because the ingress picks the bank of every cell. At 4 ports, port 0
discards every frame and stores half its cells in bank 0, the other ports
store good frames in bank 0 only, and the outputs hold their frees for 200
cycles and then free only enqueued cells of bank 0 for 200. The run fails
unless log 0 meets two or more output frees at its bank in at least 1/40 of
the cycles. It met them in 415 of 8,000 cycles and never waited. With the
previous arbitration, one rotating position over all 13 sources, the same run
fails: log 0 waited 358 cycles, and ``a_log_alone_taken`` fires.

Top-level runs
~~~~~~~~~~~~~~

All runs below are in the simulator at the default build unless named
otherwise, with every bound checker on, and were run with ``make test-one``
on the final revision of the unit.

==============================  ======  ===================================================
run                             result  figures
==============================  ======  ===================================================
``top.smoke.sim``               pass
``top.errors.sim``              pass    enqueue lag 3 to 5 cycles, log peak 144 entries
``top.rate_line_errors.sim``    pass    no ``DROP_NOBUF`` on any port, enqueue rate 0.0226
                                        frames a cycle, equal to the frames offered
``top.rate_reclaim.sim``        pass    no ``DROP_NOBUF``, largest ``FREE_CELLS`` deficit 924
                                        cells, the last 380 back in 150 cycles (2.53 a
                                        cycle)
``top.disc_err9216_apart.sim``  pass    no ``DROP_NOBUF``, no cell held past its earliest
                                        return at 32 points of the second half of the
                                        burst, log peak 144 entries
``top.disc_err65_apart.sim``    pass    no ``DROP_NOBUF``, as above
``top.rate_line_mix.sim``       pass    no discard on any port
``top.mix65.sim``               pass    enqueue lag 3 to 4 cycles
``top.rate_bank.sim``           pass    enqueue lag 4 to 5 cycles
``formal_flist.seed1.sim``,     pass    harness with the concurrent checker, 22,000 to
``formal_flist.seed2.sim``              25,000 stores, returns and frees a run
``formal_flist.contend.sim``    pass    log 0 met two or more output frees at its bank in
                                        415 of 8,000 cycles and never waited
==============================  ======  ===================================================

These runs pass as well: ``top.csr_reset_traffic.sim`` and ``top.reset.sim``
(resets in traffic), ``top.random_init.sim``, ``top.mix64.sim``,
``top.rate_packet_bound.sim``, ``top.backlog.sim``, ``top.pfc.sim``,
``top.disc_lossy_lossless.sim``, and at 4 and 12 ports
``top.p4_c32k_errors.sim`` and ``top.p12_c4k_errors.sim``. The enqueue lag
and arbitration assertions did not fire in any of them. Of the Verilator runs
(``.vl``) only ``top.disc_err9216_same.vl`` and ``formal_flist.contend.vl``
were repeated, and both pass.

Before the cell logs, ``top.rate_line_errors`` counted 134 good frames in
``DROP_NOBUF`` and ``top.rate_reclaim`` returned cells at 0.988 a cycle.

Lint with Verilator ``-Wall`` is clean at the default build, and slang with
the bound checkers is clean at the default build and at 4, 12 and 16 ports.

Before the cell logs, a scratch testbench drove the unit alone against a model
of the specification's rules, with discards returned through the queue
manager. It is not part of the regression and was not rerun for the cell
logs. It showed the value of the bank balancing: with the balancing taken out
(fixed rotation, low bank first), 65-byte frames on every port over a buffer
held 60% full dropped 5,902 of 12,000 frames with ``DROP_NOBUF``, and none
with it.

Not done: no coverage measurement of the new modules, no unbounded proof, and
no test that makes the logs of all ports meet at one bank for long.
