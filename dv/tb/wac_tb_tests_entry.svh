  // ==========================================================================
  // MODEL RUNS
  // ==========================================================================
  function automatic wac_event_proc model_run(wac_tables tables, bit [63:0] words[NumLinks][$]);
    wac_event_proc  proc = new(tables, ModelHyps);
    wac_event_words event_words = new();
    event_words.words = words;
    proc.run(event_words);
    return proc;
  endfunction

  // store address of the hit built from a word, -1 when there is none
  function automatic int stored_addr(wac_event_proc proc, int layer, bit [63:0] word);
    for (int addr = proc.run_start[layer]; addr < proc.run_stop[layer]; addr++)
      if (proc.store[layer][addr].word == word) return addr;
    return -1;
  endfunction

  // ==========================================================================
  // Z WINDOW AT R-PHI ENTRY
  // ==========================================================================
  // One middle layer of a single track gets a copy of the track's cluster in
  // a z segment far away. With keep_true clear the copy replaces the track's
  // own cluster, so the layer is missing. With keep_true set the copy sits a
  // few strips lower, first in address order, next to the track's cluster.
  // The model must see the copy overlap the P0 road in phi and fail its z
  // window, and the block must report the track with its own hits only.
  class wac_test_z_noise extends wac_test;
    localparam real Z0WindowMm = 48.0;

    bit keep_true;
    bit [5:0] mask_of[int];  // by tag
    int layer_of[int];

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 10;
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 1;
      env.detector.noise_per_layer = 0;
      foreach (env.detector.ineff[layer]) env.detector.ineff[layer] = 0;
      min_events = num_events;
    endfunction

    // the P0 road of the event's only P0 seed, null without one
    function wac_road p0_road(wac_event_proc proc);
      wac_road road = null;
      int seeds = 0;
      foreach (proc.seeds[i]) begin
        if (proc.seeds[i].pair != int'(PairP0)) continue;
        seeds++;
        road = proc.seeds[i].road;
      end
      return (seeds == 1) ? road : null;
    endfunction

    function wac_gen_event noisy_event(bit [7:0] tag);
      wac_tables tables = env.model.tables[active_bank];
      for (int tries = 0; tries < 400; tries++) begin
        wac_gen_event  ev = blank_event(tag);
        wac_event_proc proc;
        wac_road       road;
        bit [63:0]     word, noise;
        bit [63:0]     share[$];
        bit [5:0]      mask;
        int            layer = $urandom_range(4, 1);
        int            zseg, noise_addr, true_addr;
        bit            ok = 1;

        env.detector.add_track(ev, $urandom_range(400, 2000) / 100.0, $urandom_range(1) ? 1 : -1,
                               (draw(200) - 100) / 1000.0, (draw(160) - 80) * 1.0,
                               (draw(160) - 80) / 100.0);
        env.detector.finish_event(ev);
        for (int other = 0; other < NumLayers; other++)
          if (!ev.truth[0].has_hit[other] || ev.truth[0].sector_of_hit[other] != 0) ok = 0;
        if (!ok) continue;

        word = ev.words[layer][0];
        zseg = int'(word[27:22]);
        noise = word;
        noise[27:22] = 6'((zseg >= 32) ? zseg - $urandom_range(14, 8) : zseg + $urandom_range(14, 8));
        if (keep_true) begin
          int shift = $urandom_range(3, 1);
          if (int'(word[43:32]) < shift) continue;
          noise[43:32] = word[43:32] - 12'(shift);
          share.push_back(word);
        end
        share.push_back(noise);
        sort_home_share(env.tables[active_bank], share);
        ev.words[layer] = share;

        // every other layer must hold exactly one hit
        proc = model_run(tables, ev.words);
        for (int other = 0; other < NumLayers; other++)
          if (other != layer && proc.run_stop[other] - proc.run_start[other] != 1) ok = 0;
        road = p0_road(proc);
        if (!ok || road == null) continue;

        // the copy overlaps in phi and is not usable, the track's hit is hit A
        noise_addr = stored_addr(proc, layer, noise);
        true_addr = keep_true ? stored_addr(proc, layer, word) : -1;
        if (noise_addr < 0 || !(noise_addr inside {road.overlap[layer]})) continue;
        if (road.hit_a[layer] != true_addr || road.hit_b[layer] != -1) continue;
        if (keep_true && !(true_addr > noise_addr)) continue;

        mask = keep_true ? 6'h3f : 6'h3f & ~(6'h1 << layer);
        if (proc.back.reported.size() != 1 || proc.back.reported[0].mask != mask) continue;
        if (proc.counts[CntRzDrop] != 0 || proc.counts[CntRzHitDrop] != 0) continue;

        $display("INFO %s: tag 0x%02h layer %0d, copy at address %0d in zseg %0d, track zseg %0d",
                 name, tag, layer, noise_addr, int'(noise[27:22]), zseg);
        mask_of[tag] = mask;
        layer_of[tag] = layer;
        return ev;
      end
      return null;
    endfunction

    virtual task body();
      int rz_drops, rz_hit_drops;
      setup();
      for (int i = 0; i < num_events; i++) begin
        wac_gen_event ev = noisy_event(next_tag);
        if (ev == null) begin
          fail("stimulus: no track placement for the noise copy");
          return;
        end
        void'(send_next(env.cycle + 8 + i * period, ev));
      end
      env.drain();
      check_all_released(1);

      for (int i = 1; i < env.sent.size(); i++) begin
        wac_rx_event rx_event = header_of(env.sent[i]);
        wac_truth    truth = env.sent[i].ev.truth[0];
        int          tag = env.sent[i].ev.tag;
        bit          seen = 0;
        bit          noise_taken = 0;
        if (rx_event == null) continue;
        foreach (rx_event.beats[k]) begin
          bit [127:0] beat = rx_event.beats[k];
          bit [5:0]   mask = beat_mask(beat);
          real        z0 = beat_z0(beat) / 64.0;
          if (!is_track(beat)) continue;
          if (mask == mask_of[tag] && z0 - truth.z0_mm <= Z0WindowMm && truth.z0_mm - z0 <= Z0WindowMm)
            seen = 1;
          if (!keep_true && mask[layer_of[tag]]) noise_taken = 1;
        end
        check(seen, $sformatf("tag 0x%02h: track not reported with mask 0x%02h", tag, mask_of[tag]));
        check(!noise_taken, $sformatf("tag 0x%02h: a track carries the copy in layer %0d", tag,
                                      layer_of[tag]));
        check(!rx_event.flags()[FlagBitRzDrop], $sformatf("tag 0x%02h: rz_drop set", tag));
      end

      // a copy taken in r-phi would have been dropped in r-z and counted there
      read_counter_value(CntRzDrop, rz_drops);
      read_counter_value(CntRzHitDrop, rz_hit_drops);
      check(rz_drops == 0 && rz_hit_drops == 0,
            $sformatf("r-z counters: %0d candidates and %0d hits dropped, expected none", rz_drops,
                      rz_hit_drops));
    endtask
  endclass

  // Events alternate between a track whose z0 lies far outside the luminous
  // window, so that no seed pair of it has a cot(theta) point, and a track
  // inside it. The seed generator must offer no seed for the first kind and
  // count every such pair in counter 22, and the second must be reported
  // whole.
  class wac_test_z_no_cot_point extends wac_test;
    int expected_no_cot;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 8;
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 1;
      env.detector.noise_per_layer = 0;
      foreach (env.detector.ineff[layer]) env.detector.ineff[layer] = 0;
      min_events = num_events;
    endfunction

    function wac_gen_event place_track(bit [7:0] tag, bit outside);
      wac_tables tables = env.model.tables[active_bank];
      for (int tries = 0; tries < 400; tries++) begin
        wac_gen_event  ev = blank_event(tag);
        wac_event_proc proc;
        real           z0 = outside ? $urandom_range(330, 240) * 1.0 : (draw(160) - 80) * 1.0;
        bit            ok = 1;

        if ($urandom_range(1)) z0 = -z0;
        env.detector.add_track(ev, $urandom_range(400, 2000) / 100.0, $urandom_range(1) ? 1 : -1,
                               (draw(200) - 100) / 1000.0, z0, (draw(80) - 40) / 100.0);
        env.detector.finish_event(ev);
        for (int layer = 0; layer < NumLayers; layer++)
          if (!ev.truth[0].has_hit[layer] || ev.truth[0].sector_of_hit[layer] != 0) ok = 0;
        if (!ok) continue;

        proc = model_run(tables, ev.words);
        if (outside) begin
          if (proc.seeds.size() != 0 || proc.counts[CntSeedNoCot] == 0) continue;
          expected_no_cot += int'(proc.counts[CntSeedNoCot]);
        end else begin
          if (proc.counts[CntSeedNoCot] != 0) continue;
          if (proc.back.reported.size() != 1 || proc.back.reported[0].mask != 6'h3f) continue;
        end
        $display("INFO %s: tag 0x%02h z0 %0.1f mm, %0d seeds, %0d pairs without a cot(theta) point",
                 name, tag, z0, proc.seeds.size(), proc.counts[CntSeedNoCot]);
        return ev;
      end
      return null;
    endfunction

    virtual task body();
      int no_cot, rz_drops;
      setup();
      for (int i = 0; i < num_events; i++) begin
        wac_gen_event ev = place_track(next_tag, i % 2 == 0);
        if (ev == null) begin
          fail("stimulus: no track placement");
          return;
        end
        void'(send_next(env.cycle + 8 + i * period, ev));
      end
      env.drain();
      check_all_released(1);

      for (int i = 1; i < env.sent.size(); i++) begin
        wac_rx_event rx_event = header_of(env.sent[i]);
        int          tag = env.sent[i].ev.tag;
        if (rx_event == null) continue;
        if (i % 2 == 1) begin
          check(rx_event.ntracks() == 0, $sformatf("tag 0x%02h: track outside the window reported", tag));
          check(!rx_event.flags()[FlagBitRzDrop],
                $sformatf("tag 0x%02h: rz_drop set, so a candidate reached r-z", tag));
        end else begin
          check(has_track(rx_event, 6'h3f), $sformatf("tag 0x%02h: track inside the window not reported whole",
                                                      tag));
        end
      end

      read_counter_value(CntSeedNoCot, no_cot);
      read_counter_value(CntRzDrop, rz_drops);
      $display("INFO %s: %0d seed pairs without a cot(theta) point", name, no_cot);
      check(no_cot == expected_no_cot && no_cot > 0,
            $sformatf("seed pairs without a cot(theta) point counted %0d, expected %0d", no_cot,
                      expected_no_cot));
      check(rz_drops == 0, $sformatf("%0d candidates dropped in r-z, expected none", rz_drops));
    endtask
  endclass

  // ==========================================================================
  // ROAD READS AT THE CAPS
  // ==========================================================================
  // Home shares are thinned at random to exactly 64 words, keeping every truth
  // cluster, and clusters are added inside each neighbor's overlap margin
  // until both neighbor lists hold eight per layer. Over the roads
  // of seeds whose two hits belong to one truth track, the model's hit store
  // gives, per layer, how often the track's hit overlaps the road window but
  // lies outside the eight reads.
  //
  // Layer 0 is read for hits only by P1 seeds and layer 5 only by P2 seeds.
  // At the caps P0 seeds come first in engine A's items and the budget ends
  // early, so both layers get few roads with every pair enabled. The run is
  // therefore split into three phases: every pair enabled, P1 alone and P2
  // alone.
  class wac_test_road_reads_at_caps extends wac_test;
    localparam real MaxMissRate = 1.0e-3;
    localparam int  MaxShown = 20;

    int roads[NumLayers];
    int missed[NumLayers];
    int true_seeds;
    int measured_events;
    int full_lists;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 2100;
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 12;
      env.detector.noise_per_layer = 64;
      env.detector.pt_min_gev = 3.0;
      env.detector.pt_max_gev = 50.0;
      env.detector.both_charges = 1;
      env.model.keep_closed = 1;
      min_events = num_events;
    endfunction

    function wac_cluster truth_cluster(wac_gen_event ev, wac_truth truth, int layer, int row);
      longint key = truth.strip_key[layer][row];
      if (key < 0 || !ev.fired.exists(key) || ev.fired[key] < 0) return null;
      return ev.clusters[ev.fired[key]];
    endfunction

    // the stored hit came from that cluster, on the link that carries its sector
    function bit same_hit(wac_hit hit, wac_cluster cluster);
      src_e source = (cluster.sector < 0) ? SrcLeft : (cluster.sector > 0) ? SrcRight : SrcHome;
      bit [63:0] word;
      if (cluster.sector < -1 || cluster.sector > 1 || hit.src != source) return 0;
      word = env.detector.cluster_word(8'h00, cluster, 1'b0);
      return hit.word[53:22] == word[53:22];
    endfunction

    // Overlap clusters that the neighbor on the given side sends for one layer:
    // those of the sector beyond that boundary whose leading edge lies within the
    // layer's margin of it.
    function int overlap_count(wac_gen_event ev, int sector, int layer);
      int count = 0;
      foreach (ev.clusters[i]) begin
        wac_cluster cluster = ev.clusters[i];
        if (cluster.sector != sector || cluster.layer != layer) continue;
        if ((sector < 0) ? (cluster.lead >= HomeHi - env.detector.margin[layer]) :
                           (cluster.lead < HomeLo + env.detector.margin[layer]))
          count++;
      end
      return count;
    endfunction

    // Clusters added inside each neighbor's margin, in the neighbor's own
    // strips, until both lists of every layer are full.
    function void fill_margins(wac_gen_event ev);
      for (int layer = 0; layer < NumLayers; layer++) begin
        int strips = env.detector.margin[layer] * 256 / env.detector.pitch[layer];
        int last_module = modules_of(layer) - 1;
        for (int n = overlap_count(ev, -1, layer); n < MaxNbr; n++)
          env.detector.add_cluster(ev, -1, layer, last_module, $urandom_range(1),
                                   Strips - 1 - $urandom_range(strips - 4, 3), $urandom_range(3),
                                   $urandom_range(NumZSegs - 1));
        for (int n = overlap_count(ev, 1, layer); n < MaxNbr; n++)
          env.detector.add_cluster(ev, 1, layer, 0, $urandom_range(1), $urandom_range(strips - 4),
                                   $urandom_range(3), $urandom_range(NumZSegs - 1));
      end
    endfunction

    function bit margins_full(wac_gen_event ev);
      for (int layer = 0; layer < NumLayers; layer++)
        if (overlap_count(ev, -1, layer) < MaxNbr || overlap_count(ev, 1, layer) < MaxNbr)
          return 0;
      return 1;
    endfunction

    // The detector's event steps, with the margins filled between the noise
    // and the link shares. Noise is drawn at the cap density in all three
    // sectors, so only the narrow margins of the outer layers need filling.
    function wac_gen_event caps_event(bit [7:0] tag);
      wac_gen_event ev;
      bit           full = 1;
      bit           too_few = 1;
      word_queue_t  links[NumLinks];

      while (too_few) begin
        ev = blank_event(tag);
        for (int track = 0; track < env.detector.num_tracks; track++) env.detector.random_track(ev);
        env.detector.add_noise(ev);
        env.detector.form_clusters(ev);
        fill_margins(ev);
        env.detector.form_clusters(ev);
        // An added cluster can join a neighbor cluster, so the fill is
        // repeated until every margin holds a full list.
        for (int tries = 0; tries < 4 && !margins_full(ev); tries++) begin
          fill_margins(ev);
          env.detector.form_clusters(ev);
        end
        for (int sector = -1; sector <= 1; sector++) begin
          env.detector.sector_links(ev, sector, links);
          for (int link = 0; link < NumLinks; link++) begin
            if (sector < 0) ev.left_words[link] = links[link];
            else if (sector == 0) ev.words[link] = links[link];
            else ev.right_words[link] = links[link];
          end
        end
        env.detector.truth_words(ev);
        too_few = 0;
        for (int layer = 0; layer < NumHome; layer++) if (ev.words[layer].size() < MaxHome) too_few = 1;
      end

      for (int layer = 0; layer < NumHome; layer++) begin
        bit [63:0] keep[$];
        foreach (ev.truth[t]) begin
          for (int row = 0; row < 2; row++) begin
            wac_cluster cluster = truth_cluster(ev, ev.truth[t], layer, row);
            if (cluster != null && cluster.sector == 0) keep.push_back(cluster.home_word);
          end
        end
        while (ev.words[layer].size() > MaxHome) begin
          int position = $urandom_range(ev.words[layer].size() - 1);
          if (!(ev.words[layer][position] inside {keep})) ev.words[layer].delete(position);
        end
      end

      for (int link = LinkLeft; link <= LinkRight; link++) begin
        int per_layer[NumLayers] = '{default: 0};
        foreach (ev.words[link][i]) per_layer[ev.words[link][i][53:51]]++;
        foreach (per_layer[layer]) if (per_layer[layer] != MaxNbr) full = 0;
      end
      full_lists += int'(full);
      return ev;
    endfunction

    function void measure(wac_frame frame);
      wac_sent_event record = null;
      wac_event_proc proc = frame.proc;
      int            owner[NumLayers][RunMax];

      foreach (env.sent[i])
        if (env.sent[i].ev.tag == frame.tag && env.sent[i].t0 == frame.t0) record = env.sent[i];
      if (record == null || proc == null || record.ev.truth.size() == 0) return;
      measured_events++;

      // truth track of every stored hit
      foreach (owner[layer, addr]) owner[layer][addr] = -1;
      foreach (record.ev.truth[t]) begin
        for (int layer = 0; layer < NumLayers; layer++) begin
          for (int row = 0; row < 2; row++) begin
            wac_cluster cluster = truth_cluster(record.ev, record.ev.truth[t], layer, row);
            if (cluster == null) continue;
            for (int addr = proc.run_start[layer]; addr < proc.run_stop[layer]; addr++)
              if (owner[layer][addr] < 0 && same_hit(proc.store[layer][addr], cluster))
                owner[layer][addr] = t;
          end
        end
      end

      foreach (proc.seeds[i]) begin
        wac_seed seed = proc.seeds[i];
        int      track;
        if (seed.road == null) continue;
        track = owner[seed.inner_layer][seed.inner_addr];
        if (track < 0 || owner[seed.anchor_layer][seed.anchor_addr] != track) continue;
        true_seeds++;

        for (int layer = 0; layer < NumLayers; layer++) begin
          bit in_window = 0;
          bit read = 0;
          if (!seed.road.read[layer] || layer == seed.inner_layer || layer == seed.anchor_layer)
            continue;
          for (int addr = proc.run_start[layer]; addr < proc.run_stop[layer]; addr++) begin
            wac_hit hit = proc.store[layer][addr];
            if (owner[layer][addr] != track) continue;
            if (hit.lead > seed.road.win_hi[layer] || hit.trail < seed.road.win_lo[layer]) continue;
            in_window = 1;
            if (addr >= seed.road.first_addr[layer] && addr < seed.road.first_addr[layer] + RoadReads)
              read = 1;
          end
          if (!in_window) continue;
          roads[layer]++;
          if (read) continue;
          missed[layer]++;
          if (missed.sum() <= MaxShown) show_miss(proc, seed, layer, track, owner);
        end
      end

      // The links hold their own copies of the words.
      record.ev.clusters.delete();
      record.ev.raw.delete();
      record.ev.fired.delete();
      foreach (record.ev.words[link]) begin
        record.ev.words[link].delete();
        record.ev.left_words[link].delete();
        record.ev.right_words[link].delete();
      end
    endfunction

    function void show_miss(wac_event_proc proc, wac_seed seed, int layer, int track,
                            int owner[NumLayers][RunMax]);
      int first = seed.road.first_addr[layer];
      int q = sat16(seed.road.win_lo[layer] - proc.tables.max_width(layer));
      for (int addr = proc.run_start[layer]; addr < proc.run_stop[layer]; addr++) begin
        if (owner[layer][addr] != track) continue;
        $display("INFO %s: miss in layer %0d, pair %0d, window [%0d, %0d], q %0d in bin %0d, reads from %0d, track hit at %0d (lead %0d, source %0d), run [%0d, %0d) home_end %0d",
                 name, layer, seed.pair, seed.road.win_lo[layer], seed.road.win_hi[layer], q,
                 bin_of(q), first, addr, proc.store[layer][addr].lead,
                 int'(proc.store[layer][addr].src), proc.run_start[layer], proc.run_stop[layer],
                 proc.home_end[layer]);
      end
    endfunction

    function void measure_closed();
      while (env.model.closed_frames.size() > 0) measure(env.model.closed_frames.pop_front());
    endfunction

    task run_phase(bit [2:0] pairs, int count);
      longint start;
      int     index[$] = '{ParPairEnable};
      bit [31:0] value[$] = '{32'(pairs)};
      retune(index, value);
      start = env.cycle + 8;
      for (int i = 0; i < count; i++) void'(send_next(start + i * period, caps_event(next_tag)));
      while (!env.links_idle()) begin
        env.tick();
        measure_closed();
      end
      $display("INFO %s: %0d events sent with pair enables %03b", name, count, pairs);
    endtask

    virtual task body();
      setup();
      run_phase(3'b111, num_events - 2 * (num_events / 3));
      run_phase(3'b010, num_events / 3);
      run_phase(3'b100, num_events / 3);
      env.drain();
      measure_closed();
      check_all_released(1);

      $display("INFO %s: %0d events at the caps, %0d with full lists on both neighbors, %0d true-track seeds",
               name, measured_events, full_lists, true_seeds);
      for (int layer = 0; layer < NumLayers; layer++) begin
        real rate = (roads[layer] > 0) ? real'(missed[layer]) / real'(roads[layer]) : 0.0;
        $display("INFO %s: layer %0d, %0d roads, %0d true hits past the eight reads, fraction %0.2e",
                 name, layer, roads[layer], missed[layer], rate);
        check(roads[layer] > 0, $sformatf("no road measured in layer %0d", layer));
        check(rate <= MaxMissRate,
              $sformatf("layer %0d: %0d of %0d true hits past the eight reads (%0.2e, limit %0.0e)",
                        layer, missed[layer], roads[layer], rate, MaxMissRate));
      end
      check(full_lists == num_events,
            $sformatf("stimulus: %0d of %0d events with full neighbor lists", full_lists, num_events));
    endtask
  endclass

  // ==========================================================================
  // ENTRY TESTS
  // ==========================================================================
  function automatic wac_test wac_make_entry_test(string name, virtual wac_tb_if vif, int unsigned seed);
    case (name)
      "z_noise_missing_layer": begin
        wac_test_z_noise test = new(name, vif, seed);
        return test;
      end
      "z_noise_first_in_phi": begin
        wac_test_z_noise test = new(name, vif, seed);
        test.keep_true = 1;
        return test;
      end
      "z_no_cot_point": begin
        wac_test_z_no_cot_point test = new(name, vif, seed);
        return test;
      end
      "road_reads_at_caps": begin
        wac_test_road_reads_at_caps test = new(name, vif, seed);
        return test;
      end
      default: return null;
    endcase
  endfunction

