// Inner hits of one quad that the side of a neighbor anchor holds.
`include "wac_assert.svh"

module wac_seed_held
  import wac_pkg::*;
(
    input  logic                       clk_i,
    // The reset serves the assertions only.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // item fields, a cycle before the chunk
    input  src_e                       side_i,         // owner of the item's anchor
    input  hit_addr_t                  chunk_addr_i,
    input  hit_addr_t                  home_end_i,     // of the inner layer
    input  home_lead_t                 lead_i,
    input  logic       [     TolW-1:0] width_i,        // largest inner width
    input  phi_t       [QuadReads-1:0] inner_lead_i,   // the chunk
    input  phi_t       [QuadReads-1:0] inner_trail_i,
    output logic       [QuadReads-1:0] offer_o         // a cycle after the chunk
);

  // With fewer than eight home hits, the leads cannot show that a home hit
  // was left out of the neighbor's list, so every home hit counts as held.
  localparam hit_addr_t ListFull = hit_addr_t'(HomeBase + MaxNbr);

  // ==========================================================================
  // REGIONS AND LIMIT
  // ==========================================================================
  logic [QuadReads-1:0] held_d;  // held whatever its edges
  logic [QuadReads-1:0] held_q;
  logic [QuadReads-1:0] near_d;  // home hit, held when its edge passes the limit
  logic [QuadReads-1:0] near_q;
  phi_t                 limit_d;
  phi_t                 limit_q;
  logic                 right_q;  // the limit bounds the lead from below, else the trail from above

  always_comb begin
    logic [PhiW:0] left_limit;
    logic [PhiW:0] right_limit;
    logic          every;

    left_limit  = {1'b0, lead_i.left} + (PhiW + 1)'(width_i);
    right_limit = {1'b0, lead_i.right} - (PhiW + 1)'(width_i);
    every       = home_end_i < ListFull;

    // Saturated limits keep the compare at 16 bits.
    if (side_i == SrcRight) begin
      limit_d = right_limit[PhiW] ? '0 : right_limit[PhiW-1:0];
    end else begin
      limit_d = left_limit[PhiW] ? '1 : left_limit[PhiW-1:0];
    end

    for (int unsigned hit = 0; hit < QuadReads; hit++) begin
      hit_addr_t addr;
      logic      left_region;
      logic      right_region;
      logic      home;

      addr         = chunk_addr_i + hit_addr_t'(hit);
      left_region  = addr < hit_addr_t'(HomeBase);
      right_region = addr >= home_end_i;
      home         = !left_region && !right_region;
      case (side_i)
        SrcLeft: begin
          held_d[hit] = left_region || (home && every);
          near_d[hit] = home && !every;
        end
        SrcRight: begin
          held_d[hit] = right_region || (home && every);
          near_d[hit] = home && !every;
        end
        default: begin
          held_d[hit] = 1'b1;
          near_d[hit] = 1'b0;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    held_q  <= held_d;
    near_q  <= near_d;
    limit_q <= limit_d;
    right_q <= side_i == SrcRight;
  end

  // ==========================================================================
  // EDGE COMPARE
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    for (int unsigned hit = 0; hit < QuadReads; hit++) begin
      logic reached;
      reached = right_q ? (inner_lead_i[hit] >= limit_q) : (inner_trail_i[hit] <= limit_q);
      offer_o[hit] <= held_q[hit] || (near_q[hit] && reached);
    end
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  `WAC_ASSERT_NEVER(held_and_near, |(held_q & near_q))

endmodule
