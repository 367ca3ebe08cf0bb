Design review
=============

The plan was reviewed before design work by reviewers who had no part in
it and were given only the requirements and the plan. Each finding below
was worked through as a concrete failing case, and the plan was changed
where the case held. The last column names the test or run that covers
the finding in this repository.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Slot phase counted from reset: beat 3 lands in any of 4 phases, so L is 22 to 25 (object) or 15 to 18 (tower, above 16) and changes with every reset.
     - high
     - The run-start resync places phase 0 ``RESYNC_DELAY`` cycles after the pulse, and later resyncs never move it. Each link reports its beat-3 phase.
     - ``top:directed``, ``top_twr:directed``, ``unit/lnk:reset_phase``
   * - Saturation after every phase: bias +100,000, phase-0 trees at +2,047 and phase-1 trees at -2,048 give 65,535 instead of 99,968.
     - medium
     - Bias and phase sums are accumulated exactly in 20 bits and saturated once to 18 bits.
     - ``unit/acc:directed``, ``top:directed``, ``top_twr:directed``
   * - Alignment buffer indexed by crossing ID modulo 4: at ``ORBIT_LEN`` = 3,561 crossings 3,560 and 0 share an entry.
     - high
     - Entries are indexed by the reader's slot count, and records are placed by the link's lead.
     - ``unit/lnk:orbit3561``, ``unit/lnk:resync_early``
   * - Playback from the live prescale counters does not reproduce the original word, and a commit can land mid-replay.
     - high
     - The spy stores the due vector and the link error flags. Live counters and monitors ignore playback, and a pending commit waits for the playback to end.
     - ``top:uc4``, ``unit/spy:playback``, ``unit/dec:playback``, ``unit/lnk:playback``
   * - Resync discarded pre-resync records still sent in the old numbering, leaving slots empty.
     - high
     - Records for slots before the restart keep the old numbering, and the record in progress is flagged.
     - ``unit/lnk:resync_early``, ``top:uc3``
   * - One phase mux per engine gives later stages the fields of the wrong tree.
     - medium
     - The phase travels with the data and each stage selects its own fields.
     - ``unit/tree:full_rate``, ``unit/tree:phase_distinct``, ``unit/tree:banks``, the ``tree leaf_8`` proof of ``make formal``
   * - The 32-input phase sum and the accumulate need 2.5 to 2.7 ns in too few cycles.
     - high
     - The phase sum leaves its stage in carry-save form.
     - ``make -C syn synth-unit`` and ``pnr-unit`` of ``nb_acc``, positive slack at both corners
   * - ``nb_tree`` at 32 trees is too large to place and route in 24 GB.
     - high
     - Bank rows are written through the clock-gate wrapper, and one engine is hardened first and then assembled.
     - Not run: ``make pnr`` of ``nb_tree`` is a known issue.
   * - A fault on the only link, or on all links, left the slot empty: no decision instead of the default decision.
     - high
     - After run start every slot outside the quiet window is an event, and a slot without usable records is an errored event.
     - ``unit/lnk:all_faulty``, ``unit/lnk:single_link``, ``top_twr:directed``
   * - A wrong crossing ID that matched a waiting slot overwrote a good record and gave an unflagged wrong trigger.
     - high
     - Each link locks its lead. Records go to the slot at the lead, and a record whose ID differs is flagged.
     - ``unit/lnk:wrong_id``
   * - A resync during a copy errors the events of the new numbering until the copy ends.
     - medium
     - No copy starts while a restart is scheduled. A resync after the copy has started is not covered.
     - Not fixed, listed in the known issues.
   * - A crossing ID that is ambiguous across a scheduled restart (old 0, 1, new 0, 1) went to the wrong slot.
     - high
     - The slot is chosen by the locked lead, and the ID only checks it.
     - ``unit/lnk:resync_ambiguous``
