  // ==========================================================================
  // RESULT BUFFERS
  // ==========================================================================
  // At most seven accepted events lie between their t0 and their slot,
  // because eight span at least 6 x 64 + 56 = 440 cycles. With one more held
  // on the output all eight buffers are in use, and no event can be refused.
  // Each round holds an event on the output (in mid-event, then at its
  // header) and sends seven behind it, the last at the earliest start.
  // TREADY comes back before that last one is due, so it must have found a
  // buffer. An order error in the first word of each event lets the block
  // write a flag, and take a buffer, as early as it may.
  class wac_test_result_buffers extends wac_test;
    localparam int Behind = 7;  // events sent behind the held one
    localparam int Rounds = 2;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = Rounds * (Behind + 3);
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 4;
      env.detector.noise_per_layer = 4;
      env.detector.pt_min_gev = 4.0;
      min_events = Rounds * 4;  // per round: the held event, the last one and two after it
    endfunction

    // a cluster word of a reserved module ahead of the share of link 0
    function wac_gen_event with_order_error(wac_gen_event ev);
      bit [63:0] word = '0;
      word[63:56] = ev.tag;
      word[50:45] = 6'd8;
      if (ev.words[0].size() == 1 && ev.words[0][0][55]) ev.words[0].delete();
      ev.words[0].push_front(word);
      return ev;
    endfunction

    virtual task body();
      wac_sent_event held[Rounds];
      wac_sent_event behind[Rounds][Behind];
      wac_sent_event after[Rounds][2];
      longint        start;

      setup();
      for (int round = 0; round < Rounds; round++) begin
        longint slot;

        // held event and seven behind it
        start = spaced(env.cycle + 8);
        held[round] = send_next(start);
        for (int k = 0; k < Behind; k++) begin
          longint gap = (k == Behind - 1) ? EventPeriod - StartJitter : EventPeriod;
          start += gap;
          behind[round][k] = send_next(start, with_order_error(env.new_event(next_tag)));
        end

        // The last event's internal start is 8 cycles after its t0, and a gap
        // of 72 lines them up again.
        start += EventPeriod + StartJitter;
        after[round][0] = send_next(start);
        start += EventPeriod;
        after[round][1] = send_next(start);

        // hold from the held event's slot to just past the sixth one behind it
        env.wait_t0(held[round]);
        slot = held[round].t0 + Latency;
        env.rx.hold_low((round == 0) ? slot + 1 : slot, slot + (Behind - 1) * EventPeriod + 4);
        env.wait_t0(after[round][1]);
        check(behind[round][Behind-1].t0 - held[round].t0 ==
              (Behind - 1) * EventPeriod + EventPeriod - StartJitter,
              $sformatf("stimulus: last event starts %0d cycles after the held one",
                        behind[round][Behind-1].t0 - held[round].t0));
      end
      env.drain();

      // CHECKS
      for (int round = 0; round < Rounds; round++) begin
        wac_rx_event rx_held = header_of(held[round]);
        wac_rx_event rx_last = header_of(behind[round][Behind-1]);
        string       where = $sformatf("round %0d", round);

        if (round == 0)
          check(rx_held != null && rx_held.taken_in_slot && !rx_held.closed_lost() &&
                rx_held.last_cycle > rx_held.present_cycle + 1,
                {where, ": held event not sent whole after a stall"});
        else
          check(rx_held != null && !rx_held.taken_in_slot && rx_held.closed_lost(),
                {where, ": event with its header held not closed as lost"});
        for (int k = 0; k < Behind - 1; k++)
          check(header_of(behind[round][k]) == null,
                $sformatf("%s: event %0d behind the held one appeared on the output", where, k));
        check(rx_last != null && rx_last.taken_in_slot,
              {where, ": the event that took the eighth buffer was not released"});
        if (rx_last != null) begin
          check(rx_last.lost() == Behind - 1 + round,
                $sformatf("%s: lost field %0d, expected %0d", where, rx_last.lost(),
                          Behind - 1 + round));
          check(rx_last.flags()[FlagBitOrderErr], {where, ": order_err missing"});
        end
        foreach (after[round][k])
          check(header_of(after[round][k]) != null && header_of(after[round][k]).taken_in_slot,
                $sformatf("%s: event %0d after the hold not released", where, k));
      end

      $display("INFO %s: at most %0d of %0d result buffers in use, %0d events refused a buffer",
               name, env.scoreboard.peak_buffers, NumResultBufs, env.scoreboard.events_refused);
      check(env.scoreboard.peak_buffers == NumResultBufs,
            $sformatf("stimulus: at most %0d result buffers in use", env.scoreboard.peak_buffers));
      check(env.scoreboard.events_refused == 0,
            $sformatf("%0d events refused a result buffer", env.scoreboard.events_refused));
      check_counter(CntLost, Rounds * (Behind - 1) + 1, "lost events");
    endtask
  endclass

  // ==========================================================================
  // CANDIDATE DRAIN
  // ==========================================================================
  // The worst case of the drain before S_FIT: no candidate in the first 32
  // seed steps and two in each of the last 32. Only P0 runs. Layer 5 starts
  // with 32 anchors that find no inner hit, one step each. Eight tracks
  // follow at higher phi, each with eight single-strip layer-0 clusters on
  // adjacent strips, so every track anchor examines exactly two chunks of
  // four compatible inner hits and spends four steps on eight candidates.
  // Duplicate removal then keeps one track per anchor.
  class wac_test_cand_drain extends wac_test;
    localparam int  EmptyAnchors = 32;
    localparam int  Tracks = 8;
    localparam int  InnerHits = 8;  // layer-0 clusters per track
    localparam int  SeedWindow = 400;
    localparam int  WorstEnd = SeedBudget / 2 + MaxCands - 1;  // step of the last r-z entry
    localparam real PhiFirst = -0.118;  // rad from the sector centre
    localparam real PhiLast = 0.168;

    int worst_events;
    int latest_end;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 6;
    endfunction

    virtual function void configure();
      env.detector.noise_per_layer = 0;
      env.detector.neighbor_noise = 0;
      foreach (env.detector.ineff[layer]) env.detector.ineff[layer] = 0.0;
      env.detector.ineff[0] = 1.0;  // layer 0 is placed by hand
      foreach (env.tables[bank]) begin
        env.tables[bank].words[TblParam][ParPairEnable] = 32'h1;
        env.tables[bank].words[TblParam][ParSeedWin0] = SeedWindow;
      end
      min_events = num_events;
    endfunction

    // Seed step at which the last candidate enters r-z, counting one entry
    // per cycle from the step of the first, with the number of candidates
    // and the step of the first.
    function int drain_end(wac_gen_event ev, output int num_cands, output int first_step);
      wac_model       twin = new(ModelHyps);
      wac_event_words words = new();
      wac_event_proc  proc;
      int             last = -1;
      for (int id = 0; id < NumTables; id++)
        twin.load_table(0, id, env.tables[active_bank].words[id]);
      foreach (ev.words[link]) words.words[link] = ev.words[link];
      proc = new(twin.tables[0], ModelHyps);
      proc.run(words);
      num_cands = proc.kept.size();
      first_step = (num_cands > 0) ? proc.kept[0].seed.step : -1;
      foreach (proc.kept[i])
        last = (proc.kept[i].seed.step > last) ? proc.kept[i].seed.step : last + 1;
      return last;
    endfunction

    // eight single-strip clusters of row 0 around the layer-0 crossing
    function bit add_inner_hits(wac_gen_event ev, wac_truth truth);
      real position = (truth.phi_units[0] - real'(PhiCentre)) / PhiScale + SectorRad / 2.0;
      int  global_strip = $rtoi($floor(position / pitch_rad(0)));
      int  module_id = global_strip / Strips;
      int  strip = global_strip % Strips - InnerHits / 2 + 1;
      int  zseg = $rtoi($floor((truth.z_mm[0] - real'(ZOriginMm)) / real'(SegLenMm)));
      if (global_strip < 0 || module_id >= modules_of(0) || strip < 0 ||
          strip + InnerHits > Strips || zseg < 0 || zseg >= NumZSegs)
        return 0;
      for (int k = 0; k < InnerHits; k++)
        env.detector.add_cluster(ev, 0, 0, module_id, 0, strip + k, 0, zseg);
      return 1;
    endfunction

    function wac_gen_event drain_event(bit [7:0] tag, output int best_end);
      wac_gen_event best = null;
      best_end = -1;
      for (int tries = 0; tries < 30; tries++) begin
        wac_gen_event ev = blank_event(tag);
        bit           placed = 1;
        int           end_step, num_cands, first_step;
        for (int i = 0; i < EmptyAnchors; i++)
          env.detector.add_cluster(ev, 0, 5, 0, 0, 40 + 30 * i, 0, NumZSegs / 2);
        for (int track = 0; track < Tracks; track++) begin
          real phi0 = PhiFirst + (PhiLast - PhiFirst) * track / (Tracks - 1) +
                      (draw(40) - 20) / 10000.0;
          env.detector.add_track(ev, 100.0 + draw(200), (draw(1) == 0) ? 1 : -1, phi0,
                                 (draw(120) - 60) * 1.0, (draw(120) - 60) / 100.0);
          placed &= add_inner_hits(ev, ev.truth[$]);
        end
        if (!placed) continue;
        env.detector.finish_event(ev);
        end_step = drain_end(ev, num_cands, first_step);
        if (end_step > best_end) begin
          best = ev;
          best_end = end_step;
        end
        if (num_cands == MaxCands && first_step == SeedBudget / 2) break;
      end
      return best;
    endfunction

    virtual task body();
      setup();
      for (int i = 0; i < num_events; i++) begin
        int           end_step;
        wac_gen_event ev = drain_event(next_tag, end_step);
        if (ev == null) begin
          fail("stimulus: no placement of the tracks in the sector");
          return;
        end
        if (end_step == WorstEnd) worst_events++;
        if (end_step > latest_end) latest_end = end_step;
        void'(send_next(env.cycle + 8 + i * period, ev));
      end
      env.drain();
      check_all_released(1);

      for (int i = 1; i < env.sent.size(); i++) begin
        wac_rx_event rx_event = header_of(env.sent[i]);
        if (rx_event == null) continue;
        check(track_count(rx_event) == Tracks && !rx_event.flags()[FlagBitSeedCut],
              $sformatf("tag 0x%02h: %0d tracks, seed_cut %0b", rx_event.tag(),
                        track_count(rx_event), rx_event.flags()[FlagBitSeedCut]));
      end
      $display("INFO %s: %0d of %0d events at the worst case, last r-z entry at step %0d of %0d",
               name, worst_events, num_events, latest_end, WorstEnd);
      check(worst_events > 0,
            $sformatf("stimulus: last r-z entry at step %0d at most", latest_end));
      check_rz_fit_margin();
    endtask
  endclass

  // ==========================================================================
  // P2 TRACK UNDER ENGINE-A LOAD
  // ==========================================================================
  // Every track but one hits all six layers. A small bundle of tracks at low
  // phi and a dense bundle further up give engine A far more P0 and P1 seeds
  // than the 64 steps can take, and the small bundle gives engine B a run of
  // P2 seeds ahead of the one track that misses layer 5, which only P2 can
  // seed. With engine A first in every step, B gets only the slots that A's
  // items leave at their ends, so every event is chosen where the model with
  // fixed priority loses that track and the model with alternating priority
  // reports it.
  class wac_test_p2_under_load extends wac_test;
    localparam int  Phi0Window = 400;  // phi units between truth and fitted phi0
    localparam real TargetPhi0 = -0.01;  // rad from the sector centre
    localparam int  MaxTries = 300;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 8;
    endfunction

    virtual function void configure();
      env.detector.noise_per_layer = 2;
      env.detector.neighbor_noise = 0;
      foreach (env.detector.ineff[layer]) env.detector.ineff[layer] = 0.0;
      min_events = num_events;
    endfunction

    function wac_event_proc run_model(wac_gen_event ev, bit fixed_priority);
      wac_event_proc  proc = new(env.model.tables[active_bank], ModelHyps);
      wac_event_words words = new();
      words.words = ev.words;
      proc.fixed_priority = fixed_priority;
      proc.run(words);
      return proc;
    endfunction

    // a track beat of layers 0 to 4 at the truth's phi0
    function bit shows_track(bit [127:0] beats[$], wac_truth truth);
      int phi0 = 32768 + int'(truth.phi0_rad * PhiUnitsPerRad);
      foreach (beats[k]) begin
        if (!is_track(beats[k]) || beat_mask(beats[k]) != 6'h1f) continue;
        if (beat_phi0(beats[k]) - phi0 <= Phi0Window && phi0 - beat_phi0(beats[k]) <= Phi0Window)
          return 1;
      end
      return 0;
    endfunction

    function bit model_shows_track(wac_event_proc proc, wac_truth truth);
      bit [127:0] beats[$];
      for (int i = 0; i < proc.num_tracks(); i++) beats.push_back(proc.track_beat(i));
      return shows_track(beats, truth);
    endfunction

    function void add_bundle(wac_gen_event ev, int tracks, real centre, real spread);
      real z0 = (draw(80) - 40) * 1.0;
      real cot = (draw(80) - 40) / 100.0;
      for (int i = 0; i < tracks; i++)
        env.detector.add_track(ev, 3.0 + draw(300) / 100.0, (draw(1) == 0) ? 1 : -1,
                               centre + spread * (draw(200) - 100) / 100.0,
                               z0 + (draw(10) - 5) * 1.0, cot + (draw(4) - 2) / 100.0);
    endfunction

    function wac_gen_event loaded_event(bit [7:0] tag);
      for (int tries = 0; tries < MaxTries; tries++) begin
        wac_gen_event  ev = blank_event(tag);
        wac_truth      target;
        wac_event_proc alternating, fixed;
        int            offered = 0;
        int            ahead = 0;
        bit            ok = 1;

        // track without layer 5
        env.detector.ineff[5] = 1.0;
        env.detector.add_track(ev, 10.0 + draw(100) / 10.0, (draw(1) == 0) ? 1 : -1,
                               TargetPhi0 + (draw(20) - 10) / 1000.0, (draw(100) - 50) * 1.0,
                               (draw(100) - 50) / 100.0);
        env.detector.ineff[5] = 0.0;
        target = ev.truth[0];

        // bundles below and above it in phi
        add_bundle(ev, $urandom_range(8, 3), -0.075, 0.01);
        add_bundle(ev, $urandom_range(20, 10), 0.05, 0.015);
        env.detector.finish_event(ev);

        for (int layer = 0; layer < NumLayers - 1; layer++)
          if (!target.has_hit[layer] || target.sector_of_hit[layer] != 0) ok = 0;
        for (int layer = 0; layer < NumHome; layer++) if (ev.words[layer].size() > MaxHome) ok = 0;
        if (!ok) continue;

        alternating = run_model(ev, 0);
        foreach (alternating.items[0][i]) offered += alternating.items[0][i].seeds.size();
        if (offered <= 2 * SeedBudget || !model_shows_track(alternating, target)) continue;
        fixed = run_model(ev, 1);
        if (model_shows_track(fixed, target)) continue;

        foreach (alternating.items[1][i]) begin
          wac_hit anchor = alternating.store[4][alternating.items[1][i].anchor_addr];
          if (anchor.word == target.word_of_hit[4]) break;
          ahead += alternating.items[1][i].seeds.size();
        end
        $display("INFO %s: tag 0x%02h after %0d tries, engine A offers %0d seeds, engine B %0d ahead of the track",
                 name, tag, tries + 1, offered, ahead);
        return ev;
      end
      return null;
    endfunction

    virtual task body();
      setup();
      for (int i = 0; i < num_events; i++) begin
        wac_gen_event ev = loaded_event(next_tag);
        if (ev == null) begin
          fail("stimulus: no event where fixed priority loses the P2 track");
          return;
        end
        void'(send_next(env.cycle + 8 + i * period, ev));
      end
      env.drain();
      check_all_released(1);

      for (int i = 1; i < env.sent.size(); i++) begin
        wac_rx_event rx_event = header_of(env.sent[i]);
        if (rx_event == null) continue;
        check(rx_event.flags()[FlagBitSeedCut],
              $sformatf("stimulus: tag 0x%02h without seed_cut, so engine A was not over the budget",
                        rx_event.tag()));
        check(shows_track(rx_event.beats, env.sent[i].ev.truth[0]),
              $sformatf("tag 0x%02h: the track without layer 5 was not reported", rx_event.tag()));
      end
    endtask
  endclass

  // ==========================================================================
  // STRESS TESTS
  // ==========================================================================
  function automatic wac_test wac_make_stress_test(string name, virtual wac_tb_if vif,
                                                   int unsigned seed);
    case (name)
      "result_buffers_full": begin
        wac_test_result_buffers test = new(name, vif, seed);
        return test;
      end
      "cand_drain_worst_case": begin
        wac_test_cand_drain test = new(name, vif, seed);
        return test;
      end
      "p2_track_under_engine_a_load": begin
        wac_test_p2_under_load test = new(name, vif, seed);
        return test;
      end
      default: return null;
    endcase
  endfunction
