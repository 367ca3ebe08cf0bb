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
| `make formal` | the SymbiYosys proofs |
| `make mutants` | the planted test bugs against the tests of their units |
| `make coverage` | line and branch coverage of the RTL over every test, at least 90 % |

`.ci/run` installs the Debian packages it uses and calls `make ci`. The
tools of the image (Verilator 5.052, slang, Yosys, SymbiYosys, Verible and
the OpenROAD flow with its ASAP7 platform) must be on the machine; the
script fails if one is missing. `make synth` and `make pnr` run outside
CI. `make pnr` runs the flow unit by unit from one configuration and one
SDC, with `nb_tree` at 32 trees (see `syn/results.rst`).

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, object build | at most 32 cycles, one value | 22 cycles, one histogram bin over 20,000 events | `make test` (`top:uc1`) |
| Latency, tower build | at most 16 cycles, one value | 15 cycles, one histogram bin over 20,000 events | `make test` (`top_twr:uc1`) |
| Throughput | one event every 4 cycles | one event every 4 cycles, no event dropped | `make test` (`top:uc1`, `top_twr:uc1`) |
| Commit | within 300 cycles of a 320-cycle window | 280 cycles from window opening at 128 trees | `make test` (`unit/mdl:cycle_count`) |
| Accuracy | within 0.5 LSB times the trees of the class | largest error 0.38 of the bound | `make test` (`top:uc5`) |
| Setup slack at WC after synthesis | no negative slack at 2.222 ns | positive for every unit synthesized (see `syn/results.rst`) | `make -C syn synth-unit` |
| Layout of `nb_acc` | no negative setup or hold slack, no router violation | +769 / +6.9 ps at WC, +1323 / +12.3 ps at BC, 0 violations | `make -C syn pnr-unit UNIT=nb_acc` |
| Line and branch coverage | at least 90 % | 99.9 % of lines, 99.5 % of branches, 14 of 14 cover points | `make coverage` |
| Planted test bugs | every one killed or proved equivalent, at most two waived | 29 rows: 24 killed, 4 proved equivalent with eqy, 1 waived | `make mutants` |
| Proofs | ordering, epoch binding, fold sequence | 11 of 11 proved, none bounded | `make formal` |
| CI run time | about 10 minutes | 1,414 s on 8 cores, above the aim | `.ci/run` (`make ci`) |

## Known issues

Each line is a missed target, a feature not yet done or a weakness found
by a test or by reasoning, with its reason.

- A resync whose restart falls while a commit copy is already running
  errors the events read during the rest of the copy (model cause). No
  event is lost or evaluated by a mix of models. A fix needs a second
  active bank of about 131,000 flops, so it is not built.
- `make synth` at 128 trees and `make pnr` of every unit but `nb_acc` have
  not been run. `nb_tree` at 32 trees needs one engine hardened first in
  the hierarchical flow, which is not set up. The unit figures of
  `syn/results.rst` were taken on earlier copies of the RTL, as that file
  says, and have not been repeated on this one.
- The gate-level run of the synthesized netlist in Icarus, started from
  X, has not been run.
- `lnk_tready_o` is driven by the internal reset through its buffer tree.
  Its output timing after layout has not been checked.
- A link whose lead is 3 needs `RESYNC_DELAY` of at least 17, so that the
  records of the new numbering end after the resync. The block does not
  check the setting; a wrong one flags those records misaligned.
- In the tower build the 4,096-flop sine table is built although no
  feature uses it.
- The proofs do not cover the registers around the output delay line,
  the datapath, or playback. See the formal verification document.
- A CI run takes about 24 minutes on 8 cores, above the ten-minute aim.
  Most of it is building and running the 128-tree top-level benches in
  `make test`, again with coverage in `make coverage`, and the unit benches
  once per planted test bug in `make mutants`.
