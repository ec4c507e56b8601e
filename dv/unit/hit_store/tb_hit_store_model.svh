  // ==========================================================================
  // DISK FRONT END OF THE MODEL
  // ==========================================================================
  // These tests leave the DUT idle. They check the model's framing and disk
  // conversion against values worked out by hand from the spec, and the store
  // view check against streams played back from the model with faults put in.

  localparam int DirectedT0 = 10;
  localparam int DirectedLinkEn = 7'b111_0111;  // link 11 (disk 3) masked

  function automatic bit [63:0] disk_word(int tag, int disk, int module_id, bit row, int strip,
                                          int width, int rseg, bit end_minus, bit last_cut = 1'b0,
                                          bit disk_bit = 1'b1);
    link_word_t word = '0;
    word.tag = tag_t'(tag);
    word.layer = layer_t'(disk);
    word.module_id = 6'(module_id);
    word.row = row;
    word.strip = 12'(strip);
    word.width = 4'(width);
    word.zseg = 6'(rseg);
    word.disk = disk_bit;
    word.end_minus = end_minus;
    word.cut = last_cut;
    return 64'(word);
  endfunction

  function automatic bit [63:0] empty_word(int tag);
    link_word_t word = '0;
    word.tag = tag_t'(tag);
    word.empty = 1'b1;
    return 64'(word);
  endfunction

  // Tables of the directed event: disk 2 module 3 and disk 4 module 0.
  function automatic void directed_tables(wac_tables t);
    t.param[ParSector] = 32'h2000;
    t.param[ParWin] = 32'd80;
    t.param[ParDiskTol0+2] = 32'd12;
    t.param[ParDiskTol0+4] = 32'd20;
    t.disk_geom[2*(NumModules*2+3)] = {16'd384, 16'h5000};
    t.disk_geom[2*(NumModules*2+3)+1] = {18'd0, 6'd20, 8'd7};
    t.disk_nbr[NumModules*2+3] = 32'h0000_e000;
    t.disk_geom[2*(NumModules*4)] = {16'd256, 16'h0100};
    t.disk_nbr[NumDisks*NumModules+NumModules*4] = 32'h0000_0200;
  endfunction

  // Words of the directed event by link, one per cycle from DirectedT0.
  function automatic void directed_words(int tag, output bit [63:0] words[NumLinks][$]);
    foreach (words[link]) words[link].delete();
    for (int link = 0; link < NumLinks; link++) words[link].push_back(empty_word(tag));

    // disk 2 home: a row pair, an end change between two overlapping
    // clusters, a positive cluster after the negative one, four bad words
    words[10].delete();
    words[10].push_back(disk_word(tag, 2, 3, 1'b0, 100, 2, 4, 1'b0));
    words[10].push_back(disk_word(tag, 2, 3, 1'b1, 97, 3, 4, 1'b0));
    words[10].push_back(disk_word(tag, 2, 3, 1'b0, 200, 5, 10, 1'b0));
    words[10].push_back(disk_word(tag, 2, 3, 1'b1, 197, 1, 10, 1'b1));
    words[10].push_back(disk_word(tag, 2, 3, 1'b0, 300, 0, 0, 1'b0));
    words[10].push_back(disk_word(tag, 2, 3, 1'b0, 310, 0, 0, 1'b0, 1'b0, 1'b0));
    words[10].push_back(disk_word(tag, 3, 3, 1'b0, 320, 0, 0, 1'b0));
    words[10].push_back(disk_word(tag, 2, 3, 1'b0, 330, 0, 28, 1'b0));
    words[10].push_back(disk_word(tag, 2, 8, 1'b0, 340, 0, 0, 1'b0));

    // disk 4 home: 65 clusters of the negative end
    words[12].delete();
    for (int i = 0; i <= MaxHome; i++) words[12].push_back(disk_word(tag, 4, 0, 1'b0, i, 0, 1, 1'b1));

    // disk 3 home is masked
    words[11].delete();
    for (int i = 0; i < 3; i++) words[11].push_back(disk_word(tag, 3, 0, 1'b0, i, 0, 0, 1'b0));

    // left: one cluster of disk 2 and one word of a disk 5
    words[13].delete();
    words[13].push_back(disk_word(tag, 2, 3, 1'b0, 10, 0, 2, 1'b0, 1'b1));
    words[13].push_back(disk_word(tag, 5, 0, 1'b0, 10, 0, 2, 1'b0));

    // right: nine clusters of disk 4, positive end
    words[14].delete();
    for (int i = 0; i <= MaxNbr; i++) words[14].push_back(disk_word(tag, 4, 0, 1'b0, 10 * i, 0, 0, 1'b0));
  endfunction

  // Plays an empty event while disabled and then the directed event into
  // the model. TLAST is on the last word of every share.
  function automatic void directed_framing(wac_model model, wac_scoreboard board, int link_en,
                                           int fault);
    bit [63:0] words[NumLinks][$];
    wac_event_proc twin;
    wac_event_words twin_words = new();
    ef_out_t ef_out[NumLinks];
    run_t disk_run[NumBufs][NumDisks][NumEnds];
    store_beat beats[NumLinks][$];
    longint last_cycle = DirectedT0 + MaxHome + IndexOffset + SeedOffset + 100;

    directed_tables(model.tables[0]);
    model.link_en_write(1, 32'(link_en));
    model.ctrl_write(6, 32'd1);
    directed_words(8'h02, words);

    // the model's edge former output, as beats two cycles after their words
    twin = new(model.tables[0], 2);
    foreach (words[link]) twin_words.words[link] = words[link];
    for (int link = int'(NumBarrelLinks); link < NumLinks; link++)
      if (!link_en[link-NumBarrelLinks]) twin_words.words[link].delete();
    twin.run(twin_words);
    for (int link = 0; link < NumLinks; link++) begin
      foreach (twin.emitted[link][i]) begin
        store_beat beat = new();
        beat.cycle = DirectedT0 + 2 + i;
        beat.out = '0;
        beat.out.valid = 1'b1;
        beat.out.data.seq = '0;
        beat.out.data.buffer = '0;
        beat.out.data.disk = twin.emitted[link][i].disk;
        beat.out.data.end_minus = twin.emitted[link][i].end_minus;
        beat.out.data.layer = layer_t'(twin.emitted[link][i].layer);
        beat.out.data.hit.lead = phi_t'(twin.emitted[link][i].lead);
        beat.out.data.hit.trail = phi_t'(twin.emitted[link][i].trail);
        beat.out.data.hit.z_lo = z_t'(twin.emitted[link][i].z_lo);
        beat.out.data.hit.z_hi = z_t'(twin.emitted[link][i].z_hi);
        beat.out.data.hit.src = twin.emitted[link][i].src;
        beats[link].push_back(beat);
      end
    end
    if (fault == 1) beats[10][1].out.data.hit.lead++;
    if (fault == 2) beats[12][63].cycle = DirectedT0 + IndexOffset + 2;

    for (longint c = 0; c < last_cycle; c++) begin
      // empty event at cycle 5, before the enable, the event from DirectedT0
      if (c == 5)
        for (int link = 0; link < NumLinks; link++) model.link_word(c, link, empty_word(8'h01), 1'b1);
      if (c >= DirectedT0) begin
        for (int link = 0; link < NumLinks; link++) begin
          int i = int'(c) - DirectedT0;
          if (i < words[link].size())
            model.link_word(c, link, words[link][i], i == words[link].size() - 1);
        end
      end
      model.end_cycle(c);

      foreach (ef_out[link]) begin
        ef_out[link] = '0;
        foreach (beats[link][i]) if (beats[link][i].cycle == c) ef_out[link] = beats[link][i].out;
      end
      foreach (disk_run[buffer, disk, end_minus]) begin
        int side = (fault == 5) ? 1 - end_minus : end_minus;
        disk_run[buffer][disk][end_minus] = '0;
        if (buffer != 0) continue;
        disk_run[buffer][disk][end_minus].start = hit_addr_t'(twin.disk_start[disk][side]);
        disk_run[buffer][disk][end_minus].stop = hit_addr_t'(twin.disk_stop[disk][side]);
        disk_run[buffer][disk][end_minus].home_end = hit_addr_t'(twin.disk_home_end[disk][side]);
        disk_run[buffer][disk][end_minus].cut_left = twin.disk_cut[disk][SrcLeft];
        disk_run[buffer][disk][end_minus].cut_right = twin.disk_cut[disk][SrcRight];
      end
      if (fault == 3) disk_run[0][4][1].stop++;
      board.store_cycle(c, ef_out, disk_run);
    end
  endfunction

  function automatic void expect_int(string what, longint got, longint want);
    if (got != want) error($sformatf("%s is %0d, expected %0d", what, got, want));
  endfunction

  function automatic void expect_hit(string what, wac_hit got, int lead, int trail, int z_lo,
                                     int z_hi, bit end_minus, src_e src);
    if (got == null) begin
      error($sformatf("%s missing", what));
      return;
    end
    if (got.lead != lead || got.trail != trail || got.z_lo != z_lo || got.z_hi != z_hi ||
        got.end_minus != end_minus || got.src != src || !got.disk)
      error($sformatf("%s is %0d/%0d z %0d/%0d end_minus %0b src %0d disk %0b, expected %0d/%0d z %0d/%0d end_minus %0b src %0d",
                      what, got.lead, got.trail, got.z_lo, got.z_hi, got.end_minus, got.src,
                      got.disk, lead, trail, z_lo, z_hi, end_minus, src));
  endfunction

  // Hand-worked values: disk 2 module 3 has origin 0x5000 (20480), pitch
  // 1.5, row offset 7, b_origin 20 and tolerance 12, its left origin is
  // 0xe000 and the sector is 0x2000 wide.
  task automatic test_model_disk_words();
    wac_model      model = new(2);
    wac_scoreboard board = new(model);
    wac_frame      frame;
    wac_event_proc proc;

    model.keep_closed = 1'b1;
    directed_framing(model, board, DirectedLinkEn, 0);
    if (model.closed_frames.size() != 1) begin
      error($sformatf("%0d events closed, expected 1", model.closed_frames.size()));
      return;
    end
    frame = model.closed_frames[0];
    proc = frame.proc;

    // framing: the empty event's words are disabled drops, link 11 counts in 26 only
    expect_int("counter 6", model.counts[CntDisabledDrop], NumLinks - 1);
    expect_int("counter 26", model.counts[CntMaskedDrop], 4);
    expect_int("counter 3", model.counts[CntOrderErr], 6);
    expect_int("counter 24", model.counts[CntDiskTrunc], 1);
    expect_int("counter 25", model.counts[CntDiskNbrTrunc], 1);
    expect_int("counter 7", model.counts[CntNoTlast], 0);
    expect_int("flags", longint'(frame.flags | proc.flags),
               longint'((1 << FlagOrderErr) | (1 << (FlagDiskTrunc0 + 4)) | (1 << FlagDiskNbrTrunc)));
    expect_int("header flags field", longint'(frame.expected.header[45:18]),
               longint'(frame.flags | proc.flags));

    // disk 2 home: the row pair, the end change, the late positive cluster
    expect_int("hits of link 10", proc.emitted[10].size(), 4);
    if (proc.emitted[10].size() == 4) begin
      expect_hit("link 10 hit 0", proc.emitted[10][0], 20620, 20646, 24, 25, 1'b0, SrcHome);
      expect_hit("link 10 hit 1", proc.emitted[10][1], 20768, 20801, 27, 28, 1'b0, SrcHome);
      expect_hit("link 10 hit 2", proc.emitted[10][2], 20770, 20797, 27, 28, 1'b1, SrcHome);
      expect_hit("link 10 hit 3", proc.emitted[10][3], 20918, 20943, 20, 21, 1'b0, SrcHome);
    end
    expect_int("hits of link 13", proc.emitted[13].size(), 1);
    if (proc.emitted[13].size() == 1)
      expect_hit("link 13 hit 0", proc.emitted[13][0], 49155, 49180, 22, 23, 1'b0, SrcLeft);
    expect_int("hits of link 11", proc.emitted[11].size(), 0);
    expect_int("hits of link 12", proc.emitted[12].size(), MaxHome);
    expect_int("hits of link 14", proc.emitted[14].size(), MaxNbr);

    // disk 2 runs
    expect_int("disk 2 positive start", proc.disk_start[2][0], 87);
    expect_int("disk 2 positive home end", proc.disk_home_end[2][0], 90);
    expect_int("disk 2 positive stop", proc.disk_stop[2][0], 90);
    expect_int("disk 2 negative start", proc.disk_start[2][1], 88);
    expect_int("disk 2 negative stop", proc.disk_stop[2][1], 89);
    expect_int("disk 2 positive idx(40)", proc.disk_index[2][0][40], 87);
    expect_int("disk 2 positive idx(41)", proc.disk_index[2][0][41], 89);
    expect_int("disk 2 positive idx(97)", proc.disk_index[2][0][97], 90);
    expect_int("disk 2 positive store address of run address 87", proc.disk_store_addr(0, 87), 160);
    expect_int("disk 2 cut left", proc.disk_cut[2][SrcLeft], 1);

    // disk 4: 64 negative home hits, eight right hits at the positive end
    expect_int("disk 4 negative stop", proc.disk_stop[4][1], 152);
    expect_int("disk 4 positive home end", proc.disk_home_end[4][0], 88);
    expect_int("disk 4 positive stop", proc.disk_stop[4][0], 96);
    expect_int("disk 4 positive idx(16)", proc.disk_index[4][0][16], 88);
    expect_int("disk 4 positive idx(17)", proc.disk_index[4][0][17], 90);
    expect_int("disk 4 positive idx(18)", proc.disk_index[4][0][18], 96);
    expect_int("disk 4 positive idx(128)", proc.disk_index[4][0][128], 96);
  endtask

  // The store view check passes the model's own streams and catches a
  // changed hit, a hit after the index strobe, a wrong end run and swapped
  // ends. Fault 4 masks every disk link, which leaves nothing to compare.
  task automatic test_store_view_check();
    for (int fault = 0; fault <= 5; fault++) begin
      wac_model      model = new(2);
      wac_scoreboard board = new(model);
      board.max_printed = 0;
      board.check_store();
      directed_framing(model, board, (fault == 4) ? 0 : DirectedLinkEn, fault);
      board.store_check.final_check();
      case (fault)
        0: begin
          expect_int("errors of the clean streams", board.errors, 0);
          expect_int("events compared", board.store_check.events_checked, 1);
          expect_int("end runs compared", board.store_check.runs_checked, 2 * NumDisks * NumEnds);
        end
        4: begin
          expect_int("errors with every disk link masked", board.errors, 0);
          expect_int("events compared with every disk link masked",
                     board.store_check.events_checked, 0);
        end
        default:
          if (board.errors == 0) error($sformatf("fault %0d of the store view went unseen", fault));
      endcase
    end
  endtask
