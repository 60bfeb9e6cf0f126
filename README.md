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
- A 16-event queue in `fakeregfile_128x64` macros that drops whole frames
  when full and counts every drop.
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

## Release

This is release 1.0. Every feature of the requirements is built and runs in
the top-level tests, and no test, gate-level run or layout has shown data
corruption or a hang. The accuracy target is missed and two of the eight unit
layouts (`thy_ingest` and `thy_ref`) do not pass. The known issues at the end
list both.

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
| `dv/gls/` | gate-level smoke test and reset check of the synthesized netlist |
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
norm has the least time between events, and two long soak cases that mix
every kind of traffic, error, reload and reset), and the two target jobs
(accuracy and drop rate). `make lint` runs Verilator `-Wall`
and slang on every shipped build with its bound checkers, and on the layout
wrappers of `syn/pnr/` at the default and small builds, and `make elab` elaborates every build in
Yosys and checks for latches, combinational loops and undriven or multiply
driven nets. `make coverage`, `make formal` and `make mutants` measure line and
branch coverage, run the SymbiYosys proofs and play the planted faults. CI runs
`bash .ci/run`, which calls all six and takes about 40 minutes on 8 cores.
`make synth`, `make pnr` and `make gls` run outside CI, and `make gls` needs
the netlist that `make synth` writes.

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
| Worst setup slack at 384 MHz, slow corner, after synthesis | 0 ps or more | +546.3 ps, TNS 0. The worst register endpoint is a counter in ctrl, counted from `s_axis_tuser`, at +586.8 ps. The netlist of the RTL before the last load-port and reset changes gave +127.7 ps | `make synth` |
| Cells after synthesis, report total | | 168,566 with 48 macros among them (32 `fakeram7_256x256`, 4 `fakeram7_2048x39`, 12 `fakeregfile_128x64`) | `make synth` |
| Line and branch coverage of the RTL over the top-level tests | 90 % each | 100.00 % lines, 100.00 % branches, 47 of 47 cover points hit | `make coverage` |
| Planted faults | 30, at most 2 waived | 23 caught by their drawn test, 2 by a catcher test, 4 proved equivalent with eqy, 1 waived | `make mutants` |
| Formal proofs at the small build | | 5 properties hold, 4 unbounded and 1 bounded at depth 44 | `make formal` |
| Unit layouts at 384 MHz, WC and BC corners | every run routed, 0 DRC, no negative slack | 6 of 8 unit runs pass (`thy_knn`, `thy_ctrl`, `thy_coarse`, `thy_dist`, `thy_norm`, `thy_time`). `thy_ingest` routes clean and misses BC hold by 7.4 ps, and `thy_ref` fails at clock-tree synthesis (see the layout table) | `make pnr` |
| Gate-level smoke test of the synthesized netlist, default build | passes | passes on the 168,566-cell netlist: 40 of 40 records and their cycles, the port formula and the counter snapshot equal to the model (222,000 cycles, 15 min to build and run) | `make gls` |
| Control outputs known from reset, netlist started from X in Icarus | every one known | every one of the nine known at every clock edge from the first with `rst_n` low, edges 1 to 8 in reset and 9 to 24 after it, on the 168,566-cell netlist | `make gls` |
| CI, clean clone, empty HOME | passes | passes in 35 min 54 s: lint at four builds with the bound checkers and the layout wrappers at two, elab at four builds, 60 of 60 regression runs, coverage 100.00 % / 100.00 % with 47 of 47 cover points, 5 proofs, 30 planted faults judged | `bash .ci/run` |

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
larger ones (`thy_dist` and `thy_norm`) at the small build. A run passes with
every net routed, no router DRC violation and no negative setup or hold slack
at either corner at 384 MHz. Every port has a minimum and a maximum delay (5 %
and 30 % of the period), given against a virtual clock whose latency
`syn/config.mk` sets per unit. It is 0 for every unit except `thy_ref`, where
it is 1,200 ps, inside the clock insertion delay that unit's clock tree
measured, because the neighbors that drive and read its ports sit on the same
tree. `make pnr` fails today, because six of its eight runs pass (see the
known issues). The figures below are worst slacks in picoseconds, with total
negative slack 0 in every run that passes.

| Unit | Build | Cells, synthesis / layout | Macros | DRC | WC setup / hold | BC setup / hold | Result |
|---|---|---|---|---|---|---|---|
| `thy_knn` | default | 9,561 / 10,764 | none | 0 | +322.0 / +43.1 | +1114.2 / +16.0 | pass |
| `thy_ctrl` | default | 7,233 / 7,925 | none | 0 | +318.0 / +22.7 | +673.1 / +7.8 | pass |
| `thy_coarse` | default | 1,409 / 2,316 | 2 `fakeram7_2048x39` | 0 | +1113.4 / +59.0 | +1502.6 / +3.6 | pass |
| `thy_dist` | small | 23,344 / 25,399 | none | 0 | +313.6 / +56.5 | +804.2 / +3.9 | pass |
| `thy_ingest` | default | 25,577 / 31,481 | 12 `fakeregfile_128x64` | 0 | +187.7 / +59.1 | +626.7 / -7.4 (TNS -22.4) | fails BC hold at 5 queue macro inputs (first of two runs) |
| `thy_norm` | small | 40,112 / 45,252 | none | 0 | +527.6 / +59.0 | +776.9 / +3.7 | pass |
| `thy_time` | default | 17,974 / 20,410 | 2 `fakeram7_2048x39` | 0 | +879.9 / +42.8 | +1387.0 / +2.0 | pass |
| `thy_ref` | default | 31,485 | 32 `fakeram7_256x256` | | | | fails at clock-tree synthesis (twice) |

The `thy_knn` run used a hold repair margin of 20 ps, and the later runs use
5 ps, because a 20 ps margin sent the hold repair of `thy_ctrl` into its
buffer limit. The `thy_knn`, `thy_ctrl`, `thy_coarse` and `thy_dist` runs were
made before the port delays moved to the virtual clock. With its latency at 0
the constraints are the same, and timing the routed `thy_knn`, `thy_ctrl` and
`thy_coarse` again with the new SDC gave the same slacks. The `thy_knn`,
`thy_coarse`, `thy_ingest` and `thy_ref` runs were made on the RTL before its
last changes, which reset a few more control registers in coarse, knn and the
queue and let the load port take an AW and an AR in the same cycle. The
`thy_norm` run was resumed from its global route after the memory ran short,
and its flow time (111 minutes) is the sum of the two parts. The `thy_time`
run is its third. The first two, on a square core at 25 % utilization, needed
13.8 GB in detailed routing and were stopped by the memory limit. Its core is
now twice as tall as it is wide at 45 %, and detailed routing took 79 minutes
and 8.8 GB.

## Known issues

| Item | Reason |
|---|---|
| Accuracy target missed at every k (figures above) | Two attempts were made, the second with a correction table chosen by where each cell's neighbors fall, and no further attempt is planned. The u8 query at 1/512 per LSB, the 7 x 7 window and the single re-centered pass are required features. The u8 query alone limits the identical sets to 96.1 % at k = 1 and 80.9 % at k = 16, and a few events far from their window set the RMS. |
| `thy_ref` layout fails at clock-tree synthesis | Two runs were made. With the port delays against the bare clock edge, the clock reached the flops 1,100 to 1,463 ps after the edge on the 488 x 488 um die of 32 macros, hold failed by up to 1,382 ps on inputs, and detailed placement failed after 1,527 hold buffers. With the ports against the virtual clock at 1,200 ps, 4,517 endpoints failed hold after the clock tree, the worst by 377.6 ps at a library macro's write-data input, and hold repair stopped at its buffer limit after 11,848 buffers with 144.7 ps still missing. The macro clock tree and the register tree differ by a few hundred picoseconds, and balancing them (clock-tree options or a floorplan with the macros closer together) was not tried. |
| `thy_ingest` layout misses hold at the BC corner | Two runs were made. The first, with the settings in `syn/config.mk`, routed every net with no DRC violation, but 5 paths from calibration flops into the write ports of the queue macros miss hold by up to 7.4 ps (TNS -22.4 ps) at BC, its best figure. The second referenced the ports to 140 ps and repaired hold to a 20 ps margin, and hold repair stopped at clock-tree synthesis at its buffer limit after 5,558 buffers, with 3,356 endpoints to repair and 31.1 ps still missing. |
| Cell count well above the plan's estimate of 60,000 to 80,000 cells | `make synth` gives 168,566 cells, of which the 64 distance lanes and the normalization unit take about half. Timing is met after synthesis, and area has no stated target. |
| Synthesis takes about 20 to 30 minutes | With `-noabc` the final mapping receives the raw gates of the whole block (26 minutes on a machine shared with two layouts). `make synth` is therefore outside CI. |
| The catcher of planted fault M01 depends on Verilator's value for an out-of-range read | The fault reads the channel table one row past the last channel. Only seeds that draw an unmasked row show it, so the catcher plays eight seeds, of which three fail. |
| Planted fault M02 is waived | The repeated write only rewrites the held verdict's own energy, but eqy finds no proof without an invariant over the slot store and the order FIFO. |
| Formal proof of the counter identity is split | The solver stalls on the 32-bit sum, so `make formal` proves each counter and the change of the in-flight count separately, and the identity itself is asserted in every simulation cycle. The coarse schedule proof is bounded at depth 44, which covers one first pass and the start of a re-centered pass. |
| Some widths and fields are literals | The house rule asks for named widths. The table bus data (`[63:0]`), the counter strobe codes (`[1:0]`), the queue's saturation beat, the key count in the time unit, the offsets in knn's result stage, the 4 KB page bits of the load port and the `PARAM` fields in ctrl are written as numbers. |
| No assertion covers a channel table write against a beat lookup | The drain rule of load mode keeps them apart, and the library, correction and offset table ports have bound assertions of the same rule. |
| `wlast` is never tested | The interface document says the load port ignores `wlast`, but the testbench's AXI master always drives it correctly. |
| Load-port tests space separate bursts and resets | The model knows only a window for the cycle a burst ends, so the tests leave an idle gap between separate bursts and put a reset well inside a burst or after it. A reset close to a burst's end has no test. The planning helper of the test generator also places an APB access queued inside a reset one cycle early, and no case queues one there. |
