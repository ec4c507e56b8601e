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

Endcap disks are being built. Seven more links carry the clusters of five
disks per end and the disk overlap lists of both neighbors, and their front
end is in the RTL: framing, edge formers, disk runs in the hit stores and
the disk tables. The disk links are masked after reset (`LINK_EN` 0), and
the block then behaves as the barrel-only block. No seed or track uses a
disk hit yet, so this README claims no endcap figure.

```
 6 home links ──┐                                        ┌── APB4 registers and tables
 2 neighbor  ───┤                                        │
 5 disk      ───┤   (disk links masked after reset)      │
 2 disk nbr  ───┴── ingest ── edge formers ── hit store ──┤
                    (event timer)             (3 buffers) ├── seed generator ── r-phi minmax
                                                          │   (3 pairs)         (2 seeds/cycle,
                                                          │                      2 hypotheses)
                                                          │── candidate FIFO ── r-z minmax
                                                          │── duplicate removal ── fitter
                                                          └── selector ── output scheduler ── 128-bit out
```

## Features

- Event framing by tag on the eight barrel links, caps of 64 home and 8
  overlap clusters per layer with flags, start jitter of 8 cycles, two events open at once and
  closed in order, enable and disable at event boundaries.
- Row merge of staggered rows and edge conversion from per-module geometry
  tables, with phi and z tolerances per layer, and neighbor words converted
  with the neighbor sector's own phi origins.
- Phi-sorted hit store in register-file macros, eight banks, three event
  buffers, a bin index built by prefix sum, eight hits per road read.
- Seed generator with three seed pairs, a curvature bound without division,
  a cot(theta) test of every pair before it takes a seed step, an 8-of-32
  lane pick, and seed slots shared by the two anchor walks in alternating
  steps. Each walk takes the anchors of both neighbor regions before the
  home anchors, with only the inner hits that the neighbor holds.
- r-phi minmax pipeline for two seeds per cycle with two hypotheses per seed,
  and a cot(theta) pick and z windows at entry so that a hit must fit in z
  to take a layer.
- r-z minmax at one candidate per cycle with its own 8-of-32 lane pick, the
  luminous-region window and hit drops that keep the candidate.
- Duplicate removal against a kept list of 32 tracks, compare fields in
  flops, payload in three RAM buffers, and late candidates dropped, flagged
  and counted.
- Ownership across sectors by neighbor seeds. Each sector also builds the
  candidates of its neighbors from the neighbor anchors it receives, and
  duplicate removal drops a home candidate that shares N_SHARED hits with a
  candidate of the left neighbor, or of the right neighbor unless the right
  neighbor holds every hit of it for certain. Of two sectors that build a
  track, the left one reports it (algorithm note, "Ownership across
  sectors").
- Linearised, decoupled fit of both views in 18-bit fixed point with a
  weighted chi-square, one track every two cycles, constants by layer mask
  and z region.
- Selector with four pT limits per charge, the eight highest-pT tracks per
  class, and class counts in the header.
- Output at a fixed latency with lost-event handling.
- APB4 registers, eight tables in two banks, saturating counters, and a C
  header in `sw/wac_regs.h`.
- Endcap disk front end, being built: fifteen links with a link-enable
  register, caps of 64 clusters per disk and 8 per disk and side on the disk
  neighbor links, seven disk edge formers with per-module disk geometry, the
  two end runs of each disk in one region of hit stores 1 to 5 with their
  own bin indexes, an extra road-read copy of store 5, and the disk tables
  in two banks (design note, "Disk front end").

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, file lists `wac.f` and `wac_macros.f` (simulation models of the macros) |
| `dv/` | reference model, detector model, testbench, unit testbenches, tests, mutant table |
| `doc/` | design note, interface, algorithm, geometry, design review, test plan, results |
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
| `make synth-shell UNIT=wac_top` | the netlist of a module's own logic with its units or parts black-boxed (`wac_top`, `wac_hit_store`, `wac_rphi`) |
| `make pnr` | place and route of every unit in a flow run of its own, with nets, router DRC and slack at WC and BC per unit (outside CI) |
| `make gate` | gate-level simulation of the `make synth` netlist, unit by unit of `make synth-unit` netlists (`GATE_UNITS`), or of the whole design as shells, units and parts (`GATE_UNITS=wac_top`), one top-level test in Verilator and the reset check from X in Icarus (outside CI, `GATE_CLANG=clang++-14` for a netlist with a very large module) |

CI runs `bash .ci/run`, which calls `make lint`, `make elab`, `make test`,
`make coverage`, `make formal` and `make mutants-ci`.

## Results

Every figure was measured by the make target in the last column. The figures
of `make test`, `make coverage`, `make formal` and `make mutants-ci` are from
this tree (see the CI row). Targets
are the requirements' figures, and a row whose limit is the specification's
says so. The results note holds the longer measurements behind the rows.

| Quantity | Target | Measured | Where |
|---|---|---|---|
| release latency | exactly 384 cycles after t0 | exactly 384 for every released event of every test | `make test` (every top-level test) |
| event rate | one per 64 cycles at the caps with random stalls | sustained, smallest margin at release 62 cycles | `make test`, `back_to_back_caps` |
| clusters per event | 64 home and 8 overlap clusters per layer, the rest dropped, flagged and counted | both tests pass, compared beat for beat with the model, counters included | `make test`, `caps_overflow_then_clean`, `full_overlap_lists` |
| seeds per event | up to 128 | both tests pass, `caps_overflow_then_clean` compared beat for beat with the model and `crowded_budget` with the seed generator testbench's model | `make test`, `caps_overflow_then_clean`, `crowded_budget` (seed generator unit testbench) |
| fitted tracks per event | up to 32, one every two cycles | passes, every event on time and compared beat for beat with the model | `make test`, `tracks_32_on_time` |
| last r-z output to S_FIT | not negative (the specification's) | 7 cycles in the worst case of the design note (64 candidates from the last 32 seed steps) | `make test`, `cand_drain_worst_case` |
| efficiency, all layers hit, above 3 GeV | 99.5 % over 10,000 tracks | 99.98 % (10,000 of 10,002) at four tracks and a mean of three noise clusters per layer per event | `make test`, `efficiency_all_layers` |
| the same, busier | 99.5 % over 10,000 tracks | 99.94 % (9,995 of 10,001) at five tracks and a mean of eight noise clusters per layer, `seed_cut` in 0.25 % of events | `make test`, `efficiency_all_layers_busy` |
| efficiency, one layer missing | 99 % over 10,000 tracks | 99.96 % (9,996 of 10,000, each layer missing in turn) at four tracks and three noise clusters | `make test`, `efficiency_one_missing` |
| the same, busier | 99 % over 10,000 tracks | 99.84 % (9,984 of 10,000) at five tracks and eight noise clusters, 99.88 % (1,664 of 1,666) with layer 5 missing | `make test`, `efficiency_one_missing_busy` |
| efficiency across a sector edge, all layers hit, above 3 GeV | 99.5 % (the all-layers target) | 99.83 % (5,990 of 6,000), 99.80 % at the left edge and 99.87 % at the right, with one track across each edge, two interior tracks and three noise clusters per layer per event, counted when this sector or the model of the neighbor on its side reports it | `make test`, `efficiency_boundary` |
| the same, busier | 99.5 % | 99.68 % (3,987 of 4,000), 99.80 % at the left edge and 99.55 % at the right, with three interior tracks and eight noise clusters, `seed_cut` in 0.15 % of events | `make test`, `efficiency_boundary_busy` |
| efficiency over noise | no target | see the results note, Noise scan | `make test`, `efficiency_noise_scan` |
| measured turn-on | within 2 sigma of the analytic turn-on per bin | within 2 sigma in every bin from 2.0 to 4.0 GeV, 1,000 tracks per bin and class (r-phi analytic, tracks well inside the r-z windows) | `make test`, `turn_on_measured` |
| fitter accuracy | q/pT and z0 within 2 LSB of a least-squares fit on the same hits | largest difference 0.59 LSB in rho and 0.60 LSB in z0 over 1,201 tracks, against a double-precision least-squares solution of the same linearised model, with the residuals u and v, the lever arms and the weights of the event's bank | `make test`, `fit_accuracy` |
| area | below 0.5 mm2 | not measured on this version. Version 1.0.5, with the disk front end and before the disk track path, gave 0.496 mm2 (495,660 um2) with macros. This version's whole-design synthesis was still in technology mapping after seven hours when it was landed. `make synth-unit` on this version gives `wac_seed_gen` 24,249 um2 (24,128 inside the version 1.0.5 run), `wac_dedupe` 4,451 um2 with its macros (3,681), `wac_rz` 8,626 um2 (8,612), the 15 edge formers 17,698 um2 (16,684) and the ingest 4,030 um2 (5,239). `wac_rphi` and `wac_hit_store`, which lose the ownership test and the list copy and gain the hold bits, cannot be synthesized alone here (see Known issues) | `make synth`, `make synth-unit` |
| clock | 533 MHz (1,875 ps) at the slow corner | met before placement on version 1.0.5, worst slack 81.6 ps in the hit store (a right slot of a disk end), no negative slack. On this version, before placement, `wac_seed_gen` meets with 384.2 ps, `wac_dedupe` 326.7 ps, `wac_rz` 395.6 ps, the home edge former 618.2 ps, `wac_hit_sure` 767.3 ps and the ingest 55.1 ps (`make synth-unit`); the r-phi unit and the hit store were not timed on this version. Every layout below that ran to its end met setup and hold at both corners | `make synth-unit`, `make pnr` |
| timing exceptions | every exception with a reason | none in `syn/constraint.sdc`, which synthesis and every layout read. Before placement `syn/sta_synth.tcl` leaves out the paths from the reset pin and the reset synchronizer, because the resets are not yet buffered | `make synth`, `make pnr` |
| layout | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | missed for `wac_rphi_stage` on this version: with four hold bits on each road hit it did not route. Global routing ended with an overflow of 174 at 45 % utilization and of 6,734 at 40 %. A third run from the first run's clock tree, with 15 % of each layer kept in reserve (`syn/grt_relax.tcl`), routed globally with no overflow and was stopped in the second pass of detailed routing (26,129 violations after the first), because it could not end before this version was landed. Clean on this version's RTL for the home-link `wac_edge_former` (10,229 cells, WC setup and hold slack 642.0 and 16.6 ps, BC 1,036.2 and 29.1 ps) and, laid out alone because the representative parts of their units hold neither, `wac_hit_sure` (1,079 cells, 695.9 and 16.2 ps, 1,040.3 and 42.1 ps) and `wac_seed_held` (1,045 cells, 832.6 and 69.0 ps, 1,096.9 and 50.8 ps). Clean on the unchanged RTL of `wac_select`, `wac_out_sched`, `wac_ingest` (version 1.0.7) and the representative sub-modules of `wac_rz`, `wac_fit`, `wac_seed_gen`, `wac_hit_store` and `wac_config`. Not laid out: the neighbor and disk formers, the r-phi entry and acceptance, `wac_hit_lead`, `wac_hit_layer` and the rest of the seed generator (see the results note, Place and route). `wac_dedupe` has no result on this version: its first run was stopped in detailed routing to free memory for the r-phi stage, and its second, from the same global route, was in the second pass of detailed routing (4,768 violations) when this version was landed | `make pnr` |
| gate-level top-level test | the synthesized netlist passes one top-level test | fails on the whole design, taken as its shell netlists, unit netlists and parts (1,687,594 cells and 50 macros in 25 netlists, version 1.0.5), whose Verilator build ran out of memory at the 20 GB limit after 163 s. On this version `smoke_single_track` passes with the `make synth-unit` netlist of `wac_dedupe`, `wac_rz`, `wac_edge_former` (six netlists) or `wac_hit_sure` (inside the hit-store RTL) in place of its RTL. The build with the `wac_seed_gen` netlist (197,076 cells, through `GATE_CLANG=clang++-14`) was still running when this version was landed. On their unchanged RTL it passed with `wac_select`, `wac_out_sched`, `wac_ingest` and `wac_fit`, and with `wac_config` only on a model compiled by hand. `wac_rphi` failed (out of memory) and its entry alone ran out of time on version 1.0.5, and neither was run on this version. `wac_hit_store` with its part netlists has no result (see Known issues and the results note, Gate-level simulation) | `make gate`, `gate_top` |
| gate-level reset from X | started from X in Icarus, every control output known after reset | fails on the full netlist, whose Icarus build runs out of memory at 8 GB after 78 s and at 18 GB after 478 s. On this version it passes on `wac_dedupe`, `wac_rz` and `wac_edge_former`, and was not run on `wac_seed_gen`. `wac_hit_sure` has no control output, only data bits without a reset, so the testbench has no section for it. On earlier RTL it passed on every other unit, `wac_rphi` and `wac_hit_store` as the netlists of their sub-modules | `make gate`, `gate_reset_x` |
| road-read misses at the caps | below 10^-3 per layer (the specification's) | 0 in 803 to 2,152 roads per layer (see Known issues) | `make test`, `road_reads_at_caps` |
| events in order at the fixed latency | every event | every released event of every top-level test in the order of arrival at 384 cycles, compared beat for beat with the model, and the scheduler proof | `make test`, `make formal` |
| reported tracks hold minmax >= 0 in both views | every track | recomputed by the scoreboard for every reported track of every top-level test | `make test` |
| no track reported twice | within a sector and across sectors | met: no duplicate within an event in any top-level test, and no track reported by two sectors, counted from the block's output, in the two-sector tests `no_track_in_two_sectors_mirrored`, `_far_receive`, `_lane_edge`, `_p2_lanes`, `_paired_apart`, `_far_anchor` and `_crowded_edge`, in `no_track_in_two_sectors`, `no_track_in_two_sectors_overlap`, `no_track_in_two_sectors_overlap_left` and `boundary_layer5_both_sides` (each also at three and at eight noise clusters per layer), and in `ownership_z_compatible_left`, `ownership_z_incompatible_left`, `lowest_pt_crosses_neighbor`, `efficiency_boundary` and `efficiency_boundary_busy`. The rule loses some tracks to both sectors instead (see Known issues) | `make test` |
| RTL against the reference model | bit-exact | 110 of 113 top-level tests pass, every beat and every counter compared, and `lowest_pt_crosses_neighbor`, `no_track_in_two_sectors_p2_lanes` and `lagging_link_far_behind` are known failures on their own checks, with no scoreboard error in any (see Known issues), and with the disk links enabled the edge former outputs and the disk run bounds every cycle | `make test` |
| corner cases | an edge on min = max, a lowest-pT track into a neighbor sector, two compatible hits in one layer, caps overflow then a clean event, a table switch in mid-event | every test is compared beat for beat with the model and passes, except that `lowest_pt_crosses_neighbor` reports its crossing track of tag 0x23 in neither sector (a known failure, see Known issues) | `make test`, `edge_min_equals_max`, `rz_edge_min_equals_max`, `lowest_pt_crosses_neighbor`, `two_hits_one_layer`, `caps_overflow_then_clean`, `caps_overflow_then_clean_rz`, `bank_switch_mid_event`, `bank_switch_thresholds_mid_event` |
| reset | reset in mid-traffic and an access in the first cycle after it, no transfer taken in reset | both tests pass, compared beat for beat with the model | `make test`, `reset_mid_traffic`, `reset_first_cycle` |
| CI on two cores | half an hour (the requirements' aim) | not measured on two cores for this tree. On a clean clone of this version's RTL with an empty HOME on eight cores with four jobs, beside two layouts, the whole-design synthesis and a mutant run, `.ci/run` passed lint, elaboration, the unit tests and the top-level tests in 3,683 s, and failed in `make coverage` on three coverage exclusions whose line ranges had moved with the RTL. With the ranges moved (the next commit, which changes that file only) the coverage check passed on the same run's data, `make formal` passed in 602 s, and `make mutants-ci` was still running when this version was landed (see the mutants row). Version 1.0.7 passed `.ci/run` in 71 min 53 s and version 1.0.6 in 29 min 51 s on the same machine. The last two-core figure, for release 1.0, was 56 minutes with a layout and gate-level builds beside it | `bash .ci/run` |
| lint | Verilator -Wall and slang on each shipped build, every waiver with a reason | passes. The one waiver in `rtl/wac_lint.vlt` is SYNCASYNCNET, because assertions sample the reset inside disable iff while the flops use it asynchronously. slang on the testbench waives multiple-always-assigns, because the saturation cover test preloads a counter flop | `make lint` (Verilator -Wall, slang on the RTL and the testbench, Verible format) |
| elaboration | no unintended latch, combinational loop, undriven or multiply driven net | none found | `make elab` (Yosys) |
| coverage of `rtl/` | 90 % of lines and of branches, every cover point hit | 99.2 % of lines (4,294 of 4,328) and 98.0 % of branches (1,095 of 1,117), every unit at 94.7 % or more; 64 of 65 cover points hit, `LostNoBuffer` unreachable | `make coverage` |
| formal | ordering, ownership, nothing lost or duplicated, progress | 11 of 11 proofs pass, in 602 s on this version beside other work, `hit_writes` without any assumption on the order of shares on a barrel link (see the results note, Formal) | `make formal` |
| slower proofs | both proofs pass | `event_order` passed at k = 3 in 592 s before the cot(theta) lane pick moved into a package function. `bank_tables` had no verdict in its 15 minutes, which counts as a failure | `make formal-long` (outside CI) |
| unit testbenches | no target | seed generator 18 of 18, r-phi 31 of 31, duplicate removal 21 of 21, fitter 8 of 8, hit store 28 of 28, edge former 4 of 4 | `make test-units` |
| mutants | every row killed, at most two waived | 135 rows: 120 killed, 13 proved equivalent and 2 waived, none left alive, by `make mutants-ci` (3,829 s at three jobs) on the tree of the redrawn table, before its merge with the last RTL changes of this version (the TLAST term of the clean bit and the event-header drops). After the merge, rows 137 and 179 were proved again and row 142, redrawn on its reformatted line, was killed. `make mutants-ci` on this version's tree had settled 129 rows (116 killed, 13 proved, none left alive) when the version was landed (see the results note, Mutants) | `make mutants`, `make mutants-ci` |

## Known issues

This is version 1.0.8 of the barrel block, and the `ID` register reads
0x5741_0108. It differs from release 1.0 in the ownership rule across
sectors, in the endcap disk front end, which is masked after reset, in the
registered write port of the hit stores, in framing, which runs while the
block is disabled and no longer waits for a TLAST on every link after an
enable, in step 1 of framing, which keeps late words from ending shares, in
the row merge, which pairs clusters of one event only, in
the hit stores' handling of two open events on one link, and in the
order-error count, which is taken a cycle later. Every barrel feature is
built and passes its tests except as listed below. The misses of release
1.0 stand, each after at least two attempts: the gate-level top-level test
and reset check on the whole design, and CI within half an hour.
`bank_tables` has no verdict.

- The ownership rule loses some tracks that both sectors build. When the
  right neighbor builds a home candidate from the same hits but the copy
  test cannot show it, because a word of one of its hits has a tie or a
  possible row partner next to it or the home share of one of its layers
  is not clean, each sector yields to its copy of the other's candidate and
  neither reports the track (algorithm note, "The decision").
  `no_track_in_two_sectors_far_receive` loses its 30 right-edge tracks this
  way and `no_track_in_two_sectors_paired_apart` 13 of its 60 (test plan,
  "Ownership cases in two sectors"). `lowest_pt_crosses_neighbor` fails on
  such a loss (a known failure): a noise word of layer 0 in another z
  segment ties the row-1 word of its crossing track of tag 0x23 (3.02 GeV,
  layer 5 in sector 1) at the same leading edge, and the track is reported
  by neither sector.
- `no_track_in_two_sectors_p2_lanes` reaches its case in none of its 60
  events (a known failure). Sector 0's P2 candidate of the displaced
  layer-4 cluster shares layers 0 to 3 with the track's own six-hit P2
  candidate, which removes it in duplicate removal, so sector 0 reports
  the track with its own layer-4 hit. No seed can be wide with the
  reference tables, so the test has no other way to give a P2 candidate
  lanes that miss the track's point (test plan, "Ownership cases in two
  sectors").

- The endcap disks are not finished. The front end frames, converts, stores
  and indexes disk clusters as the model does, but no seed engine reads the
  disk runs, the ownership rule does not read the D0 runs of store 5, and no
  disk table reaches the track path. Enabling a disk link therefore fills
  the disk runs and changes nothing at the output. The efficiency, accuracy
  and turn-on of disk-family tracks, and every endcap target, are not
  measured.
- Area is not measured on this version and is at risk. `make synth` gave
  version 1.0.5, with the disk front end, 0.496 mm2 with macros, which
  leaves about 0.004 mm2 of the 0.5 mm2 target for the disk track path. This
  version's whole-design synthesis did not end before it was landed. Of
  the units it changes, those that `make synth-unit` can take alone grow by
  1,919 um2 against their share of the version 1.0.5 run (duplicate
  removal 770, the edge formers 1,014, the seed generator 121, r-z 14), and
  the six `wac_hit_sure` add 652 um2, while the ownership test of r-phi and
  the list copy of store 5 are gone, whose areas were not measured apart
  from their units. The disk track path, with a seed engine and the disk
  tables' readers, does not fit in what is left.
- The write port of a hit store with disks is now registered:
  `make synth-unit UNIT=wac_hit_layer PARAMS="Layer 5"` gives 894.9 ps of
  slack at `wr_addr_o` and 93.4 ps inside, against -426.4 ps before. The
  stage moves the last write of an event to s + 96, the first cycle in
  which the index is ready, so the read copies forward a write to a read of
  the same word in that cycle. The forward adds about 3,200 flops over the
  six stores and their 18 copies (design note, "Writes"), which the
  synthesis of version 1.0.5 holds.
- Across the sector edges, 23 of the 10,000 tracks of the two boundary
  tests are reported by neither sector, 10 in `efficiency_boundary` and 13
  in `efficiency_boundary_busy` (`make test`). Twenty of them lie in
  events in which this sector set `xsec_drop` and the neighbor's model run
  reported no track, which fits a loss to a yield in both sectors. The
  misses were not traced one by one.
- The layout of `wac_ingest` with the arming record of 256 tags needed
  three runs: the first stopped in clock-tree synthesis at the resizer's
  hold-buffer limit, the second, with the wider allowance, ended global
  routing with an overflow of 150 at 45 % utilization, and the third, at
  35 %, routed clean, as did version 1.0.6's ingest in its first run.
  Version 1.0.7's ingest, without the record, routed clean in its first run
  but missed setup at WC by 6.0 ps. Its second run, started again from the
  first run's clock-tree result with a setup margin of 20 ps in timing
  repair, routed clean (`make pnr`, results note, "Place and route"). A run
  of `make pnr` from scratch with that margin has not been made.
- `road_reads_at_caps` found no true hit missed by the eight road reads, over
  803, 1,312, 2,135, 2,152, 1,098 and 942 roads in layers 0 to 5
  (`make test`). No miss in n roads bounds the rate only below about 3 / n
  at 95 % confidence, from 3.7 x 10^-3 in layer 0 to 1.4 x 10^-3 in layer
  3, so in no layer does the measurement alone show the specification's
  10^-3.
- Near the left sector edge the eight left-neighbor hits lie below the home
  hits in address order, so a road that starts in the neighbor's region can
  spend all eight reads on them. An earlier version of `road_reads_at_caps`
  that packed the neighbor clusters more densely near the boundary missed 5
  to 9 true hits per run, all there. Nothing in the road read avoids it.
- The 64-step seed budget still limits efficiency at high noise. The scan
  gives 83 % at a mean of 16 noise clusters per layer and 24 % at 32, with
  `seed_cut` in most events, and the neighbor anchors, walked first, take
  part of the budget (`make test`, `efficiency_noise_scan`). The requirements give no noise level, and the
  targets are met at three and at eight.
- The reference tables set the high-pT half width to 16, so every grid point
  uses the 5-of-6 threshold. The 6-of-6 class is exercised only by
  `high_pt_class_six_of_six`, which loads a half width of 8.
- Late candidates (`late_cand`, counter 23) cannot occur with legal input,
  because the worst case of the candidate drain leaves 7 cycles before S_FIT
  (`cand_drain_worst_case`). Only the duplicate-removal unit testbench
  reaches the rule.
- A link's first word of a newer event ends its older share in every state
  of the block (framing step 2), so a link's hits reach the hit store in
  event order. The hit stores still keep the right hits of two open events
  in slots chosen in any order, and every order check keeps its last lead
  per buffer (design note, "Writes"), which is more than framing now needs.
  The hit-store unit tests `right_two_open`, `home_two_open`,
  `left_two_open` and `disk_right_two_open` still send interleaved shares
  on links 7, 0 to 5, 6 and 14, and no top-level test can.
- A stale share is known by its tag alone. A link that lags so far behind
  that its share's event is neither open, nor in flight, nor among the last
  four framed events opens an event with that share, as a share of a new tag
  would (interface note, "Enable and disable"), and that event can make the
  other links' next event early. `lagging_link_far_behind` holds link 3 back
  by 33 events with tags that recur every 32 events, and 16 of the other
  links' events 34 to 59 are not released (a known failure). Every event
  from the one in which link 3 is back inside its window is released whole,
  and so are events 0 to 33 (`enable_all_tags_seen`).
- The analytic turn-on does not include the r-z view, so
  `turn_on_measured` draws its tracks well inside the r-z windows.
- Verilator 5.052 miscompiles a signed cast of a difference that is packed
  into a struct field (it zero-extends). `wac_rz`, `wac_rphi_cot` and
  `wac_seed_cot` repeat the sign bits by hand to avoid it. Other units were
  checked only by their tests.
- `wac_rphi_stage` has no clean layout on this version, after two attempts
  that failed in global routing (an overflow of 174 at 45 % utilization and
  of 6,734 at 40 %, in hot spots while the layers were about 31 % used).
  The stage now carries four hold bits on each road hit instead of two
  source bits. A third run with 15 % of each layer kept in reserve routed
  globally with no overflow, but was stopped in the second pass of detailed
  routing, because it could not end before this version was landed.
  Version 1.0.2's stage routed clean only after hold repair after
  clock-tree synthesis inserted 13,422 buffers (this version's attempts
  inserted 12,502 and 16,394), and its detailed router took 2 h 49 min and
  16.5 GB with three threads. How many hold buffers the stage needs inside
  the full design, where its inputs come from flops on the same clock tree,
  has not been measured.
- The home edge former reads the geometry row of its link's layer, whatever
  layer a word gives. The ingest drops a home word whose layer differs from
  its link, so this cannot be seen at the ports, but a home edge former alone
  given such a word converts it with the wrong layer's geometry.
- Each unit past 40,000 cells is laid out as one sub-module, so the rest of
  `wac_rz`, `wac_fit`, `wac_seed_gen`, `wac_hit_store`, `wac_rphi` and
  `wac_config` is timed only after synthesis, before placement.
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
- Neither step of `make gate` passes on the whole design. On the
  `make synth` netlist (2,102,398 cells), before `make gate` could run unit
  by unit, both builds stopped at the 8 GB memory limit, Verilator after 64 s
  and Icarus after 78 s, and Icarus also ran out of memory at 18 GB after
  478 s. On the design as shells, units and parts (`GATE_UNITS=wac_top`,
  about 2,027,000 cells once the repeated parts are counted) the Verilator
  build ran out of memory at 20 GB after 163 s, with CI running on two other
  cores. Unit by unit, the reset check passes on all eleven units and the
  top-level test on eight in `make gate`. The `wac_config` model passed only
  after a build that GCC could not finish was completed by hand with
  clang++-14, and its build through `GATE_CLANG` has not been run. The
  `wac_rphi` build ran out of memory at 5.5 GB beside two layouts and was
  stopped after 55 min in the Verilator front end at 5.8 GB to make room for
  the whole-design attempt. `wac_hit_store` has no result, because its build
  was stopped in the Verilator front end at 7.1 GB after 71 min. On
  version 1.0.5 the entry of `wac_rphi` alone (189,865 cells) ran out of the
  two hours of its Verilator build, and the hit store with its ten part
  netlists was stopped after 66 min at 9 GB, when the machine's swap fell
  below 3 GB beside the synthesis. `wac_hit_layer`, whose write path
  changed in that version, was checked at gate level only from X. Of the
  units that this version changes for the ownership rule, the r-phi entry
  and acceptance and the hit store as a whole have no gate-level result.
- A hit-store buffer can still take neighbor writes for up to seven cycles
  after its index strobe, while the bin index is built from counts that are
  already complete. The `hit_writes` proof therefore shows that no write
  lands once the buffer is ready for reads (eight cycles after the strobe),
  not that none lands after the strobe.
- `bank_tables` in `make formal-long` (a bank's tables change only after a
  write to that bank) ran out of its 15 minutes without a verdict, which
  counts as a failure. The property is checked in simulation only.
- The selector's proof and the candidate FIFO's order proof are bounded at
  depth 10. The selector's covers one event of three tracks with a class
  limit of two, from reset to its summary. An event that waits for the
  readout of the one before it is checked only in simulation.
- The cover point `LostNoBuffer` cannot be reached with legal input (see the
  interface note, "Release timing"). It is listed in `dv/tests/known_failures.txt`.
- Branch coverage counts points from time zero, so arms that only the
  random state before the first reset reaches count too. When this was last
  counted, before the seed generator's cot(theta) test, seven arms were hit
  only that way.
- The top-level mutant copies assign zero to X (`--x-assign 0`) and build
  without module inlining and DFG, at -O1, in the file groups of
  `make test`. These are the flags with which the table's verdicts were
  taken, and they let a row that runs alone recompile only the groups its
  module lies in. `make test` and the unit testbench copies run with unique
  X values. `make test` builds the top-level testbench with modules out of
  line (`-fno-inline`) in twelve groups of files, with the hot code at -O1,
  and the unit testbenches compile their generated C++ without
  optimization.
- `.ci/run` on two cores took 43 minutes before the table-port cut and 73
  minutes after it, with layouts and gate-level builds beside it, both
  over the requirements' aim of half an hour. About 40 % of it is
  `make mutants-ci` (22 and 30 minutes), and most of the rest is
  `make test`.
