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
  pair_e pair;
  bit    right;
  bit    road_inside;   // layer-5 window inside the home range
  bit    cut;
  bit    fillers;
  bit    neighbor_hit;
  int    far_z;         // z_lo of a neighbor hit outside the z window, 0 for none
  bit    kept;
  string what;
} owner_case_t;

typedef struct {
  int    z_lo;
  int    z_hi;
  bit    usable;
  string what;
} edge_case_t;

typedef struct {
  pair_e pair;
  real   grid;
  int    half_width;    // seed hits
  int    road_width;    // half width of the road hits, 0 for the seed's
  int    base;
  bit    wide;
  bit    upper;         // limit above the track, else below it
  int    past;          // units past the limit
  bit    unread;        // hit below the first road read
  bit    kept;
  string what;
} point_case_t;

typedef struct {
  bit    right;
  bit    in_phi;        // the read overlaps the window, so z decides
  int    past;          // steps past the edge of the fit
  bit    layer_one;     // z edge of the layer-1 reach, layer-0 hit not received
  bit    kept;
  string what;
} reach_case_t;

typedef enum {
  ReachNone,
  ReachListHit,
  ReachBound
} reach_by_e;

typedef struct {
  pair_e     pair;
  bit        right;
  bit        cut;       // list cut and no fitting hit, else one fitting hit
  reach_by_e reach_by;
  int        gap;       // units short of the reach
  bit        kept;
  string     what;
} window_case_t;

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

// Tracks whose layer-5 road crosses a home bound, and tracks whose road stays
// inside but reads a neighbor's layer-5 hit that lies inside the home range.
// P0 is disabled in bank 0, so that only the ownership rule applies to the P2
// seeds there, and P0 seeds run in bank 1.
task automatic test_ownership();
  owner_case_t cases [29] = '{
    '{PairP2, 0, 0, 0, 0, 0, 0, 1, "left list complete, no left hit"},
    '{PairP2, 0, 0, 1, 0, 0, 0, 0, "left list cut, inner hits near the bound"},
    '{PairP2, 0, 0, 1, 1, 0, 0, 1, "left list cut, inner hits beyond the eight nearest"},
    '{PairP2, 0, 0, 0, 0, 1, 0, 0, "left layer-5 hit read, inner hits near the bound"},
    '{PairP2, 0, 0, 0, 0, 1, 600, 0, "left layer-5 hit read outside the z window"},
    '{PairP2, 1, 0, 1, 0, 0, 0, 0, "right list cut, inner hits near the bound"},
    '{PairP2, 1, 0, 1, 1, 0, 0, 1, "right list cut, inner hits beyond the eight nearest"},
    '{PairP0, 0, 0, 0, 0, 0, 0, 1, "P0, left list complete, no left hit"},
    '{PairP0, 0, 0, 0, 0, 1, 0, 0, "P0, left layer-5 hit read"},
    '{PairP0, 0, 0, 0, 0, 1, 600, 0, "P0, left layer-5 hit read outside the z window"},
    '{PairP2, 1, 1, 0, 0, 1, 0, 0, "window inside, right hit taken, inner hits near the bound"},
    '{PairP2, 1, 1, 0, 1, 1, 0, 1, "window inside, right hit taken, inner hits beyond the eight nearest"},
    '{PairP2, 0, 1, 0, 0, 1, 0, 0, "window inside, left hit taken, inner hits near the bound"},
    '{PairP2, 0, 1, 0, 1, 1, 0, 1, "window inside, left hit taken, inner hits beyond the eight nearest"},
    '{PairP2, 0, 1, 0, 0, 1, 600, 0, "window inside, left hit read outside the z window"},
    '{PairP0, 0, 1, 0, 0, 1, 0, 0, "P0, window inside, left hit read, inner hits near the bound"},
    '{PairP0, 0, 1, 0, 1, 1, 0, 1, "P0, window inside, left hit read, inner hits beyond the eight nearest"},
    '{PairP1, 0, 1, 0, 0, 1, 0, 0, "P1, window inside, left hit read, inner hits near the bound"},
    '{PairP0, 1, 1, 0, 0, 1, 0, 1, "P0, window inside, right hit read, inner hits near the bound"},
    '{PairP1, 1, 1, 0, 0, 1, 0, 1, "P1, window inside, right hit read, inner hits near the bound"},
    '{PairP0, 1, 1, 0, 1, 1, 0, 1, "P0, window inside, right hit read, inner hits beyond the eight nearest"},
    '{PairP2, 0, 0, 0, 0, 1, 650, 0, "left layer-5 hit read on the upper end of the z reach"},
    '{PairP2, 0, 0, 0, 0, 1, 651, 1, "left layer-5 hit read above the z reach"},
    '{PairP2, 0, 1, 0, 0, 1, 651, 1, "window inside, left hit read above the z reach"},
    '{PairP0, 0, 0, 0, 0, 1, 651, 1, "P0, left layer-5 hit read above the z reach"},
    '{PairP2, 1, 1, 1, 0, 1, 651, 0, "window inside, right list cut, right hit read above the z reach"},
    '{PairP2, 1, 1, 1, 1, 1, 651, 1,
      "window inside, right list cut, right hit read above the z reach, inner hits beyond the eight nearest"},
    '{PairP2, 0, 1, 1, 0, 1, 651, 0, "window inside, left list cut, left hit read above the z reach"},
    '{PairP2, 0, 1, 1, 1, 1, 651, 1,
      "window inside, left list cut, left hit read above the z reach, inner hits beyond the eight nearest"}
  };

  begin_test("ownership");
  params[0].pair_enable = 3'b110;
  push_config();
  foreach (cases[i]) begin
    int          seq;
    int          buffer;
    int          bank;
    int          phi0;
    int          centre;
    int          win_lo;
    int          win_hi;
    real         grid;
    bit          own_hit;
    src_e        side;
    seed_t       s;
    test_track_t t;
    outcome_t    out;

    seq    = new_seq();
    buffer = seq % NumBufs;
    bank   = (cases[i].pair == PairP0) ? 1 : 0;
    grid   = cases[i].right ? 31.0 : 0.0;
    side   = cases[i].right ? SrcRight : SrcLeft;
    if (cases[i].road_inside) begin
      centre = cases[i].right ? HomeHi - 1000 : HomeLo + 1000;
      phi0   = centre - track_bend(5, grid);
    end else begin
      phi0   = cases[i].right ? HomeHi - 6600 : HomeLo + 6600;
      centre = phi0 + track_bend(5, grid);
    end

    // A P2 track inside the range takes the neighbor's layer-5 hit, so only
    // that read can make it reach the neighbor. Every other track keeps its
    // home hit and reads the neighbor's copy beside it.
    own_hit = !(cases[i].road_inside && cases[i].pair == PairP2 && cases[i].far_z == 0);

    // event
    flush_steps();
    clear_pending();
    t = track(phi0, grid, 60, own_hit ? 6'b111111 : 6'b011111);
    if (cases[i].fillers) begin
      for (int layer = 0; layer < 2; layer++) begin
        for (int n = 0; n < 8; n++) begin
          int lead;
          lead = cases[i].right ? HomeHi - 500 + 50 * n : HomeLo + 100 + 50 * n;
          add_hit(layer, lead, lead + 10);
        end
      end
    end
    if (cases[i].neighbor_hit && !cases[i].road_inside) begin
      if (cases[i].far_z != 0)
        add_hit_z(5, HomeLo - 20, HomeLo - 5, cases[i].far_z, cases[i].far_z + 66, SrcLeft);
      else add_hit(5, HomeLo - 20, HomeLo - 5, SrcLeft);
    end
    if (cases[i].neighbor_hit && cases[i].road_inside) begin
      if (!own_hit) add_hit(5, centre - 60, centre + 60, side);
      else if (cases[i].far_z != 0)
        add_hit_z(5, centre - 40, centre + 40, cases[i].far_z, cases[i].far_z + 66, side);
      else add_hit(5, centre - 40, centre + 40, side);
    end
    if (cases[i].right) pending_cut_right[5] = cases[i].cut;
    else pending_cut_left[5] = cases[i].cut;
    store_event(buffer);

    // seed and verdict
    s   = track_seed(seq, buffer, bank, cases[i].pair, t, cases[i].right ? 24 : 0);
    out = add_one(s);
    check(out.has_cand == cases[i].kept && out.xsec_drop == !cases[i].kept, cases[i].what);
    if (cases[i].far_z != 0) begin
      check(out.overlap[5] > out.usable[5], "neighbor hit read but not usable");
    end
    if (cases[i].road_inside) begin
      window_of(s, 5, win_lo, win_hi);
      check(win_lo >= HomeLo && win_hi < HomeHi,
            $sformatf("%s: layer-5 window %0d to %0d inside the home range", cases[i].what, win_lo,
                      win_hi));
      check(out.overlap[5] == (own_hit ? 2 : 1),
            $sformatf("%s: neighbor hit read (%0d overlapping)", cases[i].what, out.overlap[5]));
    end
  end
  end_test("ownership");
endtask

// Outermost neighbor layer-5 edge that still fits an inner hit of layer 0 or
// 1 in phi at one grid point: the highest trail above it or the lowest lead
// below. Both hits are widened by their maxw.
function automatic int point_limit(int bank, int layer, hit_t inner, int grid, bit upper);
  int pair;
  int width;
  pair  = (layer == 0) ? int'(PairP0) : int'(PairP1);
  width = int'(params[bank].max_width[layer]) + int'(params[bank].max_width[5]);
  if (upper) return int'(inner.lead) + width + int'(seed_tab[bank][pair][grid]);
  return int'(inner.trail) - width + int'(seed_tab[bank][pair][grid]);
endfunction

// the same at the far end of the grid, in bank 0
function automatic int phi_limit(int layer, hit_t inner, bit upper);
  return point_limit(0, layer, inner, upper ? NumGrid - 1 : 0, upper);
endfunction

// Layer-5 z reach of an inner hit of layer 0 or 1, on its lower or upper end.
function automatic int z_reach_end(int layer, hit_t inner, bit upper, int bank = 0);
  params_t p;
  int      scale;
  p     = params[bank];
  scale = (layer == 0) ? 16384 : 11070;
  if (upper) return z_of(p.z0_min) + ((scale * (z_of(inner.z_hi) - z_of(p.z0_min))) >>> 12) + 4;
  return z_of(p.z0_max) + ((scale * (z_of(inner.z_lo) - z_of(p.z0_max))) >>> 12) - 4;
endfunction

// A list hit across the middle of the layer-5 window, one unit above the z
// reach of both inner hits. The candidate then reaches that side, while the
// hit fits neither inner hit and is not usable in the road.
function automatic void add_reach_hit(int bank, src_e side, int win_lo, int win_hi,
                                      hit_t inner_zero, hit_t inner_one);
  int centre;
  int z_lo;
  centre = (win_lo + win_hi) >> 1;
  z_lo   = max(z_reach_end(0, inner_zero, 1, bank), z_reach_end(1, inner_one, 1, bank)) + 1;
  add_hit_z(5, centre - 40, centre + 40, z_lo, z_lo + 66, side);
endfunction

// P2 tracks whose layer-5 window stays inside the home range, with one
// neighbor layer-5 hit placed on the edge of the fit or one step past it, in
// phi on the pair constant at the far end of the grid or in z inside the
// window. No list is cut, so only the fit can drop the track. A hit outside
// the window in phi gives no reach, so a second hit of its list crosses the
// window above the z reach.
task automatic test_ownership_edges();
  reach_case_t cases[8] = '{
    '{0, 0, 0, 0, 0, "left hit on the fit at grid point 0"},
    '{0, 0, 1, 0, 1, "left hit one past the fit at grid point 0"},
    '{1, 0, 0, 0, 0, "right hit on the fit at grid point 31"},
    '{1, 0, 1, 0, 1, "right hit one past the fit at grid point 31"},
    '{0, 1, 0, 0, 0, "left read on the lower end of the layer-0 z reach"},
    '{0, 1, 1, 0, 1, "left read below the layer-0 z reach"},
    '{0, 1, 0, 1, 0, "left read on the upper end of the layer-1 z reach"},
    '{0, 1, 1, 1, 1, "left read above the layer-1 z reach"}
  };

  begin_test("ownership_edges");
  params[0].pair_enable = 3'b110;
  push_config();
  foreach (cases[i]) begin
    int          seq;
    int          buffer;
    int          phi0;
    int          centre;
    int          base;
    int          win_lo;
    int          win_hi;
    int          lead;
    int          trail;
    int          z_lo;
    int          z_hi;
    int          addr;
    int          first;
    real         grid;
    src_e        side;
    hit_t        inner;
    hit_t        inner_one;
    seed_t       s;
    test_track_t t;
    outcome_t    out;

    seq    = new_seq();
    buffer = seq % NumBufs;
    grid   = cases[i].right ? 31.0 : 0.0;
    base   = cases[i].right ? 24 : 0;
    side   = cases[i].right ? SrcRight : SrcLeft;
    centre = cases[i].right ? HomeHi - 1000 : HomeLo + 1000;
    phi0   = centre - track_bend(5, grid);

    // window and inner hit of the track alone
    flush_steps();
    clear_pending();
    t = track(phi0, grid, 60, 6'b111111);
    store_event(buffer);
    s = track_seed(seq, buffer, 0, PairP2, t, base);
    window_of(s, 5, win_lo, win_hi);
    inner_one = store[buffer][1][find_hit(buffer, 1, t.lead[1])];
    inner = cases[i].layer_one ? inner_one : s.inner;

    // neighbor hit, in phi on the outer of the two inner hits' limits
    if (!cases[i].in_phi) begin
      segment_z(5, 0.0, z_lo, z_hi);
      if (cases[i].right) begin
        trail = max(phi_limit(0, s.inner, 1), phi_limit(1, inner_one, 1)) + cases[i].past;
        lead  = trail - 40;
      end else begin
        lead  = min(phi_limit(0, s.inner, 0), phi_limit(1, inner_one, 0)) - cases[i].past;
        trail = lead + 40;
      end
    end else begin
      lead  = centre - 40;
      trail = centre + 40;
      if (cases[i].layer_one) begin
        z_lo = z_reach_end(1, inner, 1) + cases[i].past;
        z_hi = z_lo + 66;
      end else begin
        z_hi = z_reach_end(0, inner, 0) - cases[i].past;
        z_lo = z_hi - 66;
      end
    end

    // event
    clear_pending();
    t = track(phi0, grid, 60, 6'b111111);
    add_hit_z(5, lead, trail, z_lo, z_hi, side);
    if (!cases[i].in_phi) add_reach_hit(0, side, win_lo, win_hi, s.inner, inner_one);
    if (cases[i].layer_one) begin
      for (int n = 0; n < 8; n++) add_hit(0, HomeLo + 100 + 50 * n, HomeLo + 110 + 50 * n);
    end
    store_event(buffer);

    // seed and verdict
    s = track_seed(seq, buffer, 0, PairP2, t, base);
    out = add_one(s);
    check(out.has_cand == cases[i].kept && out.xsec_drop == !cases[i].kept, cases[i].what);
    window_of(s, 5, win_lo, win_hi);
    check(win_lo >= HomeLo && win_hi < HomeHi,
          $sformatf("%s: layer-5 window %0d to %0d inside the home range", cases[i].what, win_lo,
                    win_hi));
    check(out.usable[5] == 1, $sformatf("%s: neighbor hit not usable", cases[i].what));
    if (cases[i].in_phi) begin
      addr  = find_hit(buffer, 5, lead);
      first = idx(buffer, 5, out.lookup[5] >> BinShift);
      check(addr >= first && addr < first + RoadReads,
            $sformatf("%s: neighbor hit %0d among the reads from %0d", cases[i].what, addr, first));
      check(out.overlap[5] == 2,
            $sformatf("%s: %0d reads overlap the window", cases[i].what, out.overlap[5]));
    end else begin
      check(lead > win_hi || trail < win_lo,
            $sformatf("%s: neighbor hit %0d to %0d outside the window %0d to %0d", cases[i].what,
                      lead, trail, win_lo, win_hi));
      check(out.overlap[5] == 2,
            $sformatf("%s: %0d reads overlap the window, with the second list hit",
                      cases[i].what, out.overlap[5]));
    end
  end
  end_test("ownership_edges");
endtask

// A neighbor layer-5 hit compatible with the candidate's layer-0 hit at one
// grid point outside the candidate's lanes, and outside its layer-5 window
// widened by the inner hit's width. A P2 track at the right bound tests the
// whole grid and is dropped. A second right hit crosses its window above the
// z reach, so that the track reaches the right list. P0 tracks at the left
// bound test only the widened window and are kept, with the point far from
// the lanes or one and two points below the single live lane.
task automatic test_ownership_outside_lanes();
  pair_e pairs   [4] = '{PairP2, PairP0, PairP0, PairP0};
  bit    rights  [4] = '{1, 0, 0, 0};
  real   grids   [4] = '{8.0, 23.0, 8.0, 8.0};
  int    bases   [4] = '{4, 20, 4, 4};
  int    far_grid[4] = '{30, 1, 6, 7};
  bit    kept    [4] = '{0, 1, 1, 1};

  begin_test("ownership_outside_lanes");
  params[0].pair_enable = 3'b110;
  push_config();
  foreach (pairs[i]) begin
    int          seq;
    int          buffer;
    int          bank;
    int          inner_centre;
    int          centre;
    int          win_lo;
    int          win_hi;
    int          width;
    int          lead;
    int          trail;
    int          points;
    int          point;
    int          mx           [NumLanes];
    int          mn           [NumLanes];
    src_e        side;
    seed_t       s;
    test_track_t t;
    outcome_t    out;

    seq    = new_seq();
    buffer = seq % NumBufs;
    bank   = (pairs[i] == PairP0) ? 1 : 0;
    side   = rights[i] ? SrcRight : SrcLeft;

    // neighbor hit 100 units past the bound, the inner hit one pair constant away
    centre       = rights[i] ? HomeHi + 100 : HomeLo - 100;
    inner_centre = centre - int'(seed_tab[bank][PairP0][far_grid[i]]);
    lead         = centre - 40;
    trail        = centre + 40;

    flush_steps();
    clear_pending();
    t = track(inner_centre - track_bend(0, grids[i]), grids[i], 60,
              (pairs[i] == PairP2) ? 6'b011111 : 6'b111111);
    add_hit(5, lead, trail, side);
    store_event(buffer);
    if (pairs[i] == PairP2) begin
      s = track_seed(seq, buffer, bank, pairs[i], t, bases[i]);
      window_of(s, 5, win_lo, win_hi);
      add_reach_hit(bank, side, win_lo, win_hi, s.inner,
                    store[buffer][1][find_hit(buffer, 1, t.lead[1])]);
      store_event(buffer);
    end

    s   = track_seed(seq, buffer, bank, pairs[i], t, bases[i]);
    out = add_one(s);
    check(out.xsec_drop != kept[i] && out.has_cand == kept[i],
          $sformatf("%s: compatible only at grid point %0d, lanes %0d to %0d, kept %0d",
                    pairs[i].name(), far_grid[i], bases[i], bases[i] + 7, out.has_cand));

    // the stimulus: one compatible point of the inner hit itself, outside
    // the live lanes and outside the widened window
    points = 0;
    point  = -1;
    for (int c = 0; c < NumGrid; c++) begin
      int bound;
      bound = int'(seed_tab[bank][PairP0][c]);
      if (lead - int'(s.inner.trail) <= bound && bound <= trail - int'(s.inner.lead)) begin
        points++;
        point = c;
      end
    end
    check(points == 1 && point == far_grid[i],
          $sformatf("%s: %0d compatible points, the last at %0d", pairs[i].name(), points, point));
    seed_bounds(s, mx, mn);
    if (far_grid[i] >= bases[i] && far_grid[i] < bases[i] + NumLanes) begin
      check(mn[far_grid[i]-bases[i]] < mx[far_grid[i]-bases[i]],
            $sformatf("%s: grid point %0d is a live lane", pairs[i].name(), far_grid[i]));
    end
    window_of(s, 5, win_lo, win_hi);
    width = int'(s.inner.trail) - int'(s.inner.lead);
    check(lead > win_hi + width || trail < win_lo - width,
          $sformatf("%s: neighbor hit %0d to %0d inside the window %0d to %0d widened by %0d",
                    pairs[i].name(), lead, trail, win_lo, win_hi, width));
  end
  end_test("ownership_outside_lanes");
endtask

// P0, P1 and P2 tracks inside the home range with one left layer-5 hit on
// the phi limit of the ownership test, or one unit past it. For P0 and P1
// the limits are the layer-5 window widened by the wider inner hit, and the
// wide bit changes nothing. For P2 they are the outer of the two inner hits'
// limits at grid points 0 and 31, and a second left hit crosses the window
// above the z reach, so that the track reaches the left list. In the P1
// cases the layer-0 road hit is wider than the layer-1 seed hit, so it sets
// the limit. Two P0 cases put the hit below the first road read, where it
// must still count. P0 seeds run in bank 1 and the others in bank 0, where
// P0 is disabled.
task automatic test_ownership_points();
  point_case_t cases[17] = '{
    '{PairP0, 12.0, 60, 0, 8, 0, 1, 0, 0, 0, "P0, left hit on win_hi[5] + w"},
    '{PairP0, 12.0, 60, 0, 8, 0, 1, 1, 0, 1, "P0, left hit one past win_hi[5] + w"},
    '{PairP0, 12.0, 60, 0, 8, 0, 0, 0, 0, 0, "P0, left hit on win_lo[5] - w"},
    '{PairP0, 12.0, 60, 0, 8, 0, 0, 1, 0, 1, "P0, left hit one past win_lo[5] - w"},
    '{PairP1, 12.0, 60, 100, 8, 0, 1, 0, 0, 0, "P1, left hit on win_hi[5] + w of the layer-0 road hit"},
    '{PairP1, 12.0, 60, 100, 8, 0, 1, 1, 0, 1,
      "P1, left hit one past win_hi[5] + w of the layer-0 road hit"},
    '{PairP1, 12.0, 60, 100, 8, 0, 0, 0, 0, 0, "P1, left hit on win_lo[5] - w of the layer-0 road hit"},
    '{PairP1, 12.0, 60, 100, 8, 0, 0, 1, 0, 1,
      "P1, left hit one past win_lo[5] - w of the layer-0 road hit"},
    '{PairP0, 12.0, 60, 0, 8, 0, 0, 0, 1, 0, "P0, left hit on win_lo[5] - w, below the road reads"},
    '{PairP0, 12.0, 60, 0, 8, 0, 0, 1, 1, 1, "P0, left hit one past win_lo[5] - w, below the road reads"},
    '{PairP0, 12.0, 900, 0, 8, 1, 1, 0, 0, 0, "P0 wide seed, left hit on win_hi[5] + w"},
    '{PairP0, 12.0, 900, 0, 8, 1, 1, 1, 0, 1, "P0 wide seed, left hit one past win_hi[5] + w"},
    '{PairP0, 12.0, 900, 0, 8, 0, 1, 1, 0, 1, "the same seed without the wide bit"},
    '{PairP2, 12.0, 60, 0, 8, 0, 1, 0, 0, 0, "P2, left hit on the limit at grid point 31"},
    '{PairP2, 12.0, 60, 0, 8, 0, 1, 1, 0, 1, "P2, left hit one past the limit at grid point 31"},
    '{PairP2, 12.0, 60, 0, 8, 0, 0, 0, 0, 0, "P2, left hit on the limit at grid point 0"},
    '{PairP2, 12.0, 60, 0, 8, 0, 0, 1, 0, 1, "P2, left hit one past the limit at grid point 0"}
  };

  begin_test("ownership_points");
  params[0].pair_enable = 3'b110;
  push_config();
  foreach (cases[i]) begin
    int                 seq;
    int                 buffer;
    int                 bank;
    int                 phi0;
    int                 lowest;
    int                 limit;
    int                 lead;
    int                 trail;
    int                 road_width;
    int                 win_lo;
    int                 win_hi;
    int                 width;
    int                 lookup;
    int                 addr;
    int                 first;
    bit                 grid_fit;
    bit                 own_fit;
    bit [NumLayers-1:0] seed_layers;
    hit_t               inner       [2];
    hit_t               nbr;
    seed_t              s;
    test_track_t        t;
    test_track_t        road;
    outcome_t           out;

    seq         = new_seq();
    buffer      = seq % NumBufs;
    bank        = (cases[i].pair == PairP0) ? 1 : 0;
    road_width  = (cases[i].road_width > 0) ? cases[i].road_width : cases[i].half_width;
    seed_layers = (cases[i].pair == PairP1) ? 6'b100010 : (cases[i].pair == PairP2) ? 6'b010001
                : 6'b100001;

    // maxw must hold the widest hit
    if (2 * cases[i].half_width > int'(params[bank].max_width[0])) begin
      drain();
      for (int layer = 0; layer < NumLayers; layer++)
        params[bank].max_width[layer] = 12'(2 * cases[i].half_width);
      push_config();
    end

    // every hit of the track in the home range
    lowest = 1 << 30;
    for (int layer = 0; layer < NumLayers; layer++)
      lowest = min(lowest, track_bend(layer, cases[i].grid) - max(cases[i].half_width, road_width));
    phi0 = HomeLo + 100 - lowest;

    // inner hits and window of the track alone
    for (int pass = 0; pass < 2; pass++) begin
      flush_steps();
      clear_pending();
      t    = track(phi0, cases[i].grid, cases[i].half_width, seed_layers);
      road = track(phi0, cases[i].grid, road_width, ~seed_layers);
      store_event(buffer);
      foreach (t.lead[layer]) if (!seed_layers[layer]) t.lead[layer] = road.lead[layer];
      s = track_seed(seq, buffer, bank, cases[i].pair, t, cases[i].base);
      window_of(s, 5, win_lo, win_hi);
      lookup = win_lo - int'(params[bank].max_width[5]);
      if (!cases[i].unread || pass > 0) break;

      // lookup point 8 units into its bin, so that a hit maxw[5] wide ending
      // at win_lo[5] - w starts in the bin below
      phi0 += (520 - (lookup % 512)) % 512;
    end
    for (int layer = 0; layer < 2; layer++)
      inner[layer] = store[buffer][layer][find_hit(buffer, layer, t.lead[layer])];
    width = max(int'(inner[0].trail) - int'(inner[0].lead),
                int'(inner[1].trail) - int'(inner[1].lead));

    // left hit on the limit
    if (cases[i].pair == PairP2) begin
      if (cases[i].upper) begin
        limit = max(point_limit(bank, 0, inner[0], NumGrid - 1, 1),
                    point_limit(bank, 1, inner[1], NumGrid - 1, 1));
        trail = limit + cases[i].past;
        lead  = trail - 40;
      end else begin
        limit = min(point_limit(bank, 0, inner[0], 0, 0), point_limit(bank, 1, inner[1], 0, 0));
        lead  = limit - cases[i].past;
        trail = lead + 40;
      end
    end else if (cases[i].upper) begin
      lead  = win_hi + width + cases[i].past;
      trail = lead + 40;
    end else begin
      trail = win_lo - width - cases[i].past;
      lead  = trail - (cases[i].unread ? int'(params[bank].max_width[5]) : 40);
    end

    // event
    clear_pending();
    void'(track(phi0, cases[i].grid, cases[i].half_width, seed_layers));
    void'(track(phi0, cases[i].grid, road_width, ~seed_layers));
    add_hit(5, lead, trail, SrcLeft);
    if (cases[i].pair == PairP2) add_reach_hit(bank, SrcLeft, win_lo, win_hi, inner[0], inner[1]);
    store_event(buffer);
    addr = find_hit(buffer, 5, lead);
    nbr  = store[buffer][5][addr];

    // seed and verdict
    s      = track_seed(seq, buffer, bank, cases[i].pair, t, cases[i].base);
    s.wide = cases[i].wide;
    out    = add_one(s);
    check(out.has_cand == cases[i].kept && out.xsec_drop == !cases[i].kept, cases[i].what);
    check(out.cand.mask[0] && out.cand.mask[1],
          $sformatf("%s: mask %b holds both inner hits", cases[i].what, out.cand.mask));

    // the stimulus: on the limit the hit fits, and one unit past it does
    // not, while for P0 and P1 it still fits X's pair somewhere on the grid
    grid_fit = phi_fit(bank, 0, inner[0], nbr, 0, NumGrid - 1)
            || phi_fit(bank, 1, inner[1], nbr, 0, NumGrid - 1);
    own_fit = 0;
    for (int layer = 0; layer < 2; layer++) begin
      int w;
      w = int'(inner[layer].trail) - int'(inner[layer].lead);
      own_fit |= int'(nbr.lead) <= win_hi + w && int'(nbr.trail) >= win_lo - w;
    end
    if (cases[i].pair == PairP2) begin
      check(grid_fit == (cases[i].past == 0),
            $sformatf("%s: fits the whole grid %0d", cases[i].what, grid_fit));
      check(int'(nbr.lead) > out.own_hi || int'(nbr.trail) < out.own_lo,
            $sformatf("%s: left hit %0d to %0d outside the window %0d to %0d", cases[i].what,
                      nbr.lead, nbr.trail, out.own_lo, out.own_hi));
    end else begin
      check(out.own_lo == win_lo && out.own_hi == win_hi,
            $sformatf("%s: layer-5 window %0d to %0d, expected %0d to %0d", cases[i].what,
                      out.own_lo, out.own_hi, win_lo, win_hi));
      check(own_fit == (cases[i].past == 0),
            $sformatf("%s: fits the widened window %0d", cases[i].what, own_fit));
      check(grid_fit, $sformatf("%s: does not fit the whole grid", cases[i].what));
    end
    if (cases[i].unread) begin
      first = idx(buffer, 5, out.lookup[5] >> BinShift);
      check(addr < first,
            $sformatf("%s: left hit at address %0d, reads from %0d", cases[i].what, addr, first));
    end

    // a wide seed as the seed generator makes it: more than eight
    // compatible points, lanes centred on them
    if (cases[i].half_width > 400) begin
      int low;
      int high;
      low  = -1;
      high = -1;
      for (int c = 0; c < NumGrid; c++) begin
        int bound;
        bound = int'(seed_tab[bank][PairP0][c]);
        if (int'(s.anchor.lead) - int'(s.inner.trail) <= bound &&
            bound <= int'(s.anchor.trail) - int'(s.inner.lead)) begin
          if (low < 0) low = c;
          high = c;
        end
      end
      check(high - low + 1 > NumLanes && low + ((high - low + 1 - NumLanes) >> 1) == cases[i].base,
            $sformatf("%s: compatible points %0d to %0d", cases[i].what, low, high));
    end
  end
  end_test("ownership_points");
endtask

// P2 tracks whose layer-0 hit lies behind eight home hits on the side of a
// neighbor, so that it sits at address 16 or at home_end - 9, with a fitting
// layer-5 hit of that neighbor. The eight hits end exactly maxw from the
// inner hit's far edge or one unit further. A cluster word of a merged inner
// hit can be wider than the hit, so on the limit the neighbor can have
// received it and the track is dropped, and one unit further it is kept.
// The layer-1 hit is kept far behind eight hits of its own.
task automatic test_ownership_inner_reach();
  bit    rights[4] = '{0, 0, 1, 1};
  int    past  [4] = '{0, 1, 0, 1};

  begin_test("ownership_inner_reach");
  params[0].pair_enable = 3'b110;
  push_config();
  foreach (rights[i]) begin
    int          seq;
    int          buffer;
    int          phi0;
    int          width;
    int          nearest;
    int          addr;
    real         grid;
    src_e        side;
    seed_t       s;
    test_track_t t;
    outcome_t    out;
    hit_t        inner;

    seq    = new_seq();
    buffer = seq % NumBufs;
    grid   = rights[i] ? 31.0 : 0.0;
    side   = rights[i] ? SrcRight : SrcLeft;
    phi0   = rights[i] ? HomeHi - 6600 : HomeLo + 6600;
    width  = int'(params[0].max_width[0]);

    // lead of the home hit nearest the inner one on the neighbor's side
    flush_steps();
    clear_pending();
    t = track(phi0, grid, 60, 6'b111111);
    store_event(buffer);
    inner   = store[buffer][0][find_hit(buffer, 0, t.lead[0])];
    nearest = rights[i] ? int'(inner.lead) + width + past[i] : int'(inner.trail) - width - past[i];

    // event
    clear_pending();
    t = track(phi0, grid, 60, 6'b111111);
    for (int n = 0; n < 8; n++) begin
      int lead;
      lead = rights[i] ? nearest + 50 * n : nearest - 50 * n;
      add_hit(0, lead, lead + 10);
      lead = rights[i] ? HomeHi - 500 + 50 * n : HomeLo + 100 + 50 * n;
      add_hit(1, lead, lead + 10);
    end
    if (rights[i]) add_hit(5, HomeHi + 5, HomeHi + 20, SrcRight);
    else add_hit(5, HomeLo - 20, HomeLo - 5, SrcLeft);
    store_event(buffer);

    s    = track_seed(seq, buffer, 0, PairP2, t, rights[i] ? 24 : 0);
    out  = add_one(s);
    addr = int'(s.inner_addr);
    check(out.has_cand == past[i] && out.xsec_drop == !past[i],
          $sformatf("%s inner hit at address %0d, nearest hit %0d past the limit: kept %0d",
                    rights[i] ? "right" : "left", addr, past[i], out.has_cand));
    check(addr == (rights[i] ? int'(run[buffer][0].home_end) - 9 : HomeBase + 8),
          $sformatf("inner hit at address %0d, home_end %0d", addr, run[buffer][0].home_end));
  end
  end_test("ownership_inner_reach");
endtask

// P2 and P0 tracks whose only cause of a drop is one side's layer-5 list: a
// hit past the bound that fits the layer-0 hit at grid point 0 on the left or
// 31 on the right, or a cut list with received inner hits. Tracks on grid
// point 12 on the left and 20 on the right keep their inner hits inside the
// bound when the window crosses it. The window
// reaches that side through a list hit that ends on its edge, or through its
// own edge on the home bound, or one unit short of either. The list hit lies
// above the z reach of both inner hits, so it gives the reach and nothing
// else.
task automatic test_ownership_reach();
  window_case_t cases[20] = '{
    '{PairP2, 0, 0, ReachNone, 0, 1, "P2, left hit fits, no reach"},
    '{PairP2, 0, 0, ReachListHit, 0, 0, "P2, left hit fits, a left hit ends on win_lo[5]"},
    '{PairP2, 0, 0, ReachListHit, 1, 1, "P2, left hit fits, a left hit ends one below win_lo[5]"},
    '{PairP2, 0, 0, ReachBound, 0, 0, "P2, left hit fits, win_lo[5] one below home_lo"},
    '{PairP2, 0, 0, ReachBound, 1, 1, "P2, left hit fits, win_lo[5] on home_lo"},
    '{PairP2, 1, 0, ReachNone, 0, 1, "P2, right hit fits, no reach"},
    '{PairP2, 1, 0, ReachListHit, 0, 0, "P2, right hit fits, a right hit starts on win_hi[5]"},
    '{PairP2, 1, 0, ReachListHit, 1, 1,
      "P2, right hit fits, a right hit starts one above win_hi[5]"},
    '{PairP2, 1, 0, ReachBound, 0, 0, "P2, right hit fits, win_hi[5] on home_hi"},
    '{PairP2, 1, 0, ReachBound, 1, 1, "P2, right hit fits, win_hi[5] one below home_hi"},
    '{PairP2, 0, 1, ReachNone, 0, 1, "P2, left list cut, no reach"},
    '{PairP2, 0, 1, ReachListHit, 0, 0, "P2, left list cut, a left hit ends on win_lo[5]"},
    '{PairP2, 0, 1, ReachBound, 0, 0, "P2, left list cut, win_lo[5] one below home_lo"},
    '{PairP2, 1, 1, ReachNone, 0, 1, "P2, right list cut, no reach"},
    '{PairP2, 1, 1, ReachBound, 0, 0, "P2, right list cut, win_hi[5] on home_hi"},
    '{PairP0, 0, 1, ReachNone, 0, 1, "P0, left list cut, no reach"},
    '{PairP0, 0, 1, ReachListHit, 0, 0, "P0, left list cut, a left hit ends on win_lo[5]"},
    '{PairP0, 0, 1, ReachListHit, 1, 1, "P0, left list cut, a left hit ends one below win_lo[5]"},
    '{PairP0, 0, 1, ReachBound, 0, 0, "P0, left list cut, win_lo[5] one below home_lo"},
    '{PairP0, 0, 1, ReachBound, 1, 1, "P0, left list cut, win_lo[5] on home_lo"}
  };

  begin_test("ownership_reach");
  params[0].pair_enable = 3'b110;
  push_config();
  foreach (cases[i]) begin
    int                 seq;
    int                 buffer;
    int                 bank;
    int                 base;
    int                 phi0;
    int                 win_lo;
    int                 win_hi;
    int                 centre;
    int                 lead;
    int                 trail;
    int                 z_lo;
    int                 z_hi;
    int                 fit_lead;
    real                grid;
    src_e               side;
    hit_t               inner       [2];
    hit_t               nbr;
    seed_t              s;
    test_track_t        t;
    outcome_t           out;

    seq    = new_seq();
    buffer = seq % NumBufs;
    bank   = (cases[i].pair == PairP0) ? 1 : 0;
    grid   = cases[i].right ? 20.0 : 12.0;
    base   = cases[i].right ? 16 : 8;
    side   = cases[i].right ? SrcRight : SrcLeft;
    phi0   = (cases[i].right ? HomeHi - 1000 : HomeLo + 1000) - track_bend(5, grid);

    // window and inner hits of the track alone, moved onto the bound
    for (int pass = 0; pass < 2; pass++) begin
      flush_steps();
      clear_pending();
      t = track(phi0, grid, 60, 6'b111111);
      store_event(buffer);
      s = track_seed(seq, buffer, bank, cases[i].pair, t, base);
      window_of(s, 5, win_lo, win_hi);
      if (cases[i].reach_by != ReachBound || pass > 0) break;
      phi0 += cases[i].right ? HomeHi - cases[i].gap - win_hi : HomeLo - 1 + cases[i].gap - win_lo;
    end
    for (int layer = 0; layer < 2; layer++)
      inner[layer] = store[buffer][layer][find_hit(buffer, layer, t.lead[layer])];

    // event
    clear_pending();
    t = track(phi0, grid, 60, 6'b111111);
    if (!cases[i].cut) begin
      segment_z(5, 0.0, z_lo, z_hi);
      centre   = ((int'(inner[0].lead) + int'(inner[0].trail)) >> 1)
               + int'(seed_tab[bank][PairP0][cases[i].right ? NumGrid - 1 : 0]);
      fit_lead = centre - 40;
      add_hit_z(5, fit_lead, centre + 40, z_lo, z_hi, side);
    end
    if (cases[i].reach_by == ReachListHit) begin
      z_lo = max(z_reach_end(0, inner[0], 1, bank), z_reach_end(1, inner[1], 1, bank)) + 1;
      if (cases[i].right) begin
        lead  = win_hi + cases[i].gap;
        trail = lead + 40;
      end else begin
        trail = win_lo - cases[i].gap;
        lead  = trail - 40;
      end
      add_hit_z(5, lead, trail, z_lo, z_lo + 66, side);
    end
    if (cases[i].right) pending_cut_right[5] = cases[i].cut;
    else pending_cut_left[5] = cases[i].cut;
    store_event(buffer);

    // seed and verdict
    s   = track_seed(seq, buffer, bank, cases[i].pair, t, base);
    out = add_one(s);
    check(out.has_cand == cases[i].kept && out.xsec_drop == !cases[i].kept, cases[i].what);

    // the stimulus: the window on its bound or inside, received inner
    // hits, and a fitting hit outside the window
    check(out.own_lo == win_lo && out.own_hi == win_hi,
          $sformatf("%s: layer-5 window %0d to %0d, expected %0d to %0d", cases[i].what,
                    out.own_lo, out.own_hi, win_lo, win_hi));
    if (cases[i].reach_by == ReachBound) begin
      check(cases[i].right ? win_hi == HomeHi - cases[i].gap : win_lo == HomeLo - 1 + cases[i].gap,
            $sformatf("%s: layer-5 window %0d to %0d on the bound", cases[i].what, win_lo, win_hi));
    end else begin
      check(win_lo >= HomeLo && win_hi < HomeHi,
            $sformatf("%s: layer-5 window %0d to %0d inside the home range", cases[i].what, win_lo,
                      win_hi));
    end
    nbr = store[buffer][5][find_hit(buffer, 5, t.lead[5])];
    check(nbr.src == SrcHome && inner[0].src == SrcHome && inner[1].src == SrcHome,
          $sformatf("%s: track hits of layers 0, 1 and 5 are home hits", cases[i].what));
    check(hit_reaches(buffer, bank, 0, inner[0], side)
          && hit_reaches(buffer, bank, 1, inner[1], side),
          $sformatf("%s: inner hits received", cases[i].what));
    if (!cases[i].cut) begin
      nbr = store[buffer][5][find_hit(buffer, 5, fit_lead)];
      check(nbr.src == side && phi_fit(bank, 0, inner[0], nbr, 0, NumGrid - 1)
            && z_reach(params[bank], 0, inner[0], nbr),
            $sformatf("%s: neighbor hit fits the layer-0 hit", cases[i].what));
      check((cases[i].right ? int'(nbr.lead) >= HomeHi : int'(nbr.trail) < HomeLo)
            && (int'(nbr.lead) > win_hi || int'(nbr.trail) < win_lo),
            $sformatf("%s: fitting hit %0d to %0d past the bound and outside the window %0d to %0d",
                      cases[i].what, nbr.lead, nbr.trail, win_lo, win_hi));
    end
    if (cases[i].reach_by == ReachListHit) begin
      nbr = store[buffer][5][find_hit(buffer, 5, lead)];
      check(nbr.src == side && !z_reach(params[bank], 0, inner[0], nbr)
            && !z_reach(params[bank], 1, inner[1], nbr),
            $sformatf("%s: list hit above the z reach", cases[i].what));
    end
  end
  end_test("ownership_reach");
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
  if (inner_addr < 0 || anchor_addr < HomeBase || anchor_addr >= int'(run[buffer][anchor].home_end)) begin
    if (run[buffer][anchor].home_end == hit_addr_t'(HomeBase)) return 0;
    if (run[buffer][inner].stop == run[buffer][inner].start) return 0;
    inner_addr  = rng_range(int'(run[buffer][inner].start), int'(run[buffer][inner].stop) - 1);
    anchor_addr = rng_range(HomeBase, int'(run[buffer][anchor].home_end) - 1);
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
    random_event(buffer, num_tracks, noise, near_percent, edge_percent, cut_percent);
    random_steps(seq, buffer, bank, rng_range(8, 64), fill_percent);
    idle(rng_range(0, 20));
  end
  wrap_percent = 0;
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
  if (only == "" || only == "ownership") test_ownership();
  if (only == "" || only == "ownership_edges") test_ownership_edges();
  if (only == "" || only == "ownership_outside_lanes") test_ownership_outside_lanes();
  if (only == "" || only == "ownership_points") test_ownership_points();
  if (only == "" || only == "ownership_inner_reach") test_ownership_inner_reach();
  if (only == "" || only == "ownership_reach") test_ownership_reach();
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
