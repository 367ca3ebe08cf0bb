Formal verification
===================

Ordering, epoch binding and the fold sequence are proved with SymbiYosys
at small sizes. The proofs read the RTL through ``read_slang`` with
``SYNTHESIS`` defined, so the concurrent assertions of the units are left
out and the harnesses carry their own immediate checks. ``make formal``
runs every proof through ``formal/run.sh``, which prints one line per
proof and fails unless all of them pass. A proof that fails, times out or
ends undecided counts as a failure.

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
                                               and spy ready free. SRAM macros, event
                                               payload, feature vector, leaves, scores
                                               and the word, accept and due vectors of
                                               ``nb_dec`` are cut.
nb_ttc_fv         ``nb_ttc``                   Reset first and disabled after it.
                                               ``ORBIT_LEN`` within 16 to 4096 and
                                               ``QUIET_LEN`` not above it. Timing
                                               registers held while enabled and in the
                                               cycle after the enable falls.
nb_dec_delay_fv   ``nb_dec_delay``, 5-bit      Reset first. ``OUT_DELAY`` held. The
                  record, one register-file    macro model registers both addresses
                  macro model, the early       at the clock edge and gives free data
                  register of ``nb_dec``       after a cycle without a read or for a
                                               read of the word being written.
nb_tree_fv        ``nb_tree``, ``NUM_TREES``   Reset first and free after it. At most
                  = 4 and 8                    one feature vector per slot. Inputs
                                               change after a rising clock edge only.
                                               For the leaf proof, each model row
                                               ``2t+1`` written to bank ``b`` carries
                                               leaves equal to ``2t + b + 1`` and class
                                               tag ``(t + b) mod 4``, and the node
                                               decisions are cut.
================  ===========================  =========================================

The core checks are bound into ``nb_core`` and count from the cycle in
which ``nb_lnk`` reads an event (``evt_read``). The decision before the
output delay leaves ``L - 2`` cycles after the read, 20 cycles in the
object build and 13 in the tower build. An event carries the bank, epoch
and model valid bit of the cycle before its read.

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
nb_core epoch              The tag takes the bank and epoch of the cycle before the read,
                           with the bank equal to epoch bit 0, and has the model cause
                           exactly when no model was valid then (live events). The
                           decision carries that epoch and is errored when not
                           model-valid. No model row is written into a bank that an event
                           between its read and its decision carries.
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

The ``nb_core``, ``nb_ttc`` and ``nb_dec_delay`` rows were measured with
``formal/run.sh``, which ``make formal`` calls, running two proofs at a
time. The ``nb_tree`` rows were measured later, as described below the
table.

===================  ================  ============================  ========  ======
Proof                Engine            Depth                         Time (s)  Result
===================  ================  ============================  ========  ======
nb_core latency_obj  abc pdr           unbounded                     11        pass
nb_core order_obj    abc pdr           unbounded                     15        pass
nb_core epoch_obj    abc pdr           unbounded                     31        pass
nb_core latency_twr  abc pdr           unbounded                     8         pass
nb_core order_twr    abc pdr           unbounded                     10        pass
nb_core epoch_twr    abc pdr           unbounded                     18        pass
nb_ttc slots         smtbmc bitwuzla   k-induction, depth 8          5         pass
nb_dec_delay delay   smtbmc yices      k-induction, depth 4          1         pass
nb_tree fold_4       abc pdr           unbounded                     59        pass
nb_tree fold_8       abc pdr           unbounded                     178       pass
nb_tree leaf_8       smtbmc bitwuzla   k-induction, depth 20 steps   109       pass
===================  ================  ============================  ========  ======

The tree harness runs with two solver steps per clock cycle because the
bank and fan-out registers sit behind clock gates, so the leaf proof
depth of 20 steps is 10 cycles. The leaf, slots and delay proofs carry
helper assertions on the internal state (the bank flops and the row
register in front of them, the crossings ahead of the current slot, and
the write pointer, the read flag and the macro entry of one watched
record), which are proved with the rest.

Concurrent forms
----------------

``formal/nb_formal_sva.sv`` states the same properties as concurrent
assertions with the project macros and binds them into ``nb_core``,
``nb_ttc``, ``nb_tree``, ``nb_fsel``, ``nb_tree_engine`` and
``nb_tree_bank``. ``formal/sva.sh`` builds the tree unit bench and the
top-level bench with them bound in and runs the tree tests ``full_rate``
and ``gaps`` and the top-level tests ``uc1`` and ``uc2``, all of which
passed. The leaf
proof has no direct concurrent form, because its leaf codes are a formal
assumption. In simulation the decode assertion checks that each row of
each bank enables the record half of its own tree, the bank assertion
checks that the record takes the row, and the tree unit bench compares
every leaf with the reference model.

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
  they say nothing about payloads, features or scores.
* The spy playback path is not built yet and is not in the harness.
