// Ownership test of a seed's inner hits against both neighbors' layer-5 lists.
`include "wac_assert.svh"

module wac_rphi_own
  import wac_pkg::*;
  import wac_rphi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input z_t         [NumBanksCfg-1:0]                     z0_min_i,
    input z_t         [NumBanksCfg-1:0]                     z0_max_i,
    input logic       [NumBanksCfg-1:0][     1:0][TolW-1:0] max_width_i,     // layers 0 and 1
    input logic       [NumBanksCfg-1:0][TolW-1:0]           anchor_width_i,  // layer 5
    input grid_ends_t [NumBanksCfg-1:0][     1:0]           seed_ends_i,     // pairs P0 and P1
    input phi_t       [NumBanksCfg-1:0][     1:0]           home_i,          // home_lo, home_hi

    // Only the edges, z extents and source of a hit are used.
    // verilator lint_off UNUSEDSIGNAL
    // entry cycle OwnSeedStage
    input logic            seed_bank_i,
    input pair_e           seed_pair_i,
    input hit_t            seed_inner_i,
    input window_t         seed_window_i,   // layer 5
    input hit_addr_t [1:0] seed_home_end_i, // layers 0 and 1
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

  typedef logic signed [DiffW-1:0] diff_t;
  typedef logic signed [ProductW-1:0] product_t;
  typedef logic signed [PointW-1:0] point_t;
  typedef logic signed [CmpW-1:0] cmp_t;
  typedef logic signed [EdgeW-1:0] edge_t;

  // round(2^12 * 1000 / 370); layer 0 is an exact factor of 4
  localparam product_t KLayer1 = product_t'(11070);

  // what the bounds add to the terms, the layer-5 window or D[p][31] and D[p][0]
  typedef struct packed {
    edge_t top;
    edge_t bottom;
  } offset_t;

  // one inner hit after its adds
  typedef struct packed {
    logic  present;
    src_e  src;
    logic  layer_one;
    logic  full;         // eight home hits in the hit's layer
    edge_t top_term;     // I.lead + maxw[L] + maxw[5], or w = I.trail - I.lead
    edge_t bottom_term;  // I.trail - maxw[L] - maxw[5], or -w
    edge_t far_left;     // I.trail - maxw[L]
    edge_t far_right;    // I.lead + maxw[L]
    diff_t d_lo;         // I.z_lo - z0_max
    diff_t d_hi;         // I.z_hi - z0_min
    diff_t base_lo;      // z0_max - margin
    diff_t base_hi;      // z0_min + margin
  } inner_sum_t;

  // the same after the scaling
  typedef struct packed {
    logic   present;
    src_e   src;
    logic   layer_one;
    logic   full;
    edge_t  top;
    edge_t  bottom;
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

  function automatic edge_t edge_of_phi0(phi0_t value);
    return {{(EdgeW - Phi0W) {value[Phi0W-1]}}, value};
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

  // P0 and P1 take the layer-5 window test, P2 the whole-grid test.
  function automatic logic window_test(pair_e pair);
    return pair != PairP2;
  endfunction

  // The phi terms of one inner hit of layer L, its z differences and its
  // receiving limits. The whole-grid test widens both edges by the hit's own
  // maxw and the anchor's, and the window test takes the width of the hit.
  function automatic inner_sum_t inner_sum(logic present, src_e src, phi_t lead, phi_t trail,
                                           z_t z_lo, z_t z_hi, logic layer_one, logic window,
                                           hit_addr_t home_end, logic [TolW-1:0] max_width,
                                           logic [TolW-1:0] anchor_width, z_t z0_min, z_t z0_max);
    inner_sum_t sum;
    edge_t      width;
    width           = edge_of(trail) - edge_of(lead);
    sum.present     = present;
    sum.src         = src;
    sum.layer_one   = layer_one;
    sum.full        = home_end >= hit_addr_t'(FullHome);
    sum.top_term    = edge_of(lead) + edge_of_width(max_width) + edge_of_width(anchor_width);
    sum.bottom_term = edge_of(trail) - edge_of_width(max_width) - edge_of_width(anchor_width);
    if (window) begin
      sum.top_term    = width;
      sum.bottom_term = -width;
    end
    sum.far_left  = edge_of(trail) - edge_of_width(max_width);
    sum.far_right = edge_of(lead) + edge_of_width(max_width);
    sum.d_lo      = diff_of(z_lo) - diff_of(z0_max);
    sum.d_hi      = diff_of(z_hi) - diff_of(z0_min);
    sum.base_lo   = diff_of(z0_max) - diff_t'(Margin);
    sum.base_hi   = diff_of(z0_min) + diff_t'(Margin);
    return sum;
  endfunction

  function automatic offset_t offset_of(logic window, window_t layer5, grid_ends_t ends);
    offset_t offset;
    if (window) begin
      offset = {edge_of_phi0(layer5.hi), edge_of_phi0(layer5.lo)};
    end else begin
      offset = {edge_of_const(ends.hi), edge_of_const(ends.lo)};
    end
    return offset;
  endfunction

  function automatic inner_bound_t inner_bound(inner_sum_t sum, offset_t offset);
    inner_bound_t bound;
    bound.present   = sum.present;
    bound.src       = sum.src;
    bound.layer_one = sum.layer_one;
    bound.full      = sum.full;
    bound.top       = sum.top_term + offset.top;
    bound.bottom    = sum.bottom_term + offset.bottom;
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
  // CYCLES 7 TO 10: SEED INNER HIT AND OFFSETS
  // ==========================================================================
  logic                                      seed_one;  // the seed's inner hit is in layer 1
  logic                                      seed_window_test;
  inner_sum_t                                seed_sum_d;
  inner_sum_t                                seed_sum_q;
  logic                                      seed_bank_q;
  window_t                                   seed_window_q;
  logic                                      sum_window_q;  // the window test, beside seed_sum_q
  logic         [  SeedWait:0]               bound_window_q;  // and beside seed_bound_q
  logic         [NumSides-1:0]               cross_d;  // the layer-5 window passes each boundary
  logic         [NumSides-1:0]               cross_q;
  logic         [  SeedWait:0][NumSides-1:0] bound_cross_q;
  window_t      [  SeedWait:0]               bound_layer5_q;
  inner_bound_t [  SeedWait:0]               seed_bound_q;
  offset_t      [         1:0]               offset;  // layers 0 and 1
  offset_t      [  RoadWait:1]               road_offset_q;

  assign seed_one = (inner_layer(seed_pair_i) == layer_t'(1));
  assign seed_window_test = window_test(seed_pair_i);
  assign seed_sum_d = inner_sum(
      1'b1,
      seed_inner_i.src,
      seed_inner_i.lead,
      seed_inner_i.trail,
      seed_inner_i.z_lo,
      seed_inner_i.z_hi,
      seed_one,
      seed_window_test,
      seed_home_end_i[seed_one],
      max_width_i[seed_bank_i][seed_one],
      anchor_width_i[seed_bank_i],
      z0_min_i[seed_bank_i],
      z0_max_i[seed_bank_i]
  );

  assign cross_d[0] = edge_of_phi0(seed_window_i.lo) < edge_of(home_i[seed_bank_i][0]);
  assign cross_d[1] = edge_of_phi0(seed_window_i.hi) >= edge_of(home_i[seed_bank_i][1]);

  // Both layers' offsets are formed once per seed, because hits A and B share
  // the test and the layer. The other layer's offset waits for them.
  always_comb begin
    for (int layer = 0; layer < 2; layer++) begin
      offset[layer] = offset_of(sum_window_q, seed_window_q, seed_ends_i[seed_bank_q][layer]);
    end
  end

  always_ff @(posedge clk_i) begin
    seed_sum_q        <= seed_sum_d;
    seed_bank_q       <= seed_bank_i;
    seed_window_q     <= seed_window_i;
    sum_window_q      <= seed_window_test;
    cross_q           <= cross_d;
    bound_cross_q[0]  <= cross_q;
    bound_layer5_q[0] <= seed_window_q;
    seed_bound_q[0]   <= inner_bound(seed_sum_q, offset[seed_sum_q.layer_one]);
    bound_window_q[0] <= sum_window_q;
    road_offset_q[1]  <= offset[!seed_sum_q.layer_one];
    for (int stage = 2; stage <= RoadWait; stage++) begin
      road_offset_q[stage] <= road_offset_q[stage-1];
    end
    for (int stage = 1; stage <= SeedWait; stage++) begin
      seed_bound_q[stage]   <= seed_bound_q[stage-1];
      bound_window_q[stage] <= bound_window_q[stage-1];
      bound_cross_q[stage]  <= bound_cross_q[stage-1];
      bound_layer5_q[stage] <= bound_layer5_q[stage-1];
    end
  end

  // ==========================================================================
  // CYCLES 9 AND 10: HITS A AND B OF THE OTHER INNER LAYER
  // ==========================================================================
  logic                                            road_one;  // hits A and B are of layer 1
  logic                                            road_window_test;
  road_hit_t    [NumRoadHits-1:0]                  road_hits;
  inner_sum_t   [NumRoadHits-1:0]                  road_sum_d;
  inner_sum_t   [NumRoadHits-1:0]                  road_sum_q;
  inner_bound_t [NumRoadHits-1:0]                  road_bound_q;
  hit_addr_t    [            2:1][NumRoadHits-1:0] road_addr_q;

  assign road_one = (other_inner_layer(road_pair_i) == layer_t'(1));
  assign road_hits = inner_road_i[road_one];
  assign road_window_test = window_test(road_pair_i);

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
        road_window_test,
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
      road_bound_q[hit]   <= inner_bound(road_sum_q[hit], road_offset_q[RoadWait]);
      road_addr_q[1][hit] <= road_hits[hit].addr;
    end
  end

  // ==========================================================================
  // CYCLE 11: LIST TESTS AND OUTPUT
  // ==========================================================================
  inner_bound_t  [NumInner-1:0] bound;
  own_view_t                    view;
  inner_result_t [NumInner-1:0] result;
  logic          [NumSides-1:0] meets;  // a list hit overlaps the layer-5 window
  edge_t                        layer5_lo;
  edge_t                        layer5_hi;
  own_fit_t                     own_d;

  assign bound = {road_bound_q, seed_bound_q[SeedWait]};
  assign layer5_lo = edge_of_phi0(bound_layer5_q[SeedWait].lo);
  assign layer5_hi = edge_of_phi0(bound_layer5_q[SeedWait].hi);

  // The window test compares h.lead with top and h.trail with bottom, so the
  // list hits' edges are swapped for it once, for all three inner hits.
  always_comb begin
    view = view_i;
    for (int side = 0; side < NumSides; side++) begin
      for (int slot = 0; slot < NumBanks; slot++) begin
        if (bound_window_q[SeedWait]) begin
          view.list[side][slot].lead  = view_i.list[side][slot].trail;
          view.list[side][slot].trail = view_i.list[side][slot].lead;
        end
      end
    end
  end

  always_comb begin
    for (int inner = 0; inner < NumInner; inner++) begin
      result[inner] = inner_test(bound[inner], view);
    end

    for (int side = 0; side < NumSides; side++) begin
      meets[side] = 1'b0;
      for (int slot = 0; slot < NumBanks; slot++) begin
        meets[side] |= view_i.list[side][slot].valid &&
            (edge_of(view_i.list[side][slot].lead) <= layer5_hi) &&
            (edge_of(view_i.list[side][slot].trail) >= layer5_lo);
      end
    end

    own_d                 = '0;
    own_d.road_addr       = road_addr_q[2];
    own_d.left.reach      = bound_cross_q[SeedWait][0] || meets[0];
    own_d.right.reach     = bound_cross_q[SeedWait][1] || meets[1];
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

  // The road hits' offset was formed for the seed two cycles ahead.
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
