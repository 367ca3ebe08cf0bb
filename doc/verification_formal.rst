Formal verification
===================

Fixed latency and order, epoch and bank binding, the fold sequence, the
slot numbering and the output delay are proved with SymbiYosys at small
sizes, and so are the leaves of ``nb_tree`` against a walk of the tree
record, the bank selection of ``nb_tree``, ``nb_acc`` and ``nb_dec``,
the exact and saturating score of ``nb_acc``, the cut tests, prescales,
word and accept of ``nb_dec`` for live and replayed events, its output
register, the wrap of the event and error counts of ``nb_csr``, and the
hand-over of the spy ring between capture, readout and playback under the
spy register rules. The proofs read the RTL through ``read_slang`` with
``SYNTHESIS`` defined, so the concurrent assertions of the units are left
out and the harnesses carry their own immediate checks. The one exception
is the delay proof of the register-file wrapper's simulation model,
described below.

``make formal`` runs ``formal/run.sh``. It runs every proof,
``FORMAL_JOBS`` at a time (all cores by default), longest first, each
with a limit of 1,200 s (``FORMAL_TIMEOUT``), and beside them the
concurrent forms of the properties in Verilator through
``formal/sva.sh``, which builds and runs ``FORMAL_JOBS`` at a time as
well. Under a calling ``make -j`` both take their job slots from its job
server instead. Once a proof's result is recorded, the copied sources
and the models of the design are deleted from its work folder, and its
logs, status and traces stay. It prints one line per proof and
one for the simulation runs, and fails unless all of them pass. A proof
that fails, times out or ends undecided counts as a failure, and so does
a reach task that does not find its trace. The limit was set at twice
the longest time then seen on a loaded machine (``nb_core:epoch_obj``,
543 s), because every proof shares the cores with the others. In one
run at a load average near 30 the longest proof took 942 s, so a more
heavily loaded machine can reach the limit.

Harnesses
---------

Each harness drives the unit or the core from free inputs and constrains
them only with rules of the interface specification. Wide datapaths that
no property reads are cut, which lets them take any value in every cycle.
A cut only widens the set of behaviours, so a proof with it also holds
without it.

================  ===========================  =========================================
Harness           Design                       Assumptions and cuts
================  ===========================  =========================================
nb_core_fv        ``nb_core``, both builds,    Reset in the first cycle and free after
                  ``NUM_TREES`` = 4            it. APB4 requester rules. Links, resync
                                               and spy ready free. SRAM and register
                                               file macros, event payload, feature
                                               vector, leaves, scores and the word,
                                               accept and due vectors of ``nb_dec``
                                               are cut.
nb_ttc_fv         ``nb_ttc``                   Reset first and disabled after it.
                                               ``ORBIT_LEN`` within 16 to 4096 and
                                               ``QUIET_LEN`` not above it. Timing
                                               registers held while enabled and in the
                                               cycle after the enable falls.
nb_dec_delay_fv   ``nb_dec_delay``, 5-bit      Reset first. ``OUT_DELAY`` held. The
                  record, the early register   harness holds the early register of
                  of ``nb_dec``                ``nb_dec``, which serves a delay of 1
                                               and writes the macros.
nb_tree_fv        ``nb_tree``, ``NUM_TREES``   Reset first and free after it. At most
                  = 4 and 8                    one feature vector per slot. Inputs
                                               change after a rising clock edge only.
                                               For the walk proof, the model is a free
                                               constant chosen in the first cycle,
                                               and every tree row on the bus carries
                                               that row of that bank. For the leaf
                                               proof, each model row
                                               ``2t+1`` written to bank ``b`` carries
                                               leaves equal to ``2t + b + 1`` and class
                                               tag ``(t + b) mod 4``, and the node
                                               decisions are cut. For the select
                                               proof, the bank flops are cut and a
                                               copy of ``nb_tree`` holds the watched
                                               bank's contents in its bank 0.
nb_acc_fv         ``nb_acc``, both builds,     Reset first. Leaves arrive in phases 0
                  ``NUM_TREES`` = 4 and 16     to 3 on consecutive cycles with one
                                               tag, and the next event may follow at
                                               once. The bus does not write the
                                               watched bank while the watched event is
                                               in the unit.
nb_dec_fv         ``nb_dec``                   Reset first. Scores, tags, registers and
                                               the model bus free. The register file
                                               macros of the delay line are cut.
nb_dec_replay_fv  ``nb_dec``, both builds      As ``nb_dec_fv``. The stored due vector
                                               is given with every replayed event and
                                               only then. An unerrored event names a
                                               bank to which the watched algorithm's
                                               cut row has been written. Prescales,
                                               clears, mask, veto and default
                                               registers are free in every cycle.
nb_csr_fv         ``nb_csr``, both builds,     Reset in the first cycle only. APB4
                  ``NUM_TREES`` = 4            requester rules. Every other input free.
nb_spy_ring_fv    ``nb_spy_regs`` and          Reset first and free after it. The
                  ``nb_spy_capture`` with      register port holds address, direction
                  ``nb_spy_readout`` or        and data from a setup cycle outside
                  ``nb_spy_playback``,         reset into the completion cycle, which
                  ``DecisionDelay`` 4 and 20   raises the request, and is free between
                                               accesses. While running the slot phase
                                               steps by one each cycle and a slot
                                               starts in phase 0. At most one event is
                                               read per slot, in its first cycle, and
                                               none in reset. The event record is
                                               valid in the cycle after a read and
                                               only then, as ``nb_lnk`` registers it.
                                               A hand-over is read in its own cycle,
                                               and only its record carries the
                                               playback bit. The decision of the
                                               watched event carries its crossing.
                                               Payloads, tags, decisions, due vectors,
                                               the quiet window, commit completions
                                               and ``spy_tready_i`` are free. The
                                               readout task writes ``PLAY`` only while
                                               a readout runs, and the playback task
                                               ``READ`` only while a playback runs.
                                               The ring macros are replaced by a model
                                               of the watched entry.
================  ===========================  =========================================

The two ``nb_dec`` harnesses take their ports, the instance of the unit
and the reset-first assumption from two shared include files
(``formal/nb_dec_fv_ports.svh`` and ``formal/nb_dec_fv_dut.svh``), so each
harness file holds only its own assumptions and checks.

In ``nb_core_fv`` every register, commit and playback request can be
made over the free APB port. Because the macros are cut, shadow rows,
captured payloads, captured due vectors and the delayed decision read as
free data.

The delay line sits in ``fakeregfile_64x64`` macros behind the wrapper
``nb_ram_2p``, and it is proved twice. The ``delay`` task reads the
wrapper with ``SYNTHESIS`` undefined, so the wrapper's own simulation
model stands in for the macro. Its read of an undefined word (after a
cycle without a read, or of the word written on the same edge) gives X,
which the script turns into a free value in every cycle. The empty
assertion macros of ``formal/nb_formal_macros.svh`` are read first, in
the same compilation unit, because the concurrent assertions of the RTL
are not read by Yosys. The ``delay_macro`` task reads the synthesis side
of the wrapper, with the macro replaced by ``formal/nb_regfile_fv.sv``, a
behavioral model with the timing of the macro's liberty view and free
data for the same undefined reads. It checks the wrapper's connection of
the macro as well.

Bank selection and datapath
---------------------------

The select proofs give both banks arbitrary contents, through the model
write bus in ``nb_acc`` and ``nb_dec`` and by cutting the bank flops in
``nb_tree``, carry events of both banks in any order, and compare the
result for every event of one bank, the watched bank, with a result
that depends on the contents of that bank alone. The
watched bank, and in ``nb_acc`` the class and in ``nb_dec`` the
algorithm, is a free constant chosen in the first cycle. A stage that
reads the other bank, or the bank of a neighbouring slice, gives a
different result for some choice of contents.

* ``nb_tree`` is compared with a second instance of ``nb_tree`` that is
  given only bank 0 events. The bank flops of both instances are cut, so
  both banks take any contents in every cycle, and the copy's bank 0 is
  assumed to hold what the watched bank of the unit holds. Every leaf and
  class tag of an event of the watched bank must be equal in both. The
  copy is the same RTL, so this proof shows the bank selection of the
  stages only, with contents that may change in any cycle. The walk proof
  below checks the values against the specification.
* ``nb_acc`` is compared with a reference in the harness, written from
  the specification. It watches one event of the watched bank, adds the
  bias last written to that bank and the leaves of the watched class over
  the 4 phases in 32-bit integers, and saturates the total once to 18
  bits.
* ``nb_dec`` is compared with the signed cut test of the watched
  algorithm's definition, as last written to the watched bank, on every
  event of that bank. The raw result is the only part of the decision
  that the banks affect.

In ``nb_acc`` and ``nb_dec`` a reference result is compared only when the
rows it depends on have been written since reset, because the bank flops
have no reset. The ``nb_acc`` harness assumes that the bus does not write
the watched bank while the watched event is in the unit, which the epoch
proof shows for the core. The ``nb_dec`` reference takes every write at
the same edge as the unit and needs no such rule, and neither does the
``nb_tree`` copy, whose bank follows the unit's in every cycle.

The ``nb_dec`` proof also shows that the early record is the decision of
the cycle before and that the output register holds the delay line's
record of the cycle before. With the delay proof, which covers the line
together with the early register as the record at distance 1, a decision
with ``OUT_DELAY`` = d leaves ``dec_o`` exactly d cycles after ``early_o``
with the same fields.

Tree walk
---------

The walk proof checks every leaf and class tag of ``nb_tree`` against a
reference in the harness that is written from the tree record and
evaluation rules of the interface specification. The model is a free
constant with a 1024-bit record for every tree of each bank, so the two
banks hold unrelated trees, and the bus carries the rows of that model
whenever it writes a tree row, at any time and in any order. Events of
both banks follow each other at the full rate of one per slot.

The reference takes the record apart at the bit positions of the
specification, not through the package's record type. For an event that
entered in cycle c, engine e in phase p must give, in cycle c + 5 + p,
the leaf reached by walking tree ``p E + e`` of the event's bank with the
event's features: gather the 8 indexed features, compare ``x[select n] <=
threshold n`` at each node, and go from the root through 5 levels to the
left child on a true comparison. The class tag is bits 1022:1021 of the
same record. The check applies to an event whose two rows of that tree
were on the bus before the cycle in which it entered, because the bank
flops have no reset. The harness takes the walk in registered steps that
follow the event through the fanout, gather, node select and compare
stages, which keeps every comparison with the unit local to one stage.

The proof covers the bus decode and the row register, the path of every
record field into the bank flops, the gather, the node selects, the rule
that ``x <= threshold`` goes left, the leaf select, and the phase and bank
selection of every stage. It runs at 4 trees, with one engine, because
the same proof at 8 trees did not end within 15 minutes. The mapping of
trees to engines at more than one engine rests on the leaf proof at 8
trees.

Replayed events
---------------

The replay proof checks the decision of ``nb_dec`` for live and replayed
events against the prescale rules of the interface specification. The
harness keeps the counter of one watched algorithm, a free constant, and
the cut definitions of that algorithm in both banks. The proof runs in
the object build (task ``replay``) and in the tower build (task
``replay_twr``).

An event meets the prescale, its counter and the mask, veto and default
registers in the cycle after its scores, when it is in the cut stage. A
live, unerrored event with a raw pass moves the counter to 0 when due and
up by one otherwise. Replayed and errored events leave it alone. The
counter is cleared by reset, by a ``PRESCALE`` write and by the enable
clear.

A ``PRESCALE`` write falls at one point among the events in flight, and
the interface specification leaves that point free (Prescale). Every event before it takes the old prescale and count, and
every event after it the new prescale and a count from 0. The write
reaches ``nb_dec`` as the new prescale and its clear in the same cycle.
The harness places it before the event in the cut stage in that cycle,
so that event is decided with the new prescale and a count of 0.

The enable clear reaches the counter after the distance from the read to
the counter update of the build, which the package function
``enable_clear_delay`` gives for the unit and the harness alike (19
cycles in the object build and 12 in the tower build), so it meets the
events read in the cycle after the ``CTRL.ENABLE`` write. The interface
specification reads no event between the enable and the run start, so in
the core no event meets it. The harness lets events meet it all the same
and places it after the event in the cut stage in its cycle, as the unit
does.

For every event the early decision must show:

* the raw result of the watched algorithm, from the cut definition of the
  event's bank,
* the stored due vector on ``due_o`` for a replayed event, and for a live
  event the due bit of the watched algorithm, ``P != 0`` and ``C >= P -
  1``,
* the pass vector as raw and due, and for an unerrored event the word as
  raw, due and not masked, with the watched bit checked against the
  reference and the whole word against ``raw_o`` and ``due_o``,
* the accept bit from the word, the veto bits and the mask,
* the default word and accept bit for an errored event, and its error and
  playback bits.

Because the watched algorithm is free, the raw and due bits of every
algorithm are covered, and the checks of the word and the accept bit
against ``raw_o`` and ``due_o`` then cover every bit. Clears and
register writes may meet an event in any cycle. The spy's capture of the
due vector and its delivery to ``nb_dec`` at the core are not part of
this proof.

Spy ring
--------

The ring proof checks the hand-over of the 512-entry ring between capture,
readout and playback. It runs ``nb_spy_regs`` and ``nb_spy_capture`` with
``nb_spy_readout`` (task ``readout``) or with ``nb_spy_playback`` (task
``playback``), each reader with its own ``nb_spy_range``. Every command
and setting reaches the units through ``nb_spy_regs`` from free register
accesses, so the proof covers which ``SPY_CTRL`` and ``SPY_LEN`` writes
are refused as well as what an accepted command does. The ring macros and
the write register in front of them belong to ``nb_spy`` and are not read.
The harness stands in for them with a model of one watched entry. The
watched ring index is a free constant chosen in the first cycle. A write
to that index lands one cycle after the capture gives it, as behind the
write register, and a read of it returns the entry in the next cycle, in
the macro half that bit 8 of the index selects. Every other read, and the
half that was not read, returns free data. Because the index is free, a
reader that takes the wrong index, half, bank or word of an entry gets
data that differs from the entry for some choice of contents.

The reference in the harness is written from the spy section of the
interface specification. Its register rules are one module,
``formal/nb_spy_regs_ref.sv``, which the ring form uses as well, so the
proof and the simulation check the same rules. The module keeps
``STOP_ON_ERROR``, ``SPY_START``, ``SPY_LEN`` and the committed bit with
their reset values and judges each access by the state of its setup
cycle. It registers the refusal and the read data on the setup strobe
that ``nb_csr`` gives the spy, and holds them to the completion cycle.
A ``SPY_CTRL`` write is refused when it sets more than
one of ``ARM``, ``STOP``, ``READ`` and ``PLAY``, when ``ARM`` is written
while a readout or playback runs, when ``READ`` or ``PLAY`` is written
while the capture is not stopped, while a readout or playback runs or
with a range that ``SPY_START`` and ``SPY_LEN`` do not allow, and when
``PLAY`` is written while the run is stopped. A ``SPY_LEN`` write whose
bits 9:0 are 0 or above 512 is refused, and so is any access to another
address. An accepted write acts in its completion cycle. ``ARM`` clears
the committed bit, and a completed commit sets it. The registered answer
belongs to an access only when its request follows a setup strobe, which
the proof assumes of the register port and the ring form asserts.

``ARM`` empties the ring and captures the live events read after its
access cycle, ``STOP`` ends the capture after the event read in its own
access cycle, and with ``STOP_ON_ERROR`` set the first errored event
captured is the last. Each captured event takes the next ring index from 0
up. Once 512 entries are held, the next index is that of the oldest
entry, which it replaces. The decision of an event arrives
``DecisionDelay`` cycles after its read (the early decision, before the
output delay), and an ``ARM`` before it arrives drops it. ``stopped`` is
set in the second cycle after the access cycle of the ``STOP``, or in the
second cycle after the decision of the last captured event arrives
(``r + L`` for its read cycle ``r``) if that is later. For the watched
index the reference keeps the payload, crossing, cause bits and link error bits
of the last event placed there, and the trigger word, accept, error, epoch
and due vector of its decision. The crossing is taken from the event at
its read, so the harness assumes that the decision of the watched event
carries the same crossing, which the order proof of ``nb_core`` shows.

Entry ``j`` of a range (``j`` from 0 to ``SPY_LEN - 1``) is the entry at
ring index ``SPY_FIRST + ((SPY_START + j) mod n)``, taken modulo 512,
where ``n`` is the number of entries held. Every ring read of either
reader must take an index of the range, and no capture write may fall in
a cycle in which a readout or playback runs, or land from the write
register beside a ring read. For each entry of the stream or of the
playback whose ring index is the watched one, the harness compares every
field with the reference. The readout beats are built from the field
positions of the interface specification, not from the package's entry
format.

The readout task runs with any ``spy_tready_i``. The playback task runs
with the slot timing of ``nb_ttc`` and any quiet window, and it also
checks the hand-over cycles. After a ``PLAY`` in cycle ``a``, an entry
must be handed over at every slot start from the second slot after ``a``
on that lies outside the quiet window, and at no other cycle, until the
range is done, a ``STOP`` or the end of the run. The ring read before
each hand-over must take the next entry of the range. The due vector of
each hand-over must reach ``nb_dec`` exactly ``PlaybackDueDelay`` cycles
later.

Both tasks run at ``DecisionDelay`` = 4 and ``PlaybackDueDelay`` = 2. The
tasks ``readout_obj`` and ``playback_obj`` repeat them at the values of
the object build, 20 and 18, at which up to 5 due vectors wait in the
fifo of ``nb_spy_playback``. The tower build uses 13 and 11, which lie
between, and is not run. All four tasks are k-induction proofs of depth
4. Induction helpers state the capture state against the reference
(state, write and decision indices, the pending decision marks and the
causes and link errors beside them, and a stopped capture with no mark
in flight), the registered answer of ``nb_spy_regs``, the watched entry in
the ring model and in the write register, the range walk of each reader,
the chunks in the readout fifo and in its read stage, the slot phase and
read strobe of the playback and the due vectors in its fifo.

Tree count of ``nb_acc``
------------------------

The score proof runs at 4 trees, where the carry-save tree has one input,
and at 16 trees, where it has two rows of full adders, the first with a
passed input, and a final pair. A run at 32 trees did not end within 10 minutes, and a
proof of the carry-save tree alone at 32 inputs did not end within 7
minutes. The proof holds at 128 trees by the following argument.

* The tree count changes only the number of carry-save inputs ``E`` and
  the offset ``2048 NUM_TREES`` taken off each stored bias. The masking,
  the phase sum register, the accumulate stage and the saturation are the
  same logic at every count.
* Every row of the carry-save tree maps three operands a, b and c to
  ``a ^ b ^ c`` and the majority shifted left by one, which keeps their
  sum modulo 2^17, and passes the remaining operands on. The module is
  the same recursion at every input count, so ``sum + carry`` equals the
  sum of its inputs modulo 2^17 for every ``E``, as the proofs at 1 and 4
  inputs show for the rows they contain. The inputs are offset leaves of
  at most 4095, and 32 x 4095 = 131,040 is below 2^17, so the phase sum is
  exact at 128 trees.
* The four phases add ``4 E 2048 = 2048 NUM_TREES``, which cancels the
  bias offset. At 128 trees every partial total lies between -131,072 -
  262,144 and 131,071 + 262,144, within the 20-bit accumulator, so the
  total is exact and is saturated once as at 16 trees. The elaboration
  checks of ``nb_acc`` state both width rules.

The ``nb_acc`` unit bench and the concurrent form check the scores at
128 trees in simulation.

Register counts
---------------

``EVENT_COUNT`` and ``ERROR_COUNT`` wrap at 32 bits. No port or register
can preset them, and 2^32 events do not fit a simulation, so their wrap
is proved on ``nb_csr`` from its ports. The harness counts the cycles
since reset in which ``event_read_i`` and ``event_error_i`` are high, each
in a 32-bit counter of its own that wraps. A read of either register that
completes in cycle c must return, without ``pslverr``, the harness count
of the cycles before c, which is the value in the completion cycle that
the interface specification gives (Registers). The proof is unbounded
(PDR), so it holds in every reachable state, including the step from
0xFFFFFFFF to 0 and every value after it. A unit that saturated or stuck
at the top value would break the property only in states at least 2^32
cycles after reset. PDR would then neither prove it nor find a trace
within the time limit, and that counts as a failure. The reach task
finds a trace in which a read of ``EVENT_COUNT`` returns 3 and a read of
``ERROR_COUNT`` returns 2, so the assumptions leave both reads possible.

The proof covers ``nb_csr`` alone. That ``nb_core`` strobes
``event_read_i`` once for every live event read and ``event_error_i`` for
every errored live event is checked in simulation by the top-level tests, which
compare both registers with the counts of the testbench, far below the
wrap.

Core checks
-----------

The core checks are bound into ``nb_core`` and count from the cycle in
which ``nb_lnk`` reads an event (``event_read``). The event record leaves
``nb_lnk`` one cycle later, and the decision before the output delay
leaves ``L - 2`` cycles after the read, 20 cycles in the object build and
13 in the tower build. An event carries the bank, epoch and model valid
bit of the cycle before its read, called its stamp below.

The epoch proof shows that no bank row that an event uses is written while
the event is in flight, in four parts:

* the model write bus never targets a bank that an event carries, from
  the cycle of its read to the cycle of its decision;
* the tags at the inputs of ``nb_tree``, ``nb_acc`` and ``nb_dec`` carry
  the stamp of the event read the fixed number of cycles before;
* the fold proof shows that every stage of ``nb_fsel`` and of every engine
  holds the bank of the feature vector it works on;
* no tree row is written at a clock edge while a slice of its bank sits in
  a stage of ``nb_tree`` that reads the records, which covers the cycle by
  which the tree rows lag the bus.

Properties
----------

=========================  ================================================================
Proof                      Checks
=========================  ================================================================
nb_core latency            The early decision is valid exactly when an event was read 20
                           (object) or 13 (tower) cycles before, so every read yields one
                           decision and nothing leaves without a read.
nb_core order              Each decision carries the crossing of the slot in which its
                           event was read. With the fixed latency, decisions leave in read
                           order.
nb_core epoch              The event tag takes the stamp, and its bank equals epoch bit 0.
                           An event whose stamp is not model-valid has the model cause,
                           and a live event has it only then. The decision carries the
                           stamped epoch, the stamped bank equals its epoch bit 0, and it
                           is errored when not model-valid. The feature vector, every leaf phase and the
                           scores arrive at their fixed stage with the stamp. The model
                           write bus never targets a bank carried by an event between its
                           read and its decision, and no tree row is written beside a
                           reading slice of its bank.
nb_core reach              A trace exists in which a row is copied while a model-valid
                           event is in flight, and a later event of epoch 2 is read while
                           an event of epoch 1 is in flight. The check is written as an
                           assertion that must fail, and its counterexample is the trace,
                           so the epoch proof is not vacuous.
nb_csr counts              A read of ``EVENT_COUNT`` or ``ERROR_COUNT`` completes without
                           ``pslverr`` and returns the number of cycles since reset, before
                           its completion cycle, in which ``event_read_i`` or
                           ``event_error_i`` was high, modulo 2^32.
nb_csr reach               A trace exists in which a read of ``EVENT_COUNT`` returns 3 and a
                           read of ``ERROR_COUNT`` returns 2. The check is written as an
                           assertion that must fail.
nb_ttc slots               While running, the phase steps by one every cycle and the
                           crossing holds within a slot, steps by one per slot and wraps
                           at ``ORBIT_LEN``, and a restart gives crossing 0 in phase 0.
nb_dec_delay delay         With ``OUT_DELAY`` = d, a record leaves exactly d cycles after
                           it entered, with its data, and nothing else leaves. No record
                           leaves in the first d cycles after a reset.
nb_tree fold               Every feature vector gives ``leaf_valid_o`` on 4 consecutive
                           cycles, 5 to 8 cycles later, with phases 0 to 3 and its own tag.
                           The valid, phase and bank of every fold stage of ``nb_fsel`` and
                           of every engine follow the same rule, with the bank of the
                           feature vector.
nb_tree leaf               The leaf and class of engine ``e`` in phase ``p`` of a slice of
                           bank ``b`` come from tree ``p * E + e`` of bank ``b``, with E =
                           ``NUM_TREES / 4``.
nb_tree walk               For every event whose tree rows were written before it entered,
                           the leaf and class of engine ``e`` in phase ``p`` leave ``5 + p``
                           cycles after the event, with its bank, and equal the walk of tree
                           ``p * E + e`` of that bank with the event's features. Helpers
                           state the walk step of every stage and that the bank flops and
                           the row register hold the rows of the model.
nb_tree select             For every event of the watched bank, the leaf and class of every
                           engine and phase equal those of a copy of ``nb_tree`` whose bank
                           0 holds that bank's contents. Helpers state that every stage
                           holding a slice of the watched bank agrees with the copy's.
nb_datapath acc            At 4 and 16 trees, the score of the watched class for the
                           watched event is the bias of its bank plus the leaves of that
                           class, summed exactly and saturated once. In the tower build
                           class 0 takes every leaf and the other scores are 0. Helpers
                           state the phase sums and the accumulator at every phase.
nb_datapath dec            The raw result of the watched algorithm for every event of the
                           watched bank is the signed cut test of that bank's definition.
                           The early register and the output register each hold the
                           record of the cycle before.
nb_datapath replay         In both builds, a replayed event shows its stored due vector, a
                           live event the due bit of the counter of the watched algorithm,
                           and only live unerrored events move the counter. Raw, pass,
                           word, accept, error and playback follow the decision rules, and
                           an errored event gives the default word and accept bit. Helpers
                           state that the unit's counter of the watched algorithm and its
                           delayed enable clear equal those of the harness.
nb_spy_ring readout        Every ``SPY_CTRL``, ``SPY_LEN`` and other access is refused
                           exactly when the register rules say, and an accepted one gives
                           exactly its command and setting. A read returns the status,
                           ``SPY_FIRST``, ``SPY_START``, ``SPY_LEN`` and ``STOP_ON_ERROR``
                           of its setup cycle. The entry count, ``SPY_FIRST``,
                           ``capturing`` and ``committed`` follow the capture rules, and
                           ``stopped`` is set in exactly the cycle the rules give. No
                           capture write falls in a cycle in which a readout runs or lands
                           beside a ring read, and every ring read takes an index of the
                           range. ``reading`` follows the readout rules, the stream
                           carries exactly ``SPY_LEN`` entries of 18 beats with ``tlast``
                           on beat 17, and every beat of entry ``j`` of the range equals
                           the payload, crossing, causes, link errors, epoch, accept,
                           error, trigger word and due vector captured at its ring index.
                           A ``PLAY`` written during a readout is refused.
nb_spy_ring playback       The register, capture and ownership checks as above, with
                           ``READ`` written during a playback refused. ``playing`` follows
                           the playback rules, the ring read before each hand-over takes
                           the next entry of the range, an entry is handed over in exactly
                           the slots the rules give, and the payload, causes and link
                           errors of hand-over ``j`` are those captured at the ring index
                           of entry ``j`` of the range. Each hand-over gives one due vector
                           to ``nb_dec`` ``PlaybackDueDelay`` cycles later, the one
                           captured with that entry, and no other due vector is given.
=========================  ================================================================

The slots proof together with the order proof gives decisions in
crossing-ID order. The delay proof covers the line of ``nb_dec`` with the
early register that serves a delay of 1, and the ``nb_dec`` proof covers
its output register.

Results
-------

Measured with ``make formal`` (``FORMAL_JOBS`` at its default of 8)
under ``.ci/run`` with ``JOBS=6`` from a fresh clone of commit ``9d6b593``,
on an 8-core machine with ``make test`` beside it, as ``make ci`` runs
them, and the gate-level runs of ``make -C syn gate`` beside both. The
whole target took 307 s, set by the concurrent forms. The times are the
wall clock of each task as ``formal/run.sh`` prints it. In an earlier run
of most of the same proofs with a load average of 27 to 31 throughout, the
target took 1,205 s and the longest proof (``leaf_8``) 942 s.

=========================  ===============  ============================  ========  =======
Proof                      Engine           Depth                         Time (s)  Result
=========================  ===============  ============================  ========  =======
nb_core order_obj          abc pdr          unbounded                     8         pass
nb_core latency_obj        abc pdr          unbounded                     7         pass
nb_core epoch_obj          abc pdr          unbounded                     45        pass
nb_core reach_obj          abc bmc3         bounded, 90 cycles            50        reached
nb_core order_twr          abc pdr          unbounded                     9         pass
nb_core latency_twr        abc pdr          unbounded                     7         pass
nb_core epoch_twr          abc pdr          unbounded                     17        pass
nb_core reach_twr          abc bmc3         bounded, 90 cycles            19        reached
nb_ttc slots               smtbmc bitwuzla  k-induction, depth 8          4         pass
nb_csr counts_obj          abc pdr          unbounded                     15        pass
nb_csr counts_twr          abc pdr          unbounded                     15        pass
nb_csr reach_obj           abc bmc3         bounded, 16 cycles            2         reached
nb_dec_delay delay         smtbmc yices     k-induction, depth 4          1         pass
nb_dec_delay delay_macro   smtbmc yices     k-induction, depth 4          1         pass
nb_tree fold_4             abc pdr          unbounded                     16        pass
nb_tree fold_8             abc pdr          unbounded                     24        pass
nb_tree leaf_8             smtbmc bitwuzla  k-induction, depth 20 steps   51        pass
nb_tree select_4           smtbmc bitwuzla  k-induction, depth 4 steps    22        pass
nb_tree walk_4             smtbmc bitwuzla  k-induction, depth 4 steps    48        pass
nb_datapath replay         smtbmc bitwuzla  k-induction, depth 5          13        pass
nb_datapath replay_twr     smtbmc bitwuzla  k-induction, depth 5          15        pass
nb_datapath dec            smtbmc bitwuzla  k-induction, depth 4          7         pass
nb_datapath acc_obj_16     smtbmc bitwuzla  k-induction, depth 4          16        pass
nb_datapath acc_twr_16     smtbmc bitwuzla  k-induction, depth 4          4         pass
nb_datapath acc_obj        smtbmc bitwuzla  k-induction, depth 4          4         pass
nb_datapath acc_twr        smtbmc bitwuzla  k-induction, depth 4          1         pass
nb_spy_ring readout        smtbmc bitwuzla  k-induction, depth 4          146       pass
nb_spy_ring readout_obj    smtbmc bitwuzla  k-induction, depth 4          80        pass
nb_spy_ring playback       smtbmc bitwuzla  k-induction, depth 4          10        pass
nb_spy_ring playback_obj   smtbmc bitwuzla  k-induction, depth 4          38        pass
sva                        verilator        56 tests                      285       pass
=========================  ===============  ============================  ========  =======

The reach tasks are bounded searches that stop at the first trace, found
at step 78 in the object build and 71 in the tower build of ``nb_core``,
and at step 6 for ``nb_csr``. The tree harness runs with two solver steps
per clock cycle because the bank and fan-out registers sit behind clock
gates, so the leaf proof depth of 20 steps is 10 cycles and the select
and walk proof depths of 4 steps are 2 cycles. The leaf, walk, slots,
delay, select, replay and ring proofs carry helper assertions on the
internal state (the bank flops and the row register in front of them, the
stages of the engine, the crossings ahead of the current slot, the write
pointer, the read flag and the macro entry of one watched record, the
stages of both tree instances, the bias, phase sums and accumulator of
the watched event, the cut definitions, the prescale counter of the
watched algorithm and the delayed enable clear, and the answer flops and readout chunk of the
spy), which are proved with the rest.

Planted faults
--------------

The walk, replay and 16-tree score proofs were each run on copies of the
RTL with one planted fault per copy, and every run failed. The replay and
score proofs gave a counterexample from reset. The walk proof failed in
its induction step, because its base case of 2 cycles does not reach the
outputs, and a bounded run deep enough to reach them did not end within
12 minutes. One of the score faults lies in a full-adder row, which
exists only from 3 carry-save inputs on, and the proof at 4 trees passes
with it.

The ring proof was run on two such copies. In one, readout beat 16 takes
the error bit from the accept bit, and the ``readout`` task failed in its
induction step. A bounded run of 18 cycles passes with it, because the
first readout beat 16 comes later than that. In the other, ``nb_spy_regs``
accepts ``PLAY`` while the run is stopped, and the ``playback`` task
failed in its induction step. A bounded run of 18 cycles gave a
counterexample from reset at step 12.

The register rules that the ring proof shares with the ring form were
run on a third copy, in which ``nb_spy_regs`` refuses ``READ`` and
``PLAY`` when ``SPY_LEN`` equals the number of entries held. The
``readout`` and ``playback`` tasks failed in their induction steps, in
``helper_register_answer``. A bounded run of 20 cycles of the
``readout`` task gave a counterexample from reset at step 10 in the same
helper, and with the helper taken out of a copy of the harness, in
``refusal_matches`` and ``commands_match``.

Concurrent forms
----------------

``formal/nb_formal_sva.sv`` states the properties as concurrent
assertions with the project macros and binds them into ``nb_core``,
``nb_csr``, ``nb_ttc``, ``nb_tree``, ``nb_fsel``, ``nb_tree_engine``,
``nb_tree_bank``, ``nb_acc``, ``nb_dec``, ``nb_dec_delay`` and ``nb_spy``. The in-flight bookkeeping of
the core checks is one module, ``formal/nb_core_flight.sv``, shared by the
proof and the concurrent form, and so is the delayed enable clear of the
replay checks (``formal/nb_dec_clear_delay.sv``). The register rules of the spy
(``formal/nb_spy_regs_ref.sv``) and the reference functions of the
datapath (``formal/nb_formal_pkg.sv``) are shared in the same way. In
simulation the delay assertion applies once ``OUT_DELAY`` has held for 64
cycles, and from reset on. The tree row check of the epoch proof has its
concurrent form in ``nb_tree`` itself (``bank_idle_when_written``). The
leaf proof has no direct concurrent form, because its leaf codes are a
formal assumption. In simulation the decode assertion checks that each
row of each bank enables the record half of its own tree, the bank
assertion checks that the record takes the row, and the tree unit bench
compares every leaf with the reference model.

The select properties are checked in simulation on every event of both
banks, against references that keep a copy of every row written to each
bank. The ``nb_tree`` form is stronger than its proof: every leaf is
compared with the serial walk of the record of the slice's bank and
tree, with the features of its event. The ``nb_acc`` form compares every
score with the exact sum of the bias of the event's bank and the leaves
of each class, saturated once, and the ``nb_dec`` form compares the whole
raw vector with the cut tests of the event's bank, and checks the early
and output registers. The walk proof's concurrent form is the same
``nb_tree`` comparison with the serial walk.

The replay form keeps a counter for every algorithm and checks the due
vector, pass vector, word and accept bit of every early decision of
``nb_dec``, live or replayed, errored or not. Its counters take the raw
result from ``raw_o``, which the select form checks, and follow the
rules of the replay proof. An event meets the registers in the cut stage,
a ``PRESCALE`` write falls before the event in the cut stage in its
clear cycle, and the enable clear falls after it.

The counts form keeps the same two counters as the harness and checks
every read of ``EVENT_COUNT`` and ``ERROR_COUNT`` in the benches below
that contain ``nb_csr``.

The ring form is bound into ``nb_spy`` and is stronger than its proof,
because its reference keeps every entry of the ring instead of one watched
entry. It checks the refusal, read data, commands and settings of every
register access, the committed bit, the entry count, ``SPY_FIRST``,
``stopped``, ``reading`` and ``playing``, the ownership of the ring at
the write register of ``nb_spy`` as well as at the capture, the range of
every ring read, every readout beat, every hand-over and every due
vector. A held setup phase raises the setup strobe in every cycle, so
the answer of its last cycle stands, and the register checks apply to
the ``held_setup`` test as well.

``formal/sva.sh`` builds seven benches with the assertions bound in, each
with its C++ at ``-O0`` whatever its ``copt`` file asks for, because
these tests are short, and runs them:

==============  ==========================================================
Bench           Tests
==============  ==========================================================
``unit/tree``   ``full_rate``, ``gaps``, ``banks``, ``write_inactive``,
                ``equal``
``unit/acc``    ``directed``, ``random``, ``banks``, ``bank_write``
``unit/dec``    ``banks``, ``playback``, ``errored``, ``prescale_edges``,
                ``prescale_write``, ``prescale_write_event``,
                ``mask_veto``, ``bank_write``, ``random``, ``delay_0``,
                ``delay_1``, ``delay_37``, ``delay_63``, ``delay_sweep``,
                ``reset``
``unit/csr``    ``access``, ``interrupts``, ``read_timing``
``unit/spy``    every test of the bench (22)
``top``         ``uc2``, ``commit_traffic``, ``commit_resync``, ``uc4``
``top_twr``     ``uc2``, ``commit_resync``, ``uc4``
==============  ==========================================================

A test passes by the rules of ``dv/run_tests.sh``, with no assertion
message in its log. In the run of the results table all 56 tests passed,
in 285 s with the builds, which started from an empty build folder. On a
copy of the RTL whose readout beat 16 takes the error bit from the accept
bit, a deliberate test bug, the ring form failed in
``readout_wrap`` and ``range_edges`` with ``SpyStreamBeat``. On the copy
whose ``nb_spy_regs`` refuses a range of exactly the number of entries
held, it failed with ``SpyRefusal`` in 15 of the 22 tests of
``unit/spy``.

Limits
------

* ``OUT_DELAY`` may be written while the block is disabled, and decisions
  of events read before the enable fell can still be in the delay line.
  The specification does not say when such a change takes effect, and the
  delay proof assumes the value held.
* The slots proof rests on k-induction with a base case of 8 cycles, which
  does not reach an orbit wrap. A fault in the wrap shows as a failed
  induction, which is a failure, and not as a counterexample.
* The core proofs cut the link alignment data and the whole datapath, so
  they say nothing about payloads, features, scores or replayed data.
* The epoch proof runs at 4 trees, the fold proofs at 4 and 8, the leaf
  proof at 8, the walk and select proofs of ``nb_tree`` at 4 and the
  ``nb_acc`` proof at 4 and 16. The bank select of the engine stages is
  proved in the tree harness, not in the core harness. The ``nb_acc``
  score at 128 trees rests on the argument given above.
* The walk proof gives each bank one fixed model, so a row written twice
  carries the same contents both times. That a row is never written while
  an event of its bank is in the engine is the tree row check of the
  epoch proof, not part of the walk proof.
* The replay proof covers ``nb_dec`` alone. The capture of the due vector
  in the spy ring, its read at playback and its hand-over at the ports of
  the spy units are proved in the ring proof. The ring macros, the write
  register and read address select of ``nb_spy`` and the path from the
  spy to ``nb_dec`` in ``nb_core`` are checked only in simulation, by the
  ring form and the playback tests.
* The ring proof follows one watched entry. Its readout task has no
  playback unit and its playback task no readout unit. A ``PLAY``
  written during a readout is proved refused in the readout task, and a
  ``READ`` written during a playback in the playback task, but a readout
  and a playback of one capture in turn are checked only in simulation by
  the ring form.
* The ring harness takes two rules from ``nb_lnk`` rather than from the
  specification: the event record is valid exactly in the cycle after a
  read, and a hand-over is read in its own slot and is the only record
  with the playback bit. The first is the record register of ``nb_lnk``.
  The second is checked in simulation by ``unit/lnk:playback`` and the
  top-level playback tests, not proved. ``nb_spy_capture`` waits for the
  record of every read before it reports ``stopped``, so a read in the
  access cycle of a ``STOP`` that yields no live record would set
  ``stopped`` one cycle later than the specification gives. ``nb_lnk``
  never makes such a read while a capture runs, and the proof without
  the two rules fails on that case.
* The ring proof runs at the decision delays of the object build and at
  4, not at those of the tower build. It reads the spy register block
  with the request that ``nb_csr`` gives it, so the APB decode of
  ``nb_csr`` is not part of it.
* The ring proof rests on k-induction of depth 4, which does not reach a
  full ring. A fault in the wrap of the ring or of a range shows as a
  failed induction, which is a failure, and not as a counterexample.
