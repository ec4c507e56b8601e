// Seed generator with two anchor engines and the 64-step seed arbiter.
`include "wac_assert.svh"

module wac_seed_gen
  import wac_pkg::*;
(
    input  logic                                                       clk_i,
    // The assertions sample rst_ni as well, which Verilator reports as a
    // synchronous use of an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  evt_strobe_t                                                seed_start_i,
    input  params_t      [NumBanksCfg-1:0]                             params_i,
    input  const_t       [NumBanksCfg-1:0][ NumPairs-1:0][NumGrid-1:0] seedc_i,
    input  const_t       [NumBanksCfg-1:0][NumLayers-1:0][NumGrid-1:0] rz_i,
    input  run_t         [    NumBufs-1:0][NumLayers-1:0]              run_i,
    input  home_lead_t   [    NumBufs-1:0][          1:0]              home_lead_i,
    output range_req_t   [  NumRanges-1:0]                             range_req_o,
    input  range_rsp_t   [  NumRanges-1:0]                             range_rsp_i,
    output quad_req_t    [ NumSgQuads-1:0]                             quad_req_o,
    input  quad_t        [ NumSgQuads-1:0]                             quad_rsp_i,
    output logic         [            1:0]                             seed_valid_o,
    output seed_t        [            1:0]                             seed_o,
    output flag_report_t                                               flag_o,
    output cnt_inc_t                                                   cnt_inc_o
);

  localparam int unsigned ItemArrive = 2 * QuadLatency + RangeLatency + 3;  // start to first item
  localparam int unsigned SlotsA = 2 * QuadReads;
  localparam int unsigned SlotsB = QuadReads;
  localparam int unsigned Slots = SlotsA + SlotsB;
  localparam int unsigned StepW = $clog2(SeedBudget);
  localparam int unsigned DropW = HitAddrW + 1;
  localparam int unsigned AnchorA = 5;
  localparam int unsigned AnchorB = 4;
  localparam int unsigned MaxInc = (1 << CntIncW) - 1;

  // ==========================================================================
  // ENGINES
  // ==========================================================================
  range_req_t [        1:0] range_req_a;
  range_rsp_t [        1:0] range_rsp_a;
  quad_req_t  [        1:0] chunk_req_a;
  quad_t      [        1:0] chunk_rsp_a;
  logic                     item_valid_a;
  seed_t      [ SlotsA-1:0] item_seed_a;
  logic       [ SlotsA-1:0] item_found_a;
  logic       [CntIncW-1:0] item_no_cot_a;
  hit_addr_t                item_anchor_a;  // walk position of the item's anchor
  logic                     item_anchor_done_a;
  logic                     item_engine_done_a;
  logic                     item_pop_a;

  range_req_t [        0:0] range_req_b;
  range_rsp_t [        0:0] range_rsp_b;
  quad_req_t  [        0:0] chunk_req_b;
  quad_t      [        0:0] chunk_rsp_b;
  logic                     item_valid_b;
  seed_t      [ SlotsB-1:0] item_seed_b;
  logic       [ SlotsB-1:0] item_found_b;
  logic       [CntIncW-1:0] item_no_cot_b;
  hit_addr_t                item_anchor_b;
  logic                     item_anchor_done_b;
  logic                     item_engine_done_b;
  logic                     item_pop_b;

  assign range_req_o[PairP0]       = range_req_a[0];
  assign range_req_o[PairP1]       = range_req_a[1];
  assign range_req_o[PairP2]       = range_req_b[0];
  assign range_rsp_a[0]            = range_rsp_i[PairP0];
  assign range_rsp_a[1]            = range_rsp_i[PairP1];
  assign range_rsp_b[0]            = range_rsp_i[PairP2];
  assign quad_req_o[SgCopyP0Inner] = chunk_req_a[0];
  assign quad_req_o[SgCopyP1Inner] = chunk_req_a[1];
  assign quad_req_o[SgCopyP2Inner] = chunk_req_b[0];
  assign chunk_rsp_a[0]            = quad_rsp_i[SgCopyP0Inner];
  assign chunk_rsp_a[1]            = quad_rsp_i[SgCopyP1Inner];
  assign chunk_rsp_b[0]            = quad_rsp_i[SgCopyP2Inner];

  wac_seed_engine #(
      .Pairs      (2),
      .FirstPair  (int'(PairP0)),
      .AnchorLayer(AnchorA)
  ) u_engine_a (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .start_i               (seed_start_i),
      .params_i              (params_i),
      .seedc_i               (seedc_i),
      .rz_i                  (rz_i),
      .run_i                 (run_i),
      .home_lead_i           (home_lead_i),
      .anchor_req_o          (quad_req_o[SgCopyAnchorA]),
      .anchor_rsp_i          (quad_rsp_i[SgCopyAnchorA]),
      .range_req_o           (range_req_a),
      .range_rsp_i           (range_rsp_a),
      .chunk_req_o           (chunk_req_a),
      .chunk_rsp_i           (chunk_rsp_a),
      .item_valid_o          (item_valid_a),
      .item_seed_o           (item_seed_a),
      .item_found_o          (item_found_a),
      .item_no_cot_o         (item_no_cot_a),
      .item_anchor_position_o(item_anchor_a),
      .item_anchor_done_o    (item_anchor_done_a),
      .item_engine_done_o    (item_engine_done_a),
      .item_pop_i            (item_pop_a)
  );

  wac_seed_engine #(
      .Pairs      (1),
      .FirstPair  (int'(PairP2)),
      .AnchorLayer(AnchorB)
  ) u_engine_b (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .start_i               (seed_start_i),
      .params_i              (params_i),
      .seedc_i               (seedc_i),
      .rz_i                  (rz_i),
      .run_i                 (run_i),
      .home_lead_i           (home_lead_i),
      .anchor_req_o          (quad_req_o[SgCopyAnchorB]),
      .anchor_rsp_i          (quad_rsp_i[SgCopyAnchorB]),
      .range_req_o           (range_req_b),
      .range_rsp_i           (range_rsp_b),
      .chunk_req_o           (chunk_req_b),
      .chunk_rsp_i           (chunk_rsp_b),
      .item_valid_o          (item_valid_b),
      .item_seed_o           (item_seed_b),
      .item_found_o          (item_found_b),
      .item_no_cot_o         (item_no_cot_b),
      .item_anchor_position_o(item_anchor_b),
      .item_anchor_done_o    (item_anchor_done_b),
      .item_engine_done_o    (item_engine_done_b),
      .item_pop_i            (item_pop_b)
  );

  // ==========================================================================
  // EVENT CONTEXT
  // ==========================================================================
  logic      [ItemArrive-2:0] phase_q;
  logic                       step_load;  // last cycle before step 0
  seq_t                       pending_seq_q;
  logic      [ NumLayers-1:0] pending_home_drop_q;  // home layers that may have lost a word
  logic      [ NumLayers-1:0] step_home_drop_q;
  hit_addr_t                  pending_end_a_q;  // one past the engine's last walk position
  hit_addr_t                  pending_end_b_q;
  logic                       pending_idle_a_q;  // engine has no anchors or no enabled pair
  logic                       pending_idle_b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= {phase_q[ItemArrive-3:0], seed_start_i.valid};
    end
  end

  assign step_load = phase_q[ItemArrive-2];

  // An engine walks every anchor of its run, neighbor regions included, and
  // numbers them from HomeBase as the engine does.
  always_ff @(posedge clk_i) begin
    if (seed_start_i.valid) begin
      logic      [NumPairs-1:0] enable;
      buf_t                     buffer;
      hit_addr_t                end_a;
      hit_addr_t                end_b;
      enable = params_i[seed_start_i.desc.bank].pair_enable;
      buffer = seed_start_i.desc.buffer;
      end_a  = hit_addr_t'(HomeBase) + run_i[buffer][AnchorA].stop - run_i[buffer][AnchorA].start;
      end_b  = hit_addr_t'(HomeBase) + run_i[buffer][AnchorB].stop - run_i[buffer][AnchorB].start;
      pending_seq_q <= seed_start_i.desc.seq;
      // The order error does not tell the link, so it counts against every layer.
      pending_home_drop_q <= seed_start_i.desc.flags.trunc
                           | {NumLayers{seed_start_i.desc.flags.order_err}};
      pending_end_a_q <= end_a;
      pending_end_b_q <= end_b;
      pending_idle_a_q <= !(enable[PairP0] || enable[PairP1]) || end_a <= hit_addr_t'(HomeBase);
      pending_idle_b_q <= !enable[PairP2] || end_b <= hit_addr_t'(HomeBase);
    end
  end

  // ==========================================================================
  // STEP ARBITER
  // ==========================================================================
  logic                    step_active_q;
  logic      [  StepW-1:0] step_q;
  seq_t                    step_seq_q;
  hit_addr_t               end_a_q;
  hit_addr_t               end_b_q;
  logic                    done_a_q;
  logic                    done_b_q;
  logic      [ SlotsA-1:0] taken_a_q;
  logic      [ SlotsB-1:0] taken_b_q;
  logic                    wide_seen_q;
  logic                    fresh_a_q;  // engine's current item is new in this step
  logic                    fresh_b_q;

  seed_t     [  Slots-1:0] offer;
  logic      [ SlotsA-1:0] left_a;
  logic      [ SlotsB-1:0] left_b;
  logic      [  Slots-1:0] left;
  logic                    b_first;  // odd step, engine B has priority
  logic      [  Slots-1:0] first;
  logic      [  Slots-1:0] second;
  logic      [  Slots-1:0] pick;
  logic      [ SlotsA-1:0] pick_a;
  logic      [ SlotsB-1:0] pick_b;
  logic                    last_step;
  seed_t     [        1:0] slot_seed;
  logic      [        1:0] slot_valid;
  logic      [        1:0] slot_wide;
  logic      [  DropW-1:0] drop_a;
  logic      [  DropW-1:0] drop_b;
  logic      [  DropW-1:0] drop_total;
  logic      [CntIncW-1:0] no_cot_total;

  assign offer   = {item_seed_b, item_seed_a};
  assign left_a  = (step_active_q && item_valid_a) ? item_found_a & ~taken_a_q : '0;
  assign left_b  = (step_active_q && item_valid_b) ? item_found_b & ~taken_b_q : '0;
  assign left    = {left_b, left_a};
  assign b_first = step_q[0];

  // The engine with priority is rotated into the low bits, so that the two
  // lowest set bits give both slots in offer order, and rotated back.
  always_comb begin
    logic [Slots-1:0] ranked;
    logic [Slots-1:0] ranked_first;
    logic [Slots-1:0] rest;
    logic [Slots-1:0] ranked_second;

    ranked        = b_first ? {left_a, left_b} : left;
    ranked_first  = ranked & (~ranked + Slots'(1));
    rest          = ranked & ~ranked_first;
    ranked_second = rest & (~rest + Slots'(1));
    if (b_first) begin
      first  = {ranked_first[SlotsB-1:0], ranked_first[Slots-1:SlotsB]};
      second = {ranked_second[SlotsB-1:0], ranked_second[Slots-1:SlotsB]};
    end else begin
      first  = ranked_first;
      second = ranked_second;
    end
    pick = first | second;
    pick_a = pick[SlotsA-1:0];
    pick_b = pick[Slots-1:SlotsA];

    slot_seed = '0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (first[slot]) begin
        slot_seed[0] = offer[slot];
      end
      if (second[slot]) begin
        slot_seed[1] = offer[slot];
      end
    end
    slot_seed[0].seq = step_seq_q;
    slot_seed[1].seq = step_seq_q;
    slot_valid       = {|second, |first};
    slot_wide        = {slot_valid[1] && slot_seed[1].wide, slot_valid[0] && slot_seed[0].wide};
    for (int unsigned slot = 0; slot < 2; slot++) begin
      slot_seed[slot].home_drop = step_home_drop_q;
    end
  end

  assign item_pop_a = step_active_q && item_valid_a && ((left[SlotsA-1:0] & ~pick_a) == '0);
  assign item_pop_b = step_active_q && item_valid_b && ((left[Slots-1:SlotsA] & ~pick_b) == '0);
  assign last_step  = step_active_q && (step_q == StepW'(SeedBudget - 1));

  // An anchor counts as not examined while any of its items is unfinished,
  // which includes the anchor of a popped item that was not its last.
  always_comb begin
    drop_a = '0;
    drop_b = '0;
    if (item_valid_a) begin
      drop_a = DropW'(end_a_q) - DropW'(item_anchor_a) - DropW'(item_pop_a && item_anchor_done_a);
    end
    if (item_valid_b) begin
      drop_b = DropW'(end_b_q) - DropW'(item_anchor_b) - DropW'(item_pop_b && item_anchor_done_b);
    end
    drop_total = drop_a + drop_b;
  end

  // Pairs that failed only the cot(theta) test count once, in the first step
  // their item is current.
  always_comb begin
    no_cot_total = '0;
    if (step_active_q && fresh_a_q && item_valid_a) begin
      no_cot_total = no_cot_total + item_no_cot_a;
    end
    if (step_active_q && fresh_b_q && item_valid_b) begin
      no_cot_total = no_cot_total + item_no_cot_b;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_active_q <= 1'b0;
      step_q        <= '0;
      done_a_q      <= 1'b1;
      done_b_q      <= 1'b1;
      taken_a_q     <= '0;
      taken_b_q     <= '0;
      wide_seen_q   <= 1'b0;
      fresh_a_q     <= 1'b0;
      fresh_b_q     <= 1'b0;
    end else if (step_load) begin
      step_active_q <= 1'b1;
      step_q        <= '0;
      done_a_q      <= pending_idle_a_q;
      done_b_q      <= pending_idle_b_q;
      taken_a_q     <= '0;
      taken_b_q     <= '0;
      wide_seen_q   <= 1'b0;
      fresh_a_q     <= 1'b1;
      fresh_b_q     <= 1'b1;
    end else if (step_active_q) begin
      step_active_q <= !last_step;
      step_q        <= step_q + StepW'(1);
      done_a_q      <= done_a_q || (item_pop_a && item_engine_done_a);
      done_b_q      <= done_b_q || (item_pop_b && item_engine_done_b);
      taken_a_q     <= item_pop_a ? '0 : taken_a_q | pick_a;
      taken_b_q     <= item_pop_b ? '0 : taken_b_q | pick_b;
      wide_seen_q   <= wide_seen_q || (|slot_wide);
      fresh_a_q     <= item_pop_a;
      fresh_b_q     <= item_pop_b;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_load) begin
      step_seq_q       <= pending_seq_q;
      step_home_drop_q <= pending_home_drop_q;
      end_a_q          <= pending_end_a_q;
      end_b_q          <= pending_end_b_q;
    end
  end

  // ==========================================================================
  // OUTPUTS
  // ==========================================================================
  logic       [        1:0] seed_valid_q;
  seed_t      [        1:0] seed_q;
  logic       [        1:0] wide_inc_q;
  logic       [CntIncW-1:0] no_cot_inc_q;
  logic       [  DropW-1:0] drop_left_q;
  logic       [CntIncW-1:0] drop_emit;
  logic                     flag_valid_q;
  seq_t                     flag_seq_q;
  evt_flags_t               flag_flags_q;

  assign drop_emit = (drop_left_q > DropW'(MaxInc)) ? CntIncW'(MaxInc) : CntIncW'(drop_left_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_valid_q <= '0;
      wide_inc_q   <= '0;
      no_cot_inc_q <= '0;
      drop_left_q  <= '0;
      flag_valid_q <= 1'b0;
    end else begin
      seed_valid_q <= slot_valid;
      wide_inc_q   <= 2'(slot_wide[0]) + 2'(slot_wide[1]);
      no_cot_inc_q <= no_cot_total;
      drop_left_q  <= last_step ? drop_total : drop_left_q - DropW'(drop_emit);
      flag_valid_q <= last_step && ((drop_total != '0) || wide_seen_q || (|slot_wide));
    end
  end

  always_ff @(posedge clk_i) begin
    seed_q <= slot_seed;
    if (last_step) begin
      flag_seq_q             <= step_seq_q;
      flag_flags_q           <= '0;
      flag_flags_q.seed_cut  <= drop_total != '0;
      flag_flags_q.seed_wide <= wide_seen_q || (|slot_wide);
    end
  end

  assign seed_valid_o = seed_valid_q;
  assign seed_o       = seed_q;
  assign flag_o.valid = flag_valid_q;
  assign flag_o.seq   = flag_seq_q;
  assign flag_o.flags = flag_flags_q;

  always_comb begin
    cnt_inc_o               = '0;
    cnt_inc_o[CntSeedDrop]  = drop_emit;
    cnt_inc_o[CntSeedWide]  = CntIncW'(wide_inc_q);
    cnt_inc_o[CntSeedNoCot] = no_cot_inc_q;
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  localparam int unsigned SinceW = 8;

  logic [SinceW-1:0] since_q;  // cycles since the last start
  logic [SinceW-1:0] since_prev_q;  // the same for the start before it
  logic              out_active_q;
  logic [ StepW-1:0] out_step_q;
  logic [       7:0] event_seeds_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q       <= '1;
      since_prev_q  <= '1;
      out_active_q  <= 1'b0;
      out_step_q    <= '0;
      event_seeds_q <= '0;
    end else begin
      if (seed_start_i.valid) begin
        since_q      <= SinceW'(1);
        since_prev_q <= (since_q == '1) ? since_q : since_q + SinceW'(1);
      end else begin
        if (since_q != '1) begin
          since_q <= since_q + SinceW'(1);
        end
        if (since_prev_q != '1) begin
          since_prev_q <= since_prev_q + SinceW'(1);
        end
      end
      out_active_q <= step_active_q;
      out_step_q   <= step_q;
      if (step_active_q && (step_q == '0)) begin
        event_seeds_q <= 8'(slot_valid[0]) + 8'(slot_valid[1]);
      end else begin
        event_seeds_q <= event_seeds_q + 8'(slot_valid[0]) + 8'(slot_valid[1]);
      end
    end
  end

  initial begin
    assert (SeedLatency == ItemArrive + 1)
    else $fatal(1, "%m: SeedLatency must be %0d", ItemArrive + 1);
  end
`endif

  `WAC_ASSERT(seed_slot_order, seed_valid_o[1] |-> seed_valid_o[0])
  `WAC_ASSERT(seed_two_per_step, $countones(pick) <= 2)
  `WAC_ASSERT(
      seed_priority_first,
      |first |-> (b_first ? (|first[Slots-1:SlotsA] || (left_b == '0)) : (|first[SlotsA-1:0] || (left_a == '0))))
  // The last steps of an event leave after the next event has started.
  `WAC_ASSERT(
      seed_in_budget,
      |seed_valid_o |-> out_active_q && ((since_q == SinceW'(SeedLatency) + SinceW'(out_step_q)) || (since_q <= SinceW'(SeedLatency) && since_prev_q == SinceW'(SeedLatency) + SinceW'(out_step_q))))
  `WAC_ASSERT(seed_fixed_latency,
              seed_start_i.valid |-> ##(SeedLatency) out_active_q && (out_step_q == '0))
  `WAC_ASSERT(seed_event_max, event_seeds_q <= 8'(MaxSeeds))
  `WAC_ASSERT(seed_start_spacing, seed_start_i.valid |=> !seed_start_i.valid [* SeedBudget - 1])
  `WAC_ASSERT(seed_underrun_a, step_active_q && !done_a_q |-> item_valid_a)
  `WAC_ASSERT(seed_underrun_b, step_active_q && !done_b_q |-> item_valid_b)
  `WAC_ASSERT_KNOWN(seed_valid_known, seed_valid_o)
  `WAC_ASSERT_KNOWN(flag_valid_known, flag_o.valid)

endmodule
