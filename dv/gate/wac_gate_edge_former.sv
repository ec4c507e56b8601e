module wac_edge_former
  import wac_pkg::*;
#(
    parameter src_e Source = SrcHome,
    parameter bit Disk = 1'b0,
    localparam int unsigned GeomRows = (Source == SrcHome) ? 1 : (Disk ? NumDisks : NumLayers),
    localparam int unsigned EntryW = Disk ? $bits(disk_geom_t) : $bits(geom_t),
    localparam bit Own = (Source == SrcHome) && !Disk,
    localparam int unsigned ParamW = GeomRows * (TolW + (Disk ? 0 : ZTolW))
                                   + ((Source == SrcHome) ? 0 : PhiW)
                                   + (Own ? $bits(own_limits_t) : 0)
) (
    input  logic                                                                   clk_i,
    input  logic                                                                   rst_ni,
    input  logic                                                                   word_valid_i,
    input  link_word_t                                                             word_i,
    input  logic                                                                   word_end_i,
    input  seq_t                                                                   word_end_seq_i,
    input  buf_t                                                                   word_end_buf_i,
    input  seq_t                                                                   word_seq_i,
    input  buf_t                                                                   word_buf_i,
    input  logic                                                                   word_bank_i,
    input  logic       [NumBanksCfg-1:0][GeomRows-1:0][NumModules-1:0][EntryW-1:0] geom_i,
    input  logic       [NumBanksCfg-1:0][  ParamW-1:0]                             params_i,
    output ef_out_t                                                                hit_o
);

  // Each Source and Disk is synthesized on its own, and run_gate.sh renames
  // the six netlists after them so that they can be read side by side.
  if (!Disk && Source == SrcHome) begin : gen_home
    wac_edge_former_home u_netlist (.*);
  end else if (!Disk && Source == SrcLeft) begin : gen_left
    wac_edge_former_left u_netlist (.*);
  end else if (!Disk && Source == SrcRight) begin : gen_right
    wac_edge_former_right u_netlist (.*);
  end else if (Disk && Source == SrcHome) begin : gen_disk_home
    wac_edge_former_disk_home u_netlist (.*);
  end else if (Disk && Source == SrcLeft) begin : gen_disk_left
    wac_edge_former_disk_left u_netlist (.*);
  end else if (Disk && Source == SrcRight) begin : gen_disk_right
    wac_edge_former_disk_right u_netlist (.*);
  end else begin : gen_none
    $fatal(1, "no netlist of wac_edge_former with Source %0d and Disk %0d", Source, Disk);
  end

endmodule
