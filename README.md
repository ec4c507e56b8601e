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
  per layer with flags, start jitter of 8 cycles, two events open at once,
  enable and disable at event boundaries.
- Row merge of staggered rows and edge conversion from per-module geometry
  tables, with phi and z tolerances per layer.
- Phi-sorted hit store in register-file macros, three event buffers, a bin
  index built by prefix sum.
- Seed generator with three seed pairs, a curvature bound without division,
  and an 8-of-32 lane pick.
- r-phi minmax pipeline for two seeds per cycle with two hypotheses per seed
  and the ownership rule across sectors.
- r-z minmax at one candidate per cycle with its own 8-of-32 lane pick, the
  luminous-region window and hit drops that keep the candidate.
- Duplicate removal against a kept list of 32 tracks, compare fields in
  flops, payload in three RAM buffers.
- Linearised, decoupled fit of both views in 18-bit fixed point with a
  weighted chi-square, one track every two cycles, constants by layer mask
  and z region.
- Selector with four pT limits per charge, the eight highest-pT tracks per
  class, and class counts in the header.
- Output at a fixed latency with lost-event handling.
- APB4 registers, seven tables in two banks, saturating counters, and a C
  header in `sw/wac_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, file lists `wac.f` and `wac_macros.f` (simulation models of the macros) |
| `dv/` | reference model, detector model, testbench, unit testbenches, tests, mutant table |
| `doc/` | design note, interface, algorithm, geometry, design review, test plan |
| `syn/` | flow configuration, constraints, elaboration script |
| `sw/` | register header |
| `tools/` | table generator and analytic turn-on, fit accuracy check, mutant script |

## Build and test

The tools are Verilator 5.052, slang, Verible, Yosys with read_slang, Python 3
with NumPy, and the OpenROAD flow with the ASAP7 platform in `$FLOW_HOME`.

| Command | What it does |
|---|---|
| `make test` | generates the tables, runs the unit testbenches and the top-level tests, and the fit accuracy check |
| `make lint` | Verilator -Wall, slang and the Verible format check |
| `make elab` | Yosys elaboration, fails on a latch, loop, undriven or multiply driven net |
| `make mutants-ci` | runs the mutant rows of duplicate removal, the fitter and the seed generator |
| `make mutants` | runs every row of the mutant table `dv/mutants.tsv` |
| `make synth` | synthesis of the full design and the area per unit and macro |
| `make pnr` | place and route (outside CI) |

CI runs `bash .ci/run`, which calls `make lint`, `make elab`, `make test` and
`make mutants-ci`.

## Results

Measured by `make test` (top-level tests in `dv/run_tests.sh`, unit
testbenches in `dv/unit/`). Targets are those of the requirements.

| Quantity | Target | Measured | Where |
|---|---|---|---|
| release latency | exactly 384 cycles after t0 | exactly 384 for every released event of every test | `make test` (every top-level test) |
| event rate | one per 64 cycles at the caps with random stalls | sustained, smallest margin at release 62 cycles | `make test`, `back_to_back_caps` |
| last r-z output to S_FIT | not negative | smallest 40 cycles | `make test`, `tracks_32_on_time` |
| efficiency, all layers hit, above 3 GeV | 99.5 % over 10,000 tracks | 100 % (193 of 193 tracks, smoke size only) | `make test`, `efficiency_smoke` |
| efficiency, one layer missing | 99 % over 10,000 tracks | not measured | |
| analytic turn-on above 3 GeV | measured within 2 sigma per bin | analytic 1.000 in every bin (r-phi only); the measured comparison is not built | `make tables` |
| fitter accuracy | q/pT and z0 within 2 LSB of a least-squares fit | largest difference 0.58 LSB in rho and 0.54 LSB in z0 over 1,173 tracks in 19 masks and 4 regions | `make test`, `fit_accuracy` |
| area | below 0.5 mm2 | not measured (see known issues) | `make synth` |
| RTL against the reference model | bit-exact | 38 of 38 top-level results pass, every beat and every counter compared | `make test` |
| unit testbenches | | seed generator 11 of 11, r-phi 18 of 18, duplicate removal 10 of 10, fitter 8 of 8 | `make test-units` |
| mutants | every row killed, at most two waived | see below | `make mutants`, `make mutants-ci` |

`make lint` (Verilator -Wall, slang, Verible) and `make elab` (Yosys, no
latch, loop, undriven or multiply driven net) pass.

The mutant table `dv/mutants.tsv` holds 54 deliberate test bugs. Rows 1 to 30
were drawn across the first units and run once before. Rows 31 to 54 add
four rows each for duplicate removal, the fitter, the seed generator, the
r-z stage, the selector and the configuration unit, and every one of them
was run once outside CI against its named test.

| Rows | Units | Killed | Waived | Survived |
|---|---|---|---|---|
| 1 to 30 | edge former, event timer, ingest, hit store, bin index, r-phi, output | 21 | 0 | 9 (2, 4, 5, 7, 10, 15, 17, 24, 27) |
| 31 to 42 | duplicate removal, fitter, seed generator | 10 | 2 (31, 35) | 0 |
| 43 to 54 | r-z, selector, configuration | 10 | 0 | 2 (44, 48) |

Rows 4, 5 and 27 (r-phi) were run again against the two-hypothesis unit
testbench and still survive. The other six survivors of rows 1 to 30 were
not run again. Rows 31 and 35 are waived because their lines are in a
simulation-only check and a cover function, which synthesis removes. Rows 44
(a loop bound one past the last lane, whose extra write falls outside the
array) and 48 (a cast to five bits of a five-bit count) look equivalent, but
no equivalence proof was run. `make mutants-ci`, in CI, runs rows 31 to 42,
whose tests are unit testbenches. The other rows need a top-level build each
and run only in `make mutants`, which fails while any row survives.

## Known issues

- The road read takes four consecutive hits from a 128-bin index. An estimate
  of the miss rate at the caps gives 2 to 5 % per layer, against the
  specification's 10^-3, and no test measures it. Eight reads per road would
  meet it. Not changed yet.
- At the caps the 64-step seed budget leaves most anchors unexamined (about
  100 per event in `random_caps_back_end`), and most candidates there end in
  r-z, so that test carries only 6 tracks over 24 events. The back end at
  full load is exercised by `tracks_32_on_time`, which narrows the seeding to
  fit the budget.
- Hits are chosen in r-phi without their z. A noise hit that fits in phi but
  not in z can take a layer, and the r-z stage then drops it, so the track
  keeps one hit fewer (`rz_noise_fits_phi_not_z`). The z window at r-phi
  entry is not built.
- Neighbor hits are converted with this sector's geometry entries, so their
  beam-spot correction is off by up to 23 phi units at layer 0. The edge
  tolerance absorbs it.
- The reference tables set the high-pT half width to 16, so every grid point
  uses the 5-of-6 threshold. The 6-of-6 class is exercised only by
  `high_pt_class_six_of_six`, which loads a half width of 8.
- The worst case of the candidate drain (64 candidates from the last 32 seed
  steps) leaves 7 cycles before S_FIT by the budget in the design note, and
  no test builds it. A candidate that arrives after its event's S_FIT is an
  assertion failure and is lost without a count.
- In the cycle in which arming completes, a tag pushed out of the four-entry
  record by a lower link is missed, so a higher link's word with that tag is
  dropped. This needs traffic that breaks the link contract.
- The efficiency targets over 10,000 tracks, the one-layer-missing target and
  the measured turn-on comparison are not run yet. The analytic turn-on does
  not include the r-z view.
- Verilator 5.052 miscompiles a signed cast of a difference that is packed
  into a struct field (it zero-extends). `wac_rz` repeats the sign bits by
  hand to avoid it. Other units were checked only by their tests.
- Area and timing are not measured. The earlier full synthesis ran out of
  memory because the bin index read its counts at computed indices, which
  elaborates into a wide shifter per bin. The index now reads whole chunks
  and writes through per-entry selects, and a full `make synth` run passed
  the memory-mapping step in about 6 GB, but it had not finished when this
  was written. `make pnr` has not been run.
- `make coverage`, `make formal` and `make model` are not built and fail.
  Every unit now runs at the top level, so they are due.
