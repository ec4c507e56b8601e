// One minmax lane taking one hit, shared by the r-phi and r-z views.
`include "wac_assert.svh"

module wac_minmax_lane #(
    parameter int unsigned Width = 18
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic signed [Width-1:0] mx_i,
    input  logic signed [Width-1:0] mn_i,
    input  logic signed [Width-1:0] lead_i,
    input  logic signed [Width-1:0] trail_i,
    input  logic signed [Width-1:0] span_i,   // trail - lead, shared by the lanes of a hit
    output logic                    raise_o,  // the lead becomes mx
    output logic                    lower_o,  // the trail becomes mn
    output logic signed [Width-1:0] width_o   // mn - mx with the hit, live when not negative
);

  // ==========================================================================
  // BOUNDS AND WIDTH
  // ==========================================================================
  // The width is picked from four differences formed beside the compares, so
  // that one compare level fits the cycle.
  assign raise_o = lead_i > mx_i;
  assign lower_o = trail_i < mn_i;

  always_comb begin
    case ({
      lower_o, raise_o
    })
      2'b00:   width_o = mn_i - mx_i;
      2'b01:   width_o = mn_i - lead_i;
      2'b10:   width_o = trail_i - mx_i;
      default: width_o = span_i;
    endcase
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  `WAC_ASSERT(LaneSpan, span_i == trail_i - lead_i)

endmodule
