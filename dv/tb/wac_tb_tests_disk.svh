  // ==========================================================================
  // DISK FRONT END
  // ==========================================================================
  localparam int FlagBitDiskNbrTrunc = 0;  // bits of disk_flags(), header bit 18 up
  localparam int FlagBitDiskTrunc0 = 1;
  localparam int FlagBitNbrTrunc = 15;  // header flag bits, counted from bit 24
  // trunc, nbr_trunc, late_word, order_err, early_prev, overrun_prev and no_tlast
  localparam bit [21:0] FramingFlags = 22'h3f_fc00;
  localparam int DiskNbrWordsMax = NumDisks * MaxNbr;  // 40, a full disk overlap share

  function automatic bit is_disk_home_link(int link);
    return link >= LinkDisk0 && link < LinkDiskLeft;
  endfunction

  // words of one disk in a disk neighbor share
  function automatic int disk_list_size(bit [63:0] share[$], int disk);
    int count = 0;
    foreach (share[i]) if (!share[i][55] && int'(share[i][53:51]) == disk) count++;
    return count;
  endfunction

  // Every test here turns the disk model on, checks its geometry against the
  // tables of the table tool and compares the store view with the model.
  class wac_test_disk extends wac_test;
    bit [NumDiskLinks-1:0] disk_enables = '1;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
    endfunction

    function void disk_configure();
      env.detector.disks = 1;
      check_disk_tables();
      env.watch_store();
    endfunction

    // Table 8 of sectors -1, 0 and +1 against the detector model, and table 9
    // against the origins of the sector on each side.
    function void check_disk_tables();
      string        dir, reason;
      wac_table_set sector_tables[3];
      if (!$value$plusargs("TABLES=%s", dir)) dir = "build/tables";
      sector_tables[1] = env.tables[0];
      sector_tables[0] = new();
      sector_tables[2] = new();
      if (!sector_tables[0].load({dir, "/sector_m1"}, reason) ||
          !sector_tables[2].load({dir, "/sector_p1"}, reason)) begin
        fail(reason);
        return;
      end
      for (int sector = -1; sector <= 1; sector++) begin
        for (int index = 0; index < DiskGeomWords; index++) begin
          bit [31:0] loaded = sector_tables[sector+1].words[TblDiskGeom][index];
          bit [31:0] placed = env.detector.disk_geom_word(sector, index);
          if (loaded != placed) begin
            fail($sformatf("stimulus: disk geometry word %0d of sector %0d is 0x%08h, not 0x%08h",
                           index, sector, loaded, placed));
            return;
          end
        end
      end
      for (int disk = 0; disk < NumDisks; disk++) begin
        for (int module_id = 0; module_id < NumModules; module_id++) begin
          int left = env.detector.disk_origin[0][disk][module_id];
          int right = env.detector.disk_origin[2][disk][module_id];
          if (env.tables[0].disk_neighbor_origin(0, disk, module_id) != left ||
              env.tables[0].disk_neighbor_origin(1, disk, module_id) != right) begin
            fail($sformatf("stimulus: disk neighbor origins of disk %0d module %0d disagree", disk,
                           module_id));
            return;
          end
        end
      end
    endfunction

    // As setup, with DISK_Z and LINK_EN written before the enable, and the
    // empty event on every enabled link.
    task setup_disks(bit readback = 0);
      env.load_bank(0, env.tables[0], readback);
      env.load_bank(1, env.tables[1], readback);
      ctrl(CtrlSwitch);
      write_disk_z();
      env.write(RegLinkEn, 32'(disk_enables));
      void'(env.send_empty(8'hff, env.cycle + 2));
      env.wait_cycles(EventPeriod);
      ctrl(CtrlEnable);
    endtask

    task write_disk_z(bit expect_err = 0);
      for (int disk = 0; disk < NumDisks; disk++)
        env.write(RegDiskZ0 + 12'(4 * disk), 32'($rtoi(disk_z_mm(disk))), expect_err);
    endtask

    // STIMULUS
    // Disk clusters of a neighbor sector inside its overlap margin towards
    // this sector, in the module at that edge.
    function void fill_disk_margin(wac_gen_event ev, int sector, int disk, int end_minus,
                                   int count);
      wac_detector det = env.detector;
      int          reach = det.disk_margin[disk] * 256 / det.disk_pitch;
      if (reach > Strips - 8) reach = Strips - 8;
      for (int n = 0; n < count; n++) begin
        for (int tries = 0; tries < 100; tries++) begin
          int module_id = (sector < 0) ? NumModules - 1 : 0;
          int row = $urandom_range(1);
          int width = $urandom_range(3);
          int strip = (sector < 0) ? Strips - 1 - width - $urandom_range(reach) :
                                     $urandom_range(reach);
          int lead = det.disk_edge_lead(sector, disk, module_id, row, strip);
          if ((sector < 0) ? (lead < HomeHi - det.disk_margin[disk]) :
                             (lead >= HomeLo + det.disk_margin[disk]))
            continue;
          det.add_disk_cluster(ev, sector, end_minus, disk, module_id, row, strip, width,
                               $urandom_range(NumRSeg - 1));
          break;
        end
      end
    endfunction

    // The same for a barrel layer, with the barrel margins of the detector.
    function void fill_barrel_margin(wac_gen_event ev, int sector, int layer, int count);
      wac_detector det = env.detector;
      int          reach = det.margin[layer] * 256 / det.pitch[layer];
      if (reach > Strips - 8) reach = Strips - 8;
      for (int n = 0; n < count; n++) begin
        for (int tries = 0; tries < 100; tries++) begin
          int module_id = (sector < 0) ? modules_of(layer) - 1 : 0;
          int row = $urandom_range(1);
          int width = $urandom_range(3);
          int strip = (sector < 0) ? Strips - 1 - width - $urandom_range(reach) :
                                     $urandom_range(reach);
          int lead = det.edge_lead(sector, layer, module_id, row, strip);
          if ((sector < 0) ? (lead < HomeHi - det.margin[layer]) :
                             (lead >= HomeLo + det.margin[layer]))
            continue;
          det.add_cluster(ev, sector, layer, module_id, row, strip, width,
                          $urandom_range(NumZSegs - 1));
          break;
        end
      end
    endfunction

    // Tracks from the detector's knobs, fill_min to fill_max clusters per
    // disk and end in each neighbor's margin (and barrel_fill per layer),
    // then noise and link shares.
    function wac_gen_event disk_event(bit [7:0] tag, int fill_min = 0, int fill_max = 0,
                                      int barrel_fill = 0);
      wac_gen_event ev = blank_event(tag);
      for (int track = 0; track < env.detector.num_tracks; track++) env.detector.random_track(ev);
      for (int track = 0; track < env.detector.num_forward_tracks; track++)
        env.detector.random_forward_track(ev);
      if (barrel_fill > 0) begin
        for (int sector = -1; sector <= 1; sector += 2)
          for (int layer = 0; layer < NumLayers; layer++)
            fill_barrel_margin(ev, sector, layer, barrel_fill);
      end
      if (fill_max > 0) begin
        for (int sector = -1; sector <= 1; sector += 2)
          for (int disk = 0; disk < NumDisks; disk++)
            for (int end_minus = 0; end_minus < NumEnds; end_minus++)
              fill_disk_margin(ev, sector, disk, end_minus, $urandom_range(fill_max, fill_min));
      end
      env.detector.finish_event(ev);
      return ev;
    endfunction

    // CHECKS
    function void check_no_disk_flags(int first = 1);
      for (int i = first; i < env.sent.size(); i++) begin
        wac_rx_event rx_event = header_of(env.sent[i]);
        if (rx_event == null) continue;
        check(rx_event.disk_flags() == 0,
              $sformatf("tag 0x%02h: disk flags 0x%02h", rx_event.tag(), rx_event.disk_flags()));
      end
    endfunction

    function void check_store_compared();
      wac_store_check store = env.scoreboard.store_check;
      check(store != null && store.events_checked > 0 && store.runs_checked > 0,
            "store view: no event compared");
    endfunction
  endclass

  // ==========================================================================
  // CAPS
  // ==========================================================================
  // Every home link, barrel and disk, sends 61 to 64 words with as many
  // stalls as the 64-cycle slot leaves, and every neighbor link a full list.
  // The events follow each other at the nominal period.
  class wac_test_disk_links_at_caps extends wac_test_disk;
    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 16;
    endfunction

    virtual function void configure();
      disk_configure();
      env.detector.num_tracks = 10;
      env.detector.num_forward_tracks = 6;
      env.detector.noise_per_layer = 100;
      env.detector.noise_per_disk = 45;
      env.detector.pt_min_gev = 3.0;
      env.detector.pt_max_gev = 50.0;
      env.detector.both_charges = 1;
      min_events = num_events;
    endfunction

    virtual task body();
      longint start;
      setup_disks();
      start = env.cycle + 8;
      for (int i = 0; i < num_events; i++) begin
        wac_gen_event ev = disk_event(next_tag, 8, 10, 9);
        wac_traffic   shape = new();
        for (int link = 0; link < NumLinks; link++) begin
          int slack = $urandom_range(3);
          int full = (link == LinkLeft || link == LinkRight) ? NumLayers * MaxNbr :
                     (link == LinkDiskLeft || link == LinkDiskRight) ? DiskNbrWordsMax :
                     MaxHome - slack;
          if (link < NumHome || is_disk_home_link(link)) begin
            trim_share(ev.words[link], full);
            shape.stall_budget[link] = slack;
          end else begin
            shape.stall_budget[link] = EventPeriod - 4 - full;
          end
          check(ev.words[link].size() == full,
                $sformatf("stimulus: link %0d has %0d words, the cap asks for %0d", link,
                          ev.words[link].size(), full));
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
        check((rx_event.flags() & FramingFlags) == 0,
              $sformatf("tag 0x%02h: framing flags 0x%06h", rx_event.tag(), rx_event.flags()));
      end
      check_no_disk_flags();
      check_store_compared();
      check_counter(CntDiskTrunc, 0, "disk truncation");
      check_counter(CntDiskNbrTrunc, 0, "disk neighbor truncation");
      check_counter(CntOrderErr, 0, "order error");
      check_counter(CntEarly, 0, "early events");
      check_counter(CntOverrun, 0, "overrun events");
      check_counter(CntLost, 0, "lost events");
      check_counter(CntEvents, num_events, "accepted events");
    endtask
  endclass

  // One event with a disk home share 8 words over its cap and a right
  // neighbor that lists up to 12 clusters per disk, then clean events.
  class wac_test_disk_over_cap_then_clean extends wac_test_disk;
    localparam int OverWords = 72;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
    endfunction

    virtual function void configure();
      disk_configure();
      env.detector.num_tracks = 4;
      env.detector.num_forward_tracks = 4;
      env.detector.noise_per_layer = 8;
      env.detector.noise_per_disk = 50;
      min_events = 5;
    endfunction

    virtual task body();
      wac_gen_event  full;
      wac_sent_event over;
      wac_rx_event   rx_event;
      int            over_disk = $urandom_range(NumDisks - 1);
      int            home_over, nbr_over = 0;

      setup_disks();
      env.detector.disk_nbr_list_max = 12;
      full = disk_event(next_tag, 6, 7);
      env.detector.disk_nbr_list_max = MaxNbr;
      for (int disk = 0; disk < NumDisks; disk++)
        trim_share(full.words[LinkDisk0+disk], (disk == over_disk) ? OverWords : MaxHome);
      home_over = full.words[LinkDisk0+over_disk].size() - MaxHome;
      for (int disk = 0; disk < NumDisks; disk++) begin
        int listed = disk_list_size(full.words[LinkDiskRight], disk);
        if (listed > MaxNbr) nbr_over += listed - MaxNbr;
      end
      // the left neighbor keeps to the contract
      full.words[LinkDiskLeft].delete();
      full.words[LinkDiskLeft].push_back(empty_word(full.tag, 0));
      check(home_over == OverWords - MaxHome,
            $sformatf("stimulus: disk %0d only %0d words over the cap", over_disk, home_over));
      check(nbr_over > 0, "stimulus: no neighbor disk over the cap");
      check(env.tables[active_bank].win_in() > OverWords + 2, "stimulus: W_IN below the share");
      over = send_next(env.cycle + 8, full);

      env.detector.num_tracks = 1;
      env.detector.num_forward_tracks = 1;
      env.detector.noise_per_layer = 0;
      env.detector.noise_per_disk = 0;
      for (int i = 0; i < 4; i++)
        void'(send_next(over.start + (2 + i) * period, disk_event(next_tag)));
      env.drain();

      check_all_released(1);
      rx_event = header_of(over);
      if (rx_event != null) begin
        bit [5:0] expected = 6'(1 << (FlagBitDiskTrunc0 + over_disk)) |
                             6'(1 << FlagBitDiskNbrTrunc);
        check(rx_event.disk_flags() == expected,
              $sformatf("event over the caps: disk flags 0x%02h, expected 0x%02h",
                        rx_event.disk_flags(), expected));
        check(rx_event.flags()[FlagBitTrunc0+:NumLayers] == 0 && !rx_event.flags()[FlagBitNbrTrunc],
              "event over the disk caps has a barrel cap flag");
      end
      for (int i = 2; i < env.sent.size(); i++) begin
        rx_event = header_of(env.sent[i]);
        if (rx_event == null) continue;
        check((rx_event.flags() & FramingFlags) == 0 && rx_event.disk_flags() == 0,
              $sformatf("clean event tag 0x%02h has flags 0x%06h and disk flags 0x%02h",
                        rx_event.tag(), rx_event.flags(), rx_event.disk_flags()));
      end
      check_store_compared();
      check_counter(CntDiskTrunc, home_over, "disk truncation");
      check_counter(CntDiskNbrTrunc, nbr_over, "disk neighbor truncation");
      check_counter(CntClusterTrunc, 0, "cluster truncation");
      check_counter(CntNbrTrunc, 0, "neighbor truncation");
    endtask
  endclass

  // ==========================================================================
  // OVERLAP LISTS
  // ==========================================================================
  // Both neighbors list 8 to 12 clusters per disk inside the margin, 1 to 7
  // of them at the positive end, so every list is full, holds both ends and
  // is cut when it was longer.
  class wac_test_disk_full_overlap_lists extends wac_test_disk;
    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 16;
    endfunction

    virtual function void configure();
      disk_configure();
      env.detector.num_tracks = 4;
      env.detector.num_forward_tracks = 4;
      env.detector.noise_per_layer = 8;
      env.detector.noise_per_disk = 4;
      env.detector.neighbor_noise = 0;
      traffic.stall_pct = 5;
      min_events = num_events;
    endfunction

    function wac_gen_event overlap_event(bit [7:0] tag);
      wac_gen_event ev = blank_event(tag);
      for (int track = 0; track < env.detector.num_tracks; track++) env.detector.random_track(ev);
      for (int track = 0; track < env.detector.num_forward_tracks; track++)
        env.detector.random_forward_track(ev);
      for (int sector = -1; sector <= 1; sector += 2) begin
        for (int disk = 0; disk < NumDisks; disk++) begin
          int plus = $urandom_range(7, 1);
          fill_disk_margin(ev, sector, disk, 0, plus);
          fill_disk_margin(ev, sector, disk, 1, $urandom_range(12 - plus, 8 - plus));
        end
      end
      env.detector.finish_event(ev);
      return ev;
    endfunction

    virtual task body();
      int full = 0;
      int cut_lists = 0;
      int whole_lists = 0;
      int two_ends = 0;
      setup_disks();
      for (int i = 0; i < num_events; i++) begin
        wac_gen_event ev = overlap_event(next_tag);
        for (int link = LinkDiskLeft; link <= LinkDiskRight; link++) begin
          for (int disk = 0; disk < NumDisks; disk++) begin
            bit ends[2];
            bit cut;
            ends[0] = 0;
            ends[1] = 0;
            cut = 0;
            foreach (ev.words[link][k]) begin
              if (ev.words[link][k][55] || int'(ev.words[link][k][53:51]) != disk) continue;
              ends[ev.words[link][k][20]] = 1;
              cut = ev.words[link][k][54];
            end
            if (ends[0] && ends[1]) two_ends++;
            if (cut) cut_lists++;
            else if (disk_list_size(ev.words[link], disk) == MaxNbr) whole_lists++;
          end
        end
        if (ev.words[LinkDiskLeft].size() == DiskNbrWordsMax &&
            ev.words[LinkDiskRight].size() == DiskNbrWordsMax)
          full++;
        void'(send_next(env.cycle + 8 + i * period, ev));
      end
      env.drain();
      $display("INFO %s: %0d events with full disk lists on both sides, lists with both ends %0d",
               name, full, two_ends);
      $display("INFO %s: %0d lists cut, %0d full and not cut", name, cut_lists, whole_lists);
      check(full == num_events, "stimulus: an event without full disk lists on both neighbors");
      check(two_ends > 0 && cut_lists > 0 && whole_lists > 0,
            "stimulus: no list with both ends, no cut list or no full list without cut");
      check_all_released(1);
      check_no_disk_flags();
      check_store_compared();
      check_counter(CntDiskNbrTrunc, 0, "disk neighbor truncation");
      check_counter(CntOrderErr, 0, "order error");
    endtask
  endclass

  // ==========================================================================
  // MASKED LINK
  // ==========================================================================
  // One disk link is masked and sends all the same, never with TLAST: words
  // while disabled, around the enable, and every share of the events. In each
  // round event A ends early on every enabled link, B follows 30 cycles
  // after it (early) and C 60 cycles after it. Were A and B waiting for the
  // masked link, both slots would be busy when C starts. With home_masked
  // the masked link is a disk home link, and the plain events give that
  // disk right neighbor hits, which the store places from run address 88.
  class wac_test_disk_link_masked extends wac_test_disk;
    localparam int Rounds = 3;
    localparam int ShortWords = 6;
    int masked;
    bit home_masked;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 6;
    endfunction

    virtual function void configure();
      disk_configure();
      masked = LinkDisk0 + $urandom_range(home_masked ? NumDisks - 1 : NumDiskLinks - 1);
      disk_enables = '1;
      disk_enables[masked-LinkDisk0] = 1'b0;
      env.detector.num_tracks = 2;
      env.detector.num_forward_tracks = 3;
      env.detector.noise_per_layer = 4;
      env.detector.noise_per_disk = 4;
      foreach (env.detector.disk_ineff[disk]) env.detector.disk_ineff[disk] = 0.03;
      traffic.stall_pct = 5;
      min_events = num_events + 2 * Rounds;
    endfunction

    function wac_link_share masked_word(bit [7:0] tag, longint earliest);
      wac_link_share share = new();
      share.words.push_back(empty_word(tag, 0));
      share.words[0][55] = 1'b0;
      share.words[0][21] = 1'b1;
      share.earliest = earliest;
      share.hold_tlast = 1;
      env.links[masked].queue.push_back(share);
      return share;
    endfunction

    function wac_sent_event send_held(longint start, wac_gen_event ev);
      wac_sent_event record = send_next(start, ev);
      record.shares[masked].hold_tlast = 1;
      return record;
    endfunction

    virtual task body();
      wac_sent_event a_event[Rounds], b_event[Rounds], c_event[Rounds];
      bit [31:0]     value;
      longint        start;
      int            right_words = 0;

      $display("INFO %s: link %0d masked", name, masked);
      env.load_bank(0, env.tables[0]);
      env.load_bank(1, env.tables[1]);
      ctrl(CtrlSwitch);
      write_disk_z();
      env.write(RegLinkEn, 32'(disk_enables));

      // while disabled, with the empty event, then after the enable
      for (int i = 0; i < 3; i++) void'(masked_word(8'he0 + 8'(i), env.cycle + 2 + 4 * i));
      void'(env.send_empty(8'hff, env.cycle + 6));
      env.wait_cycles(20);
      ctrl(CtrlEnable);
      for (int i = 0; i < 3; i++) void'(masked_word(8'he4 + 8'(i), env.cycle + 1 + 3 * i));
      env.wait_cycles(EventPeriod + 20);
      env.read(RegStatus, value);
      check(value[0], "STATUS.armed clear after the enable with a masked link");

      // plain events, then the rounds of short events
      for (int i = 0; i < num_events; i++) begin
        wac_gen_event ev = home_masked ? disk_event(next_tag, 1, 3) : disk_event(next_tag);
        if (home_masked)
          right_words += disk_list_size(ev.words[LinkDiskRight], masked - LinkDisk0);
        void'(send_held(env.cycle + 8 + i * period, ev));
      end
      check(!home_masked || right_words > 0,
            "stimulus: no right neighbor hit on the disk of the masked home link");
      start = env.cycle + 8 + num_events * period;
      for (int round = 0; round < Rounds; round++) begin
        wac_gen_event ev[3];
        foreach (ev[k]) begin
          ev[k] = disk_event(next_tag + 8'(k));
          for (int link = 0; link < NumLinks; link++)
            if (link != masked) trim_share(ev[k].words[link], ShortWords);
        end
        traffic.stall_pct = 0;
        a_event[round] = send_held(start, ev[0]);
        b_event[round] = send_held(start + 30, ev[1]);
        c_event[round] = send_held(start + 60, ev[2]);
        traffic.stall_pct = 5;
        // a new tag on the masked link while nothing is open
        void'(masked_word(8'hf0 + 8'(round), start + 60 + 2 * EventPeriod));
        start += 4 * EventPeriod;
      end
      check(env.tables[active_bank].win_in() > 60 + ShortWords,
            "stimulus: W_IN too short to tell a close by the window");
      env.drain();

      for (int i = 1; i <= num_events; i++) begin
        wac_rx_event rx_event = header_of(env.sent[i]);
        check(rx_event != null && rx_event.taken_in_slot,
              $sformatf("tag 0x%02h not released", env.sent[i].ev.tag));
      end
      for (int round = 0; round < Rounds; round++) begin
        wac_rx_event rx_c = header_of(c_event[round]);
        check(a_event[round].t0 == a_event[round].start &&
              c_event[round].t0 == c_event[round].start,
              $sformatf("stimulus: round %0d did not start on time", round));
        check(header_of(a_event[round]) != null,
              $sformatf("round %0d: event A not released", round));
        check(header_of(b_event[round]) == null,
              $sformatf("round %0d: early event B released", round));
        check(rx_c != null && rx_c.flags()[FlagBitEarly],
              $sformatf("round %0d: event C not released with early_prev", round));
      end
      foreach (env.rx.events[i])
        check(!env.rx.events[i].flags()[FlagBitNoTlast] &&
              !env.rx.events[i].flags()[FlagBitLateWord],
              $sformatf("tag 0x%02h: no_tlast or late_word", env.rx.events[i].tag()));
      $display("INFO %s: %0d words taken on the masked link", name, env.links[masked].taken);
      check(env.links[masked].taken > 0, "stimulus: no word taken on the masked link");
      check_store_compared();
      check_counter(CntMaskedDrop, env.links[masked].taken, "masked link");
      check_counter(CntNoTlast, 0, "missing TLAST");
      check_counter(CntLateWord, 0, "late word");
      check_counter(CntEarly, Rounds, "early events");
      check_counter(CntEvents, num_events + 2 * Rounds, "accepted events");
    endtask
  endclass

  // ==========================================================================
  // BANK SWITCH
  // ==========================================================================
  // Bank 0 has every disk module moved by a fixed phi offset, in table 8 and
  // table 9, and wider disk tolerances, so the store view of an event framed
  // under the wrong bank differs in every disk hit.
  class wac_test_disk_table_switch_mid_event extends wac_test_disk;
    localparam int PhiShift = 40;
    localparam int TolStep = 16;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 14;
    endfunction

    virtual function void configure();
      disk_configure();
      env.detector.num_tracks = 2;
      env.detector.num_forward_tracks = 4;
      env.detector.noise_per_layer = 4;
      env.detector.noise_per_disk = 6;
      env.detector.pt_min_gev = 4.0;
      foreach (env.detector.disk_ineff[disk]) env.detector.disk_ineff[disk] = 0.03;
      traffic.stall_pct = 5;
      min_events = num_events;
      for (int disk = 0; disk < NumDisks; disk++) begin
        env.tables[0].words[TblParam][ParDiskTol0+disk] =
            env.tables[0].words[TblParam][ParDiskTol0+disk] + TolStep;
        for (int module_id = 0; module_id < NumModules; module_id++) begin
          int origin = env.tables[0].disk_phi_origin(disk, module_id);
          env.tables[0].set_disk_phi_origin(disk, module_id, origin + PhiShift);
          for (int side = 0; side < NumSides; side++) begin
            bit [31:0] word = env.tables[0].words[TblDiskNbr][40*side+8*disk+module_id];
            word[15:0] = word[15:0] + 16'(PhiShift);
            env.tables[0].words[TblDiskNbr][40*side+8*disk+module_id] = word;
          end
        end
      end
    endfunction

    task table_word(bit bank, int id, int addr, bit [31:0] data, bit expect_err);
      bit [31:0] value;
      env.write(RegTblSel, {23'd0, bank, 4'd0, 4'(id)});
      env.write(RegTblAddr, 32'(addr));
      env.write(RegTblData, data, expect_err);
      env.read(RegTblAddr, value);
      check(value[10:0] == 11'(addr + 1),
            $sformatf("TBL_ADDR %0d after an access to table %0d word %0d", value[10:0], id, addr));
    endtask

    virtual task body();
      bit [31:0]     value;
      wac_sent_event same_cycle;
      longint        switch_start;
      int            geom_index = 2 * $urandom_range(DiskGeomWords / 2 - 1);

      setup_disks();
      for (int i = 0; i < 6; i++)
        void'(send_next(env.cycle + 8 + i * period, disk_event(next_tag)));

      // switch while event 3 is open, then write the banks in use
      env.wait_t0(env.sent[3]);
      env.wait_cycles(3);
      ctrl(CtrlEnable | CtrlSwitch);
      env.read(RegStatus, value);
      check(value[1] == active_bank, "STATUS.active_bank does not follow the switch");
      check(value[2], "STATUS.switch_pending clear with an event in flight on the old bank");
      table_word(1, TblDiskGeom, geom_index, env.tables[1].words[TblDiskGeom][geom_index], 1);
      table_word(1, TblDiskRange, 5, env.tables[1].words[TblDiskRange][5], 1);
      table_word(0, TblDiskNbr, 3, env.tables[0].words[TblDiskNbr][3], 1);

      // the old bank is free once its last event is released
      env.wait_until(env.sent[3].t0 + Latency + 8);
      env.read(RegStatus, value);
      check(!value[2], "STATUS.switch_pending still set after the old bank drained");
      table_word(1, TblDiskGeom, geom_index, env.tables[1].words[TblDiskGeom][geom_index], 0);
      table_word(1, TblDiskRange, 5, env.tables[1].words[TblDiskRange][5], 0);
      env.write(RegTblSel, {23'd0, 1'b1, 4'd0, 4'(TblDiskGeom)});
      env.write(RegTblAddr, 32'(geom_index));
      env.read(RegTblData, value);
      check(value == env.tables[1].words[TblDiskGeom][geom_index],
            $sformatf("table 8 word %0d of bank 1 reads 0x%08h", geom_index, value));

      // switch in the t0 cycle of an event, which keeps the old bank
      switch_start = env.cycle + 24;
      traffic.stall_pct = 0;
      same_cycle = send_next(switch_start, disk_event(next_tag));
      traffic.stall_pct = 5;
      env.wait_until(switch_start - 2);
      ctrl(CtrlEnable | CtrlSwitch);
      check(same_cycle.t0 == switch_start, "stimulus: event did not start in the switch cycle");
      for (int i = 1; i < num_events - 6; i++)
        void'(send_next(switch_start + i * period, disk_event(next_tag)));
      env.drain();
      check_all_released(1);
      check_store_compared();
    endtask
  endclass

  // ==========================================================================
  // EVERY MODULE
  // ==========================================================================
  // Each disk home share holds 64 words over all eight modules of both ends,
  // with row pairs that merge and clusters of equal leading edge in other r
  // segments. The neighbor lists are full.
  class wac_test_disk_every_module extends wac_test_disk;
    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 12;
    endfunction

    virtual function void configure();
      disk_configure();
      env.detector.num_tracks = 3;
      env.detector.num_forward_tracks = 4;
      env.detector.noise_per_layer = 8;
      env.detector.noise_per_disk = 0;
      traffic.stall_pct = 4;
      min_events = num_events;
    endfunction

    // four clusters in every module of both ends: a merging row pair, one
    // with the leading edge of its row 1 in the next r segment, and one more
    function void fill_modules(wac_gen_event ev);
      for (int disk = 0; disk < NumDisks; disk++) begin
        for (int end_minus = 0; end_minus < NumEnds; end_minus++) begin
          for (int module_id = 0; module_id < NumModules; module_id++) begin
            int strip = $urandom_range(Strips - 40, 8);
            int rseg = $urandom_range(NumRSeg - 2);
            int width = $urandom_range(3, 1);
            env.detector.add_disk_cluster(ev, 0, end_minus, disk, module_id, 0, strip, width, rseg);
            env.detector.add_disk_cluster(ev, 0, end_minus, disk, module_id, 1, strip, width, rseg);
            env.detector.add_disk_cluster(ev, 0, end_minus, disk, module_id, 1, strip, 0, rseg + 1);
            env.detector.add_disk_cluster(ev, 0, end_minus, disk, module_id, $urandom_range(1),
                                          $urandom_range(Strips - 4), $urandom_range(3),
                                          $urandom_range(NumRSeg - 1));
          end
        end
      end
    endfunction

    // Words are taken out of the fullest module until the share is at the
    // cap. A sorted share stays sorted.
    function void trim_keep_modules(ref bit [63:0] share[$]);
      while (share.size() > MaxHome) begin
        int count[NumEnds*NumModules];
        int fullest = 0;
        foreach (count[g]) count[g] = 0;
        foreach (share[i]) count[8 * int'(share[i][20]) + int'(share[i][50:45])]++;
        foreach (count[g]) if (count[g] > count[fullest]) fullest = g;
        for (int i = share.size() - 1; i >= 0; i--) begin
          if (8 * int'(share[i][20]) + int'(share[i][50:45]) == fullest) begin
            share.delete(i);
            break;
          end
        end
      end
    endfunction

    virtual task body();
      int short_shares = 0;
      int short_lists = 0;
      setup_disks();
      for (int i = 0; i < num_events; i++) begin
        wac_gen_event ev = blank_event(next_tag);
        for (int track = 0; track < env.detector.num_tracks; track++) env.detector.random_track(ev);
        for (int track = 0; track < env.detector.num_forward_tracks; track++)
          env.detector.random_forward_track(ev);
        fill_modules(ev);
        for (int sector = -1; sector <= 1; sector += 2)
          for (int disk = 0; disk < NumDisks; disk++)
            for (int end_minus = 0; end_minus < NumEnds; end_minus++)
              fill_disk_margin(ev, sector, disk, end_minus, 5);
        env.detector.finish_event(ev);
        for (int disk = 0; disk < NumDisks; disk++) begin
          bit [NumEnds*NumModules-1:0] used = '0;
          trim_keep_modules(ev.words[LinkDisk0+disk]);
          foreach (ev.words[LinkDisk0+disk][k]) begin
            bit [63:0] word = ev.words[LinkDisk0+disk][k];
            used[8*int'(word[20])+int'(word[50:45])] = 1;
          end
          if (ev.words[LinkDisk0+disk].size() != MaxHome || used != '1) short_shares++;
        end
        for (int link = LinkDiskLeft; link <= LinkDiskRight; link++)
          if (ev.words[link].size() != DiskNbrWordsMax) short_lists++;
        for (int layer = 0; layer < NumHome; layer++) trim_share(ev.words[layer], 40);
        void'(send_next(env.cycle + 8 + i * period, ev));
      end
      check(short_shares == 0,
            $sformatf("stimulus: %0d disk shares not at the cap or without every module",
                      short_shares));
      check(short_lists == 0,
            $sformatf("stimulus: %0d disk neighbor shares below %0d words", short_lists,
                      DiskNbrWordsMax));
      env.drain();

      check_all_released(1);
      foreach (env.rx.events[i])
        check(!env.rx.events[i].flags()[FlagBitOrderErr],
              $sformatf("tag 0x%02h: order_err", env.rx.events[i].tag()));
      check_no_disk_flags();
      check_store_compared();
      check_counter(CntOrderErr, 0, "order error");
      check_counter(CntDiskTrunc, 0, "disk truncation");
      check_counter(CntDiskNbrTrunc, 0, "disk neighbor truncation");
    endtask
  endclass

  // ==========================================================================
  // ORDER ERRORS
  // ==========================================================================
  typedef enum int {
    DiskErrEndOrder,     // a positive-end word after a negative-end one, home share
    DiskErrNbrEndOrder,  // the same in a neighbor share, within one disk
    DiskErrRSeg,         // reserved r segment
    DiskErrDiskBit,      // disk bit clear
    DiskErrHomeDisk,     // disk number other than the link's
    DiskErrNbrDisk,      // disk number 5 to 7 on a neighbor link
    DiskErrNone          // clean, with empty words that would fail the checks
  } disk_err_e;

  localparam int NumDiskErrKinds = 7;

  // Each event carries errors of one kind, in random disks and positions,
  // and every error is one dropped word. The clusters are placed one per r
  // segment so that no inserted word can pair with its neighbors.
  class wac_test_disk_order_errors extends wac_test_disk;
    int injected[$];  // per event

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 2 * NumDiskErrKinds;
    endfunction

    virtual function void configure();
      disk_configure();
      env.detector.num_tracks = 2;
      env.detector.num_forward_tracks = 0;
      env.detector.noise_per_layer = 4;
      env.detector.noise_per_disk = 0;
      env.detector.neighbor_noise = 0;
      traffic.stall_pct = 5;
      min_events = num_events;
    endfunction

    // clusters on both ends of every disk, each in its own r segment, and a
    // few in each neighbor's margin
    function wac_gen_event base_event(bit [7:0] tag);
      wac_gen_event ev = blank_event(tag);
      for (int track = 0; track < env.detector.num_tracks; track++) env.detector.random_track(ev);
      for (int disk = 0; disk < NumDisks; disk++) begin
        for (int end_minus = 0; end_minus < NumEnds; end_minus++) begin
          for (int k = 0; k < 5; k++)
            env.detector.add_disk_cluster(ev, 0, end_minus, disk, $urandom_range(NumModules - 1),
                                          $urandom_range(1), $urandom_range(Strips - 4),
                                          $urandom_range(3), 2 * k + 10 * end_minus);
        end
      end
      for (int sector = -1; sector <= 1; sector += 2)
        for (int disk = 0; disk < NumDisks; disk++)
          for (int end_minus = 0; end_minus < NumEnds; end_minus++)
            fill_disk_margin(ev, sector, disk, end_minus, 2);
      env.detector.finish_event(ev);
      return ev;
    endfunction

    // first index of a word of the given end and disk, -1 without one
    function int first_of(bit [63:0] share[$], int end_minus, int disk = -1);
      foreach (share[i])
        if (!share[i][55] && int'(share[i][20]) == end_minus &&
            (disk < 0 || int'(share[i][53:51]) == disk))
          return i;
      return -1;
    endfunction

    // a positive-end word placed right after the first negative-end word
    function bit end_order(ref bit [63:0] share[$], input int disk);
      int plus = first_of(share, 0, disk);
      int minus = first_of(share, 1, disk);
      bit [63:0] word;
      if (plus < 0 || minus < 0) return 0;
      word = share[plus];
      word[27:22] = 6'(NumRSeg - 1);
      share.insert(minus + 1, word);
      return 1;
    endfunction

    // a copy of a cluster word with one field broken
    function bit broken(ref bit [63:0] share[$], input disk_err_e kind, input int link);
      int        from = $urandom_range(share.size() - 1);
      bit [63:0] word = share[from];
      if (word[55]) return 0;
      case (kind)
        DiskErrRSeg: word[27:22] = 6'($urandom_range(63, NumRSeg));
        DiskErrDiskBit: word[21] = 1'b0;
        DiskErrHomeDisk: word[53:51] = 3'(link - LinkDisk0 + $urandom_range(7, 1));
        default: word[53:51] = 3'($urandom_range(7, NumDisks));
      endcase
      share.insert($urandom_range(share.size()), word);
      return 1;
    endfunction

    function wac_gen_event error_event(bit [7:0] tag, disk_err_e kind, output int count);
      wac_gen_event ev = base_event(tag);
      count = 0;
      case (kind)
        DiskErrEndOrder:
          for (int disk = 0; disk < NumDisks; disk++)
            if ($urandom_range(1) || disk == 0) count += end_order(ev.words[LinkDisk0+disk], disk);
        DiskErrNbrEndOrder:
          for (int link = LinkDiskLeft; link <= LinkDiskRight; link++)
            count += end_order(ev.words[link], $urandom_range(NumDisks - 1));
        DiskErrRSeg, DiskErrDiskBit, DiskErrHomeDisk:
          for (int n = 0; n < 3; n++) begin
            int link = (kind == DiskErrHomeDisk) ? LinkDisk0 + $urandom_range(NumDisks - 1) :
                                                   LinkDisk0 + $urandom_range(NumDiskLinks - 1);
            count += broken(ev.words[link], kind, link);
          end
        DiskErrNbrDisk:
          for (int link = LinkDiskLeft; link <= LinkDiskRight; link++)
            count += broken(ev.words[link], kind, link);
        default: begin
          // one disk without clusters, sending an empty word that carries a
          // wrong disk number and a clear disk bit
          int disk = $urandom_range(NumDisks - 1);
          ev.words[LinkDisk0+disk].delete();
          ev.words[LinkDisk0+disk].push_back(empty_word(tag, 7));
        end
      endcase
      return ev;
    endfunction

    virtual task body();
      int total = 0;
      setup_disks();
      for (int i = 0; i < num_events; i++) begin
        int count;
        disk_err_e kind = disk_err_e'(i % NumDiskErrKinds);
        wac_gen_event ev = error_event(next_tag, kind, count);
        check(kind == DiskErrNone || count > 0,
              $sformatf("stimulus: no error of kind %s", kind.name()));
        injected.push_back(count);
        total += count;
        void'(send_next(env.cycle + 8 + i * period, ev));
      end
      env.drain();

      check_all_released(1);
      for (int i = 1; i < env.sent.size(); i++) begin
        wac_rx_event rx_event = header_of(env.sent[i]);
        if (rx_event == null) continue;
        check(rx_event.flags()[FlagBitOrderErr] == (injected[i-1] > 0),
              $sformatf("tag 0x%02h (%s): order_err %0b with %0d words broken", rx_event.tag(),
                        disk_err_e'((i - 1) % NumDiskErrKinds), rx_event.flags()[FlagBitOrderErr],
                        injected[i-1]));
      end
      $display("INFO %s: %0d words broken", name, total);
      check_store_compared();
      check_counter(CntOrderErr, total, "order error");
    endtask
  endclass

  // ==========================================================================
  // LINK_EN AND DISK_Z
  // ==========================================================================
  // Reset values, writes taken while disabled with nothing in flight, and
  // refused while enabled, while an event is in flight after a disable, and
  // with a partial strobe. Traffic then runs with the last mask written.
  class wac_test_link_en_write_rule extends wac_test_disk;
    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 6;
    endfunction

    virtual function void configure();
      disk_configure();
      env.detector.num_tracks = 2;
      env.detector.num_forward_tracks = 3;
      env.detector.noise_per_layer = 4;
      env.detector.noise_per_disk = 4;
      min_events = 2 * num_events;
    endfunction

    task expect_registers(bit [NumDiskLinks-1:0] link_en, int disk_z[NumDisks], string when);
      bit [31:0] value;
      env.read(RegLinkEn, value);
      check(value == 32'(link_en), $sformatf("%s: LINK_EN reads 0x%08h, expected 0x%02h", when,
                                             value, link_en));
      for (int disk = 0; disk < NumDisks; disk++) begin
        env.read(RegDiskZ0 + 12'(4 * disk), value);
        check(value == 32'(disk_z[disk]), $sformatf("%s: DISK_Z[%0d] reads 0x%08h, expected %0d",
                                                    when, disk, value, disk_z[disk]));
      end
    endtask

    task write_all(bit [NumDiskLinks-1:0] link_en, int disk_z[NumDisks], bit expect_err);
      env.write(RegLinkEn, 32'(link_en), expect_err);
      for (int disk = 0; disk < NumDisks; disk++)
        env.write(RegDiskZ0 + 12'(4 * disk), 32'(disk_z[disk]), expect_err);
    endtask

    virtual task body();
      int                    zero[NumDisks] = '{default: 0};
      int                    written[NumDisks];
      int                    other[NumDisks];
      bit [NumDiskLinks-1:0] mask = 7'($urandom_range(126, 1));
      wac_apb_op             partial;
      wac_sent_event         record;
      bit [31:0]             value;

      foreach (written[disk]) begin
        written[disk] = $urandom_range(4095, 1);
        other[disk] = written[disk] ^ 12'h5a5;
      end
      expect_registers('0, zero, "after reset");

      // disabled and idle
      env.load_bank(0, env.tables[0]);
      env.load_bank(1, env.tables[1]);
      ctrl(CtrlSwitch);
      write_all(mask, written, 0);
      expect_registers(mask, written, "disabled");
      partial = env.post(1, RegLinkEn, 32'(~mask), 4'h7);
      env.wait_op(partial);
      check(partial.slverr, "LINK_EN write with a partial strobe without PSLVERR");
      partial = env.post(1, RegDiskZ0 + 12'h8, 32'(other[2]), 4'h3);
      env.wait_op(partial);
      check(partial.slverr, "DISK_Z write with a partial strobe without PSLVERR");
      expect_registers(mask, written, "after partial strobes");

      // enabled and idle, then with events
      ctrl(CtrlEnable);
      write_all(~mask, other, 1);
      expect_registers(mask, written, "enabled");
      for (int i = 0; i < num_events; i++)
        void'(send_next(env.cycle + 8 + i * period, disk_event(next_tag)));
      record = env.sent[$];
      env.wait_t0(record);
      env.wait_cycles(20);
      write_all(~mask, other, 1);

      // disabled with the last event in flight, then drained
      ctrl(0);
      env.read(RegStatus, value);
      check(value[10:8] != 0, "stimulus: nothing in flight after the disable");
      write_all(~mask, other, 1);
      expect_registers(mask, written, "disabled, in flight");
      env.wait_until(record.t0 + Latency + 40);
      env.read(RegStatus, value);
      check(value[10:8] == 0, $sformatf("STATUS 0x%08h long after the last release", value));

      // The new mask is written while an event that opened disabled waits
      // for link 0 and for one of the links it masks. The newly masked
      // links' shares end at once and the newly enabled ones count as ended,
      // so only link 0's share is ended by the first event of the new mask.
      // Neither end counts in counter 7, because the event is unaccepted.
      record = env.send_empty(8'hfe, env.cycle + 2);
      record.shares[0].hold_tlast = 1;
      for (int disk_link = 0; disk_link < NumDiskLinks; disk_link++) begin
        if (!mask[disk_link]) continue;
        record.shares[LinkDisk0 + disk_link].hold_tlast = 1;
        break;
      end
      env.wait_cycles(4);
      mask = ~mask;
      write_all(mask, other, 0);
      expect_registers(mask, other, "disabled, drained");

      // traffic with the new mask
      ctrl(CtrlEnable);
      for (int i = 0; i < num_events; i++)
        void'(send_next(env.cycle + 8 + i * period, disk_event(next_tag)));
      check(env.sent[env.sent.size() - num_events].start < record.start + env.tables[active_bank].win_in(),
            "stimulus: the first event of the new mask starts after the open event's window");
      env.drain();
      foreach (env.sent[i]) begin
        wac_rx_event rx_event = header_of(env.sent[i]);
        if (env.sent[i] == record) check(rx_event == null, "event opened while disabled released");
        else check(rx_event != null && rx_event.taken_in_slot,
                   $sformatf("event tag 0x%02h not released", env.sent[i].ev.tag));
      end
      check_store_compared();
      check_counter(CntNoTlast, 0, "missing TLAST");

      // reset clears both
      env.assert_reset();
      env.restart_model();
      active_bank = 0;
      env.wait_cycles(3);
      env.release_reset();
      expect_registers('0, zero, "after a second reset");
    endtask
  endclass

  // ==========================================================================
  // REOPENED SLOT BEHIND THE DISK LINKS
  // ==========================================================================
  // As cover_reopen with every disk link enabled, so link 14 is the last
  // link. Links 0 to 5, 7 and 8 to 13 send all of event A in one word, link 6
  // a word of an unknown tag C and link 14 one of another unknown tag B. Link
  // 14 ends the last share of A, and B opens in the slot that A freed in the
  // same cycle. B and C are early and dropped.
  class wac_test_cover_disk_reopen extends wac_test_disk;
    localparam bit [7:0] SecondTag = 8'hc5;
    localparam bit [7:0] ThirdTag = 8'hc6;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 4;
    endfunction

    virtual function void configure();
      disk_configure();
      env.detector.num_tracks = 2;
      env.detector.noise_per_layer = 4;
      env.detector.pt_min_gev = 4.0;
      min_events = num_events;
    endfunction

    // every link one empty word
    function wac_gen_event empty_disk_event(bit [7:0] tag);
      wac_gen_event ev = blank_event(tag);
      for (int link = 0; link < NumLinks; link++)
        ev.words[link].push_back(empty_word(tag, (link < NumHome) ? link :
                                                 is_disk_home_link(link) ? link - LinkDisk0 : 0));
      return ev;
    endfunction

    function wac_link_share push_share(int link, bit [63:0] word, longint earliest);
      wac_link_share share = new();
      share.words.push_back(word);
      share.earliest = earliest;
      env.links[link].queue.push_back(share);
      return share;
    endfunction

    virtual task body();
      wac_cover_watch second_opened = new(WatchSecondOpened);
      wac_cover_watch reopened = new(WatchReopened);
      wac_sent_event  whole;
      wac_link_share  second, third;
      wac_rx_event    rx_whole, rx_after;
      longint         start;
      int             late_links = 0;

      setup_disks();
      second_opened.start(vif);
      reopened.start(vif);
      start = env.cycle + 8;
      stream(start, 1);
      whole = send_next(start + period, empty_disk_event(next_tag));
      void'(env.links[LinkLeft].queue.pop_back());
      void'(env.links[LinkDiskRight].queue.pop_back());
      second = push_share(LinkLeft, stray_word(SecondTag, LinkLeft), whole.start);
      third = push_share(LinkDiskRight, empty_word(ThirdTag, 0), whole.start);
      stream(start + 3 * period, num_events - 2);
      env.drain();

      for (int link = 0; link < NumLinks; link++)
        if (link != LinkLeft && link != LinkDiskRight && whole.shares[link].first_cycle != whole.t0)
          late_links++;
      check(late_links == 0 && second.first_cycle == whole.t0 && third.first_cycle == whole.t0,
            $sformatf("stimulus: A opened at %0d with %0d links later, unknown tags at %0d and %0d",
                      whole.t0, late_links, second.first_cycle, third.first_cycle));
      rx_whole = header_of(whole);
      rx_after = header_of(env.sent[3]);
      check(rx_whole != null && rx_whole.flags()[FlagBitNoTlast],
            $sformatf("tag 0x%02h: no_tlast not set", whole.ev.tag));
      check(rx_after != null && rx_after.flags()[FlagBitEarly],
            $sformatf("tag 0x%02h: early_prev not set", env.sent[3].ev.tag));
      check(env.rx.find(SecondTag) == null && env.rx.find(ThirdTag) == null,
            "an event opened beside A was released");
      check_all_released(1);
      $display("INFO %s: second slot opened in %0d cycles, slot reopened in %0d cycles", name,
               second_opened.hits, reopened.hits);
      check(second_opened.hits > 0, "stimulus: SecondOpened never seen");
      check(reopened.hits > 0, "stimulus: Reopened never seen");
    endtask
  endclass

  // ==========================================================================
  // DISK HOME QUEUE
  // ==========================================================================
  // Store 1 holds barrel layer 1 and disk 4. Event N ends its disk 4 share
  // with eight positive hits, the last in bank 0, and one negative hit, and
  // event N+1 starts its share with a negative hit in the next cycle, so bank
  // 0 gets three disk home hits in a row. Layer 1 of N ends with a hit in
  // bank 0 and N+1 starts with one, which the barrel home write takes in the
  // two cycles after. The delay between the two pipelines is not known here,
  // so the barrel pair moves by one cycle against the disk hits per round.
  class wac_test_cover_disk_home_queue_full extends wac_test_disk;
    localparam int QueueLayer = 1;
    localparam int QueueDisk = NumDisks - QueueLayer;
    localparam int DiskLink = LinkDisk0 + QueueDisk;
    localparam int PlusHits = 8;
    localparam int MaxShift = 6;

    function new(string name, virtual wac_tb_if vif, int unsigned seed);
      super.new(name, vif, seed);
      num_events = 2 * (2 * MaxShift + 1);
    endfunction

    virtual function void configure();
      disk_configure();
      env.detector.num_tracks = 0;
      env.detector.num_forward_tracks = 0;
      env.detector.noise_per_layer = 0;
      env.detector.noise_per_disk = 0;
      env.detector.neighbor_noise = 0;
      min_events = num_events;
    endfunction

    // one barrel hit in bank 0, and the disk hits of one event
    function wac_gen_event queue_event(bit [7:0] tag, int plus_hits, int minus_hits);
      wac_gen_event ev = blank_event(tag);
      env.detector.add_cluster(ev, 0, QueueLayer, 3, 0, 500, 1, 10);
      for (int k = 0; k < plus_hits; k++)
        env.detector.add_disk_cluster(ev, 0, 0, QueueDisk, 3, 0, 100 + 40 * k, 1, 2);
      for (int k = 0; k < minus_hits; k++)
        env.detector.add_disk_cluster(ev, 0, 1, QueueDisk, 3, 0, 100 + 40 * k, 1, 2);
      env.detector.finish_event(ev);
      return ev;
    endfunction

    virtual task body();
      longint start;

      setup_disks();
      start = env.cycle + 8;
      for (int shift = -MaxShift; shift <= MaxShift; shift++) begin
        wac_gen_event  first = queue_event(next_tag, PlusHits, 1);
        wac_gen_event  second = queue_event(next_tag + 8'd1, 0, 1);
        wac_sent_event first_sent, second_sent;
        longint        barrel_at = start + period + ((shift > 0) ? shift : 0);
        longint        disk_at = start + period + ((shift < 0) ? -shift : 0);

        if (first.words[QueueLayer].size() != 1 || first.words[DiskLink].size() != PlusHits + 1 ||
            second.words[DiskLink].size() != 1) begin
          fail("stimulus: the queue events do not have the planned shares");
          return;
        end
        first_sent = send_next(start, first);
        second_sent = send_next(start + period, second);
        first_sent.shares[QueueLayer].earliest = barrel_at - 1;
        first_sent.shares[DiskLink].earliest = disk_at - PlusHits - 1;
        second_sent.shares[QueueLayer].earliest = barrel_at;
        second_sent.shares[DiskLink].earliest = disk_at;
        env.wait_until(start + 2 * period + MaxShift + 2);
        check(first_sent.shares[QueueLayer].last_cycle == barrel_at - 1 &&
              second_sent.shares[QueueLayer].first_cycle == barrel_at &&
              first_sent.shares[DiskLink].last_cycle == disk_at - 1 &&
              second_sent.shares[DiskLink].first_cycle == disk_at,
              $sformatf("stimulus: shift %0d, layer %0d at %0d and %0d, disk %0d at %0d and %0d",
                        shift, QueueLayer, first_sent.shares[QueueLayer].last_cycle,
                        second_sent.shares[QueueLayer].first_cycle, QueueDisk,
                        first_sent.shares[DiskLink].last_cycle,
                        second_sent.shares[DiskLink].first_cycle));
        start += 3 * period;
      end
      env.drain();

      check_all_released(1);
      check_no_disk_flags();
      check_store_compared();
    endtask
  endclass

  // ==========================================================================
  // TEST LIST
  // ==========================================================================
  function automatic wac_test wac_make_disk_test(string name, virtual wac_tb_if vif,
                                                 int unsigned seed);
    case (name)
      "disk_links_at_caps": begin
        wac_test_disk_links_at_caps test = new(name, vif, seed);
        return test;
      end
      "disk_over_cap_then_clean": begin
        wac_test_disk_over_cap_then_clean test = new(name, vif, seed);
        return test;
      end
      "disk_full_overlap_lists": begin
        wac_test_disk_full_overlap_lists test = new(name, vif, seed);
        return test;
      end
      "disk_link_masked": begin
        wac_test_disk_link_masked test = new(name, vif, seed);
        return test;
      end
      "disk_home_link_masked": begin
        wac_test_disk_link_masked test = new(name, vif, seed);
        test.home_masked = 1;
        return test;
      end
      "disk_table_switch_mid_event": begin
        wac_test_disk_table_switch_mid_event test = new(name, vif, seed);
        return test;
      end
      "disk_every_module": begin
        wac_test_disk_every_module test = new(name, vif, seed);
        return test;
      end
      "disk_order_errors": begin
        wac_test_disk_order_errors test = new(name, vif, seed);
        return test;
      end
      "cover_disk_reopen": begin
        wac_test_cover_disk_reopen test = new(name, vif, seed);
        return test;
      end
      "cover_disk_home_queue_full": begin
        wac_test_cover_disk_home_queue_full test = new(name, vif, seed);
        return test;
      end
      "link_en_write_rule": begin
        wac_test_link_en_write_rule test = new(name, vif, seed);
        return test;
      end
      default: return null;
    endcase
  endfunction
