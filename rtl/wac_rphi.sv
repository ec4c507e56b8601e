// R-phi minmax pipeline for two seeds per cycle, with the candidate cap and FIFO.
`include "wac_assert.svh"

module wac_rphi
  import wac_pkg::*;
  import wac_rphi_pkg::*;
#(
    parameter int unsigned NumHyp    = 2,
    parameter int unsigned FifoDepth = 128
) (
    input logic clk_i,
    input logic rst_ni,

    input logic    [            1:0]                             seed_valid_i,
    input seed_t   [            1:0]                             seed_i,
    input params_t [NumBanksCfg-1:0]                             params_i,
    input const_t  [NumBanksCfg-1:0][NumLayers-1:0][NumGrid-1:0] rphi_i,
    input const_t  [NumBanksCfg-1:0][NumLayers-1:0][NumGrid-1:0] rz_i,
    input run_t    [    NumBufs-1:0][NumLayers-1:0]              run_i,
    input sure_t   [    NumBufs-1:0][NumLayers-1:0]              sure_i,

    output road_req_t [1:0][NumLayers-1:0] road_req_o,
    input  road_rsp_t [1:0][NumLayers-1:0] road_rsp_i,

    output logic  cand_valid_o,
    output cand_t cand_o,
    input  logic  cand_ready_i,

    output flag_report_t flag_o,
    output cnt_inc_t     cnt_inc_o
);

  localparam int unsigned InfoDepth = PipeLatency - RoadReady;
  localparam int unsigned CountW = $clog2(MaxCands + 1);
  localparam int unsigned GapMax = SeedBudget - 1;
  localparam int unsigned GapW = $clog2(GapMax + 1);

  // ==========================================================================
  // HOLD LIMITS
  // ==========================================================================
  // The limits of both banks are registered, so they follow a parameter
  // write one cycle later, like the seed generator's spread constants.
  hold_limit_t [NumBanksCfg-1:0][NumLayers-1:0] limit_q;

  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < NumBanksCfg; bank++) begin
      for (int layer = 0; layer < NumLayers; layer++) begin
        limit_q[bank][layer] <= hold_limits(params_i[bank], layer);
      end
    end
  end

  // ==========================================================================
  // SEED SLOTS
  // ==========================================================================
  logic        [NumSlots-1:0] done_valid;
  seed_info_t  [NumSlots-1:0] done_info;
  drop_count_t [NumSlots-1:0] done_drops;
  logic        [NumSlots-1:0] cand_valid;
  cand_t       [NumSlots-1:0] cand;
  logic        [NumSlots-1:0] xsec_drop;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_slot
    logic                                        entry_valid;
    seed_info_t                                  entry_info;
    logic                                        entry_hyp_valid;
    hyp_t                                        entry_hyp;
    road_hit_t  [NumLayers-1:0][NumRoadHits-1:0] entry_road;

    wac_rphi_entry u_entry (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .seed_valid_i(seed_valid_i[slot]),
        .seed_i      (seed_i[slot]),
        .params_i    (params_i),
        .rphi_i      (rphi_i),
        .rz_i        (rz_i),
        .run_i       (run_i),
        .sure_i      (sure_i),
        .limit_i     (limit_q),
        .road_req_o  (road_req_o[slot]),
        .road_rsp_i  (road_rsp_i[slot]),
        .valid_o     (entry_valid),
        .info_o      (entry_info),
        .hyp_valid_o (entry_hyp_valid),
        .hyp_o       (entry_hyp),
        .road_o      (entry_road)
    );

    // INFO DELAY
    seed_info_t [InfoDepth:1] info_q;
    logic       [InfoDepth:1] valid_q;
    seed_info_t               info    [InfoDepth+1];  // info[d] belongs to cycle RoadReady + d

    always_ff @(posedge clk_i) begin
      info_q[1] <= entry_info;
      for (int d = 2; d <= InfoDepth; d++) begin
        info_q[d] <= info_q[d-1];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= '0;
      end else begin
        valid_q <= {valid_q[InfoDepth-1:1], entry_valid};
      end
    end

    assign info[0] = entry_info;
    for (genvar d = 1; d <= InfoDepth; d++) begin : gen_info
      assign info[d] = info_q[d];
    end

    // ENTRY HYPOTHESIS
    logic        [NumHyp-1:0] entry_hyp_valid_q;
    hyp_t        [NumHyp-1:0] entry_hyp_q;
    logic        [NumHyp-1:0] hyp_valid         [NumLayers+1];
    hyp_t        [NumHyp-1:0] hyp               [NumLayers+1];
    drop_count_t              drops             [NumLayers+1];

    always_ff @(posedge clk_i) begin
      entry_hyp_q    <= '0;
      entry_hyp_q[0] <= entry_hyp;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_hyp_valid_q <= '0;
      end else begin
        entry_hyp_valid_q <= NumHyp'(entry_hyp_valid);
      end
    end

    assign hyp_valid[0] = entry_hyp_valid_q;
    assign hyp[0]       = entry_hyp_q;
    assign drops[0]     = '0;

    // LAYER STAGES
    for (genvar layer = 0; layer < NumLayers; layer++) begin : gen_stage
      road_hit_t [NumRoadHits-1:0]              road;
      const_t    [NumBanksCfg-1:0][NumGrid-1:0] rphi_rows;

      // Both banks are passed down. A registered bank pick here would need
      // the bank a cycle before the entry hands it to layer 0.
      always_comb begin
        for (int bank = 0; bank < NumBanksCfg; bank++) begin
          rphi_rows[bank] = rphi_i[bank][layer];
        end
      end

      if (layer == 0) begin : gen_now
        assign road = entry_road[layer];
      end else begin : gen_delay
        localparam int unsigned Delay = StageLatency * layer;
        road_hit_t [Delay-1:0][NumRoadHits-1:0] road_q;

        always_ff @(posedge clk_i) begin
          road_q[0] <= entry_road[layer];
          for (int d = 1; d < Delay; d++) begin
            road_q[d] <= road_q[d-1];
          end
        end

        assign road = road_q[Delay-1];
      end

      wac_rphi_stage #(
          .Layer (layer),
          .NumHyp(NumHyp)
      ) u_stage (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .rows_i     (rphi_rows),
          .info_i     (info[StageLatency*layer]),
          .road_i     (road),
          .hyp_valid_i(hyp_valid[layer]),
          .hyp_i      (hyp[layer]),
          .drops_i    (drops[layer]),
          .hyp_valid_o(hyp_valid[layer+1]),
          .hyp_o      (hyp[layer+1]),
          .drops_o    (drops[layer+1])
      );
    end

    // ACCEPTANCE
    wac_rphi_accept #(
        .NumHyp(NumHyp)
    ) u_accept (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .info_i      (info[AcceptStart-RoadReady]),
        .hyp_valid_i (hyp_valid[NumLayers]),
        .hyp_i       (hyp[NumLayers]),
        .cand_valid_o(cand_valid[slot]),
        .cand_o      (cand[slot]),
        .xsec_drop_o (xsec_drop[slot])
    );

    drop_count_t [AcceptLatency-1:0] drops_q;

    always_ff @(posedge clk_i) begin
      drops_q[0] <= drops[NumLayers];
      for (int d = 1; d < AcceptLatency; d++) begin
        drops_q[d] <= drops_q[d-1];
      end
    end

    assign done_valid[slot] = valid_q[InfoDepth];
    assign done_info[slot]  = info[InfoDepth];
    assign done_drops[slot] = drops_q[AcceptLatency-1];

    // The delay of these two checks samples the reset in the clock domain,
    // which only matters to simulation.
    // verilator lint_off SYNCASYNCNET
    `WAC_ASSERT(RphiFixedLatency, seed_valid_i[slot] |-> ##PipeLatency done_valid[slot])
    `WAC_ASSERT(RphiNoSpuriousSeed, !seed_valid_i[slot] |-> ##PipeLatency !done_valid[slot])
    // verilator lint_on SYNCASYNCNET
    `WAC_ASSERT(RphiCandFromSeed, (cand_valid[slot] || xsec_drop[slot]) |-> done_valid[slot])
    `WAC_ASSERT(RphiCandHasCot, (cand_valid[slot] || xsec_drop[slot]) |-> !done_info[slot].no_cot)
  end

  // ==========================================================================
  // CANDIDATE CAP
  // ==========================================================================
  // A new count starts when the sequence number changes, or after a gap of
  // a whole seed budget without candidates, because a sequence number comes
  // back after 256 events that may have had no candidate at all.
  seq_t                cap_seq_q;
  logic [  CountW-1:0] cap_count_q;
  logic [    GapW-1:0] gap_q;
  seq_t                cap_seq_d;
  logic [  CountW-1:0] cap_count_d;
  logic [    GapW-1:0] gap_d;
  logic [NumSlots-1:0] pass;
  logic [NumSlots-1:0] cut;

  always_comb begin
    logic fresh;

    cap_seq_d   = cap_seq_q;
    cap_count_d = cap_count_q;
    fresh       = gap_q == GapW'(GapMax);
    pass        = '0;
    cut         = '0;

    for (int slot = 0; slot < NumSlots; slot++) begin
      if (cand_valid[slot]) begin
        if (fresh || cand[slot].seq != cap_seq_d) begin
          cap_count_d = '0;
        end
        cap_seq_d = cand[slot].seq;
        fresh     = 1'b0;
        if (cap_count_d < CountW'(MaxCands)) begin
          pass[slot]  = 1'b1;
          cap_count_d = cap_count_d + CountW'(1);
        end else begin
          cut[slot] = 1'b1;
        end
      end
    end

    if (|cand_valid) begin
      gap_d = '0;
    end else if (gap_q == GapW'(GapMax)) begin
      gap_d = gap_q;
    end else begin
      gap_d = gap_q + GapW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_seq_q   <= '0;
      cap_count_q <= '0;
      gap_q       <= GapW'(GapMax);
    end else begin
      cap_seq_q   <= cap_seq_d;
      cap_count_q <= cap_count_d;
      gap_q       <= gap_d;
    end
  end

  // ==========================================================================
  // FLAGS AND COUNTERS
  // ==========================================================================
  flag_report_t flag_d;
  cnt_inc_t     cnt_inc_d;
  int unsigned  drop_total;

  always_comb begin
    int unsigned third_count;
    int unsigned cut_count;
    int unsigned xsec_count;
    int unsigned drop_count;
    int unsigned no_cot_count;

    third_count  = 0;
    cut_count    = 0;
    xsec_count   = 0;
    drop_count   = 0;
    no_cot_count = 0;
    flag_d       = '0;

    for (int slot = NumSlots - 1; slot >= 0; slot--) begin
      if (done_valid[slot]) begin
        flag_d.seq = done_info[slot].seq;
        for (int layer = 0; layer < NumLayers; layer++) begin
          third_count += 32'(done_info[slot].third_hit[layer]);
        end
        drop_count += 32'(done_drops[slot]);
        no_cot_count += 32'(done_info[slot].no_cot);
        flag_d.flags.third_hit |= |done_info[slot].third_hit;
        flag_d.flags.hyp_drop |= done_drops[slot] != '0;
      end
      cut_count += 32'(cut[slot]);
      xsec_count += 32'(xsec_drop[slot]);
    end

    flag_d.flags.cand_cut   = |cut;
    flag_d.flags.xsec_drop  = |xsec_drop;
    flag_d.valid            = flag_d.flags != '0;

    cnt_inc_d               = '0;
    cnt_inc_d[CntThirdHit]  = CntIncW'(third_count);
    cnt_inc_d[CntCandDrop]  = CntIncW'(cut_count);
    cnt_inc_d[CntXsecDrop]  = CntIncW'(xsec_count);
    cnt_inc_d[CntHypDrop]   = CntIncW'(drop_count);
    cnt_inc_d[CntSeedNoCot] = CntIncW'(no_cot_count);
    drop_total              = drop_count;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_o    <= '0;
      cnt_inc_o <= '0;
    end else begin
      flag_o    <= flag_d;
      cnt_inc_o <= cnt_inc_d;
    end
  end

  // ==========================================================================
  // CANDIDATE FIFO
  // ==========================================================================
  wac_cand_fifo #(
      .Depth(FifoDepth)
  ) u_cand_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (pass),
      .data_i (cand),
      .valid_o(cand_valid_o),
      .data_o (cand_o),
      .ready_i(cand_ready_i)
  );

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  grid_t best_offset;

  assign best_offset = cand_o.lane - cand_o.base;

  `WAC_ASSERT(
      RphiOneEventPerStep,
      (&seed_valid_i) |-> (seed_i[0].seq == seed_i[1].seq) && (seed_i[0].buffer == seed_i[1].buffer))
  `WAC_ASSERT(RphiCandHold, cand_valid_o && !cand_ready_i |=> cand_valid_o && $stable(cand_o))
  `WAC_ASSERT(RphiCandLaneLive,
              cand_valid_o |-> (best_offset < grid_t'(NumLanes)) && cand_o.live[best_offset[$clog2
              (NumLanes)-1:0]] && (cand_o.phi0_min >= cand_o.phi0_max))
  `WAC_ASSERT_KNOWN(RphiCandValidKnown, cand_valid_o)
  `WAC_ASSERT_KNOWN(RphiFlagValidKnown, flag_o.valid)
  // The first layer stage of a seed has one parent and drops at most one
  // child, so a seed drops at most 13 and two seeds fit one increment.
  `WAC_ASSERT(RphiDropCountFits, drop_total < 2 ** CntIncW)

endmodule
