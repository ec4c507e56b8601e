Test plan
=========

Every check compares the RTL with the reference model in ``dv/model``, which
is written from the specification alone. The scoreboard compares every output
beat bit for bit and checks the release cycle of every header. The tests
start from random initial state with assertions on, and each has a named seed
in ``dv/tests/tests.list``.

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``smoke_single_track``
     - one track per event is found, ID and unmapped reads
   * - ``many_tracks_noise``
     - random events at moderate occupancy
   * - ``edge_min_equals_max``
     - an edge exactly on min = max keeps the lane, one unit more loses it
   * - ``two_hits_one_layer``
     - two compatible hits in one layer of a road, kept by the second
       hypothesis
   * - ``window_straddle``, ``crowded_bin``
     - the eight-read road rule, with the true hit at the eighth read in
       ``crowded_bin``
   * - ``caps_overflow_then_clean``
     - cluster and seed caps, then a clean event
   * - ``back_to_back_caps``
     - one event per 64 cycles at the caps with stalls, release margin
   * - ``lagging_links_two_open``, ``stalls_at_event_start``, ``early_event``
     - framing with two open events, start jitter, an early event
   * - ``full_overlap_lists``
     - eight overlap clusters per layer on both neighbors, the cut mark
   * - ``enable_disable_mid_event``, ``enable_first_event_whole``
     - enable and disable inside events, with lagging links in the second
       test. Events that open while disabled are never released, every
       event that opens while enabled is, and the first one is whole.
       ``STATUS.armed`` follows ``enable`` three edges after each access
   * - ``no_track_in_two_sectors_crowded_edge``
     - the block runs as sector 0 and then as sector 1 on the same events,
       each with one negative track whose layers 0 to 4 lie in sector 0 and
       whose layer-5 hit lies just past the boundary, beside eight home
       clusters of sector 0 in layer 5 below the boundary. No track may be
       reported by both sectors, counted from the block's output
   * - ``enable_two_behind``, ``enable_stalled_share``
     - the block is enabled before any word, and lagging links send stale
       shares while their events are in flight: one link two events behind
       and another five behind after a stall in its first share, or one link
       stalled 360 cycles inside its first share. Every stale share is a late
       word and ends no share, so every event is released at t0 + 384
       without those links. The late-word, missing-TLAST and event counters
       are checked
   * - ``enable_late_word_after_reenable``
     - a disable and enable while a link is inside its share of an event in
       flight. Its rest and its next two shares come after their events have
       closed, so they are late words that flag the newest event, and the
       event after them is whole on all eight links with no flag
   * - ``enable_stale_word_lagging``
     - a link that lags 40 cycles sends a word of the event before while its
       share of the next event is still unfinished. The word is a late word,
       ends no share, and both later events are released whole
   * - ``enable_tag_recurs``
     - the block is enabled before any word, and every link sends an empty
       share of tag 0, which is the first event. Eighty events with noise on
       every link follow, one per 64 cycles with tag 8n mod 256, so tag 0
       comes back with events 32 and 64. Every event must be released at
       t0 + 384, and the released tags are checked in order
   * - ``enable_all_tags_seen``
     - the block is enabled before any word, and events with tag 8n mod 256
       start every 128 cycles. Link 3 stalls after the first word of event
       0, sends the rest at T + 4,264, when every tag has been framed, and
       then catches up 56 cycles a share, on time from event 60. Events 0 to
       33 are released without link 3's shares, and every event from 60 on
       is released whole at t0 + 384
   * - ``lagging_link_far_behind``
     - the same stimulus, checking that every event from 34 to 59 of the
       other links is released while link 3 is far behind. A stale share
       whose event has left the last four framed events opens an event, so
       this is a known failure
   * - ``enable_lag_inside_window``
     - one-word shares, with link 5 sending each 76 cycles after its t0. The
       access that sets ``CTRL.enable`` completes 64 to 75 cycles after an
       event's t0, one offset a round, so link 5's share of the event before
       the enable comes after it. No stale share opens an event, and the
       first event opened after the enable and every later one are released
       whole at t0 + 384
   * - ``late_tail_after_close``
     - a link's share ends with a TLAST word 81 to 120 cycles after its t0,
       after its event has closed and the next one has opened, and in a
       second phase 100 cycles after its t0 with the link lagging 70 cycles.
       The tail is a late word that flags the next event and ends no share,
       so every event is released whole, with no ``no_tlast`` and no missing
       TLAST counted
   * - ``disable_mid_event_keeps_words``
     - the block is disabled inside an accepted event whose shares hold
       several words, with three links stalled across the access. The
       event keeps every word sent after the access and is released whole at
       t0 + 384, and every word of the next event, which opens while
       disabled, counts as a disabled drop
   * - ``row_merge_two_events``, ``row_merge_two_events_at_close``
     - a link's pending row-1 cluster of one event overlaps the row-0
       cluster that opens its share of the next. The link's first word of the
       newer event ends the older share by force, or in the second test the
       older event's close ends it in the cycle of that word. The pending
       cluster must be emitted in its own event and never pair with the
       newer cluster. Both events must read as their own words alone, the
       older one with ``no_tlast`` only after a forced end
   * - ``row_merge_two_events_right``
     - the same forced end on the right neighbor link, whose clusters come
       in increasing phi. The older event's right hit must be written in its
       own store ahead of the newer event's hits
   * - ``row_merge_pending_at_end``
     - the older share on a link is ended by force with a pending cluster,
       and the older event, held open by another link, closes at its window
       end while a cluster of the newer event on the first link is pending.
       The older event gets no hit at that close, and the pending cluster
       still pairs with the newer event's next cluster, whose split would
       change the tracks
   * - ``row_merge_older_pending_after_newer``
     - the older share on link 5 ends by force with a row-1 cluster pending
       whose lead lies above the newer event's first layer-5 hit. The
       cluster must be kept in the older event, because it changes that
       event's tracks, and the newer event's hits are checked for order
       against their own stream only, so no order error is counted
   * - ``bank_switch_mid_event``
     - a switch requested in mid-event, a write to a busy bank
   * - ``reset_mid_traffic``
     - reset in mid-traffic, a link word and an APB read in the first cycle
   * - ``tready_low_at_slot``, ``tready_low_before_slot``,
       ``tready_low_across_next_slot``
     - the lost-event rules at the output
   * - ``lowest_pt_crosses_neighbor``, ``no_track_in_two_sectors``
     - ownership across sectors. A track reported by more than one sector
       fails, and so does a crossing track of ``lowest_pt_crosses_neighbor``
       that no sector reports. This sector's reports are taken from the
       output and matched to the truth by phi0, charge, cot(theta) and z0,
       and the neighbor sectors run through the reference model. Each test
       sends 16 events at the noise its seed was chosen at (none for the
       crossing tracks, a mean of six clusters per layer otherwise), then 16
       at three and 16 at eight, and prints its double reports per level
   * - ``efficiency_smoke``
     - efficiency for a few hundred single tracks above 3 GeV
   * - ``efficiency_all_layers``, ``efficiency_one_missing``
     - efficiency over 10,000 single tracks above 3 GeV with all six layers
       hit (at least 99.5 %), and over 10,000 with one layer missing, each
       layer in turn (at least 99 %). A track is found when the output of
       its event holds a track beat whose phi0 is within 400 phi units of
       the true phi0
   * - ``efficiency_all_layers_busy``, ``efficiency_one_missing_busy``
     - the same two measurements and targets with five tracks and a mean of
       eight noise clusters per layer per event. The one-missing test prints
       the efficiency for each missing layer, layer 5 among them
   * - ``efficiency_noise_scan``
     - efficiency with all six layers hit and the fraction of events with
       ``seed_cut``, at a mean of 3, 8, 16 and 32 noise clusters per layer,
       2,000 tracks per level. It has no target
   * - ``efficiency_boundary``, ``efficiency_boundary_busy``
     - efficiency over 6,000 tracks above 3 GeV with all six layers hit and
       crossings on both sides of an edge of the home sector (at least
       99.5 %), and over 4,000 in the busy test. A track is found when this
       sector's output or the model's run of the neighbor on its side holds a
       track beat whose phi0, in the frame of the sector that reports it, is
       within 400 phi units of the true phi0. A track found by both fails
       the test. Both print the efficiency per edge, split by the side on
       which layer 5 lies
   * - ``turn_on_measured``
     - the fraction found in each bin of ``turn_on.csv`` from 2 to 4 GeV,
       1,000 tracks per bin with all six layers and 1,000 with one layer
       missing, within two standard deviations of the analytic turn-on
   * - ``rz_edge_min_equals_max``
     - a z edge exactly on min = max keeps the r-z lane, one unit more drops
       the hit
   * - ``rz_z0_window_inside``, ``rz_z0_window_outside``
     - z0 just inside the luminous window, and outside it, where no seed pair
       has a cot(theta) point and the seed generator offers none
   * - ``rz_noise_fits_phi_not_z``
     - a noise hit that fits in phi and not in z is refused at r-phi entry,
       and the track keeps all six hits
   * - ``caps_overflow_then_clean_rz``
     - the cluster and seed caps, then clean events, through both views
   * - ``random_caps_back_end``
     - random events at the caps with stalls, back to back, margins at S_FIT
       and release
   * - ``dedupe_shared_hits``
     - two tracks sharing exactly N_SHARED hits are kept once, with N_SHARED
       + 1 both are kept
   * - ``select_on_threshold``, ``select_nine_in_class``,
       ``select_both_charges``
     - class limits exactly on a threshold, the ninth track of a class, both
       charges and the output order
   * - ``tracks_32_on_time``
     - back-to-back events of 32 tracks each through the kept list, the
       fitter and the selector, all on time
   * - ``fit_noise_chi2``
     - a moved cluster raises the chi-square of the same track
   * - ``bank_switch_thresholds_mid_event``
     - a bank switch in mid-event that changes the selector limits, and the
       table 5 access rule
   * - ``reset_first_cycle``
     - reset under full traffic, a link word and an APB access in the first
       cycle out of reset. The monitors check that no link word or APB access
       is taken and TVALID stays low until the logic leaves reset, and that no
       beat appears before an event taken after the reset is due
   * - ``high_pt_class_six_of_six``
     - a half width that splits the grid: tracks with one layer missing are
       found above the split and not below it
   * - ``boundary_layer5_both_sides``
     - a track with a fitting layer-5 hit on each side of the left boundary
       is reported once, by the left sector. Eight more tracks are placed
       the same way at a mean of three and eight noise clusters per layer in
       all three sectors, added once the track is placed. There the model
       decides the owner, and the test checks that exactly one sector
       reports the track
   * - ``no_track_in_two_sectors_overlap``
     - the randomized run of ``no_track_in_two_sectors`` on the seed on which
       a P2 candidate takes a right-neighbor layer-5 hit below home_hi while
       its window ends below home_hi. Like ``no_track_in_two_sectors``, it
       counts this sector's reports from the output and goes on at three and
       eight noise clusters per layer
   * - ``no_track_in_two_sectors_overlap_left``
     - a track whose layer-5 windows start at or above home_lo and still
       overlap the left neighbor's last layer-5 strip is reported once, by
       the left sector, and by this sector when that strip is absent. The
       noisy events follow as in ``boundary_layer5_both_sides``
   * - ``no_track_in_two_sectors_crowded_edge``
     - 60 negative tracks of 4 to 15 GeV with \|cot(theta)\| below 0.15,
       layers 0 to 4 in sector 0 and layer 5 from 0.3 to 4 mrad past home_hi,
       each with eight one-strip clusters of sector 0 in layer 5, module 7,
       within one z segment of the track, 200 to 900 phi units below the
       boundary and 12 to 20 units apart. The block runs the events as sector
       0, is reset and loaded with the tables of sector 1, and runs the same
       crossings as sector 1. Both runs are compared with the model, and both
       sectors are counted from the output. A track reported by both fails,
       and the tracks that neither reports are printed
   * - ``ownership_z_incompatible_left``
     - a track whose hits lie in the sector right of an edge, and a cluster
       on the left sector's last layer-5 strip that overlaps every layer-5
       window of the right sector in phi and lies outside the layer-5 z
       reach of the track's inner hits. The cluster is in the right sector's
       copy of the left list, but the left sector cannot report the track,
       so the right sector reports it with ``xsec_drop`` clear and the left
       one does not. The events put this sector on either side of the edge in
       turn, with layer-5 windows across the edge and inside the right
       sector
   * - ``ownership_z_compatible_left``
     - the same with the cluster on the track's z segment, where the left
       sector makes the track with it. The right sector's P0 drops the track
       with ``xsec_drop`` and the left sector reports it, exactly once
   * - ``z_noise_missing_layer``, ``z_noise_first_in_phi``
     - a noise hit that fits a road in phi and not in z, in a layer the track
       misses and ahead of the true hit in address order; the track is
       reported without it
   * - ``z_no_cot_point``
     - seed pairs with no cot(theta) point inside the luminous window are not
       offered as seeds and count in counter 22
   * - ``road_reads_at_caps``
     - 64 home and eight overlap clusters per layer with tracks among them;
       the fraction of true hits in a road that the eight reads miss, per
       layer, against 10^-3, with the number of roads measured
   * - ``result_buffers_full``
     - all eight result buffers in use, with one event held on the output (in
       mid-event, then at its header) and seven in flight behind it, the last
       one at the earliest start. That last event must find a buffer and be
       released
   * - ``cand_drain_worst_case``
     - no candidate in the first 32 seed steps and 64 in the last 32, drained
       through r-z and duplicate removal before S_FIT, with the margin
   * - ``p2_track_under_engine_a_load``
     - engine A offers more than 128 seeds and engine B has P2 seeds ahead of
       a track without a layer-5 hit. The track must be reported. Every event
       is chosen so that the model with engine A first in every step loses
       the track
   * - ``cover_header_after_last``
     - the last beat of an event taken in the cycle before the next event's
       slot, and the next header presented without a gap
   * - ``cover_select_held``
     - an empty event that reaches the selector while the 32 tracks of the
       event before are still read out, and waits for its summary
   * - ``cover_counter_saturates``
     - the lost-event counter, loaded with 2^32 - 3 through the hierarchy,
       reads 0xFFFFFFFF after three lost events
   * - ``cover_unaccepted_join``
     - the block is enabled a few cycles after an event opens while
       disabled, and four links that lag 40 cycles send their shares after
       the enable. That event absorbs them and is never released, and the
       next one is released whole
   * - ``cover_link_skips_event``
     - a link sends an unknown tag in the cycle in which link 0 opens an
       event, so its share of that event is ended by force and a second,
       early event opens in the same cycle
   * - ``cover_forced_while_disabled``
     - a link that has not sent its share of an accepted event sends an
       unknown tag inside that event's window after a disable. Its share is
       ended by force, the event is released with ``no_tlast``, and the word
       opens an unaccepted event (``ForcedWhileDisabled``)
   * - ``cover_reopen``
     - three events opened in one cycle: one ended at once by the forced ends
       of links 6 and 7, one in the other slot, and one in the slot that the
       first freed
   * - ``cover_disk_reopen``
     - the same with every disk link enabled, so that link 14 ends the last
       share of the first event and opens the third (``DiskReopen``)
   * - ``cover_pushed_tag_opens``
     - four events framed while disabled, then link 0 opens a new event in
       the cycle in which link 1 sends the oldest of the four tags. That tag
       has left the history of framed tags, so link 1 ends its share by force
       and opens an early event in the other slot (``PushedTagOpens``)
   * - ``cover_spill``
     - a W_IN of 8 in the second bank closes a newer event in the cycle after
       a TLAST word of an older event that did not merge
   * - ``window_shrink_close_order``
     - the same with the TLAST word one cycle later, when the newer event's
       window has run out. The older event closes with that word, and the
       newer one waits a cycle so that its share end does not overtake the
       older event's pending cluster (``CloseHeld``)
   * - ``cover_left_queue``
     - two left-neighbor hits of consecutive events for one bank, with a home
       write to that bank between them
   * - ``cover_disk_home_queue_full``
     - three disk 4 home hits in a row for bank 0 of store 1 (the last
       positive and only negative hit of one event and the first negative
       hit of the next) while the barrel home write takes that bank for
       layer 1 at the change of event (``HomeQueueFull``). The barrel pair
       moves against the disk hits by -6 to +6 cycles over 13 rounds. The
       queue has no probe in the testbench, so only the coverage file shows
       the hit
   * - ``cover_three_new_seqs``
     - class counts, a seed_cut report and an order error of three events
       reach the output scheduler in one cycle
   * - ``fit_accuracy``, ``fit_check``
     - about 1,200 fitted tracks over every mask and region against a
       double-precision least-squares fit (``tools/wac_fit_check.py``)

The efficiency tests and ``turn_on_measured`` put four single tracks in
each event, with a mean of three noise clusters per layer in the home sector
and in each neighbor. The tracks of one event are at least 1,500 phi units
apart in phi0 and at every layer, and every crossing lies in the home sector.
So no road of a track can take a hit of another, and a beat matches at most
one track. An event with ``seed_cut``, ``cand_cut``, ``kept_cut`` or
``sel_cut`` fails the stimulus, because its result would then depend on the
other tracks. z0 is Gaussian (50 mm) inside the luminous region, and
cot(theta) is uniform inside the grid and the barrel.

The boundary tests put one track across each edge in every event, drawn
uniform in phi0 over the range that puts the edge between its lowest and
highest crossing, and two interior tracks placed as above (three in the busy
test, with a mean of eight noise clusters per layer). Two tracks across one
edge could not keep the 1,500 units at every layer. Sectors -1 and +1 get
their own noise, but nothing from sectors -2 and +2. In the quiet test a cut
flag in the neighbor's run fails the stimulus too.

The busy tests and the noise scan place five tracks per event the same way.
At these occupancies the seed budget can end on noise anchors, so a cut flag
is part of the measurement and does not fail the stimulus. Each busy test
prints the fraction of its events with ``seed_cut``. The scan prints one line
per noise level in this form::

   INFO efficiency_noise_scan: noise 8.0 per layer, efficiency 100.000% (2001 of 2001 tracks), seed_cut 0.247% (1 of 405 events)

The scan fails when a level has fewer than 2,000 counted tracks, and like
every test on a model mismatch or a missing release.

- The efficiency tests draw 1/pT uniform from 1/100 to 1/3 per GeV, with
  either charge, so every curvature point gets about as many tracks.
- ``turn_on_measured`` draws pT uniform across each bin and lowers the
  lowest selector limit of both charges to 2 GeV, so that every track the
  finder accepts reaches the output. The analytic turn-on leaves out the r-z
  view, so z0 stays within 100 mm and cot(theta) within 1.0.
- A bin agrees when the measured fraction f lies within 2 sqrt(p (1 - p) / n)
  of the analytic value, with n the tracks in the bin and p whichever of f
  and the analytic value gives the larger variance. With all six layers the
  analytic value is the band from ``all_six`` to ``any_five``, because a
  hypothesis can skip a hit that kills every lane. With one layer missing it
  is ``one_missing``.
- The test reads ``turn_on.csv`` as ``make tables`` writes it (``+TURN_ON``,
  by default in the ``+TABLES`` folder) and fails when the file is missing,
  a line does not parse or no bin lies between 2 and 4 GeV.

Every test ends by reading all counters over APB and comparing them with the
model. The scoreboard also recomputes minmax >= 0 in the reported lanes of
both views for every track and checks that no two tracks of an event share
N_SHARED hits.

The ``cover_`` tests reach cover points that have no sign at the ports. Each
one reads the condition of its cover point through the hierarchy and fails
when the condition was never met. Nothing expected is taken from the RTL.

No input can leave an event without a result buffer (see the interface
note, "Output"), so ``result_buffers_full`` fills all eight buffers and
checks that nothing is refused. The model's refusal rule is not exercised.

Ownership cases in two sectors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Nine more tests run the block as sector 0 and then, reset and reloaded, as
sector 1 on the same crossings, as ``no_track_in_two_sectors_crowded_edge``
does. Each sends 60 events of one track, with no noise. Before an event is
sent, the test checks from the hits as each sector stores them that the
event has the layout that its case needs, and runs the model of each sector
with no home candidate yielding to a neighbor's. An event reaches the case
when both of these runs report the track, so that the ownership rule of the
algorithm note has to choose one sector, and the placement search tries
again until an event does or its tries run out. A track reported by both
sectors fails, and so does a test in which no event reaches its case.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and case
   * - ``no_track_in_two_sectors_mirrored``
     - a positive track of 4 to 15 GeV with layers 0 to 4 in sector 1 and
       layer 5 from 0.3 to 4 mrad inside sector 0, and eight one-strip
       layer-5 clusters of sector 1, module 0, 200 to 900 units above the
       boundary. The case is that sector 1's layer-5 road reads of the
       track's P2 seed hold sector 0's hit and the crowd
   * - ``no_track_in_two_sectors_far_receive``
     - a track of 4 to 8 GeV whose layer-0 hit is the ninth home hit from
       the boundary (address 16 on the left edge of sector 1, home_end - 9
       on the right edge of sector 0), while one of its cluster words is
       among the eight that the neighbor receives. The layer-5 crossing lies
       in the neighbor, and eight layer-1 clusters keep the layer-1 hit away
       from it. Even events use the left edge, odd ones the right. The case is
       that the neighbor's list holds the track's word and that the note's
       rule for the inner hits of neighbor seeds takes the layer-0 hit and
       not the layer-1 hit
   * - ``no_track_in_two_sectors_lane_edge``
     - a positive track of 4 to 15 GeV in every layer of sector 1 near its
       left edge, and a layer-5 cluster of sector 0, one to four strips
       wide, that sector 0's P0 pairs with the track's layer-0 hit at one or
       two points below the lanes of sector 1's P0 seed and nowhere else. The
       cluster lies outside the layer-5 window widened by the inner hit's
       width. The track's layer-2 and layer-3 clusters are 8 to 14 strips
       wider towards lower phi. The case is that sector 0 holds five of the
       track's hits with the cluster at one point and its run builds the
       track with the cluster
   * - ``no_track_in_two_sectors_p2_lanes``
     - a negative track of 4 to 8 GeV with layers 0 to 4 in sector 0 and
       layer 5 from 0.3 to 2 mrad inside sector 1, its layer-2 and layer-3
       clusters 8 to 14 strips wider towards lower phi, and a layer-4
       cluster of one to four strips 20 to 200 strips below the track's own.
       The case is that sector 0's P2 seed of that cluster and the track's
       layer-0 hit is live at no point of the track's own P2 seed, that its
       layer-5 window reaches no hit of sector 1's list, and that sector 0's
       run builds the track with that cluster
   * - ``no_track_in_two_sectors_paired_apart``
     - a positive track of 4 to 15 GeV with layers 0 to 4 in sector 1 and
       layer 5 from 0.3 to 4 mrad inside sector 0, where it leaves no
       cluster, its clusters of layers 0 to 4 up to 14 strips wider on one
       side. Sector 0 holds three layer-5 clusters in the track's z segment,
       p2 (two strips) and w (16 strips) in one row and p1 (three or four
       strips) in the other, overlapping both, and six one-strip clusters
       above w in a z segment that no line through the inner hits reaches.
       Sector 1 holds a one-strip layer-5 cluster above the boundary. The
       case is that sector 0 merges p2 with p1 while sector 1, whose cut list
       ends with w and p1, merges w with p1, that sector 0's seed of w is
       compatible at the lowest live lane of sector 1's P0 seed, and that the
       runs build the track, sector 0's with w and sector 1's with its
       cluster
   * - ``no_track_in_two_sectors_far_anchor``
     - a track of 3.35 to 3.65 GeV with layers 0 to 4 in one sector and
       layer 5 15 to 18 mrad inside the neighbor, where it leaves no
       cluster, its clusters of layers 0 to 2 10 to 14 strips wider away
       from the neighbor, and a neighbor layer-5 cluster of one to four
       strips in the track's z segment beyond the overlap margin. The case
       is that the neighbor's P0 pairs that cluster with its copy of the
       layer-0 hit only at points where the track's hits of layers 0 to 4 do
       not overlap, and that the neighbor's run builds the track with that
       cluster. Even events use the left edge of sector 1, odd ones the right
       edge of sector 0
   * - ``no_track_in_two_sectors_home_cap``
     - a negative track of 4 to 15 GeV with layers 0 to 4 in sector 0 and
       layer 5 from 0.3 to 4 mrad inside sector 1. Sector 0's layer-0 share
       holds 56 to 62 one-strip clusters in module 0, the track's two words
       and eight to ten one-strip clusters between the track and the
       boundary, all 16 z segments away from the track. The cap of 64 drops
       the clusters nearest the boundary. The case is that the track's hits
       of layers 0 to 4 pass the certain-hold test of the algorithm note with
       ``clean[L]`` left out, and that sector 1's list holds a dropped word
       and none of the track's
   * - ``no_track_in_two_sectors_order_error``
     - the same track with one row of its layer-0 crossing dead, so that its
       layer-0 hit is a single word, and eight one-strip clusters between it
       and the boundary as above. One of them comes on sector 0's home link
       with a reserved module number and is dropped as an order error. The
       case is as in the home-cap test, with the malformed cluster in sector
       1's list
   * - ``no_track_in_two_sectors_late_tail``
     - the track and crowd of the home-cap test, with 50 to 53 clusters in
       module 0, so that the share holds 59 to 65 words. Link 0 lags the
       other links by 24 cycles and never stalls, so the first 56 words
       come inside the window and the close ends the share. The rest are
       late words. The case is as in the home-cap test, with a late word in
       sector 1's list

In the mirrored case sector 0's hit is the only left-neighbor hit in sector
1's layer-5 run, at address 7, below every home hit. A road read starts past
address 7 only when a hit of a lower bin follows it in address, and every
home hit of sector 1 lies at or above its own module origin, so the eight
reads hold sector 0's hit and the first crowd hits in every event.

The far-receive case needs two words with the same leading edge. Each of
the eight home hits between the track's hit and the boundary holds a word
that the home share sends on the boundary side of the track's words, so
without a tie eight words lie strictly nearer the boundary than every word
of the track's hit. We place a
one-strip cluster on the strip of the track's nearer word in the next z
segment. The home share sends it first, so the row merge pairs the track's
two words behind it, and the neighbor list sends the track's word first, as
nearest-first allows at a tie. The tie leaves the track's hit with no
certain hold by the neighbor (see the algorithm note, "Candidates that a
neighbor copies").

The lane-edge case cannot be made with the two sectors' layer-5 clusters of
the track's crossing in the module overlap. Sector 1's layer-5 window lies
inside its own hit, which is narrower than the window's widening by the
layer-0 hit, so any neighbor hit that overlaps it fits the rule of version
1.0.4 as well. The neighbor's cluster must lie more than one widening below
the window, and is not the track's crossing.

The P2-lanes case was set for a wide P2 seed, whose eight lanes are
centred in its compatible range and can miss the track's own point, but no
seed can be wide with the reference tables. A hit is at most maxw[L] wide,
because the width field holds 16 strips and the row merge only narrows a
hit, so the compatible range of a P2 seed spans at most maxw[0] + maxw[4] =
544 units of D[2], whose points lie 240 to 242 units apart. At most three
points are compatible, and a seed is wide with more than eight. P0 and P1
seeds span at most 603 and 484 units, at steps of 316 and 266 units or
more. The test gets lanes that miss the track's curvature from a displaced
layer-4 anchor instead. That candidate shares layers 0 to 3 with the track's
own P2 candidate, which holds six hits and removes it in duplicate removal,
so sector 0 reports the track only with its own layer-4 hit and no event
reaches the case. The test is a known failure.

The paired-apart case needs both sectors to hold five of the track's hits
at seeds about one grid point apart. With sector 1 anchored on the track's
own layer-5 cluster and w below it, a placement search found sector 0
holding at most two of layers 1 to 4 with w in 9,291 placements, with the
clusters of layers 0 to 4 up to 14 strips wider on one side. The test therefore
leaves the track's crossing in sector 0 to w and displaces sector 1's
anchor above the boundary, which both sectors can follow in about 2 % of
the placements. A p2 beyond the margin instead of the ninth word would put
the chain 1,273 units below the boundary, about four P0 points from any
anchor of sector 1.

The far-anchor case needs a crossing that leaves no cluster. A layer-5
cluster of the track in the neighbor lies within margin[5] of the boundary,
so the neighbor's list carries it and this sector runs the neighbor's seed
of the track itself. With the
crossing in the track's own sector, the far cluster lies at least 1,097
units (margin[5] less both tolerances) from it, nearly three P0 points even
with a 16-strip layer-0 cluster, where the track's layer-4 hit projects
further from its layer-0 hit than the sum of their largest widths. The test therefore puts the crossing near the reach
of margin[5] inside the neighbor and the far cluster just past the margin.
The neighbor's seed points then lie next to the track's own, one point
apart in every event.

The home-cap and order-error cases check the drop part of ``clean[L]``.
Sector 0 keeps the track's layer-0 hit among the last eight of its words,
so without the rule it would take the hit as held by sector 1 for certain.
Sector 1's list holds the eight clusters nearest the boundary, some of
which sector 0 never kept. Sector 1 therefore lacks the inner hit of
sector 0's P2 candidate and builds no copy of it, and it builds the track
from its own P1 seed on layers 1 to 5. Without the rule both sectors report
the track. With it sector 0 yields to its copy of sector 1's candidate. The
crowd lies 16 z segments from the track, where no seed takes a crowd word.

A malformed word hides only one word from sector 0, and a hit of two words
that passes the test has at most six kept words after it. The order-error
case therefore needs a single-word hit, so that seven kept words and the
malformed cluster fill sector 1's list. The home-cap events are 128 cycles
apart, and link 0 stalls at most four times in a share, so all 74 words of
a share come inside the window of 80 cycles. A word after the close is a
late word and not a drop by the cap.

The late-tail case checks the end part of ``clean[L]``. The close ends
sector 0's share without a flag, and the words nearest the boundary come
after it, so the header shows no loss. Its events are 128 cycles apart as
well, so that the lagging share ends before the next event's share starts.
The track's hit starts at word 50 to 53, so n[L] - f stays at 8 or below
even when stalls on the other links move t0 up to two cycles later and more
words come inside the window.

Run through the model with the rule of the algorithm note, no track is
reported by both sectors. Every event of each test but
``no_track_in_two_sectors_p2_lanes`` reaches its case.

.. list-table::
   :header-rows: 1

   * - Test
     - Reported by sector 0
     - Reported by sector 1
     - Reported by neither
   * - ``no_track_in_two_sectors_mirrored``
     - 60
     - 0
     - 0
   * - ``no_track_in_two_sectors_far_receive``
     - 30
     - 0
     - 30
   * - ``no_track_in_two_sectors_lane_edge``
     - 60
     - 0
     - 0
   * - ``no_track_in_two_sectors_p2_lanes``
     - 60
     - 0
     - 0
   * - ``no_track_in_two_sectors_paired_apart``
     - 0
     - 47
     - 13
   * - ``no_track_in_two_sectors_far_anchor``
     - 31
     - 29
     - 0
   * - ``no_track_in_two_sectors_home_cap``
     - 0
     - 60
     - 0
   * - ``no_track_in_two_sectors_order_error``
     - 0
     - 60
     - 0
   * - ``no_track_in_two_sectors_late_tail``
     - 0
     - 60
     - 0

The far-receive tracks on the right edge and 13 paired-apart tracks are
lost to a yield in each sector. Sector 0's candidate holds the tied hit or
w, so sector 0 cannot show that sector 1 copies it and yields to sector 1's
candidate, while sector 1 yields to its own copy of sector 0's candidate,
which lies on its left. In the other paired-apart events sector 1 builds no
such copy and keeps the track.

Disk front end
--------------

No disk hit reaches a track yet, so the disk tests compare the store view
with the model as well as the output. The testbench reads ``ef_out`` and
``disk_run`` of ``wac_top`` in every cycle, and the scoreboard checks every
hit that the edge formers hand to the store and the bounds of both end runs
of every disk. Every disk test loads all sixteen tables in both banks,
writes ``DISK_Z`` and ``LINK_EN`` before the enable, and ends with the
counter comparison, counters 24 to 26 included.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``disk_links_at_caps``
     - every home link, barrel and disk, at 61 to 64 words and every
       neighbor link at a full list, with random stalls, one event per 64
       cycles, each released at t0 + 384 without a flag
   * - ``disk_over_cap_then_clean``
     - a disk home share 8 words over its cap and a right neighbor that
       lists up to 12 clusters per disk, with ``disk_trunc`` of that disk,
       ``disk_nbr_trunc`` and counters 24 and 25, then clean events
   * - ``disk_full_overlap_lists``
     - eight overlap clusters per disk from both neighbors, both ends in
       each list, with and without the cut mark
   * - ``disk_link_masked``
     - one masked disk link sends words while disabled, around the enable
       and in every event, never with TLAST. Every word counts in counter 26
       alone, and no event waits for it (an early event
       between two short ones would otherwise fill both framing slots)
   * - ``disk_home_link_masked``
     - as ``disk_link_masked`` with a disk home link masked, while the right
       disk neighbor lists hits of that disk, which the store places from
       run address 88
   * - ``disk_table_switch_mid_event``
     - a bank switch in mid-event with the disk origins (tables 8 and 9)
       and the disk tolerances changed, writes to the busy bank refused,
       and a switch in the t0 cycle of an event
   * - ``disk_every_module``
     - disk home shares at the cap over all eight modules of both ends and
       full disk neighbor lists, with merging row pairs and equal leading
       edges, and no order error
   * - ``disk_order_errors``
     - a positive-end word after a negative-end one (home and neighbor), a
       reserved r segment, a clear disk bit and a wrong disk number, each
       one dropped word, and empty words that would fail these checks
   * - ``link_en_write_rule``
     - reset values of ``LINK_EN`` and ``DISK_Z``, writes taken while
       disabled with nothing in flight, refused while enabled, with an event
       in flight after a disable and with a partial strobe, then traffic with
       the new mask and the reset values again after a second reset. The new
       mask is written while an unaccepted event waits on two links, and
       neither the mask change nor the forced end of its last share counts
       as a missing TLAST

The detector model places five disks at each end at \|z\| = 1100, 1340,
1650, 2100 and 2700 mm. A helix crosses a disk where it meets the plane of
that disk with r from 224 to 1120 mm, and fires both rows of the radial
strips by the barrel rule with the pitch of layer 5, in the r segment
floor((r - 224) / 32). Each disk has its own inefficiency, and noise is
Poisson per disk, end and sector like the barrel noise. The tracks of the
disk tests add steep ones with \|cot(theta)\| from 1.0 to 3.4 to the
barrel tracks. The disk origins of the detector are checked against
table 8 of sectors -1, 0 and +1 and table 9. The overlap margins of the
disks are those of the geometry note.

With every disk link masked, which is the default, the barrel tests drive
nothing on the disk links.

The hit-store testbench in ``dv/unit/hit_store`` drives ``wac_hit_store``
alone with edge former beats and compares its road, quad and range reads
and its run bounds with the model. Its ``disks_masked`` tests send no disk
beat at all, with every disk link masked in ``open_link_en_i``. Its
``disk_home_masked`` tests mask one disk home link, and half the time a
second home link or the left disk neighbor, while the right disk neighbor
still lists hits of every disk. Its ``right_two_open`` test sends pairs of
open events whose shares on link 7 interleave. The newer event's hits of
one layer arrive ahead of the older event's hits with the same j, and the
newer event's home shares end just before its own index strobe, long after
the older event's index is ready. ``disk_right_two_open`` does the same on
link 14, where the newer event's hits of one disk arrive ahead of the older
event's hits with the same place over both ends. ``home_two_open`` (one home
link, drawn from the seed) and ``left_two_open`` (link 6) split both shares
inside one layer, so that each event sends hits of the layer after the other
event's. The splits are drawn until an older hit follows a newer hit of its
layer with a higher lead (home) or a lower lead (left), and each test fails
when no pair has one.

Every test of the hit-store testbench gives each home share words by hit
(pairs, ties and possible partners between and inside hits) and a clean
bit, and sends with each beat what the home edge former would: the hit's
bits known at the hit, the spoils of the two hits before it, and the clean
bit and tail count on the last beat. With each event's first barrel read of
a store it checks the certain-hold bits of the first and last eight home
addresses against the note, past hits that the order check dropped.
``own_pair``, ``own_tie``, ``own_partner`` and ``own_unclean`` raise the
share of pairs (70 %), ties and possible partners (35 % of the words) and
shares that are not clean (60 %).

The edge-former testbench in ``dv/unit/edge_former`` drives one home
barrel ``wac_edge_former`` with shares of two or three words and checks the
clean bit on each share's last beat. A share whose end comes with its TLAST
word is clean (``tlast_with_word``). One that is ended a cycle after its
last word (``forced_end``) or beside the next share's first word
(``end_beside_next_share``) is not, and neither is one whose leads decrease
(``lead_decreases``).

The seed generator and the r-phi pipeline have their own testbenches in
``dv/unit``, with an independent expected-value computation each. Duplicate
removal and the fitter have testbenches of their own that use the reference
model's functions. The duplicate-removal testbench drives its own S_FIT
strobe, and its ``late_*`` tests send one more candidate two cycles and one
cycle before it, in its cycle and three cycles after it. They check that
the first is kept and the others are dropped without a compare, with
``late_cand`` and counter 23.

The seed generator testbench checks the neighbor seeds against expected
anchors and inner hits that each test writes out, besides its model:

- ``neighbor_walk_order`` gives every anchor of both engines one seed and
  checks the order and owner of the seeds for five mixes of left, home and
  right anchors, among them runs without home anchors.
- ``neighbor_budget`` gives engine A eight left, 64 home and eight right
  anchors of one seed each, so that the 64 steps examine every neighbor
  anchor and leave the last 16 home anchors.
- ``neighbor_inner_edges`` pairs one anchor of each region with inner hits of
  layers 0 and 1 on both limits of what a neighbor holds (a home hit just
  received and one unit beyond it, on each side), with hits of the other
  region, with seven and eight home hits around the home_end = 16
  exception, and with limits past both ends of the phi range. Below
  home_end = 16 the testbench drives leads that would hold no home hit.

The r-phi testbench checks the candidate's copy bits, the fallback drops
of neighbor seeds and the cut drop one track per event. Its tolerance is 90
and its maxw 400 units in every layer, with N_SHARED 3 unless a case sets
it:

- ``redundancy_owner`` seeds P1 and P2 on tracks whose hits lie in a
  neighbor's region in some layers and at home in the others, in a bank
  with P0 enabled and in one without. A P2 candidate is dropped as
  redundant, with no flag, when its layer-5 hit lies in the region of its
  own anchor's side, and a P1 candidate with a layer-0 hit always, while P0
  is enabled. A kept neighbor candidate carries its owner and no copy bit.
- ``copied_edges`` builds home P0 candidates near one boundary whose hits
  the neighbor holds for certain, save one probe hit. The cases are listed
  below. Each case checks both copy bits, and the stimulus is checked: the
  probe on its edge or at its run address, and every other hit held for
  certain. The reference keeps the words of each home hit and share, and the
  store's bits that the testbench drives follow from it.
- ``own_pair`` moves a pair onto the same limits: its second word as word 7
  or 8 on the left, six or seven words above it on the right, and
  trail + tol - maxw on home_hi - margin or one below.
- ``own_not_alone`` and ``own_unclean`` take a probe that is held in every
  other way and give it a tie or possible partner, which r-phi sees only as
  a hit that does not stand alone, or a share that is not clean.
- ``cut_drop`` builds home P0 candidates whose hits in layers 0 to 2 the
  neighbor may hold, with the layer-2 hit on the limit (trail - maxw one
  below home_lo + margin on the left, lead + maxw on home_hi - margin on
  the right) or one unit past it, so that three or two hits count. The
  cases vary the cut list (none, the near side's list of layer 0, 2, 3 or
  5, or the other side's), N_SHARED (0, 2, 3, 4 and 7), a candidate that
  the neighbor copies, a P1 candidate, which is redundant first and sets no
  flag, and a neighbor's own candidate, which is never dropped. Each case
  is checked on its verdict, its ``xsec_drop`` flag and the number of hits
  that each neighbor may hold.

.. list-table:: Cases of ``copied_edges``
   :header-rows: 1

   * - Probe
     - Copied
     - Not copied
   * - layer-4 hit on the left, grid point 15
     - lead + tol = home_lo + margin - 1
     - lead + tol = home_lo + margin
   * - anchor on the left, grid point 17
     - the same
     - the same
   * - layer-4 hit on the right, grid point 16
     - lead + tol = home_hi - margin
     - lead + tol = home_hi - margin - 1
   * - anchor on the right, grid point 14
     - the same
     - the same
   * - layer-2 hit or inner hit on the left, behind seven or eight home hits
     - word 7, run address 15
     - word 8, run address 16
   * - layer-3 hit or anchor on the right, below seven or eight home hits
     - home_end - 8
     - home_end - 9
   * - layers 0 and 1 in the neighbor's region, the others at home
     - on either side
     -
   * - every hit in the neighbor's region, a neighbor candidate
     -
     - on either side

Every candidate of the testbench, the random tests included, is compared
field by field with the reference, owner and copy bits included. A fifth
of the random seeds that do not follow a track anchor on any hit of the
run, a neighbor's as well.

Coverage
--------

``make test`` builds every testbench with Verilator line and user coverage
(``--coverage-line --coverage-user``), and every test writes its own
coverage file into its build folder, ``tb/coverage/<test>.dat`` for the
top-level tests and ``unit/<unit>/coverage/<test>.dat`` for the unit
testbenches. ``make coverage`` merges these files with
``dv/coverage/wac_coverage.py`` and does not run the suite again. It runs
``make test`` first only when a file is missing or older than ``rtl/``.
``COVERAGE=0`` builds a testbench without the coverage flags. A test listed
in ``dv/tests/known_failures.txt`` can stop at an assertion before it writes
its file, so its coverage is not counted, and the report names it.

Only the files in ``rtl/`` are counted. The macro models in ``rtl/macros``,
the testbenches and the reference model are left out. Points are merged over
instances and testbenches by file, line, column and kind, so a line of
``wac_fifo`` is covered when any of its instances reaches it in any test.

We use these definitions:

- A line is a source line that carries at least one Verilator line or branch
  point. Points are placed on procedural statements, on declarations with
  an initial value and on the arms of ``?:``. A line is covered when one of
  its points was hit.
- A branch is one arm of a decision: the then and else arms of an ``if``,
  with the implied else of an ``if`` that has none, every arm of an
  ``if``-``else if`` chain, every case item including ``default``, and the
  two arms of a ``?:``. Verilator writes these points with the comments
  ``if``, ``else``, ``elsif``, ``case``, ``cond_then`` and ``cond_else``.
  Note that Verilator 5.052 records the arms of a chain and the case items as
  line points, and the BRDA records of ``verilator_coverage --write-info``
  leave them out, so the script counts the arms from the coverage files
  itself.

Some code carries no point and is not measured: a continuous assignment
without ``?:``, a function declared in a package, and a generate branch
that no instance elaborates.

Points are counted from time zero, so the random state before the first
reset can count an arm that no test reaches afterwards. Before the cover
tests, the second-event arms of ``wac_ingest_framer`` and the spill arm of
``wac_edge_former`` were counted only this way. We do not zero the counters at reset because Verilator
counts a straight ``always_comb`` block and a case on a parameter only once,
at time zero, and they would then read as missed. The cover points are
disabled in reset and are not affected.

The goal is 90 % of lines and 90 % of branches, for every unit and in total,
and at least one hit of every cover point. Each miss has a name, and a miss
that is listed by that name in ``dv/tests/known_failures.txt`` is reported
without failing the target.

.. list-table::
   :header-rows: 1

   * - Check
     - Name of the miss
     - Fails when
   * - lines of a unit, lines in total
     - ``coverage_line_<unit>``, ``coverage_line_total``
     - below 90 %
   * - branches of a unit, branches in total
     - ``coverage_branch_<unit>``, ``coverage_branch_total``
     - below 90 %
   * - cover point
     - ``cover_<name>``
     - not hit by any test
   * - coverage files and exclusions
     - none, never waived
     - a file is missing or unreadable, a line does not parse, an exclusion
       matches no point or has moved, or an excluded ``unreachable`` or
       ``tool`` point is hit

Units are groups of files:

.. list-table::
   :header-rows: 1

   * - Unit
     - Files
   * - ``top``
     - ``wac_top``, ``wac_rst_sync``
   * - ``config``
     - ``wac_config``, ``wac_config_tables``
   * - ``ingest``
     - ``wac_ingest*``, ``wac_event_timer``
   * - ``edge_former``
     - ``wac_edge_former``
   * - ``hit_store``
     - ``wac_hit_*``, ``wac_bin_index``, ``wac_fifo``
   * - ``seed_gen``
     - ``wac_seed_*``
   * - ``rphi``
     - ``wac_rphi*``, ``wac_cand_fifo``
   * - ``rz``
     - ``wac_rz*``
   * - ``dedupe``
     - ``wac_dedupe``
   * - ``fit``
     - ``wac_fit*``
   * - ``select``
     - ``wac_select``
   * - ``out_sched``
     - ``wac_out_sched``
   * - ``ram_wrappers``
     - ``wac_ram_1r1w``, ``wac_ram_1rw``

Exclusions
~~~~~~~~~~

Exclusions are listed in ``dv/coverage/exclusions.txt``, one per line with
the file, the line range, the kind and the reason. A range can be narrowed
to one kind of arm (``33-41:if``), which leaves the other points on those
lines counted. A line is never excluded only because no test reaches it.

.. list-table::
   :header-rows: 1

   * - Kind
     - Used for
     - Check
   * - ``simulation``
     - an ```ifndef SYNTHESIS`` block with assertion bookkeeping
     - the range must start at the ```ifndef`` and end at its ```endif``
   * - ``unreachable``
     - an arm that the design cannot take, backed by an assertion
     - fails when a point in the range is hit
   * - ``tool``
     - a point that Verilator 5.052 places but never counts
     - fails when a point in the range is hit

An entry that matches no coverage point fails as well, which catches most
entries that an RTL edit has moved. ``wac_coverage.py --missed`` lists
every missed line and branch.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are the ``WAC_COVER`` properties in the
RTL. ``make coverage`` prints the hit count of each.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Unit
     - What it shows
   * - ``ForcedInNewEvent``
     - ingest
     - a link's share of an open event is ended by force because a word of a
       newer event arrives first (the no-tlast flag)
   * - ``DisabledEventJoined``
     - ingest
     - a word taken while enabled joins an event that opened while disabled
   * - ``SecondOpened``
     - ingest
     - two events are opened in one cycle
   * - ``Reopened``
     - ingest
     - link 0 closes an event and a new one is opened in the same cycle
   * - ``CloseHeld``
     - ingest
     - the window of the newer open event has run out while the older one is
       still open, so its close waits
   * - ``MergeSeen``
     - edge_former
     - two edges of the staggered rows of one module merge into one hit
   * - ``SpillSeen``
     - edge_former
     - a new beat arrives while the spill register still holds the second
       beat of a TLAST word that did not merge
   * - ``LeftQueueFull``, ``RightQueueFull``
     - hit_store
     - a left or right neighbor queue of a bank, or both slots of a right j
       or k, are full
   * - ``RightWaitsForHome``
     - hit_store
     - a right-neighbor hit waits until the home hits of its buffer are
       written
   * - ``RightPassesEarlier``
     - hit_store
     - a barrel right hit is written while the hit of the same j that arrived
       before it still waits
   * - ``OrderErrorSeen``
     - hit_store
     - an order error is reported for a layer
   * - ``DedupeCoverForward``
     - dedupe
     - a candidate is compared with an entry written in the cycle before,
       through the forwarding path
   * - ``DedupeCoverReplace``
     - dedupe
     - a candidate replaces a kept duplicate that it beats
   * - ``DedupeCoverBlocked``
     - dedupe
     - a candidate is dropped because a kept duplicate beats it
   * - ``DedupeCoverCut``
     - dedupe
     - a candidate without a duplicate finds the kept list full
   * - ``DedupeCoverLate``
     - dedupe
     - a candidate arrives too late for its event's list and is dropped
   * - ``DedupeCoverNbrRemove``
     - dedupe
     - a neighbor candidate removes a kept track that yields to it
   * - ``DedupeCoverNbrSpares``
     - dedupe
     - a right neighbor candidate shares hits with a kept track that the
       right neighbor copies, and the track stays
   * - ``DedupeCoverNbrYield``
     - dedupe
     - a home candidate yields to an entry of the neighbor list and is dropped
   * - ``DedupeCoverNbrForward``
     - dedupe
     - a home candidate is compared with a neighbor entry written in the
       cycle before, through the forwarding path
   * - ``DedupeCoverNbrCut``
     - dedupe
     - a neighbor candidate finds the neighbor list full
   * - ``FitResidSat``, ``FitErrorSat``, ``FitWeightedSat``
     - fit
     - a residual, an error term or a weighted residual saturates at 16 bits
   * - ``FitChi2Sat``
     - fit
     - the chi-square of a fitted track saturates
   * - ``FitParamSat0``, ``FitParamSat1``
     - fit
     - the first or the second fitted parameter saturates at 18 bits
   * - ``FitDeltaSat16``
     - fit
     - the z correction saturates at 16 bits
   * - ``FitZ0RoundSat``
     - fit
     - the rounded z0 of an r-z fit saturates at 18 bits
   * - ``FitEmptyEvent``
     - fit
     - the fitter passes on an event without tracks
   * - ``FitUnfitted``
     - fit
     - a track leaves the fitter without fit results
   * - ``FitFullEvent``
     - fit
     - an event of 32 tracks ends at slot 31
   * - ``FitBackToBack``
     - fit
     - a fit starts while the previous event is still in the pipeline
   * - ``EventHeld``
     - select
     - an event is complete while the readout is busy, and waits
   * - ``HandoverAtSummary``
     - select
     - the next event is handed over in the cycle of the summary
   * - ``FullReadout``
     - select
     - 32 tracks of one event are read out
   * - ``ClassCut``
     - select
     - a class holds more than eight tracks and the cut flag is reported
   * - ``EmptyEvent``
     - select
     - an event has no track in any class
   * - ``LostAtSlot``
     - out_sched
     - tready is low at the release slot
   * - ``LostBusy``
     - out_sched
     - an event is lost because the output is still busy
   * - ``LostNoBuffer``
     - out_sched
     - an event is lost because it found no result buffer
   * - ``FullEvent``
     - out_sched
     - a header is released for an event of 32 tracks
   * - ``HeaderAfterLast``
     - out_sched
     - a header is loaded in the cycle in which the last beat of the event
       before is taken
   * - ``ThreeNewSeqs``
     - out_sched
     - three requests for new events arrive in one cycle
   * - ``SummaryTakesBuffer``
     - out_sched
     - the summary of an event is the first request for it and takes a
       buffer
   * - ``TableWrite``
     - config
     - a table word is written over APB
   * - ``FitStore``
     - config
     - the last word of a fit constant set is written and the set is stored
   * - ``FitRead``
     - config
     - a fit constant is read back over APB
   * - ``RefusedBusyWrite``
     - config
     - a write to the table data register of a bank in use is refused
   * - ``CounterSaturates``
     - config
     - the lost-event counter saturates

Formal properties
-----------------

The checkers in ``dv/formal`` hold concurrent SVA properties of the units
below and are bound to them, so the same properties are proved by SymbiYosys in
``make formal`` and checked by Verilator in every top-level test. An
assumption on a unit's inputs becomes an assertion in the top-level tests,
where the neighbouring units drive those inputs. ``make formal`` prints one
line per proof with its mode, depth and run time, and fails on any result
other than PASS.

Yosys reads the checkers with read_slang, which takes boolean properties
over ``$past`` values and no sequence or implication operators, so every
property is written in that form. k-induction closes at full size for the
output scheduler, the event timer and the counts of the candidate FIFO. The
FIFO's order property depends on the contents of its RAM, which the
induction step leaves unconstrained and read_slang cannot name, so it is a
bounded proof from reset at ``Depth`` 4. A cover run over the same ten
cycles (``cand_fifo_reach.sby``) must reach a tracked entry that follows a
wrap of the write pointer with three entries still ahead of it.
Where the RAM is cut out, the macro outputs are free inputs of the proof.

.. list-table::
   :header-rows: 1

   * - Property
     - Unit
     - Size
     - Mode and depth
   * - candidates held (RAM, read in flight and output buffer) equal pushes
       minus pops, and the RAM never holds more than ``Depth``
     - ``wac_cand_fifo``
     - ``Depth`` 128, RAM cut out
     - prove, k = 4
   * - the output is never empty for three cycles in a row while a
       candidate is held
     - ``wac_cand_fifo``
     - ``Depth`` 128, RAM cut out
     - prove, k = 4
   * - a tracked candidate, chosen by the solver, leaves at its place in
       push order with its own data, so none is lost, repeated or reordered
     - ``wac_cand_fifo``
     - ``Depth`` 4
     - bmc, 10 cycles
   * - no result buffer is both free and owned, and the free, waiting and
       presented buffers add up to eight
     - ``wac_out_sched``
     - full, RAM cut out
     - prove, k = 4
   * - a buffer is taken only from the free list and by one request, and is
       freed only by its owner
     - ``wac_out_sched``
     - full, RAM cut out
     - prove, k = 4
   * - no two waiting buffers hold the same sequence number
     - ``wac_out_sched``
     - full, RAM cut out
     - prove, k = 4
   * - every release strobe gives either a header taken in its slot cycle or
       exactly one lost count, and no lost count appears elsewhere
     - ``wac_out_sched``
     - full, RAM cut out
     - prove, k = 4
   * - s - t0 is at most 8 for every accepted event, and the starts of events
       in flight are at least 64 cycles apart
     - ``wac_event_timer``
     - full
     - prove, k = 3
   * - seed and fit strobes at s + 96 and s + 252, release strobe at
       t0 + 382, and every event in flight stays until its release strobe,
       which is never more than 380 cycles away
     - ``wac_event_timer``
     - full
     - prove, k = 3
   * - a lane that takes a hit keeps the larger lead and the smaller trail,
       and its new width is exactly mn - mx, so its sign is the live test
     - ``wac_minmax_lane``
     - ``Width`` 4
     - prove, k = 3
   * - over any sequence of skips and hits A or B, of any length, mx and mn
       are the largest lead and the smallest trail taken, and the lane is
       live exactly when mn - mx >= 0, an edge on mn = mx included, both as
       the r-phi width sign and as the r-z live bit
     - ``wac_minmax_walk``
     - ``Width`` 4
     - prove, k = 3
   * - each class count in the summary equals the tracks of that class that
       entered, dropped ones included, and a class reports min(count, Keep)
       tracks
     - ``wac_select``
     - ``NumTracks`` 3, ``Keep`` 2
     - bmc, 10 cycles
   * - a chosen track leaves exactly when fewer than ``Keep`` tracks of its
       class rank ahead of it (lower abs(rho), or equal abs(rho) and earlier
       fit order), and it leaves at that place in its class
     - ``wac_select``
     - ``NumTracks`` 3, ``Keep`` 2
     - bmc, 10 cycles
   * - classes leave in the fixed order, level 3 to 0 and side 0 before
       side 1, and abs(rho) never falls within a class
     - ``wac_select``
     - ``NumTracks`` 3, ``Keep`` 2
     - bmc, 10 cycles
   * - release strobes are never in two cycles in a row, and every event in
       flight marks its bank busy
     - ``wac_event_timer``
     - full
     - prove, k = 3
   * - an allocated entry takes the event's seq, t0, bank and hit-store
       buffer and keeps them until its release match, which gives a release
       strobe with that seq and t0 in the next cycle. seq advances by one per
       accepted event
     - ``wac_event_timer``
     - full
     - prove, k = 3 (``make formal-long``)
   * - an event opens a hit-store buffer only when every event in flight on
       that buffer has ended its reads (s + 176), and the index strobe of a
       buffer comes at s + 88 of the event that owns it
     - ``wac_event_timer``
     - full
     - prove, k = 3 (``make formal-long``)
   * - a buffer is unsealed from its open to its index strobe, sealed from
       then on, and ready for reads from eight cycles after the strobe until
       its next open
     - ``wac_bin_index``
     - bin counts cut out
     - prove, k = 3
   * - a kept hit is counted only while its buffer is open and never in its
       index strobe cycle, and a bank write is chosen for a buffer only while
       it is open or within seven cycles after its index strobe, so never
       while it is ready for reads and never again before its next open
       (the write lands one cycle after its choice)
     - ``wac_hit_layer`` with its bin index and write queues
     - full, bin counts and order-check leads cut out
     - prove, k = 10
   * - a table or fit RAM write never reaches a bank that an event in flight
       was framed under, nor the bank of an event in its t0 cycle or the
       cycle after, and a ``TBL_DATA`` write to a busy bank answers PSLVERR
     - ``wac_config`` with the ingest's enable and bank register
     - tables and fit RAMs cut out
     - prove, k = 3
   * - the active bank changes exactly at the end of a switch access. An
       event whose t0 is the switch cycle keeps the old bank, and an event
       one cycle later takes the new one
     - ``wac_config`` with the ingest's enable and bank register
     - tables and fit RAMs cut out
     - prove, k = 3
   * - a bank's table outputs change only after a table write to that bank
     - ``wac_config``
     - full, fit RAMs cut out
     - prove, k = 3 (``make formal-long``), not yet closed

The proofs rest on these assumptions:

- The candidate FIFO never holds more than ``Depth`` candidates, output
  buffer included. It has no full output, so r-phi must keep within it.
- Release strobes are at least two cycles apart. The timer keeps them 56
  apart, and two is enough to tell the slots of neighbouring events apart.
- The timer's ``time_i`` advances by one per cycle, and an event is
  allocated only when it is neither early nor an overrun.
- Every lane value lies in one window of half the signed range, anywhere in
  it. This is what keeps the minmax differences from overflowing, and
  phi0 values in ``Phi0W`` bits meet it. An unordered hit is allowed.
- The fitter numbers events in order, ends each one with a last beat, sends
  no track after ``NumTracks`` classed tracks of an event, and sends nothing
  while the selector's rank table holds a finished event. The selector is
  never stalled.
- The bin index sees each buffer opened, then indexed once, then opened
  again at least 88 cycles after its index strobe. Index strobes are at
  least nine cycles apart, and a buffer is never opened and indexed in the
  same cycle.
- The layer store sees buffers opened and indexed in turn (0, 1, 2, 0),
  never opens a buffer that is still filling, and opens one only while at
  most one other buffer is filling or was indexed less than 16 cycles
  before. The timer keeps the last gap at 32 cycles or more, because the
  index strobe of event n - 1 comes by s + 24 of event n and the open of
  event n + 1 no earlier than s + 56.
- Each stream into a layer store (home, left and right) sends hits of an
  event only while its buffer is open and not in its index strobe cycle,
  sends none after the last beat of its share, and starts the share of an
  event only after the share of the older open event has ended. The home
  share ends no later than the index strobe. The neighbor streams keep at
  most eight hits per layer, as the RTL assertions ``LeftOverCap`` and
  ``RightOverCap`` require.
- An APB access phase follows its own setup phase, or an access phase
  that waited through reset, because PREADY is the synchronized reset. The fitter reads fit constants only
  from a busy bank.
- The framer opens an event only while the registered enable is set, and
  the event takes the registered active bank. The bank-switch proof models
  this register of ``wac_ingest`` in its wrapper, and the checker asserts
  it on the real ingest in the top-level tests.

In the FIFO proof the tracked push carries a one in bit 0 and every other
push carries zero, which keeps the RAM words cheap to solve. Any lost,
repeated or reordered entry still reaches the output at the tracked
position for some choice of the tracked entry. The top-level tests check
the same property on the real candidates. There the next push is tracked
as soon as the previous tracked entry has left.

The lane proof runs on ``wac_minmax_walk``, a harness that holds one
lane's bounds and offers hits A and B at every step to two copies of
``wac_minmax_lane``, the module that ``wac_rphi_stage`` and
``wac_rz_step`` use for every lane. The step properties are bound to every
lane of both views in the top-level tests. The walk properties follow from
them by induction, so they hold for six layers and for any other number.
The same walk also closes at ``Width`` 18.

The selector is too deep for induction, so its proof is bounded. The
checker follows one event and one track of it, both picked by the solver,
and the chosen track carries a one in phi0 where every other track carries
zero. In the proof abs(rho) and the pT limits stay below 8, the limits are
fixed, and the payload fields other than rho and phi0 are zero. Ten cycles
take one event of three tracks from reset to its summary, and the cover run
``select_reach.sby`` must reach that summary with all three tracks entered
and the chosen one dropped. An event that waits for the readout of the
one before it is longer than ten cycles and is checked only in the
top-level tests. There the checker follows each event that starts while it
follows none, and chooses the event's first track.

``make formal-long`` runs the proofs in ``dv/formal/long``, which take
several minutes each and stay outside CI. The table proof spends most of its
time elaborating the flop tables, and the event-order proof needs the
timer's pairwise invariants at every step. The event-order proof closed
(about 4.5 minutes of CPU time). The table proof ran out of its 15 minutes
on a loaded machine, so until it closes ``TablesHeld`` is checked only by
the bound checker in the top-level tests.

Fixed latency
~~~~~~~~~~~~~

The end-to-end rule (the header of every accepted event is presented at
t0 + 384 or the event is counted lost in its slot, and headers leave in
sequence order) is the composition of the timer and output scheduler
proofs. ``release_o`` of the timer drives ``release_i`` of the output
scheduler directly in ``wac_top``, with the same clock and reset.

- Timer. An event accepted at t0 stays in flight until its release match
  (``EntryHeldToRelease``), and every release strobe comes at t0 + 382 of
  the descriptor it carries (``ReleaseAtOffset``). That the entry keeps its
  seq and t0 and that its match gives the strobe with them (``EntryOpened``,
  ``SeqCounts``, ``EntryKept``, ``EntryReleased``) is proved by the
  event-order proof.
- Output scheduler. A release strobe gives, two cycles later at t0 + 384,
  either a header with the strobe's seq taken in its slot or exactly one
  lost count, and a lost count appears only next to a slot
  (``SlotStartOrLost``, ``LostOnlyNearSlot``).
- The scheduler's only assumption on the timer, ``ReleasesApart``, is the
  timer's assertion ``ReleaseOneCycle`` on the same wire. The timer's own
  assumptions (``TimeSteps``, ``AllocOnVerdict``) are properties of
  ``wac_ingest``, which the top-level tests check together with the RTL
  assertion ``AllocEarly``.

Sequence order follows from these. Seqs are given in allocation order, an
allocation takes t0 from the advancing ``time_i``, and the release strobe
comes at the fixed offset t0 + 382. Release strobes, and so the slots,
therefore come in seq order, and each slot shows its own seq or counts a
loss. The top-level tests check the order directly with the scoreboard.

Hit-store buffers
~~~~~~~~~~~~~~~~~

A hit-store buffer is owned by its event from t0 to the end of its reads
at s + 176 (S_SEED + 80). The event-order proof shows that a new event gets
a buffer only when every event in flight on it has ended its reads
(``OpenAfterReads``), so a buffer is never handed to two events that still
use it, and that the index strobe of a buffer comes at s + 88 of its owner.
With the open strobe one cycle after the allocation and starts at least 64
cycles apart, these give the strobe rules that the bin index proof
assumes. The bound checkers assert those rules on the real strobes of all
six layers in every top-level test. The bin index proof then shows that the
buffer is ready from s + 96 until its next open, which covers every read
from S_SEED to s + 176.

The write proof (``hit_writes.sby``) runs on one layer store, which holds
the order check, the write queues, the bank arbitration and the bin index.
The RAM macros lie in the read copies outside it. The proof takes the phase
of each buffer from the bin index checker, so both checkers are read
together. It shows that no kept hit is counted in a buffer from its index
strobe to its next open, which is the formal form of ``CountAfterSeal``.

Bank writes can follow the strobe. A right hit waits in its slot until the
home share of its event has ended, and the home share may end in the strobe
cycle itself. The proof assumes nothing about the order in which a link
sends the shares of two open events, home, left or right. Its invariants
state instead that the two slots of a right j hold hits of two different
buffers, each of a buffer that is filling or draining, and that a slot of
an indexed buffer is ready from the second cycle after the strobe, with its
address at home_end + j. The proof shows that every such write lands within seven
cycles of the strobe, before the buffer is ready at eight, and that nothing
reaches the buffer again until its next open. This covers ``WriteAfterSeal``
and matches the budget in the design note, where the last hit is written by
s + 96. The induction needs k = 10 to span that drain window, and the proof
takes about four minutes. In the top-level tests the checker also asserts
these rules as sequences on all six layers, and the cover
``WriteWhileSealed`` counts writes that land after the strobe.

The stricter rule, that no bank write reaches a sealed buffer, does not hold
under these assumptions. In the counterexample buffer 1 is opened, a right
hit with j = 0 arrives for it in the next cycle and queues, and the last
beat of the home share comes together with the index strobe of buffer 1.
The right hit is then written to bank 0 of buffer 1 two cycles after the
strobe, while the buffer is sealed. The bin counts are already complete at
that point, so the index is not affected.

Bank switch
~~~~~~~~~~~

An event is framed under the bank that was active in its t0 cycle, because
the ingest registers ``active_bank_o`` together with the link words. The
configuration proof shows that the active bank changes in the cycle after
the switch access, so an event whose t0 is the switch cycle keeps the old
bank. The timer proof shows that every event in flight holds its bank busy
(``EntryBankBusy``), and the configuration proof shows that no table or fit
RAM write reaches a busy bank, nor the bank of an event in its t0 cycle or
its allocation cycle, before the busy flag rises.

Planned cases
-------------

- An analytic turn-on of the r-z view, so that ``turn_on_measured`` can draw
  z0 and cot(theta) over the whole luminous region and grid.
