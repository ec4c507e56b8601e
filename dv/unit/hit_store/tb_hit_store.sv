module tb_hit_store;
  import wac_pkg::*;
  import wac_model_pkg::*;
  import tb_hit_store_pkg::*;

  // ==========================================================================
  // CLOCK, RESET, DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  ef_out_t      [  NumLinks-1:0]                              hit;
  buf_strobe_t                                                evt_open;
  logic         [NumDiskLinks-1:0]                            open_link_en;
  buf_strobe_t                                                index;
  run_t         [   NumBufs-1:0][NumLayers-1:0]               run;
  run_t         [   NumBufs-1:0][ NumDisks-1:0][NumEnds-1:0] disk_run;
  road_req_t    [           1:0][NumLayers-1:0]               road_req;
  road_rsp_t    [           1:0][NumLayers-1:0]               road_rsp;
  road_req_t                                                  own_road_req;
  road_rsp_t                                                  own_road_rsp;
  range_req_t   [ NumRanges-1:0]                              range_req;
  range_rsp_t   [ NumRanges-1:0]                              range_rsp;
  quad_req_t    [NumSgQuads-1:0]                              quad_req;
  quad_t        [NumSgQuads-1:0]                              quad_rsp;
  flag_report_t                                               flag;
  cnt_inc_t                                                   cnt_inc;

  home_lead_t   [   NumBufs-1:0][          1:0]               home_lead;
  sure_t        [   NumBufs-1:0][NumLayers-1:0]               sure;

  wac_hit_store u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .hit_i      (hit),
      .evt_open_i (evt_open),
      .open_link_en_i(open_link_en),
      .index_i    (index),
      .run_o      (run),
      .disk_run_o (disk_run),
      .road_req_i (road_req),
      .road_rsp_o (road_rsp),
      .own_road_req_i(own_road_req),
      .own_road_rsp_o(own_road_rsp),
      .range_req_i(range_req),
      .range_rsp_o(range_rsp),
      .quad_req_i (quad_req),
      .quad_rsp_o (quad_rsp),
      .home_lead_o(home_lead),
      .sure_o     (sure),
      .flag_o     (flag),
      .cnt_inc_o  (cnt_inc)
  );

  // ==========================================================================
  // RESULTS
  // ==========================================================================
  store_env   env;
  string      failure;
  int         errors;
  longint     cycle;
  store_event events     [$];
  evt_flags_t seen_flags [int];
  longint     seen_order_errs;
  longint     want_order_errs;
  bit         idle_cut;  // raise cut at random on beats with neither valid nor last
  int         reads_checked;
  int         beats_before_index;  // share ends in the cycle before their index strobe
  int         entries_checked;
  int         lead_checked;  // home lead pairs
  int         sure_checked;  // certain-hold bits of home hits
  int         two_open_link = -1;  // the link that interleaves the shares of event pairs
  int         right_passes;  // right hits j sent ahead of the older event's hit j
  int         older_after_newer;  // older hits sent after a newer hit of the layer that is out of their order
  int         newer_after_older;  // the same, newer hits after an older one

  function automatic void error(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
    if (failure == "") failure = text;
  endfunction

  function automatic void require(bit condition, string what);
    if (!condition && failure == "") failure = {"stimulus: ", what};
  endfunction

  // ==========================================================================
  // READS
  // ==========================================================================
  typedef enum int {
    ReadRoad,
    ReadQuad,
    ReadRange
  } read_kind_e;

  class store_read;
    read_kind_e kind;
    int         port;  // road: 2 slot + ... see port_of; quad copy; range port
    int         store;
    run_e       run_sel;
    int         phi;
    int         addr;
    int         lo;
    int         hi;
    store_event ev;
    longint     due;
  endclass

  localparam int NumRoadPorts = 2 * NumLayers + 1;  // slot s, store j at 6 s + j, then the ownership copy
  localparam int OwnPort = 2 * NumLayers;
  localparam int OwnStore = NumLayers - 1;

  // one queue per port: the road ports, then the quad copies, then the range ports
  localparam int QuadPort0 = NumRoadPorts;
  localparam int RangePort0 = QuadPort0 + NumSgQuads;
  localparam int NumPorts = RangePort0 + NumRanges;

  store_read queue    [NumPorts][$];
  store_read in_flight[$];

  // store read by each seed-generator copy and range port
  function automatic int quad_store(int copy);
    case (copy)
      SgCopyP0Inner, SgCopyP2Inner: return 0;
      SgCopyP1Inner:                return 1;
      SgCopyAnchorB:                return 4;
      default:                      return 5;
    endcase
  endfunction

  function automatic int range_store(int port);
    return (port == int'(PairP1)) ? 1 : 0;
  endfunction

  function automatic store_read new_read(read_kind_e kind, int port, int store, run_e run_sel,
                                         store_event ev);
    store_read rd = new();
    rd.kind    = kind;
    rd.port    = port;
    rd.store   = store;
    rd.run_sel = run_sel;
    rd.ev      = ev;
    return rd;
  endfunction

  // Reads of store 5 are spread over its three copies.
  function automatic void road_read(store_event ev, int store, run_e run_sel, int bin);
    store_read rd;
    int        port = (queue[store].size() > queue[NumLayers+store].size()) ? NumLayers + store : store;
    if (store == OwnStore && queue[OwnPort].size() < queue[port].size()) port = OwnPort;
    rd     = new_read(ReadRoad, port, store, run_sel, ev);
    rd.phi = (bin << BinShift) | env.rand_range(0, (1 << BinShift) - 1);
    queue[rd.port].push_back(rd);
  endfunction

  function automatic void quad_read(store_event ev, int copy, run_e run_sel, int addr);
    store_read rd = new_read(ReadQuad, copy, quad_store(copy), run_sel, ev);
    rd.addr = addr;
    queue[QuadPort0+copy].push_back(rd);
  endfunction

  function automatic void range_read(store_event ev, int port, run_e run_sel, int lo_bin,
                                     int hi_bin);
    store_read rd = new_read(ReadRange, port, range_store(port), run_sel, ev);
    rd.lo = (lo_bin << BinShift) | env.rand_range(0, (1 << BinShift) - 1);
    rd.hi = (hi_bin << BinShift) | env.rand_range(0, (1 << BinShift) - 1);
    queue[RangePort0+port].push_back(rd);
  endfunction

  function automatic int num_runs(int store);
    return (store == 0) ? 1 : NumRuns;
  endfunction

  // Every run is read whole: road reads at every bin, or at the bins that
  // reach every hit, quad sweeps over the run and past its stop, and range
  // lookups. Addresses below a run's start are not read, because the spec
  // gives no contents there.
  function automatic void plan_reads(store_event ev);
    for (int store = 0; store < NumStores; store++) begin
      for (int r = 0; r < num_runs(store); r++) begin
        run_e run_sel = run_e'(r);
        int   start = ev.run_start(store, run_sel);
        int   stop = ev.run_stop(store, run_sel);

        if (ev.full_reads) begin
          for (int bin = 0; bin < NumBins; bin++) road_read(ev, store, run_sel, bin);
        end else begin
          // the last bin whose index is not past the first unread address
          int next = start;
          int bin = 0;
          while (next < stop && bin < NumBins) begin
            while (bin + 1 < NumBins && ev.run_index(store, run_sel, bin + 1) <= next) bin++;
            road_read(ev, store, run_sel, bin);
            next = ev.run_index(store, run_sel, bin) + RoadReads;
            bin++;
          end
          repeat (4) road_read(ev, store, run_sel, env.rand_range(0, NumBins - 1));
        end
      end
    end

    for (int copy = 0; copy < NumSgQuads; copy++) begin
      int store = quad_store(copy);
      for (int r = 0; r < num_runs(store); r++) begin
        run_e run_sel = run_e'(r);
        int   start = ev.run_start(store, run_sel);
        int   stop = ev.run_stop(store, run_sel);
        // the two copies of store 0 share its run
        if (store == 0 && copy == int'(SgCopyP2Inner)) continue;
        for (int addr = start; addr < stop; addr += QuadReads)
          quad_read(ev, (store == 0 && addr % 8 == 4) ? SgCopyP2Inner : copy, run_sel, addr);
        quad_read(ev, copy, run_sel, stop);
        quad_read(ev, copy, run_sel, env.rand_range(start, stop));
      end
    end

    for (int port = 0; port < NumRanges; port++) begin
      int store = range_store(port);
      for (int r = 0; r < num_runs(store); r++) begin
        run_e run_sel = run_e'(r);
        if (ev.full_reads) begin
          for (int bin = 0; bin < NumBins; bin++) begin
            if (store == 0 && bin % 2 != port / 2) continue;
            if (store != 0 && bin % NumRuns != r) continue;
            range_read(ev, port, run_sel, bin, env.chance(20) ? NumBins - 1 :
                       env.rand_range(bin, NumBins - 1));
          end
        end else begin
          repeat (6) begin
            int lo_bin = env.rand_range(0, NumBins - 1);
            range_read(ev, port, run_sel, lo_bin, env.rand_range(lo_bin, NumBins - 1));
          end
        end
      end
    end
  endfunction

  // A port serves its queue in order, from eight cycles after the index
  // strobe of the read's event until the buffer's next open, which the
  // answer must not overtake either.
  function automatic store_read next_read(int port);
    store_read rd;
    while (queue[port].size() > 0) begin
      rd = queue[port][0];
      if (cycle < rd.ev.index_cycle + ReadyDelay) return null;
      void'(queue[port].pop_front());
      if (cycle + RoadLatency < rd.ev.read_end) return rd;
      require(1'b0, $sformatf("a read of seq %0d found no port before the buffer's next open",
                              rd.ev.seq));
    end
    return null;
  endfunction

  function automatic void issue_reads();
    road_req  = '0;
    quad_req  = '0;
    range_req = '0;
    begin
      store_read rd = next_read(OwnPort);
      own_road_req = road_req_t'({env.rand32(), env.rand32()});
      own_road_req.valid = 1'b0;
      if (rd != null) begin
        own_road_req.valid  = 1'b1;
        own_road_req.buffer = buf_t'(rd.ev.buffer);
        own_road_req.run    = rd.run_sel;
        own_road_req.phi    = phi_t'(rd.phi);
        rd.due = cycle + RoadLatency;
        in_flight.push_back(rd);
      end
    end
    for (int slot = 0; slot < 2; slot++) begin
      for (int store = 0; store < NumStores; store++) begin
        store_read rd = next_read(NumLayers * slot + store);
        road_req[slot][store] = road_req_t'({env.rand32(), env.rand32()});
        road_req[slot][store].valid = 1'b0;
        if (rd == null) continue;
        road_req[slot][store].valid  = 1'b1;
        road_req[slot][store].buffer = buf_t'(rd.ev.buffer);
        road_req[slot][store].run    = rd.run_sel;
        road_req[slot][store].phi    = phi_t'(rd.phi);
        rd.due = cycle + RoadLatency;
        in_flight.push_back(rd);
      end
    end
    for (int copy = 0; copy < NumSgQuads; copy++) begin
      store_read rd = next_read(QuadPort0 + copy);
      quad_req[copy] = quad_req_t'(env.rand32());
      quad_req[copy].valid = 1'b0;
      if (rd == null) continue;
      quad_req[copy].valid  = 1'b1;
      quad_req[copy].buffer = buf_t'(rd.ev.buffer);
      quad_req[copy].run    = rd.run_sel;
      quad_req[copy].addr   = hit_addr_t'(rd.addr);
      rd.due = cycle + QuadLatency;
      in_flight.push_back(rd);
    end
    for (int port = 0; port < NumRanges; port++) begin
      store_read rd = next_read(RangePort0 + port);
      range_req[port] = range_req_t'({env.rand32(), env.rand32()});
      range_req[port].valid = 1'b0;
      if (rd == null) continue;
      range_req[port].valid  = 1'b1;
      range_req[port].buffer = buf_t'(rd.ev.buffer);
      range_req[port].run    = rd.run_sel;
      range_req[port].lo     = phi_t'(rd.lo);
      range_req[port].hi     = phi_t'(rd.hi);
      rd.due = cycle + RangeLatency;
      in_flight.push_back(rd);
    end
  endfunction

  // ==========================================================================
  // READ CHECKS
  // ==========================================================================
  function automatic string run_name(store_read rd);
    return $sformatf("seq %0d buffer %0d store %0d %s", rd.ev.seq, rd.ev.buffer, rd.store,
                     rd.run_sel.name());
  endfunction

  // The spare bits are not specified and are not compared.
  function automatic void check_hit(store_read rd, int addr, hit_t got, string what);
    wac_hit want = rd.ev.run_hit(rd.store, rd.run_sel, addr);
    if (want == null) begin
      error($sformatf("%s: %s address %0d has no hit in the model", run_name(rd), what, addr));
      return;
    end
    if (got.lead != phi_t'(want.lead) || got.trail != phi_t'(want.trail) ||
        got.z_lo != z_t'(want.z_lo) || got.z_hi != z_t'(want.z_hi) || got.src != want.src)
      error($sformatf("%s: %s address %0d holds %0d/%0d z %0d/%0d src %0d, expected %0d/%0d z %0d/%0d src %0d",
                      run_name(rd), what, addr, got.lead, got.trail, got.z_lo, got.z_hi, got.src,
                      want.lead, want.trail, want.z_lo, want.z_hi, want.src));
    rd.ev.read_mark[rd.store][int'(rd.run_sel)][addr] = 1'b1;
    entries_checked++;
  endfunction

  // The home leads of the read's buffer against the model, with every
  // barrel read of stores 0 and 1.
  function automatic void check_leads(store_read rd);
    int buffer = rd.ev.buffer;
    int home_end;
    if (rd.run_sel != RunBarrel || rd.store > 1) return;
    home_end = int'(run[buffer][rd.store].home_end);
    if (home_end >= HomeBase + 8) begin
      wac_hit left = rd.ev.run_hit(rd.store, RunBarrel, HomeBase + 7);
      wac_hit right = rd.ev.run_hit(rd.store, RunBarrel, home_end - 8);
      if (home_lead[buffer][rd.store].left != phi_t'(left.lead) ||
          home_lead[buffer][rd.store].right != phi_t'(right.lead))
        error($sformatf("seq %0d buffer %0d: home leads of store %0d are %0d and %0d, expected %0d and %0d",
                        rd.ev.seq, buffer, rd.store, home_lead[buffer][rd.store].left,
                        home_lead[buffer][rd.store].right, left.lead, right.lead));
      lead_checked++;
    end
  endfunction

  // The certain-hold bits of a store's first and last eight home hits
  // against the note, once per event and store, with its first barrel read.
  // The model's run holds the handles of the hits that the order check kept.
  function automatic void check_sure(store_read rd);
    int     buffer = rd.ev.buffer;
    int     link = rd.store;
    int     home_end = rd.ev.model.home_end[rd.store];
    int     index_of[wac_hit];
    if (rd.run_sel != RunBarrel || rd.ev.sure_checked[rd.store]) return;
    rd.ev.sure_checked[rd.store] = 1'b1;
    foreach (rd.ev.hits[link][i]) index_of[rd.ev.hits[link][i]] = i;
    for (int addr = HomeBase; addr < home_end; addr++) begin
      int i = index_of[rd.ev.run_hit(rd.store, RunBarrel, addr)];
      if (addr < int'(HomeBase + MaxNbr)) begin
        if (sure[buffer][rd.store].left[addr%NumBanks] !== rd.ev.held_left(link, i))
          error($sformatf("seq %0d buffer %0d store %0d: left hold of address %0d (hit %0d) is %b, expected %b",
                          rd.ev.seq, buffer, rd.store, addr, i,
                          sure[buffer][rd.store].left[addr%NumBanks], rd.ev.held_left(link, i)));
        sure_checked++;
      end
      if (addr >= home_end - int'(MaxNbr)) begin
        if (sure[buffer][rd.store].right[addr%NumBanks] !== rd.ev.held_right(link, i))
          error($sformatf("seq %0d buffer %0d store %0d: right hold of address %0d (hit %0d) is %b, expected %b",
                          rd.ev.seq, buffer, rd.store, addr, i,
                          sure[buffer][rd.store].right[addr%NumBanks], rd.ev.held_right(link, i)));
        sure_checked++;
      end
    end
  endfunction

  function automatic void check_span(store_read rd, int base, int width, logic [7:0] valid,
                                     hit_t hits[8], string what);
    int stop = rd.ev.run_stop(rd.store, rd.run_sel);
    check_leads(rd);
    check_sure(rd);
    for (int k = 0; k < width; k++) begin
      bit want_valid = base + k < stop;
      if (valid[k] !== want_valid) begin
        error($sformatf("%s: %s read at %0d, valid %0b at address %0d, expected %0b (stop %0d)",
                        run_name(rd), what, base, valid[k], base + k, want_valid, stop));
        continue;
      end
      if (want_valid) check_hit(rd, base + k, hits[k], what);
    end
  endfunction

  function automatic void check_read(store_read rd);
    hit_t hits[8];
    reads_checked++;
    case (rd.kind)
      ReadRoad: begin
        road_rsp_t got = (rd.port == OwnPort) ? own_road_rsp : road_rsp[rd.port/NumLayers][rd.store];
        int base = rd.ev.run_index(rd.store, rd.run_sel, rd.phi >> BinShift);
        if (int'(got.base) != base) begin
          error($sformatf("%s: road read at phi 0x%04h starts at %0d, expected idx(%0d) = %0d",
                          run_name(rd), rd.phi, got.base, rd.phi >> BinShift, base));
          return;
        end
        for (int k = 0; k < RoadReads; k++) hits[k] = got.hits[k];
        check_span(rd, base, RoadReads, got.valid, hits, "road");
      end
      ReadQuad: begin
        quad_t got = quad_rsp[rd.port];
        if (int'(got.base) != rd.addr) begin
          error($sformatf("%s: quad read at %0d answers base %0d", run_name(rd), rd.addr, got.base));
          return;
        end
        for (int k = 0; k < QuadReads; k++) hits[k] = got.hits[k];
        check_span(rd, rd.addr, QuadReads, 8'(got.valid), hits, "quad");
      end
      default: begin
        range_rsp_t got = range_rsp[rd.port];
        int start = rd.ev.run_index(rd.store, rd.run_sel, rd.lo >> BinShift);
        int stop = rd.ev.run_index(rd.store, rd.run_sel, (rd.hi >> BinShift) + 1);
        if (int'(got.start) != start || int'(got.stop) != stop)
          error($sformatf("%s: range 0x%04h..0x%04h gives %0d..%0d, expected %0d..%0d",
                          run_name(rd), rd.lo, rd.hi, got.start, got.stop, start, stop));
      end
    endcase
  endfunction

  function automatic void check_due_reads();
    for (int i = 0; i < in_flight.size(); i++) begin
      if (in_flight[i].due != cycle) continue;
      check_read(in_flight[i]);
      in_flight.delete(i);
      i--;
    end
  endfunction

  // ==========================================================================
  // BOUNDS AND COVERAGE
  // ==========================================================================
  // The end runs hold their bounds from the cycle after the index strobe,
  // the barrel runs from the first read.
  function automatic void check_bounds(store_event ev, bit ends_only = 1'b0);
    for (int store = 0; store < NumStores; store++) begin
      for (int r = ends_only ? 1 : 0; r < num_runs(store); r++) begin
        run_e  run_sel = run_e'(r);
        run_t  got;
        string where = $sformatf("seq %0d buffer %0d store %0d %s", ev.seq, ev.buffer, store,
                                 run_sel.name());
        if (run_sel == RunBarrel) got = run[ev.buffer][store];
        else got = disk_run[ev.buffer][disk_of_store(store)][end_of_run(run_sel)];
        if (int'(got.start) != ev.run_start(store, run_sel) ||
            int'(got.stop) != ev.run_stop(store, run_sel) ||
            int'(got.home_end) != ev.run_home_end(store, run_sel))
          error($sformatf("%s: bounds %0d..%0d home end %0d, expected %0d..%0d home end %0d",
                          where, got.start, got.stop, got.home_end, ev.run_start(store, run_sel),
                          ev.run_stop(store, run_sel), ev.run_home_end(store, run_sel)));
        if (got.cut_left != ev.cut_of(store, run_sel, SrcLeft) ||
            got.cut_right != ev.cut_of(store, run_sel, SrcRight))
          error($sformatf("%s: cut %0b%0b, expected %0b%0b", where, got.cut_left, got.cut_right,
                          ev.cut_of(store, run_sel, SrcLeft), ev.cut_of(store, run_sel, SrcRight)));
      end
    end
  endfunction

  // Every hit of every run must have been read back.
  function automatic void check_covered(store_event ev);
    for (int store = 0; store < NumStores; store++) begin
      for (int r = 0; r < num_runs(store); r++) begin
        run_e run_sel = run_e'(r);
        for (int addr = ev.run_start(store, run_sel); addr < ev.run_stop(store, run_sel); addr++)
          if (!ev.read_mark[store][r][addr])
            error($sformatf("seq %0d store %0d %s: address %0d never read", ev.seq, store,
                            run_sel.name(), addr));
      end
    end
  endfunction

  // ==========================================================================
  // MONITOR
  // ==========================================================================
  function automatic void monitor();
    for (int counter = 0; counter < NumCounters; counter++) begin
      if (counter == int'(CntOrderErr)) seen_order_errs += longint'(cnt_inc[counter]);
      else if (cnt_inc[counter] != '0)
        error($sformatf("counter %0d incremented by %0d", counter, cnt_inc[counter]));
    end
    if (flag.valid) begin
      if (!seen_flags.exists(int'(flag.seq))) seen_flags[int'(flag.seq)] = '0;
      seen_flags[int'(flag.seq)] |= flag.flags;
    end
  endfunction

  // ==========================================================================
  // EVENTS AND THEIR BEATS
  // ==========================================================================
  // The buffer's next open is the open of the event three later.
  function automatic void finish_timeline(longint test_end);
    foreach (events[k]) begin
      events[k].read_end = (k + NumBufs < events.size()) ? events[k+NumBufs].open_cycle : test_end;
      events[k].run_model();
      want_order_errs += events[k].model.counts[CntOrderErr];
    end
  endfunction

  // A link's share of an event starts after the open and after its share of
  // the previous event, and leaves the next event room for its own beats.
  // A late event ends every share in the cycle before its index strobe.
  function automatic void schedule_beats();
    for (int link = 0; link < NumLinks; link++) begin
      longint previous = -1;
      foreach (events[k]) begin
        store_event ev = events[k];
        longint first = (ev.open_cycle + 1 > previous + 1) ? ev.open_cycle + 1 : previous + 1;
        longint limit = ev.index_cycle - 1;
        longint last;

        if (ev.masked(link)) continue;
        if (link == two_open_link) continue;
        if (k + 1 < events.size()) begin
          int next_beats = (events[k+1].hits[link].size() > 0) ? events[k+1].hits[link].size() : 1;
          longint room = events[k+1].index_cycle - 1 - longint'(next_beats);
          if (room < limit) limit = room;
        end
        if (ev.hits[link].size() == 0) ev.last_alone[link] = 1'b1;
        if (first + ev.num_beats(link) - 1 > limit && ev.hits[link].size() > 0)
          ev.last_alone[link] = 1'b0;
        if (first + ev.num_beats(link) - 1 > limit) begin
          require(1'b0, $sformatf("link %0d has no room for the %0d beats of seq %0d", link,
                                  ev.num_beats(link), ev.seq));
          return;
        end
        last = ev.late ? limit : first + ev.num_beats(link) - 1 +
            env.rand_range(0, int'(limit - first - ev.num_beats(link) + 1));
        env.place_beats(ev, link, first, last);
        previous = last;
      end
    end
  endfunction

  // A right link interleaves the shares of each pair of events, older and
  // newer. The older event sends its hits up to a split inside layer or disk
  // L, the newer one every hit up to the end of L, the older one the rest and
  // its end, and the newer one the rest and its end just before its index
  // strobe. The newer event's hits of L beyond the split thus arrive ahead of
  // the older event's hits with the same j, which on the disk link is the
  // place over both ends.
  function automatic void place_right_pairs(int link);
    for (int k = 0; k + 1 < events.size(); k += 2) begin
      store_event older = events[k];
      store_event newer = events[k+1];
      int         layer = env.rand_range(0, NumLayers - 1);
      int         both[$];
      int         in_layer = 0;
      int         newer_in_layer = 0;
      int         shared;  // hits j that both events have in the layer
      int         older_split = 0;
      int         older_split_in_layer;
      int         newer_split = 0;
      int         older_count = older.hits[link].size();
      int         newer_count = newer.hits[link].size();
      longint     cycle;

      // a layer in which both events have right hits, if there is one
      for (int candidate = 0; candidate < NumLayers; candidate++) begin
        bit older_has = 1'b0;
        bit newer_has = 1'b0;
        foreach (older.hits[link][i]) older_has |= older.hits[link][i].layer == candidate;
        foreach (newer.hits[link][i]) newer_has |= newer.hits[link][i].layer == candidate;
        if (older_has && newer_has) both.push_back(candidate);
      end
      if (both.size() > 0) layer = both[env.rand_range(0, both.size() - 1)];

      foreach (older.hits[link][i]) begin
        if (older.hits[link][i].layer < layer) older_split++;
        if (older.hits[link][i].layer == layer) in_layer++;
      end
      foreach (newer.hits[link][i]) begin
        if (newer.hits[link][i].layer <= layer) newer_split++;
        if (newer.hits[link][i].layer == layer) newer_in_layer++;
      end
      shared = (in_layer < newer_in_layer) ? in_layer : newer_in_layer;
      older_split_in_layer = env.rand_range(0, (shared > 0) ? shared - 1 : 0);
      older_split += older_split_in_layer;
      if (shared > older_split_in_layer) right_passes += shared - older_split_in_layer;
      older.last_alone[link] = 1'b1;
      newer.last_alone[link] = 1'b1;

      for (int i = 0; i < older_split; i++) env.add_beat(older, link, older.open_cycle + 1 + i, i, 1'b0);
      cycle = newer.open_cycle + 1;
      require(older.open_cycle + older_split < newer.open_cycle,
              $sformatf("seq %0d has no room for its first right hits", older.seq));
      for (int i = 0; i < newer_split; i++) env.add_beat(newer, link, cycle++, i, 1'b0);
      for (int i = older_split; i <= older_count; i++)
        env.add_beat(older, link, cycle++, i, i == older_count);
      require(cycle <= older.index_cycle,
              $sformatf("seq %0d has no room for its last right hits", older.seq));
      for (int i = newer_split; i < newer_count; i++) env.add_beat(newer, link, cycle++, i, 1'b0);
      require(cycle < newer.index_cycle,
              $sformatf("seq %0d has no room for its last right hits", newer.seq));
      env.add_beat(newer, link, newer.index_cycle - 1, newer_count, 1'b1);
    end
  endfunction

  // A home or left link interleaves the shares of each pair of events. The
  // older event sends its hits up to a split inside layer L, the newer one
  // its hits up to a split inside L, the older one the rest and its end, and
  // the newer one the rest and its end just before its index strobe. Each
  // event thus sends a hit of L after the other event's hit of L, and the
  // splits are drawn until a hit lies out of the stream's order with the
  // other event's hit before it, where the cycles allow.
  function automatic bit out_of_order(int link, wac_hit earlier, wac_hit later);
    return (link == int'(LinkLeft)) ? later.lead > earlier.lead : later.lead < earlier.lead;
  endfunction

  function automatic void place_order_pairs(int link);
    for (int k = 0; k + 1 < events.size(); k += 2) begin
      store_event older = events[k];
      store_event newer = events[k+1];
      wac_hit     older_hits[$] = older.hits[link];
      wac_hit     newer_hits[$] = newer.hits[link];
      int         older_count = older_hits.size();
      int         newer_count = newer_hits.size();
      int         layers[$];
      int         older_split = 0;
      int         newer_split = 0;
      bit         found = 1'b0;
      longint     cycle;

      // layers in which the older event has two hits or more and the newer one a hit
      for (int layer = 0; layer < NumLayers; layer++) begin
        int older_in = 0;
        int newer_in = 0;
        foreach (older_hits[i]) older_in += int'(older_hits[i].layer == layer);
        foreach (newer_hits[i]) newer_in += int'(newer_hits[i].layer == layer);
        if (older_in >= 2 && newer_in >= 1) layers.push_back(layer);
      end

      for (int attempt = 0; attempt < 40 && layers.size() > 0 && !found; attempt++) begin
        int layer = layers[env.rand_range(0, layers.size() - 1)];
        int older_below = 0;
        int older_in = 0;
        int newer_below = 0;
        int newer_in = 0;
        int older_try;
        int newer_try;
        foreach (older_hits[i]) begin
          older_below += int'(older_hits[i].layer < layer);
          older_in += int'(older_hits[i].layer == layer);
        end
        foreach (newer_hits[i]) begin
          newer_below += int'(newer_hits[i].layer < layer);
          newer_in += int'(newer_hits[i].layer == layer);
        end
        older_try = older_below + env.rand_range(1, older_in - 1);
        newer_try = newer_below + env.rand_range(1, newer_in);
        if (older.open_cycle + older_try >= newer.open_cycle) continue;
        if (newer.open_cycle + 1 + newer_try + older_count - older_try + 1 > older.index_cycle) continue;
        older_split = older_try;
        newer_split = newer_try;
        found = out_of_order(link, newer_hits[newer_split-1], older_hits[older_split]);
      end

      // without a layer to split, the older event sends its hits before the newer one opens
      if (newer_split == 0) begin
        older_split = int'(newer.open_cycle - older.open_cycle) - 1;
        if (older_split > older_count) older_split = older_count;
      end
      if (found) older_after_newer++;
      if (newer_split > 0 && newer_split < newer_count &&
          newer_hits[newer_split].layer == newer_hits[newer_split-1].layer) begin
        int older_last = older_split;
        while (older_last + 1 < older_count &&
               older_hits[older_last+1].layer == older_hits[older_split].layer)
          older_last++;
        if (out_of_order(link, older_hits[older_last], newer_hits[newer_split])) newer_after_older++;
      end
      older.last_alone[link] = 1'b1;
      newer.last_alone[link] = 1'b1;

      for (int i = 0; i < older_split; i++) env.add_beat(older, link, older.open_cycle + 1 + i, i, 1'b0);
      cycle = newer.open_cycle + 1;
      for (int i = 0; i < newer_split; i++) env.add_beat(newer, link, cycle++, i, 1'b0);
      for (int i = older_split; i <= older_count; i++)
        env.add_beat(older, link, cycle++, i, i == older_count);
      require(cycle <= older.index_cycle,
              $sformatf("seq %0d has no room for its last hits on link %0d", older.seq, link));
      for (int i = newer_split; i < newer_count; i++) env.add_beat(newer, link, cycle++, i, 1'b0);
      require(cycle < newer.index_cycle,
              $sformatf("seq %0d has no room for its last hits on link %0d", newer.seq, link));
      env.add_beat(newer, link, newer.index_cycle - 1, newer_count, 1'b1);
    end
  endfunction

  // t0 advances by the period with a jitter of up to eight cycles either
  // way, and s = max(t0, s_prev + 64) as the event timer gives it.
  function automatic store_event add_event(int period, int jitter);
    store_event ev = new();
    ev.seq = (events.size() == 0) ? env.rand_range(0, 255) : (events[$].seq + 1) % 256;
    ev.buffer = events.size() % NumBufs;
    if (events.size() == 0) begin
      ev.t0 = 20;
      ev.s  = ev.t0;
    end else begin
      ev.t0 = events[$].s + period + env.rand_range(-jitter, jitter);
      ev.s  = (ev.t0 > events[$].s + EventPeriod) ? ev.t0 : events[$].s + EventPeriod;
    end
    ev.open_cycle = ev.t0;
    ev.index_cycle = ev.s + IndexOffset;
    events.push_back(ev);
    return ev;
  endfunction

  // ==========================================================================
  // CYCLE LOOP
  // ==========================================================================
  // Inputs change after the falling edge and outputs are read there, so a
  // request of cycle c is answered in cycle c + latency.
  task automatic run_events();
    store_beat link_beats[NumLinks][$];
    int        next_beat[NumLinks] = '{default: 0};
    longint    test_end = events[$].index_cycle + 3 * EventPeriod + 400;

    finish_timeline(test_end);
    schedule_beats();
    if (two_open_link == int'(LinkRight) || two_open_link == int'(LinkDiskRight))
      place_right_pairs(two_open_link);
    else if (two_open_link >= 0) place_order_pairs(two_open_link);
    if (failure != "") return;
    foreach (events[k]) plan_reads(events[k]);

    // Each link's beats in cycle order, whichever events they belong to
    for (int link = 0; link < NumLinks; link++) begin
      foreach (events[k]) foreach (events[k].beats[link][i]) link_beats[link].push_back(events[k].beats[link][i]);
      for (int i = 1; i < link_beats[link].size(); i++) begin
        store_beat beat = link_beats[link][i];
        int        place = i;
        while (place > 0 && link_beats[link][place-1].cycle > beat.cycle) begin
          link_beats[link][place] = link_beats[link][place-1];
          place--;
        end
        link_beats[link][place] = beat;
        require(place == 0 || link_beats[link][place-1].cycle != beat.cycle,
                $sformatf("link %0d has two beats in cycle %0d", link, beat.cycle));
      end
    end
    if (failure != "") return;

    for (cycle = 0; cycle < test_end; cycle++) begin
      @(negedge clk);
      monitor();
      check_due_reads();

      evt_open = '0;
      open_link_en = NumDiskLinks'(env.rand32());
      index = '0;
      foreach (events[k]) begin
        if (events[k].open_cycle == cycle) begin
          evt_open.valid  = 1'b1;
          evt_open.buffer = buf_t'(events[k].buffer);
          open_link_en    = events[k].link_en;
        end
        if (events[k].index_cycle == cycle) begin
          index.valid  = 1'b1;
          index.buffer = buf_t'(events[k].buffer);
        end
        if (events[k].index_cycle + 1 == cycle) check_bounds(events[k], 1'b1);
        if (events[k].index_cycle + ReadyDelay == cycle) check_bounds(events[k]);
        if (events[k].read_end == cycle + 1) check_bounds(events[k]);
        if (events[k].read_end + RoadLatency == cycle) check_covered(events[k]);
      end

      for (int link = 0; link < NumLinks; link++) begin
        hit[link] = ef_out_t'({env.rand32(), env.rand32(), env.rand32()});
        hit[link].valid = 1'b0;
        hit[link].last = 1'b0;
        hit[link].own.spoil = '0;
        hit[link].cut = idle_cut && env.chance(50);
        if (next_beat[link] >= link_beats[link].size()) continue;
        if (link_beats[link][next_beat[link]].cycle != cycle) continue;
        hit[link] = link_beats[link][next_beat[link]].out;
        if (hit[link].last && link_beats[link][next_beat[link]].index_cycle == cycle + 1)
          beats_before_index++;
        next_beat[link]++;
      end

      issue_reads();
    end
  endtask

  // ==========================================================================
  // TESTS
  // ==========================================================================
  // home_max and nbr_max bound the hits per share, caps puts every share at
  // them, and the error percentages break the lead order or the end order.
  task automatic test_events(int count, int period, int jitter, bit full_reads, bit late,
                             int home_max, int nbr_max, bit caps, int error_percent,
                             int end_error_percent, int spread = 30000);
    repeat (count) begin
      store_event ev = add_event(period, jitter);
      ev.full_reads = full_reads;
      ev.late = late;
      env.fill_event(ev, home_max, nbr_max, spread, error_percent, end_error_percent, caps);
    end
    run_events();
  endtask

  task automatic test_ends_at_caps(int count, int period, bit late);
    repeat (count) begin
      store_event ev = add_event(period, 0);
      ev.full_reads = period > 2 * EventPeriod;
      ev.late = late;
      env.fill_ends_at_caps(ev, 30000);
    end
    run_events();
  endtask

  // Masked disk links send no beat at all. With every disk link masked the
  // barrel shares are alone.
  task automatic test_disks_masked(int count, int period, bit [NumDiskLinks-1:0] enables = '0);
    repeat (count) begin
      store_event ev = add_event(period, 8);
      ev.full_reads = period > 2 * EventPeriod;
      env.fill_event(ev, MaxHome, MaxNbr, 30000, 0, 0, 1'b0);
      ev.mask_links(enables);
    end
    run_events();
  endtask

  // A disk home link masked with the right disk neighbor enabled, so the
  // right hits of that disk start at run address 88. Half the time a second
  // home link or the left disk neighbor is masked too.
  function automatic bit [NumDiskLinks-1:0] some_disks_masked();
    bit [NumDiskLinks-1:0] enables = '1;
    enables[env.rand_range(0, NumDisks - 1)] = 1'b0;
    if (env.chance(50)) enables[env.rand_range(0, NumDiskLinks - 2)] = 1'b0;
    return enables;
  endfunction

  // Pairs of events whose shares on one link interleave (place_right_pairs,
  // place_order_pairs). The newer event of a pair ends every share just
  // before its index strobe, so its home shares end after the older event's
  // index is ready.
  task automatic test_two_open(int pairs, int link, int home_max, int nbr_max);
    two_open_link = link;
    repeat (pairs) begin
      store_event older = add_event(3 * EventPeriod, 0);
      store_event newer = add_event(EventPeriod, 0);
      env.fill_event(older, home_max, nbr_max, 30000, 0, 0, 1'b0);
      env.fill_event(newer, home_max, nbr_max, 30000, 0, 0, 1'b0);
      newer.late = 1'b1;
    end
    run_events();
    if (link == int'(LinkRight) || link == int'(LinkDiskRight))
      require(right_passes > 0, "no right hit arrived ahead of the older event's hit");
    else
      require(older_after_newer > 0,
              "no older hit arrived after a newer hit of its layer that is out of its order");
  endtask

  // Shares with no hit at all, only their end beats.
  task automatic test_empty(int count);
    repeat (count) begin
      store_event ev = add_event(3 * EventPeriod, 0);
      ev.full_reads = 1'b1;
    end
    run_events();
  endtask

  // The two runs of a disk end exactly where the other begins.
  function automatic void check_ends_touch();
    foreach (events[k]) begin
      for (int disk = 0; disk < NumDisks; disk++) begin
        int minus_top = events[k].model.disk_stop[disk][1] - 1;
        int plus_bottom = int'(MirrorSum) - (events[k].model.disk_stop[disk][0] - 1);
        require(minus_top < plus_bottom, $sformatf("disk %0d runs of seq %0d meet", disk,
                                                   events[k].seq));
      end
    end
  endfunction

  `include "tb_hit_store_model.svh"

  // ==========================================================================
  // MAIN
  // ==========================================================================
  initial begin
    string       test;
    int unsigned seed_value;

    if (!$value$plusargs("TEST=%s", test)) test = "random_sparse";
    if (!$value$plusargs("SEED=%d", seed_value)) seed_value = 1;
    env = new(seed_value);
    failure = "";
    hit = '0;
    evt_open = '0;
    open_link_en = '0;
    index = '0;
    road_req = '0;
    own_road_req = '0;
    quad_req = '0;
    range_req = '0;

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    case (test)
      "random_sparse":    test_events(9, 3 * EventPeriod, 8, 1'b1, 1'b0, 24, 4, 1'b0, 0, 0);
      "random_full":      test_events(9, 3 * EventPeriod, 8, 1'b1, 1'b0, MaxHome, MaxNbr, 1'b0, 0, 0);
      "caps_full_reads":  test_events(6, 3 * EventPeriod, 0, 1'b1, 1'b0, MaxHome, MaxNbr, 1'b1, 0, 0);
      "caps_back_to_back": test_events(12, EventPeriod, 0, 1'b0, 1'b0, MaxHome, MaxNbr, 1'b1, 0, 0);
      "caps_late":        test_events(9, EventPeriod, 0, 1'b0, 1'b1, MaxHome, MaxNbr, 1'b1, 0, 0);
      "caps_late_jitter": test_events(12, EventPeriod, 8, 1'b0, 1'b1, MaxHome, MaxNbr, 1'b1, 0, 0);
      "dense_bins":       test_events(6, 3 * EventPeriod, 0, 1'b1, 1'b0, MaxHome, MaxNbr, 1'b1, 0, 0, 4000);
      "ends_at_caps": begin
        test_ends_at_caps(6, 3 * EventPeriod, 1'b0);
        check_ends_touch();
      end
      "ends_at_caps_late": begin
        test_ends_at_caps(9, EventPeriod, 1'b1);
        check_ends_touch();
      end
      "lead_order_errors": test_events(9, 3 * EventPeriod, 8, 1'b1, 1'b0, 40, MaxNbr, 1'b0, 10, 0);
      "end_order_errors":  test_events(9, 3 * EventPeriod, 8, 1'b1, 1'b0, 40, 6, 1'b0, 0, 60);
      "order_errors_back_to_back":
      test_events(12, EventPeriod, 8, 1'b0, 1'b1, 56, 6, 1'b0, 8, 40);
      "empty_shares":      test_empty(6);
      "right_two_open":    test_two_open(6, LinkRight, 40, 3);
      "home_two_open":     test_two_open(6, env.rand_range(0, NumHome - 1), 12, 3);
      "left_two_open":     test_two_open(6, LinkLeft, 40, 3);
      "disk_right_two_open": test_two_open(6, LinkDiskRight, 40, 2);
      "disks_masked":      test_disks_masked(9, 3 * EventPeriod);
      "disks_masked_back_to_back": test_disks_masked(12, EventPeriod);
      "disk_home_masked":  test_disks_masked(9, 3 * EventPeriod, some_disks_masked());
      "disk_home_masked_back_to_back": test_disks_masked(12, EventPeriod, some_disks_masked());
      "model_disk_words":  test_model_disk_words();
      "store_view_check":  test_store_view_check();
      "idle_cut_junk": begin
        idle_cut = 1'b1;
        test_events(3, 3 * EventPeriod, 8, 1'b1, 1'b0, 24, 4, 1'b0, 0, 0);
      end
      "own_pair": begin
        env.pair_percent = 70;
        test_events(9, 3 * EventPeriod, 8, 1'b1, 1'b0, 20, 4, 1'b0, 0, 0);
      end
      "own_tie": begin
        env.tie_percent = 35;
        test_events(9, 3 * EventPeriod, 8, 1'b1, 1'b0, 20, 4, 1'b0, 0, 0);
      end
      "own_partner": begin
        env.partner_percent = 35;
        test_events(9, 3 * EventPeriod, 8, 1'b1, 1'b0, 20, 4, 1'b0, 0, 0);
      end
      "own_unclean": begin
        env.unclean_percent = 60;
        test_events(9, 3 * EventPeriod, 8, 1'b1, 1'b0, 20, 4, 1'b0, 8, 0);
      end
      default:             failure = {"unknown test ", test};
    endcase
    repeat (8) @(negedge clk);

    if (seen_order_errs != want_order_errs)
      error($sformatf("counter 3 counted %0d, expected %0d", seen_order_errs, want_order_errs));
    foreach (events[k]) begin
      evt_flags_t want;
      evt_flags_t got;
      want = '0;
      got = seen_flags.exists(events[k].seq) ? seen_flags[events[k].seq] : '0;
      want.order_err = events[k].expect_order_err();
      if (got != want)
        error($sformatf("flags of seq %0d: %b, expected %b", events[k].seq, got, want));
      seen_flags.delete(events[k].seq);
    end
    foreach (seen_flags[seq]) error($sformatf("flag report for unknown seq %0d", seq));

    if (failure == "" && (two_open_link == int'(LinkRight) || two_open_link == int'(LinkDiskRight)))
      $display("link %0d: %0d hits j ahead of the older event's hit j", two_open_link, right_passes);
    else if (failure == "" && two_open_link >= 0)
      $display("link %0d: %0d older hits after a newer hit out of their order, %0d newer hits after an older one",
               two_open_link, older_after_newer, newer_after_older);
    if (failure == "" && events.size() == 0) $display("PASS hit_store_%s", test);
    else if (failure == "")
      $display("PASS hit_store_%s (%0d events, %0d reads, %0d hits compared, %0d order errors, %0d shares ending just before the index strobe, %0d home lead pairs compared)",
               test, events.size(), reads_checked, entries_checked, want_order_errs,
               beats_before_index, lead_checked, sure_checked);
    else $display("FAIL hit_store_%s: %s", test, failure);
    $finish;
  end

endmodule
