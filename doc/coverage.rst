Hartland-TM code coverage
=========================

We measure line and branch coverage of the RTL in Verilator over every test
of ``make test``, and collect the cover points of the top-level test plan
from the same runs. The target is 90% of the lines and 90% of the branches of
``rtl/``, and a hit on every cover point of the plan.

Measurement
-----------

``make coverage`` builds each testbench and parameter set once more with
``--coverage-line --coverage-user``, using the same Verilator command line as
the tests, and runs every unit and top-level test on it in parallel. The
results go to ``build/coverage/``. Only runs that pass count towards the
figures. A failing run is listed and left out, because its checks did not
hold. A testbench that cannot be built, or a passing run that writes no
coverage file, fails the target.

The files of the passing runs are merged with ``verilator_coverage``. The
script then reads the merged file itself and keeps the points of files
under ``rtl/`` only.

* A line is a source line inside the body of a line or branch point. It is
  covered when any point that holds it was hit in any instance or build.
* A branch is one arm of an ``if`` (including an implied ``else``), one arm
  of a ``?:`` operator, or one case item. It is counted once per source
  location, over all instances and builds.

The table gives lines and branches per file and in total. Uncovered lines and
branches are written to ``build/coverage/uncovered.txt``, and annotated
sources to ``build/coverage/annotated/``.

Exclusions
----------

``dv/coverage_exclusions.txt`` holds one exclusion per line: the file, a line
or range, and the reason. Only code that cannot be reached by design may be
excluded. An excluded line drops out of both figures. An exclusion that holds
no coverage point, or whose code was hit in a run, fails the target, so the
list cannot go stale or hide reachable code.

====================================  ======  ================================================
file                                  lines   reason
====================================  ======  ================================================
``rtl/drain/htm_drain_pkt.v``         234     default arm of the packet-path state machine,
                                              state 7 is never encoded
``rtl/drain/htm_drain_uplink.v``      345     default arm of the uplink state machine, states
                                              6 and 7 are never encoded
``rtl/common/asap7/htm_ram_sp.v``     20-98   constant functions that pick the macro shape,
                                              evaluated during elaboration only
``rtl/common/asap7/htm_ram_1r1w.v``   21-75   the same in the two-port wrapper
====================================  ======  ================================================

Cover points
------------

The test plan's cover points are the ``cover property`` statements of the
bound checker on ``htm_top``. Each one must be present in the merged file and
hit at least once. The truncated frame must be hit on each uplink.

Verilator merges the points of a cover property inside a generate loop into
one point for all indices. The hits of ``c_truncated`` on the separate uplinks
therefore cannot be told apart, and the script reports that check as failed
until the cover is written so that each uplink has its own point. Cover
points of the unit checkers are printed for information only.

Results
-------

No complete run has finished yet. The first run was started on a heavily
loaded machine, where the Verilator build of the top-level testbench with
coverage had not finished compiling after an hour. The unit models took
up to 45 minutes. The figures will be entered here from
``build/coverage/summary.txt`` once a run completes.
