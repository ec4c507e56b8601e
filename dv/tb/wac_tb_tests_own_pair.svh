  // ==========================================================================
  // OWNERSHIP CASES ACROSS THE EDGE OF SECTORS 0 AND 1
  // ==========================================================================
  // The block runs every event as sector 0 and then, reset and reloaded, as
  // sector 1, as in the crowded-edge test. An event reaches its test's case
  // when it has the case's layout and both sectors' model runs build the
  // track where no home candidate yields to a neighbor's. The test fails when
  // a track is reported by both sectors or when no event reaches the case.
  class wac_test_sector_pair extends wac_test_crowded_edge;
    localparam int  Boundary = HomeHi;  // of sectors 0 and 1, in the frame of sector 0
    localparam real PtMin = 4.0;
    localparam real PtMax = 15.0;
    localparam int  MaxTries = 400;
    localparam int  MaxProbes = 8;  // model runs per event in a placement search

    int reached;
    int probes;  // of the current placement search

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
    endfunction

    // one event of the test and whether it reaches the case
    virtual function wac_gen_event pair_event(bit [7:0] tag, int index, output string placement,
                                              output bit hit);
      hit = 0;
      return null;
    endfunction

    // GEOMETRY
    function int strip_at(int sector, int layer, int module_id, int row, int phi);
      int base = env.detector.edge_lead(sector, layer, module_id, row, 0);
      int strip = ((phi - base) * 256) / env.detector.pitch[layer];
      if (strip < 0 || strip >= Strips) return -1;
      return strip;
    endfunction

    function int zseg_of(real z_mm);
      return $rtoi($floor((z_mm - real'(ZOriginMm)) / real'(SegLenMm)));
    endfunction

    // Track whose layer-5 crossing lies past mrad from the boundary, into
    // sector 1 for a positive value. Hits are checked by sector, layer by
    // layer, and null comes back when one is elsewhere.
    function wac_gen_event edge_track(bit [7:0] tag, int charge, real past_mrad, real pt, real cot,
                                      int sector_of[NumLayers]);
      wac_gen_event ev = blank_event(tag);
      real rho = -real'(charge) * 0.3 * FieldT / (2.0 * pt);
      real phi5 = real'(Boundary - PhiCentre) / PhiScale + past_mrad / 1000.0;
      env.detector.add_track(ev, pt, charge, phi5 - $asin(radius_mm(5) / 1000.0 * rho),
                             (draw(100) - 50) * 1.0, cot);
      for (int layer = 0; layer < NumLayers; layer++)
        if (!ev.truth[0].has_hit[layer] || ev.truth[0].sector_of_hit[layer] != sector_of[layer])
          return null;
      return ev;
    endfunction

    // As edge_track, with layers 0 to 4 in home and the layer-5 crossing in
    // the other sector, where its strips do not fire.
    function wac_gen_event bare_track(bit [7:0] tag, int charge, real past_mrad, real pt, real cot,
                                      int home);
      wac_gen_event ev = blank_event(tag);
      real rho = -real'(charge) * 0.3 * FieldT / (2.0 * pt);
      real phi5 = real'(Boundary - PhiCentre) / PhiScale + past_mrad / 1000.0;
      env.detector.ineff[5] = 1.0;
      env.detector.add_track(ev, pt, charge, phi5 - $asin(radius_mm(5) / 1000.0 * rho),
                             (draw(100) - 50) * 1.0, cot);
      env.detector.ineff[5] = 0.0;
      for (int layer = 0; layer < 5; layer++)
        if (!ev.truth[0].has_hit[layer] || ev.truth[0].sector_of_hit[layer] != home) return null;
      if ((ev.truth[0].phi_units[5] >= real'(Boundary)) != (home == 0)) return null;
      return ev;
    endfunction

    // HITS AS A SECTOR STORES THEM
    function void layer_hits(wac_table_set set, bit [63:0] share[$], int link, int layer,
                             ref int lead[$], ref int trail[$], ref int z_lo[$], ref int z_hi[$]);
      int l[$], t[$], low[$], high[$], which[$];
      set.share_points(share, link, l, t, low, high, which);
      lead.delete();
      trail.delete();
      z_lo.delete();
      z_hi.delete();
      foreach (l[i]) begin
        if (which[i] != layer) continue;
        lead.push_back(l[i]);
        trail.push_back(t[i]);
        z_lo.push_back(low[i]);
        z_hi.push_back(high[i]);
      end
    endfunction

    // Layer-5 run by address, left hits at 7 down to start, home hits from 8
    // and right hits from home_end.
    function void layer5_run(wac_table_set set, bit [63:0] words[NumLinks][$], output int start,
                             ref int lead[$], ref int trail[$]);
      int l[$], t[$], low[$], high[$];
      lead.delete();
      trail.delete();
      layer_hits(set, words[LinkLeft], LinkLeft, 5, l, t, low, high);
      start = HomeBase - l.size();
      for (int address = 0; address < HomeBase; address++) begin
        int j = HomeBase - 1 - address;
        lead.push_back((j < l.size()) ? l[j] : 0);
        trail.push_back((j < l.size()) ? t[j] : 0);
      end
      layer_hits(set, words[5], 5, 5, l, t, low, high);
      foreach (l[i]) begin
        lead.push_back(l[i]);
        trail.push_back(t[i]);
      end
      layer_hits(set, words[LinkRight], LinkRight, 5, l, t, low, high);
      foreach (l[i]) begin
        lead.push_back(l[i]);
        trail.push_back(t[i]);
      end
    endfunction

    // first of the eight layer-5 road reads of a window
    function int first_read(wac_table_set set, int start, int lead[$], int win_lo);
      int q = win_lo - set.param_field(ParMaxW0 + 5, 11, 0);
      int first = start;
      if (q < 0) q = 0;
      if (q > 65535) q = 65535;
      for (int address = start; address < lead.size(); address++)
        if ((lead[address] >> 9) < (q >> 9)) first++;
      return first;
    endfunction

    // OWNERSHIP RULES OF THE NOTE
    function int seed_const(wac_table_set set, int pair, int point);
      return int'($signed(set.words[TblSeed][32*pair+point][15:0]));
    endfunction

    function bit [NumGrid-1:0] compatible_points(wac_table_set set, int pair, int i_lead,
                                                 int i_trail, int a_lead, int a_trail);
      bit [NumGrid-1:0] points = '0;
      for (int c = 0; c < NumGrid; c++)
        points[c] = a_lead - i_trail <= seed_const(set, pair, c) &&
                    seed_const(set, pair, c) <= a_trail - i_lead;
      return points;
    endfunction

    function bit fits_z(wac_table_set set, int layer, int i_lo, int i_hi, int h_lo, int h_hi);
      int scale = (layer == 0) ? 16384 : 11070;
      int low = set.z0_max() + ((scale * (i_lo - set.z0_max())) >>> 12) - 4;
      int high = set.z0_min() + ((scale * (i_hi - set.z0_min())) >>> 12) + 4;
      return h_hi >= low && h_lo <= high;
    endfunction

    // The rule of version 1.0.4 in phi: the layer-5 window widened by the
    // width of the inner hit.
    function bit old_fits_phi(int i_lead, int i_trail, int win_lo, int win_hi, int h_lead,
                              int h_trail);
      int width = i_trail - i_lead;
      return h_lead <= win_hi + width && h_trail >= win_lo - width;
    endfunction

    // REPORTS
    function bit beat_matches(bit [127:0] beat, wac_truth truth, int sector);
      int  phi0 = PhiCentre + int'((truth.phi0_rad - real'(sector) * SectorRad) * PhiUnitsPerRad);
      real cot = beat_cot(beat) / 65536.0;
      real z0 = beat_z0(beat) / 64.0;
      if (!is_track(beat)) return 0;
      if (beat_phi0(beat) - phi0 > Phi0Window || phi0 - beat_phi0(beat) > Phi0Window) return 0;
      if ((beat_rho(beat) < 0) != (truth.charge > 0)) return 0;
      if (cot - truth.cot_theta > CotWindow || truth.cot_theta - cot > CotWindow) return 0;
      return z0 - truth.z0_mm <= Z0WindowMm && truth.z0_mm - z0 <= Z0WindowMm;
    endfunction

    // Tracks that match the truth in one sector's model run where no home
    // candidate yields to a neighbor's, so what the sector builds alone. With
    // a layer given, only tracks that hold the cluster in it count.
    function int alone_reports(int sector, wac_gen_event ev, int layer = -1,
                               bit [31:0] cluster = '0);
      wac_model       twin = new(ModelHyps);
      wac_event_proc  proc;
      wac_event_words words = new();
      wac_result      result = new();
      wac_table_set   set = (sector == 1) ? right_tables : env.tables[0];
      int             count = 0;
      probes++;
      for (int id = 0; id < NumTables; id++) twin.load_table(0, id, set.words[id]);
      words.words = (sector == 1) ? ev.right_words : ev.words;
      proc = new(twin.tables[0], ModelHyps);
      proc.no_yield = 1;
      proc.run(words);
      proc.fill_result(result);
      foreach (result.tracks[k]) begin
        wac_track_info track = result.tracks[k];
        if (!beat_matches(track.beat, ev.truth[0], sector)) continue;
        if (layer < 0 || (track.has_hit[layer] && track.hit_word[layer][53:22] == cluster)) count++;
      end
      return count;
    endfunction

    // SECTORS BY NUMBER
    function wac_table_set tables_of(int sector);
      return (sector == 1) ? right_tables : env.tables[0];
    endfunction

    function word_queue_t share_of(wac_gen_event ev, int sector, int link);
      return (sector == 1) ? ev.right_words[link] : ev.words[link];
    endfunction

    // cluster fields of a link word, bits 53:22
    function bit [31:0] cluster_id(int layer, int module_id, int row, int strip, int width,
                                   int zseg);
      return {3'(layer), 6'(module_id), 1'(row), 12'(strip), 4'(width), 6'(zseg)};
    endfunction

    // Fires extra strips next to the track's crossed strip in both rows of a
    // layer, upwards or downwards in phi, as a delta ray would.
    function void widen_cluster(wac_gen_event ev, int sector, int layer, int extra, bit up);
      for (int row = 0; row < 2; row++) begin
        longint key = ev.truth[0].strip_key[layer][row];
        int     strip = int'(key % longint'(Strips));
        int     zseg = int'((key / longint'(Strips)) % longint'(NumZSegs));
        int     module_id = int'((key / longint'(Strips * NumZSegs * 2)) % 8);
        for (int k = 1; k <= extra; k++) begin
          int next = up ? strip + k : strip - k;
          if (next < 0 || next >= Strips) break;
          env.detector.fire(ev, sector, layer, module_id, row, zseg, next);
        end
      end
    endfunction

    // z extent of a layer-5 segment as every sector stores it
    function void segment_z(wac_table_set set, int zseg, output int z_lo, output int z_hi);
      z_lo = ZOriginMm + zseg * SegLenMm - set.ztol(5);
      z_hi = ZOriginMm + (zseg + 1) * SegLenMm + set.ztol(5);
    endfunction

    virtual task body();
      wac_gen_event events[$];
      int           first_sent;
      int           reports[2][$];  // by sector, per track
      string        masks[2][$];
      int           twice = 0;
      int           never = 0;
      int           alone[2] = '{0, 0};

      if (failure != "") return;
      setup();
      reached = 0;
      for (int i = 0; i < num_events; i++) begin
        string        placement;
        bit           hit;
        wac_gen_event ev;
        probes = 0;
        ev = pair_event(next_tag, i, placement, hit);
        if (ev == null) begin
          fail("stimulus: no track found by the placement search");
          return;
        end
        reached += int'(hit);
        $display("INFO %s: track %0d, %s, %s", name, i, placement, hit ? "case reached" : "case not reached");
        events.push_back(ev);
        void'(send_next(env.cycle + 8 + i * period, ev));
      end
      env.drain();
      check_all_released(1);
      for (int i = 0; i < num_events; i++) begin
        string text;
        reports[0].push_back(sector_reports(header_of(env.sent[i+1]), events[i].truth[0], 0, text));
        masks[0].push_back(text);
      end

      // the same crossings as sector 1
      reload_as(right_tables);
      first_sent = env.sent.size();
      for (int i = 0; i < num_events; i++) begin
        wac_gen_event twin = blank_event(next_tag);
        twin.truth = events[i].truth;
        twin.words = events[i].right_words;
        foreach (twin.words[link]) foreach (twin.words[link][k]) twin.words[link][k][63:56] = twin.tag;
        void'(send_next(env.cycle + 8 + i * period, twin));
      end
      env.drain();
      check_all_released(first_sent);
      for (int i = 0; i < num_events; i++) begin
        string text;
        reports[1].push_back(sector_reports(header_of(env.sent[first_sent+i]), events[i].truth[0], 1,
                                            text));
        masks[1].push_back(text);
      end

      for (int i = 0; i < num_events; i++) begin
        $display("INFO %s: track %0d reported %0d times in sector 0 (masks%s), %0d in sector 1 (masks%s)",
                 name, i, reports[0][i], masks[0][i], reports[1][i], masks[1][i]);
        if (reports[0][i] > 0 && reports[1][i] > 0) begin
          twice++;
          fail($sformatf("track %0d reported by both sectors, masks%s in sector 0 and%s in sector 1",
                         i, masks[0][i], masks[1][i]));
        end else if (reports[0][i] > 0) alone[0]++;
        else if (reports[1][i] > 0) alone[1]++;
        else never++;
      end
      $display("INFO %s: %0d tracks, %0d reach the case, %0d reported by both sectors, %0d by sector 0 alone, %0d by sector 1 alone, %0d by neither",
               name, num_events, reached, twice, alone[0], alone[1], never);
      check(reached > 0, $sformatf("stimulus: none of the %0d events reaches the case", num_events));
    endtask
  endclass

  // The crowded-edge case mirrored. A positive track crosses layers 0 to 4 in
  // sector 1 near its left boundary and layer 5 just inside sector 0, and
  // eight one-strip layer-5 clusters of sector 1, module 0, lie close above
  // the boundary near the track in z. The case is reached when sector 1's
  // layer-5 road reads of the track's P2 seed hold sector 0's hit and the
  // crowd, and each sector's model run builds the track when it yields to
  // no neighbor.
  class wac_test_mirrored_edge extends wac_test_sector_pair;
    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
    endfunction

    // sector 1's P2 road of the track, from its layer-0 and layer-4 hits
    function bit reads_both(wac_gen_event ev);
      int       lead[$], trail[$], low[$], high[$];
      int       i_lead, i_trail, a_lead, a_trail;
      int       run_lead[$], run_trail[$];
      int       start, first, win_lo, win_hi, base, mx[8], mn[8];
      bit [7:0] live;
      layer_hits(right_tables, ev.right_words[0], 0, 0, lead, trail, low, high);
      if (lead.size() != 1) return 0;
      i_lead = lead[0];
      i_trail = trail[0];
      layer_hits(right_tables, ev.right_words[4], 4, 4, lead, trail, low, high);
      if (lead.size() != 1) return 0;
      a_lead = lead[0];
      a_trail = trail[0];
      if (!seed_lanes(right_tables, 2, i_lead, i_trail, a_lead, a_trail, base, mx, mn, live) ||
          live == '0)
        return 0;
      road_window(right_tables, base, mx, mn, live, 5, win_lo, win_hi);
      layer5_run(right_tables, ev.right_words, start, run_lead, run_trail);
      if (start != HomeBase - 1) return 0;
      first = first_read(right_tables, start, run_lead, win_lo);
      return first <= HomeBase - 1 && first + RoadReads > HomeBase;
    endfunction

    virtual function wac_gen_event pair_event(bit [7:0] tag, int index, output string placement,
                                              output bit hit);
      int sector_of[NumLayers] = '{1, 1, 1, 1, 1, 0};
      wac_gen_event found = null;
      hit = 0;
      for (int tries = 0; tries < MaxTries && !hit; tries++) begin
        real pt = PtMin + (PtMax - PtMin) * uniform_draw();
        real past = PastMinMrad + (PastMaxMrad - PastMinMrad) * uniform_draw();
        real cot = CotLimit * (2.0 * uniform_draw() - 1.0);
        wac_gen_event ev = edge_track(tag, 1, -past, pt, cot, sector_of);
        int  gaps[NumCrowd];
        int  span = 0;
        int  offset;
        int  zseg;
        int  reports[2] = '{0, 0};
        bit  cut;
        bit  ok = 1;
        if (ev == null) continue;

        // eight clusters from the nearest one up
        for (int k = 1; k < NumCrowd; k++) begin
          gaps[k] = int'($urandom_range(GapMax, GapMin));
          span += gaps[k];
        end
        offset = CrowdNearest + int'($urandom_range(CrowdFarthest - CrowdNearest - span));
        zseg = zseg_of(ev.truth[0].z_mm[5]);
        for (int k = 0; k < NumCrowd && ok; k++) begin
          int row = int'($urandom_range(1));
          int cluster_zseg = zseg + int'($urandom_range(2)) - 1;
          int strip;
          if (k > 0) offset += gaps[k];
          strip = strip_at(1, 5, 0, row, HomeLo + offset);
          if (strip < 0 || cluster_zseg < 0 || cluster_zseg >= NumZSegs) ok = 0;
          else env.detector.add_cluster(ev, 1, 5, 0, row, strip, 0, cluster_zseg);
        end
        if (!ok) continue;
        env.detector.finish_event(ev);

        // sector 1 holds the eight as its only layer-5 hits, sector 0 lists them whole
        if (layer5_words(ev.right_words[5], cut) != NumCrowd) continue;
        if (layer5_words(ev.words[LinkRight], cut) != NumCrowd || cut) continue;
        if (layer5_words(ev.right_words[LinkLeft], cut) == 0) continue;
        found = ev;
        hit = reads_both(ev);
        if (hit && probes + 2 <= MaxProbes) begin
          reports[0] = alone_reports(0, ev);
          reports[1] = alone_reports(1, ev);
        end
        placement = $sformatf("pT %0.2f, cot %0.3f, layer 5 %0.2f mrad below the boundary, clusters up to %0d above, reads hold both %0b, %0d and %0d reports in sector 0's and 1's runs alone",
                              pt, cot, past, offset, hit, reports[0], reports[1]);
        hit &= reports[0] > 0 && reports[1] > 0;
      end
      return found;
    endfunction
  endclass

  // A layer-0 hit of the sector that holds the track's layers 0 to 4 lies at
  // address 16 on its left edge, or at home_end - 9 on its right edge, while
  // one of its cluster words is among the eight that the neighbor receives.
  // Seven one-strip clusters lie nearer the boundary, and one more shares the
  // leading edge of that word in another z segment. The home share sends the
  // extra cluster first, so the row merge pairs the track's two words behind
  // it, and the neighbor list sends the track's word first at the tie, as
  // nearest-first allows. Eight layer-1 clusters nearer the boundary keep the
  // layer-1 hit away from the neighbor. Even events use the left edge of
  // sector 1, odd ones the right edge of sector 0, and the layer-5 crossing
  // lies in the neighbor. The case is reached when the neighbor's list holds
  // the track's word, the note's receiving rule takes the layer-0 hit and
  // not the layer-1 hit, and each sector's model run builds the track when
  // it yields to no neighbor.
  class wac_test_far_receive extends wac_test_sector_pair;
    localparam int Layer0Crowd = 7;
    localparam int Layer1Crowd = 8;
    localparam int CrowdStart = 40;  // phi units from the boundary, past the beam-spot shift of the origins
    localparam int CrowdGap = 30;
    localparam int Layer1Clear = 600;  // from the layer-1 crowd to the track's hit
    localparam real PtFar = 8.0;  // highest pT, which leaves room for the crowds inside the bend

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
    endfunction

    function bit [31:0] word_id(bit [63:0] word);
      return word[53:22];
    endfunction

    // one-strip clusters of a layer from the boundary inwards
    function bit crowd(wac_gen_event ev, int sector, int layer, int count, int zseg);
      bit left = (sector == 1);
      int module_id = left ? 0 : modules_of(layer) - 1;
      for (int k = 0; k < count; k++) begin
        int phi = left ? HomeLo + CrowdStart + k * CrowdGap : HomeHi - CrowdStart - k * CrowdGap;
        int strip = strip_at(sector, layer, module_id, 0, phi);
        if (strip < 0) return 0;
        env.detector.add_cluster(ev, sector, layer, module_id, 0, strip, 0, zseg);
      end
      return 1;
    endfunction

    // the note's receiving rule for the track's inner hit of one layer, in the sector that holds it
    function bit receiving(wac_table_set set, bit [63:0] share[$], int layer, bit left,
                           int position);
      int lead[$], trail[$], low[$], high[$];
      int width = set.param_field(ParMaxW0 + layer, 11, 0);
      int count;
      layer_hits(set, share, layer, layer, lead, trail, low, high);
      count = lead.size();
      if (count < 8) return 1;
      if (left) return lead[7] >= trail[position] - width;
      return lead[count-8] <= lead[position] + width;
    endfunction

    virtual function wac_gen_event pair_event(bit [7:0] tag, int index, output string placement,
                                              output bit hit);
      bit  left = (index % 2 == 0);
      int  home = left ? 1 : 0;  // sector of the track's layers 0 to 4
      int  charge = left ? 1 : -1;
      int  sector_of[NumLayers];
      wac_table_set set = left ? right_tables : env.tables[0];
      wac_gen_event found = null;
      foreach (sector_of[layer]) sector_of[layer] = (layer == 5) ? 1 - home : home;
      hit = 0;
      for (int tries = 0; tries < MaxTries && !hit; tries++) begin
        real pt = PtMin + (PtFar - PtMin) * uniform_draw();
        real past = PastMinMrad + (PastMaxMrad - PastMinMrad) * uniform_draw();
        real cot = CotLimit * (2.0 * uniform_draw() - 1.0);
        wac_gen_event ev = edge_track(tag, charge, left ? -past : past, pt, cot, sector_of);
        bit [63:0] share[$];
        bit [63:0] track_words[$];
        bit [63:0] merged_word;  // the track's word nearest the boundary
        bit [63:0] tie_word;
        bit [63:0] list[$];
        int        zseg;
        int        crowd_zseg;
        int        lead[$], trail[$], low[$], high[$];
        int        position;
        int        layer1_position;
        int        reports[2] = '{0, 0};
        bit        zero_lead, one_lead;
        bit        swapped = 0;
        bit        listed = 0;
        if (ev == null) continue;
        zseg = zseg_of(ev.truth[0].z_mm[0]);
        if (left ? zseg == 0 : zseg == NumZSegs - 1) continue;
        crowd_zseg = (zseg + 2 < NumZSegs) ? zseg + 2 : zseg - 2;
        if (!crowd(ev, home, 0, Layer0Crowd, crowd_zseg) || !crowd(ev, home, 1, Layer1Crowd, crowd_zseg))
          continue;
        env.detector.finish_event(ev);

        // the track's two layer-0 words, the only ones in its z segment
        share = (home == 1) ? ev.right_words[0] : ev.words[0];
        foreach (share[i])
          if (!share[i][55] && int'(share[i][27:22]) == zseg) track_words.push_back(share[i]);
        if (track_words.size() != 2 || track_words[0][44] == track_words[1][44]) continue;
        begin
          int lead_a, trail_a, lead_b, trail_b;
          set.edges(track_words[0], lead_a, trail_a);
          set.edges(track_words[1], lead_b, trail_b);
          if (lead_a == lead_b) continue;
          merged_word = ((lead_a < lead_b) == left) ? track_words[0] : track_words[1];
        end

        // the cluster that shares the leading edge, in the next z segment away from the merge
        begin
          link_word_t word = link_word_t'(merged_word);
          env.detector.add_cluster(ev, home, 0, int'(word.module_id), int'(word.row),
                                   int'(word.strip), 0, left ? zseg - 1 : zseg + 1);
          tie_word = merged_word;
          tie_word[27:22] = 6'(left ? zseg - 1 : zseg + 1);
          tie_word[31:28] = '0;
        end
        env.detector.finish_event(ev);
        share = (home == 1) ? ev.right_words[0] : ev.words[0];

        // the neighbor takes the track's word in place of the tied cluster
        list = (home == 1) ? ev.words[LinkRight] : ev.right_words[LinkLeft];
        foreach (list[i]) begin
          if (word_id(list[i]) != word_id(tie_word)) continue;
          list[i] = {list[i][63:54], merged_word[53:0]};
          swapped = 1;
        end
        if (!swapped) continue;
        if (home == 1) ev.words[LinkRight] = list;
        else ev.right_words[LinkLeft] = list;
        foreach (list[i]) listed |= word_id(list[i]) == word_id(merged_word);

        // the merged hit is the ninth from the boundary, and the layer-1 hit lies clear of its crowd
        layer_hits(set, share, 0, 0, lead, trail, low, high);
        if (lead.size() != Layer0Crowd + 2) continue;
        position = left ? Layer0Crowd + 1 : 0;
        zero_lead = receiving(set, share, 0, left, position);
        share = (home == 1) ? ev.right_words[1] : ev.words[1];
        layer_hits(set, share, 1, 1, lead, trail, low, high);
        if (lead.size() != Layer1Crowd + 1) continue;
        layer1_position = left ? Layer1Crowd : 0;
        if (left ? lead[layer1_position] - lead[layer1_position-1] < Layer1Clear :
                   lead[layer1_position+1] - lead[layer1_position] < Layer1Clear)
          continue;
        one_lead = receiving(set, share, 1, left, layer1_position);

        found = ev;
        hit = listed && zero_lead && !one_lead;
        if (hit && probes + 2 <= MaxProbes) begin
          reports[0] = alone_reports(0, ev);
          reports[1] = alone_reports(1, ev);
        end
        placement = $sformatf("%s edge, pT %0.2f, cot %0.3f, layer 5 %0.2f mrad into sector %0d, layer-0 word listed %0b, layer-0 hit received %0b, layer-1 hit received %0b, %0d and %0d reports in sector 0's and 1's runs alone",
                              left ? "left" : "right", pt, cot, past, 1 - home, listed, zero_lead,
                              one_lead, reports[0], reports[1]);
        hit &= reports[0] > 0 && reports[1] > 0;
      end
      return found;
    endfunction
  endclass

  // Sector 0 holds a layer-5 cluster that its P0 pairs with the layer-0 hit
  // of a track of sector 1 at one or two grid points below the lanes of
  // sector 1's P0 seed of the track, and nowhere else. The track crosses
  // every layer in sector 1 near its left boundary. The cluster, one to four
  // strips wide, lies below the boundary in the track's z segment and outside
  // the track's layer-5 window widened by the inner hit's width, so it is not
  // the track's crossing. The track's clusters of layers 2 and 3 are widened
  // towards lower phi, as by a delta ray, so that sector 0 can make the track
  // with the cluster at those points. The case is reached when sector 0 holds
  // five of the track's hits with the cluster at one point, and each sector's
  // model run builds the track when it yields to no neighbor, sector 0's with
  // the cluster.
  class wac_test_lane_edge extends wac_test_sector_pair;
    localparam int ClusterSearch = 400;  // strips below the boundary
    localparam int WideMin = 8;          // strips added below the crossed strip
    localparam int WideMax = 14;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
    endfunction

    // fires strips below the track's crossed strip in both rows of a layer
    function void widen(wac_gen_event ev, int layer, int extra);
      for (int row = 0; row < 2; row++) begin
        longint key = ev.truth[0].strip_key[layer][row];
        int     strip = int'(key % longint'(Strips));
        int     zseg = int'((key / longint'(Strips)) % longint'(NumZSegs));
        int     module_id = int'((key / longint'(Strips * NumZSegs * 2)) % 8);
        for (int k = 1; k <= extra && strip - k >= 0; k++)
          env.detector.fire(ev, 1, layer, module_id, row, zseg, strip - k);
      end
    endfunction

    // five of the six hits, the layer-0 and layer-5 hits among them, share a grid point
    function bit five_share(int lead[6], int trail[6]);
      foreach (lead[skipped])
        if (skipped != 0 && skipped != 5 &&
            common_points(right_tables, lead, trail, 6'h3f & ~(6'h1 << skipped)) != '0)
          return 1;
      return 0;
    endfunction

    virtual function wac_gen_event pair_event(bit [7:0] tag, int index, output string placement,
                                              output bit hit);
      int sector_of[NumLayers] = '{1, 1, 1, 1, 1, 1};
      wac_gen_event found = null;
      hit = 0;
      for (int tries = 0; tries < MaxTries && !hit; tries++) begin
        real pt = PtMin + (PtMax - PtMin) * uniform_draw();
        real past = PastMinMrad + (PastMaxMrad - PastMinMrad) * uniform_draw();
        real cot = CotLimit * (2.0 * uniform_draw() - 1.0);
        wac_gen_event ev = edge_track(tag, 1, past, pt, cot, sector_of);
        int lead[6], trail[6];
        int x_lead[6], x_trail[6];
        int l[$], t[$], low[$], high[$];
        int base, mx[8], mn[8], win_lo, win_hi, first_lane, last_lane;
        int zseg;
        int row = int'($urandom_range(1));
        int width = int'($urandom_range(3));
        int chosen = -1;
        bit [7:0] live;
        bit [NumGrid-1:0] lanes, fringe, seeded;
        bit ok = 1;
        bit made;
        int reports[2] = '{0, 0};
        if (ev == null) continue;
        widen(ev, 2, int'($urandom_range(WideMax, WideMin)));
        widen(ev, 3, int'($urandom_range(WideMax, WideMin)));
        env.detector.finish_event(ev);
        for (int layer = 0; layer < NumLayers && ok; layer++) begin
          layer_hits(right_tables, ev.right_words[layer], layer, layer, l, t, low, high);
          if (l.size() != 1) ok = 0;
          else begin
            lead[layer] = l[0];
            trail[layer] = t[0];
          end
        end
        if (!ok) continue;

        // sector 1's P0 lanes at entry, not wide, and the two points below them
        lanes = compatible_points(right_tables, 0, lead[0], trail[0], lead[5], trail[5]);
        if ($countones(lanes) == 0 || $countones(lanes) > NumLanes) continue;
        if (!seed_lanes(right_tables, 0, lead[0], trail[0], lead[5], trail[5], base, mx, mn, live) ||
            live == '0)
          continue;
        first_lane = -1;
        for (int k = 0; k < NumLanes; k++) begin
          if (!live[k]) continue;
          if (first_lane < 0) first_lane = base + k;
          last_lane = base + k;
        end
        road_window(right_tables, base, mx, mn, live, 5, win_lo, win_hi);
        fringe = '0;
        for (int c = first_lane - 2; c < first_lane; c++) if (c >= 0) fringe[c] = 1;
        if (fringe == '0) continue;

        // Sector 0 converts the same words with the same origins, so its
        // copies are sector 1's hits moved by the sector width, and the
        // search runs in sector 1's frame.
        zseg = zseg_of(ev.truth[0].z_mm[5]);
        x_lead = lead;
        x_trail = trail;
        for (int strip = Strips - 1 - width; strip >= Strips - ClusterSearch && chosen < 0; strip--) begin
          x_lead[5] = env.detector.edge_lead(0, 5, modules_of(5) - 1, row, strip) -
                      right_tables.tol(5) - right_tables.sector_width();
          x_trail[5] = x_lead[5] + 2 * right_tables.tol(5) +
                       (((width + 1) * env.detector.pitch[5]) >>> 8);
          if (old_fits_phi(lead[0], trail[0], win_lo, win_hi, x_lead[5], x_trail[5]) ||
              old_fits_phi(lead[1], trail[1], win_lo, win_hi, x_lead[5], x_trail[5]))
            continue;
          seeded = compatible_points(right_tables, 0, lead[0], trail[0], x_lead[5], x_trail[5]);
          if ((seeded & fringe) != '0 && (seeded & lanes) == '0 && five_share(x_lead, x_trail))
            chosen = strip;
        end
        if (chosen < 0) continue;

        // the cluster placed, and the case checked again from the words
        env.detector.add_cluster(ev, 0, 5, modules_of(5) - 1, row, chosen, width, zseg);
        env.detector.finish_event(ev);
        made = track_in_sector0(ev);
        if (made && probes + 2 <= MaxProbes) begin
          reports[0] = alone_reports(0, ev, 5,
                                     cluster_id(5, modules_of(5) - 1, row, chosen, width, zseg));
          reports[1] = alone_reports(1, ev);
        end
        placement = $sformatf("pT %0.2f, cot %0.3f, layer 5 %0.2f mrad into sector 1, lanes %0d to %0d, sector 0 cluster of %0d strips, five hits in sector 0 %0b, %0d reports with the cluster in sector 0's run alone, %0d in sector 1's",
                              pt, cot, past, first_lane, last_lane, width + 1, made, reports[0],
                              reports[1]);
        found = ev;
        hit = made && reports[0] > 0 && reports[1] > 0;
      end
      return found;
    endfunction

    // five of the six hits in sector 0, the cluster and the layer-0 hit among them, share a grid point
    function bit track_in_sector0(wac_gen_event ev);
      int lead[6], trail[6];
      int l[$], t[$], low[$], high[$];
      for (int layer = 0; layer < NumLayers; layer++) begin
        if (layer == 5) layer_hits(env.tables[0], ev.words[5], 5, 5, l, t, low, high);
        else layer_hits(env.tables[0], ev.words[LinkRight], LinkRight, layer, l, t, low, high);
        if (l.size() != 1) return 0;
        lead[layer] = l[0];
        trail[layer] = t[0];
      end
      foreach (lead[skipped])
        if (skipped != 0 && skipped != 5 &&
            common_points(env.tables[0], lead, trail, 6'h3f & ~(6'h1 << skipped)) != '0)
          return 1;
      return 0;
    endfunction
  endclass

  // A negative track of 4 to 8 GeV crosses layers 0 to 4 in sector 0 near its
  // right edge and layer 5 0.3 to 2 mrad inside sector 1, with its layer-2 and
  // layer-3 clusters 8 to 14 strips wider towards lower phi. A layer-4
  // cluster of one to four strips lies 20 to 200 strips below the track's own
  // in the same module and z segment, and sector 0's P2 seed of it with the
  // track's layer-0 hit has live lanes apart from the points of the track's
  // own P2 seed. Its layer-5 window then reaches no hit of sector 1's list,
  // and it takes the track's hits of layers 1 to 3. The case is reached when
  // each sector's model run builds the track when it yields to no neighbor,
  // sector 0's with that cluster.
  class wac_test_p2_lanes extends wac_test_sector_pair;
    localparam real PtLanes = 8.0;
    localparam real PastLanesMrad = 2.0;
    localparam int  GapMin = 20;  // strips below the track's layer-4 strip
    localparam int  GapMax = 200;
    localparam int  WideMin = 8;
    localparam int  WideMax = 14;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
    endfunction

    virtual function wac_gen_event pair_event(bit [7:0] tag, int index, output string placement,
                                              output bit hit);
      int sector_of[NumLayers] = '{0, 0, 0, 0, 0, 1};
      wac_table_set set = env.tables[0];
      wac_gen_event found = null;
      hit = 0;
      for (int tries = 0; tries < MaxTries && !hit; tries++) begin
        real pt = PtMin + (PtLanes - PtMin) * uniform_draw();
        real past = PastMinMrad + (PastLanesMrad - PastMinMrad) * uniform_draw();
        real cot = CotLimit * (2.0 * uniform_draw() - 1.0);
        wac_gen_event ev = edge_track(tag, -1, past, pt, cot, sector_of);
        int lead[6], trail[6];
        int l[$], t[$], low[$], high[$];
        int right_lead[$], right_trail[$];
        int row = int'($urandom_range(1));
        int width = int'($urandom_range(3));
        int strip, zseg, module_id;
        int chosen = -1;
        int cluster_lead, cluster_trail;
        int base, mx[8], mn[8], win_lo, win_hi;
        bit [7:0] live, kept;
        bit [NumGrid-1:0] own, lanes;
        bit ok = 1;
        int reports[2] = '{0, 0};
        longint key;
        if (ev == null) continue;
        widen_cluster(ev, 0, 2, int'($urandom_range(WideMax, WideMin)), 0);
        widen_cluster(ev, 0, 3, int'($urandom_range(WideMax, WideMin)), 0);
        env.detector.finish_event(ev);
        for (int layer = 0; layer < 5 && ok; layer++) begin
          layer_hits(set, ev.words[layer], layer, layer, l, t, low, high);
          if (l.size() != 1) ok = 0;
          else begin
            lead[layer] = l[0];
            trail[layer] = t[0];
          end
        end
        if (!ok) continue;
        own = compatible_points(set, 2, lead[0], trail[0], lead[4], trail[4]);
        if (own == '0) continue;
        layer_hits(set, ev.words[LinkRight], LinkRight, 5, right_lead, right_trail, low, high);

        // the displaced cluster, searched downwards from the track's strip
        key = ev.truth[0].strip_key[4][row];
        strip = int'(key % longint'(Strips));
        zseg = int'((key / longint'(Strips)) % longint'(NumZSegs));
        module_id = int'((key / longint'(Strips * NumZSegs * 2)) % 8);
        for (int gap = GapMin; gap <= GapMax && chosen < 0; gap++) begin
          int  strip_lead;
          bit  reach;
          if (strip - gap < 0) break;
          strip_lead = env.detector.edge_lead(0, 4, module_id, row, strip - gap);
          cluster_lead = strip_lead - set.tol(4);
          cluster_trail = strip_lead + (((width + 1) * env.detector.pitch[4]) >>> 8) + set.tol(4);
          if (!seed_lanes(set, 2, lead[0], trail[0], cluster_lead, cluster_trail, base, mx, mn,
                          live) ||
              live == '0)
            continue;
          lanes = '0;
          for (int k = 0; k < NumLanes; k++) if (live[k]) lanes[base+k] = 1;
          if ((lanes & own) != '0) continue;
          road_window(set, base, mx, mn, live, 5, win_lo, win_hi);
          reach = 0;
          foreach (right_lead[i]) reach |= right_lead[i] <= win_hi && right_trail[i] >= win_lo;
          if (reach) continue;
          kept = live;
          for (int layer = 1; layer < 4; layer++)
            kept = take_lanes(set, base, mx, mn, kept, layer, lead[layer], trail[layer]);
          if (kept != '0) chosen = strip - gap;
        end
        if (chosen < 0) continue;

        env.detector.add_cluster(ev, 0, 4, module_id, row, chosen, width, zseg);
        env.detector.finish_event(ev);
        if (probes + 2 <= MaxProbes) begin
          reports[0] = alone_reports(0, ev, 4, cluster_id(4, module_id, row, chosen, width, zseg));
          reports[1] = alone_reports(1, ev);
        end
        placement = $sformatf("pT %0.2f, cot %0.3f, layer 5 %0.2f mrad into sector 1, layer-4 cluster of %0d strips %0d strips below the track's, track's P2 points 0x%08h, live lanes 0x%08h, %0d reports with it in sector 0's run alone, %0d in sector 1's",
                              pt, cot, past, width + 1, strip - chosen, own, lanes, reports[0],
                              reports[1]);
        found = ev;
        hit = reports[0] > 0 && reports[1] > 0;
      end
      return found;
    endfunction
  endclass

  // A positive track crosses layers 0 to 4 in sector 1 near its left edge and
  // layer 5 0.3 to 4 mrad inside sector 0, where it leaves no cluster of its
  // own. Its clusters of layers 0 to 4 are up to 14 strips wider on one side,
  // as by delta rays. Below the boundary sector 0 holds three layer-5
  // clusters in one module and the track's z segment: p2, two strips, and w,
  // sixteen strips, in one row, and p1, three or four strips, in the other
  // row, overlapping both. The home share sends p2, p1, w, so sector 0 merges
  // p2 with p1 and leaves w alone. Six one-strip clusters above w, in a z
  // segment that no straight line through the track's inner hits reaches,
  // make p2 the ninth word within the margin, so sector 1's cut list carries
  // w and p1 and sector 1 merges them. A one-strip cluster of sector 1 above
  // the boundary anchors sector 1's P0 seed of the track. It and w are placed
  // so that sector 0's P0 pairs w with the layer-0 hit at the lowest live lane
  // of that seed, the merged hit ends below the layer-5 window widened by
  // either inner hit, and each sector holds five of the track's hits at one
  // grid point of its seed. The case is reached when sector 1's list is cut,
  // w is compatible at that lane, and each sector's model run builds the
  // track when it yields to no neighbor, sector 0's with w and sector 1's
  // with its anchor.
  class wac_test_paired_apart extends wac_test_sector_pair;
    localparam int ChainModule = 7;
    localparam int NumDecoys = 6;
    localparam int WideMax = 14;
    localparam int AnchorSearch = 200;  // strips of sector 1 above the boundary
    localparam int PairTries = 2000;
    localparam int PairProbes = 24;  // model runs per event

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
    endfunction

    function int chain_edge(int row, int strip);
      return env.detector.edge_lead(0, 5, ChainModule, row, strip);
    endfunction

    function int chain_span(int strips);
      return (strips * env.detector.pitch[5]) >>> 8;
    endfunction

    // most of layers 1 to 4 that overlap layers 0 and 5 at one of the points
    function int inner_layers(wac_table_set set, int lead[6], int trail[6],
                              bit [NumGrid-1:0] points);
      int best = 0;
      for (int mask = 0; mask < 16; mask++) begin
        bit [5:0] layers = 6'h21 | 6'(mask << 1);
        if ((common_points(set, lead, trail, layers) & points) != '0 && $countones(mask) > best)
          best = $countones(mask);
      end
      return best;
    endfunction

    // First strip of w, or -1. The raw trails are limited in sector 0's frame:
    // the merged hit must end below below, and w must reach above.
    function int chain_strip(int row, int span, int below, int above, int win_lo);
      int tol = right_tables.tol(5);
      int shift = right_tables.sector_width();
      int guess = ((below - chain_edge(1 - row, 0)) * 256) / env.detector.pitch[5] + 2;
      int top = (guess + 4 < Strips - 2 * NumDecoys) ? guess + 4 : Strips - 2 * NumDecoys;
      for (int strip = top; strip >= 3 && strip > guess - 24; strip--) begin
        int w_lead = chain_edge(row, strip);
        int w_trail = w_lead + chain_span(16);
        int p1_lead = chain_edge(1 - row, strip - 2);
        int p1_trail = p1_lead + chain_span(span);
        int p2_lead = chain_edge(row, strip - 3);
        int p2_trail = p2_lead + chain_span(2);
        int decoy_trail = chain_edge(row, strip + 2 * NumDecoys - 1) + chain_span(1);
        if (!(p2_lead < p1_lead && p1_lead < w_lead)) continue;
        if (!(p1_lead < p2_trail && w_lead < p1_trail && p1_trail < w_trail)) continue;
        if (p1_trail >= below || w_trail < above) continue;
        if (p2_lead < HomeHi - env.detector.margin[5]) continue;
        if (decoy_trail + tol - shift >= win_lo) continue;
        return strip;
      end
      return -1;
    endfunction

    virtual function wac_gen_event pair_event(bit [7:0] tag, int index, output string placement,
                                              output bit hit);
      wac_table_set set = right_tables;
      int shift = set.sector_width();  // sector 0's frame minus sector 1's
      int tol = set.tol(5);
      wac_gen_event found = null;
      hit = 0;
      for (int tries = 0; tries < PairTries && !hit; tries++) begin
        real pt = PtMin + (PtMax - PtMin) * uniform_draw();
        real past = PastMinMrad + (PastMaxMrad - PastMinMrad) * uniform_draw();
        real cot = CotLimit * (2.0 * uniform_draw() - 1.0);
        wac_gen_event ev = bare_track(tag, 1, -past, pt, cot, 1);
        int lead[6], trail[6], z_lo[6], z_hi[6];  // sector 1's hits, its anchor in layer 5
        int neighbor_lead[6], neighbor_trail[6];  // sector 0's copies, w in layer 5
        int l[$], t[$], low[$], high[$];
        int base, mx[8], mn[8], win_lo, win_hi, lowest;
        int row = int'($urandom_range(1));
        int anchor_row = int'($urandom_range(1));
        int span = int'($urandom_range(4, 3));  // strips of p1
        int zseg, decoy_zseg = -1;
        int anchor = -1;
        int chosen = -1;
        int held[2] = '{0, 0};
        int listed;
        bit [7:0] live;
        bit ok = 1;
        bit cut, at_lane;
        int reports[2] = '{0, 0};
        if (ev == null) continue;
        for (int layer = 0; layer < 5; layer++)
          widen_cluster(ev, 1, layer, int'($urandom_range(WideMax)), 1'($urandom_range(1)));
        env.detector.finish_event(ev);
        for (int layer = 0; layer < 5 && ok; layer++) begin
          layer_hits(set, ev.right_words[layer], layer, layer, l, t, low, high);
          if (l.size() != 1) ok = 0;
          else begin
            lead[layer] = l[0];
            trail[layer] = t[0];
            z_lo[layer] = low[0];
            z_hi[layer] = high[0];
          end
          layer_hits(env.tables[0], ev.words[LinkRight], LinkRight, layer, l, t, low, high);
          if (l.size() != 1) ok = 0;
          else begin
            neighbor_lead[layer] = l[0];
            neighbor_trail[layer] = t[0];
          end
        end
        if (!ok) continue;
        zseg = zseg_of(ev.truth[0].z_mm[5]);

        // a far z segment for the six clusters above w
        for (int k = 0; k < 4 && decoy_zseg < 0; k++) begin
          int candidate = (k % 2 == 0) ? k / 2 : NumZSegs - 1 - k / 2;
          int seg_lo, seg_hi;
          segment_z(set, candidate, seg_lo, seg_hi);
          if (!fits_z(set, 0, z_lo[0], z_hi[0], seg_lo, seg_hi) &&
              !fits_z(set, 1, z_lo[1], z_hi[1], seg_lo, seg_hi))
            decoy_zseg = candidate;
        end
        if (decoy_zseg < 0) continue;

        // sector 1's anchor from the boundary up, and w for it
        for (int strip = 0; strip < AnchorSearch && chosen < 0; strip++) begin
          int anchor_lead = env.detector.edge_lead(1, 5, 0, anchor_row, strip);
          int inner_width, below, above, w_strip;
          bit [NumGrid-1:0] points;
          lead[5] = anchor_lead - tol;
          trail[5] = anchor_lead + chain_span(1) + tol;
          if (lead[5] < HomeLo) continue;
          if (!seed_lanes(set, 0, lead[0], trail[0], lead[5], trail[5], base, mx, mn, live) ||
              live == '0)
            continue;
          lowest = -1;
          for (int k = NumLanes - 1; k >= 0; k--) if (live[k]) lowest = base + k;
          road_window(set, base, mx, mn, live, 5, win_lo, win_hi);
          if (win_lo < HomeLo) continue;
          inner_width = trail[0] - lead[0];
          if (trail[1] - lead[1] > inner_width) inner_width = trail[1] - lead[1];
          below = win_lo - inner_width - tol + shift;
          above = lead[0] + seed_const(set, 0, lowest) - tol + shift;
          w_strip = chain_strip(row, span, below, above, win_lo);
          if (w_strip < 0) continue;
          neighbor_lead[5] = chain_edge(row, w_strip) - tol;
          neighbor_trail[5] = chain_edge(row, w_strip) + chain_span(16) + tol;
          points = compatible_points(env.tables[0], 0, neighbor_lead[0], neighbor_trail[0],
                                     neighbor_lead[5], neighbor_trail[5]);
          held[0] = inner_layers(env.tables[0], neighbor_lead, neighbor_trail, points);
          points = compatible_points(set, 0, lead[0], trail[0], lead[5], trail[5]);
          held[1] = inner_layers(set, lead, trail, points);
          if (held[0] >= 3 && held[1] >= 3) begin
            anchor = strip;
            chosen = w_strip;
          end
        end
        if (chosen < 0) continue;

        env.detector.add_cluster(ev, 1, 5, 0, anchor_row, anchor, 0, zseg);
        env.detector.add_cluster(ev, 0, 5, ChainModule, row, chosen - 3, 1, zseg);
        env.detector.add_cluster(ev, 0, 5, ChainModule, 1 - row, chosen - 2, span - 1, zseg);
        env.detector.add_cluster(ev, 0, 5, ChainModule, row, chosen, 15, zseg);
        for (int k = 0; k < NumDecoys; k++)
          env.detector.add_cluster(ev, 0, 5, ChainModule, row, chosen + 1 + 2 * k, 0, decoy_zseg);
        env.detector.finish_event(ev);

        // sector 1's list, and w as sector 0 holds it, moved into sector 1's frame
        listed = layer5_words(ev.right_words[LinkLeft], cut);
        at_lane = 0;
        layer_hits(env.tables[0], ev.words[5], 5, 5, l, t, low, high);
        foreach (l[i]) begin
          bit [NumGrid-1:0] points;
          if (l[i] != neighbor_lead[5] || t[i] != neighbor_trail[5]) continue;
          points = compatible_points(set, 0, lead[0], trail[0], l[i] - shift, t[i] - shift);
          at_lane = points[lowest];
        end

        ok = listed == MaxNbr && cut && at_lane;
        if (ok && probes + 2 <= PairProbes) begin
          reports[0] = alone_reports(0, ev, 5, cluster_id(5, ChainModule, row, chosen, 15, zseg));
          reports[1] = alone_reports(1, ev, 5, cluster_id(5, 0, anchor_row, anchor, 0, zseg));
        end
        placement = $sformatf("pT %0.2f, cot %0.3f, layer 5 %0.2f mrad into sector 0, sector 1's anchor at strip %0d, w at strip %0d row %0d, p1 of %0d strips, lowest lane %0d, layers 1 to 4 held %0d and %0d, %0d listed words, cut %0b, w at the lane %0b, %0d reports with w in sector 0's run alone, %0d with the anchor in sector 1's",
                              pt, cot, past, anchor, chosen, row, span, lowest, held[0], held[1],
                              listed, cut, at_lane, reports[0], reports[1]);
        found = ev;
        hit = ok && reports[0] > 0 && reports[1] > 0;
      end
      return found;
    endfunction
  endclass

  // A track crosses layers 0 to 4 in one sector near its edge and layer 5
  // 15 to 18 mrad inside the neighbor, where it leaves no cluster. The
  // neighbor holds a layer-5 cluster of one to four strips in the track's z
  // segment just beyond its overlap margin, so its list carries no layer-5
  // word. The track's clusters of layers 0 to 2 are 10 to 14 strips wider
  // away from the neighbor, so that the neighbor's P0 pairs its copy of the
  // layer-0 hit with the cluster at grid points next to the track's own and
  // makes the track from its copies there. Even events use the left edge of
  // sector 1, odd ones the right edge of sector 0. The case is reached when
  // each sector's model run builds the track when it yields to no neighbor,
  // the neighbor's with the cluster, at no grid point where the track's hits
  // of layers 0 to 4 overlap.
  class wac_test_far_anchor extends wac_test_sector_pair;
    localparam real PtFarLow = 3.35;  // the neighbor's points stay on the grid
    localparam real PtFarHigh = 3.65;
    localparam real DeepMinMrad = 15.0;
    localparam real DeepMaxMrad = 18.0;
    localparam int  WideMin = 10;
    localparam int  WideMax = 14;
    localparam int  AnchorSearch = 300;  // strips past the margin
    localparam int  AnchorProbes = 40;  // model runs per event

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
    endfunction

    // layers 0 and 5 and three of layers 1 to 4 overlap at one of the points
    function bit five_at(wac_table_set set, int lead[6], int trail[6], bit [NumGrid-1:0] points);
      for (int skipped = 1; skipped < 5; skipped++)
        if ((common_points(set, lead, trail, 6'h3f & ~(6'h1 << skipped)) & points) != '0) return 1;
      return 0;
    endfunction

    virtual function wac_gen_event pair_event(bit [7:0] tag, int index, output string placement,
                                              output bit hit);
      bit  left = (index % 2 == 0);  // the neighbor lies on the left of the track's sector
      int  home = left ? 1 : 0;
      int  far = 1 - home;
      int  charge = left ? 1 : -1;
      int  from_far = left ? LinkLeft : LinkRight;  // links of home and of the neighbor
      int  from_home = left ? LinkRight : LinkLeft;
      int  module_id = left ? modules_of(5) - 1 : 0;
      int  limit = left ? HomeHi - env.detector.margin[5] : HomeLo + env.detector.margin[5];
      wac_table_set home_set = tables_of(home);
      wac_table_set far_set = tables_of(far);
      wac_gen_event found = null;
      hit = 0;
      for (int tries = 0; tries < MaxTries && !hit; tries++) begin
        real pt = PtFarLow + (PtFarHigh - PtFarLow) * uniform_draw();
        real past = DeepMinMrad + (DeepMaxMrad - DeepMinMrad) * uniform_draw();
        real cot = CotLimit * (2.0 * uniform_draw() - 1.0);
        wac_gen_event ev = bare_track(tag, charge, left ? -past : past, pt, cot, home);
        int lead[6] = '{default: 0};
        int trail[6] = '{default: 0};
        int neighbor_lead[6] = '{default: 0};
        int neighbor_trail[6] = '{default: 0};
        int l[$], t[$], low[$], high[$];
        int row = int'($urandom_range(1));
        int width = int'($urandom_range(3));
        int first = -1;
        int chosen = -1;
        int zseg, gap;
        bit [NumGrid-1:0] own, points;
        bit ok = 1;
        bit cut;
        int listed, anchors;
        int reports[2] = '{0, 0};
        if (ev == null) continue;
        for (int layer = 0; layer < 3; layer++)
          widen_cluster(ev, home, layer, int'($urandom_range(WideMax, WideMin)), left);
        env.detector.finish_event(ev);
        for (int layer = 0; layer < 5 && ok; layer++) begin
          layer_hits(home_set, share_of(ev, home, layer), layer, layer, l, t, low, high);
          if (l.size() != 1) ok = 0;
          else begin
            lead[layer] = l[0];
            trail[layer] = t[0];
          end
          layer_hits(far_set, share_of(ev, far, from_home), from_home, layer, l, t, low, high);
          if (l.size() != 1) ok = 0;
          else begin
            neighbor_lead[layer] = l[0];
            neighbor_trail[layer] = t[0];
          end
        end
        if (!ok) continue;
        own = common_points(home_set, lead, trail, 6'h1f);
        if (own == '0) continue;

        // the neighbor's cluster, from the first strip past the margin outwards
        for (int k = 0; k < Strips && first < 0; k++) begin
          int strip = left ? Strips - 1 - k : k;
          int strip_lead = env.detector.edge_lead(far, 5, module_id, row, strip);
          if (left ? strip_lead < limit : strip_lead >= limit) first = strip;
        end
        if (first < 0) continue;
        for (int k = 0; k < AnchorSearch && chosen < 0; k++) begin
          int strip = left ? first - k : first + k;
          int strip_lead;
          if (strip < 0 || strip + width >= Strips) break;
          strip_lead = env.detector.edge_lead(far, 5, module_id, row, strip);
          neighbor_lead[5] = strip_lead - far_set.tol(5);
          neighbor_trail[5] = strip_lead + (((width + 1) * env.detector.pitch[5]) >>> 8) +
                              far_set.tol(5);
          points = compatible_points(far_set, 0, neighbor_lead[0], neighbor_trail[0],
                                     neighbor_lead[5], neighbor_trail[5]);
          if (points != '0 && (points & own) == '0 &&
              five_at(far_set, neighbor_lead, neighbor_trail, points))
            chosen = strip;
        end
        if (chosen < 0) continue;

        zseg = zseg_of(ev.truth[0].z_mm[5]);
        env.detector.add_cluster(ev, far, 5, module_id, row, chosen, width, zseg);
        env.detector.finish_event(ev);

        // nothing of layer 5 in the neighbor's list, the cluster alone in its store
        listed = layer5_words(share_of(ev, home, from_far), cut);
        layer_hits(far_set, share_of(ev, far, 5), 5, 5, l, t, low, high);
        anchors = l.size();
        gap = NumGrid;
        for (int c = 0; c < NumGrid; c++)
          for (int d = 0; d < NumGrid; d++)
            if (points[c] && own[d] && (c > d ? c - d : d - c) < gap) gap = (c > d) ? c - d : d - c;
        ok = listed == 0 && anchors == 1;
        if (ok && probes + 2 <= AnchorProbes) begin
          reports[home] = alone_reports(home, ev);
          reports[far] = alone_reports(far, ev, 5, cluster_id(5, module_id, row, chosen, width, zseg));
        end
        placement = $sformatf("%s edge, pT %0.2f, cot %0.3f, layer 5 %0.2f mrad into sector %0d, cluster of %0d strips %0d strips past the margin, track's points 0x%08h, neighbor's 0x%08h, %0d apart, %0d reports in sector %0d's run alone, %0d with the cluster in sector %0d's",
                              left ? "left" : "right", pt, cot, past, far, width + 1,
                              left ? first - chosen : chosen - first, own, points, gap,
                              reports[home], home, reports[far], far);
        found = ev;
        hit = ok && reports[0] > 0 && reports[1] > 0;
      end
      return found;
    endfunction
  endclass

  // Sector 0 drops words of its layer-0 share that the sender still lists
  // for sector 1. A negative track crosses layers 0 to 4 in sector 0 near its
  // right edge and layer 5 0.3 to 4 mrad inside sector 1. One-strip layer-0
  // clusters of sector 0 lie 16 z segments away from the track's, where no
  // seed takes them, and those between the track's hit and the boundary fill
  // sector 1's list, which then holds none of the track's words. Sector 1
  // builds the track from its P1 seed without layer 0 and has no copy of
  // sector 0's P2 candidate, whose inner hit it lacks. Sector 0 keeps the
  // track's hit among the last eight words of its share, so the note's
  // certain hold would pass for every hit of its candidate but for clean[0].
  // The case is reached when that holds for the track's hits of layers 0 to
  // 4, sector 1's list holds a word that sector 0 dropped and none of the
  // track's, and each sector's model run builds the track when it yields to
  // no neighbor.
  class wac_test_unclean_share extends wac_test_sector_pair;
    localparam int CrowdApart = 16;  // z segments between the crowd and the track's layer-0 hit
    localparam int CrowdEdge = 40;  // phi units below the boundary, past the beam-spot shift of the origins

    int sector_of[NumLayers] = '{0, 0, 0, 0, 0, 1};

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
    endfunction

    // SECTOR 0'S HOME SHARES
    // the well-formed words of a home share, the first 64 of them
    function word_queue_t kept_words(bit [63:0] share[$], int layer);
      word_queue_t kept;
      foreach (share[i]) begin
        link_word_t word = link_word_t'(share[i]);
        if (word.empty || int'(word.layer) != layer || int'(word.module_id) >= NumModules) continue;
        if (kept.size() < MaxHome) kept.push_back(share[i]);
      end
      return kept;
    endfunction

    // word k lies strictly above word k - 1, true outside the share
    function bit above(word_queue_t kept, int k);
      int lead, trail, previous, unused;
      if (k <= 0 || k >= kept.size()) return 1;
      env.tables[0].edges(kept[k], lead, trail);
      env.tables[0].edges(kept[k-1], previous, unused);
      return lead > previous;
    endfunction

    // the row merge would pair word k with word k - 1
    function bit pairs(word_queue_t kept, int k);
      int lead_a, trail_a, lead_b, trail_b;
      if (k <= 0 || k >= kept.size()) return 0;
      env.tables[0].edges(kept[k-1], lead_a, trail_a);
      env.tables[0].edges(kept[k], lead_b, trail_b);
      return kept[k][50:45] == kept[k-1][50:45] && kept[k][27:22] == kept[k-1][27:22] &&
             kept[k][44] != kept[k-1][44] &&
             ((lead_a > lead_b) ? lead_a : lead_b) < ((trail_a < trail_b) ? trail_a : trail_b);
    endfunction

    // Positions of the track's words among the kept words, found by the
    // track's z segment. Returns 0 unless they make one hit.
    function bit track_hit(wac_gen_event ev, word_queue_t kept, int layer, output int first,
                           output int last);
      int zseg = zseg_of(ev.truth[0].z_mm[layer]);
      int found[$];
      foreach (kept[k]) if (int'(kept[k][27:22]) == zseg) found.push_back(k);
      first = -1;
      last = -1;
      if (found.size() == 0 || found.size() > 2) return 0;
      first = found[0];
      last = found[found.size()-1];
      return last == first || (last == first + 1 && pairs(kept, last));
    endfunction

    // The note's certain hold by the right neighbor for the hit of words
    // first to last, with clean[L] left out.
    function bit sure_but_clean(word_queue_t kept, int layer, int first, int last);
      wac_table_set set = env.tables[0];
      int lead_a, trail_a, lead_b, trail_b;
      int low;
      int limit = set.param_field(ParHomeHi, 15, 0) - int'(overlap_margin(layer));
      bit alone = above(kept, first - 1) && above(kept, first) && !pairs(kept, first) &&
                  above(kept, last) && above(kept, last + 1) && !pairs(kept, last + 1) &&
                  above(kept, last + 2);
      set.edges(kept[first], lead_a, trail_a);
      set.edges(kept[last], lead_b, trail_b);
      if (first == last) low = lead_a;
      else low = ((trail_a < trail_b) ? trail_a : trail_b) + 2 * set.tol(layer) -
                 set.param_field(ParMaxW0 + layer, 11, 0);
      return alone && low >= limit && kept.size() - first <= int'(MaxNbr);
    endfunction

    // the track's hits of layers 0 to 4 all pass it
    function bit all_sure_but_clean(wac_gen_event ev);
      for (int layer = 0; layer < 5; layer++) begin
        word_queue_t kept = kept_words(ev.words[layer], layer);
        int first, last;
        if (!track_hit(ev, kept, layer, first, last) || !sure_but_clean(kept, layer, first, last))
          return 0;
      end
      return 1;
    endfunction

    // layer-0 words of sector 1's left list
    function word_queue_t listed_words(wac_gen_event ev);
      word_queue_t listed;
      foreach (ev.right_words[LinkLeft][i]) begin
        link_word_t word = link_word_t'(ev.right_words[LinkLeft][i]);
        if (!word.empty && int'(word.layer) == 0) listed.push_back(ev.right_words[LinkLeft][i]);
      end
      return listed;
    endfunction

    function bit track_listed(wac_gen_event ev);
      word_queue_t listed = listed_words(ev);
      foreach (listed[i]) if (int'(listed[i][27:22]) == zseg_of(ev.truth[0].z_mm[0])) return 1;
      return 0;
    endfunction

    function bit is_listed(wac_gen_event ev, bit [31:0] cluster);
      word_queue_t listed = listed_words(ev);
      foreach (listed[i]) if (listed[i][53:22] == cluster) return 1;
      return 0;
    endfunction

    // CROWD
    function int crowd_zseg(wac_gen_event ev);
      int zseg = zseg_of(ev.truth[0].z_mm[0]);
      return (zseg + CrowdApart < NumZSegs) ? zseg + CrowdApart : zseg - CrowdApart;
    endfunction

    // One-strip clusters of layer 0 in a module of sector 0 between a lead
    // and the boundary, two strips apart or more and in either row. Returns 0
    // when they do not fit.
    function bit near_crowd(wac_gen_event ev, int module_id, int above_lead, int count, int zseg,
                            ref int strips[$], ref int rows[$]);
      int base = env.detector.edge_lead(0, 0, module_id, 0, 0);
      int pitch = env.detector.pitch[0];
      int low = ((above_lead - base) * 256) / pitch + 2;
      int high = ((Boundary - CrowdEdge - base) * 256) / pitch;
      int spare;
      int offsets[$];
      strips.delete();
      rows.delete();
      if (high > Strips - 1) high = Strips - 1;
      spare = high - low - 2 * (count - 1);
      if (low < 0 || spare < 0) return 0;
      repeat (count) offsets.push_back(int'($urandom_range(spare)));
      offsets.sort();
      foreach (offsets[k]) begin
        strips.push_back(low + offsets[k] + 2 * k);
        rows.push_back(int'($urandom_range(1)));
        env.detector.add_cluster(ev, 0, 0, module_id, rows[k], strips[k], 0, zseg);
      end
      return 1;
    endfunction

    // lead and module of the track's layer-0 word nearest the boundary
    function bit nearest_word(wac_gen_event ev, output int lead, output int module_id,
                              output int first, output int last);
      word_queue_t kept = kept_words(ev.words[0], 0);
      int trail;
      lead = 0;
      module_id = 0;
      if (!track_hit(ev, kept, 0, first, last)) return 0;
      env.tables[0].edges(kept[last], lead, trail);
      module_id = int'(kept[last][50:45]);
      return 1;
    endfunction
  endclass

  // The cap of 64 drops the words of sector 0's layer-0 share nearest the
  // boundary. The track's hit is the 57th to 63rd word in the share, after
  // as many crowd clusters in module 0, and eight to ten crowd clusters lie
  // between it and the boundary, so the share carries 66 to 74 words.
  class wac_test_home_cap extends wac_test_unclean_share;
    localparam int AheadMin = 56;  // crowd words ahead of the track's hit
    localparam int AheadMax = 62;
    localparam int FarStride = 16;  // strips between the crowd words ahead
    localparam int CapStalls = 4;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      period = 2 * EventPeriod;
    endfunction

    // Link 0 stalls at most four times in a share, so that all 74 words come
    // inside the window of 80 cycles. A word after the close would be a late
    // word and not a drop by the cap. Events are 128 cycles apart, so the
    // link never lags into the next event.
    virtual function void configure();
      super.configure();
      traffic.stall_budget[0] = CapStalls;
    endfunction

    virtual function wac_gen_event pair_event(bit [7:0] tag, int index, output string placement,
                                              output bit hit);
      wac_gen_event found = null;
      hit = 0;
      for (int tries = 0; tries < MaxTries && !hit; tries++) begin
        real pt = PtMin + (PtMax - PtMin) * uniform_draw();
        real past = PastMinMrad + (PastMaxMrad - PastMinMrad) * uniform_draw();
        real cot = CotLimit * (2.0 * uniform_draw() - 1.0);
        wac_gen_event ev = edge_track(tag, -1, past, pt, cot, sector_of);
        int ahead = int'($urandom_range(AheadMax, AheadMin));
        int beyond = int'(MaxNbr) + int'($urandom_range(2));
        int zseg, lead, module_id, first, last;
        int strips[$], rows[$];
        int total = 0;
        int dropped = 0;
        int dropped_listed = 0;
        word_queue_t share;
        bit sure, listed, ok;
        int reports[2] = '{0, 0};
        if (ev == null) continue;
        env.detector.finish_event(ev);
        if (!nearest_word(ev, lead, module_id, first, last) || module_id == 0) continue;

        // the crowd ahead in module 0 and beyond up to the boundary
        zseg = crowd_zseg(ev);
        if (!near_crowd(ev, module_id, lead, beyond, zseg, strips, rows)) continue;
        for (int k = 0; k < ahead; k++)
          env.detector.add_cluster(ev, 0, 0, 0, int'($urandom_range(1)),
                                   FarStride * k + FarStride / 2, 0, zseg);
        env.detector.finish_event(ev);

        // the words that the cap drops, and sector 1's list
        share = ev.words[0];
        foreach (share[i]) begin
          if (share[i][55]) continue;
          total++;
          if (total > MaxHome) begin
            dropped++;
            dropped_listed += int'(is_listed(ev, share[i][53:22]));
          end
        end
        if (!nearest_word(ev, lead, module_id, first, last)) continue;
        sure = all_sure_but_clean(ev);
        listed = track_listed(ev);

        ok = first == ahead && dropped > 0 && sure && !listed && dropped_listed > 0;
        if (ok && probes + 2 <= MaxProbes) begin
          reports[0] = alone_reports(0, ev);
          reports[1] = alone_reports(1, ev);
        end
        placement = $sformatf("pT %0.2f, cot %0.3f, layer 5 %0.2f mrad into sector 1, layer-0 hit at word %0d of %0d, %0d dropped by the cap, %0d of them listed, track listed %0b, certain hold but for clean %0b, %0d and %0d reports in sector 0's and 1's runs alone",
                              pt, cot, past, first, total, dropped, dropped_listed, listed, sure,
                              reports[0], reports[1]);
        found = ev;
        hit = ok && reports[0] > 0 && reports[1] > 0;
      end
      return found;
    endfunction
  endclass

  // One word of sector 0's layer-0 share comes with a reserved module number
  // and is dropped as an order error, while the sender lists the cluster for
  // sector 1. It is one of eight crowd clusters between the track's hit and
  // the boundary. The track's layer-0 crossing fires one row only, as behind
  // a dead strip, so its hit is a single word with seven kept words after it,
  // and sector 1's list of the eight crowd clusters holds none of the track's.
  class wac_test_order_error extends wac_test_unclean_share;
    localparam int Beyond = 8;  // crowd clusters between the track's hit and the boundary

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
    endfunction

    // Clears the strips that the track fired in one row of a layer.
    function void dead_row(wac_gen_event ev, int layer, int row);
      longint key = ev.truth[0].strip_key[layer][row];
      int     strip = int'(key % longint'(Strips));
      for (int k = -1; k <= 1; k++)
        if (strip + k >= 0 && strip + k < Strips && ev.fired.exists(key + k)) ev.fired.delete(key + k);
    endfunction

    virtual function wac_gen_event pair_event(bit [7:0] tag, int index, output string placement,
                                              output bit hit);
      wac_gen_event found = null;
      hit = 0;
      for (int tries = 0; tries < MaxTries && !hit; tries++) begin
        real pt = PtMin + (PtMax - PtMin) * uniform_draw();
        real past = PastMinMrad + (PastMaxMrad - PastMinMrad) * uniform_draw();
        real cot = CotLimit * (2.0 * uniform_draw() - 1.0);
        wac_gen_event ev = edge_track(tag, -1, past, pt, cot, sector_of);
        int dead = int'($urandom_range(1));
        int bad = int'($urandom_range(Beyond - 1));  // crowd cluster sent malformed
        int zseg, lead, module_id, first, last;
        int strips[$], rows[$];
        bit [31:0] cluster;
        bit sure, listed, ok;
        bit sent = 0;
        int reports[2] = '{0, 0};
        if (ev == null) continue;
        dead_row(ev, 0, dead);
        env.detector.finish_event(ev);
        if (!nearest_word(ev, lead, module_id, first, last) || first != last) continue;

        zseg = crowd_zseg(ev);
        if (!near_crowd(ev, module_id, lead, Beyond, zseg, strips, rows)) continue;
        env.detector.finish_event(ev);

        // the malformed word on sector 0's home link
        cluster = cluster_id(0, module_id, rows[bad], strips[bad], 0, zseg);
        foreach (ev.words[0][i]) begin
          if (ev.words[0][i][55] || ev.words[0][i][53:22] != cluster) continue;
          ev.words[0][i][50:45] = 6'(module_id + NumModules);
          sent = 1;
        end
        if (!sent || !nearest_word(ev, lead, module_id, first, last)) continue;
        sure = all_sure_but_clean(ev);
        listed = track_listed(ev);

        ok = sure && !listed && is_listed(ev, cluster);
        if (ok && probes + 2 <= MaxProbes) begin
          reports[0] = alone_reports(0, ev);
          reports[1] = alone_reports(1, ev);
        end
        placement = $sformatf("pT %0.2f, cot %0.3f, layer 5 %0.2f mrad into sector 1, row %0d of layer 0 dead, crowd cluster %0d of %0d malformed at strip %0d, malformed cluster listed %0b, track listed %0b, certain hold but for clean %0b, %0d and %0d reports in sector 0's and 1's runs alone",
                              pt, cot, past, dead, bad, Beyond, strips[bad], is_listed(ev, cluster),
                              listed, sure, reports[0], reports[1]);
        found = ev;
        hit = ok && reports[0] > 0 && reports[1] > 0;
      end
      return found;
    endfunction
  endclass

  // Link 0 of sector 0 lags, so that the close ends its layer-0 share and
  // the share's tail comes as late words, with no flag in the header. The
  // track's hit is word 50 to 53 of the share, after as many crowd clusters
  // in module 0, and eight to ten crowd clusters lie between it and the
  // boundary. About 56 words come inside the window, so sector 0 keeps the
  // track's hit among its last eight words while sector 1's list holds
  // words that sector 0 never took.
  class wac_test_late_tail extends wac_test_unclean_share;
    localparam int Lag = 24;  // cycles behind the other links
    localparam int AheadMin = 50;  // crowd words ahead of the track's hit
    localparam int AheadMax = 53;
    localparam int FarStride = 16;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      period = 2 * EventPeriod;
    endfunction

    // Link 0 never stalls, so its words inside the window are exactly the
    // first W_IN - Lag. Events are 128 cycles apart, so the lagging share
    // ends before the next one starts.
    virtual function void configure();
      super.configure();
      traffic.lag[0] = Lag;
      traffic.stall_budget[0] = 0;
    endfunction

    // the event as sector 0 takes it, with the layer-0 words after the close left out
    function wac_gen_event taken_event(wac_gen_event ev, int taken);
      wac_gen_event copy = blank_event(ev.tag);
      copy.words = ev.words;
      copy.left_words = ev.left_words;
      copy.right_words = ev.right_words;
      copy.truth = ev.truth;
      while (copy.words[0].size() > taken) void'(copy.words[0].pop_back());
      return copy;
    endfunction

    virtual function wac_gen_event pair_event(bit [7:0] tag, int index, output string placement,
                                              output bit hit);
      int taken = env.tables[0].win_in() - Lag;
      wac_gen_event found = null;
      hit = 0;
      for (int tries = 0; tries < MaxTries && !hit; tries++) begin
        real pt = PtMin + (PtMax - PtMin) * uniform_draw();
        real past = PastMinMrad + (PastMaxMrad - PastMinMrad) * uniform_draw();
        real cot = CotLimit * (2.0 * uniform_draw() - 1.0);
        wac_gen_event ev = edge_track(tag, -1, past, pt, cot, sector_of);
        wac_gen_event kept;
        int ahead = int'($urandom_range(AheadMax, AheadMin));
        int beyond = int'(MaxNbr) + int'($urandom_range(2));
        int zseg, lead, module_id, first, last;
        int strips[$], rows[$];
        int late_listed = 0;
        bit sure, listed, ok;
        int reports[2] = '{0, 0};
        if (ev == null) continue;
        env.detector.finish_event(ev);
        if (!nearest_word(ev, lead, module_id, first, last) || module_id == 0) continue;

        // the crowd ahead in module 0 and beyond up to the boundary
        zseg = crowd_zseg(ev);
        if (!near_crowd(ev, module_id, lead, beyond, zseg, strips, rows)) continue;
        for (int k = 0; k < ahead; k++)
          env.detector.add_cluster(ev, 0, 0, 0, int'($urandom_range(1)),
                                   FarStride * k + FarStride / 2, 0, zseg);
        env.detector.finish_event(ev);

        // the words after the close, and sector 1's list
        for (int i = taken; i < ev.words[0].size(); i++)
          late_listed += int'(is_listed(ev, ev.words[0][i][53:22]));
        kept = taken_event(ev, taken);
        if (!nearest_word(kept, lead, module_id, first, last)) continue;
        sure = all_sure_but_clean(kept);
        listed = track_listed(ev);

        ok = first == ahead && sure && !listed && late_listed > 0;
        if (ok && probes + 2 <= MaxProbes) begin
          reports[0] = alone_reports(0, kept);
          reports[1] = alone_reports(1, ev);
        end
        placement = $sformatf("pT %0.2f, cot %0.3f, layer 5 %0.2f mrad into sector 1, layer-0 hit at word %0d of %0d, %0d taken before the close, %0d of the late words listed, track listed %0b, certain hold but for clean %0b, %0d and %0d reports in sector 0's and 1's runs alone",
                              pt, cot, past, first, ev.words[0].size(), taken, late_listed, listed,
                              sure, reports[0], reports[1]);
        found = ev;
        hit = ok && reports[0] > 0 && reports[1] > 0;
      end
      return found;
    endfunction
  endclass

  function automatic wac_test wac_make_own_pair_test(string name, virtual wac_tb_if vif,
                                                     int unsigned seed);
    case (name)
      "no_track_in_two_sectors_mirrored": begin
        wac_test_mirrored_edge test = new(name, vif, seed);
        return test;
      end
      "no_track_in_two_sectors_far_receive": begin
        wac_test_far_receive test = new(name, vif, seed);
        return test;
      end
      "no_track_in_two_sectors_lane_edge": begin
        wac_test_lane_edge test = new(name, vif, seed);
        return test;
      end
      "no_track_in_two_sectors_p2_lanes": begin
        wac_test_p2_lanes test = new(name, vif, seed);
        return test;
      end
      "no_track_in_two_sectors_paired_apart": begin
        wac_test_paired_apart test = new(name, vif, seed);
        return test;
      end
      "no_track_in_two_sectors_far_anchor": begin
        wac_test_far_anchor test = new(name, vif, seed);
        return test;
      end
      "no_track_in_two_sectors_home_cap": begin
        wac_test_home_cap test = new(name, vif, seed);
        return test;
      end
      "no_track_in_two_sectors_order_error": begin
        wac_test_order_error test = new(name, vif, seed);
        return test;
      end
      "no_track_in_two_sectors_late_tail": begin
        wac_test_late_tail test = new(name, vif, seed);
        return test;
      end
      default: return null;
    endcase
  endfunction
