Code coverage
=============

Code coverage is measured with Verilator's own instrumentation over every
test of ``make test``. ``make coverage`` calls ``dv/coverage.sh``, which
runs the tests through the test runner ``dv/run_tests.sh`` with
``NB_COVERAGE=1``. Every bench is then built as for ``make test`` (same
sources, same C optimization level, assertions on), with
``--coverage-line --coverage-user`` and the configuration file
``dv/coverage.vlt`` added. Each passing test writes its own data file
(``+verilator+coverage+file+``), the files are merged with
``verilator_coverage --write``, and the line and branch totals are the
ones that ``verilator_coverage --annotate`` prints in its coverage
summary. Cover points are judged from the annotated sources, as described
under the pass rule.

.. code-block:: sh

   dv/coverage.sh build/cov                   # every test of make test
   dv/coverage.sh build/cov unit/mon:window_1 # bench:test[:plusargs], as run_tests.sh takes them

``JOBS`` sets the number of benches built and tests run at a time (all
cores by default), and ``TEST_TIMEOUT`` the limit of one test in seconds
(1200 by default). Data files left in the output folder by an earlier run
are deleted first, so they are never merged into a new result.

Metrics
-------

The figures are coverage points as Verilator counts them, not source
lines. A point is hit when its merged count is above zero.

=============  ==================================================================
Metric         Points
=============  ==================================================================
Line           One point per block of statements: the body of an ``always``
               block or function, the body of each ``if`` and ``else`` arm,
               each ``case`` item and each ``else if``. A point may span several
               source lines, and a line may carry several points.
Branch         Two points per ``if`` (the ``else`` arm is implicit when not
               written) and two per ``?:`` (then and else), in procedural code
               and in continuous assignments.
User           One point per ``NB_COVER`` property of the RTL.
=============  ==================================================================

Every point belongs to the module that Verilator placed it in, and a
parameterized module gets one specialized name for each set of parameter
values it is built with (``nb_acc__Bz1``, for example). Points are merged
over tests, benches and instances where that name is the same, so a point
counts as hit when any of them hit it. Each specialization keeps points of
its own, so a module built with several parameter sets (``nb_acc`` in the
two builds, ``nb_tree`` at 8, 32 and 128 trees) counts each of its points
once per specialization in the line and branch totals, hit or missed in
each. Continuous assignments without ``?:`` carry no point. A line point
counts whenever its block is evaluated, whatever the data, so the branch
figure says more about the tests than the line figure. Toggle, expression
and FSM coverage are not measured and show as 0 of 0 in the summary.

Exclusions
----------

``dv/coverage.vlt`` is a Verilator configuration file that the coverage
build reads. Each ``coverage_off`` entry in it carries its reason in the
comment above it. Verilator creates no points in an excluded range, so an
excluded line counts neither as hit nor as missed.

========================  ========================================================
Excluded                  Reason
========================  ========================================================
``dv/*``                  Testbench code, which is not part of the measured design.
``*verilated_std.sv``     The simulator's own ``std`` package, which is not part of
                          the design either.
``rtl/nb_pkg.sv``         Types, constants and functions, whose statements are
                          counted in the files that call them.
========================  ========================================================

No line of the RTL proper is excluded. A new exclusion must name the file
and the lines, with the reason.

Pass rule
---------

The run passes only when all of these hold:

* every bench builds, and every test passes by the rules of
  ``run_tests.sh`` and leaves its data file;
* the summary has a line, a branch and a user entry, each with at least
  one point;
* line points and branch points are each at least 90 % hit;
* every cover point is hit in at least one specialization of its module.

The user figure of the summary is printed but not judged, because it
counts a cover point once per specialization. Cover points are judged from
the annotated sources instead, which list every point of every
specialization under its source line, by file and cover name.

A test listed in ``dv/known_failing.txt`` that fails does not fail the
run, and its data file is deleted, so it adds nothing to the figures. The
self-tests of the reference model (``unit/model`` and ``unit/align``) have
their own build scripts and no RTL. They are reported as not instrumented
and skipped.

The output folder holds one folder per bench with its build log, test logs
and data files, the merged data (``merged.dat``), the summary
(``annotate.log``) and the sources annotated with every point and its
count (``annotated/``). Only sources with a point below the tool's
threshold are written there. In the annotated sources a point below the tool's
default threshold of 10 is prefixed with ``-``, a point never hit shows the
count ``000000``, and a source line is marked ``%`` when all of its points
are below the threshold and ``~`` when some are.

Results
-------

The figures below were printed by ``make coverage`` in a run of ``.ci/run``
from a fresh clone, over every test of ``make test`` (194 instrumented
tests, all passing), with a layout running on the same machine.

==============  ==============  ======  ==========================
Metric          Points hit      Points  Target
==============  ==============  ======  ==========================
Line            909 (91.8 %)    990     90 %
Branch          1,281 (95.3 %)  1,344   90 %
Cover point     16              16      all, in any specialization
==============  ==============  ======  ==========================

The summary's user figure in that run was 42 of 49, because it counts
each cover point once per specialization of its module. Line and branch
points are counted the same way, so a bench that instantiates a module with
parameters of its own adds a full set of that module's points. The resync
bench (``unit/resync``) does this for ``nb_csr``, of which it drives only
the resync path. The same data without the resync bench gives 878 of 886
line points (99.1 %) and 1,215 of 1,254 branch points (96.9 %), so 73 of
the 81 line points not hit in this run are in that specialization.

The points not hit are those marked in ``annotated/`` of that run.
