Design review
=============

The plan was reviewed before design work by reviewers who had no part in
it and were given only the requirements and the plan. Each finding below
was worked through as a concrete failing case, and the plan was changed
where the case held. The last column names the test or run that covers
the finding in this repository. A row whose test does not exist yet says
so.

================================  ========  ======================================  ======================================
Failing case                      Severity  Fix                                     Covered by
================================  ========  ======================================  ======================================
Slot phase counted from reset:    high      The run-start resync places phase 0     ``top:reset_phase`` (object build).
beat 3 lands in any of 4 phases,            ``RESYNC_DELAY`` cycles after the       Tower build: not run yet.
so L is 22 to 25 (object) or 15             pulse; later resyncs never move it.
to 18 (tower, above 16) and                 Each link reports its beat-3 phase.
changes with every reset.
Saturation after every phase:     medium    Bias and phase sums are accumulated     ``unit/acc:directed``,
bias +100,000, phase-0 trees at             exactly in 20 bits and saturated once   ``top:saturation``
+2,047, phase-1 trees at -2,048             to 18 bits.
give 65,535 instead of 99,968.
Alignment buffer indexed by       high      Entries are indexed by the reader's     ``unit/lnk:orbit3561``,
crossing ID modulo 4: at                    slot count and records are placed by    ``unit/lnk:resync``
``ORBIT_LEN`` = 3,561 crossings             the link's lead.
3,560 and 0 share an entry.
Playback from live prescale       high      The spy stores the due vector and       Not built yet (spy not built).
counters does not reproduce the             link error flags; live counters and     ``unit/dec`` checks that playback
original word; a commit lands               monitors ignore playback; a pending     events advance no counter.
mid-replay.                                 commit waits for playback to end.
Resync discarded pre-resync       high      Records for slots before the restart    ``unit/lnk:resync``
records still sent in the old               keep the old numbering; the record in
numbering, leaving slots empty.             progress is flagged.
One phase mux per engine gives    medium    The phase travels with the data and     ``unit/tree:random``
later stages the fields of the              each stage selects its own fields.
wrong tree.
32-input phase sum and            high      The phase sum leaves its stage in       Synthesis and timing run: not run
accumulate in too few cycles                carry-save form.                        yet.
(2.5 to 2.7 ns).
``nb_tree`` at 32 trees too       high      Bank rows written through the clock     ``make pnr``: not run yet.
large to place and route in                 gate wrapper; one engine hardened
24 GB.                                      first, then assembled.
A fault on the only link, or on   high      After run start every slot outside      ``unit/lnk:all_faulty``
all links, left the slot empty:             the quiet window is an event; a slot
no decision instead of the                  without usable records is an errored
default decision.                           event.
A wrong crossing ID matching a    high      Each link locks its lead; records go    ``unit/lnk:wrong_id``
waiting slot overwrote a good               to the slot at the lead and a record
record and gave an unflagged                whose ID differs is flagged.
wrong trigger.
A resync during a copy errors     medium    No copy starts while a restart is       Not fixed: see the known issues.
the events of the new numbering             scheduled. A resync after the copy
until the copy ends.                        started is not covered.
A crossing ID ambiguous across    high      The slot is chosen by the locked        ``unit/lnk:resync``
a scheduled restart (old 0, 1,              lead; the ID only checks it.
new 0, 1) went to the wrong
slot.
================================  ========  ======================================  ======================================
