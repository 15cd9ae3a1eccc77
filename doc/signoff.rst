Sign-off
========

We lay out the whole block, ``htm_top``, at a reduced build through the stock
OpenROAD flow and check the routed result at the slow (WC) and fast (BC)
corners of ASAP7 at 480 MHz. The default build (about 1.6 million cells) and
the smallest swept build (825,212 cells) are far above what the flow takes in
one run on this machine, and the queue manager alone is about 700,000 cells
at the default size, so a layout of each unit alone cannot close for every
unit. The layout of single units at the default size is kept as
``make pnr-unit UNIT=<module>``, and its results are in the known issues.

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
with the buffer or the number of VOQs. The build therefore has 242,592 cells,
63,661 flops and 62 RAM macros (36 ``fakeregfile_32x46`` in the read path, 24
in the ingress and 2 ``fakeregfile_64x64`` in the schedule table). A build
with NUM_DESTS=4 and NUM_CELLS=256 gave 249,116 cells, so the count hardly
moves with those two. Neither build reaches the 50,000 to 150,000 cells we
aimed for, but the flow lays this one out in 34 to 37 minutes on three cores.

No test line names this build, so it was first run in the simulator with
``make gls-rtl``, which runs ``smoke`` on the RTL with the bound checkers.
It passed with 145 checks over 3,277 cycles.

Flow
----

``make pnr`` runs three steps, none of them in CI:

#. ``pnr-synth`` synthesizes ``htm_top`` at ``PNR_PARAMS`` with the
   synthesis constraints into ``build/synth-htm_top``.
#. ``pnr-layout UNIT=htm_top`` runs the flow with ``syn/layout/config.mk``
   and ``syn/layout/htm_top.sdc`` on that netlist, then
   ``scripts/check_pnr.py`` on its reports.
#. ``eq-top`` proves the routed netlist equal to the RTL at the same
   parameters.

After the final report the flow sources ``syn/layout/signoff.tcl``, which
writes the worst and total negative setup and hold slack of each corner and
the count of unrouted signal nets to ``6_signoff.rpt``. The check fails on a
missing report, result or section, on a route DRC or antenna violation, on an
unrouted net, on a port (``clk`` excepted) without both a minimum and a
maximum delay in the final SDC, and on negative setup or hold slack at either
corner.

======================  ============  ==================================================
setting                 value         reason
======================  ============  ==================================================
core utilization        30%           room for the macros and the hold buffers
place density           0.50
corners                 WC and BC     slow and fast NLDM libraries, RVT
hold margin             25 ps         detailed routing took about 8 ps of it
setup margin            50 ps         detailed routing took about 45 ps in the first run
cores                   3             ``PNR_CORES``
======================  ============  ==================================================

Constraints
-----------

The ports are timed against a virtual clock, ``clk_io``, whose source latency
stands for the insertion delay of the neighbours' clock tree. Every port but
``clk`` has a minimum and a maximum delay, ``rst_n`` included. ``rst_n``
reaches only the asynchronous pins of the reset synchronizer, whose recovery
and removal are timed.

===========================  ==================================
item                         value
===========================  ==================================
clock ``clk``                2,083 ps (480 MHz)
uncertainty                  60 ps setup, 20 ps hold
``clk_io`` source latency    150 ps minimum, 200 ps maximum
input delay                  625 ps maximum, 20 ps minimum
output delay                 625 ps maximum, 20 ps minimum
input drive                  ``BUFx2_ASAP7_75t_R``
output load                  2 fF
===========================  ==================================

The port budget leaves 70% of the cycle to the block, as in synthesis. The
first run had a minimum latency of 90 ps. Its hold repair put in about
45,000 buffers, many of them on the inputs, and one input path lost its setup
slack to them.

Results
-------

The second run is the one that the settings above give. Both ran with
``PNR_CORES=3`` while the machine was shared with other jobs (a load of about
19 on 8 cores).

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
change of the RTL. Before placement, synthesis at this build misses the slow
corner by 167 ps at the row register of a reorder-buffer RAM in the read path
(``pnr-synth``). The repairs of the layout close that path.

Equivalence
-----------

``eq-top`` builds a reference of the RTL with the parameters of the build
and proves the routed netlist against it with the stages of its synthesis as
hints, as ``eq-unit`` does for a unit. Its job names the reset, so ``rst_n``
is held at 0 for 4 cycles and both designs are compared from the reset
state. The per-unit jobs name no reset, and ``htm_adm`` and ``htm_sched``
pass without one.

With the reset named, the proof of the routed netlist of the second run
gave no answer either (exit 2 after 33 minutes, 5.5 GB), so the
routed netlist of the whole block is not proved equal to its RTL. The
checker started from the reset and again found no relation between the
registers of the two designs. Its hint named the second flop of the reset
synchronizer (``u_rst_sync.sync_q[1]``) as having no partner in the
reference. ``eq-top`` gives the proof 40 minutes, and this run had 33.

==========================  ==========  =====================================
netlist                     budget      result
==========================  ==========  =====================================
synthesized                 30 min      no answer (exit 2), 6.5 GB
routed, first run           70 min      no answer (exit 2), 6.3 GB
routed, second run          44 min      no answer (exit 2), 6.1 GB
routed, second run, reset   33 min      no answer (exit 2), 5.5 GB
==========================  ==========  =====================================

The first three proofs named no reset. At the end of both routed ones the
checker found no relation between the registers of the two designs and asked
for the reset to be named (``rst_n`` at 0), because without it the netlist
may start in a state that the RTL lacks.

The routed netlist was laid out from the RTL before the latest timing changes
to the frame links, the schedule table, the packet path and the free return
arbitration. The proof with the reset therefore reads a file list of that RTL
(``EQ_TOP_FILES``). ``make eq-top`` takes ``6_final.v`` and the stages of
synthesis from the build folder and does not lay the block out again.

Gate-level run
--------------

The synthesized netlist of the build runs ``smoke`` in the simulator from
unknown register values (``make gls``, with ``GLS_NETLIST`` set to
``build/synth-htm_top/htm_top.v`` and ``SYN_PARAMS`` to the build). The
routed netlist of the second run was run the same way. The testbench checks
that every control output is 0 or 1 on each of the four falling edges after
the release of reset.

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
``PNR_CORES=4`` on the shared machine. A unit with a deep clock tree of its own
gives that tree's insertion delay to the virtual clock of its ports
(``PNR_PORT_LATENCY_<module>`` in the Makefile), because the neighbours that
drive and take its ports sit on the same tree.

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

htm_rd
~~~~~~

The unit has 58,952 cells, 14,599 flops and 108 macros after synthesis, and
is laid out at 20% utilization. Its clock tree reaches the registers 405 to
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
