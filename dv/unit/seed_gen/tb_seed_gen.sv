module tb_seed_gen;
  import wac_pkg::*;
  import tb_seed_gen_pkg::*;

  localparam int unsigned ReadWindow = 80;  // cycles after S_SEED in which a buffer may be read
  localparam int unsigned DrainTime  = 120;

  // ==========================================================================
  // CLOCK, RESET, DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  evt_strobe_t                                         seed_start;
  params_t [NumBanksCfg-1:0]                           params;
  const_t [NumBanksCfg-1:0][NumPairs-1:0][NumGrid-1:0] seedc;
  const_t [NumBanksCfg-1:0][NumLayers-1:0][NumGrid-1:0] rzc;
  run_t [NumBufs-1:0][NumLayers-1:0]                   run;
  home_lead_t [NumBufs-1:0][1:0]                       home_lead;
  range_req_t [NumRanges-1:0]                          range_req;
  range_rsp_t [NumRanges-1:0]                          range_rsp;
  quad_req_t [NumSgQuads-1:0]                          quad_req;
  quad_t [NumSgQuads-1:0]                              quad_rsp;
  logic [1:0]                                          seed_valid;
  seed_t [1:0]                                         seed;
  flag_report_t                                        flag;
  cnt_inc_t                                            cnt_inc;

  wac_seed_gen u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .seed_start_i(seed_start),
    .params_i    (params),
    .seedc_i     (seedc),
    .rz_i        (rzc),
    .run_i       (run),
    .home_lead_i (home_lead),
    .range_req_o (range_req),
    .range_rsp_i (range_rsp),
    .quad_req_o  (quad_req),
    .quad_rsp_i  (quad_rsp),
    .seed_valid_o(seed_valid),
    .seed_o      (seed),
    .flag_o      (flag),
    .cnt_inc_o   (cnt_inc)
  );

  seed_gen_model model;
  int            cycle;
  int            buffer_start[NumBufs];
  evt_flags_t    seen_flags[int];
  int            seen_drop;
  int            seen_wide;
  int            seen_no_cot;
  int            seen_seeds;
  step_out_t     seen_steps[int];  // design output by cycle
  int            last_read;  // latest read, in cycles after its event's start

  // ==========================================================================
  // HIT STORE
  // ==========================================================================
  range_rsp_t [RangeLatency-1:0][NumRanges-1:0] range_pipe;
  quad_t [QuadLatency-1:0][NumSgQuads-1:0]      quad_pipe;

  function automatic int copy_layer(int copy);
    case (copy)
      SgCopyP0Inner: return 0;
      SgCopyP2Inner: return 0;
      SgCopyP1Inner: return 1;
      SgCopyAnchorB: return 4;
      default:       return 5;
    endcase
  endfunction

  // An event's buffer may be read from S_SEED up to S_SEED + 80
  function automatic void check_read(logic valid, buf_t buffer);
    if (valid && rst_n) begin
      if (buffer >= NumBufs || cycle < buffer_start[buffer]
          || cycle - buffer_start[buffer] >= ReadWindow) begin
        $display("ERROR cycle %0d: read of buffer %0d outside its window", cycle, buffer);
        model.errors++;
      end else if (cycle - buffer_start[buffer] > last_read) begin
        last_read = cycle - buffer_start[buffer];
      end
    end
  endfunction

  always @(posedge clk) begin
    for (int port = 0; port < NumRanges; port++) begin
      check_read(range_req[port].valid, range_req[port].buffer);
      range_pipe[0][port] <= model.range_answer(range_req[port], (port == PairP1) ? 1 : 0);
    end
    for (int copy = 0; copy < NumSgQuads; copy++) begin
      check_read(quad_req[copy].valid, quad_req[copy].buffer);
      quad_pipe[0][copy] <= model.quad_answer(quad_req[copy], copy_layer(copy));
    end
    for (int stage = 1; stage < RangeLatency; stage++) range_pipe[stage] <= range_pipe[stage-1];
    for (int stage = 1; stage < QuadLatency; stage++) quad_pipe[stage] <= quad_pipe[stage-1];
  end

  assign range_rsp = range_pipe[RangeLatency-1];
  assign quad_rsp  = quad_pipe[QuadLatency-1];

  // ==========================================================================
  // MONITOR
  // ==========================================================================
  function automatic string show(seed_t value);
    return $sformatf({"pair %0d anchor %0d inner %0d base %0d live %b wide %0d seq %0d buf %0d",
                      " bank %0d home_drop %b"},
                     value.pair, value.anchor_addr, value.inner_addr, value.base, value.live,
                     value.wide, value.seq, value.buffer, value.bank, value.home_drop);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      step_out_t want;
      want.valid = '0;
      want.seed  = '0;
      if (model.expected.exists(cycle)) want = model.expected[cycle];
      for (int slot = 0; slot < 2; slot++) begin
        if (seed_valid[slot] !== want.valid[slot]
            || (want.valid[slot] && seed[slot] !== want.seed[slot])) begin
          if (model.errors < 20) begin
            $display("ERROR cycle %0d slot %0d: got %0d {%s} expected %0d {%s}", cycle, slot,
                     seed_valid[slot], show(seed[slot]), want.valid[slot], show(want.seed[slot]));
          end
          model.errors++;
        end
      end
      seen_seeds += int'(seed_valid[0]) + int'(seed_valid[1]);
      seen_drop  += int'(cnt_inc[CntSeedDrop]);
      seen_wide  += int'(cnt_inc[CntSeedWide]);
      seen_no_cot += int'(cnt_inc[CntSeedNoCot]);
      if (seed_valid != '0) begin
        seen_steps[cycle].valid = seed_valid;
        seen_steps[cycle].seed  = seed;
      end
      for (int counter = 0; counter < NumCounters; counter++) begin
        if (counter != CntSeedDrop && counter != CntSeedWide && counter != CntSeedNoCot
            && cnt_inc[counter] != '0) begin
          $display("ERROR cycle %0d: counter %0d incremented", cycle, counter);
          model.errors++;
        end
      end
      if (flag.valid) begin
        if (!seen_flags.exists(int'(flag.seq))) seen_flags[int'(flag.seq)] = '0;
        seen_flags[int'(flag.seq)] |= flag.flags;
      end
    end
    cycle <= cycle + 1;
  end

  // ==========================================================================
  // STIMULUS
  // ==========================================================================
  int    next_seq;
  int    last_start;  // cycle of the latest start strobe
  string failure;

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  function automatic void require(bit condition, string what);
    if (!condition && failure == "") failure = what;
  endfunction

  function automatic void publish_tables();
    params = model.params;
    seedc  = model.seedc;
    rzc    = model.rzc;
  endfunction

  // Writes the prepared layers into the buffer and starts the event in the
  // next cycle. A run is final before its event starts, so the buffer is
  // shown a cycle ahead of the strobe, and a caller that wants events 64
  // cycles apart waits EventPeriod - 2 after this task.
  task automatic start_event(int bank, int buffer, evt_flags_t flags = '0);
    evt_desc_t desc;
    desc        = '0;
    desc.seq    = seq_t'(next_seq++);
    desc.buffer = buf_t'(buffer);
    desc.bank   = 1'(bank);
    desc.tag    = tag_t'(model.rand32());
    desc.flags  = flags;
    model.write_buffer(buffer);
    run       = model.run;
    home_lead = model.home_lead;
    @(negedge clk);
    buffer_start[buffer] = cycle;
    last_start           = cycle;
    model.model_event(cycle, desc);
    seed_start.valid = 1'b1;
    seed_start.desc  = desc;
    @(negedge clk);
    seed_start.valid = 1'b0;
    seed_start.desc  = evt_desc_t'({model.rand32(), model.rand32()});
  endtask

  function automatic void standard_tables();
    model.load_tables(0, 3'b111, 5000, 4200, 3800, 200);
    model.load_tables(1, 3'b111, 5200, 4400, 4000, 240);
    publish_tables();
  endfunction

  // Seeds of one pair from the last event, in output order
  function automatic void event_seeds(pair_e pair, ref seed_t seeds[$]);
    seeds.delete();
    for (int step = 0; step < Steps; step++) begin
      int when = last_start + SeedLatency + step;
      if (seen_steps.exists(when)) begin
        for (int slot = 0; slot < 2; slot++) begin
          if (seen_steps[when].valid[slot] && seen_steps[when].seed[slot].pair == pair) begin
            seeds.push_back(seen_steps[when].seed[slot]);
          end
        end
      end
    end
  endfunction

  function automatic string owner_name(src_e owner);
    case (owner)
      SrcLeft:  return "left";
      SrcRight: return "right";
      default:  return "home";
    endcase
  endfunction

  // ==========================================================================
  // TESTS
  // ==========================================================================
  task automatic test_single_track();
    standard_tables();
    model.clear_layers();
    model.add_track(32768, 10.0, 40, 6'b111111);
    start_event(0, 0);
    require(model.last_seeds[PairP0] == 1 && model.last_seeds[PairP1] == 1
            && model.last_seeds[PairP2] == 1, "expected one seed per pair");
  endtask

  task automatic test_empty_window();
    standard_tables();
    model.clear_layers();
    for (int i = 0; i < 12; i++) begin
      model.home_hits[5].push_back(model.make_hit(40000 + 300 * i, 30));
      model.home_hits[4].push_back(model.make_hit(40000 + 300 * i, 30));
    end
    model.home_hits[0].push_back(model.make_hit(2000, 30));
    model.home_hits[1].push_back(model.make_hit(3000, 30));
    model.home_hits[0].push_back(model.make_hit(64000, 30));
    start_event(0, 1);
    require(model.last_seeds.sum() == 0 && model.last_drop == 0, "expected no seeds and no cut");
  endtask

  // The layout of test_empty_window, watched at the inner-layer read ports.
  // No examined range holds an address, so no anchor has a chunk to read.
  task automatic test_empty_ranges_read_nothing();
    int reads;
    standard_tables();
    model.clear_layers();
    for (int i = 0; i < 12; i++) begin
      model.home_hits[5].push_back(model.make_hit(40000 + 300 * i, 30));
      model.home_hits[4].push_back(model.make_hit(40000 + 300 * i, 30));
    end
    model.home_hits[0].push_back(model.make_hit(2000, 30));
    model.home_hits[1].push_back(model.make_hit(3000, 30));
    model.home_hits[0].push_back(model.make_hit(64000, 30));
    start_event(0, 1);
    reads = 0;
    repeat (ReadWindow) begin
      @(negedge clk);
      reads += int'(quad_req[SgCopyP0Inner].valid) + int'(quad_req[SgCopyP1Inner].valid)
             + int'(quad_req[SgCopyP2Inner].valid);
    end
    require(model.last_seeds.sum() == 0, "expected no seeds");
    require(reads == 0, $sformatf("%0d inner-layer reads, expected none", reads));
  endtask

  task automatic test_nine_inner();
    standard_tables();
    model.clear_layers();
    model.home_hits[5].push_back(model.make_hit(30000, 600));
    for (int i = 0; i < 9; i++) model.home_hits[0].push_back(model.make_hit(30000 + 20 * i, 600));
    model.home_hits[1].push_back(model.make_hit(30100, 600));
    model.home_hits[4].push_back(model.make_hit(30050, 600));
    start_event(0, 2);
    require(model.last_seeds[PairP0] == 9, "expected nine P0 seeds from one anchor");
  endtask

  task automatic test_wide_seed();
    standard_tables();
    model.clear_layers();
    model.add_track(20000, 12.0, 1500, 6'b110011);
    model.add_track(45000, 20.0, 30, 6'b110011);
    start_event(1, 0);
    require(model.last_wide >= 1, "expected a wide seed");
  endtask

  task automatic test_base_clamp();
    standard_tables();
    model.clear_layers();
    model.add_track(32768, 29.5, 200, 6'b110011);
    start_event(0, 1);
    require(model.last_base_clamp >= 1, "expected a seed clamped to base 24");
  endtask

  task automatic test_pairs_disabled();
    for (int enable = 0; enable < 8; enable++) begin
      logic [2:0] used;
      model.load_tables(0, 3'(enable), 5000, 4200, 3800, 200);
      model.load_tables(1, 3'(7 - enable), 5200, 4400, 4000, 240);
      publish_tables();
      model.clear_layers();
      for (int track = 0; track < 6; track++) begin
        model.add_track(12000 + 7000 * track, 4.0 + 4.0 * track, 50, 6'b111111);
      end
      model.sort_home();
      start_event(enable % 2, enable % NumBufs);
      used = (enable % 2 == 0) ? 3'(enable) : 3'(7 - enable);
      for (int pair = 0; pair < NumPairs; pair++) begin
        require((model.last_seeds[pair] != 0) == used[pair], "seeds of a disabled pair");
      end
      wait_cycles(80);
    end
  endtask

  task automatic test_crowded_budget();
    standard_tables();
    model.crowded_layers();
    start_event(0, 0);
    require(model.last_seeds[PairP0] + model.last_seeds[PairP1] == Steps,
            "engine A should fill the even steps");
    require(model.last_seeds[PairP2] == Steps, "engine B should fill the odd steps");
    require(model.last_drop > 0, "expected anchors not examined");
  endtask

  // One P0 pair of point hits per event. The pair meets at one cot(theta)
  // point with hi - lo = 0, on the edge of the luminous window or of the two
  // hits, and then one unit beyond that edge.
  task automatic cot_edge_event(int inner_lo, int inner_hi, int anchor_lo, int anchor_hi,
                                bit meets, string what, int bank = 0);
    hit_t inner;
    hit_t anchor;
    model.clear_layers();
    inner      = model.make_hit(30000, 200);
    anchor     = model.make_hit(30000, 200);
    inner.z_lo = z_t'(inner_lo);
    inner.z_hi = z_t'(inner_hi);
    anchor.z_lo = z_t'(anchor_lo);
    anchor.z_hi = z_t'(anchor_hi);
    model.home_hits[0].push_back(inner);
    model.home_hits[5].push_back(anchor);
    require(model.cot_points(inner, anchor, bank, PairP0) == (meets ? 1 : 0),
            {what, ": the pair should have ", meets ? "one cot(theta) point" : "none"});
    start_event(bank, next_seq % NumBufs);
    require(model.last_seeds[PairP0] == int'(meets), {what, ": wrong seed count"});
    require(model.last_no_cot == int'(!meets), {what, ": wrong counter 22 count"});
    wait_cycles(EventPeriod - 2);
  endtask

  task automatic test_cot_edge();
    int point = 20;
    int inner_const;
    int anchor_const;
    int spread;
    int lo;
    int hi;
    hit_t inner;
    hit_t anchor;

    standard_tables();
    inner_const  = int'(model.rzc[0][0][point]);
    anchor_const = int'(model.rzc[0][5][point]);
    spread       = anchor_const - inner_const;

    // z0 on the upper window edge, then one above it
    inner  = model.make_hit(0, 0, 150 + inner_const, 0);
    anchor = model.make_hit(0, 0, 150 + anchor_const, 0);
    model.cot_range(inner, anchor, 0, PairP0, point, lo, hi);
    require(hi - lo == 0, "the window-edge pair should have hi - lo = 0");
    cot_edge_event(150 + inner_const, 150 + inner_const, 150 + anchor_const, 150 + anchor_const,
                   1'b1, "upper window edge");
    cot_edge_event(150 + inner_const, 150 + inner_const, 151 + anchor_const, 151 + anchor_const,
                   1'b0, "anchor one above the window");
    cot_edge_event(151 + inner_const, 151 + inner_const, 151 + anchor_const, 151 + anchor_const,
                   1'b0, "z0 one above the window");

    // z0 on the lower window edge, then one below it
    cot_edge_event(-150 + inner_const, -150 + inner_const, -150 + anchor_const,
                   -150 + anchor_const, 1'b1, "lower window edge");
    cot_edge_event(-151 + inner_const, -151 + inner_const, -151 + anchor_const,
                   -151 + anchor_const, 1'b0, "z0 one below the window");

    // anchor extent starting exactly where the inner extent ends, then one beyond
    inner  = model.make_hit(0, 0, inner_const, 5);
    anchor = model.make_hit(0, 0, 0, 0);
    anchor.z_lo = z_t'(int'(inner.z_hi) + spread);
    anchor.z_hi = z_t'(int'(anchor.z_lo) + 5);
    model.cot_range(inner, anchor, 0, PairP0, point, lo, hi);
    require(hi - lo == 0, "the hit-edge pair should have hi - lo = 0");
    cot_edge_event(int'(inner.z_lo), int'(inner.z_hi), int'(anchor.z_lo), int'(anchor.z_hi), 1'b1,
                   "hit edge");
    cot_edge_event(int'(inner.z_lo), int'(inner.z_hi), int'(anchor.z_lo) + 1,
                   int'(anchor.z_hi) + 1, 1'b0, "anchor one beyond the hit edge");

    // Hits at the ends of the z range in bank 1, where R[5][t] - R[0][t] is
    // 4095 or -4095 on the edge and 4096 or -4096 one unit outside. Every
    // other point fails the inner hit's own window.
    model.params[1].z0_min = z_t'(-2048);
    model.params[1].z0_max = z_t'(2047);
    for (int other = 0; other < NumGrid; other++) begin
      model.rzc[1][0][other] = const_t'(32767);
      model.rzc[1][5][other] = const_t'(-32768);
    end
    model.rzc[1][0][point] = const_t'(-2048);
    model.rzc[1][5][point] = const_t'(2047);
    publish_tables();
    cot_edge_event(-2048, -2048, 2047, 2047, 1'b1, "spread 4095", 1);
    model.rzc[1][5][point] = const_t'(2048);
    publish_tables();
    cot_edge_event(-2048, -2048, 2047, 2047, 1'b0, "spread 4096", 1);
    model.rzc[1][0][point] = const_t'(2047);
    model.rzc[1][5][point] = const_t'(-2048);
    publish_tables();
    cot_edge_event(2047, 2047, -2048, -2048, 1'b1, "spread -4095", 1);
    model.rzc[1][5][point] = const_t'(-2049);
    publish_tables();
    cot_edge_event(2047, 2047, -2048, -2048, 1'b0, "spread -4096", 1);
  endtask

  // Forty groups, each one anchor per engine with two compatible inner hits
  // in its range, so that every item of both engines offers two seeds.
  task automatic test_alternate_priority();
    int pair_seen[NumPairs];
    model.load_tables(0, 3'b101, 300, 300, 300, 200);
    publish_tables();
    model.clear_layers();
    for (int group = 0; group < 40; group++) begin
      int phi0 = 2000 + 1536 * group;
      model.add_track(phi0, 16.0, 40, 6'b110001);
      model.home_hits[0].push_back(model.make_hit(phi0 + model.bend(0, 16.0) - 32, 80));
    end
    model.sort_home();
    start_event(0, 1);
    wait_cycles(SeedLatency + Steps + 2);

    require(model.last_item_seeds_a.size() == 40 && model.last_item_seeds_b.size() == 40,
            "expected forty items per engine");
    foreach (model.last_item_seeds_a[index]) begin
      require(model.last_item_seeds_a[index] == 2 && model.last_item_seeds_b[index] == 2,
              "expected two seeds in every item");
    end

    pair_seen = '{0, 0, 0};
    for (int step = 0; step < Steps; step++) begin
      int        when = last_start + SeedLatency + step;
      pair_e     owner = (step % 2 == 0) ? PairP0 : PairP2;
      step_out_t got;
      got = seen_steps.exists(when) ? seen_steps[when] : '{valid: '0, seed: '0};
      require(got.valid == 2'b11, $sformatf("step %0d should fill both slots", step));
      for (int slot = 0; slot < 2; slot++) begin
        require(!got.valid[slot] || got.seed[slot].pair == owner,
                $sformatf("step %0d slot %0d should go to pair %0d", step, slot, owner));
        if (got.valid[slot]) pair_seen[got.seed[slot].pair]++;
      end
    end
    require(pair_seen[PairP0] == Steps && pair_seen[PairP2] == Steps,
            $sformatf("P0 took %0d and P2 %0d seeds, expected %0d each", pair_seen[PairP0],
                      pair_seen[PairP2], Steps));
    require(model.last_drop == 16, "expected eight anchors per engine not examined");
  endtask

  // NEIGHBOR SEEDS
  // Expected anchors of one pair in walk order, for an anchor run with the
  // given region sizes, of which the first home_taken home anchors give seeds
  function automatic void check_walk(pair_e pair, int left, int home, int right, string what,
                                     int home_taken = -1);
    seed_t seeds[$];
    int    want_anchor[$];
    src_e  want_owner[$];
    for (int j = 0; j < left; j++) begin
      want_anchor.push_back(HomeBase - 1 - j);
      want_owner.push_back(SrcLeft);
    end
    for (int j = 0; j < right; j++) begin
      want_anchor.push_back(HomeBase + home + j);
      want_owner.push_back(SrcRight);
    end
    for (int j = 0; j < ((home_taken < 0) ? home : home_taken); j++) begin
      want_anchor.push_back(HomeBase + j);
      want_owner.push_back(SrcHome);
    end
    event_seeds(pair, seeds);
    require(seeds.size() == want_anchor.size(),
            $sformatf("%s: pair %0d gave %0d seeds, expected %0d", what, pair, seeds.size(),
                      want_anchor.size()));
    foreach (seeds[index]) begin
      if (index < want_anchor.size()) begin
        require(int'(seeds[index].anchor_addr) == want_anchor[index]
                && seeds[index].owner == want_owner[index],
                $sformatf("%s: pair %0d seed %0d on anchor %0d (%s), expected %0d (%s)", what,
                          pair, index, seeds[index].anchor_addr, owner_name(seeds[index].owner),
                          want_anchor[index], owner_name(want_owner[index])));
      end
    end
  endfunction

  // Each anchor finds one seed, on the single inner hit, which both
  // neighbors hold because layer 0 has fewer than eight home hits.
  task automatic walk_order_event(int left_a, int home_a, int right_a, int left_b, int home_b,
                                  int right_b);
    string what;
    what = $sformatf("regions %0d %0d %0d and %0d %0d %0d", left_a, home_a, right_a, left_b,
                     home_b, right_b);
    model.clear_layers();
    model.home_hits[0].push_back(model.make_hit(30000, 100));
    for (int j = 0; j < left_a; j++) model.left_hits[5].push_back(model.make_hit(29000, 2000));
    for (int j = 0; j < home_a; j++) model.home_hits[5].push_back(model.make_hit(29000, 2000));
    for (int j = 0; j < right_a; j++) model.right_hits[5].push_back(model.make_hit(29000, 2000));
    for (int j = 0; j < left_b; j++) model.left_hits[4].push_back(model.make_hit(29000, 2000));
    for (int j = 0; j < home_b; j++) model.home_hits[4].push_back(model.make_hit(29000, 2000));
    for (int j = 0; j < right_b; j++) model.right_hits[4].push_back(model.make_hit(29000, 2000));
    start_event(0, next_seq % NumBufs);
    wait_cycles(SeedLatency + Steps + 2);
    check_walk(PairP0, left_a, home_a, right_a, what);
    check_walk(PairP2, left_b, home_b, right_b, what);
    require(model.last_drop == 0, {what, ": expected every anchor examined"});
  endtask

  task automatic test_neighbor_walk_order();
    standard_tables();
    walk_order_event(3, 3, 2, 1, 2, 3);
    walk_order_event(2, 0, 2, 0, 2, 0);
    walk_order_event(0, 2, 1, 2, 0, 0);
    walk_order_event(1, 1, 0, 0, 0, 2);
    walk_order_event(8, 4, 8, 8, 0, 8);
  endtask

  // Eighty anchors of one seed each in engine A and none in engine B. The
  // 64 steps examine the eight left, the eight right and the first 48 home
  // anchors, and leave the last 16 home anchors.
  task automatic test_neighbor_budget();
    standard_tables();
    model.clear_layers();
    model.home_hits[0].push_back(model.make_hit(30000, 100));
    for (int j = 0; j < MaxNbr; j++) begin
      model.left_hits[5].push_back(model.make_hit(29000, 2000));
      model.right_hits[5].push_back(model.make_hit(29000, 2000));
    end
    for (int j = 0; j < MaxHome; j++) model.home_hits[5].push_back(model.make_hit(29000, 2000));
    start_event(0, 2);
    wait_cycles(SeedLatency + Steps + 2);
    check_walk(PairP0, MaxNbr, MaxHome, MaxNbr, "budget", Steps - 2 * MaxNbr);
    require(model.last_drop == MaxHome + 2 * MaxNbr - Steps, "expected 16 anchors not examined");
  endtask

  // Inner hit layouts of test_neighbor_inner_edges
  typedef enum int {
    EdgeTen,    // ten home hits on both limits
    EdgeEight,  // eight home hits, the compare applies
    EdgeSeven,  // seven home hits, the exception applies
    EdgeLow,    // limits below phi 0
    EdgeHigh    // limits above the largest phi
  } edge_layout_e;

  // Inner hits of one layer around the edges of what each neighbor holds,
  // with w the layer's largest width in the bank. Two left hits take
  // addresses 6 and 7 and two right hits follow the home hits.
  // - EdgeTen: the hit at 16 ends w past lead(15) and the one at 17 one unit
  //   further, and the hit at 9 starts w before lead(10) and the one at 8
  //   one unit earlier.
  // - EdgeEight: the hit at 8 is wider than w and ends one unit past
  //   lead(15) + w.
  // - EdgeSeven: both neighbors hold every home hit, whatever the leads from
  //   the hit store.
  // - EdgeLow and EdgeHigh: lead(10) - w falls below 0 and lead(15) + w above
  //   65535, and both neighbors hold every home hit.
  function automatic void edge_layer(int layer, int bank, edge_layout_e layout);
    int w = int'(model.params[bank].max_width[layer]);
    int shift = 37 * layer;  // so that the two layers' leads differ
    model.left_hits[layer].delete();
    model.home_hits[layer].delete();
    model.right_hits[layer].delete();
    case (layout)
      EdgeTen: begin
        model.home_hits[layer].push_back(model.make_hit(shift + 20500 - w - 1, 50));
        model.home_hits[layer].push_back(model.make_hit(shift + 20500 - w, 50));
        for (int i = 0; i < 6; i++) begin
          model.home_hits[layer].push_back(model.make_hit(shift + 20500 + 80 * i, 50));
        end
        model.home_hits[layer].push_back(model.make_hit(shift + 20950, 20900 + w - 20950));
        model.home_hits[layer].push_back(model.make_hit(shift + 20960, 20900 + w + 1 - 20960));
      end
      EdgeEight: begin
        model.home_hits[layer].push_back(model.make_hit(shift + 20200, 20900 + w + 1 - 20200));
        for (int i = 0; i < 7; i++) begin
          model.home_hits[layer].push_back(model.make_hit(shift + 20300 + 100 * i, 50));
        end
      end
      EdgeSeven: begin
        for (int i = 0; i < 7; i++) begin
          model.home_hits[layer].push_back(model.make_hit(shift + 20300 + 100 * i, 50));
        end
      end
      EdgeLow: begin
        for (int i = 0; i < 10; i++) model.home_hits[layer].push_back(model.make_hit(10 * i, 50));
      end
      default: begin
        for (int i = 0; i < 10; i++) begin
          model.home_hits[layer].push_back(model.make_hit(65200 + 30 * i, 20));
        end
      end
    endcase
    case (layout)
      EdgeLow: begin
        model.left_hits[layer].push_back(model.make_hit(0, 50));
        model.left_hits[layer].push_back(model.make_hit(0, 50));
        model.right_hits[layer].push_back(model.make_hit(1000, 50));
        model.right_hits[layer].push_back(model.make_hit(1100, 50));
      end
      EdgeHigh: begin
        model.left_hits[layer].push_back(model.make_hit(65100, 50));
        model.left_hits[layer].push_back(model.make_hit(65000, 50));
        model.right_hits[layer].push_back(model.make_hit(65500, 20));
        model.right_hits[layer].push_back(model.make_hit(65510, 20));
      end
      default: begin
        model.left_hits[layer].push_back(model.make_hit(shift + 20100, 50));
        model.left_hits[layer].push_back(model.make_hit(shift + 20000, 50));
        model.right_hits[layer].push_back(model.make_hit(shift + 21200, 50));
        model.right_hits[layer].push_back(model.make_hit(shift + 21300, 50));
      end
    endcase
  endfunction

  // Inner addresses that a seed of the given owner takes, for a layer of
  // edge_layer
  function automatic void held_inner(edge_layout_e layout, src_e owner, ref int addrs[$]);
    int home_end = HomeBase + ((layout == EdgeEight) ? 8 : (layout == EdgeSeven) ? 7 : 10);
    int first = HomeBase;
    int last = home_end - 1;
    addrs.delete();
    if (layout == EdgeTen) begin
      first = (owner == SrcRight) ? HomeBase + 1 : HomeBase;
      last  = (owner == SrcLeft) ? home_end - 2 : home_end - 1;
    end else if (layout == EdgeEight && owner == SrcLeft) begin
      first = HomeBase + 1;
    end
    if (owner != SrcRight) begin
      addrs.push_back(HomeBase - 2);
      addrs.push_back(HomeBase - 1);
    end
    for (int addr = first; addr <= last; addr++) addrs.push_back(addr);
    if (owner != SrcLeft) begin
      addrs.push_back(home_end);
      addrs.push_back(home_end + 1);
    end
  endfunction

  function automatic void check_inner(pair_e pair, edge_layout_e layout);
    seed_t seeds[$];
    int    want_anchor[$];
    int    want_inner[$];
    src_e  want_owner[$];
    string what;
    what = $sformatf("%s, pair %0d", layout.name(), pair);
    // anchors at 7 (left), 9 (right) and 8 (home), in walk order
    for (int region = 0; region < 3; region++) begin
      src_e owner = (region == 0) ? SrcLeft : (region == 1) ? SrcRight : SrcHome;
      int   anchor = (region == 0) ? HomeBase - 1 : (region == 1) ? HomeBase + 1 : HomeBase;
      int   addrs[$];
      held_inner(layout, owner, addrs);
      foreach (addrs[index]) begin
        want_anchor.push_back(anchor);
        want_owner.push_back(owner);
        want_inner.push_back(addrs[index]);
      end
    end
    event_seeds(pair, seeds);
    require(seeds.size() == want_inner.size(),
            $sformatf("%s: %0d seeds, expected %0d", what, seeds.size(), want_inner.size()));
    foreach (seeds[index]) begin
      if (index < want_inner.size()) begin
        require(int'(seeds[index].anchor_addr) == want_anchor[index]
                && seeds[index].owner == want_owner[index]
                && int'(seeds[index].inner_addr) == want_inner[index],
                $sformatf("%s: seed %0d is %0d (%s) with inner %0d, expected %0d (%s) with %0d",
                          what, index, seeds[index].anchor_addr, owner_name(seeds[index].owner),
                          seeds[index].inner_addr, want_anchor[index],
                          owner_name(want_owner[index]), want_inner[index]));
      end
    end
  endfunction

  // One anchor of each region in layers 5 and 4, wide enough to pair with
  // every inner hit. Bank 0 enables P0 and P2, bank 1 only P1, with other
  // largest widths.
  task automatic test_neighbor_inner_edges();
    model.load_tables(0, 3'b101, 5000, 4200, 3800, 200);
    model.load_tables(1, 3'b010, 5200, 4400, 4000, 240);
    publish_tables();
    for (int layout = EdgeTen; layout <= EdgeHigh; layout++) begin
      for (int bank = 0; bank < 2; bank++) begin
        int anchor_lead = (layout == EdgeLow) ? 0 : (layout == EdgeHigh) ? 62500 : 19500;
        model.clear_layers();
        edge_layer(0, 0, edge_layout_e'(layout));
        edge_layer(1, 1, edge_layout_e'(layout));
        for (int layer = 4; layer <= 5; layer++) begin
          model.left_hits[layer].push_back(model.make_hit(anchor_lead, 3000));
          model.home_hits[layer].push_back(model.make_hit(anchor_lead, 3000));
          model.right_hits[layer].push_back(model.make_hit(anchor_lead, 3000));
        end
        start_event(bank, next_seq % NumBufs);
        wait_cycles(SeedLatency + Steps + 2);
        require(model.last_drop == 0, "expected every anchor examined");
        if (bank == 0) begin
          check_inner(PairP0, edge_layout_e'(layout));
          check_inner(PairP2, edge_layout_e'(layout));
        end else begin
          check_inner(PairP1, edge_layout_e'(layout));
        end
      end
    end
  endtask

  // Full budgets 64 cycles apart, so that the last steps of each event leave
  // after the next one has started with other header flags.
  task automatic test_home_drop_flags();
    evt_flags_t flags[4];
    bit         seen_none;
    bit         seen_trunc;
    bit         seen_all;

    flags[0]           = '0;
    flags[0].nbr_trunc = 1'b1;
    flags[0].late_word = 1'b1;
    flags[1]           = '0;
    flags[1].trunc     = 6'b100101;
    flags[2]           = '0;
    flags[2].order_err = 1'b1;
    flags[3]           = '0;
    flags[3].trunc     = 6'b010010;
    flags[3].order_err = 1'b1;
    standard_tables();
    seen_none  = 1'b0;
    seen_trunc = 1'b0;
    seen_all   = 1'b0;
    for (int event_index = 0; event_index < 8; event_index++) begin
      model.crowded_layers();
      start_event(event_index % 2, event_index % NumBufs, flags[event_index % 4]);
      wait_cycles(EventPeriod - 2);
    end
    wait_cycles(DrainTime);

    foreach (seen_steps[when]) begin
      for (int slot = 0; slot < 2; slot++) begin
        if (seen_steps[when].valid[slot]) begin
          seen_none  |= seen_steps[when].seed[slot].home_drop == '0;
          seen_trunc |= seen_steps[when].seed[slot].home_drop == 6'b100101;
          seen_all   |= seen_steps[when].seed[slot].home_drop == '1;
        end
      end
    end
    require(seen_none && seen_trunc && seen_all, "seeds with each home_drop");
  endtask

  task automatic test_back_to_back();
    standard_tables();
    for (int event_index = 0; event_index < 9; event_index++) begin
      case (event_index % 3)
        0:       model.crowded_layers();
        1:       model.random_layers(64, 3000);
        default: model.random_layers(24, 600);
      endcase
      start_event(event_index % 2, event_index % NumBufs);
      wait_cycles(EventPeriod - 2);
    end
  endtask

  task automatic test_random(int events, int max_home, int max_width, bit random_tables,
                             bit odd_z = 1'b0);
    if (random_tables) begin
      model.load_random_tables(0);
      model.load_random_tables(1);
    end else begin
      model.load_tables(0, 3'b111, model.rand_range(1000, 8000), model.rand_range(1000, 8000),
                        model.rand_range(1000, 8000), model.rand_range(0, 1000));
      model.load_tables(1, 3'(model.rand32()), model.rand_range(0, 8000),
                        model.rand_range(0, 8000), model.rand_range(0, 8000),
                        model.rand_range(0, 1000));
    end
    publish_tables();
    for (int event_index = 0; event_index < events; event_index++) begin
      model.random_layers(max_home, max_width, odd_z);
      start_event(int'(model.rand32() % 2), event_index % NumBufs);
      wait_cycles(EventPeriod - 2 + model.rand_range(0, 3) * model.rand_range(0, 12));
    end
  endtask

  initial begin
    string       test;
    int unsigned seed_value;

    if (!$value$plusargs("TEST=%s", test)) test = "single_track";
    if (!$value$plusargs("SEED=%d", seed_value)) seed_value = 1;
    model      = new(seed_value);
    failure    = "";
    next_seq   = int'(model.rand32() % 256);
    seen_drop  = 0;
    seen_wide  = 0;
    seen_no_cot = 0;
    seen_seeds = 0;
    last_read  = 0;
    cycle      = 0;
    for (int buffer = 0; buffer < NumBufs; buffer++) buffer_start[buffer] = -1000;
    seed_start = '0;
    publish_tables();
    run       = model.run;
    home_lead = model.home_lead;

    rst_n = 1'b0;
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(3 + int'(model.rand32() % 5));

    case (test)
      "single_track":   test_single_track();
      "empty_window":   test_empty_window();
      "nine_inner":     test_nine_inner();
      "wide_seed":      test_wide_seed();
      "base_clamp":     test_base_clamp();
      "pairs_disabled": test_pairs_disabled();
      "crowded_budget": test_crowded_budget();
      "back_to_back":   test_back_to_back();
      "random_sparse":  test_random(40, 20, 800, 1'b0);
      "random_dense":   test_random(40, 64, 2500, 1'b0);
      "random_tables":  test_random(40, 48, 3000, 1'b1, 1'b1);
      "cot_edge":       test_cot_edge();
      "alternate_priority": test_alternate_priority();
      "neighbor_walk_order": test_neighbor_walk_order();
      "neighbor_budget": test_neighbor_budget();
      "neighbor_inner_edges": test_neighbor_inner_edges();
      "home_drop_flags": test_home_drop_flags();
      "empty_ranges_read_nothing": test_empty_ranges_read_nothing();
      default:          failure = {"unknown test ", test};
    endcase
    wait_cycles(DrainTime);

    require(model.errors == 0, $sformatf("%0d mismatches", model.errors));
    require(SeedLatency <= 9, "SeedLatency above 9");
    require(seen_drop == model.expected_drop,
            $sformatf("CntSeedDrop %0d, expected %0d", seen_drop, model.expected_drop));
    require(seen_wide == model.expected_wide,
            $sformatf("CntSeedWide %0d, expected %0d", seen_wide, model.expected_wide));
    require(seen_no_cot == model.expected_no_cot,
            $sformatf("CntSeedNoCot %0d, expected %0d", seen_no_cot, model.expected_no_cot));
    foreach (model.expected_flags[seq]) begin
      evt_flags_t got;
      got = seen_flags.exists(seq) ? seen_flags[seq] : '0;
      require(got == model.expected_flags[seq],
              $sformatf("flags of seq %0d: %b, expected %b", seq, got, model.expected_flags[seq]));
    end
    foreach (seen_flags[seq]) begin
      require(model.expected_flags.exists(seq), $sformatf("flag report for unknown seq %0d", seq));
    end

    if (failure == "") begin
      $display("PASS seed_gen_%s (%0d seeds, %0d anchors not examined, %0d wide, %0d without cot(theta), reads end at S+%0d)",
               test, seen_seeds, seen_drop, seen_wide, seen_no_cot, last_read);
    end else begin
      $display("FAIL seed_gen_%s: %s", test, failure);
    end
    $finish;
  end

endmodule
