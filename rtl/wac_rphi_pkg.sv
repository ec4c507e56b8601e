// Internal types, timing and helpers of the r-phi minmax pipeline.
package wac_rphi_pkg;
  import wac_pkg::*;

  // ==========================================================================
  // PIPELINE TIMING
  // ==========================================================================
  localparam int unsigned NumSlots = 2;  // seeds entering per cycle
  localparam int unsigned NumRoadHits = 2;  // hits A and B per layer
  localparam int unsigned NumReads = RoadReads;  // hits read per road lookup
  localparam int unsigned NumUnits = 5;  // road windows per seed
  localparam int unsigned CotStart = 1;  // entry cycle of the cot(theta) pick
  localparam int unsigned CotLiveStage = 4;  // pick stage that shows the live cot(theta) lanes
  localparam int unsigned CotWindowStage = 7;  // pick stage that shows the z windows
  localparam int unsigned EntryLatency = 5;  // seed to road request
  localparam int unsigned SelectLatency = 1;  // road response to hits A and B
  localparam int unsigned StageLatency = 3;  // hypotheses in to out, per layer
  localparam int unsigned AcceptLatency = 3;

  localparam int unsigned RoadReady = EntryLatency + RoadLatency + SelectLatency;
  localparam int unsigned HypStart = RoadReady + 1;
  localparam int unsigned AcceptStart = HypStart + NumLayers * StageLatency;
  localparam int unsigned PipeLatency = AcceptStart + AcceptLatency;  // seed to cap stage

  // ==========================================================================
  // TYPES
  // ==========================================================================
  localparam int unsigned LaneCountW = $clog2(NumLanes + 1);
  localparam int unsigned HitCountW = $clog2(NumLayers + 1);
  localparam int unsigned DropW = CntIncW;

  typedef logic [LaneCountW-1:0] lane_count_t;
  typedef logic [HitCountW-1:0] hit_count_t;
  typedef logic [DropW-1:0] drop_count_t;
  typedef logic [$clog2(NumLanes)-1:0] lane_t;

  typedef phi0_t [NumLanes-1:0] lanes_t;

  // A phi limit can lie a margin and a width beyond either end of the range.
  typedef logic signed [PhiW+1:0] limit_t;

  // which neighbor holds a hit, [0] the left one and [1] the right one
  typedef struct packed {
    logic [NumSides-1:0] sure;  // for certain
    logic [NumSides-1:0] may;   // can have received some word of it
  } hold_t;

  // limits of one layer against which a home hit's edges decide whether a
  // neighbor may hold it
  typedef struct packed {
    limit_t may_left;   // home_lo + margin + maxw, above the trail
    limit_t may_right;  // home_hi - margin - maxw, at or below the lead
  } hold_limit_t;

  // hit kept from a road lookup
  typedef struct packed {
    logic      valid;
    hit_addr_t addr;
    phi_t      lead;
    phi_t      trail;
    z_t        z_lo;
    z_t        z_hi;
    hold_t     hold;
  } road_hit_t;

  typedef struct packed {
    phi0_t lo;
    phi0_t hi;
  } window_t;

  typedef struct packed {
    z0_t lo;
    z0_t hi;
  } zwin_t;

  // what the cot(theta) pick needs of a seed
  typedef struct packed {
    logic  bank;
    pair_e pair;
    z_t    inner_lo;
    z_t    inner_hi;
    z_t    anchor_lo;
    z_t    anchor_hi;
  } seed_z_t;

  // lane bounds and chosen hits of one hypothesis
  typedef struct packed {
    lanes_t                      mx;
    lanes_t                      mn;
    logic [NumLayers-1:0]        mask;
    hit_addr_t [NumLayers-1:0]   addr;
    cand_point_t [NumLayers-1:0] point;
    hold_t [NumLayers-1:0]       hold;
  } hyp_t;

  // facts of one seed that travel beside its hypotheses
  typedef struct packed {
    seq_t                 seq;
    buf_t                 buffer;
    logic                 bank;
    pair_e                pair;
    src_e                 owner;
    grid_t                base;
    logic [NumLanes-1:0]  high_pt;    // lane is in the high-pT class
    logic [2:0]           nhit_high;
    logic [2:0]           nhit_low;
    logic [2:0]           n_shared;
    logic                 p0_enable;
    hit_addr_t            home_end5;
    logic                 cut_left;   // a left list of any layer was cut
    logic                 cut_right;
    logic [NumLayers-1:0] third_hit;
    logic                 no_cot;     // no live cot(theta) lane
  } seed_info_t;

  // best of a group of lanes
  typedef struct packed {
    logic       valid;
    logic [1:0] index;
    phi0_t      value;
  } pick_t;

  // ==========================================================================
  // HELPERS
  // ==========================================================================
  function automatic phi0_t edge_phi0(phi_t value);
    return phi0_t'(value);
  endfunction

  function automatic phi0_t const_phi0(const_t value);
    return phi0_t'(value);
  endfunction

  function automatic layer_t inner_layer(pair_e pair);
    return (pair == PairP1) ? layer_t'(1) : layer_t'(0);
  endfunction

  function automatic layer_t other_inner_layer(pair_e pair);
    return (pair == PairP1) ? layer_t'(0) : layer_t'(1);
  endfunction

  function automatic layer_t anchor_layer(pair_e pair);
    return (pair == PairP2) ? layer_t'(4) : layer_t'(5);
  endfunction

  function automatic logic is_seed_layer(pair_e pair, layer_t layer);
    return (layer == inner_layer(pair)) || (layer == anchor_layer(pair));
  endfunction

  // Layers with a road read. The anchor layer is read when it is layer 5,
  // and that read only counts third hits.
  function automatic logic is_read_layer(pair_e pair, layer_t layer);
    return (layer != inner_layer(pair)) && ((layer != anchor_layer(pair)) || (layer == 3'd5));
  endfunction

  // Window unit 0 serves layer 0 or 1, whichever is not the inner layer. Unit
  // 4 serves layer 5, which P0 and P1 read only for the third-hit count.
  function automatic layer_t unit_layer(int unsigned unit, pair_e pair);
    case (unit)
      0:       return (pair == PairP1) ? layer_t'(0) : layer_t'(1);
      1:       return layer_t'(2);
      2:       return layer_t'(3);
      3:       return layer_t'(4);
      default: return layer_t'(5);
    endcase
  endfunction

  function automatic int unsigned layer_unit(int unsigned layer);
    return (layer <= 1) ? 0 : layer - 1;
  endfunction

  // Lane constants of grid points base to base + 7, taken by a shift of the
  // whole table row so that the eight lanes share one shifter.
  // verilator lint_off UNUSEDSIGNAL
  function automatic const_t [NumLanes-1:0] lane_consts(const_t [NumGrid-1:0] row, grid_t base);
    localparam int unsigned AmountW = GridW + $clog2(ConstW);
    logic [       AmountW-1:0] amount;
    logic [NumGrid*ConstW-1:0] shifted;
    amount  = AmountW'(base) << $clog2(ConstW);
    shifted = row >> amount;
    return shifted[NumLanes*ConstW-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Best of four, the lowest index on a tie. One comparator per pair.
  function automatic pick_t pick4(phi0_t [3:0] value, logic [3:0] valid, logic want_max);
    logic  [3:0][3:0] later_better;
    logic  [3:0]      win;
    pick_t            pick;

    later_better = '0;
    for (int i = 0; i < 4; i++) begin
      for (int j = i + 1; j < 4; j++) begin
        later_better[i][j] = want_max ? (value[j] > value[i]) : (value[j] < value[i]);
      end
    end

    for (int i = 0; i < 4; i++) begin
      win[i] = valid[i];
      for (int j = 0; j < 4; j++) begin
        if (j < i && valid[j]) begin
          win[i] &= later_better[j][i];
        end else if (j > i && valid[j]) begin
          win[i] &= !later_better[i][j];
        end
      end
    end

    pick = '0;
    for (int i = 0; i < 4; i++) begin
      if (win[i]) begin
        pick.valid = 1'b1;
        pick.index = 2'(i);
        pick.value = value[i];
      end
    end
    return pick;
  endfunction

  // Merge of two group picks, the first group on a tie.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic second_wins(pick_t first, pick_t second, logic want_max);
    logic better;
    better = want_max ? (second.value > first.value) : (second.value < first.value);
    return second.valid && (!first.valid || better);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic lane_count_t count_lanes(logic [NumLanes-1:0] lanes);
    lane_count_t count;
    count = '0;
    for (int k = 0; k < NumLanes; k++) begin
      count += lane_count_t'(lanes[k]);
    end
    return count;
  endfunction

  function automatic hit_count_t count_hits(logic [NumLayers-1:0] mask);
    hit_count_t count;
    count = '0;
    for (int layer = 0; layer < NumLayers; layer++) begin
      count += hit_count_t'(mask[layer]);
    end
    return count;
  endfunction

  // The limits follow from one bank's parameters and the fixed margins.
  // verilator lint_off UNUSEDSIGNAL
  function automatic hold_limit_t hold_limits(params_t params, int unsigned layer);
    limit_t      lo;
    limit_t      hi;
    limit_t      margin;
    limit_t      width;
    hold_limit_t limit;
    lo              = {2'b00, params.home_lo};
    hi              = {2'b00, params.home_hi};
    margin          = {2'b00, overlap_margin(layer)};
    width           = {{(PhiW + 2 - TolW) {1'b0}}, params.max_width[layer]};
    limit.may_left  = lo + margin + width;
    limit.may_right = hi - margin - width;
    return limit;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Which neighbor holds the hit at a run address, from its region or, for
  // a home hit, from the store's bits of its words and from its edges. The
  // store keeps the certain holds of the first and the last eight home hits,
  // and no other home hit is held for certain.
  function automatic hold_t hold_of(hit_addr_t addr, phi_t lead, phi_t trail, hit_addr_t home_end,
                                    sure_t sure, hold_limit_t limit);
    localparam int unsigned BankW = $clog2(NumBanks);
    logic                left;
    logic                right;
    logic                home;
    logic                first;
    logic                last;
    logic   [HitAddrW:0] ahead;
    limit_t              lead_edge;
    limit_t              trail_edge;
    hold_t               hold;
    lead_edge    = {2'b00, lead};
    trail_edge   = {2'b00, trail};
    ahead        = {1'b0, addr} + (HitAddrW + 1)'(MaxNbr);
    left         = addr < hit_addr_t'(HomeBase);
    right        = addr >= home_end;
    home         = !left && !right;
    first        = addr < hit_addr_t'(HomeBase + MaxNbr);
    last         = ahead >= {1'b0, home_end};
    hold.sure[0] = left || (home && first && sure.left[addr[BankW-1:0]]);
    hold.sure[1] = right || (home && last && sure.right[addr[BankW-1:0]]);
    hold.may[0]  = left || (home && (trail_edge < limit.may_left));
    hold.may[1]  = right || (home && (lead_edge >= limit.may_right));
    return hold;
  endfunction

endpackage
