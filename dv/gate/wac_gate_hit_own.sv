module wac_hit_own
  import wac_pkg::*;
#(
    parameter layer_t      Layer    = '0,
    parameter int unsigned RamAddrW = $clog2(NumBufs * BankDepthDisk),
    parameter int unsigned BufDepth = BankDepthDisk
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  buf_strobe_t                              open_i,
    input  hit_t        [NumBanks-1:0]               wr_data_i,
    input  run_t        [ NumBufs-1:0]               run_i,
    input  logic        [ NumBufs-1:0]               ready_i,
    input  logic        [NumBanks-1:0]               wr_en_i,
    input  logic        [NumBanks-1:0][RamAddrW-1:0] wr_addr_i,
    output nbr_list_t   [ NumBufs-1:0]               list_o,
    output home_lead_t  [ NumBufs-1:0]               lead_o
);

  // Every part keeps the default RamAddrW, which the store passes, so it is
  // left out of the part names.
  localparam bit DefaultAddr = RamAddrW == $clog2(NumBufs * BankDepthDisk);

  // PART NETLISTS
  if (DefaultAddr && Layer == 0 && BufDepth == 10) begin : gen_layer_0
    wac_hit_own_Layer_0_BufDepth_10 u_netlist (.*);
  end else if (DefaultAddr && Layer == 1 && BufDepth == 21) begin : gen_layer_1
    wac_hit_own_Layer_1_BufDepth_21 u_netlist (.*);
  end else if (DefaultAddr && Layer == 5 && BufDepth == 21) begin : gen_layer_5
    wac_hit_own_Layer_5_BufDepth_21 u_netlist (.*);
  end else begin : gen_none
    $fatal(1, "no netlist of wac_hit_own with RamAddrW %0d, Layer %0d and BufDepth %0d", RamAddrW,
           Layer, BufDepth);
  end

endmodule
