// One layer step of the r-z minmax over the eight cot(theta) lanes of a candidate.
`include "wac_assert.svh"

module wac_rz_step
  import wac_pkg::*;
#(
    parameter int unsigned Step = 0,  // 0 inner, 1 anchor, 2 to 5 the other layers in order
    localparam int unsigned NumStepRows = rz_step_rows(Step)
) (
    input logic clk_i,
    input logic rst_ni,
    input const_t [NumBanksCfg-1:0][NumStepRows-1:0][NumGrid-1:0] rows_i,  // main row, then the other

    // candidate two cycles ahead of the lanes, for the row select
    input logic  bank_i,
    input pair_e pair_i,

    // candidate one cycle ahead of the lanes
    input grid_t base_i,
    // Only the z extents of the candidate are used here.
    // verilator lint_off UNUSEDSIGNAL
    input cand_point_t [NumLayers-1:0] point_i,
    // verilator lint_on UNUSEDSIGNAL

    // Lane bounds are kept in ZW bits. A live lane lies inside the luminous
    // window, and the bounds of a dead lane are never used.
    input z_t   [ NumLanes-1:0] mx_i,
    input z_t   [ NumLanes-1:0] mn_i,
    input logic [ NumLanes-1:0] live_i,
    input logic [NumLayers-1:0] mask_i,
    input logic [  CntIncW-1:0] drops_i,

    output z_t   [ NumLanes-1:0] mx_o,
    output z_t   [ NumLanes-1:0] mn_o,
    output logic [ NumLanes-1:0] live_o,
    output logic [NumLayers-1:0] mask_o,
    output logic [  CntIncW-1:0] drops_o
);

  // ==========================================================================
  // STEP LAYER
  // ==========================================================================
  localparam layer_t MainLayer = rz_main_layer(Step);
  localparam layer_t AltLayer = rz_alt_layer(Step);
  localparam pair_e AltPair = rz_alt_pair(Step);
  localparam bit HasAlt = MainLayer != AltLayer;
  localparam bit SeedStep = Step < 2;

  localparam int unsigned NumRows = 2 * NumBanksCfg;  // main and other layer per bank
  // Without a second layer the other row is the main row again, and its
  // select stays clear.
  localparam int unsigned AltRow = NumStepRows - 1;

  // ==========================================================================
  // ROW SELECT
  // ==========================================================================
  // The select is registered one-hot, one flop per row, because each select
  // fans out to a whole table row.
  logic               alt_sel;
  logic [NumRows-1:0] row_sel_d;
  logic [NumRows-1:0] row_sel_q;
  logic               alt_q1;

  assign alt_sel = HasAlt && (pair_i == AltPair);

  always_comb begin
    row_sel_d = '0;
    row_sel_d[2*bank_i+alt_sel] = 1'b1;
  end

  always_ff @(posedge clk_i) begin
    row_sel_q <= row_sel_d;
    alt_q1    <= alt_sel;
  end

  // ==========================================================================
  // CYCLE 0: HIT EXTENT PER LANE
  // ==========================================================================
  const_t [ NumGrid-1:0] row;
  // Only the first eight constants of the shifted row are taken.
  // verilator lint_off UNUSEDSIGNAL
  const_t [ NumGrid-1:0] shifted;
  // verilator lint_on UNUSEDSIGNAL
  const_t [NumLanes-1:0] consts;
  z_t                    z_lo;
  z_t                    z_hi;
  z0_t    [NumLanes-1:0] lo_d;
  z0_t    [NumLanes-1:0] hi_d;
  z0_t                   span_d;

  always_comb begin
    row = '0;
    for (int bank = 0; bank < NumBanksCfg; bank++) begin
      row |= rows_i[bank][0] & {(NumGrid * ConstW) {row_sel_q[2*bank]}};
      row |= rows_i[bank][AltRow] & {(NumGrid * ConstW) {row_sel_q[2*bank+1]}};
    end
  end

  assign z_lo = alt_q1 ? point_i[AltLayer].z_lo : point_i[MainLayer].z_lo;
  assign z_hi = alt_q1 ? point_i[AltLayer].z_hi : point_i[MainLayer].z_hi;

  // Lanes base to base + 7 come from one shift of the row, shared by all
  // eight lanes. The largest shift comes first, so that each later level
  // needs fewer lanes.
  always_comb begin
    shifted = row;
    for (int level = GridW - 1; level >= 0; level--) begin
      if (base_i[level]) begin
        shifted = shifted >> (ConstW << level);
      end
    end
  end

  assign consts = shifted[NumLanes-1:0];

  always_comb begin
    for (int k = 0; k < NumLanes; k++) begin
      lo_d[k] = z0_t'(z_lo) - z0_t'(consts[k]);
      hi_d[k] = z0_t'(z_hi) - z0_t'(consts[k]);
    end
  end

  assign span_d = z0_t'(z_hi) - z0_t'(z_lo);

  z0_t  [NumLanes-1:0] lo_q;
  z0_t  [NumLanes-1:0] hi_q;
  z0_t                 span_q;
  logic                alt_q2;

  always_ff @(posedge clk_i) begin
    lo_q   <= lo_d;
    hi_q   <= hi_d;
    span_q <= span_d;
    alt_q2 <= alt_q1;
  end

  // ==========================================================================
  // CYCLE 1: LANE UPDATE
  // ==========================================================================
  // A lane stays live when the sign of its new width is clear. The width
  // cannot wrap in Z0W bits for a live lane, because its bounds lie inside
  // the luminous window with mn >= mx, and a dead lane stays dead anyway.
  logic   [NumLanes-1:0] raise;
  logic   [NumLanes-1:0] lower;
  z0_t    [NumLanes-1:0] width;
  logic   [NumLanes-1:0] fits;
  logic                  take;
  logic                  drop;
  layer_t                layer;

  for (genvar k = 0; k < NumLanes; k++) begin : gen_lane
    wac_minmax_lane #(
        .Width(Z0W)
    ) u_lane (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .mx_i   (z0_t'(mx_i[k])),
        .mn_i   (z0_t'(mn_i[k])),
        .lead_i (lo_q[k]),
        .trail_i(hi_q[k]),
        .span_i (span_q),
        .raise_o(raise[k]),
        .lower_o(lower[k]),
        .width_o(width[k])
    );

    assign fits[k] = live_i[k] && !width[k][Z0W-1];
  end

  assign layer = alt_q2 ? AltLayer : MainLayer;

  // The seed layers always apply, and their lanes keep the liveness of the
  // lane pick.
  if (SeedStep) begin : gen_seed
    assign take = 1'b1;
    assign drop = 1'b0;
  end else begin : gen_other
    logic present;
    assign present = mask_i[layer];
    assign take    = present && (|fits);
    assign drop    = present && !(|fits);
  end

  z_t   [ NumLanes-1:0] mx_d;
  z_t   [ NumLanes-1:0] mn_d;
  logic [ NumLanes-1:0] live_d;
  logic [NumLayers-1:0] mask_d;

  always_comb begin
    for (int k = 0; k < NumLanes; k++) begin
      mx_d[k] = (take && raise[k]) ? z_t'(lo_q[k]) : mx_i[k];
      mn_d[k] = (take && lower[k]) ? z_t'(hi_q[k]) : mn_i[k];
    end
    live_d = (take && !SeedStep) ? fits : live_i;
    mask_d = mask_i;
    if (drop) begin
      mask_d[layer] = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    mx_o    <= mx_d;
    mn_o    <= mn_d;
    live_o  <= live_d;
    mask_o  <= mask_d;
    drops_o <= drops_i + CntIncW'(drop);
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  `WAC_ASSERT(RzStepKeepsLive, (live_i != '0) |-> (live_d != '0))

endmodule
