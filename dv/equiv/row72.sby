[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS --top row72_binding --libmap lib.map +incdir+gold gold/wac_pkg.sv row72_miter.sv
prep -top row72_miter
flatten
opt -full

[files]
gold gold/rtl
gate gate/rtl

[file lib.map]
library gold_lib gold/wac_seed_cot.sv;
library gate_lib gate/wac_seed_cot.sv;

[file row72_miter.sv]
// Spread clamp of the seed cot(theta) test: gold against gate.
module row72_miter
  import wac_pkg::*;
(
    input logic                                  clk_i,
    input const_t [NumBanksCfg-1:0][NumGrid-1:0] rz_inner_i,
    input const_t [NumBanksCfg-1:0][NumGrid-1:0] rz_anchor_i,
    input logic                                  bank_i,
    input z_t                                    z0_min_i,
    input z_t                                    z0_max_i,
    input z_t                                    anchor_lo_i,
    input z_t                                    anchor_hi_i,
    input logic   [    NumGrid-1:0]              anchor_window_i,
    input z_t     [  QuadReads-1:0]              inner_lo_i,
    input z_t     [  QuadReads-1:0]              inner_hi_i
);

  logic [1:0][QuadReads-1:0] found;

  wac_seed_cot u_gold (
      .clk_i          (clk_i),
      .rz_inner_i     (rz_inner_i),
      .rz_anchor_i    (rz_anchor_i),
      .bank_i         (bank_i),
      .z0_min_i       (z0_min_i),
      .z0_max_i       (z0_max_i),
      .anchor_lo_i    (anchor_lo_i),
      .anchor_hi_i    (anchor_hi_i),
      .anchor_window_i(anchor_window_i),
      .inner_lo_i     (inner_lo_i),
      .inner_hi_i     (inner_hi_i),
      .found_o        (found[0])
  );

  wac_seed_cot u_gate (
      .clk_i          (clk_i),
      .rz_inner_i     (rz_inner_i),
      .rz_anchor_i    (rz_anchor_i),
      .bank_i         (bank_i),
      .z0_min_i       (z0_min_i),
      .z0_max_i       (z0_max_i),
      .anchor_lo_i    (anchor_lo_i),
      .anchor_hi_i    (anchor_hi_i),
      .anchor_window_i(anchor_window_i),
      .inner_lo_i     (inner_lo_i),
      .inner_hi_i     (inner_hi_i),
      .found_o        (found[1])
  );

  // Both copies start from the same registers and must keep them alike.
  logic started = 1'b0;
  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (u_gold.spread_q == u_gate.spread_q);
      assume (u_gold.compat_q == u_gate.compat_q);
    end else begin
      assert (u_gold.spread_q == u_gate.spread_q);
      assert (u_gold.compat_q == u_gate.compat_q);
      assert (found[0] == found[1]);
    end
  end

endmodule

config row72_binding;
  design row72_miter;
  instance row72_miter.u_gold liblist gold_lib work;
  instance row72_miter.u_gate liblist gate_lib work;
endconfig
