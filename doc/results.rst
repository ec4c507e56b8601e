Waconia-TF results
==================

We keep here the longer measurements behind the summary of results, each
with the make target that produced it.

Noise scan
----------

``efficiency_noise_scan`` (``make test``) places five tracks in each event,
with all layers hit, about 2,000 tracks per point.

.. list-table::
   :header-rows: 1

   * - Mean noise clusters per layer
     - Efficiency
     - Events with ``seed_cut``
   * - 3
     - 99.90 % (2,001 of 2,003)
     - 0 of 409
   * - 8
     - 100.00 % (2,001 of 2,001)
     - 1 of 405
   * - 16
     - 83.20 % (1,664 of 2,000)
     - 305 of 406
   * - 32
     - 24.45 % (489 of 2,000)
     - 405 of 405

At 16 and 32 clusters the 64-step seed budget is cut in most events, and the
neighbor anchors, which are walked first, take part of it.

Soak
----

A soak outside ``make test`` on release 1.0 ran the randomized top-level
tests on new seeds (7001 to 7021 and 9001 to 9021, some with
``+EVENTS=200`` or ``+EVENTS=500``), 565 runs with 38,403 events and
7.35 million cycles in all, from the binary that ``dv/run_tests.sh``
builds. It found one track reported by two sectors (seed 7007 of
``no_track_in_two_sectors``, now the test
``no_track_in_two_sectors_overlap``) and a stimulus of
``random_caps_back_end`` that fell below the caps on some seeds, now drawn
again until every home layer reaches them.

After both were fixed a second soak ran 290 runs with 6,480 events and
2.74 million cycles: ``no_track_in_two_sectors``, ``random_caps_back_end`` and
``back_to_back_caps`` on seeds 7001 to 7040, the same three with
``many_tracks_noise`` and ``lowest_pt_crosses_neighbor`` on seeds 7101 to 7130,
and ``no_track_in_two_sectors_overlap_left`` on seeds 7101 to 7120. Every run
passed.

Formal
------

``make formal`` runs every proof in ``dv/formal/`` and prints one line per
proof. Each property is also bound into the top-level Verilator runs. The
test plan gives the sizes and assumptions, and how the timer and output
scheduler proofs together give the fixed latency. The times below are of
one run of the RTL of version 1.0.5 beside a synthesis, a layout and the top-level
tests. ``hit_writes`` assumes no order of the shares on any barrel link.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit
     - Mode and depth
     - Time (s)
   * - ``bank_switch``
     - ``wac_config`` with the ingest's bank register
     - prove, k = 3
     - 5
   * - ``cand_fifo_count``
     - ``wac_cand_fifo``
     - prove, k = 4
     - 2
   * - ``cand_fifo_order``
     - ``wac_cand_fifo``
     - bmc, depth 10
     - 12
   * - ``cand_fifo_reach``
     - ``wac_cand_fifo``
     - cover, depth 10
     - 1
   * - ``event_timer``
     - ``wac_event_timer``
     - prove, k = 3
     - 51
   * - ``hit_buffers``
     - ``wac_bin_index``
     - prove, k = 3
     - 2
   * - ``hit_writes``
     - ``wac_hit_layer``
     - prove, k = 10
     - 235
   * - ``minmax_lane``
     - ``wac_minmax_lane`` at 4 bits, and a walk of any length
     - prove, k = 3
     - 1
   * - ``out_sched``
     - ``wac_out_sched``
     - prove, k = 4
     - 10
   * - ``select_order``
     - ``wac_select``, 3 tracks, class limit 2
     - bmc, depth 10
     - 12
   * - ``select_reach``
     - ``wac_select``, 3 tracks, class limit 2
     - cover, depth 10
     - 2

``make formal-long`` holds two slower proofs outside CI. ``event_order`` (the
timer's event order and hit-store buffer hand-out) passed at k = 3 in 592 s
before the cot(theta) lane pick moved into a package function.
``bank_tables`` (a bank's tables change only after a write to that bank) ran
out of its 15 minutes without a verdict, which counts as a failure, so that
property is checked only in simulation.

Area and timing
---------------

Version 1.0.5, with the endcap disk front end and the ownership test over
the neighbor's whole layer-5 list, was synthesized as a whole with the
committed configuration and constraints (``make synth``, 3 h 53 min here
with CI and gate-level builds running, at most 10.8 GB). Timing is OpenSTA
on the synthesized netlist at the slow corner, data pins only, before
placement (``syn/sta_synth.tcl``), and a path is listed under the unit of
its end point. Area is the synthesis cell area, macros included. Cells
count the standard cells and macros of the unit. The run was made at the
commit that set the version. One later commit splits a function of
``wac_rphi_accept.sv`` into two lines with the same logic, and the others
change documents and tests only.

.. list-table::
   :header-rows: 1

   * - Unit
     - Area (um2)
     - Cells
     - Macros
     - Worst slack (ps)
     - Worst path
   * - ``wac_hit_store``
     - 188,575
     - 1,312,666
     - 144 fakeregfile_64x64
     - 81.6
     - right slot of a disk end to its live bit
   * - ``wac_rphi``
     - 139,984
     - 975,335
     - 12 fakeregfile_64x64
     - 403.6
     - cot(theta) pick at entry
   * - ``wac_config``
     - 92,470
     - 646,219
     - 14 fakeram7_256x32
     - 461.3
     - APB address to the disk r-phi table
   * - ``wac_seed_gen``
     - 24,128
     - 197,061
     -
     - 471.3
     - engine A item read to the left-drop flags
   * - ``wac_fit``
     - 11,877
     - 106,317
     -
     - 122.9
     - ``token_q`` to the parameter stage
   * - ``wac_rz``
     - 8,612
     - 61,768
     -
     - 687.7
     -
   * - ``wac_ingest``
     - 5,239
     - 38,637
     -
     - 119.9
     - input word to the event timer's buffer
   * - ``wac_dedupe``
     - 3,681
     - 17,263
     - 4 fakeregfile_128x64
     - 666.0
     -
   * - ``wac_out_sched``
     - 2,308
     - 8,892
     - 4 fakeregfile_128x64
     - 609.8
     -
   * - 15 x ``wac_edge_former``
     - 16,684
     - 135,863
     -
     - 801.6
     -
   * - ``wac_select``
     - 1,646
     - 8,743
     - 2 fakeregfile_64x64
     - 633.4
     -
   * - ``wac_top`` (counter increments)
     - 455
     - 3,002
     -
     - 598.0
     -
   * - ports
     -
     -
     -
     - 274.2
     - APB address to read data
   * - total
     - 495,660
     - 3,511,766
     - 172
     - 81.6 (no negative slack)
     -

Macros: 158 fakeregfile_64x64 (36,233 um2), 8 fakeregfile_128x64
(2,202 um2) and 14 fakeram7_256x32 (4,816 um2). Every unit meets the clock.
Against version 1.0.3 (475,148 um2) the hit store grew by 15,218 um2 (the
list copy of store 5, the lead copies of stores 0 and 1, the right-neighbor
slots and the per-event order checks), the r-phi unit by 3,357 um2 (the
ownership test), the edge formers by 1,117 um2 and the ingest by 883 um2.
The order-error count, which missed by 53.3 ps on version 1.0.3, now takes
registered drop bits and meets.

Versions 1.0.6 and 1.0.7 change only the ingest, and the whole design was
not synthesized again, so the table above is of version 1.0.5. Version 1.0.7
frames events while the block is disabled and has no arming record.
``make synth-unit UNIT=wac_ingest`` on it gives 4,030.2 um2 in 27,439 cells,
with a worst slack of 55.1 ps from a port word to the event timer's buffer
(the ingest's own logic 80.0 ps, the framer 111.1 ps). The step 1 lookup is
formed a cycle ahead from the port words, and the slots' live and wait
states are registers: with the lookup in the framing cycle the worst slack
was -31.8 ps, and with only the lookup moved -79.0 ps. Version 1.0.6, with
its arming record of 256 tags, took 5,270.0 um2 in 38,892 cells (38.0 ps),
and inside the whole-design run of version 1.0.5 the ingest took 5,239 um2.

Version 1.0.8 changes the units of the ownership rule. Its whole-design
``make synth`` ran beside the layouts, tests and mutant runs of the same
work, from the commit that landed its RTL, and was still in technology
mapping after seven hours, at the r-phi stages, when the version was
landed, so this version has no total. ``make synth-unit`` gives:

.. list-table::
   :header-rows: 1

   * - Unit
     - Area (um2)
     - Cells
     - Worst slack (ps)
     - Inside the version 1.0.5 run (um2)
   * - ``wac_seed_gen``
     - 24,249.0
     - 197,076
     - 384.2
     - 24,128
   * - ``wac_rz``
     - 8,625.9
     - 61,595
     - 395.6
     - 8,612
   * - ``wac_dedupe`` with 4 macros
     - 4,450.9
     - 22,284
     - 326.7
     - 3,681
   * - 15 x ``wac_edge_former`` (6 home at 1,139.0, left 1,899.1, right
       1,909.9, 5 disk home at 840.6, disk left 1,439.3, disk right 1,412.9)
     - 17,698.2
     - 142,245
     - 618.2 (home)
     - 16,684
   * - ``wac_hit_sure`` (one per store)
     - 108.7
     - 883
     - 767.3
     -
   * - ``wac_hit_lead`` (stores 0 and 1)
     - 359.6
     - 2,702
     - 455.6
     -
   * - ``wac_seed_held`` (inside each seed engine's form stage)
     - 94.6
     - 781
     - 796.4
     -

The r-phi unit and the hit store are too large for ``make synth-unit`` here,
so the area that the ownership test of r-phi and the list copy of store 5
gave back is not known.

Place and route
---------------

The whole design is far past 40,000 cells, so ``make pnr`` lays it out unit
by unit. Every unit is a run of the stock OpenROAD flow of its own in
``$(BUILD)/pnr_<unit>``, with ``syn/config.mk``, ``syn/constraint.sdc`` and the
unit's own macros, from synthesis through detailed routing and the final
report. ``syn/sta_corners.tcl`` then reads the final database with its
extracted parasitics, counts the routed and unrouted nets, and reports the
worst setup and hold slack at WC and at BC. ``syn/pnr_report.py`` prints one
row per unit and fails on a missing report or figure, an unrouted net, a
router DRC violation or a negative slack. ``make pnr PNR_UNITS=wac_select``
reruns one unit.

The ports of a unit are timed against the input and output delays of the
top (30 % of the period as maximum and 5 % as minimum), which assumes that
the logic on the far side of every unit port fits in the rest of the cycle.

``make synth-unit`` gives 8,596 cells for ``wac_select``, 8,488 for
``wac_out_sched``, 16,397 for ``wac_dedupe``, 6,539 for the home-link
``wac_edge_former``, 39,068 for ``wac_ingest``, 19,964 for ``wac_rphi_own``
and 9,547 for ``wac_hit_own`` at ``Layer`` 5, so these run at full size. The
last two are sub-modules of ``wac_rphi`` and ``wac_hit_store`` that the
representative parts below do not hold.
The neighbor formers (17,956 cells) and the disk formers were not laid out
and have synthesis figures only. A unit past 40,000 cells runs as one
representative sub-module, named in the Makefile (``PNR_TOP_<unit>``, with
``PNR_PARAMS_<unit>`` for its parameters).

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells in ``make synth-unit``
     - Sub-module
   * - ``wac_rz``
     - 61,751
     - ``wac_rz_step`` with ``Step`` 2, one of six layer steps
   * - ``wac_fit``
     - 106,003
     - ``wac_fit_mac``, the multiply-accumulate (26,334 of the cells)
   * - ``wac_seed_gen``
     - 193,625
     - ``wac_seed_cot``, one of three cot(theta) tests (32,840 of the cells),
       which no longer has parameters, because its pair's two r-z rows come in
       as ports
   * - ``wac_hit_store``
     - not synthesized alone
     - ``wac_hit_copy`` at its defaults, one of 17 read copies, with its eight
       macros
   * - ``wac_rphi``
     - not synthesized alone
     - ``wac_rphi_stage`` with ``Layer`` 2 and ``NumHyp`` 1, one of six layer
       stages at one hypothesis of two. The first attempt with the cut ports
       below was at both hypotheses (46,005 cells before the table-port cut)
   * - ``wac_config``
     - 172,952
     - ``wac_ram_1rw`` with ``Depth`` 176 and ``Width`` 192, the fit-constant
       RAM of one bank with its six macros. The flop tables of both banks
       (``wac_config_tables``, 164,915 cells) are one module without
       parameters, and have not been laid out

Several settings depart from ``syn/config.mk``, each with its reason in the
Makefile (``PNR_FLOW_<unit>``):

- The sub-modules that read a table used to take both banks of the whole
  table as ports, and their layouts stopped in pin placement or in detailed
  routing. Each now receives only the rows it reads (design note, "Table
  reads"): ``wac_rz_step`` at ``Step`` 2 has 2,720 port bits instead of 6,816,
  the home ``wac_edge_former`` 1,169 instead of 9,961, ``wac_rphi_stage`` 1,024
  table bits instead of 6,144 and ``wac_seed_cot`` 2,048 instead of 6,144. The
  other die and pin settings of the old ports are gone. ``wac_rz_step`` still
  has more pins than the default die's 192 um of edge can take two tracks
  apart, so it runs on a 72 um square.
- ``wac_hit_copy`` takes its write port straight to the write pins of its
  eight macros, which need 50 ps of hold, while the clock reaches the macros
  after about 180 ps. Hold repair needs 3,417 buffers, more than the
  resizer's default limit of 20 % of the instances, so the run repairs after
  clock-tree synthesis with a limit of 100 % (``syn/cts_repair.tcl``). In the
  hit store the write port is driven by the bank select of ``wac_hit_layer``
  from flops on the same clock tree, so these buffers overstate what the
  full design needs. The edge former and the r-phi stage use the same
  repair, the stage because its inputs needed 13,652 hold buffers.
- ``wac_ingest`` with the arming record of 256 tags first stopped in
  clock-tree synthesis, where hold repair reached the default limit after
  8,608 buffers. With the wider allowance of ``syn/cts_repair.tcl`` it passed
  clock-tree synthesis, and global routing at 45 % utilization ended with an
  overflow of 150 in a few spots of M2 to M7. At 35 % it routed clean, and
  so did version 1.0.6, with the per-link end of the record, in its first
  run. Version 1.0.7, without the record, keeps the same settings.
  Its first run routed with no DRC violation but missed setup at WC by
  6.0 ps on a path from a port word through the opener into a framer slot.
  The second run started again from that run's clock-tree result, with a
  setup margin of 20 ps in timing repair, and routed clean.
- ``wac_hit_own`` has 3,486 pins, which need a die perimeter of 335 um, so it
  runs on a 90 um square.
- ``wac_dedupe`` repairs hold with a margin of 20 ps, because its payload
  RAM's write pins missed hold at BC by 5.9 ps without one. The macro models
  keep the same hold time at both corners while the flops are faster at BC.
- The six macros of ``wac_ram_1rw`` do not fit in a row in a core of 45 %
  utilization, so it runs at 30 %.
- ``wac_seed_cot`` runs at 25 % utilization, because at 45 % its attempt
  with the cut ports left 10,685 violations after the first pass of the
  detailed router. At 25 % the first pass left 12,986, so the violations do
  not come from the cell density. Both earlier attempts were stopped in
  detailed routing to free memory. The third, alone on the machine with
  five router threads, ran to its end: 12,986, 2,919, 2,253, 40, 5, 5 and
  then no violations after seven passes, in 36 min of detailed routing at a
  peak of 14.6 GB. So the first pass's count only said that the router had
  work left.

The figures below were measured by ``make pnr`` on two to four cores with
other jobs running. The four sub-modules with cut ports were laid out from
the commit of their own cut, and the others before the table-port cut. In
every case the RTL of the module laid out and of its packages is the same as
after the table-port cut, except for the r-z step constants in ``wac_pkg``,
which only ``wac_rz_step`` reads and which its own run had. Later the r-z
step constants became package functions and two unused package constants
were removed, which no layout has seen. The second attempt of
``wac_rphi_stage`` was laid out from the commit that set one hypothesis. Its
detailed router was stopped twice, once by hand in its second pass and once
by the kernel for memory in its fourth pass with 464 violations left, and
each time the flow was restarted from the global route. The third start
routed clean in eight passes (7,823, 1,036 and 573 violations after the
first three). Its runtime counts every step once, with the detailed route
of that start. The first attempt
of ``wac_dedupe`` routed clean but missed hold at BC by 5.9 ps (WC
160.1 / 37.3 ps, BC 845.1 / -5.9 ps). Its second attempt resumed from that
placement with the margin, and ``syn/pnr_report.py`` could not read its
synthesis log, which an aborted restart had overwritten, so its row was read
from the same reports by hand and its runtime leaves out synthesis. Cells are the
standard cells after layout, with taps, ties and buffers and without
fillers. Runtime is the sum of the flow's steps.

.. list-table::
   :header-rows: 1

   * - Unit
     - Run
     - Cells
     - Macros
     - Routed nets
     - DRC
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - Runtime
   * - ``wac_select``
     - full size
     - 10,117
     - 2
     - 9,960 (0 unrouted)
     - 0
     - 247.8 / 10.7
     - 830.6 / 14.5
     - 77 min
   * - ``wac_out_sched``
     - full size
     - 11,086
     - 4
     - 11,002 (0 unrouted)
     - 0
     - 120.8 / 21.1
     - 514.7 / 22.5
     - 66 min
   * - ``wac_ingest``
     - full size, version 1.0.7, at 35 % utilization, first run
     - 41,333
     - 0
     - 40,541 (0 unrouted)
     - 0
     - -6.0 / 41.9
     - 560.3 / 14.1
     - 164 min beside CI
   * - ``wac_ingest``
     - full size, version 1.0.7, second run from the first run's clock tree, setup margin 20 ps
     - 41,380
     - 0
     - 40,588 (0 unrouted)
     - 0
     - 10.7 / 44.0
     - 561.6 / 17.1
     - 105 min of flow steps, those before global routing from the first run
   * - ``wac_ingest``
     - full size, version 1.0.6, at 35 % utilization
     - 54,225
     - 0
     - 53,172 (0 unrouted)
     - 0
     - 9.7 / 47.0
     - 496.2 / 20.4
     - 88 min
   * - ``wac_rphi_own``
     - full size, the ownership test of one r-phi entry
     - 21,874
     - 0
     - 22,654 (0 unrouted)
     - 0
     - 255.6 / 29.8
     - 852.1 / 27.7
     - 44 min
   * - ``wac_hit_own``
     - full size, the layer-5 list copy (``Layer`` 5, ``BufDepth`` 21) on a
       90 um die
     - 15,217
     - 0
     - 14,511 (0 unrouted)
     - 0
     - 620.0 / 33.0
     - 1,004.0 / 38.6
     - 38 min
   * - ``wac_dedupe``
     - full size, second attempt with a hold margin of 20 ps
     - 20,073
     - 4
     - 19,553 (0 unrouted)
     - 0
     - 158.3 / 59.3
     - 828.1 / 1.8
     - 70 min without synthesis
   * - ``wac_edge_former``
     - full size, home link, with the row merge within one event
     - 8,602
     - 0
     - 9,189 (0 unrouted)
     - 0
     - 689.0 / 19.5
     - 1,040.3 / 29.2
     - 16 min
   * - ``wac_rz``
     - ``wac_rz_step`` with the cut ports, second attempt, on a 72 um die. The
       first, on the default die, stopped in pin placement
     - 10,483
     - 0
     - 12,017 (0 unrouted)
     - 0
     - 102.9 / 6.7
     - 751.5 / 41.9
     - 78 min
   * - ``wac_fit``
     - ``wac_fit_mac``
     - 31,774
     - 0
     - 30,959 (0 unrouted)
     - 0
     - 15.9 / 48.1
     - 725.8 / 36.9
     - 87 min
   * - ``wac_seed_gen``
     - ``wac_seed_cot`` with the cut ports, first attempt on the default die
       (45 %), stopped by hand in the second pass of detailed routing at
       10.4 GB with 10,685 violations left by the first pass
     -
     - 0
     -
     -
     - 363.4 / not negative, after global routing
     -
     -
   * - ``wac_seed_gen``
     - ``wac_seed_cot`` with the cut ports, second attempt at 25 %
       utilization (a core of 15,506 um2), stopped by hand at the start of
       the second pass of detailed routing, after 61 min and 12.5 GB, with
       12,986 violations left by the first pass
     -
     - 0
     -
     -
     - 291.2 / 11.8, after global routing (366 mm of wire)
     -
     -
   * - ``wac_seed_gen``
     - ``wac_seed_cot`` with the cut ports, third attempt at 25 %
       utilization (design area 4,298 um2 at 28 %, 310 mm of wire), run to
       its end on version 1.0.2
     - 38,819
     - 0
     - 39,136 (0 unrouted)
     - 0
     - 265.2 / 22.3
     - 853.3 / 34.8
     - 48 min
   * - ``wac_hit_store``
     - ``wac_hit_copy``, second attempt
     - 9,715
     - 8
     - 10,191 (0 unrouted)
     - 0
     - 810.9 / 36.6
     - 1,079.1 / 5.6
     - 78 min
   * - ``wac_rphi``
     - ``wac_rphi_stage`` at two hypotheses with the cut ports, first attempt
       on the default die, stopped by hand at 60 % of the second pass of
       detailed routing, at 16.9 GB with 10,824 violations
     -
     - 0
     -
     -
     - no setup violation after clock-tree synthesis
     -
     -
   * - ``wac_rphi``
     - ``wac_rphi_stage`` at two hypotheses on version 1.0.2, three router
       threads. Killed for memory at 15.6 GB at 90 % of the first pass of
       detailed routing, restarted from the global route, and stopped after
       the first pass with 20,166 violations (47 min, 15.0 GB) to free the
       machine for CI
     -
     - 0
     -
     -
     -
     -
     -
   * - ``wac_rphi``
     - ``wac_rphi_stage`` at two hypotheses on version 1.0.2, three router
       threads, restarted once more from the global route of the attempt
       above and run alone to its end. Hold repair after clock-tree
       synthesis inserted 13,422 buffers. The detailed router took five
       passes (20,166, 3,725, 2,841, 147 and 0 violations), 2 h 49 min and
       16.5 GB at peak
     - 62,407
     - 0
     - 62,628 (0 unrouted)
     - 0
     - 163.2 / 37.2
     - 753.2 / 13.4
     - 193 min
   * - ``wac_rphi``
     - ``wac_rphi_stage`` at one hypothesis with the cut ports, second
       attempt, on the default die. Hold repair after clock-tree synthesis
       inserted 4,790 buffers
     - 32,841
     - 0
     - 33,186 (0 unrouted)
     - 0
     - 213.7 / 46.4
     - 799.1 / 16.6
     - 81 min
   * - ``wac_config``
     - ``wac_ram_1rw``
     - 1,473
     - 6
     - 1,036 (0 unrouted)
     - 0
     - 905.6 / 6.2
     - 977.8 / 20.1
     - 8 min

Version 1.0.8 changes the home edge former, duplicate removal, the r-phi
entry, acceptance and stages, the hit store (``wac_hit_sure`` and
``wac_hit_lead`` in place of ``wac_hit_own``) and the seed generator (the
neighbor walks and ``wac_seed_held``). We laid out again the home edge
former, duplicate removal and the r-phi stage, and the two new small
sub-modules ``wac_hit_sure`` and ``wac_seed_held`` alone, because the
representative parts of their units (``wac_hit_copy`` and ``wac_seed_cot``)
hold neither and did not change. Neither did ``wac_rz_step``,
``wac_fit_mac`` and ``wac_ram_1rw``. ``wac_hit_lead`` (2,702 cells in
``make synth-unit``), the r-phi entry and acceptance and the rest of the
seed generator have not been laid out. The runs shared the machine with the
whole-design synthesis, the test runs of the same work and each other.

.. list-table::
   :header-rows: 1

   * - Unit
     - Run
     - Cells
     - Macros
     - Routed nets
     - DRC
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - Runtime
   * - ``wac_edge_former``
     - full size, home link, one thread
     - 10,229
     - 0
     - 10,775 (0 unrouted)
     - 0
     - 642.0 / 16.6
     - 1,036.2 / 29.1
     - 77 min
   * - ``wac_hit_sure``
     - full size, one thread
     - 1,079
     - 0
     - 1,003 (0 unrouted)
     - 0
     - 695.9 / 16.2
     - 1,040.3 / 42.1
     - 17 min
   * - ``wac_seed_held``
     - full size, one thread
     - 1,045
     - 0
     - 1,127 (0 unrouted)
     - 0
     - 832.6 / 69.0
     - 1,096.9 / 50.8
     - 7 min
   * - ``wac_rphi``
     - ``wac_rphi_stage`` at two hypotheses, first attempt, 45 %
       utilization. Hold repair after clock-tree synthesis inserted 12,502
       buffers. Global routing ended with an overflow of 174 (M2 to M7)
     -
     - 0
     -
     -
     -
     -
     - 90 min to the failed global route
   * - ``wac_rphi``
     - ``wac_rphi_stage``, second attempt at 40 % utilization. Hold repair
       inserted 16,394 buffers. Global routing ended with an overflow of
       6,734, in hot spots while the layers were 31 % used
     -
     - 0
     -
     -
     -
     -
     -
   * - ``wac_rphi``
     - ``wac_rphi_stage``, third attempt, from the first attempt's clock-tree
       result with 15 % of each layer kept in reserve in global routing
       (``syn/grt_relax.tcl``). Global routing ended with no overflow in
       29 min, and the detailed router left 26,129 violations after its
       first pass. It was stopped in its second pass, because it could not
       end before the version was landed
     -
     - 0
     -
     -
     -
     -
     -
   * - ``wac_dedupe``
     - full size, first run, one thread. Stopped by hand in its detailed
       router's third pass (4,768 violations) to free memory for the r-phi
       stage
     -
     - 4
     -
     -
     -
     -
     -
   * - ``wac_dedupe``
     - full size, second run from the first run's global route, two
       threads. In the second pass of detailed routing (4,768 violations)
       when the version was landed
     -
     - 4
     -
     -
     -
     -
     -

Gate-level simulation
---------------------

``make gate`` simulates the netlist that ``make synth`` writes (``1_2_yosys.v``,
or the file given as ``GATE_NETLIST``) with the ASAP7 cell models of the
platform and the macro models in ``rtl/macros/``. The specify blocks of the
cells are ignored, so both steps run without delays and check no timing.
Each step prints one PASS or FAIL line after its build and run times and
peak memory. A missing netlist, tool or cell model is a FAIL. Every tool
runs under a limit of 8 GB of virtual memory (``GATE_MEMORY_GB``) and two
hours (``GATE_TIMEOUT``), and ``GATE_STEPS`` can name one step alone.

- ``gate_top`` builds the top-level testbench in Verilator with the netlist in
  place of the RTL, starts it from random state as ``make test`` does, and runs
  ``smoke_single_track``. Its eight events of one track each pass the whole
  chain from the links through the fitter and selector to the output, and
  every beat and counter is compared with the reference model.
- ``gate_reset_x`` runs ``dv/gate/wac_gate_reset_tb.sv`` in Icarus, where every
  flop and RAM word starts at X. The inputs are idle, ``rst_ni`` is low for 4
  cycles, and for 16 cycles after it rises ``link_tready_o``, ``out_tvalid_o``,
  ``out_tlast_o``, ``pready_o`` and ``pslverr_o`` must be 0 or 1 at every clock
  edge. Then ``ID`` must read 0x5741_0100 with PSLVERR low. The step needs
  Icarus 13, because Icarus 12 leaves the delayed nets of the cells' timing
  checks undriven when it skips the specify blocks, and then no flop resets.

The testbench reaches into the DUT, and the define ``WAC_GATE`` leaves every
such place out of the gate-level build. The gate-level run therefore does
not check:

- the margin from the last r-z output to S_FIT, which ``smoke_single_track``
  does not use,
- the cover probes and the lost-counter preload of the cover tests,
- the properties that ``dv/formal/`` binds into the units and ``wac_top``.

``make gate GATE_UNITS="wac_select wac_rz"`` runs both steps on the netlists
of ``make synth-unit`` instead, one unit at a time in ``$(BUILD)/gate/<unit>``,
and prints one PASS or FAIL line per unit and step. A name with a slash is
taken as the path of a netlist.

- ``gate_top`` puts the unit's netlist in place of its RTL inside the RTL
  design. The eight edge formers need three netlists, because ``Source``
  changes the logic. The left and right ones are written by
  `DESIGN_NAME=wac_edge_former VERILOG_TOP_PARAMS='Source wac_pkg::SrcLeft'
  bash syn/run_flow.sh synth $(BUILD)/flow_wac_edge_former_left` (and
  ``SrcRight``), and ``dv/gate/wac_gate_edge_former.sv`` gives each instance the
  netlist of its ``Source``.
- ``wac_hit_store`` and ``wac_rphi`` are too large to synthesize alone here.
  They keep their own RTL around netlists of their sub-modules, one per
  parameter set (``GATE_PARTS_<unit>`` in the Makefile, each written by
  ``make synth-unit`` with its ``PARAMS``). A wrapper in ``dv/gate/`` with the
  sub-module's name picks the netlist by the instance's parameters and stops
  the build for any other.
- ``gate_reset_x`` checks the unit's netlist alone, because Icarus 13 does not
  read the RTL of every unit. The inputs are idle, and the outputs checked are
  the valid, ready, strobe and counter outputs that the unit's RTL asserts to
  be known. For the hit store and the r-phi unit, whose RTL Icarus cannot
  read, the section holds the sub-module netlists alone, and the r-phi
  stages get X on their valid inputs during reset, because an idle pipeline
  would be empty before reset ends. With reset never asserted the check
  fails, as it should.

Without inlining every cell becomes a member of its module's C++ class, and
GCC's time grows much faster than the member count. The flop tables of
``wac_config`` are one module of 164,915 cells, whose class GCC did not parse
in 300 s, while clang++-14 parsed it in 5.2 s. ``GATE_CLANG`` names a clang++
that compiles the model instead, with the coroutine and precompiled-header
flags that Verilator was configured with for GCC replaced.

Verilator updates the outputs of the platform's flip-flop primitives before
an RTL flop or macro model on the same clock edge has sampled them. With
those models ``wac_select`` failed, every track carrying the previous event's
payload, so the Verilator build uses the nonblocking flip-flop models of
``dv/gate/wac_gate_flops.sv``, and a netlist with any other sequential cell
fails the step. Icarus uses the platform's models.

On version 1.0.4, with the arming record and the row merge, ``wac_ingest``
(39,068 cells) and the home, neighbor and disk edge formers (6,969, 18,311,
18,204, 5,876, 12,799 and 12,879 cells) were synthesized again with
``make synth-unit``, and ``make gate GATE_UNITS="wac_ingest
wac_edge_former"`` passed both steps for both units. The rows of these two
units below are of the earlier runs.

On version 1.0.7 ``wac_ingest`` (27,439 cells) was synthesized again with
``make synth-unit``, and ``make gate GATE_UNITS=wac_ingest`` passed both
steps: ``smoke_single_track`` with the netlist in place of the RTL (build
360 s, run 39 s) and the reset check from X in Icarus (build 6 s, run 5 s).
Version 1.0.6 passed the same two steps with its own netlist.

On version 1.0.5 the changed sub-modules of ``wac_rphi`` and
``wac_hit_store`` were synthesized with ``make synth-unit`` and given to
``dv/gate/run_gate.sh`` as parts of their unit (``unit=netlist,...``), the
rest of the unit staying RTL:

.. list-table::
   :header-rows: 1

   * - Netlists
     - Cells
     - ``gate_top``
     - ``gate_reset_x``
   * - ``wac_rphi_own`` in ``wac_rphi``
     - 19,964
     - pass, build 331 s, 2,134 MB
     - not run alone, covered by the entry below
   * - ``wac_rphi_entry`` with its ownership test
     - 189,865
     - fail, the Verilator build ran out of its 7,200 s
     - pass, build 59 s, run 26 s
   * - ``wac_hit_own`` at ``Layer`` 0, 1 and 5 in ``wac_hit_store``
     - 5,620, 5,583 and 9,547
     - pass, build 611 s, 1,889 MB
     - pass at ``Layer`` 5 (the lead copies hold no control state)
   * - six ``wac_hit_layer`` and four ``wac_hit_copy`` parts
     - 71,622 to 171,893 per layer
     - no result, the build was stopped after 3,972 s at 9,006 MB when swap
       ran low beside the synthesis
     - pass, build 166 s at 9,714 MB, run 73 s

The reset testbench has sections of its own for the entry and the list copy
(``WAC_GATE_RPHI_ENTRY``, ``WAC_GATE_HIT_OWN``), named as a unit alone.

The unit runs below were made with the machine heavily loaded, so build
times are long. Synthesis is ``make synth-unit``, with its time and peak
memory. The netlists of ``wac_edge_former``, ``wac_seed_gen`` and the r-phi
stages are of the RTL after the table-port cut. The others are of trees
before it whose RTL of the unit is the same, except ``wac_rz``, which was
synthesized before its lane pick moved into a package function and before
its table-port cut. A miter in SymbiYosys proved the first change
equivalent, and a flat netlist does not see the second. The runs of ``wac_select``, ``wac_out_sched``,
``wac_dedupe``, ``wac_ingest``, ``wac_rz`` and ``wac_config`` were made before
the table-port cut.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Synthesis
     - ``gate_top`` (build s / run s / peak MB)
     - ``gate_reset_x`` (build s / run s / peak MB)
   * - ``wac_select``
     - 8,594 and 2 macros
     - 0:54, 304 MB
     - pass, 872 / 26.3 / 1,045
     - pass, 4.3 / 3.3 / 110
   * - ``wac_out_sched``
     - 8,484 and 4 macros
     - 2:04, 304 MB
     - pass, 885 / 27.3 / 1,034
     - pass, 4.2 / 3.1 / 120
   * - ``wac_dedupe``
     - 16,393 and 4 macros
     - 4:29, 323 MB
     - pass, 846 / 19.9 / 1,085
     - pass, 5.1 / 5.1 / 191
   * - ``wac_ingest``
     - 18,095
     - 5:35, 329 MB
     - pass, 850 / 19.8 / 986
     - pass, 6.7 / 6.1 / 248
   * - ``wac_edge_former`` (home, left, right)
     - 6,539, 17,956 and 17,953
     - 40 s, 63 s and 65 s, at most 333 MB
     - pass, 554 / 16.6 / 2,060
     - pass, 6.8 / 4.3 / 444
   * - ``wac_rz``
     - 61,751
     - 17:43, 463 MB
     - pass, 1,308 / 23.5 / 2,061
     - pass, 39.3 / 37.7 / 708
   * - ``wac_fit``
     - 106,003
     - 39:03, 534 MB
     - pass, 1,359 / 30.9 / 2,998
     - pass, 16.8 / 11.7 / 1,064
   * - ``wac_seed_gen``
     - 194,382
     - 21:01, 1,815 MB
     - pass with ``GATE_CLANG=clang++-14``, 1,792 / 27.0 / 5,304. The first
       attempt, with GCC at two jobs, was still compiling after 45 min
     - pass, 22.2 / 15.5 / 2,013
   * - ``wac_config``
     - 172,952 and 12 macros
     - 15:46, 728 MB
     - fail in ``make gate``. Both attempts with GCC were killed by the kernel
       for memory in the C++ compile, the second after 3,587 s at 4,280 MB,
       while GCC had spent 20 min on the precompiled header. The test passed,
       183 s at 70 MB, on a model that the second attempt's Verilator output
       gave when compiled by hand with clang++-14 (most files at -O0). Its
       build through ``GATE_CLANG`` has not been run
     - pass, 82.0 / 14.1 / 1,703
   * - ``wac_rphi``, six stage netlists (``Layer`` 0 to 5, ``NumHyp`` 2)
     - 281,110 (46,339 to 47,604 each)
     - 4:13 to 4:44 each, 396 MB
     - fail, the build was killed by the kernel after 2,624 s at 5,519 MB, when
       two layouts held the rest of the memory. A second build, with
       ``GATE_CLANG=clang++-14``, was stopped after 55 min in the Verilator
       front end at 5.8 GB to make room for the whole-design attempt
     - pass, 30.2 / 31.5 / 3,035
   * - ``wac_hit_store``, eight part netlists (two read copies, six layers)
     - 342,495 and 136 macros
     - 0:54 to 1:03 per copy, 13:44 to 24:30 per layer, at most 395 MB
     - no result. A build of the shell netlist around the eight parts was
       stopped in the Verilator front end at 7.1 GB after 71 min
     - pass, 120.7 / 28.9 / 2,895

``make synth-shell UNIT=wac_top`` (and ``wac_hit_store``, ``wac_rphi``)
writes a shell netlist, the logic of a module outside its units or parts,
with those black-boxed and their parameters kept. The eight edge formers and
the reset synchronizer are in the top-level shell, because a black box takes
the ports of its default parameters. ``make gate GATE_UNITS=wac_top`` then
takes the whole design as its three shells, the other units and the parts
(``GATE_PARTS_wac_top``), and reads only the packages of ``rtl/``. That set
holds 25 netlists with 1,687,594 cells and 50 macros, about 2,027,000 cells
and 170 macros once the repeated parts are counted.

.. list-table::
   :header-rows: 1

   * - Shell
     - Cells
     - Synthesis
     - ``gate_top`` with the rest in RTL (build s / run s / peak MB)
   * - ``wac_top``
     - 72,985
     - 4:37, 392 MB
     - pass, 477 / 12 / 2,389
   * - ``wac_hit_store``
     - 94,898
     - 6:03, 393 MB
     - no result (see ``wac_hit_store`` above)
   * - ``wac_rphi``
     - 368,260 and 12 macros
     - 33:28, 2,240 MB
     - fail, with its six stage netlists (about 650,000 cells) the Verilator
       front end reached the 8 GB limit after 64 s

The first three runs of the full netlist below were made before the
Verilator build took the nonblocking flip-flop models, so they used the
platform's models. The last takes the whole design as shells, units and parts,
and ran with ``.ci/run`` on two other cores.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Cells
     - Step
     - Result
     - Build (s)
     - Run (s)
     - Peak memory (MB)
   * - ``wac_top``
     - 2,102,398 and 170 macros
     - ``gate_top``
     - fail, out of memory in the build
     - 64
     -
     - 8,122
   * - ``wac_top``
     - 2,102,398 and 170 macros
     - ``gate_reset_x``
     - fail, out of memory in the build
     - 78
     -
     - 8,189
   * - ``wac_top``
     - 2,102,398 and 170 macros
     - ``gate_reset_x`` with ``GATE_MEMORY_GB=18``
     - fail, out of memory in the build (``std::bad_alloc`` in ``iverilog``)
     - 478
     -
     - 18,414
   * - shells, units and parts (``GATE_UNITS=wac_top``)
     - 1,687,594 and 50 macros in 25 netlists
     - ``gate_top`` with ``GATE_MEMORY_GB=20`` and ``GATE_CLANG=clang++-14``
     - fail, out of memory in the Verilator front end (``std::bad_alloc``)
     - 163
     -
     - 20,409

The ``wac_top`` netlist is that of the ``make synth`` run in Area and timing,
which took about 3.5 h to write it with other jobs running.

On version 1.0.8 the units that the ownership rule changes were
synthesized again with ``make synth-unit``, except ``wac_rphi`` and
``wac_hit_store``, which are too large, and ``make gate`` ran on them with
the netlist of ``wac_hit_sure`` standing for the hit store's change. The
reset testbench has no section for ``wac_hit_sure``, whose outputs are data
bits without a reset. The r-phi entry and acceptance were not run.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Cells
     - ``gate_top`` (build s / run s / peak MB)
     - ``gate_reset_x`` (build s / run s / peak MB)
   * - ``wac_dedupe``
     - 22,284 and 4 macros
     - pass, 663 / 35.5 / 1,841
     - pass, 2.9 / 2.7 / 251
   * - ``wac_rz``
     - 61,595
     - pass, 762 / 60.0 / 2,461
     - pass, 8.1 / 5.5 / 707
   * - ``wac_edge_former`` (home, left, right, disk home, disk left, disk
       right)
     - 8,314, 18,248, 18,320, 5,995, 13,043 and 12,775
     - pass, 1,761 / 138.8 / 4,414
     - pass, 13.1 / 12.0 / 812
   * - ``wac_hit_sure``
     - 883
     - pass, 469 / 24.2 / 1,830
     - no section
   * - ``wac_seed_gen``
     - 197,076
     - no result, the build through ``GATE_CLANG=clang++-14`` was still
       running when the version was landed
     - not run

Mutants
-------

The mutant table ``dv/mutants.tsv`` holds 135 deliberate test bugs, each
applied by ``tools/mutants.py`` to a copy of the repository and run against the
test it names, or checked by the equivalence proof it names (``dv/equiv/``).
Every row names the line it changes on this tree, so that the search for the
nearest copy of its old text cannot reach another line. Rows 72 and 73 were
drawn with ``tools/mutants.py draw --files`` for two RTL files added after the
earlier draws (``wac_seed_cot.sv``, ``wac_minmax_lane.sv``), and rows 131 to
190 were written by hand for the neighbor seeds and the ownership decision
(see Ownership across sectors below).

Rows left the table when their file or their line went away:

- rows 16, 18, 24, 26 and 32 with their lines, row 16 when the ownership fit
  replaced it, and row 87 because it does not build;
- rows 4, 5, 12, 74, 75, 92 to 96 and 98 to 100 with the lines of an earlier
  ownership rule, and rows 112 to 114 with the test points of a rule that was
  not taken in;
- rows 10, 67 and 84 with the arming record and the framer logic they pointed
  at;
- rows 89 to 91, 97, 101 to 106, 109 to 111, 115 to 122 and 125 to 128 with
  ``wac_rphi_own.sv`` and ``wac_hit_own.sv``, which the neighbor seeds
  replaced;
- rows 107, 108, 123 and 124, because the acceptance no longer has the
  received, foreign and reach terms that they changed;
- row 83, because the edge former's beat count line was realigned and its old
  text is gone.

The rows are run in groups, one for the top-level testbench and one for each
unit testbench, and each group is built once:

- The group gets one copy of the repository. In the copy, the smallest
  expression that holds each row's change (found with pyslang) is replaced by
  a choice between the new and the old expression on a mutant number.
- The testbench reads the number from the environment variable ``WAC_MUTANT``
  through a DPI function. The package and the C++ file that do this are
  written into the copy's build folder only, so the product carries no switch.
- The copy is built and its tests run with the number at zero, which is the
  run of the original design. A test that fails there marks its rows
  "original fails".
- Each row then reruns its test in the same build with its own number.
  Verilator finds nothing changed and the make step has nothing to do.

A row whose expression cannot carry a run-time choice runs alone, in a copy
of its group's copy with the line changed, so that ccache rebuilds only its
own module. The tool prints these rows and the reason. Rows 8, 21, 45, 56
and 80 are of this kind, because their lines are in concurrent assertions
outside any procedural block, and so are row 36, whose function sets a
parameter, row 151, which changes a parameter, and row 190, which changes a
part-select. The groups, the rows that run alone and the equivalence proofs
run in parallel, as many at once as ``JOBS``.

``make mutants-ci`` (in CI) runs every row of its units, and
``MUTANT_CI_SKIP`` is empty. On this tree, with ``JOBS=3`` on eight cores
beside a layout, it ran all 135 rows in 3,829 s: 120 killed, 13 proved and 2
waived. On version 1.0.7, in ``.ci/run`` on eight cores beside a layout, it
ran 105 rows in 1,601 s: 92 killed, 11 proved and 2 waived. On version 1.0.5
it ran 106 rows in 1,351 s, on version 1.0.4 94 rows in 814 s, and on version
1.0.3 in 719 s. The hit-store group sets the run time on this tree, because
its 12 rows run one after the other at about four minutes each, and the proof
of row 179 takes about 15 minutes beside it.

.. list-table::
   :header-rows: 1

   * - Rows
     - Killed
     - Proved equivalent
     - Waived
     - Not killed
   * - 135
     - 120
     - 13 (7, 17, 27, 44, 48, 55, 60, 62, 68, 69, 72, 137, 179)
     - 2 (31, 35)
     - none

Rows 31 and 35 are waived because their lines are in a simulation-only check
and a cover function, which synthesis removes. Rows 7, 48, 60, 62, 68 and 69
are proved by eqy (SAT, depth 5), and rows 17, 27, 44, 55, 72, 137 and 179 by
SymbiYosys on a miter. Row 27 changes the lookup point only at zero, where
both arms give zero. Its miter holds the whole entry stage with the flops
split into single bits, so that the two copies merge everywhere but in the
lookup point. Row 72 changes a clamp at the clamp limit, where both arms give
the limit. Row 137 and row 179 are described below.

Ownership across sectors
~~~~~~~~~~~~~~~~~~~~~~~~

Rows 131 to 190 change the logic of the neighbor seeds and the ownership
decision. They aim at the terms of the algorithm note ("Ownership across
sectors"): the alone, above and pairs terms, the clean bit, the tail count
and the spoils in the edge former, the pair, left and right limits, the
clear of the certain-hold bits in the hit store, the first and last tests of
``hold_of``, the copy bits and the cut drop in r-phi, the yield rule and the
neighbor list in duplicate removal, and the inner-hit rule and the walk order
of the neighbor seeds. Each row names the test that kills it, or its proof.

.. list-table::
   :header-rows: 1

   * - Rows
     - File
     - Change
     - Verdict
   * - 131, 132
     - ``wac_edge_former.sv``
     - a single hit taken as alone without the terms of the words after it
       (131) or of the word before it (132)
     - killed by ``ownership_certain_holds``
   * - 133
     - ``wac_edge_former.sv``
     - a hit whose last word is word 8 taken as among the first eight
     - killed by ``ownership_certain_holds``
   * - 134, 135
     - ``wac_edge_former.sv``
     - a tie taken as a word above the one before it (134), or as a drop of
       the clean bit (135)
     - killed by ``ownership_certain_holds``
   * - 136
     - ``wac_edge_former.sv``
     - a possible partner looked for in the same row
     - killed by ``no_track_in_two_sectors_paired_apart``
   * - 137
     - ``wac_edge_former.sv``
     - no spoil of the hit before the latest when that hit left ahead of its
       next word
     - proved equivalent (SymbiYosys), see below
   * - 138
     - ``wac_edge_former.sv``
     - every word counted in the tail, not only the first word of a hit
     - killed by ``right_edge_p2_dropped``
   * - 139
     - ``wac_edge_former.sv``
     - a pair's right limit tested on the word with the larger trail
     - killed by ``ownership_certain_holds``
   * - 140
     - ``wac_edge_former.sv``
     - a hit pending in front of another share's word sent without its later
       terms assumed
     - killed by ``ownership_certain_holds``
   * - 141, 142
     - ``wac_pkg.sv``
     - the pair limit without maxw (141), the left limit below home_lo (142)
     - killed by ``ownership_certain_holds`` (141) and
       ``no_track_in_two_sectors_paired_apart`` (142)
   * - 143 to 147
     - ``wac_hit_sure.sv``
     - the spoil address behind a dropped hit, a spoil of address 16 taken as
       a left bit, dropped hits kept in the history, an unclean share keeping
       its left bits, the tail count compared loosely
     - killed by the hit-store testbench
   * - 148 to 150
     - ``wac_hit_lead.sv``
     - home_end taken as a home address, the lead at address 15 taken from
       another write, address 8 left out of the home hits
     - killed by the hit-store testbench
   * - 151
     - ``wac_hit_store.sv``
     - the certain-hold bits fed with the order-check drops of another stream
     - killed by the hit-store testbench
   * - 152 to 156
     - ``wac_rphi_pkg.sv``
     - the first and last tests of ``hold_of`` and its may-hold compares at
       the limit, the right may-hold limit without maxw
     - killed by ``rphi_copied_edges`` (152, 153) and ``rphi_cut_drop``
   * - 157, 158
     - ``wac_rphi_entry.sv``
     - the left lists taken as cut, the right cut read from layer 5 alone
     - killed by ``rphi_cut_drop`` and the random r-phi tests
   * - 159 to 163
     - ``wac_rphi_accept.sv``
     - the cut sides swapped, a copy that needs every layer, the cut drop of a
       copied candidate, N_SHARED compared strictly, the right neighbor's own
       region compared strictly
     - killed by ``rphi_cut_drop``, ``rphi_redundancy_owner`` and the random
       r-phi tests
   * - 164 to 166
     - ``wac_dedupe.sv``
     - a home candidate yielding only to a left candidate that the right
       neighbor does not copy (164), the owner left out of the forward
       compare (165), kept tracks yielding only to the left neighbor (166)
     - killed by ``dedupe_nbr_right_copied`` and ``dedupe_nbr_home_dropped``
   * - 167, 168
     - ``wac_dedupe.sv``
     - a neighbor list of 15 places, the full case flagged at 15
     - killed by ``dedupe_nbr_full``
   * - 169, 170
     - ``wac_dedupe.sv``
     - the neighbor list kept across events, a home candidate that yields kept
     - killed by ``dedupe_nbr_two_events`` and ``dedupe_nbr_right_copied``
   * - 171 to 176
     - ``wac_seed_walk.sv``
     - the right region and the left region entered or left on the wrong
       test, the left region walked upwards, the walk's last anchor compared
       loosely
     - killed by ``seed_gen_neighbor_walk_order`` and the other seed tests
   * - 177 to 179
     - ``wac_seed_read.sv``
     - a chunk read for an empty range (177), one chunk too many (178), the
       engine taken as done at every anchor's last item (179)
     - killed by ``seed_gen_empty_ranges_read_nothing`` (177) and
       ``seed_gen_crowded_budget`` (178), 179 proved equivalent
       (SymbiYosys)
   * - 180 to 183
     - ``wac_seed_form.sv``
     - a neighbor seed offered without the inner-hit rule, the cot(theta)
       count of a pair not offered, an inner hit at stop, the owner of the
       item ahead
     - killed by ``seed_gen_neighbor_inner_edges`` and the random seed tests
   * - 184 to 188
     - ``wac_seed_held.sv``
     - home_end = 16 taken as fewer than eight home hits, the left limit
       without maxw, the right limit above lead(home_end - 8), the right
       compare strict, the right side given the left region
     - killed by ``seed_gen_neighbor_inner_edges`` and the random seed tests
   * - 189, 190
     - ``wac_seed_engine.sv``
     - the anchor flush a cycle late, pops ignored a cycle short
     - killed by the seed tests

The certain-hold bits reach the outputs only where a home candidate meets a
neighbor candidate of the same hits or a cut drop, so rows 131 to 135 and
139 to 141 survived every ownership test at first. The top-level test
``ownership_certain_holds`` was added for them. It places clusters in and
around the overlap margin at both boundaries of every barrel layer, some with
a tie or a cluster of the other row, and at S_SEED of each event compares the
store's bits of the first and the last eight home addresses with the model's
test of the home share. On its seed it compares 4,570 bits, 625 of them left
and 632 right certain holds. Row 177 changes no seed, only a read that the
store answers with nothing used, and the seed-generator test
``empty_ranges_read_nothing`` counts the inner-layer reads of the
empty-window layout, which must be none.

Row 137 is proved under the order of a home link. A share's words come without
a word of another share between them, so a word whose share has started always
finds the share's last single word pending, and the branch that row 137
changes is never taken. The miter of ``row137.sby`` assumes that order on the
edge stage, proves two invariants that carry it through the edge former's
history (a buffer's count is nonzero exactly while its share runs, and then
its last single word is pending), and proves the two copies equal. The same
miter fails within one step for the pending-word spoil that the branch above
it sets. Row 179 changes a bit that only the seed generator's underrun
assertion reads, which synthesis removes. The miter of ``row179.sby`` starts
both seed generators in one state and proves that every register but that
bit's fields in the item pipeline and the item FIFO stays equal, together with
every output. It also proves that the FIFO pointers and the buffer numbers
stay in range, because an index past the end would read a different value in
each copy. The proof takes about 15 minutes, and the same miter fails for row
178.

The table was drawn and run before its merge with two last changes of the
RTL (the event-header drops and the TLAST term of the clean bit). After the
merge, ``tools/mutants.py run --only 137,142,179`` proved rows 137 and 179
again (the proof of row 179 now also compares the seed generator's
home-drop registers) and killed row 142, redrawn on its reformatted line,
with ``no_track_in_two_sectors_paired_apart``. ``make mutants-ci`` on the
merged tree had settled 129 rows, 116 killed and 13 proved, with none left
alive, when the version was landed.

Disk front end
~~~~~~~~~~~~~~

Rows 76 to 86 and 88 were drawn for the disk front end with
``tools/mutants.py draw --files`` and the seed ``disk_front_end``, one draw
per unit: four rows from ``wac_hit_ends.sv``, two from ``wac_hit_layer.sv``
and ``wac_hit_store.sv``, and two each from the edge former, the ingest files
and the configuration files. Seven of the twelve are in control logic. Row 87
changed the first line of a nonblocking assignment that spans two lines into
a comparison, which does not build, so it left the table and row 88 was
drawn from the configuration files in its place. Row 83, the second edge
former row, has left the table since (see above), and the table below shows
the rows that remain.

We ran every row of the units whose files the disk front end changed
(``edge_former``, ``ingest``, ``hit``, ``bin_index`` and ``config``, 35 rows
with row 87) with ``tools/mutants.py run --jobs 2``, while the full test
suite ran beside it. The run took 1,776 s. The rows that it did not kill were
then run alone against other tests or proofs.

.. list-table::
   :header-rows: 1

   * - Row
     - File
     - Kind
     - Verdict
   * - 76
     - ``wac_hit_ends.sv``
     - data
     - killed by ``disk_full_overlap_lists``
   * - 77
     - ``wac_hit_ends.sv``
     - data
     - killed by ``disk_full_overlap_lists``
   * - 78
     - ``wac_hit_ends.sv``
     - control
     - killed by the hit-store testbench
   * - 79
     - ``wac_hit_ends.sv``
     - control
     - killed by the hit-store testbench
   * - 80
     - ``wac_hit_store.sv``
     - control
     - killed by ``lagging_links_two_open``
   * - 81
     - ``wac_hit_store.sv``
     - data
     - killed by the hit-store testbench
   * - 82
     - ``wac_edge_former.sv``
     - control
     - killed by ``disk_links_at_caps`` and ``disk_full_overlap_lists``
   * - 84
     - ``wac_ingest_framer.sv``
     - data
     - proved equivalent (eqy)
   * - 85
     - ``wac_ingest_framer.sv``
     - control
     - killed by ``lagging_links_two_open``
   * - 86
     - ``wac_config_tables.sv``
     - control
     - killed by ``disk_table_switch_mid_event``
   * - 88
     - ``wac_config_tables.sv``
     - control
     - killed by ``disk_table_switch_mid_event``

Rows 76 and 77 put a hit into every write queue but its own. In the
hit-store testbench the queues overflow and the FIFO assertion stops the
tests, but the runner of that testbench then reported a stopped test as
``no result, %Error ...``, which ``tools/mutants.py`` did not count as a
kill. The runner now reports it as the other unit runners do. Both rows
name ``disk_full_overlap_lists``, which kills them
(as do ``disk_links_at_caps`` and ``disk_every_module``). Row 80 turns the
check on the run of a range read in a barrel layer's store into one that
fires on every barrel read. It stops the hit-store tests in the same way and
names ``lagging_links_two_open``, which fails on the assertion.

Row 84 runs the loop over the links of the open-tag check once past the last
link, and the extra pass writes only out of range. Row 10 is the same fault in
the loop above it. With the disk framer, eqy no longer proved row 10 with one
partition per output. A few partitions of the share-end outputs
(``end_seq_o``, ``end_buf_o``, ``end_valid_o``) failed, and row 84 failed on
the same partitions, while the unchanged framer against itself passed. Both
proofs now collect the ``end_*`` outputs into one partition, and both pass. Every other row of the
five units was killed again at its new line.


On version 1.0.4, after ``make test`` (81 unit tests and 95 top-level
tests, two of them known failures), ``make coverage`` gives 3,981 of 4,012
lines (99.2 %) and 1,006 of 1,027 branches (98.0 %) of ``rtl/``. Every unit
stays at 90 % or more, the lowest being the r-phi branches at 94.4 %. Of the
56 cover points, 55 were hit, and ``LostNoBuffer`` is unreachable with legal input. On version 1.0.7 the ingest has six new cover points for framing while disabled and for step 1, in place of two of the arming, so 59 of 60 are hit in ``.ci/run``. The forward of a
write to a read of the same word (``WriteForwarded``, in the read copies)
is hit twice. The three cover
points of the disk front end are hit by ``link_en_write_rule``
(``RefusedDiskRegWrite``), ``cover_disk_home_queue_full``
(``HomeQueueFull``) and ``cover_disk_reopen`` (``DiskReopen``).
