// cot(theta) test of one quad of inner hits against an anchor hit.
module wac_seed_cot
  import wac_pkg::*;
(
    input  logic                                  clk_i,
    input  const_t [NumBanksCfg-1:0][NumGrid-1:0] rz_inner_i,
    input  const_t [NumBanksCfg-1:0][NumGrid-1:0] rz_anchor_i,
    input  logic                                  bank_i,
    input  z_t                                    z0_min_i,
    input  z_t                                    z0_max_i,
    input  z_t                                    anchor_lo_i,
    input  z_t                                    anchor_hi_i,
    input  logic   [    NumGrid-1:0]              anchor_window_i,
    input  z_t     [  QuadReads-1:0]              inner_lo_i,
    input  z_t     [  QuadReads-1:0]              inner_hi_i,
    output logic   [  QuadReads-1:0]              found_o
);

  localparam int unsigned DiffW = ZW + 1;
  localparam int unsigned SpreadW = ZW + 2;

  typedef logic signed [DiffW-1:0] diff_t;
  typedef logic signed [SpreadW-1:0] spread_t;
  typedef logic signed [ConstW:0] wide_t;

  // The spread is clamped to 14 bits before it is stored. Every z difference
  // it is compared with lies within 4095 of zero, so no compare changes.
  localparam spread_t SpreadMax = spread_t'(2 ** (SpreadW - 1) - 1);
  localparam spread_t SpreadMin = spread_t'(-(2 ** (SpreadW - 1)));

  // The sign bits are repeated by hand, as in the r-phi pick, because the
  // 5.052 simulator zero-extends a signed cast of a packed struct field.
  function automatic diff_t extend_z(z_t value);
    return {value[ZW-1], value};
  endfunction

  function automatic wide_t extend_const(const_t value);
    return {value[ConstW-1], value};
  endfunction

  function automatic const_t const_of_diff(diff_t value);
    return {{(ConstW - DiffW) {value[DiffW-1]}}, value};
  endfunction

  function automatic spread_t spread_of_diff(diff_t value);
    return {value[DiffW-1], value};
  endfunction

  function automatic spread_t clamp_spread(wide_t value);
    if (value > wide_t'(SpreadMax)) begin
      return SpreadMax;
    end else if (value < wide_t'(SpreadMin)) begin
      return SpreadMin;
    end
    return spread_t'(value);
  endfunction

  // ==========================================================================
  // SPREAD CONSTANTS
  // ==========================================================================
  // R[a][t] - R[i][t] of both banks is registered, so that the compare stage
  // sees a flop and not a subtractor behind the bank mux. A table write
  // reaches it one cycle later, long before an event framed after the write
  // starts seeding.
  spread_t [NumBanksCfg-1:0][NumGrid-1:0] spread_q;

  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < NumBanksCfg; bank++) begin
      for (int point = 0; point < NumGrid; point++) begin
        wide_t anchor_const;
        wide_t inner_const;

        anchor_const = extend_const(rz_anchor_i[bank][point]);
        inner_const  = extend_const(rz_inner_i[bank][point]);
        spread_q[bank][point] <= clamp_spread(anchor_const - inner_const);
      end
    end
  end

  // ==========================================================================
  // COMPARE
  // ==========================================================================
  // Six compares per point, each of a table value against a hit difference:
  // the inner hit against the window, and the spread against the two seed
  // hits. The anchor against the window comes in as anchor_window_i.
  logic [QuadReads-1:0][NumGrid-1:0] compat_d;
  logic [QuadReads-1:0][NumGrid-1:0] compat_q;

  always_comb begin
    const_t  [NumGrid-1:0] inner_row;
    spread_t [NumGrid-1:0] spread_row;

    inner_row  = rz_inner_i[bank_i];
    spread_row = spread_q[bank_i];

    for (int unsigned hit = 0; hit < QuadReads; hit++) begin
      diff_t inner_upper;  // I.z_hi - z0_min
      diff_t inner_lower;  // I.z_lo - z0_max
      diff_t spread_upper;  // A.z_hi - I.z_lo
      diff_t spread_lower;  // A.z_lo - I.z_hi
      logic  ordered;

      inner_upper  = extend_z(inner_hi_i[hit]) - extend_z(z0_min_i);
      inner_lower  = extend_z(inner_lo_i[hit]) - extend_z(z0_max_i);
      spread_upper = extend_z(anchor_hi_i) - extend_z(inner_lo_i[hit]);
      spread_lower = extend_z(anchor_lo_i) - extend_z(inner_hi_i[hit]);
      ordered      = extend_z(inner_lo_i[hit]) <= extend_z(inner_hi_i[hit]);

      for (int unsigned point = 0; point < NumGrid; point++) begin
        const_t  inner_const;
        spread_t spread;

        inner_const = inner_row[point];
        spread = spread_row[point];
        compat_d[hit][point] = ordered && anchor_window_i[point] &&
            (inner_const <= const_of_diff(inner_upper)) &&
            (inner_const >= const_of_diff(inner_lower)) &&
            (spread <= spread_of_diff(spread_upper)) && (spread >= spread_of_diff(spread_lower));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    compat_q <= compat_d;
  end

  always_comb begin
    for (int unsigned hit = 0; hit < QuadReads; hit++) begin
      found_o[hit] = |compat_q[hit];
    end
  end

endmodule
