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
            with the bias, one saturation
nb_dec      32 cut algorithms, prescales, mask, veto, default decision and
            the output delay line
nb_mdl      shadow model in SRAM macros, commit engine, epoch, model bus
nb_csr      APB4 registers, interrupt causes and the interrupt
nb_spy      512-event capture ring in SRAM macros, AXI4-Stream readout,
            playback into ``nb_lnk``
nb_mon      per-algorithm rate counters over a window of orbits, with a
            snapshot bank
==========  ===============================================================

The wrappers ``nb_rst_sync``, ``nb_clk_gate`` and ``nb_ram_sp`` hold the
reset synchronizer, the clock gate cell and the SRAM macros. Everything
else is written in generic SystemVerilog.

Event tag
---------

Every event carries a tag beside its data: valid, crossing ID, orbit
LSBs, error causes, per-link error bits, the playback bit and the model
epoch. The tag is formed at the read in ``nb_lnk`` and each unit delays it
by its own latency, so tag and data reach every stage together. No unit
looks the event up in shared state later. The epoch and the model error
cause are bound at the read, from the commit engine's state in that
cycle.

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

Model store
-----------

The shadow tree rows are held in 16 ``fakeram7_256x32`` macros, one per
32-bit word of a row, so an APB write touches one macro and the commit
reads all 16 at once. The 5 tail rows are flops. The active model is not a
central bank: each consumer captures its own rows from the registered
model write bus (``nb_tree`` the tree rows, ``nb_acc`` the biases,
``nb_dec`` the cuts). The active bank needs no reset because every event
read before the first completed commit is errored.

The commit engine starts a copy only when the quiet window is open, the
pipeline is empty, no restart is scheduled and the window has at least as
many cycles left as there are rows. Because the decision is taken before
the first row is written, the active model is never left half updated by
an abort.

Spy and monitors
----------------

The spy writes each captured event's payload into 4 banks of
``fakeram7_256x256`` at the read, all 1,024 bits in one cycle, and writes
the decision, due vector, crossing, causes and link error bits into 3
columns of ``fakeram7_256x32`` when the decision leaves ``nb_dec``. The
causes and link error bits travel to that point in a short delay line
inside the spy, and a 1-bit line marks which decisions belong to
captured events. For playback the spy reads the next entry in the last
cycle of each slot and presents it to ``nb_lnk`` in the read cycle, and
hands the stored due vector to ``nb_dec`` through a small FIFO when the
replayed event's scores arrive.

The monitor sees window boundaries at the read and delays them by the
read-to-decision latency, so every decision is counted in the window in
which its event was read, without delaying the counters themselves.

Storage
-------

=====================================  ==============  ========================
Store                                  Size            Implementation
=====================================  ==============  ========================
shadow tree rows                       256 x 512       16 ``fakeram7_256x32``
shadow tail rows                       5 x 512         flops
active model                           NumTrees x      flops in ``nb_tree``,
                                       1023 + tail     ``nb_acc``, ``nb_dec``
alignment buffers                      4 per link      flops
sine table                             256 x 16        flops, 8 read ports
output delay line                      64 decisions    flops
spy payload                            512 x 1024      8 ``fakeram7_256x256``
spy decisions                          512 x 96        6 ``fakeram7_256x32``
monitor counters and snapshots         2 x 66 x 32     flops
=====================================  ==============  ========================
