package tb_seed_gen_pkg;
  import wac_pkg::*;

  localparam int unsigned Steps   = SeedBudget;
  localparam int unsigned MaxAddr = 128;

  typedef struct {
    logic [1:0]  valid;
    seed_t [1:0] seed;
  } step_out_t;

  class seed_item;
    int    anchor;
    int    position;  // place in the engine's walk
    int    no_cot;  // pairs with a curvature point and no cot(theta) point
    seed_t seeds[$];
  endclass

  // Hit-store contents, tables and the reference steps of the seed generator
  class seed_gen_model;
    // ========================================================================
    // STATE
    // ========================================================================
    int unsigned rng_state;

    hit_t        store[NumBufs][NumLayers][MaxAddr];
    run_t [NumBufs-1:0][NumLayers-1:0]                   run;
    home_lead_t [NumBufs-1:0][1:0]                       home_lead;
    params_t [NumBanksCfg-1:0]                           params;
    const_t [NumBanksCfg-1:0][NumPairs-1:0][NumGrid-1:0] seedc;
    const_t [NumBanksCfg-1:0][NumLayers-1:0][NumGrid-1:0] rzc;

    hit_t        home_hits[NumLayers][$];
    hit_t        left_hits[NumLayers][$];
    hit_t        right_hits[NumLayers][$];

    step_out_t   expected[int];        // by cycle
    evt_flags_t  expected_flags[int];  // by seq
    int          expected_drop;
    int          expected_wide;
    int          expected_no_cot;
    int          errors;

    // summary of the last modelled event
    int          last_seeds[NumPairs];
    int          last_drop;
    int          last_wide;
    int          last_base_clamp;
    int          last_no_cot;
    int          last_item_seeds_a[$];
    int          last_item_seeds_b[$];

    function new(int unsigned seed_value);
      rng_state = seed_value | 1;
      for (int i = 0; i < 8; i++) void'(rand32());
      run       = '0;
      home_lead = '0;
      params    = '0;
      seedc  = '0;
      rzc    = '0;
      clear_layers();
      for (int buffer = 0; buffer < NumBufs; buffer++) write_buffer(buffer);
    endfunction

    // ========================================================================
    // RANDOM NUMBERS
    // ========================================================================
    // A private xorshift generator keeps the tests identical across simulators.
    function int unsigned rand32();
      rng_state = rng_state ^ (rng_state << 13);
      rng_state = rng_state ^ (rng_state >> 17);
      rng_state = rng_state ^ (rng_state << 5);
      return rng_state;
    endfunction

    function int rand_range(int low, int high);
      return low + int'(rand32() % unsigned'(high - low + 1));
    endfunction

    function hit_t junk_hit();
      return {rand32(), rand32()};
    endfunction

    // ========================================================================
    // HIT STORE
    // ========================================================================
    // idx(b) = start + number of hits in the run with bin(lead) < b
    function int index_at(int buffer, int layer, int bin);
      int count = 0;
      for (int addr = int'(run[buffer][layer].start); addr < int'(run[buffer][layer].stop); addr++) begin
        if (int'(store[buffer][layer][addr].lead >> BinShift) < bin) count++;
      end
      return int'(run[buffer][layer].start) + count;
    endfunction

    function range_rsp_t range_answer(range_req_t request, int layer);
      range_rsp_t answer;
      answer = range_rsp_t'(rand32());
      if (request.valid && request.buffer < NumBufs) begin
        answer.start = hit_addr_t'(index_at(request.buffer, layer, int'(request.lo >> BinShift)));
        answer.stop  = hit_addr_t'(index_at(request.buffer, layer, int'(request.hi >> BinShift) + 1));
      end
      return answer;
    endfunction

    // Unused lanes carry junk so that the design cannot lean on them
    function quad_t quad_answer(quad_req_t request, int layer);
      quad_t answer;
      for (int k = 0; k < QuadReads; k++) answer.hits[k] = junk_hit();
      answer.valid = 4'(rand32());
      answer.base  = hit_addr_t'(rand32());
      if (request.valid && request.buffer < NumBufs) begin
        answer.base = request.addr;
        for (int k = 0; k < QuadReads; k++) begin
          int addr = int'(request.addr) + k;
          answer.valid[k] = addr < int'(run[request.buffer][layer].stop);
          if (addr < MaxAddr) answer.hits[k] = store[request.buffer][layer][addr];
        end
      end
      return answer;
    endfunction

    function void clear_layers();
      for (int layer = 0; layer < NumLayers; layer++) begin
        home_hits[layer].delete();
        left_hits[layer].delete();
        right_hits[layer].delete();
      end
    endfunction

    function hit_t make_hit(int lead, int width, int z_mid = 0, int z_half = 20);
      hit_t hit;
      hit       = junk_hit();
      hit.lead  = phi_t'(lead);
      hit.trail = phi_t'(lead + width);
      hit.z_lo  = z_t'(z_mid - z_half);
      hit.z_hi  = z_t'(z_mid + z_half);
      return hit;
    endfunction

    // Home hit i at 8 + i, left hit j at 7 - j, right hit j after the home hits
    function void write_buffer(int buffer);
      for (int layer = 0; layer < NumLayers; layer++) begin
        int n_home  = home_hits[layer].size();
        int n_left  = left_hits[layer].size();
        int n_right = right_hits[layer].size();
        for (int addr = 0; addr < MaxAddr; addr++) store[buffer][layer][addr] = junk_hit();
        foreach (home_hits[layer][i]) store[buffer][layer][HomeBase+i] = home_hits[layer][i];
        foreach (left_hits[layer][j]) store[buffer][layer][HomeBase-1-j] = left_hits[layer][j];
        foreach (right_hits[layer][j]) store[buffer][layer][HomeBase+n_home+j] = right_hits[layer][j];
        run[buffer][layer].start     = hit_addr_t'(HomeBase - n_left);
        run[buffer][layer].stop      = hit_addr_t'(HomeBase + n_home + n_right);
        run[buffer][layer].home_end  = hit_addr_t'(HomeBase + n_home);
        run[buffer][layer].cut_left  = 1'(rand32());
        run[buffer][layer].cut_right = 1'(rand32());
      end
      // Leads of layers 0 and 1 as the hit store gives them. Below home_end =
      // 16 they are meaningless, and they are set to limits that would hold
      // no home hit, so that only the rule's exception can hold one.
      for (int layer = 0; layer < 2; layer++) begin
        int home_end = int'(run[buffer][layer].home_end);
        home_lead[buffer][layer].left  = '0;
        home_lead[buffer][layer].right = '1;
        if (home_end >= HomeBase + MaxNbr) begin
          home_lead[buffer][layer].left  = store[buffer][layer][HomeBase+MaxNbr-1].lead;
          home_lead[buffer][layer].right = store[buffer][layer][home_end-MaxNbr].lead;
        end
      end
    endfunction

    // ========================================================================
    // TABLES AND TRACKS
    // ========================================================================
    function real radius(int layer);
      case (layer)
        0:       return 0.25;
        1:       return 0.37;
        2:       return 0.50;
        3:       return 0.65;
        4:       return 0.82;
        default: return 1.00;
      endcase
    endfunction

    // rho_c = rho_max (2c - 31) / 31 with rho_max = 0.1 per metre
    function int bend(int layer, real point);
      real rho = 0.1 * (2.0 * point - 31.0) / 31.0;
      return int'($floor($asin(radius(layer) * rho) * 65536.0 + 0.5));
    endfunction

    function real cot_grid(real point);
      return 1.2 * (2.0 * point - 31.0) / 31.0;
    endfunction

    function int rz_const(int layer, int point);
      return int'($floor(1000.0 * radius(layer) * cot_grid(real'(point)) + 0.5));
    endfunction

    function int inner_of(int pair);
      return (pair == PairP1) ? 1 : 0;
    endfunction

    function int anchor_of(int pair);
      return (pair == PairP2) ? 4 : 5;
    endfunction

    function void load_tables(int bank, logic [2:0] enable, int win0, int win1, int win2,
                              int max_width);
      params[bank]             = '0;
      params[bank].pair_enable = enable;
      params[bank].seed_win[0] = 16'(win0);
      params[bank].seed_win[1] = 16'(win1);
      params[bank].seed_win[2] = 16'(win2);
      params[bank].win_in      = 7'(rand32());
      params[bank].home_lo     = 16'(rand32());
      params[bank].z0_min      = z_t'(-150);
      params[bank].z0_max      = z_t'(150);
      for (int layer = 0; layer < NumLayers; layer++) begin
        params[bank].tol[layer]       = TolW'(rand32());
        params[bank].max_width[layer] = TolW'(max_width + layer);
        for (int point = 0; point < NumGrid; point++) begin
          rzc[bank][layer][point] = const_t'(rz_const(layer, point));
        end
      end
      for (int pair = 0; pair < NumPairs; pair++) begin
        for (int point = 0; point < NumGrid; point++) begin
          seedc[bank][pair][point] = const_t'(bend(anchor_of(pair), real'(point))
                                            - bend(inner_of(pair), real'(point)));
        end
      end
    endfunction

    // Arbitrary constants, so that compatible points need not be contiguous
    function void load_random_tables(int bank);
      params[bank]             = '0;
      params[bank].pair_enable = 3'(rand32());
      for (int pair = 0; pair < NumPairs; pair++) begin
        params[bank].seed_win[pair] = 16'(rand_range(0, 9000));
        for (int point = 0; point < NumGrid; point++) begin
          seedc[bank][pair][point] = const_t'(rand_range(-3000, 3000));
        end
      end
      for (int layer = 0; layer < NumLayers; layer++) begin
        params[bank].max_width[layer] = TolW'(rand_range(0, 4095));
        for (int point = 0; point < NumGrid; point++) begin
          rzc[bank][layer][point] = const_t'(random_rz());
        end
      end
      params[bank].z0_min = z_t'(rand_range(-400, 100));
      params[bank].z0_max = z_t'(rand_range(-100, 400));
      if (rand_range(0, 7) == 0) begin
        params[bank].z0_min = z_t'(rand_range(-2048, 2047));
        params[bank].z0_max = z_t'(rand_range(-2048, 2047));
      end
    endfunction

    // Mostly plausible r-z constants, with the table's extremes mixed in
    function int random_rz();
      case (rand_range(0, 15))
        0:       return -32768;
        1:       return 32767;
        2:       return rand_range(-32768, 32767);
        3:       return rand_range(-4200, 4200);
        default: return rand_range(-1300, 1300);
      endcase
    endfunction

    // z of a random hit, now and then reversed or at the ends of the range
    function void random_z(ref hit_t hit, input bit odd_values);
      int z_mid = (rand_range(0, 1) == 0) ? rand_range(-400, 400) : rand_range(-1300, 1300);
      int z_half = rand_range(0, 40);
      hit.z_lo = z_t'(z_mid - z_half);
      hit.z_hi = z_t'(z_mid + z_half);
      if (odd_values) begin
        case (rand_range(0, 15))
          0:       {hit.z_lo, hit.z_hi} = {z_t'(z_mid + z_half + 1), z_t'(z_mid - z_half)};
          1:       {hit.z_lo, hit.z_hi} = {z_t'(-2048), z_t'(rand_range(-2048, 2047))};
          2:       {hit.z_lo, hit.z_hi} = {z_t'(rand_range(-2048, 2047)), z_t'(2047)};
          default: ;
        endcase
      end
    endfunction

    // Tracks run at cot(theta) = 0 from z0 = 0, with the default hit z extent
    function void add_track(int phi0, real point, int half_width, bit [NumLayers-1:0] layers);
      for (int layer = 0; layer < NumLayers; layer++) begin
        if (layers[layer]) begin
          int centre = phi0 + bend(layer, point);
          home_hits[layer].push_back(make_hit(centre - half_width, 2 * half_width));
        end
      end
    endfunction

    function void sort_home();
      for (int layer = 0; layer < NumLayers; layer++) begin
        home_hits[layer].sort() with (item.lead);
      end
    endfunction

    function void random_layers(int max_home, int max_width, bit odd_z = 1'b0);
      clear_layers();
      for (int layer = 0; layer < NumLayers; layer++) begin
        int n_home  = rand_range(0, max_home);
        int n_left  = rand_range(0, MaxNbr);
        int n_right = rand_range(0, MaxNbr);
        int lead;
        for (int i = 0; i < n_home; i++) begin
          hit_t hit = make_hit(rand_range(0, 65535), rand_range(0, max_width));
          random_z(hit, odd_z);
          home_hits[layer].push_back(hit);
        end
        lead = rand_range(0, 8000);
        for (int j = 0; j < n_left; j++) begin
          hit_t hit = make_hit(lead, rand_range(0, max_width));
          random_z(hit, odd_z);
          left_hits[layer].push_back(hit);
          lead -= rand_range(0, 1000);
        end
        lead = rand_range(57000, 65535);
        for (int j = 0; j < n_right; j++) begin
          hit_t hit = make_hit(lead, rand_range(0, max_width));
          random_z(hit, odd_z);
          right_hits[layer].push_back(hit);
          lead += rand_range(0, 1000);
        end
      end
      sort_home();
    endfunction

    // Every layer full of wide hits around the sector centre
    function void crowded_layers();
      clear_layers();
      for (int i = 0; i < MaxHome; i++) begin
        for (int layer = 0; layer < NumLayers; layer++) begin
          home_hits[layer].push_back(make_hit(32768 - 200 + 8 * i + layer, 400));
        end
      end
    endfunction

    // ========================================================================
    // REFERENCE STEPS
    // ========================================================================
    function int sat16(int value);
      return (value < 0) ? 0 : (value > 65535) ? 65535 : value;
    endfunction

    function bit bound_seed(hit_t anchor, hit_t inner, int bank, int pair, ref seed_t result);
      int lead_trail = int'(anchor.lead) - int'(inner.trail);
      int trail_lead = int'(anchor.trail) - int'(inner.lead);
      bit compatible[NumGrid];
      int low = -1;
      int high = -1;
      int span;
      int base;
      for (int point = 0; point < NumGrid; point++) begin
        int bound = int'(seedc[bank][pair][point]);
        compatible[point] = (lead_trail <= bound) && (bound <= trail_lead);
        if (compatible[point]) begin
          if (low < 0) low = point;
          high = point;
        end
      end
      if (low < 0) return 1'b0;
      span = high - low + 1;
      if (span <= NumLanes) begin
        base        = (low < NumGrid - NumLanes) ? low : NumGrid - NumLanes;
        result.wide = 1'b0;
      end else begin
        base        = low + (span - NumLanes) / 2;
        result.wide = 1'b1;
      end
      result.base = grid_t'(base);
      for (int lane = 0; lane < NumLanes; lane++) result.live[lane] = compatible[base+lane];
      return 1'b1;
    endfunction

    // The r-phi entry test, written out with max and min
    function void cot_range(hit_t inner, hit_t anchor, int bank, int pair, int point,
                            output int lo, output int hi);
      int inner_const = int'(rzc[bank][inner_of(pair)][point]);
      int anchor_const = int'(rzc[bank][anchor_of(pair)][point]);
      lo = int'(params[bank].z0_min);
      hi = int'(params[bank].z0_max);
      if (int'(inner.z_lo) - inner_const > lo) lo = int'(inner.z_lo) - inner_const;
      if (int'(anchor.z_lo) - anchor_const > lo) lo = int'(anchor.z_lo) - anchor_const;
      if (int'(inner.z_hi) - inner_const < hi) hi = int'(inner.z_hi) - inner_const;
      if (int'(anchor.z_hi) - anchor_const < hi) hi = int'(anchor.z_hi) - anchor_const;
    endfunction

    // Number of compatible cot(theta) points
    function int cot_points(hit_t inner, hit_t anchor, int bank, int pair);
      int count = 0;
      for (int point = 0; point < NumGrid; point++) begin
        int lo;
        int hi;
        cot_range(inner, anchor, bank, pair, point, lo, hi);
        if (hi - lo >= 0) count++;
      end
      return count;
    endfunction

    // Whether the owner of a seed holds an inner hit: a neighbor holds its own
    // region, and a home hit J when home_end < 16 or, for the left neighbor,
    // lead(15) >= J.trail - maxw, for the right one lead(home_end - 8) <=
    // J.lead + maxw.
    function bit owner_holds(int buffer, int bank, int layer, int addr, src_e owner);
      int   home_end = int'(run[buffer][layer].home_end);
      int   width = int'(params[bank].max_width[layer]);
      hit_t hit = store[buffer][layer][addr];
      if (owner == SrcHome) return 1'b1;
      if (addr < HomeBase) return owner == SrcLeft;
      if (addr >= home_end) return owner == SrcRight;
      if (home_end < HomeBase + MaxNbr) return 1'b1;
      if (owner == SrcLeft) begin
        return int'(store[buffer][layer][HomeBase+MaxNbr-1].lead) >= int'(hit.trail) - width;
      end
      return int'(store[buffer][layer][home_end-MaxNbr].lead) <= int'(hit.lead) + width;
    endfunction

    // Anchors in walk order: the left region from 7 down, the right region
    // upwards, then the home anchors
    function void walk_order(int buffer, int layer, ref int anchors[$]);
      anchors.delete();
      for (int addr = HomeBase - 1; addr >= int'(run[buffer][layer].start); addr--) begin
        anchors.push_back(addr);
      end
      for (int addr = int'(run[buffer][layer].home_end); addr < int'(run[buffer][layer].stop);
           addr++) begin
        anchors.push_back(addr);
      end
      for (int addr = HomeBase; addr < int'(run[buffer][layer].home_end); addr++) begin
        anchors.push_back(addr);
      end
    endfunction

    function src_e owner_of(int buffer, int layer, int addr);
      if (addr < HomeBase) return SrcLeft;
      if (addr >= int'(run[buffer][layer].home_end)) return SrcRight;
      return SrcHome;
    endfunction

    // Items of one engine: per anchor, max(1, chunks of each enabled pair)
    function void engine_items(evt_desc_t desc, int anchor_layer, int first_pair, int pairs,
                               ref seed_item items[$]);
      int buffer = int'(desc.buffer);
      int bank = int'(desc.bank);
      bit any_enabled = 1'b0;
      int anchors[$];
      for (int pair = first_pair; pair < first_pair + pairs; pair++) begin
        any_enabled |= params[bank].pair_enable[pair];
      end
      if (!any_enabled) return;

      walk_order(buffer, anchor_layer, anchors);
      foreach (anchors[position]) begin
        int   anchor = anchors[position];
        src_e owner = owner_of(buffer, anchor_layer, anchor);
        hit_t anchor_hit = store[buffer][anchor_layer][anchor];
        int   start[NumPairs];
        int   stop[NumPairs];
        int   chunks[NumPairs];
        int   items_here = 1;
        for (int pair = first_pair; pair < first_pair + pairs; pair++) begin
          int inner = inner_of(pair);
          int low = sat16(int'(anchor_hit.lead) - int'(params[bank].seed_win[pair])
                          - int'(params[bank].max_width[inner]));
          int high = sat16(int'(anchor_hit.trail) + int'(params[bank].seed_win[pair]));
          chunks[pair] = 0;
          if (params[bank].pair_enable[pair]) begin
            start[pair] = index_at(buffer, inner, low >> BinShift);
            stop[pair]  = index_at(buffer, inner, (high >> BinShift) + 1);
            if (stop[pair] > start[pair]) chunks[pair] = (stop[pair] - start[pair] + 3) / 4;
          end
          if (chunks[pair] > items_here) items_here = chunks[pair];
        end
        for (int item = 0; item < items_here; item++) begin
          seed_item entry = new();
          entry.anchor = anchor;
          entry.position = position;
          entry.no_cot = 0;
          for (int pair = first_pair; pair < first_pair + pairs; pair++) begin
            if (item < chunks[pair]) begin
              for (int addr = start[pair] + 4 * item;
                   addr < start[pair] + 4 * item + 4 && addr < stop[pair]; addr++) begin
                seed_t found = '0;
                hit_t  inner_hit = store[buffer][inner_of(pair)][addr];
                bit    curved;
                if (!owner_holds(buffer, bank, inner_of(pair), addr, owner)) continue;
                curved = bound_seed(anchor_hit, inner_hit, bank, pair, found);
                if (curved && cot_points(inner_hit, anchor_hit, bank, pair) == 0) begin
                  entry.no_cot++;
                end else if (curved) begin
                  found.seq         = desc.seq;
                  found.home_drop   = desc.flags.trunc | {NumLayers{desc.flags.order_err}};
                  found.buffer      = desc.buffer;
                  found.bank        = desc.bank;
                  found.pair        = pair_e'(pair);
                  found.owner       = owner;
                  found.inner_addr  = hit_addr_t'(addr);
                  found.anchor_addr = hit_addr_t'(anchor);
                  found.inner       = inner_hit;
                  found.anchor      = anchor_hit;
                  entry.seeds.push_back(found);
                end
              end
            end
          end
          items.push_back(entry);
        end
      end
    endfunction

    function int anchors_left(ref seed_item items[$], input int from);
      int count = 0;
      for (int index = from; index < items.size(); index++) begin
        if (index == from || items[index].position != items[index-1].position) count++;
      end
      return count;
    endfunction

    // Steps of one event, placed at the cycles where the design must show them
    function void model_event(int start_cycle, evt_desc_t desc);
      seed_item items[2][$];
      int       current[2] = '{0, 0};
      int       taken_here[2] = '{0, 0};
      bit       fresh[2] = '{1, 1};
      int       drop;
      int       wide = 0;
      int       no_cot = 0;
      int       seq = int'(desc.seq);

      engine_items(desc, 5, PairP0, 2, items[0]);
      engine_items(desc, 4, PairP2, 1, items[1]);
      last_seeds      = '{0, 0, 0};
      last_base_clamp = 0;
      last_item_seeds_a.delete();
      last_item_seeds_b.delete();
      foreach (items[0][index]) last_item_seeds_a.push_back(items[0][index].seeds.size());
      foreach (items[1][index]) last_item_seeds_b.push_back(items[1][index].seeds.size());

      for (int step = 0; step < Steps; step++) begin
        seed_t     taken[$];
        step_out_t out;
        int        when = start_cycle + SeedLatency + step;
        int        order[2];

        // engine A first in even steps, engine B in odd ones
        order = (step % 2 == 0) ? '{0, 1} : '{1, 0};
        foreach (order[rank]) begin
          int engine = order[rank];
          if (current[engine] < items[engine].size()) begin
            seed_item item = items[engine][current[engine]];
            if (fresh[engine]) no_cot += item.no_cot;
            fresh[engine] = 1'b0;
            while (taken.size() < 2 && taken_here[engine] < item.seeds.size()) begin
              taken.push_back(item.seeds[taken_here[engine]++]);
            end
          end
        end
        for (int engine = 0; engine < 2; engine++) begin
          if (current[engine] < items[engine].size()
              && taken_here[engine] == items[engine][current[engine]].seeds.size()) begin
            current[engine]++;
            taken_here[engine] = 0;
            fresh[engine] = 1'b1;
          end
        end

        out.valid = '0;
        out.seed  = '0;
        foreach (taken[slot]) begin
          out.valid[slot] = 1'b1;
          out.seed[slot]  = taken[slot];
          wide += int'(taken[slot].wide);
          last_seeds[taken[slot].pair]++;
          if (taken[slot].base == grid_t'(NumGrid - NumLanes) && !taken[slot].live[0]) begin
            last_base_clamp++;
          end
        end
        if (expected.exists(when)) begin
          $display("ERROR: two events expect seeds at cycle %0d", when);
          errors++;
        end
        expected[when] = out;
      end

      drop            = anchors_left(items[0], current[0]) + anchors_left(items[1], current[1]);
      last_drop       = drop;
      last_wide       = wide;
      last_no_cot     = no_cot;
      expected_drop   += drop;
      expected_wide   += wide;
      expected_no_cot += no_cot;
      if (!expected_flags.exists(seq)) expected_flags[seq] = '0;
      expected_flags[seq].seed_cut  |= (drop != 0);
      expected_flags[seq].seed_wide |= (wide != 0);
    endfunction

  endclass

endpackage
