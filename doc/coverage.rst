Hartland-TM code coverage
=========================

We measure line and branch coverage of the RTL in Verilator over every test
of ``make test``, and collect the cover points of the top-level test plan
from the same runs. The target is 90% of the lines and 90% of the branches of
``rtl/``, and a hit on every cover point of the plan.

Measurement
-----------

The Verilator models of ``make test`` are the coverage models. Every model
is built with ``--coverage-line --coverage-user``, and every Verilator run
writes its own coverage file next to its status
(``build/test/run/<run>.vl.dat``). Coverage therefore costs no build of its
own. ``make coverage`` runs nothing. It reads the runs of the last
``make test`` (or ``make ci``, which runs it after the tests) and writes its
results to ``build/coverage/``.

Runs that the test lists mark ``+sim_only`` (``top.sched_commits`` and
``qm.p16``) and the sweep builds, top-level and unit, have no Verilator run
and add nothing to the figures (Hartland-TM top-level verification, Test flow).

Only runs that pass count towards the figures. A failing run is listed and
left out, because its checks did not hold. The step fails, whatever the
figures, when a run of the test list did not run, when a passing run wrote
no coverage file, when a coverage file holds a line that is not a coverage
point, or when ``verilator_coverage`` fails or runs into its wall-clock limit
(``COVERAGE_TIMEOUT``, 900 s).

The script reads the coverage files itself and keeps the points of files
under ``rtl/`` only.

* A line is a source line inside the body of a line or branch point. It is
  covered when any point that holds it was hit in any instance or build.
* A branch is one arm of an ``if`` (including an implied ``else``), one arm
  of a ``?:`` operator, or one case item. It is counted once per source
  location, over all instances and builds.

The summary gives lines and branches per unit (the folder under ``rtl/``)
and in total. The same table per file is written to
``build/coverage/files.txt``, the uncovered lines and branches to
``build/coverage/uncovered.txt``, and ``verilator_coverage`` writes the
merged file ``build/coverage/merged.dat`` and annotated sources in
``build/coverage/annotated/``.

When the target is missed, the step fails unless the known-issues list has a
bullet that starts with ````coverage````. It then prints the figures with
"known issue" and passes. Flow errors fail in every case.

Exclusions
----------

``dv/coverage_exclusions.txt`` holds one exclusion per line: the file, the
lines and the reason. The lines are a number, a range, or the text of one
line in double quotes. The text follows the code when other lines of the file
move, and it must match exactly one line. Only code that cannot be reached by
design may be excluded. An excluded line drops out of both figures. An
exclusion that holds no coverage point, or whose code was hit in a run, fails
the target, so the list cannot go stale or hide reachable code.

======================================  ==================================  ==================================
file                                    lines                               reason
======================================  ==================================  ==================================
``rtl/drain/htm_drain_pkt.v``           ``default: pkt_state_q <=           default arm of the packet-path
                                        ST_SELECT;``                        state machine, state 7 is never
                                                                            encoded
``rtl/drain/htm_drain_uplink.v``        ``default: upl_state_q <=           default arm of the uplink state
                                        ST_IDLE;``                          machine, states 6 and 7 are never
                                                                            encoded
``rtl/common/asap7/htm_ram_sp.v``       18-72                               constant functions of the macro
                                                                            shape table
``rtl/common/asap7/htm_ram_1r1w.v``     19-49                               the same in the two-port wrapper
``rtl/common/asap7/htm_ram_shape.vh``   7-28                                constant functions that pick the
                                                                            macro shape
======================================  ==================================  ==================================

Verilator instruments constant functions as run-time code, although they
only run during elaboration.

Cover points
------------

The test plan's cover points are the ``cover property`` statements of the
bound checker on ``htm_top``. Each one must be present in the coverage files
and hit at least once.

The truncated frame must be hit on each uplink. Verilator merges the points of
a cover property inside a generate loop into one point for all indices, so the
checker writes this cover out once per uplink index, as ``c_truncated_0`` to
``c_truncated_15``, each in a generate ``if`` on ``NUM_PORTS``. The script
expects one point for every uplink of the default build (``NUM_PORTS`` as
declared in ``htm_top``, eight) and fails the check when one of them is
missing or was never hit. The other covers in the loop need a hit at one index
only. Cover points of the unit checkers are printed for information only.

Results
-------

Coverage adds about a third to the CPU time of a model build and about half to
the run time of a test in Verilator, measured on the top-level model with the
smoke test. That is far less than the separate coverage builds it replaces.

The truncated-frame points were read from three Verilator runs of the
default build, taken with ``make test-one`` and followed by ``make coverage``
(which fails for the runs of the list that were not taken):

======  ================  ===============  =======================  =====
uplink  ``sched_jitter``  ``sched_sinks``  ``sched_down_midframe``  total
======  ================  ===============  =======================  =====
0       1                 0                1                        2
1       2                 0                0                        2
2       3                 0                0                        3
3       5                 0                0                        5
4       4                 1                0                        5
5       0                 0                0                        0
6       4                 2                0                        6
7       5                 3                0                        8
======  ================  ===============  =======================  =====

None of these three truncates a frame on uplink 5. In a full ``make ci``
(``.ci/run`` on a clean clone, all 73 Verilator runs, 65 of them passing and
counted) the tests truncate 114 frames, and every uplink has at least 5:

======  ===  ===  ===  ===  ===  ===  ===  ===
uplink  0    1    2    3    4    5    6    7
======  ===  ===  ===  ===  ===  ===  ===  ===
frames  14   20   17   5    14   16   20   8
======  ===  ===  ===  ===  ===  ===  ===  ===

The same run gives the figures below, and every cover point of the plan is
hit (``make coverage`` in that run).

======  =============  ======  ===============  ======
unit    lines          %       branches         %
======  =============  ======  ===============  ======
adm     171 of 183     93.4    57 of 58         98.3
buf     61 of 61       100.0   16 of 16         100.0
common  72 of 72       100.0   52 of 52         100.0
csr     318 of 332     95.8    142 of 144       98.6
drain   602 of 604     99.7    253 of 256       98.8
ing     415 of 417     99.5    174 of 176       98.9
qm      393 of 393     100.0   156 of 156       100.0
rd      213 of 213     100.0   86 of 86         100.0
sched   476 of 482     98.8    165 of 170       97.1
total   2,721 of       98.7    1,101 of 1,114   98.8
        2,757
======  =============  ======  ===============  ======

The ``common`` row adds the generic wrappers (53 lines, 40 branches) and
their ASAP7 overlays (19 lines, 12 branches). The runs left out are the eight
known failures of Verilator in the known-issues list, so what only they reach
is not counted.
