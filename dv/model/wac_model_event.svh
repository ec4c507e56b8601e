// ============================================================================
// ONE EVENT, FROM LINK WORDS TO TRACKS
// ============================================================================
class wac_event_proc;
  wac_tables tables;
  int num_hyp;
  bit fixed_priority;  // engine A first in every step, for tests that show what alternation buys
  bit no_yield;  // no home candidate yields to a neighbor, for tests that ask what a sector builds alone
  model_flags_t flags;
  longint unsigned counts[NumCounters];

  // hit store
  wac_hit stream[NumLayers][3][$];  // by layer and source, in emission order
  wac_hit store[NumLayers][RunMax];
  int run_start[NumLayers];
  int run_stop[NumLayers];
  int home_end[NumLayers];
  bit cut[NumLayers][3];  // neighbor list cut, by layer and source
  wac_hit share[NumLayers][$];  // converted words of each home barrel share, before the row merge
  bit share_clean[NumLayers];  // no order error or home truncation, leads non-decreasing, TLAST with its word
  int index[NumLayers][NumBins+1];

  // edge former output of every link, in emission order, ahead of the order check
  wac_hit emitted[NumLinks][$];

  // disk end runs, by disk, end_minus and source, in run addresses
  wac_hit disk_stream[NumDisks][NumEnds][3][$];
  wac_hit disk_store[NumDisks][NumEnds][StoreMax];
  int disk_start[NumDisks][NumEnds];
  int disk_stop[NumDisks][NumEnds];
  int disk_home_end[NumDisks][NumEnds];
  bit disk_cut[NumDisks][3];  // neighbor list of the disk cut, by source
  int disk_index[NumDisks][NumEnds][NumBins+1];
  bit minus_seen[NumDisks][3];  // a negative-end hit of the disk came in this share

  // seeding and r-phi
  wac_seed_item items[2][$];  // engine A, engine B
  int walk_length[2];  // anchors in each engine's walk
  wac_seed seeds[$];
  int anchors_not_examined;
  wac_cand cands[$];  // accepted by r-phi, in candidate order
  wac_cand kept[$];  // past redundancy, ownership and the cap
  wac_back back;  // r-z, kept list, fit and selection

  function new(wac_tables event_tables, int hyps);
    tables = event_tables;
    num_hyp = hyps;
  endfunction

  function void count(counter_e counter, int amount = 1);
    counts[counter] += longint'(amount);
  endfunction

  function void run(wac_event_words event_words);
    ingest(event_words);
    build_store();
    build_index();
    build_disk_runs();
    find_seeds();
    foreach (seeds[i]) begin
      wac_cand cand = run_rphi(seeds[i]);
      if (cand != null) cands.push_back(cand);
    end
    filter_candidates();
    run_back();
  endfunction

  // ==========================================================================
  // CAPS, EDGE CONVERSION AND ROW MERGE
  // ==========================================================================
  // Order errors are taken out first, so the 64 and 8 caps count well-formed
  // cluster words only. Every share has ended by the time an event is
  // processed, so the pending cluster of each link is emitted. A pending
  // cluster is also emitted alone where the framer saw a cluster of the other
  // open event on the link, because clusters pair only within one event.
  function void ingest(wac_event_words event_words);
    foreach (share_clean[layer]) share_clean[layer] = 1'b1;
    for (int link = 0; link < NumLinks; link++) begin
      wac_hit pending = null;
      int home_words = 0;
      int nbr_words[NumLayers] = '{default: 0};
      bit last_kept = 1'b0;

      for (int i = 0; i < event_words.words[link].size(); i++) begin
        link_word_t word = link_word_t'(event_words.words[link][i]);
        int layer = int'(word.layer);

        last_kept = 1'b0;
        if (word.empty) continue;
        if (!well_formed(link, word)) begin
          // The header's order error does not tell the link, so it counts against every layer.
          share_clean = '{default: 1'b0};
          order_error();
          continue;
        end

        if (is_home_link(link)) begin
          home_words++;
          if (home_words > MaxHome) begin
            if (is_disk_link(link)) begin
              flags[FlagDiskTrunc0+layer] = 1'b1;
              count(CntDiskTrunc);
            end else begin
              share_clean[layer] = 1'b0;
              flags[FlagTrunc0+layer] = 1'b1;
              count(CntClusterTrunc);
            end
            continue;
          end
        end else begin
          // the cut bit is taken from every well-formed word, over the cap too
          if (word.cut && is_disk_link(link)) disk_cut[layer][source_of(link)] = 1'b1;
          else if (word.cut) cut[layer][source_of(link)] = 1'b1;
          nbr_words[layer]++;
          if (nbr_words[layer] > MaxNbr) begin
            if (is_disk_link(link)) begin
              flags[FlagDiskNbrTrunc] = 1'b1;
              count(CntDiskNbrTrunc);
            end else begin
              flags[FlagNbrTrunc] = 1'b1;
              count(CntNbrTrunc);
            end
            continue;
          end
        end

        if (i < event_words.split[link].size() && event_words.split[link][i] && pending != null) begin
          emit(pending);
          pending = null;
        end
        begin
          wac_hit cluster = convert(link, word, event_words.words[link][i]);
          if (link < int'(NumHome)) record_word(cluster);
          pending = merge_rows(pending, cluster);
          last_kept = 1'b1;
        end
      end

      if (pending != null) emit(pending);

      // A share that ended without its TLAST word, or whose end the ingest
      // held back a cycle, can have lost words that the neighbor still lists.
      if (link < int'(NumHome) && !(last_kept && event_words.tlast_with_word[link]))
        share_clean[link] = 1'b0;
    end
    for (int layer = 0; layer < NumLayers; layer++)
      foreach (stream[layer][SrcHome][i]) mark_alone(stream[layer][SrcHome][i]);
  endfunction

  // Home barrel words as they came, for the ownership rule.
  function void record_word(wac_hit cluster);
    int layer = cluster.layer;
    cluster.first_word = share[layer].size();
    if (share[layer].size() > 0 && cluster.lead < share[layer][$].lead) share_clean[layer] = 1'b0;
    share[layer].push_back(cluster.copy());
  endfunction

  // Two words the row merge would pair if the second came while the first was pending.
  static function bit could_pair(wac_hit first, wac_hit second);
    return first.layer == second.layer && first.end_minus == second.end_minus &&
           first.module_id == second.module_id && first.zseg == second.zseg &&
           first.row != second.row &&
           max_int(first.lead, second.lead) < min_int(first.trail, second.trail);
  endfunction

  // Word k of the share lies strictly above word k - 1 (true at both ends).
  function bit above_previous(int layer, int k);
    if (k <= 0 || k >= share[layer].size()) return 1'b1;
    return share[layer][k].lead > share[layer][k-1].lead;
  endfunction

  function bit pairs_previous(int layer, int k);
    if (k <= 0 || k >= share[layer].size()) return 1'b0;
    return could_pair(share[layer][k-1], share[layer][k]);
  endfunction

  // A home hit of words first to last stands alone when no word of the share
  // ties it or could pair with it, and neither neighboring word ties its own
  // other neighbor. A neighbor then forms the same hit from its list in any
  // order that the link contract allows.
  function void mark_alone(wac_hit hit);
    int layer = hit.layer;
    int first = hit.first_word;
    int last = first + int'(hit.paired);
    hit.alone = above_previous(layer, first - 1) && above_previous(layer, first) &&
                !pairs_previous(layer, first) && above_previous(layer, last) &&
                above_previous(layer, last + 1) && !pairs_previous(layer, last + 1) &&
                above_previous(layer, last + 2);
  endfunction

  static function bit is_disk_link(int link);
    return link >= int'(LinkDisk0);
  endfunction

  static function bit is_home_link(int link);
    return link < int'(NumHome) || (link >= int'(LinkDisk0) && link < int'(LinkDiskLeft));
  endfunction

  static function bit well_formed(int link, link_word_t word);
    int layer = int'(word.layer);
    if (int'(word.module_id) >= int'(NumModules)) return 1'b0;
    if (link < int'(NumHome)) return layer == link;
    if (!is_disk_link(link)) return layer < int'(NumLayers);
    if (!word.disk || int'(word.zseg) >= int'(NumRSeg)) return 1'b0;
    if (is_home_link(link)) return layer == link - int'(LinkDisk0);
    return layer < int'(NumDisks);
  endfunction

  function src_e source_of(int link);
    if (link == LinkLeft || link == LinkDiskLeft) return SrcLeft;
    if (link == LinkRight || link == LinkDiskRight) return SrcRight;
    return SrcHome;
  endfunction

  function void order_error();
    flags[FlagOrderErr] = 1'b1;
    count(CntOrderErr);
  endfunction

  function wac_hit convert(int link, link_word_t word, bit [63:0] raw);
    wac_hit hit = new();
    int layer = int'(word.layer);
    int module_id = int'(word.module_id);
    int pitch;
    int origin;
    int row_offset;
    int z_lo;

    if (is_disk_link(link)) begin
      pitch = tables.disk_pitch(layer, module_id);
      origin = tables.disk_phi_origin(layer, module_id);
      row_offset = tables.disk_row_offset(layer, module_id);
      if (link == LinkDiskLeft) origin = tables.disk_neighbor_origin(0, layer, module_id);
      if (link == LinkDiskRight) origin = tables.disk_neighbor_origin(1, layer, module_id);
    end else begin
      pitch = tables.pitch(layer, module_id);
      origin = tables.phi_origin(layer, module_id);
      row_offset = tables.row_offset(layer, module_id);
      if (link == LinkLeft) origin = tables.neighbor_origin(0, layer, module_id);
      if (link == LinkRight) origin = tables.neighbor_origin(1, layer, module_id);
    end
    hit.lead = wrap16(origin + (word.row ? row_offset : 0) + ((int'(word.strip) * pitch) >> 8));
    hit.trail = wrap16(hit.lead + (((int'(word.width) + 1) * pitch) >> 8));

    // A disk hit carries the boundary numbers b and b + 1 as its z extent.
    if (is_disk_link(link)) begin
      hit.z_lo = min_int(tables.disk_b_origin(layer, module_id) + int'(word.zseg), NumRSeg - 1);
      hit.z_hi = hit.z_lo + 1;
    end else begin
      int seg_len = tables.seg_len(layer, module_id);
      z_lo = tables.z_origin(layer, module_id) + int'(word.zseg) * seg_len;
      hit.z_lo = int'(signed'(z_lo[ZW-1:0]));
      z_lo = hit.z_lo + seg_len;
      hit.z_hi = int'(signed'(z_lo[ZW-1:0]));
    end

    hit.src = source_of(link);
    hit.link = link;
    hit.word = raw;
    hit.layer = layer;
    hit.module_id = module_id;
    hit.zseg = int'(word.zseg);
    hit.row = word.row;
    hit.disk = is_disk_link(link);
    hit.end_minus = is_disk_link(link) && word.end_minus;
    return hit;
  endfunction

  // returns the new pending cluster
  function wac_hit merge_rows(wac_hit pending, wac_hit cluster);
    if (pending != null && could_pair(pending, cluster)) begin
      pending.lead = max_int(pending.lead, cluster.lead);
      pending.trail = min_int(pending.trail, cluster.trail);
      pending.paired = 1'b1;
      emit(pending);
      return null;
    end
    if (pending != null) emit(pending);
    return cluster;
  endfunction

  // ==========================================================================
  // TOLERANCE AND NEIGHBOR OFFSET
  // ==========================================================================
  function void emit(wac_hit hit);
    int offset = 0;

    if (hit.src == SrcLeft) offset = -tables.sector_width();
    if (hit.src == SrcRight) offset = tables.sector_width();
    if (hit.disk) begin
      // the boundary numbers are not widened
      hit.lead = wrap16(hit.lead - tables.disk_tolerance(hit.layer) + offset);
      hit.trail = wrap16(hit.trail + tables.disk_tolerance(hit.layer) + offset);
    end else begin
      int z_value;
      hit.lead = wrap16(hit.lead - tables.tolerance(hit.layer) + offset);
      hit.trail = wrap16(hit.trail + tables.tolerance(hit.layer) + offset);
      z_value = hit.z_lo - tables.z_tolerance(hit.layer);
      hit.z_lo = int'(signed'(z_value[ZW-1:0]));
      z_value = hit.z_hi + tables.z_tolerance(hit.layer);
      hit.z_hi = int'(signed'(z_value[ZW-1:0]));
    end
    take(hit);
  endfunction

  // ==========================================================================
  // STREAM ORDER
  // ==========================================================================
  // What the hit store does with one edge former hit, in the order of its link.
  function void take(wac_hit hit);
    int source = int'(hit.src);

    emitted[hit.link].push_back(hit.copy());
    if (hit.disk) begin
      take_disk(hit);
      return;
    end

    if (stream[hit.layer][source].size() > 0) begin
      int previous = stream[hit.layer][source][$].lead;
      if ((hit.src == SrcLeft) ? (hit.lead > previous) : (hit.lead < previous)) begin
        order_error();
        return;
      end
    end
    stream[hit.layer][source].push_back(hit);
  endfunction

  // Within a share, a disk's positive end must come before its negative end.
  function void take_disk(wac_hit hit);
    int source = int'(hit.src);
    int side = int'(hit.end_minus);

    if (hit.end_minus) begin
      minus_seen[hit.layer][source] = 1'b1;
    end else if (minus_seen[hit.layer][source]) begin
      order_error();
      return;
    end
    if (disk_stream[hit.layer][side][source].size() > 0) begin
      int previous = disk_stream[hit.layer][side][source][$].lead;
      if ((hit.src == SrcLeft) ? (hit.lead > previous) : (hit.lead < previous)) begin
        order_error();
        return;
      end
    end
    disk_stream[hit.layer][side][source].push_back(hit);
  endfunction

  // ==========================================================================
  // HIT STORE AND BIN INDEX
  // ==========================================================================
  function void build_store();
    for (int layer = 0; layer < NumLayers; layer++) begin
      int num_left = stream[layer][SrcLeft].size();
      int num_home = stream[layer][SrcHome].size();
      int num_right = stream[layer][SrcRight].size();

      run_start[layer] = HomeBase - num_left;
      home_end[layer] = HomeBase + num_home;
      run_stop[layer] = home_end[layer] + num_right;
      for (int addr = 0; addr < RunMax; addr++) store[layer][addr] = null;
      for (int i = 0; i < num_home; i++) store[layer][HomeBase+i] = stream[layer][SrcHome][i];
      for (int j = 0; j < num_left; j++) store[layer][HomeBase-1-j] = stream[layer][SrcLeft][j];
      for (int j = 0; j < num_right; j++) store[layer][home_end[layer]+j] = stream[layer][SrcRight][j];
    end
  endfunction

  function void build_index();
    for (int layer = 0; layer < NumLayers; layer++) begin
      int per_bin[NumBins] = '{default: 0};
      for (int addr = run_start[layer]; addr < run_stop[layer]; addr++)
        per_bin[bin_of(store[layer][addr].lead)]++;
      index[layer][0] = run_start[layer];
      for (int b = 1; b <= NumBins; b++) index[layer][b] = index[layer][b-1] + per_bin[b-1];
    end
  endfunction

  function int disk_store_addr(int side, int run_addr);
    return (side == 1) ? run_addr : int'(MirrorSum) - run_addr;
  endfunction

  // Each end run is laid out like a barrel run, 80 higher in run addresses.
  // The store address of the positive end is mirrored.
  function void build_disk_runs();
    for (int disk = 0; disk < NumDisks; disk++) begin
      for (int side = 0; side < NumEnds; side++) begin
        int num_left = disk_stream[disk][side][SrcLeft].size();
        int num_home = disk_stream[disk][side][SrcHome].size();
        int num_right = disk_stream[disk][side][SrcRight].size();
        int per_bin[NumBins] = '{default: 0};

        disk_start[disk][side] = DiskHomeBase - num_left;
        disk_home_end[disk][side] = DiskHomeBase + num_home;
        disk_stop[disk][side] = disk_home_end[disk][side] + num_right;
        for (int addr = 0; addr < StoreMax; addr++) disk_store[disk][side][addr] = null;
        for (int i = 0; i < num_home; i++)
          disk_store[disk][side][DiskHomeBase+i] = disk_stream[disk][side][SrcHome][i];
        for (int j = 0; j < num_left; j++)
          disk_store[disk][side][DiskHomeBase-1-j] = disk_stream[disk][side][SrcLeft][j];
        for (int j = 0; j < num_right; j++)
          disk_store[disk][side][disk_home_end[disk][side]+j] = disk_stream[disk][side][SrcRight][j];

        for (int addr = disk_start[disk][side]; addr < disk_stop[disk][side]; addr++)
          per_bin[bin_of(disk_store[disk][side][addr].lead)]++;
        disk_index[disk][side][0] = disk_start[disk][side];
        for (int b = 1; b <= NumBins; b++)
          disk_index[disk][side][b] = disk_index[disk][side][b-1] + per_bin[b-1];
      end
    end
  endfunction

  // ==========================================================================
  // SEED PAIRS AND THE CURVATURE BOUND
  // ==========================================================================
  function int inner_layer_of(int pair);
    return (pair == int'(PairP1)) ? 1 : 0;
  endfunction

  function int anchor_layer_of(int pair);
    return (pair == int'(PairP2)) ? 4 : 5;
  endfunction

  function wac_seed try_seed(int pair, int anchor_addr, int inner_addr);
    int inner_layer = inner_layer_of(pair);
    int anchor_layer = anchor_layer_of(pair);
    wac_hit anchor = store[anchor_layer][anchor_addr];
    wac_hit inner = store[inner_layer][inner_addr];
    int lead_trail = anchor.lead - inner.trail;
    int trail_lead = anchor.trail - inner.lead;
    bit [NumGrid-1:0] compatible = '0;
    int lo = -1;
    int hi = -1;
    int span;
    wac_seed seed;

    for (int c = 0; c < NumGrid; c++) begin
      int bound = tables.seed_const(pair, c);
      if (lead_trail <= bound && bound <= trail_lead) begin
        compatible[c] = 1'b1;
        if (lo < 0) lo = c;
        hi = c;
      end
    end
    if (lo < 0) return null;

    seed = new();
    seed.pair = pair;
    seed.inner_layer = inner_layer;
    seed.anchor_layer = anchor_layer;
    seed.inner_addr = inner_addr;
    seed.anchor_addr = anchor_addr;
    span = hi - lo + 1;
    if (span <= NumLanes) begin
      seed.base = min_int(lo, NumGrid - NumLanes);
    end else begin
      seed.base = lo + ((span - NumLanes) >> 1);
      seed.wide = 1'b1;
    end
    for (int k = 0; k < NumLanes; k++) seed.live[k] = compatible[seed.base+k];
    return seed;
  endfunction

  // inner addresses examined for one anchor, [first, last)
  function void examined_range(int pair, wac_hit anchor, output int first, output int last);
    int inner_layer = inner_layer_of(pair);
    int lo = sat16(anchor.lead - tables.seed_window(pair) - tables.max_width(inner_layer));
    int hi = sat16(anchor.trail + tables.seed_window(pair));
    first = index[inner_layer][bin_of(lo)];
    last = index[inner_layer][bin_of(hi)+1];
  endfunction

  // The examined inner hits in address order. A hit that a neighbor seed's
  // side does not hold keeps its place in the chunks but offers no seed.
  function void examined_hits(int pair, int anchor_addr, output int addrs[$]);
    int first;
    int last;
    addrs.delete();
    examined_range(pair, store[anchor_layer_of(pair)][anchor_addr], first, last);
    for (int addr = first; addr < last; addr++) addrs.push_back(addr);
  endfunction

  // ==========================================================================
  // NEIGHBOR HITS
  // ==========================================================================
  function bit in_region(src_e side, int layer, int addr);
    if (side == SrcLeft) return addr >= run_start[layer] && addr < HomeBase;
    if (side == SrcRight) return addr >= home_end[layer] && addr < run_stop[layer];
    return addr >= HomeBase && addr < home_end[layer];
  endfunction

  // The neighbor holds the hits of its own region, and a home hit unless
  // eight home hits of the layer lie nearer its boundary than every cluster
  // word the hit can come from. Edges are compared as plain integers.
  function bit holds(src_e side, int layer, int addr);
    wac_hit hit = store[layer][addr];
    int width = tables.max_width(layer);
    if (hit.src == side) return 1'b1;
    if (hit.src != SrcHome) return 1'b0;
    if (home_end[layer] < HomeBase + 8) return 1'b1;
    if (side == SrcLeft) return store[layer][HomeBase+7].lead >= hit.trail - width;
    return store[layer][home_end[layer]-8].lead <= hit.lead + width;
  endfunction

  // A neighbor holds a home hit for certain when every word of the hit is in
  // its list and it forms the same hit from them. The words lie inside the
  // margin by their leading edges, at most eight words of the share lie as
  // near the boundary as the farthest of them, and the hit stands alone. The
  // first word of a pair lies at most maxw - 2 tol below the pair's trail.
  function bit holds_for_certain(src_e side, int layer, int addr);
    wac_hit hit = store[layer][addr];
    int tol = tables.tolerance(layer);
    int margin = int'(overlap_margin(layer));
    int words = 1 + int'(hit.paired);
    int lowest_lead = hit.paired ? hit.trail + tol - tables.max_width(layer) : hit.lead + tol;
    if (hit.src != SrcHome) return hit.src == side;
    if (!share_clean[layer] || !hit.alone) return 1'b0;
    if (side == SrcLeft)
      return hit.lead + tol < tables.home_lo() + margin && hit.first_word + words <= int'(MaxNbr);
    return lowest_lead >= tables.home_hi() - margin && share[layer].size() - hit.first_word <= int'(MaxNbr);
  endfunction

  // A neighbor may hold a home hit when some word of it can lie inside its margin.
  function bit may_hold(src_e side, int layer, int addr);
    wac_hit hit = store[layer][addr];
    int width = tables.max_width(layer);
    int margin = int'(overlap_margin(layer));
    if (hit.src != SrcHome) return hit.src == side;
    if (side == SrcLeft) return hit.trail - width < tables.home_lo() + margin;
    return hit.lead + width >= tables.home_hi() - margin;
  endfunction

  // A home candidate is copied by a side that holds every hit of its mask for certain.
  function bit [1:0] copied_by(wac_cand cand);
    bit [1:0] copied = '0;
    if (cand.seed.side != SrcHome) return copied;
    for (int side = SrcLeft; side <= SrcRight; side++) begin
      copied[side-1] = 1'b1;
      for (int layer = 0; layer < NumLayers; layer++)
        if (cand.mask[layer] && !holds_for_certain(src_e'(side), layer, cand.addr[layer]))
          copied[side-1] = 1'b0;
    end
    return copied;
  endfunction

  // Behind a list cut in any layer the neighbor can hold an anchor that this
  // sector never received, so a home candidate that it does not copy goes
  // when it may hold N_SHARED of its hits.
  function bit behind_cut(wac_cand cand);
    if (cand.seed.side != SrcHome || tables.n_shared() == 0) return 1'b0;
    for (int side = SrcLeft; side <= SrcRight; side++) begin
      bit list_cut = 1'b0;
      int held = 0;
      for (int layer = 0; layer < NumLayers; layer++) list_cut |= cut[layer][side];
      if (!list_cut || cand.copied[side-1]) continue;
      for (int layer = 0; layer < NumLayers; layer++)
        held += int'(cand.mask[layer] && may_hold(src_e'(side), layer, cand.addr[layer]));
      if (held >= tables.n_shared()) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // SEED ORDER AND BUDGET
  // ==========================================================================
  // Each engine walks the left region from address 7 down, the right region
  // from home_end up and then its home anchors. With the neighbor anchors
  // first, a budget cut never leaves one unexamined while a home anchor of
  // the same engine was examined.
  function void build_items(int engine);
    int pairs[$];
    int walk[$];
    int anchor_layer = (engine == 0) ? 5 : 4;

    if (engine == 0) begin
      if (tables.pair_enabled(int'(PairP0))) pairs.push_back(int'(PairP0));
      if (tables.pair_enabled(int'(PairP1))) pairs.push_back(int'(PairP1));
    end else begin
      if (tables.pair_enabled(int'(PairP2))) pairs.push_back(int'(PairP2));
    end
    if (pairs.size() == 0) return;

    for (int addr = HomeBase - 1; addr >= run_start[anchor_layer]; addr--) walk.push_back(addr);
    for (int addr = home_end[anchor_layer]; addr < run_stop[anchor_layer]; addr++) walk.push_back(addr);
    for (int addr = HomeBase; addr < home_end[anchor_layer]; addr++) walk.push_back(addr);
    walk_length[engine] = walk.size();

    foreach (walk[position]) begin
      int anchor_addr = walk[position];
      src_e side = store[anchor_layer][anchor_addr].src;
      int inner[NumPairs][$];
      int num_items = 1;

      foreach (pairs[i]) begin
        int addrs[$];
        examined_hits(pairs[i], anchor_addr, addrs);
        inner[pairs[i]] = addrs;
        num_items = max_int(num_items, (addrs.size() + 3) / 4);
      end

      for (int j = 0; j < num_items; j++) begin
        wac_seed_item item = new();
        item.anchor_addr = anchor_addr;
        item.anchor_index = position;
        foreach (pairs[i]) begin
          int chunk_end = min_int(4 * j + 4, inner[pairs[i]].size());
          for (int k = 4 * j; k < chunk_end; k++) begin
            wac_seed seed;
            if (side != SrcHome && !holds(side, inner_layer_of(pairs[i]), inner[pairs[i]][k]))
              continue;
            seed = try_seed(pairs[i], anchor_addr, inner[pairs[i]][k]);
            if (seed == null) continue;
            seed.side = side;
            if (has_cot_point(seed)) item.seeds.push_back(seed);
            else item.no_cot++;
          end
        end
        items[engine].push_back(item);
      end
    end
  endfunction

  function void find_seeds();
    int current[2] = '{0, 0};
    int taken[2] = '{0, 0};
    int counted[2] = '{-1, -1};

    build_items(0);
    build_items(1);

    for (int step = 0; step < SeedBudget; step++) begin
      int slot = 0;
      int first = (fixed_priority || step % 2 == 0) ? 0 : 1;

      // Refused pairs count in the first step their item is current, so an
      // item reached only after the last step counts nothing.
      for (int engine = 0; engine < 2; engine++) begin
        if (current[engine] >= items[engine].size() || counted[engine] == current[engine]) continue;
        count(CntSeedNoCot, items[engine][current[engine]].no_cot);
        counted[engine] = current[engine];
      end

      for (int turn = 0; turn < 2; turn++) begin
        int engine = turn ^ first;
        if (current[engine] >= items[engine].size()) continue;
        while (slot < 2 && taken[engine] < items[engine][current[engine]].seeds.size()) begin
          wac_seed seed = items[engine][current[engine]].seeds[taken[engine]];
          seed.step = step;
          seed.slot = slot;
          seeds.push_back(seed);
          if (seed.wide) begin
            flags[FlagSeedWide] = 1'b1;
            count(CntSeedWide);
          end
          taken[engine]++;
          slot++;
        end
      end

      for (int engine = 0; engine < 2; engine++) begin
        if (current[engine] < items[engine].size() &&
            taken[engine] == items[engine][current[engine]].seeds.size()) begin
          current[engine]++;
          taken[engine] = 0;
        end
      end
    end

    // Every anchor from the one in progress to the end of the walk counts as
    // not examined, the one in progress included.
    for (int engine = 0; engine < 2; engine++) begin
      if (current[engine] < items[engine].size()) begin
        anchors_not_examined += walk_length[engine] - items[engine][current[engine]].anchor_index;
        flags[FlagSeedCut] = 1'b1;
      end
    end
    count(CntSeedDrop, anchors_not_examined);
  endfunction

  // ==========================================================================
  // COT(THETA) POINTS AND LANES
  // ==========================================================================
  // z0 interval of the two seed hits at every grid point, inside the
  // luminous window, and the points where it is not empty.
  function bit [NumGrid-1:0] cot_points(wac_seed seed, output int lo[NumGrid], output int hi[NumGrid]);
    wac_hit inner = store[seed.inner_layer][seed.inner_addr];
    wac_hit anchor = store[seed.anchor_layer][seed.anchor_addr];
    bit [NumGrid-1:0] compatible = '0;

    for (int t = 0; t < NumGrid; t++) begin
      int inner_shift = tables.rz_const(seed.inner_layer, t);
      int anchor_shift = tables.rz_const(seed.anchor_layer, t);
      lo[t] = max_int(tables.z0_min(), max_int(inner.z_lo - inner_shift, anchor.z_lo - anchor_shift));
      hi[t] = min_int(tables.z0_max(), min_int(inner.z_hi - inner_shift, anchor.z_hi - anchor_shift));
      compatible[t] = (hi[t] - lo[t] >= 0);
    end
    return compatible;
  endfunction

  function bit has_cot_point(wac_seed seed);
    int lo[NumGrid];
    int hi[NumGrid];
    return cot_points(seed, lo, hi) != '0;
  endfunction

  // The same pick as in r-z, from the two seed hits and the luminous window.
  // Returns 0 when no lane is live, which the tables of the table generator
  // never give for a seed that the seed generator offered.
  function bit pick_cot(wac_seed seed, wac_road road);
    int lo[NumGrid];
    int hi[NumGrid];
    bit [NumGrid-1:0] compatible = cot_points(seed, lo, hi);
    int first = -1;
    int last = -1;
    int span;

    for (int t = 0; t < NumGrid; t++) begin
      if (!compatible[t]) continue;
      if (first < 0) first = t;
      last = t;
    end

    road.cot_base = 0;
    road.cot_live = '0;
    if (first < 0) return 1'b0;
    span = last - first + 1;
    road.cot_base = (span <= NumLanes) ? min_int(first, NumGrid - NumLanes)
                                       : first + ((span - NumLanes) >> 1);
    for (int k = 0; k < NumLanes; k++) begin
      road.cot_lo[k] = lo[road.cot_base+k];
      road.cot_hi[k] = hi[road.cot_base+k];
      road.cot_live[k] = compatible[road.cot_base+k];
    end
    return road.cot_live != '0;
  endfunction

  // ==========================================================================
  // ROAD WINDOWS
  // ==========================================================================
  function void make_road(wac_seed seed, wac_hyp entry, wac_road road);
    for (int layer = 0; layer < NumLayers; layer++) begin
      bit first_lane = 1'b1;

      road.read[layer] = 1'b0;
      road.hit_a[layer] = -1;
      road.hit_b[layer] = -1;
      road.win_lo[layer] = 0;
      road.win_hi[layer] = 0;
      road.zwin_lo[layer] = 0;
      road.zwin_hi[layer] = 0;
      road.first_addr[layer] = 0;
      // The anchor layer is read only when it is layer 5, for its third-hit count.
      if (layer == seed.inner_layer || (layer == seed.anchor_layer && layer != 5)) continue;
      road.read[layer] = 1'b1;

      // phi window
      for (int k = 0; k < NumLanes; k++) begin
        int shift = tables.rphi_const(layer, seed.base + k);
        if (!entry.live[k]) continue;
        if (first_lane || entry.mx[k] + shift < road.win_lo[layer])
          road.win_lo[layer] = entry.mx[k] + shift;
        if (first_lane || entry.mn[k] + shift > road.win_hi[layer])
          road.win_hi[layer] = entry.mn[k] + shift;
        first_lane = 1'b0;
      end

      // z window
      first_lane = 1'b1;
      for (int k = 0; k < NumLanes; k++) begin
        int shift = tables.rz_const(layer, road.cot_base + k);
        if (!road.cot_live[k]) continue;
        if (first_lane || road.cot_lo[k] + shift < road.zwin_lo[layer])
          road.zwin_lo[layer] = road.cot_lo[k] + shift;
        if (first_lane || road.cot_hi[k] + shift > road.zwin_hi[layer])
          road.zwin_hi[layer] = road.cot_hi[k] + shift;
        first_lane = 1'b0;
      end

      // reads
      road.first_addr[layer] = index[layer][bin_of(sat16(road.win_lo[layer] - tables.max_width(layer)))];
      for (int addr = road.first_addr[layer]; addr < road.first_addr[layer] + RoadReads; addr++) begin
        wac_hit hit;
        if (addr >= run_stop[layer]) break;
        hit = store[layer][addr];
        if (!(hit.lead <= road.win_hi[layer] && hit.trail >= road.win_lo[layer])) continue;
        road.overlap[layer].push_back(addr);
        if (!(hit.z_hi >= road.zwin_lo[layer] && hit.z_lo <= road.zwin_hi[layer])) continue;
        road.usable[layer].push_back(addr);
        if (road.usable[layer].size() == 1) road.hit_a[layer] = addr;
        if (road.usable[layer].size() == 2) road.hit_b[layer] = addr;
      end
      if (road.usable[layer].size() > 2) begin
        road.third[layer] = 1'b1;
        flags[FlagThirdHit] = 1'b1;
        count(CntThirdHit);
      end
    end
  endfunction

  // ==========================================================================
  // LAYER STAGES
  // ==========================================================================
  function wac_hyp entry_hyp(wac_seed seed);
    wac_hyp hyp = new();
    wac_hit inner = store[seed.inner_layer][seed.inner_addr];
    wac_hit anchor = store[seed.anchor_layer][seed.anchor_addr];

    for (int k = 0; k < NumLanes; k++) begin
      int grid = seed.base + k;
      hyp.mx[k] = max_int(inner.lead - tables.rphi_const(seed.inner_layer, grid),
                          anchor.lead - tables.rphi_const(seed.anchor_layer, grid));
      hyp.mn[k] = min_int(inner.trail - tables.rphi_const(seed.inner_layer, grid),
                          anchor.trail - tables.rphi_const(seed.anchor_layer, grid));
      hyp.live[k] = (hyp.mn[k] - hyp.mx[k] >= 0);
    end
    for (int layer = 0; layer < NumLayers; layer++) hyp.addr[layer] = 0;
    hyp.mask[seed.inner_layer] = 1'b1;
    hyp.mask[seed.anchor_layer] = 1'b1;
    hyp.addr[seed.inner_layer] = seed.inner_addr;
    hyp.addr[seed.anchor_layer] = seed.anchor_addr;
    hyp.taken_addr = -1;
    return hyp;
  endfunction

  // returns null when no lane stays live
  function wac_hyp take_hit(wac_hyp parent, wac_seed seed, int layer, int addr);
    wac_hyp child = parent.copy();
    wac_hit hit = store[layer][addr];

    for (int k = 0; k < NumLanes; k++) begin
      int shift = tables.rphi_const(layer, seed.base + k);
      child.mx[k] = max_int(parent.mx[k], hit.lead - shift);
      child.mn[k] = min_int(parent.mn[k], hit.trail - shift);
      child.live[k] = parent.live[k] && (child.mn[k] - child.mx[k] >= 0);
    end
    if (child.live == '0) return null;
    child.mask[layer] = 1'b1;
    child.addr[layer] = addr;
    child.taken_addr = addr;
    return child;
  endfunction

  function bit better(wac_hyp a, wac_hyp b);
    int best_a = a.best_lane('1);
    int best_b = b.best_lane('1);
    int width_a = a.mn[best_a] - a.mx[best_a];
    int width_b = b.mn[best_b] - b.mx[best_b];

    if (count_ones(a.mask) != count_ones(b.mask)) return count_ones(a.mask) > count_ones(b.mask);
    if (a.num_live() != b.num_live()) return a.num_live() > b.num_live();
    if (width_a != width_b) return width_a < width_b;
    if (a.taken_addr >= 0 && b.taken_addr >= 0) return a.taken_addr < b.taken_addr;
    return 1'b0;
  endfunction

  // Children that tie on every rank key (two skips from different parents,
  // possible only with NumHyp above 1) keep parent order, then skip, A, B.
  function void rank(ref wac_hyp hyps[$]);
    wac_hyp ranked[$];
    foreach (hyps[i]) begin
      int pos = ranked.size();
      for (int j = 0; j < ranked.size(); j++) begin
        if (better(hyps[i], ranked[j])) begin
          pos = j;
          break;
        end
      end
      ranked.insert(pos, hyps[i]);
    end
    hyps = ranked;
  endfunction

  function wac_cand run_rphi(wac_seed seed);
    wac_hyp hyps[$];
    wac_hyp entry = entry_hyp(seed);
    wac_road road = new();

    // A seed without a cot(theta) lane counts whether or not its r-phi lanes live.
    if (!pick_cot(seed, road)) begin
      count(CntSeedNoCot);
      return null;
    end
    if (entry.live == '0) return null;
    make_road(seed, entry, road);
    seed.road = road;
    hyps.push_back(entry);

    for (int layer = 0; layer < NumLayers; layer++) begin
      wac_hyp children[$];
      if (layer == seed.inner_layer || layer == seed.anchor_layer) continue;

      foreach (hyps[i]) begin
        wac_hyp skip = hyps[i].copy();
        skip.taken_addr = -1;
        children.push_back(skip);
        if (road.hit_a[layer] >= 0) begin
          wac_hyp child = take_hit(hyps[i], seed, layer, road.hit_a[layer]);
          if (child != null) children.push_back(child);
        end
        if (road.hit_b[layer] >= 0) begin
          wac_hyp child = take_hit(hyps[i], seed, layer, road.hit_b[layer]);
          if (child != null) children.push_back(child);
        end
      end

      rank(children);
      if (children.size() > num_hyp) begin
        if (num_hyp > 1) begin
          flags[FlagHypDrop] = 1'b1;
          count(CntHypDrop, children.size() - num_hyp);
        end
        children = children[0:num_hyp-1];
      end
      hyps = children;
    end

    return accept(seed, road, hyps);
  endfunction

  // ==========================================================================
  // ACCEPTANCE
  // ==========================================================================
  function wac_cand accept(wac_seed seed, wac_road road, wac_hyp hyps[$]);
    foreach (hyps[i]) begin
      wac_hyp hyp = hyps[i];
      bit [NumLanes-1:0] qualifying = '0;
      int best;
      wac_cand cand;

      for (int k = 0; k < NumLanes; k++)
        qualifying[k] = hyp.live[k] && count_ones(hyp.mask) >= tables.hits_needed(seed.base + k);
      if (qualifying == '0) continue;

      best = hyp.best_lane(qualifying);
      cand = new();
      cand.seed = seed;
      cand.road = road;
      cand.pair = seed.pair;
      cand.mask = hyp.mask;
      cand.lane = seed.base + best;
      cand.mx = hyp.mx[best];
      cand.mn = hyp.mn[best];
      for (int layer = 0; layer < NumLayers; layer++) begin
        wac_hit hit = store[layer][hyp.addr[layer]];
        cand.addr[layer] = 0;
        cand.centre[layer] = 0;
        cand.z_lo[layer] = 0;
        cand.z_hi[layer] = 0;
        if (!hyp.mask[layer]) continue;
        cand.addr[layer] = hyp.addr[layer];
        cand.centre[layer] = (hit.lead + hit.trail) >> 1;
        cand.z_lo[layer] = hit.z_lo;
        cand.z_hi[layer] = hit.z_hi;
      end
      return cand;
    end
    return null;
  endfunction

  // ==========================================================================
  // REDUNDANCY AND THE CANDIDATE CAP
  // ==========================================================================
  // Redundant candidates and those behind a cut list are removed before the
  // cap, so they take no place among the first 64.
  function void filter_candidates();
    foreach (cands[i]) begin
      if (redundant(cands[i])) continue;
      cands[i].copied = copied_by(cands[i]);
      if (!no_yield && behind_cut(cands[i])) begin
        flags[FlagXsecDrop] = 1'b1;
        count(CntXsecDrop);
        continue;
      end
      if (kept.size() >= MaxCands) begin
        flags[FlagCandCut] = 1'b1;
        count(CntCandDrop);
        continue;
      end
      kept.push_back(cands[i]);
    end
  endfunction

  // A neighbor candidate's home region is the region of its neighbor.
  function bit redundant(wac_cand cand);
    if (!tables.pair_enabled(int'(PairP0))) return 1'b0;
    if (cand.pair == int'(PairP1)) return cand.mask[0];
    if (cand.pair == int'(PairP2)) return cand.mask[5] && in_region(cand.seed.side, 5, cand.addr[5]);
    return 1'b0;
  endfunction

  // ==========================================================================
  // R-Z, DUPLICATE REMOVAL, FIT AND SELECTION
  // ==========================================================================
  function void run_back();
    wac_track tracks[$];

    back = new(tables);
    back.no_yield = no_yield;
    foreach (kept[i]) begin
      wac_track track = new();
      track.from_cand(kept[i]);
      for (int layer = 0; layer < NumLayers; layer++)
        if (track.mask[layer]) track.hit[layer] = store[layer][track.addr[layer]];
      tracks.push_back(track);
    end
    back.run(tracks);
    flags |= back.flags;
    foreach (counts[i]) counts[i] += back.counts[i];
  endfunction

  function int num_tracks();
    return back.reported.size();
  endfunction

  function bit [6*NumClasses-1:0] class_counts();
    return back.class_counts();
  endfunction

  function beat_t track_beat(int position);
    return back.reported[position].beat();
  endfunction

  function void fill_result(wac_result res);
    res.tracks.delete();
    foreach (back.reported[i]) begin
      wac_track track = back.reported[i];
      wac_track_info info = new();
      info.beat = track.beat();
      info.pair = track.pair;
      for (int layer = 0; layer < NumLayers; layer++) begin
        info.has_hit[layer] = track.mask[layer];
        info.hit_word[layer] = '0;
        info.link[layer] = -1;
        if (!track.mask[layer]) continue;
        info.hit_word[layer] = track.hit[layer].word;
        info.link[layer] = track.hit[layer].link;
      end
      res.tracks.push_back(info);
    end
    res.num_seeds = seeds.size();
    res.num_cands = kept.size();
    res.flags = flags;
    res.class_count = back.class_count;
  endfunction
endclass
