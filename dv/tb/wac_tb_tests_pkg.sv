package wac_tb_tests_pkg;
  import wac_pkg::*;
  import wac_model_pkg::*;
  import wac_detector_pkg::*;
  import wac_tb_pkg::*;

  localparam real PhiUnitsPerRad = 65536.0;
  localparam int  FlagBitLateCand = 0;    // header flag bits, counted from bit 24
  localparam int  FlagBitSelCut   = 1;
  localparam int  FlagBitKeptCut  = 2;
  localparam int  FlagBitRzDrop   = 3;
  localparam int  FlagBitXsecDrop = 4;
  localparam int  FlagBitThirdHit = 7;
  localparam int  FlagBitSeedCut  = 9;
  localparam int  FlagBitNoTlast  = 10;
  localparam int  FlagBitOverrun  = 11;
  localparam int  FlagBitEarly    = 12;
  localparam int  FlagBitLateWord = 14;
  localparam int  FlagBitTrunc0   = 16;

  // The model's flags start at header bit 18, below the disk flags.
  function automatic bit [21:0] header_flags(model_flags_t flags);
    return 22'(flags >> (24 - HeaderFlagsLsb));
  endfunction

  localparam bit [31:0] IdValue = 32'h5741_0108;  // block 0x5741, version 1.0.8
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
    longint           switch_cycles[$];  // completion of every CTRL.switch write since reset
    longint           last_start = -1;
    wac_table_set     left_tables;   // sector -1, loaded by load_neighbors
    wac_table_set     right_tables;  // sector +1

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
      if (!env.in_reset) env.check_counters();
      finish();
    endtask

    // ------------------------------------------------------------------------
    // SETUP
    // ------------------------------------------------------------------------
    // Both banks are loaded, the block switches to bank 1 and is enabled.
    // An empty event of tag 0xff goes ahead of the enable, so every test
    // keeps it as its first sent event, and it is framed but never released.
    task setup(bit readback = 0, bit enable = 1);
      env.load_bank(0, env.tables[0], readback);
      env.load_bank(1, env.tables[1], readback);
      ctrl(CtrlSwitch);
      if (enable) begin
        void'(env.send_empty(8'hff, env.cycle + 2));
        env.wait_cycles(EventPeriod);
        ctrl(CtrlEnable);
      end
    endtask

    task ctrl(bit [31:0] value);
      wac_apb_op op = env.post(1, RegCtrl, value);
      env.wait_op(op);
      if (op.slverr) fail($sformatf("CTRL write 0x%08h: PSLVERR", value));
      if (value[1]) begin
        active_bank = ~active_bank;
        switch_cycles.push_back(op.cycle);
      end
    endtask

    // Bank an event was framed under: a switch counts for t0 after its access.
    function bit bank_of(wac_sent_event record);
      bit bank = 0;
      foreach (switch_cycles[i]) if (switch_cycles[i] < record.t0) bank = ~bank;
      return bank;
    endfunction

    // Parameter words of the inactive bank, written once no event in flight
    // uses it, then a switch to that bank.
    task retune(int index[$], bit [31:0] value[$]);
      bit [31:0] status;
      bit        bank = ~active_bank;
      do env.read(RegStatus, status); while (status[2]);
      foreach (index[i]) begin
        bit [31:0] word[$];
        word.push_back(value[i]);
        env.write_table(bank, TblParam, index[i], word);
      end
      ctrl(CtrlEnable | CtrlSwitch);
    endtask

    function wac_sent_event send_next(longint start, wac_gen_event ev = null);
      if (ev == null) ev = env.new_event(next_tag);
      next_tag++;
      if (start > last_start) last_start = start;
      return env.send(ev, start, traffic);
    endfunction

    // earliest start one period after the latest event sent
    function longint spaced(longint earliest);
      if (last_start >= 0 && earliest < last_start + period) return last_start + period;
      return earliest;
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

    function wac_gen_event retag(wac_gen_event ev, bit [7:0] tag);
      wac_gen_event twin = blank_event(tag);
      twin.words = ev.words;
      twin.truth = ev.truth;
      foreach (twin.words[link]) foreach (twin.words[link][i]) twin.words[link][i][63:56] = tag;
      return twin;
    endfunction

    // one hit per home layer and nothing on the neighbor links
    function bit single_track_points(wac_gen_event ev, wac_table_set set, output int lead[6],
                                     output int trail[6], output int z_lo[6], output int z_hi[6]);
      for (int layer = 0; layer < NumLayers; layer++) begin
        int l[$], t[$], low[$], high[$], which[$];
        set.share_points(ev.words[layer], layer, l, t, low, high, which);
        if (l.size() != 1) return 0;
        lead[layer]  = l[0];
        trail[layer] = t[0];
        z_lo[layer]  = low[0];
        z_hi[layer]  = high[0];
      end
      for (int link = NumHome; link < NumLinks; link++)
        foreach (ev.words[link][i]) if (!ev.words[link][i][55]) return 0;
      return 1;
    endfunction

    // Sectors -1 and +1 run through the model with their own tables, which
    // the run script writes below the table folder. A swapped or stale folder
    // is caught by comparing their geometry with the detector model and each
    // table 7 with the origins of the sector on that side.
    function void load_neighbors();
      string        dir;
      string        reason;
      wac_table_set home = env.tables[0];
      left_tables  = new();
      right_tables = new();
      if (!$value$plusargs("TABLES=%s", dir)) dir = "build/tables";
      if (!left_tables.load({dir, "/sector_m1"}, reason) ||
          !right_tables.load({dir, "/sector_p1"}, reason)) begin
        fail(reason);
        return;
      end

      for (int index = 0; index < GeomWords; index++) begin
        if (left_tables.words[TblGeom][index] != env.detector.geom_word(-1, index) ||
            right_tables.words[TblGeom][index] != env.detector.geom_word(1, index)) begin
          fail($sformatf("stimulus: neighbor geometry word %0d differs from the detector model",
                         index));
          return;
        end
      end

      for (int layer = 0; layer < NumLayers; layer++) begin
        for (int module_id = 0; module_id < NumModules; module_id++) begin
          int origin = home.phi_origin(layer, module_id);
          if (home.neighbor_origin(0, layer, module_id) != left_tables.phi_origin(layer, module_id) ||
              home.neighbor_origin(1, layer, module_id) != right_tables.phi_origin(layer, module_id) ||
              left_tables.neighbor_origin(1, layer, module_id) != origin ||
              right_tables.neighbor_origin(0, layer, module_id) != origin) begin
            fail($sformatf("stimulus: neighbor origins of layer %0d module %0d disagree", layer,
                           module_id));
            return;
          end
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // CHECKS
    // ------------------------------------------------------------------------
    function wac_rx_event header_of(wac_sent_event record);
      if (record.t0 < 0) return null;
      return env.rx.find(record.ev.tag, record.t0);
    endfunction

    // Every header at its t0 + 384, and every event closed as its slot
    // requires. A tag can recur within a test, so a header belongs to the
    // event of its tag whose t0 + 384 is its cycle, and otherwise to the
    // latest one before it.
    function void check_releases();
      foreach (env.rx.events[i]) begin
        wac_rx_event   rx_event = env.rx.events[i];
        wac_sent_event record = null;
        foreach (env.sent[j]) begin
          if (env.sent[j].ev.tag != rx_event.tag() || env.sent[j].t0 < 0 ||
              env.sent[j].t0 >= rx_event.present_cycle)
            continue;
          if (env.sent[j].t0 + Latency == rx_event.present_cycle) begin
            record = env.sent[j];
            break;
          end
          if (record == null || env.sent[j].t0 > record.t0) record = env.sent[j];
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

    function int track_count(wac_rx_event rx_event);
      int count = 0;
      if (rx_event == null) return 0;
      foreach (rx_event.beats[k]) count += int'(is_track(rx_event.beats[k]));
      return count;
    endfunction

    task read_counter_value(int index, output int value);
      bit [31:0] word;
      env.read_counter(index, word);
      value = int'(word);
    endtask

    // Classes, output order and class counts of one event by the selection
    // rules, with the limits of the bank it was framed under.
    function void check_selection(wac_rx_event rx_event, wac_table_set set);
      int per_class[NumClasses] = '{default: 0};
      int prev_rank = -1;
      int prev_magnitude = -1;
      int expected_tracks = 0;
      bit over = 0;
      string where;
      if (rx_event == null || !rx_event.taken_in_slot || rx_event.last_cycle < 0) return;
      where = $sformatf("tag 0x%02h", rx_event.tag());
      foreach (rx_event.beats[k]) begin
        bit [127:0] beat = rx_event.beats[k];
        int rho, cls, rank, magnitude;
        if (!is_track(beat)) continue;
        rho = beat_rho(beat);
        magnitude = (rho < 0) ? -rho : rho;
        cls = beat_cls(beat);
        if (set.class_of(rho) != cls)
          fail($sformatf("%s track %0d: class %0d, the limits give %0d for rho %0d", where, k, cls,
                         set.class_of(rho), rho));
        rank = 2 * (3 - cls % 4) + cls / 4;
        if (rank < prev_rank || (rank == prev_rank && magnitude < prev_magnitude))
          fail($sformatf("%s track %0d: class %0d |rho| %0d out of order", where, k, cls, magnitude));
        prev_rank = rank;
        prev_magnitude = magnitude;
        per_class[cls]++;
      end
      for (int cls = 0; cls < NumClasses; cls++) begin
        int shown = (rx_event.class_count(cls) > 8) ? 8 : rx_event.class_count(cls);
        if (per_class[cls] != shown)
          fail($sformatf("%s: %0d tracks of class %0d for a class count of %0d", where,
                         per_class[cls], cls, rx_event.class_count(cls)));
        expected_tracks += shown;
        over |= rx_event.class_count(cls) > 8;
      end
      if (rx_event.ntracks() != expected_tracks)
        fail($sformatf("%s: ntracks %0d, class counts give %0d", where, rx_event.ntracks(),
                       expected_tracks));
      if (rx_event.flags()[FlagBitSelCut] != over)
        fail($sformatf("%s: sel_cut %0b with class counts over eight %0b", where,
                       rx_event.flags()[FlagBitSelCut], over));
    endfunction

    // smallest distance from an event's last r-z output to its fit start
    function void check_rz_fit_margin();
      $display("INFO %s: smallest margin from the last r-z output to S_FIT %0d cycles over %0d events",
               name, vif.rz_fit_margin, vif.rz_fit_events);
      check(vif.rz_fit_events > 0, "no event with an r-z output reached its fit start");
      check(vif.rz_fit_margin >= 0,
            $sformatf("an r-z output came %0d cycles after its event's fit start", -vif.rz_fit_margin));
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
      check(value == IdValue, $sformatf("ID reads 0x%08h", value));
      env.read(12'h0fc, value, 1);
      check(value == 0, "unmapped address does not read zero");
      setup(1);
      // STATUS.armed changes three edges after the enabling access.
      env.wait_cycles(1);
      env.read(RegStatus, value);
      check(value[0] == 1 && value[1] == 1, $sformatf("STATUS 0x%08h after enable", value));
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
                               (draw(200) - 100) / 1000.0, 0.0, 0.2);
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
      // phi0 is the fitted value, so the lane and the mask identify the track
      if (rx_found != null) begin
        bit ok = 0;
        foreach (rx_found.beats[k]) begin
          if (rx_found.beats[k][127:124] == BeatTrack && rx_found.beats[k][35:30] == 6'h3f &&
              rx_found.beats[k][26:22] == lane)
            ok = 1;
        end
        check(ok, $sformatf("track on min = max not reported in lane %0d", lane));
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
                             (draw(200) - 100) / 1000.0, 0.0, 0.3);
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

  // With back_end set, the clean events carry four tracks each, and every
  // track of the home sector must come out with both views fitted.
  class wac_test_caps_overflow_then_clean extends wac_test;
    localparam int OverLayer = 2;
    localparam int OverWords = 72;
    localparam bit [21:0] CapFlags = 22'h3ffe47;  // framing, caps, budgets, late candidates and the kept and class cuts
    localparam int Phi0Window = 400;  // phi units between truth and fitted phi0
    localparam real CotWindow = 0.1;
    localparam real Z0WindowMm = 48.0;

    bit back_end;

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

      env.detector.num_tracks = back_end ? 4 : 1;
      env.detector.noise_per_layer = 0;
      env.detector.pt_min_gev = 5.0;
      env.detector.pt_max_gev = 20.0;
      if (back_end) env.detector.phi0_margin_rad = -0.07;
      stream(over.start + 2 * period, 4);
      env.drain();

      check_all_released(1);
      rx_event = header_of(over);
      if (rx_event != null) begin
        check(rx_event.flags()[FlagBitTrunc0+OverLayer], "trunc not set for the layer over the cap");
        check(rx_event.flags()[FlagBitSeedCut], "seed_cut not set at the caps");
        // At the caps most seed pairs have no cot(theta) point and are not
        // offered, and the seeds taken reach r-z.
        if (back_end) begin
          int no_cot;
          read_counter_value(CntSeedNoCot, no_cot);
          check(rx_event.ntracks() > 0 || rx_event.flags()[FlagBitRzDrop] || no_cot > 0,
                "event at the caps: no track, no r-z drop and no seed without a cot(theta) point");
          check_selection(rx_event, env.tables[active_bank]);
        end
      end
      for (int i = 2; i < env.sent.size(); i++) begin
        rx_event = header_of(env.sent[i]);
        if (rx_event == null) continue;
        check((rx_event.flags() & CapFlags) == 0,
              $sformatf("clean event tag 0x%02h has flags 0x%06h", rx_event.tag(), rx_event.flags()));
        if (back_end) begin
          check_clean_tracks(env.sent[i], rx_event);
          check_selection(rx_event, env.tables[active_bank]);
        end
        // a track whose layer-5 hit is in a neighbor belongs to that sector
        else if (env.sent[i].ev.truth.size() == 1 && env.sent[i].ev.truth[0].has_hit[5]
            && env.sent[i].ev.truth[0].sector_of_hit[5] == 0)
          check(rx_event.ntracks() > 0, $sformatf("clean event tag 0x%02h without its track",
                                                  rx_event.tag()));
      end
      check_counter(CntClusterTrunc, words_over, "cluster truncation");
    endtask

    // Every truth track with six home hits must be reported with its phi0,
    // charge, cot(theta) and z0.
    function void check_clean_tracks(wac_sent_event record, wac_rx_event rx_event);
      foreach (record.ev.truth[t]) begin
        wac_truth truth = record.ev.truth[t];
        int  phi0 = 32768 + int'(truth.phi0_rad * PhiUnitsPerRad);
        bit  home = 1;
        bit  seen = 0;
        foreach (truth.has_hit[layer])
          if (!truth.has_hit[layer] || truth.sector_of_hit[layer] != 0) home = 0;
        if (!home) continue;
        foreach (rx_event.beats[k]) begin
          bit [127:0] beat = rx_event.beats[k];
          real cot = beat_cot(beat) / 65536.0;
          real z0 = beat_z0(beat) / 64.0;
          if (!is_track(beat) || beat_phi0(beat) - phi0 > Phi0Window || phi0 - beat_phi0(beat) > Phi0Window)
            continue;
          if ((beat_rho(beat) < 0) != (truth.charge > 0)) continue;
          if (cot - truth.cot_theta > CotWindow || truth.cot_theta - cot > CotWindow) continue;
          if (z0 - truth.z0_mm > Z0WindowMm || truth.z0_mm - z0 > Z0WindowMm) continue;
          seen = 1;
        end
        check(seen, $sformatf("clean event tag 0x%02h: track pT %0.2f phi0 %0d cot %0.3f z0 %0.1f not reported",
                              rx_event.tag(), truth.pt_gev, phi0, truth.cot_theta, truth.z0_mm));
      end
    endfunction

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
      check_rz_fit_margin();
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
  // The block is disabled four cycles after the t0 of event 5 and enabled
  // three cycles after that of event 9. Events 6 to 9 open while disabled and
  // are never released, and event 10 is the first event, whole. STATUS.armed
  // follows each change three edges after its access.
  class wac_test_enable_disable_mid_event extends wac_test;
    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 16;
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 2;
      env.detector.noise_per_layer = 6;
      traffic.stall_pct = 10;
      min_events = 11;
    endfunction

    // An access posted in the cycle of the change completes two edges after it.
    task check_armed(bit old_value, string what);
      bit [31:0] value;
      env.read(RegStatus, value);
      check(value[0] == old_value, $sformatf("STATUS.armed %0b two edges after %s", value[0], what));
      env.read(RegStatus, value);
      check(value[0] == !old_value, $sformatf("STATUS.armed %0b four edges after %s", value[0], what));
    endtask

    virtual task body();
      longint off_cycle, on_cycle;
      int     first_after = -1;

      setup();
      stream(env.cycle + 8);
      env.wait_t0(env.sent[5]);
      env.wait_cycles(4);
      ctrl(0);
      off_cycle = env.cycle;
      check_armed(1, "the disable");
      env.wait_t0(env.sent[9]);
      env.wait_cycles(3);
      ctrl(CtrlEnable);
      on_cycle = env.cycle;
      check_armed(0, "the enable");
      env.drain();

      for (int i = 1; i < env.sent.size(); i++) begin
        wac_rx_event rx_event = header_of(env.sent[i]);
        if (env.sent[i].t0 <= off_cycle) begin
          check(rx_event != null, $sformatf("tag 0x%02h framed before disable not released",
                                            env.sent[i].ev.tag));
        end else if (env.sent[i].t0 <= on_cycle) begin
          check(rx_event == null, $sformatf("tag 0x%02h released while disabled", env.sent[i].ev.tag));
        end else begin
          if (first_after < 0) begin
            first_after = i;
            check(env.sent[i].taken_after(on_cycle),
                  $sformatf("first event after enable (tag 0x%02h) not whole", env.sent[i].ev.tag));
          end
          check(rx_event != null && rx_event.taken_in_slot,
                $sformatf("tag 0x%02h after the enable not released", env.sent[i].ev.tag));
        end
      end
      check(first_after == 10, $sformatf("first event after the enable is event %0d, expected 10",
                                         first_after));
      check_counter(CntEarly, 0, "early events");
      check_counter(CntLost, 0, "lost events");
    endtask
  endclass

  // Continuous traffic with lagging links, so that enable and disable always
  // land inside some share. In every round each event that opens after the
  // enable and up to the disable is released, the first one whole, and no
  // event that opened while disabled is.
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
        int count = 0;
        foreach (env.sent[i]) begin
          wac_rx_event rx_event = header_of(env.sent[i]);
          if (env.sent[i].t0 <= on_cycle[round] || env.sent[i].t0 > off_cycle[round]) continue;
          count++;
          check(rx_event != null && rx_event.taken_in_slot,
                $sformatf("round %0d: tag 0x%02h opened while enabled not released", round,
                          env.sent[i].ev.tag));
          if (first < 0) begin
            first = i;
            check(env.sent[i].taken_after(on_cycle[round]),
                  $sformatf("round %0d: first event (tag 0x%02h) not whole on every link", round,
                            env.sent[i].ev.tag));
          end
        end
        check(count >= 4, $sformatf("stimulus: round %0d opened %0d events while enabled", round,
                                    count));
        foreach (env.sent[i]) begin
          if (env.sent[i].t0 > on_cycle[round] || env.sent[i].first_word() < 0) continue;
          if (round > 0 && env.sent[i].t0 <= off_cycle[round-1]) continue;
          check(header_of(env.sent[i]) == null,
                $sformatf("round %0d: tag 0x%02h from before enable released", round,
                          env.sent[i].ev.tag));
        end
      end
      check_counter(CntEarly, 0, "early events");
      check_counter(CntLost, 0, "lost events");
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
      env.assert_reset();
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
      env.release_reset();
      check(env.reset_link_offers > 0 && env.reset_apb_offers > 0,
            $sformatf("stimulus: %0d link words and %0d APB access cycles presented in reset",
                      env.reset_link_offers, env.reset_apb_offers));

      check(id_read.done && id_read.cycle == env.out_of_reset,
            $sformatf("APB access waiting at release completed in cycle %0d, out of reset in %0d",
                      id_read.cycle, env.out_of_reset));
      check(id_read.rdata == IdValue && !id_read.slverr, "ID read after reset wrong");
      check(first_word.shares[0].first_cycle == env.out_of_reset,
            "link word waiting at release not taken in the first cycle");
      while (!env.links_idle()) env.tick();
      env.read(RegStatus, value);
      check(value[1] == 0, "active bank not bank 0 after reset");
      check_counter(CntEvents, 0, "accepted events after reset");
      check_counter(CntDisabledDrop, NumBarrelLinks, "disabled drops after reset");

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
  // A physical track is named by its truth entry. A track of a neighbor's
  // model run belongs to it when at least four of its hits are the truth
  // clusters, compared by sector, layer, module and strip, because a merged
  // pair reports the earlier of its two words. A beat of this sector's output
  // belongs to it when its fitted values match the truth.
  class wac_test_sectors extends wac_test;
    localparam int  Phi0Window = 400;  // phi units between truth and fitted phi0
    localparam real CotWindow = 0.1;
    localparam real Z0WindowMm = 48.0;

    bit           crossing;       // one lowest-pT track per event crossing a boundary
    real          noise_levels[$];  // num_events events at each mean, in turn
    int           reported_twice;
    int           reported_never;
    int           crossing_tracks;
    int           reported_here;  // truth tracks matched by an output beat
    int           unmatched;      // truth tracks of this sector's model run in no output beat

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 16;
    endfunction

    // The first block keeps the noise its seeds were chosen at, and the noise
    // points of the efficiency tests follow.
    function void default_levels();
      if (noise_levels.size() == 0) noise_levels = '{crossing ? 0.0 : 6.0, 3.0, 8.0};
    endfunction

    // The crossing tracks sit at the lowest selector threshold, so the lowest
    // limits are opened and ownership alone decides which sector reports them.
    virtual function void configure();
      default_levels();
      env.detector.noise_per_layer = noise_levels[0];
      env.detector.both_charges = 1;
      traffic.stall_pct = 5;
      min_events = num_events * noise_levels.size();
      load_neighbors();
      foreach (env.tables[bank])
        for (int side = 0; side < 2; side++) env.tables[bank].set_pt_limit(side, 0, 32'h3ffff);
      for (int side = 0; side < 2; side++) begin
        left_tables.set_pt_limit(side, 0, 32'h3ffff);
        right_tables.set_pt_limit(side, 0, 32'h3ffff);
      end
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

    // Track beats of this sector's output that match a truth track in phi0,
    // charge, cot(theta) and z0. A beat carries no hit words, so the fitted
    // values stand in for them.
    function int output_reports(wac_rx_event rx_event, wac_truth truth);
      int phi0 = PhiCentre + int'(truth.phi0_rad * PhiUnitsPerRad);
      int count = 0;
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
        count++;
      end
      return count;
    endfunction

    // pair and hit sectors of every model track that holds the truth track,
    // and the sector of each truth hit
    function void show_reports(wac_gen_event ev, wac_result result[3], int t);
      string hits = "";
      foreach (ev.truth[t].sector_of_hit[layer])
        hits = {hits, ev.truth[t].has_hit[layer] ?
                      $sformatf(" %0d", ev.truth[t].sector_of_hit[layer]) : " -"};
      $display("INFO %s: tag 0x%02h truth track %0d, pT %0.2f q %0d z0 %0.1f cot %0.3f, hit sectors%s",
               name, ev.tag, t, ev.truth[t].pt_gev, ev.truth[t].charge, ev.truth[t].z0_mm,
               ev.truth[t].cot_theta, hits);
      for (int side = 0; side < 3; side++) begin
        foreach (result[side].tracks[k]) begin
          wac_track_info track = result[side].tracks[k];
          string         text = "";
          if (!is_truth(track, side - 1, ev.truth[t])) continue;
          foreach (track.has_hit[layer]) begin
            int  sector = hit_sector(side - 1, track.link[layer]);
            bit  own = ev.truth[t].has_hit[layer] && sector == ev.truth[t].sector_of_hit[layer] &&
                       same_cluster(track.hit_word[layer], ev.truth[t].word_of_hit[layer]);
            text = {text, !track.has_hit[layer] ? " -" : $sformatf(own ? " %0d" : " %0dn", sector)};
          end
          $display("INFO %s: tag 0x%02h sector %0d reports it with P%0d, hit sectors%s (n for a hit not the track's)",
                   name, ev.tag, side - 1, track.pair, text);
        end
      end
    endfunction

    function wac_event_words words_of(bit [63:0] words[NumLinks][$]);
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
                               (draw(100) - 50) * 1.0, 0.1);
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
                               side * edge_rad, (draw(200) - 100) * 1.0,
                               (draw(100) - 50) / 100.0);
      end
      env.detector.finish_event(ev);
      return ev;
    endfunction

    virtual task body();
      int block_of[int];  // by tag
      int block_twice[$];
      int block_lost[$];
      int block_tracks[$];
      if (failure != "") return;
      setup();
      foreach (noise_levels[block]) begin
        env.detector.noise_per_layer = noise_levels[block];
        for (int i = 0; i < num_events; i++) begin
          int           position = block * num_events + i;
          wac_gen_event ev = crossing ? crossing_event(next_tag) : boundary_event(next_tag);
          if (ev == null) begin
            fail("no crossing track found by the placement search");
            return;
          end
          block_of[ev.tag] = block;
          void'(send_next(env.cycle + 8 + position * period, ev));
        end
        block_twice.push_back(0);
        block_lost.push_back(0);
        block_tracks.push_back(0);
      end
      env.drain();
      check_all_released(1);

      for (int i = 1; i < env.sent.size(); i++) begin
        wac_gen_event ev = env.sent[i].ev;
        wac_result    result[3];
        wac_rx_event  rx_event = header_of(env.sent[i]);
        int           block = block_of[ev.tag];
        result[0] = env.probe(left_tables, ev.left_words);
        result[1] = new();
        env.model.run_event(active_bank, words_of(ev.words), result[1]);
        result[2] = env.probe(right_tables, ev.right_words);

        // the static run of this sector must agree with the output
        if (rx_event != null) begin
          bit same = rx_event.beats.size() == result[1].tracks.size() ||
                     (result[1].tracks.size() == 0 && rx_event.beats.size() == 1);
          foreach (result[1].tracks[k])
            if (k >= rx_event.beats.size() || rx_event.beats[k] != result[1].tracks[k].beat) same = 0;
          check(same, $sformatf("tag 0x%02h: static run of this sector differs from the output",
                                ev.tag));
        end

        // this sector from the output, the neighbors from their model runs
        foreach (ev.truth[t]) begin
          bit here = output_reports(rx_event, ev.truth[t]) > 0;
          int sectors = int'(here);
          reported_here += int'(here);
          block_tracks[block]++;
          for (int side = 0; side < 3; side++) begin
            bit seen = 0;
            foreach (result[side].tracks[k])
              if (is_truth(result[side].tracks[k], side - 1, ev.truth[t])) seen = 1;
            if (side != 1) sectors += int'(seen);
            else if (seen && !here) begin
              unmatched++;
              $display("INFO %s: tag 0x%02h: truth track %0d (pT %0.2f) is in the model run of this sector and matches no output beat",
                       name, ev.tag, t, ev.truth[t].pt_gev);
            end
          end
          if (sectors > 1) begin
            reported_twice++;
            block_twice[block]++;
            show_reports(ev, result, t);
            fail($sformatf("tag 0x%02h: truth track %0d (pT %0.2f) reported by %0d sectors", ev.tag,
                           t, ev.truth[t].pt_gev, sectors));
          end
          if (crossing) begin
            crossing_tracks++;
            if (sectors == 0) begin
              reported_never++;
              block_lost[block]++;
              fail($sformatf("tag 0x%02h: crossing track (pT %0.2f) reported by no sector", ev.tag,
                             ev.truth[t].pt_gev));
            end
          end
        end
      end
      foreach (noise_levels[block])
        $display("INFO %s: noise %0.1f per layer, %0d truth tracks, %0d reported by two sectors, %0d crossing tracks lost",
                 name, noise_levels[block], block_tracks[block], block_twice[block],
                 block_lost[block]);
      $display("INFO %s: %0d tracks reported by two sectors, %0d crossing tracks lost of %0d", name,
               reported_twice, reported_never, crossing_tracks);
      $display("INFO %s: %0d truth tracks matched by an output beat, %0d in the model run of this sector and in no output beat",
               name, reported_here, unmatched);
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
  // R-Z
  // ==========================================================================
  // Only P0 runs. The layer-4 module of the track is moved in z: in bank 0
  // the hit's edge lands on min = max of the only r-z lane it leaves live,
  // and in bank 1 one unit further, where r-z drops the layer-4 hit. The
  // placement keeps the moved hit inside the layer's z window at r-phi entry,
  // so that r-phi takes it and the drop happens in r-z.
  class wac_test_rz_edge_min_equals_max extends wac_test;
    localparam int ShiftLayer = 4;  // the last layer P0 applies in r-z
    int module_id;
    int shift;           // z_origin change in bank 0, mm
    int step;            // bank 1 goes one unit further, +1 or -1
    int lane_on;         // r-z lane reported on the edge
    int lane_past;       // r-z lane reported once the hit is dropped
    int tries;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 1;
      env.detector.noise_per_layer = 0;
      foreach (env.detector.ineff[layer]) env.detector.ineff[layer] = 0;
      foreach (env.tables[bank]) env.tables[bank].words[TblParam][ParPairEnable] = 32'h1;
      min_events = 2;
    endfunction

    function wac_gen_event place_track(bit [7:0] tag);
      wac_table_set set = env.tables[0];
      for (tries = 0; tries < 400; tries++) begin
        wac_gen_event ev = blank_event(tag);
        int lead[6], trail[6], z_lo[6], z_hi[6];
        int base, mx[8], mn[8], landing[8];
        bit [7:0] live;
        bit [5:0] kept;
        bit up = 1'($urandom_range(1));
        int best = -1;
        bit unique_best = 1;

        env.detector.add_track(ev, $urandom_range(400, 2000) / 100.0, $urandom_range(1) ? 1 : -1,
                               (draw(200) - 100) / 1000.0, (draw(120) - 60) * 1.0,
                               (draw(160) - 80) / 100.0);
        env.detector.finish_event(ev);
        if (!single_track_points(ev, set, lead, trail, z_lo, z_hi)) continue;
        if (!set.rz_lanes(0, 5, 6'b001110, z_lo, z_hi, base, mx, mn, live, kept)) continue;
        if (kept != 6'b101111) continue;
        module_id = int'(ev.words[ShiftLayer][0][50:45]);

        // shift putting the layer-4 lower edge on mn (up) or upper edge on mx
        for (int k = 0; k < NumLanes; k++) begin
          int r = set.rz(ShiftLayer, base + k);
          if (!live[k]) continue;
          landing[k] = up ? mn[k] - z_lo[ShiftLayer] + r : mx[k] - z_hi[ShiftLayer] + r;
          if (best >= 0 && landing[k] == landing[best]) unique_best = 0;
          if (best < 0 || (up ? landing[k] > landing[best] : landing[k] < landing[best])) begin
            best = k;
            unique_best = 1;
          end
        end
        if (best < 0 || !unique_best) continue;
        shift = landing[best];
        step = up ? 1 : -1;
        if (z_lo[ShiftLayer] + shift + step < -2048 || z_hi[ShiftLayer] + shift + step > 2047) continue;
        if (set.z_origin(ShiftLayer, module_id) + shift + step < -2048 ||
            set.z_origin(ShiftLayer, module_id) + shift + step > 2047)
          continue;

        // the whole stage, on the edge and one unit past it
        begin
          int z_lo_on[6] = z_lo, z_hi_on[6] = z_hi, z_lo_past[6] = z_lo, z_hi_past[6] = z_hi;
          z_lo_on[ShiftLayer] += shift;
          z_hi_on[ShiftLayer] += shift;
          z_lo_past[ShiftLayer] += shift + step;
          z_hi_past[ShiftLayer] += shift + step;
          if (set.rz_result(0, 5, 6'h3f, z_lo_on, z_hi_on, 16, lane_on) != 6'h3f) continue;
          if (lane_on != base + best) continue;
          if (set.rz_result(0, 5, 6'h3f, z_lo_past, z_hi_past, 16, lane_past) != 6'h2f) continue;
          if (!entry_usable(set, z_lo, z_hi, z_lo_past[ShiftLayer], z_hi_past[ShiftLayer])) continue;
        end
        return ev;
      end
      return null;
    endfunction

    // z window of the shifted layer at r-phi entry, from the seed hits alone
    function bit entry_usable(wac_table_set set, int z_lo[6], int z_hi[6], int hit_lo, int hit_hi);
      int base, mx[8], mn[8];
      bit [7:0] live;
      bit [5:0] kept;
      int window_lo = 1 << 20;
      int window_hi = -(1 << 20);
      if (!set.rz_lanes(0, 5, 6'b100001, z_lo, z_hi, base, mx, mn, live, kept)) return 0;
      for (int k = 0; k < NumLanes; k++) begin
        int r = set.rz(ShiftLayer, base + k);
        if (!live[k]) continue;
        if (mx[k] + r < window_lo) window_lo = mx[k] + r;
        if (mn[k] + r > window_hi) window_hi = mn[k] + r;
      end
      return hit_hi >= window_lo && hit_lo <= window_hi;
    endfunction

    virtual task body();
      wac_gen_event  ev_on;
      wac_sent_event on, past;
      wac_rx_event   rx_on, rx_past;
      int            rz_hit_drops, rz_drops;

      ev_on = place_track(next_tag);
      if (ev_on == null) begin
        fail("stimulus: no track with a single r-z lane on the layer-4 edge");
        return;
      end
      $display("INFO %s: module %0d shift %0d step %0d, lane %0d on the edge, %0d past it, %0d tries",
               name, module_id, shift, step, lane_on, lane_past, tries);
      env.tables[0].set_z_origin(ShiftLayer, module_id,
                                 env.tables[0].z_origin(ShiftLayer, module_id) + shift);
      env.tables[1].set_z_origin(ShiftLayer, module_id,
                                 env.tables[1].z_origin(ShiftLayer, module_id) + shift + step);
      setup();
      ctrl(CtrlEnable | CtrlSwitch);

      on = send_next(env.cycle + 8, ev_on);
      env.wait_t0(on);
      env.wait_cycles(period);
      ctrl(CtrlEnable | CtrlSwitch);
      past = send_next(on.t0 + 2 * period, retag(ev_on, next_tag));
      env.drain();

      rx_on = header_of(on);
      rx_past = header_of(past);
      check(rx_on != null && rx_past != null, "event not released");
      if (rx_on != null) begin
        bit seen = 0;
        foreach (rx_on.beats[k])
          if (is_track(rx_on.beats[k]) && beat_mask(rx_on.beats[k]) == 6'h3f &&
              beat_rz_lane(rx_on.beats[k]) == lane_on)
            seen = 1;
        check(seen, $sformatf("track on r-z min = max not reported with six layers in lane %0d",
                              lane_on));
        check(!rx_on.flags()[FlagBitRzDrop], "rz_drop set with the edge on min = max");
      end
      if (rx_past != null) begin
        bit seen = 0;
        foreach (rx_past.beats[k])
          if (is_track(rx_past.beats[k]) && beat_mask(rx_past.beats[k]) == 6'h2f &&
              beat_rz_lane(rx_past.beats[k]) == lane_past)
            seen = 1;
        check(seen, $sformatf("track one unit past the edge not reported without layer 4 in lane %0d",
                              lane_past));
        check(rx_past.flags()[FlagBitRzDrop], "rz_drop not set when the layer-4 hit was dropped");
      end
      read_counter_value(CntRzHitDrop, rz_hit_drops);
      read_counter_value(CntRzDrop, rz_drops);
      check(rz_hit_drops == 1 && rz_drops == 0,
            $sformatf("r-z counters: %0d hits and %0d candidates dropped, expected 1 and 0",
                      rz_hit_drops, rz_drops));
    endtask
  endclass

  // Each event moves one edge of the luminous window next to its track: just
  // inside, the edge touches the six-layer interval and the track is kept
  // whole; just outside, no seed pair has a cot(theta) point left, so the
  // seed generator offers none of them and counts every one.
  class wac_test_rz_z0_window extends wac_test;
    bit outside;
    int expected_lane[$];

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 6;
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 1;
      env.detector.noise_per_layer = 0;
      foreach (env.detector.ineff[layer]) env.detector.ineff[layer] = 0;
      min_events = num_events;
    endfunction

    // z0 bounds of the given layers at one grid point, without the window
    function void bounds(wac_table_set set, bit [5:0] layers, int z_lo[6], int z_hi[6], int t,
                         output int lo, output int hi);
      lo = -(1 << 20);
      hi = 1 << 20;
      for (int layer = 0; layer < NumLayers; layer++) begin
        if (!layers[layer]) continue;
        if (z_lo[layer] - set.rz(layer, t) > lo) lo = z_lo[layer] - set.rz(layer, t);
        if (z_hi[layer] - set.rz(layer, t) < hi) hi = z_hi[layer] - set.rz(layer, t);
      end
    endfunction

    // the window edge for one track, and the lane expected inside it
    function wac_gen_event place_track(bit [7:0] tag, bit upper, output int z0_min, output int z0_max,
                                       output int lane);
      wac_table_set set = env.tables[0];
      for (int tries = 0; tries < 400; tries++) begin
        wac_gen_event ev = blank_event(tag);
        wac_table_set trial = set.copy();
        int lead[6], trail[6], z_lo[6], z_hi[6];
        int window_edge = upper ? (1 << 20) : -(1 << 20);
        bit [5:0] seed_layers[$] = outside ? '{6'b100001, 6'b100010, 6'b010001} : '{6'h3f};
        int base, mx[8], mn[8];
        bit [7:0] live;
        bit [5:0] kept;

        env.detector.add_track(ev, $urandom_range(400, 2000) / 100.0, $urandom_range(1) ? 1 : -1,
                               (draw(200) - 100) / 1000.0,
                               (upper ? 1.0 : -1.0) * $urandom_range(100, 20),
                               (draw(160) - 80) / 100.0);
        env.detector.finish_event(ev);
        if (!single_track_points(ev, set, lead, trail, z_lo, z_hi)) continue;

        foreach (seed_layers[i]) begin
          for (int t = 0; t < NumGrid; t++) begin
            int lo, hi;
            bounds(set, seed_layers[i], z_lo, z_hi, t, lo, hi);
            if (hi < lo) continue;
            if (upper && lo < window_edge) window_edge = lo;
            if (!upper && hi > window_edge) window_edge = hi;
          end
        end
        if (window_edge == (1 << 20) || window_edge == -(1 << 20)) continue;
        if (outside) window_edge += upper ? -1 : 1;
        z0_min = upper ? set.z0_min() : window_edge;
        z0_max = upper ? window_edge : set.z0_max();
        if (z0_min > z0_max || z0_min < -2048 || z0_max > 2047) continue;
        trial.words[TblParam][ParZ0Min] = 32'(z0_min & 12'hfff);
        trial.words[TblParam][ParZ0Max] = 32'(z0_max & 12'hfff);

        if (outside) begin
          if (trial.rz_lanes(0, 5, 6'h3f, z_lo, z_hi, base, mx, mn, live, kept)) continue;
          lane = -1;
        end else if (trial.rz_result(0, 5, 6'h3f, z_lo, z_hi, 16, lane) != 6'h3f) continue;
        return ev;
      end
      return null;
    endfunction

    virtual task body();
      int rz_drops, rz_hit_drops, no_cot;
      setup();
      for (int i = 0; i < num_events; i++) begin
        wac_gen_event  ev;
        wac_sent_event record;
        int            z0_min, z0_max, lane;
        int            index[$];
        bit [31:0]     value[$];
        ev = place_track(next_tag, i % 2 == 0, z0_min, z0_max, lane);
        if (ev == null) begin
          fail("stimulus: no track placement for the window edge");
          return;
        end
        $display("INFO %s: tag 0x%02h window [%0d, %0d], lane %0d", name, ev.tag, z0_min, z0_max, lane);
        index = '{ParZ0Min, ParZ0Max};
        value = '{32'(z0_min & 12'hfff), 32'(z0_max & 12'hfff)};
        retune(index, value);
        record = send_next(spaced(env.cycle + 8), ev);
        expected_lane.push_back(lane);
        env.wait_t0(record);
      end
      env.drain();
      check_all_released(1);

      for (int i = 1; i < env.sent.size(); i++) begin
        wac_rx_event rx_event = header_of(env.sent[i]);
        if (rx_event == null) continue;
        if (outside) begin
          check(rx_event.ntracks() == 0,
                $sformatf("tag 0x%02h: track outside the window reported", rx_event.tag()));
          check(!rx_event.flags()[FlagBitRzDrop],
                $sformatf("tag 0x%02h: rz_drop set for a track outside the window", rx_event.tag()));
        end else begin
          bit seen = 0;
          foreach (rx_event.beats[k])
            if (is_track(rx_event.beats[k]) && beat_mask(rx_event.beats[k]) == 6'h3f &&
                beat_rz_lane(rx_event.beats[k]) == expected_lane[i-1])
              seen = 1;
          check(seen, $sformatf("tag 0x%02h: track inside the window not reported whole in lane %0d",
                                rx_event.tag(), expected_lane[i-1]));
          check(!rx_event.flags()[FlagBitRzDrop],
                $sformatf("tag 0x%02h: rz_drop set for a track inside the window", rx_event.tag()));
        end
      end
      read_counter_value(CntRzDrop, rz_drops);
      read_counter_value(CntRzHitDrop, rz_hit_drops);
      read_counter_value(CntSeedNoCot, no_cot);
      check(rz_drops == 0 && rz_hit_drops == 0,
            $sformatf("r-z counters: %0d candidates and %0d hits dropped, expected none", rz_drops,
                      rz_hit_drops));
      check(outside ? no_cot >= num_events : no_cot == 0,
            $sformatf("%0d seed pairs without a cot(theta) point for %0d events", no_cot, num_events));
    endtask
  endclass

  // A copy of the track's cluster in one middle layer, in a z segment far
  // away, is placed first in the share. It has the track's phi edges, so
  // without its z it would tie with the true hit in r-phi and win by its
  // lower address. The z window at r-phi entry must refuse it, so the track
  // keeps all six hits and nothing is dropped in r-z.
  class wac_test_rz_noise_fits_phi_not_z extends wac_test;
    localparam real Z0WindowMm = 48.0;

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

    function wac_gen_event noisy_event(bit [7:0] tag);
      wac_table_set set = env.tables[0];
      for (int tries = 0; tries < 400; tries++) begin
        wac_gen_event ev = blank_event(tag);
        int lead[6], trail[6], z_lo[6], z_hi[6];
        int layer = $urandom_range(3, 2);
        int lane;
        bit [63:0] word, noise;
        int zseg, far;

        env.detector.add_track(ev, $urandom_range(400, 2000) / 100.0, $urandom_range(1) ? 1 : -1,
                               (draw(200) - 100) / 1000.0, (draw(160) - 80) * 1.0,
                               (draw(160) - 80) / 100.0);
        env.detector.finish_event(ev);
        word = ev.words[layer][0];
        ev.words[layer].delete();
        ev.words[layer].push_back(word);
        if (!single_track_points(ev, set, lead, trail, z_lo, z_hi)) continue;
        if (set.rz_result(0, 5, 6'h3f, z_lo, z_hi, 16, lane) != 6'h3f) continue;

        zseg = int'(word[27:22]);
        far = (zseg >= 32) ? zseg - $urandom_range(14, 8) : zseg + $urandom_range(14, 8);
        noise = word;
        noise[27:22] = 6'(far);
        set.z_extent(noise, z_lo[layer], z_hi[layer]);
        if (set.rz_result(0, 5, 6'h3f, z_lo, z_hi, 16, lane) != (6'h3f & ~(6'h1 << layer))) continue;

        ev.words[layer].push_front(noise);
        return ev;
      end
      return null;
    endfunction

    virtual task body();
      int rz_hit_drops;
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
        bit          seen = 0;
        if (rx_event == null) continue;
        foreach (rx_event.beats[k]) begin
          real z0 = beat_z0(rx_event.beats[k]) / 64.0;
          if (is_track(rx_event.beats[k]) && beat_mask(rx_event.beats[k]) == 6'h3f &&
              z0 - truth.z0_mm <= Z0WindowMm && truth.z0_mm - z0 <= Z0WindowMm)
            seen = 1;
        end
        check(seen, $sformatf("tag 0x%02h: track with the noise copy not reported with its own hits",
                              rx_event.tag()));
      end
      read_counter_value(CntRzHitDrop, rz_hit_drops);
      $display("INFO %s: %0d noise hits dropped in r-z", name, rz_hit_drops);
      check(rz_hit_drops == 0, "a noise hit reached r-z, so r-phi took it");
    endtask
  endclass

  // ==========================================================================
  // BACK END AT THE CAPS
  // ==========================================================================
  class wac_test_random_caps_back_end extends wac_test;
    localparam int MaxAttempts = 100;  // draws of one event before the stimulus check fails

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 24;
    endfunction

    function bit below_cap(wac_gen_event ev);
      for (int layer = 0; layer < NumHome; layer++) if (ev.words[layer].size() < MaxHome) return 1;
      return 0;
    endfunction

    virtual function void configure();
      env.detector.pt_min_gev = 3.0;
      env.detector.pt_max_gev = 50.0;
      env.detector.both_charges = 1;
      min_events = num_events;
    endfunction

    virtual task body();
      longint start;
      longint min_margin = Latency;
      longint prev_last = -1;
      int     tracks = 0;
      int     redraws = 0;

      setup();
      start = env.cycle + 8;
      for (int i = 0; i < num_events; i++) begin
        wac_gen_event ev;
        wac_traffic   shape = new();
        env.detector.num_tracks = $urandom_range(32, 8);
        env.detector.noise_per_layer = 72 - env.detector.num_tracks + $urandom_range(24);

        // Noise is a Poisson draw per layer, and only tracks that cross this
        // sector add words, so a home layer can come out below the cap. Such
        // an event is drawn again with the same track count and noise level.
        ev = env.new_event(next_tag);
        for (int attempt = 1; attempt < MaxAttempts && below_cap(ev); attempt++) begin
          ev = env.new_event(next_tag);
          redraws++;
        end

        for (int link = 0; link < NumLinks; link++) begin
          if (link < NumHome) begin
            trim_share(ev.words[link], MaxHome - $urandom_range(3));
            check(ev.words[link].size() >= MaxHome - 3,
                  $sformatf("stimulus: layer %0d has %0d words", link, ev.words[link].size()));
          end
          shape.stall_budget[link] = EventPeriod - 8 - ev.words[link].size();
          if (shape.stall_budget[link] < 0) shape.stall_budget[link] = 0;
        end
        shape.stall_pct = $urandom_range(15);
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
        tracks += rx_event.ntracks();
        check(!rx_event.flags()[FlagBitEarly] && !rx_event.flags()[FlagBitOverrun],
              $sformatf("tag 0x%02h: early_prev or overrun_prev", rx_event.tag()));
        check_selection(rx_event, env.tables[active_bank]);
      end
      $display("INFO %s: %0d events drawn again below the cap", name, redraws);
      $display("INFO %s: %0d tracks, smallest margin at release %0d cycles", name, tracks, min_margin);
      check(min_margin >= 0, $sformatf("negative margin at release (%0d)", min_margin));
      check(tracks > 0, "no track reported at the caps");
      check_rz_fit_margin();
      check_counter(CntLost, 0, "lost events");
      check_counter(CntEvents, num_events, "accepted events");
    endtask
  endclass

  // ==========================================================================
  // DUPLICATE REMOVAL
  // ==========================================================================
  // A second helix is bent away from the track by a fraction of a grid step
  // and crosses it inside a run of layers, where it adds no cluster of its
  // own. An event qualifies when the model, with duplicate removal off,
  // reports exactly two tracks sharing S hits. It is sent under N_SHARED = S
  // (kept once) and under N_SHARED = S + 1 (both kept).
  class wac_test_dedupe_shared_hits extends wac_test;
    localparam int Rounds = 3;
    localparam real Spacing = 2.0 * RhoMax / 31.0;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
    endfunction

    virtual function void configure();
      env.detector.noise_per_layer = 0;
      foreach (env.detector.ineff[layer]) env.detector.ineff[layer] = 0;
      min_events = 2 * Rounds;
    endfunction

    function int shared_words(wac_track_info a, wac_track_info b);
      int same = 0;
      for (int layer = 0; layer < NumLayers; layer++)
        if (a.has_hit[layer] && b.has_hit[layer] && a.hit_word[layer] == b.hit_word[layer]) same++;
      return same;
    endfunction

    function wac_table_set with_shared(int n_shared);
      wac_table_set set = env.tables[0].copy();
      set.words[TblParam][ParShared] = 32'(n_shared);
      return set;
    endfunction

    function wac_gen_event pair_event(bit [7:0] tag, int want, output int shared_hits);
      for (int tries = 0; tries < 2000; tries++) begin
        wac_gen_event ev = blank_event(tag);
        wac_gen_event other = blank_event(tag);
        wac_result    result;
        int   charge = $urandom_range(1) ? 1 : -1;
        real  pt = $urandom_range(500, 1500) / 100.0;
        real  phi0 = (draw(120) - 60) / 1000.0;
        real  z0 = (draw(100) - 50) * 1.0;
        real  cot = (draw(120) - 60) / 100.0;
        real  rho = -charge * 0.3 * FieldT / (2.0 * pt);
        real  rho_other = rho + ($urandom_range(1) ? 1.0 : -1.0) * Spacing *
                          $urandom_range(150, 20) / 100.0;
        int   first = $urandom_range(NumLayers - want);
        real  r_cross = 0.0;
        real  phi0_other;

        if (rho_other == 0.0) continue;
        for (int layer = first; layer < first + want; layer++) r_cross += radius_mm(layer) / 1000.0;
        r_cross = r_cross / want;
        phi0_other = phi0 - $asin(r_cross * rho) + $asin(r_cross * rho_other);
        env.detector.add_track(ev, pt, charge, phi0, z0, cot);
        env.detector.finish_event(ev);
        env.detector.add_track(other, 0.3 * FieldT / (2.0 * ((rho_other < 0) ? -rho_other : rho_other)),
                               (rho_other < 0) ? 1 : -1, phi0_other, z0, cot);
        env.detector.finish_event(other);
        for (int layer = 0; layer < NumLayers; layer++) begin
          bit [63:0] share[$];
          if (layer >= first && layer < first + want) continue;
          foreach (ev.words[layer][i]) if (!ev.words[layer][i][55]) share.push_back(ev.words[layer][i]);
          foreach (other.words[layer][i])
            if (!other.words[layer][i][55]) share.push_back(other.words[layer][i]);
          if (share.size() == 0) continue;
          sort_home_share(env.tables[0], share);
          ev.words[layer] = share;
        end

        result = env.probe(with_shared(0), ev.words);
        if (result.tracks.size() != 2) continue;
        shared_hits = shared_words(result.tracks[0], result.tracks[1]);
        if (shared_hits < 2 || shared_hits > 5) continue;
        if (env.probe(with_shared(shared_hits), ev.words).tracks.size() != 1) continue;
        if (env.probe(with_shared(shared_hits + 1), ev.words).tracks.size() != 2) continue;
        $display("INFO %s: tag 0x%02h, %0d hits shared, layers %0d to %0d crossed, %0d tries", name,
                 tag, shared_hits, first, first + want - 1, tries);
        return ev;
      end
      return null;
    endfunction

    virtual task body();
      wac_sent_event once[Rounds];
      wac_sent_event both[Rounds];
      int            dup_drops;

      setup();
      for (int round = 0; round < Rounds; round++) begin
        wac_gen_event ev;
        int           shared_hits;
        int           index[$] = '{ParShared};
        bit [31:0]    value[$];
        ev = pair_event(next_tag, 3 + round % 2, shared_hits);
        if (ev == null) begin
          fail("stimulus: no pair of tracks sharing hits found by the model");
          return;
        end
        value = '{32'(shared_hits)};
        retune(index, value);
        once[round] = send_next(spaced(env.cycle + 8), ev);
        env.wait_t0(once[round]);
        value = '{32'(shared_hits + 1)};
        retune(index, value);
        both[round] = send_next(spaced(env.cycle + 8), retag(ev, next_tag));
        env.wait_t0(both[round]);
      end
      env.drain();
      check_all_released(1);

      for (int round = 0; round < Rounds; round++) begin
        wac_rx_event rx_once = header_of(once[round]);
        wac_rx_event rx_both = header_of(both[round]);
        check(track_count(rx_once) == 1,
              $sformatf("round %0d: %0d tracks reported sharing N_SHARED hits, expected 1", round,
                        track_count(rx_once)));
        check(track_count(rx_both) == 2,
              $sformatf("round %0d: %0d tracks reported sharing N_SHARED - 1 hits, expected 2", round,
                        track_count(rx_both)));
      end
      read_counter_value(CntDupDrop, dup_drops);
      check(dup_drops >= Rounds,
            $sformatf("duplicate counter %0d, expected at least %0d", dup_drops, Rounds));
    endtask
  endclass

  // ==========================================================================
  // SELECTION
  // ==========================================================================
  function automatic int limit_of(real pt_gev);
    return int'($floor(0.3 * FieldT / (2.0 * pt_gev) * 1048576.0 + 0.5));
  endfunction

  // A positive and a negative track, with the model's fitted |rho| of each.
  // For every level j the limits put each track exactly on pt_limit[side][j]
  // (class 4 side + j), and then one unit below it (the level under j, or
  // below the lowest threshold for j = 0).
  class wac_test_select_on_threshold extends wac_test;
    int          magnitude[2];
    int          expected_cls[$][2];
    wac_table_set framed[$];

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
    endfunction

    virtual function void configure();
      env.detector.noise_per_layer = 0;
      foreach (env.detector.ineff[layer]) env.detector.ineff[layer] = 0;
      min_events = 8;
    endfunction

    function wac_gen_event two_tracks(bit [7:0] tag);
      for (int tries = 0; tries < 100; tries++) begin
        wac_gen_event ev = blank_event(tag);
        wac_result    result;
        bit           have[2] = '{0, 0};
        env.detector.add_track(ev, $urandom_range(500, 1000) / 100.0, 1,
                               -0.07 + (draw(20) - 10) / 1000.0,
                               (draw(100) - 50) * 1.0, (draw(100) - 50) / 100.0);
        env.detector.add_track(ev, $urandom_range(500, 1000) / 100.0, -1,
                               0.07 + (draw(20) - 10) / 1000.0,
                               (draw(100) - 50) * 1.0, (draw(100) - 50) / 100.0);
        env.detector.finish_event(ev);
        result = env.probe(env.tables[0], ev.words);
        if (result.tracks.size() != 2) continue;
        foreach (result.tracks[k]) begin
          int rho = beat_rho(result.tracks[k].beat);
          int side = (rho < 0) ? 0 : 1;
          have[side] = 1;
          magnitude[side] = (rho < 0) ? -rho : rho;
        end
        if (have[0] && have[1] && magnitude[0] > 1 && magnitude[1] > 1) return ev;
      end
      return null;
    endfunction

    virtual task body();
      wac_gen_event ev;
      int           below;

      ev = two_tracks(next_tag);
      if (ev == null) begin
        fail("stimulus: no event with one track of each charge");
        return;
      end
      $display("INFO %s: |rho| %0d (positive) and %0d (negative)", name, magnitude[0], magnitude[1]);
      setup();
      for (int level = 0; level < 4; level++) begin
        for (int past = 0; past < 2; past++) begin
          wac_sent_event record;
          int            index[$];
          bit [31:0]     value[$];
          int            cls[2];
          for (int side = 0; side < 2; side++) begin
            for (int j = 0; j < 4; j++) begin
              int limit = (j < level) ? magnitude[side] + 1 :
                          (j == level && past == 0) ? magnitude[side] : magnitude[side] - 1;
              index.push_back(ParPtThresh0 + 4 * side + j);
              value.push_back(32'(limit));
            end
            cls[side] = (past == 0) ? 4 * side + level : (level == 0) ? -1 : 4 * side + level - 1;
          end
          retune(index, value);
          framed.push_back(env.tables[active_bank].copy());
          expected_cls.push_back(cls);
          record = send_next(spaced(env.cycle + 8), retag(ev, next_tag));
          env.wait_t0(record);
        end
      end
      env.drain();
      check_all_released(1);

      for (int i = 1; i < env.sent.size(); i++) begin
        wac_rx_event rx_event = header_of(env.sent[i]);
        if (rx_event == null) continue;
        check_selection(rx_event, framed[i-1]);
        for (int side = 0; side < 2; side++) begin
          bit seen = 0;
          foreach (rx_event.beats[k]) begin
            bit [127:0] beat = rx_event.beats[k];
            if (!is_track(beat) || ((beat_rho(beat) < 0) ? 0 : 1) != side) continue;
            seen = 1;
            check(expected_cls[i-1][side] >= 0 && beat_cls(beat) == expected_cls[i-1][side],
                  $sformatf("tag 0x%02h side %0d: class %0d, expected %0d", rx_event.tag(), side,
                            beat_cls(beat), expected_cls[i-1][side]));
            check(beat_rho(beat) == ((side == 0) ? -magnitude[0] : magnitude[1]),
                  $sformatf("tag 0x%02h side %0d: rho %0d is not the one the limits were set on",
                            rx_event.tag(), side, beat_rho(beat)));
          end
          check(seen == (expected_cls[i-1][side] >= 0),
                $sformatf("tag 0x%02h side %0d: track %s", rx_event.tag(), side,
                          seen ? "reported below the lowest threshold" : "not reported"));
        end
      end
      read_counter_value(CntSelBelow, below);
      check(below == 2, $sformatf("%0d tracks counted below the lowest threshold, expected 2", below));
    endtask
  endclass

  // Nine positive tracks above the highest threshold: the one with the
  // largest |rho| is dropped.
  class wac_test_select_nine_in_class extends wac_test;
    localparam int Members = 9;
    localparam int TopClass = 3;  // positive charge, level 3

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 4;
    endfunction

    virtual function void configure();
      env.detector.noise_per_layer = 0;
      foreach (env.detector.ineff[layer]) env.detector.ineff[layer] = 0;
      min_events = num_events;
    endfunction

    function wac_gen_event nine_tracks(bit [7:0] tag);
      for (int tries = 0; tries < 50; tries++) begin
        wac_gen_event ev = blank_event(tag);
        wac_result    result;
        for (int i = 0; i < Members; i++)
          env.detector.add_track(ev, $urandom_range(1600, 3000) / 100.0, 1,
                                 -0.14 + 0.035 * i + (draw(10) - 5) / 1000.0,
                                 (draw(100) - 50) * 1.0, (draw(160) - 80) / 100.0);
        env.detector.finish_event(ev);
        result = env.probe(env.tables[0], ev.words);
        if (result.class_count[TopClass] == Members) return ev;
      end
      return null;
    endfunction

    virtual task body();
      int dropped;
      setup();
      for (int i = 0; i < num_events; i++) begin
        wac_gen_event ev = nine_tracks(next_tag);
        if (ev == null) begin
          fail("stimulus: the model does not put nine tracks in one class");
          return;
        end
        void'(send_next(env.cycle + 8 + i * period, ev));
      end
      env.drain();
      check_all_released(1);

      for (int i = 1; i < env.sent.size(); i++) begin
        wac_rx_event rx_event = header_of(env.sent[i]);
        int          in_class = 0;
        if (rx_event == null) continue;
        check_selection(rx_event, env.tables[active_bank]);
        foreach (rx_event.beats[k])
          in_class += int'(is_track(rx_event.beats[k]) && beat_cls(rx_event.beats[k]) == TopClass);
        check(rx_event.class_count(TopClass) == Members && in_class == 8 &&
              rx_event.flags()[FlagBitSelCut],
              $sformatf("tag 0x%02h: class count %0d, %0d tracks of the class, sel_cut %0b",
                        rx_event.tag(), rx_event.class_count(TopClass), in_class,
                        rx_event.flags()[FlagBitSelCut]));
      end
      read_counter_value(CntSelDrop, dropped);
      check(dropped == num_events,
            $sformatf("%0d tracks counted beyond eight, expected %0d", dropped, num_events));
    endtask
  endclass

  // pT bands inside the four levels of the loaded limits (3, 5, 8, 12 GeV)
  function automatic real band_pt(int level, int unsigned draw);
    case (level)
      0: return 3.4 + (draw % 1000) / 1000.0 * 1.2;
      1: return 5.5 + (draw % 1000) / 1000.0 * 2.0;
      2: return 8.8 + (draw % 1000) / 1000.0 * 2.2;
      default: return 13.5 + (draw % 1000) / 1000.0 * 16.5;
    endcase
  endfunction

  class wac_test_select_both_charges extends wac_test;
    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 12;
    endfunction

    virtual function void configure();
      env.detector.noise_per_layer = 2;
      foreach (env.detector.ineff[layer]) env.detector.ineff[layer] = 0;
      traffic.stall_pct = 5;
      min_events = num_events;
    endfunction

    virtual task body();
      int seen_class[NumClasses] = '{default: 0};
      int shared_levels = 0;

      setup();
      for (int i = 0; i < num_events; i++) begin
        wac_gen_event ev = blank_event(next_tag);
        for (int k = 0; k < 10; k++) begin
          int  level = $urandom_range(3);
          real span = (level < 2) ? 0.10 : 0.14;
          env.detector.add_track(ev, band_pt(level, $urandom), (k % 2 == 0) ? 1 : -1,
                                 (draw(2000) - 1000) / 1000.0 * span,
                                 (draw(160) - 80) * 1.0, (draw(160) - 80) / 100.0);
        end
        env.detector.finish_event(ev);
        void'(send_next(env.cycle + 8 + i * period, ev));
      end
      env.drain();
      check_all_released(1);

      for (int i = 1; i < env.sent.size(); i++) begin
        wac_rx_event rx_event = header_of(env.sent[i]);
        bit          level_side[4][2] = '{default: 0};
        if (rx_event == null) continue;
        check_selection(rx_event, env.tables[active_bank]);
        foreach (rx_event.beats[k]) begin
          if (!is_track(rx_event.beats[k])) continue;
          seen_class[beat_cls(rx_event.beats[k])]++;
          level_side[beat_cls(rx_event.beats[k]) % 4][beat_cls(rx_event.beats[k]) / 4] = 1;
        end
        for (int level = 0; level < 4; level++)
          shared_levels += int'(level_side[level][0] && level_side[level][1]);
      end
      $display("INFO %s: tracks per class %p, %0d levels with both charges", name, seen_class,
               shared_levels);
      foreach (seen_class[cls])
        check(seen_class[cls] > 0, $sformatf("stimulus: no track of class %0d reported", cls));
      check(shared_levels > 0, "stimulus: no level with tracks of both charges in one event");
    endtask
  endclass

  // Thirty-two tracks, four in each class, so that all of them are reported.
  // The seed budget finds 32 tracks only when each anchor examines few inner
  // hits, so P0 runs alone with a seed window for pT above 30 GeV, and the
  // selector limits are moved into that range.
  class wac_test_tracks_32_on_time extends wac_test;
    localparam int SeedWindow = 600;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 6;
    endfunction

    function real level_pt(int level);
      case (level)
        0: return 30.0;
        1: return 45.0;
        2: return 70.0;
        default: return 110.0;
      endcase
    endfunction

    virtual function void configure();
      env.detector.noise_per_layer = 0;
      foreach (env.detector.ineff[layer]) env.detector.ineff[layer] = 0;
      foreach (env.tables[bank]) begin
        env.tables[bank].words[TblParam][ParPairEnable] = 32'h1;
        env.tables[bank].words[TblParam][ParSeedWin0] = SeedWindow;
        for (int side = 0; side < 2; side++)
          for (int level = 0; level < 4; level++)
            env.tables[bank].set_pt_limit(side, level, limit_of(level_pt(level)));
      end
      min_events = num_events;
    endfunction

    // Positive tracks fill the left half and negative ones the right half,
    // with pT rising towards the centre, so that neighbors bend alike and
    // never cross.
    function wac_gen_event full_event(bit [7:0] tag);
      for (int tries = 0; tries < 40; tries++) begin
        wac_gen_event ev = blank_event(tag);
        wac_result    result;
        for (int side = 0; side < 2; side++) begin
          for (int i = 0; i < MaxTracks / 2; i++) begin
            int  level = i / 4;
            real low = level_pt(level) * 1.08;
            real high = (level == 3) ? 300.0 : level_pt(level + 1) * 0.92;
            real place = 0.15 - 0.15 * (i + 0.5) / (MaxTracks / 2) + (draw(10) - 5) / 10000.0;
            env.detector.add_track(ev, low + (high - low) * ((i % 4) + draw(100) / 100.0) / 4.0,
                                   (side == 0) ? 1 : -1, (side == 0) ? -place : place,
                                   (draw(160) - 80) * 1.0, (draw(160) - 80) / 100.0);
          end
        end
        env.detector.finish_event(ev);
        result = env.probe(env.tables[0], ev.words);
        if (result.tracks.size() == MaxTracks) return ev;
      end
      return null;
    endfunction

    virtual task body();
      setup();
      for (int i = 0; i < num_events; i++) begin
        wac_gen_event ev = full_event(next_tag);
        if (ev == null) begin
          fail("stimulus: the model does not report 32 tracks for any placement");
          return;
        end
        void'(send_next(env.cycle + 8 + i * period, ev));
      end
      env.drain();
      check_all_released(1);

      for (int i = 1; i < env.sent.size(); i++) begin
        wac_rx_event rx_event = header_of(env.sent[i]);
        if (rx_event == null) continue;
        check_selection(rx_event, env.tables[active_bank]);
        check(rx_event.ntracks() == MaxTracks && track_count(rx_event) == MaxTracks,
              $sformatf("tag 0x%02h: %0d tracks reported, expected 32", rx_event.tag(),
                        track_count(rx_event)));
        check(rx_event.present_cycle == env.sent[i].t0 + Latency &&
              rx_event.last_cycle == rx_event.present_cycle + MaxTracks,
              $sformatf("tag 0x%02h: header at t0 + %0d, last beat at t0 + %0d", rx_event.tag(),
                        rx_event.present_cycle - env.sent[i].t0, rx_event.last_cycle - env.sent[i].t0));
      end
      check_rz_fit_margin();
    endtask
  endclass

  // ==========================================================================
  // FIT
  // ==========================================================================
  // Each track is sent clean and then with its cluster in one middle layer
  // moved by a few strips, far enough for a larger chi-square and near
  // enough to stay on the track.
  class wac_test_fit_noise_chi2 extends wac_test;
    localparam int Rounds = 6;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 1;
      env.detector.noise_per_layer = 0;
      foreach (env.detector.ineff[layer]) env.detector.ineff[layer] = 0;
      min_events = 2 * Rounds;
    endfunction

    function void moved_pair(bit [7:0] tag, output wac_gen_event clean, output wac_gen_event moved);
      clean = null;
      moved = null;
      for (int tries = 0; tries < 200; tries++) begin
        wac_gen_event ev = blank_event(tag);
        int  lead[6], trail[6], z_lo[6], z_hi[6];
        int  layer = $urandom_range(4, 1);
        int  sign = $urandom_range(1) ? 1 : -1;
        wac_result base;
        env.detector.add_track(ev, $urandom_range(500, 1500) / 100.0, $urandom_range(1) ? 1 : -1,
                               (draw(200) - 100) / 1000.0, (draw(120) - 60) * 1.0,
                               (draw(160) - 80) / 100.0);
        env.detector.finish_event(ev);
        if (!single_track_points(ev, env.tables[0], lead, trail, z_lo, z_hi)) continue;
        base = env.probe(env.tables[0], ev.words);
        if (base.tracks.size() != 1 || beat_mask(base.tracks[0].beat) != 6'h3f) continue;

        for (int strips = 8; strips >= 2; strips--) begin
          wac_gen_event twin = retag(ev, tag + 1);
          wac_result    result;
          bit           ok = 1;
          foreach (twin.words[layer][i]) begin
            int strip = int'(twin.words[layer][i][43:32]) + sign * strips;
            if (strip < 0 || strip + int'(twin.words[layer][i][31:28]) > 1023) ok = 0;
            else twin.words[layer][i][43:32] = 12'(strip);
          end
          if (!ok) continue;
          result = env.probe(env.tables[0], twin.words);
          if (result.tracks.size() != 1 || beat_mask(result.tracks[0].beat) != 6'h3f) continue;
          if (beat_chi2(result.tracks[0].beat) <= beat_chi2(base.tracks[0].beat)) continue;
          clean = ev;
          moved = twin;
          return;
        end
      end
    endfunction

    virtual task body();
      wac_sent_event clean[Rounds];
      wac_sent_event moved[Rounds];
      setup();
      for (int round = 0; round < Rounds; round++) begin
        wac_gen_event ev_clean, ev_moved;
        moved_pair(next_tag, ev_clean, ev_moved);
        if (ev_clean == null) begin
          fail("stimulus: no moved cluster that stays on the track");
          return;
        end
        clean[round] = send_next(spaced(env.cycle + 8), ev_clean);
        moved[round] = send_next(clean[round].start + period, ev_moved);
        env.wait_t0(moved[round]);
      end
      env.drain();
      check_all_released(1);

      for (int round = 0; round < Rounds; round++) begin
        wac_rx_event rx_clean = header_of(clean[round]);
        wac_rx_event rx_moved = header_of(moved[round]);
        if (rx_clean == null || rx_moved == null) continue;
        if (track_count(rx_clean) != 1 || track_count(rx_moved) != 1) begin
          fail($sformatf("round %0d: %0d and %0d tracks, expected one each", round,
                         track_count(rx_clean), track_count(rx_moved)));
          continue;
        end
        $display("INFO %s: round %0d chi2 %0d clean, %0d with the moved hit", name, round,
                 beat_chi2(rx_clean.beats[0]), beat_chi2(rx_moved.beats[0]));
        check(beat_mask(rx_clean.beats[0]) == 6'h3f && beat_mask(rx_moved.beats[0]) == 6'h3f,
              $sformatf("round %0d: masks %02h and %02h, expected six layers", round,
                        beat_mask(rx_clean.beats[0]), beat_mask(rx_moved.beats[0])));
        check(beat_chi2(rx_moved.beats[0]) > beat_chi2(rx_clean.beats[0]),
              $sformatf("round %0d: chi2 %0d with the moved hit, not above %0d", round,
                        beat_chi2(rx_moved.beats[0]), beat_chi2(rx_clean.beats[0])));
      end
    endtask
  endclass

  // Tracks over every layer mask that the class threshold admits and that a
  // seed pair can find, and over the four z regions. The scoreboard writes
  // the fit inputs and results to the file given by +FIT_DUMP.
  class wac_test_fit_accuracy extends wac_test;
    localparam int TracksPerEvent = 6;
    localparam int MinTracks = 1000;
    localparam int HitsNeeded = 4;
    bit [5:0] masks[$];
    int       reported[64][NumRegions];

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 200;
    endfunction

    virtual function void configure();
      env.detector.noise_per_layer = 0;
      foreach (env.detector.ineff[layer]) env.detector.ineff[layer] = 0;
      foreach (env.tables[bank]) env.tables[bank].words[TblParam][ParHitThresh][2:0] = 3'(HitsNeeded);
      for (int mask = 0; mask < 64; mask++) begin
        bit [5:0] m = 6'(mask);
        if ($countones(m) < HitsNeeded || $countones(m) < env.tables[0].hits_needed(16)) continue;
        if ((m[0] && m[5]) || (m[1] && m[5]) || (m[0] && m[4])) masks.push_back(m);
      end
      min_events = num_events;
    endfunction

    // cot(theta) inside the grid points of a region, within the barrel at z0
    function real region_cot(int region, real z0);
      real low = CotMax * (2.0 * (8 * region) - 31.0) / 31.0 + 0.03;
      real high = CotMax * (2.0 * (8 * region + 7) - 31.0) / 31.0 - 0.03;
      real reach = (1000.0 - ((z0 < 0.0) ? -z0 : z0)) / 1010.0;
      if (low < -reach) low = -reach;
      if (high > reach) high = reach;
      return low + (high - low) * $urandom_range(1000) / 1000.0;
    endfunction

    virtual task body();
      int combos = masks.size() * NumRegions;
      int track_index = 0;
      int total = 0;
      int empty = 0;

      setup();
      for (int i = 0; i < num_events; i++) begin
        wac_gen_event ev = blank_event(next_tag);
        for (int k = 0; k < TracksPerEvent; k++) begin
          int  combo = track_index % combos;
          bit [5:0] mask = masks[combo % masks.size()];
          int  region = combo / masks.size();
          real z0 = (draw(100) - 50) * 1.0;
          real phi0 = -0.11 + 0.22 * (k + 0.5) / TracksPerEvent + (draw(20) - 10) / 1000.0;
          for (int layer = 0; layer < NumLayers; layer++)
            env.detector.ineff[layer] = mask[layer] ? 0.0 : 1.0;
          env.detector.add_track(ev, $urandom_range(400, 2000) / 100.0, $urandom_range(1) ? 1 : -1,
                                 phi0, z0, region_cot(region, z0));
          track_index++;
        end
        foreach (env.detector.ineff[layer]) env.detector.ineff[layer] = 0;
        env.detector.finish_event(ev);
        void'(send_next(env.cycle + 8 + i * period, ev));
      end
      env.drain();
      check_all_released(1);

      for (int i = 1; i < env.sent.size(); i++) begin
        wac_rx_event rx_event = header_of(env.sent[i]);
        if (rx_event == null) continue;
        foreach (rx_event.beats[k]) begin
          if (!is_track(rx_event.beats[k])) continue;
          reported[beat_mask(rx_event.beats[k])][beat_rz_lane(rx_event.beats[k]) >> 3]++;
          total++;
        end
      end
      foreach (masks[m])
        for (int region = 0; region < NumRegions; region++)
          if (reported[masks[m]][region] == 0) begin
            empty++;
            fail($sformatf("no track reported with mask %02h in region %0d", masks[m], region));
          end
      $display("INFO %s: %0d tracks over %0d masks and %0d regions, %0d combinations empty", name,
               total, masks.size(), NumRegions, empty);
      check(total >= MinTracks, $sformatf("%0d tracks reported, expected at least %0d", total, MinTracks));
    endtask
  endclass

  // ==========================================================================
  // BANK SWITCH OF THE SELECTOR LIMITS
  // ==========================================================================
  // Bank 0 has higher pT limits than bank 1, so a track near a limit changes
  // class with the bank. Switches land while an event is being framed.
  class wac_test_bank_switch_thresholds_mid_event extends wac_test;
    function real alt_pt(int level);
      case (level)
        0: return 3.6;
        1: return 6.5;
        2: return 10.0;
        default: return 16.0;
      endcase
    endfunction

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 16;
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 6;
      env.detector.noise_per_layer = 4;
      env.detector.pt_min_gev = 3.2;
      env.detector.pt_max_gev = 24.0;
      env.detector.both_charges = 1;
      env.detector.phi0_margin_rad = -0.05;
      traffic.stall_pct = 5;
      min_events = num_events;
      for (int side = 0; side < 2; side++)
        for (int level = 0; level < 4; level++)
          env.tables[0].set_pt_limit(side, level, limit_of(alt_pt(level)));
    endfunction

    virtual task body();
      bit [31:0] value;
      int        moved = 0;
      int        mid_event = 0;
      int        first_switch;

      setup();
      first_switch = switch_cycles.size();

      // table 5 of the active bank is busy, that of the idle bank reads back
      env.write(RegTblSel, {23'd0, active_bank, 4'd0, 4'(TblFit)});
      env.write(RegTblAddr, 0);
      env.read(RegTblData, value, 1);
      check(value == 0, $sformatf("table 5 of the active bank reads 0x%08h", value));
      env.write(RegTblSel, {23'd0, ~active_bank, 4'd0, 4'(TblFit)});
      env.write(RegTblAddr, 7);
      env.read(RegTblData, value);
      check(value == env.tables[~active_bank].words[TblFit][7],
            $sformatf("table 5 word 7 of the idle bank reads 0x%08h", value));

      stream(env.cycle + 8);
      for (int i = 2; i < num_events; i += 3) begin
        env.wait_t0(env.sent[i]);
        env.wait_cycles($urandom_range(6, 2));
        ctrl(CtrlEnable | CtrlSwitch);
      end
      env.drain();
      check_all_released(1);

      for (int k = first_switch; k < switch_cycles.size(); k++) begin
        foreach (env.sent[i]) begin
          longint last = -1;
          foreach (env.sent[i].shares[link])
            if (env.sent[i].shares[link].last_cycle > last) last = env.sent[i].shares[link].last_cycle;
          if (env.sent[i].t0 >= 0 && env.sent[i].t0 < switch_cycles[k] && last >= switch_cycles[k])
            mid_event++;
        end
      end
      for (int i = 1; i < env.sent.size(); i++) begin
        wac_rx_event rx_event = header_of(env.sent[i]);
        bit          bank = bank_of(env.sent[i]);
        if (rx_event == null) continue;
        check_selection(rx_event, env.tables[bank]);
        foreach (rx_event.beats[k])
          if (is_track(rx_event.beats[k]) && env.tables[0].class_of(beat_rho(rx_event.beats[k])) !=
              env.tables[1].class_of(beat_rho(rx_event.beats[k])))
            moved++;
      end
      $display("INFO %s: %0d switches, %0d inside an event, %0d tracks whose class depends on the bank",
               name, switch_cycles.size() - first_switch, mid_event, moved);
      check(mid_event >= switch_cycles.size() - first_switch,
            "stimulus: a switch did not land inside an event");
      check(moved > 0, "stimulus: no reported track changes class with the bank");
    endtask
  endclass

  // ==========================================================================
  // RESET UNDER FULL TRAFFIC
  // ==========================================================================
  // Reset comes while events at the caps are in flight, the output is busy
  // and the APB host is reading. Through the reset every link presents a
  // word and an ID read waits in its access phase, and both must be taken
  // in the first cycle out of reset and not before.
  class wac_test_reset_first_cycle extends wac_test;
    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 10;
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 12;
      env.detector.noise_per_layer = 100;
      env.detector.both_charges = 1;
      min_events = 6;  // events in flight at the reset are lost, six follow it
    endfunction

    virtual task body();
      wac_apb_op     id_read, sel_write, sel_read;
      wac_sent_event first_word;
      bit [31:0]     value;
      int            sent_before;

      setup();
      for (int i = 0; i < num_events; i++) begin
        wac_gen_event ev = env.new_event(next_tag);
        for (int link = 0; link < NumHome; link++) trim_share(ev.words[link], MaxHome);
        void'(send_next(env.cycle + 8 + i * period, ev));
      end
      env.wait_t0(env.sent[3]);
      env.wait_until(env.sent[3].t0 + Latency - 16);
      for (int i = 0; i < 16; i++) void'(env.post(0, RegStatus));
      env.wait_until(env.sent[3].t0 + Latency);
      check(vif.out_tvalid && !env.links_idle() && !env.apb.idle(),
            "stimulus: output, links or APB idle at the reset");

      env.assert_reset();
      env.restart_model();
      active_bank = 0;
      switch_cycles.delete();
      sent_before = env.sent.size();
      first_word = env.send(blank_event(8'h80), env.cycle + 1, traffic);
      for (int link = 0; link < NumLinks; link++) begin
        first_word.ev.words[link].push_back(empty_word(8'h80, (link < NumHome) ? link : 0));
        first_word.shares[link].words = first_word.ev.words[link];
        first_word.shares[link].stall_pct = 0;
      end
      id_read = env.post(0, RegId);
      sel_write = env.post(1, RegTblSel, 32'h0000_0103);
      sel_read = env.post(0, RegTblSel);
      env.wait_cycles(4);
      check(vif.psel && vif.penable && (vif.link_tvalid == '1),
            "stimulus: APB access or link words not presented in reset");
      env.release_reset();
      check(env.reset_link_offers > 0 && env.reset_apb_offers > 0,
            $sformatf("stimulus: %0d link words and %0d APB access cycles presented in reset",
                      env.reset_link_offers, env.reset_apb_offers));

      check(id_read.done && id_read.cycle == env.out_of_reset,
            $sformatf("APB access waiting at release completed in cycle %0d, out of reset in %0d",
                      id_read.cycle, env.out_of_reset));
      check(id_read.rdata == IdValue && !id_read.slverr, "ID read in the first cycle out of reset wrong");
      foreach (first_word.shares[link])
        check(first_word.shares[link].first_cycle == env.out_of_reset,
              $sformatf("link %0d word waiting at release taken in cycle %0d, out of reset in %0d",
                        link, first_word.shares[link].first_cycle, env.out_of_reset));
      env.wait_op(sel_read);
      check(!sel_write.slverr && !sel_read.slverr && sel_read.rdata == 32'h0000_0103,
            $sformatf("TBL_SEL after reset reads 0x%08h", sel_read.rdata));
      while (!env.links_idle()) env.tick();
      env.read(RegStatus, value);
      check(value[1] == 0, "active bank not bank 0 after reset");
      check_counter(CntEvents, 0, "accepted events after reset");
      check_counter(CntDisabledDrop, NumBarrelLinks, "disabled drops after reset");

      // tables are unknown after reset, so load them again
      setup();
      stream(env.cycle + 8, 6);
      env.drain();
      check_all_released(sent_before + 1);
    endtask
  endclass

  // ==========================================================================
  // HIT CLASSES AND OVERLAP HITS
  // ==========================================================================
  function automatic int inner_of(int pair);
    return (pair == 1) ? 1 : 0;
  endfunction

  function automatic int anchor_of(int pair);
    return (pair == 2) ? 4 : 5;
  endfunction

  // Lanes of a seed at r-phi entry, from the seed-pair bound and the two seed hits.
  function automatic bit seed_lanes(wac_table_set set, int pair, int i_lead, int i_trail, int a_lead,
                                    int a_trail, output int base, output int mx[8], output int mn[8],
                                    output bit [7:0] live);
    int lt = a_lead - i_trail;
    int tl = a_trail - i_lead;
    int first = -1;
    int last = -1;
    base = 0;
    live = '0;
    for (int c = 0; c < NumGrid; c++) begin
      int d = int'($signed(set.words[TblSeed][32*pair+c][15:0]));
      if (lt <= d && d <= tl) begin
        if (first < 0) first = c;
        last = c;
      end
    end
    if (first < 0) return 0;
    if (last - first + 1 <= NumLanes) base = (first < NumGrid - NumLanes) ? first : NumGrid - NumLanes;
    else base = first + ((last - first + 1 - NumLanes) >> 1);
    for (int k = 0; k < NumLanes; k++) begin
      int c = base + k;
      int si = set.rphi(inner_of(pair), c);
      int sa = set.rphi(anchor_of(pair), c);
      mx[k] = (i_lead - si > a_lead - sa) ? i_lead - si : a_lead - sa;
      mn[k] = (i_trail - si < a_trail - sa) ? i_trail - si : a_trail - sa;
      live[k] = mn[k] - mx[k] >= 0;
    end
    return 1;
  endfunction

  // road window of one layer over the live lanes
  function automatic void road_window(wac_table_set set, int base, int mx[8], int mn[8],
                                      bit [7:0] live, int layer, output int win_lo, output int win_hi);
    win_lo = 1 << 20;
    win_hi = -(1 << 20);
    for (int k = 0; k < NumLanes; k++) begin
      int s = set.rphi(layer, base + k);
      if (!live[k]) continue;
      if (mx[k] + s < win_lo) win_lo = mx[k] + s;
      if (mn[k] + s > win_hi) win_hi = mn[k] + s;
    end
  endfunction

  // z window of one read layer at r-phi entry, 0 when the seed has no
  // cot(theta) point and is not offered
  function automatic bit z_window(wac_table_set set, int inner, int anchor, int z_lo[6],
                                  int z_hi[6], int layer, output int zwin_lo, output int zwin_hi);
    int       base, mx[8], mn[8];
    bit [7:0] live;
    bit [5:0] kept;
    zwin_lo = 1 << 20;
    zwin_hi = -(1 << 20);
    if (!set.rz_lanes(inner, anchor, 6'h0, z_lo, z_hi, base, mx, mn, live, kept)) return 0;
    for (int k = 0; k < NumLanes; k++) begin
      int r = set.rz(layer, base + k);
      if (!live[k]) continue;
      if (mx[k] + r < zwin_lo) zwin_lo = mx[k] + r;
      if (mn[k] + r > zwin_hi) zwin_hi = mn[k] + r;
    end
    return 1;
  endfunction

  // lanes left live once one more hit is taken
  function automatic bit [7:0] take_lanes(wac_table_set set, int base, ref int mx[8], ref int mn[8],
                                          input bit [7:0] live, input int layer, input int lead,
                                          input int trail);
    bit [7:0] next = '0;
    for (int k = 0; k < NumLanes; k++) begin
      int s = set.rphi(layer, base + k);
      if (lead - s > mx[k]) mx[k] = lead - s;
      if (trail - s < mn[k]) mn[k] = trail - s;
      next[k] = live[k] && mn[k] - mx[k] >= 0;
    end
    return next;
  endfunction

  // grid points at which every layer of layers overlaps
  function automatic bit [31:0] common_points(wac_table_set set, int lead[6], int trail[6],
                                              bit [5:0] layers);
    bit [31:0] points = '0;
    for (int c = 0; c < NumGrid; c++) begin
      int mx = -(1 << 20);
      int mn = 1 << 20;
      for (int layer = 0; layer < NumLayers; layer++) begin
        int s = set.rphi(layer, c);
        if (!layers[layer]) continue;
        if (lead[layer] - s > mx) mx = lead[layer] - s;
        if (trail[layer] - s < mn) mn = trail[layer] - s;
      end
      points[c] = mn - mx >= 0;
    end
    return points;
  endfunction

  // Live P0 lanes of a track whose layers in layers are all taken.
  function automatic bit [7:0] track_lanes(wac_table_set set, int lead[6], int trail[6],
                                           bit [5:0] layers, output int base);
    int       mx[8], mn[8];
    bit [7:0] live;
    if (!seed_lanes(set, 0, lead[0], trail[0], lead[5], trail[5], base, mx, mn, live)) return '0;
    for (int layer = 1; layer < 5; layer++)
      if (layers[layer]) live = take_lanes(set, base, mx, mn, live, layer, lead[layer], trail[layer]);
    return live;
  endfunction

  // Word 5 gives H = 8, so grid points 8 to 23 are high pT and need five hits
  // and the others six. Every track misses one of layers 1 to 4 and lies
  // just above or just below the split in pT, with all its compatible grid
  // points on one side. Those above must come out, those below must not. The
  // tracks below are sent again once the low-pT class also takes five hits,
  // and must then come out, so six of six is what holds them back.
  class wac_test_high_pt_class extends wac_test;
    localparam int HalfWidth = 8;
    localparam bit [31:0] SplitThresholds = 32'h0000_0865;  // H = 8, 6 hits low pT, 5 high pT
    localparam bit [31:0] FiveEverywhere  = 32'h0000_0855;
    localparam bit [31:0] HighPoints = 32'h00ff_ff00;        // 16 - H to 15 + H
    localparam int Phi0Window = 400;

    bit [5:0]      mask_of[int];     // by tag
    bit            above_of[int];
    real           pt_range[2][2];  // [above][low, high]

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 16;
    endfunction

    virtual function void configure();
      env.detector.noise_per_layer = 0;
      env.detector.neighbor_noise = 0;
      foreach (env.detector.ineff[layer]) env.detector.ineff[layer] = 0;
      traffic.stall_pct = 5;
      min_events = num_events + num_events / 2;
    endfunction

    // |rho| in units of rho_max / 31, so grid point c sits at |2c - 31|
    function real pt_of(real grid_units);
      return 0.3 * FieldT / (2.0 * RhoMax * grid_units / 31.0);
    endfunction

    function wac_gen_event split_event(bit [7:0] tag, bit above, int charge, int missing);
      wac_table_set set = env.tables[active_bank];
      for (int tries = 0; tries < 500; tries++) begin
        wac_gen_event ev = blank_event(tag);
        real       units = (above ? 11.5 : 17.0) + $urandom_range(350) / 100.0;
        real       pt = pt_of(units);
        int        lead[6], trail[6], z_lo[6], z_hi[6];
        int        base, mx[8], mn[8];
        bit [5:0]  layers = 6'h3f & ~(6'h1 << missing);
        bit [5:0]  kept;
        bit [7:0]  live;
        bit [31:0] points;
        bit        ok = 1;

        env.detector.add_track(ev, pt, charge, (draw(200) - 100) / 1000.0, (draw(100) - 50) * 1.0,
                               (draw(100) - 50) / 100.0);
        env.detector.finish_event(ev);
        for (int layer = 0; layer < NumLayers; layer++)
          if (!ev.truth[0].has_hit[layer] || ev.truth[0].sector_of_hit[layer] != 0) ok = 0;
        if (!ok) continue;

        // drop the layer, then the hits as this sector sees them
        ev.words[missing].delete();
        ev.words[missing].push_back(empty_word(tag, missing));
        ev.truth[0].has_hit[missing] = 0;
        for (int layer = 0; layer < NumLayers && ok; layer++) begin
          int l[$], t[$], low[$], high[$], which[$];
          set.share_points(ev.words[layer], layer, l, t, low, high, which);
          if (l.size() != int'(layers[layer])) ok = 0;
          else if (layers[layer]) begin
            lead[layer] = l[0];
            trail[layer] = t[0];
            z_lo[layer] = low[0];
            z_hi[layer] = high[0];
          end
        end
        if (!ok) continue;

        // every compatible point on one side, found by P0 and whole in r-z
        points = common_points(set, lead, trail, layers);
        if (points == 0 || (above ? (points & ~HighPoints) : (points & HighPoints)) != 0) continue;
        if (track_lanes(set, lead, trail, layers, base) == '0) continue;
        if (!set.rz_lanes(0, 5, layers, z_lo, z_hi, base, mx, mn, live, kept) || kept != layers) continue;

        if (pt < pt_range[above][0] || pt_range[above][0] == 0.0) pt_range[above][0] = pt;
        if (pt > pt_range[above][1]) pt_range[above][1] = pt;
        $display("INFO %s: tag 0x%02h %s the split, pT %0.2f charge %0d, layer %0d missing, points 0x%08h",
                 name, tag, above ? "above" : "below", pt, charge, missing, points);
        mask_of[tag] = layers;
        above_of[tag] = above;
        return ev;
      end
      return null;
    endfunction

    // reported beats of the truth track, and of anything else
    function void reports(wac_sent_event record, output int truth_beats, output int other_beats,
                          output int lane);
      wac_rx_event rx_event = header_of(record);
      wac_truth    truth = record.ev.truth[0];
      int          phi0 = 32768 + int'(truth.phi0_rad * PhiUnitsPerRad);
      truth_beats = 0;
      other_beats = 0;
      lane = -1;
      if (rx_event == null) return;
      foreach (rx_event.beats[k]) begin
        bit [127:0] beat = rx_event.beats[k];
        if (!is_track(beat)) continue;
        if ((beat_rho(beat) < 0) == (truth.charge > 0) && beat_mask(beat) == mask_of[record.ev.tag] &&
            beat_phi0(beat) - phi0 <= Phi0Window && phi0 - beat_phi0(beat) <= Phi0Window) begin
          truth_beats++;
          lane = beat_rphi_lane(beat);
        end else other_beats++;
      end
    endfunction

    virtual task body();
      wac_sent_event main[$];
      wac_sent_event again[$];
      int            index[$] = '{ParHitThresh};
      bit [31:0]     value[$];
      int            made[2] = '{0, 0};
      int            seen[2] = '{0, 0};
      int            seen_again = 0;

      setup();
      value = '{SplitThresholds};
      retune(index, value);
      check(env.tables[active_bank].hits_needed(16 - HalfWidth) == 5 &&
            env.tables[active_bank].hits_needed(15 + HalfWidth) == 5 &&
            env.tables[active_bank].hits_needed(15 - HalfWidth) == 6 &&
            env.tables[active_bank].hits_needed(16 + HalfWidth) == 6,
            "stimulus: word 5 does not split the grid at H = 8");

      // both sides, both charges, each of layers 1 to 4 missing
      for (int i = 0; i < num_events; i++) begin
        bit           above = (i % 2 == 0);
        int           charge = ((i / 8) % 2 == 0) ? 1 : -1;
        wac_gen_event ev = split_event(next_tag, above, charge, 1 + (i / 2) % 4);
        if (ev == null) begin
          fail("stimulus: no track with its compatible points on one side of the split");
          return;
        end
        main.push_back(send_next(env.cycle + 8 + i * period, ev));
        made[above]++;
      end

      // below the split again, with five hits enough in both classes
      env.wait_t0(main[$]);
      value = '{FiveEverywhere};
      retune(index, value);
      foreach (main[i]) begin
        wac_gen_event twin;
        if (above_of[main[i].ev.tag]) continue;
        twin = retag(main[i].ev, next_tag);
        mask_of[twin.tag] = mask_of[main[i].ev.tag];
        again.push_back(send_next(spaced(env.cycle + 8), twin));
      end
      env.drain();
      check_all_released(1);

      foreach (main[i]) begin
        int  truth_beats, other_beats, lane;
        bit  above = above_of[main[i].ev.tag];
        reports(main[i], truth_beats, other_beats, lane);
        seen[above] += truth_beats;
        check(other_beats == 0, $sformatf("tag 0x%02h: %0d track beats that are not its track",
                                          main[i].ev.tag, other_beats));
        if (above) begin
          check(truth_beats == 1,
                $sformatf("tag 0x%02h: five-hit track above the split reported %0d times", main[i].ev.tag,
                          truth_beats));
          check(lane < 0 || HighPoints[lane],
                $sformatf("tag 0x%02h: reported in lane %0d, outside the high-pT class",
                          main[i].ev.tag, lane));
        end else begin
          check(truth_beats == 0, $sformatf("tag 0x%02h: five-hit track below the split reported",
                                            main[i].ev.tag));
        end
      end
      foreach (again[i]) begin
        int truth_beats, other_beats, lane;
        reports(again[i], truth_beats, other_beats, lane);
        seen_again += truth_beats;
        check(truth_beats == 1 && other_beats == 0,
              $sformatf("tag 0x%02h: below the split with five hits allowed, reported %0d times, %0d other beats",
                        again[i].ev.tag, truth_beats, other_beats));
        check(lane < 0 || !HighPoints[lane],
              $sformatf("tag 0x%02h: track below the split reported in high-pT lane %0d",
                        again[i].ev.tag, lane));
      end
      $display("INFO %s: above the split %0d generated (pT %0.2f to %0.2f), %0d reported", name,
               made[1], pt_range[1][0], pt_range[1][1], seen[1]);
      $display("INFO %s: below the split %0d generated (pT %0.2f to %0.2f), %0d reported", name,
               made[0], pt_range[0][0], pt_range[0][1], seen[0]);
      $display("INFO %s: below the split with five hits allowed, %0d sent, %0d reported", name,
               again.size(), seen_again);
    endtask
  endclass

  // A track whose layer-5 hit lies just inside the left edge of the home
  // sector, and one more layer-5 cluster just across it in the left
  // neighbor, on the track's z segment. Both sectors see a layer-5 hit that
  // fits, so the left sector must keep the track and this one must drop it.
  // The left sector runs through the model on its own links and tables.
  class wac_test_boundary_layer5 extends wac_test_sectors;
    int phi_min = 2;  // track's layer-5 crossing above home_lo, in phi units
    int phi_max = 40;
    int max_tries = 2000;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 8;
    endfunction

    // every seed's layer-5 window reaches across home_lo
    virtual function bit window_placed(int win_lo, int home_lo);
      return win_lo < home_lo;
    endfunction

    int block_of[int];  // noise level of each event, by tag

    virtual function void configure();
      if (noise_levels.size() == 0) noise_levels = '{0.0};
      env.detector.noise_per_layer = 0;
      env.detector.neighbor_noise = 0;
      foreach (env.detector.ineff[layer]) env.detector.ineff[layer] = 0;
      traffic.stall_pct = 5;
      min_events = 2 * num_events * noise_levels.size();
      load_neighbors();
    endfunction

    // one hit of each listed layer on one link of one sector's words
    function bit link_points(wac_table_set set, bit [63:0] share[$], int link, bit [5:0] want,
                             ref int lead[6], ref int trail[6], ref int z_lo[6], ref int z_hi[6]);
      int l[$], t[$], low[$], high[$], which[$];
      bit [5:0] got = '0;
      set.share_points(share, link, l, t, low, high, which);
      foreach (l[i]) begin
        if (!want[which[i]]) continue;
        if (got[which[i]]) return 0;
        got[which[i]] = 1;
        lead[which[i]] = l[i];
        trail[which[i]] = t[i];
        z_lo[which[i]] = low[i];
        z_hi[which[i]] = high[i];
      end
      return got == want;
    endfunction

    // The spec's rules applied to the stimulus: in this sector every seed's
    // layer-5 window is placed as the test wants and overlaps the neighbor's
    // cluster, and the six home hits make a track. In the left sector the
    // neighbor's cluster and the track's hits 0 to 4 make a track.
    function bit both_fit(wac_gen_event ev, output int edge_offset, output int window_start,
                          output int cluster_end);
      wac_table_set set = env.tables[active_bank];
      int home_lo = set.param_field(ParHomeLo, 15, 0);
      int lead[6], trail[6], z_lo[6], z_hi[6];
      int x_lead[6], x_trail[6], x_lo[6], x_hi[6];
      int base, mx[8], mn[8];
      bit [5:0] kept;
      bit [7:0] live;
      bit seeded = 0;

      // this sector
      for (int layer = 0; layer < NumLayers; layer++)
        if (!link_points(set, ev.words[layer], layer, 6'h1 << layer, lead, trail, z_lo, z_hi)) return 0;
      if (!link_points(set, ev.words[LinkLeft], LinkLeft, 6'h20, x_lead, x_trail, x_lo, x_hi)) return 0;
      edge_offset = lead[5] + set.tol(5) - home_lo;
      window_start = 1 << 20;
      cluster_end = x_trail[5] - home_lo;
      for (int pair = 0; pair < NumPairs; pair++) begin
        int win_lo, win_hi;
        int inner = inner_of(pair);
        int anchor = anchor_of(pair);
        if (!seed_lanes(set, pair, lead[inner], trail[inner], lead[anchor], trail[anchor], base, mx, mn,
                        live) || live == '0)
          continue;
        seeded |= (pair == 0);
        road_window(set, base, mx, mn, live, 5, win_lo, win_hi);
        if (!window_placed(win_lo, home_lo) || x_lead[5] > win_hi || x_trail[5] < win_lo) return 0;
        if (win_lo - home_lo < window_start) window_start = win_lo - home_lo;
      end
      if (!seeded || track_lanes(set, lead, trail, 6'h3f, base) == '0) return 0;
      if (!set.rz_lanes(0, 5, 6'h3f, z_lo, z_hi, base, mx, mn, live, kept) || kept != 6'h3f) return 0;

      // the left sector
      if (!link_points(left_tables, ev.left_words[5], 5, 6'h20, lead, trail, z_lo, z_hi)) return 0;
      if (!link_points(left_tables, ev.left_words[LinkRight], LinkRight, 6'h1f, lead, trail, z_lo,
                       z_hi))
        return 0;
      return track_lanes(left_tables, lead, trail, 6'h3f, base) != '0;
    endfunction

    function wac_gen_event edge_event(bit [7:0] tag, output real pt, output int edge_offset,
                                      output int window_start, output int cluster_end);
      for (int tries = 0; tries < max_tries; tries++) begin
        wac_gen_event ev = blank_event(tag);
        real phi5, rho;
        int  zseg;
        bit  ok = 1;
        pt = 4.0 + $urandom_range(1600) / 100.0;
        rho = -0.3 * FieldT / (2.0 * pt);
        phi5 = real'(HomeLo + int'($urandom_range(phi_max, phi_min)) - PhiCentre) / PhiScale;
        env.detector.add_track(ev, pt, 1, phi5 - $asin(radius_mm(5) / 1000.0 * rho),
                               (draw(100) - 50) * 1.0, (draw(100) - 50) / 100.0);
        for (int layer = 0; layer < NumLayers; layer++)
          if (!ev.truth[0].has_hit[layer] || ev.truth[0].sector_of_hit[layer] != 0) ok = 0;
        if (!ok) continue;
        zseg = $rtoi($floor((ev.truth[0].z_mm[5] - real'(ZOriginMm)) / real'(SegLenMm)));
        env.detector.add_cluster(ev, -1, 5, modules_of(5) - 1, 0, Strips - 1, 0, zseg);
        env.detector.finish_event(ev);
        if (both_fit(ev, edge_offset, window_start, cluster_end)) return ev;
      end
      return null;
    endfunction

    // the same track without the neighbor's cluster
    function wac_gen_event without_cluster(wac_gen_event ev, bit [7:0] tag);
      wac_gen_event alone = retag(ev, tag);
      foreach (ev.left_words[link]) begin
        alone.left_words[link] = ev.left_words[link];
        foreach (alone.left_words[link][i]) alone.left_words[link][i][63:56] = tag;
      end
      alone.words[LinkLeft].delete();
      alone.words[LinkLeft].push_back(empty_word(tag, 0));
      alone.left_words[5].delete();
      alone.left_words[5].push_back(empty_word(tag, 5));
      return alone;
    endfunction

    // NOISE
    // Noise goes in once the track and the cluster are placed, in all three
    // sectors, so that the placement rules above still see one hit per layer.
    function void add_noise_after(wac_gen_event ev, real level);
      if (level == 0.0) return;
      env.detector.noise_per_layer = level;
      env.detector.neighbor_noise = 1;
      env.detector.finish_event(ev);
      env.detector.noise_per_layer = 0;
      env.detector.neighbor_noise = 0;
    endfunction

    virtual function string placed_text(real pt, int edge_offset, int window_start,
                                        int cluster_end);
      return $sformatf("pT %0.2f, home layer-5 cluster %0d units inside home_lo", pt, edge_offset);
    endfunction

    // num_events tracks per noise level, each sent with and without the cluster
    function bit make_pairs(string missing, ref wac_gen_event pairs[$], ref bit alone_of[int]);
      foreach (noise_levels[block]) begin
        for (int i = 0; i < num_events; i++) begin
          bit [7:0]     tag = next_tag + 8'(pairs.size());
          real          pt;
          int           edge_offset;
          int           window_start;
          int           cluster_end;
          wac_gen_event ev = edge_event(tag, pt, edge_offset, window_start, cluster_end);
          if (ev == null) begin
            fail(missing);
            return 0;
          end
          add_noise_after(ev, noise_levels[block]);
          $display("INFO %s: tag 0x%02h noise %0.1f, %s", name, ev.tag, noise_levels[block],
                   placed_text(pt, edge_offset, window_start, cluster_end));
          pairs.push_back(ev);
          pairs.push_back(without_cluster(ev, tag + 8'd1));
          alone_of[tag] = 0;
          alone_of[tag+8'd1] = 1;
          block_of[tag] = block;
          block_of[tag+8'd1] = block;
        end
      end
      return 1;
    endfunction

    // Under noise the model decides which sector owns the track, so only the
    // number of reports over the three sectors is checked. This sector's
    // reports are matched by their fitted values, because noise can make
    // tracks of its own.
    function void check_noisy(wac_gen_event ev, wac_rx_event rx_event, bit alone, ref int twice,
                              ref int reports[3]);
      wac_result left = env.probe(left_tables, ev.left_words);
      wac_result right = env.probe(right_tables, ev.right_words);
      int        home = output_reports(rx_event, ev.truth[0]);
      int        from_left = 0;
      int        from_right = 0;
      int        sectors;
      string     what = alone ? "alone" : "with the cluster";
      foreach (left.tracks[k]) if (is_truth(left.tracks[k], -1, ev.truth[0])) from_left++;
      foreach (right.tracks[k]) if (is_truth(right.tracks[k], 1, ev.truth[0])) from_right++;
      reports[0] += from_left;
      reports[1] += home;
      reports[2] += from_right;
      sectors = int'(home > 0) + int'(from_left > 0) + int'(from_right > 0);
      $display("INFO %s: tag 0x%02h (%s, noise %0.1f) reported %0d times here, %0d on the left, %0d on the right",
               name, ev.tag, what, noise_levels[block_of[ev.tag]], home, from_left, from_right);
      if (sectors > 1) begin
        twice++;
        fail($sformatf("tag 0x%02h: track reported by %0d sectors", ev.tag, sectors));
      end
      check(home + from_left + from_right == 1,
            $sformatf("tag 0x%02h: track reported %0d times over three sectors", ev.tag,
                      home + from_left + from_right));
    endfunction

    function void show_noisy(int twice, int reports[3]);
      $display("INFO %s: %0d noisy events, %0d reports on the left, %0d here, %0d on the right, %0d tracks reported by two sectors",
               name, 2 * num_events * (noise_levels.size() - 1), reports[0], reports[1], reports[2],
               twice);
    endfunction

    virtual task body();
      wac_gen_event pairs[$];
      bit           alone_of[int];  // by tag
      int           reported[2][2] = '{default: 0};  // [alone][left]
      int           noisy_reports[3] = '{default: 0};
      int           noisy_twice = 0;
      if (failure != "") return;
      setup();
      if (!make_pairs("stimulus: no track with a fitting layer-5 hit on both sides of the edge", pairs,
                      alone_of))
        return;
      foreach (pairs[i]) void'(send_next(env.cycle + 8 + i * period, pairs[i]));
      env.drain();
      check_all_released(1);

      for (int i = 1; i < env.sent.size(); i++) begin
        wac_gen_event ev = env.sent[i].ev;
        wac_rx_event  rx_event = header_of(env.sent[i]);
        wac_result    left;
        bit           alone = alone_of[ev.tag];
        int           home = track_count(rx_event);
        int           from_left = 0;
        string        who;
        string        what = alone ? "alone" : "with both";
        if (noise_levels[block_of[ev.tag]] != 0.0) begin
          check_noisy(ev, rx_event, alone, noisy_twice, noisy_reports);
          continue;
        end
        left = env.probe(left_tables, ev.left_words);
        foreach (left.tracks[k]) if (is_truth(left.tracks[k], -1, ev.truth[0])) from_left++;
        reported[alone][0] += home;
        reported[alone][1] += from_left;
        who = (home + from_left == 0) ? "no sector" :
              (home == 0) ? "the left sector" : (from_left == 0) ? "this sector" : "both sectors";
        $display("INFO %s: tag 0x%02h (%s) reported by %s (%0d here, %0d on the left)", name, ev.tag,
                 what, who, home, from_left);
        check(home + from_left == 1, $sformatf("tag 0x%02h: track reported %0d times over both sectors",
                                               ev.tag, home + from_left));
        if (alone) begin
          check(home == 1, $sformatf("tag 0x%02h: track without the neighbor cluster not kept here",
                                     ev.tag));
          if (rx_event != null)
            check(!rx_event.flags()[FlagBitXsecDrop],
                  $sformatf("tag 0x%02h: xsec_drop set without a neighbor layer-5 hit", ev.tag));
        end else begin
          check(from_left == 1, $sformatf("tag 0x%02h: the left sector does not keep the track", ev.tag));
          if (rx_event != null && home == 0)
            check(rx_event.flags()[FlagBitXsecDrop], $sformatf("tag 0x%02h: xsec_drop not set", ev.tag));
        end
      end
      $display("INFO %s: %0d tracks with a layer-5 hit on both sides, %0d reports here, %0d on the left",
               name, num_events, reported[0][0], reported[0][1]);
      $display("INFO %s: %0d tracks without the neighbor cluster, %0d reports here, %0d on the left",
               name, num_events, reported[1][0], reported[1][1]);
      if (noise_levels.size() > 1) show_noisy(noisy_twice, noisy_reports);
    endtask
  endclass

  // The left-side mirror of a P2 road that ends below home_hi and still reads
  // a right-neighbor hit. The track crosses layer 5 just inside home_lo, far
  // enough that every seed's layer-5 window starts at or above home_lo, and
  // the left neighbor's last layer-5 strip, widened by its tolerance, reaches
  // into that window. Both sectors then see a fitting layer-5 hit, so the left
  // sector must keep the track and this one must drop it.
  class wac_test_overlap_left extends wac_test_boundary_layer5;
    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      phi_min = 80;
      phi_max = 180;
      max_tries = 4000;
    endfunction

    // every seed's layer-5 window starts at or above home_lo
    virtual function bit window_placed(int win_lo, int home_lo);
      return win_lo >= home_lo;
    endfunction

    virtual function string placed_text(real pt, int edge_offset, int window_start,
                                        int cluster_end);
      return $sformatf("pT %0.2f, windows start %0d units above home_lo, left cluster ends %0d above",
                       pt, window_start, cluster_end);
    endfunction

    // Sectors -1 and +1 run through the model, this sector is the output.
    virtual task body();
      wac_gen_event pairs[$];
      bit           alone_of[int];  // by tag
      int           twice = 0;
      int           noisy_reports[3] = '{default: 0};
      int           noisy_twice = 0;
      if (failure != "") return;
      setup();
      if (!make_pairs("stimulus: no track whose layer-5 windows start inside home_lo and reach the left cluster",
                      pairs, alone_of))
        return;
      foreach (pairs[i]) void'(send_next(env.cycle + 8 + i * period, pairs[i]));
      env.drain();
      check_all_released(1);

      for (int i = 1; i < env.sent.size(); i++) begin
        wac_gen_event ev = env.sent[i].ev;
        wac_rx_event  rx_event = header_of(env.sent[i]);
        wac_result    left;
        wac_result    right;
        bit           alone = alone_of[ev.tag];
        int           home = track_count(rx_event);
        int           from_left = 0;
        int           from_right = 0;
        int           sectors;
        string        what = alone ? "alone" : "with the left cluster";
        if (noise_levels[block_of[ev.tag]] != 0.0) begin
          check_noisy(ev, rx_event, alone, noisy_twice, noisy_reports);
          continue;
        end
        left = env.probe(left_tables, ev.left_words);
        right = env.probe(right_tables, ev.right_words);
        foreach (left.tracks[k]) if (is_truth(left.tracks[k], -1, ev.truth[0])) from_left++;
        foreach (right.tracks[k]) if (is_truth(right.tracks[k], 1, ev.truth[0])) from_right++;
        sectors = int'(home > 0) + int'(from_left > 0) + int'(from_right > 0);
        $display("INFO %s: tag 0x%02h (%s) reported %0d times here, %0d on the left, %0d on the right",
                 name, ev.tag, what, home, from_left, from_right);
        if (sectors > 1) begin
          twice++;
          fail($sformatf("tag 0x%02h: track reported by %0d sectors", ev.tag, sectors));
        end
        check(home + from_left + from_right == 1,
              $sformatf("tag 0x%02h: track reported %0d times over three sectors", ev.tag,
                        home + from_left + from_right));
        if (alone) begin
          check(home == 1, $sformatf("tag 0x%02h: track without the left cluster not kept here",
                                     ev.tag));
        end else begin
          check(from_left == 1, $sformatf("tag 0x%02h: the left sector does not keep the track", ev.tag));
          if (rx_event != null && home == 0)
            check(rx_event.flags()[FlagBitXsecDrop], $sformatf("tag 0x%02h: xsec_drop not set", ev.tag));
        end
      end
      $display("INFO %s: %0d events, %0d tracks reported by two sectors", name, 2 * num_events, twice);
      if (noise_levels.size() > 1) show_noisy(noisy_twice, noisy_reports);
    endtask
  endclass

  // A track with all its hits in the sector right of an edge, its layer-5
  // crossing just inside that sector, and one cluster on the last layer-5
  // strip of the sector left of the edge. The cluster overlaps the layer-5
  // window of every seed of the right sector in phi. Events alternate
  // between windows that cross the edge and windows that stay inside, and
  // between the edge at home_lo, where this sector is the right one, and the
  // edge at home_hi, where it is the left one. The other sector of the edge
  // runs through the model.
  //
  // With z_fits clear the cluster lies in the opposite z segment, out of
  // the layer-5 z reach of the track's inner hits, and gives the left sector
  // no seed. The right sector reaches the left one through it but sees no
  // hit there that fits, so it must keep the track. With z_fits set the
  // cluster is on the track's z segment and the left sector makes the track
  // with it, so the right sector's P0 yields and the left sector reports the
  // track.
  class wac_test_ownership_z extends wac_test_boundary_layer5;
    bit z_fits;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 8;
      max_tries = 4000;
    endfunction

    virtual function void configure();
      super.configure();
      min_events = num_events;
    endfunction

    // The ownership fit of a neighbor's layer-5 hit to an inner hit of a P0
    // or P1 candidate: in phi the candidate's layer-5 window widened on both
    // sides by the inner hit's width, and in z the layer-5 range of every
    // straight line through the inner hit and the luminous window, with a
    // 4 mm margin.
    function bit inner_fit(wac_table_set set, int layer, int lead[6], int trail[6], int z_lo[6],
                           int z_hi[6], int hit_lead, int hit_trail, int hit_lo, int hit_hi,
                           int win_lo, int win_hi);
      int width = trail[layer] - lead[layer];
      int scale = (layer == 0) ? 16384 : 11070;
      int low = set.z0_max() + ((scale * (z_lo[layer] - set.z0_max())) >>> 12) - 4;
      int high = set.z0_min() + ((scale * (z_hi[layer] - set.z0_min())) >>> 12) + 4;
      if (hit_lead > win_hi + width || hit_trail < win_lo - width) return 0;
      return hit_hi >= low && hit_lo <= high;
    endfunction

    // The spec's rules on the stimulus, in each sector's own frame.
    function bit edge_fits(wac_gen_event ev, bit home_right, bit window_inside,
                           output string placement);
      wac_table_set right_set = home_right ? env.tables[active_bank] : right_tables;
      wac_table_set left_set = home_right ? left_tables : env.tables[active_bank];
      bit [63:0]    right_words[NumLinks][$];
      bit [63:0]    left_words[NumLinks][$];
      int           home_lo = right_set.param_field(ParHomeLo, 15, 0);
      int           lead[6], trail[6], z_lo[6], z_hi[6];
      int           x_lead[6], x_trail[6], x_lo[6], x_hi[6];
      int           base, mx[8], mn[8];
      int           p0_lo = 0;
      int           p0_hi = 0;
      bit [5:0]     kept;
      bit [7:0]     live;
      bit           seeded = 0;
      if (home_right) begin
        right_words = ev.words;
        left_words  = ev.left_words;
      end else begin
        right_words = ev.right_words;
        left_words  = ev.words;
      end
      placement = "";

      // right sector: every offered seed's layer-5 window placed and
      // overlapping the cluster in phi, in z only with z_fits
      for (int layer = 0; layer < NumLayers; layer++)
        if (!link_points(right_set, right_words[layer], layer, 6'h1 << layer, lead, trail, z_lo,
                         z_hi))
          return 0;
      if (!link_points(right_set, right_words[LinkLeft], LinkLeft, 6'h20, x_lead, x_trail, x_lo,
                       x_hi))
        return 0;
      for (int pair = 0; pair < NumPairs; pair++) begin
        int win_lo, win_hi, zwin_lo, zwin_hi;
        int inner = inner_of(pair);
        int anchor = anchor_of(pair);
        if (!seed_lanes(right_set, pair, lead[inner], trail[inner], lead[anchor], trail[anchor],
                        base, mx, mn, live) || live == '0)
          continue;
        if (!z_window(right_set, inner, anchor, z_lo, z_hi, 5, zwin_lo, zwin_hi)) continue;
        seeded |= (pair == 0);
        road_window(right_set, base, mx, mn, live, 5, win_lo, win_hi);
        if (pair == 0) begin
          p0_lo = win_lo;
          p0_hi = win_hi;
        end
        if ((win_lo >= home_lo) != window_inside) return 0;
        if (x_lead[5] > win_hi || x_trail[5] < win_lo) return 0;
        if ((x_hi[5] >= zwin_lo && x_lo[5] <= zwin_hi) != z_fits) return 0;
        placement = {placement, $sformatf(" P%0d window %0d to %0d z %0d to %0d,", pair,
                                          win_lo - home_lo, win_hi - home_lo, zwin_lo, zwin_hi)};
      end
      if (!seeded || track_lanes(right_set, lead, trail, 6'h3f, base) == '0) return 0;
      if (!right_set.rz_lanes(0, 5, 6'h3f, z_lo, z_hi, base, mx, mn, live, kept) || kept != 6'h3f)
        return 0;
      placement = $sformatf("%s cluster %0d to %0d z %0d to %0d (phi from home_lo)", placement,
                            x_lead[5] - home_lo, x_trail[5] - home_lo, x_lo[5], x_hi[5]);

      // the right sector's P0 candidate, the one that can yield
      if ((inner_fit(right_set, 0, lead, trail, z_lo, z_hi, x_lead[5], x_trail[5], x_lo[5],
                     x_hi[5], p0_lo, p0_hi) ||
           inner_fit(right_set, 1, lead, trail, z_lo, z_hi, x_lead[5], x_trail[5], x_lo[5],
                     x_hi[5], p0_lo, p0_hi)) != z_fits)
        return 0;

      // left sector: the cluster and the track's hits 0 to 4 make the track
      // with z_fits, and no seed of P0 or P1 without it
      if (!link_points(left_set, left_words[5], 5, 6'h20, lead, trail, z_lo, z_hi)) return 0;
      if (!link_points(left_set, left_words[LinkRight], LinkRight, 6'h1f, lead, trail, z_lo, z_hi))
        return 0;
      if (!z_fits) begin
        for (int inner = 0; inner < 2; inner++)
          if (left_set.rz_lanes(inner, 5, 6'h0, z_lo, z_hi, base, mx, mn, live, kept)) return 0;
        return 1;
      end
      if (track_lanes(left_set, lead, trail, 6'h3f, base) == '0) return 0;
      return left_set.rz_lanes(0, 5, 6'h3f, z_lo, z_hi, base, mx, mn, live, kept) && kept == 6'h3f;
    endfunction

    function wac_gen_event ownership_event(bit [7:0] tag, bit home_right, bit window_inside,
                                           output real pt, output string placement);
      int boundary = home_right ? HomeLo : HomeHi;
      int sector = home_right ? 0 : 1;
      for (int tries = 0; tries < max_tries; tries++) begin
        wac_gen_event ev = blank_event(tag);
        int  offset = window_inside ? int'($urandom_range(180, 80)) : int'($urandom_range(40, 2));
        int  charge = $urandom_range(1) ? 1 : -1;
        real phi5 = real'(boundary + offset - PhiCentre) / PhiScale;
        real rho;
        int  zseg;
        bit  ok = 1;
        pt = 4.0 + $urandom_range(1600) / 100.0;
        rho = -real'(charge) * 0.3 * FieldT / (2.0 * pt);
        env.detector.add_track(ev, pt, charge, phi5 - $asin(radius_mm(5) / 1000.0 * rho),
                               (draw(100) - 50) * 1.0, (draw(100) - 50) / 100.0);
        for (int layer = 0; layer < NumLayers; layer++)
          if (!ev.truth[0].has_hit[layer] || ev.truth[0].sector_of_hit[layer] != sector) ok = 0;
        if (!ok) continue;
        zseg = $rtoi($floor((ev.truth[0].z_mm[5] - real'(ZOriginMm)) / real'(SegLenMm)));
        if (!z_fits) zseg = (zseg + NumZSegs / 2) % NumZSegs;
        env.detector.add_cluster(ev, sector - 1, 5, modules_of(5) - 1, 0, Strips - 1, 0, zseg);
        env.detector.finish_event(ev);
        if (edge_fits(ev, home_right, window_inside, placement)) return ev;
      end
      return null;
    endfunction

    virtual task body();
      bit home_right_of[int];  // by tag
      int reports[2][3] = '{default: 0};  // [home right][left, this sector, right]
      int twice = 0;
      if (failure != "") return;
      setup();
      for (int i = 0; i < num_events; i++) begin
        bit           home_right = (i % 2 == 0);
        bit           window_inside = (i % 4 >= 2);
        string        where = home_right ? "left" : "right";
        string        windows = window_inside ? "inside the right sector" : "across the edge";
        real          pt;
        string        placement;
        wac_gen_event ev = ownership_event(next_tag, home_right, window_inside, pt, placement);
        if (ev == null) begin
          fail($sformatf("stimulus: no track at the %s edge with the cluster placed as the test needs",
                         where));
          return;
        end
        $display("INFO %s: tag 0x%02h pT %0.2f q %0d, %s edge, layer-5 windows %s:%s", name, ev.tag,
                 pt, ev.truth[0].charge, where, windows, placement);
        home_right_of[ev.tag] = home_right;
        void'(send_next(env.cycle + 8 + i * period, ev));
      end
      env.drain();
      check_all_released(1);

      for (int i = 1; i < env.sent.size(); i++) begin
        wac_gen_event ev = env.sent[i].ev;
        wac_rx_event  rx_event = header_of(env.sent[i]);
        wac_result    left = env.probe(left_tables, ev.left_words);
        wac_result    right = env.probe(right_tables, ev.right_words);
        bit           home_right = home_right_of[ev.tag];
        int           home = track_count(rx_event);
        int           from_left = 0;
        int           from_right = 0;
        int           sectors;
        bit           owner_here = (home_right != z_fits);
        bit           dropped_flag;
        string        where = home_right ? "left" : "right";
        foreach (left.tracks[k]) if (is_truth(left.tracks[k], -1, ev.truth[0])) from_left++;
        foreach (right.tracks[k]) if (is_truth(right.tracks[k], 1, ev.truth[0])) from_right++;
        reports[home_right][0] += from_left;
        reports[home_right][1] += home;
        reports[home_right][2] += from_right;
        sectors = int'(home > 0) + int'(from_left > 0) + int'(from_right > 0);
        $display("INFO %s: tag 0x%02h (%s edge) reported %0d times here, %0d on the left, %0d on the right",
                 name, ev.tag, where, home, from_left, from_right);
        if (sectors > 1) begin
          twice++;
          fail($sformatf("tag 0x%02h: track reported by %0d sectors", ev.tag, sectors));
        end
        check(home + from_left + from_right == 1,
              $sformatf("tag 0x%02h: track reported %0d times over three sectors", ev.tag,
                        home + from_left + from_right));

        // owner and xsec_drop of the right sector of the edge
        if (owner_here)
          check(home == 1, $sformatf("tag 0x%02h: this sector does not keep the track", ev.tag));
        else if (home_right)
          check(from_left == 1,
                $sformatf("tag 0x%02h: the left sector does not keep the track", ev.tag));
        else
          check(from_right == 1,
                $sformatf("tag 0x%02h: the right sector does not keep the track", ev.tag));
        dropped_flag = home_right ? (rx_event != null && rx_event.flags()[FlagBitXsecDrop]) :
                                    right.flags[FlagXsecDrop];
        check(dropped_flag == z_fits,
              $sformatf("tag 0x%02h: xsec_drop %0b in the right sector of the edge, expected %0b",
                        ev.tag, dropped_flag, z_fits));
      end
      for (int home_right = 1; home_right >= 0; home_right--) begin
        string where = home_right ? "left" : "right";
        $display("INFO %s: %s edge, %0d tracks, %0d reports on the left, %0d here, %0d on the right",
                 name, where, num_events / 2, reports[home_right][0], reports[home_right][1],
                 reports[home_right][2]);
      end
      $display("INFO %s: %0d events, %0d tracks reported by two sectors", name, num_events, twice);
    endtask
  endclass

  `include "wac_tb_tests_entry.svh"
  `include "wac_tb_tests_mutants.svh"
  `include "wac_tb_tests_stress.svh"
  `include "wac_tb_tests_efficiency.svh"
  `include "wac_tb_tests_cover.svh"
  `include "wac_tb_tests_disk.svh"
  `include "wac_tb_tests_arming.svh"
  `include "wac_tb_tests_own.svh"
  `include "wac_tb_tests_own_pair.svh"
  `include "wac_tb_tests_study.svh"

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
        edit.extra_hits = 7;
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
      "lowest_pt_crosses_neighbor", "no_track_in_two_sectors",
      "no_track_in_two_sectors_overlap": begin
        sectors = new(name, vif, seed);
        sectors.crossing = (name == "lowest_pt_crosses_neighbor");
        return sectors;
      end
      "efficiency_smoke": begin
        wac_test_efficiency_smoke test = new(name, vif, seed);
        return test;
      end
      "rz_edge_min_equals_max": begin
        wac_test_rz_edge_min_equals_max test = new(name, vif, seed);
        return test;
      end
      "rz_z0_window_inside", "rz_z0_window_outside": begin
        wac_test_rz_z0_window test = new(name, vif, seed);
        test.outside = (name == "rz_z0_window_outside");
        return test;
      end
      "rz_noise_fits_phi_not_z": begin
        wac_test_rz_noise_fits_phi_not_z test = new(name, vif, seed);
        return test;
      end
      "caps_overflow_then_clean_rz": begin
        wac_test_caps_overflow_then_clean test = new(name, vif, seed);
        test.back_end = 1;
        return test;
      end
      "random_caps_back_end": begin
        wac_test_random_caps_back_end test = new(name, vif, seed);
        return test;
      end
      "dedupe_shared_hits": begin
        wac_test_dedupe_shared_hits test = new(name, vif, seed);
        return test;
      end
      "select_on_threshold": begin
        wac_test_select_on_threshold test = new(name, vif, seed);
        return test;
      end
      "select_nine_in_class": begin
        wac_test_select_nine_in_class test = new(name, vif, seed);
        return test;
      end
      "select_both_charges": begin
        wac_test_select_both_charges test = new(name, vif, seed);
        return test;
      end
      "tracks_32_on_time": begin
        wac_test_tracks_32_on_time test = new(name, vif, seed);
        return test;
      end
      "fit_noise_chi2": begin
        wac_test_fit_noise_chi2 test = new(name, vif, seed);
        return test;
      end
      "fit_accuracy": begin
        wac_test_fit_accuracy test = new(name, vif, seed);
        return test;
      end
      "bank_switch_thresholds_mid_event": begin
        wac_test_bank_switch_thresholds_mid_event test = new(name, vif, seed);
        return test;
      end
      "reset_first_cycle": begin
        wac_test_reset_first_cycle test = new(name, vif, seed);
        return test;
      end
      "high_pt_class_six_of_six": begin
        wac_test_high_pt_class test = new(name, vif, seed);
        return test;
      end
      "boundary_layer5_both_sides": begin
        wac_test_boundary_layer5 test = new(name, vif, seed);
        test.noise_levels = '{0.0, 3.0, 8.0};
        return test;
      end
      "no_track_in_two_sectors_overlap_left": begin
        wac_test_overlap_left test = new(name, vif, seed);
        test.noise_levels = '{0.0, 3.0, 8.0};
        return test;
      end
      "ownership_z_incompatible_left", "ownership_z_compatible_left": begin
        wac_test_ownership_z test = new(name, vif, seed);
        test.z_fits = (name == "ownership_z_compatible_left");
        return test;
      end
      "own_study": begin
        wac_test_own_study study = new(name, vif, seed);
        string             target;
        if (!$value$plusargs("STUDY=%s", target)) return null;
        study.target = wac_make_test(target, vif, seed);
        return (study.target == null) ? null : study;
      end
      default: begin
        wac_test test = wac_make_entry_test(name, vif, seed);
        if (test == null) test = wac_make_mutant_test(name, vif, seed);
        if (test == null) test = wac_make_stress_test(name, vif, seed);
        if (test == null) test = wac_make_efficiency_test(name, vif, seed);
        if (test == null) test = wac_make_cover_test(name, vif, seed);
        if (test == null) test = wac_make_disk_test(name, vif, seed);
        if (test == null) test = wac_make_framing_test(name, vif, seed);
        if (test == null) test = wac_make_own_test(name, vif, seed);
        if (test == null) test = wac_make_own_pair_test(name, vif, seed);
        return test;
      end
    endcase
  endfunction

endpackage
