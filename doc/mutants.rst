Mutation testing
================

We measure the tests by planting faults in the RTL and checking that a test
fails. Each fault is one changed line, kept in the mutant table
``dv/mutants.tsv``. The rows are deliberate test bugs. A fault is only ever
applied to a copy of ``rtl/``, under ``build/mutants/`` for a test run and
under ``build/mutants/proofs/`` for a proof, never to the RTL itself, and no
switch in the design turns one on.

The table
---------

=========  ==================================================================
column     meaning
=========  ==================================================================
id         ``m01`` onwards, never reused for another fault
file       RTL file of the fault
line       line of the old text where the row was last placed
class      ``control`` or ``data``
operator   fault operator, from the list below
old text   the line as it reads in the RTL, without its indentation
new text   the line with the fault
test       run name as in ``make test`` (``qm.seed1.sim``, ``top.regs.sim``)
fate       empty, ``equivalent:`` with the argument of the row's proof,
           ``waived:`` with the reason, or ``gone:`` with the evidence that
           the logic of the line left the design
=========  ==================================================================

The flow looks for the old text at its line first and then at the nearest
line that reads the same, so a row survives edits elsewhere in its file. Its
line number is brought up to date when we touch the table.

The first 30 rows were drawn from commit ``b6beac1`` and committed before any
run. Eight rows, m31 to m38, were drawn with the word ``hartland-two`` and
committed with the test we named for each before they were run. The header of
that draw first named commit ``2cb22de``, which is not in the history. The
same eight rows come out of a draw at ``5700d27``, the commit they were added
to, and the header now names it. Neither draw picked a line of ``htm_buf``,
so m39 and m40 were drawn from its file alone at commit ``6bc581f`` with the
word ``hartland-buf``. The table holds 39 rows, and every unit has rows.

How rows change
---------------

A row is never redrawn, and its fault is never rewritten to lose a survivor.
When a rework replaces the drawn line, the row moves to the line that now does
the same job (the same condition of the same action, the same reset of the
same register), with the same operator applied to the first match, and keeps
its id. Where no line does that job any more, the row stays with the fate
``gone:`` and the evidence. The changes below are all the table has seen
besides line numbers.

* Rows m03, m10, m13, m16, m17, m19 and m28 once left the table because their
  lines were gone. That rule is dropped, and six of them are back (table
  below). m19 stays out. It faulted the difference between the timebase and
  the handback target in the drain, which left with the handback rows when the
  schedule took them over. The handback point is now an alarm of the schedule
  whose timer serves every alarm, so a fault there would be a different fault.
* The old and new text of m17 and m28 were once rewritten to follow renamed
  lines (commit ``c49412c``) and restored two commits later (``f54782f``),
  before the rows left. No other row's text, class or operator has changed.
* Rows that moved to another file with the same text: m29 and m35 to
  ``htm_csr_regs.v`` when the register block was split, m37 to
  ``htm_sched_ahead.v`` when the schedule was split. m23 moved from the walker
  to the abandon branch of ``htm_qm_walk_ctx.v``, which took over the walk
  state. m25 has the fate ``gone:``, because the tree search of the row round
  robin replaced the loop whose default it faulted.
* Tests changed: m06, m12, m17 and m20 because their first test failed without
  a fault, m16, m24 and m27 after they were killed, to tests that judge those
  counters, and m21 and m32 after they survived their first test
  (``top.regs.sim``, which never checks a cleared counter or a shadow written
  while its commit is pending). m10 and m28 came back with
  ``top.csr_counter_clear.sim`` and ``top.mix65.sim`` in place of
  ``top.uniform.sim``, which the simulator does not run.
* For a time m23 and m25 were reported as line gone and not counted, while
  their fates said equivalent and no proof of them ran in CI. The proofs of m10,
  m25, m28 and m29 by the open equivalence tool were never committed, and the
  miter of m23 was deleted when its line moved. Every proof of a row now has a
  file in ``formal/mutants/`` and runs in CI.

====  ==========================================  ==========================================  =======
id    drawn as                                    now                                         outcome
====  ==========================================  ==========================================  =======
m03   ``htm_qm_entry.v`` 125, the fetch return    ``htm_qm_entry.v`` 93, the ready flag of    killed
      taken with ``&&`` of return, next valid     the next descriptor, which became two
      and not full                                wires in the rework of the fetch return
m10   ``htm_csr_cnt.v`` 338, zero extension of    ``htm_csr_cnt.v`` 353, the same carry       proved
      the counter carry                           into ``hold_carry_s1`` after the load
                                                  was split
m13   ``htm_csr_tbl.v`` 108, write merge of       ``htm_sched_tbl.v`` 188, the same select    killed
      word ``gw + 1``                             after the shadow moved into the RAM of
                                                  the schedule table
m16   ``htm_adm_cnt.v`` 86, reset of ``head_q``   ``htm_adm_cnt.v`` 99, realigned             killed
m17   ``htm_ing_free.v`` 184, OR of the bank      ``htm_ing_free.v`` 277, renamed to          killed
      grants                                      ``granted`` when only outputs took grants
m23   ``htm_qm_walker.v`` 243, abandon branch     ``htm_qm_walk_ctx.v`` 256, same branch      proved
m28   ``htm_ing_free.v`` 217, zero extension      ``htm_ing_free.v`` 336, now                 proved
      of the pop sum                              ``PUSH_SUM_W`` bits wide
====  ==========================================  ==========================================  =======

Drawing
-------

``scripts/mutants.py draw`` reads every ``.v`` file of ``rtl/ing``,
``rtl/adm``, ``rtl/buf``, ``rtl/qm``, ``rtl/rd``, ``rtl/sched``,
``rtl/drain`` and ``rtl/csr`` at the given commit. A line is a candidate when
at least one operator applies to its code. Comments, declarations without an
assignment, ``for`` headers and lines that name ``rst_n`` are skipped. A
fault in a loop header breaks elaboration, and an inverted reset fails every
test, so neither tells us anything about the tests.

A candidate is control logic when it holds ``if``, ``case``, ``?``, a
comparison, ``&&`` or ``||``, or a name with ``_state``, ``_valid`` or
``_ready``. Everything else is data. At ``b6beac1`` there were 623 control
and 707 data candidates. ``shuf -n 15`` picks the lines of each class, and
``shuf -n 1`` picks one operator among those that apply to the line. The
first match in the line is replaced. ``--units buf,rd`` restricts a later
draw to the files of those units, and the draw refuses a word that an earlier
draw used.

Every ``shuf`` call reads its randomness from a fixed file
(``--random-source``): the SHA-256 digests of ``hartland0``,
``hartland1`` and so on, 1 MiB in all. The draw is therefore the same on every
machine with GNU coreutils ``shuf`` (we used 9.7).

=================  ===================
operator           change
=================  ===================
eq_to_ne           ``==`` to ``!=``
ne_to_eq           ``!=`` to ``==``
and_to_or          ``&&`` to ``||``
or_to_and          ``||`` to ``&&``
lt_to_le           ``<`` to ``<=``
gt_to_ge           ``>`` to ``>=``
add_to_sub         ``+`` to ``-``
sub_to_add         ``-`` to ``+``
one_to_zero        ``1'b1`` to ``1'b0``
zero_to_one        ``1'b0`` to ``1'b1``
drop_not           ``!`` removed
bitand_to_bitor    ``&`` to ``|``
bitor_to_bitand    ``|`` to ``&``
=================  ===================

The script writes each row with a default test, the unit's own testbench or
else ``top.uniform.sim``. Before the table was committed we read each drawn
line and named the test most likely to fail on it, for example
``top.regs.sim`` for a reset value or an address decode of the register
block and ``top.pfc.sim`` for the XOFF release.

Running
-------

``make mutants`` runs every proof in ``formal/mutants/``, then
``make mutants-report``, which runs ``scripts/mutants.py run`` with one job
per CPU and then ``scripts/mutants.py report``. In ``make ci`` the proofs run
in the first pool of jobs beside the tests, and the mutant step is
``make mutants-report``.

#. Every test named in the table runs once without a fault, or its result
   from the last ``make test`` is taken when that is newer than every source.
   A row whose test fails there is reported as not run, because its test
   cannot judge it.
#. Each row gets its own copy of ``rtl/``. The old text is looked up at its
   line, or else at the nearest line that reads the same. If it is found
   nowhere, the row is reported as line gone.
#. The copy must elaborate in slang with ``htm_top`` as top, otherwise the
   row is reported as no build.
#. The row's test runs in the simulator through ``make test-one`` and ends at
   its first error.

A mutant is killed when its test fails at run time: a failed check of a
scoreboard or checker, a failed assertion, or the cycle watchdog of the
testbench. A compile error or a crash is never a kill, and neither is the
wall-clock limit of a test (``TEST_TIMEOUT``, 900 s in CI) unless a check had
already failed before it.

The report prints every row and one line of counts: rows, killed, proved
equivalent, waived, on the known-issues list, survived without a fate, logic
gone and not counted. The step fails unless every row of a unit in CI is
killed, or proved equivalent by a proof that passed in the same run, or one
of at most two waived rows, or line gone with the fate ``gone:``, or listed in
the known issues with a bullet that starts with ``mutant`` and its id. It also
fails when a proof file did not pass, a row has no result, or a row did not
build. ``scripts/mutants.py run m12 m17`` runs some rows only and merges them
into the last results, and ``scripts/mutants.py report`` prints the results and
the verdict again. Results go to ``build/mutants/results.tsv``.

Units in CI
-----------

A unit's rows gate the target from the change in which its own tests first
pass. The list is ``dv/mutants_ci.txt``. Units without a testbench of their
own count the top-level tests that judge their rows.

=====  =====  ===============================================================
unit   in CI  reason
=====  =====  ===============================================================
qm     yes    every run of its testbench passes
rd     yes    every run of its testbench passes
drain  yes    its testbench (drain with the scheduler) passes
ing    yes    ``mix64`` and ``mix65``, which judge its rows, pass
adm    yes    ``adm_xon_release``, which judges its rows, passes
csr    yes    ``regs``, ``commit``, ``csr_counter_clear`` and
              ``sched_handback``, which judge its rows, pass
buf    yes    ``rd.seed1``, which judges its rows, passes
sched  yes    ``commit`` and ``regs``, which judge its rows, pass
=====  =====  ===============================================================

Results
-------

``make mutants`` ran in a full ``.ci/run`` on a clean clone, with the test
results of that run as baselines, and every proof ran in the first pool of
jobs. The report printed ``39 rows, 39 run: 31 killed, 6 proved equivalent,
1 waived, 0 on the known-issues list, 0 survived without a fate, 1 with their
logic gone, 0 not counted``.

====  =====  ===========================  ==========  ==========================================
id    unit   test                         outcome     first failure or fate
====  =====  ===========================  ==========  ==========================================
m01   qm     qm.seed1.sim                 killed      drivers did not finish
m02   drain  drain.seed1.sim              killed      assertion in the drain checker
m03   qm     qm.seed1.sim                 killed      view ``next_len`` of output 1 class 3
m04   drain  drain.seed1.sim              killed      ``packet_empty_rounds``, 0 of 48 frames
m05   drain  drain.seed1.sim              killed      ``rotate_fence``, dispatch while another
                                                          output holds the VOQ
m06   adm    top.adm_xon_release.sim      killed      XOFF falls outside the model's window
m07   rd     rd.seed1.sim                 killed      assertion in the read path checker
m08   drain  drain.seed1.sim              killed      ``basic``, the wire time of a dispatch
m09   drain  drain.seed1.sim              killed      start permission on a closed uplink
m10   csr    top.csr_counter_clear.sim    survived    equivalent, proof passed
m11   csr    top.commit.sim               killed      ``COMMIT`` pending after a remap commit
m12   ing    top.mix65.sim                killed      assertion in the ingress checker
m13   sched  top.regs.sim                 killed      ``ENTRY[0][0]`` read back
m14   rd     rd.seed1.sim                 killed      assertion in the read path checker
m15   csr    top.regs.sim                 killed      no ``PSLVERR`` on an unmapped address
m16   adm    top.adm_xon_release.sim      killed      assertion in the admission checker
m17   ing    top.mix64.sim                killed      assertion in the ingress checker
m18   csr    top.regs.sim                 killed      reset value of ``ERR_STATUS``
m20   csr    top.sched_handback.sim       killed      packet-path ``REWOUND`` above its bound
m21   csr    top.csr_counter_clear.sim    killed      ``RX_BYTES_HI`` after the clear
m22   qm     qm.seed1.sim                 killed      a view shows a frame behind an empty head
m23   qm     qm.seed1.sim                 survived    equivalent, proof passed
m24   csr    top.csr_counter_clear.sim    killed      ``TX_BYTES`` of uplink 0
m25   drain  drain.seed1.sim              line gone   logic gone
m26   drain  drain.seed1.sim              survived    waived
m27   csr    top.csr_counter_clear.sim    killed      ``RX_BYTES`` of port 0
m28   ing    top.mix65.sim                survived    equivalent, proof passed
m29   csr    top.regs.sim                 survived    equivalent, proof passed
m30   drain  drain.seed1.sim              survived    equivalent, proof passed
m31   drain  drain.seed1.sim              killed      rewind event without its restore
m32   csr    top.adm_thr_commit.sim       killed      shadow write accepted while its commit is
                                                          pending
m33   rd     rd.seed1.sim                 killed      directed phase does not drain
m34   drain  drain.seed1.sim              killed      first beat late after a close held by the
                                                          sink (``held_first_beat``)
m35   csr    top.regs.sim                 killed      ``HANDBACK_NS`` reads ones above its field
m36   qm     qm.seed1.sim                 killed      view ``next_len`` of output 1 class 3
m37   sched  top.commit.sim               survived    equivalent, proof passed
m38   csr    top.csr_counter_clear.sim    killed      ``TX_BYTES`` of uplink 0
m39   buf    rd.seed1.sim                 killed      assertion in the buffer checker
m40   buf    rd.seed1.sim                 killed      assertion in the buffer checker
====  =====  ===========================  ==========  ==========================================

In that run the faults of the table took 1,592 CPU-s and 258 s, and the six
proofs 1,440 CPU-s, the longest (m37) 573 s of wall time.

Survivors
---------

Every survivor has a fate. Six are proved equivalent, by the equivalence
checker or by the formal tools, one is waived, and one has its logic gone.

==== ============  ===========================================================
id   fate          argument and proof
==== ============  ===========================================================
m10  equivalent    The widened zero extension of the counter carry is cut back
                   to the ``WORD_W`` bits of ``hold_carry_s1``. The checker
                   proves ``htm_csr_cnt`` from reset.
m23  equivalent    The fault sets ``chain_more_q`` when a walk context is
                   abandoned instead of clearing it. The flag is read only
                   while the context is active, and every load writes it. At
                   the ports of ``htm_qm_walk_ctx`` alone the fault shows when
                   a load and a park come in one cycle, which the walker never
                   asks for (a walk load needs no cut pending and a park needs
                   one, a drop needs a close request and a walk load needs
                   none, and the tail context loads only after an idle cycle).
                   The checker proves ``htm_qm_walker`` from reset.
m25  gone          The tree search of the row round robin replaced the loop
                   whose ``pick`` default the row faulted, and no line of the
                   search holds a default that is read only when a row is
                   found. On the last commit with the line (``8ec8eaf``) the
                   checker proved the row from reset on ``htm_drain_pkt``, by
                   hand.
m26  waived        The first VOQ of the starvation scan after reset is not
                   specified, and every start gives the same scan period, so
                   no test from the specification can see it. The fault
                   changes the outputs of the drain, so no proof applies.
m28  equivalent    A wider zero extension of the pop sum only widens the add
                   and the subtract, whose low ``CNT_W`` bits the free count
                   keeps. The checker proves ``htm_ing_free`` from reset at the
                   default build and at the builds of the 4-, 12- and 16-port
                   tests (``CNT_W`` 13 and 16, ``BANK_W`` 4 and 5).
m29  equivalent    The widened zero extension of ``GLB_STATUS`` is cut back to
                   ``WORD_W`` bits. The checker proves ``htm_csr_regs`` from
                   reset.
m30  equivalent    The fault resets ``upl_start_ok_seq`` to ones, so the
                   uplink's output differs during reset and in the cycle after
                   it. Its only reader is the start check of ``htm_rd_out``,
                   which compares the number only together with
                   ``drn_rd_start_ok``, the ``upl_start_ok`` of the same
                   uplink, in the same cycle. A wrapper of the uplink shows
                   the number only while ``upl_start_ok`` is set, and the
                   equivalence passes of the formal tools prove the faulted
                   copy equal.
m37  equivalent    A fetch stage of the slot read-ahead is valid out of reset,
                   so the mutant pushes one empty entry before any schedule
                   runs, and a schedule start moves every queue pointer to the
                   tail. A miter of the schedule unit proves it by induction,
                   with the next-slot outputs compared while the drain may read
                   them.
==== ============  ===========================================================

Proofs of survivors
-------------------

Each proof is a file in ``formal/mutants/`` named after its row, and each
must also show that it can fail. ``make mutant-proofs`` runs them three at a
time and passes only when every file ends as it expects, and ``make ci`` runs
them in its first pool of jobs. ``make mutant-proofs MUTANT_PROOFS=m37`` runs
one alone. The proofs of m23, m30 and m37 are at the default build only. Their
arguments do not depend on the number of ports, which is argued, not
proved.

A file ``<id>.eq`` has the equivalence checker compare a synthesized copy of
``rtl/`` with the row's fault against the RTL as shipped, at the top module,
builds and reset that the file names (``scripts/mutants.py prove``). The
checker must prove each build. The file also names a control fault, a killed
row or a fault of our own on the same file, which is planted and compared the
same way and must be found different. Every proof names the reset
(``rst_n=0``), because without one the checker lets the reference power up in
any state.

A file ``<id>.sby`` is a miter for the formal tools, used where the checker
gave no proof (m30 and m37, see the tool notes). It holds the unit as shipped
and a copy with the row's fault, which ``scripts/mutants.py plant`` writes
from the table with the module renamed, and both copies get the same inputs.
The file's other tasks must end as they expect (fail or unknown).

=====  ======  ==============================================  ==============
row    form    control                                         CPU-s in CI
=====  ======  ==============================================  ==============
m10    .eq     ``{1'b1}`` fill on the same line                78
m23    .eq     link read request kept on the same abandon      191
               branch (line 254)
m28    .eq     ``{1'b1}`` fill on the same line                322, 4 builds
m29    .eq     row m35 on the same module                      19
m30    .sby    task ``unmasked`` (no mask)                     136
m37    .sby    tasks ``weak``, ``fault`` and ``output``        693
=====  ======  ==============================================  ==============

The file of m30 wraps ``htm_drain_uplink`` in ``htm_mutant_m30``, which
gives out ``upl_start_ok_seq`` as zero while ``upl_start_ok`` is low, and
proves it with the equivalence passes of Yosys instead of an induction by the
solver. Every named signal of the two copies gets an equivalence cell, except
the faulted register and the masked port's source, and logic that is the same
in both copies is shared, flip-flops excepted. ``equiv_simple -seq 1`` then
proves each remaining cell from the cycle before, taking the other cells as
equal, and ``equiv_status -assert`` stops the proof if any cell stays
unproven. Together the cells show that when every matched signal agrees in one
cycle, it agrees in every later one. Every state after a reset is such a
state, because only the faulted register differs during reset and it reloads
from agreeing state in the first cycle after it. The loop integers ``c``,
``d`` and ``j`` of ``htm_drain_select`` are driven by several processes and
read by none, so their drivers are cut first, and ``check -assert`` refuses
any net with several drivers or a read of an undriven net, which would make
the model contradictory. Task ``unmasked`` builds the wrapper without the
mask. It must leave exactly the bits of ``upl_start_ok_seq`` unproven, and
the solver then shows them differing while reset is asserted.

The miter of m37 holds ``htm_sched`` twice, one with the faulted read-ahead
``htm_sched_ahead``, and reaches the fetch and queue state through
``u_ahead`` and the handback candidates through ``u_hb``. It compares every
output of the unit in every cycle after reset, except the four next-slot
outputs, which are compared while ``sched_drn_next_locked`` is set, because
the drain takes them only on a context load that needs the lock in the same
cycle (microarchitecture, section "htm_sched, htm_drain and htm_adm"). The
invariant holds the queue of the mutant as the original turned by ``shift``
entries. In the valid, duplicate, row mask and destination fields every entry
agrees, and in the times, slot, row and commit fields the entries from head to
tail. The stages of each alarm and timer agree once they have settled for as
many cycles as they are deep. The start stages of the handback rows, the hold
counter behind ``sched_drn_start_hold`` and the control registers agree in
every cycle. Until the first schedule starts to wait, the mutant may hold its
extra fetch or the entry it pushed, and both have empty fields. The times and
slot of a fetch stage are compared only while the stage holds a fetch of the
original, because stage 1 loads from the fetch registers in every cycle and
those differ after the extra push.

=======  =====================================================  ==========
task     model                                                  expected
=======  =====================================================  ==========
proof    the fault, with the invariant (default build)          pass
weak     the fault, compared without the turn of the queue      unknown
         (reduced build, to save time)
fault    the same stage set when a kill clears the pipeline     fail
         instead of at reset
output   the fault and the hold counter loaded with zero, with  fail
         the invariant asserts left out, so only an output
         compare can fail
=======  =====================================================  ==========

The proof closes at depth 2. It failed induction before the start stages of
the handback rows and the fire flags joined the invariant, because those
registers have no reset and differed in a start state. A reset-value fault of
a register in the invariant cannot serve as a control, because the reset in
cycle 0 makes such registers equal and the assumption then has no solution.

The miter of m37 covers one reset in cycle 0. A later reset of the schedule
unit comes from the reset synchronizer of the block, which holds it across at
least two clock edges, and the state at such a reset satisfies the cycle-0
assumption, because the invariant held in the cycle before and the reset only
puts equal values into equal registers. This step is argued, not shown by the
tool.

Testbench notes
---------------

Every wait of the read path testbench ends at a cycle limit, and the whole
run at 2,000,000 cycles, so a mutant that stops the traffic ends the run
with its counts instead of waiting for the wall-clock limit.
