# Gold and gate entry stages in one flattened miter. The flops are split into
# single bits so that opt also merges the two copies' shift registers, which
# leaves only the lookup point and lookup_q to prove.
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS --top row27_binding --libmap lib.map +incdir+gold gold/wac_pkg.sv gold/wac_rphi_pkg.sv gold/wac_rphi_select.sv gold/wac_rphi_cot.sv row27_miter.sv
prep -flatten -top row27_miter
techmap t:$*ff*
opt -full

[files]
gold gold/rtl
gate gate/rtl

[file lib.map]
library gold_lib gold/wac_rphi_entry.sv;
library gate_lib gate/wac_rphi_entry.sv;

[file row27_miter.sv]
module row27_miter
  import wac_pkg::*;
  import wac_rphi_pkg::*;
(
    input logic                                                     clk_i,
    input logic                                                     rst_ni,
    input logic                                                     seed_valid_i,
    input seed_t                                                    seed_i,
    input params_t    [NumBanksCfg-1:0]                             params_i,
    input const_t     [NumBanksCfg-1:0][NumLayers-1:0][NumGrid-1:0] rphi_i,
    input const_t     [NumBanksCfg-1:0][NumLayers-1:0][NumGrid-1:0] rz_i,
    input run_t       [    NumBufs-1:0][NumLayers-1:0]              run_i,
    input sure_t      [    NumBufs-1:0][NumLayers-1:0]              sure_i,
    input hold_limit_t [NumBanksCfg-1:0][NumLayers-1:0]             limit_i,
    input road_rsp_t  [  NumLayers-1:0]                             road_rsp_i
);

  road_req_t  [1:0][NumLayers-1:0]                  road_req;
  logic       [1:0]                                 valid;
  seed_info_t [1:0]                                 info;
  logic       [1:0]                                 hyp_valid;
  hyp_t       [1:0]                                 hyp;
  road_hit_t  [1:0][NumLayers-1:0][NumRoadHits-1:0] road;

  wac_rphi_entry u_gold (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .seed_valid_i(seed_valid_i),
      .seed_i      (seed_i),
      .params_i    (params_i),
      .rphi_i      (rphi_i),
      .rz_i        (rz_i),
      .run_i       (run_i),
      .sure_i      (sure_i),
      .limit_i     (limit_i),
      .road_req_o  (road_req[0]),
      .road_rsp_i  (road_rsp_i),
      .valid_o     (valid[0]),
      .info_o      (info[0]),
      .hyp_valid_o (hyp_valid[0]),
      .hyp_o       (hyp[0]),
      .road_o      (road[0])
  );

  wac_rphi_entry u_gate (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .seed_valid_i(seed_valid_i),
      .seed_i      (seed_i),
      .params_i    (params_i),
      .rphi_i      (rphi_i),
      .rz_i        (rz_i),
      .run_i       (run_i),
      .sure_i      (sure_i),
      .limit_i     (limit_i),
      .road_req_o  (road_req[1]),
      .road_rsp_i  (road_rsp_i),
      .valid_o     (valid[1]),
      .info_o      (info[1]),
      .hyp_valid_o (hyp_valid[1]),
      .hyp_o       (hyp[1]),
      .road_o      (road[1])
  );

  // The two lookup_q registers start apart, so outputs are compared from the
  // first clock on.
  logic loaded = 1'b0;
  always_ff @(posedge clk_i) begin
    loaded <= 1'b1;
  end

  always_comb begin
    if (loaded) begin
      assert (road_req[0] == road_req[1]);
      assert (valid[0] == valid[1]);
      assert (info[0] == info[1]);
      assert (hyp_valid[0] == hyp_valid[1]);
      assert (hyp[0] == hyp[1]);
      assert (road[0] == road[1]);
    end
  end

endmodule

config row27_binding;
  design row27_miter;
  instance row27_miter.u_gold liblist gold_lib work;
  instance row27_miter.u_gate liblist gate_lib work;
endconfig
