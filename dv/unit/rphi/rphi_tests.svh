// ==========================================================================
// HELPERS
// ==========================================================================
typedef struct {
  int  lead [NumLayers];
  real grid;
  real cot;
  int  z0;
} test_track_t;

test_track_t tracks [$];
bit          exact_tracks;  // tracks on grid points, seeded on their own lanes
int          wrap_percent;  // noise hits whose z_hi wraps past 2047

typedef struct {
  int    z_lo;
  int    z_hi;
  bit    usable;
  string what;
} edge_case_t;

typedef enum {
  ProbeEdge,      // the hit's leading edge on the limit of its layer
  ProbeAddress,   // home hits between the hit and the boundary
  ProbeRegion,    // hits of the neighbor's region
  ProbePair,      // a pair, with home hits between it and the boundary
  ProbePairEdge,  // a pair whose trail puts its first word on the right limit
  ProbeAlone,     // a hit that does not stand alone
  ProbeUnclean,   // a hit of a share that is not clean
  ProbeDrop       // a hit of a layer that the seed's home_drop names
} probe_e;

typedef struct {
  bit     right;
  probe_e probe;
  int     layer;
  real    grid;
  int     past;          // units past the edge, or one more home hit in between
  bit     copied;
  string  what;
} copy_case_t;

typedef enum {
  Kept,
  Cut,
  Redundant
} verdict_e;

typedef struct {
  bit       right;
  int       cut_layer;  // layer whose list of that side was cut, -1 for none
  bit       cut_other;  // the other side's list of that layer instead
  int       past;       // the last near hit one unit past the limit
  int       n_shared;
  int       track;      // 0 near hits on the limit, 1 every hit sure, 2 the neighbor's own
  pair_e    pair;
  verdict_e verdict;
  string    what;
} drop_case_t;

// Adds the hits of a track to the pending lists and returns their leads.
function automatic test_track_t track(int phi0, real grid, int half_width, bit [NumLayers-1:0] layers,
                                      real cot = 0.0, int z0 = 0);
  test_track_t t;
  t.grid = grid;
  t.cot  = cot;
  t.z0   = z0;
  for (int layer = 0; layer < NumLayers; layer++) begin
    t.lead[layer] = -1;
    if (layers[layer]) begin
      t.lead[layer] = clip16(phi0 + track_bend(layer, grid) - half_width);
      add_track_hit(layer, phi0, grid, half_width, cot, z0);
    end
  end
  return t;
endfunction

function automatic seed_t track_seed(int seq, int buffer, int bank, pair_e pair, test_track_t t,
                                     int base);
  int inner;
  int anchor;
  int inner_addr;
  int anchor_addr;
  inner       = (pair == PairP1) ? 1 : 0;
  anchor      = (pair == PairP2) ? 4 : 5;
  inner_addr  = find_hit(buffer, inner, t.lead[inner]);
  anchor_addr = find_hit(buffer, anchor, t.lead[anchor]);
  check(inner_addr >= 0 && anchor_addr >= 0, "seed hits are in the store");
  return make_seed(seq, buffer, bank, pair, inner_addr, anchor_addr, base);
endfunction

// Road window of a layer over the seed's live lanes.
function automatic void window_of(seed_t s, int layer, output int lo, output int hi);
  int mx [NumLanes];
  int mn [NumLanes];
  seed_bounds(s, mx, mn);
  lo = 1 << 30;
  hi = -(1 << 30);
  for (int k = 0; k < NumLanes; k++) begin
    if (mn[k] - mx[k] < 0) continue;
    lo = min(lo, mx[k] + lane_const(int'(s.bank), layer, int'(s.base) + k));
    hi = max(hi, mn[k] + lane_const(int'(s.bank), layer, int'(s.base) + k));
  end
endfunction

// z window of a layer over the seed's live cot(theta) lanes, straight from
// the pick: compatible points, eight lanes from the base, union of the lanes.
function automatic void zwindow_of(seed_t s, int layer, output int lo, output int hi);
  int      bank;
  int      inner;
  int      anchor;
  int      first;
  int      last;
  int      base;
  int      lo_at [NumGrid];
  int      hi_at [NumGrid];
  params_t p;

  bank   = int'(s.bank);
  p      = params[bank];
  inner  = (s.pair == PairP1) ? 1 : 0;
  anchor = (s.pair == PairP2) ? 4 : 5;
  first  = -1;
  last   = -1;
  for (int t = 0; t < NumGrid; t++) begin
    lo_at[t] = max(z_of(p.z0_min), max(z_of(s.inner.z_lo) - cot_const(bank, inner, t),
                                       z_of(s.anchor.z_lo) - cot_const(bank, anchor, t)));
    hi_at[t] = min(z_of(p.z0_max), min(z_of(s.inner.z_hi) - cot_const(bank, inner, t),
                                       z_of(s.anchor.z_hi) - cot_const(bank, anchor, t)));
    if (hi_at[t] >= lo_at[t]) begin
      if (first < 0) first = t;
      last = t;
    end
  end
  lo = 1 << 30;
  hi = -(1 << 30);
  if (first < 0) return;
  base = (last - first < 8) ? min(first, 24) : first + ((last - first - 7) >> 1);
  for (int t = base; t < base + 8; t++) begin
    if (hi_at[t] < lo_at[t]) continue;
    lo = min(lo, lo_at[t] + cot_const(bank, layer, t));
    hi = max(hi, hi_at[t] + cot_const(bank, layer, t));
  end
endfunction

// Lets every queued seed finish its road reads before a buffer is rewritten.
task automatic flush_steps();
  while (steps.size() > 0) @(negedge clk);
  repeat (EntryLatency + RoadLatency + 4) @(negedge clk);
endtask

// Lets every queued seed leave the pipeline before a table is rewritten.
task automatic drain();
  while (steps.size() > 0) @(negedge clk);
  repeat (PipeLatency + 8) @(negedge clk);
endtask

function automatic void store_event(int buffer);
  write_store(buffer);
  push_config();
endfunction

// ==========================================================================
// DIRECTED TESTS
// ==========================================================================
// A P2 road in layer 5 fans the lanes out, so an bound can sit exactly on one
// lane's bound while a neighboring lane keeps the child alive.
task automatic test_lane_edge(string name, int offset);
  int       seq;
  int       buffer;
  int       bound;
  int       mx [NumLanes];
  int       mn [NumLanes];
  test_track_t   t;
  seed_t    s;
  outcome_t out;

  begin_test(name);
  params[0].pair_enable = 3'b110;
  seq    = new_seq();
  buffer = seq % NumBufs;

  clear_pending();
  t = track(32768, 20.0, 300, 6'b011111);
  store_event(buffer);
  s = track_seed(seq, buffer, 0, PairP2, t, 16);
  seed_bounds(s, mx, mn);
  bound = mn[4] + lane_const(0, 5, 20) + offset;
  add_hit(5, bound, bound + 60);
  store_event(buffer);

  s   = track_seed(seq, buffer, 0, PairP2, t, 16);
  out = add_one(s);
  check(out.has_cand && out.cand.mask[5], "layer 5 taken");
  check(out.cand.live[4] == (offset == 0), "lane 4 live only on the exact bound");
  check(out.cand.live[5], "lane 5 stays live");
  end_test(name);
endtask

task automatic test_straddle();
  int       seq;
  int       buffer;
  int       lo;
  int       hi;
  test_track_t   t;
  seed_t    s;
  outcome_t out;

  begin_test("straddle");
  seq    = new_seq();
  buffer = seq % NumBufs;
  clear_pending();
  t = track(32768, 20.0, 300, 6'b110111);
  store_event(buffer);
  s = track_seed(seq, buffer, 0, PairP0, t, 16);
  window_of(s, 3, lo, hi);
  add_hit(3, lo - 30, lo + 30);
  store_event(buffer);

  s   = track_seed(seq, buffer, 0, PairP0, t, 16);
  out = add_one(s);
  check(out.has_cand && out.cand.mask[3], "straddling hit taken");
  check(int'(out.cand.addr[3]) == find_hit(buffer, 3, lo - 30), "straddling hit address");
  end_test("straddle");
endtask

// Noise hits that start after the lookup point but end before the window
// take read slots ahead of the true hit, which lands on read 3, 5 to 8 or 9.
task automatic test_eight_read();
  int          noise [6] = '{2, 4, 5, 6, 7, 8};
  int          lo;
  int          hi;
  test_track_t t;
  seed_t       s;
  outcome_t    out;

  begin_test("eight_read");
  foreach (noise[i]) begin
    int seq;
    int buffer;
    int true_addr;
    seq    = new_seq();
    buffer = seq % NumBufs;
    flush_steps();
    clear_pending();
    t = track(32768, 20.0, 300, 6'b111111);
    store_event(buffer);
    s = track_seed(seq, buffer, 0, PairP0, t, 16);
    window_of(s, 3, lo, hi);
    check(lo == t.lead[3], "true hit starts on the window bound");
    for (int n = 0; n < noise[i]; n++) add_hit(3, lo - 395 + 45 * n, lo - 375 + 45 * n);
    store_event(buffer);

    s         = track_seed(seq, buffer, 0, PairP0, t, 16);
    true_addr = find_hit(buffer, 3, t.lead[3]);
    num_reads = NumLanes / 2;
    out       = model_seed(s);
    num_reads = RoadReads;
    check(out.has_cand && (out.cand.mask[3] == (noise[i] < 4)),
          $sformatf("four reads reach the true hit only on read 3 (read %0d)", noise[i] + 1));
    out = add_one(s);
    check(out.has_cand, "candidate found");
    if (noise[i] < RoadReads) begin
      check(out.cand.mask[3] && int'(out.cand.addr[3]) == true_addr,
            $sformatf("true hit on read %0d taken", noise[i] + 1));
    end else begin
      check(!out.cand.mask[3], "true hit beyond eight reads");
    end
  end
  end_test("eight_read");
endtask

task automatic test_two_compatible();
  int       seq;
  int       buffer;
  int       centre [NumLayers];
  test_track_t   t;
  seed_t    s;
  outcome_t out;

  begin_test("two_compatible");
  seq    = new_seq();
  buffer = seq % NumBufs;
  clear_pending();
  t = track(32768, 20.0, 300, 6'b100011);
  for (int layer = 2; layer <= 4; layer++) centre[layer] = 32768 + track_bend(layer, 20.0);

  // layer 2: B keeps three lanes, A one
  add_hit(2, centre[2] - 290, centre[2] - 200);
  add_hit(2, centre[2] - 50, centre[2] + 50);
  // layer 3: identical hits, the lower address wins
  add_hit(3, centre[3] - 50, centre[3] + 50);
  add_hit(3, centre[3] - 50, centre[3] + 50);
  // layer 4: B is narrower
  add_hit(4, centre[4] - 40, centre[4] + 40);
  add_hit(4, centre[4] - 30, centre[4] + 20);
  store_event(buffer);

  s   = track_seed(seq, buffer, 0, PairP0, t, 16);
  out = add_one(s);
  check(out.has_cand && out.cand.mask == 6'b111111, "all layers taken");
  check(int'(out.cand.addr[2]) == find_hit(buffer, 2, centre[2] - 50), "more live lanes win");
  check(int'(out.cand.addr[3]) == find_hit(buffer, 3, centre[3] - 50), "lower address wins");
  check(int'(out.cand.addr[4]) == find_hit(buffer, 4, centre[4] - 30), "narrower interval wins");
  end_test("two_compatible");
endtask

// Hits of a P0 track on grid point 20 with only lane 4 live, placed by their
// offsets from the track in every layer.
function automatic void offset_hit(int layer, int lo, int hi);
  int centre;
  centre = 32768 + track_bend(layer, 20.0);
  add_hit(layer, centre + lo, centre + hi);
endfunction

function automatic void offset_hit_z(int layer, int lo, int hi, int z_lo, int z_hi);
  int centre;
  centre = 32768 + track_bend(layer, 20.0);
  add_hit_z(layer, centre + lo, centre + hi, z_lo, z_hi);
endfunction

function automatic int offset_addr(int buffer, int layer, int lo);
  return find_hit(buffer, layer, 32768 + track_bend(layer, 20.0) + lo);
endfunction

function automatic seed_t offset_seed(int seq, int buffer, int bank = 0);
  return make_seed(seq, buffer, bank, PairP0, offset_addr(buffer, 0, -100),
                   offset_addr(buffer, 5, -100), 16);
endfunction

// A narrow noise hit in layer 1 ranks above the true hit and leaves no lane
// for the true hits of layers 2 to 4, so only the second hypothesis keeps
// the track.
task automatic test_second_hypothesis();
  int       seq;
  int       buffer;
  seed_t    s;
  outcome_t out;

  begin_test("second_hypothesis");
  seq    = new_seq();
  buffer = seq % NumBufs;
  clear_pending();
  offset_hit(0, -100, 100);
  offset_hit(1, -100, 100);
  offset_hit(1, 40, 80);
  for (int layer = 2; layer <= 4; layer++) offset_hit(layer, -20, 20);
  offset_hit(5, -100, 100);
  store_event(buffer);

  s       = offset_seed(seq, buffer);
  num_hyp = 1;
  out     = model_seed(s);
  num_hyp = 2;
  check(!out.has_cand, "one hypothesis loses the track");
  out = add_one(s);
  check(out.has_cand && out.cand.mask == 6'b111111, "second hypothesis keeps the track");
  check(int'(out.cand.addr[1]) == find_hit(buffer, 1, 32768 + track_bend(1, 20.0) - 100),
        "true layer-1 hit");
  check(out.drops == 5, $sformatf("five children dropped (%0d)", out.drops));
  end_test("second_hypothesis");
endtask

// Two hits fit both hypotheses in every layer, so the stages after the first
// keep two of six live children. Both slots carry such seeds in one step.
task automatic test_four_drops();
  int       seq;
  int       buffer;
  seed_t    s;
  outcome_t out;

  begin_test("four_drops");
  seq    = new_seq();
  buffer = seq % NumBufs;
  clear_pending();
  for (int layer = 0; layer < NumLayers; layer++) begin
    offset_hit(layer, -100, 100);
    if (layer != 0) offset_hit(layer, -90, 90);
  end
  store_event(buffer);

  s   = offset_seed(seq, buffer);
  out = add_one(s);
  check(out.drops_at[1] == 1, "one parent in the first stage");
  check(out.drops_at[2] == 4 && out.drops_at[3] == 4 && out.drops_at[4] == 4,
        $sformatf("four dropped per stage (%p)", out.drops_at));
  check(out.has_cand && out.cand.mask == 6'b111111, "track found");
  add_step(2'b11, s, s);
  s.pair = PairP2;
  s.anchor_addr = hit_addr_t'(find_hit(buffer, 4, 32768 + track_bend(4, 20.0) - 100));
  s.anchor = store[buffer][4][s.anchor_addr];
  out = add_one(s);
  check(out.drops == 13 && out.redundant, "P2 seed drops as many and is redundant");
  end_test("four_drops");
endtask

// In layer 4 the skip child of the first hypothesis ties with a hit child of
// the second on hits, lanes and width. The first parent decides, and both
// qualify, so the candidate is the skip child.
task automatic test_skip_tie();
  int       seq;
  int       buffer;
  outcome_t out;

  begin_test("skip_tie");
  seq    = new_seq();
  buffer = seq % NumBufs;
  clear_pending();
  offset_hit(0, -100, 100);
  offset_hit(1, -100, -10);
  offset_hit(1, 10, 100);
  offset_hit(2, -100, -60);
  offset_hit(2, 10, 90);
  offset_hit(3, 40, 60);
  offset_hit(4, -90, -70);
  offset_hit(5, -100, 100);
  store_event(buffer);

  out = add_one(offset_seed(seq, buffer));
  check(out.has_cand && out.cand.mask == 6'b101111, "skip child of the first parent wins");
  check(int'(out.cand.addr[1]) == find_hit(buffer, 1, 32768 + track_bend(1, 20.0) + 10),
        "second layer-1 hit");
  end_test("skip_tie");
endtask

// ==========================================================================
// Z WINDOW AND COT(THETA) PICK
// ==========================================================================
// The seed of the offset hits picks cot(theta) points 15 and 16, which give
// layer 2 the z window [-8, 40]. The noise hits sit at z 400 to 432.

// In layer 2 a narrow noise hit ahead of the true hit would win in phi. In
// layer 4 it would be the third overlapping hit.
task automatic test_z_noise_ahead();
  int       seq;
  int       buffer;
  seed_t    s;
  outcome_t out;

  begin_test("z_noise_ahead");
  seq    = new_seq();
  buffer = seq % NumBufs;
  clear_pending();
  offset_hit(0, -100, 100);
  offset_hit(1, -50, 50);
  offset_hit_z(2, -80, 10, 400, 432);
  offset_hit(2, -50, 50);
  offset_hit(3, -50, 50);
  offset_hit_z(4, -90, -10, 400, 432);
  offset_hit(4, -50, 50);
  offset_hit(4, -40, 60);
  offset_hit(5, -100, 100);
  store_event(buffer);

  s         = offset_seed(seq, buffer);
  z_windows = 0;
  out       = model_seed(s);
  z_windows = 1;
  check(out.has_cand && int'(out.cand.addr[2]) == offset_addr(buffer, 2, -80) && out.third == 1,
        "without z the noise hit takes layer 2 and layer 4 has a third hit");

  out = add_one(s);
  check(out.overlap[2] == 2 && out.usable[2] == 1, "layer-2 noise hit overlaps but is not usable");
  check(out.overlap[4] == 3 && out.usable[4] == 2, "layer-4 noise hit overlaps but is not usable");
  check(out.has_cand && out.cand.mask == 6'b111111, "all layers taken");
  check(int'(out.cand.addr[2]) == offset_addr(buffer, 2, -50), "true layer-2 hit taken");
  check(out.third == 0, "no third hit");
  end_test("z_noise_ahead");
endtask

task automatic test_z_only_hit_fails();
  int       seq;
  int       buffer;
  outcome_t out;

  begin_test("z_only_hit_fails");
  seq    = new_seq();
  buffer = seq % NumBufs;
  clear_pending();
  offset_hit(0, -100, 100);
  offset_hit(1, -50, 50);
  offset_hit_z(2, -50, 50, 400, 432);
  offset_hit(3, -50, 50);
  offset_hit(4, -50, 50);
  offset_hit(5, -100, 100);
  store_event(buffer);

  out = add_one(offset_seed(seq, buffer));
  check(out.overlap[2] == 1 && out.usable[2] == 0, "only layer-2 hit fails z");
  check(out.has_cand && out.cand.mask == 6'b111011, "layer 2 skipped");
  end_test("z_only_hit_fails");
endtask

// A layer-3 hit whose z extent ends exactly on the window edge, or one unit
// short of it.
task automatic test_z_window_edges();
  int          lo;
  int          hi;
  test_track_t t;
  seed_t       s;
  outcome_t    out;
  edge_case_t  cases [4];

  begin_test("z_window_edges");
  for (int i = 0; i < 4; i++) begin
    int seq;
    int buffer;
    int centre;
    seq    = new_seq();
    buffer = seq % NumBufs;
    flush_steps();
    clear_pending();
    t = track(32768, 20.0, 300, 6'b110111);
    store_event(buffer);
    s = track_seed(seq, buffer, 0, PairP0, t, 16);
    zwindow_of(s, 3, lo, hi);
    cases[0] = '{lo - 32, lo, 1, "z_hi on zwin_lo"};
    cases[1] = '{lo - 33, lo - 1, 0, "z_hi one below zwin_lo"};
    cases[2] = '{hi, hi + 32, 1, "z_lo on zwin_hi"};
    cases[3] = '{hi + 1, hi + 33, 0, "z_lo one above zwin_hi"};
    centre = 32768 + track_bend(3, 20.0);
    add_hit_z(3, centre - 300, centre + 300, cases[i].z_lo, cases[i].z_hi);
    store_event(buffer);

    s   = track_seed(seq, buffer, 0, PairP0, t, 16);
    out = add_one(s);
    check(out.zwin_lo[3] == lo && out.zwin_hi[3] == hi,
          $sformatf("layer-3 z window [%0d, %0d], model [%0d, %0d]", lo, hi, out.zwin_lo[3],
                    out.zwin_hi[3]));
    check(out.overlap[3] == 1 && out.usable[3] == cases[i].usable, cases[i].what);
    check(out.has_cand && out.cand.mask[3] == cases[i].usable, {cases[i].what, ", layer 3 taken"});
  end
  end_test("z_window_edges");
endtask

// Seeds without a live cot(theta) lane: an anchor far off in z, a luminous
// window that excludes the track, and two compatible points with none among
// the eight lanes.
task automatic test_cot_none();
  int       seq;
  int       buffer;
  seed_t    good;
  seed_t    far;
  outcome_t out;

  begin_test("cot_none");
  params[1].z0_min = z_t'(100);
  params[1].z0_max = z_t'(150);
  seq    = new_seq();
  buffer = seq % NumBufs;
  clear_pending();
  offset_hit(0, -100, 100);
  for (int layer = 1; layer < 5; layer++) offset_hit(layer, -50, 50);
  offset_hit(5, -100, 100);
  offset_hit_z(5, -99, 100, 883, 949);
  store_event(buffer);

  good = offset_seed(seq, buffer);
  far  = make_seed(seq, buffer, 0, PairP0, offset_addr(buffer, 0, -100),
                   offset_addr(buffer, 5, -99), 16);
  out  = model_seed(far);
  check(out.no_cot && out.cot_points == 0, "far anchor has no compatible point");
  out = model_seed(good);
  check(!out.no_cot && out.has_cand, "near anchor finds the track");
  add_step(2'b11, good, far);
  add_step(2'b11, far, good);

  out = add_one(offset_seed(seq, buffer, 1));
  check(out.no_cot && out.cot_points == 0 && !out.has_cand, "luminous window excludes the track");

  // only points 5 and 26 fit, so the lanes sit at 12 to 19 and none is live
  drain();
  rz[1][0][5]  = -16'sd100;
  rz[1][0][26] = -16'sd100;
  rz[1][5][5]  = -16'sd100;
  rz[1][5][26] = -16'sd100;
  push_config();
  out = add_one(offset_seed(seq, buffer, 1));
  check(out.no_cot && out.cot_points == 2 && out.cot_base == 12 && !out.has_cand,
        "two compatible points outside the lanes");

  // a luminous window of one point still fits, an inverted one never does
  drain();
  params[0].z0_min = z_t'(0);
  params[0].z0_max = z_t'(0);
  push_config();
  out = add_one(offset_seed(seq, buffer));
  check(!out.no_cot && out.cot_points == 1 && out.has_cand && out.cand.mask == 6'b111111,
        "one-point luminous window");
  drain();
  params[0].z0_min = z_t'(1);
  push_config();
  out = add_one(offset_seed(seq, buffer));
  check(out.no_cot && out.cot_points == 0, "inverted luminous window");
  end_test("cot_none");
endtask

// Seed hits with long z extents make cot(theta) points 6 to 25 compatible,
// so the lanes start at 12. Layer 2 at z 240 is usable only from lane 12
// up, layer 3 at z 400 only past lane 19, layer 4 at z -310 below lane 20.
task automatic test_cot_wide();
  int       seq;
  int       buffer;
  outcome_t out;

  begin_test("cot_wide");
  seq    = new_seq();
  buffer = seq % NumBufs;
  clear_pending();
  offset_hit_z(0, -100, 100, -2000, 2000);
  offset_hit(1, -50, 50);
  offset_hit_z(2, -60, 60, 240, 272);
  offset_hit_z(3, -60, 60, 400, 432);
  offset_hit_z(4, -60, 60, -310, -278);
  offset_hit_z(5, -100, 100, -600, 600);
  store_event(buffer);

  out = add_one(offset_seed(seq, buffer));
  check(out.cot_points == 20 && out.cot_base == 12, $sformatf(
        "20 compatible points, base 12 (%0d, %0d)", out.cot_points, out.cot_base));
  check(out.has_cand && out.cand.mask == 6'b110111, "layers 2 and 4 taken, layer 3 not");
  end_test("cot_wide");
endtask

task automatic test_thresholds();
  int     seq;
  int     buffer;
  real    grid [7] = '{20.0, 28.0, 28.0, 23.0, 24.0, 8.0, 7.0};
  bit     full [7] = '{0, 0, 1, 0, 0, 0, 0};
  bit     found [7] = '{1, 0, 1, 1, 0, 1, 0};
  test_track_t t [7];

  begin_test("thresholds");
  seq    = new_seq();
  buffer = seq % NumBufs;
  clear_pending();
  for (int i = 0; i < 7; i++) begin
    t[i] = track(22000 + 3500 * i, grid[i], 40, full[i] ? 6'b111111 : 6'b110111);
  end
  store_event(buffer);

  for (int i = 0; i < 7; i++) begin
    outcome_t out;
    int       base;
    base = int'(grid[i]) - 4;
    base = (base < 0) ? 0 : (base > 24) ? 24 : base;
    out  = add_one(track_seed(seq, buffer, 0, PairP0, t[i], base));
    check(out.has_cand == found[i], $sformatf("class threshold at grid point %0d", int'(grid[i])));
  end
  end_test("thresholds");
endtask

task automatic test_redundancy();
  int       seq [2];
  int       buffer [2];
  test_track_t   t;
  outcome_t out;

  begin_test("redundancy");
  params[1].pair_enable = 3'b110;
  clear_pending();
  t = track(32768, 20.0, 40, 6'b111111);
  for (int bank = 0; bank < 2; bank++) begin
    seq[bank]    = new_seq();
    buffer[bank] = seq[bank] % NumBufs;
    store_event(buffer[bank]);
  end

  out = add_one(track_seed(seq[0], buffer[0], 0, PairP0, t, 16));
  check(out.has_cand, "P0 kept");
  out = add_one(track_seed(seq[0], buffer[0], 0, PairP1, t, 16));
  check(!out.has_cand && out.redundant, "P1 with a layer-0 hit dropped");
  out = add_one(track_seed(seq[0], buffer[0], 0, PairP2, t, 16));
  check(!out.has_cand && out.redundant, "P2 with a home layer-5 hit dropped");
  out = add_one(track_seed(seq[1], buffer[1], 1, PairP1, t, 16));
  check(out.has_cand, "P1 kept without P0");
  out = add_one(track_seed(seq[1], buffer[1], 1, PairP2, t, 16));
  check(out.has_cand, "P2 kept without P0");
  end_test("redundancy");
endtask

// Fallback candidates of neighbor seeds. A P2 candidate is redundant when its
// layer-5 hit lies in its owner's region, and a P1 candidate when it has a
// layer-0 hit, while P0 is enabled. Bank 1 has P0 disabled. A neighbor
// candidate that is kept carries its owner and no copy bit.
task automatic test_redundancy_owner();
  int    phi0     [5] = '{18000, 47500, 18200, 47400, 21600};
  real   grid     [5] = '{16.0, 16.0, 20.0, 11.0, 11.0};
  src_e  owner_p1 [5] = '{SrcLeft, SrcRight, SrcHome, SrcHome, SrcLeft};  // by the layer-5 hit
  src_e  owner_p2 [5] = '{SrcLeft, SrcRight, SrcLeft, SrcRight, SrcHome};  // by the layer-4 hit
  string track_of [5] = '{
    "every hit in the left region",
    "every hit in the right region",
    "layers 0 to 4 in the left region, layer 5 at home",
    "layers 0 to 4 in the right region, layer 5 at home",
    "layers 0 to 4 at home, layer 5 in the left region"
  };

  begin_test("redundancy_owner");
  params[1].pair_enable = 3'b110;
  push_config();
  foreach (phi0[i]) begin
    for (int bank = 0; bank < 2; bank++) begin
      for (int pair_index = int'(PairP1); pair_index <= int'(PairP2); pair_index++) begin
        pair_e       pair;
        int          seq;
        int          buffer;
        bit          redundant;
        src_e        owner;
        test_track_t t;
        outcome_t    out;

        pair   = pair_e'(pair_index);
        seq    = new_seq();
        buffer = seq % NumBufs;
        flush_steps();
        clear_pending();
        t = track(phi0[i], grid[i], 60, 6'b111111);
        store_event(buffer);

        out = add_one(track_seed(seq, buffer, bank, pair, t, int'(grid[i]) - 4));
        redundant = (bank == 0) && ((pair == PairP1) || (i < 2));
        check(out.redundant == redundant && out.has_cand == !redundant && !out.xsec_drop,
              $sformatf("%s, %s in bank %0d: redundant %0d, kept %0d", track_of[i],
                        pair.name(), bank, out.redundant, out.has_cand));
        owner = (pair == PairP2) ? owner_p2[i] : owner_p1[i];
        if (out.has_cand) begin
          check(out.cand.owner == owner && (owner == SrcHome || out.cand.copied == '0),
                $sformatf("%s, %s: owner %0d, copied %b", track_of[i], pair.name(),
                          out.cand.owner, out.cand.copied));
        end
      end
    end
  end
  end_test("redundancy_owner");
endtask

// Home P0 candidates with one hit on an edge of what a neighbor holds for
// certain, the rest well inside it. The edge is the hit's leading edge, plus
// the tolerance, against the overlap margin, or the position of its words
// in the share, moved by home hits placed between the hit and the boundary.
// Tracks with hits in a neighbor's region, and a left neighbor's own
// candidate, complete the cases.
task automatic test_copied_edges();
  copy_case_t cases[$] = '{
    '{0, ProbeEdge, 4, 15.0, 0, 1, "left, layer-4 lead + tol one below home_lo + margin"},
    '{0, ProbeEdge, 4, 15.0, 1, 0, "left, layer-4 lead + tol on home_lo + margin"},
    '{0, ProbeEdge, 5, 17.0, 0, 1, "left, anchor lead + tol one below home_lo + margin"},
    '{0, ProbeEdge, 5, 17.0, 1, 0, "left, anchor lead + tol on home_lo + margin"},
    '{1, ProbeEdge, 4, 16.0, 0, 1, "right, layer-4 lead + tol on home_hi - margin"},
    '{1, ProbeEdge, 4, 16.0, 1, 0, "right, layer-4 lead + tol one below home_hi - margin"},
    '{1, ProbeEdge, 5, 14.0, 0, 1, "right, anchor lead + tol on home_hi - margin"},
    '{1, ProbeEdge, 5, 14.0, 1, 0, "right, anchor lead + tol one below home_hi - margin"},
    '{0, ProbeAddress, 2, 16.0, 0, 1, "left, layer-2 hit on word 7 at run address 15"},
    '{0, ProbeAddress, 2, 16.0, 1, 0, "left, layer-2 hit on word 8 at run address 16"},
    '{0, ProbeAddress, 0, 16.0, 0, 1, "left, inner hit on word 7 at run address 15"},
    '{0, ProbeAddress, 0, 16.0, 1, 0, "left, inner hit on word 8 at run address 16"},
    '{1, ProbeAddress, 3, 16.0, 0, 1, "right, layer-3 hit at home_end - 8, eight words from it"},
    '{1, ProbeAddress, 3, 16.0, 1, 0, "right, layer-3 hit at home_end - 9, nine words from it"},
    '{1, ProbeAddress, 5, 16.0, 0, 1, "right, anchor at home_end - 8"},
    '{1, ProbeAddress, 5, 16.0, 1, 0, "right, anchor at home_end - 9"},
    '{0, ProbeRegion, 1, 20.0, 0, 1, "left, layers 0 and 1 in the left region"},
    '{1, ProbeRegion, 1, 11.0, 0, 1, "right, layers 0 and 1 in the right region"},
    '{0, ProbeRegion, 5, 16.0, 0, 0, "left neighbor's candidate, every hit in its region"},
    '{1, ProbeRegion, 5, 16.0, 0, 0, "right neighbor's candidate, every hit in its region"}
  };
  run_copy_cases("copied_edges", cases);
endtask

// A merged pair: its second word counts towards the left neighbor's eight,
// and the right neighbor receives its first word by a lead of at least
// trail + tol - maxw.
task automatic test_own_pair();
  copy_case_t cases[$] = '{
    '{0, ProbePair, 2, 16.0, 0, 1, "left, layer-2 pair on words 6 and 7"},
    '{0, ProbePair, 2, 16.0, 1, 0, "left, layer-2 pair on words 7 and 8"},
    '{1, ProbePair, 3, 16.0, 0, 1, "right, layer-3 pair with six words above it"},
    '{1, ProbePair, 3, 16.0, 1, 0, "right, layer-3 pair with seven words above it"},
    '{1, ProbePairEdge, 4, 16.0, 0, 1, "right, layer-4 pair, trail + tol - maxw on home_hi - margin"},
    '{1, ProbePairEdge, 4, 16.0, 1, 0, "right, layer-4 pair, trail + tol - maxw one below"},
    '{1, ProbePairEdge, 5, 14.0, 0, 1, "right, anchor pair, trail + tol - maxw on home_hi - margin"},
    '{1, ProbePairEdge, 5, 14.0, 1, 0, "right, anchor pair, trail + tol - maxw one below"}
  };
  run_copy_cases("own_pair", cases);
endtask

// A hit with a tie or a possible partner next to its words reaches r-phi as
// a hit that does not stand alone, whichever of the two it was.
task automatic test_own_not_alone();
  copy_case_t cases[$] = '{
    '{0, ProbeAlone, 2, 16.0, 0, 1, "left, layer-2 hit alone"},
    '{0, ProbeAlone, 2, 16.0, 1, 0, "left, layer-2 hit with a tie or partner"},
    '{1, ProbeAlone, 5, 16.0, 0, 1, "right, anchor alone"},
    '{1, ProbeAlone, 5, 16.0, 1, 0, "right, anchor with a tie or partner"}
  };
  run_copy_cases("own_not_alone", cases);
endtask

task automatic test_own_unclean();
  copy_case_t cases[$] = '{
    '{0, ProbeUnclean, 0, 16.0, 0, 1, "left, inner layer clean"},
    '{0, ProbeUnclean, 0, 16.0, 1, 0, "left, inner layer not clean"},
    '{1, ProbeUnclean, 3, 16.0, 0, 1, "right, layer 3 clean"},
    '{1, ProbeUnclean, 3, 16.0, 1, 0, "right, layer 3 not clean"}
  };
  run_copy_cases("own_unclean", cases);
endtask

// Hits that the store holds for certain, on a layer whose home share the
// event header shows may have lost a word.
task automatic test_own_home_drop();
  copy_case_t cases[$] = '{
    '{0, ProbeDrop, 0, 16.0, 0, 1, "left, inner layer with no drop"},
    '{0, ProbeDrop, 0, 16.0, 1, 0, "left, inner layer in home_drop"},
    '{1, ProbeDrop, 3, 16.0, 0, 1, "right, layer 3 with no drop"},
    '{1, ProbeDrop, 3, 16.0, 1, 0, "right, layer 3 in home_drop"},
    '{1, ProbeDrop, 5, 16.0, 0, 1, "right, anchor layer with no drop"},
    '{1, ProbeDrop, 5, 16.0, 1, 0, "right, anchor layer in home_drop"}
  };
  run_copy_cases("own_home_drop", cases);
endtask

task automatic run_copy_cases(string name, copy_case_t cases[$]);
  begin_test(name);
  foreach (cases[i]) begin
    int          seq;
    int          buffer;
    int          layer;
    int          side;
    int          phi0;
    int          margin;
    int          tol;
    int          width;
    int          addr;
    int          home_end;
    int          fillers;
    bit          pair;
    hit_t        probe;
    test_track_t t;
    outcome_t    out;

    seq    = new_seq();
    buffer = seq % NumBufs;
    layer  = cases[i].layer;
    side   = cases[i].right;
    margin = int'(overlap_margin(layer));
    tol    = int'(params[0].tol[layer]);
    width  = int'(params[0].max_width[layer]);
    pair   = cases[i].probe inside {ProbePair, ProbePairEdge};
    case (cases[i].probe)
      ProbeEdge: begin
        if (cases[i].right) phi0 = HomeHi - margin - tol - cases[i].past + 60;
        else phi0 = HomeLo + margin - tol - 1 + cases[i].past + 60;
        phi0 -= track_bend(layer, cases[i].grid);
      end
      ProbePairEdge: begin
        phi0 = HomeHi - margin - tol + width - cases[i].past - 60;
        phi0 -= track_bend(layer, cases[i].grid);
      end
      ProbeRegion: begin
        if (layer == 5) phi0 = cases[i].right ? 47500 : 18000;
        else phi0 = cases[i].right ? 46400 : 19100;
      end
      default: phi0 = cases[i].right ? 45000 : 20500;
    endcase

    // event
    flush_steps();
    clear_pending();
    t = track(phi0, cases[i].grid, 60, 6'b111111);
    case (cases[i].probe)
      ProbeAddress: fillers = 7 + cases[i].past;
      ProbePair:    fillers = 6 + cases[i].past;
      default:      fillers = 0;
    endcase
    for (int n = 0; n < fillers; n++) begin
      int lead;
      lead = cases[i].right ? HomeHi - 15 - 15 * n : HomeLo + 5 + 15 * n;
      add_hit(layer, lead, lead + 5);
    end
    set_words(layer, t.lead[layer], pair,
              !(cases[i].probe == ProbeAlone && cases[i].past != 0));
    pending_unclean[layer] = cases[i].probe == ProbeUnclean && cases[i].past != 0;
    pending_drop[layer]    = cases[i].probe == ProbeDrop && cases[i].past != 0;
    store_event(buffer);

    out = add_one(track_seed(seq, buffer, 0, PairP0, t, int'(cases[i].grid) - 4));
    check(out.has_cand && out.cand.mask == 6'b111111,
          $sformatf("%s: candidate with every layer (%0d, mask %b)", cases[i].what, out.has_cand,
                    out.cand.mask));
    check(out.cand.copied[side] == cases[i].copied && out.cand.copied[!side] == 1'b0,
          $sformatf("%s: copied %b", cases[i].what, out.cand.copied));

    // the stimulus: the probe on its edge, or at its run address
    addr     = find_hit(buffer, layer, t.lead[layer]);
    probe    = store[buffer][layer][addr];
    home_end = int'(run[buffer][layer].home_end);
    case (cases[i].probe)
      ProbeEdge: begin
        check(cases[i].right ? int'(probe.lead) + tol == HomeHi - margin - cases[i].past
                             : int'(probe.lead) + tol == HomeLo + margin - 1 + cases[i].past,
              $sformatf("%s: hit %0d to %0d", cases[i].what, probe.lead, probe.trail));
      end
      ProbePairEdge: begin
        check(int'(probe.trail) + tol - width == HomeHi - margin - cases[i].past,
              $sformatf("%s: hit %0d to %0d", cases[i].what, probe.lead, probe.trail));
      end
      ProbeAddress, ProbePair: begin
        check(cases[i].right ? addr == home_end - 1 - fillers : addr == HomeBase + fillers,
              $sformatf("%s: hit at address %0d, home_end %0d", cases[i].what, addr, home_end));
      end
      ProbeRegion: begin
        check(cases[i].right ? addr >= home_end : addr < HomeBase,
              $sformatf("%s: layer-%0d hit at address %0d", cases[i].what, layer, addr));
        check((out.cand.owner == SrcHome) == (layer != 5),
              $sformatf("%s: owner %0d", cases[i].what, out.cand.owner));
      end
      ProbeDrop: begin
        check(held_for_certain(buffer, 0, layer, addr, cases[i].right)
              && home_drop[buffer][layer] == (cases[i].past != 0),
              $sformatf("%s: store bit set, home_drop %b", cases[i].what, home_drop[buffer]));
      end
      default: ;
    endcase
    for (int other = 0; other < NumLayers; other++) begin
      int other_addr;
      if (other == layer && cases[i].probe != ProbeRegion) continue;
      other_addr = find_hit(buffer, other, t.lead[other]);
      check(out.cand.owner != SrcHome
            || held_for_certain(buffer, 0, other, other_addr, cases[i].right),
            $sformatf("%s: layer-%0d hit held for certain", cases[i].what, other));
    end
  end
  end_test(name);
endtask

// Home candidates near one boundary whose hits that neighbor may hold number
// N_SHARED or one fewer, the last of them on the limit trail - maxw <
// home_lo + margin or lead + maxw >= home_hi - margin. The drop needs a cut
// list of that side in any layer, a candidate that the neighbor does not
// copy and a nonzero N_SHARED. A P1 candidate with a layer-0 hit is dropped
// as redundant first and sets no flag, and a neighbor's own candidate is
// never dropped.
task automatic test_cut_drop();
  drop_case_t cases[19] = '{
    '{0, 3, 0, 0, 3, 0, PairP0, Cut, "left list of layer 3 cut, three hits near the left"},
    '{0, 3, 0, 1, 3, 0, PairP0, Kept, "left list of layer 3 cut, the third near hit one past"},
    '{0, 5, 0, 0, 3, 0, PairP0, Cut, "left list of layer 5 cut"},
    '{0, 0, 0, 0, 3, 0, PairP0, Cut, "left list of layer 0 cut"},
    '{0, -1, 0, 0, 3, 0, PairP0, Kept, "no list cut"},
    '{0, 3, 1, 0, 3, 0, PairP0, Kept, "the right list of layer 3 cut instead"},
    '{0, 3, 0, 0, 0, 0, PairP0, Kept, "N_SHARED 0"},
    '{0, 3, 0, 1, 2, 0, PairP0, Cut, "N_SHARED 2, two near hits"},
    '{0, 3, 0, 0, 4, 0, PairP0, Kept, "N_SHARED 4, three near hits"},
    '{0, 3, 0, 0, 7, 1, PairP0, Kept, "N_SHARED 7, every hit near and held"},
    '{0, 3, 0, 0, 3, 1, PairP0, Kept, "copied by the left neighbor"},
    '{0, 3, 0, 0, 3, 0, PairP1, Redundant, "P1 with its layer-0 hit"},
    '{0, 3, 0, 0, 3, 2, PairP0, Kept, "left neighbor's candidate"},
    '{1, 2, 0, 0, 3, 0, PairP0, Cut, "right list of layer 2 cut, three hits near the right"},
    '{1, 2, 0, 1, 3, 0, PairP0, Kept, "right list of layer 2 cut, the third near hit one past"},
    '{1, -1, 0, 0, 3, 0, PairP0, Kept, "no list cut, near the right"},
    '{1, 2, 1, 0, 3, 0, PairP0, Kept, "the left list of layer 2 cut instead"},
    '{1, 2, 0, 0, 3, 1, PairP0, Kept, "copied by the right neighbor"},
    '{1, 2, 0, 0, 3, 2, PairP0, Kept, "right neighbor's candidate"}
  };

  begin_test("cut_drop");
  foreach (cases[i]) begin
    int          seq;
    int          buffer;
    int          side;
    int          phi0;
    int          width;
    int          near;
    real         grid;
    test_track_t t;
    outcome_t    out;

    seq    = new_seq();
    buffer = seq % NumBufs;
    side   = cases[i].right;
    width  = int'(params[0].max_width[2]);
    case (cases[i].track)
      0: begin
        grid = cases[i].right ? 7.0 : 24.0;
        if (cases[i].right) phi0 = HomeHi - int'(overlap_margin(2)) - width - cases[i].past + 60;
        else phi0 = HomeLo + int'(overlap_margin(2)) + width - 1 + cases[i].past - 60;
        phi0 -= track_bend(2, grid);
      end
      1: begin
        grid = 16.0;
        phi0 = cases[i].right ? 45000 : 20500;
      end
      default: begin
        grid = 16.0;
        phi0 = cases[i].right ? 47500 : 18000;
      end
    endcase

    // event, after the last seed has left with its bank's N_SHARED
    drain();
    params[0].n_shared = 3'(cases[i].n_shared);
    push_config();
    clear_pending();
    t = track(phi0, grid, 60, 6'b111111);
    if (cases[i].cut_layer >= 0) begin
      if (cases[i].right != cases[i].cut_other) pending_cut_right[cases[i].cut_layer] = 1'b1;
      else pending_cut_left[cases[i].cut_layer] = 1'b1;
    end
    store_event(buffer);

    out = add_one(track_seed(seq, buffer, 0, cases[i].pair, t, int'(grid) - 4));
    check(out.has_cand == (cases[i].verdict == Kept) && out.xsec_drop == (cases[i].verdict == Cut)
          && out.redundant == (cases[i].verdict == Redundant),
          $sformatf("%s: kept %0d, cut %0d, redundant %0d", cases[i].what, out.has_cand,
                    out.xsec_drop, out.redundant));

    // the stimulus: the near hits, the last on its limit
    near = (cases[i].track == 0) ? 3 - cases[i].past : 6;
    if (cases[i].pair == PairP0) begin
      check(out.shared[side] == near && out.shared[!side] == 0,
            $sformatf("%s: %0d and %0d near hits", cases[i].what, out.shared[0], out.shared[1]));
    end
    if (cases[i].track == 0) begin
      hit_t hit;
      hit = store[buffer][2][find_hit(buffer, 2, t.lead[2])];
      check(cases[i].right ? int'(hit.lead) + width == HomeHi - int'(overlap_margin(2)) - cases[i].past
                           : int'(hit.trail) - width == HomeLo + int'(overlap_margin(2)) - 1 + cases[i].past,
            $sformatf("%s: layer-2 hit %0d to %0d", cases[i].what, hit.lead, hit.trail));
    end
  end
  end_test("cut_drop");
endtask

// Windows at the ends of the phi range, where the lookup point saturates.
task automatic test_lookup_saturation();
  int       seq;
  int       buffer;
  int       centre;
  int       lead [NumLayers];
  outcome_t out;

  begin_test("lookup_saturation");
  params[0].max_width[5] = 12'd100;
  seq    = new_seq();
  buffer = seq % NumBufs;
  clear_pending();
  for (int layer = 0; layer < NumLayers; layer++) begin
    centre      = 150 + track_bend(layer, 16.0);
    lead[layer] = centre - 100;
    add_hit(layer, centre - 100, centre + 100);
  end
  for (int layer = 0; layer < 5; layer++) begin
    centre = 60000 + track_bend(layer, 31.0);
    add_hit(layer, centre - 100, centre + 100);
  end
  store_event(buffer);

  out = add_one(make_seed(seq, buffer, 0, PairP0, find_hit(buffer, 0, lead[0]),
                          find_hit(buffer, 5, lead[5]), 12));
  check(out.has_cand && out.lookup[1] == 0, "low end lookup at zero");
  out = add_one(make_seed(seq, buffer, 0, PairP2, int'(run[buffer][0].stop) - 1,
                          int'(run[buffer][4].stop) - 1, 24));
  check(out.road[5] && out.lookup[5] == 65535, "high end lookup at the top");
  end_test("lookup_saturation");
endtask

task automatic test_cand_cap();
  int     seq;
  int     buffer;
  test_track_t t;
  seed_t  s;

  begin_test("cand_cap");
  seq    = new_seq();
  buffer = seq % NumBufs;
  clear_pending();
  t = track(32768, 20.0, 40, 6'b111111);
  store_event(buffer);
  s = track_seed(seq, buffer, 0, PairP0, t, 16);
  for (int step = 0; step < 40; step++) add_step(2'b11, s, s);

  seq = new_seq();
  s.seq = seq_t'(seq);
  for (int step = 0; step < 5; step++) add_step(2'b11, s, s);
  check(expected.size() == MaxCands + 10, "first 64 of each event kept");
  end_test("cand_cap");
endtask

// ==========================================================================
// RANDOM EVENTS
// ==========================================================================
// Tracks run on random straight lines in z. Near noise sits on a track hit
// in phi, half of it with a random z, so that it overlaps roads without
// fitting them, and half with the track's own z segment.
function automatic void random_event(int buffer, int num_tracks, int noise, int near_percent,
                                     int edge_percent, int cut_percent);
  clear_pending();
  tracks.delete();
  for (int i = 0; i < num_tracks; i++) begin
    int                 phi0;
    real                grid;
    real                cot;
    int                 z0;
    bit [NumLayers-1:0] layers;
    grid = exact_tracks ? real'(rng_range(0, 31)) : real'(rng_range(0, 3100)) / 100.0;
    cot  = grid_cot(real'(rng_range(0, 3100)) / 100.0);
    z0   = rng_range(-120, 120);
    if (rng_range(0, 99) < edge_percent) begin
      phi0 = (rng_range(0, 1) == 1) ? HomeLo + rng_range(-3000, 3000) : HomeHi + rng_range(-3000, 3000);
    end else begin
      phi0 = rng_range(HomeLo + 1500, HomeHi - 1500);
    end
    for (int layer = 0; layer < NumLayers; layer++) layers[layer] = exact_tracks || rng_range(0, 99) < 93;
    tracks.push_back(track(phi0, grid, exact_tracks ? rng_range(100, 200) : rng_range(20, 160),
                           layers, cot, z0));
  end
  for (int layer = 0; layer < NumLayers; layer++) begin
    for (int n = 0; n < noise; n++) begin
      int   centre;
      int   half_width;
      int   z_lo;
      int   z_hi;
      bit   fixed_z;
      src_e src;
      centre     = rng_range(HomeLo - 2500, HomeHi + 2500);
      half_width = rng_range(10, 140);
      fixed_z    = 0;
      if (tracks.size() > 0 && rng_range(0, 99) < near_percent) begin
        test_track_t t;
        t = tracks[rng_range(0, tracks.size() - 1)];
        if (t.lead[layer] >= 0) begin
          centre  = t.lead[layer] + rng_range(-150, 300);
          fixed_z = rng_range(0, 1);
          segment_z(layer, real'(t.z0) + 1000.0 * RadiusM[layer] * t.cot, z_lo, z_hi);
        end
      end
      src = (centre < HomeLo) ? SrcLeft : (centre >= HomeHi) ? SrcRight : SrcHome;
      if (!fixed_z && rng_range(0, 99) < wrap_percent) begin
        fixed_z = 1;
        z_lo    = rng_range(1990, 2047);
        z_hi    = z_lo + SegLen + 2 * ZTol[layer];
      end
      if (fixed_z) add_hit_z(layer, centre - half_width, centre + half_width, z_lo, z_hi, src);
      else add_noise_hit(layer, centre - half_width, centre + half_width, src);
    end
    pending_cut_left[layer]  = rng_range(0, 99) < cut_percent;
    pending_cut_right[layer] = rng_range(0, 99) < cut_percent;
    pending_unclean[layer]   = rng_range(0, 99) < 10;
    pending_drop[layer]      = rng_range(0, 99) < 5;
    foreach (pending[layer][i]) begin
      pending[layer][i].paired = rng_range(0, 99) < 30;
      pending[layer][i].alone  = rng_range(0, 99) < 80;
    end
  end
  store_event(buffer);
endfunction

function automatic bit random_seed(int seq, int buffer, int bank, output seed_t s);
  pair_e pair;
  int    inner;
  int    anchor;
  int    inner_addr;
  int    anchor_addr;
  int    base;

  do begin
    pair = pair_e'(rng_range(0, 2));
  end while (!params[bank].pair_enable[pair] && params[bank].pair_enable != '0);
  inner       = (pair == PairP1) ? 1 : 0;
  anchor      = (pair == PairP2) ? 4 : 5;
  inner_addr  = -1;
  anchor_addr = -1;
  base        = rng_range(0, 24);

  if (tracks.size() > 0 && rng_range(0, 99) < (exact_tracks ? 95 : 75)) begin
    test_track_t t;
    t           = tracks[rng_range(0, tracks.size() - 1)];
    inner_addr  = find_hit(buffer, inner, t.lead[inner]);
    anchor_addr = find_hit(buffer, anchor, t.lead[anchor]);
    base        = int'(t.grid + 0.5) - 4 + (exact_tracks ? 0 : rng_range(-1, 1));
    base        = (base < 0) ? 0 : (base > 24) ? 24 : base;
  end
  // One seed in five that is not on a track anchors on any hit of the run,
  // a neighbor's as well, and the others on a home hit.
  if (inner_addr < 0 || anchor_addr < 0) begin
    if (run[buffer][anchor].stop == run[buffer][anchor].start) return 0;
    if (run[buffer][inner].stop == run[buffer][inner].start) return 0;
    inner_addr = rng_range(int'(run[buffer][inner].start), int'(run[buffer][inner].stop) - 1);
    if (run[buffer][anchor].home_end > hit_addr_t'(HomeBase) && rng_range(0, 99) >= 20)
      anchor_addr = rng_range(HomeBase, int'(run[buffer][anchor].home_end) - 1);
    else anchor_addr = rng_range(int'(run[buffer][anchor].start), int'(run[buffer][anchor].stop) - 1);
  end
  s = make_seed(seq, buffer, bank, pair, inner_addr, anchor_addr, base);
  return 1;
endfunction

// Queues up to 64 steps of seeds of one event, never more than 128 seeds.
function automatic void random_steps(int seq, int buffer, int bank, int num_steps, int fill_percent);
  for (int step = 0; step < num_steps; step++) begin
    seed_t      s [2];
    logic [1:0] valid;
    valid = '0;
    s[0]  = '0;
    s[1]  = '0;
    if (rng_range(0, 99) < fill_percent) begin
      valid[0] = random_seed(seq, buffer, bank, s[0]);
      if (valid[0] && rng_range(0, 99) < fill_percent) valid[1] = random_seed(seq, buffer, bank, s[1]);
    end
    add_step(valid, s[0], s[1]);
  end
endfunction

function automatic params_t random_params();
  params_t p;
  p               = default_params();
  p.pair_enable   = 3'(rng_range(1, 7));
  p.nhit_high     = 3'(rng_range(3, 6));
  p.nhit_low      = 3'(rng_range(4, 7));
  p.pt_half_width = 5'(rng_range(0, 17));
  p.home_lo       = phi_t'(HomeLo + rng_range(-400, 400));
  p.home_hi       = phi_t'(HomeHi + rng_range(-400, 400));
  p.z0_min        = z_t'(rng_range(-300, 20));
  p.z0_max        = z_t'(rng_range(-20, 300));
  for (int layer = 0; layer < NumLayers; layer++) p.max_width[layer] = 12'(rng_range(40, 1200));
  return p;
endfunction

// Moves every r-z lane constant of bank 1 by a few mm, so that compatible
// points can have gaps, and sets a few to extreme values that exercise the
// widths of the pick and the windows.
function automatic void shuffle_rz_bank1();
  for (int layer = 0; layer < NumLayers; layer++) begin
    for (int grid = 0; grid < NumGrid; grid++) begin
      if (rng_range(0, 99) < 4) begin
        rz[1][layer][grid] = const_t'(rng_range(-32768, 32767));
      end else begin
        rz[1][layer][grid] = const_t'(rz_const(layer, grid) + rng_range(-40, 40));
      end
    end
  end
endfunction

task automatic test_random(string name, int num_events, int num_tracks, int noise,
                           int near_percent, int edge_percent, int cut_percent, int fill_percent,
                           int ready, bit shuffle_params, bit shuffle_rz);
  begin_test(name);
  ready_percent = ready;
  if (shuffle_params) begin
    params[0] = random_params();
    params[1] = random_params();
  end
  if (shuffle_rz) shuffle_rz_bank1();
  wrap_percent = shuffle_rz ? 10 : 0;
  push_config();
  for (int event_index = 0; event_index < num_events; event_index++) begin
    int seq;
    int buffer;
    int bank;
    seq    = new_seq();
    buffer = seq % NumBufs;
    bank   = rng_range(0, 1);
    flush_steps();
    event_bank = bank;
    random_event(buffer, num_tracks, noise, near_percent, edge_percent, cut_percent);
    random_steps(seq, buffer, bank, rng_range(8, 64), fill_percent);
    idle(rng_range(0, 20));
  end
  wrap_percent = 0;
  event_bank   = 0;
  end_test(name);
endtask

// Two events of 64 full steps each, one right after the other, with most
// seeds on real tracks and a slow reader, so that the cap acts on both events
// and the FIFO fills.
task automatic test_back_to_back();
  int seq [2];
  int buffer [2];

  begin_test("back_to_back");
  ready_percent = 25;
  exact_tracks  = 1'b1;
  params[0].pair_enable = 3'b001;
  push_config();
  for (int event_index = 0; event_index < 2; event_index++) begin
    seq[event_index]    = new_seq();
    buffer[event_index] = seq[event_index] % NumBufs;
    random_event(buffer[event_index], 10, 12, 0, 0, 0);
    random_steps(seq[event_index], buffer[event_index], 0, SeedBudget, 100);
  end
  exact_tracks = 1'b0;
  check(expected.size() == 2 * MaxCands, $sformatf("both events reach the cap (%0d)", expected.size()));
  end_test("back_to_back");
endtask

// ==========================================================================
// TEST LIST
// ==========================================================================
task automatic run_tests(string only);
  if (only == "" || only == "edge_equal") test_lane_edge("edge_equal", 0);
  if (only == "" || only == "edge_outside") test_lane_edge("edge_outside", 1);
  if (only == "" || only == "straddle") test_straddle();
  if (only == "" || only == "eight_read") test_eight_read();
  if (only == "" || only == "two_compatible") test_two_compatible();
  if (only == "" || only == "second_hypothesis") test_second_hypothesis();
  if (only == "" || only == "four_drops") test_four_drops();
  if (only == "" || only == "skip_tie") test_skip_tie();
  if (only == "" || only == "z_noise_ahead") test_z_noise_ahead();
  if (only == "" || only == "z_only_hit_fails") test_z_only_hit_fails();
  if (only == "" || only == "z_window_edges") test_z_window_edges();
  if (only == "" || only == "cot_none") test_cot_none();
  if (only == "" || only == "cot_wide") test_cot_wide();
  if (only == "" || only == "thresholds") test_thresholds();
  if (only == "" || only == "redundancy") test_redundancy();
  if (only == "" || only == "redundancy_owner") test_redundancy_owner();
  if (only == "" || only == "copied_edges") test_copied_edges();
  if (only == "" || only == "own_pair") test_own_pair();
  if (only == "" || only == "own_not_alone") test_own_not_alone();
  if (only == "" || only == "own_unclean") test_own_unclean();
  if (only == "" || only == "own_home_drop") test_own_home_drop();
  if (only == "" || only == "cut_drop") test_cut_drop();
  if (only == "" || only == "lookup_saturation") test_lookup_saturation();
  if (only == "" || only == "cand_cap") test_cand_cap();
  if (only == "" || only == "back_to_back") test_back_to_back();
  if (only == "" || only == "random_sparse")
    test_random("random_sparse", 8, 3, 3, 0, 10, 0, 40, 100, 0, 0);
  if (only == "" || only == "random_dense")
    test_random("random_dense", 8, 12, 30, 20, 20, 30, 90, 60, 0, 0);
  if (only == "" || only == "random_edges")
    test_random("random_edges", 8, 10, 10, 20, 90, 50, 80, 80, 0, 0);
  if (only == "" || only == "random_config")
    test_random("random_config", 10, 8, 15, 30, 30, 30, 80, 75, 1, 0);
  if (only == "" || only == "random_z_noise")
    test_random("random_z_noise", 10, 10, 24, 80, 20, 10, 95, 80, 0, 0);
  if (only == "" || only == "random_rz_tables")
    test_random("random_rz_tables", 10, 10, 12, 40, 20, 10, 90, 80, 1, 1);
endtask
