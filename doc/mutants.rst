Mutation testing
================

We measure the tests by planting faults in the RTL and checking that a test
fails. Each fault is one changed line, kept in the mutant table
``dv/mutants.tsv``. The rows are deliberate test bugs. A fault is only ever
applied to a copy of ``rtl/`` under ``build/mutants/``, never to the RTL
itself, and no switch in the design turns one on.

The table
---------

=========  ==================================================================
column     meaning
=========  ==================================================================
id         ``m01`` onwards, never reused
file       RTL file of the fault
line       line number at the commit the row was drawn from
class      ``control`` or ``data``
operator   fault operator, from the list below
old text   the line as drawn, without its indentation
new text   the line with the fault
test       run name as in ``make test`` (``qm.seed1.sim``, ``top.regs.sim``)
fate       empty, or ``equivalent:`` with the proof, or ``waived:`` with the
           reason
=========  ==================================================================

The first 30 rows were drawn from commit ``b6beac1`` and committed before any
run. A row leaves the table only when its fault does not build or its line is
gone. Later draws only add rows (``scripts/mutants.py draw --add N --word W``,
with a word not used before), and ids are never reused.

The rework of the queue manager, the ingress free path, the admission
counters, the schedule and the register block removed the lines of m03, m10,
m13, m16, m17, m19 and m28, so those rows left the table. Eight rows, m31 to
m38, were then drawn from commit ``2cb22de`` with the word ``hartland-two``
and committed, each with the test we named for it, before they were run.
Neither draw picked a line of ``htm_buf``, so two more rows, m39 and m40, were
drawn from its file alone at commit ``6bc581f`` with the word
``hartland-buf`` and committed with their test before the run. The table
holds 33 rows, and every unit has rows.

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

``make mutants`` runs ``scripts/mutants.py run`` with one job per CPU.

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

The target fails when a row of a unit in CI is not killed, unless it is proved
equivalent or is one of at most two waived rows. ``scripts/mutants.py run
m12 m17`` runs some rows only and merges them into the last results, and
``scripts/mutants.py report`` prints the results and the verdict again.
Results go to ``build/mutants/results.tsv``.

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
sched  yes    ``commit``, which judges its row, passes
=====  =====  ===============================================================

Results
-------

``make mutants`` ran in a full ``.ci/run`` on a clean clone, with the test
results of that run as baselines, except ``top.adm_thr_commit.sim``, whose
test line runs in Verilator only and which the flow ran once without a fault.
Row m32 was first given ``top.regs.sim``, which does not write a threshold
shadow while its commit is pending, and survived, so it is judged by
``adm_thr_commit``, which does. Row m35 survived ``top.regs.sim`` until the
register test checked that the bits outside a register's fields read as
zero, which the interface specification now states.
Rows m39 and m40 were run on their own (``scripts/mutants.py run m39 m40``)
after a run of ``rd.seed1.sim`` without a fault, which passed. Both were
killed by assertions of the bound checker of the buffer, and the two runs
took 9 CPU seconds with the baseline.

====  =====  ===========================  ==========  ==========================================
id    unit   test                         outcome     first failure or fate
====  =====  ===========================  ==========  ==========================================
m01   qm     qm.seed1.sim                 killed      close of an output never acknowledged
m02   drain  drain.seed1.sim              killed      assertion in the drain checker
m04   drain  drain.seed1.sim              killed      packet-path DRR ratio
m05   drain  drain.seed1.sim              killed      VOQ dispatched while another output holds it
m06   adm    top.adm_xon_release.sim      killed      XOFF falls outside the model's window
m07   rd     rd.seed1.sim                 killed      assertion in the read path checker
m08   drain  drain.seed1.sim              killed      start permission past the deadline
m09   drain  drain.seed1.sim              killed      start permission on a closed uplink
m11   csr    top.commit.sim               killed      ``COMMIT`` pending after a remap commit
m12   ing    top.mix65.sim                killed      ``FREE_CELLS`` short after the drain
m14   rd     rd.seed1.sim                 killed      directed phase does not drain
m15   csr    top.regs.sim                 killed      no ``PSLVERR`` on an unmapped address
m18   csr    top.regs.sim                 killed      reset value of ``ERR_STATUS``
m20   csr    top.sched_handback.sim       killed      packet-path ``REWOUND`` above its bound
m21   csr    top.csr_counter_clear.sim    killed      ``RX_BYTES_HI`` after the clear
m22   qm     qm.seed1.sim                 killed      assertion in the queue-manager checker
m23   qm     qm.seed1.sim                 line gone   equivalent on the old line, which moved
                                                          into the walk context module
m24   csr    top.csr_counter_clear.sim    killed      ``TX_BYTES`` of uplink 0
m25   drain  drain.seed1.sim              line gone   equivalent on the old line, which the
                                                          row search rewrite removed
m26   drain  drain.seed1.sim              survived    waived
m27   csr    top.csr_counter_clear.sim    killed      ``RX_BYTES`` of port 0
m29   csr    top.regs.sim                 survived    equivalent
m30   drain  drain.seed1.sim              survived    waived
m31   drain  drain.seed1.sim              killed      rewind event without its restore
m32   csr    top.adm_thr_commit.sim       killed      shadow write accepted while its commit is pending
m33   rd     rd.seed1.sim                 killed      directed phase does not drain
m34   drain  drain.seed1.sim              killed      first beat late after a close held by the
                                                          sink (``held_first_beat``)
m35   csr    top.regs.sim                 killed      ``HANDBACK_NS`` reads ones above its field
m36   qm     qm.seed1.sim                 killed      view length of a class
m37   sched  top.commit.sim               survived    known issue
m38   csr    top.csr_counter_clear.sim    killed      ``TX_BYTES`` of uplink 0
m39   buf    rd.seed1.sim                 killed      bank writes not those of the ports
m40   buf    rd.seed1.sim                 killed      return tag not the one of the read
====  =====  ===========================  ==========  ==========================================

Survivors
---------

Each survivor is listed with its fate or with the check that would catch it.

==== ==================================================================
id   fate
==== ==================================================================
m23  Proved equivalent on the walker as drawn. The fault sets
     ``chain_more_q`` when a context is abandoned instead of clearing it.
     The flag is read only while a context is active, and every load
     writes it. The walk state moved into ``htm_qm_walk_ctx`` when the
     walker got its tail context, so the mutant flow reports the row as
     line gone, and its miter, built on the old walker, was removed.
m25  Proved equivalent. The default of ``pick`` is only used when
     ``found`` is set, and the loop sets both together. eqy shows it on
     the whole of ``htm_drain_pkt``, with ``htm_drain_list`` (unchanged)
     as a black box. The line went with the tree search of the row round
     robin, so the mutant flow now reports the row as line gone.
m26  Waived, because the first VOQ of the starvation scan is not
     specified.
m29  Proved equivalent, like m10 and m28 (rows that have since left the
     table): the widened zero extension is
     cut back to the width of the target.
m30  Waived, because ``upl_start_ok_seq`` is only read with
     ``upl_start_ok``.
m34  Killed by the directed case ``held_first_beat`` of the drain
     testbench, in which the sink takes a held first beat two cycles
     into a close that returns nothing. The fault keeps the projection of
     the held frame, so the uplink sends nothing more in the slot.
m37  Believed equivalent, not proved on the present schedule table
     (see the known issues). A fetch stage of the slot read-ahead is
     valid out of reset, so one entry is pushed before any schedule runs.
     Its valid, row mask and destination fields are empty, because the
     table reads zero until written, and its times and slot are never
     read. A schedule start moves every queue pointer to the tail, and
     every later access is relative to the pointers, so the queue stays
     the original one turned by an entry.
==== ==================================================================

The equivalence proofs of m10, m28 and m29 take the changed assignment with
its operand and target widths at the shipped parameters, and eqy proves the
line as drawn against the line with the fault. The same setup fails, as it
must, when one operand is swapped.

Proofs of survivors
-------------------

A survivor that we believe equivalent is proved with a sequential miter in
``formal/mutants/``, one ``.sby`` file per row. The miter holds the unit as
shipped and a copy with the row's fault, which ``scripts/mutants.py plant``
writes from the table with the module renamed. Both copies get the same
inputs and start from one arbitrary state with reset asserted in cycle 0,
and every output must be equal in every later cycle. Plain induction does not
close on such a miter, because the two copies may differ for a long time. The
miter therefore also asserts an invariant that relates the state of the two
copies.

Each file has the tasks below, and ``make mutant-proofs`` passes only when
each ends as it expects. ``make mutants`` runs the proofs listed in
``MUTANT_PROOFS_CI`` of the Makefile, which is empty, so that CI stays within
its CPU time, and ``make mutant-proofs MUTANT_PROOFS=m37`` runs one proof
alone.

=====  ============================================================  ========
task   model                                                         expected
=====  ============================================================  ========
proof  the row's fault, with the invariant                           pass
weak   the row's fault, with a part of the invariant dropped, so     unknown
       that induction finds a state it cannot exclude
=====  ============================================================  ========

The miter of m37 compares the next-slot outputs of ``htm_sched`` only while
``sched_drn_next_locked`` is set, because the microarchitecture lets the
drain read them only then (section "htm_sched, htm_drain and htm_adm"). Its
invariant holds the queue of the mutant as the original turned by ``shift``
entries. In the valid, duplicate, row mask and destination fields every entry
agrees, and in the times, slot, row and commit fields the entries from head
to tail. The stages of each alarm and timer agree once they have settled for
as many cycles as they are deep. Until the first schedule starts to wait, the mutant
may hold its extra fetch or the entry it pushed, and both have empty fields.
Stage 1 of the fetch loads from the fetch registers in every cycle, and
after the extra push those registers differ between the copies, so the times
and slot of a fetch stage are compared only while the stage holds a fetch of
the original. The inputs are free apart from a reset in cycle 0 only. The faulted line
sits in ``htm_sched_ahead``, so the proof also writes a copy of ``htm_sched``
that instantiates the faulted read-ahead, and the miter reaches the fetch and
queue state through ``u_ahead`` and the handback candidates through ``u_hb``.

The proof task passed on the schedule table as it was before its read stage
kept the register address apart from the fetch and copy address (1,072 CPU
seconds and 1.2 GB, 22 minutes on two cores). On the present table the base
case passes, but induction was still undecided after 29 minutes (25 minutes
of solver CPU time, 1.1 GB), so the row is listed in the known issues and its
fate is empty. The proof runs only
from ``make mutant-proofs``, which gives each file an hour
(``MUTANT_PROOF_TIMEOUT``) and runs one solver at a time to stay within 2 GB.
Its weak task compares the queues without the turn, and induction fails on
the queue invariant, as it must (687 CPU seconds, 1.7 GB, on the earlier
table). The file has no
fault task. We tried one that
sets the same fetch stage when a kill clears the pipeline (line 537),
judged by the outputs alone, but bounded checking had reached only step 5
after 14 minutes, short of the 8 or so steps the fault needs to show.

Testbench notes
---------------

Every wait of the read path testbench ends at a cycle limit, and the whole
run at 2,000,000 cycles, so a mutant that stops the traffic ends the run
with its counts instead of waiting for the wall-clock limit.
