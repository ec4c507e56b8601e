// ============================================================================
// BACK-END ARITHMETIC
// ============================================================================
function automatic longint sat_signed(longint value, int bits);
  longint high = (longint'(1) <<< (bits - 1)) - 1;
  longint low = -(longint'(1) <<< (bits - 1));
  if (value > high) return high;
  if (value < low) return low;
  return value;
endfunction

function automatic longint sat16s(longint value);
  return sat_signed(value, 16);
endfunction

function automatic longint sat18s(longint value);
  return sat_signed(value, FitW);
endfunction

// round(x, s) = (x + 2^(s-1)) >>> s, and x itself for s = 0
function automatic longint round_shift(longint value, int shift);
  if (shift == 0) return value;
  return (value + (longint'(1) <<< (shift - 1))) >>> shift;
endfunction

// position of a mask among the masks of at least four layers, -1 below four
function automatic int fit_mask_rank(bit [NumLayers-1:0] mask);
  int rank = 0;
  if (count_ones(mask) < 4) return -1;
  for (int other = 0; other < int'(mask); other++)
    if (count_ones(NumLayers'(other)) >= 4) rank++;
  return rank;
endfunction

function automatic int inner_layer_of_pair(int pair);
  return (pair == int'(PairP1)) ? 1 : 0;
endfunction

function automatic int anchor_layer_of_pair(int pair);
  return (pair == int'(PairP2)) ? 4 : 5;
endfunction

// ============================================================================
// ONE TRACK FROM R-Z TO THE OUTPUT
// ============================================================================
class wac_track;
  int number;  // candidate order within the event
  int pair;
  bit [NumLayers-1:0] mask;  // after r-z
  bit [NumLayers-1:0] rphi_mask;
  int addr[NumLayers];
  wac_hit hit[NumLayers];  // stored hits, null in unit testbenches
  int centre[NumLayers];
  int z_lo[NumLayers];
  int z_hi[NumLayers];
  int lane;  // r-phi grid point c
  int mx;  // phi0_max of the best r-phi lane
  int mn;  // phi0_min
  int cot_lane;  // r-z grid point t
  int z0_max;  // mx of the best r-z lane
  int z0_min;  // mn of the best r-z lane
  int slot;
  int order;  // fit order
  bit late;  // reached duplicate removal at or after S_FIT

  // ownership
  src_e seed_side = SrcHome;  // neighbor whose seed made the candidate, SrcHome for a home one
  bit [1:0] copied;  // [0] the left neighbor holds every hit for certain, [1] the right

  // fit
  int region;
  int entry;  // -1 below four layers
  int u[NumLayers];
  int v[NumLayers];
  int rho;
  int phi0;
  int cot;
  int z0;
  int chi2;

  // selection
  int side;
  int level;  // -1 below the lowest threshold
  int cls;
  int abs_rho;

  function void from_cand(wac_cand cand);
    pair = cand.pair;
    mask = cand.mask;
    rphi_mask = cand.mask;
    lane = cand.lane;
    mx = cand.mx;
    mn = cand.mn;
    seed_side = cand.seed.side;
    copied = cand.copied;
    for (int layer = 0; layer < NumLayers; layer++) begin
      addr[layer] = cand.addr[layer];
      centre[layer] = cand.centre[layer];
      z_lo[layer] = cand.z_lo[layer];
      z_hi[layer] = cand.z_hi[layer];
    end
  endfunction

  function int num_hits();
    return count_ones(mask);
  endfunction

  // floor((phi0_max + phi0_min) / 2)
  function int phi0_est();
    return (mx + mn) >>> 1;
  endfunction

  function int z0_sum();
    return z0_max + z0_min;
  endfunction

  function int z_sum(int layer);
    return z_lo[layer] + z_hi[layer];
  endfunction

  function int width();
    return mn - mx;
  endfunction

  function beat_t beat();
    beat_t value = '0;
    value[127:124] = BeatTrack;
    value[123:106] = rho[FitW-1:0];
    value[105:88] = phi0[FitW-1:0];
    value[87:70] = cot[FitW-1:0];
    value[69:52] = z0[FitW-1:0];
    value[51:36] = chi2[15:0];
    value[35:30] = mask;
    value[29:27] = cls[2:0];
    value[26:22] = lane[4:0];
    value[21:17] = cot_lane[4:0];
    return value;
  endfunction

  function string show();
    return $sformatf("mask %02h lane %0d phi0 [%0d, %0d] cot_lane %0d z0 [%0d, %0d] slot %0d",
                     mask, lane, mx, mn, cot_lane, z0_max, z0_min, slot);
  endfunction
endclass

// ============================================================================
// R-Z, KEPT LIST, FIT AND SELECTION OF ONE EVENT
// ============================================================================
class wac_back;
  wac_tables tables;
  model_flags_t flags;
  longint unsigned counts[NumCounters];
  wac_track slots[MaxTracks];  // kept list, null when free
  wac_track neighbors[$];  // neighbor list
  wac_track fitted[$];  // fit order
  wac_track reported[$];  // output order
  int class_count[NumClasses];
  bit no_yield;

  function new(wac_tables event_tables);
    tables = event_tables;
  endfunction

  function void count(counter_e counter, int amount = 1);
    counts[counter] += longint'(amount);
  endfunction

  // Candidates in candidate order, hits attached. Ends with the tracks in
  // output order.
  function void run(wac_track cands[$]);
    foreach (cands[i]) begin
      cands[i].number = i;
      if (rz(cands[i])) void'(dedupe(cands[i]));
    end
    fit_event();
    select();
  endfunction

  // ==========================================================================
  // R-Z MINMAX
  // ==========================================================================
  // Returns 0 when the candidate is dropped. The seed layers are never
  // dropped, because the lanes are picked from them. The eight lanes can
  // miss every compatible point only with a table whose compatible points
  // are not contiguous.
  function bit rz(wac_track track);
    int inner = inner_layer_of_pair(track.pair);
    int anchor = anchor_layer_of_pair(track.pair);
    int lo[NumGrid];
    int hi[NumGrid];
    bit [NumGrid-1:0] compatible = '0;
    int first = -1;
    int last = -1;
    int span;
    int base;
    int mx[NumLanes];
    int mn[NumLanes];
    bit [NumLanes-1:0] live;
    int best = -1;

    for (int t = 0; t < NumGrid; t++) begin
      lo[t] = max_int(tables.z0_min(), max_int(track.z_lo[inner] - tables.rz_const(inner, t),
                                               track.z_lo[anchor] - tables.rz_const(anchor, t)));
      hi[t] = min_int(tables.z0_max(), min_int(track.z_hi[inner] - tables.rz_const(inner, t),
                                               track.z_hi[anchor] - tables.rz_const(anchor, t)));
      compatible[t] = (hi[t] - lo[t] >= 0);
      if (compatible[t]) begin
        if (first < 0) first = t;
        last = t;
      end
    end
    if (first < 0) begin
      flags[FlagRzDrop] = 1'b1;
      count(CntRzDrop);
      return 1'b0;
    end

    span = last - first + 1;
    base = (span <= NumLanes) ? min_int(first, NumGrid - NumLanes)
                              : first + ((span - NumLanes) >> 1);
    for (int k = 0; k < NumLanes; k++) begin
      mx[k] = lo[base+k];
      mn[k] = hi[base+k];
      live[k] = compatible[base+k];
    end
    if (live == '0) begin
      flags[FlagRzDrop] = 1'b1;
      count(CntRzDrop);
      return 1'b0;
    end

    for (int layer = 0; layer < NumLayers; layer++) begin
      int next_mx[NumLanes];
      int next_mn[NumLanes];
      bit [NumLanes-1:0] next_live;
      if (layer == inner || layer == anchor || !track.mask[layer]) continue;
      for (int k = 0; k < NumLanes; k++) begin
        int shift = tables.rz_const(layer, base + k);
        next_mx[k] = max_int(mx[k], track.z_lo[layer] - shift);
        next_mn[k] = min_int(mn[k], track.z_hi[layer] - shift);
        next_live[k] = live[k] && (next_mn[k] - next_mx[k] >= 0);
      end
      if (next_live == '0) begin
        track.mask[layer] = 1'b0;
        flags[FlagRzDrop] = 1'b1;
        count(CntRzHitDrop);
        continue;
      end
      mx = next_mx;
      mn = next_mn;
      live = next_live;
    end

    if (track.num_hits() < tables.hits_needed(track.lane)) begin
      flags[FlagRzDrop] = 1'b1;
      count(CntRzDrop);
      return 1'b0;
    end

    for (int k = 0; k < NumLanes; k++) begin
      if (!live[k]) continue;
      if (best < 0 || mn[k] - mx[k] > mn[best] - mx[best]) best = k;
    end
    track.cot_lane = base + best;
    track.z0_max = mx[best];
    track.z0_min = mn[best];
    return 1'b1;
  endfunction

  // ==========================================================================
  // DUPLICATE REMOVAL
  // ==========================================================================
  function int shared(wac_track a, wac_track b);
    int same = 0;
    for (int layer = 0; layer < NumLayers; layer++)
      if (a.mask[layer] && b.mask[layer] && a.addr[layer] == b.addr[layer]) same++;
    return same;
  endfunction

  function bit duplicates(wac_track a, wac_track b);
    return tables.n_shared() != 0 && shared(a, b) >= tables.n_shared();
  endfunction

  // The kept track is the earlier one, so it wins a tie on both keys.
  function bit kept_ranks_above(wac_track kept, wac_track cand);
    if (kept.num_hits() != cand.num_hits()) return kept.num_hits() > cand.num_hits();
    return kept.width() <= cand.width();
  endfunction

  // ==========================================================================
  // OWNERSHIP
  // ==========================================================================
  // A home track yields to a neighbor's copy of it when the neighbor is the
  // left one, or when the neighbor does not copy it.
  function bit yields(wac_track home, wac_track copy);
    return !no_yield && duplicates(home, copy) &&
           (copy.seed_side == SrcLeft || !home.copied[int'(copy.seed_side)-1]);
  endfunction

  function void xsec_drop();
    flags[FlagXsecDrop] = 1'b1;
    count(CntXsecDrop);
  endfunction

  // A full list still removes the kept tracks that yield, and later home
  // candidates are not compared with the copy it could not take.
  function void take_neighbor(wac_track copy);
    for (int slot = 0; slot < MaxTracks; slot++) begin
      if (slots[slot] == null || !yields(slots[slot], copy)) continue;
      slots[slot] = null;
      xsec_drop();
    end
    if (neighbors.size() < NbrListMax) neighbors.push_back(copy);
    else xsec_drop();
  endfunction

  function bit yields_to_list(wac_track home);
    foreach (neighbors[i]) if (yields(home, neighbors[i])) return 1'b1;
    return 1'b0;
  endfunction

  // ==========================================================================
  // KEPT LIST
  // ==========================================================================
  // Returns the slot taken, -1 when the candidate is dropped or is a
  // neighbor's. Only a unit testbench marks a candidate late, because the
  // model has no cycles and legal input keeps every candidate ahead of S_FIT
  // at the top level.
  function int dedupe(wac_track cand);
    int rivals[$];

    if (cand.late) begin
      flags[FlagLateCand] = 1'b1;
      count(CntLateCand);
      return -1;
    end

    if (cand.seed_side != SrcHome) begin
      take_neighbor(cand);
      return -1;
    end
    if (yields_to_list(cand)) begin
      xsec_drop();
      return -1;
    end

    for (int slot = 0; slot < MaxTracks; slot++)
      if (slots[slot] != null && duplicates(cand, slots[slot])) rivals.push_back(slot);

    if (rivals.size() > 0) begin
      foreach (rivals[i]) begin
        if (kept_ranks_above(slots[rivals[i]], cand)) begin
          count(CntDupDrop);
          return -1;
        end
      end
      foreach (rivals[i]) slots[rivals[i]] = null;
      count(CntDupDrop, rivals.size());
      cand.slot = rivals[0];
      slots[cand.slot] = cand;
      return cand.slot;
    end

    for (int slot = 0; slot < MaxTracks; slot++) begin
      if (slots[slot] == null) begin
        cand.slot = slot;
        slots[slot] = cand;
        return slot;
      end
    end
    flags[FlagKeptCut] = 1'b1;
    count(CntKeptDrop);
    return -1;
  endfunction

  // ==========================================================================
  // FIT
  // ==========================================================================
  function void fit_event();
    fitted.delete();
    for (int slot = 0; slot < MaxTracks; slot++) begin
      if (slots[slot] == null) continue;
      slots[slot].order = fitted.size();
      fit(slots[slot]);
      fitted.push_back(slots[slot]);
    end
  endfunction

  function void fit(wac_track track);
    int c = track.lane;
    int t = track.cot_lane;
    int phi0_est = track.phi0_est();
    int z0_sum = track.z0_sum();
    longint sum_a = 0;
    longint sum_b = 0;
    longint sum_c = 0;
    longint sum_d = 0;
    longint dphi0;
    longint drho;
    longint dz0;
    longint dcot;
    longint chi2_sum = 0;

    track.region = t >> 3;
    track.entry = -1;
    track.cls = 0;
    for (int layer = 0; layer < NumLayers; layer++) begin
      track.u[layer] = 0;
      track.v[layer] = 0;
      if (!track.mask[layer]) continue;
      track.u[layer] = int'(sat16s(longint'(track.centre[layer] - tables.rphi_const(layer, c)
                                             - phi0_est)));
      track.v[layer] = int'(sat16s(longint'(track.z_sum(layer) - 2 * tables.rz_const(layer, t)
                                             - z0_sum)));
    end

    if (track.num_hits() < 4) begin
      track.rho = tables.rho_grid(c);
      track.phi0 = int'(sat18s(phi0_est));
      track.cot = tables.cot_grid(t);
      track.z0 = int'(sat18s(32 * longint'(z0_sum)));
      track.chi2 = 65535;
      return;
    end

    track.entry = NumFitMasks * track.region + fit_mask_rank(track.mask);
    for (int layer = 0; layer < NumLayers; layer++) begin
      sum_a += longint'(tables.fit_coef(0, track.entry, layer)) * track.u[layer];
      sum_b += longint'(tables.fit_coef(1, track.entry, layer)) * track.u[layer];
      sum_c += longint'(tables.fit_coef(2, track.entry, layer)) * track.v[layer];
      sum_d += longint'(tables.fit_coef(3, track.entry, layer)) * track.v[layer];
    end
    dphi0 = round_shift(sum_a, tables.shift_phi0());
    drho = round_shift(sum_b, tables.shift_rho());
    dz0 = round_shift(sum_c, tables.shift_z0());
    dcot = round_shift(sum_d, tables.shift_cot());

    track.rho = int'(sat18s(tables.rho_grid(c) + drho));
    track.phi0 = int'(sat18s(phi0_est + dphi0));
    track.cot = int'(sat18s(tables.cot_grid(t) + dcot));
    track.z0 = int'(sat18s(32 * longint'(z0_sum) + dz0));

    for (int layer = 0; layer < NumLayers; layer++) begin
      longint e_rphi;
      longint e_rz;
      longint f_rphi;
      longint f_rz;
      if (!track.mask[layer]) continue;
      e_rphi = sat16s(track.u[layer] - sat16s(dphi0)
                      - round_shift(tables.lever_rphi(layer) * sat16s(drho), 16));
      f_rphi = sat16s(round_shift(e_rphi * tables.weight_rphi(track.region, layer), 10));
      e_rz = sat16s(track.v[layer] - round_shift(dz0, 5)
                    - round_shift(tables.lever_rz(layer) * sat16s(dcot), 16));
      f_rz = sat16s(round_shift(e_rz * tables.weight_rz(track.region, layer), 10));
      chi2_sum += f_rphi * f_rphi + f_rz * f_rz;
    end
    chi2_sum = chi2_sum >> 4;
    track.chi2 = (chi2_sum > 65535) ? 65535 : int'(chi2_sum);
  endfunction

  // ==========================================================================
  // SELECTION
  // ==========================================================================
  function void select();
    wac_track members[NumClasses][$];

    reported.delete();
    foreach (class_count[cls]) class_count[cls] = 0;
    foreach (fitted[i]) begin
      wac_track track = fitted[i];
      int pos;
      track.side = (track.rho < 0) ? 0 : 1;
      track.abs_rho = (track.rho < 0) ? -track.rho : track.rho;
      track.level = -1;
      for (int level = 0; level < 4; level++)
        if (track.abs_rho <= tables.pt_limit(track.side, level)) track.level = level;
      if (track.level < 0) begin
        count(CntSelBelow);
        continue;
      end
      track.cls = 4 * track.side + track.level;
      class_count[track.cls]++;

      // fit order is ascending here, so a tie goes behind the earlier track
      pos = members[track.cls].size();
      foreach (members[track.cls][j]) begin
        if (track.abs_rho < members[track.cls][j].abs_rho) begin
          pos = j;
          break;
        end
      end
      members[track.cls].insert(pos, track);
    end

    foreach (members[cls]) begin
      if (members[cls].size() > 8) begin
        flags[FlagSelCut] = 1'b1;
        count(CntSelDrop, members[cls].size() - 8);
      end
    end

    for (int level = 3; level >= 0; level--) begin
      for (int side = 0; side < 2; side++) begin
        int cls = 4 * side + level;
        for (int j = 0; j < members[cls].size() && j < 8; j++) reported.push_back(members[cls][j]);
      end
    end
  endfunction

  function bit [6*NumClasses-1:0] class_counts();
    bit [6*NumClasses-1:0] packed_counts = '0;
    foreach (class_count[cls]) packed_counts[6*cls+:6] = 6'(class_count[cls]);
    return packed_counts;
  endfunction
endclass
