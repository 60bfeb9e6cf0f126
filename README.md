# Thyone-PET

Thyone-PET is a positioning and timing engine for a monolithic-crystal PET
detector module. It takes scintillation events from an 8 x 8 SiPM readout on
AXI4-Stream, calibrates and queues them, normalizes the light distribution,
runs a windowed k-nearest-neighbor search against a 4,096-pattern library held
in SRAM macros, and emits one single per event (3-D position, energy,
corrected time) at a fixed latency. Control is on APB and the tables load
through an AXI4 slave. The reference flow is ASAP7 at 384 MHz.

```
 s_axis ─> thy_ingest ─> thy_norm ─> thy_coarse ─addr─> thy_ref ─pattern─> thy_dist ─> thy_knn ─> thy_ctrl ─> m_axis
           frame check   energy      correction          library SRAM      64 lanes     k nearest   packer
           calibration   reciprocal  window, schedule    AXI4 load port    adder tree   re-center   FIFO, credits
           16-slot queue u8 query ──────── query ─────────────────────────> │           mean        APB, counters
               │         centroid        ^                                                │
               │                         └──────────── pass decision ─────────────────────┘
               └── stamps ─> thy_time (skew, four earliest, offset by nearest pattern) ───────────────> thy_ctrl
 s_axi ─> thy_ref load port ─table bus─> ingest, coarse and time tables           apb ─> thy_ctrl
```

## Features

- Frame checks (length, channel order, truncation) with resynchronization on
  every channel-0 beat, per-channel pedestal, Q1.15 gain, mask and saturation
  flags.
- A 16-event queue that drops whole frames when full and counts every drop.
  The energy window is applied while a frame arrives, so rejected events never
  delay the next one.
- Reciprocal by seed table and one Newton-Raphson step, u8 channels at 1/512
  per LSB from 16 shared lanes that step through the channel groups, Anger
  centroid through a 64 x 64 correction table.
- Windowed search of `WIN x WIN x DOI_BINS` patterns at one pattern per cycle,
  64-lane squared distance, streaming selector with k of 1, 2, 4, 8 or 16 set
  at run time and ties to the lower pattern index, one re-centered pass when
  the nearest neighbor lies on the window rim.
- Fixed latency from the last beat of an event at the head of the queue to its
  record (229 cycles single pass, plus `G + M` with re-centering, at the
  default build).
- Time from the four earliest skew-corrected stamps, wrap-safe, minus a
  per-pattern offset.
- Shadowed configuration taken at each frame's first beat, 32-bit counters
  that close (accepted = output + dropped + energy-rejected + frame errors +
  in flight) with an atomic snapshot, and a load mode that drains the engine
  before the tables change.
- Build parameters `CH_SIDE` 6 to 12, `GRID` 16 to 48, `WIN` 5, 7 or 9 and
  `DOI_BINS` 1 to 4, set as Verilog macros (`THY_CH_SIDE` and so on).

## Repository

| Path | Contents |
|---|---|
| `rtl/` | RTL, `rtl/thy.f` file list, `rtl/chk/` bound checkers, `rtl/gen/` generator of the seed table |
| `include/thy_regs.h` | register header for software |
| `doc/` | specification, interface, microarchitecture, design review |
| `dv/model/` | NumPy light model, bit-exact reference model, test generator |
| `dv/tb/` | module-based SystemVerilog testbench and its runner |
| `dv/unit/knn/` | unit testbench of the selector |
| `dv/tests/cases/` | test cases with fixed seeds |
| `dv/mutants/` | planted-fault table and its scripts |
| `syn/` | OpenROAD flow configuration, SDC and the elaboration check |

## Running

You need Verilator 5.052, slang, Yosys with `read_slang`, Python 3.11 with
NumPy and a C compiler. The test command is:

```
make test
```

`make test` runs the model self-checks, the register header check, the
selector unit testbench, the top-level regression over the four builds and
one test-only set (12 x 12 channels with GRID 16, WIN 5 and one DOI bin, where
norm has the least time between events), and the two target jobs (accuracy
and drop rate). `make lint` runs Verilator `-Wall`
and slang on every shipped build, and `make elab` elaborates every build in
Yosys and checks for latches, combinational loops and undriven or multiply
driven nets. `make coverage`, `make formal` and `make mutants` measure line and
branch coverage, run the SymbiYosys proofs and play the planted faults. CI runs
`bash .ci/run`, which calls all six and takes about 30 minutes on 8 cores.
`make synth` and `make pnr` run outside CI.

The shipped builds are:

| Build | CH_SIDE | GRID | WIN | DOI_BINS |
|---|---|---|---|---|
| default | 8 | 32 | 7 | 4 |
| small | 6 | 16 | 5 | 1 |
| large | 12 | 48 | 9 | 4 |
| odd | 7 | 20 | 9 | 3 |

## Measured results

Every figure below was measured on the default build unless the row says
otherwise, by the make target named in the row.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, last beat to record, single pass | at most 240 cycles, equal for every event | 229 cycles on every record taken with the sink ready | `make test` |
| Latency with a re-centered pass | at most 440 cycles | 229 + G + M cycles on every re-centered record, at the cycle the model predicts, with G = 10 and M at most 132, so at most 371 | `make test` |
| Dropped events, 50,000 Poisson events at 1.2 million per second | under 0.1 %, counter exact | 0 of 50,000, every counter equal to the model | `make test` (`test-poisson`) |
| Identical neighbor sets against a double-precision exhaustive kNN, k = 1, 2, 4, 8, 16 | at least 99 % | 96.0, 93.4, 90.8, 84.1, 72.9 % (missed) | `make test` (`test-accuracy`) |
| RMS position difference, same blocks | under 0.1 mm | 0.41, 0.36, 0.39, 0.44, 0.29 mm (missed) | `make test` (`test-accuracy`) |
| Worst setup slack at 384 MHz, slow corner, after synthesis | 0 ps or more | +477.7 ps, TNS 0 (+533.6 ps before the normalization lanes were shared) | `make synth` |
| Cells after synthesis, report total | | 235,907 with 36 macros among them (32 `fakeram7_256x256`, 4 `fakeram7_2048x39`), down from 288,821 before the normalization lanes were shared | `make synth` |
| Line and branch coverage of the RTL over the top-level tests | 90 % each | 100.00 % lines, 100.00 % branches, 47 of 47 cover points hit | `make coverage` |
| Planted faults | 30, at most 2 waived | 23 caught by their drawn test, 2 by a catcher test, 4 proved equivalent with eqy, 1 waived | `make mutants` |
| Formal proofs at the small build | | 5 properties hold, 4 unbounded and 1 bounded at depth 44 | `make formal` |

The accuracy figures use 20,000 light-model events in five blocks of 4,000.
Against an exhaustive search that uses the block's own u8 query, the same
blocks give 99.9, 99.8, 99.4, 98.3 and 90.2 % identical sets, which shows that
most of the miss comes from the u8 query format and the rest from the search
window.

The accuracy job also splits its figures by event class (13,931 single-site
and 6,069 two-site Compton events) and measures how far each position lies from
the light model's true first interaction point. The windowed search costs
almost nothing in resolution, because the block's records and the exhaustive
search land at the same distance from the true point. The figures are for k =
1, 2, 4, 8 and 16, from `make test` (`test-accuracy`).

| Figure | Single-site | Compton |
|---|---|---|
| Identical neighbor sets against the exhaustive kNN | 96.1, 93.4, 90.9, 83.7, 73.8 % | 95.8, 93.5, 90.5, 84.8, 70.8 % |
| RMS position difference against the exhaustive kNN | 0.33, 0.29, 0.23, 0.21, 0.26 mm | 0.55, 0.48, 0.62, 0.71, 0.35 mm |
| RMS xy distance from the true point, block records | 1.11, 1.00, 0.99, 0.98, 1.14 mm | 5.54, 5.62, 5.12, 5.48, 5.97 mm |
| RMS xy distance from the true point, exhaustive kNN | 1.12, 1.00, 0.99, 0.99, 1.15 mm | 5.54, 5.60, 5.12, 5.51, 6.06 mm |
| RMS 3-D distance from the true point, block records | 1.64, 1.54, 1.50, 1.47, 1.68 mm | 6.19, 6.25, 5.74, 6.12, 6.60 mm |
| RMS 3-D distance from the true point, exhaustive kNN | 1.65, 1.55, 1.50, 1.47, 1.67 mm | 6.19, 6.22, 5.73, 6.13, 6.67 mm |

A two-site event puts its light between the two sites, so its position lies
about 5 to 6 mm from the first site whichever search is used.

## Layout

`make pnr` runs the stock OpenROAD flow from one config (`syn/config.mk`) and
one SDC (`syn/constraints.sdc`) on each unit alone, because the whole block is
far past 40,000 cells. A unit with interface ports is wrapped by a thin
flat-port module in `syn/pnr/`, and `syn/pnr/verdict.py` reads the flow's
reports, times the routed design again at the WC and BC corners, and prints a
verdict per run. Units under about 40,000 cells run at the default build, and
larger ones at the small build. A run passes with every net routed, no router
DRC violation and no negative setup or hold slack at either corner at 384 MHz.
`make pnr` fails today, because only three of its seven runs pass (see the
known issues). The figures below are worst slacks in picoseconds, with total
negative slack 0 in every finished run.

| Unit | Build | Cells, synthesis / layout | Macros | DRC | WC setup / hold | BC setup / hold | Result |
|---|---|---|---|---|---|---|---|
| `thy_knn` | default | 9,561 / 10,764 | none | 0 | +322.0 / +43.1 | +1114.2 / +16.0 | pass |
| `thy_ctrl` | default | 7,233 / 7,925 | none | 0 | +318.0 / +22.7 | +673.1 / +7.8 | pass |
| `thy_coarse` | default | 1,409 / 2,316 | 2 `fakeram7_2048x39` | 0 | +1113.4 / +59.0 | +1502.6 / +3.6 | pass |
| `thy_ref` | default | 31,485 | 32 `fakeram7_256x256` | | | | fails at clock-tree synthesis |
| `thy_time` | default | 17,974 | 2 `fakeram7_2048x39` | | | | not finished |
| `thy_dist` | small | 23,344 | none | | | | not finished |
| `thy_ingest` | small | about 55,000 (estimate) | | | | | not run |
| `thy_norm` | | | | | | | not run |

The `thy_knn` run used a hold repair margin of 20 ps, and the later runs use
5 ps, because a 20 ps margin sent the hold repair of `thy_ctrl` into its
buffer limit.

## Known issues

| Item | Reason |
|---|---|
| Accuracy target missed at every k (figures above) | Two attempts were made, the second with a correction table chosen by where each cell's neighbors fall, and no further attempt is planned. The u8 query at 1/512 per LSB, the 7 x 7 window and the single re-centered pass are required features. The u8 query alone limits the identical sets to 96.1 % at k = 1 and 80.9 % at k = 16, and a few events far from their window set the RMS. |
| `make pnr` fails | Three of seven unit runs pass. `thy_ref` fails at clock-tree synthesis: its 32 macros make a die of 488 x 488 um, the clock reaches the flops 1,100 ps (BC) to 1,463 ps (WC) after the ideal edge, and the port delays, which are referenced to the ideal edge, cannot absorb that. Hold fails by up to 1,382 ps on inputs, and after 1,527 hold buffers detailed placement failed. How port delays are referenced for a unit laid out alone (for example a virtual I/O clock with the unit's insertion delay) is not decided yet, and the whole top would meet the same question. `thy_time` and `thy_dist` had not finished routing, `thy_ingest` (about 55,000 cells even at the small build by the same hand-run hierarchical synthesis, because of its flop queue) and `thy_norm` after the lane change have not been laid out. |
| `make gls` is not in place | The gate-level smoke test and the reset-from-X check of the synthesized netlist have not run to completion. |
| Cell count well above the plan's estimate of 60,000 to 80,000 cells | The 64 distance lanes and the normalization unit dominate. Timing is met after synthesis, and area has no stated target. |
| Synthesis takes about 20 minutes | With `-noabc` the final mapping receives about 256,000 raw gates. `make synth` is therefore outside CI. |
| The catcher of planted fault M01 depends on Verilator's value for an out-of-range read | The fault reads the channel table one row past the last channel. Only seeds that draw an unmasked row show it, so the catcher plays eight seeds, of which three fail. |
| Planted fault M02 is waived | The repeated write only rewrites the held verdict's own energy, but eqy finds no proof without an invariant over the slot store and the order FIFO. |
| Formal proof of the counter identity is split | The solver stalls on the 32-bit sum, so `make formal` proves each counter and the change of the in-flight count separately, and the identity itself is asserted in every simulation cycle. The coarse schedule proof is bounded at depth 44, which covers one first pass and the start of a re-centered pass. |
