  // ==========================================================================
  // EFFICIENCY OVER MANY TRACKS
  // ==========================================================================
  // Several single tracks share an event. Two tracks of one event are at
  // least Spacing phi units apart in phi0 and at every layer, so the roads
  // of a track's own seeds never take a hit of another track, and a
  // reported track is matched to its truth by phi0 alone. Every crossing
  // lies in the home sector, at least EdgeGuard inside its edges.
  class wac_eff_track;
    wac_truth      truth;
    wac_sent_event record;
    int            missing;  // layer left out, -1 for none
    int            group;    // pT bin and class of the turn-on, 0 otherwise
    int            side;     // boundary crossed, -1 left, +1 right, 0 for none
    bit            counted;
  endclass

  class wac_test_efficiency_base extends wac_test;
    localparam int  Phi0Window = 400;  // phi units between truth and reported phi0
    localparam int  Spacing = 1500;
    localparam int  EdgeGuard = 8;
    localparam int  MaxTries = 40;
    localparam real Reach = 0.16;  // rad past the sector edges for phi0, enough down to 2 GeV
    localparam bit [21:0] CutFlags = 22'h246;  // seed_cut, cand_cut, kept_cut and sel_cut
    localparam bit [21:0] SeedCutFlag = 22'h200;

    real          noise_per_layer = 3.0;
    int           tracks_per_event = 4;
    bit           cuts_measured;  // cut flags are part of the operating point, not a stimulus fault
    real          cot_limit = CotMax;
    real          z0_limit = Z0MaxMm;
    bit           flat_curvature;  // q/pT uniform, else pT uniform
    wac_eff_track tracks[$];
    int           next_missing;
    real          placed[$];  // phi0 and layer positions of the event's tracks, 7 per track

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
    endfunction

    virtual function void configure();
      env.detector.noise_per_layer = noise_per_layer;
      env.detector.neighbor_noise = 1;
      traffic.stall_pct = 5;
    endfunction

    // TRACK PLACEMENT
    function real draw_pt(real pt_lo, real pt_hi);
      real fraction = env.detector.uniform();
      if (flat_curvature) return 1.0 / (1.0 / pt_hi + (1.0 / pt_lo - 1.0 / pt_hi) * fraction);
      return pt_lo + (pt_hi - pt_lo) * fraction;
    endfunction

    function bit clear_of_placed(real position[NumLayers+1]);
      for (int base = 0; base < placed.size(); base += NumLayers + 1)
        for (int j = 0; j <= NumLayers; j++)
          if (position[j] - placed[base+j] < Spacing && placed[base+j] - position[j] < Spacing)
            return 0;
      return 1;
    endfunction

    // A helix in the pT range with the given layer missing, redrawn until it
    // fits the event. Returns null when no draw fits.
    function wac_eff_track place_track(wac_gen_event ev, real pt_lo, real pt_hi, int missing);
      wac_detector detector = env.detector;
      for (int tries = 0; tries < MaxTries; tries++) begin
        real          pt_gev = draw_pt(pt_lo, pt_hi);
        int           charge = (detector.uniform() < 0.5) ? -1 : 1;
        real          rho = -real'(charge) * 0.3 * FieldT / (2.0 * pt_gev);
        real          phi0_rad = (detector.uniform() - 0.5) * (SectorRad + 2.0 * Reach);
        real          x0_mm = BeamXMm + BeamSigmaXy * detector.gauss();
        real          y0_mm = BeamYMm + BeamSigmaXy * detector.gauss();
        real          position[NumLayers+1];
        bit           in_home = 1;

        for (int layer = 0; layer < NumLayers; layer++) begin
          real phi, arc_mm;
          crossing(radius_mm(layer), x0_mm, y0_mm, phi0_rad, rho, phi, arc_mm);
          position[layer] = real'(PhiCentre) + phi * PhiScale;
          in_home &= position[layer] >= real'(HomeLo + EdgeGuard) &&
                    position[layer] < real'(HomeHi - EdgeGuard);
        end
        position[NumLayers] = real'(PhiCentre) + phi0_rad * PhiScale;
        if (!in_home || !clear_of_placed(position)) continue;
        return add_placed(ev, pt_gev, charge, phi0_rad, x0_mm, y0_mm, position, missing);
      end
      return null;
    endfunction

    // Draws z0 and cot(theta) for a helix whose phi positions are settled,
    // and adds it to the event.
    function wac_eff_track add_placed(wac_gen_event ev, real pt_gev, int charge, real phi0_rad,
                                      real x0_mm, real y0_mm, real position[NumLayers+1],
                                      int missing);
      wac_detector  detector = env.detector;
      real          z0_mm, cot_lo, cot_hi, cot_theta;
      wac_eff_track track;

      // z0 in the luminous region, the outermost crossing inside the barrel
      do z0_mm = BeamSigmaZ * detector.gauss(); while (z0_mm < -z0_limit || z0_mm > z0_limit);
      cot_lo = (real'(ZOriginMm) + 8.0 - z0_mm) / 1002.0;
      cot_hi = (-real'(ZOriginMm) - 8.0 - z0_mm) / 1002.0;
      if (cot_lo < -cot_limit) cot_lo = -cot_limit;
      if (cot_hi > cot_limit) cot_hi = cot_limit;
      cot_theta = cot_lo + (cot_hi - cot_lo) * detector.uniform();

      foreach (detector.ineff[layer]) detector.ineff[layer] = (layer == missing) ? 1.0 : 0.0;
      detector.add_helix(ev, pt_gev, charge, phi0_rad, z0_mm, cot_theta, x0_mm, y0_mm);
      foreach (position[j]) placed.push_back(position[j]);
      track = new();
      track.truth = ev.truth[$];
      track.missing = missing;
      return track;
    endfunction

    // every layer but the missing one hit, in the home sector
    virtual function bit qualifies(wac_eff_track track);
      foreach (track.truth.has_hit[layer]) begin
        if (layer == track.missing) begin
          if (track.truth.has_hit[layer]) return 0;
        end else if (!track.truth.has_hit[layer] || track.truth.sector_of_hit[layer] != 0) begin
          return 0;
        end
      end
      return 1;
    endfunction

    // Sends an event with the tracks placed in it, and counts those that qualify.
    function int send_tracks(wac_gen_event ev, wac_eff_track event_tracks[$]);
      wac_sent_event record;
      int            counted = 0;
      env.detector.finish_event(ev);
      record = send_next(env.cycle + 8 + num_events * period, ev);
      num_events++;
      foreach (event_tracks[k]) begin
        event_tracks[k].record = record;
        event_tracks[k].counted = qualifies(event_tracks[k]);
        counted += int'(event_tracks[k].counted);
        tracks.push_back(event_tracks[k]);
      end
      return counted;
    endfunction

    // MATCHING
    // A track beat whose phi0 lies within Phi0Window of the truth
    function bit found(wac_eff_track track);
      wac_rx_event rx_event = header_of(track.record);
      int          expected = PhiCentre + int'(track.truth.phi0_rad * PhiUnitsPerRad);
      if (rx_event == null) return 0;
      foreach (rx_event.beats[k]) begin
        int phi0 = beat_phi0(rx_event.beats[k]);
        if (is_track(rx_event.beats[k]) && phi0 - expected <= Phi0Window &&
            expected - phi0 <= Phi0Window)
          return 1;
      end
      return 0;
    endfunction

    function void show_miss(wac_eff_track track);
      wac_rx_event rx_event = header_of(track.record);
      string       truth = $sformatf("pT %0.3f q %0d phi0 %0.4f z0 %0.1f cot %0.3f",
                                     track.truth.pt_gev, track.truth.charge, track.truth.phi0_rad,
                                     track.truth.z0_mm, track.truth.cot_theta);
      $display("INFO %s: missed tag 0x%02h %s, missing %0d, %0d tracks out, flags 0x%06h", name,
               track.record.ev.tag, truth, track.missing, track_count(rx_event),
               (rx_event == null) ? 22'h0 : rx_event.flags());
    endfunction

    function bit has_flags(wac_sent_event record, bit [21:0] mask);
      wac_rx_event rx_event = header_of(record);
      return rx_event != null && (rx_event.flags() & mask) != 0;
    endfunction

    // At the lower occupancy a cut flag would make a track's result depend
    // on the other tracks of its event, so the packing must never raise one.
    // At the busier points the seed budget runs out on noise, and the cuts
    // are measured with the efficiency instead.
    task run_events();
      int cut_events = 0;
      int seed_cut_events = 0;
      env.max_cycles = env.cycle + longint'(num_events + 16) * period + 4 * Latency;
      min_events = num_events;
      env.drain();
      check_all_released(1);
      for (int i = 1; i < env.sent.size(); i++) begin
        cut_events += int'(has_flags(env.sent[i], CutFlags));
        seed_cut_events += int'(has_flags(env.sent[i], SeedCutFlag));
      end
      $display("INFO %s: %0d of %0d events with seed_cut, cand_cut, kept_cut or sel_cut", name,
               cut_events, num_events);
      if (cuts_measured)
        $display("INFO %s: seed_cut in %0.2f%% of events (%0d of %0d)", name,
                 100.0 * real'(seed_cut_events) / real'(num_events), seed_cut_events, num_events);
      else check(cut_events == 0, $sformatf("stimulus: %0d events with a cut flag", cut_events));
    endtask
  endclass

  // ==========================================================================
  // EFFICIENCY TARGETS
  // ==========================================================================
  // q/pT is uniform from the lowest threshold up to 100 GeV, both charges,
  // so every curvature point sees about as many tracks. With one_missing set
  // each track leaves out one layer, layer by layer in turn.
  class wac_test_efficiency extends wac_test_efficiency_base;
    localparam int  TargetTracks = 10000;
    localparam int  MaxShown = 20;
    localparam real PtHigh = 100.0;

    bit  one_missing;
    real min_efficiency = 0.995;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 0;
      flat_curvature = 1;
    endfunction

    virtual task body();
      int  counted = 0;
      int  total = 0;
      int  hits = 0;
      int  layer_total[NumLayers] = '{default: 0};
      int  layer_hits[NumLayers] = '{default: 0};
      int  shown = 0;
      real efficiency;

      setup();
      while (counted < TargetTracks) begin
        wac_gen_event ev = blank_event(next_tag);
        wac_eff_track event_tracks[$];
        placed.delete();
        for (int k = 0; k < tracks_per_event; k++) begin
          int           missing = one_missing ? next_missing : -1;
          wac_eff_track track = place_track(ev, PtThreshold, PtHigh, missing);
          if (track == null) continue;
          event_tracks.push_back(track);
          if (one_missing) next_missing = (next_missing + 1) % NumLayers;
        end
        counted += send_tracks(ev, event_tracks);
      end
      run_events();

      // EFFICIENCY
      foreach (tracks[i]) begin
        bit hit;
        if (!tracks[i].counted) continue;
        hit = found(tracks[i]);
        total++;
        hits += int'(hit);
        if (tracks[i].missing >= 0) begin
          layer_total[tracks[i].missing]++;
          layer_hits[tracks[i].missing] += int'(hit);
        end
        if (!hit && shown < MaxShown) begin
          show_miss(tracks[i]);
          shown++;
        end
      end
      if (one_missing)
        for (int layer = 0; layer < NumLayers; layer++)
          $display("INFO %s: layer %0d missing, %0d of %0d tracks found (%0.3f%%)", name, layer,
                   layer_hits[layer], layer_total[layer],
                   100.0 * real'(layer_hits[layer]) / real'(layer_total[layer]));
      efficiency = real'(hits) / real'(total);
      $display("INFO %s: efficiency %0.3f%% (%0d of %0d tracks, %0d events), target %0.1f%%", name,
               100.0 * efficiency, hits, total, num_events, 100.0 * min_efficiency);
      check(total >= TargetTracks,
            $sformatf("stimulus: %0d tracks, expected %0d", total, TargetTracks));
      check(efficiency >= min_efficiency,
            $sformatf("efficiency %0.3f%% (%0d of %0d tracks) below %0.1f%%", 100.0 * efficiency,
                      hits, total, 100.0 * min_efficiency));
    endtask
  endclass

  // ==========================================================================
  // EFFICIENCY ACROSS SECTOR BOUNDARIES
  // ==========================================================================
  // Every event holds one track across each edge of the home sector, with
  // crossings on both sides of it, and interior tracks and noise as in the
  // other efficiency tests. Ownership can hand a crossing track to the
  // neighbor on its side, so it is found when this sector's output or the
  // model's run of that neighbor holds a track beat whose phi0, in the
  // frame of the sector that reports it, lies within Phi0Window of the truth.
  //
  // Two tracks across one edge cannot keep Spacing at every layer, because
  // each has a crossing within one layer gap of the edge, so there is one
  // crossing track per side.
  class wac_test_efficiency_boundary extends wac_test_efficiency_base;
    localparam int  MaxShown = 20;
    localparam real PtHigh = 100.0;

    int  target_tracks = 6000;
    int  interior_tracks = 2;
    real min_efficiency = 0.995;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 0;
      flat_curvature = 1;
    endfunction

    virtual function void configure();
      super.configure();
      load_neighbors();
    endfunction

    // A helix whose layer crossings lie on both sides of one edge and in no
    // third sector. phi0 is uniform over the range that puts the edge between
    // the lowest and highest crossing.
    function wac_eff_track place_crossing(wac_gen_event ev, int side);
      wac_detector detector = env.detector;
      real         boundary = real'((side < 0) ? HomeLo : HomeHi);
      for (int tries = 0; tries < MaxTries; tries++) begin
        real          pt_gev = draw_pt(PtThreshold, PtHigh);
        int           charge = (detector.uniform() < 0.5) ? -1 : 1;
        real          rho = -real'(charge) * 0.3 * FieldT / (2.0 * pt_gev);
        real          x0_mm = BeamXMm + BeamSigmaXy * detector.gauss();
        real          y0_mm = BeamYMm + BeamSigmaXy * detector.gauss();
        real          lowest = 0.0;
        real          highest = 0.0;
        real          phi0_rad;
        real          position[NumLayers+1];
        bit [1:0]     sides = '0;  // crossings in the home sector, across the edge
        bit           elsewhere = 0;
        wac_eff_track track;

        // bend of each layer at phi0 = 0
        for (int layer = 0; layer < NumLayers; layer++) begin
          real phi, arc_mm, bend;
          crossing(radius_mm(layer), x0_mm, y0_mm, 0.0, rho, phi, arc_mm);
          bend = phi * PhiScale;
          if (layer == 0 || bend < lowest) lowest = bend;
          if (layer == 0 || bend > highest) highest = bend;
        end
        phi0_rad = (boundary - highest + (highest - lowest) * detector.uniform() -
                    real'(PhiCentre)) / PhiScale;

        for (int layer = 0; layer < NumLayers; layer++) begin
          real phi, arc_mm;
          crossing(radius_mm(layer), x0_mm, y0_mm, phi0_rad, rho, phi, arc_mm);
          position[layer] = real'(PhiCentre) + phi * PhiScale;
          if (position[layer] >= real'(HomeLo) && position[layer] < real'(HomeHi)) sides[0] = 1;
          else if ((position[layer] < real'(HomeLo)) == (side < 0)) sides[1] = 1;
          else elsewhere = 1;
        end
        position[NumLayers] = real'(PhiCentre) + phi0_rad * PhiScale;
        if (sides != 2'b11 || elsewhere || !clear_of_placed(position)) continue;
        track = add_placed(ev, pt_gev, charge, phi0_rad, x0_mm, y0_mm, position, -1);
        track.side = side;
        return track;
      end
      return null;
    endfunction

    // all six layers hit, on both sides of the track's edge and nowhere else
    virtual function bit qualifies(wac_eff_track track);
      bit [1:0] sides = '0;
      if (track.side == 0) return 0;
      foreach (track.truth.has_hit[layer]) begin
        int sector = track.truth.sector_of_hit[layer];
        if (!track.truth.has_hit[layer] || (sector != 0 && sector != track.side)) return 0;
        sides[sector!=0] = 1;
      end
      return sides == 2'b11;
    endfunction

    // a track beat of a sector's model run, phi0 taken in that sector's frame
    function bit found_by(wac_result result, wac_eff_track track, int sector);
      int expected = PhiCentre + int'((track.truth.phi0_rad - real'(sector) * SectorRad) *
                                      PhiUnitsPerRad);
      foreach (result.tracks[k]) begin
        int phi0 = beat_phi0(result.tracks[k].beat);
        if (phi0 - expected <= Phi0Window && expected - phi0 <= Phi0Window) return 1;
      end
      return 0;
    endfunction

    function void show_crossing_miss(wac_eff_track track, wac_result result);
      real   boundary = real'((track.side < 0) ? HomeLo : HomeHi);
      string where = (track.side < 0) ? "left" : "right";
      string offsets = "";
      foreach (track.truth.phi_units[layer])
        offsets = {offsets, $sformatf(" %0d", int'(track.truth.phi_units[layer] - boundary))};
      show_miss(track);
      $display("INFO %s: %s edge, crossings at%s from it, sector %0d has %0d tracks, flags 0x%06h",
               name, where, offsets, track.side, result.tracks.size(), header_flags(result.flags));
    endfunction

    function real percent(int found_tracks, int all_tracks);
      return (all_tracks == 0) ? 0.0 : 100.0 * real'(found_tracks) / real'(all_tracks);
    endfunction

    virtual task body();
      int  counted = 0;
      int  total[2][2] = '{default: 0};  // [right side][layer 5 across the edge]
      int  hits[2][2] = '{default: 0};
      int  here[2] = '{default: 0};
      int  there[2] = '{default: 0};
      int  twice = 0;
      int  neighbor_cuts = 0;
      int  shown = 0;
      int  all_hits = 0;
      int  all_total = 0;
      real efficiency;

      if (failure != "") return;
      setup();
      while (counted < target_tracks) begin
        wac_gen_event ev = blank_event(next_tag);
        wac_eff_track event_tracks[$];
        placed.delete();
        for (int side = -1; side <= 1; side += 2) begin
          wac_eff_track track = place_crossing(ev, side);
          if (track != null) event_tracks.push_back(track);
        end
        for (int k = 0; k < interior_tracks; k++) begin
          wac_eff_track track = place_track(ev, PtThreshold, PtHigh, -1);
          if (track != null) event_tracks.push_back(track);
        end
        counted += send_tracks(ev, event_tracks);
      end
      run_events();

      // FOUND HERE OR BY THE NEIGHBOR
      foreach (tracks[i]) begin
        wac_eff_track track = tracks[i];
        wac_gen_event ev = track.record.ev;
        wac_result    result;
        int           right_side;
        int           across;
        bit           by_home;
        bit           by_neighbor;
        if (!track.counted) continue;
        right_side = int'(track.side > 0);
        across = int'(track.truth.sector_of_hit[NumLayers-1] != 0);
        if (track.side < 0) result = env.probe(left_tables, ev.left_words);
        else result = env.probe(right_tables, ev.right_words);
        by_home = found(track);
        by_neighbor = found_by(result, track, track.side);
        neighbor_cuts += int'((header_flags(result.flags) & CutFlags) != 0);
        total[right_side][across]++;
        hits[right_side][across] += int'(by_home || by_neighbor);
        here[right_side] += int'(by_home);
        there[right_side] += int'(by_neighbor);
        if (by_home && by_neighbor) begin
          twice++;
          $display("INFO %s: tag 0x%02h, track at phi0 %0.4f reported here and by sector %0d", name,
                   ev.tag, track.truth.phi0_rad, track.side);
        end
        if (!by_home && !by_neighbor && shown < MaxShown) begin
          show_crossing_miss(track, result);
          shown++;
        end
      end

      // FIGURES
      for (int right_side = 0; right_side < 2; right_side++) begin
        string where = right_side ? "right" : "left";
        int    side_hits = hits[right_side][0] + hits[right_side][1];
        int    side_total = total[right_side][0] + total[right_side][1];
        all_hits += side_hits;
        all_total += side_total;
        $display("INFO %s: %s edge, efficiency %0.3f%% (%0d of %0d tracks), %0d found here, %0d by sector %0d",
                 name, where, percent(side_hits, side_total), side_hits, side_total,
                 here[right_side], there[right_side], right_side ? 1 : -1);
        for (int across = 0; across < 2; across++) begin
          string layer5 = across ? "across the edge" : "in this sector";
          $display("INFO %s: %s edge, layer 5 %s, %0.3f%% (%0d of %0d tracks)", name, where, layer5,
                   percent(hits[right_side][across], total[right_side][across]),
                   hits[right_side][across], total[right_side][across]);
        end
      end
      $display("INFO %s: %0d of %0d neighbor runs with seed_cut, cand_cut, kept_cut or sel_cut", name,
               neighbor_cuts, all_total);
      efficiency = real'(all_hits) / real'(all_total);
      $display("INFO %s: efficiency %0.3f%% (%0d of %0d tracks, %0d events), target %0.1f%%", name,
               100.0 * efficiency, all_hits, all_total, num_events, 100.0 * min_efficiency);
      check(all_total >= target_tracks,
            $sformatf("stimulus: %0d tracks, expected %0d", all_total, target_tracks));
      if (!cuts_measured)
        check(neighbor_cuts == 0,
              $sformatf("stimulus: %0d neighbor runs with a cut flag", neighbor_cuts));
      check(twice == 0, $sformatf("%0d tracks reported by this sector and its neighbor", twice));
      check(efficiency >= min_efficiency,
            $sformatf("efficiency %0.3f%% (%0d of %0d tracks) below %0.1f%%", 100.0 * efficiency,
                      all_hits, all_total, 100.0 * min_efficiency));
    endtask
  endclass

  // ==========================================================================
  // NOISE SCAN
  // ==========================================================================
  // Five tracks per event with all layers hit, as in the busy efficiency
  // test, at each noise level in turn. The scan has no target of its own.
  class wac_test_noise_scan extends wac_test_efficiency;
    localparam int NumLevels = 4;
    localparam int PerLevel = 2000;  // counted tracks per noise level

    real noise_levels[NumLevels] = '{3.0, 8.0, 16.0, 32.0};

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      tracks_per_event = 5;
      cuts_measured = 1;
    endfunction

    virtual task body();
      int total[NumLevels] = '{default: 0};
      int hits[NumLevels] = '{default: 0};
      int events[NumLevels] = '{default: 0};
      int seed_cuts[NumLevels] = '{default: 0};
      int level_of_event[$];  // noise level of env.sent[i + 1]

      setup();
      for (int level = 0; level < NumLevels; level++) begin
        int counted = 0;
        env.detector.noise_per_layer = noise_levels[level];
        while (counted < PerLevel) begin
          wac_gen_event ev = blank_event(next_tag);
          wac_eff_track event_tracks[$];
          placed.delete();
          for (int k = 0; k < tracks_per_event; k++) begin
            wac_eff_track track = place_track(ev, PtThreshold, PtHigh, -1);
            if (track == null) continue;
            track.group = level;
            event_tracks.push_back(track);
          end
          counted += send_tracks(ev, event_tracks);
          level_of_event.push_back(level);
        end
      end
      run_events();

      // EFFICIENCY AND SEED_CUT PER LEVEL
      foreach (tracks[i]) begin
        if (!tracks[i].counted) continue;
        total[tracks[i].group]++;
        hits[tracks[i].group] += int'(found(tracks[i]));
      end
      foreach (level_of_event[i]) begin
        events[level_of_event[i]]++;
        seed_cuts[level_of_event[i]] += int'(has_flags(env.sent[i+1], SeedCutFlag));
      end
      for (int level = 0; level < NumLevels; level++) begin
        if (total[level] < PerLevel) begin
          fail($sformatf("stimulus: %0d tracks at noise %0.1f, expected %0d", total[level],
                         noise_levels[level], PerLevel));
          continue;
        end
        $display("INFO %s: noise %0.1f per layer, efficiency %0.3f%% (%0d of %0d tracks), seed_cut %0.3f%% (%0d of %0d events)",
                 name, noise_levels[level], 100.0 * real'(hits[level]) / real'(total[level]),
                 hits[level], total[level], 100.0 * real'(seed_cuts[level]) / real'(events[level]),
                 seed_cuts[level], events[level]);
      end
    endtask
  endclass

  // ==========================================================================
  // MEASURED TURN-ON
  // ==========================================================================
  // Tracks are drawn uniform in pT across each bin of the analytic turn-on
  // between PtLow and PtHigh, half with all six layers and half with one
  // layer missing in turn. The lowest selector limit of both charges moves
  // down to PtLow, so the output shows every track the finder accepts, as
  // the integration counts it.
  //
  // The integration leaves out the r-z view, so z0 stays within 100 mm and
  // cot(theta) within 1.0, inside the luminous region and the grid.
  //
  // A bin agrees when the measured fraction lies within two binomial
  // standard deviations of the analytic band, with the larger of the
  // variances at the band and at the measured value. For all six layers the
  // band runs from all_six to any_five, because a hypothesis may skip a hit
  // that kills every lane. With one layer missing it is one_missing alone.
  class wac_test_turn_on extends wac_test_efficiency_base;
    localparam real PtLow = 2.0;
    localparam real PtHigh = 4.0;
    localparam int  PerGroup = 1000;  // tracks per bin and class
    localparam real Sigmas = 2.0;

    string turn_on_file;
    real   bin_lo[$];
    real   bin_hi[$];
    real   all_six[$];
    real   one_missing[$];
    real   any_five[$];

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      string tables_dir;
      super.new(name, vif, seed);
      num_events = 0;
      cot_limit = 1.0;
      z0_limit = 100.0;
      if (!$value$plusargs("TABLES=%s", tables_dir)) tables_dir = "build/tables";
      if (!$value$plusargs("TURN_ON=%s", turn_on_file)) turn_on_file = {tables_dir, "/turn_on.csv"};
    endfunction

    virtual function void configure();
      super.configure();
      foreach (env.tables[bank])
        for (int side = 0; side < 2; side++)
          env.tables[bank].set_pt_limit(side, 0, limit_of(PtLow));
    endfunction

    // bins of the analytic file inside [PtLow, PtHigh]
    function bit read_turn_on(output string reason);
      string line;
      int    fd = $fopen(turn_on_file, "r");
      int    number = 1;
      if (fd == 0) begin
        reason = {"cannot open ", turn_on_file};
        return 0;
      end
      if ($fgets(line, fd) == 0 || line.substr(0, 4) != "pt_lo") begin
        $fclose(fd);
        reason = {turn_on_file, ": no header line"};
        return 0;
      end
      while ($fgets(line, fd) > 0) begin
        real pt_lo, pt_hi, six, missing, five;
        number++;
        if ($sscanf(line, "%f,%f,%f,%f,%f", pt_lo, pt_hi, six, missing, five) != 5) begin
          $fclose(fd);
          reason = $sformatf("%s line %0d does not parse", turn_on_file, number);
          return 0;
        end
        if (pt_lo < PtLow - 1.0e-6 || pt_hi > PtHigh + 1.0e-6) continue;
        bin_lo.push_back(pt_lo);
        bin_hi.push_back(pt_hi);
        all_six.push_back(six);
        one_missing.push_back(missing);
        any_five.push_back(five);
      end
      $fclose(fd);
      if (bin_lo.size() == 0) begin
        reason = $sformatf("%s has no bin from %0.1f to %0.1f GeV", turn_on_file, PtLow, PtHigh);
        return 0;
      end
      return 1;
    endfunction

    function bit full(int filled[$]);
      foreach (filled[group]) if (filled[group] < PerGroup) return 0;
      return 1;
    endfunction

    function real deviation(real measured, real low, real high, int count, output real sigma);
      real nearest = (measured < low) ? low : (measured > high) ? high : measured;
      real spread = nearest * (1.0 - nearest);
      if (measured * (1.0 - measured) > spread) spread = measured * (1.0 - measured);
      sigma = $sqrt(spread / real'(count));
      if (measured - nearest == 0.0) return 0.0;
      return (sigma > 0.0) ? (measured - nearest) / sigma : 1.0e9;
    endfunction

    virtual task body();
      string reason;
      int    groups;
      int    filled[$];
      int    cursor = 0;
      int    total[$];
      int    hits[$];

      if (!read_turn_on(reason)) begin
        fail(reason);
        return;
      end
      groups = 2 * bin_lo.size();  // group 2 b is bin b with six layers, 2 b + 1 with one missing
      for (int group = 0; group < groups; group++) begin
        filled.push_back(0);
        total.push_back(0);
        hits.push_back(0);
      end

      // Each slot of an event takes the next group that still needs tracks.
      setup();
      while (!full(filled)) begin
        wac_gen_event ev = blank_event(next_tag);
        wac_eff_track event_tracks[$];
        placed.delete();
        for (int k = 0; k < tracks_per_event; k++) begin
          wac_eff_track track;
          int           group;
          int           missing;
          do begin
            group = cursor;
            cursor = (cursor + 1) % groups;
          end while (filled[group] >= PerGroup);
          missing = (group % 2) ? next_missing : -1;
          track = place_track(ev, bin_lo[group/2], bin_hi[group/2], missing);
          if (track == null) continue;
          track.group = group;
          event_tracks.push_back(track);
          if (group % 2) next_missing = (next_missing + 1) % NumLayers;
          filled[group]++;
          if (full(filled)) break;
        end
        void'(send_tracks(ev, event_tracks));
      end
      run_events();

      foreach (tracks[i]) begin
        if (!tracks[i].counted) continue;
        total[tracks[i].group]++;
        hits[tracks[i].group] += int'(found(tracks[i]));
      end

      // COMPARISON
      for (int group = 0; group < groups; group++) begin
        int    b = group / 2;
        real   low = (group % 2) ? one_missing[b] : all_six[b];
        real   high = (group % 2) ? one_missing[b] : any_five[b];
        real   measured, sigma, pull;
        string where, figures;
        where = $sformatf("%0.2f to %0.2f GeV, %s", bin_lo[b], bin_hi[b],
                          (group % 2) ? "one missing" : "all six");
        if (total[group] == 0) begin
          fail({"stimulus: no track in ", where});
          continue;
        end
        measured = real'(hits[group]) / real'(total[group]);
        pull = deviation(measured, low, high, total[group], sigma);
        figures = $sformatf("measured %0.4f (%0d of %0d), analytic %0.4f to %0.4f", measured,
                            hits[group], total[group], low, high);
        $display("INFO %s: %s, %s, sigma %0.4f, %0.2f sigma", name, where, figures, sigma, pull);
        check(pull <= Sigmas && pull >= -Sigmas,
              $sformatf("%s: %s, %0.2f sigma", where, figures, pull));
      end
    endtask
  endclass

  // ==========================================================================
  // EFFICIENCY TESTS
  // ==========================================================================
  function automatic wac_test wac_make_efficiency_test(string name, virtual wac_tb_if vif,
                                                       int unsigned seed);
    case (name)
      "efficiency_all_layers": begin
        wac_test_efficiency test = new(name, vif, seed);
        return test;
      end
      "efficiency_one_missing": begin
        wac_test_efficiency test = new(name, vif, seed);
        test.one_missing = 1;
        test.min_efficiency = 0.99;
        return test;
      end
      "efficiency_all_layers_busy", "efficiency_one_missing_busy": begin
        wac_test_efficiency test = new(name, vif, seed);
        test.noise_per_layer = 8.0;
        test.tracks_per_event = 5;
        test.cuts_measured = 1;
        if (name == "efficiency_one_missing_busy") begin
          test.one_missing = 1;
          test.min_efficiency = 0.99;
        end
        return test;
      end
      "efficiency_boundary", "efficiency_boundary_busy": begin
        wac_test_efficiency_boundary test = new(name, vif, seed);
        if (name == "efficiency_boundary_busy") begin
          test.noise_per_layer = 8.0;
          test.interior_tracks = 3;
          test.target_tracks = 4000;
          test.cuts_measured = 1;
        end
        return test;
      end
      "efficiency_noise_scan": begin
        wac_test_noise_scan test = new(name, vif, seed);
        return test;
      end
      "turn_on_measured": begin
        wac_test_turn_on test = new(name, vif, seed);
        return test;
      end
      default: return null;
    endcase
  endfunction
