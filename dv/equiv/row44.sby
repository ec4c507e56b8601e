[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS --top row44_binding --libmap lib.map +incdir+gold gold/wac_pkg.sv gold/wac_minmax_lane.sv row44_miter.sv
prep -top row44_miter

[files]
gold gold/rtl
gate gate/rtl

[file lib.map]
library gold_lib gold/wac_rz_step.sv;
library gate_lib gate/wac_rz_step.sv;

[file row44_miter.sv]
// Every Step value of wac_rz_step, gold against gate, each on its own rows of
// the table. The step is a pipeline without feedback, so induction deeper
// than the pipeline needs no invariant.
module row44_steps
  import wac_pkg::*;
(
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  const_t      [NumBanksCfg-1:0][NumLayers-1:0][NumGrid-1:0] rz_i,
    input  logic                                                      bank_i,
    input  pair_e                                                     pair_i,
    input  grid_t                                                     base_i,
    input  cand_point_t [  NumLayers-1:0]                             point_i,
    input  z_t          [   NumLanes-1:0]                             mx_i,
    input  z_t          [   NumLanes-1:0]                             mn_i,
    input  logic        [   NumLanes-1:0]                             live_i,
    input  logic        [  NumLayers-1:0]                             mask_i,
    input  logic        [    CntIncW-1:0]                             drops_i,
    output z_t          [  NumLayers-1:0][ NumLanes-1:0]              mx_o,
    output z_t          [  NumLayers-1:0][ NumLanes-1:0]              mn_o,
    output logic        [  NumLayers-1:0][ NumLanes-1:0]              live_o,
    output logic        [  NumLayers-1:0][NumLayers-1:0]              mask_o,
    output logic        [  NumLayers-1:0][  CntIncW-1:0]              drops_o
);

  for (genvar step = 0; step < NumLayers; step++) begin : gen_step
    localparam int unsigned NumStepRows = rz_step_rows(step);

    const_t [NumBanksCfg-1:0][NumStepRows-1:0][NumGrid-1:0] step_rows;

    for (genvar bank = 0; bank < NumBanksCfg; bank++) begin : gen_bank
      assign step_rows[bank][0] = rz_i[bank][rz_main_layer(step)];
      if (NumStepRows > 1) begin : gen_alt
        assign step_rows[bank][1] = rz_i[bank][rz_alt_layer(step)];
      end
    end

    wac_rz_step #(
        .Step(step)
    ) u_step (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .rows_i (step_rows),
        .bank_i (bank_i),
        .pair_i (pair_i),
        .base_i (base_i),
        .point_i(point_i),
        .mx_i   (mx_i),
        .mn_i   (mn_i),
        .live_i (live_i),
        .mask_i (mask_i),
        .drops_i(drops_i),
        .mx_o   (mx_o[step]),
        .mn_o   (mn_o[step]),
        .live_o (live_o[step]),
        .mask_o (mask_o[step]),
        .drops_o(drops_o[step])
    );
  end

endmodule

module row44_miter
  import wac_pkg::*;
(
    input logic                                                      clk_i,
    input logic                                                      rst_ni,
    input const_t      [NumBanksCfg-1:0][NumLayers-1:0][NumGrid-1:0] rz_i,
    input logic                                                      bank_i,
    input pair_e                                                     pair_i,
    input grid_t                                                     base_i,
    input cand_point_t [  NumLayers-1:0]                             point_i,
    input z_t          [   NumLanes-1:0]                             mx_i,
    input z_t          [   NumLanes-1:0]                             mn_i,
    input logic        [   NumLanes-1:0]                             live_i,
    input logic        [  NumLayers-1:0]                             mask_i,
    input logic        [    CntIncW-1:0]                             drops_i
);

  z_t   [1:0][NumLayers-1:0][ NumLanes-1:0] mx;
  z_t   [1:0][NumLayers-1:0][ NumLanes-1:0] mn;
  logic [1:0][NumLayers-1:0][ NumLanes-1:0] live;
  logic [1:0][NumLayers-1:0][NumLayers-1:0] mask;
  logic [1:0][NumLayers-1:0][  CntIncW-1:0] drops;

  row44_steps u_gold (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .rz_i   (rz_i),
      .bank_i (bank_i),
      .pair_i (pair_i),
      .base_i (base_i),
      .point_i(point_i),
      .mx_i   (mx_i),
      .mn_i   (mn_i),
      .live_i (live_i),
      .mask_i (mask_i),
      .drops_i(drops_i),
      .mx_o   (mx[0]),
      .mn_o   (mn[0]),
      .live_o (live[0]),
      .mask_o (mask[0]),
      .drops_o(drops[0])
  );

  row44_steps u_gate (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .rz_i   (rz_i),
      .bank_i (bank_i),
      .pair_i (pair_i),
      .base_i (base_i),
      .point_i(point_i),
      .mx_i   (mx_i),
      .mn_i   (mn_i),
      .live_i (live_i),
      .mask_i (mask_i),
      .drops_i(drops_i),
      .mx_o   (mx[1]),
      .mn_o   (mn[1]),
      .live_o (live[1]),
      .mask_o (mask[1]),
      .drops_o(drops[1])
  );

  // Outputs are compared once every pipeline register has been loaded.
  logic [1:0] loaded = '0;
  always_ff @(posedge clk_i) begin
    if (loaded != '1) loaded <= loaded + 1'b1;
  end

  always_comb begin
    if (loaded == '1) begin
      assert (mx[0] == mx[1]);
      assert (mn[0] == mn[1]);
      assert (live[0] == live[1]);
      assert (mask[0] == mask[1]);
      assert (drops[0] == drops[1]);
    end
  end

endmodule

config row44_binding;
  design row44_miter;
  instance row44_miter.u_gold liblist gold_lib work;
  instance row44_miter.u_gate liblist gate_lib work;
endconfig
