Design review
=============

The plan was broken on purpose before the RTL was written. Reviewers who had
only the requirements and the plan walked concrete cases through it and
reported faults they could show. A second reading later added the rows
marked R2, a review of the back end's specification added the rows marked
R3, a review of the feature-complete build added the rows marked R4, the
unit layouts added the row marked R5, and the boundary efficiency tests
added the row marked R6. The plan for the endcap disks was reviewed once
before its design, by a reviewer who had the requirements, the plan and the
specification of version 1.0, and its findings are the rows marked EC.
Defects found in the built block are the rows marked R7 and R8.
Every row below held for the plan,
and the fix is now part of the specification. The last column names the
test or run that covers the row, and says so where it does not exist yet.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - With two kept-list buffers, event N is still being fitted when event
       N + 2 reaches duplicate removal, so N's tracks are overwritten or N + 2
       is compared against N's tracks. The selector store overlaps the same
       way.
     - high
     - Three buffers by hit-store buffer number for the kept list, and a free
       list of result buffers at the output.
     - ``back_to_back_caps``, ``tracks_32_on_time``, ``dedupe_back_to_back``
       and ``fit_back_to_back`` (unit).
   * - 2
     - Duplicate removal compares each candidate with 32 kept entries in one
       cycle, which a regfile with one or two read ports cannot serve.
     - high
     - Compare fields in flops, only the fit payload in a regfile.
     - ``dedupe_*`` (unit), ``dedupe_shared_hits``.
   * - 3
     - Seed pairs run one after another. At 64 layer-5 hits P0 alone uses the
       whole budget and the fallback pairs never run.
     - high
     - Two engines walk layers 5 and 4 at once and share two seed slots per
       step, P0 ahead of P1 (see R4-2 for the order between the engines).
     - ``crowded_budget`` and ``alternate_priority`` (seed generator unit
       tests), ``caps_overflow_then_clean``.
   * - 4
     - A road lookup at the bin start with two reads misses a true hit that
       starts below the window, and two early hits in the bin take both
       slots.
     - high
     - Look up at the window's low edge minus the largest hit width, read four
       consecutive hits from four banks, keep the first two that overlap.
     - ``window_straddle``, ``crowded_bin``, ``rphi_four_read`` (unit).
   * - 5
     - A home hit and a neighbor hit reach one bank in the same cycle, and a
       lagging link's words meet the next event's words on one write port.
     - high
     - Neighbor FIFOs, home first on each bank, all writes done before the
       index is built, with an assertion that nothing is lost.
     - ``full_overlap_lists``, ``lagging_links_two_open``.
   * - 6
     - Two seed slots can write two candidates in one cycle, and one event's
       late candidates queue with the next event's early ones.
     - medium
     - Candidate FIFO banked by write parity, depth 64 plus skid, overflow is
       an assertion.
     - ``back_to_back_caps``, ``rphi_back_to_back`` (unit).
   * - 7
     - Enable set in mid-crossing releases a partial event, and a threshold
       written late in an event splits its tracks between two definitions.
     - high
     - Enable and disable act at event boundaries, and every parameter is
       banked with the tables and latched per event.
     - ``enable_disable_mid_event``, ``bank_switch_mid_event``.
   * - 8
     - Sampling TREADY one cycle before the slot releases an event late and
       uncounted, or discards one whose slot was open.
     - high
     - The header is presented at the slot whatever TREADY is, and an event
       whose header is not taken in that cycle is closed by one lost-marked
       beat.
     - ``tready_low_at_slot``, ``tready_low_before_slot``,
       ``tready_low_across_next_slot``.
   * - 9
     - At the caps t0 comes from a neighbor link, and a two-cycle stall there
       makes the next on-time event look early.
     - high
     - Start jitter of 8 cycles, with s = max(t0, s_prev + 64).
     - ``stalls_at_event_start``, ``back_to_back_caps``.
   * - 10
     - A fallback P2 track whose layer-5 hit is in the neighbor is reported
       by this sector with five hits and by the neighbor's P0 with six.
     - high
     - As R8-3. This sector runs the neighbor's P0 seed of the track and
       yields its P2 candidate to that copy.
     - ``no_track_in_two_sectors``.
   * - 11
     - A lowest-pT track has five hits here and its layer-5 hit in the
       neighbor, which never received this sector's inner hits. The first
       form of the rule dropped it and nobody reported it.
     - high
     - As R8-3. A home candidate yields only to a neighbor candidate that
       this sector builds from the neighbor's anchor and hits that the
       neighbor holds, so a neighbor that never received the inner hits
       has no copy to yield to.
     - ``lowest_pt_crosses_neighbor``, which fails on one track that both
       sectors yield (README, Known issues).
   * - R2-1
     - TREADY low from 390 to 550 holds event N while events N + 1 and N + 2
       are lost, and event N + 3 writes its results into N's buffer, so N's
       remaining beats carry N + 3's tracks.
     - high
     - Eight result buffers on a free list, each freed only when its last beat
       is taken or its event is lost unpresented.
     - ``tready_low_across_next_slot``.
   * - R2-2
     - A noise hit that fits in phi but not in z wins a layer by the hit
       count, and the r-z stage then kills the whole candidate, so the track
       is lost.
     - high
     - The seed generator tests every pair for a cot(theta) point, and
       r-phi entry picks the seed's cot(theta) lanes and refuses a hit
       outside the layer's z window. The r-z stage also drops a hit that
       leaves no live lane and keeps the candidate when it still meets its
       threshold.
     - ``rz_noise_fits_phi_not_z``, ``z_noise_missing_layer``,
       ``z_noise_first_in_phi`` and ``z_no_cot_point``
   * - R2-3
     - Three seed pairs find every clean track three times, so 64 candidates
       cover only about 21 tracks, and 32 cannot be fitted.
     - high
     - With P0 enabled, P1 candidates with a layer-0 hit and P2 candidates
       with a home layer-5 hit are dropped before the cap.
     - ``many_tracks_noise``, ``rphi_redundancy`` (unit).
   * - R2-4
     - A track near the boundary has a compatible layer-5 hit on each side,
       so both sectors' P0 seeds report it with the same inner hits.
     - high
     - As R8-3. Of two sectors that both build a track, the left one keeps
       it.
     - ``no_track_in_two_sectors``, ``boundary_layer5_both_sides`` and the
       duplicate-removal unit tests ``nbr_left_removes`` and
       ``nbr_right_copied``.
   * - R2-5
     - Enable comes while link 0 has already ended event N and link 1 has
       not. Link 0 is then ignored for event N + 1, which is released with a
       layer missing and no flag.
     - high
     - Framing runs while the block is disabled, and an event that opens
       before the enable is never released, so the first event after the
       enable opens after it and is whole.
     - ``enable_first_event_whole`` and ``enable_disable_mid_event``.
   * - R3-1
     - The r-z lanes are points 2.4 / 31 apart in cot(theta), which moves z0
       by 58 mm between layers 0 and 5 from one point to the next, against
       32 mm segments. A clean track with z0 = -2.44 mm and cot(theta) =
       0.9357 loses its layer-3 and layer-4 hits in r-z and falls below its
       hit threshold. About 3 % of clean tracks were lost in a model of the
       rule.
     - high
     - A z tolerance per layer widens every z extent, as the phi tolerance
       does in r-phi (17, 12, 7, 3, 10 and 17 mm for the reference tables).
     - ``rz_edge_min_equals_max``, ``efficiency_smoke``. The analytic
       turn-on does not include the r-z view yet.
   * - R3-2
     - If the first 32 seed steps give no candidate and the last 32 give
       64, the last candidate leaves the FIFO for r-z about s + 232, and r-z
       and duplicate removal must finish within 20 cycles of S_FIT.
     - high
     - r-z takes 11 cycles and duplicate removal 2, so the last candidate is
       in the kept list by s + 245. The budget rows are in the design note.
     - ``cand_drain_worst_case`` builds the worst case and measures the
       margin at S_FIT, and ``back_to_back_caps`` and
       ``random_caps_back_end`` print it for their own events.
   * - R3-3
     - The memory table left out table 5 (34 kbit per bank) and the
       kept-list payload (22 kbit), both over the 4,096-bit limit for flops.
     - medium
     - Both are in RAM macros and in the memory table.
     - ``make synth`` macro count.
   * - R3-4
     - With a table 4 whose compatible points are not contiguous, a wide
       pick can hold no live lane, and a candidate with a threshold of two
       or less would leave with no live r-z lane.
     - low
     - Such a candidate is dropped like one with no compatible point.
     - The reference model and the r-z assertion on the reported lane.
   * - R4-1
     - With 32 mm z segments over +-1,024 mm and a luminous window of
       +-150 mm, most noise pairs have no compatible cot(theta) point, but
       each still took an r-phi entry slot and a seed step before it was
       dropped at entry. At five tracks and eight noise clusters per layer
       about 9 % of tracks were lost with ``seed_cut`` set.
     - high
     - The seed generator tests every pair's cot(theta) points before the
       arbiter, and a pair that fails takes no step, slot or place among the
       128 seeds.
     - ``efficiency_all_layers_busy``, ``efficiency_one_missing_busy`` and
       the seed generator's unit test ``cot_edge``.
   * - R4-2
     - Engine A had fixed priority. When every item of the layer-5 walk
       held two seeds, engine B never got a slot, and a track missing layer
       5 was lost (61 % efficiency with layer 5 missing at the busier point).
     - high
     - Engine A has priority in even steps and engine B in odd steps.
     - ``p2_track_under_engine_a_load`` and the seed generator's unit test
       ``alternate_priority``.
   * - R4-3
     - A bank switch from a W_IN of 80 to a W_IN of 8 let the newer event
       close while a cluster of the older event's share was still pending in
       an edge former, so the end marks of one link left out of order.
     - high
     - Events close in t0 order. An event whose own close comes while an
       older event is open closes in the cycle after the older one.
     - ``window_shrink_close_order``.
   * - R4-4
     - A candidate that reached duplicate removal after its event's S_FIT
       was an assertion failure in simulation and was lost without a count
       in the chip.
     - medium
     - From the cycle before S_FIT on, it is dropped, counted in counter 23
       and flagged ``late_cand``. The budget keeps every candidate ahead of
       that cycle with legal input.
     - ``cand_drain_worst_case`` (margin at S_FIT) and the duplicate-removal
       unit tests ``late_two_before``, ``late_one_before``, ``late_at_fit``
       and ``late_after_fit``.
   * - R4-5
     - A P2 candidate takes a layer-5 hit of the right neighbor that lies
       below home_hi, and its layer-5 window ends below home_hi. The rule
       checked a neighbor only when the window crossed the boundary, so this
       sector kept the track that the neighbor's P0 also reports. Found by a
       soak of the randomized tests on new seeds.
     - high
     - As R8-3. The neighbor's own P0 seed of its layer-5 hit is run here,
       whatever the P2 candidate's window.
     - ``no_track_in_two_sectors_overlap`` (the soak's seed) and
       ``no_track_in_two_sectors_overlap_left`` (the left-side mirror).
   * - R5-1
     - Every sub-module that read a table took both banks of the whole table
       as a port: 6,816 bits on ``wac_rz_step``, 7,533 on
       ``wac_rphi_stage``, 6,326 on ``wac_seed_cot`` and 9,961 on
       ``wac_edge_former``. A flat netlist drops the unread bits, but the
       layout of a sub-module alone keeps every pin, and all four layouts
       stopped in pin placement or detailed routing.
     - medium
     - Each port carries only the rows that its module reads, cut in the
       parent (design note, "Table reads"). Behaviour is unchanged.
     - ``make test`` and ``make formal`` unchanged. ``make pnr`` is clean
       for ``wac_rz_step``, ``wac_edge_former``, ``wac_seed_cot`` and
       ``wac_rphi_stage`` at one hypothesis.
   * - R6-1
     - A noise cluster in the left sector's layer 5 overlaps the right
       sector's P0 window in phi but not in z. It counted for the ownership
       rule, so the right sector dropped its P0 candidate, and the left
       sector's P2 candidate read the true hit and was dropped as well.
       Seven of 10,000 edge tracks were reported by neither sector.
       Counting only reads inside the candidate's layer-5 z window kept
       them, but a P2 candidate with a noise layer-4 anchor then missed the
       true hit in z, and two of 4,000 tracks were reported by both sectors.
     - high
     - As R8-3. No read of the neighbor's list decides by itself. A
       neighbor candidate is built with the cot(theta) test of its seed and
       goes through r-z like a home candidate, so a cluster that fits in
       phi but not in z builds none.
     - ``ownership_z_incompatible_left``, ``ownership_z_compatible_left``,
       ``efficiency_boundary``, ``efficiency_boundary_busy`` and
       ``no_track_in_two_sectors*``.
   * - EC-1
     - With one endcap family (L0, L1, D0 to D3), a track at \|cot\| = 4 and
       z0 = +60 mm misses L0 and L1 and is never seeded. Above \|cot\| = 2.36
       it misses L1, so it has five surfaces at most and none may be missing.
     - high
     - Families Fk of L0 to Lk and disks D0 to D(4 - k), five disks per end,
       disk Dj in slot 5 - j, and a range of \|cot\| up to 3.4, where every
       track crosses L0.
     - The coverage check of ``make tables`` at the corners and on a scan
       (``geometry.rst``, Disks). Efficiency per family is not built yet.
   * - EC-2
     - At 3 GeV and \|cot\| near 1.1, a track's L5 hit and its disk anchor
       lie about 1,970 phi units apart, so about 8 % of these tracks have a
       sector edge between them. One sector keeps the track by its L5
       anchor and the other by its disk anchor.
     - high
     - The ownership rule reads the neighbor's slot-5 overlap in both runs
       of store 5 for every family, which needs one more road-read copy of
       store 5.
     - The store 5 read copy is built. The rule and its two-sector test
       belong to the disk track path, which is not built yet.
   * - EC-3
     - cot(theta) in 18 signed bits at 2^-16 saturates at 2.0, and the fit
       constants per mask and region miss least squares by hundreds of LSB
       for disk hits, whose lever arm moves with z0.
     - high
     - A track word with a cot(theta) LSB chosen by family, and per-track
       coefficients from the normal equations with a loaded reciprocal
       table.
     - Table 15 holds the reciprocal seeds and weights. The fit of disk
       tracks is not built yet.
   * - EC-4
     - With disk modules in rings that overlap in phi, module order is not
       phi order, so an inner-ring noise cluster before the track's
       outer-ring cluster makes the track hit an order error.
     - high
     - A disk's modules in a sector are phi wedges across its whole r
       range, so module order is phi order. The order check runs per end.
     - ``disk_every_module`` and ``disk_links_at_caps``, compared with the
       model, with no order error.
   * - EC-5
     - Two end runs of 80 addresses beside the barrel run need 240
       addresses, 30 words per bank and 90 for three buffers, past the
       64-word macros. Hit addresses outgrow 7 bits.
     - high
     - The two end runs of a disk share one region of 88 addresses and fill
       it from both ends, 168 addresses and 63 of 64 words in all. Hit
       addresses are 8 bits.
     - ``disk_full_overlap_lists`` and ``disk_links_at_caps``, the
       hit-store unit testbench at both ends' caps, and the assertion that
       no run overruns its region.
   * - R7-1
     - A link two events behind at enable sends tags that the other links
       sent while arming. The four-entry record loses one in the arming
       cycle and is cleared at the first event, so the stale shares open
       events, which are released with ``no_tlast`` or dropped as early
       with the real events after them.
     - high
     - As R8-1. The stale shares belong to events framed while the block
       was disabled, so they are late words.
     - ``enable_two_behind``, ``enable_stalled_share`` and
       ``enable_stale_word_lagging``.
   * - R7-2
     - A late word after a re-enable cleared the record, so a recorded tag
       opened an event and the next real event was early.
     - high
     - As R8-1. No record exists.
     - ``enable_late_word_after_reenable``.
   * - R7-3
     - With the block disabled, a link's words of a newer event come while
       its share of the older one is open. The row merge paired the older
       event's pending cluster with the newer event's first cluster, and
       the older share's end emitted the newer event's cluster.
     - high
     - Clusters pair only within one event, and a share end emits only a
       pending cluster of its own event.
     - ``row_merge_two_events``, ``row_merge_two_events_at_close`` and
       ``row_merge_pending_at_end``.
   * - R7-4
     - An unarmed link or one with a recorded tag takes no step 2 or 4, so
       its older share that a newer tag would end is ended at the window
       close without ``no_tlast``, and a word of an ended share is a
       disabled drop rather than a late word.
     - low
     - As R8-1. Every word takes the same framing steps whether the block
       is enabled or not.
     - ``cover_unaccepted_join``.
   * - R7-5
     - Eight home clusters of the left sector just below the boundary take
       all eight layer-5 road reads of a P2 road, so the right sector's
       true hit is never tested and the track is reported by both sectors.
       The rule also misses a neighbor's curvature point outside the
       candidate's lanes and a home hit past address 15 that holds one of
       the eight nearest cluster words after a row merge.
     - high
     - As R8-3.
     - ``no_track_in_two_sectors_crowded_edge`` and
       ``no_track_in_two_sectors_far_receive``.
   * - R7-6
     - A link holding shares of two open events sends the older event's
       hit after the newer event's. A right-neighbor hit of the older event
       waited behind the newer one's in a first-in, first-out queue and was
       written after its index was ready, and every order check compared
       hits of the two events.
     - high
     - Right hits of one place wait in two slots chosen in any order, on
       the barrel and disk ends, and every order check keeps its last lead
       per event.
     - ``row_merge_two_events_right``, ``row_merge_older_pending_after_newer``
       and the hit store unit tests ``right_two_open``, ``home_two_open``,
       ``left_two_open`` and ``disk_right_two_open``.
   * - R8-1
     - With tags that recur every 32 events, an arming that lasts longer
       than the cycle records every tag, no word can end the record, and no
       event ever opens. A link that lags by one event period at the enable
       sends a stale share whose tag the other links sent before the
       enable, which the record never saw, so it opens an event and makes
       the first real event early.
     - high
     - No record. Framing runs while the block is disabled, events that
       open then are unaccepted, and they count among the last four framed
       events of step 1, so a stale share is a late word. A link that lags
       further behind than that opens events with its stale shares, which
       can make other links' events early.
     - ``enable_all_tags_seen``, ``enable_lag_inside_window`` and
       ``enable_tag_recurs``. ``lagging_link_far_behind`` shows the
       remaining case and fails (README, Known issues).
   * - R8-2
     - A late word ended its link's unfinished share in every other open
       slot, so a tail that came after its event's close ended the link's
       share of the newer event, and the link's word of that event then
       came after its close and was lost.
     - high
     - Step 1 takes the late tags of closed events before step 2, so a late
       word ends no share.
     - ``late_tail_after_close``.
   * - R8-3
     - The fix of R7-5 tests the left neighbor's layer-5 list only at a P0
       or P1 candidate's live lanes. The neighbor's P0 seed of its own
       layer-5 cluster and the track's layer-0 hit is compatible one point
       below them, so the neighbor reports the track with that cluster and
       this sector reports it with all six hits. The same gap holds for a
       P2 candidate whose lanes miss the track, an anchor far inside the
       neighbor and an anchor that the neighbor pairs differently.
     - high
     - Each sector runs the neighbors' own seeds on the anchors it
       receives, with the inner hits that the neighbor holds, through r-phi
       and r-z. Duplicate removal takes a home candidate and a neighbor
       candidate that share N_SHARED hits for one track, and the home one
       yields when the neighbor is on the left or does not hold every hit
       of it for certain. A track is lost when this sector cannot show
       that the right neighbor copies its candidate and that neighbor
       builds the copy all the same (algorithm note, "Candidates that a
       neighbor copies").
     - ``no_track_in_two_sectors_lane_edge``,
       ``no_track_in_two_sectors_far_anchor``,
       ``no_track_in_two_sectors_paired_apart`` and
       ``no_track_in_two_sectors_mirrored``.
       ``no_track_in_two_sectors_p2_lanes`` reaches no event and fails
       (README, Known issues).
