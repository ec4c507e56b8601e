// Bounds and live test of one minmax lane taking one hit.
`include "wac_formal.svh"

module wac_minmax_lane_props #(
    parameter int unsigned Width = 18
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic signed [Width-1:0] mx_i,
    input logic signed [Width-1:0] mn_i,
    input logic signed [Width-1:0] lead_i,
    input logic signed [Width-1:0] trail_i,
    input logic                    raise_o,
    input logic                    lower_o,
    input logic signed [Width-1:0] width_o
);

  localparam int unsigned WideW = Width + 1;

  typedef logic signed [WideW-1:0] wide_t;

  // ==========================================================================
  // BOUNDS WITH THE HIT
  // ==========================================================================
  // The width is exact only while every value lies in a window of half the
  // signed range, as phi0 values do in Phi0W bits. Outside it the properties
  // say nothing.
  wide_t mx;
  wide_t mn;
  wide_t lead;
  wide_t trail;
  wide_t next_mx;
  wide_t next_mn;
  wide_t highest;
  wide_t lowest;
  logic  in_window;

  assign mx      = wide_t'(mx_i);
  assign mn      = wide_t'(mn_i);
  assign lead    = wide_t'(lead_i);
  assign trail   = wide_t'(trail_i);
  assign next_mx = (lead > mx) ? lead : mx;
  assign next_mn = (trail < mn) ? trail : mn;

  always_comb begin
    highest = mx;
    lowest  = mx;
    for (int unsigned v = 0; v < 3; v++) begin
      wide_t value;
      value = (v == 0) ? mn : (v == 1) ? lead : trail;
      if (value > highest) highest = value;
      if (value < lowest) lowest = value;
    end
    in_window = highest - lowest < wide_t'(1 << (Width - 1));
  end

  // ==========================================================================
  // PROPERTIES
  // ==========================================================================
  // verilog_format: off
  `WAC_PROVE(LaneRunningMax, wide_t'(raise_o ? lead_i : mx_i) == next_mx)
  `WAC_PROVE(LaneRunningMin, wide_t'(lower_o ? trail_i : mn_i) == next_mn)
  `WAC_PROVE(LaneWidthExact, in_window -> wide_t'(width_o) == next_mn - next_mx)
  `WAC_PROVE(LaneLiveOnOverlap, in_window -> !width_o[Width-1] == (next_mn >= next_mx))
  // verilog_format: on

endmodule

`ifndef WAC_GATE
bind wac_minmax_lane wac_minmax_lane_props #(
    .Width(Width)
) u_minmax_lane_props (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .mx_i   (mx_i),
    .mn_i   (mn_i),
    .lead_i (lead_i),
    .trail_i(trail_i),
    .raise_o(raise_o),
    .lower_o(lower_o),
    .width_o(width_o)
);
`endif
