module wac_hit_copy
  import wac_pkg::*;
#(
    parameter int unsigned RamAddrW = $clog2(NumBufs * BankDepth),
    parameter int unsigned NumReads = RoadReads
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic      [NumBanks-1:0]               wr_en_i,
    input  logic      [NumBanks-1:0][RamAddrW-1:0] wr_addr_i,
    input  hit_t      [NumBanks-1:0]               wr_data_i,
    input  hit_t      [NumBanks-1:0]               wr_last_i,
    input  logic                                   rd_valid_i,
    input  buf_t                                   rd_buf_i,
    input  hit_addr_t                              rd_addr_i,
    input  hit_addr_t                              rd_stop_i,
    output logic      [NumReads-1:0]               valid_o,
    output hit_addr_t                              base_o,
    output hit_t      [NumReads-1:0]               hits_o
);

  // Each read width is synthesized on its own, and run_gate.sh renames the
  // netlists after their parameters so that they can be read side by side.
  if (RamAddrW == $clog2(NumBufs * BankDepth) && NumReads == 4) begin : gen_quad
    wac_hit_copy_NumReads_4 u_netlist (.*);
  end else if (RamAddrW == $clog2(NumBufs * BankDepth) && NumReads == 8) begin : gen_road
    wac_hit_copy_NumReads_8 u_netlist (.*);
  end else begin : gen_none
    $fatal(1, "no netlist of wac_hit_copy with RamAddrW %0d and NumReads %0d", RamAddrW, NumReads);
  end

endmodule
