Hartland-TM microarchitecture
=============================

The block runs on one clock near 480 MHz. Eight units sit under ``htm_top``,
which only connects them and holds the reset synchronizer. This note fixes the
boundaries between the units: every signal that crosses one, its timing and
the rules each side relies on. The notes in ``doc/units/`` describe what is
inside each unit.

::

   s_axis x P --> htm_ing --cells--> htm_buf --cell words--> htm_rd --> m_axis x P
                    |  ^               ^                      ^  |     pkt_axis
             charge |  | frees         | bank reads           |  | frees, events
                    v  |               |                      |  v
                  htm_adm          htm_qm <---dispatch--- htm_drain <-- circuit_ready/down
                    |              VOQs, links,   restore     ^
                    v              walkers                    |
                 pfc_xoff                                 htm_sched <-- timebase_ns
                                                              ^
                                     APB --> htm_csr ---------+ config, shadows, counters

Conventions
-----------

* Every unit has the parameters ``NUM_PORTS``, ``NUM_DESTS``, ``NUM_CELLS`` and
  ``NUM_BANKS`` and includes ``htm_defs.vh`` for the derived sizes and field
  layouts. Names used below (``CELL_W``, ``DESC_W``, ``META_W`` and so on) are
  the localparams of that file.
* ``O`` is ``NUM_OUTPUTS`` (uplinks 0 to P-1, packet path P), ``P`` is
  ``NUM_PORTS`` and ``B`` is ``NUM_BANKS``. Vectors over ports, outputs or
  banks pack index 0 in the low bits.
* ``clk`` and ``rst_n`` reach every unit. ``rst_n`` is the synchronized reset.
* A valid/ready pair transfers when both are high at a rising edge. Once valid
  is high, the payload holds until the transfer, unless a rule below says
  otherwise.
* Outputs named ``*_q`` inside units are flops. Every signal crossing a unit
  boundary is driven from a flop unless its row says *comb*.
* Signals named ``<unit>_ev_*`` are one-cycle event pulses counted by
  ``htm_csr``.

Formats
-------

A cell pointer is ``{bank, index}``, ``CELL_W`` bits, with the bank in the high
``BANK_W`` bits. A frame descriptor is ``{port, length, second, first}``:
the ingress port, the length in bytes, and the pointers of cells 1 and 0. For
a one-cell frame ``second`` is not defined.

A frame of n cells is held as two interleaved chains. The cell-link entry of
cell k holds the pointer of cell k+2, for k from 0 to n-3. The entries of the
last two cells are not written. A VOQ is held the same way, as two interleaved
frame chains: the frame-link entry of frame F, indexed by F's first cell, holds
the descriptor of the frame two behind F in its VOQ.

A cell read request carries ``{port, voq, seq, bytes, eop, sop}``: the ingress
port and VOQ of its frame, the output's dispatch sequence number of the frame,
the bytes in this cell (1 to 64), and whether it is the frame's first and last
cell. ``seq`` is assigned by ``htm_drain`` per output, incremented by one for
each dispatch, and wraps.

The threshold table is one bus of ``THR_BUS_W`` bits: per class
``{headroom, alpha, xon, xoff, lossless}``, then ``SHARED_FLOOR`` and
``MIN_SHARED``. The schedule table is ``NUM_SLOTS`` x ``SLOT_ENTRY_W`` bits,
slot s at ``[s*SLOT_ENTRY_W +: SLOT_ENTRY_W]`` as ``{entry[P-1], ...,
entry[0], duration}``, each entry ``{valid, destination}``. The remap table is
``NUM_DESTS`` x ``ROW_W`` bits.

htm_ing and htm_adm
-------------------

==========================  ===========  =========================================================
signal                      width        meaning
==========================  ===========  =========================================================
ing_adm_chg_valid           P            a cell of port p was stored this cycle, charge it
ing_adm_chg_class           P x 3        its class
ing_adm_chg_sop             P            it is the first cell of its frame
adm_ing_admit_sop           P x 8        a new frame of (p, c) may start storing
adm_ing_admit_cell          P x 8        a further cell of an admitted frame of (p, c) may be stored
adm_ing_lossless            8            active lossless flags
==========================  ===========  =========================================================

The admit vectors are registered status. They lag the charges by at most four
cycles. ``htm_adm`` keeps a margin of ``4 x NUM_PORTS`` cells in the shared
pool so that the lag never takes cells that belong to headroom. ``htm_ing``
samples ``adm_ing_admit_sop`` at a frame's first cell and ``adm_ing_admit_cell``
at each later cell, and discards the frame with the reason given by the class's
lossless flag.

htm_ing and htm_buf
-------------------

==========================  ===========  =========================================================
signal                      width        meaning
==========================  ===========  =========================================================
ing_buf_wr_valid            P            port p writes a cell this cycle
ing_buf_wr_cell             P x CELL_W   the cell's pointer
ing_buf_wr_data             P x 512      the cell's 64 bytes, byte 0 in bits [7:0]
ing_bank_wr_mask            B            banks named by a write this cycle (comb, decode of the two above)
rd_ing_bank_hold            B            a read reserves bank b, allocate no write there this cycle
==========================  ===========  =========================================================

In cycle t port p owns pair (p + t) mod (B / 2), where t is a free-running
counter that is zero in the first cycle after reset. Port p writes a bank of
its owned pair, or of one pair that another port owns and leaves unused in
cycle t and that is lent to p, never a pair that no port owns. No two ports
name one bank, or one pair, in a cycle.
``htm_buf`` registers the writes and performs them one cycle later. A bank
written in a cycle performs no read that cycle, so ``htm_rd`` issues no read to
a bank in ``ing_bank_wr_mask``.

htm_ing and htm_qm
------------------

==========================  ===========  =========================================================
signal                      width        meaning
==========================  ===========  =========================================================
ing_qm_link_valid           P            write cell-link entry ``link_cell`` with ``link_next``
ing_qm_link_cell            P x CELL_W
ing_qm_link_next            P x CELL_W
qm_ing_link_ready           P
ing_qm_enq_valid            P            enqueue a complete frame
ing_qm_enq_voq              P x VOQ_W
ing_qm_enq_desc             P x DESC_W
qm_ing_enq_ready            P
==========================  ===========  =========================================================

``htm_ing`` raises an enqueue only after every cell-link write of the frame has
transferred. A link read that ``htm_qm`` starts after a link write has
transferred returns the written value. Enqueues of one port transfer in the
order of the frames' last beats. A discarded frame never reaches ``htm_qm``:
its port returns its cells from its own cell log (below).

Frees
-----

Cells reach the free lists from two kinds of source: the outputs, for cells
that left on the wire or were cut, and the cell log of each port, for the
cells of a discarded frame. Every free list takes two pushes a cycle. One
lane belongs to the logs. A log is a fixed delay line, and a bank is written
at most once a cycle, so the cells that leave the logs in one cycle are in
different banks and never wait. The other lane takes one output free a cycle,
arbitrated among the outputs at each bank, and ``ing_rd_free_ready`` is never
low for more than ``NUM_OUTPUTS - 1`` cycles in a row. A cell's charge is
refunded by ``htm_adm`` in the cycle its index is pushed onto a free list,
never earlier, so cells awaiting return stay charged. A cell of a discarded
frame written in cycle w is pushed and refunded in cycle w + 384 on lane
``NUM_OUTPUTS + p`` of ``ing_adm_ref_*``, p being its port.

==========================  ====================  ====================================================
signal                      width                 meaning
==========================  ====================  ====================================================
rd_free_valid               O                     a cell of output o has left, free it
rd_free_cell                O x CELL_W
rd_free_port                O x PORT_W            ingress port and class of the cell's frame
rd_free_class               O x 3
ing_rd_free_ready           O                     the free is taken; may be low in any cycle
ing_adm_ref_valid           REF_LANES             a cell of (port, class) was pushed onto a free list
ing_adm_ref_port            REF_LANES x PORT_W
ing_adm_ref_class           REF_LANES x 3
ing_free_count              CNT_W                 indices on the free lists and never used
==========================  ====================  ====================================================

``REF_LANES`` is a localparam of ``htm_defs.vh``, one lane for each output
and one for each port's log.

``htm_csr`` drives ``csr_lossy_floor`` (16 bits), the ``LOSSY_FLOOR``
register, to ``htm_ing``.

htm_drain and htm_qm
--------------------

==========================  ===============  =====================================================
signal                      width            meaning
==========================  ===============  =====================================================
drn_qm_disp_valid           O                dequeue the head frame of ``disp_voq`` for output o
drn_qm_disp_voq             O x VOQ_W
drn_qm_disp_seq             O x SEQ_W        sequence number the frame gets on output o
qm_drn_disp_ready           O
qm_drn_disp_desc            O x DESC_W       the dequeued descriptor, valid in the transfer cycle
drn_qm_view_row             O x ROW_W        row whose heads output o wants to see
qm_drn_view_head_valid      O x 8            head frame of (row, c) exists
qm_drn_view_head_len        O x 8 x LEN_W    its length
qm_drn_view_head_ready      O x 8            the head's descriptor is held in the table, so its dispatch waits for no fetch
qm_drn_view_next_valid      O x 8            the frame behind the head and its length are known
qm_drn_view_next_len        O x 8 x LEN_W    its length
qm_nonempty                 NUM_VOQS         VOQ holds at least one frame
drn_qm_scan_voq             VOQ_W            starvation scan address
qm_drn_scan_stamp           STAMP_W          service stamp of that VOQ, one cycle later
drn_qm_rst_valid            1                restore a rewound frame at the head of ``rst_voq``
drn_qm_rst_voq              VOQ_W
drn_qm_rst_desc             DESC_W
qm_drn_rst_ready            1
drn_close_req               O                close output o, level until ``rd_close_ack``
drn_close_trunc             O                with ``close_req``: truncate the frame in progress (deadline)
qm_close_ack                O                walker of o has stopped, level while ``close_req``
==========================  ===============  =====================================================

The view of output o shows, in cycle t, the row that o named in cycle t-2,
with the VOQ table as it stood at the end of cycle t-2. ``qm_nonempty`` shows
the table at the end of cycle t-2 as well, except that a frame-link read
returning in cycle t-1 is already shown as ``next_valid`` and ``next_len``. A
dispatch of frame F in cycle d makes the frame behind it the head, ready if
its descriptor was held, and starts the frame-link read of the frame two
behind F. That read reaches the view as ``next_valid`` of the new head by
cycle d+4 when it waits at most one cycle behind other outputs' reads at its
frame-link bank. An uplink can then dispatch F+2 in cycle d+6, so one VOQ is
dispatched every third cycle, which carries 64-byte frames at line rate. In
the cycle after a dispatch of F the view holds the frame behind F whenever
the table did. ``htm_drain`` takes a VOQ again as soon as the view shows its
head ready, allowing for the two cycles of view lag after its own dispatch.
The service stamp is ``timebase_ns >> STAMP_SHIFT``,
truncated to ``STAMP_W`` bits, of the last dispatch from the VOQ or of its
change from empty to not empty, whichever is later.

``htm_drain`` keeps at most ``DISP_MAX`` frames per output dispatched and not
yet retired or rewound, so queues sized for that never overflow.

``htm_qm`` is two parts under one wrapper. ``htm_qm_table`` holds the VOQ
table and the frame-link RAM and does enqueue, dequeue, restore, the views and
the scan. ``htm_qm_walk`` holds the cell-link RAM and one cell walker per
output. For each accepted dispatch the table passes
``tbl_walk_valid``, ``tbl_walk_desc``, ``tbl_walk_voq`` and ``tbl_walk_seq``
of that output to the walker in the transfer cycle. The walker always takes
them, into a queue of ``DISP_MAX`` frames per output.

A dispatch is raised only for a VOQ that output o serves and that the view
shows not empty. Every output has a dispatch lane of its own. ``htm_qm``
accepts a dispatch of output o in the cycle it is raised, unless the previous
descriptor fetch of o is still waiting for its frame-link bank, and then
starts the walk of its cells. A dispatch raised in cycle t is accepted by
cycle t + ``NUM_OUTPUTS`` (9 cycles at 8 ports, 17 at 16), because reads go
ahead of writes at a frame-link bank and its read arbiter is a round robin
over the outputs. The fit check of ``htm_drain`` raises no dispatch later
than ``DISPATCH_NS`` + ``START_LAG_NS`` (56 ns) before the deadline, so a
dispatch in flight is accepted before the close at the deadline, which waits
for it. Enqueue and restore ready also
fall while a frame-link write queue is nearly full. Only output o touches the head of a VOQ
it serves, so two dispatches never meet on one VOQ.

A restore puts the frame in front of the VOQ's current head. ``htm_drain``
restores the rewound frames of one VOQ in the reverse of their dispatch order,
so the VOQ ends in the original order. It dispatches nothing from a VOQ with a
restore pending.

On ``drn_close_req`` the walker of o finishes the walk of the frame named by
``rd_qm_busy_seq`` if ``rd_qm_busy_valid`` is high and that frame is the one it
is walking, abandons every other walk, drops its dispatched frames that it had
not started, and then raises ``qm_close_ack``. A frame named by
``rd_qm_cut_seq`` while ``rd_qm_cut_valid`` is high is kept the same way.
These rules apply to the walking context only. The close never abandons the
tail context below or drops a cell from its queues, whether or not
``rd_qm_busy_valid`` and ``rd_qm_cut_valid`` are still high, and
``qm_close_ack`` does not wait for it.

htm_qm and htm_rd
-----------------

==========================  ===========  =========================================================
signal                      width        meaning
==========================  ===========  =========================================================
qm_rd_req_valid             O            cell read request of output o
qm_rd_req_cell              O x CELL_W
qm_rd_req_meta              O x META_W
rd_qm_req_ready             O
rd_qm_busy_valid            O            a frame is in progress at the egress of o
rd_qm_busy_seq              O x SEQ_W    its sequence number
qm_rd_first_valid           O            the first request of a frame on idle chains of o is
                                         offered in the next cycle (comb, from flops)
qm_rd_first_bank            O x BANK_W   bank of its cell
==========================  ===========  =========================================================

==========================  ===========  =========================================================
signal                      width        meaning
==========================  ===========  =========================================================
rd_qm_cut_valid             O            frame ``cut_seq`` of o was truncated, level until ``cut_ready``
rd_qm_cut_seq               O x SEQ_W
qm_rd_cut_ready             O            the walker took the cut (comb, from flops of both units)
qm_rd_tail_valid            O            a cell of a truncated frame, free it without a read
qm_rd_tail_cell             O x CELL_W
qm_rd_tail_port             O x PORT_W   ingress port and class of the cell's frame
qm_rd_tail_class            O x 3
rd_qm_tail_ready            O
==========================  ===========  =========================================================

Requests of one output arrive in frame order and, within a frame, in cell
order. ``qm_rd_first_valid`` is a hint for the bank hold only, and
``htm_rd`` needs nothing from it for correctness. A frame is *in progress* from the transfer of its first beat until its
last beat transfers, the truncating beat included.

Each walker has two walk contexts of the same form. One walks the frames in
dispatch order and raises the cell requests. The other, the tail context,
only frees. When a frame is truncated, ``htm_rd`` raises ``rd_qm_cut_valid``
with its sequence number and keeps taking and freeing the requests of that
frame. The walking context *holds* the cut frame while its walk state is that
frame or a chain queue head is one of its cells. Cells of a frame always sit
ahead of those of later frames in the queues, so a cut frame's queued cells
are found at the heads even after the walk has loaded the next frame. The
walker takes the cut in one of four ways:

* If the walking context does not hold the frame, the cut is taken at once.
* If the tail context has been idle since the previous cycle and no rest is
  parked (below), the two contexts swap roles in the transfer cycle, and nothing is loaded into the context
  handed over in that cycle. The tail context frees only cells whose sequence
  number is the cut frame's, and drops every other cell without a free. Those
  can only be the first cells of the next frame, queued behind the cut
  frame's, and the walk state of that frame is abandoned too. That frame has
  no first beat and is rewound by the close that follows every cut, so its
  cells stay allocated for the restore. The idle context takes the next
  dispatched frame in the following cycle, since no frame is loaded while a
  cut is pending.
* If the tail context is not free that way and the walk state is the cut
  frame, the rest of the frame is parked. The walking context stops sending that frame's
  cells until the head of its emit chain and, unless that head is the last
  cell, the head of the other chain are queued. It then pushes the rest as a
  frame of its own, with those two heads as its first and second cells and the
  number of cells left, into a queue of two parked rests. It abandons the walk
  and drops the queued cells of the frame without a free, and the cut is
  taken in the next cycle. The heads have not been freed, so their link
  entries still describe the rest of the frame.
* Otherwise the cut waits. If only the walk has moved on, at most four queued
  cells per chain and the request register remain, and they reach ``htm_rd``
  as requests and are freed there. If two rests are parked already, the
  walking context walks the whole frame this way. The cut is taken once the
  walking context holds no more of the frame.

The tail context loads the oldest parked rest once it has been idle for a
cycle, as it would a dispatched frame, and frees it. Both decisions look at
the tail context of the previous cycle so that the link grants stay off the
paths of the cut. After the transfer the walker loads no
request of the cut frame into its output register, so the only one that may
still arrive is the one held there. ``htm_rd`` frees the cut frame's cells that
reach it, from its reorder buffer and without a buffer read, and starts no
frame while any may still arrive.

The tail context has the link-read ports of its walker only in cycles in
which the walking context does not request them. A tail read that the bank
did not grant gives the port back as soon as the walking context asks, and a
granted one keeps it only for the cycle in which the bank reads the address.
A walking read therefore waits at most one cycle for a tail read. At the bank
a tail read still takes a turn of the round robin like any read.

Tail frees wait in a queue of two in ``htm_rd`` and go to the free queue of
the output in cycles with no free of a sent or buffered cell. They need the
same room as a beat load (five entries or fewer), so the free queue of eight
never overflows. Five entries, a free pushed in the cycle of a load and the
free of the loaded beat make seven at most.

A tail holds at most 143 cells and has no time bound in general, because a
stream of link writes to one bank holds off its reads there and
``ing_rd_free_ready`` may stay low. With the walking context idle and the free
queue drained, it frees about one cell in 1.5 cycles, since each chain takes a
link read every third cycle. While the next frame streams it gets a link read
only in the gaps of the walking context, and in the top-level tests a tail is
freed within 180 cycles. Slow tails do not hold the drain,
because later cuts park. Only a third cut on an output while one tail is
being freed and two rests are parked waits, and then its frame's remaining
cells are walked as requests before the next frame can start. Cells of a tail
stay charged until they are freed, as every cell awaiting return does.

htm_rd and htm_buf
------------------

==========================  ===========  =========================================================
signal                      width        meaning
==========================  ===========  =========================================================
rd_buf_rd_valid             B            read bank b
rd_buf_rd_index             B x INDEX_W
rd_buf_rd_out               B x OUT_W    output lane that takes the word
rd_buf_rd_tag               B x ROB_W    reorder-buffer slot
buf_rd_ret_valid            O            a word for output o
buf_rd_ret_tag              O x ROB_W
buf_rd_ret_data             O x 512
==========================  ===========  =========================================================

A write on ``ing_buf_wr_*`` reaches its bank ``BUF_WR_LAT`` (3) cycles later
and a read on ``rd_buf_rd_*`` reaches it in the next cycle, so ``htm_rd``
issues no read to a bank set in ``ing_bank_wr_mask`` of two cycles before. It
delays the mask in its own flops, and no path runs from the mask to the buffer
in one cycle. Data returns ``BUF_RD_LAT`` (5) cycles after the read is issued.
``htm_rd`` names each output in at most one read a cycle, because the read
crossbar has one 512-bit lane per output.

A write is fixed at allocation and never refused at its bank. The allocator
places no write in a bank while ``rd_ing_bank_hold`` of that bank is high,
and its write leaves on ``ing_buf_wr_*`` in the next cycle, so a hold seen in
cycle h frees the bank from h + 4. ``htm_rd`` raises the hold that far ahead
of the reads that must win the bank.

htm_rd and htm_drain
--------------------

==========================  ===========  =========================================================
signal                      width        meaning
==========================  ===========  =========================================================
drn_rd_start_ok             O            the frame ``start_ok_seq`` may transfer its first beat now
drn_rd_start_ok_seq         O x SEQ_W
rd_drn_start                O            first beat of frame ``start_seq`` transferred
rd_drn_start_seq            O x SEQ_W
rd_drn_retire               O            frame ``retire_seq`` has ended (last beat or truncating beat)
rd_drn_retire_seq           O x SEQ_W
rd_drn_stall                O            a frame is in progress and no beat transferred this cycle
rd_close_ack                O            close of o complete, level while ``close_req``
==========================  ===========  =========================================================

``htm_rd`` starts a frame only in a cycle where ``drn_rd_start_ok`` is high and
``drn_rd_start_ok_seq`` equals the frame's sequence number, and never while
``drn_close_req`` is high. On ``drn_close_req`` it keeps the frame in progress,
if any. With ``drn_close_trunc`` the next beat of that frame carries ``tlast``
and the error marker, and its remaining cells are freed in the background
(htm_qm and htm_rd). Without
it the frame finishes normally. ``drn_rd_down`` is ``circuit_down`` of an open
uplink, one cycle after the drain registers it. ``htm_rd`` truncates the frame
in progress of that output on it the same way and starts no frame until the
close that follows, while the drain drops ``drn_rd_start_ok`` at once. A beat
already offered stays offered, as the interface specification says. Every request and buffered cell of any other
frame of output o is dropped without a free. ``rd_close_ack`` rises when the
kept frame has ended, ``qm_close_ack`` is high, the reorder buffer of o is
empty, no read of output o is in flight and the free queue of o holds no free
other than tail frees. A truncated frame ends with its truncating beat, so the
close does not wait for its tail.

The frames of o that were dispatched and have no ``rd_drn_start`` by the ack
are the rewound ones. ``htm_drain`` restores them and counts them.

The start permission is the second fit check, made at the actual time of
the first beat.

The close at the deadline relies on a bounded delivery of a started frame's
cells, which holds by construction and is asserted in every run:

* A frame starts only when none of its reads waits in a bank queue, and its
  reads are queued only before it is the head frame of its output, so every
  read of the frame was issued before its first beat or is a direct read.
* A direct read is issued within ``DIRECT_WAIT`` = 2 x ``NUM_OUTPUTS`` +
  ``BUF_WR_LAT`` cycles (21 at the default build, 37 at 16 ports) of becoming
  its output's next read, and its word is in the reorder buffer
  ``BUF_RD_LAT`` cycles after the issue.
* A started frame's reads never wait behind the queued reads of frames that
  follow a head frame, which are all the reads that may wait without bound.

htm_sched, htm_drain and htm_adm
--------------------------------

``htm_sched`` keeps the active schedule and remap tables and the slot timer.
The per-VOQ path and fence state live in ``htm_drain``, next to the dispatch
lists that they depend on.

==========================  ===========  =========================================================
signal                      width        meaning
==========================  ===========  =========================================================
sched_drn_running           1            a schedule is running
sched_drn_boundary          1            pulse, this is a boundary cycle
sched_drn_cur_valid         P            uplink u serves a row in the current slot
sched_drn_cur_row           P x ROW_W    that row, after remap
sched_drn_cur_end           64           end of the current slot
sched_drn_cur_deadline      64           end minus guard
sched_drn_next_locked       1            the next slot below is final (commit decision taken)
sched_drn_next_valid        P            as ``cur_valid``, for the slot after the next boundary
sched_drn_next_row          P x ROW_W
sched_drn_next_start        64           time of the next boundary
sched_drn_next_deadline     64
sched_drn_hb_rows           NUM_DESTS        rows that an uplink serves in a slot that begins within the handback lead, until that slot ends
==========================  ===========  =========================================================

The commit decision for a boundary is taken the commit lead before it, the
larger of ``PRESELECT_NS`` and the handback lead. ``sched_drn_next_locked``
rises ``PRESELECT_NS`` before the boundary. From then on the ``next`` signals
describe the slot that will follow, from the new table if a commit applies.
``sched_drn_boundary`` pulses, and the ``cur`` signals change to the new slot,
in the cycle after the boundary cycle. ``htm_drain`` registers
``circuit_ready`` and ``circuit_down`` once before use, so an event sampled in
the boundary cycle meets the new slot. Duplicate rows are resolved in both
sets.

``htm_sched`` reads slot entries ahead by time, as many as cover the
handback lead (``HANDBACK_NS`` plus ``HB_MARGIN_NS`` of ``htm_defs.vh``), so
``sched_drn_hb_rows`` sets a row's bit at least that long before the boundary
of a slot in which an uplink serves it, however short the slots before it.
The packet path starts no new frame of a row whose bit is set.

``htm_sched`` pulses ``sched_thr_load`` in the
cycle a threshold commit is applied. ``htm_adm`` loads ``csr_thr_shadow`` into
its active table on that pulse and returns the active table as
``adm_thr_active``.

htm_csr
-------

``htm_csr`` owns the plain registers and the remap and threshold shadows and
drives them as buses. The units hold the active tables and return them for
readback. The schedule is different: both copies sit in one RAM inside
``htm_sched``, and ``htm_csr`` reaches the shadow copy through a narrow request
port (``csr_sch_*`` and ``sched_csr_*``, one 32-bit word an access), which may
hold an access, and so ``PREADY``, while ``htm_sched`` copies the new active
table into the shadow after a commit. No schedule table crosses the boundary.

==========================  ===========  =========================================================
signal                      width        meaning
==========================  ===========  =========================================================
csr_sch_rd                  1            read one word of the schedule now, data in the next cycle
csr_sch_addr                SLOT_W + 6   ``{active copy, slot, word}``, word 0 the duration and
                                         word 1 + u the entry of uplink u
csr_sch_wr                  1            merge ``wdata`` into the word read in the previous cycle
csr_sch_wdata               32           register word, as at offset +4u of the slot
csr_sch_strb                4            byte lanes of the write
sched_csr_rdata             32           the word read, valid in the cycle after ``csr_sch_rd``
sched_csr_busy              1            copy of the new active table into the shadow in progress
==========================  ===========  =========================================================

``htm_csr`` raises ``csr_sch_rd`` in the setup phase of every schedule access,
with the address taken from ``PADDR``, and drives ``PRDATA`` from
``sched_csr_rdata`` in the access phase. A register request always wins the
RAM read port. ``csr_sch_wr`` comes in the access phase of a
shadow write and may only follow a read of the same word that was issued
while ``sched_csr_busy`` was low. ``htm_csr`` holds a shadow access, and a
``COMMIT`` write, while ``sched_csr_busy`` is high, then reads the word
again and completes in the cycle after. ``sched_csr_busy`` rises in the
cycle after a boundary cycle that applies a schedule commit and falls no
later than ``SCHED_COPY_CYCLES`` - 2 cycles after that boundary cycle, so a
held access completes within ``SCHED_COPY_CYCLES``.

==========================  ====================  ===============================================
signal                      width                 meaning
==========================  ====================  ===============================================
csr_commit_pending          3                     {thresholds, remap, schedule} commits pending
sched_commit_done           3                     pulse, those commits were applied this cycle
csr_num_slots_shadow        7
csr_epoch_shadow            64
csr_guard_shadow            NS_W
csr_remap_shadow            NUM_DESTS x ROW_W
csr_thr_shadow              THR_BUS_W
csr_tpb                     24                    TIME_PER_BYTE
csr_overhead                8                     WIRE_OVERHEAD
csr_preselect_ns            16
csr_handback_ns             16
csr_prio                    8 x 3
csr_quantum                 8 x 16
csr_starve_ns               8 x NS_W
csr_pause_quanta            8 x 16
sched_act_num_slots         7
sched_act_epoch             64
sched_act_guard             NS_W
sched_act_remap             NUM_DESTS x ROW_W
adm_thr_active              THR_BUS_W
sched_running               1
sched_slot                  6
==========================  ====================  ===============================================

Events counted by ``htm_csr``:

==========================  ===========  =========================================================
signal                      width        meaning
==========================  ===========  =========================================================
ing_ev_rx_frame             P            a frame was enqueued
ing_ev_rx_bytes             P x LEN_W    its length
ing_ev_drop                 P x 8        a frame was discarded, one bit per reason (``DROP_*``)
adm_ev_xoff_rise            P            any XOFF bit of port p rose
rd_ev_tx_frame              O            a last beat transferred
rd_ev_tx_bytes              O x 6        bytes transferred this cycle, 0 to 32
rd_ev_trunc                 O            a frame ended with the error marker
drn_ev_rewind               O            a frame was restored unstarted
drn_ev_starved              1            a VOQ moved to the packet path
sched_ev_commit             1            commits were applied
sched_ev_dup_row            P            uplink u closed for this slot as a duplicate row
==========================  ===========  =========================================================
