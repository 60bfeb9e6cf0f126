# Thyone-PET

This repository holds three blocks of a module ASIC for a time-of-flight PET
scanner, each usable alone. The positioning and timing engine (`thy_top`)
turns the events of one detector module into singles, the coincidence
processor (`thy_coin_top`) merges the singles of up to 64 modules in time
order and forms prompt and delayed coincidences, and the list-mode sinogram
histogrammer (`thy_hist_top`) bins coincidence records into a time-of-flight
sinogram in external memory, with two banks and a hitless swap. All three are
SystemVerilog RTL for ASAP7 at 384 MHz, with their own file lists, packages,
testbenches and reference models, and none needs another's files to build.

## Positioning and timing engine

The engine serves one monolithic-crystal PET detector module. It takes scintillation events from an 8 x 8 SiPM readout on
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

### Features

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

### Release

This is release 1.0. Every feature of the requirements is built and runs in
the top-level tests, and no test, gate-level run or layout has shown data
corruption or a hang. The accuracy target is missed and the layout of one of
the eight units (`thy_ref`) does not pass. The known issues at the end list
both.

### Builds

The engine's shipped builds are:

| Build | CH_SIDE | GRID | WIN | DOI_BINS |
|---|---|---|---|---|
| default | 8 | 32 | 7 | 4 |
| small | 6 | 16 | 5 | 1 |
| large | 12 | 48 | 9 | 4 |
| odd | 7 | 20 | 9 | 3 |

### Measured results

Every figure below was measured on the default build unless the row says
otherwise, by the make target named in the row.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, last beat to record, single pass | at most 240 cycles, equal for every event | 229 cycles on every record taken with the sink ready | `make test` |
| Latency with a re-centered pass | at most 440 cycles | 229 + G + M cycles on every re-centered record, at the cycle the model predicts, with G = 10 and M at most 132, so at most 371 | `make test` |
| Dropped events, 50,000 Poisson events at 1.2 million per second | under 0.1 %, counter exact | 0 of 50,000, every counter equal to the model, with 5,607 of the 50,000 events (11.21 %) re-centered. A re-centered event holds the engine `G + M` cycles longer, so the drop rate rises with the share of re-centered events | `make test` (`test-poisson`) |
| Identical neighbor sets against a double-precision exhaustive kNN, k = 1, 2, 4, 8, 16 | at least 99 % | 96.0, 93.4, 90.8, 84.1, 72.9 % (missed) | `make test` (`test-accuracy`) |
| RMS position difference, same blocks | under 0.1 mm | 0.41, 0.36, 0.39, 0.44, 0.29 mm (missed) | `make test` (`test-accuracy`) |
| Worst setup slack at 384 MHz, slow corner, after synthesis | 0 ps or more | +546.3 ps, TNS 0. The worst register endpoint is a counter in ctrl, counted from `s_axis_tuser`, at +586.8 ps. The netlist of the RTL before the last load-port and reset changes gave +127.7 ps | `make synth` |
| Cells after synthesis, report total | | 168,566 with 48 macros among them (32 `fakeram7_256x256`, 4 `fakeram7_2048x39`, 12 `fakeregfile_128x64`) | `make synth` |
| Line and branch coverage of the RTL over the top-level tests | 90 % each | 100.00 % lines, 100.00 % branches, 47 of 47 cover points hit | `make coverage` |
| Planted faults | 30, at most 2 waived | 23 caught by their drawn test, 2 by a catcher test, 4 proved equivalent with eqy, 1 waived | `make mutants` |
| Formal proofs at the small build | | 5 properties hold, 4 unbounded and 1 bounded at depth 44 | `make formal` |
| Unit layouts at 384 MHz, WC and BC corners | every run routed, 0 DRC, no negative slack | 7 of 8 unit runs pass (`thy_knn`, `thy_ctrl`, `thy_coarse`, `thy_dist`, `thy_ingest`, `thy_norm`, `thy_time`). `thy_ref` has no passing run (see the layout table) | `make pnr` |
| Gate-level smoke test of the synthesized netlist, default build | passes | passes on the 168,566-cell netlist: 40 of 40 records and their cycles, the port formula and the counter snapshot equal to the model (222,000 cycles, 15 min to build and run) | `make gls` |
| Control outputs known from reset, netlist started from X in Icarus | every one known | every one of the nine known at every clock edge from the first with `rst_n` low, edges 1 to 8 in reset and 9 to 24 after it, on the 168,566-cell netlist | `make gls` |
| CI, clean clone, empty HOME | passes | the last rehearsal, at the commit that lets `angles_reset` configure through the generator, ran beside a layout run and passed in 35 min 54 s: lint and elab of the three blocks, `make test` (14 runner lines, 1,082 runs passed and none failed, among them 66 engine runs, 209 coincidence processor runs and 124 histogrammer runs with both of its unit testbenches), coverage of the engine and the coincidence processor at 100.00 % lines and branches with 47 of 47 and 64 of 64 cover points, the 12 proof files with their twins, and the 90 planted faults of the two tables (`mutants.tsv` 49 killed, 6 caught, 4 proved, 1 waived, and `hist_mutants.tsv` 22 killed, 7 caught, 1 waived) | `bash .ci/run` |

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

### Layout

`make pnr` lays out every unit of the three blocks alone, because each block
is far past 40,000 cells. It runs the stock OpenROAD flow from one config
(`syn/config.mk`) and one SDC (`syn/constraints.sdc`) on 22 unit runs, two at
a time. A unit with interface ports is wrapped by a thin flat-port module in
`syn/pnr/`, and `syn/pnr/verdict.py` reads the flow's reports, times the
routed design again at the WC and BC corners, and prints a verdict per run. A
run passes with every net routed, no router DRC violation and no negative
setup or hold slack at either corner at 384 MHz. `make pnr` prints each run's
verdict and fails when a verdict is FAIL or missing.

Units under about 40,000 cells run at the default build, and larger ones at a
smaller shipped build (`thy_dist` and `thy_norm` at the small build). Every
port has a minimum and a maximum delay of 5 % and 30 % of the period. A unit's
ports that are the block's own ports are timed against a virtual clock at the
clock edge, as in the block. Its other ports are given against a virtual
clock whose latency `syn/config.mk` sets per unit. That latency is 0 for
every unit except `thy_ref`, whose pattern, address, table and load links are
referenced to 650 ps, inside the clock insertion delay that unit's clock tree
measured, because the units at their other end sit on the same tree. The
AXI4 load port and the reset of `thy_ref` are the block's own ports and are
timed at the clock edge.

The runs listed in `PNR_HEAVY` of the Makefile (`thy_ref`, `thy_ingest`,
`thy_norm`, and the histogrammer's `thy_hist_lor` and `thy_hist_axi`) need 11
to 15 GB in detailed routing, so they take turns at it through a lock file in
the run folder, while the other runs go on. On a machine with 8 cores and 24
GB, a run takes 30 to 110 minutes, and the whole of `make pnr` most of a day.
You can run one unit with `make pnr-RUN`, for example `make pnr-knn_default`.

The figures below are worst slacks in picoseconds, with total negative slack
0 in every run that passes. Every engine run was made on the engine RTL that
main holds. The runs of `thy_knn`, `thy_ctrl`, `thy_coarse`, `thy_dist` and
`thy_time` were made before the layout script took its detailed-routing lock
and before the companion blocks' unit runs joined `make pnr`, changes that
leave the flow's steps for these units as they were, and were not run again
after them.

| Unit | Build | Cells, synthesis / layout | Macros | DRC | WC setup / hold | BC setup / hold | Flow time, peak memory | Result |
|---|---|---|---|---|---|---|---|---|
| `thy_knn` | default | 9,779 / 9,824 | none | 0 | +278.9 / +26.9 | +1075.2 / +3.4 | 43 min | pass |
| `thy_ctrl` | default | 7,233 / 7,925 | none | 0 | +318.0 / +22.7 | +673.1 / +7.8 | 28 min | pass |
| `thy_coarse` | default | 1,478 / 2,333 | 2 `fakeram7_2048x39` | 0 | +1093.7 / +62.1 | +1494.6 / +5.6 | 38 min | pass |
| `thy_dist` | small | 23,344 / 25,399 | none | 0 | +313.6 / +56.5 | +804.2 / +3.9 | 72 min | pass |
| `thy_ingest` | default | 25,231 / 34,724 | 12 `fakeregfile_128x64` | 0 | +82.0 / +94.9 | +564.7 / +4.1 | 104 min, 11.3 GB | pass |
| `thy_norm` | small | 40,112 / 45,252 | none | 0 | +527.6 / +59.0 | +776.9 / +3.7 | 88 min, 14.7 GB | pass |
| `thy_time` | default | 17,974 / 20,410 | 2 `fakeram7_2048x39` | 0 | +879.9 / +42.8 | +1387.0 / +2.0 | 99 min | pass |
| `thy_ref` | default | 31,384 | 32 `fakeram7_256x256` | | | | | missed (see below) |

Hold is repaired to a 5 ps margin
after clock-tree synthesis, and `thy_ingest` repairs it to 25 ps after global
routing (`syn/pnr/grt_hold_margin.tcl`), because detailed routing takes up to
18 ps of hold slack from the paths into its queue macros. `thy_time` uses a
core twice as tall as it is wide at 45 % utilization, on which detailed
routing fits in 9 GB, and `thy_coarse` uses 20 % so that its 166.6 um tall
table macros fit. `thy_ref` places its 32 macros as an array of column pairs
around pin channels (`syn/pnr/thy_ref_macros.tcl`) and clusters their clock
sinks in pairs with a buffer every 80 um.

The `thy_ref` run misses hold on every flop behind the AXI4 load port
(`s_axi_*`) and `rst_n`. Those inputs may change 130 ps after the clock edge,
and the unit's clock tree over its macro array reaches the flops behind them
711 ps (BC) to 975 ps (WC) after it, so each such path needs about 600 ps of
added delay. The committed settings end clock-tree synthesis at about
-600 ps of hold on those flops, and the flow's hold repair does not close that
gap in hours. The known issues give the best figures.

### Known issues

| Item | Reason |
|---|---|
| Accuracy target missed at every k (figures above) | Two attempts were made, the second with a correction table chosen by where each cell's neighbors fall, and no further attempt is planned. The u8 query at 1/512 per LSB, the 7 x 7 window and the single re-centered pass are required features. The u8 query alone limits the identical sets to 96.1 % at k = 1 and 80.9 % at k = 16, and a few events far from their window set the RMS. |
| `thy_ref` layout does not pass | Eight runs were made and none passed. The first seven referenced every port to 650 ps, the AXI4 load port and the reset included, which the block's contract does not allow, so none of them shows that the load port meets it. Their best, the fourth and the seventh, reached global routing with WC setup +192 and +211.4 ps and BC hold -5.4 ps on 3 outputs and -39.1 ps on 17 macro write-data pins, and neither finished detailed routing. The eighth times the load port and the reset at the clock edge (see the layout section). It misses hold by about 600 ps on every flop behind those ports, because the unit's clock tree reaches its flops 711 to 975 ps after the edge, and a repair with hold buffers fails on the reset, which reaches flops and the `s_axi` handshake outputs through one trunk. Meeting the block's contract needs a change to the unit that was not made: a registered copy of the reset for the unit's flops, so that only one flop's input needs the delay and `rst_n` reaches the outputs without it, together with hold buffers on the `s_axi` inputs, or a clock tree that reaches the port flops far earlier. The block's other inputs (`s_axis`, APB) are likely to need the same hold delay in a layout of the whole block, whose clock tree also reaches the macro array. |
| Cell count well above the plan's estimate of 60,000 to 80,000 cells | `make synth` gives 168,566 cells, of which the 64 distance lanes and the normalization unit take about half. Timing is met after synthesis, and area has no stated target. |
| Synthesis takes about 20 to 30 minutes | With `-noabc` the final mapping receives the raw gates of the whole block (26 minutes on a machine shared with two layouts). `make synth` is therefore outside CI. |
| The catcher of planted fault M01 depends on Verilator's value for an out-of-range read | The fault reads the channel table one row past the last channel. Only seeds that draw an unmasked row show it, so the catcher plays eight seeds, of which three fail. |
| Planted fault M02 is waived | The repeated write only rewrites the held verdict's own energy, but eqy finds no proof without an invariant over the slot store and the order FIFO. |
| Formal proof of the counter identity is split | The solver stalls on the 32-bit sum, so `make formal` proves each counter and the change of the in-flight count separately, and the identity itself is asserted in every simulation cycle. The coarse schedule proof is bounded at depth 44, which covers one first pass and the start of a re-centered pass. |
| Four literal widths stay on lines that carry planted faults | Every width the house rule names is in `thy_pkg` or a local parameter, except on the lines of M15 (`3'b000`, the byte select), M16 (`AXI_ADDR_W'(8)`), M24 (the rank width `3'(j)` and the other ranks of `thy_time_early`) and M29 (`32'(step[index])`). Renaming them would change the rows' text and remove the rows from the table. |
| A reset that cuts a burst is placed by holding the burst's last W beat or its response | The interface document gives no cycle for `wready`, `bvalid` or `rvalid`, so `corner_burst_end` holds the last W beats and the B and R responses in the testbench until a chosen cycle and resets there. A reset at the port's own response cycle, without a hold, has no test. |

## Coincidence processor

The coincidence processor takes the singles of `N_STREAMS` detector modules,
one AXI4-Stream port per module in the engine's record format, and merges
them into one stream in time order. It groups the merged singles into prompt
coincidences within a time window, forms delayed coincidences in a window
shifted by a fixed delay for the randoms estimate, applies a multiples policy
and an acceptance table, and sends one 256-bit record per coincidence pair.
Control, configuration and counters are on APB, and a `sync` input loads the
local time base.

```
 s_axis[0..N-1] ─> thy_coin_in ──> thy_coin_store ──keys──> thy_coin_merge ──> thy_coin_prompt ──records──┐
                   port buffers    key and payload RAMs     equal-depth tree    prompt groups, pairs       ├─> thy_coin_ctrl ─> m_axis
                   take-time       regions, leaf buffers    closing bound       │ openers                  │   output FIFO
                   extension       stream floors            payload read        └─> thy_coin_delay ────────┘   APB, counters
                   checks, arbiter       ^                       │                  delayed groups, pairs      time base, sync
                                         └── slot freed at the ──┘                                             acceptance table
```

### Features

- One AXI4-Stream port per module, ready in every cycle out of reset, with a
  two-entry buffer. A single that finds its buffer or its stream's region
  full, or the block disabled, is dropped and counted per module, so a source
  is never held and a 20-bit stamp never aliases.
- Stamps extended to 40 bits against a local time `now` at the take, with late
  and early limits, order and energy checks and a per-stream last accepted
  time that never grows old.
- Per-stream regions of `STREAM_DEPTH` singles, in `fakeregfile_128x64` macros
  where a RAM holds more than 4,096 bits (in flops at the small build), and a tree of two-input merge nodes that releases one single per cycle in
  time, then stream, then arrival order, waiting only as long as a stream's
  bound requires.
- Prompt groups within `WINDOW` of their opener, delayed groups of each opener
  in `[t0 + DELAY, t0 + DELAY + WINDOW]`, the policies `KILL`, `ALL_PAIRS` and
  `HIGHEST`, and a module-pair acceptance table.
- Configuration changed only while disabled and idle, the rules that join
  registers checked at enable, disable and drain, and a sync taken only while
  idle.
- 32-bit counters per module and per outcome, with two identities asserted in
  every cycle and an atomic snapshot, and a record latency bound checked on
  every group.
- Build parameters `N_STREAMS` 2 to 64, `STREAM_DEPTH` 8 to 64, `MAX_GROUP` 4
  to 16 and `OPENER_DEPTH` 16 to 64, set as Verilog macros
  (`THY_COIN_N_STREAMS` and so on).

The specification (`doc/coin_specification.rst`) gives every rule that
decides a record or a counter, the interface document
(`doc/coin_interface.rst`) the ports, registers and record layout, and
`doc/coin_design.rst` the microarchitecture.

### Release status

This is release 1.0 of the coincidence processor. Every feature of the
specification is built and runs in the top-level tests at five builds. The
block has been through coverage, formal proofs, planted faults, synthesis at
the default build and a gate-level run, and none of them has shown data
corruption or a hang. `make pnr` lays it out unit by unit at the layout
build, and all six unit runs pass.

### Builds

| Build | N_STREAMS | STREAM_DEPTH | MAX_GROUP | OPENER_DEPTH |
|---|---|---|---|---|
| default | 48 | 32 | 8 | 64 |
| small | 2 | 8 | 4 | 16 |
| odd | 13 | 16 | 5 | 32 |
| large | 64 | 64 | 16 | 64 |
| layout | 4 | 32 | 4 | 16 |

The layout build is the size at which `make pnr` lays the block out, with
four streams for a two-level merge tree and 128 slots, so that the key and
payload RAMs map to `fakeregfile_128x64` macros as at the default build, and
the smallest `MAX_GROUP` and `OPENER_DEPTH` of the specification. It is
linted and elaborated with the others, and the regression plays every case at
it except the Poisson target (defined for 48 streams), with a four-stream soak
(`soak_layout`) of its own.

### Measured results

Every figure below was measured at the default build unless the row says
otherwise, by the make target named in the row.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Merge rate with every stream holding singles | at least 0.95 singles per cycle over 10,000 singles | 1.0000 singles per cycle over 10,400 singles | `make test` (`target_merge_rate`) |
| 48 streams of 1.2 million Poisson singles per second, delivered 0.5 to 5 us after their time | no single late or lost, every record and counter equal to the model | 20,924 singles, none late or lost, 8,205 records (5,005 prompt, 3,200 delayed) and every counter equal to the model | `make test` (`target_poisson`) |
| Record latency bound (`C0 + LAT_FIXED + S + 2*Q + O`, `LAT_FIXED` = 132 cycles) | every record with the sink ready | all 8,205 records of the Poisson run within it, worst margin 17 cycles, and the bound checker quiet on every group of the regression | `make test` (`target_poisson`) |
| Regression | every run passes | 209 of 209 runs over the five builds pass, 47 of them at the layout build | `make test` (`test-coin-top`) |
| Merge tree unit testbench | passes | passes at 2, 3, 5, 13, 33, 48 and 64 streams, 1.000 keys per cycle | `make test` (`test-coin-unit`) |
| Lint and elaboration | clean | Verilator `-Wall` and slang with the bound checkers, and Yosys, clean at all five builds | `make lint`, `make elab` |
| Line and branch coverage of the RTL over the top-level tests | 90 % each, every cover point hit | 100.00 % lines (786 of 786), 100.00 % branches (505 of 505), 64 of 64 cover points hit, 3 exclusions | `make coverage` |
| Formal proofs at small sizes | every proof decided | 7 proof files, every one unbounded, the opener FIFO among them at `OPENER_DEPTH` 16, and their assertions quiet in Verilator over 200,000 random cycles | `make formal` |
| Planted faults | 30, at most 2 waived | 30 drawn over the seven units: 26 killed by their drawn test and 4 caught by a catcher test, none waived | `make mutants` |
| Worst setup slack at 384 MHz, slow corner, after synthesis | 0 ps or more | +345.9 ps, TNS 0, on a register path inside the store (fetch stream to fetch slot), and +562.7 ps at `pslverr`, which the opener rule feeds from `WINDOW`. The APB read word and address decode are registered in the setup cycle, so `prdata` comes from a flop and `paddr` reaches no output. The fast corner has +835.8 ps | `make synth` (`synth-coin`) |
| Cells after synthesis, report total | | 326,708 with 24 `fakeregfile_128x64` macros | `make synth` (`synth-coin`) |
| Unit layouts at 384 MHz, WC and BC corners, layout build | every run routed, 0 DRC, no negative slack | 6 of 6 unit runs pass (see the layout table) | `make pnr` |
| Gate-level smoke test of the synthesized netlist | passes | passes on the 323,258-cell netlist of the RTL before the APB read was registered (not run again since): 40 of 40 records (36 prompt, 4 delayed), 414 register reads, both counter identities and the latency bound (worst margin 17 cycles) equal to the model, 3,017 cycles in about 17 min to build and run. This run used the testbench before its APB driver took a `pprot` and a reset mode per access, which leaves every existing case's stimulus the same | `make gls` (`gls-coin`) |
| Control outputs known from reset, netlist started from X in Icarus | every one known | every one of the 51 (48 `s_axis_tready`, `m_axis_tvalid`, `pready`, `pslverr`) known at every clock edge, edges 1 to 8 in reset and 9 to 24 after it, on the same netlist | `make gls` (`gls-coin`) |

The coverage run plays 25 of the cases at the default build and the same 25 at
the small build, whose regions are small enough to stay in flops. It leaves out
the two target cases and the adversarial cases added after it (the `meet_`,
`edge_` and soak cases and five others), which the regression plays. Its three exclusions, each with its reason, are in
`dv/coverage/coin_exclusions.txt`: a function that runs only at elaboration,
and the saturation arm of the 32-bit group size in the prompt and delayed
units, which needs 2**32 - 1 members in one group. The cover points in
`dv/coverage/thy_coin_cov_points.sv` include every policy on prompt and
delayed groups, every discard reason, every group size up to overflow, drops
for each cause, groups closed by the bound and by a single, equal times across
streams, both edges of the delayed window, every joint-rule refusal, syncs
taken and ignored, a drain with a stalled sink and every meeting case of the
interface document except a single equal to its stream's bound.

The proofs run with 4 streams, `STREAM_DEPTH` 8 and `MAX_GROUP` 4, and every
one is unbounded (times from `make formal`):

| Proof | Property | Engine and time |
|---|---|---|
| `thy_coin_merge_node` | output in time then input order, no key lost or duplicated, a head that may leave pops within 3 cycles while the output stalls at most 2 cycles in a row | PDR, 23 s |
| `thy_coin_merge` | the root of the four-stream tree pops keys in time then stream order, and every key entered leaves exactly once | k-induction, 5 s |
| `thy_coin_delay` | the opener FIFO never fills with `OPENER_DEPTH` 6 for `(WINDOW, DELAY)` of (0, 4), (1, 8) and (3, 16) | k-induction, 43 s |
| `thy_coin_delay_opener8` | the same with `OPENER_DEPTH` 8 for (0, 6) and (1, 12) | k-induction, 44 s |
| `thy_coin_delay_opener16` | the same with `OPENER_DEPTH` 16, the specification's least, for (0, 14) and (1, 28) | k-induction, 98 s |
| `thy_coin_delay_opener16_window3` | the same for (3, 56) | k-induction, 63 s |
| `thy_coin_store` | in one region no slot is read before it is written and none is overwritten before it leaves | k-induction, 3 s |

Each proof constrains its inputs as its `.sby` file states (in the merge and
delay proofs times are small signed values widened to 40 bits, each side's
keys rise and its bound stays at or below its later keys, openers are more
than `WINDOW` apart). The delay proofs leave the group and payload state of the
delayed unit free in every cycle, which can only add behaviour. Each property
is also a concurrent assertion in `formal/thy_coin_prop_tb.sv`, which
Verilator runs for 200,000 cycles of random stimulus at `OPENER_DEPTH` 16.

`make synth-coin` gives 326,708 cells, 48,682 of them flip-flops, and 24
`fakeregfile_128x64` macros. The port unit and the store are the largest
parts. The worst path at the slow corner runs inside the store from its fetch
stream to its fetch slot (+345.9 ps), and synthesis takes about 40 minutes.

### Layout

`make pnr` lays out the six units alone at the layout build, each through a
flat-port wrapper in `syn/pnr/` (`thy_coin_<unit>_flat`), with the engine's
config, SDC and verdict (see the engine's layout section). The block's own
ports (`s_axis`, `m_axis`, APB and `sync`) and the links between units are
all timed at the clock edge. The whole block at the layout build has 65,285
cells, past 40,000, and no legal build with four streams comes under that,
because about 10,000 flip-flops (counters, group buffers, port buffers and
the output and opener FIFOs) do not shrink with the stream count. Every run
below was made on the RTL that main holds. Figures are worst slacks in
picoseconds, with total negative slack 0 in every run that passes.

| Unit | Cells, synthesis / layout | DRC | Routed nets | WC setup / hold | BC setup / hold | Flow time, peak memory | Result |
|---|---|---|---|---|---|---|---|
| `thy_coin_in` | 7,398 / 8,589 | 0 | 9,027 of 9,027 | +692.5 / +15.4 | +857.2 / +4.0 | 40 min, 3.4 GB | pass |
| `thy_coin_store` | 5,142 / 6,254 | 0 | 6,467 of 6,467 | +911.4 / +32.2 | +1395.8 / +15.5 | 24 min | pass, with hold repaired to 25 ps after global routing and 2 `fakeregfile_128x64` |
| `thy_coin_merge` | 5,916 / 6,287 | 0 | 6,663 of 6,663 | +194.4 / +22.1 | +631.0 / +3.2 | 29 min, 2.8 GB | pass |
| `thy_coin_prompt` | 6,808 / 7,890 | 0 | 7,992 of 7,992 | +220.0 / +23.0 | +625.4 / +3.9 | 41 min, 3.1 GB | pass |
| `thy_coin_delay` | 19,549 / 21,738 | 0 | 21,873 of 21,873 | +140.2 / +36.2 | +605.6 / +3.7 | 82 min, 7.1 GB | pass |
| `thy_coin_ctrl` | 20,273 / 23,933 | 0 | 24,458 of 24,458 | +209.9 / +43.7 | +740.0 / +5.5 | 63 min, 7.6 GB | pass |

The store's key and payload RAMs map to `fakeregfile_128x64` macros at this
build. The delayed and prompt units compare two times for equality directly
rather than through their 40-bit difference, which took the not-equal test
off the end of the subtraction and lifted the delayed unit's worst WC setup
path after synthesis from -114.3 to +175.0 ps.

### Known issues

| Item | Reason |
|---|---|
| The layout is missed | No legal build with four streams comes under 40,000 cells, because about 10,000 flip-flops (counters, group buffers, port buffers, the output FIFO and the opener FIFO) do not shrink with the stream count, so the block is laid out whole at the layout build (65,285 cells). Three runs reached detailed routing, and none finished it. The first two, on the RTL before the port buffers were narrowed, were stopped by a memory guard beside another layout and by the end of a session. The third ran alone on the committed RTL with global routing at WC setup +11.7 / hold +59.5 ps and BC setup +459.0 / hold +5.0 ps, and its detailed routing needed 20 GB on three threads and more than 100 minutes for two of its passes (16,426 and then 2,359 violations), so it was ended in the third pass with the session. Clock-tree synthesis adds about 6,500 hold buffers on the input paths, because the clock reaches the registers 380 to 430 ps after the edge while the ports are referenced to 0 ps. A port latency as for `thy_ref`, fewer flip-flops at the layout build, or a lower placement density to ease detailed routing are the next steps. |
| The proofs cover small sizes and chosen configurations | The opener FIFO is proved at `OPENER_DEPTH` 16, the least of the specification's range of 16 to 64, and at 6 and 8 below it. Depths 17 to 64 are not proved. Each proof takes the largest `DELAY` the rules accept for its `WINDOW` (eight pairs in all). Times are small values widened to 40 bits (5 to 7 bits at depth 16), so times `2**39` apart are not covered. The depth-16 proofs cut state by cell name, so a Yosys that named those cells otherwise would leave them slower, not unsound, and the Verilator twins run at depth 16 only. Reloads, odd stream counts and trees past four streams are not proved. The proofs also rely on helper invariants that they assert. |
| The long-stall case sends valid singles only for the first `2**19` LSB of its stall | A single stored during a stall can leave the store whenever no record is waiting, so which singles a full region drops depends on internal buffering that the specification does not state. For the rest of the stall (past `2**20` LSB in all) the sources send singles that the checks discard, and every take cycle is still checked, so a port that held a source would fail the case. For the same reason no case fills every region at once with the sink stalled (`regions_full` fills all but one). |
| The latency bound is checked in two forms | The port form, with the counts read from the ports near the group, is checked on every record whose sink was ready from `C0` on and whose group the merge keeps pace with, which is stricter than the specification states. The model decides pace by running the merged stream on the time axis (one cycle per single, per `ALL_PAIRS` pair and per stall cycle) with one cycle of tolerance, which is its own reading of "within the merge rate". Any other record must meet the general bound, `C0 + LAT_FIXED` plus all the work that can fall between `C0` and its leaving cycle, which is looser (least margin 468 cycles), and such records are left out of the worst margin. In the regression 121 records, all in `meet_snapshot_all_pairs` at the large build, fall back to it. |
| The model's order check assumes idle spans under `2**39` LSB | The model compares a stream's last accepted time with the floor by a signed 40-bit difference, so a stream idle for more than `2**39` LSB (about `2.2e9` cycles at the largest `TICK`) would make it mark the next single out of order. No simulation reaches that span, so the design's behaviour there is not tested. |
| The generator refuses some heavy seeds | A seed sweep of `random_mix` and `soak_mix` (2,352 runs at the small, odd, layout and default builds, on the model before its pace check) found no design fault. Its four failures were model faults of the kind the pace check removed: with the pace check the generator refuses those seeds (`soak_mix` at the default build with seed 37, and seed 9 at 1.4 times the rate), because once the merge falls behind the ports under `ALL_PAIRS` and a stalled sink it cannot decide how full a region is, so whether they would pass is not shown. About a fifth of `random_mix` seeds are refused at the small and layout builds for the same kind of reason, and the generator's poll planning can place a resync's writes before its own poll when that poll is not predicted to end. |
| The testbench's APB options are not checked by the monitor | `pprot` and the reset mode of an access reach the testbench through `apb_drive.txt` only, and the monitor files do not record them, so a folder run without that file would pass with the default driver. The testbench prints how many accesses waited and restarted. The interface document gives no rule for an access cut by reset, and the model treats it like any access that reset holds back. |
| The gate-level smoke test runs without the bound checkers | The checkers bind to RTL signals that the netlist does not keep. |
| Two checker binds reach into unit internals | The flow and latency checkers read the store's write pointer, the delayed unit's close count and the pair units' busy flags, which no interface carries, so renaming those signals breaks the binds. |

## List-mode sinogram histogrammer

The histogrammer takes the coincidence processor's records, one 256-bit
AXI4-Stream beat per record, works out each record's line of response from its
two singles' module, position and DOI, and adds one count to the matching bin
of a 3-D time-of-flight sinogram. The sinogram lives in external memory, which
the block reads and writes through an AXI4 master with a read-modify-write
pending table. Two banks in that memory take turns: one counts the current
frame while the host reads the other and clears it, and a swap between them
loses and double-counts no record. Control, geometry, status and counters are
on APB, and a `frame` input requests a swap.

```
 s_axis ─> thy_hist_in ─> thy_hist_geom ─> thy_hist_lor ─> thy_hist_addr ─FIFO─> thy_hist_rmw <──> thy_hist_axi <──> m_axi
           decode, kind    module table     fold, CORDIC    strides, bank        pending table      AR queue
           bank tag        two copies       angle, radial   range check          combining          table-first arbiter
           credits         scanner points   rings, plane    word and lane        data RAM           W in AW order
                                            TOF             update FIFO          saturation         responses by ID
 apb, frame, irq <──> thy_hist_ctrl  registers, bank states, swap, counters <──> thy_hist_clear (bank clear bursts) ─> thy_hist_axi
```

### Features

- Records decoded at the port, prompt and delayed records each enabled by a
  register, equal and disabled modules rejected, the bank tag taken in the
  cycle a record is taken, and credits that keep the pipelines free of any
  ready signal.
- A module table in two `fakeregfile_128x64` copies (one per side) with the
  module enable bits in flops, both singles placed at 1/1024 mm in scanner
  coordinates, an exact fold, a 22-stage CORDIC for the angle, LOR length,
  radial offset and position along the LOR, a plane table indexed by ring
  difference, and TOF bins from the midpoint moved by the time difference.
- Byte offsets from four stride registers, checked against `BANK_SIZE`, and a
  64-entry update FIFO.
- A pending table of `PENDING` entries that combines updates of one word,
  keeps at most one transaction per word outstanding, issues writes in two
  stages around a one-write-port data RAM, saturates at the bin maximum for
  16- and 32-bit bins, and counts every increment as written, saturated or
  lost.
- An AXI4 master with 40-bit addresses and 128-bit data, single-beat table
  transfers and 16-beat clear bursts, table writes first and a waiting clear
  granted one burst after every eight, W beats in AW order, and responses with
  nothing outstanding counted and flagged.
- Six bank states, a swap from `CTRL.SWAP` or the `frame` pin that holds the
  input only while the standby bank is not clean, overruns and cancels counted,
  configuration writable only while disabled and idle, joint rules checked at
  `ENABLE` and at `CLEAR`, an interrupt with status and enable, and counters
  and per-bank frame counters with an atomic snapshot. Both counter identities
  are asserted in every cycle.
- Build parameters `PENDING` 4 to 64, `BIN_W` 16 or 32 and `RINGS_MAX` 16 to
  128, set as Verilog macros (`THY_HIST_PENDING` and so on).

The specification (`doc/hist_specification.rst`) gives every rule that decides
a bin, a memory word, a bank state or a counter, the interface document
(`doc/hist_interface.rst`) the ports, registers, memory layout and how software
configures a scanner, and `doc/hist_design.rst` the microarchitecture.

### Release status

Every unit of the histogrammer is in RTL at the top level and runs in the
top-level tests at four builds, its 30 planted faults are judged, and no test
has shown data corruption or a hang. The default build has been through
synthesis, and every setup path meets 384 MHz at the slow corner. `make pnr`
lays it out unit by unit, and six of its eight unit runs pass. No release is declared:
coverage, formal proofs and the gate-level checks of this block have not been
run yet, and its layout does not pass (see the known issues).

### Builds

| Build | PENDING | BIN_W | RINGS_MAX |
|---|---|---|---|
| default | 64 | 16 | 128 |
| small | 4 | 16 | 16 |
| wide | 16 | 32 | 64 |
| odd | 13 | 16 | 48 |

### Measured results

Every figure below was measured at the default build unless the row says
otherwise, by the make target named in the row. The target cases run with a
read and a write latency of 100 cycles and responses out of order across IDs.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Records per cycle, 20,000 records on uniformly random bins over 1,105,920 bins | at least 0.25 | 0.307 | `make test` (`target_random`) |
| The same with a clear of the other bank running | at least 0.25 | 0.251 | `make test` (`target_random_clear`) |
| Clear rate | one burst per at most 24 write-channel cycles under a full table load, one per `max(16, (Lw + 16) / 8)` cycles with none | 18.6 cycles per burst beside the random-bin load, 16.0 with none | `make test` (`target_random_clear`, `target_random`) |
| Records per cycle, 20,000 records in one bin, and in eight bins of one word | at least 0.9 | 1.000 and 1.000 | `make test` (`target_one_bin`) |
| Identical angle, radial, plane and TOF bins against a double-precision computation, 100,000 records | at least 99.9 %, no coordinate more than one bin apart | 99.982 %, the largest difference one bin (angle and radial) | `make test` (`accuracy`) |
| Swaps at random points under full-rate traffic, from `CTRL.SWAP` and the `frame` pin | every image and counter equal to the model, no held cycle with a clean standby | 6 swaps, every image and counter equal, 0 held cycles | `make test` (`swap_clean`) |
| Bank close within the drain bound after its swap | every close | every close of the regression, least margin about 27,000 cycles | `make test` (`test-hist-top`) |
| Regression | every run passes | 124 of 124 runs over the four builds pass, in the CI rehearsal | `make test` (`test-hist-top`) |
| Table unit testbench, every same-cycle meeting driven directly | passes | 95 of 95 tests over five builds (`PENDING` 4 at both bin widths, 13, 16 and 64) | `make test` (`test-hist-unit`) |
| AXI master and clear unit testbench | passes | passes at the four builds | `make test` (`test-hist-unit`) |
| Register header against the RTL's register map | every constant equal | 317 of 317 checks | `make test` (`test-hist-model`) |
| Planted faults | 30, at most 2 waived | 30 drawn over the eight units (15 control, 15 data): 22 killed by their drawn test, 7 caught by a catcher case, 1 waived (M73, an angle clamp that no reachable `ANGLES` takes). M73 was judged again after `ANGLES` got its reset value of 1 and survives its drawn test and `angles_reset` | `make mutants` |
| Lint and elaboration | clean | Verilator `-Wall` and slang with the bound checkers, and Yosys, clean at the four builds | `make lint`, `make elab` |
| Worst setup slack at 384 MHz, slow corner, after synthesis | 0 ps or more | +494.9 ps, TNS 0, from `m_axi_bid` to the registered lost write step of the control unit. The worst paths of the other units have +651.3 ps (table) to +878.7 ps (input). The fast corner has +956.8 ps. Before the control unit registered its written, saturated and lost steps, 44 endpoints failed, the worst at -124.0 ps from `m_axi_bid` to the outstanding counters | `make synth` (`synth-hist`) |
| Worst hold slack, fast corner, after synthesis | | -48.6 ps (TNS -32,127.1 ps), the worst at the pins of the module table macros, timed with an ideal clock, and left to the hold repair of layout | `make synth` (`synth-hist`) |
| Cells after synthesis, report total | | 242,498 with 32,851 flip-flops and 6 `fakeregfile_128x64` macros (the module table copies and the table's data RAM) | `make synth` (`synth-hist`) |
| Unit layouts at 384 MHz, WC and BC corners | every run routed, 0 DRC, no negative slack | 6 of 8 unit runs pass. `thy_hist_geom` has no verdict and `thy_hist_lor` and `thy_hist_axi` do not pass (see the layout table) | `make pnr` |

### Layout

`make pnr` lays out the eight units alone, each through a flat-port wrapper
in `syn/pnr/` (`thy_hist_<unit>_flat`), with the engine's config, SDC and
verdict (see the engine's layout section). The block's own ports (the record
stream, `m_axi`, APB, `frame` and `irq`) and the links between units are all
timed at the clock edge. The table unit (`thy_hist_rmw`) has 68,626 cells
after synthesis at the default build and runs at the wide build, and the
bin unit (`thy_hist_lor`) runs at the small build. Figures are worst slacks
in picoseconds, with total negative slack 0 in every run that passes.

| Unit | Build | Cells, synthesis / layout | Macros | DRC | Routed nets | WC setup / hold | BC setup / hold | Flow time, peak memory | Result |
|---|---|---|---|---|---|---|---|---|---|
| `thy_hist_in` | default | 549 / 871 | none | 0 | 1,007 of 1,007 | +660.6 / +20.5 | +841.1 / +10.5 | 6 min, 1.5 GB | pass |
| `thy_hist_geom` | default | 20,760 | 4 `fakeregfile_128x64` | | | | | | no verdict: its only run was stopped by the memory limit in detailed routing |
| `thy_hist_lor` | small | 57,697 | none | | | | | | missed: after global routing WC setup -584.6 ps (TNS -3,493.4) at its held-record count output, which only the bound checkers read, and the run was stopped in detailed routing at 14.3 GB |
| `thy_hist_addr` | default | 23,989 / 26,326 | none | 0 | 26,473 of 26,473 | +520.7 / +55.8 | +870.2 / +2.8 | 55 min, 9.1 GB | pass |
| `thy_hist_rmw` | wide | 28,722 / 30,024 | none | 0 | 30,007 of 30,007 | +37.0 / +23.4 | +539.7 / +3.7 | 141 min | pass |
| `thy_hist_clear` | default | 484 / 594 | none | 0 | 667 of 667 | +1442.3 / +27.9 | +1629.8 / +4.0 | 5 min, 1.4 GB | pass |
| `thy_hist_axi` | default | 32,632 | none | | | | | | missed: clock-tree synthesis stops when hold repair reaches its buffer limit |
| `thy_hist_ctrl` | default | 21,238 / 21,966 | none | 0 | 21,946 of 21,946 | +433.5 / +51.5 | +822.9 / +4.3 | 96 min | pass |

The input unit is placed at 15 % utilization, because its 465 ports do not
fit the edges of the core that 40 % gives its 549 cells. The wrappers bring
every link field a unit drives or reads to a port, except the table unit's
held-update counts, which only the bound checkers read and the block's
synthesis removes, as the engine's wrappers leave out their monitor tap.
`thy_hist_geom`, `thy_hist_lor` and `thy_hist_axi` were not run again after their last change, and `make pnr` fails on them.

### Protocol models

Keeping each memory word's reads and writes apart over AXI is the main job of
the pending table, so its protocol was model-checked in Murphi before the
table's RTL was written. `make model` runs the message model and the cycle
model of `formal/murphi` (it installs the Debian package `rumur` when it is
missing, and runs outside CI). Both pass at two entries, two banks of two
words of two lanes and a bin maximum of two, in four runs of 31 to 79 s. The
models found three faults in the rules as first written (a write whose
increments all saturated let its bank close early, a clear that failed sent
its bank to dirty before its last response, and a base write during a clear
was taken), and each fix is in the specification, which also says what the
cut-down models leave out. Four further runs put each fault back and pass only
when the checker still finds its counterexample.

### Known issues

| Item | Reason |
|---|---|
| No release is declared | Coverage, formal proofs, layout and the gate-level checks of this block have not been run, so `make coverage`, `make formal`, `make pnr` and `make gls` do not cover it. `make synth` covers it through `synth-hist`. |
| The checker does not require every record offered while enabled to be taken | A fault that stopped the input after one record passed `random_mix`, because the case disables after its traffic and the model accepts the held records as discarded. `mutant_credits` now catches it, but other cases can hide the same kind of fault. |
| The response and counter paths are timed before layout only | `make synth` (`synth-hist`) gives +494.9 ps at the slow corner, and the least margins are on paths from `m_axi_bid` through the table's response lookup (+494.9 ps into the control unit, +709.3 ps into the AXI master) and on the table's own registers (+651.3 ps). The figures use ideal clocks and no wires, and synthesis takes about 45 minutes on a shared machine, so `make synth` stays outside CI. |
| The random-bin target with a clear running passes by a small margin | 0.251 records per cycle against 0.25, so a small change of the table or the arbiter can move it below the target. |
| The drain bound is loose | The specification's bound counts a full round trip for every update that can be queued ahead of the bank's last record, so it is tens of thousands of cycles above every measured close. |
| The testbench monitor reads a unit signal | The image of a bank is dumped when `dut.u_ctrl.bank_state_q` shows it closed, which no port carries, so renaming that signal breaks the monitor. |
| Some outcomes are checked by bounds | Where an error response can hit a bank, the image lanes are bounded and the total shortfall is compared with `LOST`. Held cycles are checked through `CNT_HELD_CYCLES` and the take cycles in the swap cases, `STATUS.IDLE` is not compared while records may be in flight, and the bank error flags are not compared once an error window has begun. |
| The model takes close and clear-end cycles from the monitor | The reference model does not predict when a bank closes or a clear ends, so on its own it would accept a bank that closed while a write of all-saturated increments was outstanding, or a failed clear that went dirty before its last response. The three cases made from the protocol models' counterexamples check these orders themselves, from the monitor files. |
| The protocol models are cut down | Each model runs in five minutes only at two records per frame with swaps, or up to five (cycle model) and three (message model) without swaps. Neither has reset, read-channel backpressure, the arbiter's share rule, the counters or interrupts. |

## Repository

| Path | Contents |
|---|---|
| `rtl/` | engine RTL, `rtl/thy.f` file list, `rtl/chk/` bound checkers, `rtl/gen/` generator of the seed table |
| `rtl/coin/` | coincidence processor RTL, `rtl/thy_coin.f` file list, `rtl/coin/chk/` bound checkers |
| `rtl/hist/` | histogrammer RTL, `rtl/thy_hist.f` file list, `rtl/hist/chk/` bound checkers |
| `include/` | register headers for software, `thy_regs.h`, `thy_coin_regs.h` and `thy_hist_regs.h` |
| `doc/` | specification, interface and microarchitecture of each block, design review |
| `dv/model/` | NumPy light model, bit-exact reference model and test generator of the engine |
| `dv/tb/` | module-based SystemVerilog testbench of the engine and its runner |
| `dv/unit/knn/` | unit testbench of the selector |
| `dv/coin/` | reference model, source model, generator, testbench, runners and merge tree unit testbench of the coincidence processor, and the regression runner of both companion blocks |
| `dv/hist/` | reference model, double-precision geometry, scanner and source models, generator, testbench, and the table and AXI master unit testbenches of the histogrammer |
| `dv/tests/cases/` | test cases with fixed seeds, the companion blocks' in `dv/tests/cases/coin/` and `dv/tests/cases/hist/` |
| `dv/macros/` | simulation models of the ASAP7 memory macros, shared by the testbenches |
| `dv/mutants/` | planted-fault tables of the three blocks and their scripts |
| `dv/coverage/` | coverage runner, cover points and exclusions of both blocks |
| `dv/gls/` | gate-level smoke test and reset check of both blocks' synthesized netlists |
| `formal/` | SymbiYosys proofs of the engine and the coincidence processor with their Verilator twins, and the Murphi protocol models of the histogrammer's table (`formal/murphi/`) |
| `lint/` | Verilator lint waivers, each with its reason |
| `syn/` | OpenROAD flow configuration, SDC, timing and report scripts, and the elaboration check |

## Running

You need Verilator 5.052, slang, Yosys with `read_slang`, Python 3.11 with
NumPy and a C compiler. The test command is:

```
make test
```

`make test` runs the tests of the three blocks. `make test-engine` runs the
engine's alone: the model self-checks, the register header check, the
selector unit testbench, the top-level regression over the four builds and
one test-only set (12 x 12 channels with GRID 16, WIN 5 and one DOI bin, where
norm has the least time between events, and two long soak cases that mix
every kind of traffic, error, reload and reset), and the two target jobs
(accuracy and drop rate). `make test-coin` runs the coincidence processor's
alone: its model self-checks, its register header check, the merge tree unit
testbench and its regression over five builds, which includes its two target
cases. `make test-hist` runs the histogrammer's alone: its model self-checks,
its register header check, the unit testbenches of the table and of the AXI
master with the clear engine, and its regression over four builds, which
includes its target cases. Each runner closes on a line
`NAME: N passed, N failed`, and `.ci/run` ends on their sum. `make lint` runs
Verilator `-Wall` and slang on every shipped build of the three blocks with
their bound checkers, and on the layout wrappers of `syn/pnr/` (the engine's
at the default and small builds, the coincidence processor's at its layout
build and the histogrammer's at the default, small and wide builds), and `make elab` elaborates every build of the three blocks
in Yosys and checks for latches, combinational loops and undriven or multiply
driven nets. `make coverage` and `make formal` measure line and branch
coverage and run the SymbiYosys proofs for the engine and the coincidence
processor, not yet for the histogrammer, and `make mutants` plays the planted
faults of the three blocks. `make model` runs the histogrammer's Murphi models outside CI.
CI runs `bash .ci/run`, which calls all six. `make synth`, `make pnr` and
`make gls` run outside CI. `make synth` and `make pnr` cover the three blocks
(`synth-engine`, `synth-coin` and `synth-hist`, and the unit runs of each
block's layout table), and `make gls` covers the engine and the coincidence
processor (`gls-engine` and `gls-coin`). `make gls` needs the netlists that
`make synth` writes.
