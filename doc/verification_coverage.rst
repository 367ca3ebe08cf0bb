Code coverage
=============

Code coverage is measured by ``dv/coverage.sh`` with Verilator's own
coverage counters. The script builds every bench of ``make test`` again
with ``--coverage-line`` and ``--coverage-user``, runs each test with its
own data file (``+verilator+coverage+file+``), merges the files with
``verilator_coverage --write`` and counts the points that fall in the RTL.
Files under ``rtl/`` are counted, except the package of constants
(``nb_pkg.sv``). Bench code, the reference model and the Verilator
libraries are not counted.

.. code-block:: sh

   dv/coverage.sh build/cov                   # every test of make test
   dv/coverage.sh build/cov unit/lnk:faults   # bench:test[:plusargs], as run_tests.sh
   dv/coverage.sh build/cov --report          # merge and report the data in build/cov again

With ``--report`` the script neither builds nor runs anything, so its
result says nothing about the tests, which must be taken from the run
that wrote the data. ``JOBS`` sets the number of benches built and tests run at a time (4 by
default) and ``TEST_TIMEOUT`` the limit of one test in seconds (1200 by
default). Each bench is compiled with ``-j 2``. ``make coverage`` runs
the script on every test and is part of ``make ci``.

Metrics
-------

=============  ==================================================================
Metric         Definition
=============  ==================================================================
Line           A source line inside the statement range of a Verilator line or
               branch point. It is hit when any point over it has a count above
               zero.
Branch         One arm of an ``if``, a ``case`` or a ``?:``, in procedural code
               and in continuous assignments. An ``if`` without ``else`` has an
               implicit ``else`` arm.
Cover point    One ``NB_COVER`` property of the RTL.
=============  ==================================================================

Points are merged over benches and instances by file, line, column and
kind, so an arm counts as taken when any test of any bench took it.
Note that Verilator places line points on whole blocks and branch bodies,
so a statement counts as run whenever its block is evaluated, whatever
the data. Continuous assignments carry no line point. The branch figure
is therefore the more telling of the two. As an example, the single test
``unit/lnk:disabled`` reaches 94.9 % of the lines of ``nb_lnk`` and 85 %
of its branches.

Toggle, expression and FSM coverage are not measured. The reference model
self-test (``unit/model:selftest``) is a C program with no RTL and is not
run by the script.

Pass rule
---------

The run passes only when all of these hold:

* the total line coverage and the total branch coverage of the RTL are
  each at least 90 %;
* every cover point of the RTL is hit;
* every bench builds, every test passes by the rules of ``run_tests.sh``
  and writes its data file;
* every line of the data file and of the waiver list parses, and every
  waiver matches at least one coverage point;
* every RTL file with procedural code has coverage points, which shows
  that some bench built it.

A failing test listed in ``dv/known_failing.txt`` does not fail the run,
and its data is left out of the merge.

The output folder holds one folder per bench with its build log, test
logs and data files, and the merged data (``merged.dat``), the list of
lines and branches not hit (``uncovered.txt``) and the sources annotated
by ``verilator_coverage --annotate`` (``annotated/``).

Exclusions
----------

Exclusions are listed in ``dv/coverage_waivers.txt``, one a line: the RTL
file, a line, a range of lines or a regular expression on the source
text, and the reason. A waived line is left out of the line count, and
every branch and cover point that starts on it is left out of the other
counts. Every applied waiver is printed with its reason.

The list is empty. Every line and branch that was not hit can be reached
through the ports, so none of them is excluded.

Results
-------

Measured by ``make coverage`` in a run of ``make ci`` from a fresh clone,
over every test of ``make test`` (113 instrumented tests, all passing).

=====================  ==================  ==================  ============
File                   Lines               Branches            Cover points
=====================  ==================  ==================  ============
``nb_lnk.sv``          79/79               19/20 (95.0 %)      none
``nb_lnk_align.sv``    75/77 (97.4 %)      25/26 (96.2 %)      none
``nb_spy.sv``          241/241             98/98               3/3
every other file       all hit             all hit             all hit
Total                  1348/1350           414/416             14/14
                       (99.9 %)            (99.5 %)            (100 %)
=====================  ==================  ==================  ============

``nb_acc_csa.sv``, ``nb_top_obj.sv`` and ``nb_top_twr.sv`` contain only
instances and continuous assignments without ``?:`` and carry no points.
The points not hit are:

=============================  ===============================================
Point                          Behaviour not tested
=============================  ===============================================
``nb_lnk.sv`` line 274,        ``LINK_ERRORS`` saturating at its maximum. No
``?:`` then arm                test gives one link enough errors.
``nb_lnk_align.sv`` lines      The misaligned flag raised at the read, when the
212 and 213                    entry held for a slot carries another crossing
                               ID than the slot.
=============================  ===============================================

Run time
--------

In the ``make ci`` run above, ``make coverage`` took 326 s on an 8-core
machine, building every bench again with coverage and running every
test. The benches are built at ``-O0``, as in ``make test``.
