  // ==========================================================================
  // COVER POINT WATCHES
  // ==========================================================================
  // These cover points show nothing at the ports. The tests read the same
  // condition through the hierarchy to confirm that their stimulus got
  // there, and take no expected value from it.
  typedef enum int {
    WatchForcedInNewEvent,
    WatchUnacceptedJoin,
    WatchSecondOpened,
    WatchReopened,
    WatchSpillSeen,
    WatchLeftQueueFull,
    WatchHeaderAfterLast,
    WatchThreeNewSeqs,
    WatchEventHeld,
    WatchHandoverAtSummary,
    WatchCounterSaturates,
    WatchForcedWhileDisabled,
    WatchPushedTagOpens,
    ProbeSummary,
    ProbeSeedFlag,
    ProbeStoreFlag
  } cover_watch_e;

  localparam int SpillLink = 3;
  localparam int QueueLayer = 1;

  class wac_cover_watch;
    cover_watch_e point;
    int           hits;

    function new(cover_watch_e point);
      this.point = point;
    endfunction

    // sampled where the testbench samples, after the inputs settle
    task start(virtual wac_tb_if vif);
      fork
        forever begin
          @(negedge vif.clk);
          #(SettleTime);
          if (vif.cover_probe[point] === 1'b1) hits++;
        end
      join_none
    endtask
  endclass

  // ==========================================================================
  // COVER TEST BASE
  // ==========================================================================
  class wac_test_cover extends wac_test;
    wac_cover_watch watches[$];

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
    endfunction

    task watch(cover_watch_e point);
      wac_cover_watch one = new(point);
      one.start(vif);
      watches.push_back(one);
    endtask

    function void check_watches();
      foreach (watches[i]) begin
        string point = watches[i].point.name();
        $display("INFO %s: %s seen in %0d cycles", name, point.substr(5, point.len() - 1),
                 watches[i].hits);
        check(watches[i].hits > 0,
              $sformatf("stimulus: %s never seen", point.substr(5, point.len() - 1)));
      end
    endfunction

    function bit [63:0] cluster(bit [7:0] tag, int layer, int module_id, int strip, int zseg = 32);
      link_word_t word = '0;
      word.tag       = tag;
      word.layer     = layer_t'(layer);
      word.module_id = 6'(module_id);
      word.strip     = StripW'(strip);
      word.zseg      = ZSegW'(zseg);
      return word;
    endfunction

    // every link one empty word
    function wac_gen_event empty_event(bit [7:0] tag);
      wac_gen_event ev = blank_event(tag);
      for (int link = 0; link < NumBarrelLinks; link++) ev.words[link].push_back(stray_word(tag, link));
      return ev;
    endfunction

    // The share on the link stops after the word taken at cycle taken, and
    // resume_share lets it go on with its next word at a later cycle.
    task pause_share(int link, longint taken);
      env.wait_until(taken);
      check(env.links[link].current != null,
            $sformatf("stimulus: link %0d has no share in flight at cycle %0d", link, taken));
      if (env.links[link].current == null) return;
      env.links[link].current.stall_pct = 100;
      env.links[link].current.stall_budget = -1;
    endtask

    task resume_share(int link, longint resume);
      env.wait_until(resume - 1);
      if (env.links[link].current != null) env.links[link].current.stall_pct = 0;
    endtask

    // one word as a share of its own
    function wac_link_share push_share(int link, bit [63:0] word, longint earliest);
      wac_link_share share = new();
      share.words.push_back(word);
      share.earliest = earliest;
      env.links[link].queue.push_back(share);
      return share;
    endfunction
  endclass

  // ==========================================================================
  // OUTPUT HANDOVER
  // ==========================================================================
  // The beats after a header are held back by TREADY until exactly the last
  // one is taken in the cycle before the next event's slot, so the next
  // header follows it without a gap.
  class wac_test_cover_header_after_last extends wac_test_cover;
    localparam int Pairs = 3;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 3 * Pairs + 1;
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 2;
      env.detector.noise_per_layer = 4;
      env.detector.pt_min_gev = 4.0;
      min_events = num_events;
    endfunction

    virtual task body();
      setup();
      watch(WatchHeaderAfterLast);
      stream(env.cycle + 8);

      for (int pair = 0; pair < Pairs; pair++) begin
        wac_sent_event first = env.sent[1 + 3 * pair];
        wac_sent_event second = env.sent[2 + 3 * pair];
        longint        slot, next_slot;
        int            beats;
        env.wait_t0(second);
        slot = first.t0 + Latency;
        next_slot = second.t0 + Latency;
        env.wait_until(slot);
        if (env.rx.current == null || env.rx.current.present_cycle != slot) begin
          fail($sformatf("tag 0x%02h: no header at its slot", first.ev.tag));
          continue;
        end
        beats = (env.rx.current.ntracks() == 0) ? 1 : env.rx.current.ntracks();
        env.rx.hold_low(slot + 1, next_slot - 1 - beats);
      end
      env.drain();

      check_all_released(1);
      for (int pair = 0; pair < Pairs; pair++) begin
        wac_rx_event rx_first = header_of(env.sent[1 + 3 * pair]);
        wac_rx_event rx_second = header_of(env.sent[2 + 3 * pair]);
        if (rx_first == null || rx_second == null) continue;
        check(!rx_first.closed_lost() && rx_first.last_cycle == rx_second.present_cycle - 1,
              $sformatf("tag 0x%02h: last beat at %0d, next header at %0d", rx_first.tag(),
                        rx_first.last_cycle, rx_second.present_cycle));
      end
      check_counter(CntLost, 0, "lost events");
      check_watches();
    endtask
  endclass

  // ==========================================================================
  // SELECTOR HANDOVER
  // ==========================================================================
  // An event of 32 tracks is read out for 34 cycles after its last fitted
  // track, and an empty event 64 cycles later reaches the selector before
  // that readout ends. It must wait and is handed over with the summary.
  class wac_test_cover_select_held extends wac_test_cover;
    wac_test_tracks_32_on_time full;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 6;
      full = new(name, vif, seed);
    endfunction

    virtual function void configure();
      full.env = env;
      full.configure();
      min_events = num_events;
    endfunction

    virtual task body();
      setup();
      watch(WatchEventHeld);
      watch(WatchHandoverAtSummary);
      for (int i = 0; i < num_events; i++) begin
        wac_gen_event ev = (i % 2 == 0) ? full.full_event(next_tag) : empty_event(next_tag);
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
        int          expected = (i % 2 == 1) ? MaxTracks : 0;
        if (rx_event == null) continue;
        check_selection(rx_event, env.tables[active_bank]);
        check(track_count(rx_event) == expected,
              $sformatf("tag 0x%02h: %0d tracks, expected %0d", rx_event.tag(),
                        track_count(rx_event), expected));
      end
      check_watches();
    endtask
  endclass

  // ==========================================================================
  // COUNTER SATURATION
  // ==========================================================================
  // The lost-event counter is loaded just below saturation through the
  // hierarchy, because 2^32 events cannot be simulated, and the model is
  // told the same value. Three events lost at their slots then saturate it.
  class wac_test_cover_counter_saturates extends wac_test_cover;
    localparam bit [31:0] Preload = 32'hffff_fffd;
    localparam int        Lost = 3;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 8;
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 2;
      env.detector.noise_per_layer = 4;
      env.detector.pt_min_gev = 4.0;
      min_events = num_events - Lost;
    endfunction

    virtual task body();
      longint unsigned total;
      bit [31:0]       value;

      setup();
      watch(WatchCounterSaturates);

      // PRELOAD
      env.read_counter(CntLost, value);
      check(value == 0, $sformatf("lost-event counter %0d before the preload", value));
      total = env.scoreboard.expected_count(CntLost) + env.scoreboard.counter_offset[CntLost];
      vif.lost_preload_value = Preload;
      vif.lost_preload = 1'b1;
      env.tick();
      vif.lost_preload = 1'b0;
      env.scoreboard.counter_offset[CntLost] = total - longint'(Preload);
      env.wait_cycles(2);
      env.read_counter(CntLost, value);
      check(value == Preload, $sformatf("lost-event counter 0x%08h after the preload", value));

      // LOST EVENTS
      stream(env.cycle + 8);
      for (int k = 0; k < Lost; k++) begin
        wac_sent_event record = env.sent[2 + 2 * k];
        env.wait_t0(record);
        env.rx.hold_low(record.t0 + Latency, record.t0 + Latency);
      end
      env.drain();

      for (int k = 0; k < Lost; k++) begin
        wac_rx_event rx_event = header_of(env.sent[2 + 2 * k]);
        check(rx_event != null && !rx_event.taken_in_slot && rx_event.closed_lost(),
              $sformatf("event %0d with TREADY low at its slot not closed as lost", k));
      end
      env.read_counter(CntLost, value);
      check(value == 32'hffff_ffff, $sformatf("lost-event counter 0x%08h, expected 0xffffffff", value));
      check_watches();
    endtask
  endclass

  // ==========================================================================
  // UNACCEPTED JOIN
  // ==========================================================================
  // The block is enabled a few cycles after an event opens while disabled.
  // Its lagging links send their shares after the enable, and that event
  // absorbs them, so it is never released and the next one is released
  // whole.
  class wac_test_cover_unaccepted_join extends wac_test_cover;
    localparam int Target = 3;
    localparam int Lag = 40;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 8;
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 2;
      env.detector.noise_per_layer = 4;
      env.detector.pt_min_gev = 4.0;
      foreach (traffic.lag[link]) traffic.lag[link] = (link inside {2, 3, 4, 5}) ? Lag : 0;
      min_events = num_events - Target - 1;
    endfunction

    virtual task body();
      wac_sent_event target;
      longint        on_cycle;
      int            joined = 0;

      setup(0, 0);
      watch(WatchUnacceptedJoin);
      for (int i = 0; i < num_events; i++) begin
        wac_gen_event ev = env.new_event(next_tag);
        for (int layer = 0; layer < NumHome; layer++) trim_share(ev.words[layer], 14);
        void'(send_next(env.cycle + 8 + i * period, ev));
      end
      target = env.sent[Target];
      env.wait_t0(target);
      ctrl(CtrlEnable);
      on_cycle = env.cycle;
      env.drain();

      for (int link = 0; link < NumLinks; link++) begin
        if (target.shares[link].first_cycle > on_cycle &&
            target.shares[link].last_cycle < target.t0 + env.tables[active_bank].win_in())
          joined++;
      end
      $display("INFO %s: enabled %0d cycles after t0, %0d links sent the whole share after",
               name, on_cycle - target.t0, joined);
      check(joined > 0, "stimulus: no share of the open event came after the enable");
      foreach (env.sent[i]) begin
        wac_rx_event rx_event = header_of(env.sent[i]);
        if (i <= Target) begin
          check(rx_event == null, $sformatf("tag 0x%02h opened while disabled released",
                                            env.sent[i].ev.tag));
          continue;
        end
        check(rx_event != null && rx_event.taken_in_slot,
              $sformatf("tag 0x%02h after the enable not released", env.sent[i].ev.tag));
        if (i == Target + 1)
          check(env.sent[i].taken_after(on_cycle),
                $sformatf("first event after the enable (tag 0x%02h) not whole", env.sent[i].ev.tag));
      end
      check_counter(CntEarly, 0, "early events");
      check_watches();
    endtask
  endclass

  // ==========================================================================
  // LINK SKIPS AN EVENT
  // ==========================================================================
  // Link 5 sends a word of an unknown tag in the cycle in which link 0 opens
  // event A, and never sends its share of A. Framing step 2 ends that share
  // by force (no_tlast in A), and step 5 opens a second event in the same
  // cycle, which is early and dropped.
  class wac_test_cover_link_skips_event extends wac_test_cover;
    localparam int       Skipper = 5;
    localparam bit [7:0] StrayTag = 8'hc3;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 6;
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 2;
      env.detector.noise_per_layer = 4;
      env.detector.pt_min_gev = 4.0;
      min_events = num_events;
    endfunction

    virtual task body();
      wac_sent_event skipped;
      wac_link_share stray;
      wac_rx_event   rx_skipped, rx_after;
      longint        start;

      setup();
      watch(WatchForcedInNewEvent);
      watch(WatchSecondOpened);
      start = env.cycle + 8;
      stream(start, 2);
      skipped = send_next(start + 2 * period);
      void'(env.links[Skipper].queue.pop_back());
      stray = push_share(Skipper, stray_word(StrayTag, Skipper), skipped.start);
      stream(start + 4 * period, num_events - 3);
      env.drain();

      check(skipped.shares[0].first_cycle == skipped.t0 && stray.first_cycle == skipped.t0,
            $sformatf("stimulus: link 0 opened the event at %0d, link %0d sent its word at %0d",
                      skipped.shares[0].first_cycle, Skipper, stray.first_cycle));
      rx_skipped = header_of(skipped);
      rx_after = header_of(env.sent[4]);
      check(rx_skipped != null && rx_skipped.flags()[FlagBitNoTlast],
            $sformatf("tag 0x%02h: no_tlast not set", skipped.ev.tag));
      check(rx_after != null && rx_after.flags()[FlagBitEarly],
            $sformatf("tag 0x%02h: early_prev not set", env.sent[4].ev.tag));
      check(env.rx.find(StrayTag) == null, "the event opened beside A was released");
      check_all_released(1);
      check_counter(CntNoTlast, 1, "missing-TLAST");
      check_counter(CntEarly, 1, "early events");
      check_watches();
    endtask
  endclass

  // ==========================================================================
  // REOPENED SLOT
  // ==========================================================================
  // With both slots free, links 0 to 5 send all of event A in one word, link
  // 6 a word of an unknown tag C and link 7 one of another unknown tag B.
  // Link 0 opens A, link 6 ends A's share by force and opens C in the second
  // slot, and link 7 ends the last share of A, so B opens in the slot that A
  // freed in the same cycle. B and C are early and dropped.
  class wac_test_cover_reopen extends wac_test_cover;
    localparam bit [7:0] SecondTag = 8'hc5;
    localparam bit [7:0] ThirdTag = 8'hc6;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 4;
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 2;
      env.detector.noise_per_layer = 4;
      env.detector.pt_min_gev = 4.0;
      min_events = num_events;
    endfunction

    virtual task body();
      wac_sent_event whole;
      wac_link_share second, third;
      wac_rx_event   rx_whole, rx_after;
      longint        start;

      setup();
      watch(WatchSecondOpened);
      watch(WatchReopened);
      start = env.cycle + 8;
      stream(start, 1);
      whole = send_next(start + period, empty_event(next_tag));
      void'(env.links[LinkLeft].queue.pop_back());
      void'(env.links[LinkRight].queue.pop_back());
      second = push_share(LinkLeft, stray_word(SecondTag, LinkLeft), whole.start);
      third = push_share(LinkRight, stray_word(ThirdTag, LinkRight), whole.start);
      stream(start + 3 * period, num_events - 2);
      env.drain();

      check(whole.shares[0].first_cycle == whole.t0 && second.first_cycle == whole.t0 &&
            third.first_cycle == whole.t0,
            $sformatf("stimulus: A opened at %0d, the unknown tags came at %0d and %0d", whole.t0,
                      second.first_cycle, third.first_cycle));
      rx_whole = header_of(whole);
      rx_after = header_of(env.sent[3]);
      check(rx_whole != null && rx_whole.flags()[FlagBitNoTlast],
            $sformatf("tag 0x%02h: no_tlast not set", whole.ev.tag));
      check(rx_after != null && rx_after.flags()[FlagBitEarly],
            $sformatf("tag 0x%02h: early_prev not set", env.sent[3].ev.tag));
      check(env.rx.find(SecondTag) == null && env.rx.find(ThirdTag) == null,
            "an event opened beside A was released");
      check_all_released(1);
      check_watches();
    endtask
  endclass

  // ==========================================================================
  // SPILL
  // ==========================================================================
  // W_IN is 80 in bank 0 and 8 in bank 1. Event X is framed under bank 0 and
  // event Y, 64 cycles later, under bank 1, so Y closes while X is still
  // open. Link 3 sends X as two clusters of different modules, the second
  // with TLAST in the last cycle of Y's window, and Y's share only after Y
  // has closed. The close then ends Y's share on link 3 in the cycle after
  // the TLAST word that did not merge. A TLAST word one cycle later is left
  // out, because the close then meets X's first cluster still pending in the
  // edge former, which its assertion EndOfOtherShare stops. That case runs
  // alone as window_shrink_close_order.
  class wac_test_cover_spill extends wac_test_cover;
    localparam int ShortWindow = 8;
    int Offsets[$];  // TLAST word against the last cycle of Y

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      if (name == "window_shrink_close_order") Offsets = '{1};
      else Offsets = '{0, -1};
      num_events = 2 * Offsets.size();
    endfunction

    virtual function void configure();
      env.tables[1].words[TblParam][ParWin] = ShortWindow;
      min_events = num_events;
    endfunction

    virtual task body();
      setup();
      if (name == "cover_spill") watch(WatchSpillSeen);
      check(active_bank == 1, "stimulus: the short window is not active after setup");
      foreach (Offsets[round]) begin
        wac_gen_event  long_ev = empty_event(next_tag);
        wac_gen_event  short_ev = empty_event(next_tag + 8'd1);
        wac_sent_event long_sent, short_sent;
        longint        start, last_word;

        ctrl(CtrlEnable | CtrlSwitch);
        start = spaced(env.cycle + 8);
        long_ev.words[SpillLink].delete();
        long_ev.words[SpillLink].push_back(cluster(long_ev.tag, SpillLink, 0, 200));
        long_ev.words[SpillLink].push_back(cluster(long_ev.tag, SpillLink, 2, 200));
        long_sent = send_next(start, long_ev);
        short_sent = send_next(start + period, short_ev);
        void'(env.links[SpillLink].queue.pop_back());
        last_word = short_sent.start + ShortWindow - 1 + Offsets[round];
        void'(push_share(SpillLink, stray_word(short_ev.tag, SpillLink), last_word + 12));

        pause_share(SpillLink, start);
        ctrl(CtrlEnable | CtrlSwitch);
        resume_share(SpillLink, last_word);
        env.wait_until(last_word + 12 + period);
        check(long_sent.shares[SpillLink].last_cycle == last_word &&
              short_sent.t0 == short_sent.start && bank_of(short_sent) == 1 &&
              bank_of(long_sent) == 0,
              $sformatf("stimulus: round %0d, TLAST at %0d, short event at %0d", round,
                        long_sent.shares[SpillLink].last_cycle, short_sent.t0));
      end
      env.drain();

      check_all_released(1);
      foreach (env.rx.events[i])
        check(!env.rx.events[i].flags()[FlagBitNoTlast],
              $sformatf("tag 0x%02h: no_tlast set", env.rx.events[i].tag()));
      check_watches();
    endtask
  endclass

  // ==========================================================================
  // LEFT QUEUE
  // ==========================================================================
  // Event N ends its left share with a single layer-1 cluster, and event N+1
  // starts its left share with layer 1 in the next cycle, so both hits go to
  // bank 7 of layer 1 in consecutive cycles. Home layer 1 of N+1 streams one
  // hit per cycle, and the start of that stream moves by one cycle per round,
  // so in one round a home write to bank 7 stalls the queue between the two.
  class wac_test_cover_left_queue extends wac_test_cover;
    localparam int Rounds = 8;
    localparam int LastLeft = 72;  // N's last left word, cycles after its t0
    localparam int HomeHits = 40;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 2 * Rounds;
    endfunction

    virtual function void configure();
      min_events = num_events;
    endfunction

    virtual task body();
      int top_module = modules_of(QueueLayer) - 1;

      setup();
      watch(WatchLeftQueueFull);
      for (int round = 0; round < Rounds; round++) begin
        wac_gen_event  first = empty_event(next_tag);
        wac_gen_event  second = empty_event(next_tag + 8'd1);
        wac_sent_event first_sent, second_sent;
        longint        start, home_start;

        // N: one layer-0 and one layer-1 cluster from the left neighbor
        start = env.cycle + 8;
        first.words[LinkLeft].delete();
        first.words[LinkLeft].push_back(cluster(first.tag, 0, modules_of(0) - 1, 1000));
        first.words[LinkLeft].push_back(cluster(first.tag, QueueLayer, top_module, 1000));

        // N+1: a run of home hits and four left-neighbor hits, nearest first
        second.words[QueueLayer].delete();
        for (int k = 0; k < HomeHits; k++)
          second.words[QueueLayer].push_back(cluster(second.tag, QueueLayer, 0, 10 + 20 * k));
        second.words[LinkLeft].delete();
        for (int k = 0; k < 4; k++)
          second.words[LinkLeft].push_back(cluster(second.tag, QueueLayer, top_module, 900 - 10 * k));

        home_start = start + LastLeft + 1 - 8 - round;
        first_sent = send_next(start, first);
        second_sent = send_next(home_start, second);
        second_sent.shares[LinkLeft].earliest = start + LastLeft + 1;
        pause_share(LinkLeft, start);
        resume_share(LinkLeft, start + LastLeft);
        env.wait_until(start + LastLeft + 2);
        check(second_sent.t0 == home_start && second_sent.shares[LinkLeft].first_cycle ==
              first_sent.shares[LinkLeft].last_cycle + 1,
              $sformatf("stimulus: round %0d, left shares at %0d and %0d", round,
                        first_sent.shares[LinkLeft].last_cycle,
                        second_sent.shares[LinkLeft].first_cycle));
        env.wait_cycles(2 * period);
      end
      env.drain();

      check_all_released(1);
      check_watches();
    endtask
  endclass

  // ==========================================================================
  // THREE NEW EVENTS AT THE OUTPUT
  // ==========================================================================
  // Three events make their first request to the output scheduler in one
  // cycle: the class counts of an empty event, the seed_cut report of an
  // event without seeds, and the order error of a third event.
  // Each of the three comes at a fixed time after its event's start, which
  // the test measures first on events sent alone and then lines up.
  class wac_test_cover_three_new_seqs extends wac_test_cover;
    localparam int BadWordAt = 20;  // cycles after t0

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 6;
    endfunction

    virtual function void configure();
      env.detector.noise_per_layer = 0;
      env.detector.neighbor_noise = 0;
      foreach (env.tables[bank]) env.tables[bank].words[TblParam][ParPairEnable] = 32'h1;
      min_events = num_events;
    endfunction

    // Sixty-four layer-5 anchors and a block of layer-0 hits, moved until the
    // anchors spend more than the seed budget on inner hits in their bins
    // that make no seed, so that seed_cut is the only flag.
    function wac_gen_event anchors_event(bit [7:0] tag);
      for (int module_id = 0; module_id < modules_of(0); module_id++) begin
        for (int first = 0; first + 64 < Strips; first += 48) begin
          wac_gen_event ev = blank_event(tag);
          wac_result    result;
          for (int i = 0; i < 64; i++) env.detector.add_cluster(ev, 0, 5, 4, 0, 100 + 12 * i, 0, 32);
          for (int i = 0; i < 16; i++)
            env.detector.add_cluster(ev, 0, 0, module_id, 0, first + 4 * i, 0, 32);
          env.detector.finish_event(ev);
          result = env.probe(env.tables[active_bank], ev.words);
          if (result.flags == model_flags_t'(1 << FlagSeedCut)) return ev;
        end
      end
      return null;
    endfunction

    // Two layer-0 clusters of one module with the second lower in phi, which
    // the hit store drops and reports. A reserved module would be dropped by
    // the ingest unit instead, whose flag travels with the event.
    function wac_gen_event order_error_event(bit [7:0] tag);
      wac_gen_event ev = empty_event(tag);
      ev.words[0].delete();
      ev.words[0].push_back(cluster(tag, 0, 0, 500));
      ev.words[0].push_back(cluster(tag, 0, 0, 100));
      return ev;
    endfunction

    function bit summary_now();
      return vif.cover_probe[ProbeSummary];
    endfunction

    function bit seed_flag_now();
      return vif.cover_probe[ProbeSeedFlag];
    endfunction

    function bit store_flag_now();
      return vif.cover_probe[ProbeStoreFlag];
    endfunction

    // cycles from start to the first cycle in which the probe is seen
    task measure(int probe, longint start, output int offset);
      offset = -1;
      while (env.cycle < start + Latency) begin
        env.tick();
        if (env.cycle < start) continue;
        if ((probe == 0 && summary_now()) || (probe == 1 && seed_flag_now()) ||
            (probe == 2 && store_flag_now())) begin
          offset = int'(env.cycle - start);
          return;
        end
      end
    endtask

    function wac_sent_event send_order_error(longint start);
      wac_sent_event record = send_next(start, order_error_event(next_tag));
      record.shares[0].earliest = start + BadWordAt;
      return record;
    endfunction

    virtual task body();
      wac_gen_event  anchors;
      wac_sent_event lined[3];
      int            summary_at, seed_at, store_at;
      longint        start, meet;

      setup();
      watch(WatchThreeNewSeqs);
      anchors = anchors_event(8'h00);
      if (anchors == null) begin
        fail("stimulus: no placement gives seed_cut as the only flag");
        return;
      end

      // TIMES MEASURED ALONE
      start = env.cycle + 8;
      void'(send_next(start, empty_event(next_tag)));
      measure(0, start, summary_at);
      env.wait_until(start + Latency + period);
      start = env.cycle + 8;
      void'(send_next(start, retag(anchors, next_tag)));
      measure(1, start, seed_at);
      env.wait_until(start + Latency + period);
      start = env.cycle + 8;
      void'(send_order_error(start));
      measure(2, start, store_at);
      env.wait_until(start + Latency + period);
      $display("INFO %s: class counts at t0 + %0d, seed_cut at t0 + %0d, order_err at t0 + %0d",
               name, summary_at, seed_at, store_at);
      if (summary_at < 0 || seed_at < 0 || store_at < 0 || summary_at - seed_at < period ||
          seed_at - store_at < period) begin
        fail("stimulus: the three reports cannot be lined up");
        return;
      end

      // LINED UP
      start = env.cycle + 8;
      meet = start + summary_at;
      lined[0] = send_next(start, empty_event(next_tag));
      lined[1] = send_next(meet - seed_at, retag(anchors, next_tag));
      lined[2] = send_order_error(meet - store_at);
      env.drain();

      check_all_released(1);
      foreach (lined[i])
        check(lined[i].t0 == lined[i].start,
              $sformatf("stimulus: event %0d opened at %0d, sent at %0d", i, lined[i].t0,
                        lined[i].start));
      begin
        wac_rx_event rx_event = header_of(lined[2]);
        check(rx_event != null && rx_event.flags()[FlagBitOrderErr],
              $sformatf("tag 0x%02h: order_err not set", lined[2].ev.tag));
        rx_event = header_of(lined[1]);
        check(rx_event != null && rx_event.flags()[FlagBitSeedCut],
              $sformatf("tag 0x%02h: seed_cut not set", lined[1].ev.tag));
      end
      check_watches();
    endtask
  endclass

  // ==========================================================================
  // FORCED END WHILE DISABLED
  // ==========================================================================
  // Link 5 never sends its share of the accepted event A, and the block is
  // disabled once A has opened. Link 5 then sends a word of an unknown tag
  // inside A's window. Its step 2 ends A's share on link 5 by force, so A is
  // released with no_tlast, and the word opens an unaccepted event.
  class wac_test_cover_forced_while_disabled extends wac_test_cover;
    localparam int       Skipper = 5;
    localparam bit [7:0] StrayTag = 8'hc7;
    localparam int       StrayAt = 40;  // cycles after A's start

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 4;
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 2;
      env.detector.noise_per_layer = 4;
      env.detector.pt_min_gev = 4.0;
      min_events = num_events;
    endfunction

    virtual task body();
      wac_sent_event accepted;
      wac_link_share stray;
      wac_rx_event   rx_accepted;
      longint        start, off_cycle;
      int            window;

      setup();
      watch(WatchForcedWhileDisabled);
      window = env.tables[active_bank].win_in();
      start = env.cycle + 8;
      accepted = send_next(start, empty_event(next_tag));
      void'(env.links[Skipper].queue.pop_back());
      stray = push_share(Skipper, stray_word(StrayTag, Skipper), start + StrayAt);

      env.wait_t0(accepted);
      ctrl(0);
      off_cycle = env.cycle;

      // enable once the stray event has closed
      env.wait_until(start + StrayAt + window + 8);
      ctrl(CtrlEnable);
      stream(env.cycle + 8, num_events - 1);
      env.drain();

      check(off_cycle < stray.first_cycle && stray.first_cycle < accepted.t0 + window,
            $sformatf("stimulus: A opened at %0d, disabled at %0d, link %0d sent its word at %0d",
                      accepted.t0, off_cycle, Skipper, stray.first_cycle));
      rx_accepted = header_of(accepted);
      check(rx_accepted != null && rx_accepted.flags()[FlagBitNoTlast],
            $sformatf("tag 0x%02h: no_tlast not set", accepted.ev.tag));
      check(env.rx.find(StrayTag) == null, "the event opened while disabled was released");
      check_all_released(1);
      check_counter(CntNoTlast, 1, "missing-TLAST");
      check_watches();
    endtask
  endclass

  // ==========================================================================
  // PUSHED TAG OPENS
  // ==========================================================================
  // Four empty events framed while disabled fill the history of framed tags.
  // After the enable, link 0 opens X in the cycle in which link 1 sends a
  // word of the oldest of the four. Links are taken in order, so X pushes
  // that tag out of the history before link 1's word is looked up, and the
  // word is no late word. It ends link 1's share of X by force and opens an
  // early event in the second slot, which is dropped.
  class wac_test_cover_pushed_tag_opens extends wac_test_cover;
    localparam int History = 4;
    localparam int Pusher = 0;
    localparam int Opener = 1;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 4;
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 2;
      env.detector.noise_per_layer = 4;
      env.detector.pt_min_gev = 4.0;
      min_events = num_events;
    endfunction

    virtual task body();
      wac_sent_event framed[History];
      wac_sent_event pusher;
      wac_link_share reused;
      wac_rx_event   rx_pusher, rx_after;
      bit [7:0]      oldest;
      longint        start;

      setup(0, 0);
      watch(WatchPushedTagOpens);

      // HISTORY WHILE DISABLED
      start = env.cycle + 8;
      for (int i = 0; i < History; i++)
        framed[i] = send_next(start + i * period, empty_event(next_tag));
      oldest = framed[0].ev.tag;
      env.wait_until(start + History * period);
      ctrl(CtrlEnable);

      // X AND THE OLDEST TAG IN ONE CYCLE
      start = env.cycle + 8;
      pusher = send_next(start, empty_event(next_tag));
      void'(env.links[Opener].queue.pop_back());
      reused = push_share(Opener, stray_word(oldest, Opener), start);
      stream(start + 2 * period, num_events - 1);
      env.drain();

      check(pusher.shares[Pusher].first_cycle == pusher.t0 && reused.first_cycle == pusher.t0,
            $sformatf("stimulus: link %0d opened X at %0d, link %0d sent tag 0x%02h at %0d", Pusher,
                      pusher.shares[Pusher].first_cycle, Opener, oldest, reused.first_cycle));
      foreach (framed[i])
        check(header_of(framed[i]) == null,
              $sformatf("tag 0x%02h framed while disabled released", framed[i].ev.tag));
      rx_pusher = header_of(pusher);
      rx_after = header_of(env.sent[History + 1]);
      check(rx_pusher != null && rx_pusher.flags()[FlagBitNoTlast],
            $sformatf("tag 0x%02h: no_tlast not set", pusher.ev.tag));
      check(rx_after != null && rx_after.flags()[FlagBitEarly],
            $sformatf("tag 0x%02h: early_prev not set", env.sent[History + 1].ev.tag));
      check(env.rx.find(oldest, pusher.t0) == null, "the event opened beside X was released");
      check_all_released(History);
      check_counter(CntNoTlast, 1, "missing-TLAST");
      check_counter(CntEarly, 1, "early events");
      check_watches();
    endtask
  endclass

  // ==========================================================================
  // COVER TESTS
  // ==========================================================================
  function automatic wac_test wac_make_cover_test(string name, virtual wac_tb_if vif,
                                                  int unsigned seed);
    case (name)
      "cover_header_after_last": begin
        wac_test_cover_header_after_last test = new(name, vif, seed);
        return test;
      end
      "cover_select_held": begin
        wac_test_cover_select_held test = new(name, vif, seed);
        return test;
      end
      "cover_counter_saturates": begin
        wac_test_cover_counter_saturates test = new(name, vif, seed);
        return test;
      end
      "cover_unaccepted_join": begin
        wac_test_cover_unaccepted_join test = new(name, vif, seed);
        return test;
      end
      "cover_link_skips_event": begin
        wac_test_cover_link_skips_event test = new(name, vif, seed);
        return test;
      end
      "cover_reopen": begin
        wac_test_cover_reopen test = new(name, vif, seed);
        return test;
      end
      "cover_spill", "window_shrink_close_order": begin
        wac_test_cover_spill test = new(name, vif, seed);
        return test;
      end
      "cover_left_queue": begin
        wac_test_cover_left_queue test = new(name, vif, seed);
        return test;
      end
      "cover_three_new_seqs": begin
        wac_test_cover_three_new_seqs test = new(name, vif, seed);
        return test;
      end
      "cover_forced_while_disabled": begin
        wac_test_cover_forced_while_disabled test = new(name, vif, seed);
        return test;
      end
      "cover_pushed_tag_opens": begin
        wac_test_cover_pushed_tag_opens test = new(name, vif, seed);
        return test;
      end
      default: return null;
    endcase
  endfunction
