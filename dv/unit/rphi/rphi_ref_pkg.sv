// Reference model of the r-phi pipeline and the hit store it reads, written
// from the algorithm specification with plain integers.
package rphi_ref_pkg;
  import wac_pkg::*;

  // ==========================================================================
  // CONFIGURATION AND STORE
  // ==========================================================================
  params_t params[NumBanksCfg];
  const_t rphi[NumBanksCfg][NumLayers][NumGrid];
  const_t rz[NumBanksCfg][NumLayers][NumGrid];
  const_t seed_tab[NumBanksCfg][NumPairs][NumGrid];  // D[p][c], anchor minus inner lane constant
  hit_t store[NumBufs][NumLayers][RunMax];
  run_t run[NumBufs][NumLayers];

  // What the hit store knows of the words of each home hit and share
  // (algorithm note, "Candidates that a neighbor copies").
  bit paired[NumBufs][NumLayers][RunMax];
  int first_word[NumBufs][NumLayers][RunMax];
  bit alone[NumBufs][NumLayers][RunMax];
  int share_words[NumBufs][NumLayers];
  bit share_clean[NumBufs][NumLayers];  // word leads non-decreasing
  bit [NumLayers-1:0] home_drop[NumBufs];  // home layers that the header shows may have lost a word
  int store_bank[NumBufs];  // bank of the event in each buffer
  int event_bank;  // bank of the next event written

  localparam real RadiusM[NumLayers] = '{0.25, 0.37, 0.50, 0.65, 0.82, 1.00};
  localparam int HomeLo = 19900;
  localparam int HomeHi = 45636;
  localparam real CotMax = 1.2;
  localparam int ZOrigin = -1024;  // lower edge of z segment 0, mm
  localparam int SegLen = 32;
  localparam int ZTol[NumLayers] = '{17, 12, 7, 3, 10, 17};

  // hits of one layer before they are given addresses
  typedef struct {
    int   lead;
    int   trail;
    int   z_lo;
    int   z_hi;
    src_e src;
    bit   paired;
    bit   alone;
  } raw_hit_t;

  raw_hit_t pending[NumLayers][$];
  logic pending_cut_left[NumLayers];
  logic pending_cut_right[NumLayers];
  bit pending_unclean[NumLayers];
  bit pending_drop[NumLayers];

  // ==========================================================================
  // RANDOM NUMBERS
  // ==========================================================================
  int unsigned rng_state = 32'h1234_5678;

  function automatic void rng_seed(string name);
    int unsigned hash;
    hash = 32'h811c_9dc5;
    foreach (name[i]) begin
      hash = (hash ^ int'(name[i])) * 32'h0100_0193;
    end
    rng_state = (hash == 0) ? 32'h1 : hash;
  endfunction

  function automatic int unsigned rng();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int rng_range(int lo, int hi);
    return lo + int'(rng() % 32'(hi - lo + 1));
  endfunction

  // ==========================================================================
  // TABLES
  // ==========================================================================
  function automatic real grid_rho(real grid);
    return 0.1 * (2.0 * grid - 31.0) / 31.0;
  endfunction

  function automatic int track_bend(int layer, real grid);
    return int'($floor($asin(RadiusM[layer] * grid_rho(grid)) * 65536.0 + 0.5));
  endfunction

  function automatic real grid_cot(real grid);
    return CotMax * (2.0 * grid - 31.0) / 31.0;
  endfunction

  function automatic int rz_const(int layer, int grid);
    return int'($floor(1000.0 * RadiusM[layer] * grid_cot(real'(grid)) + 0.5));
  endfunction

  function automatic params_t default_params();
    params_t p;
    p               = '0;
    p.pair_enable   = 3'b111;
    p.win_in        = 7'd80;
    p.nhit_high     = 3'd5;
    p.nhit_low      = 3'd6;
    p.pt_half_width = 5'd8;
    p.n_shared      = 3'd3;
    p.sector_width  = 16'd25736;
    p.home_lo       = phi_t'(HomeLo);
    p.home_hi       = phi_t'(HomeHi);
    p.z0_min        = z_t'(-150);
    p.z0_max        = z_t'(150);
    for (int layer = 0; layer < NumLayers; layer++) begin
      p.tol[layer]       = 12'd90;
      p.ztol[layer]      = ZTolW'(ZTol[layer]);
      p.max_width[layer] = 12'd400;
    end
    return p;
  endfunction

  // ==========================================================================
  // STORE BUILDING
  // ==========================================================================
  function automatic void clear_pending();
    for (int layer = 0; layer < NumLayers; layer++) begin
      pending[layer].delete();
      pending_cut_left[layer]  = 1'b0;
      pending_cut_right[layer] = 1'b0;
      pending_unclean[layer]   = 1'b0;
      pending_drop[layer]      = 1'b0;
    end
  endfunction

  // Gives the home hit of a layer with this lead its words.
  function automatic void set_words(int layer, int lead, bit pair, bit stands_alone);
    foreach (pending[layer][i]) begin
      if (pending[layer][i].lead == lead) begin
        pending[layer][i].paired = pair;
        pending[layer][i].alone  = stands_alone;
      end
    end
  endfunction

  function automatic int clip16(int value);
    return (value < 0) ? 0 : (value > 65535) ? 65535 : value;
  endfunction

  function automatic void add_hit_z(int layer, int lead, int trail, int z_lo, int z_hi,
                                   src_e src = SrcHome);
    raw_hit_t hit;
    hit.lead  = clip16(lead);
    hit.trail = clip16(trail);
    hit.z_lo  = z_lo;
    hit.z_hi   = z_hi;
    hit.src    = src;
    hit.paired = 1'b0;
    hit.alone  = 1'b1;
    pending[layer].push_back(hit);
  endfunction

  // z segment that holds z, widened by the layer's z tolerance
  function automatic void segment_z(int layer, real z, output int z_lo, output int z_hi);
    int segment;
    segment = int'($floor((z - real'(ZOrigin)) / real'(SegLen)));
    z_lo    = ZOrigin + SegLen * segment - ZTol[layer];
    z_hi    = ZOrigin + SegLen * (segment + 1) + ZTol[layer];
  endfunction

  // Without a z, a hit sits on the straight line z = 0, which every
  // directed track follows unless it says otherwise.
  function automatic void add_hit(int layer, int lead, int trail, src_e src = SrcHome);
    int z_lo;
    int z_hi;
    segment_z(layer, 0.0, z_lo, z_hi);
    add_hit_z(layer, lead, trail, z_lo, z_hi, src);
  endfunction

  function automatic void add_noise_hit(int layer, int lead, int trail, src_e src = SrcHome);
    int z_lo;
    int z_hi;
    segment_z(layer, real'(ZOrigin + SegLen * rng_range(0, 63)), z_lo, z_hi);
    add_hit_z(layer, lead, trail, z_lo, z_hi, src);
  endfunction

  // Hit of layer L centred on the track in both views, with its source taken
  // from the home edges.
  function automatic void add_track_hit(int layer, int phi0, real grid, int half_width,
                                        real cot = 0.0, int z0 = 0);
    int   centre;
    int   z_lo;
    int   z_hi;
    src_e src;
    centre = phi0 + track_bend(layer, grid);
    src    = (centre < HomeLo) ? SrcLeft : (centre >= HomeHi) ? SrcRight : SrcHome;
    segment_z(layer, real'(z0) + 1000.0 * RadiusM[layer] * cot, z_lo, z_hi);
    add_hit_z(layer, centre - half_width, centre + half_width, z_lo, z_hi, src);
  endfunction

  function automatic hit_t to_hit(raw_hit_t raw);
    hit_t hit;
    hit       = '0;
    hit.lead  = phi_t'(raw.lead);
    hit.trail = phi_t'(raw.trail);
    hit.z_lo  = z_t'(raw.z_lo);
    hit.z_hi  = z_t'(raw.z_hi);
    hit.src   = raw.src;
    return hit;
  endfunction

  function automatic seed_t make_seed(int seq, int buffer, int bank, pair_e pair, int inner_addr,
                                      int anchor_addr, int base);
    seed_t seed;
    int    inner;
    int    anchor;
    inner            = (pair == PairP1) ? 1 : 0;
    anchor           = (pair == PairP2) ? 4 : 5;
    seed             = '0;
    seed.seq         = seq_t'(seq);
    seed.buffer      = buf_t'(buffer);
    seed.bank        = bank[0];
    seed.pair        = pair;
    seed.inner_addr  = hit_addr_t'(inner_addr);
    seed.anchor_addr = hit_addr_t'(anchor_addr);
    seed.inner       = store[buffer][inner][inner_addr];
    seed.anchor      = store[buffer][anchor][anchor_addr];
    seed.owner       = (anchor_addr < HomeBase) ? SrcLeft
                     : (anchor_addr >= int'(run[buffer][anchor].home_end)) ? SrcRight : SrcHome;
    seed.base        = grid_t'(base);
    seed.live        = 8'hff;
    seed.home_drop   = home_drop[buffer];
    return seed;
  endfunction

  // ==========================================================================
  // REFERENCE MODEL
  // ==========================================================================
  int num_hyp = 2;  // hypotheses kept per stage
  int num_reads = RoadReads;  // hits per road read
  bit z_windows = 1;  // cot(theta) pick and z windows at entry

  typedef struct {
    bit    has_cand;             // a candidate reaches the cap
    cand_t cand;
    bit    xsec_drop;            // dropped because a neighbor's list was cut
    bit    redundant;
    int    shared[2];            // hits of the candidate that each neighbor may hold
    bit    no_cot;               // no live cot(theta) lane, counts in counter 22
    int    cot_base;
    int    cot_points;           // compatible cot(theta) points
    bit    cot_live[NumLanes];
    int    third;                // layers with a third usable hit
    int    drops;                // live children not kept, over all stages
    int    drops_at[NumLayers];
    bit    road[NumLayers];
    int    lookup[NumLayers];
    int    overlap[NumLayers];   // read hits that overlap the window in phi
    int    usable[NumLayers];    // of those, the ones inside the z window
    int    hit_a[NumLayers];
    int    hit_b[NumLayers];
    int    zwin_lo[NumLayers];
    int    zwin_hi[NumLayers];
  } outcome_t;

  typedef struct {
    int mx[NumLanes];
    int mn[NumLanes];
    bit live[NumLanes];
    bit mask[NumLayers];
    int addr[NumLayers];
    int taken;            // address taken at this layer, -1 for a skip
    int parent;           // rank of the parent
  } model_hyp_t;

  function automatic int lane_const(int bank, int layer, int grid);
    return int'(rphi[bank][layer][grid]);
  endfunction

  function automatic int cot_const(int bank, int layer, int grid);
    return int'(rz[bank][layer][grid]);
  endfunction

  function automatic int z_of(z_t value);
    return int'($signed(value));
  endfunction

  function automatic int live_count(model_hyp_t hyp);
    int count;
    count = 0;
    foreach (hyp.live[k]) count += hyp.live[k];
    return count;
  endfunction

  function automatic int hit_count(model_hyp_t hyp);
    int count;
    count = 0;
    foreach (hyp.mask[layer]) count += hyp.mask[layer];
    return count;
  endfunction

  function automatic int best_width(model_hyp_t hyp);
    int best;
    best = -1;
    foreach (hyp.live[k]) begin
      if (hyp.live[k] && (hyp.mn[k] - hyp.mx[k]) > best) best = hyp.mn[k] - hyp.mx[k];
    end
    return best;
  endfunction

  // Child ranking: more hits, more live lanes, narrower best lane, lower
  // address of the hit taken when both took one, better-ranked parent.
  function automatic bit ranks_before(model_hyp_t a, model_hyp_t b);
    if (hit_count(a) != hit_count(b)) return hit_count(a) > hit_count(b);
    if (live_count(a) != live_count(b)) return live_count(a) > live_count(b);
    if (best_width(a) != best_width(b)) return best_width(a) < best_width(b);
    if (a.taken >= 0 && b.taken >= 0 && a.taken != b.taken) return a.taken < b.taken;
    return a.parent < b.parent;
  endfunction

  // The store's view of a certain hold: a hit of that neighbor's region, or
  // a home hit that stands alone in a share whose word leads do not
  // decrease, whose words the neighbor receives by their leading edges and
  // keeps among the eight nearest its boundary. The tables are those of the
  // event's bank. The seed's home_drop is applied on top of it.
  function automatic bit held_for_certain(int buffer, int bank, int layer, int addr, bit right);
    hit_t    hit;
    params_t p;
    int      home_end;
    int      margin;
    int      tol;
    int      first;
    int      last;
    int      low;
    hit      = store[buffer][layer][addr];
    p        = params[store_bank[buffer]];
    home_end = int'(run[buffer][layer].home_end);
    margin   = int'(overlap_margin(layer));
    tol      = int'(p.tol[layer]);
    first    = first_word[buffer][layer][addr];
    last     = first + int'(paired[buffer][layer][addr]);
    if (addr < HomeBase) return !right;
    if (addr >= home_end) return right;
    if (!share_clean[buffer][layer] || !alone[buffer][layer][addr]) return 0;
    if (!right) return int'(hit.lead) + tol < int'(p.home_lo) + margin && last + 1 <= int'(MaxNbr);
    low = paired[buffer][layer][addr] ? int'(hit.trail) + tol - int'(p.max_width[layer])
                                      : int'(hit.lead) + tol;
    return low >= int'(p.home_hi) - margin
        && share_words[buffer][layer] - first <= int'(MaxNbr);
  endfunction

  // The store's bits of a buffer: the first eight home addresses for the
  // left neighbor, the last eight by bank for the right.
  function automatic sure_t sure_bits(int buffer, int layer);
    sure_t sure;
    int    home_end;
    sure     = '0;
    home_end = int'(run[buffer][layer].home_end);
    for (int addr = HomeBase; addr < home_end; addr++) begin
      if (addr < int'(HomeBase + MaxNbr)) sure.left[addr%NumBanks] = held_for_certain(buffer, 0, layer, addr, 0);
      if (addr >= home_end - int'(MaxNbr))
        sure.right[addr%NumBanks] = held_for_certain(buffer, 0, layer, addr, 1);
    end
    return sure;
  endfunction

  // A neighbor may hold a hit of its region, or a home hit with a cluster
  // word, within maxw of the hit, inside its overlap margin.
  function automatic bit may_hold(int buffer, int bank, int layer, int addr, bit right);
    hit_t hit;
    int   home_end;
    int   margin;
    hit      = store[buffer][layer][addr];
    home_end = int'(run[buffer][layer].home_end);
    margin   = int'(overlap_margin(layer));
    if (addr < HomeBase) return !right;
    if (addr >= home_end) return right;
    if (!right) return int'(hit.trail) - int'(params[bank].max_width[layer])
        < int'(params[bank].home_lo) + margin;
    return int'(hit.lead) + int'(params[bank].max_width[layer]) >= int'(params[bank].home_hi) - margin;
  endfunction

  function automatic int max(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int min(int a, int b);
    return (a < b) ? a : b;
  endfunction

  // ==========================================================================
  // LONG FUNCTIONS
  // ==========================================================================
  // Package functions are inlined at every call, with their loops unrolled
  // there, so the long ones are static methods of a class, compiled once.
  class ref_model;
    static function automatic void load_tables();
      for (int bank = 0; bank < NumBanksCfg; bank++) begin
        params[bank] = default_params();
        for (int layer = 0; layer < NumLayers; layer++) begin
          for (int grid = 0; grid < NumGrid; grid++) begin
            rphi[bank][layer][grid] = const_t'(track_bend(layer, real'(grid)));
            rz[bank][layer][grid]   = const_t'(rz_const(layer, grid));
          end
        end
        for (int pair = 0; pair < NumPairs; pair++) begin
          int inner;
          int anchor;
          inner  = (pair == int'(PairP1)) ? 1 : 0;
          anchor = (pair == int'(PairP2)) ? 4 : 5;
          for (int grid = 0; grid < NumGrid; grid++)
            seed_tab[bank][pair][grid] = const_t'(track_bend(anchor, real'(grid))
                                                - track_bend(inner, real'(grid)));
        end
      end
    endfunction

    // Lays the pending hits out as the hit store does: home hits sorted by
    // lead from address 8, left hits below, right hits after the home hits.
    // Overlap lists keep the eight hits nearest the boundary.
    static function automatic void write_store(int buffer);
      for (int layer = 0; layer < NumLayers; layer++) begin
        raw_hit_t home [$];
        raw_hit_t left [$];
        raw_hit_t right[$];
        int       addr;

        foreach (pending[layer][i]) begin
          case (pending[layer][i].src)
            SrcLeft:  left.push_back(pending[layer][i]);
            SrcRight: right.push_back(pending[layer][i]);
            default:  home.push_back(pending[layer][i]);
          endcase
        end
        home.sort() with (item.lead);
        left.rsort() with (item.lead);
        right.sort() with (item.lead);
        share_clean[buffer][layer] = !pending_unclean[layer];
        home_drop[buffer][layer]   = pending_drop[layer] || home.size() > MaxHome;
        while (home.size() > MaxHome) void'(home.pop_back());
        run[buffer][layer]           = '0;
        run[buffer][layer].cut_left  = pending_cut_left[layer];
        run[buffer][layer].cut_right = pending_cut_right[layer];
        if (left.size() > MaxNbr) begin
          run[buffer][layer].cut_left = 1'b1;
          while (left.size() > MaxNbr) void'(left.pop_back());
        end
        if (right.size() > MaxNbr) begin
          run[buffer][layer].cut_right = 1'b1;
          while (right.size() > MaxNbr) void'(right.pop_back());
        end

        for (int i = 0; i < RunMax; i++) begin
          store[buffer][layer][i] = '0;
        end
        foreach (left[j]) store[buffer][layer][HomeBase-1-j] = to_hit(left[j]);
        share_words[buffer][layer] = 0;
        foreach (home[i]) begin
          store[buffer][layer][HomeBase+i]      = to_hit(home[i]);
          paired[buffer][layer][HomeBase+i]     = home[i].paired;
          alone[buffer][layer][HomeBase+i]      = home[i].alone;
          first_word[buffer][layer][HomeBase+i] = share_words[buffer][layer];
          share_words[buffer][layer] += 1 + int'(home[i].paired);
        end
        store_bank[buffer] = event_bank;
        addr = HomeBase + home.size();
        foreach (right[j]) store[buffer][layer][addr+j] = to_hit(right[j]);
        run[buffer][layer].start    = hit_addr_t'(HomeBase - left.size());
        run[buffer][layer].home_end = hit_addr_t'(addr);
        run[buffer][layer].stop     = hit_addr_t'(addr + right.size());
      end
    endfunction

    // Address of the hit of a layer with this lead, or -1.
    static function automatic int find_hit(int buffer, int layer, int lead);
      for (
          int addr = int'(run[buffer][layer].start); addr < int'(run[buffer][layer].stop); addr++
      ) begin
        if (int'(store[buffer][layer][addr].lead) == lead) return addr;
      end
      return -1;
    endfunction

    // Lane pick in z0 from the seed's two hits and the bank's luminous window,
    // as r-z picks its lanes.
    static function automatic void cot_pick(seed_t seed, output int base, output int points,
                                            output int lo[NumLanes], output int hi[NumLanes],
                                            output bit live[NumLanes]);
      params_t p;
      int      bank;
      int      inner;
      int      anchor;
      int      lo_at[NumGrid];
      int      hi_at[NumGrid];
      bit      compatible[NumGrid];
      int      first;
      int      last;

      bank   = int'(seed.bank);
      p      = params[bank];
      inner  = (seed.pair == PairP1) ? 1 : 0;
      anchor = (seed.pair == PairP2) ? 4 : 5;
      first  = -1;
      last   = -1;
      points = 0;
      for (int t = 0; t < NumGrid; t++) begin
        lo_at[t] = max(z_of(p.z0_min), max(z_of(seed.inner.z_lo) - cot_const(bank, inner, t),
                                           z_of(seed.anchor.z_lo) - cot_const(bank, anchor, t)));
        hi_at[t] = min(z_of(p.z0_max), min(z_of(seed.inner.z_hi) - cot_const(bank, inner, t),
                                           z_of(seed.anchor.z_hi) - cot_const(bank, anchor, t)));
        compatible[t] = hi_at[t] - lo_at[t] >= 0;
        if (compatible[t]) begin
          if (first < 0) first = t;
          last = t;
          points++;
        end
      end

      base = 0;
      if (first >= 0) begin
        base = (last - first + 1 <= NumLanes) ? min(first, NumGrid - NumLanes)
             : first + ((last - first + 1 - NumLanes) >> 1);
      end
      for (int k = 0; k < NumLanes; k++) begin
        lo[k]   = lo_at[base+k];
        hi[k]   = hi_at[base+k];
        live[k] = (first >= 0) && compatible[base+k];
      end
    endfunction

    static function automatic int idx(int buffer, int layer, int bin);
      int count;
      count = 0;
      for (
          int addr = int'(run[buffer][layer].start); addr < int'(run[buffer][layer].stop); addr++
      ) begin
        if ((int'(store[buffer][layer][addr].lead) >> BinShift) < bin) count++;
      end
      return int'(run[buffer][layer].start) + count;
    endfunction

    static function automatic outcome_t model_seed(seed_t seed);
      outcome_t   out;
      model_hyp_t hyp;
      model_hyp_t hyps       [        $];
      params_t    p;
      int         bank;
      int         buffer;
      int         inner;
      int         anchor;
      int         hit_a      [NumLayers];
      int         hit_b      [NumLayers];
      int         win_lo     [NumLayers];
      int         win_hi     [NumLayers];
      int         cot_lo     [NumLanes];
      int         cot_hi     [NumLanes];
      bit         any_live;

      out        = '{default: 0};
      bank       = int'(seed.bank);
      buffer     = int'(seed.buffer);
      p          = params[bank];
      inner      = (seed.pair == PairP1) ? 1 : 0;
      anchor     = (seed.pair == PairP2) ? 4 : 5;
      any_live   = 0;
      foreach (out.hit_a[layer]) begin
        out.hit_a[layer] = -1;
        out.hit_b[layer] = -1;
      end

      // seed lanes
      for (int k = 0; k < NumLanes; k++) begin
        int grid;
        int si;
        int sa;
        grid        = int'(seed.base) + k;
        si          = lane_const(bank, inner, grid);
        sa          = lane_const(bank, anchor, grid);
        hyp.mx[k]   = max(int'(seed.inner.lead) - si, int'(seed.anchor.lead) - sa);
        hyp.mn[k]   = min(int'(seed.inner.trail) - si, int'(seed.anchor.trail) - sa);
        hyp.live[k] = (hyp.mn[k] - hyp.mx[k]) >= 0;
        any_live |= hyp.live[k];
      end

      // cot(theta) lanes
      if (z_windows) begin
        bit any_cot;
        cot_pick(seed, out.cot_base, out.cot_points, cot_lo, cot_hi, out.cot_live);
        any_cot = 0;
        foreach (out.cot_live[k]) any_cot |= out.cot_live[k];
        out.no_cot = !any_cot;
      end
      if (!any_live) return out;

      // road windows, in phi and in z
      for (int layer = 0; layer < NumLayers; layer++) begin
        hit_a[layer] = -1;
        hit_b[layer] = -1;
        // the anchor layer is read only when it is layer 5, for its third hit
        if (layer == inner || (layer == anchor && layer != 5)) continue;

        win_lo[layer] = 1 << 30;
        win_hi[layer] = -(1 << 30);
        for (int k = 0; k < NumLanes; k++) begin
          if (!hyp.live[k]) continue;
          win_lo[layer] =
              min(win_lo[layer], hyp.mx[k] + lane_const(bank, layer, int'(seed.base) + k));
          win_hi[layer] =
              max(win_hi[layer], hyp.mn[k] + lane_const(bank, layer, int'(seed.base) + k));
        end
        out.road[layer]   = 1;
        out.lookup[layer] = clip16(win_lo[layer] - int'(p.max_width[layer]));

        out.zwin_lo[layer] = 1 << 30;
        out.zwin_hi[layer] = -(1 << 30);
        for (int k = 0; k < NumLanes; k++) begin
          if (!out.cot_live[k]) continue;
          out.zwin_lo[layer] = min(out.zwin_lo[layer],
                                   cot_lo[k] + cot_const(bank, layer, out.cot_base + k));
          out.zwin_hi[layer] = max(out.zwin_hi[layer],
                                   cot_hi[k] + cot_const(bank, layer, out.cot_base + k));
        end
      end
      if (out.no_cot) return out;

      // road reads
      for (int layer = 0; layer < NumLayers; layer++) begin
        int first;
        if (!out.road[layer]) continue;
        first = idx(buffer, layer, out.lookup[layer] >> BinShift);
        for (int addr = first; addr < first + num_reads; addr++) begin
          hit_t hit;
          bit   in_z;
          if (addr >= int'(run[buffer][layer].stop)) continue;
          hit = store[buffer][layer][addr];
          if (int'(hit.lead) > win_hi[layer] || int'(hit.trail) < win_lo[layer]) continue;
          out.overlap[layer]++;
          in_z = z_of(hit.z_hi) >= out.zwin_lo[layer] && z_of(hit.z_lo) <= out.zwin_hi[layer];
          if (z_windows && !in_z) continue;
          if (out.usable[layer] == 0) hit_a[layer] = addr;
          if (out.usable[layer] == 1) hit_b[layer] = addr;
          out.usable[layer]++;
        end
        if (out.usable[layer] >= 3) out.third++;
        out.hit_a[layer] = hit_a[layer];
        out.hit_b[layer] = hit_b[layer];
      end

      // layer stages
      foreach (hyp.mask[layer]) begin
        hyp.mask[layer] = (layer == inner) || (layer == anchor);
        hyp.addr[layer] = (layer == inner) ? int'(seed.inner_addr)
                        : (layer == anchor) ? int'(seed.anchor_addr) : 0;
      end
      hyp.taken  = -1;
      hyp.parent = 0;
      hyps.push_back(hyp);

      for (int layer = 0; layer < NumLayers; layer++) begin
        model_hyp_t children[$];
        model_hyp_t ranked  [$];
        int         taken   [2];

        if (layer == inner || layer == anchor) continue;
        taken[0] = hit_a[layer];
        taken[1] = hit_b[layer];
        foreach (hyps[p]) begin
          model_hyp_t skip;
          skip        = hyps[p];
          skip.taken  = -1;
          skip.parent = p;
          children.push_back(skip);
          foreach (taken[h]) begin
            model_hyp_t child;
            hit_t       hit;
            bit         alive;
            if (taken[h] < 0) continue;
            hit   = store[buffer][layer][taken[h]];
            child = hyps[p];
            alive = 0;
            for (int k = 0; k < NumLanes; k++) begin
              int s;
              s             = lane_const(bank, layer, int'(seed.base) + k);
              child.mx[k]   = max(hyps[p].mx[k], int'(hit.lead) - s);
              child.mn[k]   = min(hyps[p].mn[k], int'(hit.trail) - s);
              child.live[k] = hyps[p].live[k] && (child.mn[k] - child.mx[k] >= 0);
              alive |= child.live[k];
            end
            if (!alive) continue;
            child.mask[layer] = 1;
            child.addr[layer] = taken[h];
            child.taken       = taken[h];
            child.parent      = p;
            children.push_back(child);
          end
        end

        // selection sort by the ranking, then the best few are kept
        while (children.size() > 0) begin
          int best;
          best = 0;
          for (int i = 1; i < children.size(); i++) begin
            if (ranks_before(children[i], children[best])) best = i;
          end
          ranked.push_back(children[best]);
          children.delete(best);
        end
        hyps.delete();
        foreach (ranked[i]) begin
          if (i < num_hyp) hyps.push_back(ranked[i]);
        end
        out.drops_at[layer] = ranked.size() - hyps.size();
        out.drops += out.drops_at[layer];
      end

      // acceptance: the first qualifying hypothesis, best first
      begin
        int best_k;
        int half;

        half   = int'(p.pt_half_width);
        best_k = -1;
        foreach (hyps[i]) begin
          int nhits;
          nhits = hit_count(hyps[i]);
          for (int k = 0; k < NumLanes; k++) begin
            int grid;
            int threshold;
            grid = int'(seed.base) + k;
            threshold = (grid >= 16 - half && grid <= 15 + half) ? int'(p.nhit_high) : int'(p.nhit_low);
            if (!hyps[i].live[k] || nhits < threshold) continue;
            if (best_k < 0 || (hyps[i].mn[k] - hyps[i].mx[k]) > (hyps[i].mn[best_k] - hyps[i].mx[best_k]))
              best_k = k;
          end
          if (best_k >= 0) begin
            hyp = hyps[i];
            break;
          end
        end
        if (best_k < 0) return out;

        out.cand        = '0;
        out.cand.seq    = seed.seq;
        out.cand.buffer = seed.buffer;
        out.cand.bank   = seed.bank;
        out.cand.pair   = seed.pair;
        out.cand.owner  = seed.owner;
        for (int layer = 0; layer < NumLayers; layer++) begin
          hit_t hit;
          if (!hyp.mask[layer]) continue;
          hit = (layer == inner) ? seed.inner
              : (layer == anchor) ? seed.anchor : store[buffer][layer][hyp.addr[layer]];
          out.cand.mask[layer] = 1'b1;
          out.cand.addr[layer] = hit_addr_t'(hyp.addr[layer]);
          out.cand.point[layer].centre = phi_t'((int'(hit.lead) + int'(hit.trail)) >> 1);
          out.cand.point[layer].z_lo = hit.z_lo;
          out.cand.point[layer].z_hi = hit.z_hi;
        end
        out.cand.lane     = grid_t'(int'(seed.base) + best_k);
        out.cand.phi0_max = phi0_t'(hyp.mx[best_k]);
        out.cand.phi0_min = phi0_t'(hyp.mn[best_k]);
        out.cand.base     = seed.base;
        for (int k = 0; k < NumLanes; k++) out.cand.live[k] = hyp.live[k];
      end

      // fallback pairs that P0 covers, a P2 candidate by a layer-5 hit of its
      // owner's region
      if (p.pair_enable[0]) begin
        bit own5;
        own5 = hyp.mask[5]
            && ((seed.owner == SrcLeft) ? hyp.addr[5] < HomeBase
              : (seed.owner == SrcRight) ? hyp.addr[5] >= int'(run[buffer][5].home_end)
              : hyp.addr[5] >= HomeBase && hyp.addr[5] < int'(run[buffer][5].home_end));
        if (seed.pair == PairP1 && hyp.mask[0]) begin
          out.redundant = 1;
          return out;
        end
        if (seed.pair == PairP2 && own5) begin
          out.redundant = 1;
          return out;
        end
      end

      // copies in the neighbors, and the drop when a neighbor's list of any
      // layer was cut
      for (int side = 0; side < 2; side++) begin
        bit copied;
        bit cut;
        copied = seed.owner == SrcHome;
        cut    = 0;
        for (int layer = 0; layer < NumLayers; layer++) begin
          cut |= side ? run[buffer][layer].cut_right : run[buffer][layer].cut_left;
          if (!hyp.mask[layer]) continue;
          if (!held_for_certain(buffer, bank, layer, hyp.addr[layer], side[0])) copied = 0;
          if (seed.home_drop[layer] && hyp.addr[layer] >= HomeBase
              && hyp.addr[layer] < int'(run[buffer][layer].home_end))
            copied = 0;
          if (may_hold(buffer, bank, layer, hyp.addr[layer], side[0])) out.shared[side]++;
        end
        out.cand.copied[side] = copied;
        if (seed.owner == SrcHome && cut && !copied && p.n_shared != 0
            && out.shared[side] >= int'(p.n_shared))
          out.xsec_drop = 1;
      end
      if (out.xsec_drop) return out;

      out.has_cand = 1;
      return out;
    endfunction

    // Seed lanes only, for tests that place hits against them.
    static function automatic void seed_bounds(seed_t seed, output int mx[NumLanes],
                                               output int mn[NumLanes]);
      int bank;
      int inner;
      int anchor;
      bank   = int'(seed.bank);
      inner  = (seed.pair == PairP1) ? 1 : 0;
      anchor = (seed.pair == PairP2) ? 4 : 5;
      for (int k = 0; k < NumLanes; k++) begin
        int grid;
        grid = int'(seed.base) + k;
        mx[k] = max(
            int'(seed.inner.lead) - lane_const(
                bank, inner, grid
            ),
            int'(seed.anchor.lead) - lane_const(
                bank, anchor, grid)
        );
        mn[k] = min(
            int'(seed.inner.trail) - lane_const(
                bank, inner, grid
            ),
            int'(seed.anchor.trail) - lane_const(
                bank, anchor, grid)
        );
      end
    endfunction
  endclass

  function automatic void load_tables();
    ref_model::load_tables();
  endfunction

  function automatic void write_store(int buffer);
    ref_model::write_store(buffer);
  endfunction

  function automatic int find_hit(int buffer, int layer, int lead);
    return ref_model::find_hit(buffer, layer, lead);
  endfunction

  function automatic int idx(int buffer, int layer, int bin);
    return ref_model::idx(buffer, layer, bin);
  endfunction

  function automatic outcome_t model_seed(seed_t seed);
    return ref_model::model_seed(seed);
  endfunction

  function automatic void seed_bounds(seed_t seed, output int mx[NumLanes],
                                      output int mn[NumLanes]);
    ref_model::seed_bounds(seed, mx, mn);
  endfunction

endpackage
