Sign-off
========

We synthesize the default build of ``htm_top`` one unit at a time and time
the joined netlist of the whole block at the slow corner of ASAP7. Each unit
is then laid out alone through the stock OpenROAD flow, checked at the slow
(WC) and fast (BC) corners at 480 MHz, and its routed netlist is proved
equal to its RTL. The whole block is also laid out at a reduced build, as a
timing run of the paths between units.

Every synthesis and layout job runs with three threads and is stopped by
``scripts/run_limited.py`` if it passes 9 GB (``SYN_MEM_GB``) or its
wall-clock limit. The script prints the wall time and peak memory of each
job at the end of its log.

Synthesis
---------

The default build does not fit one synthesis run within the memory a job may
take on our shared machine. A flat run of ``htm_qm`` alone had passed
8.7 GB when it was stopped after 7 minutes. ``make synth`` therefore builds
the block in three steps:

#. Each unit of ``SYN_UNITS`` is synthesized alone at the default size with
   the unit budgets of ``syn/unit.sdc`` (``make synth-unit``), into
   ``build/synth/<unit>/``. ``htm_qm`` keeps its queue entry
   (``htm_qm_entry``) as a module that is built once for all 512 places
   (``SYN_KEEP_htm_qm``).
#. ``htm_top`` is synthesized with the eight units as black boxes, which
   leaves the reset synchronizer, into ``build/synth/top/``.
#. The netlists are joined into ``build/synth/htm_top.v`` and the whole
   block is timed as written with ``syn/htm_top.sdc`` and
   ``syn/joined.sdc`` (``make synth-time`` repeats this step alone).
   ``scripts/check_synth.py`` then prints the summary below and fails on a
   missing report section or on a line it cannot parse.

Synthesis leaves nets of 128 loads and more to the buffers of the layout and
times them as buffered. The joined netlist has none of those buffers, so
``syn/joined.sdc`` makes these nets ideal. This covers the reset tree from
the synchronizer and unit outputs that fan out into another unit, such as
``drn_qm_rst_desc`` (513 loads in ``htm_qm``). On earlier RTL, timed alone
in the same way, ``htm_drain`` gave exactly its figure in synthesis and
``htm_sched`` came within 2 ps of its figure. Note that the buffer trees of these
nets are not timed at all, so paths through them can be up to a tree's delay
worse after layout.

Keeping ``htm_qm_entry`` brings ``htm_qm`` down to about 4.8 GB and 7 minutes,
but the entry is built once for the worst of its places and no logic moves
across its ports. Paths that end in an entry are therefore slower than a
flat build would make them.

Results at the slow corner, before placement, from the RTL of commit
``8531a3d``:

============  ==============  ==============  =========  ========  ======
unit          worst slack in  worst slack     cells      flops     RAM
              the block (ps)  alone (ps)                           macros
============  ==============  ==============  =========  ========  ======
htm_ing       -112.3          -42.0           84,073     20,753    184
htm_adm       +203.6          +35.9           34,068     6,487     0
htm_buf       +815.2          +833.5          169,626    44,945    256
htm_qm        -645.8          -1,066.8        995,603    113,445   48
htm_rd        -59.2           -2.2            112,319    27,917    108
htm_sched     -92.5           -152.1          29,250     5,940     3
htm_drain     -146.5          -207.1          509,728    83,616    0
htm_csr       +94.2           +69.9           28,599     7,019     0
top level     +440.2          -               3          0         0
whole block   -645.8          -               1,963,271  310,124   599
============  ==============  ==============  =========  ========  ======

The worst slack in the block is taken at register data pins and output
ports inside each unit. A unit alone has 40% of the cycle outside each port,
and in the block its ports see the real paths of its neighbours, so the two
figures differ both ways. The worst path of the block starts at the read
pointer of an ingress enqueue FIFO (``u_ing.g_port[1].u_port.u_eq``), leaves
the ingress as the enqueue valid, and runs through the enqueue decode of the
queue table into a queue entry (``ent_next_q``). The other misses are inside
their units: ``htm_drain`` from the quantum register of an uplink's last
sender (``rr_quantum_q``) into the rows of its limit multipliers
(``rr_high_q``), and alone from a packet-path view length into the round of
a class's head (``hd_fin_q``), an input that the block drives from flops of
``htm_qm``, ``htm_rd`` from an output's read candidate through the
issue into a bank request queue (``fifo_mem`` of ``u_queue``), ``htm_ing`` at
a free-list read pointer from the return queue, and ``htm_sched`` at the
start compare of a schedule started from idle (``start_past_s2``), which the
layout of the unit alone meets. Unit figures move by up to about 150 ps
between runs of nearly the same source. The queue table's enqueue path was
not changed, and ``htm_qm`` alone gives -1,066.8 ps here against -900.7 ps
on the RTL before the first link read.

============================  ==========  ===========
job                           wall time   peak memory
============================  ==========  ===========
``htm_qm``                    331 s       4.73 GB
``htm_drain``                 456 s       3.88 GB
six other units               157 s       1.30 GB
top level                     3 s         0.20 GB
timing of the joined netlist  97 s        6.99 GB
============================  ==========  ===========

The wall times and memory above are from the run on the RTL of commit
``15ed9e9``. The run on ``8531a3d`` took 17 minutes on 8 cores beside test
runs.

Layout
------

``make pnr`` lays out each unit of ``PNR_UNITS`` alone with
``syn/layout/config.mk`` and ``syn/layout/unit.sdc``, from a synthesis of
its own with the stages that the proof needs (``build/synth-<unit>/``, with
no kept modules). A unit is laid out at the default size, except
``htm_qm``, which is about 890,000 cells there and is laid out at the
reduced build of the next section (``PNR_PARAMS_htm_qm``). For each unit
``make pnr`` runs three steps:

#. ``synth-unit`` with ``SYN_STAGES``, which also writes the RTL commit
   that the unit was laid out from to ``build/synth-<unit>/rtl.txt``.
#. ``pnr-layout``, the flow on that netlist, then ``scripts/check_pnr.py``
   on its reports.
#. ``eq-unit``, the proof of the routed netlist against the RTL at the
   parameters of the build. It runs after a failed layout check too, as long
   as a routed netlist was written.

At the end ``make pnr`` prints one line for each unit with the result of its
check, of its proof and the RTL commit. ``make pnr-unit UNIT=<module>`` runs
the three steps for one unit.

After the final report the flow sources ``syn/layout/signoff.tcl``, which
writes the worst and total negative setup and hold slack of each corner and
the count of unrouted signal nets to ``6_signoff.rpt``. The check fails on a
missing report, result or section, on a route DRC or antenna violation, on an
unrouted net, on a port (``clk`` excepted) without both a minimum and a
maximum delay in the final SDC, and on negative setup or hold slack at either
corner. The proof passes only if the equivalence checker exits with 0.

======================  ============  ==================================================
setting                 value         reason
======================  ============  ==================================================
core utilization        35%           20% for ``htm_ing`` and ``htm_rd``, a core fitted
                                      to the macro array for ``htm_buf``,
                                      30% for the whole block
place density           0.50
corners                 WC and BC     slow and fast NLDM libraries, RVT
hold margin             25 ps         detailed routing took about 8 ps of it
setup margin            0             50 ps for the whole block
cores                   3             ``PNR_CORES``
======================  ============  ==================================================

Results of the units
--------------------

The units whose RTL changed since their last layout were laid out again with
``make pnr-unit`` and the port clock on the unit's own tree, with
``PNR_CORES`` of 2 or 3 while synthesis, other layouts and test runs shared
the machine. ``htm_qm`` is laid out at the
reduced build of the next section. Each column gives the RTL commit that
``build/synth-<unit>/rtl.txt`` recorded.

=========================  ===========  ===========  ===========  ===========
figure                     htm_csr      htm_drain    htm_rd       htm_qm
=========================  ===========  ===========  ===========  ===========
RTL commit                 ``a6f33bc``  ``15ed9e9``  ``bc47c12``  ``bc47c12``
build                      default      default      default      reduced
attempt on this RTL        first        first        first        first
worst slack alone in       +69.9        -227.3       -2.2         -76.8
synthesis (ps)
core utilization           35%          35%          15%          35%
cells after layout         41,822       625,938      231,184      42,521
RAM macros                 0            0            108          0
routed nets                41,721       642,543      218,691      41,108
unrouted nets              0            0            0            0
route DRC, antenna         0, 0         0, 0         0, 0         0, 0
ports with min and max     2,992 of     4,611 of     8,938 of     1,234 of
delay                      2,992        4,611        8,938        1,234
setup WNS at WC (ps)       +20.1        -82.7        -27.2        -66.0
hold WNS at WC (ps)        +47.5        -59.5        -245.9       +25.9
setup WNS at BC (ps)       +147.1       +26.6        +364.5       +98.4
hold WNS at BC (ps)        +16.2        -126.2       -162.4       +24.7
layout check               PASS         FAIL         FAIL         FAIL
proof of routed netlist    PASS         PASS         PASS         no answer
layout wall time, memory   153 s,       1,300 s,     423 s,       92 s,
                           0.75 GB      7.15 GB      3.04 GB      0.71 GB
=========================  ===========  ===========  ===========  ===========

The packet-path selection of ``htm_drain`` changed after its layout (RTL of
``8531a3d``), and the unit has not been laid out or proved again on it. The
figures below are of ``15ed9e9``.

``htm_drain`` routes cleanly and its routed netlist is proved equal to the
RTL of ``15ed9e9``, one pick term before the present RTL. Its worst setup path runs from an input straight to an output
(``sched_drn_running`` to ``drn_rd_down``, -82.7 ps at WC), and so does its
worst hold path (``sched_drn_boundary`` to ``drn_rd_down``, -126.2 ps at
BC). The port budgets of a unit alone leave such paths short, and the
joined netlist of ``make synth`` times them between flops. Its selection
grew by about 200,000 cells with the needs, the divider, the reciprocals and
the multipliers of every class. This is the third layout of the unit since
its selection changed, and the miss is listed in the Known issues.

``htm_rd`` was laid out at 15% (``PNR_UTIL_htm_rd=15``), where the layouts
of the unit route. It routes cleanly and its routed netlist is proved, but
it misses setup at WC by 27.2 ps (``drn_close_trunc`` into an output's
``out_tuser``) and hold at both corners (-245.9 ps from ``buf_rd_ret_data``
into a reorder-buffer RAM at WC, -162.4 ps from the egress register to
``m_axis_tdata`` at BC), for the reason given in its own section below. The
first-cell announcement added 45 ports.

``htm_qm`` at the reduced build routes cleanly and misses setup at WC by
66.0 ps on a path from an input straight to an output (``drn_qm_disp_voq``
to ``qm_drn_disp_desc``). Its paths that end at a register meet the clock.
The proof of the routed netlist, from the reset, gave no answer (exit 2
after 1,368 s of search, no relation found between the registers). The
earlier layouts of the unit gave no answer in the same way, also with the
registers that no reset sets free to start from any value that matches after
the reset, so ``htm_qm`` has no proved routed netlist.

``htm_csr`` passes and its routed netlist is proved, on the RTL with one
setup-phase write term.

The other units have not changed since their last layouts, whose results
follow. ``htm_sched`` and ``htm_ing`` are from the RTL of commits
``65939a3`` and ``3c3509e``, at a load of 3 to 17 on 8 cores, and
``htm_adm`` from the RTL of commit ``d728c92``. ``fixed 90`` is a latency
of ``syn/layout/unit.sdc`` at a minimum of 90 ps, and ``tree`` is the port
clock that follows the unit's own tree, which ``make pnr`` uses now.

=========================  ==========  ==========  ==========
figure                     htm_sched   htm_ing     htm_adm
=========================  ==========  ==========  ==========
port clock                 tree        tree        fixed 90
worst slack alone in       -152.1      -42.0       +35.9
synthesis (ps)
core utilization           35%         20%         35%
cells after layout         45,073      -           50,839
RAM macros                 3           184         0
routed nets                43,998      -           52,592
unrouted nets              0           not routed  0
route DRC, antenna         0, 0        2,910, 0    0, 0
ports with min and max     1,615 of    -           2,433 of
delay                      1,615                   2,433
setup WNS at WC (ps)       +166.6      -310.4      +174.0
hold WNS at WC (ps)        +34.7       -           +55.0
setup WNS at BC (ps)       +605.5      -           +614.2
hold WNS at BC (ps)        +21.9       -           +0.1
layout check               PASS        FAIL        PASS
proof of routed netlist    PASS        none        PASS, 22 s
layout wall time, memory   87 s,       722 s,      187 s,
                           0.80 GB     3.11 GB     0.81 GB
=========================  ==========  ==========  ==========

The setup figure of ``htm_ing`` is the one after global routing. Its
detailed routing stopped with 2,910 violations left around the register-file
macros and with unrouted nets, so no routed netlist was written. This was the
third layout of the unit that missed, and the macros still need a floorplan
of their own. The worst path of ``htm_sched`` in synthesis runs from the
shadow EPOCH input through the start compare of a schedule started from idle
(``u_hb.start_lo_s1``), and the layout meets it.

The proof of ``htm_qm`` holds ``rst_n`` at 0 for 4 cycles
(``EQ_RESET_htm_qm``), because without a named reset the checker found no
relation between the registers. In the whole block the ports of ``htm_qm``
are timed from the drain's flops to the drain's flops, which the joined
netlist of ``make synth`` covers.

Reduced build
-------------

===========  =====  ====================================================
parameter    value  note
===========  =====  ====================================================
NUM_PORTS    2      below the legal range of the interface (4 to 16)
NUM_DESTS    2      below the legal range (16 to 128)
NUM_CELLS    32     below the legal range (4,096 to 32,768)
NUM_BANKS    4      the power of two at or above 2 x NUM_PORTS
===========  =====  ====================================================

This is the build of the formal proofs, and ``PNR_PARAMS`` in the Makefile
holds it. Every unit is present. The data path keeps its full width of 256
bits a beat, and most of the logic grows with the ports and that width, not
with the buffer or the number of VOQs. The whole block therefore has 242,592
cells, 63,661 flops and 62 RAM macros at this build.

No test line names this build, so it was first run in the simulator with
``make gls-rtl``, which runs ``smoke`` on the RTL with the bound checkers.
It passed with 145 checks over 3,277 cycles.

Whole block at the reduced build
--------------------------------

``make pnr-top`` synthesizes ``htm_top`` at ``PNR_PARAMS`` into
``build/synth-htm_top`` and lays it out with ``syn/layout/htm_top.sdc``.
This run times the paths between units, which the layouts of single units
leave to their port budgets. ``make eq-top`` proves its routed netlist, but
no such proof has given an answer, so the proof of the whole block is not
done (see Equivalence).

Two runs were made, from the RTL before the latest timing changes to the
frame links, the schedule table, the packet path and the free return
arbitration. Both ran with ``PNR_CORES=3`` while the machine was shared
with other jobs (a load of about 19 on 8 cores).

=================================  =====================  ===================
figure                             first run              second run
=================================  =====================  ===================
``clk_io`` minimum latency         90 ps                  150 ps
setup margin of the repairs        0                      50 ps
die                                384 x 384 um           384 x 384 um
standard cells after layout        332,440                327,726
hold buffers                       44,949                 35,965
routed nets                        326,049                317,279
unrouted nets                      0                      0
route DRC and antenna violations   0                      0
ports with min and max delays      1,942 of 1,942         1,942 of 1,942
setup WNS at WC                    -18.2 ps, TNS -29.4    +161.0 ps
hold WNS at WC                     +32.1 ps               +43.2 ps
setup WNS at BC                    +655.6 ps              +745.1 ps
hold WNS at BC                     +17.5 ps               +18.3 ps
``check_pnr.py``                   FAIL                   PASS
wall time, peak memory             34 min, 4.7 GB         37 min, 4.6 GB
=================================  =====================  ===================

The first run missed setup at WC on one input path, from ``timebase_ns[11]``
through the deadline compare of uplink 1 in the drain to ``dl_hit_q``. The
hold repair had put about 700 ps of buffers on that path, at both ends, for
the short paths from the same input and into the same flop. The second run
raised the minimum latency of ``clk_io`` and the setup margin, and needed no
change of the RTL.

Constraints
-----------

The ports of the whole block are timed against a virtual clock, ``clk_io``,
whose source latency stands for the insertion delay of the neighbours' clock
tree. The ports of a unit are timed in the same way against ``clk_ports``,
but its neighbours hang off the same balanced tree as the unit itself, so
the layout gives ``clk_ports`` the arrival of the unit's own tree at its
registers at every step. The latencies in ``syn/layout/unit.sdc`` stand
for a small unit's tree and hold only before that. Every port but ``clk``
has a minimum and a maximum delay, ``rst_n`` included. In the whole block
``rst_n`` reaches only the asynchronous pins of the reset synchronizer,
whose recovery and removal are timed.

===========================  ==============================  ==============================
item                         whole block                     unit
===========================  ==============================  ==============================
clock ``clk``                2,083 ps (480 MHz)              2,083 ps
uncertainty                  60 ps setup, 20 ps hold         60 ps setup, 20 ps hold
virtual clock latency        150 ps minimum, 200 ps maximum  the unit's own tree (110 ps
                                                             minimum, 200 ps maximum before)
input delay                  625 ps maximum, 20 ps minimum   833 ps maximum, 20 ps minimum
output delay                 625 ps maximum, 20 ps minimum   833 ps maximum, 20 ps minimum
input drive                  ``BUFx2_ASAP7_75t_R``           ``BUFx2_ASAP7_75t_R``
output load                  2 fF                            2 fF
===========================  ==============================  ==============================

The port budget leaves 70% of the cycle to the block and 60% to a unit, as
in synthesis. In the first layout of the whole block the minimum latency was
90 ps. Its hold repair put in about 45,000 buffers, many of them on the
inputs, and one input path lost its setup slack to them.

Equivalence
-----------

``eq-unit`` builds a reference of the RTL of one unit at the parameters of
its build and proves the routed netlist against it, with the stages of its
synthesis as hints. The unit jobs name no reset.

``eq-top`` does the same for the whole block at the reduced build. Its job
names the reset, so ``rst_n`` is held at 0 for 4 cycles and both designs are
compared from the reset state, because without it the checker found no
relation between the registers of the two designs and asked for the reset to
be named. No proof of a routed or synthesized netlist of the whole block has
given an answer:

==========================  ==========  =====================================
netlist                     budget      result
==========================  ==========  =====================================
synthesized                 30 min      no answer (exit 2), 6.5 GB
routed, first run           70 min      no answer (exit 2), 6.3 GB
routed, second run          44 min      no answer (exit 2), 6.1 GB
routed, second run, reset   33 min      no answer (exit 2), 5.5 GB
==========================  ==========  =====================================

In the last run the checker's hint named the second flop of the reset
synchronizer (``u_rst_sync.sync_q[1]``) as having no partner in the
reference. ``EQ_TOP_FILES`` can name the file list of the RTL that the
netlist was laid out from, where ``rtl/`` has moved on since.

Gate-level run
--------------

The synthesized netlist of the reduced build runs ``smoke`` in the
simulator from unknown register values (``make gls``, with ``GLS_NETLIST``
set to ``build/synth-htm_top/htm_top.v`` and ``SYN_PARAMS`` to the build).
The routed netlist of the second run of the whole block was run the same
way. The testbench checks that every control output is 0 or 1 on each of
the four falling edges after the release of reset.

=========================  ================  ================  ================
figure                     RTL               synthesized       routed
=========================  ================  ================  ================
make target                ``gls-rtl``       ``gls``           ``gls``
checks                     145 passed        145 passed        145 passed
simulated                  3,277 cycles      3,277 cycles      3,277 cycles
control outputs            known             known             known
wall time, peak memory     3 s               15 s, 0.7 GB      17 s, 0.8 GB
=========================  ================  ================  ================

The commands were::

    make gls-rtl SYN_PARAMS="NUM_PORTS=2 NUM_DESTS=2 NUM_CELLS=32 NUM_BANKS=4"
    make gls GLS_NETLIST=build/synth-htm_top/htm_top.v \
      SYN_PARAMS="NUM_PORTS=2 NUM_DESTS=2 NUM_CELLS=32 NUM_BANKS=4"

``make gls`` now binds the cycle watchdog of the test flow into the
testbench, because the flow judges no run without its report.

Units at the default size
-------------------------

``make pnr-unit UNIT=<module>`` synthesizes one unit alone with
``syn/unit.sdc``, lays it out with ``syn/layout/config.mk`` and
``syn/layout/unit.sdc``, checks the reports with ``scripts/check_pnr.py`` and
proves the routed netlist equal to the RTL (``eq-unit``). The runs below used
``PNR_CORES=4`` on the shared machine. These runs gave the virtual clock of
the ports fixed latencies for the unit's own tree (1,550 to 1,700 ps for
``htm_buf``, 300 to 450 ps for ``htm_rd``), because the neighbours that drive
and take its ports sit on the same tree. ``make pnr`` now takes the arrival
of the unit's own tree at every step instead, and neither unit has been laid
out that way.

htm_buf
~~~~~~~

The unit has 169,648 cells, 44,945 flops and 256 macros after synthesis
(217,501 cells and 49,041 flops in the first run, with enables on the wide
registers). Both runs were at 20% utilization, a core of 3.74 mm².

==================================  =======================  =======================
figure                              first run                second run
==================================  =======================  =======================
port virtual clock                  90 to 200 ps             1,550 to 1,700 ps
wide registers                      with enables             without enables
setup WNS after placement, WC       -1,883 ps (recovery      -2,352 ps (recovery
                                    from ``rst_n``),         from ``rst_n``), ideal
                                    -1,663 ps (enable of a   clock against the late
                                    port register)           port clock
clock tree                          49,297 sinks, 1,548 to   45,201 sinks, 1,743 to
                                    1,665 ps                 1,785 ps
end                                 stopped in the repair    stopped in the repair
                                    after the tree at        after the tree at
                                    17.7 GB                  14.9 GB
wall time                           about 40 minutes         13 minutes
==================================  =======================  =======================

Runs were stopped when they passed 14 GB. In the first run every input
missed hold by more than a nanosecond against the 200 ps virtual clock. The
second run gave the ports the latency of the tree and a tree with 42 ps of
skew, but the repair after the tree still grew past the limit before it
reported. No routed netlist exists, so neither run reached the equivalence
step. The next steps are to find what the repair spends its memory on (the
reset tree to about 650 asynchronous pins across the core is one candidate) and
to lay the buffer out in a core closer to its macros.

The layout settings now place the 256 macros by a script of their own: each
256-bit column of a bank stands as a column pair of four levels, whose two
macros face each other across a 30 um channel with their pins, and the
column pairs stand in four tiers of eight, two above and two below a band of
200 um across the middle for the crossbars. The core is 812 x 1,560 um
(1.27 mm², against 3.74 mm² at 20%), and every port sits on the left or
right edge within 400 um of the middle. Placement was run by hand on these
settings, outside ``make pnr``:

==================================  =======================  =======================
figure                              timing-driven placement  wire-length placement
==================================  =======================  =======================
end                                 stopped at 5.06 GB in    placed in 927 s, peak
                                    global placement, after  3.02 GB
                                    477 s
slew buffers after placement        -                        126,185
setup WNS after placement, WC       -                        -2,191 ps (output
                                                             ``buf_rd_ret_data``),
                                                             -997 ps recovery from
                                                             ``rst_n``
==================================  =======================  =======================

By wire length alone the return registers and the write port registers still
spread over the whole core height. The timing-driven placement, the clock
tree and the rest of ``make pnr-unit UNIT=htm_buf`` have not been run on
these settings, so no routed netlist of the unit exists.

htm_rd
~~~~~~

The two runs of this section are from the RTL before the egress word was
registered, when the unit had 58,952 cells, 14,599 flops and 108 macros after
synthesis. The present RTL has 112,904 cells and 27,917 flops, and its layout
is in Results of the units. The unit is laid out at 20% utilization. Its clock tree reaches the registers 405 to
645 ps after the clock pin at the slow corner.

==================================  ======================  ======================
figure                              first run               second run
==================================  ======================  ======================
port virtual clock                  300 to 450 ps           300 to 450 ps
hold repair margin                  25 ps                   10 ps
clock tree latency at WC            405 to 645 ps           365 to 611 ps
hold buffers (limit reached)        19,228                  18,590
setup WNS after the tree, WC        +10.0 ps                +7.1 ps
standard cells after layout         138,418                 not routed
routed nets, unrouted               133,885, 0
route DRC and antenna violations    0
setup WNS at WC                     -81.6 ps, TNS -3,992
hold WNS at WC                      -84.3 ps, TNS -211,593
setup WNS at BC                     +399.3 ps
hold WNS at BC                      -97.6 ps, TNS -217,346
``check_pnr.py``                    FAIL                    FAIL (global route)
equivalence                         not reached             not reached
wall time, peak memory              18 min, 2.4 GB          13 min, 1.9 GB
==================================  ======================  ======================

In the first run the hold repair stopped at its buffer limit (19,228
buffers) with 14,282 endpoints still short, and took setup slack that the
setup repair did not win back. The worst setup path runs from
``m_axis_tready`` into the frame state of an output, the worst hold paths
from ``buf_rd_ret_data`` into a reorder-buffer RAM and from the egress
register to ``m_axis_tdata`` at the fast corner. The second run, with a
smaller hold margin, again reached the buffer limit, and its global route
failed on congestion (4% of the die over capacity, up to 212% near the
corner at 19 x 125 um where the ports and the hold buffers crowd). The first
run is the best figure. The hold misses come from the skew of the unit's own
tree (about 245 ps between registers and RAM clock pins) against one virtual
clock for both the inputs and the outputs at both corners, so a fix is in the
constraints of the ports or the tree, not in the RTL.

The joined netlist of the default build that ``make synth`` writes
(``build/synth/htm_top.v``) runs ``smoke`` in the same way with ``make gls``,
with macro models whose read data is unknown after every cycle without a
read. On the RTL of commit ``c7a99e6`` it passed with 1,473 checks over 9,118
cycles in 149 s beside other jobs, and every control output was known on the
four edges after reset.
