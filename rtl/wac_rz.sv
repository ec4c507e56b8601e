// r-z minmax of every candidate over eight of the 32 cot(theta) points.
`include "wac_assert.svh"

module wac_rz
  import wac_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic  cand_valid_i,
    // The r-phi lane window of the candidate is not used here.
    // verilator lint_off UNUSEDSIGNAL
    input  cand_t cand_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic  cand_ready_o,

    // r-z reads only the z0 window, the half width and the hit thresholds.
    // verilator lint_off UNUSEDSIGNAL
    input params_t [NumBanksCfg-1:0] params_i,
    // verilator lint_on UNUSEDSIGNAL
    input const_t [NumBanksCfg-1:0][NumLayers-1:0][NumGrid-1:0] rz_i,

    output logic         out_valid_o,
    output rz_cand_t     out_o,
    output flag_report_t flag_o,
    output cnt_inc_t     cnt_inc_o
);

  localparam int unsigned NumSteps = NumLayers;
  localparam int unsigned StepStart = 4;  // stage of step 0
  localparam int unsigned LastStage = StepStart + NumSteps;  // best lane and threshold
  localparam int unsigned BoundW = ZW + 1;
  localparam int unsigned HitCountW = $clog2(NumLayers + 1);
  localparam int unsigned LaneW = $clog2(NumLanes);
  localparam int unsigned ClassW = GridW + 2;
  localparam int unsigned NumRows = 2 * NumBanksCfg;  // two seed-layer choices per bank
  localparam evt_flags_t DropFlags = '{rz_drop: 1'b1, default: '0};

  typedef logic signed [BoundW-1:0] bound_t;
  typedef logic [HitCountW-1:0] hit_count_t;
  typedef logic [ZW-1:0] lane_width_t;

  // what the candidate carries through unchanged
  typedef struct packed {
    seq_t                        seq;
    buf_t                        buffer;
    logic                        bank;
    pair_e                       pair;
    src_e                        owner;
    logic [1:0]                  copied;
    hit_addr_t [NumLayers-1:0]   addr;
    cand_point_t [NumLayers-1:0] point;
    grid_t                       lane;
    phi0_t                       phi0_max;
    phi0_t                       phi0_min;
  } payload_t;

  // Bounds on the lane constants R[i][t], R[a][t] and R[a][t] - R[i][t]
  // under which a point is compatible.
  typedef struct packed {
    bound_t inner_lo;   // z_lo[i] - z0_max
    bound_t inner_hi;   // z_hi[i] - z0_min
    bound_t anchor_lo;  // z_lo[a] - z0_max
    bound_t anchor_hi;  // z_hi[a] - z0_min
    bound_t spread_lo;  // z_lo[a] - z_hi[i]
    bound_t spread_hi;  // z_hi[a] - z_lo[i]
    logic   ordered;    // z0_min <= z0_max and both seed extents ordered
  } window_t;

  function automatic layer_t inner_layer(pair_e pair);
    return (pair == PairP1) ? layer_t'(1) : layer_t'(0);
  endfunction

  function automatic layer_t anchor_layer(pair_e pair);
    return (pair == PairP2) ? layer_t'(4) : layer_t'(5);
  endfunction

  assign cand_ready_o = rst_ni;

  // ==========================================================================
  // CANDIDATE PIPELINE
  // ==========================================================================
  logic     [        LastStage:1]                valid_q;
  payload_t [        LastStage:1]                payload_q;
  logic     [        LastStage:1]                high_pt_q;
  logic     [        StepStart:1][NumLayers-1:0] mask_q;
  grid_t    [        LastStage:3]                base_q;
  logic     [LastStage:StepStart]                found_q;  // some point is compatible

  payload_t                                      payload_d;
  logic                                          high_pt_d;
  window_t                                       window_d;
  window_t                                       window_q;
  logic     [        NumRows-1:0]                inner_sel_d;
  logic     [        NumRows-1:0]                inner_sel_q;
  logic     [        NumRows-1:0]                anchor_sel_d;
  logic     [        NumRows-1:0]                anchor_sel_q;
  logic     [        NumGrid-1:0]                compat_d;
  logic     [        NumGrid-1:0]                compat_q2;
  logic     [        NumGrid-1:0]                compat_q3;
  grid_t                                         base_d;
  logic     [       NumLanes-1:0]                live_d;
  logic     [       NumLanes-1:0]                live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LastStage-1:1], cand_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    payload_q[1]       <= payload_d;
    high_pt_q[1]       <= high_pt_d;
    mask_q[1]          <= cand_i.mask;
    window_q           <= window_d;
    inner_sel_q        <= inner_sel_d;
    anchor_sel_q       <= anchor_sel_d;
    compat_q2          <= compat_d;
    compat_q3          <= compat_q2;
    base_q[3]          <= base_d;
    live_q             <= live_d;
    found_q[StepStart] <= |compat_q3;
    for (int stage = 2; stage <= LastStage; stage++) begin
      payload_q[stage] <= payload_q[stage-1];
      high_pt_q[stage] <= high_pt_q[stage-1];
    end
    for (int stage = 2; stage <= StepStart; stage++) begin
      mask_q[stage] <= mask_q[stage-1];
    end
    for (int stage = 4; stage <= LastStage; stage++) begin
      base_q[stage] <= base_q[stage-1];
    end
    for (int stage = StepStart + 1; stage <= LastStage; stage++) begin
      found_q[stage] <= found_q[stage-1];
    end
  end

  // ==========================================================================
  // STAGE 0: SEED BOUNDS AND CLASS
  // ==========================================================================
  always_comb begin
    z_t                z0_min;
    z_t                z0_max;
    z_t                inner_lo;
    z_t                inner_hi;
    z_t                anchor_lo;
    z_t                anchor_hi;
    logic [ClassW-1:0] grid;
    logic [ClassW-1:0] half_width;

    z0_min = cand_i.bank ? params_i[1].z0_min : params_i[0].z0_min;
    z0_max = cand_i.bank ? params_i[1].z0_max : params_i[0].z0_max;
    inner_lo = (cand_i.pair == PairP1) ? cand_i.point[1].z_lo : cand_i.point[0].z_lo;
    inner_hi = (cand_i.pair == PairP1) ? cand_i.point[1].z_hi : cand_i.point[0].z_hi;
    anchor_lo = (cand_i.pair == PairP2) ? cand_i.point[4].z_lo : cand_i.point[5].z_lo;
    anchor_hi = (cand_i.pair == PairP2) ? cand_i.point[4].z_hi : cand_i.point[5].z_hi;

    // The sign bits are repeated by hand. The 5.052 simulator turns a signed
    // cast of a difference packed into a struct field into a zero extension.
    window_d.inner_lo = {inner_lo[ZW-1], inner_lo} - {z0_max[ZW-1], z0_max};
    window_d.inner_hi = {inner_hi[ZW-1], inner_hi} - {z0_min[ZW-1], z0_min};
    window_d.anchor_lo = {anchor_lo[ZW-1], anchor_lo} - {z0_max[ZW-1], z0_max};
    window_d.anchor_hi = {anchor_hi[ZW-1], anchor_hi} - {z0_min[ZW-1], z0_min};
    window_d.spread_lo = {anchor_lo[ZW-1], anchor_lo} - {inner_hi[ZW-1], inner_hi};
    window_d.spread_hi = {anchor_hi[ZW-1], anchor_hi} - {inner_lo[ZW-1], inner_lo};
    window_d.ordered = (z0_min <= z0_max) && (inner_lo <= inner_hi) && (anchor_lo <= anchor_hi);

    // Row selects are registered one-hot, because each fans out to a whole
    // table row.
    inner_sel_d = '0;
    anchor_sel_d = '0;
    inner_sel_d[2*cand_i.bank+(cand_i.pair==PairP1)] = 1'b1;
    anchor_sel_d[2*cand_i.bank+(cand_i.pair==PairP2)] = 1'b1;

    grid = ClassW'(cand_i.lane);
    half_width = ClassW'(params_i[cand_i.bank].pt_half_width);
    high_pt_d = (grid + half_width >= ClassW'(16)) && (grid <= half_width + ClassW'(15));

    payload_d.seq = cand_i.seq;
    payload_d.buffer = cand_i.buffer;
    payload_d.bank = cand_i.bank;
    payload_d.pair = cand_i.pair;
    payload_d.owner = cand_i.owner;
    payload_d.copied = cand_i.copied;
    payload_d.addr = cand_i.addr;
    payload_d.point = cand_i.point;
    payload_d.lane = cand_i.lane;
    payload_d.phi0_max = cand_i.phi0_max;
    payload_d.phi0_min = cand_i.phi0_min;
  end

  // ==========================================================================
  // STAGE 1: COMPATIBLE POINTS
  // ==========================================================================
  // hi[t] >= lo[t] holds exactly when each of the three lower bounds is at
  // most each of the three upper bounds. Those nine compares reduce to a
  // window on R[i][t], one on R[a][t] and one on their difference, so no
  // max or min is formed for the 32 points.
  always_comb begin
    const_t [NumGrid-1:0] inner_row;
    const_t [NumGrid-1:0] anchor_row;

    inner_row  = '0;
    anchor_row = '0;
    for (int bank = 0; bank < NumBanksCfg; bank++) begin
      inner_row |= rz_i[bank][0] & {(NumGrid * ConstW) {inner_sel_q[2*bank]}};
      inner_row |= rz_i[bank][1] & {(NumGrid * ConstW) {inner_sel_q[2*bank+1]}};
      anchor_row |= rz_i[bank][5] & {(NumGrid * ConstW) {anchor_sel_q[2*bank]}};
      anchor_row |= rz_i[bank][4] & {(NumGrid * ConstW) {anchor_sel_q[2*bank+1]}};
    end

    for (int point = 0; point < NumGrid; point++) begin
      z0_t inner_const;
      z0_t anchor_const;
      z0_t spread;

      inner_const = z0_t'(inner_row[point]);
      anchor_const = z0_t'(anchor_row[point]);
      spread = anchor_const - inner_const;
      compat_d[point] = window_q.ordered
                     && (inner_const >= z0_t'(window_q.inner_lo))
                     && (inner_const <= z0_t'(window_q.inner_hi))
                     && (anchor_const >= z0_t'(window_q.anchor_lo))
                     && (anchor_const <= z0_t'(window_q.anchor_hi))
                     && (spread >= z0_t'(window_q.spread_lo))
                     && (spread <= z0_t'(window_q.spread_hi));
    end
  end

  // ==========================================================================
  // STAGE 2: LANE PICK
  // ==========================================================================
  // The wide bit is left unused, because a wide pick sets no flag in r-z.
  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    lane_pick_t pick;
    // verilator lint_on UNUSEDSIGNAL
    pick   = pick_lanes(compat_q2);
    base_d = pick.base;
  end

  // ==========================================================================
  // STAGE 3: LANE LIVENESS
  // ==========================================================================
  // With holes in the compatible points a wide pick can hold no compatible
  // lane. The steps then drop every other hit, and the candidate is dropped
  // at the end for want of a live lane.
  assign live_d = NumLanes'(compat_q3 >> base_q[3]);

  // ==========================================================================
  // STAGES 4 TO 9: LAYER STEPS
  // ==========================================================================
  // Every lane starts on the luminous window. Steps 0 and 1 then narrow it to
  // lo[t] and hi[t] of the seed hits, and steps 2 to 5 apply the other layers.
  z_t   [NumSteps:0][ NumLanes-1:0] step_mx;
  z_t   [NumSteps:0][ NumLanes-1:0] step_mn;
  logic [NumSteps:0][ NumLanes-1:0] step_live;
  logic [NumSteps:0][NumLayers-1:0] step_mask;
  logic [NumSteps:0][  CntIncW-1:0] step_drops;

  always_comb begin
    logic bank;
    bank = payload_q[StepStart].bank;
    for (int k = 0; k < NumLanes; k++) begin
      step_mx[0][k] = bank ? params_i[1].z0_min : params_i[0].z0_min;
      step_mn[0][k] = bank ? params_i[1].z0_max : params_i[0].z0_max;
    end
    step_live[0]  = live_q;
    step_mask[0]  = mask_q[StepStart];
    step_drops[0] = '0;
  end

  for (genvar step = 0; step < NumSteps; step++) begin : gen_step
    localparam int unsigned NumStepRows = rz_step_rows(step);

    const_t [NumBanksCfg-1:0][NumStepRows-1:0][NumGrid-1:0] step_rows;  // main row, then the other

    for (genvar bank = 0; bank < NumBanksCfg; bank++) begin : gen_bank
      assign step_rows[bank][0] = rz_i[bank][rz_main_layer(step)];
      if (NumStepRows > 1) begin : gen_alt
        assign step_rows[bank][1] = rz_i[bank][rz_alt_layer(step)];
      end
    end

    wac_rz_step #(
        .Step(step)
    ) u_step (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .rows_i (step_rows),
        .bank_i (payload_q[StepStart+step-2].bank),
        .pair_i (payload_q[StepStart+step-2].pair),
        .base_i (base_q[StepStart+step-1]),
        .point_i(payload_q[StepStart+step-1].point),
        .mx_i   (step_mx[step]),
        .mn_i   (step_mn[step]),
        .live_i (step_live[step]),
        .mask_i (step_mask[step]),
        .drops_i(step_drops[step]),
        .mx_o   (step_mx[step+1]),
        .mn_o   (step_mn[step+1]),
        .live_o (step_live[step+1]),
        .mask_o (step_mask[step+1]),
        .drops_o(step_drops[step+1])
    );
  end

  // ==========================================================================
  // STAGE 10: BEST LANE AND HIT THRESHOLD
  // ==========================================================================
  // Live lanes stay inside the luminous window, so their widths fit ZW bits.
  payload_t                   last;
  z_t          [NumLanes-1:0] last_mx;
  z_t          [NumLanes-1:0] last_mn;
  logic        [NumLanes-1:0] last_live;
  lane_width_t [NumLanes-1:0] width;
  logic        [NumLanes-1:0] best;
  logic        [   LaneW-1:0] best_lane;
  hit_count_t                 hits;
  hit_count_t                 threshold;
  logic                       pass;
  logic                       hit_drop;
  rz_cand_t                   out_d;
  logic                       flag_valid_d;
  cnt_inc_t                   cnt_d;

  assign last      = payload_q[LastStage];
  assign last_mx   = step_mx[NumSteps];
  assign last_mn   = step_mn[NumSteps];
  assign last_live = step_live[NumSteps];

  always_comb begin
    for (int k = 0; k < NumLanes; k++) begin
      width[k] = lane_width_t'(last_mn[k] - last_mx[k]);
    end

    // widest live lane, the lowest on a tie
    for (int k = 0; k < NumLanes; k++) begin
      best[k] = last_live[k];
      for (int j = 0; j < NumLanes; j++) begin
        if (j < k) begin
          best[k] &= !last_live[j] || (width[k] > width[j]);
        end else if (j > k) begin
          best[k] &= !last_live[j] || (width[k] >= width[j]);
        end
      end
    end

    best_lane = '0;
    for (int k = 0; k < NumLanes; k++) begin
      if (best[k]) begin
        best_lane = LaneW'(k);
      end
    end

    hits = '0;
    for (int layer = 0; layer < NumLayers; layer++) begin
      hits += hit_count_t'(step_mask[NumSteps][layer]);
    end
    threshold = high_pt_q[LastStage] ? hit_count_t'(params_i[last.bank].nhit_high)
                                     : hit_count_t'(params_i[last.bank].nhit_low);
    pass = found_q[LastStage] && (|last_live) && (hits >= threshold);
    hit_drop = found_q[LastStage] && (step_drops[NumSteps] != '0);
  end

  always_comb begin
    out_d               = '0;
    out_d.seq           = last.seq;
    out_d.buffer        = last.buffer;
    out_d.bank          = last.bank;
    out_d.pair          = last.pair;
    out_d.owner         = last.owner;
    out_d.copied        = last.copied;
    out_d.mask          = step_mask[NumSteps];
    out_d.addr          = last.addr;
    out_d.point         = last.point;
    out_d.lane          = last.lane;
    out_d.phi0_max      = last.phi0_max;
    out_d.phi0_min      = last.phi0_min;
    out_d.cot_lane      = base_q[LastStage] + grid_t'(best_lane);
    out_d.z0_max        = z0_t'(last_mx[best_lane]);
    out_d.z0_min        = z0_t'(last_mn[best_lane]);

    flag_valid_d        = valid_q[LastStage] && (!pass || hit_drop);

    cnt_d               = '0;
    cnt_d[CntRzDrop]    = CntIncW'(valid_q[LastStage] && !pass);
    cnt_d[CntRzHitDrop] = (valid_q[LastStage] && found_q[LastStage]) ? step_drops[NumSteps] : '0;
  end

  // ==========================================================================
  // OUTPUT
  // ==========================================================================
  logic out_valid_q;
  logic flag_valid_q;
  seq_t flag_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      flag_valid_q <= 1'b0;
      cnt_inc_o    <= '0;
    end else begin
      out_valid_q  <= valid_q[LastStage] && pass;
      flag_valid_q <= flag_valid_d;
      cnt_inc_o    <= cnt_d;
    end
  end

  always_ff @(posedge clk_i) begin
    out_o      <= out_d;
    flag_seq_q <= last.seq;
  end

  assign out_valid_o  = out_valid_q;
  assign flag_o.valid = flag_valid_q;
  assign flag_o.seq   = flag_seq_q;
  assign flag_o.flags = DropFlags;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  localparam int unsigned OutLatency = LastStage + 1;

  function automatic logic has_seed_layers(pair_e pair, logic [NumLayers-1:0] mask);
    return mask[inner_layer(pair)] && mask[anchor_layer(pair)];
  endfunction

  `WAC_ASSERT(RzReadyHigh, cand_ready_o)
  // The lane update takes the sign of the new width as its live test, which
  // needs mn >= mx on every live lane of a candidate.
  for (genvar step = 0; step < NumSteps; step++) begin : gen_step_ordered
    for (genvar k = 0; k < NumLanes; k++) begin : gen_lane
      `WAC_ASSERT(
          RzStepLiveOrdered,
          valid_q[StepStart+step] && step_live[step][k] |-> step_mn[step][k] >= step_mx[step][k])
    end
  end

  `WAC_ASSERT(RzCandHasSeeds, cand_valid_i |-> has_seed_layers(cand_i.pair, cand_i.mask))
  `WAC_ASSERT(RzOutHasSeeds, out_valid_o |-> has_seed_layers(out_o.pair, out_o.mask))
  `WAC_ASSERT(RzOutLaneOrdered, out_valid_o |-> out_o.z0_min >= out_o.z0_max)
  `WAC_ASSERT(RzOutPickLive, valid_q[LastStage] && pass |-> (|best))
  `WAC_ASSERT(RzBestOneHot, valid_q[LastStage] |-> $onehot0(best))
  `WAC_ASSERT_NEVER(RzBothOutcomes, out_valid_o && (cnt_inc_o[CntRzDrop] != '0))
  `WAC_ASSERT(RzOneOutcome,
              cand_valid_i |-> ##OutLatency out_valid_o || (cnt_inc_o[CntRzDrop] != '0))
  `WAC_ASSERT(RzNoSpuriousOutput,
              !cand_valid_i |-> ##OutLatency !out_valid_o && !flag_o.valid && (cnt_inc_o == '0))
  `WAC_ASSERT(RzFlagPerCandidate, flag_o.valid |-> $past(valid_q[LastStage]))
  `WAC_ASSERT(RzFlagWithCount,
              flag_o.valid == ((cnt_inc_o[CntRzDrop] != '0) || (cnt_inc_o[CntRzHitDrop] != '0)))
  `WAC_ASSERT(RzHitDropBound, cnt_inc_o[CntRzHitDrop] <= CntIncW'(NumLayers - 2))
  `WAC_ASSERT_KNOWN(RzOutValidKnown, out_valid_o)
  `WAC_ASSERT_KNOWN(RzFlagValidKnown, flag_o.valid)
  `WAC_ASSERT_KNOWN(RzCountKnown, cnt_inc_o)

endmodule
