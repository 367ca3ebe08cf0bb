Design
======

Nules-BDT is a feed-forward pipeline with one clock and no stall between
the link receivers and the decision port. An event is read once per
4-cycle slot, passes a fixed chain of units and leaves a fixed number of
cycles after its last input beat. Nothing in the chain can hold an event
back, so the fixed latency follows from the structure rather than from a
scheduler. The only flow control in the block is the APB wait state of
``MODEL_DATA`` reads and the backpressure of the spy readout stream.

Both shipped tops, ``nb_top_obj`` and ``nb_top_twr``, are thin wrappers
over ``nb_core``, which takes a ``Build`` parameter and a ``NumTrees``
parameter (128 shipped, a multiple of 4).

Units
-----

==========  ===============================================================
Unit        Function
==========  ===============================================================
nb_ttc      slot phase, crossing and orbit counters, resync restart, quiet
            window and the cycles left in it
nb_lnk      per-link framing checker, lead lock and 4-entry alignment
            buffer, read of one event per slot, event tag
nb_sort     stable rank sort of 16 objects by pT, top 8 out (object build)
nb_feat     48 object features, or the 64 tower sums as features
nb_fsel     per-engine gather of 8 of 64 features and 8:1 node selects
nb_tree     ``NumTrees / 4`` engines, each evaluating one tree per cycle
            over the 4 phases of a slot
nb_acc      per-class phase sums in carry-save form, exact accumulation
            with the bias of the event's bank, one saturation
nb_dec      32 cut algorithms on the cuts of the event's bank, prescales,
            mask, veto, default decision and the output delay line
nb_mdl      shadow model in SRAM macros, commit engine, epoch, model bus
nb_csr      APB4 registers, interrupt causes and the interrupt
nb_spy      512-event capture ring in SRAM macros, AXI4-Stream readout,
            playback into ``nb_lnk``
nb_mon      per-algorithm rate counters over a window of orbits, with a
            snapshot bank
==========  ===============================================================

The wrappers ``nb_rst_sync``, ``nb_clk_gate``, ``nb_ram_sp`` and
``nb_ram_2p`` hold the reset synchronizer, the clock gate cell, the
single-port SRAM macros and the register-file macros with one write and
one read port. Everything else is written in generic SystemVerilog. The
simulation models of the two RAM wrappers give unknown read data wherever
the macro leaves it undefined: in the cycle after a cycle without a read,
and for a register-file read of the word written on the same edge. A user
must therefore take read data in the cycle after its read. The RAM
wrappers take the reset of their unit only to disable their pin checks
during reset, because the macros have no reset.

Clock and reset
---------------

The release of ``rst_ni`` is synchronized by two flops in ``nb_rst_sync``
and then retimed in ``nb_rst_dist`` by one flop per unit and one per tree
engine (42 flops at 128 trees). Every retiming flop is cleared by
``rst_ni`` itself, so the reset asserts everywhere at once, and each drives
the reset of one unit or one engine only. That bounds the net that must
meet recovery and removal at 450 MHz to the size of one unit, and every
unit leaves reset on the same edge, one cycle later than behind a bare
synchronizer. The retiming flops carry a keep attribute because synthesis
would otherwise merge them into one.

``test_mode_i`` is a single static scan control. It drives the test enable
of every clock gate (the fanout register in ``nb_fsel``, the record halves
in ``nb_tree_bank`` and the row data register in ``nb_tree``), and it
switches ``nb_rst_sync`` and every retiming flop to pass ``rst_ni``
straight through, so a scan test controls the reset from the pin.
``nb_tree_engine`` is hardened as a block, so its reset copy and
``test_mode_i`` reach it as plain ports. Functional timing holds
``test_mode_i`` at 0 by case analysis.

Event tag
---------

Every event carries a tag beside its data: valid, crossing ID, orbit
LSBs, error causes, per-link error bits, the playback bit, the model bank
and the model epoch. The tag is formed at the read in ``nb_lnk`` and each
unit delays it by its own latency, so tag and data reach every stage
together. No unit looks the event up in shared state later. The bank, the
epoch and the model error cause are taken at the read from one register
of the commit engine's bank pointer, epoch and model valid bit, so an
event carries the state of the cycle before its read and the three always
belong to the same commit. The bank always equals bit 0 of the epoch, and
the units assert this at every stage that holds a tag. A replayed event
keeps the error causes captured with it, the model cause included. It
cannot have been captured with a model and replayed without one, because
a reset empties the ring and the model valid bit is only ever set.

Link receivers
--------------

Each link has a framing checker (``nb_lnk_frame``) that registers every
beat together with the flags of the open record, and an alignment buffer
(``nb_lnk_align``). A record reaches the buffer one cycle after it ends,
that is in the cycle after its beat 3, or in the cycle of the beat 0 that
closes it early. The buffer is therefore enabled by the grid valid bit
(``CTRL.ENABLE`` set and the slot phase known) of the previous cycle, so
that a record ending in the cycle of the run-start resync is discarded
like the records before it. The beat-3 phase register takes the grid
valid bit of its own cycle.

``nb_csr`` decodes a ``LINK_STATUS`` write in its setup phase and
registers the bits written as 1, so the clear reaches the link unit from a
flop in the access cycle of the write, and no APB input reaches the link
unit in that cycle. The link unit applies the clear and the flags set in
the same cycle together. The sticky bits kept are those held less the
clear, the new sticky bits are those kept plus the flags set, and a flag
set that was not kept raises the ``LINK_ERROR`` pulse in the next cycle.
A flag set in the access cycle therefore stays set and counts as new,
and a read set up in the next cycle finds the sticky bits of the link
unit already cleared, so ``nb_csr`` returns them unchanged.

Pipeline and latency
--------------------

Cycle 0 is the cycle of beat 3 at the port, with the calibrated slot phase
of the interface specification.

=====================================================  ======  =====
Stage                                                  Object  Tower
=====================================================  ======  =====
``nb_lnk``: input register, record write, read          3       3
``nb_sort``                                             3       0
``nb_feat``: pair features after the sort               4       0
``nb_fsel``: fanout register, gather, node select       3       3
fold: phase 3 starts 3 cycles after phase 0             3       3
``nb_tree``: compare, leaf select                       2       2
``nb_acc``: phase sum, accumulate and saturate          2       2
``nb_dec``: cuts, prescale and OR to the output         2       2
total L, before the output delay                        22      15
=====================================================  ======  =====

The missing-HT terms are computed beside the sort, 4 objects per cycle
over the 4 cycles of a slot, so the sine table has 8 read ports.

Feature engine
--------------

In the object build ``nb_feat`` is built from the parts below. Each part
takes no parameters, so it can be hardened once and placed as a block in
the layout of ``nb_feat``, as many times as it is instantiated.

==================  =======================================================
Module              Function
==================  =======================================================
``nb_sort``         ranks the 16 objects with 120 pT comparators and a rank
                    count per object, then selects ranks 0 to 7 with
                    one-hot muxes (3 stages)
``nb_feat_pair``    delta-phi and deltaR squared of the 6 pairs among
                    ranks 0 to 3 (3 stages after the sort)
``nb_feat_mht``     HT, object count and missing HT over all 16 objects,
                    beside the sort (6 stages), with the sine and cosine
                    table indices of 4 objects per cycle
``nb_feat_sine``    bits ``4s+3:4s`` of every sine table entry in flops,
                    written from the ``SINE`` registers, with the 8 table
                    lookups of ``nb_feat_mht`` and one registered read
                    port for register readback. ``nb_feat`` holds four,
                    one per slice ``s``
==================  =======================================================

The eight lookups of 256 entries are most of the logic of the missing-HT
path. To keep each part small and the table off the ports between parts,
the table is cut into four bit slices, and every slice answers all eight
lookups for its own 4 bits. ``nb_feat_mht`` drives the indices in the
cycle in which it selects a group of 4 objects, and each slice registers
its 4 bits of the 8 entries, which is the table stage of the missing-HT
pipeline. ``nb_feat`` joins the slices into 16-bit entries on their way
back to the product stage. The sign of each term is decided from the
quadrant in ``nb_feat_mht`` and does not pass through the slices. An
object at or below the threshold enters the sums with a pT of 0, and one
above it has a pT of at least 1 for every threshold value, so the object
count is taken from the pT terms that are not zero.

The pair stages are the differences, the squares, and the sum with its
shift and saturation. The exact sum of the two squares has 25 bits, and
the last stage adds them, shifts right by ``DR2_SHIFT`` and saturates to
16 bits. ``nb_feat_pair`` registers the shift and a saturation mask from
the register value. The mask marks the sum bits from ``16 + DR2_SHIFT``
up, so the saturation test runs beside the 4-level shifter instead of
after it, and the last stage holds one 25-bit add, the shifter and the
output mux. The extra register delays a new ``DR2_SHIFT`` value by one
cycle, well inside the 32 cycles that software must allow.

In the tower build ``nb_feat`` only passes the 64 sums on as features in
the cycle they arrive. The sort, the pair and missing-HT engines and the
sine table are not instantiated, the sine read port returns 0, and the
table write port is tied off in ``nb_csr``.

Folded tree array
-----------------

Engine ``e`` of ``E = NumTrees / 4`` evaluates tree ``p E + e`` in phase
``p`` of an event. A new event enters in phase 0 and occupies the array
for exactly 4 cycles. The feature vector is registered and replicated
before the gathers because each feature bit fans out to every engine.

Each engine holds its 4 tree records in two banks of flops, bank 0 and
bank 1, written through the clock gate wrapper with one gated clock per
record half. The bank flops have no reset. Up to 4 trees are in flight in
an engine at once, and back-to-back events read with different active
banks put slices of both banks in the engine together. The bank of the
event (from its tag) therefore travels with the data beside the phase,
and every stage selects its own fields (gather indices, node selects,
thresholds, leaves and class tag) with an 8:1 select by the bank and
phase of the slice it holds.

``nb_tree_engine`` takes no parameters, so one hardened engine can serve
every instance. ``nb_tree`` decodes the model write bus into write enables
for each engine, one per bank, tree and record half, and registers them
together with the 512 data bits, so every clock gate takes its enable
straight from a flop. A row therefore reaches its bank one cycle after it
is on the bus. This register stage is outside the event path and leaves
the latency of the array unchanged. Assertions check that the enables are
one-hot, that the bank of an event equals bit 0 of its epoch, and that no
record is written into a bank while a slice of that bank is in a stage
that reads the records.

Accumulation
------------

Per phase and class, the leaves tagged for the class are summed exactly
in carry-save form. The accumulate stage merges each phase sum into a
20-bit accumulator loaded with the bias in phase 0. After phase 3 the
20-bit sum is saturated once to 18 bits. The exact sum cannot overflow 20
bits (131,072 + 128 x 2,048 is below 2^19), and saturating once makes the
score independent of the phase in which a tree is evaluated.

The biases are held in two banks of flops, written from row 256 of the
model write bus into the bank that the bus names. They are stored less
the constant offset that the unsigned leaf encoding adds, so phase 0
needs no extra operand. The accumulate stage picks the bias by the bank
in the tag of the phase-0 slice it holds, so events of both banks can
follow each other on consecutive slots.

Decision
--------

The cut stage compares the scores with the cuts of the event's bank. The
cuts are held in two banks of flops written from rows 257 to 260, one
64-bit slot per algorithm, and a bank is selected by the bank in the tag
of the scores. The prescale, mask, veto and default substitution follow
in the same stage, with the register values of that cycle, and the record
is registered as the early decision, which the spy and the monitor take
before the output delay.

The prescale counters are read and updated in the cut stage, in the cycle
after the scores arrive. ``nb_csr`` gives a ``PRESCALE`` write as the new
value and a one-cycle clear of its algorithm, both from one edge. The
interface specification leaves the order of the write and the events in
flight free, and ``nb_dec`` places the write at one point among them,
before the event that is in the cut stage in the clear cycle. That event,
unless it is replayed, takes its due bit from the new value against a
count of 0, so it is due only for a value of 1. If it is live and
unerrored and passes its raw test, the counter becomes 0 when it is due
and 1 otherwise. In every other case the clear loads 0. Events that
reached the cut stage earlier used the old value and counter, and later
ones use the new value and count from 0. Assertions check the due bit and
the counter after every clear. The clear of every counter by a 0-to-1
write of ``CTRL.ENABLE`` has no such freedom. It must fall after
the last event of the old run, which is still decided after the disable,
and before the first event of the new run. ``nb_csr`` raises the clear in
the cycle after the access cycle of the write, which is in the timing of
the read in ``nb_lnk``, while an event read up to the disable reaches the
cut stage ``L - 3`` cycles after its read. ``nb_dec`` therefore delays
the clear in a shift register by that distance (19 cycles in the object
build and 12 in the tower build). The package function
``enable_clear_delay`` gives it from the latency constants of the build
that ``nb_core`` passes down, and the formal checks of the counters take
it from there as well. The clear then reaches the counters in the
cycle in which an event read with the strobe would. No event is read in
that cycle, because reads stop after the access cycle of the disabling
write and start again only at the run start, at least 17 cycles after
the enabling write. An assertion checks that no event is in the cut
stage when the delayed clear arrives.

The output delay line is two ``fakeregfile_64x64`` macros behind
``nb_ram_2p``, side by side, 64 entries of 128 bits. An entry holds the
whole decision record, valid bit included, and one entry is written every
cycle. Every macro pin is driven from a register, so no input port of
``nb_dec`` reaches a macro pin. A record is written in the cycle after it
is formed, from the early register, which also serves a distance of 1.
The read enable and read address are registered in ``nb_dec_delay``, and
the macro registers the address again, so the entry due in two cycles is
addressed now, ``OUT_DELAY - 2`` entries behind the write pointer. The
output register then takes one of four sources:

=============  ===========================================================
``OUT_DELAY``  Source
=============  ===========================================================
0              the record of the current cycle, before the early register
1              the early register
2              a second register behind the early register, because the
               entry due would be written in the cycle of its read, which
               the macro cannot return
3 to 63        the macro read data
=============  ===========================================================

The address registers add no latency, because the read trails the write
pointer by two entries fewer than the distance. The output register loads
in every cycle, and only the valid bit passes logic after the macro read
data, so the record fields are unspecified while the valid bit is low.

A new ``OUT_DELAY`` applies to every record that enters the line in or
after the cycle in which it changes, provided the last record before the
change entered at least 64 cycles earlier. This is the unit's form of the
rule in the interface specification that ``OUT_DELAY`` is written only
with no decision left in the line. Records already in the line when it
changes may be dropped or repeated. An assertion in ``nb_dec_delay``
compares every record that leaves with the record that entered
``OUT_DELAY`` cycles earlier, whenever the distance has not changed in
between.

The macros have no reset and keep their contents through one. A flag
and the write pointer tell whether the entry being read has been written
since the reset, and an entry that has not counts as empty, so no
decision made before a reset leaves after it. The macros are read only at
distances of 3 and more, and the read data counts only in the cycle after
a read.

Model store
-----------

The shadow tree rows are held in 16 ``fakeram7_256x32`` macros, one per
32-bit word of a row, so an APB write touches one macro and the commit
reads all 16 at once. The 5 tail rows are flops. Every macro pin is
driven from a register in ``nb_mdl`` (enables, address and write data),
loaded one cycle ahead of the macro access, so no input port of the unit
reaches a macro pin. A shadow write reaches its macro in the cycle after
its request. The active model is not a
central store: each consumer holds its own rows in two banks and captures
them from the registered model write bus (``nb_tree`` the tree rows,
``nb_acc`` the biases, ``nb_dec`` the cuts), into the bank that the bus
names. The bus only writes the inactive bank, and ``nb_acc`` and
``nb_dec`` assert that no write goes to the bank of an event in their
stages. The banks need no reset because every event read before the first
completed commit is errored.

``nb_mdl`` keeps the active-bank pointer beside the epoch, and the two
flip together, so the pointer always equals bit 0 of the epoch. A copy
starts when the commit is pending, the block is enabled, the quiet window
is open with at least the row count plus 2 cycles left, no restart is
scheduled, no playback runs and the epoch has been stable for ``L - 2``
cycles. That hold replaces any count of events in flight. The last event
stamped with the old bank is read in the cycle of the flip and leaves as
an early decision ``L - 2`` cycles later, two cycles before the first row
of the next copy can reach the bus.

The copy is a two-stage pipeline, a shadow read and then the bus
register, issuing one row per cycle: the tail rows 256 to 260 first and
then the tree rows from 0 up. The tail rows come from flops, so the first
macro read of a copy is issued 5 cycles after the start, from the copy's
own row counter. The start depends on the window, enable, restart and
playback inputs in its own cycle, and sending a tree row first would
have put those inputs on the macro enables.

The engine finds the last cycle of an open window in that cycle itself.
It is the cycle with one cycle left, the cycle in which ``nb_ttc``
decides a restart or run start for the next cycle (``restart_next_o``),
or the access cycle of a write that clears ``CTRL.ENABLE``, which
``nb_csr`` marks with ``enable_clear_o``. The copying flag and both
pipeline stages are cleared in that cycle, so a copy that is cut short
writes no row after it, the refusal of ``MODEL_DATA`` reads and
``STATUS.copying`` end with the window, and the next window can start a
copy in the following cycle. Unlike the start, the window end reaches the
macro enable and address registers (see Restart scheduling).
The last cycle and the pending bit are registered, and a commit still
pending in the next cycle aborts, which keeps the abort and
``ABORT_COUNT`` on their specified cycles. The pointer, the epoch and the
model valid bit change only in the cycle after the last row, never on an
abort. Assertions check that no copy runs and no row is written in the
cycle after a last cycle, and that a copy runs only after a cycle in which
the window was open and the block enabled.

A ``MODEL_DATA`` read is answered in the cycle after its first access
cycle, which leaves no time to register the request before the macro.
``nb_mdl`` therefore fetches the word at the shadow address as soon as
the address has held for one cycle, and again after a write to that
word, whenever the macros are not busy with the copy or a write. The
answer is taken from the macro output when the fetch was made in the
access cycle, and from a 32-bit register after that. ``nb_csr`` drives
the shadow address from ``MODEL_ADDR``, which changes only when an access
completes, so the APB setup phase gives the fetch its cycle. A copy keeps
the macros busy only while reads are refused. An assertion checks that
every accepted read of a tree row finds its word fetched.

Spy and monitors
----------------

``nb_spy`` holds the ring macros and the port sharing between them, and
four modules do the rest.

====================  ======================================================
Module                Function
====================  ======================================================
``nb_spy_regs``       spy registers, command checks and refusals
``nb_spy_capture``    capture state, ring indices, decision words and the
                      committed bit
``nb_spy_readout``    entry reads, a 2-chunk FIFO and the 64-bit stream
``nb_spy_playback``   entry reads in the slot timing and the due vector FIFO
``nb_spy_range``      walk of a range for the readout and for the playback
====================  ======================================================

The spy writes each captured event's payload into 4 banks of
``fakeram7_256x256`` after the read, all 1,024 bits in one cycle, and writes
the decision, due vector, crossing, causes and link error bits into 3
columns of ``fakeram7_256x32`` when the decision leaves ``nb_dec``. The
causes and link error bits travel to that point in a short delay line
inside the spy, and a 1-bit line marks which decisions belong to
captured events. Each macro has one port. Payloads and decision words are
written from a register beside the macros, one cycle after they arrive at
the spy, so no input port reaches a macro pin. The payload register (1,024
bits) takes the event payload in every cycle on the ungated clock. It is
not clock gated, because the later edge of a gated clock fails hold from
the input port. Its contents are used only through the macro write
enables, which follow a capture read. The write address register loads
in every capture read cycle, also for a slot that brings no event. Writes
and reads never meet on a macro, because readout and playback start only
after capture has stopped, which is two cycles after the last decision
arrives and one cycle after it is written.

Of the event tag the spy uses only the causes, the link error bits and
the playback bit. The stored epoch is the decision's, and no bank bit is
stored, since a replayed event is stamped with the current epoch and bank
by ``nb_lnk`` at its read. For playback the spy reads the next entry in
the last cycle of each slot and presents it to ``nb_lnk`` in the read
cycle. The read strobe is a register decided one cycle ahead, so it
samples ``running_i`` a cycle early, which is harmless because a run
starts in the read cycle of its first slot. The stored due vector is
handed to ``nb_dec`` through a small FIFO when the replayed event's
scores arrive.

Readout and playback each walk their range in an ``nb_spy_range``, which
keeps the offset of the next entry from the oldest and the number of
entries left, both loaded when the command is accepted. The ring index is
the index of the oldest entry plus the offset, a 9-bit add in front of the
macro address. When the offset reaches the newest entry, one below the
entry count, the next offset is 0, so a range wraps at the entries
captured with an equality compare and no modulo. The oldest index and
the entry count are taken from the capture and not copied, because
``ARM`` is refused while a readout or playback runs, so neither changes
during a walk. An assertion in ``nb_spy_range`` checks it. The register checks keep ``SPY_START``
below the entries captured and ``SPY_LEN`` at or below them, which the
single wrap needs. A playback ends when its last entry is handed over, on
an accepted ``STOP``, or when ``running_i`` falls. In each case the
playing flag clears in the next cycle and the done pulse is raised, and
the read strobe, decided from the next value of the flag, reads no
further entry. Due vectors of entries already handed over leave the FIFO
as usual.

The committed bit is set by the completion pulse of the commit engine and
cleared by an accepted ``ARM``. When both fall in one cycle the bit is
cleared, because capture takes only events read after the ``ARM`` cycle,
and those already carry the new epoch.

The monitor sees window boundaries at the read and delays them by the
read-to-decision latency, so every decision is counted in the window in
which its event was read, without delaying the counters themselves.

Registers
---------

``nb_csr`` decodes the 12-bit APB address in the setup phase and answers
every access without a wait state, except ``MODEL_DATA`` reads, which
wait one cycle for the shadow macro. The ranges from 0x800 (``nb_mon``)
and 0xA00 (``nb_spy``) and the sine table in ``nb_feat`` hold their own
registers. ``nb_csr`` refuses 0xC00 and above itself. The shadow model
port (``MODEL_ADDR``, ``MODEL_DATA``, the request to ``nb_mdl`` and the
wait state) is the submodule ``nb_csr_model``. The byte addresses of the
registers in ``nb_csr`` and ``nb_spy``, and the base and decode shift of
each range held outside ``nb_csr``, are constants of ``nb_pkg``.
``nb_mon`` keeps the addresses of its own range.

Every request that leaves ``nb_csr`` for the control logic of another
unit comes from a flop: the ``CTRL.RESYNC`` and ``CTRL.COMMIT`` strobes
to ``nb_ttc`` and ``nb_mdl``, the ``ENABLE`` clear strobe to ``nb_mdl``,
the shadow model port to ``nb_mdl`` and the
request strobes to ``nb_mon`` and ``nb_spy``. APB holds the address,
direction, write data and strobes from the setup phase to the end of the
transfer, so each request is decoded in the cycle before the first access
cycle (the setup phase, or an access cycle held off in the first cycle
after reset) and its flop is high in that first access cycle. The
strobes therefore fall in the cycle in which the access completes, as a
decode of the access cycle would place them, and no APB input reaches the
restart logic of ``nb_ttc`` or the commit logic of ``nb_mdl`` in the same
cycle. Assertions check that each registered request equals the decode
of its access cycle and that the strobes are one-cycle pulses.

The ``CTRL.RESYNC`` strobe is raised only by a write that leaves
``ENABLE`` set. The enable that ``nb_csr`` gives the other units is the
OR of ``CTRL.ENABLE`` and that strobe, so a write of both from the
disabled state enables ``nb_ttc`` and the framing checkers in its
completion cycle, and ``nb_ttc`` takes the strobe there as an ordinary
run-start resync.

Restart scheduling
~~~~~~~~~~~~~~~~~~

``nb_ttc`` reports a restart as scheduled only once the run has started,
or for a resync that falls between the run-start resync and the run
start. The report starts in the cycle of the resync itself, so that no
commit copy starts in a window that the restart will end. The
``ttc_resync_i`` pin therefore reaches the copy start of ``nb_mdl`` and
the ``STATUS`` read flop of ``nb_csr`` through a few gates in the same
cycle. The ``CTRL.RESYNC`` strobe comes from a flop of ``nb_csr``.

The restart pulse, and the run start, are decided in the boundary cycle
before the restart cycle and registered. The registered pulse is gated
with the enable of the restart cycle, and so is the running flag while
that pulse is set. A write that clears ``CTRL.ENABLE`` with its access
cycle in that boundary cycle lowers the enable in the restart cycle, so
the gate drops the pulse and holds ``running_o`` low in the one cycle in
which the running flop is still set. ``nb_mon`` and the ``RESYNC`` cause
of ``nb_csr`` then see no restart, no slot is read, and a
``STATUS`` read set up in that cycle returns ``running`` as 0. The
restart-scheduled output is gated with the same enable. A clear one cycle
earlier lowers the enable in the boundary cycle itself, so no restart is
decided, and a clear in the restart cycle lets the restart take effect
with its read. The crossing and orbit counters take the new numbering at
the boundary edge and keep it while the block is disabled, so ``CROSSING``
and ``ORBIT_COUNT`` read 0 after such a clear although no slot is read
with that numbering.

The restart decision of the boundary cycle also leaves ``nb_ttc``
unregistered as ``restart_next_o``, so that ``nb_mdl`` ends a copy in the
window's last cycle. A resync in that cycle replaces the restart, so the
decision depends on the ``ttc_resync_i`` pin. This adds a path from the
pin through the resync edge detect, the restart decision and the window
end of ``nb_mdl`` to its copying flag, its two row pipeline stages and its
macro enable and address registers, all in one cycle. The window end
decides whether the macros read the next row or fetch a word for a
``MODEL_DATA`` read whose first access cycle follows, so the path cannot
be moved behind a register. The path has not been synthesized or laid
out. The ``ENABLE`` clear strobe adds no path from an APB input, because
``nb_csr`` loads it from the setup-phase decode. A clear in the boundary
cycle of a restart meets the restart decision there, and both end the
window in that cycle.

Register reads
~~~~~~~~~~~~~~

``prdata`` and ``pslverr`` are a mux of flops, so that no path between
units is left to the port budgets alone. The address, direction and write
data go from the APB ports to ``nb_mon``, ``nb_spy`` and the sine table
without passing through ``nb_csr``. In the setup phase every register
holder decodes the held address and registers its read data and its
refusal: ``nb_csr`` for its own registers, ``nb_mon`` and the register
block of ``nb_spy``, and each slice of the sine table for the entry that
bits 9:2 select. ``nb_mon`` and the register block of ``nb_spy`` load
these flops only in the setup phase of an access to their range, for a
write as for a read, because a write is accepted or refused in that
phase. The sine slices load only in the setup phase of a read of the
table. ``nb_csr`` gives each holder a load strobe for that cycle
(``mon_setup_o``, ``spy_setup_o`` and ``sine_read_o``), decoded from the
same terms as the registered request, and the flops hold their answer
otherwise. The strobes pass ``nb_csr`` from the APB ports and end at flop
enables. ``nb_csr`` registers in the same cycle which of them answers, and
in the first access cycle drives the selected flop to ``prdata`` and the
OR of the refusals of the selected holder to ``pslverr``. No APB input
reaches ``prdata`` or ``pslverr`` in the same cycle.

``nb_mon`` and ``nb_spy`` get a request strobe in the completion cycle
of each access to their range and act on a write there, with the held
write data. A write is accepted or refused in the setup phase and acts as
judged. Nothing that makes a spy command refusable changes without a
register command in between, so a write accepted in the setup phase is
still valid when it acts, which an assertion in ``nb_spy_regs`` checks.
The one state that changes on its own is the end of the run, which
follows a ``CTRL.ENABLE`` clear by a cycle. ``nb_core`` therefore gives
the spy the run as running only while ``CTRL.ENABLE`` is also set, so
that a ``PLAY`` right after the disabling write is refused, and a
playback ends in the cycle after that write.

``INT_CAUSE``, ``EVENT_COUNT`` and ``ERROR_COUNT`` are read from the
next-state values of their flops, and a ``SINE`` write that lands in the
setup phase is forwarded in the table slice, so those reads match a decode
in the completion cycle. ``LINK_STATUS`` is sampled from the link unit in
the setup phase, like the other status registers, and ``nb_csr`` applies
no clear of its own to it, because a clear has already been applied in the
link unit when a read set up after it is decoded (see Link receivers). The
event and error strobes come late in the cycle from the read in
``nb_lnk``, so each counter adds 1 to its flops and the strobe selects
between that sum and the held count. The strobes then end at a 2:1 select
and never at a carry input.

Two answers come from ``nb_mdl`` in their completion cycle: the
``MODEL_DATA`` read data and error, one cycle after the request, and the
error of a ``MODEL_DATA`` write in its request cycle. ``nb_mdl``
registers the write refusal one cycle ahead, from the row that
``MODEL_ADDR`` holds through the setup phase and from the next pending
state, so it equals a decode of the request cycle, which an assertion
checks. The read error is registered with the read. The refusals
therefore reach ``pslverr`` from flops through a 2:1 select in ``nb_mdl``
and the gating in ``nb_csr_model`` and ``nb_csr``. The read data are not
registered after the shadow macro, because the macro answers in the cycle
in which the one wait state ends. They pass from the macro output, or from
the flops that hold a fetched word or a tail word, through the word select
and the source select of ``nb_mdl``, whose selects are flops, to
``prdata``. A refused read gives 0, because every holder answers 0 for an
address it refuses and ``nb_csr`` gates its own read data by the refusal.

A write is refused when a timing register is written while enabled, and
when ``ORBIT_LEN``, ``QUIET_LEN`` or ``RESYNC_DELAY`` is outside its
range. Each check is made on the field value. ``RESYNC_DELAY`` accepts
17 to 255 and resets to 20, so the clamp in ``nb_ttc`` that holds the
delay at its minimum is never reached through the registers.

The write enables of the registers in ``nb_csr`` take only these
refusals and the unmapped decode, which ``nb_csr`` makes itself. The
refusals of ``MODEL_DATA``, of the monitor and of the spy go to
``pslverr`` alone. No register of ``nb_csr`` is written at those
addresses, so the outcome of every access is the same, and the commit
state of ``nb_mdl`` has no path into the write enables of the register
flops. The one exception is ``MODEL_ADDR`` in ``nb_csr_model``, which
steps only after a ``MODEL_DATA`` access that was not refused. An
assertion checks that ``pslverr`` equals the refusal of the whole decode
in the completion cycle.

The object feature registers (``HT_THRESHOLD``, ``DR2_SHIFT`` and the
sine table port) are built only in the object build. In the tower build
their addresses decode as unmapped, no flop holds them, and the outputs to
``nb_feat`` are constant 0. The link registers of links 1 to 3 are
unmapped in the same build.

Storage
-------

=====================================  ==============  ========================
Store                                  Size            Implementation
=====================================  ==============  ========================
shadow tree rows                       256 x 512       16 ``fakeram7_256x32``
shadow tail rows                       5 x 512         flops
active model                           2 x (NumTrees   flops in ``nb_tree``,
                                       x 1023 + tail)  ``nb_acc``, ``nb_dec``
alignment buffers                      4 per link      flops
sine table (object build)              256 x 16        flops, 8 read ports
output delay line                      64 x 128        2 ``fakeregfile_64x64``
spy payload                            512 x 1024      8 ``fakeram7_256x256``
spy decisions                          512 x 96        6 ``fakeram7_256x32``
monitor counters and snapshots         2 x 66 x 32     flops
=====================================  ==============  ========================
