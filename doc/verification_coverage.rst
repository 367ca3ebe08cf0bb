Code coverage
=============

Code coverage is measured with Verilator's own instrumentation. The test
runner ``dv/run_tests.sh`` builds every bench with ``--coverage-line
--coverage-user`` and the configuration file ``dv/coverage.vlt``, and every
test that passes writes its own data file (``<bench>/data/<test>.dat``
under the output folder). A run of ``make test`` therefore leaves the data
of every test. ``make coverage`` calls ``dv/coverage.sh``, which merges the
data of that run when it passed on the current sources, and runs the tests
itself otherwise. The data files are merged with ``verilator_coverage
--write`` and the merged file is counted by ``dv/coverage_count.py``.

.. code-block:: sh

   make coverage                                # data of make test, or a run of its own
   dv/coverage.sh build/cov                     # every test of make test, run here
   dv/coverage.sh build/cov unit/mon:window_1   # bench:test[:plusargs], as run_tests.sh takes them
   dv/coverage.sh --reuse build/test build/cov  # data of a passing run in build/test

Reuse of a test run
-------------------

When a run starts, ``run_tests.sh`` computes a stamp from the content of
every file under ``rtl/`` and ``dv/``, the Verilator version, the coverage
and C optimization settings, and the list of tests in the order given.
A run in which no test failed other than a listed known issue, and whose
sources did not change while it ran, writes that stamp to ``stamp`` in
its output folder, beside ``results``, which holds the outcome of each
test. ``coverage.sh --reuse DIR`` merges the data in ``DIR`` only when the
stamp there equals the stamp of the current tree and test list. Data of
another tree, of other settings or of other tests is never merged, and in
those cases the tests are run again. Only the data files of the tests that
passed in that run are merged, and each of them must be present.

Points
------

The figures count coverage points as Verilator places them, not source
lines. A point is hit when its merged count is above zero.

=============  ==================================================================
Type           Points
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

Continuous assignments without ``?:`` carry no point. A line point counts
whenever its block is evaluated, whatever the data, so the branch figure
says more about the tests than the line figure. Toggle, expression and FSM
coverage are not measured and show as 0 of 0 in the tool's summary.

Counting
--------

The data holds each point once per module specialization and bench
hierarchy. A parameterized module gets one specialized name for each set
of parameter values it is built with (``nb_acc__Bz1``, for example), and
a module that several benches build appears once under the hierarchy of
each of them. The summary of ``verilator_coverage`` counts every such copy
as a point of its own, so a bench that builds a module with parameters of
its own adds a full set of that module's points.

The judged figures count each point once, at its place in the RTL source.
A source point is identified by the file (relative to the repository),
the line, the column, the point type and the comment that names the arm
(``block``, ``if``, ``else``, ``cond_then``, ``cond_else``, the cover name
and so on). It is hit when any specialization in any bench hit it. A point
that exists in some specializations only, such as one in a ``generate``
branch, counts once. ``make coverage`` prints the per-specialization
figures beside the judged ones.

The counter is checked at every run in two ways. From the same merged
file it also counts the points per specialization and bench, and
``coverage.sh`` fails unless those totals equal the tool's summary for
each type. Before the merged data is counted, the counter is run on the
made-up data file ``dv/tests/cases/coverage_points.dat``, whose counts
are known and kept in ``dv/tests/cases/coverage_points.txt``, and any
difference fails the run. That file holds a point in two specializations
hit in one of them, a point missed in two benches, one source file named
once by a relative and once by an absolute path, a line with two points
in one column, a cover point hit in one specialization, a cover point of
the RTL without data, and one point written twice.

Exclusions
----------

``dv/coverage.vlt`` is a Verilator configuration file that every bench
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

* every bench builds, every test passes by the rules of ``run_tests.sh``,
  and every passing test of a Verilator bench leaves its data file;
* every line of the merged data can be read and every point lies in a file
  under ``rtl/``;
* the points counted per specialization equal the tool's summary for
  line, branch and user points;
* line and branch source points are each at least 90 % hit;
* every ``NB_COVER`` in ``rtl/*.sv`` has a source point, and every one of
  them is hit.

A test listed in ``dv/known_failing.txt`` that fails does not fail the
run, and its data file is deleted, so it adds nothing to the figures. The
self-tests of the reference model (``unit/model`` and ``unit/align``) are
plain C programs with no RTL, which run but leave no data.

The output folder holds the merged data (``merged.dat``), the tool's
summary (``annotate.log``), the counter's output (``count.txt``), which
lists every source point not hit, and the sources annotated with every
point and its count (``annotated/``). Only sources with a point below the
tool's default threshold of 10 are written there. In them such a point is
prefixed with ``-``, a point never hit shows the count ``000000``, and a
source line is marked ``%`` when all of its points are below the threshold
and ``~`` when some are. When the tests run in ``coverage.sh`` itself, the
output folder also holds one folder per bench with its build log, test
logs and data files.

Results
-------

The data below is that of a run of ``make coverage`` under ``.ci/run``
from a fresh clone, which merged the data of the ``make test`` run before
it (255 instrumented tests, all passing), with a layout running on the
same machine. The
source figures were counted from that run's merged data by
``dv/coverage_count.py``, and the per-specialization figures are the
tool's summary of the same data.

==============  ====================  ==========================  ======
Type            Source points hit     Per specialization          Target
==============  ====================  ==========================  ======
Line            398 of 399 (99.7 %)   1,090 of 1,178 (92.5 %)     90 %
Branch          499 of 502 (99.4 %)   1,443 of 1,496 (96.5 %)     90 %
Cover point     21 of 21              54 of 67                    all
==============  ====================  ==========================  ======

The source points not hit in that run are the ``else if`` arm that
saturates a missing-HT sum at its negative limit (``nb_feat_mht.sv``,
function ``saturate_feature``, one line and one branch point) and the
implicit ``else`` of the write enable in ``nb_ram_2p.sv``, whose only
user, the output delay line, writes in every cycle, and the tail-row branch
of ``copy_row`` in ``nb_mdl.sv``, which the tool counts at the call that
forms the macro address, where only tree rows are ever passed. Most of the
per-specialization points not hit belong to the copy of ``nb_csr`` that
the resync bench (``unit/resync``) builds with parameters of its own and
of which it drives only the resync path.
