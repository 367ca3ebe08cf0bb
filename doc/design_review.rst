Design review
=============

The plan was reviewed before design work by reviewers who had no part in
it and were given only the requirements and the plan. Each finding below
was worked through as a concrete failing case, and the plan was changed
where the case held. The last column names the test or run that covers
the finding in this repository.

The change from one active bank to two was reviewed in the same way, by
one reviewer given the requirements and the changed plan. The row on a
resync in mid-copy is the case that led to the change, and the last three
rows are that review's findings. It showed no fault for a resync with a
commit, playback started in mid-copy, a request in the last cycle before
a window, back-to-back commits, a window closing on the last row, the
first commit after reset, a reset in mid-copy, the shortest orbit, or 4
against 128 trees.

The reset retiming, the scan test mode and the registered register answers
of each unit were reviewed in the same way, by one reviewer given the
requirements, the changed specification and design documents and the RTL
of those parts. The five rows before the last are its findings. It
showed no fault for a reset in mid-traffic or mid-copy, a reset during an
APB access, an access in the first cycle after reset, back-to-back
transfers, a write followed at once by a read of the same register,
refusals whose condition changes between setup and access, spy commands
meeting a status change, ``test_mode_i`` changing while reset is asserted,
or the release of units laid out separately.

The row on a link flag set again in the access cycle of its clear is a
fault of the link status clear found in the RTL after those reviews. The
five rows after it were found by directed tests placed on exact cycles and
by the layout of ``nb_spy``. The three rows after those were found by
review of the RTL: one on the restart logic of ``nb_ttc``, and two paths
of ``nb_csr``, each of which put a late control signal in front of a wide
carry chain or a wide set of flop enables. The row after them was found by a
top-level test that enables the block again two cycles after disabling
it. The row after that was found by a top-level test of reads at the end
of an aborted copy, and the last row by review of the prescale counters
of ``nb_dec``.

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
   * - A resync whose restart falls in mid-copy ends the window while the only active bank is half overwritten, so the copy runs on outside the window and about 55 well-formed events after the restart are errored.
     - medium
     - The active model has two banks and a copy only writes the inactive one. A restart, a window close or a disable before the last row aborts the copy, the commit stays pending and the next window copies again. Events read during or after the aborted copy use the active bank and are not errored.
     - ``top:commit_resync``, ``top_twr:commit_resync``, ``top:uc2_resync``, ``unit/mdl:restart_copy``, ``unit/mdl:disable_copy``
   * - A crossing ID that is ambiguous across a scheduled restart (old 0, 1, new 0, 1) went to the wrong slot.
     - high
     - The slot is chosen by the locked lead, and the ID only checks it.
     - ``unit/lnk:resync_ambiguous``
   * - Traffic through a window while the copy runs: the bank flips at the read of slot R, but the epoch joined the tag at the first model read, about 9 cycles later, so events read at R-8 and R-4 were evaluated by the old model and carried the new epoch. The same held for the model valid bit at the first commit.
     - medium
     - Bank, epoch and model valid bit are stamped together at the read from one register, and every stage asserts that the bank equals bit 0 of the epoch.
     - ``top:commit_traffic``, ``unit/lnk`` tag checks on every event, the epoch proofs of ``make formal``
   * - A 66-crossing window with the commit pending from window cycle 3 leaves 261 cycles, which met a rule of one cycle per row, but the last row lands 2 cycles after the window closed, so a full copy ends as an abort.
     - low
     - The copy length is the row count plus the 2 cycles from the shadow read to the bus write, stated once in the specification.
     - ``unit/mdl:last_start``, ``unit/mdl:close_on_last_row``, and the same at 4 trees in ``unit/mdl4``
   * - Capture at epoch 5, then 256 commits bring the epoch back to 5 with another model, so a replay differs from its original although the epochs are equal.
     - low
     - A replay equals its original when no commit has completed and no register that decides it has been written since the capture was armed. ``SPY_STATUS.committed`` is set by every completed commit and cleared by ``ARM``.
     - ``top:spy_commit``, ``unit/spy:committed``, ``unit/spy:committed_arm``
   * - A ``LINK_STATUS`` read set up in the cycle after a clear whose access cycle also set the flag again reads 0, and the next read reads 1, because the register view applied the clear in flight to every flag.
     - medium
     - The link unit passes the flags set in the previous cycle to the register block, which applies a clear in flight only to flags not set again.
     - ``top:status_clear_read``, ``top_twr:status_clear_read``, ``unit/csr:clear_meets_set``, ``unit/csr_twr:clear_meets_set``
   * - ``lnk_tready_o`` rises one cycle after the units leave reset, while the input rule said it is high whenever the block is out of reset.
     - low
     - No change to the RTL. The specification states that ``tready`` is high from one cycle after reset ends. The block is disabled after reset, so no event is lost.
     - ``top:reset_ready``, ``top:scan_reset``, ``top_twr:scan_reset``
   * - The release edge was promised exactly for an asynchronous input, which a rise close to an edge can move by one edge.
     - low
     - The specification allows the release one edge later. The slot phase is set by the run-start resync, so latency does not change.
     - no simulation (RTL simulation shows no metastability), argument in the specification
   * - In scan test mode an APB transfer set up in the cycle in which ``rst_ni`` rises can meet a unit that leaves reset one edge later, because that path is not timed in test mode.
     - low
     - The specification promises transfers in test mode from the cycle after ``rst_ni`` rises.
     - not simulated (zero-delay simulation releases every unit together); ``top:scan_reset`` starts its first access in the rise cycle
   * - A ``MON_WINDOW`` write completing in the cycle a window starts had no stated outcome.
     - low
     - The specification states that the window starting in the access cycle takes the old length.
     - ``unit/mon:window_meet``
   * - A link flag already set is set again in the access cycle of the ``LINK_STATUS`` write that clears it. The flag stays set, but ``INT_CAUSE.LINK_ERROR`` does not rise, because the clear reached the link one cycle later and the flag did not count as new. Software that clears the flag and then the cause gets no interrupt for that error.
     - medium
     - ``nb_csr`` registers the clear in the setup phase and drives it in the access cycle, and the link unit applies the clear and the flags of that cycle together, so a flag set in the access cycle counts as set while clear. This replaces the held flags of the ``LINK_STATUS`` read row above.
     - ``top:link_clear_set``, ``top_twr:link_clear_set``, ``unit/lnk:status_clear_set``, ``unit/lnk:status_clear_cycle``, ``unit/csr:clear_set_cycles``, ``unit/csr_twr:clear_set_cycles``, ``unit/csr:clear_meets_set``, ``top:status_clear_read``, ``top_twr:status_clear_read``
   * - The specification gave interrupt cause cycles in two senses. The spy causes were given by the first cycle they read 1, the interrupt rule by the cycle they are set, and ``EVENT_ERROR`` and ``COMMIT_ABORT`` had no cycle, so a clear placed next to a set had no single outcome.
     - low
     - One convention in the specification, and the set cycle of each of the 8 causes in it. The RTL is unchanged.
     - ``top:cause_clear_set``, ``top_twr:cause_clear_set``, ``top:cause_clear_end``, ``top_twr:cause_clear_end``
   * - A ``STATUS`` read set up in the cycle a copy starts returns ``copying`` as 0, while the specification said the copy runs from that cycle.
     - low
     - The specification states that ``copying`` follows the copy one cycle behind. The RTL is unchanged.
     - ``top:spy_commit_play_end``, ``top_twr:spy_commit_play_end``
   * - Four register timings had no stated cycle: the spy entry count after a capture, ``STATUS.running`` after ``ENABLE`` is cleared, ``STATUS``, ``EPOCH`` and ``INT_CAUSE`` reads in the cycle ``EPOCH`` increments, and a live record in a quiet-window slot that a started playback skips.
     - low
     - The specification gives each, from the RTL. The RTL is unchanged.
     - ``top:status_edges``, ``top_twr:status_edges``
   * - An APB setup phase held for more than one cycle passes a monitor or spy request to the unit once per setup cycle, so an accepted command could act twice.
     - low
     - The specification states that the setup phase lasts one cycle, as APB4 requires, and ``nb_csr`` asserts it.
     - the assertion ``setup_one_cycle`` in every test, ``unit/spy:held_setup`` at the unit port
   * - In the layout of ``nb_spy`` the payload register behind the input port sat on a gated clock, whose later edge failed hold from the port by up to 150 ps on 1,204 endpoints, more than hold repair could buffer.
     - medium
     - The payload register takes the port on the ungated clock in every cycle, and only its write address loads in capture read cycles.
     - ``make -C syn pnr-unit UNIT=nb_spy`` passed clock tree synthesis with hold repaired on that RTL and has not been routed (listed in the known issues), and every spy test for the behavior
   * - ``CTRL.ENABLE`` is cleared by a write whose access cycle is the boundary cycle ``R - 1`` before a scheduled restart in ``R``, or the cycle before the run start ``t + RESYNC_DELAY``. The run stops from ``R``, but the restart decided and registered in ``R - 1`` still fired in ``R``: ``RESYNC`` was set, ``nb_mon`` started a new window, and a ``STATUS`` read set up in ``R`` returned ``running`` as 1 with the block disabled.
     - low
     - ``nb_ttc`` gates the registered restart pulse, and the running flag while that pulse is set, with the enable of the restart cycle, so the restart or run start is dropped. The specification gives the outcome of a clear two cycles before, one cycle before and in a restart cycle or the run-start cycle.
     - ``unit/resync:enable_restart``, ``unit/resync:enable_run_start``, ``top:restart_edges``, ``top_twr:restart_edges``
   * - The ``EVENT_COUNT`` and ``ERROR_COUNT`` adders took the event strobes as their carry input. Those strobes are decided late in the cycle by the read in ``nb_lnk``, so each one passed a 32-bit carry chain before the counter flops.
     - medium
     - Each counter adds 1 to its flops, and the strobe selects between that sum and the held count, so the strobe ends at a 2:1 select. The counts are unchanged.
     - ``unit/csr:interrupts``, ``unit/csr:read_timing`` and the same in ``unit/csr_twr`` for the counts, ``top:uc1``, ``top_twr:uc1``; the path is timed in the layout of ``nb_csr`` (``make -C syn pnr-unit UNIT=nb_csr``) and in ``make synth``
   * - The refusal of a ``MODEL_DATA`` write passed into the write enable of every register of ``nb_csr``, about 1,100 flops. Its path began at the cycles left in the quiet window and ran through the commit start and the shadow refusal of ``nb_mdl``, although no register of ``nb_csr`` is written at that address.
     - medium
     - ``nb_mdl`` registers the write refusal one cycle ahead, and the write enables in ``nb_csr`` take only the refusals that ``nb_csr`` decides itself. The ``MODEL_DATA``, monitor and spy refusals reach only ``pslverr`` and the step of ``MODEL_ADDR``.
     - ``unit/csr:model_data``, ``unit/csr:ext``, ``unit/mdl:refusals``, ``unit/mdl:commit_after_write``, the assertions ``error_from_setup`` and ``write_refusal_ahead`` in every test; the path is timed in the layouts of ``nb_csr`` and ``nb_mdl`` and in ``make synth``
   * - A 0-to-1 write of ``CTRL.ENABLE`` whose access cycle follows that of the disabling write by at most ``L - 5`` cycles (17 in the object build, 10 in the tower build) cleared the prescale counters while the events read in the last slots of the old run were still on their way to them. Those events were decided on the cleared counters and left them advanced, so their trigger words and those of the new run differed from the specification.
     - medium
     - ``nb_dec`` delays the enable clear by the distance from the read to the counter update, 19 cycles in the object build and 12 in the tower build, so the clear falls between the two runs.
     - ``top:reenable_counters``, ``top_twr:reenable_counters``, ``unit/dec:prescale_write``, the assertions ``enable_clear_follows`` and ``enable_clear_between_runs`` in every test that includes ``nb_dec``
   * - A commit copy aborted by a resync restart or a ``CTRL.ENABLE`` clear still counted as copying in the cycle after the last cycle ``W`` of its window, because ``nb_mdl`` took the abort from the registered restart and enable. A ``MODEL_DATA`` read whose first access cycle was ``W + 1`` was refused, a ``STATUS`` read set up in ``W + 1`` showed ``copying``, one more row reached the inactive bank, and a window opened by the restart could start its copy only in ``W + 2``.
     - low
     - ``nb_mdl`` finds the last cycle in that cycle, from the restart decision of ``nb_ttc`` before its register and from an ``ENABLE`` clear strobe that ``nb_csr`` registers in the setup phase, and ends the copy there. The abort and ``ABORT_COUNT`` keep their cycles. The specification states what a ``MODEL_DATA`` or ``STATUS`` read sees in ``W`` and ``W + 1``.
     - ``top:restart_copy_read``, ``top_twr:restart_copy_read``, ``unit/mdl:restart_copy``, ``unit/mdl:disable_copy`` and the same in ``unit/mdl4``, the assertions ``copying_in_window`` and ``copy_ends_with_window`` in every test that includes ``nb_mdl``
   * - A ``PRESCALE`` write whose clear reached ``nb_dec`` while an event was in the cut stage gave that event its due bit from the new ``P`` against the old counter, and the clear then dropped the event's step. With ``P`` going from 1 to 3 the word bit of the event and those after it read 0 0 0 1, where the write placed before the event gives 0 0 1 and after it 1 0 0 1, and with the counter at 5 of 10 the event passed under neither order.
     - medium
     - The event in the cut stage in the clear cycle takes the new ``P`` against a count of 0, so the write falls before it, and its step leaves the counter at 0 or 1. The specification states that a ``PRESCALE`` write falls at one point among the events.
     - ``top:prescale_write_order``, ``top_twr:prescale_write_order``, ``unit/dec:prescale_write_event``, the replay proof (tasks ``replay`` and ``replay_twr``) and its concurrent form, the assertions ``clear_due``, ``clear_pass``, ``clear_step`` and ``clear_only`` in every test that includes ``nb_dec``
