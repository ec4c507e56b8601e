// Ownership test of a seed's inner hits against both neighbors' layer-5 lists.
`include "wac_assert.svh"

module wac_rphi_own
  import wac_pkg::*;
  import wac_rphi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input z_t     [NumBanksCfg-1:0]                        z0_min_i,
    input z_t     [NumBanksCfg-1:0]                        z0_max_i,
    input logic   [NumBanksCfg-1:0][     1:0][   TolW-1:0] max_width_i,     // layers 0 and 1
    input logic   [NumBanksCfg-1:0][TolW-1:0]              anchor_width_i,  // layer 5
    input const_t [NumBanksCfg-1:0][     1:0][NumGrid-1:0] seedc_i,         // pairs P0 and P1

    // Only the edges, z extents and source of a hit are used.
    // verilator lint_off UNUSEDSIGNAL
    // entry cycle OwnSeedStage
    input logic                     seed_bank_i,
    input pair_e                    seed_pair_i,
    input grid_t                    seed_base_i,
    input logic                     seed_wide_i,
    input logic      [NumLanes-1:0] seed_live_i,     // the entry's live lanes
    input hit_t                     seed_inner_i,
    input hit_addr_t [         1:0] seed_home_end_i, // layers 0 and 1
    // verilator lint_on UNUSEDSIGNAL

    // entry cycle OwnSeedStage + 2, the registered road selection
    input logic                             road_bank_i,
    input pair_e                            road_pair_i,
    input hit_addr_t [1:0]                  road_home_end_i,
    input road_hit_t [1:0][NumRoadHits-1:0] inner_road_i,     // layers 0 and 1

    // entry cycle OwnViewStage
    input own_view_t view_i,

    output own_fit_t own_o
);

  localparam int unsigned DiffW = ZW + 1;
  localparam int unsigned KShift = 12;
  localparam int unsigned ProductW = DiffW + KShift + 2;
  localparam int unsigned PointW = ProductW - KShift;
  localparam int unsigned CmpW = PointW + 2;
  localparam int unsigned EdgeW = PhiW + 3;
  localparam int unsigned Margin = 4;  // mm, table rounding, K[1] error and the shift
  localparam int unsigned FullHome = HomeBase + 8;  // home_end with eight home hits
  localparam int unsigned NumInner = 1 + NumRoadHits;  // the seed's inner hit, hits A and B
  localparam int unsigned SeedWait = OwnViewStage - OwnSeedStage - 2;
  localparam int unsigned RoadWait = 2;  // the road hits' sums are two cycles behind
  localparam int unsigned PointMargin = 2;  // grid points beyond the live lanes
  localparam int unsigned GridSumW = GridW + 2;

  typedef logic signed [DiffW-1:0] diff_t;
  typedef logic signed [ProductW-1:0] product_t;
  typedef logic signed [PointW-1:0] point_t;
  typedef logic signed [CmpW-1:0] cmp_t;
  typedef logic signed [EdgeW-1:0] edge_t;

  // round(2^12 * 1000 / 370); layer 0 is an exact factor of 4
  localparam product_t KLayer1 = product_t'(11070);

  // grid points g_lo and g_hi of the phi test
  typedef struct packed {
    grid_t lo;
    grid_t hi;
  } points_t;

  // D[p][g_lo] and D[p][g_hi] of one pair
  typedef struct packed {
    const_t lo;
    const_t hi;
  } pair_consts_t;

  // one inner hit after its adds
  typedef struct packed {
    logic  present;
    src_e  src;
    logic  layer_one;
    logic  full;        // eight home hits in the hit's layer
    edge_t lead_wide;   // I.lead + maxw[L] + maxw[5]
    edge_t trail_wide;  // I.trail - maxw[L] - maxw[5]
    edge_t far_left;    // I.trail - maxw[L]
    edge_t far_right;   // I.lead + maxw[L]
    diff_t d_lo;        // I.z_lo - z0_max
    diff_t d_hi;        // I.z_hi - z0_min
    diff_t base_lo;     // z0_max - margin
    diff_t base_hi;     // z0_min + margin
  } inner_sum_t;

  // the same after the scaling
  typedef struct packed {
    logic   present;
    src_e   src;
    logic   layer_one;
    logic   full;
    edge_t  top;        // I.lead + maxw[L] + maxw[5] + D[p][g_hi]
    edge_t  bottom;     // I.trail - maxw[L] - maxw[5] + D[p][g_lo]
    edge_t  far_left;
    edge_t  far_right;
    point_t p_lo;       // (K[L] * d_lo) >>> 12
    point_t p_hi;
    diff_t  base_lo;
    diff_t  base_hi;
  } inner_bound_t;

  typedef struct packed {
    logic [NumSides-1:0] recv;
    logic [NumSides-1:0] fit;
  } inner_result_t;

  // ==========================================================================
  // ARITHMETIC
  // ==========================================================================
  // The sign bits are repeated by hand, as in the cot(theta) test.
  function automatic diff_t diff_of(z_t value);
    return {value[ZW-1], value};
  endfunction

  function automatic edge_t edge_of(phi_t value);
    return {3'b000, value};
  endfunction

  function automatic edge_t edge_of_width(logic [TolW-1:0] value);
    return {{(EdgeW - TolW) {1'b0}}, value};
  endfunction

  function automatic edge_t edge_of_const(const_t value);
    return {{(EdgeW - ConstW) {value[ConstW-1]}}, value};
  endfunction

  function automatic cmp_t cmp_of_z(z_t value);
    return {{(CmpW - ZW) {value[ZW-1]}}, value};
  endfunction

  function automatic cmp_t cmp_of_diff(diff_t value);
    return {{(CmpW - DiffW) {value[DiffW-1]}}, value};
  endfunction

  function automatic cmp_t cmp_of_point(point_t value);
    return {{(CmpW - PointW) {value[PointW-1]}}, value};
  endfunction

  // The low bits of the product are dropped by the shift.
  // verilator lint_off UNUSEDSIGNAL
  function automatic point_t scale(diff_t value, logic layer_one);
    product_t wide;
    product_t product;
    wide = {{(ProductW - DiffW) {value[DiffW-1]}}, value};
    if (layer_one) begin
      product = wide * KLayer1;
      return product[ProductW-1:KShift];
    end
    return {value, 2'b00};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // The whole grid for P2 and wide seeds, otherwise the live lanes and two
  // points on either side.
  function automatic points_t points_of(pair_e pair, logic wide, grid_t base,
                                        logic [NumLanes-1:0] live);
    points_t                    points;
    lane_t                      first;
    lane_t                      last;
    logic signed [GridSumW-1:0] low;
    logic signed [GridSumW-1:0] high;

    first = '0;
    last  = '0;
    for (int k = NumLanes - 1; k >= 0; k--) begin
      if (live[k]) first = lane_t'(k);
    end
    for (int k = 0; k < NumLanes; k++) begin
      if (live[k]) last = lane_t'(k);
    end

    low = GridSumW'(base) + GridSumW'(first) - GridSumW'(PointMargin);
    high = GridSumW'(base) + GridSumW'(last) + GridSumW'(PointMargin);
    points.lo = (low < 0) ? '0 : grid_t'(low);
    points.hi = (high > GridSumW'(NumGrid - 1)) ? grid_t'(NumGrid - 1) : grid_t'(high);

    if ((pair == PairP2) || wide) begin
      points.lo = '0;
      points.hi = grid_t'(NumGrid - 1);
    end
    return points;
  endfunction

  // Both edges of the inner hit widened by its own maxw and the anchor's, the
  // z differences and the receiving limits of one inner hit of layer L.
  function automatic inner_sum_t inner_sum(logic present, src_e src, phi_t lead, phi_t trail,
                                           z_t z_lo, z_t z_hi, logic layer_one, hit_addr_t home_end,
                                           logic [TolW-1:0] max_width,
                                           logic [TolW-1:0] anchor_width, z_t z0_min, z_t z0_max);
    inner_sum_t sum;
    sum.present    = present;
    sum.src        = src;
    sum.layer_one  = layer_one;
    sum.full       = home_end >= hit_addr_t'(FullHome);
    sum.lead_wide  = edge_of(lead) + edge_of_width(max_width) + edge_of_width(anchor_width);
    sum.trail_wide = edge_of(trail) - edge_of_width(max_width) - edge_of_width(anchor_width);
    sum.far_left   = edge_of(trail) - edge_of_width(max_width);
    sum.far_right  = edge_of(lead) + edge_of_width(max_width);
    sum.d_lo       = diff_of(z_lo) - diff_of(z0_max);
    sum.d_hi       = diff_of(z_hi) - diff_of(z0_min);
    sum.base_lo    = diff_of(z0_max) - diff_t'(Margin);
    sum.base_hi    = diff_of(z0_min) + diff_t'(Margin);
    return sum;
  endfunction

  function automatic inner_bound_t inner_bound(inner_sum_t sum, pair_consts_t consts);
    inner_bound_t bound;
    bound.present   = sum.present;
    bound.src       = sum.src;
    bound.layer_one = sum.layer_one;
    bound.full      = sum.full;
    bound.top       = sum.lead_wide + edge_of_const(consts.hi);
    bound.bottom    = sum.trail_wide + edge_of_const(consts.lo);
    bound.far_left  = sum.far_left;
    bound.far_right = sum.far_right;
    bound.p_lo      = scale(sum.d_lo, sum.layer_one);
    bound.p_hi      = scale(sum.d_hi, sum.layer_one);
    bound.base_lo   = sum.base_lo;
    bound.base_hi   = sum.base_hi;
    return bound;
  endfunction

  // Whether each neighbor can have received the hit, and whether a hit of
  // that neighbor's list fits it in phi and z.
  function automatic inner_result_t inner_test(inner_bound_t bound, own_view_t view);
    inner_result_t result;
    home_lead_t    lead;
    cmp_t          reach_lo;
    cmp_t          reach_hi;
    logic          home;
    logic          left_near;
    logic          right_near;

    lead = view.lead[bound.layer_one];
    home = bound.src == SrcHome;
    reach_lo = cmp_of_point(bound.p_lo) + cmp_of_diff(bound.base_lo);
    reach_hi = cmp_of_point(bound.p_hi) + cmp_of_diff(bound.base_hi);

    // fewer than eight home hits lie past the widened hit on that side
    left_near = !(bound.full && (edge_of(lead.left) < bound.far_left));
    right_near = !(bound.full && (edge_of(lead.right) > bound.far_right));

    result.recv[0] = bound.present && ((bound.src == SrcLeft) || (home && left_near));
    result.recv[1] = bound.present && ((bound.src == SrcRight) || (home && right_near));

    for (int side = 0; side < NumSides; side++) begin
      logic any;
      any = 1'b0;
      for (int slot = 0; slot < NumBanks; slot++) begin
        nbr_hit_t hit;
        logic     in_phi;
        logic     in_z;
        hit    = view.list[side][slot];
        in_phi = (edge_of(hit.trail) <= bound.top) && (edge_of(hit.lead) >= bound.bottom);
        in_z   = (cmp_of_z(hit.z_hi) >= reach_lo) && (cmp_of_z(hit.z_lo) <= reach_hi);
        any |= hit.valid && in_phi && in_z;
      end
      result.fit[side] = result.recv[side] && any;
    end
    return result;
  endfunction

  // ==========================================================================
  // CYCLES 7 TO 10: SEED INNER HIT AND PAIR CONSTANTS
  // ==========================================================================
  logic                      seed_one;  // the seed's inner hit is in layer 1
  points_t                   points_d;
  points_t                   points_q;
  inner_sum_t                seed_sum_d;
  inner_sum_t                seed_sum_q;
  logic                      seed_bank_q;
  inner_bound_t [SeedWait:0] seed_bound_q;
  pair_consts_t [       1:0] consts;  // layers 0 and 1
  pair_consts_t [RoadWait:1] road_consts_q;

  assign seed_one = (inner_layer(seed_pair_i) == layer_t'(1));
  assign points_d = points_of(seed_pair_i, seed_wide_i, seed_base_i, seed_live_i);
  assign seed_sum_d = inner_sum(
      1'b1,
      seed_inner_i.src,
      seed_inner_i.lead,
      seed_inner_i.trail,
      seed_inner_i.z_lo,
      seed_inner_i.z_hi,
      seed_one,
      seed_home_end_i[seed_one],
      max_width_i[seed_bank_i][seed_one],
      anchor_width_i[seed_bank_i],
      z0_min_i[seed_bank_i],
      z0_max_i[seed_bank_i]
  );

  // Both layers' constants are picked once per seed, because hits A and B
  // share the points and the layer. The other layer's pair waits for them.
  always_comb begin
    for (int layer = 0; layer < 2; layer++) begin
      consts[layer].lo = seedc_i[seed_bank_q][layer][points_q.lo];
      consts[layer].hi = seedc_i[seed_bank_q][layer][points_q.hi];
    end
  end

  always_ff @(posedge clk_i) begin
    points_q         <= points_d;
    seed_sum_q       <= seed_sum_d;
    seed_bank_q      <= seed_bank_i;
    seed_bound_q[0]  <= inner_bound(seed_sum_q, consts[seed_sum_q.layer_one]);
    road_consts_q[1] <= consts[!seed_sum_q.layer_one];
    for (int stage = 2; stage <= RoadWait; stage++) begin
      road_consts_q[stage] <= road_consts_q[stage-1];
    end
    for (int stage = 1; stage <= SeedWait; stage++) begin
      seed_bound_q[stage] <= seed_bound_q[stage-1];
    end
  end

  // ==========================================================================
  // CYCLES 9 AND 10: HITS A AND B OF THE OTHER INNER LAYER
  // ==========================================================================
  logic                                            road_one;  // hits A and B are of layer 1
  road_hit_t    [NumRoadHits-1:0]                  road_hits;
  inner_sum_t   [NumRoadHits-1:0]                  road_sum_d;
  inner_sum_t   [NumRoadHits-1:0]                  road_sum_q;
  inner_bound_t [NumRoadHits-1:0]                  road_bound_q;
  hit_addr_t    [            2:1][NumRoadHits-1:0] road_addr_q;

  assign road_one  = (other_inner_layer(road_pair_i) == layer_t'(1));
  assign road_hits = inner_road_i[road_one];

  always_comb begin
    for (int hit = 0; hit < NumRoadHits; hit++) begin
      road_sum_d[hit] = inner_sum(
        road_hits[hit].valid,
        road_hits[hit].src,
        road_hits[hit].lead,
        road_hits[hit].trail,
        road_hits[hit].z_lo,
        road_hits[hit].z_hi,
        road_one,
        road_home_end_i[road_one],
        max_width_i[road_bank_i][road_one],
        anchor_width_i[road_bank_i],
        z0_min_i[road_bank_i],
        z0_max_i[road_bank_i]
      );
    end
  end

  always_ff @(posedge clk_i) begin
    road_sum_q     <= road_sum_d;
    road_addr_q[2] <= road_addr_q[1];
    for (int hit = 0; hit < NumRoadHits; hit++) begin
      road_bound_q[hit]   <= inner_bound(road_sum_q[hit], road_consts_q[RoadWait]);
      road_addr_q[1][hit] <= road_hits[hit].addr;
    end
  end

  // ==========================================================================
  // CYCLE 11: LIST TESTS AND OUTPUT
  // ==========================================================================
  inner_bound_t  [NumInner-1:0] bound;
  inner_result_t [NumInner-1:0] result;
  own_fit_t                     own_d;

  assign bound = {road_bound_q, seed_bound_q[SeedWait]};

  always_comb begin
    for (int inner = 0; inner < NumInner; inner++) begin
      result[inner] = inner_test(bound[inner], view_i);
    end

    own_d                 = '0;
    own_d.road_addr       = road_addr_q[2];
    own_d.left.seed_recv  = result[0].recv[0];
    own_d.left.seed_fit   = result[0].fit[0];
    own_d.right.seed_recv = result[0].recv[1];
    own_d.right.seed_fit  = result[0].fit[1];
    for (int hit = 0; hit < NumRoadHits; hit++) begin
      own_d.left.road_recv[hit]  = result[1+hit].recv[0];
      own_d.left.road_fit[hit]   = result[1+hit].fit[0];
      own_d.right.road_recv[hit] = result[1+hit].recv[1];
      own_d.right.road_fit[hit]  = result[1+hit].fit[1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_o <= '0;
    end else begin
      own_o <= own_d;
    end
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  logic [NumSides-1:0] list_any;

  always_comb begin
    for (int side = 0; side < NumSides; side++) begin
      list_any[side] = 1'b0;
      for (int slot = 0; slot < NumBanks; slot++) begin
        list_any[side] |= view_i.list[side][slot].valid;
      end
    end
  end

  logic whole_grid;

  assign whole_grid = (points_q.lo == '0) && (points_q.hi == grid_t'(NumGrid - 1));

  `WAC_ASSERT(OwnPointsOrdered, (|seed_live_i) |=> (points_q.lo <= points_q.hi))
  `WAC_ASSERT(OwnWholeGrid, ((seed_pair_i == PairP2) || seed_wide_i) |=> whole_grid)
  // The road hits' constants were picked for the seed two cycles ahead.
  `WAC_ASSERT(OwnRoadPairInStep, road_pair_i == $past(seed_pair_i, RoadWait))
  `WAC_ASSERT(OwnRoadBankInStep, road_bank_i == $past(seed_bank_i, RoadWait))

  // Both scalings keep the order of an ordered extent.
  `WAC_ASSERT(
      OwnSeedReachOrdered,
      (seed_sum_q.d_lo <= seed_sum_q.d_hi) |=> (seed_bound_q[0].p_lo <= seed_bound_q[0].p_hi))
  `WAC_ASSERT_NEVER(OwnLeftFitWithoutList,
                    (own_d.left.seed_fit || (|own_d.left.road_fit)) && !list_any[0])
  `WAC_ASSERT_NEVER(OwnRightFitWithoutList,
                    (own_d.right.seed_fit || (|own_d.right.road_fit)) && !list_any[1])

  if (SeedWait < 1) begin : gen_own_timing
    $error("seed ownership bounds are later than the list test");
  end

endmodule
