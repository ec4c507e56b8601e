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
  longint     want_kept_cut;
  longint     want_dup;
  longint     want_late;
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
      for (int counter = 0; counter < NumCounters; counter++)
      if (!(counter inside {CntKeptDrop, CntDupDrop, CntLateCand}) && cnt_inc[counter] != '0)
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
    int       seq;
    int       buffer;
    int       bank;
    wac_back  expected;
    wac_track cands    [$];
  endclass

  int next_seq;


  // The model runs when the event is built, so a test can check its intent.
  function automatic dedupe_event new_event(int buffer, int bank, wac_track cands[$]);
    dedupe_event ev = new();
    ev.seq = next_seq;
    next_seq = (next_seq + 1) % 256;
    ev.buffer = buffer;
    ev.bank = bank;
    ev.cands = cands;
    ev.expected = new(env.tables[bank]);
    foreach (cands[i]) void'(ev.expected.dedupe(cands[i]));
    want_kept_cut += longint'(ev.expected.counts[CntKeptDrop]);
    want_dup += longint'(ev.expected.counts[CntDupDrop]);
    want_flags[ev.seq] = evt_flags_t'(ev.expected.flags);
    return ev;
  endfunction

  task automatic send(dedupe_event ev, int max_gap = 0);
    foreach (ev.cands[i]) begin
      in_valid = 1'b1;
      in_cand  = env.to_rz(ev.cands[i], ev.seq, ev.buffer, ev.bank);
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
      "shared_levels":   test_shared_levels();
      "equal_layers":    test_equal_layers();
      "tie_both":        test_tie_both();
      "several_kept":    test_several_kept();
      "over_32":         test_over_32();
      "back_to_back":    test_back_to_back();
      "shared_zero":     test_shared_zero();
      "seq_wrap":        test_seq_wrap();
      "random_sparse":   test_random(12, 20, 3);
      "random_dense":    test_random(12, 64, 0);
      "late_two_before": test_late(-2);
      "late_one_before": test_late(-1);
      "late_at_fit":     test_late(0);
      "late_after_fit":  test_late(3);
      default:           failure = {"unknown test ", test};
    endcase
    repeat (8) @(negedge clk);

    if (seen_kept_cut != want_kept_cut)
      error($sformatf("counter 15 counted %0d, expected %0d", seen_kept_cut, want_kept_cut));
    if (seen_dup != want_dup)
      error($sformatf("counter 20 counted %0d, expected %0d", seen_dup, want_dup));
    if (seen_late != want_late)
      error($sformatf("counter 23 counted %0d, expected %0d", seen_late, want_late));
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
          "PASS dedupe_%s (%0d lists, %0d slots, %0d duplicates, %0d over the list)",
          test,
          lists_read,
          slots_read,
          want_dup,
          want_kept_cut
      );
    else $display("FAIL dedupe_%s: %s", test, failure);
    $finish;
  end

endmodule
