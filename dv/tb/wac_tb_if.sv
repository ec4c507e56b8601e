interface wac_tb_if (
  input logic clk
);
  import wac_pkg::*;

  logic                           rst_ni;
  longint                         cycle;

  // links
  logic [NumLinks-1:0]            link_tvalid;
  logic [NumLinks-1:0]            link_tready;
  logic [NumLinks-1:0][LinkW-1:0] link_tdata;
  logic [NumLinks-1:0]            link_tlast;

  // track output
  logic                           out_tvalid;
  logic                           out_tready;
  logic [OutW-1:0]                out_tdata;
  logic                           out_tlast;

  // APB
  logic                           psel;
  logic                           penable;
  logic                           pwrite;
  logic [ApbAddrW-1:0]            paddr;
  logic [31:0]                    pwdata;
  logic [3:0]                     pstrb;
  logic [2:0]                     pprot;
  logic [31:0]                    prdata;
  logic                           pready;
  logic                           pslverr;

  // r-z output to fit start, measured in the DUT
  int                             rz_fit_margin;  // smallest over the events seen
  int                             rz_fit_events;  // events with an r-z output

  // hit store inputs and disk run bounds, the view of the stores
  ef_out_t [NumLinks-1:0]         ef_out;
  run_t [NumBufs-1:0][NumDisks-1:0][NumEnds-1:0] disk_run;  // end index is end_minus, 0 the positive end
  sure_t [NumBufs-1:0][NumLayers-1:0] sure;  // certain holds of the home hits

  // internal conditions that the cover tests watch, and the counter preload
  logic [15:0]                    cover_probe;
  logic                           lost_preload = 1'b0;
  logic [31:0]                    lost_preload_value;

endinterface
