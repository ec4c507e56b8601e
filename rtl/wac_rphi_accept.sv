// Acceptance of the r-phi hypotheses, copy bits, fallback and cut drops.
`include "wac_assert.svh"

module wac_rphi_accept
  import wac_pkg::*;
  import wac_rphi_pkg::*;
#(
    parameter int unsigned NumHyp = 2
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  seed_info_t              info_i,
    input  logic       [NumHyp-1:0] hyp_valid_i,
    input  hyp_t       [NumHyp-1:0] hyp_i,
    output logic                    cand_valid_o,
    output cand_t                   cand_o,
    output logic                    xsec_drop_o
);

  localparam int unsigned HypW = (NumHyp > 1) ? $clog2(NumHyp) : 1;

  // ==========================================================================
  // CYCLE 0: LIVE AND QUALIFYING LANES, HOLD OF THE MASK
  // ==========================================================================
  lanes_t [NumHyp-1:0]               width_d;
  logic   [NumHyp-1:0][NumLanes-1:0] live_d;
  logic   [NumHyp-1:0][NumLanes-1:0] qual_d;
  logic   [NumHyp-1:0][NumSides-1:0] copied_d;
  logic   [NumHyp-1:0]               cut_drop_d;
  logic   [NumHyp-1:0]               own5_d;  // a layer-5 hit in the owner's region

  always_comb begin
    logic home;
    logic [NumSides-1:0] cut;

    home = info_i.owner == SrcHome;
    cut  = {info_i.cut_right, info_i.cut_left};

    for (int hyp = 0; hyp < NumHyp; hyp++) begin
      hit_count_t hits;

      hits = count_hits(hyp_i[hyp].mask);

      for (int k = 0; k < NumLanes; k++) begin
        logic [2:0] threshold;
        threshold       = info_i.high_pt[k] ? info_i.nhit_high : info_i.nhit_low;
        width_d[hyp][k] = hyp_i[hyp].mn[k] - hyp_i[hyp].mx[k];
        live_d[hyp][k]  = !width_d[hyp][k][Phi0W-1];
        qual_d[hyp][k]  = hyp_valid_i[hyp] && live_d[hyp][k] && (hits >= hit_count_t'(threshold));
      end

      // A neighbor copies a home candidate when it holds every hit for
      // certain, and may build it when it may hold N_SHARED of them.
      cut_drop_d[hyp] = 1'b0;
      for (int side = 0; side < NumSides; side++) begin
        logic       [NumLayers-1:0] sure;
        logic       [NumLayers-1:0] may;
        hit_count_t                 shared;
        for (int layer = 0; layer < NumLayers; layer++) begin
          sure[layer] = hyp_i[hyp].hold[layer].sure[side];
          may[layer]  = hyp_i[hyp].hold[layer].may[side];
        end
        shared = count_hits(hyp_i[hyp].mask & may);
        copied_d[hyp][side] = home && ((hyp_i[hyp].mask & ~sure) == '0);
        cut_drop_d[hyp] |= home && cut[side] && !copied_d[hyp][side] && (info_i.n_shared != '0)
            && (shared >= hit_count_t'(info_i.n_shared));
      end

      case (info_i.owner)
        SrcLeft: own5_d[hyp] = hyp_i[hyp].mask[5] && (hyp_i[hyp].addr[5] < hit_addr_t'(HomeBase));
        SrcRight: own5_d[hyp] = hyp_i[hyp].mask[5] && (hyp_i[hyp].addr[5] >= info_i.home_end5);
        default:
        own5_d[hyp] = hyp_i[hyp].mask[5] && (hyp_i[hyp].addr[5] >= hit_addr_t'(HomeBase))
            && (hyp_i[hyp].addr[5] < info_i.home_end5);
      endcase
    end
  end

  seed_info_t                            info_q1;
  hyp_t       [NumHyp-1:0]               hyp_q1;
  lanes_t     [NumHyp-1:0]               width_q1;
  logic       [NumHyp-1:0][NumLanes-1:0] live_q1;
  logic       [NumHyp-1:0][NumLanes-1:0] qual_q1;
  logic       [NumHyp-1:0][NumSides-1:0] copied_q1;
  logic       [NumHyp-1:0]               cut_drop_q1;
  logic       [NumHyp-1:0]               own5_q1;

  always_ff @(posedge clk_i) begin
    info_q1     <= info_i;
    hyp_q1      <= hyp_i;
    width_q1    <= width_d;
    live_q1     <= live_d;
    copied_q1   <= copied_d;
    cut_drop_q1 <= cut_drop_d;
    own5_q1     <= own5_d;
  end

  // ==========================================================================
  // CYCLE 1: FIRST QUALIFYING HYPOTHESIS, BEST LANE PER GROUP
  // ==========================================================================
  logic             found_d;
  logic  [HypW-1:0] chosen;
  pick_t [     1:0] pick_d;

  always_comb begin
    found_d = 1'b0;
    chosen  = '0;
    for (int hyp = NumHyp - 1; hyp >= 0; hyp--) begin
      if (|qual_q1[hyp]) begin
        found_d = 1'b1;
        chosen  = HypW'(hyp);
      end
    end

    for (int group = 0; group < 2; group++) begin
      pick_d[group] = pick4(width_q1[chosen][group*4+:4], qual_q1[chosen][group*4+:4], 1'b1);
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  seed_info_t                info_q2;  // the stage fields are done with
  hyp_t                      hyp_q2;  // the hold bits are done with
  // verilator lint_on UNUSEDSIGNAL
  logic       [NumLanes-1:0] live_q2;
  pick_t      [         1:0] pick_q2;
  logic       [NumSides-1:0] copied_q2;
  logic                      cut_drop_q2;
  logic                      own5_q2;

  always_ff @(posedge clk_i) begin
    info_q2     <= info_q1;
    hyp_q2      <= hyp_q1[chosen];
    live_q2     <= live_q1[chosen];
    pick_q2     <= pick_d;
    copied_q2   <= copied_q1[chosen];
    cut_drop_q2 <= cut_drop_q1[chosen];
    own5_q2     <= own5_q1[chosen];
  end

  // ==========================================================================
  // CYCLE 2: CANDIDATE AND DROP RULES
  // ==========================================================================
  cand_t cand_d;
  logic  redundant;

  always_comb begin
    lane_t lane;
    logic  second;

    second = second_wins(pick_q2[0], pick_q2[1], 1'b1);
    lane = second ? {1'b1, pick_q2[1].index} : {1'b0, pick_q2[0].index};

    cand_d = '0;
    cand_d.seq = info_q2.seq;
    cand_d.bank = info_q2.bank;
    cand_d.buffer = info_q2.buffer;
    cand_d.pair = info_q2.pair;
    cand_d.owner = info_q2.owner;
    cand_d.copied = copied_q2;
    cand_d.mask = hyp_q2.mask;
    cand_d.addr = hyp_q2.addr;
    cand_d.point = hyp_q2.point;
    cand_d.lane = info_q2.base + grid_t'(lane);
    cand_d.phi0_max = hyp_q2.mx[lane];
    cand_d.phi0_min = hyp_q2.mn[lane];
    cand_d.base = info_q2.base;
    cand_d.live = live_q2;

    redundant = info_q2.p0_enable
              && (((info_q2.pair == PairP1) && hyp_q2.mask[0])
                  || ((info_q2.pair == PairP2) && own5_q2));
  end

  always_ff @(posedge clk_i) begin
    cand_o <= cand_d;
  end

  // ==========================================================================
  // VALID REGISTERS
  // ==========================================================================
  logic found_q2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qual_q1      <= '0;
      found_q2     <= 1'b0;
      cand_valid_o <= 1'b0;
      xsec_drop_o  <= 1'b0;
    end else begin
      qual_q1      <= qual_d;
      found_q2     <= found_d;
      cand_valid_o <= found_q2 && !redundant && !cut_drop_q2;
      xsec_drop_o  <= found_q2 && !redundant && cut_drop_q2;
    end
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  `WAC_ASSERT_NEVER(AcceptBothOutcomes, cand_valid_o && xsec_drop_o)
  `WAC_ASSERT(AcceptLaneLive, cand_valid_o |-> cand_o.phi0_min >= cand_o.phi0_max)
  `WAC_ASSERT(AcceptPickValid, found_q2 |-> (pick_q2[0].valid || pick_q2[1].valid))
  `WAC_ASSERT(AcceptNeighborNotCopied,
              cand_valid_o && (cand_o.owner != SrcHome) |-> cand_o.copied == '0)
  `WAC_ASSERT_NEVER(AcceptCopiedDropped, found_q2 && cut_drop_q2 && (copied_q2 == '1))

endmodule
