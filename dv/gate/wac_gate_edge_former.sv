module wac_edge_former
  import wac_pkg::*;
#(
    parameter src_e Source = SrcHome,
    localparam int unsigned GeomLayers = (Source == SrcHome) ? 1 : NumLayers,
    localparam int unsigned ParamW = GeomLayers * (TolW + ZTolW) + ((Source == SrcHome) ? 0 : PhiW)
) (
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  logic                                                         word_valid_i,
    input  link_word_t                                                   word_i,
    input  logic                                                         word_end_i,
    input  seq_t                                                         word_end_seq_i,
    input  buf_t                                                         word_end_buf_i,
    input  seq_t                                                         word_seq_i,
    input  buf_t                                                         word_buf_i,
    input  logic                                                         word_bank_i,
    input  geom_t      [NumBanksCfg-1:0][GeomLayers-1:0][NumModules-1:0] geom_i,
    input  logic       [NumBanksCfg-1:0][    ParamW-1:0]                 params_i,
    output ef_out_t                                                      hit_o
);

  // Each Source is synthesized on its own, and run_gate.sh renames the
  // three netlists after it so that they can be read side by side.
  if (Source == SrcLeft) begin : gen_left
    wac_edge_former_left u_netlist (.*);
  end else if (Source == SrcRight) begin : gen_right
    wac_edge_former_right u_netlist (.*);
  end else begin : gen_home
    wac_edge_former_home u_netlist (.*);
  end

endmodule
