  // ==========================================================================
  // OWNERSHIP OVER A CROWDED BOUNDARY, TWO SECTORS ON THE BLOCK
  // ==========================================================================
  // One negative track per event with layers 0 to 4 in sector 0 and its
  // layer-5 crossing just past home_hi, in sector 1, and eight one-strip
  // clusters of sector 0 in layer 5, module 7, close below the boundary and
  // near the track in z. Sector 0's layer-5 road reads of the track all fall
  // on those eight clusters, and sector 1's left list holds exactly them.
  //
  // The block runs the events as sector 0, then it is reset, loaded with the
  // tables of sector 1 and runs the same crossings as sector 1. Each run is
  // compared beat for beat with the model, and a track reported by both
  // sectors fails. Tracks that neither sector reports are counted.
  class wac_test_crowded_edge extends wac_test_sectors;
    localparam int  NumCrowd = 8;
    localparam int  CrowdModule = 7;
    localparam int  CrowdNearest = 200;  // phi units below home_hi
    localparam int  CrowdFarthest = 900;
    localparam int  GapMin = 12;
    localparam int  GapMax = 20;
    localparam real PastMinMrad = 0.3;  // layer-5 crossing past home_hi
    localparam real PastMaxMrad = 4.0;
    localparam real CotLimit = 0.15;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 60;
    endfunction

    virtual function void configure();
      env.detector.noise_per_layer = 0;
      env.detector.neighbor_noise = 0;
      foreach (env.detector.ineff[layer]) env.detector.ineff[layer] = 0;
      traffic.stall_pct = 5;
      min_events = 2 * num_events;
      load_neighbors();
    endfunction

    function real uniform_draw();
      return real'($urandom_range(1000000)) / 1000000.0;
    endfunction

    // Strip of module 7 in layer 5 of sector 0 whose lead lies at phi, or -1.
    function int crowd_strip(int row, int phi);
      wac_detector detector = env.detector;
      int base = detector.edge_lead(0, 5, CrowdModule, row, 0);
      int strip = ((phi - base) * 256) / detector.pitch[5];
      if (strip < 0 || strip >= Strips) return -1;
      return strip;
    endfunction

    // layer-5 words of one share, and whether any carries the cut mark
    function int layer5_words(bit [63:0] share[$], output bit cut);
      int count = 0;
      cut = 0;
      foreach (share[i]) begin
        link_word_t word = link_word_t'(share[i]);
        if (word.empty || int'(word.layer) != 5) continue;
        count++;
        cut |= word.cut;
      end
      return count;
    endfunction

    function wac_gen_event crowded_event(bit [7:0] tag, output string placement);
      for (int tries = 0; tries < 400; tries++) begin
        wac_gen_event ev = blank_event(tag);
        real pt = 4.0 + 11.0 * uniform_draw();
        real rho = 0.3 * FieldT / (2.0 * pt);
        real past = PastMinMrad + (PastMaxMrad - PastMinMrad) * uniform_draw();
        real phi5 = real'(HomeHi - PhiCentre) / PhiScale + past / 1000.0;
        real cot = CotLimit * (2.0 * uniform_draw() - 1.0);
        int  gaps[NumCrowd];
        int  span = 0;
        int  offset;
        int  zseg;
        int  listed;
        bit  cut;
        bit  ok = 1;

        env.detector.add_track(ev, pt, -1, phi5 - $asin(radius_mm(5) / 1000.0 * rho),
                               (draw(100) - 50) * 1.0, cot);
        for (int layer = 0; layer < NumLayers; layer++)
          if (!ev.truth[0].has_hit[layer] || ev.truth[0].sector_of_hit[layer] != ((layer == 5) ? 1 : 0))
            ok = 0;
        if (!ok) continue;

        // eight clusters from the nearest one down
        for (int k = 1; k < NumCrowd; k++) begin
          gaps[k] = int'($urandom_range(GapMax, GapMin));
          span += gaps[k];
        end
        offset = CrowdNearest + int'($urandom_range(CrowdFarthest - CrowdNearest - span));
        zseg = $rtoi($floor((ev.truth[0].z_mm[5] - real'(ZOriginMm)) / real'(SegLenMm)));
        placement = $sformatf("pT %0.2f, cot %0.3f, layer 5 %0.2f mrad past home_hi, clusters from %0d below",
                              pt, cot, past, offset);
        for (int k = 0; k < NumCrowd && ok; k++) begin
          int row = int'($urandom_range(1));
          int strip;
          int cluster_zseg = zseg + int'($urandom_range(2)) - 1;
          if (k > 0) offset += gaps[k];
          strip = crowd_strip(row, HomeHi - offset);
          if (strip < 0 || cluster_zseg < 0 || cluster_zseg >= NumZSegs) ok = 0;
          else env.detector.add_cluster(ev, 0, 5, CrowdModule, row, strip, 0, cluster_zseg);
        end
        if (!ok) continue;
        env.detector.finish_event(ev);

        // sector 0 holds the eight as its only layer-5 hits, sector 1 lists them whole
        if (layer5_words(ev.words[5], cut) != NumCrowd) continue;
        listed = layer5_words(ev.right_words[LinkLeft], cut);
        if (listed != NumCrowd || cut) continue;
        return ev;
      end
      return null;
    endfunction

    // track beats of one sector's output that match the truth in that sector's frame
    function int sector_reports(wac_rx_event rx_event, wac_truth truth, int sector,
                                output string masks);
      int phi0 = PhiCentre + int'((truth.phi0_rad - real'(sector) * SectorRad) * PhiUnitsPerRad);
      int count = 0;
      masks = "";
      if (rx_event == null) return 0;
      foreach (rx_event.beats[k]) begin
        bit [127:0] beat = rx_event.beats[k];
        real        cot = beat_cot(beat) / 65536.0;
        real        z0 = beat_z0(beat) / 64.0;
        if (!is_track(beat)) continue;
        if (beat_phi0(beat) - phi0 > Phi0Window || phi0 - beat_phi0(beat) > Phi0Window) continue;
        if ((beat_rho(beat) < 0) != (truth.charge > 0)) continue;
        if (cot - truth.cot_theta > CotWindow || truth.cot_theta - cot > CotWindow) continue;
        if (z0 - truth.z0_mm > Z0WindowMm || truth.z0_mm - z0 > Z0WindowMm) continue;
        masks = {masks, $sformatf(" 0x%02h", beat_mask(beat))};
        count++;
      end
      return count;
    endfunction

    // The block comes out of reset with unknown tables, so both banks are
    // loaded again with the other sector's set.
    task reload_as(wac_table_set set);
      env.assert_reset();
      env.restart_model();
      active_bank = 0;
      switch_cycles.delete();
      env.wait_cycles(4);
      env.release_reset();
      env.tables[0] = set;
      env.tables[1] = set.copy();
      setup();
    endtask

    virtual task body();
      wac_gen_event events[$];
      wac_table_set home_tables = env.tables[0];
      int           first_sent;
      int           reports[2][$];  // by sector, per track
      string        masks[2][$];
      int           twice = 0;
      int           never = 0;
      int           by_sector[2] = '{0, 0};
      int           by_model[2] = '{0, 0};  // the model's runs of both sectors, for the log

      if (failure != "") return;
      setup();
      for (int i = 0; i < num_events; i++) begin
        string        placement;
        wac_gen_event ev = crowded_event(next_tag, placement);
        if (ev == null) begin
          fail("stimulus: no track with eight clusters below home_hi found by the placement search");
          return;
        end
        $display("INFO %s: track %0d, %s", name, i, placement);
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
        wac_result result[2];
        result[0] = env.probe(home_tables, events[i].words);
        result[1] = env.probe(right_tables, events[i].right_words);
        for (int sector = 0; sector < 2; sector++) begin
          bit seen = 0;
          foreach (result[sector].tracks[k])
            if (is_truth(result[sector].tracks[k], sector, events[i].truth[0])) seen = 1;
          by_model[sector] += int'(seen);
          by_sector[sector] += int'(reports[sector][i] > 0);
        end
        if (reports[0][i] > 0 && reports[1][i] > 0) begin
          twice++;
          fail($sformatf("track %0d reported by both sectors, masks%s in sector 0 and%s in sector 1",
                         i, masks[0][i], masks[1][i]));
        end
        if (reports[0][i] == 0 && reports[1][i] == 0) never++;
        $display("INFO %s: track %0d reported %0d times in sector 0 (masks%s), %0d in sector 1 (masks%s)",
                 name, i, reports[0][i], masks[0][i], reports[1][i], masks[1][i]);
      end
      $display("INFO %s: %0d tracks, %0d reported by sector 0, %0d by sector 1, %0d by both, %0d by neither",
               name, num_events, by_sector[0], by_sector[1], twice, never);
      $display("INFO %s: the model's runs report %0d in sector 0 and %0d in sector 1", name,
               by_model[0], by_model[1]);
    endtask
  endclass

  // ==========================================================================
  // CERTAIN HOLDS OF THE HOME HITS NEAR BOTH BOUNDARIES
  // ==========================================================================
  // Every barrel layer gets a few clusters inside and around the overlap
  // margin at each boundary, some with a tie (the same strips in another z
  // segment) or with a cluster of the other row over them, which the row
  // merge may pair. At S_SEED of each event the hit store's certain-hold
  // bits of the first and the last eight home addresses of every layer are
  // compared with the model's test of the words of the home share.
  class wac_test_certain_holds extends wac_test;
    localparam int ExtraPercent = 20;  // chance of a tie, and of a cluster in the other row

    int compared;
    int held[2];  // bits found set, by side
    int mismatches;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 48;
    endfunction

    virtual function void configure();
      env.detector.noise_per_layer = 3;
      env.detector.neighbor_noise = 0;
      env.model.keep_closed = 1;
      traffic.stall_pct = 5;
      min_events = num_events;
    endfunction

    // Module and strip of sector 0 whose leading edge lies nearest above
    // phi in the given row, or -1 when no module covers it.
    function int strip_at(int layer, int row, int phi, int size, output int module_id);
      wac_detector detector = env.detector;
      for (module_id = 0; module_id < modules_of(layer); module_id++) begin
        int base = detector.edge_lead(0, layer, module_id, row, 0);
        int strip = ((phi - base) * 256 + detector.pitch[layer] - 1) / detector.pitch[layer];
        if (phi >= base && strip <= Strips - size) return strip;
      end
      return -1;
    endfunction

    function void fire_cluster(wac_gen_event ev, int layer, int module_id, int row, int zseg,
                               int strip, int size);
      for (int k = 0; k < size; k++) env.detector.fire(ev, 0, layer, module_id, row, zseg, strip + k);
    endfunction

    function wac_gen_event edge_event(bit [7:0] tag);
      wac_gen_event ev = blank_event(tag);
      for (int layer = 0; layer < NumLayers; layer++) begin
        int margin = int'(overlap_margin(layer));
        for (int side = 0; side < 2; side++) begin
          int count = 2 + int'($urandom_range(7));
          for (int n = 0; n < count; n++) begin
            int depth = int'($urandom_range(margin * 3 / 2 + margin / 4)) - margin / 4;
            int phi = side ? HomeHi - depth : HomeLo + depth;
            int row = int'($urandom_range(1));
            int size = 1 + int'($urandom_range(3));
            int zseg = int'($urandom_range(NumZSegs - 2));
            int module_id;
            int strip = strip_at(layer, row, phi, size, module_id);
            if (strip < 0) continue;
            fire_cluster(ev, layer, module_id, row, zseg, strip, size);
            if ($urandom_range(99) < ExtraPercent)
              fire_cluster(ev, layer, module_id, row, zseg + 1, strip, size);
            if ($urandom_range(99) < ExtraPercent) begin
              int other_module;
              int other = strip_at(layer, 1 - row, phi + int'($urandom_range(40)) - 20, size,
                                   other_module);
              if (other >= 0 && other_module == module_id)
                fire_cluster(ev, layer, module_id, 1 - row, zseg, other, size);
            end
          end
        end
      end
      env.detector.finish_event(ev);
      return ev;
    endfunction

    // The store keeps left[k] for run address 8 + k and right[k] for the one
    // of the last eight home addresses in bank k.
    function void compare(wac_frame frame);
      wac_event_proc proc = frame.proc;
      if (proc == null) return;
      for (int layer = 0; layer < NumLayers; layer++) begin
        sure_t bits = vif.sure[frame.buffer][layer];
        int    home_end = proc.home_end[layer];
        for (int addr = HomeBase; addr < home_end; addr++) begin
          for (int side = 0; side < 2; side++) begin
            bit expected;
            bit got;
            if (side == 0 && addr >= HomeBase + MaxNbr) continue;
            if (side == 1 && addr + MaxNbr < home_end) continue;
            expected = proc.holds_for_certain(side ? SrcRight : SrcLeft, layer, addr);
            got = side ? bits.right[addr%NumBanks] : bits.left[addr%NumBanks];
            compared++;
            held[side] += int'(got);
            if (got !== expected) begin
              mismatches++;
              fail($sformatf("tag 0x%02h layer %0d address %0d: %s certain hold %b, the model gives %b",
                             frame.tag, layer, addr, side ? "right" : "left", got, expected));
            end
          end
        end
      end
    endfunction

    virtual task body();
      wac_frame waiting[$];
      longint   start;

      if (failure != "") return;
      setup();
      start = env.cycle + 8;
      for (int i = 0; i < num_events; i++) void'(send_next(start + i * period, edge_event(next_tag)));
      while (!env.links_idle() || waiting.size() > 0 || env.model.num_unfinished() > 0) begin
        env.tick();
        while (env.model.closed_frames.size() > 0) waiting.push_back(env.model.closed_frames.pop_front());
        while (waiting.size() > 0 && env.cycle >= waiting[0].s + longint'(SeedOffset)) begin
          if (env.cycle == waiting[0].s + longint'(SeedOffset)) compare(waiting[0]);
          else fail($sformatf("tag 0x%02h closed after its S_SEED", waiting[0].tag));
          void'(waiting.pop_front());
        end
      end
      env.drain();
      check_all_released(1);
      check(held[0] > 0 && held[1] > 0 && held[0] + held[1] < compared,
            $sformatf("stimulus: %0d left and %0d right certain holds of %0d bits", held[0], held[1],
                      compared));
      $display("INFO %s: %0d bits compared, %0d left and %0d right certain holds, %0d mismatches",
               name, compared, held[0], held[1], mismatches);
    endtask
  endclass

  function automatic wac_test wac_make_own_test(string name, virtual wac_tb_if vif, int unsigned seed);
    case (name)
      "no_track_in_two_sectors_crowded_edge": begin
        wac_test_crowded_edge test = new(name, vif, seed);
        return test;
      end
      "ownership_certain_holds": begin
        wac_test_certain_holds test = new(name, vif, seed);
        return test;
      end
      default: return null;
    endcase
  endfunction
