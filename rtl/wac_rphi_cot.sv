// cot(theta) lane pick of one seed and the z windows of its read layers.
`include "wac_assert.svh"

module wac_rphi_cot
  import wac_pkg::*;
  import wac_rphi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                                                  valid_i,
    input seed_z_t                                               seed_i,
    input seed_z_t                                               seed_late_i,  // same seed, stage 3
    input z_t      [NumBanksCfg-1:0]                             z0_min_i,
    input z_t      [NumBanksCfg-1:0]                             z0_max_i,
    input const_t  [NumBanksCfg-1:0][NumLayers-1:0][NumGrid-1:0] rz_i,

    output logic  [NumLanes-1:0] live_o,  // stage CotLiveStage
    output zwin_t [NumUnits-1:0] zwin_o   // stage CotWindowStage
);

  localparam int unsigned MaxBase = NumGrid - NumLanes;  // 24
  localparam int unsigned BoundW = ZW + 1;
  localparam int unsigned NumRows = 2 * NumBanksCfg;  // two seed-layer choices per bank
  localparam int unsigned NumHalves = NumLanes / 2;
  localparam int unsigned LastStage = CotWindowStage;

  // A lane that is not live must lose every min and max of the window. Live
  // lane sums stay within 35,000 of zero, so the 17-bit extremes never tie.
  localparam z0_t LoEmpty = z0_t'(2 ** (Z0W - 1) - 1);
  localparam z0_t HiEmpty = z0_t'(-(2 ** (Z0W - 1)));

  typedef logic signed [BoundW-1:0] bound_t;

  // Bounds on R[i][t], R[a][t] and R[a][t] - R[i][t] under which a point is
  // compatible.
  typedef struct packed {
    bound_t inner_lo;   // z_lo[i] - z0_max
    bound_t inner_hi;   // z_hi[i] - z0_min
    bound_t anchor_lo;  // z_lo[a] - z0_max
    bound_t anchor_hi;  // z_hi[a] - z0_min
    bound_t spread_lo;  // z_lo[a] - z_hi[i]
    bound_t spread_hi;  // z_hi[a] - z_lo[i]
    logic   ordered;    // z0_min <= z0_max and both seed extents ordered
  } bounds_t;

  // seed extents less the lane constants
  typedef struct packed {
    z0_t inner_lo;
    z0_t inner_hi;
    z0_t anchor_lo;
    z0_t anchor_hi;
  } lane_diff_t;

  // The sign bits are repeated by hand. The 5.052 simulator turns a signed
  // cast of a difference packed into a struct field into a zero extension.
  function automatic z0_t wide_z(z_t value);
    return {{(Z0W - ZW) {value[ZW-1]}}, value};
  endfunction

  function automatic z0_t wide_const(const_t value);
    return {{(Z0W - ConstW) {value[ConstW-1]}}, value};
  endfunction

  function automatic z0_t wide_bound(bound_t value);
    return {{(Z0W - BoundW) {value[BoundW-1]}}, value};
  endfunction

  // Row of the inner layer (0 or 1) or the anchor layer (5 or 4) by a
  // one-hot select of bank and pair.
  function automatic const_t [NumGrid-1:0] seed_row(
      const_t [NumBanksCfg-1:0][NumLayers-1:0][NumGrid-1:0] rows, logic [NumRows-1:0] sel,
      int unsigned even_layer, int unsigned odd_layer);
    const_t [NumGrid-1:0] row;
    row = '0;
    for (int bank = 0; bank < NumBanksCfg; bank++) begin
      row |= rows[bank][even_layer] & {(NumGrid * ConstW) {sel[2*bank]}};
      row |= rows[bank][odd_layer] & {(NumGrid * ConstW) {sel[2*bank+1]}};
    end
    return row;
  endfunction

  function automatic z0_t min_z(z0_t a, z0_t b);
    return (b < a) ? b : a;
  endfunction

  function automatic z0_t max_z(z0_t a, z0_t b);
    return (b > a) ? b : a;
  endfunction

  // ==========================================================================
  // STAGE 0: SEED BOUNDS
  // ==========================================================================
  bounds_t               bounds_d;
  logic    [NumRows-1:0] inner_sel_d;
  logic    [NumRows-1:0] anchor_sel_d;

  always_comb begin
    z_t z0_min;
    z_t z0_max;

    z0_min = z0_min_i[seed_i.bank];
    z0_max = z0_max_i[seed_i.bank];

    bounds_d.inner_lo = {seed_i.inner_lo[ZW-1], seed_i.inner_lo} - {z0_max[ZW-1], z0_max};
    bounds_d.inner_hi = {seed_i.inner_hi[ZW-1], seed_i.inner_hi} - {z0_min[ZW-1], z0_min};
    bounds_d.anchor_lo = {seed_i.anchor_lo[ZW-1], seed_i.anchor_lo} - {z0_max[ZW-1], z0_max};
    bounds_d.anchor_hi = {seed_i.anchor_hi[ZW-1], seed_i.anchor_hi} - {z0_min[ZW-1], z0_min};
    bounds_d.spread_lo = {seed_i.anchor_lo[ZW-1], seed_i.anchor_lo}
                       - {seed_i.inner_hi[ZW-1], seed_i.inner_hi};
    bounds_d.spread_hi = {seed_i.anchor_hi[ZW-1], seed_i.anchor_hi}
                       - {seed_i.inner_lo[ZW-1], seed_i.inner_lo};
    bounds_d.ordered = (z0_min <= z0_max) && (seed_i.inner_lo <= seed_i.inner_hi)
                     && (seed_i.anchor_lo <= seed_i.anchor_hi);

    // Row selects are registered one-hot, because each fans out to a whole
    // table row.
    inner_sel_d = '0;
    anchor_sel_d = '0;
    inner_sel_d[2*seed_i.bank+(seed_i.pair==PairP1)] = 1'b1;
    anchor_sel_d[2*seed_i.bank+(seed_i.pair==PairP2)] = 1'b1;
  end

  bounds_t                    bounds_q1;
  logic    [3:1][NumRows-1:0] inner_sel_q;
  logic    [3:1][NumRows-1:0] anchor_sel_q;

  always_ff @(posedge clk_i) begin
    bounds_q1       <= bounds_d;
    inner_sel_q[1]  <= inner_sel_d;
    anchor_sel_q[1] <= anchor_sel_d;
    for (int stage = 2; stage <= 3; stage++) begin
      inner_sel_q[stage]  <= inner_sel_q[stage-1];
      anchor_sel_q[stage] <= anchor_sel_q[stage-1];
    end
  end

  // ==========================================================================
  // STAGE 1: COMPATIBLE POINTS
  // ==========================================================================
  // hi[t] >= lo[t] holds exactly when each of the three lower bounds is at
  // most each of the three upper bounds. Those nine compares reduce to a
  // window on R[i][t], one on R[a][t] and one on their difference, so no
  // max or min is formed for the 32 points.
  logic [NumGrid-1:0] compat_d;

  always_comb begin
    const_t [NumGrid-1:0] inner_row;
    const_t [NumGrid-1:0] anchor_row;

    inner_row  = seed_row(rz_i, inner_sel_q[1], 0, 1);
    anchor_row = seed_row(rz_i, anchor_sel_q[1], 5, 4);

    for (int point = 0; point < NumGrid; point++) begin
      z0_t inner_const;
      z0_t anchor_const;
      z0_t spread;

      inner_const = wide_const(inner_row[point]);
      anchor_const = wide_const(anchor_row[point]);
      spread = anchor_const - inner_const;
      compat_d[point] = bounds_q1.ordered && (inner_const >= wide_bound(bounds_q1.inner_lo)) &&
          (inner_const <= wide_bound(bounds_q1.inner_hi)) &&
          (anchor_const >= wide_bound(bounds_q1.anchor_lo)) &&
          (anchor_const <= wide_bound(bounds_q1.anchor_hi)) && (
          spread >= wide_bound(bounds_q1.spread_lo)) && (spread <= wide_bound(bounds_q1.spread_hi));
    end
  end

  logic [NumGrid-1:0] compat_q2;

  always_ff @(posedge clk_i) begin
    compat_q2 <= compat_d;
  end

  // ==========================================================================
  // STAGE 2: LANE PICK
  // ==========================================================================
  lane_pick_t pick_d;

  assign pick_d = pick_lanes(compat_q2);

  logic  [NumGrid-1:0] compat_q3;
  grid_t               base_q3;
  logic                wide_q3;

  always_ff @(posedge clk_i) begin
    compat_q3 <= compat_q2;
    base_q3   <= pick_d.base;
    wide_q3   <= pick_d.wide;
  end

  // ==========================================================================
  // STAGE 3: LIVE LANES AND SEED DIFFERENCES
  // ==========================================================================
  logic       [NumLanes-1:0] live_d;
  lane_diff_t [NumLanes-1:0] diff_d;

  assign live_d = NumLanes'(compat_q3 >> base_q3);

  always_comb begin
    const_t [NumLanes-1:0] inner_const;
    const_t [NumLanes-1:0] anchor_const;

    inner_const  = lane_consts(seed_row(rz_i, inner_sel_q[3], 0, 1), base_q3);
    anchor_const = lane_consts(seed_row(rz_i, anchor_sel_q[3], 5, 4), base_q3);

    for (int k = 0; k < NumLanes; k++) begin
      diff_d[k].inner_lo  = wide_z(seed_late_i.inner_lo) - wide_const(inner_const[k]);
      diff_d[k].inner_hi  = wide_z(seed_late_i.inner_hi) - wide_const(inner_const[k]);
      diff_d[k].anchor_lo = wide_z(seed_late_i.anchor_lo) - wide_const(anchor_const[k]);
      diff_d[k].anchor_hi = wide_z(seed_late_i.anchor_hi) - wide_const(anchor_const[k]);
    end
  end

  logic       [NumLanes-1:0] live_q4;
  lane_diff_t [NumLanes-1:0] diff_q4;
  grid_t                     base_q4;
  logic                      bank_q4;
  pair_e                     pair_q4;

  always_ff @(posedge clk_i) begin
    live_q4 <= live_d;
    diff_q4 <= diff_d;
    base_q4 <= base_q3;
    bank_q4 <= seed_late_i.bank;
    pair_q4 <= seed_late_i.pair;
  end

  assign live_o = live_q4;

  // ==========================================================================
  // STAGE 4: LANE BOUNDS
  // ==========================================================================
  z0_t [NumLanes-1:0] lo_d;
  z0_t [NumLanes-1:0] hi_d;

  always_comb begin
    z0_t z0_min;
    z0_t z0_max;

    z0_min = wide_z(z0_min_i[bank_q4]);
    z0_max = wide_z(z0_max_i[bank_q4]);
    for (int k = 0; k < NumLanes; k++) begin
      lo_d[k] = max_z(z0_min, max_z(diff_q4[k].inner_lo, diff_q4[k].anchor_lo));
      hi_d[k] = min_z(z0_max, min_z(diff_q4[k].inner_hi, diff_q4[k].anchor_hi));
    end
  end

  z0_t   [NumLanes-1:0] lo_q5;
  z0_t   [NumLanes-1:0] hi_q5;
  logic  [NumLanes-1:0] live_q5;
  grid_t                base_q5;
  logic                 bank_q5;
  pair_e                pair_q5;

  always_ff @(posedge clk_i) begin
    lo_q5   <= lo_d;
    hi_q5   <= hi_d;
    live_q5 <= live_q4;
    base_q5 <= base_q4;
    bank_q5 <= bank_q4;
    pair_q5 <= pair_q4;
  end

  // ==========================================================================
  // STAGE 5: LAYER SUMS AND FIRST REDUCTION
  // ==========================================================================
  z0_t [NumUnits-1:0][NumHalves-1:0] lo_half_d;
  z0_t [NumUnits-1:0][NumHalves-1:0] hi_half_d;

  always_comb begin
    for (int unit = 0; unit < NumUnits; unit++) begin
      const_t [NumLanes-1:0] unit_const;
      z0_t    [NumLanes-1:0] lo_sum;
      z0_t    [NumLanes-1:0] hi_sum;

      unit_const = lane_consts(rz_i[bank_q5][unit_layer(unit, pair_q5)], base_q5);
      for (int k = 0; k < NumLanes; k++) begin
        lo_sum[k] = live_q5[k] ? lo_q5[k] + wide_const(unit_const[k]) : LoEmpty;
        hi_sum[k] = live_q5[k] ? hi_q5[k] + wide_const(unit_const[k]) : HiEmpty;
      end
      for (int half = 0; half < NumHalves; half++) begin
        lo_half_d[unit][half] = min_z(lo_sum[2*half], lo_sum[2*half+1]);
        hi_half_d[unit][half] = max_z(hi_sum[2*half], hi_sum[2*half+1]);
      end
    end
  end

  z0_t [NumUnits-1:0][NumHalves-1:0] lo_half_q6;
  z0_t [NumUnits-1:0][NumHalves-1:0] hi_half_q6;

  always_ff @(posedge clk_i) begin
    lo_half_q6 <= lo_half_d;
    hi_half_q6 <= hi_half_d;
  end

  // ==========================================================================
  // STAGE 6: Z WINDOWS
  // ==========================================================================
  zwin_t [NumUnits-1:0] zwin_d;

  always_comb begin
    for (int unit = 0; unit < NumUnits; unit++) begin
      zwin_d[unit].lo = min_z(
        min_z(
          lo_half_q6[unit][0], lo_half_q6[unit][1]
        ),
        min_z(
          lo_half_q6[unit][2], lo_half_q6[unit][3])
      );
      zwin_d[unit].hi = max_z(
        max_z(
          hi_half_q6[unit][0], hi_half_q6[unit][1]
        ),
        max_z(
          hi_half_q6[unit][2], hi_half_q6[unit][3])
      );
    end
  end

  always_ff @(posedge clk_i) begin
    zwin_o <= zwin_d;
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  logic [LastStage:1] valid_q;
  logic [LastStage:5] live_any_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      live_any_q <= '0;
    end else begin
      valid_q    <= {valid_q[LastStage-1:1], valid_i};
      live_any_q <= {live_any_q[LastStage-1:5], |live_q4};
    end
  end

  function automatic logic lanes_in_window(logic [NumLanes-1:0] live, z0_t [NumLanes-1:0] lo,
                                           z0_t [NumLanes-1:0] hi, z_t z0_min, z_t z0_max);
    logic held;
    held = 1'b1;
    for (int k = 0; k < NumLanes; k++) begin
      held &= !live[k] ||
          ((lo[k] >= wide_z(z0_min)) && (lo[k] <= hi[k]) && (hi[k] <= wide_z(z0_max)));
    end
    return held;
  endfunction

  function automatic logic windows_ordered(zwin_t [NumUnits-1:0] limits);
    logic ordered;
    ordered = 1'b1;
    for (int unit = 0; unit < NumUnits; unit++) begin
      ordered &= limits[unit].lo <= limits[unit].hi;
    end
    return ordered;
  endfunction

  `WAC_ASSERT(CotBaseInGrid, valid_q[3] |-> base_q3 <= grid_t'(MaxBase))
  // A pick of at most eight points covers all of them, so only a wide pick
  // with holes can leave a seed without a live lane.
  `WAC_ASSERT(CotNarrowPickLive, valid_q[3] && (|compat_q3) && !wide_q3 |-> (|live_d))
  `WAC_ASSERT(CotLaneBounds, valid_q[5] |-> lanes_in_window(live_q5, lo_q5, hi_q5,
                                                            z0_min_i[bank_q5], z0_max_i[bank_q5]))
  `WAC_ASSERT(CotWindowOrdered, valid_q[LastStage] && live_any_q[LastStage] |-> windows_ordered(
                                zwin_o))
  `WAC_ASSERT(CotEmptyWindow,
              valid_q[LastStage] && !live_any_q[LastStage] |-> zwin_o[0].lo == LoEmpty)

endmodule
