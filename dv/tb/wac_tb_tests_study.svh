  // ==========================================================================
  // OWNERSHIP STUDY, MODEL ONLY
  // ==========================================================================
  // Runs the event generation of the test named by +STUDY and evaluates every
  // sector with the model alone. The block only loads its tables, so that the
  // random state at generation is the one the test has. The generated events
  // are taken off the link queues before they are sent.
  class wac_test_own_study extends wac_test;
    wac_test target;
    int      by_sectors[8];  // tracks by the sectors that report them, bit 0 for sector -1

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
    endfunction

    virtual function void configure();
      target.env = env;
      target.configure();
    endfunction

    // SECTOR RESULTS
    // A model result as an output event, so that the tests' own matching applies.
    function wac_rx_event rx_of(wac_result result);
      wac_rx_event rx_event = new();
      rx_event.header[45:24] = header_flags(result.flags);
      rx_event.header[99:94] = 6'(result.tracks.size());
      foreach (result.tracks[k]) rx_event.beats.push_back(result.tracks[k].beat);
      return rx_event;
    endfunction

    function wac_result home_result(wac_gen_event ev);
      return env.probe(env.tables[target.active_bank], ev.words);
    endfunction

    function void tally(bit left, bit home, bit right);
      by_sectors[{right, home, left}]++;
    endfunction

    function void show_tally(string sectors);
      int total = 0;
      int several = 0;
      foreach (by_sectors[mask]) begin
        total += by_sectors[mask];
        if ($countones(mask) > 1) several += by_sectors[mask];
      end
      $display("STUDY %s seed %0d: %0d tracks, %s, sector -1 alone %0d, sector 0 alone %0d, sector 1 alone %0d, two or more sectors %0d, none %0d",
               target.name, seed, total, sectors, by_sectors[1], by_sectors[2], by_sectors[4],
               several, by_sectors[0]);
    endfunction

    function void take_off_links();
      foreach (env.links[link]) env.links[link].flush();
    endfunction

    // TWO SECTORS, 0 AND 1
    task study_pair(wac_test_crowded_edge test);
      wac_test_sector_pair pair;
      wac_gen_event        events[$];
      int                  reached = 0;
      bit                  searched;
      searched = $cast(pair, test);
      test.setup();
      for (int i = 0; i < test.num_events; i++) begin
        string        placement;
        bit           hit = 0;
        wac_gen_event ev;
        if (searched) begin
          pair.probes = 0;
          ev = pair.pair_event(test.next_tag, i, placement, hit);
        end else begin
          ev = test.crowded_event(test.next_tag, placement);
        end
        if (ev == null) begin
          fail("stimulus: the placement search found no track");
          return;
        end
        reached += int'(hit);
        if (searched) placement = {placement, hit ? ", case reached" : ", case not reached"};
        $display("INFO %s: track %0d, %s", test.name, i, placement);
        events.push_back(ev);
        void'(test.send_next(env.cycle + 8 + i * test.period, ev));
      end
      take_off_links();

      foreach (events[i]) begin
        string     masks[2];
        int        reports[2];
        wac_result result[2];
        result[0] = env.probe(env.tables[0], events[i].words);
        result[1] = env.probe(test.right_tables, events[i].right_words);
        for (int sector = 0; sector < 2; sector++)
          reports[sector] = test.sector_reports(rx_of(result[sector]), events[i].truth[0], sector,
                                                masks[sector]);
        $display("INFO %s: track %0d reported %0d times in sector 0 (masks%s), %0d in sector 1 (masks%s)",
                 test.name, i, reports[0], masks[0], reports[1], masks[1]);
        tally(0, reports[0] > 0, reports[1] > 0);
      end
      show_tally(searched ? $sformatf("%0d reach the case", reached) : "sectors 0 and 1");
    endtask

    // THREE SECTORS, TRACKS NEAR BOTH EDGES
    task study_sectors(wac_test_sectors test);
      wac_gen_event events[$];
      test.setup();
      foreach (test.noise_levels[block]) begin
        env.detector.noise_per_layer = test.noise_levels[block];
        for (int i = 0; i < test.num_events; i++) begin
          int           position = block * test.num_events + i;
          wac_gen_event ev = test.crossing ? test.crossing_event(test.next_tag) :
                                             test.boundary_event(test.next_tag);
          if (ev == null) begin
            fail("stimulus: the placement search found no crossing track");
            return;
          end
          events.push_back(ev);
          void'(test.send_next(env.cycle + 8 + position * test.period, ev));
        end
      end
      take_off_links();

      foreach (events[i]) begin
        wac_gen_event ev = events[i];
        wac_result    result[3];
        wac_rx_event  rx_event;
        result[0] = env.probe(test.left_tables, ev.left_words);
        result[1] = home_result(ev);
        result[2] = env.probe(test.right_tables, ev.right_words);
        rx_event = rx_of(result[1]);
        foreach (ev.truth[t]) begin
          bit seen[3];
          for (int side = 0; side < 3; side += 2) begin
            seen[side] = 0;
            foreach (result[side].tracks[k])
              if (test.is_truth(result[side].tracks[k], side - 1, ev.truth[t])) seen[side] = 1;
          end
          seen[1] = test.output_reports(rx_event, ev.truth[t]) > 0;
          tally(seen[0], seen[1], seen[2]);
        end
      end
      show_tally("sectors -1, 0 and 1");
    endtask

    // A LAYER-5 HIT ON BOTH SIDES OF THE LEFT EDGE
    // Without noise any track of this sector counts, as in the test.
    task study_layer5(wac_test_boundary_layer5 test);
      wac_gen_event pairs[$];
      bit           alone_of[int];
      test.setup();
      if (!test.make_pairs("stimulus: the placement search found no track", pairs, alone_of))
        return;
      foreach (pairs[i]) void'(test.send_next(env.cycle + 8 + i * test.period, pairs[i]));
      take_off_links();

      foreach (pairs[i]) begin
        wac_gen_event ev = pairs[i];
        wac_result    left = env.probe(test.left_tables, ev.left_words);
        wac_result    right = env.probe(test.right_tables, ev.right_words);
        wac_rx_event  rx_event = rx_of(home_result(ev));
        bit           noisy = test.noise_levels[test.block_of[ev.tag]] != 0.0;
        int           home = noisy ? test.output_reports(rx_event, ev.truth[0]) :
                                     test.track_count(rx_event);
        int           from_left = 0;
        int           from_right = 0;
        string        what = "with the cluster";
        if (alone_of[ev.tag]) what = "alone";
        foreach (left.tracks[k]) from_left += int'(test.is_truth(left.tracks[k], -1, ev.truth[0]));
        foreach (right.tracks[k]) from_right += int'(test.is_truth(right.tracks[k], 1, ev.truth[0]));
        $display("INFO %s: tag 0x%02h (%s, noise %0.1f) reported %0d times here, %0d on the left, %0d on the right",
                 test.name, ev.tag, what, test.noise_levels[test.block_of[ev.tag]], home, from_left, from_right);
        tally(from_left > 0, home > 0, from_right > 0);
      end
      show_tally("sectors -1, 0 and 1");
    endtask

    // EFFICIENCY ACROSS THE EDGES
    task study_boundary(wac_test_efficiency_boundary test);
      int            counted = 0;
      int            total[2] = '{0, 0};  // by edge, left first
      int            hits[2] = '{0, 0};
      int            here[2] = '{0, 0};
      int            there[2] = '{0, 0};
      int            both[2] = '{0, 0};
      wac_sent_event record = null;
      wac_result     result[3];
      wac_result     home[$];
      int            position = 0;
      test.setup();
      while (counted < test.target_tracks) begin
        wac_gen_event ev = test.blank_event(test.next_tag);
        wac_eff_track event_tracks[$];
        test.placed.delete();
        for (int side = -1; side <= 1; side += 2) begin
          wac_eff_track track = test.place_crossing(ev, side);
          if (track != null) event_tracks.push_back(track);
        end
        for (int k = 0; k < test.interior_tracks; k++) begin
          wac_eff_track track = test.place_track(ev, PtThreshold,
                                                 wac_test_efficiency_boundary::PtHigh, -1);
          if (track != null) event_tracks.push_back(track);
        end
        counted += test.send_tracks(ev, event_tracks);
      end
      take_off_links();
      home_results(home);

      foreach (test.tracks[i]) begin
        wac_eff_track track = test.tracks[i];
        int           right_side = int'(track.side > 0);
        bit           by_home;
        bit           by_neighbor;
        if (!track.counted) continue;
        if (track.record != record) begin
          record = track.record;
          while (env.sent[position] != record) position++;
          result[0] = env.probe(test.left_tables, record.ev.left_words);
          result[1] = home[position];
          result[2] = env.probe(test.right_tables, record.ev.right_words);
        end
        by_home = found_in(result[1], track.truth, 0);
        by_neighbor = found_in(result[track.side+1], track.truth, track.side);
        if (by_home && by_neighbor) show_track(track, "reported by both sectors");
        if (!by_home && !by_neighbor) show_track(track, "missed");
        total[right_side]++;
        hits[right_side] += int'(by_home || by_neighbor);
        here[right_side] += int'(by_home);
        there[right_side] += int'(by_neighbor);
        both[right_side] += int'(by_home && by_neighbor);
      end
      for (int right_side = 0; right_side < 2; right_side++) begin
        string where = "left";
        if (right_side) where = "right";
        $display("STUDY %s seed %0d: %s edge, efficiency %0.3f%% (%0d of %0d), %0d found here, %0d by the neighbor, %0d by both",
                 test.name, seed, where, percent(hits[right_side], total[right_side]),
                 hits[right_side], total[right_side], here[right_side], there[right_side],
                 both[right_side]);
      end
      $display("STUDY %s seed %0d: efficiency %0.3f%% (%0d of %0d), %0d reported by both sectors, %s",
               test.name, seed, percent(hits[0] + hits[1], total[0] + total[1]), hits[0] + hits[1],
               total[0] + total[1], both[0] + both[1], seed_cuts(home));
    endtask

    // SINGLE SECTOR
    task study_efficiency(wac_test_efficiency test);
      int            counted = 0;
      int            total = 0;
      int            hits = 0;
      int            layer_total[NumLayers] = '{default: 0};
      int            layer_hits[NumLayers] = '{default: 0};
      wac_sent_event record = null;
      wac_result     result;
      wac_result     home[$];
      int            position = 0;
      test.setup();
      while (counted < wac_test_efficiency::TargetTracks) begin
        wac_gen_event ev = test.blank_event(test.next_tag);
        wac_eff_track event_tracks[$];
        test.placed.delete();
        for (int k = 0; k < test.tracks_per_event; k++) begin
          int           missing = test.one_missing ? test.next_missing : -1;
          wac_eff_track track = test.place_track(ev, PtThreshold, wac_test_efficiency::PtHigh,
                                                 missing);
          if (track == null) continue;
          event_tracks.push_back(track);
          if (test.one_missing) test.next_missing = (test.next_missing + 1) % NumLayers;
        end
        counted += test.send_tracks(ev, event_tracks);
      end
      take_off_links();
      home_results(home);

      foreach (test.tracks[i]) begin
        wac_eff_track track = test.tracks[i];
        bit           hit;
        if (!track.counted) continue;
        if (track.record != record) begin
          record = track.record;
          while (env.sent[position] != record) position++;
          result = home[position];
        end
        hit = found_in(result, track.truth, 0);
        if (!hit) show_track(track, "missed");
        total++;
        hits += int'(hit);
        if (track.missing >= 0) begin
          layer_total[track.missing]++;
          layer_hits[track.missing] += int'(hit);
        end
      end
      if (test.one_missing)
        for (int layer = 0; layer < NumLayers; layer++)
          $display("STUDY %s seed %0d: layer %0d missing, %0.3f%% (%0d of %0d)", test.name, seed,
                   layer, percent(layer_hits[layer], layer_total[layer]), layer_hits[layer],
                   layer_total[layer]);
      $display("STUDY %s seed %0d: efficiency %0.3f%% (%0d of %0d), %s", test.name, seed,
               percent(hits, total), hits, total, seed_cuts(home));
    endtask

    // this sector's run of every event sent, the arming event included
    function void home_results(ref wac_result home[$]);
      foreach (env.sent[i]) home.push_back((i == 0) ? null : home_result(env.sent[i].ev));
    endfunction

    function string seed_cuts(wac_result home[$]);
      int cut_events = 0;
      foreach (home[i]) if (home[i] != null) cut_events += int'(home[i].flags[FlagSeedCut]);
      return $sformatf("seed_cut in %0.2f%% of events (%0d of %0d)",
                       percent(cut_events, home.size() - 1), cut_events, home.size() - 1);
    endfunction

    function void show_track(wac_eff_track track, string what);
      $display("INFO %s: %s, tag 0x%02h, pT %0.3f q %0d phi0 %0.4f z0 %0.1f cot %0.3f, edge %0d, missing %0d",
               target.name, what, track.record.ev.tag, track.truth.pt_gev, track.truth.charge,
               track.truth.phi0_rad, track.truth.z0_mm, track.truth.cot_theta, track.side,
               track.missing);
    endfunction

    // a track beat whose phi0, in the frame of the sector, lies within the
    // efficiency tests' window of the truth
    function bit found_in(wac_result result, wac_truth truth, int sector);
      int expected = PhiCentre + int'((truth.phi0_rad - real'(sector) * SectorRad) *
                                      PhiUnitsPerRad);
      foreach (result.tracks[k]) begin
        int phi0 = beat_phi0(result.tracks[k].beat);
        if (phi0 - expected <= wac_test_efficiency_base::Phi0Window &&
            expected - phi0 <= wac_test_efficiency_base::Phi0Window)
          return 1;
      end
      return 0;
    endfunction

    function real percent(int found_tracks, int all_tracks);
      return (all_tracks == 0) ? 0.0 : 100.0 * real'(found_tracks) / real'(all_tracks);
    endfunction

    virtual task body();
      wac_test_crowded_edge        crowded;
      wac_test_ownership_z         ownership;
      wac_test_boundary_layer5     layer5;
      wac_test_sectors             sectors;
      wac_test_efficiency_boundary boundary;
      wac_test_noise_scan          scan;
      wac_test_efficiency          efficiency;
      if (target.failure != "") fail(target.failure);
      else if ($cast(crowded, target)) study_pair(crowded);
      else if ($cast(ownership, target)) fail({"no study for ", target.name});
      else if ($cast(layer5, target)) study_layer5(layer5);
      else if ($cast(sectors, target)) study_sectors(sectors);
      else if ($cast(boundary, target)) study_boundary(boundary);
      else if ($cast(scan, target)) fail({"no study for ", target.name});
      else if ($cast(efficiency, target)) study_efficiency(efficiency);
      else fail({"no study for ", target.name});
      if (failure == "" && target.failure != "") fail(target.failure);
    endtask
  endclass
