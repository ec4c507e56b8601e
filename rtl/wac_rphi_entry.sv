// Seed entry of the r-phi pipeline: lanes, road windows, road lookups.
`include "wac_assert.svh"

module wac_rphi_entry
  import wac_pkg::*;
  import wac_rphi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic seed_valid_i,
    // The seed generator's live mask is not used by this pipeline.
    // verilator lint_off UNUSEDSIGNAL
    input seed_t seed_i,
    // verilator lint_on UNUSEDSIGNAL
    input params_t [NumBanksCfg-1:0] params_i,
    input const_t [NumBanksCfg-1:0][NumLayers-1:0][NumGrid-1:0] rphi_i,
    input const_t [NumBanksCfg-1:0][NumLayers-1:0][NumGrid-1:0] rz_i,
    input run_t [NumBufs-1:0][NumLayers-1:0] run_i,
    // The store's bits of a buffer change only with the writes of its next
    // event, which come after every seed of the buffer has left the entry,
    // so they are read where the hold is formed rather than carried along.
    input sure_t [NumBufs-1:0][NumLayers-1:0] sure_i,
    input hold_limit_t [NumBanksCfg-1:0][NumLayers-1:0] limit_i,

    output road_req_t [NumLayers-1:0] road_req_o,
    input  road_rsp_t [NumLayers-1:0] road_rsp_i,

    output logic                                        valid_o,      // a seed was in the slot
    output seed_info_t                                  info_o,
    output logic                                        hyp_valid_o,  // the seed has a live lane
    output hyp_t                                        hyp_o,
    output road_hit_t  [NumLayers-1:0][NumRoadHits-1:0] road_o
);

  localparam int unsigned CtxDepth = EntryLatency + RoadLatency;

  typedef struct packed {
    seq_t                      seq;
    buf_t                      buffer;
    logic                      bank;
    pair_e                     pair;
    src_e                      owner;
    grid_t                     base;
    hit_addr_t                 inner_addr;
    hit_addr_t                 anchor_addr;
    hit_t                      inner;
    hit_t                      anchor;
    hit_addr_t [NumLayers-1:0] stop;
    hit_addr_t [NumLayers-1:0] home_end;
    logic [NumLayers-1:0]      home_drop;
    logic                      cut_left;
    logic                      cut_right;
  } seed_ctx_t;

  localparam int unsigned CotLive = CotStart + CotLiveStage;
  localparam int unsigned CotWindow = CotStart + CotWindowStage;

  // Only the bank, pair and z extents of the seed are carried on.
  // verilator lint_off UNUSEDSIGNAL
  function automatic seed_z_t seed_z(seed_ctx_t ctx);
    seed_z_t seed;
    seed.bank      = ctx.bank;
    seed.pair      = ctx.pair;
    seed.inner_lo  = ctx.inner.z_lo;
    seed.inner_hi  = ctx.inner.z_hi;
    seed.anchor_lo = ctx.anchor.z_lo;
    seed.anchor_hi = ctx.anchor.z_hi;
    return seed;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic phi_t centre(phi_t lead, phi_t trail);
    logic [PhiW:0] sum;
    sum = (PhiW + 1)'(lead) + (PhiW + 1)'(trail);
    return phi_t'(sum >> 1);
  endfunction

  // ==========================================================================
  // VALID PIPE
  // ==========================================================================
  logic [CtxDepth:1] valid_q;
  logic [CtxDepth:3] live_any_q;
  logic [CtxDepth:CotLive+1] cot_any_q;

  // ==========================================================================
  // CYCLE 0: SEED EDGES AGAINST THEIR OWN LAYERS
  // ==========================================================================
  seed_ctx_t ctx_d;
  lanes_t    inner_lead_d;
  lanes_t    inner_trail_d;
  lanes_t    anchor_lead_d;
  lanes_t    anchor_trail_d;

  always_comb begin
    const_t [NumLanes-1:0] inner_const;
    const_t [NumLanes-1:0] anchor_const;

    inner_const  = lane_consts(rphi_i[seed_i.bank][inner_layer(seed_i.pair)], seed_i.base);
    anchor_const = lane_consts(rphi_i[seed_i.bank][anchor_layer(seed_i.pair)], seed_i.base);

    for (int k = 0; k < NumLanes; k++) begin
      inner_lead_d[k]   = edge_phi0(seed_i.inner.lead) - const_phi0(inner_const[k]);
      inner_trail_d[k]  = edge_phi0(seed_i.inner.trail) - const_phi0(inner_const[k]);
      anchor_lead_d[k]  = edge_phi0(seed_i.anchor.lead) - const_phi0(anchor_const[k]);
      anchor_trail_d[k] = edge_phi0(seed_i.anchor.trail) - const_phi0(anchor_const[k]);
    end

    // The run is taken now because the buffer can be reopened for a later
    // event before this seed leaves the pipeline.
    ctx_d.seq         = seed_i.seq;
    ctx_d.buffer      = seed_i.buffer;
    ctx_d.bank        = seed_i.bank;
    ctx_d.pair        = seed_i.pair;
    ctx_d.owner       = seed_i.owner;
    ctx_d.base        = seed_i.base;
    ctx_d.inner_addr  = seed_i.inner_addr;
    ctx_d.anchor_addr = seed_i.anchor_addr;
    ctx_d.inner       = seed_i.inner;
    ctx_d.anchor      = seed_i.anchor;
    ctx_d.home_drop   = seed_i.home_drop;
    ctx_d.cut_left    = 1'b0;
    ctx_d.cut_right   = 1'b0;
    for (int layer = 0; layer < NumLayers; layer++) begin
      ctx_d.stop[layer]     = run_i[seed_i.buffer][layer].stop;
      ctx_d.home_end[layer] = run_i[seed_i.buffer][layer].home_end;
      ctx_d.cut_left |= run_i[seed_i.buffer][layer].cut_left;
      ctx_d.cut_right |= run_i[seed_i.buffer][layer].cut_right;
    end
  end

  seed_ctx_t [CtxDepth:1] ctx_q;
  lanes_t                 inner_lead_q;
  lanes_t                 inner_trail_q;
  lanes_t                 anchor_lead_q;
  lanes_t                 anchor_trail_q;

  always_ff @(posedge clk_i) begin
    ctx_q[1]       <= ctx_d;
    inner_lead_q   <= inner_lead_d;
    inner_trail_q  <= inner_trail_d;
    anchor_lead_q  <= anchor_lead_d;
    anchor_trail_q <= anchor_trail_d;
    for (int stage = 2; stage <= CtxDepth; stage++) begin
      ctx_q[stage] <= ctx_q[stage-1];
    end
  end

  // ==========================================================================
  // CYCLE 1: SEED INTERVAL PER LANE
  // ==========================================================================
  lanes_t mx_d;
  lanes_t mn_d;

  always_comb begin
    for (int k = 0; k < NumLanes; k++) begin
      mx_d[k] = (anchor_lead_q[k] > inner_lead_q[k]) ? anchor_lead_q[k] : inner_lead_q[k];
      mn_d[k] = (anchor_trail_q[k] < inner_trail_q[k]) ? anchor_trail_q[k] : inner_trail_q[k];
    end
  end

  lanes_t [CtxDepth:2] mx_q;
  lanes_t [CtxDepth:2] mn_q;

  always_ff @(posedge clk_i) begin
    mx_q[2] <= mx_d;
    mn_q[2] <= mn_d;
    for (int stage = 3; stage <= CtxDepth; stage++) begin
      mx_q[stage] <= mx_q[stage-1];
      mn_q[stage] <= mn_q[stage-1];
    end
  end

  // ==========================================================================
  // CYCLES 1 TO 8: COT(THETA) PICK AND Z WINDOWS
  // ==========================================================================
  logic  [   NumLanes-1:0] cot_live;
  logic                    cot_any;
  zwin_t [   NumUnits-1:0] zwin;
  z_t    [NumBanksCfg-1:0] cot_z0_min;
  z_t    [NumBanksCfg-1:0] cot_z0_max;

  always_comb begin
    for (int bank = 0; bank < NumBanksCfg; bank++) begin
      cot_z0_min[bank] = params_i[bank].z0_min;
      cot_z0_max[bank] = params_i[bank].z0_max;
    end
  end

  wac_rphi_cot u_cot (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (valid_q[CotStart]),
      .seed_i     (seed_z(ctx_q[CotStart])),
      .seed_late_i(seed_z(ctx_q[CotStart+3])),
      .z0_min_i   (cot_z0_min),
      .z0_max_i   (cot_z0_max),
      .rz_i       (rz_i),
      .live_o     (cot_live),
      .zwin_o     (zwin)
  );

  assign cot_any = |cot_live;

  // ==========================================================================
  // CYCLE 2: LIVE LANES AND SHIFTED INTERVALS
  // ==========================================================================
  // The context taps below use a few fields each.
  // verilator lint_off UNUSEDSIGNAL
  seed_ctx_t                ctx2;
  // verilator lint_on UNUSEDSIGNAL
  logic      [NumLanes-1:0] live_d;
  logic      [NumLanes-1:0] high_pt_d;
  lanes_t    [NumUnits-1:0] lane_lo_d;
  lanes_t    [NumUnits-1:0] lane_hi_d;

  assign ctx2 = ctx_q[2];

  always_comb begin
    logic [GridW+1:0] half_width;

    half_width = (GridW + 2)'(params_i[ctx2.bank].pt_half_width);

    for (int k = 0; k < NumLanes; k++) begin
      phi0_t             width;
      logic  [GridW+1:0] grid;
      width = mn_q[2][k] - mx_q[2][k];
      live_d[k] = !width[Phi0W-1];
      grid = (GridW + 2)'(ctx2.base) + (GridW + 2)'(k);
      high_pt_d[k] = (grid + half_width >= (GridW + 2)'(16)) && (grid <= half_width + (GridW + 2)'(15));
    end

    for (int unit = 0; unit < NumUnits; unit++) begin
      const_t [NumLanes-1:0] unit_const;
      unit_const = lane_consts(rphi_i[ctx2.bank][unit_layer(unit, ctx2.pair)], ctx2.base);
      for (int k = 0; k < NumLanes; k++) begin
        lane_lo_d[unit][k] = mx_q[2][k] + const_phi0(unit_const[k]);
        lane_hi_d[unit][k] = mn_q[2][k] + const_phi0(unit_const[k]);
      end
    end
  end

  logic   [NumLanes-1:0]               live_q;
  logic   [  CtxDepth:3][NumLanes-1:0] high_pt_q;
  lanes_t [NumUnits-1:0]               lane_lo_q;
  lanes_t [NumUnits-1:0]               lane_hi_q;

  always_ff @(posedge clk_i) begin
    live_q       <= live_d;
    high_pt_q[3] <= high_pt_d;
    lane_lo_q    <= lane_lo_d;
    lane_hi_q    <= lane_hi_d;
    for (int stage = 4; stage <= CtxDepth; stage++) begin
      high_pt_q[stage] <= high_pt_q[stage-1];
    end
  end

  // ==========================================================================
  // CYCLE 3: WINDOW EDGES OVER LANE GROUPS
  // ==========================================================================
  pick_t [NumUnits-1:0][1:0] lo_pick_d;
  pick_t [NumUnits-1:0][1:0] hi_pick_d;

  always_comb begin
    for (int unit = 0; unit < NumUnits; unit++) begin
      for (int group = 0; group < 2; group++) begin
        lo_pick_d[unit][group] = pick4(lane_lo_q[unit][group*4+:4], live_q[group*4+:4], 1'b0);
        hi_pick_d[unit][group] = pick4(lane_hi_q[unit][group*4+:4], live_q[group*4+:4], 1'b1);
      end
    end
  end

  pick_t [NumUnits-1:0][1:0] lo_pick_q;
  pick_t [NumUnits-1:0][1:0] hi_pick_q;

  always_ff @(posedge clk_i) begin
    lo_pick_q <= lo_pick_d;
    hi_pick_q <= hi_pick_d;
  end

  // ==========================================================================
  // CYCLE 4: WINDOWS AND LOOKUP POINTS
  // ==========================================================================
  // verilator lint_off UNUSEDSIGNAL
  seed_ctx_t                ctx4;
  // verilator lint_on UNUSEDSIGNAL
  window_t   [NumUnits-1:0] window_d;
  phi_t      [NumUnits-1:0] lookup_d;

  assign ctx4 = ctx_q[4];

  // The lookup point is taken from both group minima in parallel with their
  // compare, to keep the subtract off the compare path.
  always_comb begin
    for (int unit = 0; unit < NumUnits; unit++) begin
      logic        [TolW-1:0] max_width;
      logic signed [ Phi0W:0] low_edge  [2];
      logic signed [ Phi0W:0] point;
      logic                   lo_second;

      max_width = params_i[ctx4.bank].max_width[unit_layer(unit, ctx4.pair)];
      for (int group = 0; group < 2; group++) begin
        low_edge[group] = (Phi0W + 1)'(lo_pick_q[unit][group].value) - (Phi0W + 1)'(max_width);
      end

      lo_second = second_wins(lo_pick_q[unit][0], lo_pick_q[unit][1], 1'b0);
      window_d[unit].lo = lo_second ? lo_pick_q[unit][1].value : lo_pick_q[unit][0].value;
      window_d[unit].hi = second_wins(hi_pick_q[unit][0], hi_pick_q[unit][1], 1'b1) ?
          hi_pick_q[unit][1].value : hi_pick_q[unit][0].value;
      point = lo_second ? low_edge[1] : low_edge[0];

      if (point < 0) begin
        lookup_d[unit] = '0;
      end else if (point > (Phi0W + 1)'(2 ** PhiW - 1)) begin
        lookup_d[unit] = '1;
      end else begin
        lookup_d[unit] = phi_t'(point);
      end
    end
  end

  window_t [  CtxDepth:5][NumUnits-1:0] window_q;
  phi_t    [NumUnits-1:0]               lookup_q;

  always_ff @(posedge clk_i) begin
    window_q[5] <= window_d;
    lookup_q    <= lookup_d;
    for (int stage = 6; stage <= CtxDepth; stage++) begin
      window_q[stage] <= window_q[stage-1];
    end
  end

  // ==========================================================================
  // CYCLE 5: ROAD REQUESTS
  // ==========================================================================
  // verilator lint_off UNUSEDSIGNAL
  seed_ctx_t ctx5;
  // verilator lint_on UNUSEDSIGNAL

  assign ctx5 = ctx_q[5];

  always_comb begin
    for (int layer = 0; layer < NumLayers; layer++) begin
      road_req_o[layer].valid = valid_q[5] && live_any_q[5] && cot_any &&
          is_read_layer(ctx5.pair, layer_t'(layer));
      road_req_o[layer].buffer = ctx5.buffer;
      road_req_o[layer].run = RunBarrel;
      road_req_o[layer].phi = lookup_q[layer_unit(layer)];
    end
  end

  // ==========================================================================
  // CYCLE 8: ROAD RESPONSES
  // ==========================================================================
  // The buffer is done with once the lookups are issued.
  // verilator lint_off UNUSEDSIGNAL
  seed_ctx_t                                  ctx8;
  // verilator lint_on UNUSEDSIGNAL
  logic      [NumLayers-1:0]                  third;
  road_hit_t [NumLayers-1:0][NumRoadHits-1:0] select_hit;

  assign ctx8 = ctx_q[CtxDepth];

  for (genvar layer = 0; layer < NumLayers; layer++) begin : gen_select
    logic road_enable;

    assign road_enable = valid_q[CtxDepth] && live_any_q[CtxDepth] && cot_any_q[CtxDepth] &&
        is_read_layer(
        ctx8.pair, layer_t'(layer)
    );

    wac_rphi_select u_select (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .enable_i(road_enable),
        .window_i(window_q[CtxDepth][layer_unit(layer)]),
        .zwin_i  (zwin[layer_unit(layer)]),
        .stop_i  (ctx8.stop[layer]),
        .road_i  (road_rsp_i[layer]),
        .hit_o   (select_hit[layer]),
        .third_o (third[layer])
    );
  end

  // ==========================================================================
  // CYCLE 9: INFO AND ENTRY HYPOTHESIS
  // ==========================================================================
  sure_t [NumLayers-1:0] seed_sure;

  // A home layer that may have lost a word holds no hit for certain, because
  // the lost word can change which words a neighbor keeps and pairs.
  always_comb begin
    for (int layer = 0; layer < NumLayers; layer++) begin
      seed_sure[layer] = ctx8.home_drop[layer] ? '0 : sure_i[ctx8.buffer][layer];
    end
  end

  seed_info_t info_d;
  hyp_t       hyp_d;
  hold_t      inner_hold;
  hold_t      anchor_hold;

  always_comb begin
    layer_t inner;
    layer_t anchor;

    inner = inner_layer(ctx8.pair);
    anchor = anchor_layer(ctx8.pair);
    inner_hold = hold_of(
      ctx8.inner_addr,
      ctx8.inner.lead,
      ctx8.inner.trail,
      ctx8.home_end[inner],
      seed_sure[inner],
      limit_i[ctx8.bank][inner]
    );
    anchor_hold = hold_of(
      ctx8.anchor_addr,
      ctx8.anchor.lead,
      ctx8.anchor.trail,
      ctx8.home_end[anchor],
      seed_sure[anchor],
      limit_i[ctx8.bank][anchor]
    );
  end

  always_comb begin
    layer_t inner;
    layer_t anchor;

    info_d                     = '0;
    info_d.seq                 = ctx8.seq;
    info_d.bank                = ctx8.bank;
    info_d.buffer              = ctx8.buffer;
    info_d.pair                = ctx8.pair;
    info_d.owner               = ctx8.owner;
    info_d.base                = ctx8.base;
    info_d.high_pt             = high_pt_q[CtxDepth];
    info_d.nhit_high           = params_i[ctx8.bank].nhit_high;
    info_d.nhit_low            = params_i[ctx8.bank].nhit_low;
    info_d.n_shared            = params_i[ctx8.bank].n_shared;
    info_d.p0_enable           = params_i[ctx8.bank].pair_enable[PairP0];
    info_d.home_end5           = ctx8.home_end[5];
    info_d.cut_left            = ctx8.cut_left;
    info_d.cut_right           = ctx8.cut_right;
    info_d.no_cot              = !cot_any_q[CtxDepth];

    inner                      = inner_layer(ctx8.pair);
    anchor                     = anchor_layer(ctx8.pair);
    hyp_d                      = '0;
    hyp_d.mx                   = mx_q[CtxDepth];
    hyp_d.mn                   = mn_q[CtxDepth];
    hyp_d.mask[inner]          = 1'b1;
    hyp_d.mask[anchor]         = 1'b1;
    hyp_d.addr[inner]          = ctx8.inner_addr;
    hyp_d.addr[anchor]         = ctx8.anchor_addr;
    hyp_d.point[inner].centre  = centre(ctx8.inner.lead, ctx8.inner.trail);
    hyp_d.point[inner].z_lo    = ctx8.inner.z_lo;
    hyp_d.point[inner].z_hi    = ctx8.inner.z_hi;
    hyp_d.point[anchor].centre = centre(ctx8.anchor.lead, ctx8.anchor.trail);
    hyp_d.point[anchor].z_lo   = ctx8.anchor.z_lo;
    hyp_d.point[anchor].z_hi   = ctx8.anchor.z_hi;
    hyp_d.hold[inner]          = inner_hold;
    hyp_d.hold[anchor]         = anchor_hold;
  end

  seed_info_t                 info_q;
  hyp_t                       hyp_q;
  hit_addr_t  [NumLayers-1:0] home_end_q;
  logic       [NumLayers-1:0] home_drop_q;

  always_ff @(posedge clk_i) begin
    info_q      <= info_d;
    hyp_q       <= hyp_d;
    home_end_q  <= ctx8.home_end;
    home_drop_q <= ctx8.home_drop;
  end

  // Third hits come straight from the layer selects, which register them in
  // the same cycle.
  always_comb begin
    info_o           = info_q;
    info_o.third_hit = third;
  end

  assign hyp_o = hyp_q;

  // HOLD OF THE ROAD HITS
  always_comb begin
    for (int layer = 0; layer < NumLayers; layer++) begin
      sure_t sure;
      sure = home_drop_q[layer] ? '0 : sure_i[info_q.buffer][layer];
      for (int hit = 0; hit < NumRoadHits; hit++) begin
        road_o[layer][hit] = select_hit[layer][hit];
        road_o[layer][hit].hold = '0;
        if (select_hit[layer][hit].valid) begin
          road_o[layer][hit].hold = hold_of(
            select_hit[layer][hit].addr,
            select_hit[layer][hit].lead,
            select_hit[layer][hit].trail,
            home_end_q[layer],
            sure,
            limit_i[info_q.bank][layer]
          );
        end
      end
    end
  end

  // ==========================================================================
  // VALID REGISTERS
  // ==========================================================================
  logic valid_out_q;
  logic hyp_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      live_any_q  <= '0;
      cot_any_q   <= '0;
      valid_out_q <= 1'b0;
      hyp_valid_q <= 1'b0;
    end else begin
      valid_q     <= {valid_q[CtxDepth-1:1], seed_valid_i};
      live_any_q  <= {live_any_q[CtxDepth-1:3], |live_d};
      cot_any_q   <= {cot_any_q[CtxDepth-1:CotLive+1], cot_any};
      valid_out_q <= valid_q[CtxDepth];
      hyp_valid_q <= valid_q[CtxDepth] && live_any_q[CtxDepth] && cot_any_q[CtxDepth];
    end
  end

  assign valid_o     = valid_out_q;
  assign hyp_valid_o = hyp_valid_q;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  `WAC_ASSERT_KNOWN(EntryValidKnown, seed_valid_i)
  `WAC_ASSERT(EntryBaseInGrid, seed_valid_i |-> (seed_i.base <= grid_t'(NumGrid - NumLanes)))
  logic road_any;

  always_comb begin
    road_any = 1'b0;
    for (int layer = 0; layer < NumLayers; layer++) begin
      road_any |= road_req_o[layer].valid;
    end
  end

  logic windows_ordered;

  always_comb begin
    windows_ordered = 1'b1;
    for (int unit = 0; unit < NumUnits; unit++) begin
      windows_ordered &= window_q[5][unit].lo <= window_q[5][unit].hi;
    end
  end

  // A hit of a neighbor's region is held by that neighbor alone.
  logic region_held;

  always_comb begin
    region_held = 1'b1;
    for (int layer = 0; layer < NumLayers; layer++) begin
      for (int hit = 0; hit < NumRoadHits; hit++) begin
        if (road_o[layer][hit].valid && (road_o[layer][hit].addr < hit_addr_t'(HomeBase))) begin
          region_held &= road_o[layer][hit].hold == hold_t'{sure: 2'b01, may: 2'b01};
        end
        if (road_o[layer][hit].valid && (road_o[layer][hit].addr >= home_end_q[layer])) begin
          region_held &= road_o[layer][hit].hold == hold_t'{sure: 2'b10, may: 2'b10};
        end
      end
    end
  end

  `WAC_ASSERT(EntryWindowsOrdered, valid_q[5] |-> windows_ordered)
  `WAC_ASSERT(EntryRegionHeld, region_held)
  `WAC_ASSERT(EntryNoRoadWithoutSeed, road_any |-> valid_q[EntryLatency])
  `WAC_ASSERT(EntryNoRoadWithoutCot, road_any |-> cot_any)
  `WAC_ASSERT(EntryHypHasCot, hyp_valid_o |-> valid_o && !info_o.no_cot)

  if ((CotLive != EntryLatency) || (CotWindow != CtxDepth)) begin : gen_cot_timing
    $error("cot(theta) pick out of step with the road lookups");
  end

endmodule
