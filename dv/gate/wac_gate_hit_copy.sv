module wac_hit_copy
  import wac_pkg::*;
#(
    parameter int unsigned RamAddrW = $clog2(NumBufs * BankDepthDisk),
    parameter int unsigned NumReads = RoadReads,
    parameter int unsigned BufDepth = BankDepthDisk,
    parameter bit          DiskRuns = 1'b1
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic      [NumBanks-1:0]               wr_en_i,
    input  logic      [NumBanks-1:0][RamAddrW-1:0] wr_addr_i,
    input  hit_t      [NumBanks-1:0]               wr_data_i,
    input  hit_t      [NumBanks-1:0]               wr_last_i,
    input  logic                                   rd_valid_i,
    input  buf_t                                   rd_buf_i,
    input  logic                                   rd_mirror_i,
    input  hit_addr_t                              rd_addr_i,
    input  hit_addr_t                              rd_stop_i,
    output logic      [NumReads-1:0]               valid_o,
    output hit_addr_t                              base_o,
    output hit_t      [NumReads-1:0]               hits_o
);

  // Every part keeps the default RamAddrW, which the store passes, so it is
  // left out of the part names.
  localparam bit DefaultAddr = RamAddrW == $clog2(NumBufs * BankDepthDisk);

  // PART NETLISTS
  if (DefaultAddr && NumReads == 8 && BufDepth == 10 && DiskRuns == 1'b0) begin : gen_road_barrel
    wac_hit_copy_NumReads_8_BufDepth_10_DiskRuns_0 u_netlist (.*);
  end else if (DefaultAddr && NumReads == 8 && BufDepth == 21 && DiskRuns == 1'b1)
  begin : gen_road_disk
    wac_hit_copy_NumReads_8_BufDepth_21_DiskRuns_1 u_netlist (.*);
  end else if (DefaultAddr && NumReads == 4 && BufDepth == 10 && DiskRuns == 1'b0)
  begin : gen_quad_barrel
    wac_hit_copy_NumReads_4_BufDepth_10_DiskRuns_0 u_netlist (.*);
  end else if (DefaultAddr && NumReads == 4 && BufDepth == 21 && DiskRuns == 1'b1)
  begin : gen_quad_disk
    wac_hit_copy_NumReads_4_BufDepth_21_DiskRuns_1 u_netlist (.*);
  end else begin : gen_none
    $fatal(1, "no netlist of wac_hit_copy with RamAddrW %0d, NumReads %0d, BufDepth %0d and DiskRuns %0d",
           RamAddrW, NumReads, BufDepth, DiskRuns);
  end

endmodule
