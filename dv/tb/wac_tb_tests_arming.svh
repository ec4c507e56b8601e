  // ==========================================================================
  // PLACED SHARES
  // ==========================================================================
  // Shares put on each link at fixed cycles, for framing cases that need
  // word-exact timing. Every link is idle when its next share is due, so each
  // share starts exactly in its cycle.
  class wac_test_placed extends wac_test;
    localparam int EventTries = 200;

    wac_sent_event placed[int];  // by tag

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
    endfunction

    // The first piece of a share is the one its event's record keeps.
    function wac_link_share put(bit [7:0] tag, int link, bit [63:0] words[$], longint at,
                                bit hold_tlast = 0);
      wac_link_share share = new();
      share.words = words;
      share.earliest = at;
      share.hold_tlast = hold_tlast;
      env.links[link].queue.push_back(share);
      if (!placed.exists(tag)) begin
        wac_sent_event record = new();
        record.ev = blank_event(tag);
        record.start = at;
        foreach (record.shares[i]) record.shares[i] = new();
        placed[tag] = record;
        env.sent.push_back(record);
      end
      if (placed[tag].shares[link].words.size() == 0) placed[tag].shares[link] = share;
      foreach (words[i]) placed[tag].ev.words[link].push_back(words[i]);
      return share;
    endfunction

    function void put_empty(bit [7:0] tag, int link, longint at, bit hold_tlast = 0);
      bit [63:0] words[$];
      words.push_back(stray_word(tag, link));
      void'(put(tag, link, words, at, hold_tlast));
    endfunction

    // headers in output order must carry exactly these tags
    function void check_released_tags(int tags[$]);
      string seen = "";
      bit    same = env.rx.events.size() == tags.size();
      foreach (env.rx.events[i]) begin
        seen = {seen, $sformatf(" 0x%02h", env.rx.events[i].tag())};
        if (i < tags.size() && env.rx.events[i].tag() != tags[i]) same = 0;
        if (!env.rx.events[i].taken_in_slot)
          fail($sformatf("tag 0x%02h not taken in its slot", env.rx.events[i].tag()));
      end
      check(same, $sformatf("headers of tags%s, expected %0d from 0x%02h", seen, tags.size(),
                            (tags.size() > 0) ? tags[0] : 0));
    endfunction

    // the released beats of an event against the model run on its words alone
    function void check_alone(bit [7:0] tag, string what);
      wac_rx_event rx_event = header_of(placed[tag]);
      wac_result   result = env.probe(env.tables[active_bank], placed[tag].ev.words);
      if (rx_event == null) begin
        fail($sformatf("%s: tag 0x%02h not released", what, tag));
        return;
      end
      check(rx_event.ntracks() == result.tracks.size(),
            $sformatf("%s: tag 0x%02h has %0d tracks, its words alone give %0d", what, tag,
                      rx_event.ntracks(), result.tracks.size()));
      foreach (result.tracks[k]) begin
        if (k >= rx_event.beats.size()) break;
        check(rx_event.beats[k] == result.tracks[k].beat,
              $sformatf("%s: tag 0x%02h track %0d reads %032h, its words alone give %032h", what,
                        tag, k, rx_event.beats[k], result.tracks[k].beat));
      end
    endfunction

    // the released beats of an event against the model run on the given words
    function void check_words(wac_rx_event rx_event, bit [63:0] words[NumLinks][$], string what);
      wac_result result = env.probe(env.tables[active_bank], words);
      check(rx_event.ntracks() == result.tracks.size(),
            $sformatf("%s: %0d tracks, its words give %0d", what, rx_event.ntracks(),
                      result.tracks.size()));
      foreach (result.tracks[k]) begin
        if (k >= rx_event.beats.size()) break;
        check(rx_event.beats[k] == result.tracks[k].beat,
              $sformatf("%s: track %0d reads %032h, its words give %032h", what, k,
                        rx_event.beats[k], result.tracks[k].beat));
      end
    endfunction

    // the header of the tag presented in exactly that cycle and taken in its slot
    function wac_rx_event released_at(bit [7:0] tag, longint cycle);
      foreach (env.rx.events[i])
        if (env.rx.events[i].tag() == tag && env.rx.events[i].present_cycle == cycle &&
            env.rx.events[i].taken_in_slot)
          return env.rx.events[i];
      return null;
    endfunction

    // an event with at least one cluster word on every barrel link
    function wac_gen_event noisy_event(bit [7:0] tag, int min_words = 1, int link_of_min = 0);
      for (int attempt = 0; attempt < EventTries; attempt++) begin
        wac_gen_event ev = env.new_event(tag);
        bit           every = ev.words[link_of_min].size() >= min_words;
        for (int link = 0; link < NumBarrelLinks; link++) begin
          bit cluster = 0;
          foreach (ev.words[link][i]) cluster |= !ev.words[link][i][55];
          every &= cluster;
        end
        if (every) return ev;
      end
      return null;
    endfunction

    // one word a link, the first home cluster on links 0 to 5 and an empty
    // word on the neighbor links
    function wac_gen_event one_word_event(bit [7:0] tag);
      for (int attempt = 0; attempt < EventTries; attempt++) begin
        wac_gen_event ev = env.new_event(tag);
        wac_gen_event twin;
        bit           every = 1;
        for (int link = 0; link < NumHome; link++)
          every &= ev.words[link].size() > 0 && !ev.words[link][0][55];
        if (!every) continue;
        twin = blank_event(tag);
        twin.truth = ev.truth;
        for (int link = 0; link < NumBarrelLinks; link++)
          twin.words[link].push_back((link < NumHome) ? ev.words[link][0] : stray_word(tag, link));
        return twin;
      end
      return null;
    endfunction

    // a share with no event record, for a word that belongs to no new event
    function wac_link_share push_word(int link, bit [63:0] word, longint at);
      wac_link_share share = new();
      share.words.push_back(word);
      share.earliest = at;
      env.links[link].queue.push_back(share);
      return share;
    endfunction
  endclass

  // ==========================================================================
  // LAGGING LINKS AFTER THE ENABLE
  // ==========================================================================
  // The block is enabled before any word. Link 7 runs two events behind the
  // others, and link 3 stalls after its first word of A and sends the rest
  // at E + 320, five events behind. Every stale share comes while its event
  // is in flight, so it is a late word and ends no share. All nine events
  // are released, without links 3 and 7.
  class wac_test_enable_two_behind extends wac_test_placed;
    localparam int NumTags = 9;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
    endfunction

    virtual task body();
      bit [7:0] first = next_tag;
      longint   start;
      longint   resumed;
      int       expected[$];

      setup(0, 0);
      check(env.tables[active_bank].win_in() == 80, "stimulus: W_IN is not 80");
      ctrl(CtrlEnable);
      start = env.cycle + 8;
      resumed = start + 5 * period;

      for (int link = 0; link < NumBarrelLinks; link++) begin
        for (int n = 0; n < NumTags; n++) begin
          bit [7:0] tag = first + 8'(n);
          case (link)
            3: begin
              if (n == 0) begin
                put_empty(tag, link, start, 1);
                put_empty(tag, link, resumed);
              end else begin
                put_empty(tag, link, resumed + n * period);
              end
            end
            7: put_empty(tag, link, start + 2 * period + n * period);
            default: put_empty(tag, link, start + n * period);
          endcase
        end
      end
      next_tag += 8'(NumTags);
      env.drain();

      for (int n = 0; n < NumTags; n++) begin
        bit [7:0]    tag = first + 8'(n);
        bit [63:0]   words[NumLinks][$] = placed[tag].ev.words;
        wac_rx_event rx_event = released_at(tag, start + n * period + Latency);
        expected.push_back(tag);
        if (n == 0) void'(words[3].pop_back());
        else words[3].delete();
        words[7].delete();
        if (rx_event == null) fail($sformatf("A + %0d not released at t0 + 384", n));
        else check_words(rx_event, words, $sformatf("A + %0d", n));
      end
      check_released_tags(expected);

      // nine stale shares on link 7, and A's rest and eight shares on link 3
      check_counter(CntLateWord, 2 * NumTags, "late words");
      check_counter(CntDisabledDrop, 0, "disabled drops");
      check_counter(CntNoTlast, 0, "missing TLAST");
      check_counter(CntEarly, 0, "early events");
      check_counter(CntOverrun, 0, "overrun events");
      check_counter(CntLost, 0, "lost events");
      check_counter(CntEvents, NumTags, "accepted events");
      min_events = NumTags;
    endtask
  endclass

  // Link 2 stalls inside its first share (tag 1) for 360 cycles while the
  // other links send tags 1 to 14 every 64 cycles, and then sends tags 2 to
  // 14 at the contract's 56 cycles apart. Each of its shares comes after its
  // event has closed and before its release, so it is a late word, and
  // every event is released without link 2.
  class wac_test_enable_stalled_share extends wac_test_placed;
    localparam int NumTags = 14;
    localparam int Stall = 360;
    localparam int LagLink = 2;
    localparam int CatchUp = 56;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
    endfunction

    virtual task body();
      longint start;
      int     expected[$];

      setup(0, 0);
      check(env.tables[active_bank].win_in() == 80, "stimulus: W_IN is not 80");
      ctrl(CtrlEnable);
      start = env.cycle + 8;

      for (int link = 0; link < NumBarrelLinks; link++) begin
        for (int tag = 1; tag <= NumTags; tag++) begin
          if (link != LagLink) begin
            put_empty(8'(tag), link, start + (tag - 1) * period);
          end else if (tag == 1) begin
            put_empty(8'(tag), link, start, 1);
            put_empty(8'(tag), link, start + Stall);
          end else begin
            put_empty(8'(tag), link, start + Stall + (tag - 1) * CatchUp);
          end
        end
      end
      env.drain();

      for (int tag = 1; tag <= NumTags; tag++) begin
        bit [63:0]   words[NumLinks][$] = placed[tag].ev.words;
        wac_rx_event rx_event = released_at(8'(tag), start + (tag - 1) * period + Latency);
        expected.push_back(tag);
        if (tag == 1) void'(words[LagLink].pop_back());
        else words[LagLink].delete();
        if (rx_event == null) fail($sformatf("tag %0d not released at t0 + 384", tag));
        else check_words(rx_event, words, $sformatf("tag %0d", tag));
      end
      check_released_tags(expected);
      check_counter(CntLateWord, NumTags, "late words");
      check_counter(CntDisabledDrop, 0, "disabled drops");
      check_counter(CntNoTlast, 0, "missing TLAST");
      check_counter(CntEarly, 0, "early events");
      check_counter(CntOverrun, 0, "overrun events");
      check_counter(CntLost, 0, "lost events");
      check_counter(CntEvents, NumTags, "accepted events");
      min_events = NumTags;
    endtask
  endclass

  // ==========================================================================
  // RECURRING TAG
  // ==========================================================================
  // The block is enabled before any word, and every link sends an empty share
  // of tag 0 in cycle E, which is the first event. Event n (n = 1 to 80)
  // starts at E + 64n with tag 8n mod 256 and noise on every link, so tag 0
  // comes back with events 32 and 64, long after its first event. All 81
  // events must be released.
  class wac_test_enable_tag_recurs extends wac_test_placed;
    localparam int NumEvents = 80;
    localparam int TagStep = 8;

    wac_sent_event events[NumEvents];

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 1;
      env.detector.pt_min_gev = 5.0;
      env.detector.pt_max_gev = 20.0;
      env.detector.noise_per_layer = 3;
      foreach (env.detector.ineff[layer]) env.detector.ineff[layer] = 0;
      min_events = NumEvents + 1;
    endfunction

    virtual task body();
      wac_sent_event first;
      longint        start;

      setup(0, 0);
      check(env.tables[active_bank].win_in() == 80, "stimulus: W_IN is not 80");
      ctrl(CtrlEnable);
      start = env.cycle + 8;
      first = env.send_empty(8'h00, start);
      for (int n = 1; n <= NumEvents; n++) begin
        wac_gen_event ev = noisy_event(8'(TagStep * n));
        if (ev == null) begin
          fail($sformatf("stimulus: no event of tag 0x%02h with a cluster on every link",
                         8'(TagStep * n)));
          return;
        end
        events[n-1] = env.send(ev, start + n * period, traffic);
      end
      env.drain();

      // stimulus timing
      for (int link = 0; link < NumBarrelLinks; link++)
        check(first.shares[link].first_cycle == start,
              $sformatf("stimulus: link %0d sent its tag-0 share at E + %0d", link,
                        first.shares[link].first_cycle - start));
      foreach (events[i]) begin
        for (int link = 0; link < NumBarrelLinks; link++) begin
          wac_link_share share = events[i].shares[link];
          if (share.first_cycle != events[i].start ||
              share.last_cycle != share.first_cycle + share.words.size() - 1) begin
            fail($sformatf("stimulus: event %0d on link %0d taken from E + %0d to E + %0d", i + 1,
                           link, share.first_cycle - start, share.last_cycle - start));
            break;
          end
        end
      end

      // every event in order at its t0 + 384, the first and events 32 and 64 with tag 0
      check(released_at(8'h00, start + Latency) != null, "tag 0 at E not released at E + 384");
      check(released_at(8'h00, start + 32 * period + Latency) != null,
            "tag 0 at E + 2,048 not released at its t0 + 384");
      check(env.rx.events.size() == NumEvents + 1,
            $sformatf("%0d headers, expected %0d", env.rx.events.size(), NumEvents + 1));
      foreach (events[i]) begin
        wac_rx_event rx_event = (i + 1 < env.rx.events.size()) ? env.rx.events[i+1] : null;
        if (rx_event == null) break;
        if (rx_event.tag() != events[i].ev.tag) begin
          fail($sformatf("header %0d carries tag 0x%02h, expected event %0d with tag 0x%02h",
                         i + 2, rx_event.tag(), i + 1, events[i].ev.tag));
          break;
        end
        if (rx_event.present_cycle != events[i].start + Latency || !rx_event.taken_in_slot) begin
          fail($sformatf("event %0d (tag 0x%02h) released at E + %0d, expected E + %0d", i + 1,
                         rx_event.tag(), rx_event.present_cycle - start,
                         events[i].start + Latency - start));
          break;
        end
      end

      check_counter(CntDisabledDrop, 0, "disabled drops");
      check_counter(CntLateWord, 0, "late words");
      check_counter(CntNoTlast, 0, "missing TLAST");
      check_counter(CntEarly, 0, "early events");
      check_counter(CntOverrun, 0, "overrun events");
      check_counter(CntLost, 0, "lost events");
      check_counter(CntEvents, NumEvents + 1, "accepted events");
    endtask
  endclass

  // ==========================================================================
  // LATE WORDS AFTER A RE-ENABLE
  // ==========================================================================
  // CTRL.enable goes to 0 and back while A and A + 1 are in flight and link 7
  // is inside its share of A. Links 0 to 6 send A + 2 after the re-enable.
  // Link 7 then sends the rest of A and its shares of A + 1 and A + 2, each
  // after its event has closed, so all three are late words that set
  // late_word in A + 2. A + 3 is whole on all eight links and carries no flag.
  class wac_test_enable_late_word_after_reenable extends wac_test_placed;
    localparam int NumTags = 4;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 1;
      env.detector.pt_min_gev = 5.0;
      env.detector.pt_max_gev = 20.0;
      env.detector.noise_per_layer = 0;
      foreach (env.detector.ineff[layer]) env.detector.ineff[layer] = 0;
    endfunction

    function void put_first_word(wac_gen_event ev, int link, longint at);
      bit [63:0] words[$];
      if (link < NumHome && ev.words[link].size() > 0) words.push_back(ev.words[link][0]);
      else words.push_back(stray_word(ev.tag, link));
      void'(put(ev.tag, link, words, at));
    endfunction

    virtual task body();
      wac_gen_event events[NumTags];
      longint       start;
      longint       on_cycle;
      longint       home_cycle[NumTags] = '{0, 64, 128, 300};
      int           drops, late, accepted;
      int           expected[$];
      bit [7:0]     first = next_tag;
      wac_rx_event  rx_event;

      setup();
      read_counter_value(CntDisabledDrop, drops);
      read_counter_value(CntLateWord, late);
      read_counter_value(CntEvents, accepted);
      foreach (events[n]) events[n] = env.new_event(first + 8'(n));
      next_tag += 8'(NumTags);
      start = env.cycle + 8;

      for (int link = 0; link < NumHome + 1; link++)
        foreach (events[n]) put_first_word(events[n], link, start + home_cycle[n]);
      put_empty(first, LinkRight, start, 1);
      void'(push_word(LinkRight, stray_word(first, LinkRight), start + 200));
      put_empty(first + 1, LinkRight, start + 210);
      put_empty(first + 2, LinkRight, start + 270);
      put_empty(first + 3, LinkRight, start + 330);

      env.wait_until(start + 96);
      ctrl(0);
      ctrl(CtrlEnable);
      on_cycle = env.cycle;
      check(on_cycle < start + 2 * period, "stimulus: enable written after A + 2 was sent");
      env.drain();

      expected = '{first, first + 1, first + 2, first + 3};
      check_released_tags(expected);
      check(placed[first+3].t0 == start + 300, "stimulus: A + 3 did not start at T + 300");
      for (int n = 0; n < NumTags - 1; n++) begin
        bit [63:0] words[NumLinks][$] = placed[first+n].ev.words;
        if (n > 0) words[LinkRight].delete();
        rx_event = header_of(placed[first+n]);
        if (rx_event != null) check_words(rx_event, words, $sformatf("A + %0d", n));
      end
      rx_event = header_of(placed[first+2]);
      if (rx_event != null)
        check(rx_event.flags()[FlagBitLateWord] && !rx_event.flags()[FlagBitNoTlast],
              $sformatf("A + 2 carries flags 0x%06h, expected late_word alone of the framing flags",
                        rx_event.flags()));
      rx_event = header_of(placed[first+3]);
      if (rx_event != null)
        check(!rx_event.flags()[FlagBitNoTlast] && !rx_event.flags()[FlagBitLateWord] &&
              !rx_event.flags()[FlagBitEarly],
              $sformatf("A + 3 carries flags 0x%06h", rx_event.flags()));
      check_alone(first + 3, "A + 3");
      check_counter(CntDisabledDrop, drops, "disabled drops");
      check_counter(CntLateWord, late + 3, "late words");
      check_counter(CntEvents, accepted + NumTags, "accepted events");
      check_counter(CntNoTlast, 0, "missing TLAST");
      check_counter(CntEarly, 0, "early events");
      check_counter(CntLost, 0, "lost events");
      min_events = NumTags;
    endtask
  endclass

  // ==========================================================================
  // STALE WORD INSIDE A LAGGING SHARE
  // ==========================================================================
  // Every link sends an empty share of A in cycle c, the first event after
  // the enable. Event B starts at c + 64, on link 7 Lag cycles late, and
  // link 7 sends a stale word of A at c + 96, before its share of B. A is in
  // flight, so the word is a late word and ends no share. B and then C, at
  // c + 128 and Lag cycles late on link 7 again, are released whole.
  class wac_test_enable_stale_word_lagging extends wac_test_placed;
    localparam longint Lag = 40;
    localparam longint StaleAt = 96;
    localparam longint ReadDelay = 20;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 1;
      env.detector.pt_min_gev = 5.0;
      env.detector.pt_max_gev = 20.0;
      env.detector.noise_per_layer = 0;
      foreach (env.detector.ineff[layer]) env.detector.ineff[layer] = 0;
    endfunction

    function void put_event(wac_gen_event ev, longint at);
      for (int link = 0; link < NumBarrelLinks; link++) begin
        bit [63:0] words[$] = ev.words[link];
        if (words.size() == 0) words.push_back(stray_word(ev.tag, link));
        void'(put(ev.tag, link, words, (link == LinkRight) ? at + Lag : at));
      end
    endfunction

    virtual task body();
      bit [7:0]      tag_a = next_tag;
      bit [7:0]      tag_b = next_tag + 1;
      bit [7:0]      tag_c = next_tag + 2;
      wac_gen_event  ev_b, ev_c;
      wac_link_share stale;
      wac_rx_event   rx_b;
      longint        start;
      int            value;
      int            expected[$];

      setup(0, 0);
      check(env.tables[active_bank].win_in() == 80, "stimulus: W_IN is not 80");
      ev_b = env.new_event(tag_b);
      ev_c = env.new_event(tag_c);
      next_tag += 3;
      ctrl(CtrlEnable);
      start = env.cycle + 8;

      for (int link = 0; link < NumBarrelLinks; link++) put_empty(tag_a, link, start);
      stale = push_word(LinkRight, stray_word(tag_a, LinkRight), start + StaleAt);
      put_event(ev_b, start + period);
      put_event(ev_c, start + 2 * period);

      // A counter may lag its word by a few cycles, so it is read well after.
      env.wait_until(start + StaleAt + ReadDelay);
      read_counter_value(CntLateWord, value);
      check(value == 1, $sformatf("%0d late words after the stale A on link 7, expected 1", value));
      read_counter_value(CntNoTlast, value);
      check(value == 0, $sformatf("%0d missing TLAST after the stale A on link 7, expected 0",
                                  value));
      check(env.cycle < start + 2 * period, "stimulus: counters read after C started");
      env.drain();

      check(stale.first_cycle == start + StaleAt &&
            placed[tag_b].shares[LinkRight].first_cycle == start + period + Lag,
            $sformatf("stimulus: link 7 sent A at c + %0d and B at c + %0d",
                      stale.first_cycle - start,
                      placed[tag_b].shares[LinkRight].first_cycle - start));
      check(placed[tag_a].t0 == start && placed[tag_b].t0 == start + period &&
            placed[tag_c].t0 == start + 2 * period,
            $sformatf("stimulus: A, B and C taken at c + %0d, %0d and %0d", placed[tag_a].t0 - start,
                      placed[tag_b].t0 - start, placed[tag_c].t0 - start));

      expected = '{tag_a, tag_b, tag_c};
      check_released_tags(expected);
      check_alone(tag_b, "B");
      check_alone(tag_c, "C");
      rx_b = header_of(placed[tag_b]);
      if (rx_b != null)
        check(rx_b.flags()[FlagBitLateWord] && !rx_b.flags()[FlagBitNoTlast],
              $sformatf("B carries flags 0x%06h, expected late_word alone of the framing flags",
                        rx_b.flags()));
      check_counter(CntDisabledDrop, 0, "disabled drops");
      check_counter(CntLateWord, 1, "late words");
      check_counter(CntNoTlast, 0, "missing TLAST");
      check_counter(CntEarly, 0, "early events");
      check_counter(CntEvents, 3, "accepted events");
      min_events = 3;
    endtask
  endclass

  // ==========================================================================
  // LINK FAR BEHIND AFTER THE ENABLE
  // ==========================================================================
  // The block is enabled before any word. Event n (n = 0 to 79) has tag 8n
  // mod 256, noise on every link, and starts at T + 128n. Link 3 sends the
  // first word of event 0 at T and the rest at T + 4,264, and each later
  // share 56 cycles after the one before or at its event's start, whichever
  // is later, so it is on time again from event 60. By T + 4,264 every tag
  // has been framed.
  class wac_test_enable_all_tags_seen extends wac_test_placed;
    localparam int NumEvents = 80;
    localparam int TagStep = 8;
    localparam longint Spacing = 128;
    localparam int LagLink = 3;
    localparam longint RestAt = 4264;
    localparam longint CatchUp = 56;
    localparam int LastAhead = 33;  // last event that closes before link 3 sends again
    localparam int FirstOnTime = 60;

    wac_sent_event events[NumEvents];
    wac_link_share rest;
    longint        start;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 1;
      env.detector.pt_min_gev = 5.0;
      env.detector.pt_max_gev = 20.0;
      env.detector.noise_per_layer = 3;
      foreach (env.detector.ineff[layer]) env.detector.ineff[layer] = 0;
      min_events = LastAhead + 1 + NumEvents - FirstOnTime;
    endfunction

    function longint due(int n);
      return start + n * Spacing;
    endfunction

    function longint lagging_start(int n);
      longint behind = start + RestAt + n * CatchUp;
      if (n == 0) return start;
      return (due(n) > behind) ? due(n) : behind;
    endfunction

    function bit send_events();
      for (int n = 0; n < NumEvents; n++) begin
        wac_gen_event  ev = noisy_event(8'(TagStep * n), (n == 0) ? 2 : 1, LagLink);
        wac_link_share share;
        if (ev == null) begin
          fail($sformatf("stimulus: no event of tag 0x%02h with a cluster on every link",
                         8'(TagStep * n)));
          return 0;
        end
        events[n] = env.send(ev, due(n), traffic);
        events[n].t0 = due(n);
        share = events[n].shares[LagLink];
        share.earliest = lagging_start(n);
        if (n == 0) begin
          rest = new();
          rest.words = share.words;
          void'(rest.words.pop_front());
          rest.earliest = start + RestAt;
          share.words = '{share.words[0]};
          share.hold_tlast = 1;
          env.links[LagLink].queue.push_back(rest);
        end
        if (n > 0 && lagging_start(n) >= due(n) + env.tables[active_bank].win_in())
          note_stale(ev.tag, lagging_start(n));
      end
      return 1;
    endfunction

    // The testbench gives t0 only to a tag unseen for 768 cycles, which
    // the recurring tags defeat, so every t0 is given here. A stale share
    // on link 3 can open an event of its own, and it is recorded as one.
    function void note_stale(bit [7:0] tag, longint at);
      wac_sent_event record = new();
      record.ev = blank_event(tag);
      record.start = at;
      record.t0 = at;
      foreach (record.shares[link]) record.shares[link] = new();
      env.sent.push_back(record);
    endfunction

    function void check_stimulus();
      check(rest.first_cycle == start + RestAt,
            $sformatf("stimulus: link 3 sent the rest of event 0 at T + %0d",
                      rest.first_cycle - start));
      foreach (events[n]) begin
        for (int link = 0; link < NumBarrelLinks; link++) begin
          wac_link_share share = events[n].shares[link];
          longint        at = (link == LagLink) ? lagging_start(n) : due(n);
          if (share.first_cycle != at ||
              share.last_cycle != share.first_cycle + share.words.size() - 1) begin
            fail($sformatf("stimulus: event %0d on link %0d taken from T + %0d to T + %0d, due at T + %0d",
                           n, link, share.first_cycle - start, share.last_cycle - start,
                           at - start));
            return;
          end
        end
      end
    endfunction

    // Events 0 to 33 lack link 3's share past event 0's first word, and
    // events 60 on are whole.
    virtual task check_outcome();
      string missing = "";
      for (int n = 0; n < NumEvents; n++) begin
        bit [63:0]   words[NumLinks][$];
        wac_rx_event rx_event;
        if (n > LastAhead && n < FirstOnTime) continue;
        words = events[n].ev.words;
        if (n == 0) words[LagLink] = '{words[LagLink][0]};
        else if (n <= LastAhead) words[LagLink].delete();
        rx_event = released_at(events[n].ev.tag, due(n) + Latency);
        if (rx_event == null) missing = {missing, $sformatf(" %0d", n)};
        else check_words(rx_event, words, $sformatf("event %0d", n));
      end
      check(missing == "", $sformatf("events not released at t0 + 384:%s", missing));
      check_counter(CntOverrun, 0, "overrun events");
      check_counter(CntLost, 0, "lost events");
    endtask

    virtual task body();
      setup(0, 0);
      check(env.tables[active_bank].win_in() == 80, "stimulus: W_IN is not 80");
      ctrl(CtrlEnable);
      start = env.cycle + 8;
      if (!send_events()) return;
      env.drain();
      check_stimulus();
      check_outcome();
    endtask
  endclass

  // The same stimulus. While link 3 is far behind, its stale shares carry
  // tags that have left the last four framed events, and every event of the
  // other links from 34 to 59 is still expected at its t0 + 384.
  class wac_test_lagging_link_far_behind extends wac_test_enable_all_tags_seen;
    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
    endfunction

    virtual task check_outcome();
      string missing = "";
      int    count = 0;
      for (int n = LastAhead + 1; n < FirstOnTime; n++) begin
        if (released_at(events[n].ev.tag, due(n) + Latency) != null) continue;
        missing = {missing, $sformatf(" %0d", n)};
        count++;
      end
      check(count == 0, $sformatf("%0d of events %0d to %0d not released at t0 + 384:%s", count,
                                  LastAhead + 1, FirstOnTime - 1, missing));
    endtask
  endclass

  // ==========================================================================
  // ENABLE WITH A LINK LAGGING INSIDE THE WINDOW
  // ==========================================================================
  // One-word shares, a home cluster on links 0 to 5 and an empty word on
  // links 6 and 7. Event A + n starts at T + 64n, and link 5 sends its share
  // 76 cycles later, inside the window. The block is disabled, and the
  // access that sets CTRL.enable completes at T + 64 to T + 75, one offset a
  // round. A and A + 1 open while disabled, so link 5's shares of them are
  // absorbed, and A + 2 is the first event, whole.
  class wac_test_enable_lag_inside_window extends wac_test_placed;
    localparam int NumTags = 6;
    localparam int LagLink = 5;
    localparam longint Lag = 76;
    localparam int FirstOffset = 64;
    localparam int LastOffset = 75;
    localparam int FirstAccepted = 2;
    localparam int Rounds = LastOffset - FirstOffset + 1;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 1;
      env.detector.pt_min_gev = 5.0;
      env.detector.pt_max_gev = 20.0;
      env.detector.noise_per_layer = 0;
      foreach (env.detector.ineff[layer]) env.detector.ineff[layer] = 0;
      min_events = Rounds * (NumTags - FirstAccepted);
    endfunction

    virtual task body();
      bit [7:0] first[Rounds];
      longint   start[Rounds];

      setup(0, 0);
      check(env.tables[active_bank].win_in() == 80, "stimulus: W_IN is not 80");

      for (int round = 0; round < Rounds; round++) begin
        int        offset = FirstOffset + round;
        wac_apb_op op;
        first[round] = next_tag;
        next_tag += 8'(NumTags);
        start[round] = env.cycle + 8;
        for (int n = 0; n < NumTags; n++) begin
          wac_gen_event ev = one_word_event(first[round] + 8'(n));
          if (ev == null) begin
            fail("stimulus: no event with a cluster on every home link");
            return;
          end
          for (int link = 0; link < NumBarrelLinks; link++) begin
            bit [63:0] words[$] = ev.words[link];
            longint    at = start[round] + n * period;
            void'(put(ev.tag, link, words, (link == LagLink) ? at + Lag : at));
          end
        end

        // An access posted in cycle c completes at c + 2.
        env.wait_until(start[round] + offset - 2);
        op = env.post(1, RegCtrl, CtrlEnable);
        env.wait_op(op);
        check(!op.slverr && op.cycle == start[round] + offset,
              $sformatf("stimulus: round %0d enabled at T + %0d", round, op.cycle - start[round]));
        env.wait_until(start[round] + (NumTags - 1) * period + Lag + 1);
        ctrl(0);
      end
      env.drain();

      for (int round = 0; round < Rounds; round++) begin
        for (int n = 0; n < NumTags; n++) begin
          bit [7:0]    tag = first[round] + 8'(n);
          string       what = $sformatf("enable at T + %0d: A + %0d", FirstOffset + round, n);
          wac_rx_event rx_event;
          if (n < FirstAccepted) begin
            check(env.rx.find(tag) == null, $sformatf("%s released", what));
            continue;
          end
          rx_event = released_at(tag, start[round] + n * period + Latency);
          if (rx_event == null) begin
            fail($sformatf("%s not released at t0 + 384", what));
            continue;
          end
          check(rx_event.flags()[FlagBitEarly] == 0 && rx_event.flags()[FlagBitNoTlast] == 0,
                $sformatf("%s carries flags 0x%06h", what, rx_event.flags()));
          check_alone(tag, what);
        end
      end

      // A and A + 1 absorb every word of their own, link 5's included
      check_counter(CntDisabledDrop, Rounds * FirstAccepted * NumBarrelLinks, "disabled drops");
      check_counter(CntEvents, Rounds * (NumTags - FirstAccepted), "accepted events");
      check_counter(CntLateWord, 0, "late words");
      check_counter(CntNoTlast, 0, "missing TLAST");
      check_counter(CntEarly, 0, "early events");
      check_counter(CntLost, 0, "lost events");
    endtask
  endclass

  // ==========================================================================
  // LATE TAIL AFTER A CLOSE
  // ==========================================================================
  // Events every 64 cycles with one-word shares at each t0. On link 5 the
  // share of A + 2 stops after its first word and sends its TLAST word d
  // cycles after t0 (d = 81 to 120), after A + 2 has closed and A + 3 has
  // opened, and its share of A + 3 follows in the next cycle. In a second
  // phase link 5 sends every share 70 cycles after its t0, and the share of
  // B + 1 sends its TLAST word at t0 + 100. Each tail is a late word and ends
  // no share, so every event is whole.
  class wac_test_late_tail_after_close extends wac_test_placed;
    localparam int NumTags = 5;
    localparam int TailEvent = 2;
    localparam int LagLink = 5;
    localparam int FirstDelay = 81;
    localparam int LastDelay = 120;
    localparam int DelayStep = 3;
    localparam int Rounds = (LastDelay - FirstDelay) / DelayStep + 1;
    localparam longint CatchUp = 56;
    localparam longint LaggedStart = 70;
    localparam longint LaggedTail = 100;

    bit [7:0]      tags[$];
    longint        starts[$];
    int            tail_of[$];  // index of the tail's event, one a case
    wac_link_share tails[$];
    longint        tail_at[$];

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 1;
      env.detector.pt_min_gev = 5.0;
      env.detector.pt_max_gev = 20.0;
      env.detector.noise_per_layer = 0;
      foreach (env.detector.ineff[layer]) env.detector.ineff[layer] = 0;
      min_events = (Rounds + 1) * NumTags;
    endfunction

    // One round of events from start. Link 5 starts its shares lag cycles
    // after t0, never closer than 56 cycles to its previous share, and the
    // share of event tail_event ends with a TLAST word tail cycles after t0.
    function bit put_round(longint start, longint lag, int tail_event, longint tail,
                           ref longint link_free);
      for (int n = 0; n < NumTags; n++) begin
        wac_gen_event ev = one_word_event(next_tag);
        longint       at = start + n * period;
        longint       lagged = (at + lag > link_free) ? at + lag : link_free;
        next_tag++;
        if (ev == null) begin
          fail("stimulus: no event with a cluster on every home link");
          return 0;
        end
        tags.push_back(ev.tag);
        starts.push_back(at);
        for (int link = 0; link < NumBarrelLinks; link++) begin
          bit [63:0] words[$] = ev.words[link];
          if (link != LagLink) void'(put(ev.tag, link, words, at));
        end
        begin
          bit [63:0] words[$] = ev.words[LagLink];
          void'(put(ev.tag, LagLink, words, lagged, n == tail_event));
        end
        link_free = lagged + CatchUp;
        if (n == tail_event) begin
          tail_of.push_back(tags.size() - 1);
          tail_at.push_back(at + tail);
          tails.push_back(push_word(LagLink, stray_word(ev.tag, LagLink), at + tail));
          if (link_free < at + tail + 1) link_free = at + tail + 1;
        end
      end
      return 1;
    endfunction

    virtual task body();
      longint start;
      longint link_free = 0;

      setup();
      check(env.tables[active_bank].win_in() == 80, "stimulus: W_IN is not 80");
      start = env.cycle + 8;
      for (int round = 0; round < Rounds; round++) begin
        if (!put_round(start, 0, TailEvent, FirstDelay + round * DelayStep, link_free)) return;
        start += (NumTags + 2) * period;
      end
      if (!put_round(start, LaggedStart, 1, LaggedTail, link_free)) return;
      env.drain();

      // stimulus timing
      foreach (tails[i]) begin
        longint t0 = starts[tail_of[i]];
        check(tails[i].first_cycle == tail_at[i] && tail_at[i] >= t0 + 80 &&
              tail_at[i] > starts[tail_of[i]+1],
              $sformatf("stimulus: tail %0d taken at t0 + %0d", i, tails[i].first_cycle - t0));
      end
      foreach (tags[i]) begin
        check(placed[tags[i]].t0 == starts[i],
              $sformatf("stimulus: tag 0x%02h taken at %0d, due at %0d", tags[i],
                        placed[tags[i]].t0, starts[i]));
      end

      // every event whole at its t0 + 384, late_word in the event after each tail
      foreach (tags[i]) begin
        wac_rx_event rx_event = released_at(tags[i], starts[i] + Latency);
        string       what = $sformatf("tag 0x%02h", tags[i]);
        bit          after_tail = 0;
        foreach (tail_of[k]) after_tail |= tail_of[k] + 1 == i;
        if (rx_event == null) begin
          fail($sformatf("%s not released at t0 + 384", what));
          continue;
        end
        check(!rx_event.flags()[FlagBitNoTlast], $sformatf("%s carries no_tlast", what));
        check(rx_event.flags()[FlagBitLateWord] == after_tail,
              $sformatf("%s: late_word %0b, expected %0b", what,
                        rx_event.flags()[FlagBitLateWord], after_tail));
        check_alone(tags[i], what);
      end
      check_counter(CntLateWord, tails.size(), "late words");
      check_counter(CntNoTlast, 0, "missing TLAST");
      check_counter(CntEarly, 0, "early events");
      check_counter(CntLost, 0, "lost events");
      check_counter(CntEvents, tags.size(), "accepted events");
    endtask
  endclass

  // ==========================================================================
  // ROW MERGE ACROSS TWO EVENTS OF ONE LINK
  // ==========================================================================
  // Link 5 leaves its share of A open after a row-1 cluster P on the module,
  // z segment and strips of A + 1's first layer-5 cluster N. Its first word
  // of A + 1, at t0 + join_offset, ends A's share by force, so P must be
  // emitted in A and never pair with N. With at_close set, link 5 joins A + 1
  // at t0 + W_IN, so A's close ends the share in the cycle of N. A carries
  // A + 1's clusters on the other links, so that P changes A's tracks. On the
  // right neighbor link (merge_link 7) the clusters of a layer come in
  // increasing phi as on a home link, and A's right hit must be written in
  // A's store ahead of A + 1's.
  class wac_test_row_merge_two_events extends wac_test_placed;
    localparam int LowerStrips = 32;
    localparam int Tries = 2000;
    localparam int CleanEvents = 3;

    int join_offset = 70;
    int merge_link = 5;
    bit at_close;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 2;
      env.detector.pt_min_gev = 4.0;
      env.detector.pt_max_gev = 20.0;
      env.detector.noise_per_layer = 0;
      env.detector.both_charges = 1;
      foreach (env.detector.ineff[layer]) env.detector.ineff[layer] = 0;
    endfunction

    function bit overlaps(bit [63:0] first_word, bit [63:0] second_word);
      int first_lead, first_trail, second_lead, second_trail;
      env.tables[active_bank].edges(first_word, first_lead, first_trail, merge_link);
      env.tables[active_bank].edges(second_word, second_lead, second_trail, merge_link);
      return ((first_lead > second_lead) ? first_lead : second_lead) <
             ((first_trail < second_trail) ? first_trail : second_trail);
    endfunction

    function bit differs(wac_result first, wac_result second);
      if (first.tracks.size() != second.tracks.size()) return 1;
      foreach (first.tracks[k]) if (first.tracks[k].beat != second.tracks[k].beat) return 1;
      return 0;
    endfunction

    function bit changes_tracks(bit [63:0] words[NumLinks][$], bit [63:0] other[NumLinks][$]);
      return differs(env.probe(env.tables[active_bank], words),
                     env.probe(env.tables[active_bank], other));
    endfunction

    // A + 1, whose share on merge_link opens with a row-0 cluster N that the
    // row-1 copy P overlaps, where merging P into N changes the tracks of
    // A + 1 and dropping P changes those of A.
    function wac_gen_event pick_next(bit [7:0] tag, output wac_gen_event ev_a);
      for (int attempt = 0; attempt < Tries; attempt++) begin
        wac_gen_event ev = env.new_event(tag);
        bit [63:0]    merged[NumLinks][$];
        bit [63:0]    without[NumLinks][$];
        bit [63:0]    first_word, lower, pending;
        if (ev.words[merge_link].size() < 2) continue;
        first_word = ev.words[merge_link][0];
        if (first_word[55] || first_word[44] || int'(first_word[43:32]) < LowerStrips) continue;
        pending = first_word;
        pending[63:56] = tag - 1;
        pending[44] = 1'b1;
        lower = first_word;
        lower[63:56] = tag - 1;
        lower[43:32] = first_word[43:32] - 12'(LowerStrips);
        if (!overlaps(pending, first_word) || overlaps(lower, pending)) continue;

        merged = ev.words;
        merged[merge_link].push_front(pending);
        if (env.probe(env.tables[active_bank], ev.words).tracks.size() == 0 ||
            !changes_tracks(ev.words, merged))
          continue;
        ev_a = retag(ev, tag - 1);
        ev_a.words[merge_link] = '{lower, pending};
        without = ev_a.words;
        without[merge_link] = '{lower};
        if (changes_tracks(ev_a.words, without)) return ev;
      end
      return null;
    endfunction

    // Both events whole and on their own words, A with no_tlast when link
    // 5's word of A + 1 ended its share, then the clean events.
    task check_pair(bit [7:0] tag_a, bit [7:0] tag_b, bit forced, int first_clean);
      wac_rx_event rx_a = header_of(placed[tag_a]);
      wac_rx_event rx_b = header_of(placed[tag_b]);
      check(rx_a != null && rx_a.taken_in_slot, "A not released");
      check(rx_b != null && rx_b.taken_in_slot, "A + 1 not released");
      check_alone(tag_a, "A");
      check_alone(tag_b, "A + 1");
      if (rx_a != null)
        check(rx_a.flags()[FlagBitNoTlast] == forced && !rx_a.flags()[FlagBitLateWord] &&
              !rx_a.flags()[FlagBitOrderErr],
              $sformatf("A: flags 0x%06h, no_tlast expected %0b", rx_a.flags(), forced));
      if (rx_b != null)
        check(!rx_b.flags()[FlagBitNoTlast] && !rx_b.flags()[FlagBitLateWord] &&
              !rx_b.flags()[FlagBitOrderErr], $sformatf("A + 1: flags 0x%06h", rx_b.flags()));
      check_all_released(first_clean);
      check_counter(CntNoTlast, forced, "missing TLAST");
      check_counter(CntLateWord, 0, "late words");
      check_counter(CntOrderErr, 0, "order errors");
      check_counter(CntEarly, 0, "early events");
      check_counter(CntLost, 0, "lost events");
      min_events = 2 + CleanEvents;
    endtask

    virtual task body();
      bit [7:0]      tag_a = next_tag;
      bit [7:0]      tag_b = next_tag + 1;
      wac_gen_event  ev_a, ev_b;
      wac_link_share newer_piece;
      longint        start;
      int            first_clean;

      setup();
      if (at_close) join_offset = env.tables[active_bank].win_in();
      ev_b = pick_next(tag_b, ev_a);
      if (ev_b == null) begin
        fail($sformatf("stimulus: no event whose first row-0 cluster on link %0d changes both events' tracks in a merge",
                       merge_link));
        return;
      end
      next_tag += 2;
      start = env.cycle + 8;

      for (int link = 0; link < NumBarrelLinks; link++) begin
        if (link == merge_link) continue;
        void'(put(tag_a, link, ev_a.words[link], start));
        void'(put(tag_b, link, ev_b.words[link], start + period));
      end
      void'(put(tag_a, merge_link, ev_a.words[merge_link], start + 5, 1));
      newer_piece = put(tag_b, merge_link, ev_b.words[merge_link], start + join_offset);
      first_clean = env.sent.size() + 2;
      stream(start + 3 * period, CleanEvents);
      env.drain();

      check(placed[tag_a].t0 == start && newer_piece.first_cycle == start + join_offset,
            $sformatf("stimulus: A + 1 joined on link %0d at t0 + %0d", merge_link,
                      newer_piece.first_cycle - placed[tag_a].t0));
      check_pair(tag_a, tag_b, !at_close, first_clean);
    endtask
  endclass

  // ==========================================================================
  // PENDING CLUSTER OF THE NEWER EVENT AT A CLOSE
  // ==========================================================================
  // A carries A + 1's clusters on the other links, and link 5 sends one
  // cluster of A without TLAST, which its first word of A + 1 ends by force
  // and emits in A. A + 1's share on link 5 holds a pair Q, R that merges,
  // where a split pair changes its tracks. Link 0 holds its share of A open
  // and sends A + 1 after the close, so A closes at t0 + W_IN with Q, taken
  // in the cycle before, pending on link 5, and R follows one cycle after
  // the close. Q emitted into A would change A's tracks as well. A gets no
  // hit at its close, and Q must still pair with R.
  class wac_test_row_merge_pending_at_end extends wac_test_row_merge_two_events;
    localparam int MaxLead = 9;  // words of A + 1 ahead of Q, so its share starts after A + 1 opens
    localparam int HoldLink = 0;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
    endfunction

    function bit pairs(bit [63:0] first_word, bit [63:0] second_word);
      return !first_word[55] && !second_word[55] && first_word[50:45] == second_word[50:45] &&
             first_word[27:22] == second_word[27:22] && first_word[44] != second_word[44] &&
             overlaps(first_word, second_word);
    endfunction

    // the model's result with the pair split ahead of the given word
    function wac_result probe_split(bit [63:0] words[NumLinks][$], int link, int index);
      wac_model       twin = new(ModelHyps);
      wac_event_words event_words = new();
      wac_result      result = new();
      for (int id = 0; id < NumTables; id++) twin.load_table(0, id, env.tables[active_bank].words[id]);
      foreach (words[k]) begin
        event_words.words[k] = words[k];
        foreach (words[k][i]) event_words.split[k].push_back(k == link && i == index);
      end
      twin.run_event(0, event_words, result);
      return result;
    endfunction

    // A + 1 and the words of A, with Q at the given index of A + 1's share.
    function wac_gen_event pick_pair(bit [7:0] tag, output int index, output wac_gen_event ev_a);
      for (int attempt = 0; attempt < Tries; attempt++) begin
        wac_gen_event ev = env.new_event(tag);
        bit [63:0]    share[$] = ev.words[merge_link];
        bit [63:0]    lower;
        if (share.size() < 2) continue;
        ev_a = retag(ev, tag - 1);
        lower = ev_a.words[merge_link][0];
        lower[43:32] = (lower[43:32] >= 12'(LowerStrips)) ? lower[43:32] - 12'(LowerStrips) : '0;
        ev_a.words[merge_link] = '{lower};
        for (index = 0; index <= MaxLead && index + 1 < share.size(); index++) begin
          bit [63:0] wrong_a[NumLinks][$];
          if (!pairs(share[index], share[index+1])) continue;
          if (index > 0 && pairs(share[index-1], share[index])) continue;
          if (!differs(env.probe(env.tables[active_bank], ev.words),
                       probe_split(ev.words, merge_link, index + 1)))
            continue;
          wrong_a = ev_a.words;
          wrong_a[merge_link].push_back(share[index]);
          if (changes_tracks(ev_a.words, wrong_a)) return ev;
        end
      end
      return null;
    endfunction

    virtual task body();
      bit [7:0]      tag_a = next_tag;
      bit [7:0]      tag_b = next_tag + 1;
      wac_gen_event  ev_a, ev_b;
      int            index;
      bit [63:0]     head[$];
      bit [63:0]     tail[$];
      longint        start;
      longint        close_cycle;
      wac_link_share first_piece, second_piece;
      int            first_clean;

      setup();
      check(env.tables[active_bank].win_in() == 80, "stimulus: W_IN is not 80");
      ev_b = pick_pair(tag_b, index, ev_a);
      if (ev_b == null) begin
        fail($sformatf("stimulus: no event with a merging pair on link %0d whose split changes the tracks",
                       merge_link));
        return;
      end
      next_tag += 2;
      start = env.cycle + 8;
      close_cycle = start + env.tables[active_bank].win_in();

      for (int link = 0; link < NumBarrelLinks; link++) begin
        if (link == merge_link) continue;
        void'(put(tag_a, link, ev_a.words[link], start, link == HoldLink));
        void'(put(tag_b, link, ev_b.words[link], (link == HoldLink) ? close_cycle + 2 : start + period));
      end
      void'(put(tag_a, merge_link, ev_a.words[merge_link], start + 5, 1));
      for (int i = 0; i < ev_b.words[merge_link].size(); i++) begin
        if (i <= index) head.push_back(ev_b.words[merge_link][i]);
        else tail.push_back(ev_b.words[merge_link][i]);
      end
      first_piece = put(tag_b, merge_link, head, close_cycle - 1 - index, 1);
      second_piece = put(tag_b, merge_link, tail, close_cycle + 1);
      first_clean = env.sent.size() + 2;
      stream(start + 3 * period, CleanEvents);
      env.drain();

      check(placed[tag_a].t0 == start && first_piece.first_cycle > placed[tag_b].t0 &&
            first_piece.last_cycle == close_cycle - 1 && second_piece.first_cycle == close_cycle + 1,
            $sformatf("stimulus: link %0d joined A + 1 at t0 + %0d, Q taken at t0 + %0d and R at t0 + %0d",
                      merge_link, first_piece.first_cycle - start, first_piece.last_cycle - start,
                      second_piece.first_cycle - start));
      check_pair(tag_a, tag_b, 1, first_clean);
    endtask
  endclass

  // ==========================================================================
  // PENDING CLUSTER OF THE OLDER EVENT AHEAD OF THE NEWER EVENT'S CLUSTERS
  // ==========================================================================
  // Link 5 sends A's row-0 cluster L and row-1 cluster P without TLAST, so P
  // is still pending when link 5's first word of A + 1 ends A's share by
  // force. P is emitted in A in that cycle, and its lead lies above that of
  // A + 1's first layer-5 hit, so an order check of A + 1 against P would
  // drop that hit. A carries A + 1's clusters on the other links, so that P
  // changes A's tracks. No order error may be counted.
  class wac_test_row_merge_older_pending_after_newer extends wac_test_row_merge_pending_at_end;
    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
    endfunction

    virtual function void configure();
      super.configure();
      env.detector.num_tracks = 3;
    endfunction

    function int lead_of(bit [63:0] word);
      int lead, trail;
      env.tables[active_bank].edges(word, lead, trail, merge_link);
      return lead;
    endfunction

    // lead of the first hit that A + 1's share on merge_link emits
    function int first_hit_lead(bit [63:0] share[$]);
      int lead = lead_of(share[0]);
      if (share.size() > 1 && pairs(share[0], share[1]) && lead_of(share[1]) > lead)
        lead = lead_of(share[1]);
      return lead;
    endfunction

    // A + 1, and A with L and P on merge_link made from one of A + 1's later
    // clusters, P above A + 1's first hit.
    function wac_gen_event pick_events(bit [7:0] tag, output wac_gen_event ev_a);
      for (int attempt = 0; attempt < Tries; attempt++) begin
        wac_gen_event ev = env.new_event(tag);
        bit [63:0]    share[$] = ev.words[merge_link];
        if (share.size() < 2 || share[0][55]) continue;
        for (int source = share.size() - 1; source > 0; source--) begin
          bit [63:0] lower, pending;
          bit [63:0] without[NumLinks][$];
          if (share[source][55] || share[source][44] || int'(share[source][43:32]) < LowerStrips)
            continue;
          pending = share[source];
          pending[63:56] = tag - 1;
          pending[44] = 1'b1;
          lower = share[source];
          lower[63:56] = tag - 1;
          lower[43:32] = share[source][43:32] - 12'(LowerStrips);
          if (overlaps(lower, pending) || lead_of(lower) > lead_of(pending) ||
              first_hit_lead(share) >= lead_of(pending))
            continue;

          ev_a = retag(ev, tag - 1);
          ev_a.words[merge_link] = '{lower, pending};
          without = ev_a.words;
          without[merge_link] = '{lower};
          if (changes_tracks(ev_a.words, without)) return ev;
        end
      end
      return null;
    endfunction

    virtual task body();
      bit [7:0]      tag_a = next_tag;
      bit [7:0]      tag_b = next_tag + 1;
      wac_gen_event  ev_a, ev_b;
      wac_link_share newer_piece;
      longint        start;
      int            first_clean;

      setup();
      ev_b = pick_events(tag_b, ev_a);
      if (ev_b == null) begin
        fail($sformatf("stimulus: no event with a later cluster on link %0d above its first hit whose row-1 copy changes the older event's tracks",
                       merge_link));
        return;
      end
      next_tag += 2;
      start = env.cycle + 8;

      for (int link = 0; link < NumBarrelLinks; link++) begin
        if (link == merge_link) continue;
        void'(put(tag_a, link, ev_a.words[link], start));
        void'(put(tag_b, link, ev_b.words[link], start + period));
      end
      void'(put(tag_a, merge_link, ev_a.words[merge_link], start + 5, 1));
      newer_piece = put(tag_b, merge_link, ev_b.words[merge_link], start + join_offset);
      first_clean = env.sent.size() + 2;
      stream(start + 3 * period, CleanEvents);
      env.drain();

      check(placed[tag_a].t0 == start && newer_piece.first_cycle == start + join_offset,
            $sformatf("stimulus: A + 1 joined on link %0d at t0 + %0d", merge_link,
                      newer_piece.first_cycle - placed[tag_a].t0));
      check_pair(tag_a, tag_b, 1, first_clean);
    endtask
  endclass

  // ==========================================================================
  // WORDS OF AN ACCEPTED EVENT AFTER A DISABLE
  // ==========================================================================
  // Every link sends its share of A from A's t0, and links 1, 3 and 6 stop
  // after half of it and send the rest from t0 + 40. The access that clears
  // CTRL.enable completes between the two halves, so A must keep the words
  // after it and be released whole at t0 + 384. B opens one period after A
  // while disabled, and its words are disabled drops. Clean events follow
  // the enable.
  class wac_test_disable_mid_event_keeps_words extends wac_test_placed;
    localparam int StalledLinks[3] = '{1, 3, 6};
    localparam int MaxWords = 24;  // per share, so that every share of A ends before B
    localparam int RestOffset = 40;
    localparam int OffOffset = 16;
    localparam int CleanEvents = 3;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
    endfunction

    virtual function void configure();
      env.detector.num_tracks = 3;
      env.detector.noise_per_layer = 4;
    endfunction

    function bit stalled(int link);
      foreach (StalledLinks[i]) if (StalledLinks[i] == link) return 1;
      return 0;
    endfunction

    // An event whose stalled shares hold at least two words, and whose
    // tracks change without the words after the stall.
    function wac_gen_event pick_event(bit [7:0] tag);
      for (int attempt = 0; attempt < EventTries; attempt++) begin
        wac_gen_event ev = noisy_event(tag);
        bit [63:0]    heads[NumLinks][$];
        bit           fits = ev != null;
        wac_result    whole, cut;
        for (int link = 0; fits && link < NumBarrelLinks; link++) begin
          fits = ev.words[link].size() <= MaxWords && (!stalled(link) || ev.words[link].size() >= 2);
          heads[link] = ev.words[link];
          if (stalled(link)) heads[link] = ev.words[link][0:ev.words[link].size() / 2 - 1];
        end
        if (!fits) continue;
        whole = env.probe(env.tables[active_bank], ev.words);
        cut = env.probe(env.tables[active_bank], heads);
        if (whole.tracks.size() == 0) continue;
        if (whole.tracks.size() != cut.tracks.size()) return ev;
        foreach (whole.tracks[k]) if (whole.tracks[k].beat != cut.tracks[k].beat) return ev;
      end
      return null;
    endfunction

    virtual task body();
      bit [7:0]      tag_a = next_tag;
      bit [7:0]      tag_b = next_tag + 1;
      wac_gen_event  ev_a, ev_b;
      wac_link_share heads[NumLinks], rests[NumLinks];
      longint        start;
      longint        off_cycle;
      int            b_words = 0;
      int            first_clean;
      wac_rx_event   rx_a;

      setup();
      ev_a = pick_event(tag_a);
      if (ev_a == null) begin
        fail("stimulus: no event whose tracks need the words after the stall");
        return;
      end
      ev_b = env.new_event(tag_b);
      next_tag += 2;
      start = env.cycle + 8;

      for (int link = 0; link < NumBarrelLinks; link++) begin
        bit [63:0] head[$] = ev_a.words[link];
        bit [63:0] rest[$];
        if (stalled(link)) begin
          head = ev_a.words[link][0:ev_a.words[link].size() / 2 - 1];
          rest = ev_a.words[link][ev_a.words[link].size() / 2:$];
        end
        heads[link] = put(tag_a, link, head, start, stalled(link));
        if (stalled(link)) rests[link] = put(tag_a, link, rest, start + RestOffset);
        void'(put(tag_b, link, ev_b.words[link], start + period));
        b_words += ev_b.words[link].size();
      end

      // disable between the two halves
      env.wait_until(start + OffOffset);
      ctrl(0);
      off_cycle = env.cycle;

      // enable once B has closed
      env.wait_until(start + 3 * period);
      ctrl(CtrlEnable);
      first_clean = env.sent.size();
      stream(env.cycle + period, CleanEvents);
      env.drain();

      foreach (StalledLinks[i]) begin
        int link = StalledLinks[i];
        check(heads[link].last_cycle < off_cycle && rests[link].first_cycle > off_cycle &&
              rests[link].last_cycle < placed[tag_b].t0,
              $sformatf("stimulus: link %0d sent A to t0 + %0d and from t0 + %0d to t0 + %0d, disabled at t0 + %0d",
                        link, heads[link].last_cycle - start, rests[link].first_cycle - start,
                        rests[link].last_cycle - start, off_cycle - start));
      end
      rx_a = released_at(tag_a, placed[tag_a].t0 + Latency);
      check(rx_a != null, "A not released at t0 + 384");
      check_alone(tag_a, "A");
      if (rx_a != null)
        check(!rx_a.flags()[FlagBitNoTlast] && !rx_a.flags()[FlagBitLateWord] &&
              !rx_a.flags()[FlagBitOrderErr], $sformatf("A: flags 0x%06h", rx_a.flags()));
      check(header_of(placed[tag_b]) == null, "B, opened while disabled, released");
      check_all_released(first_clean);
      check_counter(CntDisabledDrop, NumBarrelLinks + b_words, "disabled drops");
      check_counter(CntNoTlast, 0, "missing TLAST");
      check_counter(CntLateWord, 0, "late words");
      check_counter(CntEarly, 0, "early events");
      check_counter(CntLost, 0, "lost events");
      min_events = 1 + CleanEvents;
    endtask
  endclass

  // ==========================================================================
  // FRAMING AND ROW MERGE TESTS
  // ==========================================================================
  function automatic wac_test wac_make_framing_test(string name, virtual wac_tb_if vif,
                                                   int unsigned seed);
    case (name)
      "enable_two_behind": begin
        wac_test_enable_two_behind test = new(name, vif, seed);
        return test;
      end
      "enable_stalled_share": begin
        wac_test_enable_stalled_share test = new(name, vif, seed);
        return test;
      end
      "enable_late_word_after_reenable": begin
        wac_test_enable_late_word_after_reenable test = new(name, vif, seed);
        return test;
      end
      "enable_stale_word_lagging": begin
        wac_test_enable_stale_word_lagging test = new(name, vif, seed);
        return test;
      end
      "enable_tag_recurs": begin
        wac_test_enable_tag_recurs test = new(name, vif, seed);
        return test;
      end
      "enable_all_tags_seen": begin
        wac_test_enable_all_tags_seen test = new(name, vif, seed);
        return test;
      end
      "lagging_link_far_behind": begin
        wac_test_lagging_link_far_behind test = new(name, vif, seed);
        return test;
      end
      "enable_lag_inside_window": begin
        wac_test_enable_lag_inside_window test = new(name, vif, seed);
        return test;
      end
      "late_tail_after_close": begin
        wac_test_late_tail_after_close test = new(name, vif, seed);
        return test;
      end
      "row_merge_two_events", "row_merge_two_events_at_close", "row_merge_two_events_right": begin
        wac_test_row_merge_two_events test = new(name, vif, seed);
        if (name == "row_merge_two_events_at_close") test.at_close = 1;
        if (name == "row_merge_two_events_right") test.merge_link = LinkRight;
        return test;
      end
      "row_merge_pending_at_end": begin
        wac_test_row_merge_pending_at_end test = new(name, vif, seed);
        return test;
      end
      "disable_mid_event_keeps_words": begin
        wac_test_disable_mid_event_keeps_words test = new(name, vif, seed);
        return test;
      end
      "row_merge_older_pending_after_newer": begin
        wac_test_row_merge_older_pending_after_newer test = new(name, vif, seed);
        return test;
      end
      default: return null;
    endcase
  endfunction
