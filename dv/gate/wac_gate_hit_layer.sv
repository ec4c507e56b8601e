module wac_hit_layer
  import wac_pkg::*;
#(
    parameter layer_t      Layer    = '0,
    parameter int unsigned RamAddrW = $clog2(NumBufs * BankDepth)
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  ef_out_t                                  home_i,
    input  ef_out_t                                  left_i,
    input  ef_out_t                                  right_i,
    input  buf_strobe_t                              open_i,
    input  buf_strobe_t                              index_i,
    output logic        [NumBanks-1:0]               wr_en_o,
    output logic        [NumBanks-1:0][RamAddrW-1:0] wr_addr_o,
    output hit_t        [NumBanks-1:0]               wr_data_o,
    output hit_t        [NumBanks-1:0]               wr_last_o,
    output run_t        [ NumBufs-1:0]               run_o,
    output hit_addr_t   [ NumBufs-1:0][ NumBins-1:0] idx_o,
    output logic        [ NumBufs-1:0]               ready_o,
    output logic        [         2:0]               drop_o,
    output seq_t        [         2:0]               drop_seq_o,
    output buf_t        [         2:0]               drop_buf_o
);

  // Each Layer is synthesized on its own, and run_gate.sh renames the six
  // netlists after it so that they can be read side by side.
  if (RamAddrW != $clog2(NumBufs * BankDepth)) begin : gen_none
    $fatal(1, "no netlist of wac_hit_layer with RamAddrW %0d", RamAddrW);
  end else begin : gen_layer
    case (Layer)
      0: wac_hit_layer_Layer_0 u_netlist (.*);
      1: wac_hit_layer_Layer_1 u_netlist (.*);
      2: wac_hit_layer_Layer_2 u_netlist (.*);
      3: wac_hit_layer_Layer_3 u_netlist (.*);
      4: wac_hit_layer_Layer_4 u_netlist (.*);
      5: wac_hit_layer_Layer_5 u_netlist (.*);
      default: $fatal(
          1, "no netlist of wac_hit_layer with Layer %0d", Layer
      );
    endcase
  end

endmodule
