module wac_rphi_stage
  import wac_pkg::*;
  import wac_rphi_pkg::*;
#(
    parameter int unsigned Layer  = 0,
    parameter int unsigned NumHyp = 2
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  const_t      [NumBanksCfg-1:0][NumGrid-1:0] rows_i,
    input  seed_info_t                                 info_i,
    input  road_hit_t   [NumRoadHits-1:0]              road_i,
    input  logic        [     NumHyp-1:0]              hyp_valid_i,
    input  hyp_t        [     NumHyp-1:0]              hyp_i,
    input  drop_count_t                                drops_i,
    output logic        [     NumHyp-1:0]              hyp_valid_o,
    output hyp_t        [     NumHyp-1:0]              hyp_o,
    output drop_count_t                                drops_o
);

  // Each Layer is synthesized on its own, and run_gate.sh renames the six
  // netlists after their parameters so that they can be read side by side.
  if (NumHyp != 2) begin : gen_none
    $fatal(1, "no netlist of wac_rphi_stage with NumHyp %0d", NumHyp);
  end else begin : gen_layer
    case (Layer)
      0: wac_rphi_stage_Layer_0_NumHyp_2 u_netlist (.*);
      1: wac_rphi_stage_Layer_1_NumHyp_2 u_netlist (.*);
      2: wac_rphi_stage_Layer_2_NumHyp_2 u_netlist (.*);
      3: wac_rphi_stage_Layer_3_NumHyp_2 u_netlist (.*);
      4: wac_rphi_stage_Layer_4_NumHyp_2 u_netlist (.*);
      5: wac_rphi_stage_Layer_5_NumHyp_2 u_netlist (.*);
      default: $fatal(
          1, "no netlist of wac_rphi_stage with Layer %0d", Layer
      );
    endcase
  end

endmodule
