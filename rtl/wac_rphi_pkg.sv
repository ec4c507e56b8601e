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
  localparam int unsigned OwnSeedStage = 7;  // entry cycle that hands the seed's inner hit on
  localparam int unsigned OwnLatency = 3;  // seed info to ownership fits
  localparam int unsigned OwnViewRead = 7;  // entry cycle that reads the neighbor lists
  localparam int unsigned OwnViewStage = 11;  // entry cycle that tests them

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

  // hit kept from a road lookup
  typedef struct packed {
    logic      valid;
    hit_addr_t addr;
    phi_t      lead;
    phi_t      trail;
    z_t        z_lo;
    z_t        z_hi;
    src_e      src;
  } road_hit_t;

  typedef struct packed {
    phi0_t lo;
    phi0_t hi;
  } window_t;

  // seed-pair constants of one pair at grid points 0 and 31
  typedef struct packed {
    const_t lo;
    const_t hi;
  } grid_ends_t;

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
    src_e [NumLayers-1:0]        src;
  } hyp_t;

  // what one neighbor can have received of the inner hits, and which of
  // them a hit of its layer-5 list fits
  typedef struct packed {
    logic                   reach;      // the layer-5 window passes the boundary or meets the list
    logic                   seed_recv;  // the seed's inner hit
    logic                   seed_fit;
    logic [NumRoadHits-1:0] road_recv;  // hits A and B of the other inner layer
    logic [NumRoadHits-1:0] road_fit;
  } side_fit_t;

  typedef struct packed {
    side_fit_t                   left;
    side_fit_t                   right;
    hit_addr_t [NumRoadHits-1:0] road_addr;  // hits A and B of the other inner layer
  } own_fit_t;

  // the store fields of one event that the ownership test reads
  typedef struct packed {
    nbr_list_t        list;  // layer 5
    home_lead_t [1:0] lead;  // layers 0 and 1
  } own_view_t;

  // facts of one seed that travel beside its hypotheses
  typedef struct packed {
    seq_t                 seq;
    buf_t                 buffer;
    logic                 bank;
    pair_e                pair;
    grid_t                base;
    logic [NumLanes-1:0]  high_pt;    // lane is in the high-pT class
    logic [2:0]           nhit_high;
    logic [2:0]           nhit_low;
    logic                 p0_enable;
    hit_addr_t            home_end0;
    hit_addr_t            home_end1;
    hit_addr_t            home_end5;
    logic                 cut_left;   // layer-5 overlap lists
    logic                 cut_right;
    own_fit_t             own;        // set OwnLatency + 1 cycles after entry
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

endpackage
