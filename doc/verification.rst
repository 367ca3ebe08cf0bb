Verification
============

The block is verified against one transaction-level reference model,
written in C from the interface specification and called over DPI by
every testbench that needs expected values. Testbenches are plain
SystemVerilog classes. Every test uses fixed seeds, has a cycle watchdog,
counts its checks and fails if it checked nothing. Assertions are on in
every run (``verilator --assert``).

Reference model
---------------

The model (``dv/model``) computes the features, tree leaves, class scores
with exact accumulation and one saturation, cut algorithms, prescales and
due vectors, mask and veto, default decisions, epochs and the monitor
counts. It has no notion of time: the testbenches decide when a commit
takes effect and which slot an event is read in, from the rules of the
specification. Its own self-test checks hand-worked cases of the
specification (``unit/model:selftest``).

The link alignment is modeled once, in its own part of the model
(``dv/model/nb_align.c``), at the level of records and slots. It is fed
every cycle with the beats at the link ports, the ``CTRL.ENABLE`` level and
the cycle of each resync, and it gives the slot grid and crossing
numbering with scheduled restarts, the records assembled by the framing
checkers, the lock and lead of each link, the slot each record is written
to with its flags, the read of every slot (event or empty, cause bits,
per-link error bits, payload) and the link status and error counts with
the cycle in which each change is written. A ``LINK_STATUS`` clear is given
to the model between the steps of the cycle before its access cycle and of
the access cycle. A change is handed out only after the step of its own
cycle, so that a clear of that cycle is already applied to it, and a bit
that a clear names in the cycle of its set is reported as new whether it
was set before or not. The ``nb_lnk`` unit bench runs
it over the planned stimulus of a test before the run and checks the
event record, the slot timing of ``nb_ttc`` and the link status in every
cycle. The top-level bench runs it beside the design and takes from it
the crossing and errors of every decision, the spy's cause and link error
bits, ``LINK_STATUS``, ``LINK_ERRORS`` and the ``LINK_ERROR`` and
``RESYNC`` causes. Its self-test (``unit/align:selftest``) checks
hand-worked cases of the link alignment rules. These include a
missing-beat flag set one cycle before, in and one cycle after the access
cycle of a clear, with the flag clear or already set before, and a flag set
in the access cycle of a clear once ``LINK_ERRORS`` has saturated. The
expected new bits, status and count of each case follow the clear rule of
the interface specification (Interrupts).

Test inputs are made by the project: random ensembles from
``dv/tests/gen_ensemble.py`` and one ensemble fitted in NumPy to
Gaussian-mixture events by ``dv/tests/fit_ensemble.py``. Both write into
``dv/tests/cases``.

Test plan
---------

=====================  ===============================================================
Bench                  What it checks
=====================  ===============================================================
``unit/lnk``           framing faults, lead lock and relock, a relock through flagged
                       records, orbit wrap at 3,561 with leads 0 to 3, resync with early
                       links and traffic across the restart, an ambiguous crossing ID
                       across a restart, a replaced restart that leaves records of the
                       other numbering for the read to flag, a wrong ID matching a
                       waiting slot, faults on every link, ``LINK_ERRORS`` saturating on
                       every link, the quiet window, reset in traffic and at each of the
                       4 phases, playback hook
``unit/mdl``,          commit start conditions, a request in the last cycle before a
``unit/mdl4``          window, the last eligible start cycle and the one after it,
                       aborts and retries, a window closing on the last row, back-to-back
                       commits and the epoch hold, a disable, a restart and a reset in
                       mid-copy with reads in the window's last cycle and the one after
                       it, refusals, 261 rows in order within 300 cycles, epoch
                       and bank wrap, shadow reads at the tightest APB spacing and of
                       a word just written, a shadow write in and just before the
                       commit request and one in the first pending cycle, reads in
                       the first cycle after a copy, at 128 and 4 trees
``unit/csr``,          every register's reset value and access type in both builds,
``unit/csr_twr``       causes and the interrupt, refusals, RESYNC_DELAY 16, 17 and 255,
                       the object feature registers unmapped in the tower build,
                       MODEL_DATA, an access in the first cycle after reset, the
                       registered RESYNC and COMMIT strobes in the completion cycle,
                       monitor, spy and sine answers registered on their load strobes
                       in the setup phase, the monitor and spy strobes in exactly the
                       setup phases of reads and writes in their ranges, the unit
                       request strobes in the completion cycle, and a
                       ``LINK_STATUS`` read right after a clear whose access cycle
                       sets one of the cleared flags, on every link
                       (``clear_meets_set``)
``unit/resync``        ``nb_csr`` and ``nb_ttc`` together: the run start and restarts
                       by ``CTRL.RESYNC`` written in each phase of the grid at delays 17
                       to 21, 37 and 255, and the pin and the register in the same and
                       in neighbouring cycles, before a scheduled restart, in its cycle
                       and before the run start, each against the cycles of the
                       specification's formulas and the C alignment model, with the
                       restart scheduled from the resync cycle on. ``CTRL.ENABLE``
                       cleared two cycles before, one cycle before and in a restart
                       cycle (``enable_restart``) and the run-start cycle, also with a
                       restart scheduled behind the run start (``enable_run_start``).
                       In every disabled cycle there is no restart and no restart
                       scheduled, and ``running`` is set only in the cycle after a
                       clear that met no restart or run start
``unit/sort``          ties in every position, all 16 equal, random events
``unit/feat``          delta-phi -2,048 and 2,047, deltaR squared and HT saturation,
                       DR2_SHIFT at every value with sums on each side of the bound,
                       HT threshold equality, phi on the quadrant edges, missing HT
                       saturation, table writes, random events at full rate, tower
``unit/tree``,         4 distinct trees per engine in each of the two banks at 8, 32
``unit/tree32``,       and 128 trees, back-to-back events alternating banks, the
``unit/tree128``       inactive bank written while events of the active bank are in
                       flight, phase-distinct trees in both banks with a check that a
                       field of another slice would change the result, features equal
                       to thresholds, indices 0 and 63, full rate and gaps, reset
``unit/acc``,          saturation at both ends, the mixed-sign review case, random
``unit/acc_twr``       leaves, both builds, each case in both banks, events of both
                       banks back to back, bias writes into the inactive bank under
                       traffic, reset
``unit/dec``           prescales 0, 1, 2 and 2^24-1, prescale writes, enable clears
                       with the last events of the old run as late as the
                       specification allows, mask and veto, errored and replayed
                       events, events of both banks back to back, cut writes into
                       the inactive bank under traffic, output delay 0, 1, 37 and
                       63, every delay from 0 to 63 with decisions every cycle,
                       OUT_DELAY changed in the cycle a record enters, mask, veto
                       and default changed every cycle under traffic, a reset
                       with records in the line, and a prescale write in every
                       cycle from 4 before an event's scores to 4 after its cut
                       stage, with live, errored and replayed events
``unit/mon``           windows of 1, 2 and 5 orbits, restarts, a stopped monitor,
                       saturation, registers, ``MON_WINDOW`` writes completing one
                       cycle before, in and one cycle after a window start, with the
                       snapshot cycles and counts of that window and the next, and
                       65,538 windows of one 16-crossing orbit, with ``MON_SEQ``
                       read after every snapshot across its wrap from 65,535 to 0
                       and the counts of the snapshots around it (``seq_wrap``)
``unit/spy``           capture with and without wrap, stops with decisions in flight,
                       readout with backpressure, playback, refusals, reset, the
                       committed bit, including an ``ARM`` in the completion cycle,
                       ``READ`` and ``PLAY`` judged in the first stopped cycle,
                       ranges that end at, wrap past or reach beyond the entries
                       captured, playbacks ended by ``STOP`` and by the end of the
                       run, command combinations and ``SPY_LEN`` values, the cycle
                       in which ``stopped`` is set after each kind of stop, an
                       ``ARM`` in the drain and as ``stopped`` is set, the ring
                       start after a rearm, the cycles in which ``reading`` and
                       ``playing`` clear, a playback across crossing restarts,
                       commands held in setup for one to five cycles and answered
                       after each of them, a setup held across the end of a drain,
                       a readout, a playback or a stopped run, ``ARM`` and ``READ``
                       completing in the cycle of the last readout beat or of the
                       last replayed entry and in the two cycles after, the end
                       of the run in each slot phase of a playback, and in every
                       test the answer flops held in each cycle that follows one
                       without the setup strobe
``top``                use cases 1, 2, 3 and 5 of the object build, directed corner
                       cases, the model cause before the first commit, spy and
                       monitors, ``SPY_START``, a stopped monitor, and the link,
                       commit, reset, register, spy status, interrupt and monitor
                       tests listed below
``top_twr``            use cases 1, 2 and 3 of the tower build, directed corner cases,
                       a restart in mid-copy, accesses that meet an epoch change, a
                       partly written model, the unmapped feature registers
=====================  ===============================================================

The wrap of ``MON_SEQ`` is tested in the monitor's unit bench, driven
through its ports, because 65,536 snapshots need at least 4.2 million
cycles (windows of one orbit of 16 crossings) and the top-level
testbench simulates about 1,800 to 2,800 cycles per second at 128 trees
in either build, so such a run would take 25 to 40 minutes. The unit
bench takes 10 s for it, built at ``-O1`` without coverage.
``EVENT_COUNT`` and ``ERROR_COUNT`` cannot be preset through any port or
register, and 2^32 events do not fit a simulation, so their wrap is
proved instead (formal verification document, Register counts).

The tests whose names end in ``_xinit`` run from a random initial value
of every flop and memory word (``+verilator+rand+reset+2`` with a fixed
seed): one test of ``unit/sort``, one of ``unit/feat``, two each of
``unit/lnk`` and ``unit/mdl``, and three each of ``top`` and ``top_twr``. The ``unit/lnk``,
``unit/mdl`` and top-level benches check the outputs in reset from the
first clock, so they drop the reset at time 0 with a falling edge. A reset
that is low from time 0 has no edge and would leave the
asynchronous-reset flops at their random values until that clock. The
other tests start from the simulator's zero state.

At the top level the reset reaches the logic through a synchronizer and
retiming flops whose outputs can themselves start low. The flops behind
them then see no falling edge at time 0 and hold their random values until
the first rising clock edge,
which is why the interface specification defines the ports in reset only
from that edge. The top-level bench samples the ports 1 ns after every
falling clock edge, so its in-reset checks start after the first rising
edge in every test. It also logs the port values before that edge. They
are random when the seed starts the retiming flops low and all low when
they start high, because their falling edge then resets the flops at
time 0.

=================================  ====  ==========================================  =====
Test                               Seed  Control outputs before the first edge       CPU s
=================================  ====  ==========================================  =====
``top:directed_xinit``             3     all low                                     30
``top_twr:directed_xinit``         3     all low                                     29
``top:commit_traffic_xinit``       8     all low                                     14
``top_twr:commit_resync_xinit``    8     all low                                     8.7
``top:partial_model_xinit``        5     all low                                     17
``top_twr:partial_model_xinit``    5     all low                                     17
=================================  ====  ==========================================  =====

All six run to the end, with every decision and epoch checked against
the reference model, except the word, accept and scores that
``partial_model_xinit`` leaves uncompared. The CPU times are for one run
with the bench already built.

The top-level scoreboard checks every decision at its exact cycle, L plus
``OUT_DELAY`` cycles after the last beat, against the model, and fails on
any decision that is missing, extra or late. The latency histogram must
have one bin. A top-level test also fails when it ends with a decision
still expected, a spy readout beat still due or a playback entry not yet
replayed, so a test must wait for its last decision before it ends.

The use-case tests with a random trigger menu draw ``MASK`` as the AND of
three random words and take ``VETO`` from algorithms that fire rarely.
These are ``uc1``, ``uc2``, ``uc3``, ``uc3_random``, ``uc4``, ``uc4_mon``
and ``uc2_resync`` of the object build and ``uc1``, ``uc2`` and ``uc4`` of
the tower build. Before the run the testbench draws 1,000 sample events in
the way the run draws its own, from a generator seeded by the run's, and
evaluates on them every model that the test loads from the case files.
Scores and raw results are formed with the leaves of the reference model
and the score and cut rules of the interface specification. Unmasked
algorithms are then taken in random order into ``VETO`` as long as the
share of sample events with a raw bit in ``VETO`` stays within a target
drawn from 20 to 60 percent under each of those models. When no
algorithm fits alone, the one with the smallest share is taken. Prescales
stay random. A veto of random words alone, about four algorithms at common
rates (5 to 95 percent in the case files), would veto nearly every event
and leave the accept at 0 almost throughout. ``uc5`` keeps
the settings of the fit (no mask and prescales of 1) and takes its veto
in the same way from its own 2,000 events, and its list of differing
events applies that veto to the floating-point decision. ``uc3_tower``
keeps a fixed menu with no mask or veto. The variant models that
``uc2_resync`` builds during its run play no part in the draw.

Each of these tests, ``uc3_tower`` and ``uc5`` included, prints how many
unerrored live decisions it compared and how many of them have an accept
of 1. It fails unless the accept is 1 on at least 5 percent of them and 0
on at least 5 percent. The counts are those of the reference model, which
every compared decision must match.

=======================  ===================  =========  =============
Test                     Decisions compared   Accept 1   Make target
=======================  ===================  =========  =============
``top:uc1``              20,000               15,158     ``make test``
``top:uc2``              18,949               15,674     ``make test``
``top:uc2_resync``       6,620                3,799      ``make test``
``top:uc3``              2,226                1,598      ``make test``
``top:uc3_random``       3,349                2,632      ``make test``
``top:uc4``              8,964                7,849      ``make test``
``top:uc4_mon``          1,457                744        ``make test``
``top:uc5``              2,000                1,213      ``make test``
``top_twr:uc1``          20,000               9,797      ``make test``
``top_twr:uc2``          18,949               10,016     ``make test``
``top_twr:uc3_tower``    1,305                1,139      ``make test``
``top_twr:uc4``          8,964                6,221      ``make test``
=======================  ===================  =========  =============

The top-level testbench predicts every commit from the specification: the
cycle the copy starts, the abort when a window closes, a restart takes
effect or the block is disabled, and the epoch change in the cycle after
the last row. A window that reaches the orbit end is clipped there and
closes at the orbit end, also when the window of the next orbit opens at
crossing 0. The reference model then evaluates each event with the bank
of its epoch. When an access completes in a read cycle in which the epoch
changes, the testbench evaluates the event of that read first, with the
old bank, and then applies the access with the commit completed. A
``SPY_CTRL`` command, a ``CTRL.ENABLE`` clear or a ``MON_WINDOW`` write that
completes in a read cycle is likewise applied after that read, so a monitor
window that starts in the access cycle of a ``MON_WINDOW`` write takes the
old length. A ``SPY_CTRL`` command that completes in slot phase 3 acts at
the read of the next cycle. A playback
holds a pending copy back until the cycle in which ``SPY_STATUS.playing``
clears, and the copy can start in that cycle. A replayed
event is evaluated by the model of the current epoch with its captured due
vector, and it must equal its capture when no commit has completed since
the capture was armed. No test writes a register that decides a replay
between a capture and its playback. The ``tready`` outputs are checked in every cycle
of every top-level test. The testbench also keeps ``STATUS`` as the block
should sample it in each cycle, so that a read can be checked against the
value of its setup cycle.

Every APB read that the testbench expects the block to accept is also
applied to the reference model, so its ``MODEL_ADDR`` advances on an
accepted ``MODEL_DATA`` read as on a write, and each ``MODEL_DATA`` access
fails the test when the model's address differs from the testbench's own.

The testbench records which shadow words have been written since reset,
and a commit of a model with a word never written fails the test unless
the test asks for it (``partial_model`` run with ``+unflagged_commit``
fails so). The word, accept and scores of an unerrored event
evaluated by such a bank are then not compared, and neither are the word
and accept of later events while an algorithm with a prescale of 2 or
more has a counter advanced by such an event. Every other output of these
events is compared as usual. A spy readout of entries captured under such
a bank and the monitor's raw and pass counts of their window are not
modeled.

The monitor model of the testbench starts a window at the run start, at
every restart and after every ``MON_WINDOW`` orbit starts, and moves the
counts of the reference model to a snapshot when a window ends, in cycle
``r + L - 1``. A run start after a disable ends the window that the run
before left open, as a restart does, with a snapshot unless the monitor is
stopped. The window that runs from reset has length 0, so the first run
start takes no snapshot.

The spy model of the top-level testbench keeps the captured entries with
their decisions from the reference model, oldest first. It predicts the
outcome of every ``SPY_CTRL``, ``SPY_START`` and ``SPY_LEN`` write from the
refusal rules of the interface specification, takes the range of an
accepted ``READ`` or ``PLAY`` when the command completes, and wraps it at
the number of entries held. Every readout beat is compared with the entry
that the range selects, and every replayed decision is evaluated from the
captured entry, with its payload as captured whatever ``LINK_EN`` holds at
the replay. Every slot read while a playback runs, a skipped
quiet-window slot included, drops its live records without an event. A
playback ends at its last entry, at a ``SPY_CTRL.STOP`` or when
``CTRL.ENABLE`` is cleared, and the entries not yet read are dropped. The spy model also predicts the status cycles. It sets
``stopped`` at ``r + L``, or in the second cycle after the ``STOP`` when
that is later, and abandons the stop on an ``ARM`` before that cycle. It
clears ``reading`` in the cycle after the last beat that the bench sees
transferred, and ``playing`` in the cycle after the read of the last entry
or after a ``STOP``, and in the second cycle after a write that clears
``CTRL.ENABLE``. ``SPY_STOPPED`` and ``SPY_DONE`` are set in the cycle of
that status change. The refusal rules use these bits, the range and
``STATUS.running`` as they stand in the setup cycle of the command, before the read of that
cycle, and an accepted command acts in its access cycle.
Every ``SPY_STATUS`` read that completes is compared with the model's
``stopped``, ``reading`` and ``playing`` bits and entry count in its setup
cycle, and every ``SPY_FIRST`` read with the oldest entry then. The
``capturing`` bit is compared too, except in the setup cycles of the
command or errored read that changes it and of the next cycle, in which
the specification does not give its value.

The testbench starts a monitor window at the run start, at every restart
and at each orbit start that ends a window, and each start ends the window
that is open. A window that a ``CTRL.ENABLE`` clear leaves open therefore
ends at the next run start, with its snapshot in ``r + L - 1`` of that
run's first read ``r``, and with none when its length is 0. The window
that runs from reset has length 0, so the first run start takes no
snapshot.

The testbench sets every ``INT_CAUSE`` bit in the set cycle that the
interface specification gives for its cause (Interrupts), after the
accesses that complete in that cycle. An ``INT_CAUSE`` clear whose access
cycle is the set cycle therefore leaves the cause set, and a clear one
cycle later removes it. ``LINK_ERROR`` is set in the cycle after a set
that the alignment model reports as new, including a set that meets a
``LINK_STATUS`` clear in its own cycle. The cause
check at the end of most top-level tests compares an ``INT_CAUSE`` read
and ``irq_o`` in its completion cycle with the causes and ``INT_ENABLE``
as the model held them at the end of the cycle before. The spy tests
below enable only the spy causes and check ``irq_o`` against the model in
every cycle.

The top-level testbench takes the tree count as its ``NUM_TREES``
parameter, a multiple of 4. The ensembles in ``dv/tests/cases`` hold 128
trees, and a build with fewer trees loads the first trees of a case with
its bias and cut rows. The testbench passes ``NUM_TREES`` to the top as
its ``NumTrees`` parameter. With ``NB_GATE`` defined, it instantiates a
synthesized netlist, which has no parameters, in place of the RTL (see
Implementation results, Gate-level runs).

Every top-level test is written for any tree count from 4 up. Windows,
copy times and the slots that carry traffic around an epoch change are
computed from the row count of the build (``2 NUM_TREES + 5``), and the
hand-built models move their bias so that the score rails are reached
with few trees. Every top-level test of both builds but
``restart_copy_read``, which fails at every size, the window end tests
and ``model_addr_read``, which were run at 128 trees only,
``status_clear_read``,
``link_clear_set``, ``cause_clear_set``, ``cause_clear_end``,
``sine_readback``, ``restart_edges``, ``mon_run_start``, ``play_link_en``,
the six spy tests named below and the register, interrupt and monitor
tests passes at 4, 8 and 32 trees, in runs outside CI with
``-GNUM_TREES`` added to the bench file lists. ``status_clear_read`` was
run at 4 and 128 trees in both builds, and so were
``spy_read_end_meet``, ``spy_play_end_meet``, ``spy_commit_play_end``,
``spy_play_run_start`` and ``spy_disable_play``, each with the same result
at both sizes. ``link_clear_set`` and ``cause_clear_set`` were run at 8
and 128 trees in both builds and gave the same results at both sizes.
``spy_play_start_cycle``, ``cause_clear_end`` and ``sine_readback`` were
run at 4, 8 and 128 trees in the builds that have them, and passed at each
size. ``mon_run_start`` and ``play_link_en`` were run at 4 and 128 trees in
both builds and passed at both sizes. ``restart_edges`` has been run at 128
trees only. ``make test`` runs
them all at 128. The sizes differ in these tests:

* ``uc2`` and ``uc2_resync`` use the longest window that is too short for
  the copy, ``(rows + 1) / 4`` crossings (65 at 128 trees, 3 at 4 trees).
* ``commit_resync`` and ``uc2_resync`` place the restart inside the copy
  when the copy outlasts the resync delay (``commit_resync`` sets
  ``RESYNC_DELAY`` to 17 for this, which reaches down to 8 trees). With a
  shorter copy a restart cannot fall inside it, and the restart is
  scheduled before the window opens and ends it 2 slots in, before the copy
  can start.
* ``cause_clear_end`` places one of its restarts inside the copy from 12
  trees up, with ``RESYNC_DELAY`` at 20. With a shorter copy both of its
  restarts are scheduled before the window opens and end it before the
  copy can start.
* ``uc5`` at fewer than 128 trees compares each score with the
  floating-point score of the whole fit less the quantized leaves of the
  trees that the build lacks. Each of those leaves lies within 0.5 of its
  unquantized value, so the bound stays that of the whole fit.

A score on a rail stands for every sum beyond that rail. ``uc5`` accepts
it only when the floating-point score lies beyond the same rail or inside
it by no more than the bound, and compares every other score with the
floating-point score directly.

Requirement coverage
--------------------

Every use case, corner case and reset rule of the requirements has a
top-level test in each build where it applies. The block has one clock
and one reset domain, so the reset rule applies to that one reset.

=============================================  ================================================
Requirement item                               Tests
=============================================  ================================================
Use case 1: 20,000 random events per build at  ``top:uc1``, ``top_twr:uc1`` (5 orbits of 4,000
full rate, every decision at L, one latency    events, all links, one bin at L = 22 and 15)
bin
Use case 2: a commit about every 2,000         ``top:uc2``, ``top_twr:uc2`` (one commit per
events, short windows abort and retry          orbit of 2,311 events, two aborts in windows of
                                               65 crossings, then the retry),
                                               ``top:uc2_resync``, ``top:commit_traffic``,
                                               ``commit_window``, ``commit_coincide``,
                                               ``epoch_wrap`` and ``model_random`` in both
                                               builds
Use case 3: misaligned IDs, missing beats,     ``top:uc3``, ``top:uc3_random`` and
late links, resync in mid-event, recovery      ``top_twr:uc3_tower`` (errored events equal to
within one orbit                               the planned set), ``top:lead3_resync``,
                                               ``commit_errored`` in both builds
Use case 4: replay equality and rate counters  ``top:uc4``, ``top_twr:uc4``, ``top:uc4_mon``,
against the model                              ``top:spy_commit``, ``top:spy_random``,
                                               ``top_twr:spy_random``, ``top:play_link_en``,
                                               ``top_twr:play_link_en``,
                                               ``top:mon_run_start``,
                                               ``top_twr:mon_run_start``,
                                               ``top:spy_stop_error`` and
                                               ``top_twr:spy_stop_error`` (a wrapped ring
                                               replayed whole), ``top:spy_play_chain``,
                                               ``top_twr:spy_play_chain``,
                                               ``top:mon_random``,
                                               ``top_twr:mon_random``
Use case 5: accuracy on the fitted ensemble,   ``top:uc5``
list of differing events
Equal pT values in the sort                    ``top:directed`` (all 16 equal, equal pairs
                                               across links, probe trees), ``top:uc1`` (one
                                               object in ten on 4 pT values)
Delta-phi of exactly -2,048                    ``top:directed`` (pair 0 of a crafted event,
                                               probe trees on feature 32)
A feature equal to its threshold               ``top:directed``, ``top_twr:directed`` (probe
                                               trees)
A commit request in the last cycle before a    ``top:uc2``, ``top_twr:uc2``
window
A leaf sum that reaches saturation             ``top:directed`` (classes 1 and 2 on the
                                               rails, class 0 back in range),
                                               ``top_twr:directed``
Playback while a commit is pending             ``top:uc4``, ``top_twr:uc4``; a playback
                                               during a copy in ``top:spy_commit``
Reset alone, in mid-traffic                    ``top:directed``, ``top_twr:directed`` (each
                                               sub-run resets the last in traffic, released
                                               in each slot phase), ``top:reset_ready`` (in
                                               mid-copy)
An access in the first cycle after reset       every test (an ``ID`` read started in that
                                               cycle), ``top:reset_ready``
Tests from a random initial state              the ``_xinit`` tests of ``unit/sort``,
                                               ``unit/feat``, ``unit/lnk``, ``unit/mdl``,
                                               ``top`` and ``top_twr``
Accesses that meet an epoch change             ``top:commit_meet``, ``top_twr:commit_meet``,
                                               ``top:epoch_meet``, ``top_twr:epoch_meet``
=============================================  ================================================

Commit, reset and register tests
--------------------------------

These top-level tests check the double-banked commit, the ports in reset
and the registers added with them. Each compares every decision with the
reference model at its cycle. The last column is the CPU time of one run
under ``make test`` on an 8-core machine shared with other jobs, with the
bench already built.

=============================  =========================================================  =====
Test                           What it checks                                             CPU s
=============================  =========================================================  =====
``top:commit_resync``          a resync restart in mid-copy aborts it (below 8 trees,     8
                               a restart that ends the window before the copy can
                               start), the 100 events after the restart use the old
                               bank unerrored, and the next window completes the commit
``top_twr:commit_resync``      the same in the tower build                                6
``top:commit_meet``            an epoch change in a read cycle with, in that cycle, a     18
                               ``CTRL.COMMIT`` write, a ``MODEL_DATA`` write, a refused
                               ``MODEL_DATA`` read, a ``SPY_CTRL.ARM`` and a
                               ``SPY_CTRL.STOP``, and a ``MODEL_DATA`` read in the next
                               cycle. The event of that read keeps the old epoch, and
                               at the first commit the model cause. A ``SPY_CTRL.PLAY``
                               in a read cycle leaves that event live
``top_twr:commit_meet``        the same in the tower build                                16
``top:epoch_meet``             ``CTRL`` writes of ``ENABLE`` alone, ``COMMIT``,           26
                               ``RESYNC`` and an ``ENABLE`` clear, a ``MODEL_DATA``
                               write and read, and ``SPY_CTRL`` ``ARM``, ``STOP``,
                               ``READ`` and ``PLAY``, each completing in the read
                               cycle in which ``EPOCH`` increments, with ``STATUS``,
                               ``EPOCH`` and ``INT_CAUSE`` read from the next cycle
``top_twr:epoch_meet``         the same in the tower build                                15
``top:status_edges``           register reads one cycle either side of each timing        32
                               rule: the spy entry count and ``SPY_FIRST`` after
                               captured reads, at the ring wrap and after a ``STOP``,
                               ``STATUS.running`` after an ``ENABLE`` clear in each
                               slot phase, and ``STATUS``, ``EPOCH``, ``INT_CAUSE``
                               and ``irq_o`` around epoch changes. Live records in
                               the window slots that a waiting playback skips give
                               no decision, count or ``EVENT_ERROR``
``top_twr:status_edges``       the same in the tower build                                26
``top:partial_model``          a commit of a model with 38 words never written, on        21
                               purpose: every decision at its cycle with its crossing,
                               epoch, error and playback bits, and the default
                               decision of errored events, through faults, a capture
                               and a playback; then the filled model and a new run
                               with every output compared
``top_twr:partial_model``      the same in the tower build                                11
``top:commit_traffic``         traffic in every window slot while 7 copies run, the       11
                               epoch changing in each of the 4 slot phases, two copies
                               started by the in-flight rule right after a commit
``top:uc2_resync``             use case 2 with a restart in mid-copy, a restart before    26
                               the copy could start, a restart with traffic while a
                               model loads, and a restart in a window too short for
                               the copy; no event lost or duplicated
``top:spy_commit``             ``SPY_STATUS.committed``, playback after a commit against  14
                               the model of the current epoch, playback with no commit
                               equal to the originals, playback during a copy
``top:reset_ready``            writes, beats and a resync held on the ports in reset,     13
                               ``tready`` one cycle after reset ends, an access in the
                               first cycle, a reset in mid-copy with decisions in flight
``top:scan_reset``             a reset in scan test mode: the ports quiet in reset with   9.9
                               writes held on APB, ``tready`` one cycle after
                               ``rst_ni`` rises, an access in the first cycle; then a
                               functional reset and a run of 400 events with a commit
``top_twr:scan_reset``         the same in the tower build                                8.3
``top:lead3_resync``           ``RESYNC_DELAY`` of 17 with lead-3 links and resyncs in    7
                               each slot phase, writes below 17 refused
``top:dr2_shift``              ``DR2_SHIFT`` of 0, 4, 9 and 15 with trees that sit on     11
                               the deltaR codes of their target events
``top_twr:unmapped``           ``HT_THRESHOLD``, ``DR2_SHIFT`` and ``SINE`` refused and   0.7
                               read as 0, disabled and enabled
``top:spy_phase3``             ``SPY_CTRL.ARM``, ``STOP`` and ``PLAY`` completing in      9
                               slot phase 3: the event read in the next cycle is the
                               first captured, is not captured, and is dropped before
                               the first replay; the captured entries read out
``top_twr:spy_phase3``         the same in the tower build                                8
``top:spy_cancel``             a playback ended by ``SPY_CTRL.STOP`` in slot phase 1,     9
                               with a commit pending that then completes, and one
                               ended by clearing ``CTRL.ENABLE`` and followed by an
                               accepted ``ARM``, each with ``SPY_DONE`` and
                               ``SPY_STATUS``. The replayed decisions are those of
                               the spy model's playback end rule
``top_twr:spy_cancel``         the same in the tower build                                8
``top:spy_random``             random ``SPY_CTRL`` commands (one, none or several),       19
                               ``SPY_START`` and ``SPY_LEN`` values at and past the
                               entry count, ``SPY_LEN`` of 0, above 512 and with bit
                               10 set, with traffic, faults and commits. Every access
                               outcome, readout beat and replayed decision is
                               compared with the spy model, and the replay and beat
                               counts with those that the accepted commands give.
                               Ranges wrap on partly filled and full rings. A
                               playback ends at its last entry or at a ``STOP`` in a
                               drawn slot and phase (the cycle of the last entry
                               included), and the last one ends when ``CTRL.ENABLE``
                               is cleared. A ``STOP`` during a readout leaves it to
                               run to its last beat. Each refusal rule and each kind
                               of end must occur
``top_twr:spy_random``         the same in the tower build                                13
``top:link_error_meet``        an ``INT_CAUSE`` clear of ``LINK_ERROR`` completing one    10
                               cycle before, in, and one and two cycles after the cycle
                               in which a misaligned record sets its link status (the
                               cycle after its last beat). The cause reads set
                               afterwards unless the clear completed after that cycle
``top_twr:link_error_meet``    the same in the tower build                                8.2
``top:disable_read``           ``CTRL.ENABLE`` cleared by a write that completes in a     9
                               read cycle: that event gets its decision and counts in
                               ``EVENT_COUNT``, no later slot is read, and a new run
                               after a run-start resync decides every event sent
``top_twr:disable_read``       the same in the tower build                                9
``top:reenable_counters``      every cut met and prescales of 2 to 8, with the block      4.7
                               disabled in the read cycle of a slot and enabled again
                               with ``RESYNC`` two cycles later, while the decisions of
                               the old run are in flight. The last events of the old run
                               decide on the old counters and the new run starts from
                               cleared ones, each trigger word as the model gives it
``top_twr:reenable_counters``  the same in the tower build                                3.6
``top:commit_edges``           a copy that starts with exactly its own length left in     18
                               the window writes its last row in the last window cycle
                               and completes with no abort, and a request one cycle
                               later aborts at the close and stays pending. A
                               ``CTRL.COMMIT`` in the cycle of the last row changes
                               nothing. ``CTRL.ENABLE`` cleared in the cycle before the
                               last row aborts the copy, and in the cycle of the last
                               row lets it complete. ``COMMIT_DONE`` is cleared one
                               cycle before, in and one cycle after the cycle in which
                               it is set
``top_twr:commit_edges``       the same in the tower build                                14
``top:cause_clear_set``        an ``INT_CAUSE`` clear completing one cycle before, in     16
                               and one cycle after the set cycle of each cause but
                               ``LINK_ERROR`` (``SPY_DONE`` after a playback and after
                               a readout), and reads completing in that cycle and two
                               cycles later, with only that cause enabled. The cause
                               reads set and drives ``irq_o`` from the cycle after its
                               set, checked in every cycle, and stays set unless the
                               clear completed after the set
``top_twr:cause_clear_set``    the same in the tower build                                13
``top:restart_edges``          ``CTRL.ENABLE`` cleared two cycles before, one cycle       23
                               before and in the restart cycle of a pin resync, with
                               one-orbit monitor windows. The restart slot is decided
                               and ``MON_SEQ`` advances only for the clear in the
                               restart cycle, and the slot before the restart is
                               always decided. Then a pin resync in the cycle in
                               which a quiet window opens with a commit pending, and
                               one in the cycle before. A ``STATUS`` read right
                               after the resync matches the model, with the restart
                               scheduled and no copy, ``ABORT_COUNT`` shows the
                               abort at the restart, and the retry completes
``top_twr:restart_edges``      the same in the tower build                                20
``top:cause_clear_end``        an ``INT_CAUSE`` clear of ``COMMIT_ABORT`` completing one  8.4
                               cycle before, in and one cycle after its set cycle, and
                               reads completing in that cycle and two cycles later, when
                               a restart ends the window in mid-copy and when it ends
                               the window before the copy could start. The same when an
                               ``ENABLE`` clear in mid-copy ends the window. There the
                               access follows the disabling write on the bus, so a clear
                               completes in the set cycle (disable in slot phase 1) or
                               one cycle after it (phase 2) but not one cycle before,
                               and the reads follow disables in phases 3 and 0. The same
                               for ``RESYNC`` at the run start, by the pin and by a
                               ``CTRL`` write of ``ENABLE`` and ``RESYNC``. ``irq_o`` is
                               checked in every cycle around each set, with only that
                               cause enabled
``top_twr:cause_clear_end``    the same in the tower build                                7.9
``top:sine_readback``          all 256 ``SINE`` entries read 0 after reset and as         8.8
                               written (bits 15:0) after full writes, the first and last
                               entry read first. Writes each followed by a read of the
                               same entry or of another one, at both ends and inside.
                               The whole table rewritten in a quiet window of a running
                               block, each entry read right after its write. The events
                               of each orbit target trees that sit on their missing HT
                               codes under that orbit's table, and every decision
                               matches the model
``top:mon_run_start``          four runs with one-orbit monitor windows, each stopped     7.4
                               inside a window. The window that a disable leaves open
                               ends at the next run start with its snapshot.
                               ``MON_SEQ`` reads the old value when set up in
                               ``r + L - 2``, with ``r`` the first read of the run,
                               and the new one from ``r + L - 1``, and the next
                               window counts the events of the new run only.
                               A window of length 0 left open ends at the next run
                               start with no snapshot or ``MON_SNAPSHOT``. Every
                               snapshot register is compared with the model, and
                               ``MON_SEQ`` and ``MON_EVENTS`` with the counts that the
                               test plans
``top_twr:mon_run_start``      the same in the tower build                                6.3
``top:play_link_en``           a capture with every link enabled, replayed in a new run   6
                               with links 1 and 2 disabled, and a capture under those
                               enables, replayed with every link enabled. Every
                               replayed decision equals its capture, the errored one
                               included, and the readouts hold zeros for the links
                               disabled at the capture
``top_twr:play_link_en``       the same in the tower build, with ``LINK_EN`` 1 and 0      4.9
=============================  =========================================================  =====

The times of ``restart_edges`` are from a run built without coverage
(``NB_COVERAGE=0``).

Model change tests
------------------

The tests below check commits against the edges of the quiet window and
against each other, the shadow readback, errored events and resyncs
around commits and the epoch wrap, and mix them at random. Each compares
every decision with the reference model at its cycle. ``commit_window``,
``commit_coincide`` and ``restart_copy_read`` also compare ``EPOCH``,
``ABORT_COUNT``, ``STATUS`` and the commit causes with the commits and
aborts that the test counts from the rules of the interface
specification. A shadow word read over APB is compared with the reference
model's shadow. The last column is the CPU time of one run built without
coverage (``NB_COVERAGE=0``), two tests at a time on a machine shared with
other jobs, with the bench already built.

===============================  =========================================================  =====
Test                             What it checks                                             CPU s
===============================  =========================================================  =====
``top:shadow_readback``          the whole shadow read back word by word after the load     35
                                 and after each of two commits, with ``MODEL_ADDR``
                                 advancing across every row boundary and into the rows
                                 that do not exist, its reserved bits, refused accesses to
                                 missing rows and with partial strobes leaving the word
                                 and the address, each write followed at once by a read of
                                 the same word, writes refused and reads answered while a
                                 commit requested with the block disabled waits, and reads
                                 whose first access cycle is the cycle before the copy
                                 start (answered), the copy start and the copy (refused)
                                 and the epoch change (answered)
``top_twr:shadow_readback``      the same in the tower build                                28
``top:commit_window``            a window running past the orbit end is clipped there: a    30
                                 copy with exactly its length left before the orbit end
                                 completes, a request one cycle later aborts at the orbit
                                 end, and the retry starts as the next window opens. A
                                 window that starts beyond the orbit or has ``QUIET_LEN``
                                 0 never aborts. Runs started inside the window by the pin
                                 and by a ``CTRL`` write copy from the run-start cycle,
                                 and one started 19 cycles after an epoch change copies
                                 from the first cycle that the in-flight rule allows. A
                                 second resync before the run start ends the window at its
                                 restart, and the copy starts there. A request in the last
                                 window cycle does not abort and one a cycle earlier does.
                                 ``ENABLE`` cleared in the window with the commit waiting
                                 aborts once, ``COMMIT`` written alone in the window
                                 disables the block with no abort, and a window over the
                                 whole orbit ends at the orbit end
``top_twr:commit_window``        the same in the tower build                                25
``top:commit_coincide``          window ends that meet, with every window too short for     16
                                 the copy: a restart in the slot where the window closes
                                 or in its last slot counts one abort, a restart where it
                                 would open none, ``ENABLE`` cleared in its last cycle or
                                 in the read cycle that closes it one, and ``ENABLE``
                                 cleared in the cycle before a restart inside it one. With
                                 the window at crossing 0, a restart where it closes
                                 counts two, because it opens the next window at once, and
                                 ``ENABLE`` cleared in a restart cycle inside it counts
                                 two
``top_twr:commit_coincide``      the same in the tower build                                14
``top:commit_errored``           faults of every kind on single links in every slot, the    13
                                 quiet window included, with errored events read in the
                                 cycle of the first epoch change, next to it and around a
                                 back-to-back second change, and a resync in mid-record
                                 that flags its records and aborts the third copy. A
                                 capture armed before the first commit and replayed after
                                 the retried third commit keeps the model cause of its
                                 early entries and the link causes of the others, and the
                                 rest is evaluated by the current model. The capture is
                                 read out whole and the monitor snapshots are compared
``top_twr:commit_errored``       the same in the tower build                                11
``top:epoch_wrap``               258 commits, one per orbit, each after a change of the     73
                                 biases and of one tree word. The epoch of every decision,
                                 ``EPOCH`` and ``STATUS`` wrap from 255 to 0 with the
                                 model valid, and a capture at epoch 2, replayed at epoch
                                 2 after 256 more commits, finds ``SPY_STATUS.committed``
                                 set and is evaluated by the last model
``top_twr:epoch_wrap``           the same in the tower build                                62
``top:model_random``             8 runs, each with a random orbit, window (too short,       46
                                 exact, longer or with room for two copies, sometimes
                                 clipped), output delay, resync delay and leads. Commit
                                 requests at random cycles, also while pending or copying,
                                 shadow writes with full and partial strobes, shadow
                                 reads, pin and ``CTRL.RESYNC`` resyncs, captures,
                                 readouts and playbacks with and without a commit waiting,
                                 single-link faults and timing writes refused while
                                 enabled. Each run ends with ``ENABLE`` cleared at a
                                 random cycle, sometimes by a write of ``COMMIT`` alone.
                                 The shadow is read back whole at the end, and every kind
                                 of outcome must occur
``top_twr:model_random``         the same in the tower build                                36
``top:restart_copy_read``        a copy aborted by a restart in mid-copy: a ``MODEL_DATA``  13
                                 read whose first access cycle is the cycle before the
                                 restart cycle R is refused and one whose first access
                                 cycle is R is answered, ``STATUS`` set up in R - 1 shows
                                 the copy and set up in R or later does not, and
                                 ``STATUS`` set up right after an ``ENABLE`` clear in
                                 mid-copy does not show it. The test fails (see the known
                                 issues)
``top_twr:restart_copy_read``    the same in the tower build                                11
``top:window_end_wait``          a commit that waits with no copy, and a ``MODEL_DATA``     40
                                 write, a ``MODEL_DATA`` read and a ``STATUS`` read placed
                                 by their first access cycle in the cycle before the
                                 window's last cycle W, in W and in W + 1, and ``STATUS``
                                 also set up in W + 1, for a window too short for the
                                 copy that closes, a restart in it and a window over the
                                 whole orbit that meets the next one. Around an
                                 ``ENABLE`` clear with its access cycle in W, the same
                                 accesses sit right before and right after it on the bus.
                                 Writes are refused, reads answered with the word loaded
                                 except in the first cycle of the retry that the meeting
                                 window starts, ``MODEL_ADDR`` advances only on an
                                 accepted access, and ``STATUS`` shows the commit pending
                                 and no copy. Each end counts one abort with
                                 ``COMMIT_ABORT``, the later commits give the epoch and
                                 the decisions of the model loaded, and the words that
                                 refused writes aimed at keep their loaded values
``top_twr:window_end_wait``      the same in the tower build                                34
``top:window_end_copy``          the same accesses with a copy aborted by a restart in      20
                                 mid-copy, by an ``ENABLE`` clear in mid-copy, and by a
                                 restart where the window starts at crossing 0, which
                                 meets the window of the new numbering and retries from
                                 the restart cycle. Reads are refused up to W and
                                 answered from W + 1 unless the retry starts there, and
                                 ``STATUS`` shows the copy when set up in W or earlier and
                                 not from W + 1, also where a retry starts in W + 1. The
                                 test fails (see the known issues)
``top_twr:window_end_copy``      the same in the tower build                                18
``top:model_addr_read``          two ``MODEL_DATA`` reads and then a write: the write       15
                                 lands on the third word, across a row boundary, in the
                                 block and in the reference model, the three words read
                                 back as loaded and written, and the commit of that
                                 shadow gives the model's decisions
``top_twr:model_addr_read``      the same in the tower build                                9
===============================  =========================================================  =====

The times of ``window_end_wait`` and ``model_addr_read`` are the
wall-clock seconds that ``make test`` gave for one run built with
coverage, two tests at a time. Under ``make test`` ``window_end_copy``
stops at the error limit, so its times are those of one run of the same
binary with ``+max_errors=100000``, which runs every case. Each of these
tests prints one line per placed access with its outcome.

These tests were also run at 4, 8 and 32 trees in both builds, in runs
outside CI with ``-GNUM_TREES`` added to the bench file lists, with the
results they give at 128 trees. A copy at 4 trees is shorter than any
restart that a resync in it can schedule, so there ``restart_copy_read``
checks only its ``ENABLE`` case, which fails as at the other sizes.
``model_random`` asks for reads and writes refused during a copy, four
commits and three aborts only from 32 trees up, because the few cycles of
a smaller copy are rarely met by a random access.

Link tests
----------

The tests below check link faults and resyncs. Each compares every
decision with the models at its cycle, and the fault tests also compare
the set of errored events with the set that the test planned from its own
fault list, so an error bit on an unaffected event, or a clean event where
a fault was injected, fails the test. The last column is the CPU time of
one run under ``make test`` on an 8-core machine shared with other jobs,
with the bench already built.

====================================  ==========================================================  =====
Test                                  What it checks                                              CPU s
====================================  ==========================================================  =====
``unit/lnk:err_saturate``             one flagged record per cycle on every link until            7
                                      ``LINK_ERRORS`` reaches 65,535 at the model's cycle; it
                                      then holds, a status clear leaves it, a reset clears it
``unit/lnk:read_misaligned``          a second resync replaces a scheduled restart after records  0.3
                                      of the replaced numbering were written; the read flags
                                      them misaligned
``unit/lnk:relock_flagged``           a relock in which two of the four records are flagged       0.3
``unit/lnk:read_misaligned_flagged``  as ``read_misaligned`` on one link, where one of the        0.3
                                      renumbered records also misses a beat; the read adds the
                                      misaligned cause to its framing cause
``unit/lnk:run_start_end``            records ending from one cycle before to two cycles after    1.6
                                      the run-start resync, on beat 3 and closed early by a
                                      beat 0; only those after it reach the buffer
``unit/lnk:run_start_beat3``          a beat 3 before, in and after the run-start resync; only    0.8
                                      the last sets the beat-3 phase, the others leave 0
``unit/lnk:status_clear_cycle``       status clears one cycle before, in and after the cycle a    0.8
                                      flag is set, and a flag set again right after its clear,
                                      which raises ``LINK_ERROR`` again
``top:uc3_random``                    random faults on single links and on all links at once,     12
                                      three resyncs in mid-event (pin and ``CTRL.RESYNC``) over
                                      four orbits at full rate; summary counts of every cause,
                                      resyncs and all-link faults, each required to be non-zero
``top_twr:uc3_tower``                 every fault kind before and after a pin resync and a        6
                                      ``CTRL.RESYNC`` in mid-event, in the tower build
``top:spy_start``                     ``SPY_START`` reset value, written values with the          0.7
                                      reserved bits set, and a readout from the programmed entry
``top:mon_stop``                      ``MON_WINDOW = 0``: the running window ends with its        10
                                      snapshot, then no snapshot, cause or ``MON_SEQ`` change,
                                      also across a restart; a new length starts at the next
                                      orbit start with the counters at zero
``top:run_start_edge``                records closed by their beat 3, and records closed early    10
                                      by a beat 0, ending one cycle before, in and one cycle
                                      after the cycle t of the run-start resync on every link,
                                      with t from the pin and from a ``CTRL.RESYNC`` write.
                                      Those ending in t or before leave no status, count or
                                      cause, and the one ending after t is flagged resync and
                                      misaligned and counted once. Slot 0 follows with lead 3 in
                                      the next cycle, and every event from it decides clean
``top_twr:run_start_edge``            the same in the tower build                                 9
``top:status_clear_meet``             a ``LINK_STATUS`` clear completing one cycle before, in     9
                                      and one cycle after the cycle in which a record sets the
                                      framing, missing-beat, misaligned or late flag (the cycle
                                      after its last beat). The flag reads set afterwards unless
                                      the clear completed after that cycle, the record is
                                      counted once and ``LINK_ERROR`` is raised
``top_twr:status_clear_meet``         the same in the tower build                                 7
``top:status_clear_read``             a ``LINK_STATUS`` clear of one flag completing in cycle t,  11
                                      followed with no idle cycle by a read of the same link
                                      whose setup phase is t+1, with the flag set by a record in
                                      t, one cycle before t or six cycles before t. The read
                                      returns the flag set only when it was set in t, as the
                                      alignment model has it at the end of t, and the record is
                                      counted once
``top_twr:status_clear_read``         the same in the tower build                                 9
``top:link_clear_set``                a ``LINK_STATUS`` clear in cycle A of a flag that a record  4.3
                                      sets in A-1, A or A+1, set or clear before, with ``irq_o``
                                      in every cycle around A, the read set up in A+1,
                                      ``INT_CAUSE`` and ``LINK_ERRORS``, then a driver's clear
                                      that must leave no flag set without an interrupt
``top_twr:link_clear_set``            the same in the tower build                                 4.2
``top:beat3_phase``                   ``LINK_STATUS`` after reset and a beat 3 sent while         1
                                      disabled before any run start, the beat-3 phase of a link
                                      outside ``LINK_EN`` after a beat 3 in each slot phase of a
                                      run, with no status or count for that link, and phase 2
                                      with lock and lead on the links in traffic
``top_twr:beat3_phase``               the same in the tower build, with ``LINK_EN`` at 0          0.5
====================================  ==========================================================  =====

Spy status tests
----------------

The tests below check the cycles in which the spy status bits and causes
change, in a run with ``OUT_DELAY`` at 5. Each test computes the expected
cycle from the rules of the interface specification, reads ``SPY_STATUS``
with its setup phase in the cycle before or the cycle of the change,
and records the cycle in which ``irq_o`` rises with only the cause under
test enabled. Every decision is compared with the models at its cycle and
every readout beat with the spy model. The last column is the time in
seconds of one run under ``make test`` at 128 trees, two tests at a time,
with the bench already built.

=================================  ==========================================================  =====
Test                               What it checks                                              s
=================================  ==========================================================  =====
``top:spy_stop_timing``            ``stopped`` at ``r + L`` after a ``STOP`` in each slot      16
                                   phase and after an errored event with
                                   ``STOP_ON_ERROR``, and two cycles after a ``STOP`` in a
                                   quiet window one cycle before ``r + L``. A ``STOP`` three
                                   cycles before ``r + L`` leaves it at ``r + L``, a second
                                   ``STOP`` in the drain changes nothing, and an empty
                                   capture stops two cycles after its ``STOP``.
                                   ``irq_o`` rises for ``SPY_STOPPED`` one cycle after
                                   ``stopped``.
                                   ``READ`` is refused when it completes in the cycle
                                   before ``stopped``. ``READ`` and ``PLAY`` completing in
                                   the cycle of ``stopped`` are refused, because their
                                   setup phase is the cycle before, and accepted with their
                                   setup phase in that cycle, with the newest entry read
                                   out or replayed
``top_twr:spy_stop_timing``        the same in the tower build                                 13
``top:spy_arm_drain``              an ``ARM`` in the last drain cycle, two cycles after the    11
                                   ``STOP`` and in the drain of a stop on error raises no
                                   ``SPY_STOPPED``. ``SPY_FIRST`` reads 0, and the new
                                   capture is read out whole, so a decision of the
                                   abandoned capture written into the ring fails. An ``ARM``
                                   in the cycle ``stopped`` is set raises ``SPY_STOPPED``
                                   and starts a new capture
``top_twr:spy_arm_drain``          the same in the tower build                                 9
``top:spy_ring_restart``           ``SPY_FIRST`` after a capture of about 700 events, 0 after  20
                                   a rearm, the count modulo 512 after a second wrapped
                                   capture, 0 after an ``ARM`` in a wrapped capture, with
                                   readouts across the wrap
``top_twr:spy_ring_restart``       the same in the tower build                                 18
``top:spy_status_end``             ``reading`` set after the ``READ`` and clear in the cycle   7
                                   after the last beat, which the bench holds back and lets
                                   go in a chosen cycle. ``playing`` set after the ``PLAY``
                                   and clear in the cycle after the read of the last entry,
                                   after a ``STOP`` in phase 2, and once after a ``STOP`` in
                                   the read of the last entry. ``SPY_DONE`` rises one cycle
                                   after each
``top_twr:spy_status_end``         the same in the tower build                                 7
``top:spy_play_resync``            a playback of 60 entries across a pin resync restart and    10
                                   one across a ``CTRL.RESYNC`` restart, each followed by
                                   the quiet window of the new numbering. Every entry is
                                   replayed in the slot that the test computes, with the
                                   crossing of that slot (0 in the restart slot) and its
                                   captured decision, no decision falls in the window, and
                                   ``SPY_DONE`` rises two cycles after the last entry's read
``top_twr:spy_play_resync``        the same in the tower build                                 7
``top:spy_read_end_meet``          ``READ`` and ``ARM`` completing in the cycle of the last    19
                                   readout beat and in the next are refused, two cycles
                                   later accepted
``top_twr:spy_read_end_meet``      the same in the tower build                                 11
``top:spy_play_end_meet``          ``READ`` and ``ARM`` completing in the read cycle of the    25
                                   last playback entry and in the next are refused, two
                                   cycles later accepted
``top_twr:spy_play_end_meet``      the same in the tower build                                 10
``top:spy_commit_play_end``        a pending copy starts in the cycle ``playing`` clears       17
                                   after a ``STOP`` in a quiet window and fills the window
                                   exactly, and one cycle later aborts and retries
``top_twr:spy_commit_play_end``    the same in the tower build                                 15
``top:spy_play_run_start``         ``PLAY`` set up in the cycle t of the run-start resync or   15
                                   just before the run start is refused
``top_twr:spy_play_run_start``     the same in the tower build                                 9
``top:spy_play_start_cycle``       ``PLAY`` set up in the run-start cycle after a pin resync   6
                                   and after a ``CTRL`` write of ``ENABLE`` and ``RESYNC``
                                   is accepted. The event of slot 0 is live, slot 1 gives
                                   no decision, the 10 entries are replayed from slot 2
                                   against the model, and ``irq_o`` rises for ``SPY_DONE``
                                   two cycles after the read of the last entry
``top_twr:spy_play_start_cycle``   the same in the tower build                                 4
``top:spy_disable_play``           ``playing`` clears two cycles and ``irq_o`` rises for       18
                                   ``SPY_DONE`` three cycles after a disable in each slot
                                   phase of a playback, and once after a disable at its
                                   last entry
``top_twr:spy_disable_play``       the same in the tower build                                 14
=================================  ==========================================================  =====

Register, interrupt and monitor tests
-------------------------------------

The tests below check the register map at the top level, the status
registers at their sampling cycles, the spy at its stop-on-error and
back-pressure edges, and the interrupt and the monitor windows under random
traffic. Each compares every decision with the models at its cycle and
every readout beat with the spy model. The random tests draw from the
bench's seed (``+seed``, 1 by default), print the count of each kind of
case, and fail when a kind that they are written for does not occur. The
last column is the CPU time of
one run at 128 trees, two tests at a time, with the bench built without
coverage.

==========================  ==========================================================  =====
Test                        What it checks                                              CPU s
==========================  ==========================================================  =====
``top:reg_map``             every word address read after reset against the register    19
                            table of the interface specification, with its reset
                            value, and ``pslverr`` with a read of 0 at every unmapped
                            word and at the three unaligned byte addresses of every
                            register. Each register is written while disabled with all
                            ones, zero and random words: RW fields keep their bits and
                            drop the reserved ones, RO registers, ``INT_CAUSE`` and
                            ``LINK_STATUS`` keep their values, the timing fields are
                            written at and beyond their limits with reserved bits set
                            (``ORBIT_LEN`` below ``QUIET_LEN`` is taken), ``SPY_LEN``
                            is judged on bits 9:0 and ``SPY_CTRL`` takes one command
                            or none. ``MODEL_ADDR`` steps after each access that is
                            not refused, and rows that do not exist and partial
                            strobes are refused and leave it. Timing writes are
                            refused while enabled, a ``RESYNC`` with ``ENABLE`` clear
                            starts nothing, a commit request while disabled stays
                            pending, writes to every unmapped word change nothing and
                            a reset restores every value. A run then writes all ones
                            to every RO register under traffic
``top_twr:reg_map``         the same in the tower build, where the object feature       14
                            registers and the registers of links 1 to 3 are unmapped
``top:orbit_regs``          ``CROSSING``, ``ORBIT_COUNT`` and ``STATUS`` read with      21
                            random gaps, so that their setup phases fall in every slot
                            phase, against the alignment model in the setup cycle, in
                            orbits of 400, 37 and 16 crossings. Reads run back to back
                            from two cycles before to six cycles after the read of
                            orbit starts, of restarts by the pin and by
                            ``CTRL.RESYNC``, and of a restart replaced by a second
                            resync five cycles after the first
``top_twr:orbit_regs``      the same in the tower build                                 20
``top:spy_stop_error``      ``STOP_ON_ERROR`` with the model cause on the first event   22
                            read before the first commit, with an errored first entry,
                            with an ``ARM`` in the read cycle of an errored event,
                            which it does not capture, with the error on the 512th
                            entry (ring full, ``SPY_FIRST`` 0) and on the 513th
                            (``SPY_FIRST`` 1), with the bit set and cleared by a
                            ``SPY_CTRL`` write with no command in mid-capture, with
                            two errored events in a row, and with a ``STOP`` in the
                            read cycle of the errored event and in the slot before it.
                            ``irq_o`` rises for ``SPY_STOPPED`` at ``r + L + 1``, the
                            ring holds the entries of the capture rule, ``READ`` and
                            ``PLAY`` are refused and a ``STOP`` changes nothing in the
                            drain, the readout matches and the newest entry replays as
                            errored. The whole wrapped ring is then replayed from
                            entry 300 across two quiet windows and a restart
``top_twr:spy_stop_error``  the same in the tower build                                 18
``top:spy_stall``           a readout of a wrapped ring of 512 entries, with            42
                            ``spy_tready_i`` low from before the ``READ`` for two
                            orbits while a commit completes, stalls of 3,000, 1,500
                            and 1,000 cycles on the info beat, the last beat and a
                            payload beat of entries, 3 % and 50 % ready, and the last
                            beat held for 2,500 cycles and let go in a chosen cycle.
                            In every stall ``ARM``, ``READ`` and ``PLAY`` are refused,
                            ``STOP`` changes nothing, the waiting beat, ``SPY_STATUS``
                            and ``SPY_FIRST`` hold, and traffic, faults and one-orbit
                            monitor windows go on. ``SPY_DONE`` rises two cycles after
                            the last beat. A reset follows with the stream stalled in
                            mid-entry, and another in mid-playback. After each,
                            ``spy_tvalid_o`` stays low, ``SPY_STATUS`` reads 0, a
                            ``READ`` or ``PLAY`` is refused, and a new capture with
                            its readout or playback runs
``top_twr:spy_stall``       the same in the tower build                                 36
``top:irq_random``          every cause raised under traffic with faults, captures,     21
                            readouts, playbacks, commits that complete or abort and
                            restarts by the pin and by ``CTRL.RESYNC``. ``INT_CAUSE``
                            clears of random bits, ``INT_ENABLE`` writes and
                            ``LINK_STATUS`` clears come at random times, and clears of
                            random bits are placed one cycle before, in and one cycle
                            after the set cycle of ``EVENT_ERROR``, ``LINK_ERROR``,
                            ``MON_SNAPSHOT``, ``RESYNC``, ``SPY_STOPPED`` and
                            ``SPY_DONE``. ``irq_o`` is compared in every cycle and
                            every ``INT_CAUSE`` read in its completion cycle.
                            ``LINK_STATUS`` reads are compared with the alignment
                            model at the end of the cycle before their setup phase,
                            and ``LINK_ERRORS`` reads where the count stood still over
                            the four cycles up to it
``top_twr:irq_random``      the same in the tower build                                 17
``top:mon_random``          monitor windows of 0 to 3 orbits, with ``MON_WINDOW``       44
                            written at random and one cycle before, in and one cycle
                            after the read of an orbit start and of a restart,
                            restarts by the pin and by ``CTRL.RESYNC``, commits,
                            faults, playbacks across the end of a window, and
                            ``MASK``, ``VETO`` and ``PRESCALE`` changed inside quiet
                            windows. Three disables in mid-window are each followed by
                            a new run, whose run start ends the window left open with
                            a snapshot unless the monitor is stopped, with ``MON_SEQ``
                            read set up two cycles and one cycle before ``r + L - 1``.
                            Every snapshot register is compared with the reference
                            model, and ``MON_SEQ`` before and after it
``top_twr:mon_random``      the same in the tower build                                 39
``top:spy_play_chain``      16 playbacks of drawn ranges, each ``PLAY`` completing in   6
                            the second cycle after the end of the one before, so that
                            its first entries are read while the last decisions of the
                            one before are in flight. Playbacks end at their last
                            entry, at a ``STOP`` in a drawn slot and phase or at a
                            ``STOP`` in the read of the last entry, some are followed
                            at once by a ``READ``, and the last by an ``ARM`` whose
                            capture stops on an errored event. Every replayed decision
                            is compared with the reference model and its captured due
                            vector, and their count with the ends
``top_twr:spy_play_chain``  the same in the tower build                                 5
==========================  ==========================================================  =====

These tests pass at 8 and 128 trees in both builds. The runs at 8 trees
were made outside CI with ``-GNUM_TREES=8`` added to the bench file lists.
``irq_random``, ``mon_random``, ``spy_play_chain`` and ``spy_stall`` also
passed in both builds with ``+seed=2``, ``+seed=3`` and ``+seed=5``, outside
CI.

``top:prescale_write_order`` and ``top_twr:prescale_write_order`` place a
``PRESCALE`` write with its access cycle in each cycle from ``L + 2``
cycles before to 6 cycles after the cycle ``D`` in which the decision of an
event is on ``dec_valid_o`` (``OUT_DELAY`` 0), one trial per cycle. They run
nine cases of algorithm and old and new value: 1 to 3, 10 with the counter
at 5 to 3, 0 to 2, 3 to 0, 2 to 1, 4 to 4, 2^24 - 1 to 2, and two cuts whose
raw result depends on the event. The events of a trial are sent inside a
quiet window with empty slots on either side, where a write before them
sets the old value and a write after them clears the counter again. Their
word bits must equal those of one point at which the write can fall,
between the last event decided by the access cycle and the first event
read 32 cycles or more after it (interface specification, Prescale and
Registers). The bits of each point come from the counter rule written in
the test, which is checked against the reference model's own order in
every trial. The scoreboard takes either due value for that algorithm's
word bit in the events decided after the access cycle, with the accept that
the model gives for it, and compares every other field as usual. The spy
due vectors of every third offset are read back against the order seen,
and the monitor's pass counts are compared with the model's counts
corrected by that order. A trial that matches no point prints the offset,
the algorithm, the values, the bits seen and the bits of every point.

Planted test bugs
-----------------

``dv/mutants/mutants.tsv`` holds deliberate test bugs: one-line faults on
RTL lines, each applied to a copy of the repository and never to the
product, with the tests of its unit bench run against it. The table holds
the old and new text of each line and the bench whose tests must catch
the fault. ``make mutants`` runs every row (``MUTANT_JOBS`` rows at a
time, all cores by default, or as many as the job server of a calling
``make -j`` allows) and fails on a survivor that is not waived in
``dv/mutants/waived.tsv`` or proved equivalent, on a row that does not
build, on a row whose line is gone and on a wall-clock time-out. A test
failure counts as a kill, and so does the cycle watchdog of a bench. A
test listed in ``dv/known_failing.txt`` is not run against the rows.
Before the first row, every test that a row names is run once on an
unmutated copy, and the run stops with an error when one of them fails,
because its failure would otherwise count as a kill of every row that
names it. A passing ``make test`` run in the folder given by ``--reuse``
(the test folder of the same build folder under ``make mutants``), on the
same sources, tool and coverage setting and with each of these tests
passed, stands for that run. Otherwise the unmutated run also fills
the compiler cache for the rows.
The tests of a row run one at a time in sorted order and stop at the
first kill, so the test named as the killer is the first failing one in
sorted order, the same as in a run of every test. A time-out is not a
kill and does not stop the row. A survivor runs every test, and the
equivalence proof of a listed survivor runs beside the other rows.

Once the tests of a row have ended, its binaries and coverage data are
deleted, and its copy of the sources and its logs stay. The run does not
start with less than ``MUTANT_MIN_FREE_MB`` (3,072 MB) free under its
output folder, and a row does not start with less than
``MUTANT_MIN_FREE_ROW_MB`` (2,048 MB). A row that finds too little space,
and every row after it, is reported as an error without being copied,
and so is a row whose copy fails.

Lines are drawn by ``dv/mutants/draw.py`` with shuf from a fixed random
source, in turn from each unit, from control or datapath logic,
whichever has fewer rows in the table (alternately when they are even),
and each line gets the first applicable operator of a fixed list. Reset branches, assertion and cover
macros and checker code are not drawn. A later draw only adds rows, on
lines not drawn before, and a row leaves the table only when it does not
build or its line is gone. Each draw was committed before its first run.

A row is applied only on the line that its line column names, and only
when that line holds the old text exactly, apart from its indentation.
Otherwise the row is reported as an error that is neither a kill nor a
survivor. ``dv/mutants/refresh.py`` places the rows on the present RTL:
a row whose old text stands on exactly one line of its file gets that
line, and a row whose old text stands on no line or on several lines is
reported and fixed by hand. Rows 2, 28 and 50 each mutate one of several
identical loop headers. Each was traced from the line it was drawn on,
through the changes to its file since, to the third of three identical
lines in ``nb_lnk.sv`` (row 2), the first of four in ``nb_feat_mht.sv``
(row 28) and the first of three in ``nb_acc.sv`` (row 50).

===========  =====================================================================
Rows         Draw
===========  =====================================================================
1 to 30      30 lines over every unit
31 to 33     3 lines of ``nb_tree`` and ``nb_tree_engine``, after rows 7 and 18 left
34 to 50     ``draw.py --since f124854 17 2 mdl lnk acc dec spy feat csr``: 17 lines
             added or changed since the first draw (commit ``f124854``) in the
             units named
51 to 53     ``draw.py --since 0c00a8c 3 4 csr ttc lnk``: 3 lines added or changed
             in the register-port requests, the resync scheduling and the link
             alignment since commit ``0c00a8c``
54 to 58     lines changed for the registered macro ports, the feature blocks and
             the link status rules (see below)
59 to 66     ``draw.py --since ce20720 8 7 lnk csr spy mon dec feat tree``: 8 lines
             added or changed since commit ``ce20720`` in the link status clear,
             the register strobes, the fold stage type and the named widths
67 to 70     ``draw.py --since 2774bf7 4 2112 ttc csr mdl spy``: 4 lines added or
             changed since commit ``2774bf7`` in the restart rule of ``nb_ttc``,
             the write enables of ``nb_csr``, the write refusal of ``nb_mdl`` and
             the spy readout
===========  =====================================================================

The table holds 61 rows, 30 in control and 31 in datapath logic. Nine
rows have left it:

=====  ==============================================================================
Row    Reason
=====  ==============================================================================
7, 18  Line gone: the row decode moved from ``nb_tree_bank`` to ``nb_tree`` with the
       second bank.
16     Does not build: the faulty line indexes object 16, which does not exist, and
       the project's elaboration (slang) refuses the copy.
32     Does not build: the faulty line instantiates an engine beyond the enable
       arrays.
37     Does not build: the faulty loop writes cut bank 2, which does not exist.
25     Line gone: the register-port request of ``nb_csr`` is decoded in the setup
       phase and registered.
60,63  Does not build: each faulty loop runs past the last link in the generate
       loop of an assertion, and slang refuses the index.
48     Line gone: ``nb_mdl`` no longer flushes the copy from the registered abort.
       It ends the copy in the window's last cycle, from the early restart and
       ``ENABLE`` clear.
=====  ==============================================================================

A survivor listed in ``dv/mutants/equivalent.tsv`` is proved equivalent
to the product by ``dv/mutants/prove_equivalent.sh``, which runs eqy on
the unit (or the module named in the list) with the fault applied, in
every run. At most two survivors may be waived, each with its reason.
Row 25 survived its first run, and ``unit/csr:ext`` was added to kill it,
before its line was rewritten.
Row 52, in the restart that ``nb_ttc`` schedules behind a pending run
start, survived the tests of ``unit/lnk`` in its first run. Its test is
``unit/resync:hw_sw``, the resync bench of ``nb_csr`` with ``nb_ttc``,
which makes a resync fall between the run-start resync and the run start.
Rows 54 to 58 were drawn on the lines changed for the registered macro
ports, the feature blocks and the link status rules, and committed before
their first run. The first draw for row 58 hit the bound of a generate
loop, which does not build, so that row was written by hand as a swap of
the two halves of the sine lookup indices.
Rows 29 and 33 first mutated helper signals of the stage checks of
``nb_tree``. When those checks were rewritten, the rows were moved onto
the stage logic itself, the valid and the phase of the first stage, with
the same kind of fault. Rows 11, 45 and 51 were moved onto the rewritten
lines of the registered register answers, and row 57 onto the renamed
output register of ``nb_dec``, each with the same fault. When the
signals were renamed to whole words and the remaining widths were named,
the old and new text of rows 3, 10, 14, 26, 29, 33, 42, 53, 55 and 56
followed the renamed lines, with the same faults. Rows 29 and 33 then
moved, with the same faults, onto the function ``fold_next`` of ``nb_pkg``,
which computes the next fold stage for both ``nb_fsel`` and ``nb_tree``.
Row 23 followed the named reach width of ``nb_ttc``,
with the same narrower cast of the slot phase, and its equivalence proof
passed again on the new text.

Row 67, on the restart-scheduled output of ``nb_ttc``, survived the tests
of ``unit/lnk`` in its first run, because that output reaches only
``nb_mdl`` and the ``STATUS`` register, which the link bench does not
contain. Its test column names ``unit/resync``, the resync bench of
``nb_csr`` with ``nb_ttc``, which checks that output in every cycle.

Row 62 mutates a line that feeds only the assertion ``bank_idle_when_written``
of ``nb_tree``, which synthesis leaves out, and is waived. Row 66, on the
sine table read strobe of ``nb_csr``, survived the tests of ``unit/csr`` in
its first run, because the bench modelled the table without the strobe.
The bench now loads its table answer on the strobe and checks both unit
strobes against the APB setup phase, and kills the row.

The outcome of every row in the last ``make mutants`` run is below. For a
killed row it names the first failing test in the order of the test names.

====  =====  ========  ======================  ========================================
Row   Unit   Kind      File                    Outcome
====  =====  ========  ======================  ========================================
1     ttc    control   ``nb_ttc.sv``           killed by ``unit/lnk:all_faulty``
2     lnk    data      ``nb_lnk.sv``           killed by ``unit/lnk:all_faulty``
3     csr    control   ``nb_csr.sv``           killed by ``unit/csr:access``
4     mdl    data      ``nb_mdl.sv``           killed by ``unit/mdl:shadow_readback``
5     sort   control   ``nb_sort.sv``          killed by ``unit/sort:all_equal``
6     feat   data      ``nb_feat_mht.sv``      killed by ``unit/feat:dphi_edges``
8     acc    data      ``nb_acc.sv``           killed by ``unit/acc:bank_write``
9     dec    control   ``nb_dec.sv``           killed by ``unit/dec:banks``
10    mon    data      ``nb_mon.sv``           killed by ``unit/mon:boundary``
11    spy    control   ``nb_spy_regs.sv``      killed by ``unit/spy:refusals``
12    ttc    data      ``nb_ttc.sv``           survives, waived
13    lnk    control   ``nb_lnk.sv``           killed by ``unit/lnk:all_faulty``
14    csr    data      ``nb_csr.sv``           killed by ``unit/csr:access``
15    mdl    control   ``nb_mdl.sv``           killed by ``unit/mdl:abort_retry``
17    feat   control   ``nb_feat_mht.sv``      killed by ``unit/feat:dphi_edges``
19    acc    control   ``nb_acc.sv``           killed by ``unit/acc:bank_write``
20    dec    data      ``nb_dec_delay.sv``     killed by ``unit/dec:bank_write``
21    mon    control   ``nb_mon.sv``           killed by ``unit/mon:reset``
22    spy    data      ``nb_spy_capture.sv``   survives, proved equivalent
23    ttc    control   ``nb_ttc.sv``           survives, proved equivalent
24    lnk    data      ``nb_lnk_align.sv``     killed by ``unit/lnk:all_faulty``
26    mdl    data      ``nb_mdl.sv``           killed by ``unit/mdl:abort_retry``
27    sort   control   ``nb_sort.sv``          killed by ``unit/sort:all_equal``
28    feat   data      ``nb_feat_mht.sv``      killed by ``unit/feat:dphi_edges``
29    tree   control   ``nb_pkg.sv``           killed by ``unit/tree:banks``
30    acc    data      ``nb_acc.sv``           survives, proved equivalent
31    tree   control   ``nb_tree_engine.sv``   killed by ``unit/tree:banks``
33    tree   control   ``nb_pkg.sv``           killed by ``unit/tree:banks``
34    mdl    data      ``nb_mdl.sv``           killed by ``unit/mdl:disable_copy``
35    lnk    data      ``nb_lnk.sv``           killed by ``unit/lnk:all_faulty``
36    acc    data      ``nb_acc.sv``           killed by ``unit/acc:bank_write``
38    spy    control   ``nb_spy_readout.sv``   killed by ``unit/spy:arm_in_drain``
39    feat   data      ``nb_feat_pair.sv``     killed by ``unit/feat:dphi_edges``
40    csr    control   ``nb_csr.sv``           killed by ``unit/csr:access``
41    mdl    data      ``nb_mdl.sv``           killed by ``unit/mdl:abort_retry``
42    lnk    control   ``nb_lnk.sv``           killed by ``unit/lnk:all_faulty``
43    acc    data      ``nb_acc.sv``           killed by ``unit/acc:bank_write``
44    dec    control   ``nb_dec.sv``           killed by ``unit/dec:bank_write``
45    spy    data      ``nb_spy_regs.sv``      killed by ``unit/spy:arm_in_drain``
46    feat   data      ``nb_feat_pair.sv``     killed by ``unit/feat:dphi_edges``
47    csr    control   ``nb_csr.sv``           killed by ``unit/csr:feature_regs``
48    mdl    control   ``nb_mdl.sv``           killed by ``unit/mdl:abort_retry``
49    lnk    control   ``nb_lnk.sv``           killed by ``unit/lnk:all_faulty``
50    acc    data      ``nb_acc.sv``           killed by ``unit/acc:bank_write``
51    csr    control   ``nb_csr.sv``           killed by ``unit/csr:access``
52    ttc    data      ``nb_ttc.sv``           killed by ``unit/resync:hw_sw``
53    lnk    control   ``nb_lnk_align.sv``     killed by ``unit/lnk:all_faulty``
54    lnk    data      ``nb_lnk.sv``           killed by ``unit/lnk:all_faulty``
55    mdl    data      ``nb_mdl.sv``           killed by ``unit/mdl:abort_saturate``
56    spy    control   ``nb_spy_playback.sv``  killed by ``unit/spy:command_at_stop``
57    dec    data      ``nb_dec_delay.sv``     killed by ``unit/dec:delay_37``
58    feat   data      ``nb_feat.sv``          killed by ``unit/feat:dphi_edges``
59    lnk    control   ``nb_lnk.sv``           killed by ``unit/lnk:all_faulty``
61    feat   control   ``nb_feat_mht.sv``      killed by ``unit/feat:dphi_edges``
62    tree   data      ``nb_tree.sv``          survives, waived
64    csr    control   ``nb_csr.sv``           killed by ``unit/csr:access``
65    tree   data      ``nb_tree_engine.sv``   killed by ``unit/tree:banks``
66    csr    control   ``nb_csr.sv``           killed by ``unit/csr:access``
67    ttc    control   ``nb_ttc.sv``           killed by ``unit/resync:enable_restart``
68    csr    data      ``nb_csr.sv``           killed by ``unit/csr:ext``
69    mdl    control   ``nb_mdl.sv``           killed by ``unit/mdl:refusals``
70    spy    data      ``nb_spy_readout.sv``   killed by ``unit/spy:arm_in_drain``
====  =====  ========  ======================  ========================================

The run reported 62 rows, 57 killed, 5 survivors (two waived, three
proved equivalent) and no errors, in 95 s under ``.ci/run`` from a fresh
clone of commit ``85f6216``, with the tests of each row stopping at its
first kill, on an 8-core machine with no layout running. The unmutated
tests of the rows were taken from the passing ``make test`` run of the
same build folder.

Row 48 left the table after that run, when the copy of ``nb_mdl`` came to
end in the window's last cycle. The 7 rows of ``nb_mdl`` were then run
again on that RTL with ``run_mutants.sh`` on a copy of the table holding
only them, and all 7 were killed, by the tests named above except row 34,
which ``unit/mdl:abort_retry`` now kills first. The full table was run
again under ``.ci/run`` from a fresh clone of commit ``1102709``, beside
layouts: 61 rows, 56 killed, 5 survivors (two waived, three proved
equivalent) and no errors, in 256 s.

Name changes
------------

The change that renamed the signals to whole words, carried the fold
stages of ``nb_fsel``, ``nb_tree_engine`` and ``nb_tree`` as one packed
type and named the remaining widths was meant to leave the logic as it
was. It was checked with eqy (yosys with ``read_slang``, flattened, the
sat strategy at depth 5 unless noted), gold before the change and gate
after it, with the gate's ports and signals mapped back to the old names.
The type and width part was shown equivalent for ``nb_fsel``,
``nb_tree_engine`` (with ``nb_fsel`` and ``nb_tree_bank`` as black
boxes), ``nb_tree`` at 128 trees (with the engine as a black box),
``nb_ttc``, ``nb_lnk_align``, ``nb_dec_delay``, ``nb_feat_mht``,
``nb_csr_model``, ``nb_csr``, ``nb_dec`` (smt at depth 2, with
``nb_dec_delay`` as a black box), the RAM wrappers, ``nb_core`` with its
units as black boxes and both tops. The renames were shown equivalent for
``nb_lnk_frame``, ``nb_lnk_align``, ``nb_lnk``, ``nb_csr_model``,
``nb_csr``, ``nb_mdl``, ``nb_dec``, ``nb_mon``, ``nb_spy_capture``,
``nb_spy_playback``, ``nb_spy_readout``, ``nb_feat``, ``nb_fsel``, the
engine, ``nb_tree``, ``nb_core`` and both tops. ``nb_spy`` drives
``playing_o`` and ``playback_active_o`` from one net, which eqy refuses,
so its renamed source was mapped back through the rename list and
compared as text, which differed only in the named widths. A later pass
named the remaining widths of ``nb_ttc``, ``nb_mon`` and
``nb_spy_readout``, split the declarations of ``nb_mon`` and renamed the
read-side signals of ``nb_spy_readout``. It was checked in the same way,
with no name map, and all three units were shown equivalent to their RTL
before the pass. The assertions added to ``nb_top_obj`` and
``nb_clk_gate`` in that pass are left out of synthesis and were not
compared. These runs were made once, outside CI, and their scripts are
not part of the repository.

Test runner
-----------

``dv/run_tests.sh`` takes a list of tests, each written as
``bench:test[:plusargs]``, and runs ``JOBS`` jobs at a time (all cores by
default), or takes its job slots from the job server of a calling
``make -j``. Each bench is built once by Verilator with assertions on and
with line, branch and cover point coverage, with its C++ at ``-O0`` unless
the bench folder holds a ``copt`` file. ``unit/dec`` asks for ``-O1``
because its prescale test runs 16.8 million events, and ``unit/mon``
because its ``seq_wrap`` test runs 4.2 million cycles. The stimulus and
test sequences of ``unit/dec`` are methods of a class inside the testbench
module, because Verilator inlines module tasks into their callers and
would emit the whole testbench as one C++ function of about 240,000
lines, which a single compiler process takes for several minutes.
Builds and tests share one schedule, in the order of the
list: a test starts as soon as its own bench is built, and ``make test``
lists the top-level tests first because they run longest. A bench with a
``copt`` file is built, and its tests started, before all others, because
the build and the longest test of ``unit/dec`` together are the longest
chain of the run. Once a bench is
linked, its precompiled headers, object files and libraries are deleted,
because the tests need only the binary and the headers alone take about
200 MB. ``NB_KEEP_OBJECTS=1`` keeps them. A test passes
when the simulation exits with status 0 and its log holds ``TEST PASSED``
and none of ``%Error``, ``Assertion failed`` or ``TEST FAILED``. A test
that runs past ``TEST_TIMEOUT`` seconds (1200 by default) fails.

With ``NB_STOP_AFTER_FAIL=1`` the tests start in the order given, and no
test starts after one has failed, unless that test ran past its time-out
or is listed in ``dv/known_failing.txt``. A test that was not started
counts as a failure of the run.

Every passing test of a Verilator bench leaves its coverage data file,
and a test that passes without one fails. A run that passes also leaves a
stamp of its sources, settings and tests, by which ``make coverage``
merges the data of ``make test`` instead of running every test again.
The coverage document describes both. ``NB_COVERAGE=0`` builds the
benches without coverage, and such a run leaves no data.

Where ccache is installed, the C++ compiler runs through it, with the
cache in ``ccache`` under the build folder unless ``CCACHE_DIR`` names
another. A bench then recompiles only
the files that Verilator generated differently from an earlier build in
the same layout, so the runtime library, the reference model and the
testbench code are compiled once, and a planted test bug recompiles the
files of its own module. Include paths are given relative to the
repository, so that a copy of it generates the same C++. ccache matches
every file by the content of the file and of everything it includes, with
the sloppiness that Verilator's own makefile sets for its precompiled
headers (``pch_defines,time_macros``) and no other. ccache therefore
still checks the times of included files, and a header that changes while
a compile reads it is left out of the cache's record of that compile.
Without ccache the builds are only slower.

Proofs and coverage
-------------------

The proofs are described in the formal verification document and run by
``make formal``. Code coverage is measured by ``dv/coverage.sh`` and
described in the coverage document.
