// A minmax lane walked over any sequence of skips and hits, for the lane proof.
`include "wac_formal.svh"

module wac_minmax_walk #(
    parameter int unsigned Width = 4
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic signed [Width-1:0] seed_lead_i,   // loaded in reset
    input logic signed [Width-1:0] seed_trail_i,
    input logic                    take_i,        // a hit is taken at this layer
    input logic                    pick_i,        // hit B, else hit A
    input logic signed [Width-1:0] lead_a_i,
    input logic signed [Width-1:0] trail_a_i,
    input logic signed [Width-1:0] lead_b_i,
    input logic signed [Width-1:0] trail_b_i
);

  localparam int unsigned WideW = Width + 1;

  typedef logic signed [Width-1:0] value_t;
  typedef logic signed [WideW-1:0] wide_t;

  `WAC_FORMAL_RESET

  // ==========================================================================
  // ENVIRONMENT
  // ==========================================================================
  // Every value lies in one window of half the signed range, anywhere in it.
  // An unordered hit (lead above trail) is allowed and must kill the lane.
  // The origin register has no reset and no initial value, so the solver
  // picks it once and it holds for the whole trace.
  wide_t origin;

  always_ff @(posedge clk_i) origin <= origin;

  function automatic logic in_window(value_t value, wide_t low);
    wide_t offset;
    offset = wide_t'(value) - low;
    return offset >= 0 && offset < wide_t'(1 << (Width - 1));
  endfunction

  always_comb begin
    assume (in_window(seed_lead_i, origin) && in_window(seed_trail_i, origin));
    assume (in_window(lead_a_i, origin) && in_window(trail_a_i, origin));
    assume (in_window(lead_b_i, origin) && in_window(trail_b_i, origin));
  end

  // ==========================================================================
  // LANES OF HITS A AND B
  // ==========================================================================
  value_t       mx_q;
  value_t       mn_q;
  value_t [1:0] lead;
  value_t [1:0] trail;
  value_t [1:0] span;
  logic   [1:0] raise;
  logic   [1:0] lower;
  value_t [1:0] width;

  assign lead  = {lead_b_i, lead_a_i};
  assign trail = {trail_b_i, trail_a_i};

  for (genvar h = 0; h < 2; h++) begin : gen_hit
    assign span[h] = trail[h] - lead[h];

    wac_minmax_lane #(
        .Width(Width)
    ) u_lane (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .mx_i   (mx_q),
        .mn_i   (mn_q),
        .lead_i (lead[h]),
        .trail_i(trail[h]),
        .span_i (span[h]),
        .raise_o(raise[h]),
        .lower_o(lower[h]),
        .width_o(width[h])
    );
  end

  // ==========================================================================
  // LANE STATE
  // ==========================================================================
  // The bounds move as both views move them. width_q is the r-phi live test
  // and live_q the r-z one, which ANDs the new test into the old bit.
  value_t width_q;
  logic   live_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mx_q    <= seed_lead_i;
      mn_q    <= seed_trail_i;
      width_q <= seed_trail_i - seed_lead_i;
      live_q  <= seed_trail_i >= seed_lead_i;
    end else if (take_i) begin
      if (raise[pick_i]) mx_q <= lead[pick_i];
      if (lower[pick_i]) mn_q <= trail[pick_i];
      width_q <= width[pick_i];
      live_q  <= live_q && !width[pick_i][Width-1];
    end
  end

  // ==========================================================================
  // HITS TAKEN
  // ==========================================================================
  wide_t top_q;  // largest lead taken
  wide_t bottom_q;  // smallest trail taken

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      top_q    <= wide_t'(seed_lead_i);
      bottom_q <= wide_t'(seed_trail_i);
    end else if (take_i) begin
      if (wide_t'(lead[pick_i]) > top_q) top_q <= wide_t'(lead[pick_i]);
      if (wide_t'(trail[pick_i]) < bottom_q) bottom_q <= wide_t'(trail[pick_i]);
    end
  end

  // ==========================================================================
  // PROPERTIES
  // ==========================================================================
  // verilog_format: off
  `WAC_PROVE(WalkInWindow, in_window(value_t'(top_q), origin) && in_window(value_t'(bottom_q), origin))
  `WAC_PROVE(WalkMax, wide_t'(mx_q) == top_q)
  `WAC_PROVE(WalkMin, wide_t'(mn_q) == bottom_q)
  `WAC_PROVE(WalkWidth, wide_t'(width_q) == bottom_q - top_q)
  `WAC_PROVE(WalkLive, !width_q[Width-1] == (bottom_q - top_q >= 0))
  `WAC_PROVE(WalkLiveHeld, live_q == (bottom_q - top_q >= 0))
  `WAC_PROVE(WalkLiveOnEdge, bottom_q == top_q -> !width_q[Width-1] && live_q)
  // verilog_format: on

endmodule
