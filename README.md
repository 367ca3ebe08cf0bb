# Nules-BDT

Nules-BDT is a fixed-latency gradient-boosted-tree trigger classifier for a
hadron-collider global-trigger ASIC. It evaluates 128 trees of depth 5 on
48 object features or 64 tower sums for one event every 4 cycles at
450 MHz, and it issues a 32-bit trigger word a constant number of cycles
after the last input beat. The RTL is SystemVerilog for ASAP7.

```
 links ──► nb_lnk ──► nb_sort ─► nb_feat ──► nb_tree ──► nb_acc ──► nb_dec ──► decision
 (AXI4-S)   ▲  │      (object build)          (+nb_fsel)              │  │
 resync ─► nb_ttc     │                          ▲         ▲          │  └──► nb_mon
            │  └────► nb_spy ◄───────────────────┼─────────┼──────────┘
 APB ─────► nb_csr ──► nb_mdl ── model write bus ┴─────────┴──► (nb_acc, nb_dec)
```

## Features

- Object build (`nb_top_obj`): four 64-bit AXI4-Stream links with 16
  objects per event, stable top-8 sort, 48 features (pair angles, deltaR
  squared with a programmable right shift, HT, missing HT from a loadable
  quarter-wave sine table), up to 4 classes.
- Tower build (`nb_top_twr`): one 256-bit link with 64 regional sums as
  features and one anomaly score. No object feature logic is built.
- Folded tree array: `NUM_TREES / 4` parameter-free engines, each
  evaluating one tree per cycle over the 4 phases of a slot, with the
  phase and the model bank carried by the data.
- Exact per-class accumulation in 20 bits and one saturation to 18 bits.
- 32 trigger algorithms with 24-bit prescales, mask, veto, default
  decision for errored events and an output delay of 0 to 63 cycles.
- Link framing checks, a locked lead per link, a 4-entry alignment buffer
  and resync handling; every slot outside the quiet window is an event, so
  a faulty link still gives the default decision at the fixed cycle.
- Hitless model change: shadow model in SRAM macros written over APB and
  copied into the inactive one of two active flop banks inside a quiet
  window. A window that ends early (close, resync restart or disable)
  aborts the copy and the commit is retried. Bank and epoch are stamped on
  each event at its read, and every decision carries the epoch.
- Spy ring of 512 events with AXI4-Stream readout and playback, a status
  bit that tells whether a commit completed since capture was armed, and
  per-algorithm rate monitors with double-buffered snapshots.
- Output delay line in two register-file macros.
- APB4 register block with one level interrupt; register header in
  `sw/nb_regs.h`.
- One reset synchronizer with a retiming flop per unit and per tree
  engine, and a scan test-mode input that enables every clock gate and
  takes reset straight from the pin.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, file lists `nb_obj.f` and `nb_twr.f`, lint waivers `lint.vlt` |
| `dv/` | unit and top-level benches, C reference model (`model/`), test inputs (`tests/cases/`) and their generators, planted test bugs (`mutants/`) |
| `formal/` | SymbiYosys harnesses and proofs |
| `doc/` | specification (`interface.rst`), design, design review, verification |
| `syn/` | OpenROAD flow configuration, constraints and results |
| `sw/` | C register header |

## Use

The test command is `make ci`. It runs these targets:

| Target | Checks |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, every waiver with its reason |
| `make elab` | Yosys reads both builds and finds no latch, combinational loop, undriven or multiply driven net and no initial value |
| `make test` | every unit and top-level test, with assertions on |
| `make formal` | the SymbiYosys proofs, and their concurrent forms in Verilator |
| `make mutants` | the planted test bugs against the tests of their units |
| `make coverage` | line, branch and cover point coverage of the RTL from the data of `make test`, as `verilator_coverage` counts it |

`.ci/run` installs the Debian packages it uses and calls `make ci`. It
runs `make lint` first and then two chains side by side, which share
`JOBS` job slots: `make test`, `make coverage` and `make mutants` in that
order, and `make elab`, one build at a time, followed by `make formal`.
Each target's output appears when it ends, with its time. At the end
`make ci` prints the peak and final size of the build folder. A target
does not start with less than `CI_MIN_FREE_MB` (3,072 MB) free on the
disk of the build folder. The tools of the image (Verilator 5.052,
slang, Yosys, SymbiYosys, Verible and the OpenROAD flow with its ASAP7
platform) must be on the machine. The script fails if one of them is
missing or if Verilator is of another version.

`make synth`, `make pnr` and `make gate` run outside CI. `make synth`
synthesizes the tree engine once and both tops at 128 trees around it.
`make pnr` runs the flow unit by unit from one configuration and one
SDC. `nb_tree` at 32 trees is assembled from 8 hardened tree engines,
because it does not fit one flat run on a 24 GB machine, and `nb_feat`
from its sub-blocks in the same way. Every other unit is laid out flat
and whole. The known issues say which units have been laid out. The
tree engine and three blocks of `nb_feat` have passed, and neither `nb_tree`
nor `nb_feat` has yet. `make gate` runs the 8-tree netlist of the object
build in Icarus, and three tests of the top-level testbench on the 4-tree
netlist of the tower build in Verilator (see Implementation results,
Gate-level runs).

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, object build | at most 32 cycles, one value | 22 cycles, one histogram bin over 20,000 events | `make test` (`top:uc1`) |
| Latency, tower build | at most 16 cycles, one value | 15 cycles, one histogram bin over 20,000 events | `make test` (`top_twr:uc1`) |
| Throughput | one event every 4 cycles | one event every 4 cycles, no event dropped | `make test` (`top:uc1`, `top_twr:uc1`) |
| Commit | within 300 cycles of a 320-cycle window | 263 cycles from window opening at 128 trees | `make test` (`unit/mdl:cycle_count`) |
| Accuracy | within 0.5 LSB times the trees of the class | largest error 0.38 of the bound | `make test` (`top:uc5`) |
| WC setup slack, units and tree engine | no negative slack at 2.222 ns | positive in every one (earlier RTL) | `make -C syn synth-unit`, `make -C syn synth-engine` |
| WC setup slack, tops at 128 trees | no negative slack at 2.222 ns | `nb_top_obj` +510.7 ps, `nb_top_twr` +660.5 ps, engine as a macro (earlier RTL) | `make synth` |
| WC setup slack, `nb_top_obj` at 8 trees | no negative slack at 2.222 ns | +584.0 ps (earlier RTL) | `make -C syn synth-unit` |
| Layout of `nb_ttc` | routed, no violation, no negative slack | WC +730.9 / +37.7 ps, BC +1212.3 / +39.1 ps, no violation | `make -C syn pnr-unit UNIT=nb_ttc` |
| Layout of `nb_sort` | routed, no violation, no negative slack | WC +1023.0 / +17.5 ps, BC +1429.8 / +24.9 ps, no violation (earlier RTL) | `make -C syn pnr-unit UNIT=nb_sort` |
| Layout of `nb_mon` | routed, no violation, no negative slack | WC +340.8 / +45.9 ps, BC +865.3 / +20.6 ps, no violation (earlier RTL) | `make -C syn pnr-unit UNIT=nb_mon` |
| Layout of `nb_csr` | routed, no violation, no negative slack | WC +586.4 / +43.4 ps, BC +1003.6 / +39.9 ps, no violation | `make -C syn pnr-unit UNIT=nb_csr` |
| Layout of `nb_acc` | routed, no violation, no negative slack | WC +627.3 / +55.9 ps, BC +1250.5 / +40.2 ps, no violation | `make -C syn pnr-unit UNIT=nb_acc` |
| Layout of `nb_tree_engine` (block) | routed, no violation, no negative slack | WC +621.0 / +12.5 ps, BC +1429.9 / +24.8 ps, no violation | `make -C syn pnr-unit UNIT=nb_tree` |
| Layout of `nb_feat_pair` (block) | routed, no violation, no negative slack | WC +809.4 / +35.3 ps, BC +1447.6 / +30.4 ps, no violation | `make -C syn harden UNIT=nb_feat_pair VARIANT=block` |
| Layout of `nb_feat_mht` (block) | routed, no violation, no negative slack | WC +346.0 / +53.6 ps, BC +1120.3 / +32.9 ps, no violation | `make -C syn harden UNIT=nb_feat_mht VARIANT=block` |
| Layout of `nb_feat_sine` (block) | routed, no violation, no negative slack | WC +762.3 / +40.9 ps, BC +1228.1 / +39.7 ps, no violation | `make -C syn harden UNIT=nb_feat_sine VARIANT=block` |
| Layout of `nb_tree` at 32 trees | routed, no violation, no negative slack | not passed in two attempts: the second passed clock tree synthesis with hold repaired and stopped in global routing with overflow | `make -C syn pnr-unit UNIT=nb_tree` |
| Layout of `nb_mdl` | routed, no violation, no negative slack | not passed, best run WC +680.0 / +36.5 ps, BC +1086.2 / +16.9 ps, 3 slew violations (worst -1.1 ps) | `make -C syn pnr-unit UNIT=nb_mdl` |
| Layout of `nb_spy` | routed, no violation, no negative slack | not passed, routing not finished | `make -C syn pnr-unit UNIT=nb_spy` |
| Gate level, object build at 8 trees | control outputs known after reset from X, decisions equal to the model | 7 of 7 outputs known from the second cycle of reset, 20 of 20 decisions equal at latency 30 (RTL of `93ab6d3`) | `make -C syn gate-obj` |
| Top-level tests on the netlist, tower build at 4 trees | the tests pass | `uc3_tower` (1,331 decisions), `uc4` (9,179) and `unmapped` (151) pass (RTL of `55f068a`) | `make -C syn gate-top` |
| Code coverage | 90 % of lines and of branches, every cover point | lines 92.5 % (1,085 of 1,173), branches 96.1 % (1,445 of 1,504), cover points 27 of 27 | `make coverage` |
| Planted test bugs | every one killed or proved equivalent, at most two waived | 62 rows: 57 killed, 3 proved equivalent with eqy, 2 waived | `make mutants` |
| Proofs | ordering, epoch binding, fold sequence | 26 of 26 proved, 3 of 3 reach tasks reached, concurrent forms pass in 55 of 55 simulation runs | `make formal` |
| CI run time | about 30 minutes | 578 s with `JOBS=5` on 8 cores, 296 tests | `.ci/run` (`make ci`) |

Figures marked as earlier RTL were measured on a copy that has changed
since, as the known issues describe. Coverage is counted as
`verilator_coverage` counts it, with each module parameterization and
bench copy apart.

## Known issues

Each line is a missed target, a feature not yet done or a weakness found
by a test or by reasoning, with its reason.

- Layout (`make pnr`) is not complete. `nb_ttc`, `nb_csr` and `nb_acc`
  passed on the present RTL, and so did the blocks `nb_feat_pair`,
  `nb_feat_mht` and `nb_feat_sine` of `nb_feat`. The tree engine block
  passed on the present RTL but for a wrapped line, comments, the layout
  of an assertion and a cover point. `nb_sort` was laid out on an earlier
  copy that differs from the present one in names, constants and a cover
  point. `nb_mon` was laid out on a copy whose logic has changed since, so
  it must be laid out again. `nb_lnk`, `nb_dec` and `nb_feat` have not
  been laid out, nor `nb_sort` as a block of `nb_feat`.
- `nb_tree` at 32 trees has not passed in two attempts around 8 routed
  engines. The first stopped in clock tree synthesis with -237.7 ps of
  hold left on the engine inputs, because detailed placement moved a
  long-wire buffer of the engines' clock net by up to 150 um. The engines
  sat against the lower core edge with their clock pins on their lower
  edge, where no cell row lay. The second places the engines in two rows
  with cell rows below each. It passed clock tree synthesis with hold
  repaired (220 endpoints from -34.7 ps, +14.1 ps left), and was stopped
  in global routing with overflow left after 14 of its 30 extra
  iterations. Where the overflow lies has not been analyzed.
- `nb_mdl` and `nb_spy` have not passed, and their two further attempts
  have not been run, because neither fits beside the 19 GB detailed
  routing of the tree engine. The best layout of `nb_mdl` routed with no
  violation and positive slack (WC +680.0 / +36.5 ps, BC +1086.2 /
  +16.9 ps) but failed the check on three maximum-slew violations of at
  most 1.1 ps, and its logic has changed since. Its later attempts, with
  slew and load repaired 10 % inside their limits, were each stopped in
  detailed routing by the machine's out-of-memory handler while other jobs
  shared the machine. The payload register of `nb_spy` failed hold from
  its input port behind a clock gate. It now takes the port on the
  ungated clock, and the layout of that RTL passed clock tree synthesis
  with hold repaired. After global routing, the write data of the payload
  macros were short of hold behind that register (worst -87.9 ps,
  repaired to -46.6 ps when the run ended), so the run did not finish, and
  the spy registers have changed since. The implementation results
  (Layout) give the figures and the RTL of each run.
- The synthesis figures of the units, the tree engine and the tops were
  measured on an earlier copy of the RTL, and the implementation results
  (Synthesis) list the changes since. A flat synthesis of a top at 128
  trees (about 1.8 million cells) has not been run, because `make synth`
  keeps the tree engine as its own module.
- The gate-level runs are not on the current RTL. `make -C syn gate-top`
  passed on the RTL with the link status clear in the access cycle, before
  the monitor and sine table answers loaded in the setup phase, the `nb_dec`
  data flops lost their reset, the spy payload register moved to the
  ungated clock and the signals were renamed. `make -C syn gate-obj` last
  passed on an earlier copy, and its benches have since been changed to
  share their clock, idle inputs and register access, which was only
  compiled. The top-level testbench runs on a netlist only in the tower
  build at 4 trees, with the three sequential ASAP7 cells replaced by
  models written from their liberty functions, because Verilator 5.052
  simulates the platform's flop models wrongly once an asynchronous reset
  has changed.
- `make test` runs the top-level tests at 128 trees only. The tests that
  were added with the exact-cycle cases ran at 4 or 8 trees as well, and
  the others at 4, 8 and 32 trees, in runs outside CI (the verification
  document, Test plan, says which).
- The walk proof of `nb_tree` runs at one engine (4 trees). At 8 trees it
  did not finish in 15 minutes, so the mapping of trees onto engines rests
  on the leaf proof, and no trace from reset reaches the walk check, so
  its planted faults failed only in the induction step. `nb_acc` is
  proved at 4 and 16 trees, and 128 trees rest on an argument in the
  formal verification document (Tree count of `nb_acc`). The replay proof
  covers `nb_dec` alone. The spy ring proof covers capture, readout,
  playback and the spy register rules at the unit ports, with the ring
  macros replaced by a model of one watched entry, and it takes from
  `nb_lnk`, not from the specification, that the event record follows a
  read by one cycle and that only a hand-over's record carries the
  playback bit. The macros, the write register and read select of
  `nb_spy`, the tower-build decision delays, a readout followed by a
  playback of one capture, and the path from the spy to `nb_dec` are
  checked only in simulation.
- A spy readout cannot be cancelled: a consumer that never asserts
  `spy_tready_i` keeps `ARM`, `READ` and `PLAY` refused until reset. The
  specification says a readout runs to its last beat.
- The top-level testbench does not model a spy readout of entries
  captured under a model with words never written since reset, nor the
  monitor's raw and pass counts of their window, which the specification
  leaves undefined. A test that read them would fail on those fields.
- The top-level testbench fails a replayed decision that differs from its
  capture when no commit has completed since the `ARM`, also when `MASK`,
  `VETO`, `DEFAULT_WORD` or `DEFAULT_ACCEPT` changed in between, which the
  specification allows. The tests change them only where no playback of
  an earlier capture follows.
- The interface specification does not say in so many words that a run
  start after a disable ends the monitor window that the run before left
  open. The design takes a snapshot of that window in `r + L - 1` of the
  new run start, as at a restart, and the testbench models it so
  (`top:mon_random`).
- The interface specification gives no cycle in which `EVENT_COUNT`,
  `ERROR_COUNT` and `LINK_ERRORS` count an event or a record, so the tests
  compare them only where they stand still. It also gives no order for a
  `SPY_CTRL` write with no command, which only sets `STOP_ON_ERROR`,
  against an errored event read in its access cycle. The testbench applies
  such a write before that read, and no test places one there.
- Assertions on unknown values (`NB_ASSERT_KNOWN`) cannot fail in
  Verilator, which has two states. Flops without a reset that are read
  before their first write are shown only by the scoreboards of the
  `_xinit` tests, which start from random values.
- `nb_tree` keeps the bank field of its tag copy at zero, because the bank
  travels in the fold stage register, which leaves 5 constant flops in the
  RTL for synthesis to remove. The synthesized netlist was not checked for
  them.
- The `MODEL_DATA` read data pass from the shadow macro output through
  the word and source selects of `nb_mdl` to `apb_prdata_o` in the cycle
  in which the macro answers. No APB input is on that path, and it has
  not been timed on the present RTL.
- Scan test mode is not timed by the flow, which times the functional
  mode only.
- The sine table index is not registered between `nb_feat_mht` and the
  four `nb_feat_sine` slices. `sin_index_o` and `cos_index_o` are decoded
  from the phi of the group being read, which for object group 0 comes
  straight from the payload flops of `nb_lnk` (`payload_q`), and each
  slice selects its entry from `table_q` into `lookup_q` in the same
  cycle. The path is timed only in synthesis, without wires, because no
  layout of the whole `nb_feat` has been run.
- At 128 trees the row register of the model bus in `nb_tree`
  (`row_data_q`) and the feature vector fan out to 32 engines, and the 32
  leaves and class tags (`leaf_o`, `leaf_class_o`) fan in to `nb_acc`.
  These nets are timed only in synthesis, without wires. `make pnr` lays
  out `nb_tree` at 32 trees only, and that layout has not passed
  either.
- The bank check of `nb_tree_engine` (`bank_idle_when_written`) watches
  only the stages that read the thresholds and leaves (`node_stage` and
  `compare_stage_q`). The stages of `nb_fsel` that read the feature
  indices (`fanout_stage_q`) and the node selects (`gather_stage_q`) are
  not checked in the engine. The check of the same name in `nb_tree`
  covers all four stages, but through its own copy of the fold stages.
- The fields of `err_cause_t` in `nb_pkg` run, from bit 0, framing,
  missing, late, misaligned, resync and model. `LINK_STATUS` and the
  cause bits of the spy readout beat (`info_beat_t` in `nb_spy_readout`)
  put misaligned before late. `nb_lnk` and `nb_spy_readout` map the
  fields by name, so the values are right, but a cast between these
  layouts would swap the two bits.
- `nb_tree` reads the `leaf_valid_o`, `leaf_phase_o` and `leaf_bank_o`
  outputs of each engine only in its assertions `engines_agree_valid`,
  `engines_agree_phase` and `engines_agree_bank`. The engine's
  `leaf_stage_q` register drives nothing else, and it stays in the
  hardened engine, whose outputs are block pins.
- Row 30 of the planted test bugs (a loop over one engine too many in
  `nb_acc`) was proved equivalent by eqy only at `NumTrees=8`, not at the
  128 trees that are shipped.
- Several rows of the planted test bugs do not stand where the draw put
  them. Rows 11, 29, 33, 45, 51 and 57 were moved onto rewritten or
  renamed lines with the same faults when their drawn lines changed, and
  row 58 was written as a swap of the two halves of the sine lookup
  indices because its drawn line did not build. Row 67 names the resync
  bench (`unit/resync`) instead of the link bench that the draw gives
  `nb_ttc`, because its line reaches only `nb_mdl` and `STATUS`.
- Both waived rows of the planted test bugs hold faults that no port can
  see. Row 12 changes the reset value of `resync_level_q` in `nb_ttc`, a
  line of a reset branch that the first draw did not yet leave out, and
  row 62 changes `bank_in_use` in `nb_tree`, which feeds only the
  assertion `bank_idle_when_written`.
- No top-level test reaches the wrap of `MON_SEQ`, because 65,536
  snapshots take at least 4.2 million cycles. `unit/mon:seq_wrap` takes
  them in the monitor's unit bench, driven through its ports. The wraps of
  `EVENT_COUNT` and `ERROR_COUNT` are never simulated. They are proved on
  `nb_csr` alone (`nb_csr` proof, tasks `counts_obj` and `counts_twr`),
  and a fault that shows only at the wrap would appear there as a proof
  that does not end within its limit rather than as a counterexample.
- A `CTRL.ENABLE` clear whose access cycle is the boundary cycle before a
  restart drops the restart, but `CROSSING` and `ORBIT_COUNT` then read 0,
  the numbering of the dropped restart. The specification gives no value
  for them while the block is disabled, and no test reads them there.
- `nb_ttc` counts a restart as scheduled from its resync cycle, so the
  `ttc_resync_i` pin reaches the commit start of `nb_mdl` and the `STATUS`
  answer flop through logic in the same cycle, and `restart_o` and
  `running_o` pass the enable from `nb_csr` through a gate. The layout of
  `nb_ttc` times its part of these paths against the port budgets, but no
  synthesis or layout of a top has timed them whole on the present RTL.
