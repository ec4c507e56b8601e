  // ==========================================================================
  // LATE WORDS AND ORDER ERRORS
  // ==========================================================================
  localparam int FlagBitOrderErr = 13;

  // One word on a link as a share of its own, taken from the given cycle on.
  function automatic void push_word(wac_env env, int link, bit [63:0] word, longint earliest);
    wac_link_share share = new();
    share.words.push_back(word);
    share.earliest = earliest;
    env.links[link].queue.push_back(share);
  endfunction

  function automatic bit [63:0] stray_word(bit [7:0] tag, int link);
    return empty_word(tag, (link < NumHome) ? link : 0);
  endfunction

  // Events one at a time, each with a word after its window has closed. Even
  // events get a word of their own tag, odd ones a word of the previous
  // event's tag. Either way the newest accepted event is the one just sent,
  // so every header must carry late_word.
  class wac_test_late_word_in_flight extends wac_test;
    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 8;
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 2;
      env.detector.noise_per_layer = 4;
      min_events = num_events;
    endfunction

    virtual task body();
      bit [7:0] previous_tag;
      setup();
      for (int i = 0; i < num_events; i++) begin
        wac_sent_event record = send_next(env.cycle + 8);
        int            link = (3 * i) % NumBarrelLinks;
        longint        late;
        env.wait_t0(record);
        late = record.t0 + env.tables[active_bank].win_in() + 8;
        push_word(env, link, stray_word((i % 2 == 1) ? previous_tag : record.ev.tag, link), late);

        // nothing may be open when the word comes, or it would end that share
        env.wait_until(late + 16);
        while (!env.links_idle()) env.tick();
        previous_tag = record.ev.tag;
      end
      env.drain();

      check_all_released(1);
      foreach (env.sent[i]) begin
        wac_rx_event rx_event = header_of(env.sent[i]);
        if (env.sent[i].ev.tag == 8'hff || rx_event == null) continue;
        check(rx_event.flags()[FlagBitLateWord],
              $sformatf("tag 0x%02h: late_word not set", env.sent[i].ev.tag));
      end
      check_counter(CntLateWord, num_events, "late words");
    endtask
  endclass

  // A word with the tag of an event that has been released and is no longer
  // in flight. The tag is still among the last four framed, so the word is
  // late and must not open an event.
  class wac_test_late_word_after_release extends wac_test;
    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 4;
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 2;
      env.detector.noise_per_layer = 4;
      min_events = num_events;
    endfunction

    virtual task body();
      setup();
      for (int i = 0; i < num_events; i++) begin
        wac_sent_event record = send_next(env.cycle + 8);
        int            link = (5 * i + 2) % NumBarrelLinks;
        longint        stray;
        env.wait_t0(record);
        stray = record.t0 + Latency + 24;
        push_word(env, link, stray_word(record.ev.tag, link), stray);
        env.wait_until(stray + 16);
        while (!env.links_idle()) env.tick();
      end
      env.drain(Latency);

      check_all_released(1);
      foreach (env.rx.events[i]) begin
        wac_rx_event rx_event = env.rx.events[i];
        check(!rx_event.flags()[FlagBitLateWord],
              $sformatf("tag 0x%02h: late_word set with no event in flight", rx_event.tag()));
      end
      check(env.rx.events.size() == num_events,
            $sformatf("%0d headers for %0d events", env.rx.events.size(), num_events));
      check_counter(CntLateWord, num_events, "late words");
      check_counter(CntEvents, num_events, "accepted events");
    endtask
  endclass

  // Order errors in every third event, so that the flag of each waits in the
  // same hit-store buffer while the report pointer stands on the next one.
  class wac_test_order_error_same_buffer extends wac_test;
    int order_buffer;  // hit-store buffer of the events with an error

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 12;
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 2;
      env.detector.noise_per_layer = 6;
      foreach (env.detector.ineff[layer]) env.detector.ineff[layer] = 0;
      min_events = num_events;
    endfunction

    // A copy of the layer's lowest cluster after its highest one, which the
    // hit store drops as one order error.
    function bit add_order_error(wac_gen_event ev, int layer);
      bit [63:0] share[$] = ev.words[layer];
      if (share.size() < 2 || share[0][55]) return 0;
      ev.words[layer].push_back(share[0]);
      return 1;
    endfunction

    virtual task body();
      bit planted[$];
      int errors = 0;
      setup();
      for (int i = 0; i < num_events; i++) begin
        wac_gen_event ev = env.new_event(next_tag);
        bit           error = 0;
        if (i % NumBufs == order_buffer) begin
          for (int step = 0; step < NumHome && !error; step++)
            error = add_order_error(ev, (i + step) % NumHome);
        end
        planted.push_back(error);
        errors += int'(error);
        void'(send_next(env.cycle + 8 + i * period, ev));
      end
      env.drain();

      check(errors >= 3, $sformatf("stimulus: %0d order errors planted", errors));
      check_all_released(1);
      for (int i = 0; i < num_events; i++) begin
        wac_rx_event rx_event = header_of(env.sent[i+1]);
        if (rx_event == null) continue;
        check(rx_event.flags()[FlagBitOrderErr] == planted[i],
              $sformatf("tag 0x%02h: order_err %0b, planted %0b", rx_event.tag(),
                        rx_event.flags()[FlagBitOrderErr], planted[i]));
      end
      check_counter(CntOrderErr, errors, "order errors");
    endtask
  endclass

  // ==========================================================================
  // OWNERSHIP AT THE RIGHT EDGE
  // ==========================================================================
  // One track per event near the right edge of this sector, with hits 0 and
  // 2 to 4 here, so that P2 finds it and its layer-5 window reaches the right
  // neighbor. Without a layer-5 hit anywhere (across clear) no neighbor can
  // report the track and it must be kept. With its layer-5 hit across the
  // edge, layer 1 missing and seven clusters placed above its layer-0 hit,
  // that hit is the eighth nearest the edge, so the right neighbor can report
  // the track and it must be dropped here.
  class wac_test_right_edge_p2 extends wac_test_boundary_layer5;
    localparam int Above = 7;  // layer-0 clusters above the track's own
    bit across;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 6;
    endfunction

    virtual function void configure();
      env.detector.noise_per_layer = 0;
      env.detector.neighbor_noise = 0;
      foreach (env.detector.ineff[layer]) env.detector.ineff[layer] = 0;
      env.detector.ineff[across ? 1 : 5] = 1.0;
      traffic.stall_pct = 5;
      min_events = num_events;

      // lowest pT limits open, so that ownership alone decides
      foreach (env.tables[bank])
        for (int side = 0; side < 2; side++) env.tables[bank].set_pt_limit(side, 0, 32'h3ffff);
    endfunction

    // Copies of the track's layer-0 cluster a few strips further on. They
    // are moved to the opposite z segment, so that no seed with one of them
    // finds a cot(theta) point and none makes a track of its own.
    function bit place_above(wac_gen_event ev);
      bit [63:0] word = ev.truth[0].word_of_hit[0];
      bit [63:0] share[$] = ev.words[0];
      for (int k = 1; k <= Above; k++) begin
        bit [63:0] copy = word;
        int strip = int'(word[43:32]) + 4 * k;
        if (strip >= Strips) return 0;
        copy[43:32] = 12'(strip);
        copy[31:28] = 4'h0;
        copy[27:22] = 6'((int'(word[27:22]) + NumZSegs / 2) % NumZSegs);
        share.push_back(copy);
      end
      sort_home_share(env.tables[active_bank], share);
      ev.words[0] = share;
      return 1;
    endfunction

    // The P2 seed of the track's own hits reaches the right neighbor, its
    // lanes survive layers 2 and 3, and across the edge the neighbor's
    // layer-5 hit overlaps its layer-5 window.
    function bit reaches_right(wac_gen_event ev);
      wac_table_set set = env.tables[active_bank];
      int home_hi = set.param_field(ParHomeHi, 15, 0);
      int lead[6], trail[6], z_lo[6], z_hi[6];
      int l[$], t[$], low[$], high[$], which[$];
      int base, mx[8], mn[8], win_lo, win_hi;
      bit [7:0] live;
      set.share_points(ev.words[0], 0, l, t, low, high, which);
      if (l.size() != (across ? Above + 1 : 1)) return 0;
      lead[0] = l[0];
      trail[0] = t[0];
      for (int i = 1; i < l.size(); i++) if (l[i] <= lead[0]) return 0;
      for (int layer = 2; layer < 5; layer++)
        if (!link_points(set, ev.words[layer], layer, 6'h1 << layer, lead, trail, z_lo, z_hi)) return 0;
      if (!seed_lanes(set, 2, lead[0], trail[0], lead[4], trail[4], base, mx, mn, live)) return 0;
      road_window(set, base, mx, mn, live, 5, win_lo, win_hi);
      if (win_hi < home_hi) return 0;
      for (int layer = 2; layer < 4; layer++)
        live = take_lanes(set, base, mx, mn, live, layer, lead[layer], trail[layer]);
      if (live == '0) return 0;
      if (!across) return 1;
      if (!link_points(set, ev.words[LinkRight], LinkRight, 6'h20, lead, trail, z_lo, z_hi)) return 0;
      return lead[5] <= win_hi && trail[5] >= win_lo;
    endfunction

    function wac_gen_event edge_event(bit [7:0] tag);
      for (int tries = 0; tries < 2000; tries++) begin
        wac_gen_event ev = blank_event(tag);
        real pt = 3.0 + $urandom_range(700) / 100.0;
        int  charge = $urandom_range(1) ? 1 : -1;
        real rho = -real'(charge) * 0.3 * FieldT / (2.0 * pt);
        int  offset = int'($urandom_range(30, 2));
        real phi5 = real'(HomeHi + (across ? offset : -offset) - PhiCentre) / PhiScale;
        bit  ok = 1;
        env.detector.add_track(ev, pt, charge, phi5 - $asin(radius_mm(5) / 1000.0 * rho),
                               (draw(100) - 50) * 1.0, (draw(100) - 50) / 100.0);
        foreach (ev.truth[0].has_hit[layer]) begin
          if (layer == 1 || layer == 5) continue;
          if (!ev.truth[0].has_hit[layer] || ev.truth[0].sector_of_hit[layer] != 0) ok = 0;
        end
        if (across && (!ev.truth[0].has_hit[5] || ev.truth[0].sector_of_hit[5] != 1)) ok = 0;
        if (!ok) continue;
        env.detector.finish_event(ev);
        if (across && !place_above(ev)) continue;
        if (reaches_right(ev)) return ev;
      end
      return null;
    endfunction

    virtual task body();
      setup();
      for (int i = 0; i < num_events; i++) begin
        wac_gen_event ev = edge_event(next_tag);
        if (ev == null) begin
          fail("stimulus: no track near the right edge found by the placement search");
          return;
        end
        void'(send_next(env.cycle + 8 + i * period, ev));
      end
      env.drain();
      check_all_released(1);

      for (int i = 1; i < env.sent.size(); i++) begin
        wac_rx_event rx_event = header_of(env.sent[i]);
        int          tracks = track_count(rx_event);
        if (rx_event == null) continue;
        if (across) begin
          check(tracks == 0 && rx_event.flags()[FlagBitXsecDrop],
                $sformatf("tag 0x%02h: %0d tracks, xsec_drop %0b, the right neighbor owns the track",
                          rx_event.tag(), tracks, rx_event.flags()[FlagBitXsecDrop]));
        end else begin
          check(tracks == 1 && !rx_event.flags()[FlagBitXsecDrop],
                $sformatf("tag 0x%02h: %0d tracks, xsec_drop %0b, no neighbor can report the track",
                          rx_event.tag(), tracks, rx_event.flags()[FlagBitXsecDrop]));
        end
      end
    endtask
  endclass

  // ==========================================================================
  // MUTANT TESTS
  // ==========================================================================
  function automatic wac_test wac_make_mutant_test(string name, virtual wac_tb_if vif, int unsigned seed);
    case (name)
      "late_word_in_flight": begin
        wac_test_late_word_in_flight test = new(name, vif, seed);
        return test;
      end
      "late_word_after_release": begin
        wac_test_late_word_after_release test = new(name, vif, seed);
        return test;
      end
      "order_error_same_buffer": begin
        wac_test_order_error_same_buffer test = new(name, vif, seed);
        return test;
      end
      "order_error_buffer_one": begin
        wac_test_order_error_same_buffer test = new(name, vif, seed);
        test.order_buffer = 1;
        return test;
      end
      "right_edge_p2_kept": begin
        wac_test_right_edge_p2 test = new(name, vif, seed);
        return test;
      end
      "right_edge_p2_dropped": begin
        wac_test_right_edge_p2 test = new(name, vif, seed);
        test.across = 1;
        return test;
      end
      default: return null;
    endcase
  endfunction
