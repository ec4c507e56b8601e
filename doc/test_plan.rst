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
     - two compatible hits in one layer of a road (known failure)
   * - ``window_straddle``, ``crowded_bin``
     - the four-read road rule (``window_straddle`` is a known failure)
   * - ``caps_overflow_then_clean``
     - cluster and seed caps, then a clean event
   * - ``back_to_back_caps``
     - one event per 64 cycles at the caps with stalls, release margin
   * - ``lagging_links_two_open``, ``stalls_at_event_start``, ``early_event``
     - framing with two open events, start jitter, an early event
   * - ``full_overlap_lists``
     - eight overlap clusters per layer on both neighbors, the cut mark
   * - ``enable_disable_mid_event``, ``enable_first_event_whole``
     - enable and disable at event boundaries
   * - ``bank_switch_mid_event``
     - a switch requested in mid-event, a write to a busy bank
   * - ``reset_mid_traffic``
     - reset in mid-traffic, a link word and an APB read in the first cycle
   * - ``tready_low_at_slot``, ``tready_low_before_slot``,
       ``tready_low_across_next_slot``
     - the lost-event rules at the output
   * - ``lowest_pt_crosses_neighbor``, ``no_track_in_two_sectors``
     - ownership across sectors, checked against the neighbor sectors run
       through the reference model
   * - ``efficiency_smoke``
     - efficiency for a few hundred single tracks above 3 GeV

The seed generator and the r-phi pipeline also have their own testbenches in
``dv/unit``, with an independent expected-value computation each.

Planned cases
-------------

- Efficiency over 10,000 tracks with noise, with all layers hit and with one
  layer missing, and the measured turn-on against ``make tables``.
- A noise hit that fits a road in phi but not in z, once the r-z stage and
  the z window at r-phi entry exist.
- A directed case with a fitting layer-5 hit on each side of a sector
  boundary.
- Back-to-back events with 32 tracks each through the kept list, the fitter
  and the selector.
- Fitter accuracy against a double-precision least-squares fit.
