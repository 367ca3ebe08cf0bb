Formal verification
===================

Fixed latency and order, epoch and bank binding, the fold sequence, the
slot numbering and the output delay are proved with SymbiYosys at small
sizes. The proofs read the RTL through ``read_slang`` with ``SYNTHESIS``
defined, so the concurrent assertions of the units are left out and the
harnesses carry their own immediate checks. The one exception is the
delay proof of the register-file wrapper's simulation model, described
below.

``make formal`` runs ``formal/run.sh``. It runs every proof,
``FORMAL_JOBS`` at a time (all cores by default), each with a limit of
600 s (``FORMAL_TIMEOUT``), and beside them the concurrent forms of the
properties in Verilator through ``formal/sva.sh``, which builds and runs
``FORMAL_JOBS`` at a time as well. It prints one line per proof and one
for the simulation runs, and fails unless all of them pass. A proof that fails,
times out or ends undecided counts as a failure, and so does a reach task
that does not find its trace.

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
                  of ``nb_dec``                ``nb_dec``, which serves a delay of 1.
nb_tree_fv        ``nb_tree``, ``NUM_TREES``   Reset first and free after it. At most
                  = 4 and 8                    one feature vector per slot. Inputs
                                               change after a rising clock edge only.
                                               For the leaf proof, each model row
                                               ``2t+1`` written to bank ``b`` carries
                                               leaves equal to ``2t + b + 1`` and class
                                               tag ``(t + b) mod 4``, and the node
                                               decisions are cut.
================  ===========================  =========================================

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

Core checks
-----------

The core checks are bound into ``nb_core`` and count from the cycle in
which ``nb_lnk`` reads an event (``evt_read``). The event record leaves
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
=========================  ================================================================

The slots proof together with the order proof gives decisions in
crossing-ID order. The delay proof covers the line of ``nb_dec`` with the
early register that serves a delay of 1. The output register of
``nb_dec`` is not part of any proof.

Results
-------

Measured with ``make formal``, two proofs at a time, on an 8-core machine
shared with other jobs.

=========================  ===============  ============================  ========  =======
Proof                      Engine           Depth                         Time (s)  Result
=========================  ===============  ============================  ========  =======
nb_core reach_obj          abc bmc3         bounded, 90 cycles            106       reached
nb_core reach_twr          abc bmc3         bounded, 90 cycles            46        reached
nb_core latency_obj        abc pdr          unbounded                     18        pass
nb_core order_obj          abc pdr          unbounded                     30        pass
nb_core epoch_obj          abc pdr          unbounded                     69        pass
nb_core latency_twr        abc pdr          unbounded                     23        pass
nb_core order_twr          abc pdr          unbounded                     14        pass
nb_core epoch_twr          abc pdr          unbounded                     40        pass
nb_ttc slots               smtbmc bitwuzla  k-induction, depth 8          7         pass
nb_dec_delay delay         smtbmc yices     k-induction, depth 4          2         pass
nb_dec_delay delay_macro   smtbmc yices     k-induction, depth 4          2         pass
nb_tree fold_4             abc pdr          unbounded                     62        pass
nb_tree fold_8             abc pdr          unbounded                     120       pass
nb_tree leaf_8             smtbmc bitwuzla  k-induction, depth 20 steps   185       pass
sva                        verilator        15 tests                      642       pass
=========================  ===============  ============================  ========  =======

The reach tasks are bounded searches that stop at the first trace, found
at step 78 in the object build and 71 in the tower build. The tree
harness runs with two solver steps per clock cycle because the bank and
fan-out registers sit behind clock gates, so the leaf proof depth of 20
steps is 10 cycles. The leaf, slots and delay proofs carry helper
assertions on the internal state (the bank flops and the row register in
front of them, the crossings ahead of the current slot, and the write
pointer, the read flag and the macro entry of one watched record), which
are proved with the rest.

Concurrent forms
----------------

``formal/nb_formal_sva.sv`` states the properties as concurrent
assertions with the project macros and binds them into ``nb_core``,
``nb_ttc``, ``nb_tree``, ``nb_fsel``, ``nb_tree_engine``, ``nb_tree_bank``
and ``nb_dec_delay``. In simulation the delay assertion applies once
``OUT_DELAY`` has held for 64 cycles, and from reset on. The tree row
check of the epoch proof has its concurrent form in ``nb_tree`` itself
(``bank_idle_when_written``). The leaf proof has no direct concurrent
form, because its leaf codes are a formal assumption. In simulation the
decode assertion checks that each row of each bank enables the record
half of its own tree, the bank assertion checks that the record takes the
row, and the tree unit bench compares every leaf with the reference model.

``formal/sva.sh`` builds four benches with the assertions bound in, each
with its C++ at ``-O0``, and runs these tests:

==============  ==========================================================
Bench           Tests
==============  ==========================================================
``unit/tree``   ``full_rate``, ``gaps``, ``banks``, ``write_inactive``
``unit/dec``    ``delay_0``, ``delay_1``, ``delay_37``, ``delay_63``,
                ``delay_sweep``, ``reset``
``top``         ``uc2``, ``commit_traffic``, ``commit_resync``
``top_twr``     ``uc2``, ``commit_resync``
==============  ==========================================================

A test passes by the rules of ``dv/run_tests.sh``, with no assertion
message in its log. In the run of the table above all 15 tests passed, in
642 s with the builds. The proofs took about 7 minutes and the whole of
``make formal`` about 18.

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
* The epoch proof runs at 4 trees, the fold proofs at 4 and 8 and the leaf
  proof at 8. The bank select of the engine stages is proved in the tree
  harness, not in the core harness.
* ``nb_acc`` and ``nb_dec`` read their banks in one cycle each, by the bank
  of the tag that the proof checks at their inputs (``nb_acc`` one
  register later). That they select by that tag is read from the RTL and
  not proved.
