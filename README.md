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
hardened tree engines, and `nb_feat` from its hardened sub-blocks, because
neither fits one flat run on a 24 GB machine. Every other unit is laid out
flat and whole. `make gate`
runs the 8-tree netlist of the object build in Icarus (see
`syn/results.rst`).

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, object build | at most 32 cycles, one value | 22 cycles, one histogram bin over 20,000 events | `make test` (`top:uc1`) |
| Latency, tower build | at most 16 cycles, one value | 15 cycles, one histogram bin over 20,000 events | `make test` (`top_twr:uc1`) |
| Throughput | one event every 4 cycles | one event every 4 cycles, no event dropped | `make test` (`top:uc1`, `top_twr:uc1`) |
| Commit | within 300 cycles of a 320-cycle window | 263 cycles from window opening at 128 trees | `make test` (`unit/mdl:cycle_count`) |
| Accuracy | within 0.5 LSB times the trees of the class | largest error 0.38 of the bound | `make test` (`top:uc5`) |
| Setup slack at WC after synthesis | no negative slack at 2.222 ns | positive in every unit, in the tree engine and in both tops at 128 trees with the engine as a macro (`nb_top_obj` +378.6 ps, `nb_top_twr` +466.4 ps) | `make synth`, `make -C syn synth-unit` |
| Layout of `nb_ttc` | no negative setup or hold slack, no router violation | +915.0 / +38.2 ps at WC, +1194.7 / +37.4 ps at BC, 0 violations | `make -C syn pnr-unit UNIT=nb_ttc` |
| Layout of `nb_sort` | no negative setup or hold slack, no router violation | +1023.0 / +17.5 ps at WC, +1429.8 / +24.9 ps at BC, 0 violations | `make -C syn pnr-unit UNIT=nb_sort` |
| Layout of `nb_mon` | no negative setup or hold slack, no router violation | +340.8 / +45.9 ps at WC, +865.3 / +20.6 ps at BC, 0 violations | `make -C syn pnr-unit UNIT=nb_mon` |
| Layout of `nb_csr` | no negative setup or hold slack, no router violation | +416.9 / +36.5 ps at WC, +898.2 / +33.8 ps at BC, 0 violations | `make -C syn pnr-unit UNIT=nb_csr` |
| Gate level, object build at 8 trees | control outputs known after reset from X, decisions equal to the reference model | 7 of 7 control outputs known in every cycle from the second cycle of reset, 20 of 20 decisions equal, latency 30 cycles for every event | `make gate` |
| Line and branch coverage | at least 90 % of points, every cover point hit | 876 of 880 line points (99.5 %), 1,213 of 1,242 branch points (97.7 %), 16 of 16 cover points | `make coverage` |
| Planted test bugs | every one killed or proved equivalent, at most two waived | 45 rows: 41 killed, 3 proved equivalent with eqy, 1 waived | `make mutants` |
| Proofs | ordering, epoch binding with no write into a bank in use, fold sequence | 12 of 12 proved, none bounded; both reach checks find their trace within 90 cycles; the concurrent forms pass in 15 of 15 simulation runs | `make formal` |
| CI run time | about 30 minutes | 3,296 s on 8 cores, above the aim | `.ci/run` (`make ci`) |

## Known issues

Each line is a missed target, a feature not yet done or a weakness found
by a test or by reasoning, with its reason.

- `make pnr` has laid out `nb_ttc`, `nb_sort`, `nb_mon` and `nb_csr` on
  the current RTL, and
  `nb_acc` on an earlier copy before the second model bank. The other
  units have not been laid out. `nb_tree` at 32 trees needs the engine
  hardened as a macro and assembled in the stock hierarchical flow, which
  is not set up, and `nb_feat` (about 125,000 cells) is past what a flat
  run routes here in a session. See `syn/results.rst`.
- A flat synthesis of a top at 128 trees (about 1.8 million cells) has not
  been run. `make synth` keeps the tree engine as its own module.
- The top-level testbench has not been run on a netlist. `make gate` runs
  the 8-tree netlist in Icarus from X through reset and through a short
  event run against the reference model instead (see `syn/results.rst`).
- Both tops show -1.4 ps of hold slack at BC after synthesis, on a write
  port of the output delay register file, before any hold repair.
- The top-level testbench stops with a request to adjust the test when a
  `CTRL`, `MODEL_DATA` or `SPY_CTRL` access completes in the cycle in which
  the epoch changes and an event is read, because its model would need
  both banks at once. No test does this.
- The proofs do not show that the tree engines, `nb_acc` and `nb_dec`
  select their fields by the bank in the tag, and do not cover the
  datapath, replayed data or the output register of `nb_dec`. See the
  formal verification document.
- A CI run takes 3,296 s on 8 cores, above the half-hour aim. Most of it
  is `make mutants`, which builds a unit bench once per planted test bug,
  `make coverage`, which builds and runs every bench again, and the
  concurrent forms of the proofs in `make formal`.
- `nb_top_obj` at 8 trees misses setup at WC by 23.0 ps after synthesis,
  from `apb_pwdata_i` through the `CTRL.RESYNC` strobe of `nb_csr` and the
  restart logic of `nb_ttc` into the orbit counter
  (`make -C syn synth-unit UNIT=nb_top_obj PARAMS='NumTrees 8'`). The same
  endpoint keeps +378.6 ps at 128 trees. The strobe is not yet registered.
