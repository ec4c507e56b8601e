// One layer stage of the r-phi minmax: children, ranking, the best kept.
`include "wac_assert.svh"

module wac_rphi_stage
  import wac_pkg::*;
  import wac_rphi_pkg::*;
#(
    parameter int unsigned Layer  = 0,
    parameter int unsigned NumHyp = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input const_t [NumBanksCfg-1:0][NumGrid-1:0] rows_i,  // r-phi rows of this layer
    // Only the bank, pair and base of the seed are used here.
    // verilator lint_off UNUSEDSIGNAL
    input seed_info_t info_i,  // one cycle ahead of hyp_i
    // verilator lint_on UNUSEDSIGNAL
    input road_hit_t [NumRoadHits-1:0] road_i,
    input logic [NumHyp-1:0] hyp_valid_i,
    input hyp_t [NumHyp-1:0] hyp_i,
    input drop_count_t drops_i,
    output logic [NumHyp-1:0] hyp_valid_o,
    output hyp_t [NumHyp-1:0] hyp_o,
    output drop_count_t drops_o
);

  localparam int unsigned NumKinds = 1 + NumRoadHits;  // skip, hit A, hit B
  localparam int unsigned NumChildren = NumHyp * NumKinds;
  localparam int unsigned RankW = $clog2(NumChildren);
  localparam int unsigned ChildCountW = $clog2(NumChildren + 1);

  typedef logic [RankW-1:0] rank_t;
  typedef logic [ChildCountW-1:0] child_count_t;

  // hit of this layer against the lane constants
  typedef struct packed {
    logic        usable;
    hit_addr_t   addr;
    hold_t       hold;
    cand_point_t point;
    lanes_t      lead;    // lead - S per lane
    lanes_t      trail;   // trail - S per lane
    phi0_t       width;   // trail - lead
  } lane_hit_t;

  // lanes of a hit child whose bounds come from the hit
  typedef struct packed {
    logic [NumLanes-1:0] raise;  // mx from the hit lead
    logic [NumLanes-1:0] lower;  // mn from the hit trail
  } take_t;

  typedef struct packed {
    hit_count_t        hits;
    lane_count_t       lives;
    phi0_t [1:0]       widest;  // widest interval of lanes 0 to 3 and 4 to 7
    logic [HitAddrW:0] order;   // address of the hit taken, skip children first
  } child_key_t;

  function automatic logic wider(phi0_t [1:0] a, phi0_t [1:0] b);
    return ((a[0] > b[0]) && (a[0] > b[1])) || ((a[1] > b[0]) && (a[1] > b[1]));
  endfunction

  // Children are numbered parent by parent in rank order, so a full tie goes
  // to the lower number.
  function automatic logic better(child_key_t a, logic a_alive, child_key_t b, logic b_alive,
                                  logic a_first);
    if (a_alive != b_alive) return a_alive;
    if (a.hits != b.hits) return a.hits > b.hits;
    if (a.lives != b.lives) return a.lives > b.lives;
    if (wider(b.widest, a.widest)) return 1'b1;
    if (wider(a.widest, b.widest)) return 1'b0;
    if (a.order != b.order) return a.order < b.order;
    return a_first;
  endfunction

  // ==========================================================================
  // CYCLE 0: HIT EDGES PER LANE
  // ==========================================================================
  lane_hit_t [NumRoadHits-1:0] hit_d;

  always_comb begin
    const_t [NumLanes-1:0] consts;
    logic                  seed_layer;

    consts     = lane_consts(rows_i[info_i.bank], info_i.base);
    seed_layer = is_seed_layer(info_i.pair, layer_t'(Layer));

    for (int h = 0; h < NumRoadHits; h++) begin
      logic [PhiW:0] sum;
      sum                   = (PhiW + 1)'(road_i[h].lead) + (PhiW + 1)'(road_i[h].trail);
      hit_d[h].usable       = road_i[h].valid && !seed_layer;
      hit_d[h].addr         = road_i[h].addr;
      hit_d[h].hold         = road_i[h].hold;
      hit_d[h].point.centre = phi_t'(sum >> 1);
      hit_d[h].point.z_lo   = road_i[h].z_lo;
      hit_d[h].point.z_hi   = road_i[h].z_hi;
      hit_d[h].width        = edge_phi0(road_i[h].trail) - edge_phi0(road_i[h].lead);
      for (int k = 0; k < NumLanes; k++) begin
        hit_d[h].lead[k]  = edge_phi0(road_i[h].lead) - const_phi0(consts[k]);
        hit_d[h].trail[k] = edge_phi0(road_i[h].trail) - const_phi0(consts[k]);
      end
    end
  end

  lane_hit_t [NumRoadHits-1:0] hit_q1;

  always_ff @(posedge clk_i) begin
    hit_q1 <= hit_d;
  end

  // ==========================================================================
  // CYCLE 1: CHILD BOUNDS
  // ==========================================================================
  // A child's bounds are kept as a per-lane choice between its parent and the
  // hit, which takes fewer flops than the bounds themselves.
  take_t  [     NumHyp-1:0][NumRoadHits-1:0]               take_d;
  lanes_t [NumChildren-1:0]                                width_d;
  logic   [NumChildren-1:0]                                child_valid_d;
  logic   [     NumHyp-1:0][NumRoadHits-1:0][NumLanes-1:0] raise_d;
  logic   [     NumHyp-1:0][NumRoadHits-1:0][NumLanes-1:0] lower_d;
  lanes_t [     NumHyp-1:0][NumRoadHits-1:0]               hit_width_d;

  for (genvar parent = 0; parent < NumHyp; parent++) begin : gen_parent
    for (genvar h = 0; h < NumRoadHits; h++) begin : gen_hit
      for (genvar k = 0; k < NumLanes; k++) begin : gen_lane
        wac_minmax_lane #(
            .Width(Phi0W)
        ) u_lane (
            .clk_i  (clk_i),
            .rst_ni (rst_ni),
            .mx_i   (hyp_i[parent].mx[k]),
            .mn_i   (hyp_i[parent].mn[k]),
            .lead_i (hit_q1[h].lead[k]),
            .trail_i(hit_q1[h].trail[k]),
            .span_i (hit_q1[h].width),
            .raise_o(raise_d[parent][h][k]),
            .lower_o(lower_d[parent][h][k]),
            .width_o(hit_width_d[parent][h][k])
        );
      end
    end
  end

  always_comb begin
    for (int parent = 0; parent < NumHyp; parent++) begin
      int unsigned skip;
      skip                = parent * NumKinds;
      child_valid_d[skip] = hyp_valid_i[parent];
      for (int k = 0; k < NumLanes; k++) begin
        width_d[skip][k] = hyp_i[parent].mn[k] - hyp_i[parent].mx[k];
      end

      for (int h = 0; h < NumRoadHits; h++) begin
        int unsigned child;
        child                   = skip + 1 + h;
        child_valid_d[child]    = hyp_valid_i[parent] && hit_q1[h].usable;
        width_d[child]          = hit_width_d[parent][h];
        take_d[parent][h].raise = raise_d[parent][h];
        take_d[parent][h].lower = lower_d[parent][h];
      end
    end
  end

  take_t       [     NumHyp-1:0][NumRoadHits-1:0] take_q2;
  lanes_t      [NumChildren-1:0]                  width_q2;
  logic        [NumChildren-1:0]                  child_valid_q2;
  hyp_t        [     NumHyp-1:0]                  parent_q2;
  lane_hit_t   [NumRoadHits-1:0]                  hit_q2;
  drop_count_t                                    drops_q2;

  always_ff @(posedge clk_i) begin
    take_q2   <= take_d;
    width_q2  <= width_d;
    parent_q2 <= hyp_i;
    hit_q2    <= hit_q1;
    drops_q2  <= drops_i;
  end

  // ==========================================================================
  // CYCLE 2: CHILD KEYS AND DROPS
  // ==========================================================================
  child_key_t  [NumChildren-1:0]      key_d;
  logic        [NumChildren-1:0]      alive_d;
  drop_count_t                        drops_d;
  // Only the value of the widest lane is needed for the ranking.
  // verilator lint_off UNUSEDSIGNAL
  pick_t       [NumChildren-1:0][1:0] widest;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int parent = 0; parent < NumHyp; parent++) begin
      for (int kind = 0; kind < NumKinds; kind++) begin
        int unsigned                child;
        logic        [NumLanes-1:0] live;
        child = parent * NumKinds + kind;

        for (int k = 0; k < NumLanes; k++) begin
          live[k] = !width_q2[child][k][Phi0W-1];
        end
        alive_d[child]     = child_valid_q2[child] && (|live);
        key_d[child].lives = count_lanes(live);
        key_d[child].hits  = count_hits(parent_q2[parent].mask) + hit_count_t'(kind != 0);
        // A skip child ties with a hit child only when its parent has one hit
        // more and so ranks higher, which puts the skip child first.
        key_d[child].order = (kind == 0) ? '0 : {1'b1, hit_q2[kind-1].addr};
        for (int group = 0; group < 2; group++) begin
          widest[child][group]       = pick4(width_q2[child][group*4+:4], '1, 1'b1);
          key_d[child].widest[group] = widest[child][group].value;
        end
      end
    end
  end

  // Every live child beyond the kept ones is dropped, whatever its rank.
  always_comb begin
    child_count_t alive_count;
    child_count_t dropped;

    alive_count = '0;
    for (int child = 0; child < NumChildren; child++) begin
      alive_count += child_count_t'(alive_d[child]);
    end
    dropped = (alive_count > child_count_t'(NumHyp)) ? alive_count - child_count_t'(NumHyp) : '0;
    drops_d = drops_q2 + drop_count_t'(dropped);
  end

  take_t       [     NumHyp-1:0][NumRoadHits-1:0] take_q3;
  child_key_t  [NumChildren-1:0]                  key_q3;
  logic        [NumChildren-1:0]                  alive_q3;
  hyp_t        [     NumHyp-1:0]                  parent_q3;
  lane_hit_t   [NumRoadHits-1:0]                  hit_q3;
  drop_count_t                                    drops_q3;

  always_ff @(posedge clk_i) begin
    take_q3   <= take_q2;
    key_q3    <= key_d;
    parent_q3 <= parent_q2;
    hit_q3    <= hit_q2;
    drops_q3  <= drops_d;
  end

  // ==========================================================================
  // CYCLE 3: RANKING AND SELECTION
  // ==========================================================================
  rank_t [NumChildren-1:0] rank;
  logic  [     NumHyp-1:0] hyp_valid_d;
  hyp_t  [     NumHyp-1:0] hyp_d;

  always_comb begin
    logic [NumChildren-1:0][NumChildren-1:0] beats;

    beats = '0;
    for (int i = 0; i < NumChildren; i++) begin
      for (int j = 0; j < NumChildren; j++) begin
        if (i != j) begin
          beats[i][j] = better(key_q3[i], alive_q3[i], key_q3[j], alive_q3[j], i < j);
        end
      end
    end

    for (int i = 0; i < NumChildren; i++) begin
      rank[i] = '0;
      for (int j = 0; j < NumChildren; j++) begin
        rank[i] += rank_t'(beats[j][i]);
      end
    end
  end

  always_comb begin
    hyp_valid_d = '0;
    hyp_d       = '0;
    for (int slot = 0; slot < NumHyp; slot++) begin
      for (int child = 0; child < NumChildren; child++) begin
        int unsigned parent;
        int unsigned kind;
        parent = child / NumKinds;
        kind   = child % NumKinds;
        if (rank[child] == rank_t'(slot)) begin
          hyp_valid_d[slot] = alive_q3[child];
          hyp_d[slot]       = parent_q3[parent];
          if (kind != 0) begin
            for (int k = 0; k < NumLanes; k++) begin
              if (take_q3[parent][kind-1].raise[k]) begin
                hyp_d[slot].mx[k] = hit_q3[kind-1].lead[k];
              end
              if (take_q3[parent][kind-1].lower[k]) begin
                hyp_d[slot].mn[k] = hit_q3[kind-1].trail[k];
              end
            end
            hyp_d[slot].mask[Layer]  = 1'b1;
            hyp_d[slot].addr[Layer]  = hit_q3[kind-1].addr;
            hyp_d[slot].point[Layer] = hit_q3[kind-1].point;
            hyp_d[slot].hold[Layer]  = hit_q3[kind-1].hold;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    hyp_o   <= hyp_d;
    drops_o <= drops_q3;
  end

  // ==========================================================================
  // VALID REGISTERS
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      child_valid_q2 <= '0;
      alive_q3       <= '0;
      hyp_valid_o    <= '0;
    end else begin
      child_valid_q2 <= child_valid_d;
      alive_q3       <= alive_d;
      hyp_valid_o    <= hyp_valid_d;
    end
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  // A kept hypothesis has a live lane and its chosen hits in its mask.
  logic [NumHyp-1:0] hyp_live;

  always_comb begin
    for (int slot = 0; slot < NumHyp; slot++) begin
      hyp_live[slot] = 1'b0;
      for (int k = 0; k < NumLanes; k++) begin
        hyp_live[slot] |= (hyp_o[slot].mn[k] >= hyp_o[slot].mx[k]);
      end
    end
  end

  `WAC_ASSERT_NEVER(StageDeadHypothesis, |(hyp_valid_o & ~hyp_live))
  `WAC_ASSERT(StageHypOrder, hyp_valid_o[0] || !(|hyp_valid_o))
  `WAC_ASSERT(StageDropsNoWrap, drops_d >= drops_q2)

  // Two kept hypotheses are different paths through the layers.
  for (genvar slot = 1; slot < NumHyp; slot++) begin : gen_distinct
    `WAC_ASSERT(StageHypDistinct,
                hyp_valid_o[slot] |-> (hyp_o[slot].mask != hyp_o[0].mask)
                || (hyp_o[slot].addr != hyp_o[0].addr))
  end

endmodule
