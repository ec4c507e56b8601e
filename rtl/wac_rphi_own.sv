// Ownership test of a seed's neighbor layer-5 reads against its inner hits.
`include "wac_assert.svh"

module wac_rphi_own
  import wac_pkg::*;
  import wac_rphi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input z_t [NumBanksCfg-1:0] z0_min_i,
    input z_t [NumBanksCfg-1:0] z0_max_i,

    // Only the edges and z extents of the hits are used.
    // verilator lint_off UNUSEDSIGNAL
    // entry cycle OwnSeedStage
    input logic    seed_bank_i,
    input pair_e   seed_pair_i,
    input hit_t    seed_inner_i,
    input window_t seed_window_i,  // layer 5

    // entry cycle OwnSeedStage + 1, the layer-5 road response
    input logic                   read_bank_i,
    input hit_t    [NumReads-1:0] reads_i,
    input window_t                road_window_i, // layer 5
    // verilator lint_on UNUSEDSIGNAL

    // entry cycle OwnSeedStage + 2, the registered road selection
    input logic                                      road_bank_i,
    input pair_e                                     road_pair_i,
    input logic      [NumReads-1:0]                  left_reads_i,   // in the run, from the left
    input logic      [NumReads-1:0]                  right_reads_i,
    input road_hit_t [         1:0][NumRoadHits-1:0] inner_road_i,   // layers 0 and 1

    output own_fit_t own_o
);

  localparam int unsigned DiffW = ZW + 1;
  localparam int unsigned ReadW = ZW + 2;
  localparam int unsigned KShift = 12;
  localparam int unsigned ProductW = DiffW + KShift + 2;
  localparam int unsigned PointW = ProductW - KShift;
  localparam int unsigned CmpW = PointW + 1;
  localparam int unsigned EdgeW = Phi0W + 1;
  localparam int unsigned Margin = 4;  // mm, table rounding, K[1] error and the shift

  typedef logic signed [DiffW-1:0] diff_t;
  typedef logic signed [ReadW-1:0] read_t;
  typedef logic signed [ProductW-1:0] product_t;
  typedef logic signed [PointW-1:0] point_t;
  typedef logic signed [CmpW-1:0] cmp_t;
  typedef logic signed [EdgeW-1:0] edge_t;

  // round(2^12 * 1000 / 370); layer 0 is an exact factor of 4
  localparam product_t KLayer1 = product_t'(11070);

  typedef struct packed {
    diff_t lo;  // I.z_lo - z0_max
    diff_t hi;  // I.z_hi - z0_min
    logic layer_one;
  } diff_pair_t;

  typedef struct packed {
    point_t lo;
    point_t hi;
  } point_pair_t;

  typedef struct packed {
    edge_t top;     // win_hi + I.trail - I.lead
    edge_t bottom;  // win_lo - I.trail + I.lead
  } phi_reach_t;

  // ==========================================================================
  // ARITHMETIC
  // ==========================================================================
  // The sign bits are repeated by hand, as in the cot(theta) test.
  function automatic diff_t diff_z(z_t a, z_t b);
    return {a[ZW-1], a} - {b[ZW-1], b};
  endfunction

  function automatic read_t read_offset(z_t a, z_t b, logic add_margin);
    read_t sum;
    sum = {{2{a[ZW-1]}}, a} - {{2{b[ZW-1]}}, b};
    return add_margin ? sum + read_t'(Margin) : sum - read_t'(Margin);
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

  function automatic cmp_t cmp_read(read_t value);
    return {{(CmpW - ReadW) {value[ReadW-1]}}, value};
  endfunction

  function automatic cmp_t cmp_point(point_t value);
    return {value[PointW-1], value};
  endfunction

  function automatic edge_t edge_of(phi_t value);
    return {3'b000, value};
  endfunction

  function automatic edge_t edge_of_phi0(phi0_t value);
    return {value[Phi0W-1], value};
  endfunction

  function automatic diff_pair_t diffs(z_t lo, z_t hi, logic bank, logic layer_one,
                                       z_t [NumBanksCfg-1:0] z0_min, z_t [NumBanksCfg-1:0] z0_max);
    diff_pair_t pair;
    pair.lo = diff_z(lo, z0_max[bank]);
    pair.hi = diff_z(hi, z0_min[bank]);
    pair.layer_one = layer_one;
    return pair;
  endfunction

  function automatic point_pair_t points(diff_pair_t pair);
    point_pair_t reach;
    reach.lo = scale(pair.lo, pair.layer_one);
    reach.hi = scale(pair.hi, pair.layer_one);
    return reach;
  endfunction

  // The layer-5 window widened on both sides by the width of the inner hit.
  function automatic phi_reach_t phi_reach(phi_t lead, phi_t trail, window_t window);
    edge_t      width;
    phi_reach_t reach;
    width        = edge_of(trail) - edge_of(lead);
    reach.top    = edge_of_phi0(window.hi) + width;
    reach.bottom = edge_of_phi0(window.lo) - width;
    return reach;
  endfunction

  function automatic logic [NumReads-1:0] phi_fits(phi_reach_t reach, phi_t [NumReads-1:0] lead,
                                                   phi_t [NumReads-1:0] trail);
    logic [NumReads-1:0] fit;
    for (int read = 0; read < NumReads; read++) begin
      fit[read] = (edge_of(lead[read]) <= reach.top) && (edge_of(trail[read]) >= reach.bottom);
    end
    return fit;
  endfunction

  // A read fits in z when top >= reach_lo and bottom <= reach_hi, with the
  // window and the margin moved onto the read.
  function automatic logic [NumReads-1:0] z_fits(point_pair_t reach, read_t [NumReads-1:0] top,
                                                 read_t [NumReads-1:0] bottom);
    logic [NumReads-1:0] fit;
    for (int read = 0; read < NumReads; read++) begin
      fit[read] = (cmp_read(top[read]) >= cmp_point(reach.lo)) &&
          (cmp_read(bottom[read]) <= cmp_point(reach.hi));
    end
    return fit;
  endfunction

  // ==========================================================================
  // CYCLE 7: SEED INNER HIT
  // ==========================================================================
  logic       seed_one;  // the seed's inner hit is in layer 1
  diff_pair_t seed_diff_d;
  phi_reach_t seed_phi_d;

  assign seed_one = (inner_layer(seed_pair_i) == layer_t'(1));
  assign seed_diff_d = diffs(
      seed_inner_i.z_lo, seed_inner_i.z_hi, seed_bank_i, seed_one, z0_min_i, z0_max_i
  );
  assign seed_phi_d = phi_reach(seed_inner_i.lead, seed_inner_i.trail, seed_window_i);

  diff_pair_t seed_diff_q;
  phi_reach_t seed_phi_q;

  always_ff @(posedge clk_i) begin
    seed_diff_q <= seed_diff_d;
    seed_phi_q  <= seed_phi_d;
  end

  // ==========================================================================
  // CYCLE 8: READS, SEED PRODUCTS AND PHI TEST
  // ==========================================================================
  phi_t  [NumReads-1:0] read_lead;
  phi_t  [NumReads-1:0] read_trail;
  read_t [NumReads-1:0] top_d;
  read_t [NumReads-1:0] bottom_d;

  always_comb begin
    for (int read = 0; read < NumReads; read++) begin
      read_lead[read]  = reads_i[read].lead;
      read_trail[read] = reads_i[read].trail;
      top_d[read]      = read_offset(reads_i[read].z_hi, z0_max_i[read_bank_i], 1'b1);
      bottom_d[read]   = read_offset(reads_i[read].z_lo, z0_min_i[read_bank_i], 1'b0);
    end
  end

  window_t                                  road_window_q;
  phi_t        [NumReads-1:0]               read_lead_q;
  phi_t        [NumReads-1:0]               read_trail_q;
  read_t       [         3:1][NumReads-1:0] top_q;
  read_t       [         3:1][NumReads-1:0] bottom_q;
  point_pair_t                              seed_point_q;
  logic        [NumReads-1:0]               seed_phi_fit_q;

  always_ff @(posedge clk_i) begin
    road_window_q  <= road_window_i;
    read_lead_q    <= read_lead;
    read_trail_q   <= read_trail;
    top_q[1]       <= top_d;
    bottom_q[1]    <= bottom_d;
    seed_point_q   <= points(seed_diff_q);
    seed_phi_fit_q <= phi_fits(seed_phi_q, read_lead, read_trail);
    for (int stage = 2; stage <= 3; stage++) begin
      top_q[stage]    <= top_q[stage-1];
      bottom_q[stage] <= bottom_q[stage-1];
    end
  end

  // ==========================================================================
  // CYCLE 9: SEED FITS, HITS A AND B OF THE OTHER INNER LAYER
  // ==========================================================================
  logic [NumReads-1:0] seed_fit;
  logic [         3:2] seed_left_q;
  logic [         3:2] seed_right_q;

  assign seed_fit = seed_phi_fit_q & z_fits(seed_point_q, top_q[1], bottom_q[1]);

  always_ff @(posedge clk_i) begin
    seed_left_q[2]  <= |(seed_fit & left_reads_i);
    seed_right_q[2] <= |(seed_fit & right_reads_i);
    seed_left_q[3]  <= seed_left_q[2];
    seed_right_q[3] <= seed_right_q[2];
  end

  logic                                       road_one;  // hits A and B are of layer 1
  road_hit_t  [NumRoadHits-1:0]               road_hits;
  diff_pair_t [NumRoadHits-1:0]               road_diff_d;
  logic       [NumRoadHits-1:0][NumReads-1:0] road_phi_fit_d;

  assign road_one  = (other_inner_layer(road_pair_i) == layer_t'(1));
  assign road_hits = inner_road_i[road_one];

  always_comb begin
    for (int hit = 0; hit < NumRoadHits; hit++) begin
      phi_reach_t reach;
      road_diff_d[hit] = diffs(road_hits[hit].z_lo, road_hits[hit].z_hi, road_bank_i, road_one,
                               z0_min_i, z0_max_i);
      reach = phi_reach(road_hits[hit].lead, road_hits[hit].trail, road_window_q);
      road_phi_fit_d[hit] = phi_fits(reach, read_lead_q, read_trail_q);
    end
  end

  // ==========================================================================
  // CYCLES 10 AND 11: PRODUCTS OF HITS A AND B
  // ==========================================================================
  diff_pair_t  [NumRoadHits-1:0]                                road_diff_q;
  point_pair_t [NumRoadHits-1:0]                                road_point_q;
  logic        [            3:2][NumRoadHits-1:0]               road_valid_q;
  hit_addr_t   [            3:2][NumRoadHits-1:0]               road_addr_q;
  logic        [            3:2][NumRoadHits-1:0][NumReads-1:0] road_phi_fit_q;
  logic        [            3:2][   NumReads-1:0]               left_q;
  logic        [            3:2][   NumReads-1:0]               right_q;

  always_ff @(posedge clk_i) begin
    road_diff_q       <= road_diff_d;
    road_phi_fit_q[2] <= road_phi_fit_d;
    road_phi_fit_q[3] <= road_phi_fit_q[2];
    left_q[2]         <= left_reads_i;
    right_q[2]        <= right_reads_i;
    left_q[3]         <= left_q[2];
    right_q[3]        <= right_q[2];
    for (int hit = 0; hit < NumRoadHits; hit++) begin
      road_valid_q[2][hit] <= road_hits[hit].valid;
      road_addr_q[2][hit]  <= road_hits[hit].addr;
      road_point_q[hit]    <= points(road_diff_q[hit]);
    end
    road_valid_q[3] <= road_valid_q[2];
    road_addr_q[3]  <= road_addr_q[2];
  end

  // ==========================================================================
  // CYCLE 11: ROAD FITS AND OUTPUT
  // ==========================================================================
  own_fit_t own_d;

  always_comb begin
    own_d            = '0;
    own_d.left.seed  = seed_left_q[3];
    own_d.right.seed = seed_right_q[3];
    own_d.road_addr  = road_addr_q[3];
    for (int hit = 0; hit < NumRoadHits; hit++) begin
      logic [NumReads-1:0] fit;
      fit = road_phi_fit_q[3][hit] & z_fits(road_point_q[hit], top_q[3], bottom_q[3]);
      own_d.left.road[hit] = road_valid_q[3][hit] && |(fit & left_q[3]);
      own_d.right.road[hit] = road_valid_q[3][hit] && |(fit & right_q[3]);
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
  // Both scalings keep the order of an ordered extent.
  `WAC_ASSERT(OwnSeedReachOrdered,
              (seed_diff_q.lo <= seed_diff_q.hi) |=> (seed_point_q.lo <= seed_point_q.hi))
  `WAC_ASSERT_NEVER(OwnLeftWithoutRead, (|own_d.left.road) && !(|left_q[3]))
  `WAC_ASSERT_NEVER(OwnRightWithoutRead, (|own_d.right.road) && !(|right_q[3]))

endmodule
