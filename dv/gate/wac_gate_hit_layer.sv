module wac_hit_layer
  import wac_pkg::*;
#(
    parameter  layer_t      Layer      = '0,
    parameter  int unsigned RamAddrW   = $clog2(NumBufs * BankDepthDisk),
    localparam int unsigned EntryW     = $clog2(RunMax + 1),
    localparam type         index_t    = logic [NumBins-1:0][EntryW-1:0],
    localparam int unsigned NumRuns    = 3,
    localparam int unsigned NumStreams = 6
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  ef_out_t                                     home_i,
    input  ef_out_t                                     left_i,
    input  ef_out_t                                     right_i,
    input  ef_out_t                                     disk_home_i,
    input  ef_out_t                                     disk_left_i,
    input  ef_out_t                                     disk_right_i,
    input  logic        [           2:0]                disk_en_i,
    input  buf_strobe_t                                 open_i,
    input  buf_strobe_t                                 index_i,
    output logic        [  NumBanks-1:0]                wr_en_o,
    output logic        [  NumBanks-1:0][ RamAddrW-1:0] wr_addr_o,
    output hit_t        [  NumBanks-1:0]                wr_data_o,
    output hit_t        [  NumBanks-1:0]                wr_last_o,
    output run_t        [   NumBufs-1:0]                run_o,
    output run_t        [   NumBufs-1:0][  NumEnds-1:0] disk_run_o,
    output index_t      [   NumRuns-1:0][  NumBufs-1:0] idx_o,
    output logic        [   NumBufs-1:0]                ready_o,
    output logic        [NumStreams-1:0]                drop_o,
    output seq_t        [NumStreams-1:0]                drop_seq_o,
    output buf_t        [NumStreams-1:0]                drop_buf_o
);

  // Every part keeps the default RamAddrW, which the store passes, so only
  // the Layer appears in the part names.
  if (RamAddrW != $clog2(NumBufs * BankDepthDisk)) begin : gen_none
    $fatal(1, "no netlist of wac_hit_layer with RamAddrW %0d", RamAddrW);
  end else begin : gen_layer
    case (Layer)
      0: wac_hit_layer_Layer_0 u_netlist (.*);
      1: wac_hit_layer_Layer_1 u_netlist (.*);
      2: wac_hit_layer_Layer_2 u_netlist (.*);
      3: wac_hit_layer_Layer_3 u_netlist (.*);
      4: wac_hit_layer_Layer_4 u_netlist (.*);
      5: wac_hit_layer_Layer_5 u_netlist (.*);
      default: $fatal(1, "no netlist of wac_hit_layer with Layer %0d", Layer);
    endcase
  end

endmodule
