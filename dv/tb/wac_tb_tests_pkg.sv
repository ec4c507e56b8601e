package wac_tb_tests_pkg;
  import wac_pkg::*;
  import wac_model_pkg::*;
  import wac_detector_pkg::*;
  import wac_tb_pkg::*;

  localparam real PhiUnitsPerRad = 65536.0;
  localparam int  FlagBitThirdHit = 4;    // header flag bits, counted from bit 27
  localparam int  FlagBitSeedCut  = 6;
  localparam int  FlagBitNoTlast  = 7;
  localparam int  FlagBitOverrun  = 8;
  localparam int  FlagBitEarly    = 9;
  localparam int  FlagBitLateWord = 11;
  localparam int  FlagBitTrunc0   = 13;

  localparam bit [31:0] CtrlEnable = 32'h1;
  localparam bit [31:0] CtrlSwitch = 32'h2;

  // ==========================================================================
  // BASE TEST
  // ==========================================================================
  class wac_test;
    string            name;
    int unsigned      seed;
    virtual wac_tb_if vif;
    wac_env           env;
    wac_traffic       traffic;
    string            failure;
    int               min_events;
    int               num_events = 16;
    longint           period = EventPeriod;
    bit [7:0]         next_tag = 8'h10;
    bit               active_bank;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      this.name = name;
      this.vif  = vif;
      this.seed = seed;
      traffic = new();
    endfunction

    function void fail(string reason);
      $display("ERROR test: %s", reason);
      if (failure == "") failure = reason;
    endfunction

    function void check(bit condition, string reason);
      if (!condition) fail(reason);
    endfunction

    // knobs and table edits, before reset
    virtual function void configure();
    endfunction

    virtual task body();
    endtask

    task run();
      string tables_dir;
      string reason;
      wac_table_set base = new();

      env = new(vif, seed);
      env.test_name = name;
      void'($value$plusargs("EVENTS=%d", num_events));
      void'($value$plusargs("MAX_CYCLES=%d", env.max_cycles));
      if (!$value$plusargs("TABLES=%s", tables_dir)) tables_dir = "build/tables";
      if (!base.load(tables_dir, reason)) begin
        $display("FAIL %s: %s", name, reason);
        return;
      end
      env.tables[0] = base;
      env.tables[1] = base.copy();

      // reset needs a falling edge, so the pin starts high
      vif.rst_ni      = 1;
      vif.link_tvalid = '0;
      vif.psel        = 0;
      vif.penable     = 0;
      vif.out_tready  = 0;

      configure();
      env.reset(4);
      body();
      finish();
    endtask

    // ------------------------------------------------------------------------
    // SETUP
    // ------------------------------------------------------------------------
    // Both banks are loaded, the block switches to bank 1 and is enabled. An
    // empty event follows to arm every link, and it is dropped by design.
    task setup(bit readback = 0, bit enable = 1);
      env.load_bank(0, env.tables[0], readback);
      env.load_bank(1, env.tables[1], readback);
      ctrl(CtrlSwitch);
      if (enable) begin
        ctrl(CtrlEnable);
        env.send_empty(8'hff, env.cycle + 2);
        env.wait_cycles(EventPeriod);
      end
    endtask

    task ctrl(bit [31:0] value);
      env.write(RegCtrl, value);
      if (value[1]) active_bank = ~active_bank;
    endtask

    function wac_sent_event send_next(longint start, wac_gen_event ev = null);
      if (ev == null) ev = env.new_event(next_tag);
      next_tag++;
      return env.send(ev, start, traffic);
    endfunction

    // num_events events, one every period cycles from start
    function void stream(longint start, int count = -1);
      if (count < 0) count = num_events;
      for (int i = 0; i < count; i++) void'(send_next(start + i * period));
    endfunction

    function wac_gen_event blank_event(bit [7:0] tag);
      wac_gen_event ev = new();
      ev.tag = tag;
      return ev;
    endfunction

    // ------------------------------------------------------------------------
    // CHECKS
    // ------------------------------------------------------------------------
    function wac_rx_event header_of(wac_sent_event record);
      if (record.t0 < 0) return null;
      return env.rx.find(record.ev.tag, record.t0);
    endfunction

    // every header at its t0 + 384, and every event closed as its slot requires
    function void check_releases();
      foreach (env.rx.events[i]) begin
        wac_rx_event   rx_event = env.rx.events[i];
        wac_sent_event record = null;
        foreach (env.sent[j]) begin
          if (env.sent[j].ev.tag == rx_event.tag() && env.sent[j].t0 >= 0 &&
              env.sent[j].t0 < rx_event.present_cycle &&
              (record == null || env.sent[j].t0 > record.t0))
            record = env.sent[j];
        end
        if (record == null) begin
          fail($sformatf("header of tag 0x%02h at cycle %0d matches no event sent", rx_event.tag(),
                         rx_event.present_cycle));
          continue;
        end
        if (rx_event.present_cycle != record.t0 + Latency)
          fail($sformatf("tag 0x%02h released at t0 + %0d", rx_event.tag(),
                         rx_event.present_cycle - record.t0));
        if (rx_event.last_cycle < 0) continue;
        if (!rx_event.taken_in_slot) begin
          if (!rx_event.closed_lost())
            fail($sformatf("tag 0x%02h not taken in its slot but not closed as lost", rx_event.tag()));
        end else if (rx_event.ntracks() == 0) begin
          if (rx_event.beats.size() != 1 || rx_event.beats[0][127:124] != BeatTrailer)
            fail($sformatf("tag 0x%02h without tracks not closed by a trailer", rx_event.tag()));
        end else begin
          if (rx_event.beats.size() != rx_event.ntracks())
            fail($sformatf("tag 0x%02h: %0d beats for %0d tracks", rx_event.tag(),
                           rx_event.beats.size(), rx_event.ntracks()));
          foreach (rx_event.beats[k]) begin
            if (rx_event.beats[k][127:124] != BeatTrack) begin
              fail($sformatf("tag 0x%02h: beat %0d is not a track beat", rx_event.tag(), k));
              break;
            end
          end
        end
      end
    endfunction

    // events from index first on, all released in their slot
    function void check_all_released(int first = 0);
      for (int i = first; i < env.sent.size(); i++) begin
        wac_rx_event rx_event;
        if (env.sent[i].ev.tag == 8'hff) continue;
        rx_event = header_of(env.sent[i]);
        if (rx_event == null) fail($sformatf("event tag 0x%02h not released", env.sent[i].ev.tag));
        else if (!rx_event.taken_in_slot)
          fail($sformatf("event tag 0x%02h lost", env.sent[i].ev.tag));
      end
    endfunction

    task check_counter(int index, int expected, string what);
      bit [31:0] value;
      env.read_counter(index, value);
      check(value == expected, $sformatf("%s counter is %0d, expected %0d", what, value, expected));
    endtask

    function bit has_track(wac_rx_event rx_event, bit [5:0] mask);
      if (rx_event == null) return 0;
      foreach (rx_event.beats[k])
        if (rx_event.beats[k][127:124] == BeatTrack && rx_event.beats[k][35:30] == mask) return 1;
      return 0;
    endfunction

    function void finish();
      int errors;
      int checked;
      env.scoreboard.final_check();
      check_releases();
      errors  = env.errors + env.rx.errors + env.scoreboard.errors + env.retired_errors;
      checked = env.scoreboard.events_checked + env.retired_checked;
      if (failure == "" && env.errors > 0) failure = env.first_error;
      if (failure == "" && env.rx.errors > 0) failure = env.rx.first_error;
      if (failure == "" && errors > 0) failure = $sformatf("%0d scoreboard errors", errors);
      if (failure == "" && checked < min_events)
        failure = $sformatf("%0d events checked, expected at least %0d", checked, min_events);
      $display("INFO %s: %0d events checked, %0d lost, %0d cycles", name, checked,
               env.scoreboard.events_lost, env.cycle);
      if (failure == "") $display("PASS %s", name);
      else $display("FAIL %s: %s", name, failure);
    endfunction
  endclass

  // ==========================================================================
  // PLAIN TRAFFIC
  // ==========================================================================
  class wac_test_smoke_single_track extends wac_test;
    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 8;
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 1;
      env.detector.pt_min_gev = 5.0;
      env.detector.pt_max_gev = 20.0;
      env.detector.noise_per_layer = 0;
      foreach (env.detector.ineff[layer]) env.detector.ineff[layer] = 0;
      min_events = num_events;
    endfunction

    virtual task body();
      bit [31:0] value;
      env.read(RegId, value);
      check(value == BlockId, $sformatf("ID reads 0x%08h", value));
      env.read(12'h0fc, value, 1);
      check(value == 0, "unmapped address does not read zero");
      setup(1);
      env.read(RegStatus, value);
      check(value[0] == 1 && value[1] == 1, $sformatf("STATUS 0x%08h after arming", value));
      stream(env.cycle + 8);
      env.drain();
      check_all_released(1);
      // A track whose layer-5 hit lies in a neighbor belongs to that sector.
      foreach (env.sent[i]) begin
        wac_rx_event rx_event = header_of(env.sent[i]);
        bit          owned = env.sent[i].ev.truth.size() == 1
                           && env.sent[i].ev.truth[0].has_hit[5]
                           && env.sent[i].ev.truth[0].sector_of_hit[5] == 0;
        if (i > 0 && owned && rx_event != null && rx_event.ntracks() == 0)
          fail($sformatf("single track of tag 0x%02h not found", env.sent[i].ev.tag));
      end
      check_counter(CntEvents, num_events, "accepted events");
    endtask
  endclass

  class wac_test_many_tracks_noise extends wac_test;
    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 40;
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 6;
      env.detector.pt_min_gev = 3.0;
      env.detector.pt_max_gev = 50.0;
      env.detector.noise_per_layer = 10;
      env.detector.both_charges = 1;
      foreach (env.detector.ineff[layer]) env.detector.ineff[layer] = 0.02;
      traffic.stall_pct = 10;
      traffic.start_lag_max = StartJitter - 1;
      env.rx.mode = ReadyRandom;
      env.rx.ready_pct = 85;
      min_events = num_events / 2;
    endfunction

    virtual task body();
      setup();
      stream(env.cycle + 8);
      env.drain();
    endtask
  endclass

  // ==========================================================================
  // MINMAX CORNER CASES
  // ==========================================================================
  // Only P0 runs and every class needs six hits, so the one track of the
  // event is found exactly when all six hits overlap in some lane. The layer-5
  // module is moved by a geometry edit: in bank 0 its leading edge lands on
  // min = max in the only live lane, and in bank 1 one unit further.
  class wac_test_edge_min_equals_max extends wac_test;
    int lane;
    int edge_phi;       // phi0 where min = max in that lane
    int tries;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 1;
      env.detector.noise_per_layer = 0;
      foreach (env.detector.ineff[layer]) env.detector.ineff[layer] = 0;
      foreach (env.tables[bank]) begin
        env.tables[bank].words[TblParam][ParPairEnable] = 32'h1;
        env.tables[bank].words[TblParam][ParHitThresh][6:0] = 7'h66;
      end
    endfunction

    // lanes in which the six hits overlap, and the best lane's width
    function bit [31:0] live_lanes(int lead[6], int trail[6], int shift, output int width);
      bit [31:0] live = '0;
      width = -1;
      for (int c = 0; c < NumGrid; c++) begin
        int mx = -(1 << 20);
        int mn = 1 << 20;
        for (int layer = 0; layer < NumLayers; layer++) begin
          int s = env.tables[0].rphi(layer, c);
          int l = lead[layer] + ((layer == 5) ? shift : 0);
          int t = trail[layer] + ((layer == 5) ? shift : 0);
          if (l - s > mx) mx = l - s;
          if (t - s < mn) mn = t - s;
        end
        if (mn - mx >= 0) begin
          live[c] = 1;
          if (mn - mx > width) width = mn - mx;
        end
      end
      return live;
    endfunction

    function wac_gen_event place_track(bit [7:0] tag, output int shift, output int module_id);
      for (tries = 0; tries < 200; tries++) begin
        wac_gen_event ev = blank_event(tag);
        int lead[6], trail[6];
        bit ok = 1;
        env.detector.add_track(ev, $urandom_range(400, 2000) / 100.0,
                               $urandom_range(1) ? 1 : -1,
                               ($urandom_range(200) - 100) / 1000.0, 0.0, 0.2);
        env.detector.finish_event(ev);
        for (int layer = 0; layer < NumLayers && ok; layer++) begin
          int hl[$], ht[$], hy[$];
          env.tables[0].share_hits(ev.words[layer], layer, hl, ht, hy);
          if (hl.size() != 1) ok = 0;
          else begin
            lead[layer]  = hl[0];
            trail[layer] = ht[0];
          end
        end
        if (!ok) continue;
        module_id = int'(ev.words[5][0][50:45]);

        // shift that puts the layer-5 lead on the others' minimum trail
        for (int c = 0; c < NumGrid; c++) begin
          int mx = -(1 << 20);
          int mn = 1 << 20;
          int width0, width1;
          bit [31:0] live0, live1;
          for (int layer = 0; layer < 5; layer++) begin
            int s = env.tables[0].rphi(layer, c);
            if (lead[layer] - s > mx) mx = lead[layer] - s;
            if (trail[layer] - s < mn) mn = trail[layer] - s;
          end
          if (mn < mx) continue;
          shift = mn - (lead[5] - env.tables[0].rphi(5, c));
          live0 = live_lanes(lead, trail, shift, width0);
          live1 = live_lanes(lead, trail, shift + 1, width1);
          if (live0 == (32'h1 << c) && width0 == 0 && live1 == 0) begin
            lane = c;
            edge_phi = mn;
            return ev;
          end
        end
      end
      return null;
    endfunction

    virtual task body();
      wac_gen_event  ev_a, ev_b;
      wac_sent_event found, lost;
      wac_rx_event   rx_found, rx_lost;
      int            shift, module_id;

      ev_a = place_track(next_tag, shift, module_id);
      if (ev_a == null) begin
        fail("no track placement with a single live lane found");
        return;
      end
      $display("INFO %s: lane %0d, layer-5 shift %0d, edge_phi %0d after %0d tries", name, lane, shift,
               edge_phi, tries);
      ev_b = blank_event(next_tag + 1);
      ev_b.words = ev_a.words;
      foreach (ev_b.words[link]) foreach (ev_b.words[link][i]) ev_b.words[link][i][63:56] = ev_b.tag;

      // bank 0 on the edge, bank 1 one unit past it
      env.tables[0].set_phi_origin(5, module_id, env.tables[0].phi_origin(5, module_id) + shift);
      env.tables[1].set_phi_origin(5, module_id, env.tables[1].phi_origin(5, module_id) + shift + 1);
      setup();
      ctrl(CtrlEnable | CtrlSwitch);

      found = send_next(env.cycle + 8, ev_a);
      env.wait_t0(found);
      env.wait_cycles(period);
      ctrl(CtrlEnable | CtrlSwitch);
      lost = send_next(found.t0 + 2 * period, ev_b);
      env.drain();

      rx_found = header_of(found);
      rx_lost  = header_of(lost);
      check(rx_found != null && rx_lost != null, "event not released");
      if (rx_found != null) begin
        bit ok = 0;
        foreach (rx_found.beats[k]) begin
          if (rx_found.beats[k][127:124] == BeatTrack && rx_found.beats[k][35:30] == 6'h3f &&
              rx_found.beats[k][26:22] == lane && $signed(rx_found.beats[k][105:88]) == edge_phi)
            ok = 1;
        end
        check(ok, $sformatf("track on min = max not reported in lane %0d at phi0 %0d", lane, edge_phi));
      end
      if (rx_lost != null)
        check(rx_lost.ntracks() == 0, "track one unit past min = max still reported");
      min_events = 2;
    endtask
  endclass

  // Single tracks with an edited layer: extra clusters next to the track's
  // own, or the track's clusters replaced by one wide cluster.
  class wac_test_layer_edit extends wac_test;
    int extra_hits;     // clusters added next to the track's own
    bit wide;           // replace by one 16-strip cluster ending at the track's trail
    int below;          // strips between the track and the added clusters
    bit expect_full;    // the six-hit track must be reported
    bit expect_third;   // third_hit must be set

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 12;
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 1;
      env.detector.pt_min_gev = 4.0;
      env.detector.pt_max_gev = 20.0;
      env.detector.noise_per_layer = 0;
      foreach (env.detector.ineff[layer]) env.detector.ineff[layer] = 0;
      traffic.stall_pct = 5;
      min_events = num_events;
    endfunction

    function wac_gen_event edited_event(bit [7:0] tag);
      wac_gen_event ev;
      int layer = $urandom_range(4, 1);
      bit [63:0] share[$];
      ev = blank_event(tag);
      env.detector.add_track(ev, $urandom_range(400, 2000) / 100.0, $urandom_range(1) ? 1 : -1,
                             ($urandom_range(200) - 100) / 1000.0, 0.0, 0.3);
      env.detector.finish_event(ev);
      share = ev.words[layer];
      if (share.size() == 0 || share[0][55]) return ev;
      if (wide) begin
        bit [63:0] word = share[0];
        int last_strip = int'(word[43:32]) + int'(word[31:28]);
        if (last_strip >= 15) begin
          word[43:32] = 12'(last_strip - 15);
          word[31:28] = 4'hf;
          share.delete();
          share.push_back(word);
        end
      end
      for (int i = 0; i < extra_hits; i++) begin
        bit [63:0] word = share[0];
        int strip = int'(word[43:32]) - below - 2 * i + ((below == 0) ? 2 * i + 1 : 0);
        if (strip < 0 || strip > 1023) continue;
        word[43:32] = 12'(strip);
        word[31:28] = 4'h0;
        share.push_back(word);
      end
      sort_home_share(env.tables[active_bank], share);
      ev.words[layer] = share;
      return ev;
    endfunction

    virtual task body();
      setup();
      for (int i = 0; i < num_events; i++) begin
        void'(send_next(env.cycle + 8 + i * period, edited_event(next_tag)));
      end
      env.drain();
      check_all_released(1);
      foreach (env.sent[i]) begin
        wac_rx_event rx_event = header_of(env.sent[i]);
        if (i == 0 || rx_event == null) continue;
        if (expect_full && !has_track(rx_event, 6'h3f))
          fail($sformatf("tag 0x%02h: six-hit track not reported", env.sent[i].ev.tag));
        if (expect_third && !rx_event.flags()[FlagBitThirdHit])
          fail($sformatf("tag 0x%02h: third_hit not set", env.sent[i].ev.tag));
      end
    endtask
  endclass

  // ==========================================================================
  // CAPS
  // ==========================================================================
  // home shares cut to a set number of cluster words
  function automatic void trim_share(ref bit [63:0] share[$], input int keep);
    while (share.size() > keep) share.delete(share.size() - 1);
  endfunction

  class wac_test_caps_overflow_then_clean extends wac_test;
    localparam int OverLayer = 2;
    localparam int OverWords = 72;
    localparam bit [18:0] CapFlags = 19'h7ffc8;  // framing, caps and seed budget, not seed_wide

    virtual function void configure();
      env.detector.num_tracks = 16;
      env.detector.noise_per_layer = 100;
      env.detector.pt_min_gev = 3.0;
      env.detector.pt_max_gev = 50.0;
      min_events = 5;
    endfunction

    virtual task body();
      wac_gen_event  full;
      wac_sent_event over;
      wac_rx_event   rx_event;
      int            words_over;

      setup();
      full = env.new_event(next_tag);
      for (int layer = 0; layer < NumHome; layer++) begin
        trim_share(full.words[layer], (layer == OverLayer) ? OverWords : MaxHome);
      end
      words_over = full.words[OverLayer].size() - MaxHome;
      check(words_over > 0, "stimulus: layer not over the cap");
      check(env.tables[active_bank].win_in() > OverWords + 2, "stimulus: W_IN below the share");
      over = send_next(env.cycle + 8, full);

      env.detector.num_tracks = 1;
      env.detector.noise_per_layer = 0;
      env.detector.pt_min_gev = 5.0;
      env.detector.pt_max_gev = 20.0;
      stream(over.start + 2 * period, 4);
      env.drain();

      check_all_released(1);
      rx_event = header_of(over);
      if (rx_event != null) begin
        check(rx_event.flags()[FlagBitTrunc0+OverLayer], "trunc not set for the layer over the cap");
        check(rx_event.flags()[FlagBitSeedCut], "seed_cut not set at the caps");
      end
      for (int i = 2; i < env.sent.size(); i++) begin
        rx_event = header_of(env.sent[i]);
        if (rx_event == null) continue;
        check((rx_event.flags() & CapFlags) == 0,
              $sformatf("clean event tag 0x%02h has flags 0x%05h", rx_event.tag(), rx_event.flags()));
        // a track whose layer-5 hit is in a neighbor belongs to that sector
        if (env.sent[i].ev.truth.size() == 1 && env.sent[i].ev.truth[0].has_hit[5]
            && env.sent[i].ev.truth[0].sector_of_hit[5] == 0)
          check(rx_event.ntracks() > 0, $sformatf("clean event tag 0x%02h without its track",
                                                  rx_event.tag()));
      end
      check_counter(CntClusterTrunc, words_over, "cluster truncation");
    endtask

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
    endfunction
  endclass

  // Home shares of 61 to 64 words, with as many stalls as the 64-cycle slot
  // leaves, so the home links stay exactly on the nominal period.
  class wac_test_back_to_back_caps extends wac_test;
    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 24;
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 12;
      env.detector.noise_per_layer = 100;
      env.detector.pt_min_gev = 3.0;
      env.detector.pt_max_gev = 50.0;
      env.detector.both_charges = 1;
      min_events = num_events;
    endfunction

    virtual task body();
      longint start;
      longint min_margin = Latency;
      longint prev_last = -1;
      bit [31:0] value;

      setup();
      start = env.cycle + 8;
      for (int i = 0; i < num_events; i++) begin
        wac_gen_event ev = env.new_event(next_tag);
        wac_traffic shape = new();
        for (int link = 0; link < NumLinks; link++) begin
          int slack = $urandom_range(3);
          if (link < NumHome) begin
            trim_share(ev.words[link], MaxHome - slack);
            shape.stall_budget[link] = slack;
          end
          check(link >= NumHome || ev.words[link].size() >= MaxHome - 3,
                $sformatf("stimulus: layer %0d has %0d words", link, ev.words[link].size()));
        end
        shape.stall_pct = 8;
        traffic = shape;
        void'(send_next(start + i * period, ev));
      end
      env.drain();

      check_all_released(1);
      foreach (env.sent[i]) begin
        wac_rx_event rx_event = header_of(env.sent[i]);
        if (i == 0 || rx_event == null) continue;
        if (prev_last >= 0 && rx_event.present_cycle - prev_last - 1 < min_margin)
          min_margin = rx_event.present_cycle - prev_last - 1;
        prev_last = rx_event.last_cycle;
        check(!rx_event.flags()[FlagBitEarly] && !rx_event.flags()[FlagBitOverrun],
              $sformatf("tag 0x%02h: early_prev or overrun_prev", rx_event.tag()));
      end
      $display("INFO %s: smallest margin at release %0d cycles", name, min_margin);
      check(min_margin >= 0, $sformatf("negative margin at release (%0d)", min_margin));
      check_counter(CntEarly, 0, "early events");
      check_counter(CntOverrun, 0, "overrun events");
      check_counter(CntLost, 0, "lost events");
      check_counter(CntEvents, num_events, "accepted events");
    endtask
  endclass

  // ==========================================================================
  // LINK TIMING
  // ==========================================================================
  class wac_test_lagging_links_two_open extends wac_test;
    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 20;
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 4;
      env.detector.noise_per_layer = 8;
      env.detector.both_charges = 1;
      traffic.stall_pct = 5;
      min_events = num_events;
    endfunction

    virtual task body();
      int lag;
      int overlaps = 0;
      setup();

      // lagging shares end by W_IN - 8, after the next event has opened
      lag = env.tables[active_bank].win_in() - 24;
      check(lag >= 44, "stimulus: W_IN too short for lagging links");
      foreach (traffic.lag[link]) begin
        traffic.lag[link] = (link inside {2, 3, 4, 5}) ? lag : 0;
        traffic.stall_budget[link] = 2;
      end
      for (int i = 0; i < num_events; i++) begin
        wac_gen_event ev = env.new_event(next_tag);
        for (int layer = 0; layer < NumHome; layer++) trim_share(ev.words[layer], 14);
        void'(send_next(env.cycle + 8 + i * period, ev));
      end
      env.drain();

      for (int i = 1; i + 1 < env.sent.size(); i++) begin
        if (env.sent[i].shares[5].last_cycle >= env.sent[i+1].shares[0].first_cycle) overlaps++;
      end
      check(overlaps > 0, "stimulus: no two events were open at once");
      $display("INFO %s: lag %0d, %0d event pairs open together", name, lag, overlaps);
      check_all_released(1);
      foreach (env.rx.events[i]) begin
        check(!env.rx.events[i].flags()[FlagBitLateWord] && !env.rx.events[i].flags()[FlagBitNoTlast],
              $sformatf("tag 0x%02h: late_word or no_tlast", env.rx.events[i].tag()));
      end
    endtask
  endclass

  class wac_test_full_overlap_lists extends wac_test;
    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 16;
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 8;
      env.detector.noise_per_layer = 200;
      env.detector.both_charges = 1;
      traffic.stall_pct = 5;
      min_events = num_events;
    endfunction

    virtual task body();
      int full = 0;
      setup();
      for (int i = 0; i < num_events; i++) begin
        wac_gen_event ev = env.new_event(next_tag);
        for (int layer = 0; layer < NumHome; layer++) begin
          trim_share(ev.words[layer], 48);
        end
        if (ev.words[LinkLeft].size() == NumLayers * MaxNbr &&
            ev.words[LinkRight].size() == NumLayers * MaxNbr)
          full++;
        void'(send_next(env.cycle + 8 + i * period, ev));
      end
      env.drain();
      $display("INFO %s: %0d events with full lists on both neighbors, %0d cut words", name, full,
               env.cut_words);
      check(full > 0, "stimulus: no event with full overlap lists on both neighbors");
      check(env.cut_words > 0, "stimulus: no cut mark sent");
      check_all_released(1);
    endtask
  endclass

  class wac_test_stalls_at_event_start extends wac_test;
    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 30;
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 4;
      env.detector.noise_per_layer = 16;
      traffic.stall_pct = 10;
      traffic.start_lag_max = StartJitter - 1;
      min_events = num_events;
    endfunction

    virtual task body();
      setup();
      stream(env.cycle + 8);
      env.drain();
      check_all_released(1);
      foreach (env.rx.events[i])
        check(!env.rx.events[i].flags()[FlagBitEarly], "event flagged early_prev");
      check_counter(CntEarly, 0, "early events");
    endtask
  endclass

  class wac_test_early_event extends wac_test;
    localparam int EarlyGap = 48;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 1;
      env.detector.noise_per_layer = 2;
      env.detector.pt_min_gev = 5.0;
      min_events = 4;
    endfunction

    virtual task body();
      wac_sent_event early, after;
      wac_rx_event   rx_event;
      longint        start;
      setup();
      start = env.cycle + 8;
      stream(start, 2);
      early = send_next(start + period + EarlyGap);
      after = send_next(start + 2 * period + EarlyGap + period);
      stream(after.start + period, 2);
      env.drain();

      check(env.rx.find(early.ev.tag) == null, "early event released");
      rx_event = header_of(after);
      check(rx_event != null && rx_event.flags()[FlagBitEarly], "early_prev not set after the early event");
      foreach (env.rx.events[i]) begin
        if (env.rx.events[i] != rx_event)
          check(!env.rx.events[i].flags()[FlagBitEarly], "early_prev set on another event");
      end
      check_counter(CntEarly, 1, "early events");
    endtask
  endclass

  // ==========================================================================
  // ENABLE AND DISABLE
  // ==========================================================================
  class wac_test_enable_disable_mid_event extends wac_test;
    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 16;
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 2;
      env.detector.noise_per_layer = 6;
      traffic.stall_pct = 10;
      min_events = 6;  // events in flight at the reset are lost, six follow it
    endfunction

    virtual task body();
      longint off_cycle, on_cycle;
      int     first_after = -1;
      bit [31:0] value;

      setup();
      stream(env.cycle + 8);
      env.wait_t0(env.sent[5]);
      env.wait_cycles(4);
      ctrl(0);
      off_cycle = env.cycle;
      env.wait_t0(env.sent[9]);
      env.wait_cycles(3);
      ctrl(CtrlEnable);
      on_cycle = env.cycle;
      env.drain();

      for (int i = 1; i < env.sent.size(); i++) begin
        wac_rx_event rx_event = header_of(env.sent[i]);
        if (env.sent[i].t0 <= off_cycle) begin
          check(rx_event != null, $sformatf("tag 0x%02h framed before disable not released",
                                            env.sent[i].ev.tag));
        end else if (env.sent[i].t0 <= on_cycle) begin
          check(rx_event == null, $sformatf("tag 0x%02h released while disabled", env.sent[i].ev.tag));
        end else if (rx_event != null && first_after < 0) begin
          first_after = i;
          check(env.sent[i].taken_after(on_cycle),
                $sformatf("first event after enable (tag 0x%02h) not whole", env.sent[i].ev.tag));
        end else if (first_after >= 0) begin
          check(rx_event != null, $sformatf("tag 0x%02h after the first event not released",
                                            env.sent[i].ev.tag));
        end
      end
      check(first_after > 0, "no event released after enable");
      env.read(RegStatus, value);
      check(value[0], "STATUS.armed clear after enable");
    endtask
  endclass

  // Continuous traffic with lagging links, so that enable and disable always
  // land inside some share.
  class wac_test_enable_first_event_whole extends wac_test;
    localparam int Rounds = 3;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 36;
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 2;
      env.detector.noise_per_layer = 6;
      traffic.stall_pct = 10;
      foreach (traffic.lag[link]) traffic.lag[link] = $urandom_range(24);
      min_events = Rounds;
    endfunction

    virtual task body();
      longint on_cycle[Rounds];
      longint off_cycle[Rounds];
      setup(0, 0);
      stream(env.cycle + 8);
      for (int round = 0; round < Rounds; round++) begin
        env.wait_cycles($urandom_range(3 * period, 2 * period));
        ctrl(CtrlEnable);
        on_cycle[round] = env.cycle;
        env.wait_cycles($urandom_range(6 * period, 5 * period));
        ctrl(0);
        off_cycle[round] = env.cycle;
      end
      env.drain();

      for (int round = 0; round < Rounds; round++) begin
        int first = -1;
        foreach (env.sent[i]) begin
          wac_rx_event rx_event = header_of(env.sent[i]);
          if (rx_event == null || env.sent[i].t0 < on_cycle[round] ||
              env.sent[i].t0 > off_cycle[round])
            continue;
          if (first < 0) begin
            first = i;
            check(env.sent[i].taken_after(on_cycle[round]),
                  $sformatf("round %0d: first event (tag 0x%02h) not whole on every link", round,
                            env.sent[i].ev.tag));
          end
        end
        check(first >= 0, $sformatf("round %0d: no event released", round));
        foreach (env.sent[i]) begin
          if (env.sent[i].t0 >= on_cycle[round] || env.sent[i].first_word() < 0) continue;
          if (round > 0 && env.sent[i].t0 <= off_cycle[round-1]) continue;
          check(header_of(env.sent[i]) == null,
                $sformatf("round %0d: tag 0x%02h from before enable released", round,
                          env.sent[i].ev.tag));
        end
      end
    endtask
  endclass

  // ==========================================================================
  // BANK SWITCH
  // ==========================================================================
  // Bank 0 has every module moved by a fixed phi offset, so an event framed
  // under the wrong bank shows up in every track beat.
  class wac_test_bank_switch_mid_event extends wac_test;
    localparam int PhiShift = 40;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 14;
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 3;
      env.detector.noise_per_layer = 4;
      env.detector.pt_min_gev = 4.0;
      traffic.stall_pct = 5;
      min_events = num_events;
      for (int layer = 0; layer < NumLayers; layer++)
        for (int module_id = 0; module_id < NumModules; module_id++)
          env.tables[0].set_phi_origin(layer, module_id,
                                       env.tables[0].phi_origin(layer, module_id) + PhiShift);
    endfunction

    virtual task body();
      bit [31:0] value;
      wac_sent_event same_cycle;
      longint        switch_start;

      setup();
      stream(env.cycle + 8, 6);

      // switch while event 3 is open, then write the bank it keeps
      env.wait_t0(env.sent[3]);
      env.wait_cycles(3);
      ctrl(CtrlEnable | CtrlSwitch);
      env.read(RegStatus, value);
      check(value[1] == active_bank, "STATUS.active_bank does not follow the switch");
      check(value[2], "STATUS.switch_pending clear with an event in flight on the old bank");
      env.write(RegTblSel, {23'd0, 1'b1, 4'd0, 4'(TblParam)});
      env.write(RegTblAddr, ParPairEnable);
      env.write(RegTblData, 32'h0, 1);
      env.read(RegTblAddr, value);
      check(value[9:0] == ParPairEnable + 1, "TBL_ADDR not advanced by a refused write");
      env.write(RegTblSel, {23'd0, 1'b0, 4'd0, 4'(TblParam)});
      env.write(RegTblAddr, ParPairEnable);
      env.write(RegTblData, 32'h0, 1);

      // old bank free once its last event is released
      env.wait_until(env.sent[3].t0 + Latency + 8);
      env.read(RegStatus, value);
      check(!value[2], "STATUS.switch_pending still set after the old bank drained");
      env.write(RegTblSel, {23'd0, 1'b1, 4'd0, 4'(TblParam)});
      env.write(RegTblAddr, ParPairEnable);
      env.write(RegTblData, env.tables[1].words[TblParam][ParPairEnable]);

      // switch in the t0 cycle of an event, which keeps the old bank
      switch_start = env.cycle + 24;
      traffic.stall_pct = 0;
      same_cycle = send_next(switch_start);
      traffic.stall_pct = 5;
      env.wait_until(switch_start - 2);
      ctrl(CtrlEnable | CtrlSwitch);
      check(same_cycle.t0 == switch_start, "stimulus: event did not start in the switch cycle");
      stream(switch_start + period, num_events - 7);
      env.drain();
      check_all_released(1);
    endtask
  endclass

  // ==========================================================================
  // RESET
  // ==========================================================================
  class wac_test_reset_mid_traffic extends wac_test;
    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 10;
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 3;
      env.detector.noise_per_layer = 8;
      traffic.stall_pct = 10;
      min_events = 6;  // events in flight at the reset are lost, six follow it
    endfunction

    virtual task body();
      wac_apb_op     id_read;
      wac_sent_event first_word;
      bit [31:0]     value;
      int            sent_before;

      setup();
      stream(env.cycle + 8);
      env.wait_t0(env.sent[6]);
      env.wait_cycles(20);

      // reset in mid-traffic, with a word and a read waiting at release
      #(0.3ns);
      vif.rst_ni = 0;
      env.in_reset = 1;
      env.tready_up = -1;
      env.pready_up = -1;
      foreach (env.links[link]) env.links[link].flush();
      env.apb.flush();
      env.rx.reset();
      env.restart_model();
      active_bank = 0;
      env.wait_cycles(3);
      sent_before = env.sent.size();
      first_word = env.send(blank_event(8'h80), env.cycle + 1, traffic);
      for (int link = 0; link < NumLinks; link++)
        first_word.ev.words[link].push_back(empty_word(8'h80, (link < NumHome) ? link : 0));
      foreach (first_word.shares[link]) begin
        first_word.shares[link].words = first_word.ev.words[link];
        first_word.shares[link].stall_pct = 0;
      end
      id_read = env.post(0, RegId);
      env.wait_cycles(3);
      #(0.5ns);
      vif.rst_ni = 1;
      env.reset_release = env.cycle;
      while (env.in_reset) env.tick();

      check(id_read.done && id_read.cycle == env.out_of_reset,
            $sformatf("APB access waiting at release completed in cycle %0d, out of reset in %0d",
                      id_read.cycle, env.out_of_reset));
      check(id_read.rdata == BlockId && !id_read.slverr, "ID read after reset wrong");
      check(first_word.shares[0].first_cycle == env.out_of_reset,
            "link word waiting at release not taken in the first cycle");
      while (!env.links_idle()) env.tick();
      env.read(RegStatus, value);
      check(value[1] == 0, "active bank not bank 0 after reset");
      check_counter(CntEvents, 0, "accepted events after reset");
      check_counter(CntDisabledDrop, NumLinks, "disabled drops after reset");

      // tables are unknown after reset, so load them again
      setup();
      stream(env.cycle + 8, 6);
      env.drain();
      check_all_released(sent_before + 1);
    endtask
  endclass

  // ==========================================================================
  // TRIGGER RECEIVER
  // ==========================================================================
  typedef enum int {
    LowAtSlot,
    LowBeforeSlot,
    LowAcrossNextSlot
  } ready_case_e;

  class wac_test_tready extends wac_test;
    ready_case_e ready_case;
    int          target = 5;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 10;
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 4;
      env.detector.noise_per_layer = 4;
      env.detector.pt_min_gev = 4.0;
      traffic.stall_pct = 5;
      min_events = num_events - 1;
    endfunction

    virtual task body();
      wac_sent_event record;
      wac_rx_event   rx_target, rx_next, rx_after;
      longint        slot;
      bit [31:0]     value;

      setup();
      stream(env.cycle + 8);
      record = env.sent[target];
      env.wait_t0(record);
      slot = record.t0 + Latency;
      case (ready_case)
        LowAtSlot:         env.rx.hold_low(slot, slot);
        LowBeforeSlot:     env.rx.hold_low(slot - 4, slot - 1);
        LowAcrossNextSlot: env.rx.hold_low(slot + 1, slot + period + 24);
      endcase
      env.drain();

      rx_target = header_of(record);
      rx_next   = header_of(env.sent[target+1]);
      rx_after  = header_of(env.sent[target+2]);
      check(rx_target != null, "target event has no header");
      case (ready_case)
        LowAtSlot: begin
          check(rx_target != null && !rx_target.taken_in_slot && rx_target.closed_lost(),
                "event with TREADY low at its slot not closed as lost");
          check(rx_next != null && rx_next.lost() == 1, "lost field of the next header is not 1");
          check_counter(CntLost, 1, "lost events");
        end
        LowBeforeSlot: begin
          check(rx_target != null && rx_target.taken_in_slot, "event lost with TREADY high at its slot");
          check(rx_next != null && rx_next.lost() == 0, "lost field set without a lost event");
          check_counter(CntLost, 0, "lost events");
        end
        LowAcrossNextSlot: begin
          check(rx_target != null && rx_target.taken_in_slot && !rx_target.closed_lost(),
                "held event not sent whole");
          check(rx_next == null, "event at a busy slot appeared on the output");
          check(rx_after != null && rx_after.lost() == 1, "lost field after the busy slot is not 1");
          check_counter(CntLost, 1, "lost events");
        end
      endcase
    endtask
  endclass

  // ==========================================================================
  // SECTOR BOUNDARIES
  // ==========================================================================
  // A physical track is named by its truth entry. A reported track belongs to
  // it when at least four of its hits are the truth clusters, compared by
  // sector, layer, module and strip, because a merged pair reports the
  // earlier of its two words.
  class wac_test_sectors extends wac_test;
    bit     crossing;          // one lowest-pT track per event crossing a boundary
    int     reported_twice;
    int     reported_never;
    int     crossing_tracks;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 16;
    endfunction

    virtual function void configure();
      env.detector.noise_per_layer = crossing ? 0 : 6;
      env.detector.both_charges = 1;
      traffic.stall_pct = 5;
      min_events = num_events;
    endfunction

    function bit same_cluster(bit [63:0] a, bit [63:0] b);
      int strip_a = int'(a[43:32]);
      int strip_b = int'(b[43:32]);
      return a[53:45] == b[53:45] && strip_a - strip_b <= 4 && strip_b - strip_a <= 4;
    endfunction

    // sector of a hit, seen from the sector whose result it is
    function int hit_sector(int sector, int link);
      if (link == LinkLeft) return sector - 1;
      if (link == LinkRight) return sector + 1;
      return sector;
    endfunction

    function bit is_truth(wac_track_info track, int sector, wac_truth truth);
      int same = 0;
      for (int layer = 0; layer < NumLayers; layer++) begin
        if (!track.has_hit[layer] || !truth.has_hit[layer]) continue;
        if (hit_sector(sector, track.link[layer]) == truth.sector_of_hit[layer] &&
            same_cluster(track.hit_word[layer], truth.word_of_hit[layer]))
          same++;
      end
      return same >= 4;
    endfunction

    function wac_event_words words_of(bit [63:0] words[8][$]);
      wac_event_words ev_words = new();
      foreach (words[link]) ev_words.words[link] = words[link];
      return ev_words;
    endfunction

    // a track whose hits 0 to 4 are home and hit 5 is in a neighbor
    function wac_gen_event crossing_event(bit [7:0] tag);
      for (int tries = 0; tries < 400; tries++) begin
        wac_gen_event ev = blank_event(tag);
        int   side = $urandom_range(1) ? 1 : -1;
        int   charge = $urandom_range(1) ? 1 : -1;
        real  edge_rad = 0.19635 - $urandom_range(1200) / 10000.0;
        bit   ok = 1;
        env.detector.add_track(ev, 3.0 + $urandom_range(20) / 100.0, charge, side * edge_rad,
                               ($urandom_range(100) - 50) * 1.0, 0.1);
        env.detector.finish_event(ev);
        if (ev.truth.size() != 1) continue;
        for (int layer = 0; layer < NumLayers; layer++) begin
          if (!ev.truth[0].has_hit[layer]) ok = 0;
          else if (ev.truth[0].sector_of_hit[layer] != ((layer == 5) ? side : 0)) ok = 0;
        end
        if (ok) return ev;
      end
      return null;
    endfunction

    function wac_gen_event boundary_event(bit [7:0] tag);
      wac_gen_event ev = blank_event(tag);
      int tracks = $urandom_range(4, 2);
      for (int i = 0; i < tracks; i++) begin
        int  side = $urandom_range(1) ? 1 : -1;
        real edge_rad = 0.19635 - $urandom_range(1200) / 10000.0;
        env.detector.add_track(ev, 3.0 + $urandom_range(1700) / 100.0, $urandom_range(1) ? 1 : -1,
                               side * edge_rad, ($urandom_range(200) - 100) * 1.0,
                               ($urandom_range(100) - 50) / 100.0);
      end
      env.detector.finish_event(ev);
      return ev;
    endfunction

    virtual task body();
      setup();
      for (int i = 0; i < num_events; i++) begin
        wac_gen_event ev = crossing ? crossing_event(next_tag) : boundary_event(next_tag);
        if (ev == null) begin
          fail("no crossing track found by the placement search");
          return;
        end
        void'(send_next(env.cycle + 8 + i * period, ev));
      end
      env.drain();
      check_all_released(1);

      for (int i = 1; i < env.sent.size(); i++) begin
        wac_gen_event ev = env.sent[i].ev;
        wac_result    result[3];
        wac_rx_event  rx_event = header_of(env.sent[i]);
        for (int side = 0; side < 3; side++) result[side] = new();
        env.model.run_event(active_bank, words_of(ev.left_words), result[0]);
        env.model.run_event(active_bank, words_of(ev.words), result[1]);
        env.model.run_event(active_bank, words_of(ev.right_words), result[2]);

        // the static run of this sector must agree with the output
        if (rx_event != null) begin
          bit same = rx_event.beats.size() == result[1].tracks.size() ||
                     (result[1].tracks.size() == 0 && rx_event.beats.size() == 1);
          foreach (result[1].tracks[k])
            if (k >= rx_event.beats.size() || rx_event.beats[k] != result[1].tracks[k].beat) same = 0;
          check(same, $sformatf("tag 0x%02h: static run of this sector differs from the output",
                                ev.tag));
        end

        foreach (ev.truth[t]) begin
          int sectors = 0;
          for (int side = 0; side < 3; side++) begin
            bit seen = 0;
            foreach (result[side].tracks[k])
              if (is_truth(result[side].tracks[k], side - 1, ev.truth[t])) seen = 1;
            sectors += int'(seen);
          end
          if (sectors > 1) begin
            reported_twice++;
            fail($sformatf("tag 0x%02h: truth track %0d (pT %0.2f) reported by %0d sectors", ev.tag,
                           t, ev.truth[t].pt_gev, sectors));
          end
          if (crossing) begin
            crossing_tracks++;
            if (sectors == 0) begin
              reported_never++;
              fail($sformatf("tag 0x%02h: crossing track (pT %0.2f) reported by no sector", ev.tag,
                             ev.truth[t].pt_gev));
            end
          end
        end
      end
      $display("INFO %s: %0d tracks reported by two sectors, %0d crossing tracks lost of %0d", name,
               reported_twice, reported_never, crossing_tracks);
    endtask
  endclass

  // ==========================================================================
  // EFFICIENCY
  // ==========================================================================
  class wac_test_efficiency_smoke extends wac_test;
    localparam real MinEfficiency = 0.98;
    localparam int  Phi0Window = 400;   // phi units between truth and reported phi0

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 300;
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 1;
      env.detector.pt_min_gev = 3.0;
      env.detector.pt_max_gev = 50.0;
      env.detector.noise_per_layer = 2;
      env.detector.both_charges = 1;
      foreach (env.detector.ineff[layer]) env.detector.ineff[layer] = 0;
      traffic.stall_pct = 5;
      min_events = num_events;
    endfunction

    virtual task body();
      int tracks = 0;
      int found = 0;
      real efficiency;
      setup();
      stream(env.cycle + 8);
      env.drain();
      check_all_released(1);

      for (int i = 1; i < env.sent.size(); i++) begin
        wac_rx_event rx_event = header_of(env.sent[i]);
        foreach (env.sent[i].ev.truth[t]) begin
          wac_truth truth = env.sent[i].ev.truth[t];
          int expected = 32768 + int'(truth.phi0_rad * PhiUnitsPerRad);
          bit all_layers = 1;
          bit hit = 0;
          foreach (truth.has_hit[layer]) if (!truth.has_hit[layer] || truth.sector_of_hit[layer] != 0)
            all_layers = 0;
          if (!all_layers || truth.pt_gev <= 3.0) continue;
          tracks++;
          if (rx_event != null) begin
            foreach (rx_event.beats[k]) begin
              int phi0 = int'($signed(rx_event.beats[k][105:88]));
              if (rx_event.beats[k][127:124] == BeatTrack && phi0 - expected <= Phi0Window &&
                  expected - phi0 <= Phi0Window)
                hit = 1;
            end
          end
          found += int'(hit);
        end
      end
      efficiency = (tracks > 0) ? real'(found) / tracks : 0.0;
      $display("INFO %s: efficiency %0.2f%% (%0d of %0d tracks)", name, 100.0 * efficiency, found,
               tracks);
      check(tracks >= num_events / 2, "stimulus: too few tracks with all layers in this sector");
      check(efficiency >= MinEfficiency, $sformatf("efficiency %0.2f%% below %0.1f%%",
                                                   100.0 * efficiency, 100.0 * MinEfficiency));
    endtask
  endclass

  // ==========================================================================
  // TEST LIST
  // ==========================================================================
  function automatic wac_test wac_make_test(string name, virtual wac_tb_if vif, int unsigned seed);
    wac_test_layer_edit edit;
    wac_test_tready     ready;
    wac_test_sectors    sectors;
    case (name)
      "smoke_single_track": begin
        wac_test_smoke_single_track test = new(name, vif, seed);
        return test;
      end
      "many_tracks_noise": begin
        wac_test_many_tracks_noise test = new(name, vif, seed);
        return test;
      end
      "edge_min_equals_max": begin
        wac_test_edge_min_equals_max test = new(name, vif, seed);
        return test;
      end
      "two_hits_one_layer": begin
        edit = new(name, vif, seed);
        edit.extra_hits = 1;
        edit.expect_full = 1;
        return edit;
      end
      "window_straddle": begin
        edit = new(name, vif, seed);
        edit.wide = 1;
        edit.expect_full = 1;
        return edit;
      end
      "crowded_bin": begin
        edit = new(name, vif, seed);
        edit.extra_hits = 3;
        edit.below = 24;
        return edit;
      end
      "caps_overflow_then_clean": begin
        wac_test_caps_overflow_then_clean test = new(name, vif, seed);
        return test;
      end
      "back_to_back_caps": begin
        wac_test_back_to_back_caps test = new(name, vif, seed);
        return test;
      end
      "lagging_links_two_open": begin
        wac_test_lagging_links_two_open test = new(name, vif, seed);
        return test;
      end
      "full_overlap_lists": begin
        wac_test_full_overlap_lists test = new(name, vif, seed);
        return test;
      end
      "stalls_at_event_start": begin
        wac_test_stalls_at_event_start test = new(name, vif, seed);
        return test;
      end
      "early_event": begin
        wac_test_early_event test = new(name, vif, seed);
        return test;
      end
      "enable_disable_mid_event": begin
        wac_test_enable_disable_mid_event test = new(name, vif, seed);
        return test;
      end
      "enable_first_event_whole": begin
        wac_test_enable_first_event_whole test = new(name, vif, seed);
        return test;
      end
      "bank_switch_mid_event": begin
        wac_test_bank_switch_mid_event test = new(name, vif, seed);
        return test;
      end
      "reset_mid_traffic": begin
        wac_test_reset_mid_traffic test = new(name, vif, seed);
        return test;
      end
      "tready_low_at_slot", "tready_low_before_slot", "tready_low_across_next_slot": begin
        ready = new(name, vif, seed);
        ready.ready_case = (name == "tready_low_at_slot") ? LowAtSlot :
                           (name == "tready_low_before_slot") ? LowBeforeSlot : LowAcrossNextSlot;
        return ready;
      end
      "lowest_pt_crosses_neighbor", "no_track_in_two_sectors": begin
        sectors = new(name, vif, seed);
        sectors.crossing = (name == "lowest_pt_crosses_neighbor");
        return sectors;
      end
      "efficiency_smoke": begin
        wac_test_efficiency_smoke test = new(name, vif, seed);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
