module tb_dedupe;
  import wac_pkg::*;
  import wac_model_pkg::*;
  import tb_dedupe_pkg::*;

  localparam int ReadDelay = 32;  // last candidate to the fitter's read, below the budget
  localparam int TakeLead = 4;  // last on-time candidate to S_FIT in the late tests

  // ==========================================================================
  // CLOCK, RESET, DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  logic                                          in_valid;
  rz_cand_t                                      in_cand;
  params_t      [NumBanksCfg-1:0]                params;
  logic         [    NumBufs-1:0][MaxTracks-1:0] kept;
  evt_strobe_t                                   fit_start;
  buf_strobe_t                                   clear;
  kept_req_t                                     req;
  kept_t                                         payload;
  flag_report_t                                  flag;
  cnt_inc_t                                      cnt_inc;

  wac_dedupe u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_i       (in_cand),
      .params_i   (params),
      .kept_o     (kept),
      .fit_start_i(fit_start),
      .clear_i    (clear),
      .req_i      (req),
      .payload_o  (payload),
      .flag_o     (flag),
      .cnt_inc_o  (cnt_inc)
  );

  dedupe_env  env;
  string      failure;
  int         errors;
  evt_flags_t seen_flags    [int];
  evt_flags_t want_flags    [int];
  longint     seen_kept_cut;
  longint     seen_dup;
  longint     seen_late;
  longint     seen_xsec;
  longint     want_kept_cut;
  longint     want_dup;
  longint     want_late;
  longint     want_xsec;
  int         lists_read;
  int         slots_read;

  function automatic void error(string text);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, text);
    if (failure == "") failure = text;
  endfunction

  function automatic void require(bit condition, string what);
    if (!condition && failure == "") failure = {"stimulus: ", what};
  endfunction

  // ==========================================================================
  // MONITOR
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      seen_kept_cut += longint'(cnt_inc[CntKeptDrop]);
      seen_dup += longint'(cnt_inc[CntDupDrop]);
      seen_late += longint'(cnt_inc[CntLateCand]);
      seen_xsec += longint'(cnt_inc[CntXsecDrop]);
      for (int counter = 0; counter < NumCounters; counter++)
      if (!(counter inside {CntKeptDrop, CntDupDrop, CntLateCand, CntXsecDrop})
          && cnt_inc[counter] != '0)
        error($sformatf("counter %0d incremented by %0d", counter, cnt_inc[counter]));
      if (flag.valid) begin
        if (!seen_flags.exists(int'(flag.seq))) seen_flags[int'(flag.seq)] = '0;
        seen_flags[int'(flag.seq)] |= flag.flags;
      end
    end
  end

  // ==========================================================================
  // CANDIDATES AND THE FITTER'S READ
  // ==========================================================================
  class dedupe_event;
    int             seq;
    int             buffer;
    int             bank;
    wac_back        expected;
    wac_track       cands    [$];
    src_e           owner    [$];
    bit       [1:0] copied   [$];
    int             nbr_list [$];
    int             xsec;
  endclass

  // candidates with their owners and copy bits
  class cand_list;
    wac_track       cands [$];
    src_e           owner [$];
    bit       [1:0] copied[$];

    function void add(wac_track track, src_e side = SrcHome, bit [1:0] bits = 2'b00);
      cands.push_back(track);
      owner.push_back(side);
      copied.push_back(bits);
    endfunction
  endclass

  int next_seq;

  // Home candidates only, with random copy bits, which play no part then.
  function automatic dedupe_event new_event(int buffer, int bank, wac_track cands[$]);
    cand_list list = new();
    foreach (cands[i]) list.add(cands[i], SrcHome, 2'(env.rand32()));
    return nbr_event(buffer, bank, list);
  endfunction

  // The model runs when the event is built, so a test can check its intent.
  // The model decides between home candidates, and the ownership decision
  // against neighbor candidates is made here around it.
  function automatic dedupe_event nbr_event(int buffer, int bank, cand_list list);
    dedupe_event ev = new();
    ev.seq = next_seq;
    next_seq = (next_seq + 1) % 256;
    ev.buffer = buffer;
    ev.bank = bank;
    ev.cands = list.cands;
    ev.owner = list.owner;
    ev.copied = list.copied;
    ev.expected = new(env.tables[bank]);
    foreach (ev.cands[i]) begin
      wac_track cand = ev.cands[i];
      cand.number = i;
      if (ev.owner[i] != SrcHome) begin
        for (int slot = 0; slot < MaxTracks; slot++) begin
          wac_track kept_track = ev.expected.slots[slot];
          if (kept_track == null || !ev.expected.duplicates(cand, kept_track)) continue;
          if (ev.owner[i] == SrcRight && ev.copied[kept_track.number][1]) continue;
          ev.expected.slots[slot] = null;
          ev.xsec++;
        end
        if (ev.nbr_list.size() < NbrListSize) ev.nbr_list.push_back(i);
        else ev.xsec++;
      end else if (yields_to_list(ev, i)) begin
        ev.xsec++;
      end else begin
        void'(ev.expected.dedupe(cand));
      end
    end
    want_kept_cut += longint'(ev.expected.counts[CntKeptDrop]);
    want_dup += longint'(ev.expected.counts[CntDupDrop]);
    want_xsec += longint'(ev.xsec);
    want_flags[ev.seq] = evt_flags_t'(ev.expected.flags);
    if (ev.xsec > 0) want_flags[ev.seq].xsec_drop = 1'b1;
    return ev;
  endfunction

  function automatic bit yields_to_list(dedupe_event ev, int number);
    foreach (ev.nbr_list[i]) begin
      int entry = ev.nbr_list[i];
      if (!ev.expected.duplicates(ev.cands[number], ev.cands[entry])) continue;
      if (ev.owner[entry] == SrcLeft || !ev.copied[number][1]) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic send(dedupe_event ev, int max_gap = 0);
    foreach (ev.cands[i]) begin
      in_valid = 1'b1;
      in_cand  = env.to_rz(ev.cands[i], ev.seq, ev.buffer, ev.bank, ev.owner[i], ev.copied[i]);
      @(negedge clk);
      in_valid = 1'b0;
      in_cand  = env.to_rz(ev.cands[i], env.rand32(), env.rand32(), env.rand32());
      if (max_gap > 0) repeat (env.rand_range(0, max_gap)) @(negedge clk);
    end
  endtask

  // Takes the list at S_FIT and clears the buffer in the next cycle, as the
  // fitter does, then reads every kept slot.
  task automatic read_list(dedupe_event ev);
    logic [MaxTracks-1:0] want = '0;
    int slots[$];

    for (int slot = 0; slot < MaxTracks; slot++) begin
      if (ev.expected.slots[slot] == null) continue;
      want[slot] = 1'b1;
      slots.push_back(slot);
    end
    fit_start             = evt_strobe_t'({env.rand32(), env.rand32(), env.rand32()});
    fit_start.valid       = 1'b1;
    fit_start.desc.seq    = seq_t'(ev.seq);
    fit_start.desc.buffer = buf_t'(ev.buffer);
    if (kept[ev.buffer] !== want)
      error($sformatf(
            "seq %0d buffer %0d: kept %b, expected %b", ev.seq, ev.buffer, kept[ev.buffer], want));
    @(negedge clk);
    fit_start.valid = 1'b0;

    clear.valid     = 1'b1;
    clear.buffer    = buf_t'(ev.buffer);
    @(negedge clk);
    clear = buf_strobe_t'(env.rand32());
    clear.valid = 1'b0;
    @(negedge clk);
    if (kept[ev.buffer] !== '0)
      error($sformatf("buffer %0d: kept %b after its clear", ev.buffer, kept[ev.buffer]));

    for (int i = 0; i <= slots.size(); i++) begin
      if (i > 0) begin
        wac_track track = ev.expected.slots[slots[i-1]];
        kept_t used = env.payload_mask(track.mask);
        kept_t want_payload = env.payload_of(track);
        if ((payload & used) !== want_payload)
          error($sformatf(
                "seq %0d slot %0d: payload %h, expected %h (%s)",
                ev.seq,
                slots[i-1],
                payload & used,
                want_payload,
                track.show()
                ));
        slots_read++;
      end
      if (i < slots.size()) begin
        req.valid  = 1'b1;
        req.buffer = buf_t'(ev.buffer);
        req.slot   = slot_t'(slots[i]);
      end else begin
        req = kept_req_t'(env.rand32());
        req.valid = 1'b0;
      end
      @(negedge clk);
    end
    lists_read++;
  endtask

  task automatic run_event(dedupe_event ev, int max_gap = 0);
    send(ev, max_gap);
    repeat (ReadDelay) @(negedge clk);
    read_list(ev);
  endtask

  function automatic void publish_tables();
    for (int bank = 0; bank < NumBanksCfg; bank++) params[bank] = env.params_of(bank);
  endfunction

  // ==========================================================================
  // TESTS
  // ==========================================================================
  // N_SHARED = 3: shares of 2, 3 and 6 hits, and fewer layers against more
  task automatic test_shared_levels();
    wac_track cands[$];
    wac_track first = env.make_track(6'b111111, 40);
    dedupe_event ev;
    cands.push_back(first);
    cands.push_back(env.sharing(first, 6'b111111, 6'b000011, 10));  // two shared, distinct
    cands.push_back(env.sharing(first, 6'b111111, 6'b000111, 20));  // three shared, replaces
    cands.push_back(env.sharing(cands[2], 6'b111111, 6'b111111, 30));  // six shared, wider
    cands.push_back(env.sharing(cands[2], 6'b111111, 6'b111111, 5));  // six shared, narrower
    cands.push_back(env.sharing(cands[4], 6'b011111, 6'b011111, 0));  // fewer layers
    ev = new_event(0, 0, cands);
    require(
        ev.expected.slots[0] == cands[4] && ev.expected.slots[1] == cands[1]
            && ev.expected.slots[2] == null,
        "kept list of shared_levels");
    require(ev.expected.counts[CntDupDrop] == 4, "four duplicates in shared_levels");
    run_event(ev);
  endtask

  task automatic test_equal_layers();
    wac_track cands[$];
    wac_track first = env.make_track(6'b101111, 40);
    dedupe_event ev;
    cands.push_back(env.make_track(6'b111111, 3));
    cands.push_back(first);
    cands.push_back(env.sharing(first, 6'b111011, 6'b101011, 20));  // narrower, replaces
    cands.push_back(env.sharing(first, 6'b101111, 6'b101111, 30));  // wider than slot 1 now
    cands.push_back(env.sharing(first, 6'b110111, 6'b100111, 19));  // one narrower still
    ev = new_event(1, 1, cands);
    require(ev.expected.slots[1] == cands[4] && ev.expected.counts[CntDupDrop] == 3,
            "kept list of equal_layers");
    run_event(ev);
  endtask

  task automatic test_tie_both();
    wac_track cands[$];
    wac_track first = env.make_track(6'b111111, 25);
    dedupe_event ev;
    cands.push_back(first);
    cands.push_back(env.sharing(first, 6'b111111, 6'b111111, 25));
    cands.push_back(env.sharing(first, 6'b111111, 6'b110101, 25));
    ev = new_event(2, 0, cands);
    require(
        ev.expected.slots[0] == first && ev.expected.slots[1] == null
            && ev.expected.counts[CntDupDrop] == 2,
        "kept list of tie_both");
    run_event(ev);
  endtask

  // N_SHARED = 2: one candidate replaces two kept tracks, and another is
  // dropped by one of its two kept duplicates
  task automatic test_several_kept();
    wac_track cands[$];
    wac_track kept_tracks[4];
    wac_track winner;
    wac_track loser;
    dedupe_event ev;
    env.set_shared(0, 2);
    publish_tables();
    for (int i = 0; i < 4; i++) begin
      kept_tracks[i] = env.make_track(6'b011111, 30 + i);
      cands.push_back(kept_tracks[i]);
    end
    winner = env.sharing(kept_tracks[1], 6'b111111, 6'b000011, 50);
    winner.addr[3] = kept_tracks[3].addr[3];
    winner.addr[4] = kept_tracks[3].addr[4];
    cands.push_back(winner);
    cands.push_back(env.make_track(6'b111100, 8));  // slot 3, freed by the winner
    cands.push_back(env.make_track(6'b001111, 8));  // slot 4
    loser = env.sharing(kept_tracks[2], 6'b011111, 6'b000110, 40);
    loser.addr[0] = cands[6].addr[0];
    loser.addr[3] = cands[6].addr[3];
    cands.push_back(loser);
    ev = new_event(0, 0, cands);
    require(
        ev.expected.slots[1] == winner && ev.expected.slots[3] == cands[5]
            && ev.expected.slots[4] == cands[6] && ev.expected.slots[2] == kept_tracks[2]
            && ev.expected.counts[CntDupDrop] == 3,
        "kept list of several_kept");
    run_event(ev);
  endtask

  task automatic test_over_32();
    wac_track cands[$];
    dedupe_event ev;
    for (int i = 0; i < 40; i++)
      cands.push_back(env.make_track(6'(env.rand_range(15, 63)) | 6'b100001, 100));
    cands.push_back(env.sharing(cands[5], 6'b111111, 6'b111111, 2));  // replaces slot 5 when full
    cands.push_back(env.make_track(6'b111111, 2));
    ev = new_event(1, 0, cands);
    require(ev.expected.counts[CntKeptDrop] == 9 && ev.expected.slots[5] == cands[40],
            "kept list of over_32");
    run_event(ev);
  endtask

  // Event B streams in while the list of event A is read and cleared.
  task automatic test_back_to_back();
    wac_track pool[$];
    wac_track cands_a[$];
    wac_track cands_b[$];
    dedupe_event ev_a;
    dedupe_event ev_b;
    for (int i = 0; i < 12; i++) pool.push_back(env.make_track(6'b111111, env.rand_range(0, 60)));
    for (int i = 0; i < 40; i++) begin
      wac_track base = pool[env.rand_range(0, pool.size()-1)];
      cands_a.push_back(
          env.sharing(
          base, 6'(env.rand_range(0, 63)) | 6'b100001, 6'(env.rand32()), env.rand_range(0, 60)));
      cands_b.push_back(
          env.sharing(
          base, 6'(env.rand_range(0, 63)) | 6'b010001, 6'(env.rand32()), env.rand_range(0, 60)));
    end
    ev_a = new_event(2, 0, cands_a);
    ev_b = new_event(0, 1, cands_b);
    send(ev_a);
    fork
      send(ev_b);
      begin
        repeat (ReadDelay / 4) @(negedge clk);
        read_list(ev_a);
      end
    join
    repeat (ReadDelay) @(negedge clk);
    read_list(ev_b);
  endtask

  task automatic test_shared_zero();
    wac_track cands[$];
    wac_track first = env.make_track(6'b111111, 10);
    dedupe_event ev;
    env.set_shared(1, 0);
    publish_tables();
    cands.push_back(first);
    for (int i = 0; i < 33; i++)
      cands.push_back(env.sharing(first, 6'b111111, 6'b111111, 10 - i % 3));
    ev = new_event(0, 1, cands);
    require(ev.expected.counts[CntDupDrop] == 0 && ev.expected.counts[CntKeptDrop] == 2,
            "kept list of shared_zero");
    run_event(ev);
  endtask

  // The same seq comes round 256 events after a list was taken, and must
  // start a new list instead of meeting the tracks of the old one.
  task automatic test_seq_wrap();
    wac_track cands[$];
    dedupe_event ev_first;
    dedupe_event ev_again;
    for (int i = 0; i < 3; i++) cands.push_back(env.make_track(6'b111111, 10 + i));
    ev_first = new_event(0, 0, cands);
    run_event(ev_first);
    repeat (4 * EventPeriod) @(negedge clk);
    next_seq = ev_first.seq;
    ev_again = new_event(1, 0, cands);
    require(ev_again.expected.counts[CntDupDrop] == 0, "kept list of seq_wrap");
    run_event(ev_again);
  endtask

  // One more candidate arrives offset cycles after S_FIT, before it when
  // negative. It shares every hit with the first kept track and is narrower,
  // so a compare would replace that track. From the cycle before S_FIT on it
  // is dropped without a compare, sets late_cand and counts in counter 23.
  task automatic test_late(int offset);
    wac_track on_time[$];
    wac_track model_cands[$];
    wac_track first = env.make_track(6'b111111, 30);
    wac_track extra = env.sharing(first, 6'b111111, 6'b111111, 5);
    bit late = offset >= -1;
    dedupe_event ev;

    on_time.push_back(first);
    on_time.push_back(env.make_track(6'b101111, 20));
    on_time.push_back(env.make_track(6'b011110, 10));
    model_cands = on_time;
    if (!late) model_cands.push_back(extra);
    ev = new_event(1, 0, model_cands);
    ev.cands = on_time;
    if (late) begin
      want_flags[ev.seq].late_cand = 1'b1;
      want_late++;
    end
    require(ev.expected.slots[0] == (late ? first : extra), "kept list of the late test");

    send(ev);
    fork
      begin
        repeat (TakeLead) @(negedge clk);
        read_list(ev);
      end
      begin
        repeat (TakeLead + offset) @(negedge clk);
        in_valid = 1'b1;
        in_cand  = env.to_rz(extra, ev.seq, ev.buffer, ev.bank);
        @(negedge clk);
        in_valid = 1'b0;
        in_cand  = env.to_rz(extra, env.rand32(), env.rand32(), env.rand32());
      end
    join
    repeat (4) @(negedge clk);
    if (kept[ev.buffer] !== '0)
      error($sformatf("buffer %0d: kept %b after the late candidate", ev.buffer, kept[ev.buffer]));
  endtask

  // Random events from a small pool of hits, every N_SHARED from 1 to 7
  task automatic test_random(int events, int max_cands, int max_gap);
    for (int event_index = 0; event_index < events; event_index++) begin
      wac_track pool[$];
      wac_track cands[$];
      int bank = env.rand_range(0, 1);
      env.set_shared(bank, 1 + event_index % 7);
      publish_tables();
      repeat (env.rand_range(
          3, 20
      ))
      pool.push_back(env.make_track(6'b111111, env.rand_range(0, 40)));
      repeat (env.rand_range(
          0, max_cands
      )) begin
        wac_track base = pool[env.rand_range(0, pool.size()-1)];
        bit [NumLayers-1:0] mask = 6'(env.rand32());
        mask[env.rand_range(0, 2)] = 1'b1;
        mask[env.rand_range(3, 5)] = 1'b1;
        cands.push_back(env.sharing(
                        base, mask, 6'(env.rand32() | env.rand32()), env.rand_range(0, 40)));
      end
      run_event(new_event(event_index % NumBufs, bank, cands), max_gap);
    end
  endtask

  // ==========================================================================
  // NEIGHBOR CANDIDATES
  // ==========================================================================
  // A left neighbor candidate removes a kept track that both neighbors copy,
  // although it ranks below it, and a later home track takes the freed slot.
  task automatic test_nbr_left_removes();
    cand_list list = new();
    wac_track copied_both = env.make_track(6'b111111, 20);
    wac_track other = env.make_track(6'b111111, 30);
    wac_track later = env.make_track(6'b111110, 10);
    dedupe_event ev;
    list.add(copied_both, SrcHome, 2'b11);
    list.add(other, SrcHome, 2'b00);
    list.add(env.sharing(copied_both, 6'b011111, 6'b000111, 60), SrcLeft);
    list.add(later, SrcHome, 2'b01);
    ev = nbr_event(0, 0, list);
    require(
        ev.expected.slots[0] == later && ev.expected.slots[1] == other
            && ev.expected.slots[2] == null && ev.xsec == 1
            && ev.expected.counts[CntDupDrop] == 0,
        "kept list of nbr_left_removes");
    run_event(ev);
  endtask

  // A right neighbor candidate shares three hits with a track that the right
  // neighbor copies and three with one that only the left neighbor copies.
  // It removes the second. A later home track that the right neighbor copies
  // stays beside it, and one that it does not copy is dropped.
  task automatic test_nbr_right_copied();
    cand_list list = new();
    wac_track right_copy = env.make_track(6'b111111, 20);
    wac_track left_copy = env.make_track(6'b111111, 20);
    wac_track right = env.sharing(right_copy, 6'b111111, 6'b000111, 40);
    wac_track stays;
    wac_track dropped;
    dedupe_event ev;
    for (int layer = 3; layer < NumLayers; layer++) right.addr[layer] = left_copy.addr[layer];
    stays   = env.sharing(right, 6'b111111, 6'b111000, 30);
    dropped = env.sharing(right, 6'b111111, 6'b010011, 5);
    list.add(right_copy, SrcHome, 2'b10);
    list.add(left_copy, SrcHome, 2'b01);
    list.add(right, SrcRight);
    list.add(stays, SrcHome, 2'b10);
    list.add(dropped, SrcHome, 2'b01);
    ev = nbr_event(1, 1, list);
    require(
        ev.expected.slots[0] == right_copy && ev.expected.slots[1] == stays
            && ev.expected.slots[2] == null && ev.xsec == 2,
        "kept list of nbr_right_copied");
    run_event(ev);
  endtask

  // Home candidates that yield to an entry are dropped before the kept-list
  // compare, the first right after the entry's own candidate. The event starts
  // with a neighbor candidate, and one dropped candidate would have replaced
  // a kept track.
  task automatic test_nbr_home_dropped();
    cand_list list = new();
    wac_track left = env.make_track(6'b111111, 30);
    wac_track right = env.make_track(6'b111111, 30);
    wac_track first_kept = env.make_track(6'b111111, 20);
    wac_track second_kept = env.sharing(left, 6'b111111, 6'b100001, 5);
    wac_track third_kept = env.sharing(right, 6'b111111, 6'b111000, 2);
    wac_track replacing = env.sharing(left, 6'b111111, 6'b000111, 1);
    dedupe_event ev;
    for (int layer = 3; layer < NumLayers; layer++) replacing.addr[layer] = first_kept.addr[layer];
    list.add(left, SrcLeft);
    list.add(env.sharing(left, 6'b111111, 6'b001111, 0), SrcHome, 2'b11);
    list.add(first_kept, SrcHome, 2'b00);
    list.add(env.sharing(left, 6'b011111, 6'b010101, 5), SrcHome, 2'b01);
    list.add(second_kept, SrcHome, 2'b00);
    list.add(replacing, SrcHome, 2'b10);
    list.add(right, SrcRight);
    list.add(third_kept, SrcHome, 2'b10);
    list.add(env.sharing(right, 6'b111111, 6'b000111, 2), SrcHome, 2'b01);
    ev = nbr_event(2, 0, list);
    require(
        ev.expected.slots[0] == first_kept && ev.expected.slots[1] == second_kept
            && ev.expected.slots[2] == third_kept && ev.expected.slots[3] == null
            && ev.xsec == 4 && ev.expected.counts[CntDupDrop] == 0,
        "kept list of nbr_home_dropped");
    run_event(ev);
  endtask

  // Sixteen neighbor candidates fill the list. The seventeenth removes a kept
  // track and finds the list full in the same cycle, and the eighteenth finds
  // it full. A home track that shares hits with the last entry is dropped, and
  // one that shares hits with the seventeenth is kept.
  task automatic test_nbr_full();
    cand_list list = new();
    wac_track kept_track = env.make_track(6'b111111, 10);
    wac_track last_in;
    wac_track over;
    dedupe_event ev;
    list.add(kept_track, SrcHome, 2'b00);
    for (int index = 0; index < NbrListSize; index++) begin
      last_in = env.make_track(6'b111111, 50);
      list.add(last_in, (index % 2 == 0) ? SrcLeft : SrcRight);
    end
    over = env.sharing(kept_track, 6'b111111, 6'b111000, 50);
    list.add(over, SrcRight);
    list.add(env.make_track(6'b111111, 50), SrcLeft);
    list.add(env.sharing(last_in, 6'b111111, 6'b000111, 0), SrcHome, 2'b00);
    list.add(env.sharing(over, 6'b111111, 6'b111111, 0), SrcHome, 2'b00);
    ev = nbr_event(0, 1, list);
    require(
        ev.expected.slots[0] == list.cands[NbrListSize+4] && ev.expected.slots[1] == null
            && ev.xsec == 4 && ev.nbr_list.size() == NbrListSize,
        "kept list of nbr_full");
    run_event(ev);
  endtask

  // Event B follows event A without a gap, so its first candidate meets A's
  // last neighbor candidate in the commit stage, and A's list is read while
  // B streams in. A's neighbor list must not reach B's candidates.
  task automatic test_nbr_two_events();
    cand_list list_a = new();
    cand_list list_b = new();
    wac_track kept_a = env.make_track(6'b111111, 10);
    wac_track left_a = env.sharing(kept_a, 6'b111111, 6'b000111, 50);
    wac_track right_a = env.make_track(6'b111111, 50);
    wac_track first_b = env.sharing(right_a, 6'b111111, 6'b111111, 10);
    wac_track right_b = env.sharing(first_b, 6'b111111, 6'b000111, 50);
    dedupe_event ev_a;
    dedupe_event ev_b;
    list_a.add(kept_a, SrcHome, 2'b00);
    for (int index = 0; index < 6; index++)
      list_a.add(env.make_track(6'b111111, env.rand_range(0, 60)), SrcHome, 2'(env.rand32()));
    list_a.add(left_a, SrcLeft);
    list_a.add(right_a, SrcRight);
    list_b.add(first_b, SrcHome, 2'b00);
    list_b.add(env.sharing(left_a, 6'b111111, 6'b111111, 10), SrcHome, 2'b00);
    for (int index = 0; index < 16; index++)
      list_b.add(env.make_track(6'b111111, env.rand_range(0, 60)), SrcHome, 2'(env.rand32()));
    list_b.add(right_b, SrcRight);
    list_b.add(env.sharing(right_b, 6'b111111, 6'b111000, 0), SrcHome, 2'b01);
    list_b.add(env.make_track(6'b111111, 20), SrcHome, 2'b00);
    ev_a = nbr_event(2, 0, list_a);
    ev_b = nbr_event(0, 1, list_b);
    require(ev_a.xsec == 1 && ev_a.expected.slots[0] == null, "list A of nbr_two_events");
    require(
        ev_b.xsec == 2 && ev_b.expected.slots[0] == list_b.cands[NbrListSize+4]
                && ev_b.expected.slots[1] == list_b.cands[1],
        "list B of nbr_two_events");
    send(ev_a);
    fork
      send(ev_b);
      begin
        repeat (ReadDelay / 4) @(negedge clk);
        read_list(ev_a);
      end
    join
    repeat (ReadDelay) @(negedge clk);
    read_list(ev_b);
  endtask

  // Random events of home and neighbor candidates from a small pool of hits,
  // each following the last without a gap and read while the next streams in
  task automatic test_random_neighbors(int events, int max_gap);
    dedupe_event previous = null;
    for (int event_index = 0; event_index < events; event_index++) begin
      cand_list list = new();
      wac_track pool[$];
      dedupe_event ev;
      int bank = env.rand_range(0, 1);
      env.set_shared(bank, 1 + event_index % 7);
      publish_tables();
      repeat (env.rand_range(
          3, 16
      ))
      pool.push_back(env.make_track(6'b111111, env.rand_range(0, 40)));
      repeat (env.rand_range(
          0, 64
      )) begin
        wac_track base = pool[env.rand_range(0, pool.size()-1)];
        bit [NumLayers-1:0] mask = 6'(env.rand32());
        wac_track cand;
        int kind = env.rand_range(0, 3);
        mask[env.rand_range(0, 2)] = 1'b1;
        mask[env.rand_range(3, 5)] = 1'b1;
        cand = env.sharing(base, mask, 6'(env.rand32() | env.rand32()), env.rand_range(0, 40));
        if (kind == 0) list.add(cand, SrcLeft);
        else if (kind == 1) list.add(cand, SrcRight);
        else list.add(cand, SrcHome, 2'(env.rand32()));
      end
      ev = nbr_event(event_index % NumBufs, bank, list);
      if (previous == null) begin
        send(ev, max_gap);
      end else begin
        fork
          send(ev, max_gap);
          begin
            repeat (ReadDelay / 4) @(negedge clk);
            read_list(previous);
          end
        join
      end
      previous = ev;
    end
    repeat (ReadDelay) @(negedge clk);
    read_list(previous);
  endtask

  // ==========================================================================
  // MAIN
  // ==========================================================================
  initial begin
    string       test;
    int unsigned seed_value;

    if (!$value$plusargs("TEST=%s", test)) test = "shared_levels";
    if (!$value$plusargs("SEED=%d", seed_value)) seed_value = 1;
    env       = new(seed_value);
    failure   = "";
    next_seq  = int'(env.rand32() % 256);
    in_valid  = 1'b0;
    in_cand   = '0;
    req       = '0;
    fit_start = '0;
    clear     = '0;
    publish_tables();

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    case (test)
      "shared_levels":         test_shared_levels();
      "equal_layers":          test_equal_layers();
      "tie_both":              test_tie_both();
      "several_kept":          test_several_kept();
      "over_32":               test_over_32();
      "back_to_back":          test_back_to_back();
      "shared_zero":           test_shared_zero();
      "seq_wrap":              test_seq_wrap();
      "random_sparse":         test_random(12, 20, 3);
      "random_dense":          test_random(12, 64, 0);
      "late_two_before":       test_late(-2);
      "late_one_before":       test_late(-1);
      "late_at_fit":           test_late(0);
      "late_after_fit":        test_late(3);
      "nbr_left_removes":      test_nbr_left_removes();
      "nbr_right_copied":      test_nbr_right_copied();
      "nbr_home_dropped":      test_nbr_home_dropped();
      "nbr_full":              test_nbr_full();
      "nbr_two_events":        test_nbr_two_events();
      "random_neighbors":      test_random_neighbors(16, 0);
      "random_neighbors_gaps": test_random_neighbors(16, 2);
      default:                 failure = {"unknown test ", test};
    endcase
    repeat (8) @(negedge clk);

    if (seen_kept_cut != want_kept_cut)
      error($sformatf("counter 15 counted %0d, expected %0d", seen_kept_cut, want_kept_cut));
    if (seen_dup != want_dup)
      error($sformatf("counter 20 counted %0d, expected %0d", seen_dup, want_dup));
    if (seen_late != want_late)
      error($sformatf("counter 23 counted %0d, expected %0d", seen_late, want_late));
    if (seen_xsec != want_xsec)
      error($sformatf("counter 13 counted %0d, expected %0d", seen_xsec, want_xsec));
    foreach (want_flags[seq]) begin
      evt_flags_t got;
      got = seen_flags.exists(seq) ? seen_flags[seq] : '0;
      if (got != want_flags[seq])
        error($sformatf("flags of seq %0d: %b, expected %b", seq, got, want_flags[seq]));
    end
    foreach (seen_flags[seq])
    if (!want_flags.exists(seq)) error($sformatf("flag report for unknown seq %0d", seq));

    if (failure == "")
      $display(
          "PASS dedupe_%s (%0d lists, %0d slots, %0d duplicates, %0d over the list, %0d xsec)",
          test,
          lists_read,
          slots_read,
          want_dup,
          want_kept_cut,
          want_xsec
      );
    else $display("FAIL dedupe_%s: %s", test, failure);
    $finish;
  end

endmodule
