Waconia-TF design
=================

Waconia-TF finds and fits the tracks of one phi sector of a six-layer barrel
tracker. It takes one crossing every 64 cycles of a 533 MHz clock and
releases each crossing's tracks exactly 384 cycles after its first input
word. The track finder is the minmax function of "Trigger Processor
Algorithm for a Tracking Detector in a Solenoidal Magnetic Field": at a fixed
curvature point every hit becomes an interval of phi0, and a road is a track
when the intervals of its hits still overlap. The products of radius and
curvature are loaded constants, so the finding datapath holds only adders,
subtractors and comparators.

Dataflow
--------

.. code-block:: text

   6 home links ──┐                                      ┌── APB4: tables, two banks
   2 neighbor  ───┴── ingest ── edge formers ── hit store ┤
                     (event timer)              (3 buffers)├── seed generator ── r-phi minmax
                                                          │      (2 seeds/cycle, 6 layer stages)
                                                          │   ── candidate FIFO ── r-z minmax
                                                          │   ── duplicate removal ── fitter
                                                          └── selector ── output scheduler
                                                                          (128-bit AXI4-Stream)

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
     - Rate
   * - ``wac_ingest``
     - frames events from eight links, caps, flags, times every event
     - one word per link per cycle
   * - ``wac_edge_former``
     - converts strips to phi edges and a z extent, merges the two rows
     - one word per cycle, one per link
   * - ``wac_hit_store``
     - sorted runs per layer, eight banks, three event buffers, bin index
     - two roads of six layers per cycle, plus the seed reads
   * - ``wac_seed_gen``
     - anchor walks for three seed pairs, curvature bound, cot(theta) test,
       lane pick
     - two seeds per cycle for 64 cycles
   * - ``wac_rphi``
     - cot(theta) pick and z windows, lane intervals, road reads, six layer
       stages, acceptance, ownership
     - two seeds per cycle, never stalled
   * - ``wac_rz``
     - cot(theta) lane pick, six r-z steps, luminous window, hit drops
     - one candidate per cycle
   * - ``wac_dedupe``
     - kept list of 32 per event, shared-hit compare, three payload buffers
     - one candidate per cycle
   * - ``wac_fit``
     - linearised fit of both views, chi-square, 18-bit fixed point
     - one track every two cycles
   * - ``wac_select``
     - eight classes, top eight per class, output order, class counts
     - one track per cycle
   * - ``wac_out_sched``
     - result buffers, release at t0 + 384, lost events
     - one beat per cycle
   * - ``wac_config``
     - APB4 registers, tables in two banks, counters
     - one access per cycle

Event timing
------------

Every accepted event has three times. t0 is the cycle of its first word on
any link. The internal start s = max(t0, s_prev + 64) keeps the processing
units exactly 64 cycles apart even when a stalled link makes t0 late, and an
event more than the start jitter (8 cycles) early is dropped. The release is
at t0 + 384, so the output keeps the input's spacing.

The ingest unit holds a descriptor for every event in flight and drives
strobes from a free-running counter: bin index at s + 88, seeding at
S_SEED = s + 96, the fitter at S_FIT = s + 252 and the release two cycles
before t0 + 384. Between these points the data flows as fast as
the units allow.

.. list-table:: Budget
   :header-rows: 1

   * - Point
     - Worst case
   * - event closed (W_IN at most 80)
     - t0 + 80
   * - last hit written, bin index built
     - s + 96
   * - last seed enters r-phi, hit-store reads end
     - s + 96 + 9 + 64 + 3, below s + 176
   * - next write to this hit-store buffer (three events later)
     - t0 + 184 at the earliest
   * - last candidate leaves r-phi
     - s + 168 + r-phi latency
   * - last candidate reaches duplicate removal (64 candidates drained at
       one per cycle from s + 168, then r-z)
     - s + 245
   * - S_FIT
     - s + 252
   * - last fitted track (first 18 cycles after S_FIT, then one every two)
     - s + 332
   * - selector done (at most 35 cycles after the last fitted track)
     - s + 367
   * - release strobe (t0 + 382, with s at most t0 + 8)
     - s + 374 at the earliest
   * - release
     - t0 + 384

The close row also holds when a close waits for an older event (see Event
framing in ``interface.rst``). An accepted event is the first one framed in
its cycle, so every older event has an earlier t0 and closes by its own
t0 + 80. An older event that waits itself does so only while a third event
holds the other slot, and the accepted event opens after that one closes, so
the older event closes at most one cycle after the accepted event's t0. In
both cases the accepted event closes by its own t0 + 80.

The drain row is the worst case, in which the first 32 seed steps give no
candidate and the last 32 give 64. Its last candidate reaches duplicate
removal at s + 245, seven cycles before S_FIT, which is the margin that
``cand_drain_worst_case`` measures. Nothing can arrive later, because seeding
ends after 64 steps, r-phi and r-z have fixed latencies and never stall, and
the candidate FIFO passes on one candidate per cycle while at most 64 of an
event enter it, two per step at most, so it empties last when all 64 come
from the last 32 steps. The previous event's candidates enter 64 steps
earlier under the same limits and do not move that cycle, so the
late-candidate rule of ``algorithm.rst`` (a candidate at S_FIT - 1 or later)
is never reached at the top level. The top-level test ``back_to_back_caps``
measures the margin at S_FIT and at the release for its own events.

The seed generator tests every pair it finds for a compatible cot(theta)
point, so that a pair whose hits cannot meet in the luminous window takes no
seed step. Three intervals meet when each two of them meet, so the test
needs no max or min over the 32 points. For every point t we compare:

- R[a][t] with A.z_hi - z0_min and A.z_lo - z0_max, once per item, in the
  cycle before the chunk arrives
- R[i][t] with I.z_hi - z0_min and I.z_lo - z0_max, for each inner hit
- R[a][t] - R[i][t] with A.z_lo - I.z_hi and A.z_hi - I.z_lo, for each
  inner hit

Each pair of the engines keeps R[a][t] - R[i][t] of both banks in flops,
clamped to 14 bits. A hit difference lies within 4095 of zero, so the clamp
cannot change a compare, and the split gives exactly the result of the
hi - lo test for every table and hit. The inner compares sit beside the
curvature bound in the cycle after the chunk read, so the seed latency and
the budget above are unchanged. The pairs that fail only this test travel
with their item as a count, which the arbiter adds to counter 22 in the step
in which the item becomes current. With the test, ``make synth-unit
UNIT=wac_seed_gen`` gives the seed generator 23,758 um2 in 194,382 cells, and
its worst path before placement has 298.3 ps of slack.

The seed's eight cot(theta) lanes and z windows are still formed in the
first cycles of ``wac_rphi``, which needs the lane values and not only the
existence of a point. With tables whose cot(theta) constants rise with the
grid point, a seed that passed the seed generator always has a live lane
there. The drop at r-phi entry, which spends the seed step and counts in
counter 22, is reached only with other tables.

Both minmax views update a lane with the same module, ``wac_minmax_lane``.
It compares the hit's edges with the lane bounds and picks the new width
mn - mx from four differences formed beside the compares. r-phi keeps that
width for the ranking and reads liveness from its sign. r-z ANDs the same
sign into the lane's live bit, which is exact because a live lane always
has mn >= mx inside the luminous window.

Stores
------

We keep three event buffers wherever an event's data lives longer than 128
cycles. The event timer gives each accepted event the next buffer in turn
and carries its number in the descriptor. This is not the sequence number
mod 3, which breaks when the 8-bit sequence number wraps. The hit store is
the main one. A
layer's run of hits is one sorted list of at most 80 entries: eight
left-neighbor slots below the home base, 64 home slots, and the right
neighbor's hits appended after the last home hit. Eight banks by address let
a road read eight consecutive hits in one cycle (four reads missed about 6 %
of true hits per layer at the caps, see Road windows in ``algorithm.rst``).
Every bank is one fakeregfile_64x64 macro holding the three buffers (30 of its
64 words). Each layer has two read copies for the two r-phi seed slots, and
the seed generator has five more (layers 0, 0, 1, 4 and 5), which read four
consecutive hits per cycle from their eight banks. That gives 136 macros, 68
more than with four banks; every copy has the same banks so that one write
arbitration serves all copies of a layer.

The bin index turns a phi value into the first address at or above its bin.
It is built from per-bin counts with a prefix sum after the event closes, so
no memory is searched. It has 128 bins of 512 phi units, and it stays in
flops because every cycle needs up to 15 lookups.

The output scheduler keeps eight result buffers on a free list instead of a
fixed mod-3 assignment. A receiver that holds TREADY low in the middle of an
event can keep one buffer busy for many slots, and a fixed assignment would
let a later event overwrite the tracks still being sent.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Array
     - Organisation
     - Macros
   * - hit store
     - 6 layers x 8 banks x 2 copies, plus 5 seed copies x 8 banks, 3 x 10 x 64 bits each
     - 136 fakeregfile_64x64
   * - candidate FIFO
     - 2 banks by write parity, 64 entries of one candidate each
     - fakeregfile_64x64, six per bank
   * - kept-list payload
     - 3 buffers x 32 tracks of 226 bits, written once per kept track, read
       by the fitter
     - fakeregfile_128x64, four
   * - fit constants (table 5)
     - 2 banks x 176 words of 192 bits, one single-port RAM per bank
     - fakeram7_256x32, six per bank
   * - selector payload
     - 2 events x 32 tracks of 104 bits
     - fakeregfile_64x64, two
   * - result buffers
     - 8 events x 32 track beats of 128 bits
     - fakeregfile_128x64, four

The other tables, the parameters and the bin index are flops. Tables 0 to 4
and 6 are read by many units in the same cycle, and the bin index serves up
to 15 lookups per cycle, so a macro with one or two ports would not serve
them. The seed generator's spread constants (2 banks x 3 pairs x 32 points
of 14 bits, 2,688 flops) are derived from table 4 and follow it one cycle
later. The kept list's compare fields are flops too, because every candidate
is compared with all 32 kept tracks in one pass. ``make synth`` reports the
area of every unit and the macro count.

Table reads
-----------

The tables leave ``wac_config`` whole, and each unit cuts them down for the
sub-modules below it. A sub-module's port carries only the rows it reads, so
that a layout of the sub-module alone has no pins that its logic ignores. A
sub-module that picks the bank per candidate, seed or word keeps both banks
of its rows.

.. list-table::
   :header-rows: 1

   * - Module
     - Receives, both banks
   * - ``wac_rz_step``
     - the r-z rows (table 4) of its own layer, and of the second layer that
       one pair takes at that step (steps 0, 1, 2 and 5)
   * - ``wac_rphi_stage``
     - the r-phi rows (table 2) of its own layer
   * - ``wac_rphi_cot``
     - the whole r-z table, because the seed's pair picks the rows, and the
       z0 limits of the parameters
   * - ``wac_seed_cot``
     - the r-z rows of its pair's inner layer and of the anchor layer
   * - ``wac_edge_former``, home link
     - the geometry (table 1) of the link's layer, with that layer's phi and
       z tolerances
   * - ``wac_edge_former``, neighbor link
     - the geometry of every layer with the phi origins of its side (table 7)
       in place of the home origins, the tolerances of every layer and the
       sector width
