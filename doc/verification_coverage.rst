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

Measured with ``dv/coverage.sh build/cov/all`` and ``JOBS=4`` over the
112 instrumented tests of ``make test``. 110 tests passed. The new
playback tests ``top:uc4`` and ``top_twr:uc4`` failed on snapshot and
decision mismatches, as they also do without coverage, so their data is
not in the figures and the run as a whole failed. The figures are those
of the passing tests.

=====================  ==================  ==================  ============
File                   Lines               Branches            Cover points
=====================  ==================  ==================  ============
``nb_acc.sv``          52/52               20/20               2/2
``nb_acc_csa.sv``      none                none                none
``nb_clk_gate.sv``     3/3                 2/2                 none
``nb_core.sv``         12/12               10/10               none
``nb_csr.sv``          197/197             30/30               2/2
``nb_dec.sv``          68/68               24/24               2/2
``nb_dec_delay.sv``    19/19               6/6                 none
``nb_feat.sv``         28/28               2/2                 none
``nb_feat_mht.sv``     76/76               18/18               none
``nb_feat_pair.sv``    21/21               4/4                 none
``nb_feat_sine.sv``    6/6                 2/2                 none
``nb_fsel.sv``         34/34               8/8                 none
``nb_lnk.sv``          79/79               19/20 (95.0 %)      none
``nb_lnk_align.sv``    75/77 (97.4 %)      25/26 (96.2 %)      none
``nb_lnk_frame.sv``    51/51               16/16               none
``nb_mdl.sv``          110/110             40/40               2/2
``nb_mon.sv``          82/82               30/30               3/3
``nb_ram_sp.sv``       5/5                 4/4                 none
``nb_rst_sync.sv``     5/5                 2/2                 none
``nb_sort.sv``         30/30               2/2                 none
``nb_spy.sv``          239/241 (99.2 %)    97/98 (99.0 %)      3/3
``nb_top_obj.sv``      none                none                none
``nb_top_twr.sv``      none                none                none
``nb_tree.sv``         11/11               6/6                 none
``nb_tree_bank.sv``    4/4                 none                none
``nb_tree_engine.sv``  36/36               4/4                 none
``nb_ttc.sv``          103/103             42/42               none
Total                  1346/1350           413/416             14/14
                       (99.7 %)            (99.3 %)            (100 %)
=====================  ==================  ==================  ============

A file with no points contains only instances and continuous assignments
without ``?:``. The points not hit are:

=============================  ===============================================
Point                          Behaviour not tested
=============================  ===============================================
``nb_lnk.sv`` line 274,        ``LINK_ERRORS`` saturating at its maximum. No
``?:`` then arm                test gives one link enough errors.
``nb_lnk_align.sv`` lines      The misaligned flag raised at the read, when the
212 and 213                    entry held for a slot carries another crossing
                               ID than the slot.
``nb_spy.sv`` lines 306 and    A read of ``SPY_START``. Only writes of it are
307                            tested.
=============================  ===============================================

The passing top-level tests take 52 of the 98 branches of ``nb_spy``, so
its figure rests on its own unit bench.

Run time
--------

The run took 754 s on a shared 8-core machine with a load of 10 to 19.
Building took 641 s, almost all of it for the two top-level benches,
because the unit benches were already built in the same folder and
Verilator skipped them. The tests took 111 s. A first run from an empty
folder took 1432 s, of which 1305 s was building (``unit/lnk`` alone
1021 s and ``top`` 719 s). The instrumented top-level tests ran 1.8 to
2.3 times as long as the same tests built without coverage at the same
time (``uc1`` 19.0 s against 8.4 s). Build times could not be compared
under an equal load, so the cost of the instrumented build is not known.
