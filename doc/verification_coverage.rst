Code coverage
=============

Code coverage is measured with Verilator's own instrumentation. The test
runner ``dv/run_tests.sh`` builds every bench with ``--coverage-line
--coverage-user`` and the configuration file ``dv/coverage.vlt``, and every
test that passes writes its own data file (``<bench>/data/<test>.dat``
under the output folder). A run of ``make test`` therefore leaves the data
of every test. ``make coverage`` calls ``dv/coverage.sh`` with the same
test list (``TESTS``), which merges the data of that run when it passed on
the current sources, and runs the tests itself otherwise. The data files
are merged with ``verilator_coverage --write``. The figures are the
totals of the tool's own summary, and the cover points are looked up in
the sources that the tool annotates. The project counts no point
itself.

.. code-block:: sh

   make coverage                                # data of make test, or a run of its own
   dv/coverage.sh build/cov                     # every test of make test, run here
   dv/coverage.sh build/cov unit/mon:window_1   # bench:test[:plusargs], as run_tests.sh takes them
   dv/coverage.sh --reuse build/test build/cov  # data of a passing run in build/test
   make test TESTS="unit/dec:banks"             # a shorter list, whose data
   make coverage TESTS="unit/dec:banks"         # is reused by the same list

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
User           One point per ``NB_COVER`` property of the RTL and copy of its
               module.
=============  ==================================================================

Continuous assignments without ``?:`` carry no point. A line point counts
whenever its block is evaluated, whatever the data, so the branch figure
says more about the tests than the line figure. Toggle, expression and FSM
coverage are not measured and show as 0 of 0 in the tool's summary.

Counting
--------

``verilator_coverage`` keeps each point once per module specialization
and bench hierarchy, and its summary counts every such copy as a point of
its own. A parameterized module gets one specialized name for each set of
parameter values it is built with (``nb_acc__Bz1``, for example), and a
module that several benches build appears once under the hierarchy of
each of them. A bench that builds a module with parameters of its own
therefore adds a full set of that module's points, and a point that only
one copy can reach counts as missed in every other copy. The judged line
and branch figures are these totals, and they are lower than a count in
which each place of the source counts once, hit when any copy is hit. The summary that
``verilator_coverage --annotate`` prints holds one line per point type,
such as ``line : 92.5% (1090/1178)``, and ``coverage.sh`` takes the hit
and total counts from the parentheses of the ``line`` and ``branch``
lines.

A cover point is judged from the annotated source, where
``--annotate-points`` writes every copy of every point on a line of its
own, marked ``+`` when its count reaches the threshold and ``-`` below it.
The threshold is set to 1 (``--annotate-min 1``), so ``-`` marks exactly
the copies never hit. For every ``NB_COVER`` in ``rtl/*.sv``,
``coverage.sh`` searches the annotated copy of that file with ``grep``
for a line of the form::

   +000012  point: type=user comment=<cover name> hier=<instance>

A cover point passes when at least one of its copies is marked ``+``,
because the cover names a scenario of the test plan and the scenario
needs to occur in one bench only. A cover point with no line in the
annotated source, either marked ``+`` or ``-``, was never built into a
bench and fails.

Cover points
------------

Each ``NB_COVER`` names a scenario that the tests must reach, and compiles
to nothing for synthesis. The first six rows are the corner cases that the
requirements list, each placed in the unit where it arises. A cover point
inside a generate loop has one copy per loop index
(``feature_at_threshold`` has one per node of every engine), and one hit
copy is enough.

==============================  ===================  ==========================================  ====================================
Cover point                     Unit                 Scenario                                    Requirement item
==============================  ===================  ==========================================  ====================================
``equal_pt_ranked``             ``nb_sort``          two neighbouring ranks of a sorted event    Corner case, equal pT values in the
                                                     hold equal pT                               sort
``dphi_at_minimum``             ``nb_feat_pair``     a delta-phi feature leaves as -2,048        Corner case, delta-phi of exactly
                                                                                                 -2,048
``feature_at_threshold``        ``nb_tree_engine``   a node compares a feature equal to its      Corner case, a feature equal to its
                                                     threshold                                   threshold
``cover_request_last_cycle``    ``nb_mdl``           a copy starts in the first cycle of a       Corner case, a commit request in the
                                                     window from a request made in the cycle     last cycle before a window
                                                     before it
``score_saturates_high``,       ``nb_acc``           a class score at 131,071 or at -131,072     Corner case, a leaf sum that reaches
``score_saturates_low``                                                                          saturation
``cover_playback_holds_start``  ``nb_mdl``           a pending commit in an open window is held  Corner case, playback while a commit
                                                     back by a running playback                  is pending
``cover_abort``                 ``nb_mdl``           a commit attempt aborts                     Use case 2, a short window gives an
                                                                                                 abort and a later retry
``cover_abort_copying``         ``nb_mdl``           a copy aborts after it started              Use case 2
``cover_done``                  ``nb_mdl``           a commit completes                          Use case 2
``cover_read_from_macro``,      ``nb_mdl``           a ``MODEL_DATA`` read is answered from the  Shadow model written over APB
``cover_read_from_buffer``                           macro, or from the word fetched earlier
``read_completes``              ``nb_csr_model``     a ``MODEL_DATA`` read completes after its   Shadow model written over APB
                                                     wait state
``cover_set_in_clear``          ``nb_lnk``           a link status flag is set in the cycle of   Write-1-to-clear status
                                                     its clear
``access_refused``              ``nb_csr``           an access is answered with ``pslverr``      Registers
``mon_read``                    ``nb_csr``           a monitor register read returns a nonzero   Use case 4, rate counters
                                                     count
``spy_write_refused``           ``nb_csr``           a spy register write is refused             Spy control
``prescale_passes``             ``nb_dec``           an unerrored event passes its prescale      Prescales
``veto_fires``                  ``nb_dec``           a veto clears the accept of a nonzero word  Veto registers
``decision_at_boundary``        ``nb_mon``           a decision arrives in the cycle a window    Use case 4, counts of the window
                                                     starts
``early_snapshot``              ``nb_mon``           a restart ends a window before its length   Rate counter windows
``raw_count_saturates``         ``nb_mon``           a raw accept count saturates                Rate counters
``cover_wrap``                  ``nb_spy_capture``   capture goes on with the ring full          512-event ring buffer
``cover_arm_at_commit``         ``nb_spy_capture``   an arm meets a completed commit             Use case 4, replay equality
``cover_skip``                  ``nb_spy_playback``  a playback slot falls in a quiet window     Use case 4, playback
``cover_wrap``                  ``nb_spy_range``     a readout or playback range wraps the ring  Use case 4, playback and readout
``cover_backpressure``          ``nb_spy_readout``   the readout stream is held by ``tready``    Spy readout with backpressure
==============================  ===================  ==========================================  ====================================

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
``rtl/nb_pkg.sv``         Lines 1 to 240, 248 to 313, 321 to 379, 383 to 528 and
                          532 to 533, which hold types and constants only. The
                          bodies of the functions ``fold_next``,
                          ``enable_clear_delay``, ``addr_in_range`` and
                          ``tree_from_rows`` are measured, and their points count
                          in ``nb_pkg.sv``. ``enable_clear_delay`` is called in
                          constant expressions only and has no points.
========================  ========================================================

No line of the RTL proper is excluded. A new exclusion must name the file
and the lines, with the reason. ``coverage.sh`` fails when a line of a
function in ``nb_pkg.sv`` falls inside an excluded range, or when the
whole file is excluded, so the ranges must follow any change to the
package.

Pass rule
---------

The run passes only when all of these hold:

* every bench builds, every test passes by the rules of ``run_tests.sh``,
  and every passing test of a Verilator bench leaves its data file;
* ``verilator_coverage`` merges and annotates the data without an error,
  and its output holds the ``Coverage Summary`` block with exactly one
  readable ``line`` total and one ``branch`` total;
* every point lies in a file named ``rtl/...`` relative to the
  repository, because the annotated sources are written by file name
  alone, and a file reached by two paths would lose the points of one;
* line and branch points, as the summary counts them, are each at least
  90 % hit, and neither total is zero;
* every ``NB_COVER`` in ``rtl/*.sv`` has a point in the annotated source,
  and at least one copy of it is hit.

A missing summary, a total that cannot be read or a cover point that
cannot be found fails the run like a figure under the target. A test
listed in ``dv/known_failing.txt`` that fails does not fail the run, and
its data file is deleted, so it adds nothing to the figures. The
self-tests of the reference model (``unit/model`` and ``unit/align``) are
plain C programs with no RTL, which run but leave no data.

The output folder holds the merged data (``merged.dat``), the tool's
output with its summary (``annotate.log``), every RTL source annotated
with every point and its count (``annotated/``), and the list of source
lines that carry a copy of a point never hit (``missed.txt``). In the
annotated sources such a line is marked ``%`` when none of its points was
hit and ``~`` when some were. When the tests run in ``coverage.sh``
itself, the output folder also holds one folder per bench with its build
log, test logs and data files.

Results
-------

The figures below are the totals that ``verilator_coverage`` printed in
the last full run of ``make coverage`` under ``.ci/run`` from a fresh
clone of commit ``9d6b593``, which merged the data of the ``make test``
run before it (339 tests, all passing, with no listed known failure). The cover
point row counts the ``NB_COVER`` properties of which at least one copy
was hit in that data.

==============  ==========================  ======
Type            Points hit (tool summary)   Target
==============  ==========================  ======
Line            1,097 of 1,181 (92.9 %)     90 %
Branch          1,460 of 1,512 (96.6 %)     90 %
Cover point     27 of 27 ``NB_COVER``       all
==============  ==========================  ======

Most
of the line and branch points not hit belong to the copy of ``nb_csr``
that the resync bench (``unit/resync``) builds with parameters of its own
and of which it drives only the resync path. The others are the ``else
if`` arm that saturates a missing-HT sum at its negative limit
(``nb_feat_mht.sv``, function ``saturate_feature``), the implicit
``else`` of the write enable in ``nb_ram_2p.sv``, whose only user, the
output delay line, writes in every cycle, and the tail-row branch of
``copy_row`` in ``nb_mdl.sv``, which the tool counts at the call that
forms the macro address, where only tree rows are ever passed.
