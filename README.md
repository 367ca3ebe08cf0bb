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

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, file lists `nb_obj.f` and `nb_twr.f`, lint waivers `lint.vlt` |
| `dv/` | unit benches (`unit/`), top-level benches (`top/`, `top_twr/`), the C reference model (`model/`), test inputs (`tests/cases/` with their generators), planted test bugs (`mutants/`) |
| `formal/` | SymbiYosys harnesses and proofs |
| `doc/` | specification (`interface.rst`), design, design review, verification |
| `syn/` | OpenROAD flow configuration, constraints and results |
| `sw/` | C register header |

## Use

The test command is `make ci`. It runs, in order:

| Target | Checks |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds; waivers carry their reasons |
| `make elab` | Yosys reads both builds and finds no latch, combinational loop, undriven or multiply driven net and no initial value |
| `make test` | every unit and top-level test, with assertions on |
| `make formal` | the SymbiYosys proofs, and their concurrent forms in Verilator |
| `make mutants` | the planted test bugs against the tests of their units |
| `make coverage` | line, branch and cover point coverage of the RTL over every test, from `verilator_coverage`'s own summary |

`.ci/run` installs the Debian packages it uses and calls `make ci`, which
runs the targets one at a time and prints the time of each. The
tools of the image (Verilator 5.052, slang, Yosys, SymbiYosys, Verible and
the OpenROAD flow with its ASAP7 platform) must be on the machine; the
script fails if one is missing. `make synth`, `make pnr` and `make gate`
run outside CI. `make synth` synthesizes the tree engine once and both
tops at 128 trees around it. `make pnr` runs the flow unit by unit from
one configuration and one SDC. `nb_tree` at 32 trees is assembled from 8
hardened tree engines, because it does not fit one flat run on a 24 GB
machine. `nb_feat` is set up to be assembled from its sub-blocks in the
same way, which first needs its sine-table reads split into blocks (see
the known issues). Every other unit is laid out flat and whole. `make gate` runs the 8-tree netlist of the object build in
Icarus, and three tests of the top-level testbench on the 4-tree netlist of
the tower build in Verilator (see `syn/results.rst`).

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, object build | at most 32 cycles, one value | 22 cycles, one histogram bin over 20,000 events | `make test` (`top:uc1`) |
| Latency, tower build | at most 16 cycles, one value | 15 cycles, one histogram bin over 20,000 events | `make test` (`top_twr:uc1`) |
| Throughput | one event every 4 cycles | one event every 4 cycles, no event dropped | `make test` (`top:uc1`, `top_twr:uc1`) |
| Commit | within 300 cycles of a 320-cycle window | 263 cycles from window opening at 128 trees | `make test` (`unit/mdl:cycle_count`) |
| Accuracy | within 0.5 LSB times the trees of the class | largest error 0.38 of the bound | `make test` (`top:uc5`) |
| Setup slack at WC after synthesis | no negative slack at 2.222 ns | positive in every unit, in the tree engine and in both tops at 128 trees with the engine as a macro (`nb_top_obj` +510.7 ps, `nb_top_twr` +660.5 ps), and in `nb_top_obj` at 8 trees (+584.0 ps) | `make synth`, `make -C syn synth-unit` |
| Layout of `nb_ttc` | no negative setup or hold slack, no router violation | +845.0 / +39.8 ps at WC, +1259.0 / +36.9 ps at BC, 0 violations | `make -C syn pnr-unit UNIT=nb_ttc` |
| Layout of `nb_sort` | no negative setup or hold slack, no router violation | +1023.0 / +17.5 ps at WC, +1429.8 / +24.9 ps at BC, 0 violations | `make -C syn pnr-unit UNIT=nb_sort` |
| Layout of `nb_mon` | no negative setup or hold slack, no router violation | +340.8 / +45.9 ps at WC, +865.3 / +20.6 ps at BC, 0 violations | `make -C syn pnr-unit UNIT=nb_mon` |
| Layout of `nb_csr` | no negative setup or hold slack, no router violation | +330.5 / +31.1 ps at WC, +852.9 / +34.3 ps at BC, 0 violations | `make -C syn pnr-unit UNIT=nb_csr` |
| Layout of `nb_acc` | no negative setup or hold slack, no router violation | +627.8 / +53.5 ps at WC, +1247.3 / +41.5 ps at BC, 0 violations | `make -C syn pnr-unit UNIT=nb_acc` |
| Gate level, object build at 8 trees | control outputs known after reset from X, decisions equal to the reference model | 7 of 7 control outputs known in every cycle from the second cycle of reset; the event run fails with unknown bits 3:0 of the trigger word in 10 of 20 decisions (see known issues) | `make -C syn gate-obj` |
| Top-level tests on a netlist, tower build at 4 trees | the tests pass on the netlist | `uc3_tower` (1,331 decisions), `uc4` (9,179 decisions with replays) and `unmapped` pass on the RTL before the registered APB requests, with models of the three sequential cells (see known issues) | `make -C syn gate-top` |
| Line and branch coverage | at least 90 % of points, every cover point hit | 909 of 990 line points (91.8 %), 1,281 of 1,344 branch points (95.3 %), every cover point hit; each module parameterization is counted apart | `make coverage` |
| Planted test bugs | every one killed or proved equivalent, at most two waived | 47 rows: 43 killed, 3 proved equivalent with eqy, 1 waived | `make mutants` |
| Proofs | ordering, epoch binding with no write into a bank in use, fold sequence | 16 of 16 proved (8 by PDR, 8 by k-induction), bank selection of `nb_tree`, `nb_acc` and `nb_dec` among them; both reach checks find their trace within 90 cycles; the concurrent forms pass in 23 of 23 simulation runs | `make formal` |
| CI run time | about 30 minutes | 1,485 s on 8 cores shared with a layout and a synthesis run (lint 23 s, elab 129 s, test 459 s, formal 259 s, mutants 214 s, coverage 401 s) | `.ci/run` (`make ci`) |

## Known issues

Each line is a missed target, a feature not yet done or a weakness found
by a test or by reasoning, with its reason.

- `make pnr` has laid out `nb_ttc`, `nb_sort`, `nb_mon`, `nb_acc` and
  `nb_csr` on the current RTL. The first layout of `nb_spy` stopped in
  clock tree synthesis: hold repair reached its buffer limit with -37.9 ps
  left (from -102.7 ps) on the write data of the payload macros, which the
  unit's input port drives directly, so the port's 40 ps minimum delay
  meets the macro's 50 ps hold time. The payload needs a register in front
  of the macros. `nb_mdl` writes its shadow macros from its input port
  (`shd_wdata_i`) in the same way and is likely to fail the same check.
  `nb_lnk`, `nb_dec`, `nb_mdl`, `nb_tree` and `nb_feat` have not been laid
  out. `nb_tree` at 32 trees is assembled from 8 tree engines laid out as
  blocks (power grid and routing up to M5). The set-up was run up to pin
  placement around the engine's floorplan abstract, and the engine's own
  block layout (about 48,000 cells, several hours and about 14 GB) has not
  been run. A flat engine run was stopped in global routing, because a
  flat engine cannot serve as a block. `nb_feat` cannot be built from
  blocks until `nb_feat_mht` (80,040 cells, almost all of it the eight
  table reads) is split and the 4,096-bit sine table no longer crosses a
  block boundary. See `syn/results.rst`.
- A flat synthesis of a top at 128 trees (about 1.8 million cells) has not
  been run. `make synth` keeps the tree engine as its own module.
- `make -C syn gate-obj` fails on the current RTL: the 8-tree object
  netlist leaves reset from X with every control output known, but in the
  event run 10 of 20 decisions carry unknown bits 3:0 of the trigger word
  in Icarus. The same run passed 20 of 20 on the RTL before the registered
  APB requests of `nb_csr` and the changes merged with them, which pass
  every RTL test. The cause has not been found, and `make gate` stops there
  before `gate-top`.
- The top-level testbench runs on a netlist only in the tower build at 4
  trees (`top_twr:uc3_tower`, `top_twr:uc4`, `top_twr:unmapped`, by
  `make -C syn gate-top`). There the three sequential ASAP7 cells are
  replaced by models written from their liberty functions, because
  Verilator 5.052 simulates the platform's flop models wrongly once an
  asynchronous reset has changed. The object build's netlist runs only in
  the Icarus benches of `make -C syn gate-obj`. `gate-top` with all three
  tests has not run as one make run (`uc4` ran on the simulator it built),
  and it ran on the RTL before the registered APB requests.
- Some top-level tests assume 128 trees. At 4 trees `top_twr:directed`
  and `top_twr:uc2` fail because the scores cannot reach saturation and a
  13-row model copies inside the windows meant to abort it.
  `top_twr:commit_resync` at 4 trees ran 15 minutes without ending and was
  stopped. It was written for the 128-tree copy, which is long enough for
  its restart to abort it, and the cause at 4 trees was not looked into.
- Both tops show -1.4 ps of hold slack at BC after synthesis, on a write
  port of the output delay register file, before any hold repair.
- The top-level testbench stops with a request to adjust the test when a
  `SPY_CTRL` command completes in phase 3 of a slot. No test does this.
- The top-level testbench expects no decision for the event read in the
  cycle in which a `CTRL.ENABLE` clear completes, while its own alignment
  model reads that event. No test does this, because the disable of every
  test lands after the read.
- The bank-selection proof of `nb_tree` compares the unit with a copy of
  the same RTL, so its node comparisons, gather and node selects, leaf
  select and the bus path of the record fields other than the leaves and
  class tag are checked only in simulation. `nb_acc` is proved at 4 trees
  only, and replayed events (the captured due vector, prescale counters,
  word and accept of `nb_dec`) are not part of any proof. See the formal
  verification document.
- The gate-level macro models (`dv/gate/nb_gate_macros.sv`) hold the read
  data of a RAM after a cycle without a read, while the RTL wrapper's model
  and the macro give unknown data.
