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
| `dv/` | unit benches (`unit/`), top-level benches (`top/`, `top_twr/`), the C reference model (`model/`), test inputs (`tests/cases/` with their generators), planted test bugs (`mutants/`) |
| `formal/` | SymbiYosys harnesses and proofs |
| `doc/` | specification (`interface.rst`), design, design review, verification |
| `syn/` | OpenROAD flow configuration, constraints and results |
| `sw/` | C register header |

## Use

The test command is `make ci`. It runs these targets:

| Target | Checks |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds; waivers carry their reasons |
| `make elab` | Yosys reads both builds and finds no latch, combinational loop, undriven or multiply driven net and no initial value |
| `make test` | every unit and top-level test, with assertions on |
| `make formal` | the SymbiYosys proofs, and their concurrent forms in Verilator |
| `make mutants` | the planted test bugs against the tests of their units |
| `make coverage` | line, branch and cover point coverage of the RTL over every test, each source point counted once, from the data of `make test` |

`.ci/run` installs the Debian packages it uses and calls `make ci`. It
runs `make lint` first and then two chains side by side, which share
`JOBS` job slots: `make test`, `make coverage` and `make mutants` in that
order, and `make elab`, one build at a time, followed by `make formal`.
Each target's output appears when it ends, with its time. At the end
`make ci` prints the peak and final size of the build folder. A target
does not start with less than `CI_MIN_FREE_MB` (3,072 MB) free on the
disk of the build folder. The tools of the image (Verilator 5.052, slang, Yosys, SymbiYosys, Verible and
the OpenROAD flow with its ASAP7 platform) must be on the machine; the
script fails if one is missing. `make synth`, `make pnr` and `make gate`
run outside CI. `make synth` synthesizes the tree engine once and both
tops at 128 trees around it. `make pnr` runs the flow unit by unit from
one configuration and one SDC. `nb_tree` at 32 trees is assembled from 8
hardened tree engines, because it does not fit one flat run on a 24 GB
machine, and `nb_feat` from its sub-blocks in the same way. Every other
unit is laid out flat and whole. The known issues say which units have
been laid out, and neither `nb_tree` nor `nb_feat` has been yet. `make gate` runs the 8-tree netlist of the object build
in Icarus, and three tests of the top-level testbench on the 4-tree
netlist of the tower build in Verilator (see `syn/results.rst`).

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
| Layout of `nb_mdl` | no negative setup or hold slack, no router violation, no slew violation | +680.0 / +36.5 ps at WC, +1086.2 / +16.9 ps at BC, 0 router violations, 3 maximum-slew violations (worst -1.1 ps), so the check fails; missed after two attempts | `make -C syn pnr-unit UNIT=nb_mdl` |
| Layout of `nb_spy` | every net routed, no negative slack | stopped in clock tree synthesis on 3 unplaceable buffers, +451.3 ps WC setup after detailed placement; missed after two attempts | `make -C syn pnr-unit UNIT=nb_spy` |
| Gate level, object build at 8 trees | control outputs known after reset from X, decisions equal to the reference model | 7 of 7 control outputs known in every cycle from the second cycle of reset; 20 of 20 decisions equal to the reference model at latency 30 (RTL before the link status flags passed to the register block) | `make -C syn gate-obj` |
| Top-level tests on a netlist, tower build at 4 trees | the tests pass on the netlist | `uc3_tower` (1,331 decisions), `uc4` (9,179 decisions with replays) and `unmapped` (151 decisions) pass, with models of the three sequential cells (same RTL as the object build, see known issues) | `make -C syn gate-top` |
| Line and branch coverage | at least 90 % of points, every cover point hit | 398 of 399 line points (99.7 %), 499 of 502 branch points (99.4 %), 21 of 21 cover points, each source point counted once (1,090 of 1,178 and 1,443 of 1,496 counted per parameterization) | `make coverage` |
| Planted test bugs | every one killed or proved equivalent, at most two waived | 52 rows: 48 killed, 3 proved equivalent with eqy, 1 waived | `make mutants` |
| Proofs | ordering, epoch binding with no write into a bank in use, fold sequence | 20 of 20 proved (8 by PDR, 12 by k-induction), among them bank selection of `nb_tree`, `nb_acc` and `nb_dec`, the leaves of `nb_tree` against a walk of the record at 4 trees, `nb_acc` at 16 trees and the replay path of `nb_dec`; both reach checks find their trace within 90 cycles; the concurrent forms pass in 28 of 28 simulation runs | `make formal` |
| CI run time | about 30 minutes | 890 s on 8 cores with no other job (lint 12 s, then elab 264 s and formal 310 s beside test 655 s, coverage 2 s and mutants 221 s); 1,945 s in an earlier run shared with a layout and a gate-level run; build folder at most 2,273 MB | `.ci/run` (`make ci`) |

## Known issues

Each line is a missed target, a feature not yet done or a weakness found
by a test or by reasoning, with its reason.

- `make pnr` has laid out `nb_ttc`, `nb_sort`, `nb_mon`, `nb_acc` and
  `nb_csr` on earlier copies of the RTL (`syn/results.rst` says what has
  changed since). `nb_mdl` and `nb_spy` missed after two attempts each.
  The best layout of `nb_mdl` routed with no violation and positive slack
  (WC +680.0 / +36.5 ps, BC +1086.2 / +16.9 ps) but fails the check on
  three maximum-slew violations of at most 1.1 ps over the 320 ps limit.
  Its second attempt, with slew and load repaired 10 % inside their
  limits, was stopped by the machine's out-of-memory handler in detailed
  routing, and its restart from global routing did not complete. The best layout of `nb_spy` reached +451.3 ps of WC setup slack
  after detailed placement and stopped in clock tree synthesis, where
  detailed placement could not place a clock buffer and two wire buffers
  (its first attempt stopped on the hold of its payload macros, which its
  input port drove directly). `nb_lnk`, `nb_dec`, `nb_tree` and `nb_feat`
  have not been laid out. `nb_tree` at 32 trees is assembled from 8 tree
  engines laid out as blocks; the engine's block layout (about 51,000
  instances) was stopped after 70 minutes in the pin access step of global
  routing, which had reached 20,000 instances in 46 minutes on a loaded
  machine, so it needs a run of several hours of its own. The engine has
  since gained the scan test-mode pin. `nb_feat` is built from blocks that
  take no parameter and are each under 21,000 cells; its set-up was run to
  pin placement around their floorplan abstracts, and none of them has
  been laid out.
- A flat synthesis of a top at 128 trees (about 1.8 million cells) has not
  been run. `make synth` keeps the tree engine as its own module. The tops
  at 128 trees were last synthesized before the macro pins were
  registered, and then showed -1.4 ps of hold slack at BC before
  placement on a write port of the output delay register file.
- The gate-level runs (`make -C syn gate-obj` and `gate-top`) passed on
  the RTL before the link status flags were passed to the register block
  for a read right after a clear, and were not repeated after that change.
  The top-level testbench runs on
  a netlist only in the tower build at 4 trees (`uc3_tower`, `uc4`,
  `unmapped`), with the three sequential ASAP7 cells replaced by models
  written from their liberty functions, because Verilator 5.052 simulates
  the platform's flop models wrongly once an asynchronous reset has
  changed.
- `.ci/run` took 890 s on 8 cores with no other job, but 1,945 s when a
  layout and a gate-level run shared the machine, above the half hour
  aimed at. The chain of `make test` (255 tests built with coverage),
  `make coverage` and `make mutants` sets it.
- `make test` runs the top-level tests at 128 trees only. Every one passes
  at 4, 8 and 32 trees in runs outside CI.
- The walk proof of `nb_tree` runs at one engine (4 trees). At 8 trees it
  did not finish in 15 minutes, so the mapping of trees onto engines rests
  on the leaf proof, and no trace from reset reaches the walk check, so
  its planted faults failed only in the induction step. `nb_acc` is
  proved at 4 and 16 trees, and 128 trees rest on an argument in the
  formal verification document. The replay proof covers `nb_dec` alone;
  the spy's capture and hand-over of the due vector are checked only in
  simulation. Under a load average near 30 the longest proof took 942 s
  of its 1,200 s limit.
- A spy readout cannot be cancelled: a consumer that never asserts
  `spy_tready_i` keeps `ARM`, `READ` and `PLAY` refused until reset. The
  specification says a readout runs to its last beat.
- Spy cases that no test places exactly: an `ARM` or `READ` in the cycle
  of the last readout beat or the last playback entry, a commit start in
  the cycle `playing` clears, and a `PLAY` set up in the run-start cycle.
  After a disable during a playback, the specification bounds the cycle
  in which `playing` clears and `SPY_DONE` rises, and the tests check only
  the bound. The unit bench of the spy checks the refusal of a command
  held in its setup phase for several cycles only in its last setup
  cycle.
- The answer flops of `nb_mon`, `nb_spy_regs` and the sine table load
  the register at the held APB address in every cycle, with or without a
  request, so they toggle more than a load on the setup phase alone would.
- Three data fields of the compare stage of `nb_dec` (crossing, epoch and
  raw results, about 52 flops) have a reset that their neighbors do not
  need.
- No test places a `MON_WINDOW` write on the cycle in which a window
  starts, where the specification gives the old length to that window.
- A `MODEL_DATA` word never written reads as unknown in simulation, and a
  commit of a partly written model puts unknown values into the banks. The
  specification does not say what such words hold.
- Weaknesses found by reading the RTL and not yet addressed: the
  `MODEL_DATA` write refusal and shadow read data pass logic of `nb_mdl`
  between its flops and `apb_prdata_o`/`apb_pslverr_o` (no APB input is on
  that path); scan test mode is not timed by the flow, which times the
  functional mode only; the register map is spread over four files;
  widths and reserved ranges are still written as numbers in `nb_lnk`,
  `nb_csr`, `nb_spy` and `nb_mon`; and names of the form `shd_`, `pb_`,
  `fv_`, `evt_` and `rec_` are abbreviations.
- A `LINK_STATUS` bit that is already set and is set again in the
  completion cycle of its clear stays set without a new `LINK_ERROR`
  cause, because the link unit sees the clear one cycle later. The
  specification's "became set" does not decide this case, and no test
  drives it.
