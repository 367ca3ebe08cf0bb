Interface specification
=======================

Nules-BDT is seen through its clock and reset, its event inputs, one
resync input, an APB4 slave with one interrupt, the decision output and
the spy readout stream. This document gives every rule that is visible at
those ports and registers. Where it and the other documents differ, this
one stands.

Two builds are shipped. The object build (``nb_top_obj``) takes four
64-bit links and computes 48 features and up to four class scores. The
tower build (``nb_top_twr``) takes one 256-bit link whose 64 sums are the
features and produces one score. Both evaluate ``NUM_TREES`` trees (128
shipped) of depth 5.

Clock and reset
---------------

The block has one clock, ``clk_i`` (450 MHz), and one asynchronous
active-low reset, ``rst_ni``. There is one clock domain and so one reset
domain. A low ``rst_ni`` resets the whole block at once, without a clock.
The release is synchronized by two flops and then retimed by one flop per
unit, so every unit leaves reset on the same edge, the third rising edge
of ``clk_i`` after ``rst_ni`` rises. Because ``rst_ni`` is asynchronous, a
rise close to an edge can be taken at the next edge instead, so the
release can come one edge later. The slot phase does not depend on it.

While the block is in reset, every ``tready`` output is low, ``pready`` is
low, ``dec_valid_o``, ``spy_tvalid_o`` and ``irq_o`` are low, and no port
accepts a transfer. These values hold from the first rising edge of
``clk_i`` at which ``rst_ni`` is low until the block leaves reset. Before
that edge, for example at power-up, the outputs are undefined, so
``rst_ni`` must stay low over at least one rising edge.

After reset every register holds its reset value, the block is disabled
and no model is loaded. The first APB transfer may start in the first
cycle after reset ends. ``lnk_tready_o`` is driven by a flop that is reset
with the logic, so it rises one cycle after reset ends, on the fourth
rising edge after ``rst_ni`` rises. Beats offered from that cycle on are
accepted (and discarded, because the block is disabled).

Scan test mode
~~~~~~~~~~~~~~

``test_mode_i`` must be held low in functional use. It is a static scan
control and may change only while ``rst_ni`` is low. While it is high,
every clock gate in the block is open and ``rst_ni`` drives the reset of
every flop directly, without the synchronizer or the retiming flops, so a
scan test controls the reset from the pin. The block then leaves reset
when ``rst_ni`` rises, ``lnk_tready_o`` rises on the first rising edge
after that, and an APB transfer may start in the cycle after the one in
which ``rst_ni`` rises. The path from ``rst_ni`` to the flops is not
timed in test mode, so a unit can leave reset one edge after another. Beyond the reset, the function of the block in test
mode is not specified.

Ports
-----

Object build
~~~~~~~~~~~~

=======================  =====  =========  ==========================================
Port                     Dir    Width      Description
=======================  =====  =========  ==========================================
``clk_i``                in     1          core clock
``rst_ni``               in     1          asynchronous reset, active low
``test_mode_i``          in     1          scan test mode, held low in functional use
``lnk_tdata_i``          in     4 x 64     link data, link ``l`` in bits 64l+63:64l
``lnk_tuser_i``          in     4 x 14     crossing ID (13:0 = beat, crossing)
``lnk_tlast_i``          in     4          last beat of a record
``lnk_tvalid_i``         in     4          beat valid
``lnk_tready_o``         out    4          high from one cycle after reset ends
``ttc_resync_i``         in     1          resync request, sampled on its rising edge
``apb_psel_i``           in     1          APB4 select
``apb_penable_i``        in     1          APB4 enable
``apb_pwrite_i``         in     1          APB4 write
``apb_paddr_i``          in     12         byte address
``apb_pwdata_i``         in     32         write data
``apb_pstrb_i``          in     4          write strobes
``apb_pprot_i``          in     3          protection, ignored
``apb_prdata_o``         out    32         read data
``apb_pready_o``         out    1          ready
``apb_pslverr_o``        out    1          error response
``irq_o``                out    1          level interrupt
``dec_valid_o``          out    1          decision valid, one cycle per event
``dec_word_o``           out    32         trigger word
``dec_accept_o``         out    1          final accept
``dec_error_o``          out    1          errored event, default decision
``dec_playback_o``       out    1          decision from a replayed event
``dec_crossing_o``       out    12         crossing ID of the event
``dec_epoch_o``          out    8          model epoch of the event
``dec_score_o``          out    4 x 18     class scores, class ``c`` in 18c+17:18c
``spy_tdata_o``          out    64         spy readout data
``spy_tlast_o``          out    1          last word of a captured event
``spy_tvalid_o``         out    1          readout valid
``spy_tready_i``         in     1          readout ready
=======================  =====  =========  ==========================================

``lnk_tuser_i`` carries the crossing ID in bits 11:0 and the beat number
(0 to 3) in bits 13:12 of each link's 14-bit field.

Tower build
~~~~~~~~~~~

The tower build has the same ports except that the link ports carry one
link: ``lnk_tdata_i`` is 256 bits wide, and ``lnk_tuser_i`` (14 bits),
``lnk_tlast_i``, ``lnk_tvalid_i`` and ``lnk_tready_o`` are single ports.
Only ``dec_score_o`` bits 17:0 carry a score; bits 71:18 are zero.

Event input
-----------

Each link carries one record per event in four beats numbered 0 to 3 in
``tuser[13:12]``, with ``tlast`` on beat 3 and the event's crossing ID on
every beat. Beats are normally sent on four consecutive cycles, one record
every slot. There is no backpressure: ``tready`` is high from one cycle
after reset ends for as long as the block is out of reset, so a beat is
taken on every cycle in which ``tvalid`` is high. The block is disabled
after reset, so the one cycle without ``tready`` loses no event.

Object link layout
~~~~~~~~~~~~~~~~~~

Beat ``b`` of link ``l`` carries object ``4l+b``. The object index is the
input order used to break pT ties.

==========  ========  ================================================
Bits        Field     Meaning
==========  ========  ================================================
15:0        pT        unsigned
27:16       eta       signed, two's complement
39:28       phi       unsigned, 4096 codes on the full circle
43:40       type      unsigned
47:44       quality   captured by the spy, otherwise unused
63:48       --        reserved, ignored
==========  ========  ================================================

The 16 objects of an event form a 1024-bit payload in which object ``i``
occupies bits 64i+63:64i, in the layout above.

Tower link layout
~~~~~~~~~~~~~~~~~

Lane ``k`` (bits 16k+15:16k) of beat ``b`` carries regional sum
``16b+k``, an unsigned 16-bit value. Sum ``j`` is feature ``j``.

Slots, crossings and resync
---------------------------

The block works in slots of 4 cycles. The slot phase runs 0 to 3. One
event can be read in phase 0 of each slot, and every slot has a crossing
number that advances by one per slot and wraps from ``ORBIT_LEN - 1`` to 0,
at which point the orbit counter increments.

A resync is a rising edge on ``ttc_resync_i`` or a write of 1 to
``CTRL.RESYNC``. Let ``t`` be the cycle that ends with the first rising
edge of ``clk_i`` at which ``ttc_resync_i`` is high, or the cycle in which
the APB write completes.

* Run start. The first resync after ``CTRL.ENABLE`` is set starts the
  run. Phase 0 of the slot with crossing 0 of orbit 0 falls exactly on
  cycle ``t + RESYNC_DELAY``. No event is read between enable and that
  cycle. From then on the slot phase never moves while the block stays
  enabled. A single ``CTRL`` write that sets ``ENABLE`` and ``RESYNC``
  together while the block is disabled also starts the run, with ``t``
  its completion cycle. Such a write enables the block in that cycle,
  one cycle earlier than a write of ``ENABLE`` alone, so the framing
  checkers already take the beats of cycle ``t`` and the run starts
  exactly as it would for a pin resync in cycle ``t``.
* The run start is not a restart. ``STATUS.running`` and ``STATUS``
  bit 4 (restart scheduled) are 0 between the run-start resync and the
  run start, unless a later resync in that interval has scheduled a
  restart. ``STATUS.running`` is 1 from the run-start cycle ``t +
  RESYNC_DELAY`` on, so a read or a ``PLAY`` whose setup phase is that
  cycle finds the run running. ``RESYNC`` is set in the run-start cycle,
  as in the restart cycle of every restart.
* Later resyncs schedule a restart at the first phase-0 cycle at or
  after ``t + RESYNC_DELAY``, which is the restart cycle. That slot gets
  crossing 0 and the orbit counter restarts at 0. Slots before it keep
  the old numbering. A second resync before the scheduled restart
  replaces it. A resync between the run-start resync and the run start
  schedules a restart in the same way, and the slots before it are
  numbered from the run start.
* A restart counts as scheduled from the resync cycle ``t`` itself up to
  the cycle before the restart cycle. ``STATUS`` bit 4 reads 1 in every
  read whose setup phase lies in that interval, and no commit copy
  starts in it, so a copy never starts in the cycle of the resync that
  would end its window.
* ``RESYNC_DELAY`` is 17 to 255. The minimum lets every link with a lead
  of up to 2, and a lead-3 link whose beat 3 is at the calibrated phase,
  start its new numbering after the pulse (see the read and event rule).

Setting ``CTRL.ENABLE`` takes effect from the cycle after the access
cycle of the write, except in a write that also sets ``RESYNC`` (see
above). A write of ``RESYNC`` with ``ENABLE`` 0 only disables the block.
Clearing ``CTRL.ENABLE`` stops the run from the cycle after the access
cycle of the write, so an event read in that access cycle is still read
and gets its decision. For a write whose access cycle is ``a``,
``STATUS.running`` still reads 1 in a read whose setup phase is ``a + 1``
and reads 0 in every read whose setup phase is ``a + 2`` or later.
``STATUS`` bit 4 reads 0 in every read whose setup phase is ``a + 1`` or
later. No restart or run start takes effect after ``a``. When ``a + 1``
is a restart cycle or the run-start cycle, its slot is not read,
``RESYNC`` is not set and no monitor window starts.
The run then ends at that boundary, and ``STATUS.running`` reads 0
already in a read whose setup phase is ``a + 1``. A restart or run start
in ``a`` itself takes effect with its read. Records held in the
alignment buffers are discarded, links lose their lock, and the next
enable waits for a new run-start resync. Events already read continue to
their decisions. A pending commit stays pending. Because the output delay
line holds decisions in flight, ``OUT_DELAY`` must only be written when
none is left, that is at least ``L + 64`` cycles after ``ENABLE`` was
cleared. An earlier write can drop or repeat decisions still in the line.

Link alignment
--------------

Each link has a framing checker and an alignment buffer of 4 entries.

Framing
~~~~~~~

The checker expects beat numbers 0, 1, 2, 3 in order, ``tlast`` on beat 3
only, and the crossing ID of the record's first beat on every beat. A
record ends on its beat 3 (or ``tlast``), or when a beat 0 arrives before
the record ended, in which case the partial record ends one cycle earlier.
A record with any of these faults is flagged. The status register
separates a skipped or absent beat (missing beat) from every other fault
(framing). A record has a missing beat when one of the beat numbers 0 to 3
never arrived in it. A repeated or out-of-order beat number, ``tlast`` on
another beat than 3 and a crossing ID that differs from that of the
record's first beat are framing faults. One record can carry both flags. A
repeated beat replaces the data of the earlier one. A beat that arrives
while no record is open starts a record, whatever its number, with that
beat's crossing ID.

The framing checkers run while ``CTRL.ENABLE`` is set, and a record in
progress when it is cleared is discarded without status. Records that end
at or before the cycle ``t`` of the run-start resync are discarded in the
same way, because the slot grid is not yet known. A link whose
``LINK_EN`` bit is clear assembles no records and sets no status, but
its beat-3 phase is still reported.

Lead and lock
~~~~~~~~~~~~~

A record that ends on cycle ``c`` can be read at the first phase-0 cycle
at or after ``c + 2``; call that read ``r``. The record's lead is the
number of slots between ``r`` and the slot whose crossing equals the
record's crossing ID, counted in the numbering that the reader will use
at that slot (the old numbering before a scheduled restart, the new one
from it). A lead of 0 to 3 is legal.

A link is unlocked after reset and after every enable. An unlocked link
locks at the lead of its first unflagged record whose crossing ID matches
exactly one of the 4 slots from ``r``. A flagged record that matches
exactly one slot is written into that slot and does not lock the link.
Records of an unlocked link that match no slot or more than one are
dropped. A dropped record sets the misaligned status beside its own
framing flags.

A locked link writes every record into the slot at its locked lead. A
record whose crossing ID differs from that slot's crossing is written
flagged: late if the ID equals the crossing of one of the 3 slots read
before ``r``, misaligned otherwise. After 4 consecutive unflagged records
that each match exactly one slot at the same lead other than the locked
one, the link relocks at that lead, and the fourth of them is written at
the new lead. Any other record, a flagged one included, restarts the
count, because the crossing ID of a record with a framing fault cannot be
trusted to move the lead. A record written into an entry that already
holds a record from the same link replaces it and is flagged framing.

Because the lead is locked, a record with a wrong crossing ID never
displaces the good record of another slot, and a crossing ID that is
ambiguous across a scheduled restart is resolved by the lead.

Read and event rule
~~~~~~~~~~~~~~~~~~~

In phase 0 of every slot after run start, the reader takes the entry for
that slot from every link and clears it. A record whose crossing ID
differs from the slot's crossing and that was not written flagged
misaligned or late is flagged misaligned at the read. This happens only
when a second resync replaces a scheduled restart after records of the
replaced numbering were written. A slot is an event when it lies
outside the quiet window, or when any enabled link delivered a record to
it. Inside the quiet window, a slot in which no enabled link delivered is
empty and produces no decision.

An event is errored when any enabled link has no record for its slot, or a
flagged record. Disabled links (``LINK_EN`` bit clear) contribute objects
of all zeros (object build) or zero sums (tower build) and never an error.

A resync flags the record that is in progress on each link when ``t``
falls, that is a record with a beat before ``t`` that had not ended before
``t``. Its event is errored. A record that ends at or before ``t`` is
placed in the old numbering. The upstream must therefore start the new
numbering after the pulse, which holds for a lead ``d`` when
``RESYNC_DELAY`` is at least ``4d + 5 + p``, where ``p`` (0 to 3) is the
number of cycles that the link's beat-3 phase adds to the latency. The
minimum, 17, covers lead 3 at the calibrated phase only. A lead-3 link
needs 18 with its beat 3 in slot phase 1, 19 in phase 0 and 20 in phase 3.
Below that, its record for the restart slot begins before the pulse, and
that event is errored.

The payload of an event holds each enabled link's record as received.
Beats that were not received read as zero, a flagged record keeps its
data, and a link without a record for the slot contributes zeros.

Event tag and error causes
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each decision carries the cause bits below in the event counters and
status; ``dec_error_o`` is their OR.

============  ==============================================================
Cause         Set when
============  ==============================================================
framing       a record read for the slot was flagged by the framing checker
missing       an enabled link had no record for the slot
misaligned    a record for the slot had a crossing ID that no slot matched
late          a record for the slot had the crossing ID of a slot already read
resync        a record for the slot was in progress at a resync
model         no commit had completed since reset when the event was read
============  ==============================================================

Latency
-------

The read is calibrated when beat 3 of a lead-0 record is at the port in
slot phase 2, two cycles before the read. The link status reports the
phase of each link's beat 3 so that software can set ``RESYNC_DELAY`` for
that alignment. With it, the decision appears at ``dec_valid_o`` exactly
``L + OUT_DELAY`` cycles after the cycle of beat 3 of the last link,
where L is 22 in the object build and 15 in the tower build. Any other
beat-3 phase adds 1 to 3 whole cycles, still the same for every event.
A link with lead ``d`` has its beat 3 ``4d`` cycles earlier, so the
latency from that link is ``L + 4d``.

L is the same for every event, model, epoch, commit and fault, and does
not depend on the cycle at which reset was released.

Features
--------

Features are 16-bit codes compared unsigned. A signed quantity is
sign-extended to 16 bits and then offset-encoded by inverting bit 15, so
that unsigned order equals signed order. The tower build uses the 64 sums
as features 0 to 63 unchanged. In the object build features 48 to 63 read
as 0.

Ranking
~~~~~~~

The 16 objects are ranked by pT, highest first. Object ``i`` ranks above
object ``j`` when ``pT_i > pT_j``, or ``pT_i = pT_j`` and ``i < j``. Ranks
0 to 7 are used. Objects of disabled links take part with all fields
zero.

Object features
~~~~~~~~~~~~~~~

Here ``o[r]`` is the object of rank ``r``, ``pairs`` is the list (0,1)
(0,2) (0,3) (1,2) (1,3) (2,3) and ``k`` indexes it.

==========  ================================================================
Index       Feature code
==========  ================================================================
0 + r       ``o[r].pT``
8 + r       ``offset(sext(o[r].eta))``
16 + r      ``o[r].phi``
24 + r      ``o[r].type``
32 + k      ``offset(sext(dphi))``, ``dphi`` as below for pair ``k = (i, j)``
38 + k      ``min((deta^2 + dphi^2) >> DR2_SHIFT, 65535)`` for pair ``k``
44          ``min(HT, 65535)``
45          number of objects with ``pT > HT_THRESHOLD`` (0 to 16)
46          ``offset(sat16(-SX))``
47          ``offset(sat16(-SY))``
==========  ================================================================

* ``dphi = ((o[i].phi - o[j].phi) mod 4096)`` read as a signed 12-bit
  number, so it lies in -2048 to 2047. A difference of 2048 is -2048.
* ``deta = sext(o[i].eta) - sext(o[j].eta)``, -4095 to 4095.
* The right shift by ``DR2_SHIFT`` (0 to 15) truncates and is applied to
  the exact sum before the saturation, so that the 16-bit code can span
  the separations that a trigger cuts on. With ``DR2_SHIFT = 0`` a pair
  saturates once it is about 256 codes apart.
* ``HT`` is the sum of ``pT`` over the objects with ``pT > HT_THRESHOLD``,
  all 16 objects taken, before the ranking.
* ``sat16`` clamps to -32768 to 32767.

Missing HT
~~~~~~~~~~

The sine table ``S`` holds 256 unsigned 16-bit entries written through
the ``SINE`` registers. For a phi code ``p``, the quadrant is
``q = p[11:10]`` and the entry index is ``i = p[9:2]``:

=====  ==============  ======
q      magnitude       sign
=====  ==============  ======
0      ``S[i]``        +
1      ``S[255 - i]``  +
2      ``S[i]``        -
3      ``S[255 - i]``  -
=====  ==============  ======

``sin(p)`` is that signed magnitude and ``cos(p) = sin((p + 1024) mod
4096)``. For each object with ``pT > HT_THRESHOLD`` the terms are
``tx = sign * floor(pT * |cos| / 65536)`` and ``ty = sign * floor(pT *
|sin| / 65536)``, so each term is the truncated magnitude with the sign
applied afterwards. ``SX`` and ``SY`` are the exact sums of the terms,
and features 46 and 47 are ``-SX`` and ``-SY`` saturated. Software
normally loads ``S[i] = round(65535 * sin(2 pi (4i + 2) / 4096))``, but
the block uses whatever is loaded.

Trees
-----

Tree record
~~~~~~~~~~~

A tree record has 1024 bits.

=============  ==========================================================
Bits           Field
=============  ==========================================================
47:0           feature index ``g`` (6 bits) at 6g+5:6g, g = 0..7
140:48         node select ``n`` (3 bits) at 48+3n+2:48+3n, n = 0..30
636:141        threshold ``n`` (16 bits) at 141+16n+15:141+16n
1020:637       leaf ``m`` (12 bits, signed) at 637+12m+11:637+12m, m = 0..31
1022:1021      class tag
1023           spare, ignored
=============  ==========================================================

Evaluation
~~~~~~~~~~

The tree gathers ``x[g] = feature[index g]`` for g = 0 to 7. Node ``n``
compares ``x[select n] <= threshold n`` (unsigned). Nodes are in heap
order, with children ``2n+1`` (left) and ``2n+2`` (right). Starting at
node 0, a true comparison goes left. After 5 levels the walk ends at node
``31 + m``, and leaf ``m`` is the tree's value, so ``m`` is the five
decisions from the root down read as a binary number, left = 0. Shallower
trees are written as depth 5 by software.

Scores
~~~~~~

In the object build, class ``c`` collects the trees whose class tag is
``c``. In the tower build every tree counts toward class 0 and classes 1
to 3 score 0. With ``B[c]`` the class bias::

   score[c] = sat18(B[c] + sum of leaves of the trees of class c)

The sum is exact and ``sat18`` clamps once to -131072 to 131071. A leaf
is the nearest integer to the trained leaf value in score units, so a
class score lies within 0.5 times its tree count of the unquantized
ensemble.

Decisions
---------

Algorithm ``a`` (0 to 31) has a cut definition in the model and a
prescale, a mask bit and a veto bit in registers. Its raw result is::

   raw[a] = (score[class_a] >= cut_a) and (not use_b or score[class_b] >= cut_b)

with signed 18-bit compares.

Prescale
~~~~~~~~

Each algorithm has a 24-bit prescale ``P`` and a 24-bit counter ``C``.
For each event the due bit is ``due[a] = (P != 0) and (C >= P - 1)``. On a
live, unerrored event with ``raw[a]`` true, ``C`` becomes 0 if ``due[a]``,
and ``C + 1`` otherwise. The prescaled result is ``pass[a] = raw[a] and
due[a]``. So P = 0 never passes, P = 1 passes every raw accept and P = n
passes the n-th, 2n-th and so on. Counters are cleared by reset, by every
0-to-1 write of ``CTRL.ENABLE`` and, for one algorithm, by a write to its
``PRESCALE`` register. Whatever its order against the events in flight
(see Registers), a ``PRESCALE`` write falls at one point among the
events. Every event before it uses the old P and the old counter, and
every event after it uses the new P with the counter counted from 0.
Every decision yields the due vector, which the spy stores. A replayed
event uses its stored due vector and advances no counter.

Trigger word and accept
~~~~~~~~~~~~~~~~~~~~~~~

For an unerrored event::

   word[a] = pass[a] and not MASK[a]
   veto    = OR over a of (raw[a] and VETO[a] and not MASK[a])
   accept  = (OR over a of (word[a] and not VETO[a])) and not veto

An errored event gives ``word = DEFAULT_WORD``, ``accept =
DEFAULT_ACCEPT[0]`` and ``dec_error_o = 1``, advances no counter and
still reports its scores. The scores of an event with the model cause are
unspecified. An errored event's latency is that of every other event.

Output delay
~~~~~~~~~~~~

``OUT_DELAY`` (0 to 63) delays every decision record by that many cycles
and changes nothing else. A reset empties the delay line, so no decision
of an event read before the reset leaves after it.

Model
-----

Row layout
~~~~~~~~~~

The model is written as 512-bit rows, each reached as 16 32-bit words
(word ``w`` is bits 32w+31:32w). Tree ``t`` occupies rows ``2t`` (record
bits 511:0) and ``2t+1`` (bits 1023:512), for t below ``NUM_TREES``.
Rows 256 to 260 are the tail.

=======  ===============================================================
Row      Contents
=======  ===============================================================
256      bias of class ``c`` (18 bits, signed) at 18c+17:18c
257-260  cut definition of algorithm ``a`` in row ``257 + a / 8`` at bits
         64(a mod 8)+63:64(a mod 8)
=======  ===============================================================

A cut definition has ``cut_a`` in bits 17:0, ``class_a`` in 19:18,
``cut_b`` in 37:20, ``class_b`` in 39:38 and ``use_b`` in 40. Bits 63:41
are reserved.

Shadow and active model
~~~~~~~~~~~~~~~~~~~~~~~

Software writes the shadow model through ``MODEL_ADDR`` and
``MODEL_DATA``. The pipeline reads an active model, which has two banks.
Every event is evaluated wholly by one bank, chosen when the event is
read. A commit copies the shadow into the other bank, the inactive one,
one row per cycle, the 5 tail rows and the ``2 NUM_TREES`` tree rows (261
rows at 128 trees), and then makes it the active bank. The order of the
rows is not visible at the ports. The active bank is never written. Only whole words are written to the shadow. A
write with ``pstrb`` other than ``4'hF`` is refused with ``pslverr`` and
changes nothing.

The shadow is an SRAM and is not cleared by reset. A shadow word that has
not been written since reset holds whatever the SRAM holds, which is
undefined, and a ``MODEL_DATA`` read of it returns that value. A commit
copies such a word as it is. The event path does not depend on what the
model holds, so every event gets its decision at the specified cycle with
the specified valid, crossing, epoch, error and playback bits, also when
its bank holds undefined words. Only the scores of an event evaluated by
such a bank are undefined, and its trigger word and accept unless it is
errored. Because an unerrored event of such a bank advances the prescale
counters by its undefined raw results, the counters of the algorithms
with a prescale of 2 or more are undefined after it, and with them the
trigger word and accept of later events, until the counters are
cleared. The trigger word, accept and due vector in the spy entry of
such an event, the trigger word and accept of its replay and the
monitor's raw and pass counts of its window are undefined in the same way.

Commit
~~~~~~

A write of 1 to ``CTRL.COMMIT`` makes a commit pending from the next
cycle. The copy starts in the first cycle in which all of the following
hold:

* the commit is pending and no copy runs,
* the quiet window is open,
* no resync restart is scheduled,
* no playback runs,
* at least ``L - 2`` cycles have passed since ``EPOCH`` last changed (or
  since reset), so no event read with the inactive bank is still in
  flight. The first cycle that qualifies is ``L - 2`` cycles after the
  first cycle that shows the new ``EPOCH`` (or the first cycle after
  reset),
* ``CTRL.ENABLE`` is set,
* the cycles left in the window, counting the current one, are at least
  the copy length, which is the number of rows plus 2.

The first row is written 2 cycles after the start and one row follows
every cycle, so a copy that is not stopped ends inside its window. In the
cycle after the last row is written, ``EPOCH`` increments by one
(wrapping at 256), ``STATUS.model_valid`` is set, the commit is no longer
pending and ``COMMIT_DONE`` is set. Events read from the following cycle
on are evaluated by the new bank and carry the new epoch.

Call the cycle in which ``EPOCH`` increments ``e``. A ``STATUS`` or
``EPOCH`` read whose setup phase is ``e`` returns the new epoch, with
``model valid`` set and ``commit pending`` and ``copying`` clear. A read
whose setup phase is ``e - 1`` returns the values from before the change.
Note that an event read in ``e`` still carries the old epoch, although a
register read set up in that cycle shows the new one. ``COMMIT_DONE`` is
set in ``e``.

The attempt aborts when the quiet window ends while the commit is pending
and its last row has not been written. The window ends when it closes,
when a resync restart takes effect, and when ``CTRL.ENABLE`` is cleared.
Its last cycle is then the last cycle of its last slot, the cycle before
the first slot of the new numbering, or the access cycle of the APB write
that clears ``CTRL.ENABLE``. An attempt aborts when the commit is pending
in that last cycle and the last row was not written in it or before it. A
commit made pending only after the last cycle, or whose last row was
written in it, does not abort.
On an abort any copy stops at once, ``ABORT_COUNT`` increments
(saturating) and the commit stays pending. ``COMMIT_ABORT`` is set in
cycle ``W + 2``, where ``W`` is the last cycle of the window. The
next window copies every row again. A window too short for the copy
therefore ends in an abort. An abort leaves the active bank and the epoch
as they were, so events read during or after an aborted copy are
evaluated normally. A write of 1 to ``CTRL.COMMIT`` while a commit is
pending or copying changes nothing. A reset in mid-copy clears the
commit, the epoch and the model valid bit.

While a commit is pending or copying, writes to ``MODEL_DATA`` are refused
with ``pslverr``. Reads of ``MODEL_DATA`` during a copy are refused with
``pslverr`` and read 0. The copy runs from its start cycle to the cycle in
which its last row is written. ``STATUS.copying`` follows one cycle behind:
a read whose setup phase is the start cycle returns it as 0, and reads set
up from the next cycle to the cycle of the last row return 1. An access is judged in its first access
cycle, so a ``MODEL_DATA`` read whose wait state falls in the cycle of the
last row is refused, although it completes in the cycle in which ``EPOCH``
increments.

A copy stopped by an abort runs up to the window's last cycle ``W`` and
writes no row after it. A resync restart and an ``ENABLE`` clear can stop
a copy, while a close cannot, because a copy starts only with room to end
inside its window. In ``W`` the copy still runs, so a ``MODEL_DATA`` read
whose first access cycle is ``W`` is refused, and a ``STATUS`` read set up
in ``W`` returns ``copying`` as 1. From ``W + 1`` no copy runs. A
``MODEL_DATA`` read whose first access cycle is ``W + 1`` returns the
shadow word, and a ``STATUS`` read set up in ``W + 1`` returns
``copying`` as 0 and ``commit pending`` as 1. ``MODEL_DATA`` writes stay
refused, because the commit stays pending. After a restart, a new copy
starts in the restart cycle ``W + 1`` when the new numbering opens a
window there and the other start conditions hold. After an ``ENABLE``
clear, ``W`` is the access cycle of the clearing write, so no other read
is set up or has its first access cycle in ``W``.

Epoch
~~~~~

An event carries the epoch and bank in force in the cycle before its read,
and the two change together, so the bank is always bit 0 of the epoch. An
event read before the first commit has completed is errored with the
model cause. After that no event is errored for a model reason. Every
event is evaluated wholly by the model of its epoch, including events
read while a copy runs.

Quiet window
~~~~~~~~~~~~

The window is open for the slots whose crossing ``x`` satisfies
``QUIET_START <= x < QUIET_START + QUIET_LEN``. ``QUIET_LEN = 0`` disables
it. The upstream sends no events in the window. In a slot with crossing
``x`` and phase ``p`` the window has ``4 (QUIET_START + QUIET_LEN - x) - p``
cycles left. A window of 80 crossings (320 cycles) completes a 261-row
commit within 300 cycles of opening.

Registers
---------

All registers are 32 bits wide at word-aligned byte addresses. Reserved
bits read 0 and ignore writes. An address whose bits 1:0 are not 0 is
unmapped. An access to an unmapped address is answered with ``pslverr``
and reads 0. Every access completes with
``pready`` in its first access cycle, except ``MODEL_DATA`` reads, which
insert one wait state. As APB4 requires, ``paddr``, ``pwrite``,
``pwdata`` and ``pstrb`` must hold their values from the setup phase to
the end of the transfer: the block decodes requests in the setup phase.
The setup phase lasts exactly one cycle, as APB4 requires. A request held
in the setup phase for more than one cycle is outside this specification,
because the block passes a register-port request to the monitor and the
spy once per setup cycle.
``prdata`` and ``pslverr`` come from flops through a mux whose select is
registered, so no APB input reaches them in the same cycle, and they are
0 outside the completion cycle. A read sees every earlier
write. ``INT_CAUSE``, ``EVENT_COUNT``, ``ERROR_COUNT`` and the registers
that only APB writes change return their value in the completion cycle.
The status that other parts of the block report (``STATUS``, ``EPOCH``,
``ABORT_COUNT``, ``ORBIT_COUNT``, ``CROSSING``, ``LINK_STATUS``,
``LINK_ERRORS`` and the registers from 0x800 up) is sampled in the cycle
of the setup phase, so a change in the access cycle shows in the next
read. A ``MODEL_DATA`` read returns the shadow word at ``MODEL_ADDR`` as
its first access cycle finds it.
A write to a register from 0x800 up is accepted or refused by the state
in the cycle of its setup phase, which a read with the same setup phase
returns, and it acts in its access cycle.
Timing registers can be written only while ``CTRL.ENABLE`` is 0. A write
to one of them while enabled is refused with ``pslverr`` and changes
nothing.

The block ignores ``pprot``. Only ``MODEL_DATA`` looks at ``pstrb``, and
it refuses a write whose strobes are not all set, as given under Shadow
and active model. A write to any other register takes the whole word
whatever ``pstrb`` holds, a strobe of 0 included, so no byte lane is
masked and no write is refused for its strobes. This holds for the W1C
and W1S fields as well. The strobes of a read are ignored.

Access types are RO (read only, writes ignored), RW, W1C (write 1 to
clear), W1S (write 1 to act, reads 0) and RWT (RW, timing register).

==========  ====================  ======  =====================================
Address     Name                  Access  Fields
==========  ====================  ======  =====================================
0x000       ``ID``                RO      31:16 0x4E42, 15:8 version 1, 0 build
0x004       ``CONFIG``            RO      8:0 NUM_TREES, 11:9 links, 14:12 classes
0x008       ``CTRL``              mixed   0 ENABLE (RW), 1 RESYNC (W1S),
                                          2 COMMIT (W1S)
0x00C       ``STATUS``            RO      0 running, 1 commit pending,
                                          2 copying, 3 model valid,
                                          4 restart scheduled, 15:8 epoch
0x010       ``ORBIT_LEN``         RWT     12:0 crossings per orbit, 16 to 4096
0x014       ``RESYNC_DELAY``      RWT     7:0 cycles, 17 to 255
0x018       ``OUT_DELAY``         RWT     5:0 cycles
0x01C       ``LINK_EN``           RWT     3:0 link enables (bit 0 in tower)
0x020       ``QUIET_START``       RWT     11:0 first crossing of the window
0x024       ``QUIET_LEN``         RWT     12:0 window length in crossings
0x028       ``HT_THRESHOLD``      RW      15:0
0x02C       ``DEFAULT_WORD``      RW      31:0
0x030       ``DEFAULT_ACCEPT``    RW      0
0x034       ``MASK``              RW      31:0
0x038       ``VETO``              RW      31:0
0x03C       ``DR2_SHIFT``         RW      3:0 right shift of deltaR squared
0x040       ``INT_CAUSE``         W1C     see below
0x044       ``INT_ENABLE``        RW      see below
0x048       ``EPOCH``             RO      7:0
0x04C       ``ABORT_COUNT``       RO      15:0, saturating
0x050       ``EVENT_COUNT``       RO      31:0 live events read, wrapping
0x054       ``ERROR_COUNT``       RO      31:0 errored live events, wrapping
0x058       ``ORBIT_COUNT``       RO      31:0 orbits since the last restart
0x05C       ``CROSSING``          RO      11:0 crossing of the current slot
0x060       ``MODEL_ADDR``        RW      3:0 word, 12:4 row
0x064       ``MODEL_DATA``        RW      31:0 shadow word at ``MODEL_ADDR``
0x080+4l    ``LINK_STATUS``       mixed   see below, link l = 0..3
0x090+4l    ``LINK_ERRORS``       RO      15:0 flagged or dropped records, saturating
0x100+4a    ``PRESCALE``          RW      23:0 prescale of algorithm a = 0..31
0x400+4i    ``SINE``              RW      15:0 sine table entry i = 0..255
0x800       ``MON_WINDOW``        RW      15:0 window length in orbits
0x804       ``MON_SEQ``           RO      15:0 snapshot sequence number, wrapping
0x808       ``MON_EVENTS``        RO      31:0 live events in the snapshot
0x80C       ``MON_ERRORS``        RO      31:0 errored live events in the snapshot
0x900+4a    ``MON_RAW``           RO      31:0 raw accepts of algorithm a
0x980+4a    ``MON_PASS``          RO      31:0 prescaled passes of algorithm a
0xA00       ``SPY_CTRL``          mixed   0 ARM (W1S), 1 STOP (W1S),
                                          2 STOP_ON_ERROR (RW, reset 1),
                                          3 READ (W1S), 4 PLAY (W1S)
0xA04       ``SPY_STATUS``        RO      0 capturing, 1 stopped, 2 reading,
                                          3 playing, 4 committed,
                                          25:16 entries captured
0xA08       ``SPY_FIRST``         RO      8:0 ring index of the oldest entry
0xA0C       ``SPY_START``         RW      8:0 first entry of a range, from the oldest
0xA10       ``SPY_LEN``           RW      9:0 entries in a range, 1 to 512
==========  ====================  ======  =====================================

Reset values are 0 except ``ORBIT_LEN`` (3564), ``RESYNC_DELAY`` (20),
``LINK_EN`` (0xF in the object build, 0x1 in the tower build) and
``SPY_CTRL.STOP_ON_ERROR`` (1). In the tower
build only link 0's ``LINK_STATUS`` and ``LINK_ERRORS`` exist, and the
other link addresses are unmapped, and so are ``HT_THRESHOLD``,
``DR2_SHIFT`` and ``SINE``, because that build has no object features.
``ID`` bit 0 is 0 in the object build
and 1 in the tower build. ``CONFIG`` gives 4 links and 4 classes in the
object build, 1 and 1 in the tower build.

A write to ``ORBIT_LEN`` outside 16 to 4096, to ``QUIET_LEN`` above
``ORBIT_LEN``, or to ``RESYNC_DELAY`` below 17, is refused with
``pslverr`` and changes nothing. The check is made on the field, and the
reserved bits take no part in it, so a write of 0x111 to
``RESYNC_DELAY`` sets 17. The window is clipped at the end of the orbit.

``MODEL_ADDR`` selects a shadow word. Every ``MODEL_DATA`` access that is
not refused advances it to the next word, and from word 15 to word 0 of
the next row. An access to a row that does not exist (from ``2
NUM_TREES`` to 255, and above 260) is refused with ``pslverr``.

``HT_THRESHOLD``, ``DR2_SHIFT``, ``SINE``, ``DEFAULT_WORD``, ``DEFAULT_ACCEPT``,
``MASK``, ``VETO`` and ``PRESCALE`` can be written at any time. A write
takes effect for events read at least 32 cycles after the APB transfer
completes. An event read earlier may see the old value, the new one, or,
for the sine table and threshold, both in parts, so software changes them
while disabled or in a quiet window when that matters. An event that sees
a write to ``MASK``, ``VETO``, ``DEFAULT_WORD``, ``DEFAULT_ACCEPT`` or
``PRESCALE`` also sees every earlier write to them.

Link status
~~~~~~~~~~~

==========  ======  ==================================================
Bits        Access  Meaning
==========  ======  ==================================================
0           W1C     framing fault seen
1           W1C     missing beat seen
2           W1C     misaligned record seen
3           W1C     late record seen
4           W1C     record flagged by a resync
9:8         RO      slot phase of the last beat 3
10          RO      locked
13:12       RO      locked lead, the last locked lead while unlocked,
                    0 after reset
==========  ======  ==================================================

A sticky bit is set in the cycle after a record with that flag ends,
which is the cycle in which the record is written or dropped, and in the
read cycle that flags a record. A bit set or cleared in cycle ``c`` reads
its new value from cycle ``c + 1``. A write clears the bits written as 1
in its access cycle ``A``. A bit that is set in ``A`` as well stays set,
whether it was set before or not. A bit set in ``A - 1`` is cleared by the
write, and a bit set in ``A + 1`` is set again after the clear. A
``LINK_STATUS`` read returns the bits of its setup phase, so a read set up
in ``A + 1`` shows a bit set in ``A`` and none of the bits cleared.

The beat-3 phase is that of the last beat numbered 3 after the cycle
``t`` of the run-start resync. Until the first such beat of a run it keeps
its previous value, which is 0 after reset.
``LINK_ERRORS`` counts each flagged or dropped record once, even when the
read flags it again. The record that a replacement overwrites adds no
count of its own. The count stops at 65535 and only a reset clears it,
so clearing the status bits leaves it as it is.

Interrupts
~~~~~~~~~~

``irq_o`` is high while any bit of ``INT_CAUSE & INT_ENABLE`` is set.

====  ===============  ===============================================
Bit   Cause            Set when
====  ===============  ===============================================
0     COMMIT_DONE      a commit copy finished
1     COMMIT_ABORT     a quiet window ended with a commit pending and
                       its last row not written
2     LINK_ERROR       a link status bit 0 to 4 was set while clear
3     EVENT_ERROR      an errored live event was read
4     RESYNC           a restart (or the run start) took effect
5     MON_SNAPSHOT     a monitor window ended and its snapshot is ready
6     SPY_STOPPED      capture stopped and every captured decision is
                       written
7     SPY_DONE         a readout finished, or a playback finished or
                       was ended early
====  ===============  ===============================================

A cause is set in cycle ``c`` when its event reaches ``INT_CAUSE`` in
that cycle. An ``INT_CAUSE`` read that completes in ``c + 1`` or later
returns the cause as 1, and a read that completes in ``c`` or earlier does
not yet show the set. When the cause is enabled, ``irq_o`` is high from
cycle ``c + 1`` until the cause is cleared. In every cycle, ``irq_o`` is
high exactly when the value that an ``INT_CAUSE`` read completing in that
cycle returns has a bit that is also set in ``INT_ENABLE``. A write to
``INT_ENABLE`` acts on ``irq_o`` from the cycle after its access cycle.

A write of 1 to a bit of ``INT_CAUSE`` clears it in the access cycle ``A``
of the write. The same rule holds for every cause.

* A cause set in ``A - 1`` or earlier is cleared. A read that completes
  in ``A`` still returns it, one that completes in ``A + 1`` returns 0,
  and ``irq_o`` is low from ``A + 1`` unless another enabled cause is
  set.
* A cause set in ``A`` stays set, whether it was set before or not, and
  ``irq_o`` is high from ``A + 1``.
* A cause set in ``A + 1`` is set again after the clear. When it was set
  before the write, ``irq_o`` is low in ``A + 1`` alone (unless another
  enabled cause is set) and high again from ``A + 2``.

Each cause is set in the cycle below, counted from a cycle that the
section on its event defines.

==============  =============================================================
Cause           Set in cycle
==============  =============================================================
COMMIT_DONE     ``e``, in which ``EPOCH`` increments
COMMIT_ABORT    ``W + 2``, where ``W`` is the last cycle of the quiet window
                that ends with the commit pending
LINK_ERROR      ``s + 1``, where ``s`` is a cycle in which a ``LINK_STATUS``
                bit 0 to 4 of any link is set while it is clear
EVENT_ERROR     ``r + 1``, where ``r`` is the read cycle of the errored live
                event
RESYNC          the run-start cycle ``t + RESYNC_DELAY``, or the restart cycle
MON_SNAPSHOT    ``r + L - 1``, where ``r`` is the read cycle of the first slot
                of the window that follows the one ending
SPY_STOPPED     the cycle in which ``SPY_STATUS.stopped`` is set
SPY_DONE        the cycle in which ``SPY_STATUS.reading`` clears after a
                readout, or ``SPY_STATUS.playing`` clears after a playback
==============  =============================================================

For ``COMMIT_DONE``, ``MON_SNAPSHOT``, ``SPY_STOPPED``, ``SPY_DONE`` and
``RESYNC`` at the run start, the set cycle is the first cycle in which the
status that the cause reports has its new value (``EPOCH``, ``MON_SEQ``,
``SPY_STATUS`` and ``STATUS.running``). An ``INT_CAUSE`` read and a read
of that status with the same setup phase therefore agree. Note that
``EVENT_ERROR`` is set one cycle after the read and ``COMMIT_ABORT`` two
cycles after the window's last cycle, because both events pass through
registers on their way to ``INT_CAUSE``.

A ``LINK_STATUS`` bit set in the access cycle of a write that clears it
counts as a set while clear, because the write clears the bit first. For
a ``LINK_STATUS`` write with access cycle ``A``:

* A set in ``A - 1`` of a bit already set sets no ``LINK_ERROR``, and the
  write then clears the bit.
* A set in ``A`` leaves the bit set and sets ``LINK_ERROR`` in ``A + 1``.
* A set in ``A + 1`` finds the bit clear and sets ``LINK_ERROR`` in
  ``A + 2``.

An error that arrives while software clears its flag therefore still sets
``LINK_ERROR``.

Monitors
--------

The monitor counts, for each algorithm, raw accepts (``raw[a]``) and
prescaled passes (``raw[a] and due[a]``, before the mask) of unerrored live
events, and it counts live events and errored live events. Replayed events
are not counted. Counters are 32 bits wide and saturate.

Windows are ``MON_WINDOW`` orbits long and are counted at the read. A
window starts at the run start, at every restart, and after every
``MON_WINDOW`` orbit starts in the current window. An event belongs to the
window in which it was read. Clearing ``CTRL.ENABLE`` does not end the
window, which stays open until the next run start ends it. When a window ends, its counts move to the
snapshot registers, the counters restart from zero, ``MON_SEQ`` increments
and ``MON_SNAPSHOT`` is set. The snapshot registers and ``MON_SEQ``
change, and ``MON_SNAPSHOT`` is set, in cycle ``r + L - 1``, where ``r``
is the read cycle of the next window's first slot, when the decision of
the window's last event has been counted. ``MON_WINDOW = 0`` stops the
monitor: the counters hold and no snapshot is taken. A window ends with a
snapshot when its own length is not 0. The window that runs from reset has
length 0, so the first run start takes none. A new ``MON_WINDOW``
value takes effect when the next window starts after the access cycle of
its write. A window that starts in the access cycle itself still takes the
old value. While the monitor is stopped, every orbit start and every
restart starts a window without taking a snapshot, so a non-zero value
written then takes effect at the next orbit start, with the counters at
zero. Software reads ``MON_SEQ`` before and after the snapshot registers
to detect a snapshot taken in between.

Spy
---

The spy keeps a ring of 512 captured events. An entry holds the event's
payload as read, its crossing ID, cause bits and link error bits, and its
decision (trigger word, accept, error, epoch and due vector) as produced
before the output delay.

Capture
~~~~~~~

Writing ``SPY_CTRL.ARM`` empties the ring and starts capture. The ring
restarts at index 0 on every ``ARM``, so ``SPY_FIRST`` reads 0 and the
first event captured is placed at index 0, whatever an earlier capture
left. While capturing, every live event read by the link receivers,
errored or not, is placed at the next ring index. When the ring is full
the oldest entry is overwritten and ``SPY_FIRST`` advances. For an event
with read cycle ``r``, the entry count (``SPY_STATUS`` bits 25:16) and
``SPY_FIRST`` include it from cycle ``r + 2``. A ``SPY_STATUS`` read whose
setup phase is ``r + 2`` or later counts the event, and one whose setup
phase is ``r + 1`` or earlier does not. Capture stops
on ``SPY_CTRL.STOP``, or, when ``STOP_ON_ERROR`` is set, after the first
errored event, which is the last entry captured. ``SPY_STATUS.capturing``
then reads 0 in a read set up in ``r + 2`` or later, where ``r`` is the
read cycle of that event. No event read after the stop is captured.
``ARM`` while capturing restarts the capture with an empty ring.

After the stop the spy waits for the decisions of the captured events,
and ``SPY_STATUS.capturing`` and ``SPY_STATUS.stopped`` both read 0 in
that time. ``SPY_STATUS.stopped`` is set in cycle ``r + L``, where ``r``
is the read cycle of the last event captured, or in the second cycle
after the access cycle of the ``STOP`` if that is later. From that cycle
every captured decision is in the ring. ``SPY_STOPPED`` is set in the
same cycle as ``stopped``. An ``ARM`` that completes after the stop and
before the cycle in which ``stopped`` is set abandons the stopped
capture. Its decisions still in flight are not stored, ``stopped`` is not
set and ``SPY_STOPPED`` is not set for it, and the new capture starts
as after any ``ARM``. An ``ARM`` that completes in the cycle in which
``stopped`` is set comes after the stop, so ``SPY_STOPPED`` is set.

Readout
~~~~~~~

``SPY_CTRL.READ`` while stopped streams ``SPY_LEN`` entries, starting
``SPY_START`` entries after the oldest, on the ``spy_t*`` port. Each entry
is 18 beats of 64 bits with ``spy_tlast_o`` on the last beat. Beats 0 to 15
are the payload (beat ``k`` is bits 64k+63:64k). Beat 16 holds the crossing
ID in bits 11:0, the cause bits in 21:16 (framing, missing, misaligned,
late, resync, model from bit 16 up), the link error bits in 27:24, the epoch
in 39:32, accept in 40 and error in 41. Beat 17 holds the trigger word in
bits 31:0 and the due vector in 63:32. A beat is transferred when
``spy_tvalid_o`` and ``spy_tready_i`` are both high, and the stream waits
while ``spy_tready_i`` is low. ``SPY_STATUS.reading`` is set from the
cycle after the access cycle of the ``READ`` and clears in the cycle after
the last beat is transferred. ``SPY_DONE`` is set in the cycle in which
``reading`` clears.

Playback
~~~~~~~~

``SPY_CTRL.PLAY`` while stopped and running replays ``SPY_LEN`` entries,
starting ``SPY_START`` entries after the oldest, one per slot. The first
entry is read in the second slot after the access cycle of the write, and
slots inside the quiet window are skipped. While playback runs, live
records are read and discarded as usual but produce no event. This holds
for every slot read in a cycle in which ``SPY_STATUS.playing`` is set,
and so also for the quiet-window slots that the playback skips. A live
record delivered to such a slot is discarded like any other, so it gives
no decision, is not captured, sets no ``EVENT_ERROR`` and is not counted
by ``EVENT_COUNT``, ``ERROR_COUNT`` or the monitor. Its flags still set
the link status and ``LINK_ERRORS`` as for every record. A replayed event
carries the
crossing ID of the slot that reads it, its captured payload, cause bits
and link error bits, and the epoch and bank in force at its read. Its decision uses the captured
due vector, advances no prescale counter, is not captured and not counted
by the monitor or ``EVENT_COUNT``, and leaves with ``dec_playback_o`` set
at the same latency as a live event. ``SPY_STATUS.playing`` is set from
the cycle after the access cycle of the ``PLAY`` and clears in the cycle
after the read that takes the last entry, while the decisions of the last
entries are still in flight. ``SPY_DONE`` is set in the cycle in which
``playing`` clears. While playback runs, a pending commit does not
start. A replay is decided with ``MASK``, ``VETO``, ``DEFAULT_WORD``,
``DEFAULT_ACCEPT``, ``HT_THRESHOLD``, ``DR2_SHIFT`` and the sine table as
they stand at its own decision. A replayed decision equals the original
when no commit has completed and none of these registers has been written
since the capture was armed. ``SPY_STATUS.committed`` is set by every
completed commit and cleared by ``ARM``, and it reports commits only. The
epoch alone cannot tell whether a commit has completed, because it wraps
after 256 commits.

A resync restart does not end or pause a playback. Entries are replayed
one per slot across the restart, each with the crossing of the slot that
reads it, so an entry replayed in the first slot of the new numbering
carries crossing 0. Slots in the quiet window of the new numbering are
skipped as usual.

A playback ends early on ``SPY_CTRL.STOP`` or when the run stops
(``CTRL.ENABLE`` cleared). Entries not yet handed to the link receivers
are dropped, and entries already handed over get their decisions.
``SPY_DONE`` is set once, in the cycle in which ``SPY_STATUS.playing``
clears, as for a complete playback. A ``STOP`` acts from the next read, as
other commands do, so an entry handed over in its access cycle is replayed, and
a ``STOP`` completing in slot phase 3 drops the entry read for the next
slot, which reads a live record. ``playing`` clears in the cycle after the
access cycle of the ``STOP``.

After ``CTRL.ENABLE`` is cleared no slot is read. For a write whose access
cycle is ``a``, ``SPY_STATUS.playing`` clears and ``SPY_DONE`` is set in
cycle ``a + 2``, whatever the slot phase of ``a``. The spy sees the run
stopped from cycle ``a + 1`` and ends the playback in that cycle, which is
one cycle later than a ``STOP`` with the same access cycle. (When ``a`` is
the read cycle of an entry that is not the last, that entry is replayed, a
``SPY_STATUS`` read whose setup phase is ``a + 1`` returns ``playing`` as
1, one whose setup phase is ``a + 2`` returns 0, and ``irq_o`` rises in
``a + 3`` when ``SPY_DONE`` is enabled.) When the last entry is handed
over in cycle ``a`` or earlier, the playback has already ended as a
complete one, with ``playing`` clear in the cycle after that read, and
clearing ``ENABLE`` sets no second ``SPY_DONE``.

Ranges
~~~~~~

``SPY_START`` and ``SPY_LEN`` give the range of a readout or playback,
counted from the oldest entry. The ring holds the entries captured
(``SPY_STATUS`` bits 25:16), which is all 512 once a capture has wrapped,
and a range that runs past the newest entry continues at the oldest. With
30 entries, for example, ``SPY_START`` = 25 and ``SPY_LEN`` = 12 take
entries 25 to 29 and then 0 to 6. ``READ`` and ``PLAY`` are refused with
``pslverr`` when ``SPY_LEN`` is 0, when ``SPY_START`` is not below the
number of entries or when ``SPY_LEN`` is above it, so a range never takes
an entry twice and an empty ring refuses both. The range is taken when
the command is accepted, and later writes to ``SPY_START`` and
``SPY_LEN`` do not change a readout or playback that runs.

Commands and refusals
~~~~~~~~~~~~~~~~~~~~~

A ``SPY_CTRL`` write carries at most one of ``ARM``, ``STOP``, ``READ``
and ``PLAY``. A write that sets more than one is refused with ``pslverr``.
A write with none only sets ``STOP_ON_ERROR``, which applies from the
event read in its access cycle. ``READ`` or ``PLAY`` when
not stopped, or while a readout or playback runs, ``PLAY`` while the run
is stopped (``CTRL.ENABLE`` or ``STATUS.running`` is 0), ``ARM`` while a
readout or playback runs, and ``READ`` or
``PLAY`` with a range refused as above are refused with ``pslverr``. A
refused ``SPY_CTRL`` write changes nothing, ``STOP_ON_ERROR`` included.
As for every register from 0x800 up, these conditions are those of the
cycle of the setup phase, and an accepted command acts in its access
cycle, from which the cycles given for the spy are counted.
A ``STOP`` alone is never refused. It ends a capture or a playback and
does nothing otherwise, so a readout always runs to its last beat.

``SPY_LEN`` resets to 0, so ``READ`` and ``PLAY`` are refused until it is
written. A ``SPY_LEN`` write whose bits 9:0 are 0 or above 512 is refused
with ``pslverr`` and changes nothing. The check is made on bits 9:0 alone,
so a write of 0x401 sets 1. ``SPY_START`` takes bits 8:0 of every write.

Requests that meet
------------------

==========================================================  ========================================
Case                                                        Outcome
==========================================================  ========================================
APB write to ``MODEL_DATA`` while commit pending            refused with ``pslverr``
``CTRL.COMMIT`` in the cycle before a window opens          the commit can start in that window
Window closes with the commit pending                       abort, retry in the next window
Resync restart while a copy runs                            abort, retry in the next window; events
                                                            use the active bank, unerrored
Window ends right after the last row is written             the commit completes, no abort
``CTRL.ENABLE`` cleared while a copy runs                   abort, the commit stays pending
``MODEL_DATA`` read or ``STATUS`` read around an abort      the copy runs in the window's last
                                                            cycle ``W`` and not in ``W + 1``
Commit requested while the last row is written              the request changes nothing
Playback started while a copy runs                          the copy goes on; replayed events read
                                                            after it completes use the new bank
Traffic in the window while the copy runs                   evaluated by the active bank, unerrored
Resync while a record is in progress                        the record is flagged, its event errored
``ENABLE`` and ``RESYNC`` in one write, disabled            enabled in the completion cycle ``t``,
                                                            which is the run-start resync
Pin resync as that write completes                          one run start, in that cycle
Pin resync as ``ENABLE`` alone is written                   ignored, the block is enabled from the
                                                            next cycle
Timing register write while enabled                         refused with ``pslverr``
Prescale write while events are in flight                   order free within 32 cycles, with the
                                                            write at one point among the events
``INT_CAUSE`` clear in the set cycle of a cause             the cause stays set, and a clear one
                                                            cycle later removes it
``INT_CAUSE`` clear as an errored live event is read        ``EVENT_ERROR`` is set in the next cycle
                                                            and stays set
``INT_CAUSE`` clear in the window's last cycle ``W``        the ``COMMIT_ABORT`` of that window is
                                                            set in ``W + 2`` and stays set
Commit pending when playback starts                         the copy waits for the playback to end
Window end in the cycle of a decision                       the decision counts in its read window
``SPY_CTRL.ARM`` in the cycle ``EPOCH`` increments          ``SPY_STATUS.committed`` is cleared,
                                                            because every event of the new capture
                                                            is read after the commit
Event read in the cycle ``EPOCH`` increments                evaluated by the old bank, with the old
                                                            epoch and model valid bit, whatever
                                                            access completes in that cycle
``CTRL.COMMIT`` in the cycle ``EPOCH`` increments           a new commit is pending from the next
                                                            cycle
``MODEL_DATA`` write as ``EPOCH`` increments                accepted, and it changes the shadow
                                                            only
``MODEL_DATA`` read ending as ``EPOCH`` increments          refused, because its first access
                                                            cycle wrote the last row
``STATUS`` or ``EPOCH`` read set up as the epoch changes    returns the new epoch, with model valid
                                                            set and pending and copying clear
``INT_CAUSE`` read ending as ``EPOCH`` increments           returns ``COMMIT_DONE`` as before the
                                                            commit, and a read ending one cycle
                                                            later returns it set
``SPY_STATUS`` read set up right after a captured read      counts the event when set up two or more
                                                            cycles after its read cycle, and not
                                                            when set up in the cycle after it
``SPY_CTRL`` command completing in a read cycle             acts from the next read, so an ``ARM``
                                                            does not capture the event read in its
                                                            cycle, a ``STOP`` does, and that event
                                                            is live after a ``PLAY``
``SPY_CTRL`` command completing in slot phase 3             acts from the read of the next cycle, so
                                                            an ``ARM`` captures that event, a
                                                            ``STOP`` does not, and a ``PLAY`` drops
                                                            it and replays its first entry in the
                                                            slot after
``CTRL.ENABLE`` cleared in a read cycle                     the event of that read gets its decision
                                                            and counts in ``EVENT_COUNT``, and no
                                                            later slot is read
``CTRL.ENABLE`` cleared in ``R - 1``, restart in ``R``      the restart does not take effect: the
                                                            slot of ``R`` is not read, ``RESYNC`` is
                                                            not set, no monitor window starts, and
                                                            ``STATUS.running`` reads 0 when set up
                                                            in ``R``
``CTRL.ENABLE`` cleared in ``R - 2``, restart in ``R``      the run stops from ``R - 1``, with no
                                                            restart, no ``RESYNC`` and no window
                                                            start, and ``STATUS.running`` reads 1
                                                            when set up in ``R - 1``
``CTRL.ENABLE`` cleared in the restart cycle ``R``          the slot of ``R`` is read with crossing
                                                            0 and gets its decision, ``RESYNC`` is
                                                            set and a monitor window starts, then
                                                            the run stops
``CTRL.ENABLE`` cleared in ``S - 1``, run start in ``S``    the run does not start (``S`` is ``t +
                                                            RESYNC_DELAY``): no slot is read,
                                                            ``RESYNC`` is not set, ``STATUS.running``
                                                            stays 0, and a restart scheduled behind
                                                            the run start is dropped
``CTRL.ENABLE`` cleared in the run-start cycle ``S``        the first slot is read and decided,
                                                            ``RESYNC`` is set, and the run stops
                                                            from the next cycle
Resync in the cycle in which a commit copy would start      the copy does not start, because the
                                                            restart counts as scheduled from the
                                                            resync cycle, and the window ends with
                                                            the commit pending, in an abort
``SPY_CTRL.STOP`` during a playback                         the playback ends from the next read,
                                                            later entries are dropped and
                                                            ``SPY_DONE`` is raised
``SPY_CTRL.STOP`` as the last entry is handed over          that entry is replayed and ``SPY_DONE``
                                                            is raised once
``CTRL.ENABLE`` cleared during a playback                   the playback ends, later entries are
                                                            dropped, and ``playing`` clears and
                                                            ``SPY_DONE`` is set in the second cycle
                                                            after the access cycle
``CTRL.ENABLE`` cleared as the last entry is handed over    that entry is replayed, the playback
                                                            ends as a complete one and ``SPY_DONE``
                                                            is set once
Commit pending when a playback ends early                   the copy starts by the usual window
                                                            rules, as after a complete playback
``SPY_CTRL`` write with two or more commands                refused, ``STOP_ON_ERROR`` unchanged
``ARM`` completing between a capture stop and ``stopped``   the stopped capture is abandoned, no
                                                            ``SPY_STOPPED``, its decisions in flight
                                                            are not stored, and capture restarts at
                                                            ring index 0
``ARM`` completing in the cycle ``stopped`` is set          ``SPY_STOPPED`` is set, and capture
                                                            restarts at ring index 0
``STOP`` completing between a capture stop and ``stopped``  does nothing
``READ`` or ``PLAY`` as ``stopped`` is set                  accepted, with the newest decision in
                                                            the ring, when its setup phase is that
                                                            cycle, and refused when only its access
                                                            cycle is, because its setup phase found
                                                            the capture still stopping
Live record in a quiet-window slot a playback skips         read and discarded, no event, as in
                                                            every other slot of the playback
Resync restart during a playback                            the playback goes on, one entry per
                                                            slot, with crossings from 0 after the
                                                            restart and the new window skipped
``ARM`` or ``READ`` as a readout or playback ends           refused when it completes in the cycle
                                                            of the last readout beat or of the
                                                            handover of the last replayed entry, or
                                                            in the cycle after, because its setup
                                                            phase finds the readout or playback
                                                            running. One completing in the second
                                                            cycle after is judged with ``reading``
                                                            and ``playing`` clear
``PLAY`` right after the write that clears ``CTRL.ENABLE``  refused, although ``STATUS.running``
                                                            still reads 1 in its setup phase
``STATUS`` read after a write that clears ``ENABLE``        ``running`` reads 1 when set up in the
                                                            cycle after the access cycle, and 0
                                                            when set up two or more cycles after it
``MON_WINDOW`` write completing as a window starts          that window takes the old length, the
                                                            new one applies from the next window
``LINK_STATUS`` read set up right after a clear             shows a flag set in the access cycle of
                                                            the clear, and not the flags cleared
``LINK_STATUS`` clear in ``A``, flag set in ``A - 1``       the flag is cleared, and ``LINK_ERROR``
                                                            is set in ``A`` only if the flag was
                                                            clear before
``LINK_STATUS`` clear in ``A``, flag set in ``A``           the flag stays set and ``LINK_ERROR``
                                                            is set in ``A + 1``, also when the
                                                            flag was set before
``LINK_STATUS`` clear in ``A``, flag set in ``A + 1``       the flag is set again and ``LINK_ERROR``
                                                            is set in ``A + 2``
==========================================================  ========================================
