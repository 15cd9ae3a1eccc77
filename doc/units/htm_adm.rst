htm_adm: admission and flow control
===================================

``htm_adm`` keeps the buffer use of every (ingress port, class), turns it into
the admit status that ``htm_ing`` samples, and drives the PFC outputs. The
rules are those of the interface specification, section "Admission and flow
control".

Structure
---------

One ``htm_adm_cnt`` instance per (port, class) holds a shared count and a
headroom count, both ``CNT_W`` bits, and the admit and XOFF flags of that
pair. Lossy classes use the same two counts. Their headroom count stays at
zero unless the class was lossless at an earlier load. The wrapper holds the
active threshold table, the shared pool, the total of shared charges and the
refund staging.

We keep one running total of shared charges instead of summing the
``NUM_PORTS`` x 8 shared counts, because a 128-input sum cannot be taken in
one cycle at 480 MHz.

Pipeline
--------

========  ==================================================================
cycle     work
========  ==================================================================
t         charge from ``ing_adm_chg_*`` picks shared or headroom from the
          flags of this cycle, counts update at the edge
t+1       shared total includes the charge
t+2       per-pair compares (shared >= ``XOFF_THR``, headroom < ``HEADROOM``,
          sum < ``XON_THR``), free-pool flags, ``free x 2^ALPHA`` per class
t+3       ``adm_ing_admit_sop``, ``adm_ing_admit_cell``, ``pfc_xoff``,
          ``pfc_quanta`` and ``adm_ev_xoff_rise`` change
========  ==================================================================

A charge in cycle t is reflected in the admit status from cycle t+3, so at
most three cycles of charges from every port are unaccounted. The margin of
4 x ``NUM_PORTS`` cells covers them. XOFF rises three cycles after the cell
write that crosses, well inside the eight allowed.

Refunds arrive on the ``REF_LANES`` refund lanes of ``htm_ing`` (17 in the
default build, one per free source) in the cycle the cell's index is pushed
onto a free list. A discarded frame's cells therefore stay charged until its
port's cell log has returned them, exactly 384 cycles after each was charged,
and the free pool never counts a cell that the free lists cannot hand out. A
port that discards every frame at bus rate holds at most 192 cells charged in
this way, so the lossy thresholds see a pool smaller by up to 192 cells a
port while it does. The lanes are registered (r1), counted per
pair (r2, a sum of up to ``REF_LANES`` match bits in a six-level tree) and
applied to the counts in the next cycle. The shared part of each refund is
then summed per port and over ports in two more stages before it leaves the
shared total. A late refund only makes the free pool look smaller, so it
never admits a cell that the rules refuse.

==========  =================================================================
cycle       where the refund is
==========  =================================================================
t           ``ing_adm_ref_*`` lane, the index is pushed in this cycle
t+1         registered lanes (r1)
t+2         per-pair refund count (r2), split into headroom and shared
t+3         headroom and shared counts, per-port sum of the shared part
t+4         sum over ports
t+5         shared total
t+6         free-pool flags and ``free x 2^ALPHA``
t+7         admit status
==========  =================================================================

So the admit status lags a charge by 3 cycles and a refund by 7 cycles, as
the interface specification states in "Admission and flow control".

The split of a refund between the two counts is on the longest path of the
unit. Each counter keeps a flag, registered with the headroom count, that its
bits above the refund width are zero, so the split compares only the low bits
of the headroom count with the refund.

The charges arrive late in the cycle, and synthesis turns a late select into
the carry input of a ripple adder. So each counter registers its charge beside
the counts and adds it back from flops in the next cycle (``shared_now``,
``head_now``), which keeps every compare on the same cycle as before. The
shared total takes the refunds off first and adds the charges as a short low
sum that selects between the upper bits and the upper bits plus one.

Rules as built
--------------

* The lossy SOP test is ``16 x count < free_eff << ALPHA``, exact for every
  ALPHA from 0 to 15. ``free_eff`` is the free shared pool, or zero below the
  margin.
* A lossless cell is charged to shared when XOFF is low, the shared count is
  below ``XOFF_THR`` and ``free_eff`` is above zero, otherwise to headroom.
  The charge goes to headroom even when the headroom count has reached
  ``HEADROOM``, because the cell is already stored.
* A refund takes the headroom count first. Several refunds to one pair in one
  cycle are split at once.
* XOFF uses ``free_eff`` for the floor test, so a pool inside the margin counts
  as below ``SHARED_FLOOR``. Rise has priority over release.

Threshold loads
---------------

``sched_thr_load`` loads ``csr_thr_shadow`` into the active table, which
``adm_thr_active`` returns from the next cycle. The shared pool of a table
depends on the lossless flags and headroom of every class, so it is worked
out from the active table in four stages of one add each (pairs, quads, sum,
times ``NUM_PORTS``). Five cycles after the load, admission takes up the
class fields of the table and its pool in the same cycle. A second load
within those five cycles restarts the wait, so a table that is replaced at
once never reaches admission. ``adm_ing_lossless`` follows the table in use.

The counts see the new lossless flags one cycle after the switch, together
with the compares against the new thresholds, so no cycle mixes two tables.

The lossy floor is not applied here. ``htm_ing`` refuses a lossy cell a bank
at or near ``LOSSY_FLOOR`` and ends its frame with ``DROP_LOSSY_SOP`` or
``DROP_LOSSY_MID``, which ``htm_adm`` never sees, because the cell is not
charged.

Known limits
------------

* When a MAC ignores XOFF, a headroom count can pass ``HEADROOM`` by up to
  three cells, the cells that ``htm_ing`` stores on the lagging status.
* A load that lowers the shared pool below the cells already in it refuses
  new shared charges until enough cells are freed. Counts are never moved
  between shared and headroom.
* ``ing_adm_chg_sop`` is not used, because every cell is charged alike.
* The per-pair refund count grows with ``REF_LANES``. At 16 ports it sums 33
  lanes, which the six-level tree covers. Larger builds would need a wider
  tree.

Verification
------------

Timing and the refund lanes
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth-unit UNIT=htm_adm`` with ``SYN_THREADS=2`` meets 2,083 ps at the
slow corner with 35.9 ps to spare, its worst path running from
``ing_adm_chg_class`` into the shared total. The unit has 34,068 cells,
6,487 of them flops. Before the charge registers and the carry-select it
missed by 194 ps, on the same path.

With the refund lanes and the timing changes in place these top-level runs
pass in the simulator (``make test-one``): ``top.adm_refuse``,
``top.adm_zero_loss``, ``top.adm_thr_commit``, ``top.adm_alpha``,
``top.adm_lossy_full``, ``top.adm_xon_release``, ``top.adm_sweep4_refuse``,
``top.adm_sweep4_xon``, ``top.adm_sweep4_zero_loss``,
``top.adm_sweep16_refuse`` and ``top.adm_sweep16_zero_loss``, all on the
final revision. The scratch testbench described below was not rerun for the
refund lanes.

The bound checker ``htm_adm_sva`` covers reset values, the load of the active
table and the switch that follows it, the lossless flags, the shared total,
quanta against XOFF and the XOFF event. The scratch testbench drives the unit alone against a
transaction-level model of the rules. Waves of charges, of refunds (several
to one pair in a cycle, ready low at random) or of random threshold loads are
each followed by ten quiet cycles, after which every count, admit bit, XOFF,
quanta, active table and XOFF event is compared. A final stream phase charges
every cycle on the lagging status, as the ingress would, and checks that the
shared cells never pass the shared pool.

==========================================  =========  ===========================
build                                       tool       result
==========================================  =========  ===========================
8 ports, 4,096 cells, seeds 1 to 3          simulator  pass, 1.9 M checks each
8 ports, 4,096 cells, seed 8                Verilator  pass, 1.9 M checks
16 ports, 128 dests, 4,096 cells, seed 5    simulator  pass, 3.5 M checks
8 ports, 32,768 cells, seed 6               simulator  pass, 1.2 M checks
5 ports, 4,096 cells, seed 7                simulator  pass, 1.3 M checks
==========================================  =========  ===========================

Assertions were on in every run. About a third of the loads are preceded by
a random table that the second load replaces within two cycles. Planted
faults (refund order, margin, release without the headroom test, lossless
flag, free-pool compare, SOP compare, quanta gating) were each caught. The
stream phase saw a headroom overrun of up to three cells, as stated above.
In the top-level PFC test (seed 1) XOFF of port 0 class 3 rose once its
shared count had reached ``XOFF_THR`` (1,024), by which time one more cell
had gone to headroom, and fell once the sum was below ``XON_THR``.
