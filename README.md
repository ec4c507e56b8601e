# Waconia-TF

Waconia-TF is a level-1 track finder and fitter for one phi sector of a
six-layer barrel silicon tracker, written in SystemVerilog for ASAP7 at
533 MHz. It takes the clusters of one crossing every 64 cycles on eight
64-bit AXI4-Stream links and releases the event's tracks on a 128-bit
AXI4-Stream link exactly 384 cycles after the event's first word. Tracks are
found with the minmax function of "Trigger Processor Algorithm for a Tracking
Detector in a Solenoidal Magnetic Field", evaluated serially, one layer per
step, at eight curvature points per seed in r-phi and eight cot(theta)
points in r-z, with loaded r-times-curvature and r-times-cot(theta) tables.

```
 6 home links ──┐                                        ┌── APB4 registers and tables
 2 neighbor  ───┴── ingest ── edge formers ── hit store ──┤
                    (event timer)             (3 buffers) ├── seed generator ── r-phi minmax
                                                          │   (3 pairs)         (2 seeds/cycle,
                                                          │                      2 hypotheses)
                                                          │── candidate FIFO ── r-z minmax
                                                          │── duplicate removal ── fitter
                                                          └── selector ── output scheduler ── 128-bit out
```

## Features

- Event framing by tag on eight links, caps of 64 home and 8 overlap clusters
  per layer with flags, start jitter of 8 cycles, two events open at once and
  closed in order, enable and disable at event boundaries.
- Row merge of staggered rows and edge conversion from per-module geometry
  tables, with phi and z tolerances per layer, and neighbor words converted
  with the neighbor sector's own phi origins.
- Phi-sorted hit store in register-file macros, eight banks, three event
  buffers, a bin index built by prefix sum, eight hits per road read.
- Seed generator with three seed pairs, a curvature bound without division,
  a cot(theta) test of every pair before it takes a seed step, an 8-of-32
  lane pick, and seed slots shared by the two anchor walks in alternating
  steps.
- r-phi minmax pipeline for two seeds per cycle with two hypotheses per seed,
  a cot(theta) pick and z windows at entry so that a hit must fit in z to
  take a layer, and the ownership rule across sectors.
- r-z minmax at one candidate per cycle with its own 8-of-32 lane pick, the
  luminous-region window and hit drops that keep the candidate.
- Duplicate removal against a kept list of 32 tracks, compare fields in
  flops, payload in three RAM buffers, and late candidates dropped, flagged
  and counted.
- Linearised, decoupled fit of both views in 18-bit fixed point with a
  weighted chi-square, one track every two cycles, constants by layer mask
  and z region.
- Selector with four pT limits per charge, the eight highest-pT tracks per
  class, and class counts in the header.
- Output at a fixed latency with lost-event handling.
- APB4 registers, eight tables in two banks, saturating counters, and a C
  header in `sw/wac_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, file lists `wac.f` and `wac_macros.f` (simulation models of the macros) |
| `dv/` | reference model, detector model, testbench, unit testbenches, tests, mutant table |
| `doc/` | design note, interface, algorithm, geometry, design review, test plan |
| `syn/` | flow configuration, constraints, elaboration script, synthesis timing and area reports |
| `sw/` | register header |
| `tools/` | table generator and analytic turn-on, fit accuracy check, mutant script |

## Build and test

The tools are Verilator 5.052, slang, Verible, Yosys with read_slang, Python 3
with NumPy, and the OpenROAD flow with the ASAP7 platform in `$FLOW_HOME`.
`make gate` also needs Icarus Verilog 13.

| Command | What it does |
|---|---|
| `make test` | generates the tables, runs the unit testbenches and the top-level tests with line and cover-point coverage, and the fit accuracy check |
| `make lint` | Verilator -Wall, slang on the RTL and on the testbench, and the Verible format check |
| `make elab` | Yosys elaboration, fails on a latch, loop, undriven or multiply driven net |
| `make coverage` | line, branch and cover-point coverage of `rtl/` from the files that `make test` left (`dv/coverage/`) |
| `make formal` | the SymbiYosys proofs in `dv/formal/` |
| `make formal-long` | the slower proofs in `dv/formal/long/` (outside CI) |
| `make mutants-ci` | runs every mutant row |
| `make mutants` | runs every row of the mutant table `dv/mutants.tsv` |
| `make synth` | synthesis of the full design, the area per unit and macro, and the worst slack per unit |
| `make synth-unit UNIT=wac_fit` | the same for one unit alone, with the same configuration and constraints |
| `make pnr` | place and route of every unit in a flow run of its own, with nets, router DRC and slack at WC and BC per unit (outside CI) |
| `make gate` | gate-level simulation of the `make synth` netlist, or unit by unit of `make synth-unit` netlists (`GATE_UNITS`), one top-level test in Verilator and the reset check from X in Icarus (outside CI) |

CI runs `bash .ci/run`, which calls `make lint`, `make elab`, `make test`,
`make coverage`, `make formal` and `make mutants-ci`.

## Results

Measured by `make test` (top-level tests in `dv/run_tests.sh`, unit
testbenches in `dv/unit/`) on the committed tree. Targets are those of the
requirements.

| Quantity | Target | Measured | Where |
|---|---|---|---|
| release latency | exactly 384 cycles after t0 | exactly 384 for every released event of every test | `make test` (every top-level test) |
| event rate | one per 64 cycles at the caps with random stalls | sustained, smallest margin at release 61 cycles | `make test`, `back_to_back_caps` |
| last r-z output to S_FIT | not negative | 7 cycles in the worst case of the design note (64 candidates from the last 32 seed steps) | `make test`, `cand_drain_worst_case` |
| efficiency, all layers hit, above 3 GeV | 99.5 % over 10,000 tracks | 99.97 % (9,999 of 10,002) at four tracks and a mean of three noise clusters per layer per event | `make test`, `efficiency_all_layers` |
| the same, busier | 99.5 % over 10,000 tracks | 99.96 % (9,997 of 10,001) at five tracks and a mean of eight noise clusters per layer, `seed_cut` in 0.25 % of events | `make test`, `efficiency_all_layers_busy` |
| efficiency, one layer missing | 99 % over 10,000 tracks | 99.95 % (9,995 of 10,000, each layer missing in turn) at four tracks and three noise clusters | `make test`, `efficiency_one_missing` |
| the same, busier | 99 % over 10,000 tracks | 99.84 % (9,984 of 10,000) at five tracks and eight noise clusters, 99.88 % (1,664 of 1,666) with layer 5 missing | `make test`, `efficiency_one_missing_busy` |
| efficiency across a sector edge, all layers hit, above 3 GeV | 99.5 % (the all-layers target) | 99.92 % (5,995 of 6,000), 99.90 % at the left edge and 99.93 % at the right, with one track across each edge, two interior tracks and three noise clusters per layer per event, counted when this sector or the model of the neighbor on its side reports it | `make test`, `efficiency_boundary` |
| the same, busier | 99.5 % | 99.88 % (3,995 of 4,000), 99.90 % at the left edge and 99.85 % at the right, with three interior tracks and eight noise clusters, `seed_cut` in 0.05 % of events | `make test`, `efficiency_boundary_busy` |
| efficiency over noise | no target | see the scan below | `make test`, `efficiency_noise_scan` |
| measured turn-on | within 2 sigma of the analytic turn-on per bin | within 2 sigma in every bin from 2.0 to 4.0 GeV, 1,000 tracks per bin and class (r-phi analytic, tracks well inside the r-z windows) | `make test`, `turn_on_measured` |
| fitter accuracy | q/pT and z0 within 2 LSB of a least-squares fit | largest difference 0.60 LSB in rho and 0.60 LSB in z0 over 1,197 tracks | `make test`, `fit_accuracy` |
| area | below 0.5 mm2 | 0.314 mm2 with macros, on the RTL before the last three changes (see Area and timing) | `make synth` |
| clock | 533 MHz (1,875 ps) at the slow corner | met before placement with 122.9 ps in the worst unit, no negative slack, on the same RTL | `make synth` |
| layout | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | clean for `wac_select`, `wac_out_sched`, `wac_ingest`, `wac_dedupe` and `wac_edge_former` at full size and for the sub-modules of `wac_rz`, `wac_fit`, `wac_hit_store` and `wac_config`. The sub-modules of `wac_seed_gen` and `wac_rphi` have no result with their cut ports (see Place and route) | `make pnr` |
| gate-level top-level test | the synthesized netlist passes one top-level test | fails on the full netlist, whose Verilator build reaches the 8 GB limit after 64 s. `smoke_single_track` passes with the netlist of `wac_select`, `wac_out_sched`, `wac_dedupe`, `wac_ingest`, `wac_edge_former`, `wac_rz` or `wac_fit` in place of its RTL. `wac_seed_gen`, `wac_config`, `wac_rphi` and `wac_hit_store` have no pass (see Gate-level simulation) | `make gate`, `gate_top` |
| gate-level reset from X | started from X in Icarus, every control output known after reset | fails on the full netlist, whose Icarus build runs out of memory at 8 GB after 78 s and at 18 GB after 478 s. Passes on every unit, nine as one netlist each and `wac_rphi` and `wac_hit_store` as the netlists of their sub-modules | `make gate`, `gate_reset_x` |
| road-read misses at the caps | below 10^-3 per layer | 0 in 2,004 to 5,289 roads per layer | `make test`, `road_reads_at_caps` |
| events in order at the fixed latency | every event | every released event of every top-level test in the order of arrival at 384 cycles, compared beat for beat with the model, and the scheduler proof | `make test`, `make formal` |
| reported tracks hold minmax >= 0 in both views | every track | recomputed by the scoreboard for every reported track of every top-level test | `make test` |
| no track reported twice | within a sector and across sectors | no duplicate within an event in any top-level test, and no track reported by two sectors in `no_track_in_two_sectors`, `no_track_in_two_sectors_overlap`, `no_track_in_two_sectors_overlap_left` and `boundary_layer5_both_sides` | `make test` |
| RTL against the reference model | bit-exact | 71 of 71 top-level results pass, every beat and every counter compared | `make test` |
| CI on two cores | half an hour (the requirements' aim) | 73 minutes (4,350 s) for `.ci/run` on a clean clone pinned to two cores, with an empty HOME, while two layouts and gate-level builds held nearly all of the memory and the other six cores, of which 30 min in `make mutants-ci`. The run before, with less load beside it, took 43 minutes | `bash .ci/run` (`taskset -c 0,1`) |
| coverage of `rtl/` | 90 % of lines and of branches, every cover point hit | 99.5 % of lines (3,529 of 3,546) and 98.5 % of branches (852 of 865), every unit at 95.1 % or more; 44 of 45 cover points hit, `LostNoBuffer` unreachable | `make coverage` |
| formal | ordering, ownership, nothing lost or duplicated, progress | 11 of 11 proofs pass in 5 minutes, see below | `make formal` |
| unit testbenches | | seed generator 13 of 13, r-phi 25 of 25, duplicate removal 14 of 14, fitter 8 of 8 | `make test-units` |
| mutants | every row killed, at most two waived | see below | `make mutants`, `make mutants-ci` |

`make lint` (Verilator -Wall, slang on the RTL and the testbench, Verible)
and `make elab` (Yosys, no latch, loop, undriven or multiply driven net)
pass.

The noise scan (`efficiency_noise_scan`, five tracks per event, all layers
hit, about 2,000 tracks per point):

| Mean noise clusters per layer | Efficiency | Events with `seed_cut` |
|---|---|---|
| 3 | 99.90 % (2,001 of 2,003) | 0 of 409 |
| 8 | 100.00 % (2,001 of 2,001) | 1 of 405 |
| 16 | 88.10 % (1,762 of 2,000) | 273 of 406 |
| 32 | 33.70 % (674 of 2,000) | 405 of 405 |

Across the sector edges, 10 of the 10,000 tracks of the two boundary tests
are reported by neither sector. Seven are lost to the ownership rule. In
each the true layer-5 hit lies in the sector on the right of the edge, and a
noise cluster in layer 5 of the sector on the left overlaps the right
sector's P0 road in phi but not in z. The rule counts it usable in z or not,
so the right sector drops its P0 candidate, and the left sector's P2
candidate reads the true hit and is dropped as well. Two are tracks at
3.00 GeV whose fit falls below the lowest selector limit, as in
`efficiency_all_layers`. The last took a noise hit in layer 1 in r-phi, and
r-z then dropped the later hits and the candidate. A longer run of 10,000 and
6,000 tracks lost 16, of which 13 to the ownership rule, with 99.94 % and
99.83 %.

A soak outside `make test` ran the randomized top-level tests on new seeds
(7001 to 7021 and 9001 to 9021, some with `+EVENTS=200` or `+EVENTS=500`),
565 runs with 38,403 events and 7.35 million cycles in all, from the
binary that `dv/run_tests.sh` builds. It found one track reported by two
sectors (seed 7007 of `no_track_in_two_sectors`, now the test
`no_track_in_two_sectors_overlap`), which led to the ownership rule's reach
by neighbor reads, and a stimulus of `random_caps_back_end` that fell below
the caps on some seeds, now drawn again until every home layer reaches them.

On the tree with both fixes a second soak ran 290 runs with 6,480 events and
2.74 million cycles: `no_track_in_two_sectors`, `random_caps_back_end` and
`back_to_back_caps` on seeds 7001 to 7040, the same three with
`many_tracks_noise` and `lowest_pt_crosses_neighbor` on seeds 7101 to 7130,
and `no_track_in_two_sectors_overlap_left` on seeds 7101 to 7120. Every run
passed.

### Formal

`make formal` runs every proof in `dv/formal/` and prints one line per
proof. Each property is also bound into the top-level Verilator runs. The
test plan gives the sizes and assumptions, and how the timer and output
scheduler proofs together give the fixed latency.

| Proof | Unit | Mode and depth | Time (s) |
|---|---|---|---|
| `bank_switch` | `wac_config` with the ingest's bank register | prove, k = 3 | 8 |
| `cand_fifo_count` | `wac_cand_fifo` | prove, k = 4 | 2 |
| `cand_fifo_order` | `wac_cand_fifo` | bmc, depth 10 | 22 |
| `cand_fifo_reach` | `wac_cand_fifo` | cover, depth 10 | 3 |
| `event_timer` | `wac_event_timer` | prove, k = 3 | 108 |
| `hit_buffers` | `wac_bin_index` | prove, k = 3 | 3 |
| `hit_writes` | `wac_hit_layer` | prove, k = 10 | 110 |
| `minmax_lane` | `wac_minmax_lane` at 4 bits, and a walk of any length | prove, k = 3 | 2 |
| `out_sched` | `wac_out_sched` | prove, k = 4 | 20 |
| `select_order` | `wac_select`, 3 tracks, class limit 2 | bmc, depth 10 | 23 |
| `select_reach` | `wac_select`, 3 tracks, class limit 2 | cover, depth 10 | 4 |

`make formal-long` holds two slower proofs outside CI. `event_order` (the
timer's event order and hit-store buffer hand-out) passed at k = 3 in 592 s.
`bank_tables` (a bank's tables change only after a write to that bank) ran
out of its 15 minutes without a verdict, so that property is checked only in
simulation.

### Area and timing

The full design was synthesized with the committed configuration and
constraints (`make synth`, 3 h 32 min here with other jobs running, at most
8.3 GB, nearly three quarters of it in ABC) on the RTL before three later
changes, and `make synth` has not been run since. One adds two OR terms to
the ownership reach of `wac_rphi_entry`. Another moves the cot(theta) lane
pick of `wac_rphi_cot` and `wac_rz` into one package function, which a miter
proof found equivalent for both modules. The third cuts the table ports of
five sub-modules to the rows they read (see Place and route), which a flat
netlist should not notice, because it already dropped the unread bits. Timing
is OpenSTA on the synthesized netlist at the slow corner, data pins only,
before placement (`syn/sta_synth.tcl`), and a path is listed under the unit
of its end point. Area is the synthesis cell area, macros included. Cells
count the standard cells and macros of the unit. Every unit meets 1,875 ps,
and the worst negative slack and total negative slack are both 0.

| Unit | Area (um2) | Cells | Macros | Worst slack (ps) | Worst path |
|---|---|---|---|---|---|
| `wac_rphi` | 132,978 | 931,400 | 12 fakeregfile_64x64 | 408.2 | cot(theta) pick at entry |
| `wac_hit_store` | 84,108 | 436,051 | 136 fakeregfile_64x64 | 283.0 | event timer index to the bin index |
| `wac_config` | 27,432 | 173,169 | 12 fakeram7_256x32 | 547.1 | APB write data to the fit slot |
| `wac_seed_gen` | 24,140 | 197,837 | | 469.2 | engine B item read to the left-drop flags |
| `wac_fit` | 11,770 | 105,320 | | 122.9 | `token_q` to the parameter stage |
| `wac_rz` | 8,623 | 61,852 | | 766.1 | |
| `wac_dedupe` | 3,537 | 16,391 | 4 fakeregfile_128x64 | 755.5 | |
| `wac_ingest` | 2,672 | 18,328 | | 148.7 | input word to the framer's history |
| `wac_out_sched` | 2,261 | 8,584 | 4 fakeregfile_128x64 | 608.6 | |
| 8 x `wac_edge_former` | 14,509 | 142,407 | | 876.7 | |
| `wac_select` | 1,636 | 8,572 | 2 fakeregfile_64x64 | 667.7 | |
| `wac_top` (counter increments) | 403 | 2,657 | | 709.0 | |
| ports | | | | 262.7 | APB address to read data |
| total | 314,069 | 2,102,568 | 170 | 122.9 (no negative slack) | |

Macros: 150 fakeregfile_64x64 (34,399 um2), 8 fakeregfile_128x64
(2,202 um2) and 12 fakeram7_256x32 (4,128 um2). Against the run before, on
the tree before the seed generator's cot(theta) test, the seed generator
grew from 10,754 to 24,140 um2 (its 2,688 flops of spread constants and
their compares), and the total from 300,639 to 314,069 um2.

### Place and route

The whole design is far past 40,000 cells, so `make pnr` lays it out unit
by unit. Every unit is a run of the stock OpenROAD flow of its own in
`$(BUILD)/pnr_<unit>`, with `syn/config.mk`, `syn/constraint.sdc` and the
unit's own macros, from synthesis through detailed routing and the final
report. `syn/sta_corners.tcl` then reads the final database with its
extracted parasitics, counts the routed and unrouted nets, and reports the
worst setup and hold slack at WC and at BC. `syn/pnr_report.py` prints one
row per unit and fails on a missing report or figure, an unrouted net, a
router DRC violation or a negative slack. `make pnr PNR_UNITS=wac_select`
reruns one unit.

The ports of a unit are timed against the input and output delays of the
top (30 % of the period as maximum and 5 % as minimum), which assumes that
the logic on the far side of every unit port fits in the rest of the cycle.

`make synth-unit` gives 8,596 cells for `wac_select`, 8,488 for
`wac_out_sched`, 16,397 for `wac_dedupe`, 6,539 for the home
`wac_edge_former` (17,956 for a neighbor one) and 18,095 for `wac_ingest`, so
these run at full size. A unit
past 40,000 cells runs as one representative sub-module, named in the
Makefile (`PNR_TOP_<unit>`, with `PNR_PARAMS_<unit>` for its parameters).

| Unit | Cells in `make synth-unit` | Sub-module |
|---|---|---|
| `wac_rz` | 61,751 | `wac_rz_step` with `Step` 2, one of six layer steps |
| `wac_fit` | 106,003 | `wac_fit_mac`, the multiply-accumulate (26,334 of the cells) |
| `wac_seed_gen` | 193,625 | `wac_seed_cot`, one of three cot(theta) tests (32,840 of the cells), which no longer has parameters, because its pair's two r-z rows come in as ports |
| `wac_hit_store` | not synthesized alone | `wac_hit_copy` at its defaults, one of 17 read copies, with its eight macros |
| `wac_rphi` | not synthesized alone | `wac_rphi_stage` with `Layer` 2 and `NumHyp` 2 (46,005 cells before the table-port cut), one of six layer stages, at both hypotheses |
| `wac_config` | 172,952 | `wac_ram_1rw` with `Depth` 176 and `Width` 192, the fit-constant RAM of one bank with its six macros. The flop tables of both banks (`wac_config_tables`, 164,915 cells) are one module without parameters, and have not been laid out |

Several settings depart from `syn/config.mk`, each with its reason in the
Makefile (`PNR_FLOW_<unit>`):

- The sub-modules that read a table used to take both banks of the whole
  table as ports, and their layouts stopped in pin placement or in detailed
  routing. Each now receives only the rows it reads (design note, "Table
  reads"): `wac_rz_step` at `Step` 2 has 2,720 port bits instead of 6,816,
  the home `wac_edge_former` 1,169 instead of 9,961, `wac_rphi_stage` 1,024
  table bits instead of 6,144 and `wac_seed_cot` 2,048 instead of 6,144. The
  other die and pin settings of the old ports are gone. `wac_rz_step` still
  has more pins than the default die's 192 um of edge can take two tracks
  apart, so it runs on a 72 um square.
- `wac_hit_copy` takes its write port straight to the write pins of its
  eight macros, which need 50 ps of hold, while the clock reaches the macros
  after about 180 ps. Hold repair needs 3,417 buffers, more than the
  resizer's default limit of 20 % of the instances, so the run repairs after
  clock-tree synthesis with a limit of 100 % (`syn/cts_repair.tcl`). In the
  hit store the write port is driven by the bank select of `wac_hit_layer`
  from flops on the same clock tree, so these buffers overstate what the
  full design needs. The edge former and the r-phi stage use the same
  repair, the stage because its inputs needed 13,652 hold buffers.
- `wac_dedupe` repairs hold with a margin of 20 ps, because its payload
  RAM's write pins missed hold at BC by 5.9 ps without one. The macro models
  keep the same hold time at both corners while the flops are faster at BC.
- The six macros of `wac_ram_1rw` do not fit in a row in a core of 45 %
  utilization, so it runs at 30 %.

The figures below were measured by `make pnr` on two to four cores with
other jobs running. The four sub-modules with cut ports were laid out from
the commit of their own cut, and the others on earlier trees. In every case
the RTL of the module laid out and of its packages is that of this tree,
except for the r-z step constants in `wac_pkg`, which only `wac_rz_step`
reads and which its own run had. The first
attempt of `wac_dedupe` routed clean but missed hold at BC by 5.9 ps (WC
160.1 / 37.3 ps, BC 845.1 / -5.9 ps). Its second attempt resumed from that
placement with the margin, and `syn/pnr_report.py` could not read its
synthesis log, which an aborted restart had overwritten, so its row was read
from the same reports by hand and its runtime leaves out synthesis. Cells are the
standard cells after layout, with taps, ties and buffers and without
fillers. Runtime is the sum of the flow's steps.

| Unit | Run | Cells | Macros | Routed nets | DRC | WC setup / hold (ps) | BC setup / hold (ps) | Runtime |
|---|---|---|---|---|---|---|---|---|
| `wac_select` | full size | 10,117 | 2 | 9,960 (0 unrouted) | 0 | 247.8 / 10.7 | 830.6 / 14.5 | 77 min |
| `wac_out_sched` | full size | 11,086 | 4 | 11,002 (0 unrouted) | 0 | 120.8 / 21.1 | 514.7 / 22.5 | 66 min |
| `wac_ingest` | full size | 24,200 | 0 | 23,595 (0 unrouted) | 0 | 39.0 / 29.8 | 572.0 / 20.6 | 139 min |
| `wac_dedupe` | full size, second attempt with a hold margin of 20 ps | 20,073 | 4 | 19,553 (0 unrouted) | 0 | 158.3 / 59.3 | 828.1 / 1.8 | 70 min without synthesis |
| `wac_edge_former` | full size, home link, with the cut ports | 8,005 | 0 | 8,612 (0 unrouted) | 0 | 693.1 / 18.9 | 1,043.0 / 27.2 | 41 min |
| `wac_rz` | `wac_rz_step` with the cut ports, second attempt, on a 72 um die. The first, on the default die, stopped in pin placement | 10,483 | 0 | 12,017 (0 unrouted) | 0 | 102.9 / 6.7 | 751.5 / 41.9 | 78 min |
| `wac_fit` | `wac_fit_mac` | 31,774 | 0 | 30,959 (0 unrouted) | 0 | 15.9 / 48.1 | 725.8 / 36.9 | 87 min |
| `wac_seed_gen` | `wac_seed_cot` with the cut ports, first attempt on the default die, stopped by hand in the second pass of detailed routing at 10.4 GB with 10,685 violations left by the first pass | | 0 | | | 363.4 / not negative, after global routing | | |
| `wac_hit_store` | `wac_hit_copy`, second attempt | 9,715 | 8 | 10,191 (0 unrouted) | 0 | 810.9 / 36.6 | 1,079.1 / 5.6 | 78 min |
| `wac_rphi` | `wac_rphi_stage` at two hypotheses with the cut ports, first attempt on the default die, stopped by hand at 60 % of the second pass of detailed routing, at 16.9 GB with 10,824 violations | | 0 | | | no setup violation after clock-tree synthesis | | |
| `wac_config` | `wac_ram_1rw` | 1,473 | 6 | 1,036 (0 unrouted) | 0 | 905.6 / 6.2 | 977.8 / 20.1 | 8 min |

### Gate-level simulation

`make gate` simulates the netlist that `make synth` writes (`1_2_yosys.v`,
or the file given as `GATE_NETLIST`) with the ASAP7 cell models of the
platform and the macro models in `rtl/macros/`. The specify blocks of the
cells are ignored, so both steps run without delays and check no timing.
Each step prints one PASS or FAIL line after its build and run times and
peak memory. A missing netlist, tool or cell model is a FAIL. Every tool
runs under a limit of 8 GB of virtual memory (`GATE_MEMORY_GB`) and two
hours (`GATE_TIMEOUT`), and `GATE_STEPS` can name one step alone.

- `gate_top` builds the top-level testbench in Verilator with the netlist in
  place of the RTL, starts it from random state as `make test` does, and runs
  `smoke_single_track`. Its eight events of one track each pass the whole
  chain from the links through the fitter and selector to the output, and
  every beat and counter is compared with the reference model.
- `gate_reset_x` runs `dv/gate/wac_gate_reset_tb.sv` in Icarus, where every
  flop and RAM word starts at X. The inputs are idle, `rst_ni` is low for 4
  cycles, and for 16 cycles after it rises `link_tready_o`, `out_tvalid_o`,
  `out_tlast_o`, `pready_o` and `pslverr_o` must be 0 or 1 at every clock
  edge. Then `ID` must read 0x5741_0100 with PSLVERR low. The step needs
  Icarus 13, because Icarus 12 leaves the delayed nets of the cells' timing
  checks undriven when it skips the specify blocks, and then no flop resets.

The testbench reaches into the DUT, and the define `WAC_GATE` leaves every
such place out of the gate-level build. The gate-level run therefore does
not check:

- the margin from the last r-z output to S_FIT, which `smoke_single_track`
  does not use,
- the cover probes and the lost-counter preload of the cover tests,
- the properties that `dv/formal/` binds into the units and `wac_top`.

`make gate GATE_UNITS="wac_select wac_rz"` runs both steps on the netlists
of `make synth-unit` instead, one unit at a time in `$(BUILD)/gate/<unit>`,
and prints one PASS or FAIL line per unit and step. A name with a slash is
taken as the path of a netlist.

- `gate_top` puts the unit's netlist in place of its RTL inside the RTL
  design. The eight edge formers need three netlists, because `Source`
  changes the logic. The left and right ones are written by
  `DESIGN_NAME=wac_edge_former VERILOG_TOP_PARAMS='Source wac_pkg::SrcLeft'
  bash syn/run_flow.sh synth $(BUILD)/flow_wac_edge_former_left` (and
  `SrcRight`), and `dv/gate/wac_gate_edge_former.sv` gives each instance the
  netlist of its `Source`.
- `wac_hit_store` and `wac_rphi` are too large to synthesize alone here.
  They keep their own RTL around netlists of their sub-modules, one per
  parameter set (`GATE_PARTS_<unit>` in the Makefile, each written by
  `make synth-unit` with its `PARAMS`). A wrapper in `dv/gate/` with the
  sub-module's name picks the netlist by the instance's parameters and stops
  the build for any other.
- `gate_reset_x` checks the unit's netlist alone, because Icarus 13 does not
  read the RTL of every unit. The inputs are idle, and the outputs checked are
  the valid, ready, strobe and counter outputs that the unit's RTL asserts to
  be known. For the hit store and the r-phi unit, whose RTL Icarus cannot
  read, the section holds the sub-module netlists alone, and the r-phi
  stages get X on their valid inputs during reset, because an idle pipeline
  would be empty before reset ends. With reset never asserted the check
  fails, as it should.

Verilator updates the outputs of the platform's flip-flop primitives before
an RTL flop or macro model on the same clock edge has sampled them. With
those models `wac_select` failed, every track carrying the previous event's
payload, so the Verilator build uses the nonblocking flip-flop models of
`dv/gate/wac_gate_flops.sv`, and a netlist with any other sequential cell
fails the step. Icarus uses the platform's models.

The unit runs below were made with the machine heavily loaded, so build
times are long. Synthesis is `make synth-unit`, with its time and peak
memory. The netlists of `wac_edge_former`, `wac_seed_gen` and the r-phi
stages are of this tree's RTL. The others are of earlier trees whose RTL of
the unit is the same, except `wac_rz`, which was synthesized before its lane
pick moved into a package function and before its table-port cut. A miter
in SymbiYosys proved the first change equivalent, and a flat netlist does
not see the second. The runs of `wac_select`, `wac_out_sched`, `wac_dedupe`,
`wac_ingest`, `wac_rz` and `wac_config` are from earlier trees.

| Unit | Cells | Synthesis | `gate_top` (build s / run s / peak MB) | `gate_reset_x` (build s / run s / peak MB) |
|---|---|---|---|---|
| `wac_select` | 8,594 and 2 macros | 0:54, 304 MB | pass, 872 / 26.3 / 1,045 | pass, 4.3 / 3.3 / 110 |
| `wac_out_sched` | 8,484 and 4 macros | 2:04, 304 MB | pass, 885 / 27.3 / 1,034 | pass, 4.2 / 3.1 / 120 |
| `wac_dedupe` | 16,393 and 4 macros | 4:29, 323 MB | pass, 846 / 19.9 / 1,085 | pass, 5.1 / 5.1 / 191 |
| `wac_ingest` | 18,095 | 5:35, 329 MB | pass, 850 / 19.8 / 986 | pass, 6.7 / 6.1 / 248 |
| `wac_edge_former` (home, left, right) | 6,539, 17,956 and 17,953 | 40 s, 63 s and 65 s, at most 333 MB | pass, 554 / 16.6 / 2,060 | pass, 6.8 / 4.3 / 444 |
| `wac_rz` | 61,751 | 17:43, 463 MB | pass, 1,308 / 23.5 / 2,061 | pass, 39.3 / 37.7 / 708 |
| `wac_fit` | 106,003 | 39:03, 534 MB | pass, 1,359 / 30.9 / 2,998 | pass, 16.8 / 11.7 / 1,064 |
| `wac_seed_gen` | 194,382 | 21:01, 1,815 MB | no result. The Verilator front end took 26 min, and the C++ compile of 747 files at two jobs was still running when this tree was committed | pass, 22.2 / 15.5 / 2,013 |
| `wac_config` | 172,952 and 12 macros | 15:46, 728 MB | no result. The build stopped in its C++ compile, and no log says why | pass, 82.0 / 14.1 / 1,703 |
| `wac_rphi`, six stage netlists (`Layer` 0 to 5, `NumHyp` 2) | 281,110 (46,339 to 47,604 each) | 4:13 to 4:44 each, 396 MB | fail, the build was killed by the kernel after 2,624 s at 5,519 MB, when two layouts held the rest of the memory | pass, 30.2 / 31.5 / 3,035 |
| `wac_hit_store`, eight part netlists (two read copies, six layers) | 342,495 and 136 macros | 0:54 to 1:03 per copy, 13:44 to 24:30 per layer, at most 395 MB | not run, out of time | pass, 120.7 / 28.9 / 2,895 |

The runs of the full netlist below are from the tree before this one, with
the platform's flip-flop models in the Verilator build.

| Netlist | Cells | Step | Result | Build (s) | Run (s) | Peak memory (MB) |
|---|---|---|---|---|---|---|
| `wac_top` | 2,102,398 and 170 macros | `gate_top` | fail, out of memory in the build | 64 | | 8,122 |
| `wac_top` | 2,102,398 and 170 macros | `gate_reset_x` | fail, out of memory in the build | 78 | | 8,189 |
| `wac_top` | 2,102,398 and 170 macros | `gate_reset_x` with `GATE_MEMORY_GB=18` | fail, out of memory in the build (`std::bad_alloc` in `iverilog`) | 478 | | 18,414 |

The `wac_top` netlist is that of the `make synth` run in Area and timing,
which took about 3 h 25 min to write it with other jobs running.

### Mutants

The mutant table `dv/mutants.tsv` holds 71 deliberate test bugs, each
applied by `tools/mutants.py` to a copy of the repository and run against the
test it names, or checked by the equivalence proof it names (`dv/equiv/`).
Rows 18, 24, 26 and 32 left the table because their lines are gone. Rows 72 and
73 were drawn with `tools/mutants.py draw --files` for the two RTL files
that are new (`wac_seed_cot.sv`, `wac_minmax_lane.sv`). Rows 74 and 75
change the two terms that a neighbor's layer-5 read adds to the ownership
reach in `wac_rphi_entry.sv`.

The rows are run in groups, one for the top-level testbench and one for each
unit testbench, and each group is built once:

- The group gets one copy of the repository. In the copy, the smallest
  expression that holds each row's change (found with pyslang) is replaced by
  a choice between the new and the old expression on a mutant number.
- The testbench reads the number from the environment variable `WAC_MUTANT`
  through a DPI function. The package and the C++ file that do this are
  written into the copy's build folder only, so the product carries no switch.
- The copy is built and its tests run with the number at zero, which is the
  run of the original design. A test that fails there marks its rows
  "original fails".
- Each row then reruns its test in the same build with its own number.
  Verilator finds nothing changed and the make step has nothing to do.

A row whose expression cannot carry a run-time choice runs alone, in a copy
of its group's copy with the line changed, so that ccache rebuilds only its
own module. The tool prints these rows and the reason. Rows 8, 21, 45 and 56
are of this kind, because their lines are in concurrent assertions outside
any procedural block, and so is row 36, whose function sets a parameter.
The groups, the rows that run alone and the equivalence proofs run in
parallel, as many at once as `JOBS`.

`make mutants-ci` (in CI) runs every row. In `.ci/run` on a clean clone
pinned to two cores, with layouts running beside it, it took 1,797 s and
gave the table below. Its top-level group built once and ran its tests in
632 s, and the proof of row 44 took 526 s.

| Rows | Killed | Proved equivalent | Waived | Not killed |
|---|---|---|---|---|
| 71 | 57 | 12 (7, 10, 17, 27, 44, 48, 55, 60, 62, 68, 69, 72) | 2 (31, 35) | 0 |

Rows 31 and 35 are waived because their lines are in a simulation-only check
and a cover function, which synthesis removes. Rows 7, 10, 48, 60, 62, 68 and
69 are proved by eqy (SAT, depth 5), and rows 17, 27, 44, 55 and 72 by
SymbiYosys on a miter. Row 27 changes the lookup point only at zero, where
both arms give zero. Its miter holds the whole entry stage with the flops
split into single bits, so that the two copies merge everywhere but in the
lookup point. Row 72 changes a clamp at the clamp limit, where both arms
give the limit.

## Known issues

This tree is not release 1.0, although the `ID` register already reads
0x5741_0100 (version 1.0). What stands in the way is the layout of the
seed generator's cot(theta) test and of the r-phi stage with their cut
ports, which have no result, the top-level gate-level test of
`wac_seed_gen`, `wac_config`, `wac_rphi` and `wac_hit_store`, and one
attempt of that test on the netlist of the full design, which has not been
made since the unit-by-unit runs began.

- `no_track_in_two_sectors` and `no_track_in_two_sectors_overlap` count
  double reports from the model's run of this sector, not from the block's
  output, so against the block they rely on the scoreboard's beat
  comparison. On the tree before the ownership fix the seed 7007 failed only
  there. `no_track_in_two_sectors_overlap_left` counts from the output.
- `road_reads_at_caps` found no true hit missed by the eight road reads, over
  2,004, 3,272, 5,285, 5,289, 2,814 and 2,475 roads in layers 0 to 5. No miss
  in 2,004 roads bounds the rate only below about 1.5 x 10^-3 at 95 %
  confidence, so in layers 0 and 5 the measurement alone does not show the
  specification's 10^-3.
- Near the left sector edge the eight left-neighbor hits lie below the home
  hits in address order, so a road that starts in the neighbor's region can
  spend all eight reads on them. An earlier version of `road_reads_at_caps`
  that packed the neighbor clusters more densely near the boundary missed 5
  to 9 true hits per run, all there. Nothing in the road read avoids it.
- The 64-step seed budget still limits efficiency at high noise. The scan
  gives 88 % at a mean of 16 noise clusters per layer and 34 % at 32, with
  `seed_cut` in most events. The requirements give no noise level, and the
  targets are met at three and at eight.
- The reference tables set the high-pT half width to 16, so every grid point
  uses the 5-of-6 threshold. The 6-of-6 class is exercised only by
  `high_pt_class_six_of_six`, which loads a half width of 8.
- Late candidates (`late_cand`, counter 23) cannot occur with legal input,
  because the worst case of the candidate drain leaves 7 cycles before S_FIT
  (`cand_drain_worst_case`). Only the duplicate-removal unit testbench
  reaches the rule.
- In the cycle in which arming completes, a tag pushed out of the four-entry
  record by a lower link is missed, so a higher link's word with that tag is
  dropped. This needs traffic that breaks the link contract.
- The analytic turn-on does not include the r-z view, so
  `turn_on_measured` draws its tracks well inside the r-z windows.
- Verilator 5.052 miscompiles a signed cast of a difference that is packed
  into a struct field (it zero-extends). `wac_rz`, `wac_rphi_cot` and
  `wac_seed_cot` repeat the sign bits by hand to avoid it. Other units were
  checked only by their tests.
- The layout of `wac_seed_cot` with its cut ports has no result. Its first
  attempt, on the default die (a core 93 um square at 45 % utilization),
  met setup and hold after global routing (332 mm of wire) and left 10,685
  violations after the first pass of the detailed router. It was stopped in
  the second pass at 10.4 GB, to leave memory for the r-phi stage and CI. A
  lower utilization is the next step. Before the cut, two attempts missed, the
  second in detailed routing at 12.1 GB.
- The layout of `wac_rphi_stage` at two hypotheses with its cut ports has no
  result. Its first attempt, on the default die, repaired hold with
  13,652 buffers after clock-tree synthesis and met setup. Its detailed
  router left 14,603 violations after its first pass. At 60 % of its second
  pass, at 16.9 GB with 10,824 violations, it was stopped by hand, because
  it left no memory for the gate-level builds and could not end before this
  tree was committed. One hypothesis, run
  alone, is the next step. Before the cut, at one hypothesis,
  the first attempt stopped in clock-tree synthesis at the buffer limit and
  the second was stopped unfinished.
- The home edge former reads the geometry row of its link's layer, whatever
  layer a word gives. The ingest drops a home word whose layer differs from
  its link, so this cannot be seen at the ports, but a home edge former alone
  given such a word converts it with the wrong layer's geometry.
- The layout of `wac_config` covers only one bank's fit-constant RAM and its
  macros. The flop tables of both banks (164,915 cells) are one module
  without parameters and have not been laid out.
- The port delays of the sub-modules assume that the logic beyond every port
  fits in the rest of the cycle. For `wac_hit_copy` that covers the bank
  select and its spread to 17 copies, which has not been measured. Its
  leaf clock net to the macros has a slew of 262 ps at WC, above the 227 ps
  top of the macro tables, and the report does not flag it.
- A layout folder keeps its results, so after a change of
  `PNR_PARAMS_<unit>` or `PNR_FLOW_<unit>` the unit's results from the
  floorplan on must be deleted by hand, or the flow keeps the old ones.
- OpenSTA warns in every layout run that the XOR, XNOR and half-adder arcs
  of the platform's FF library of simple cells do not match those of its SS
  library. The BC corner still uses the FF tables for these cells
  (`report_dcalc` on an XNOR2 cell of `wac_select` gives 31 ps at BC and
  72 ps at WC).
- Neither step of `make gate` passes on the netlist of the full design
  (2,102,398 cells) after two attempts, both on an earlier tree. Both builds
  stopped at the 8 GB memory limit, Verilator after 64 s and Icarus after
  78 s, and Icarus also ran out of memory at 18 GB after 478 s. Run unit by
  unit, the reset check passes on all eleven units and the top-level test on
  seven (see Gate-level simulation).
- Icarus 13 does not take the packed array parameters of the r-z step
  layers in `wac_pkg.sv`, so `dv/gate/run_gate.sh` gives it a copy of the
  package with those parameters as flat vectors of the same bits. Nothing
  that Icarus reads indexes them. Functions in place of the parameters would
  make the copy unnecessary.
- A hit-store buffer can still take neighbor writes for up to seven cycles
  after its index strobe, while the bin index is built from counts that are
  already complete. The `hit_writes` proof therefore shows that no write
  lands once the buffer is ready for reads (eight cycles after the strobe),
  not that none lands after the strobe.
- The selector's proof and the candidate FIFO's order proof are bounded at
  depth 10. The selector's covers one event of three tracks with a class
  limit of two, from reset to its summary. An event that waits for the
  readout of the one before it is checked only in simulation.
- The cover point `LostNoBuffer` cannot be reached with legal input (see the
  interface note, "Output"). It is listed in `dv/tests/known_failures.txt`.
- Branch coverage counts points from time zero, so arms that only the
  random state before the first reset reaches count too. When this was last
  counted, on an earlier tree, seven arms were hit only that way.
- The top-level mutant copies assign zero to X (`--x-assign 0`) and build
  without module inlining and DFG, at -O1, in the file groups of
  `make test`. These are the flags with which the table's verdicts were
  taken, and they let a row that runs alone recompile only the groups its
  module lies in. `make test` and the unit testbench copies run with unique
  X values. `make test` builds the top-level testbench with modules out of
  line (`-fno-inline`) in twelve groups of files, with the hot code at -O1,
  and the unit testbenches compile their generated C++ without
  optimization.
- `.ci/run` on two cores took 43 minutes on the tree before this one and 73
  minutes on this one, with layouts and gate-level builds beside it, both
  over the requirements' aim of half an hour. About 40 % of it is
  `make mutants-ci` (22 and 30 minutes), and most of the rest is
  `make test`.
