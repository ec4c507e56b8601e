// Single-port RAM built from ASAP7 fakeram7 macros.
module wac_ram_1rw #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  // MACRO CHOICE
  localparam int unsigned MacroWidth = 32;
  localparam int unsigned MacroDepth = 256;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PadWidth = Cols * MacroWidth;

  logic [  PadWidth-1:0]               wdata_pad;
  logic [      Rows-1:0][PadWidth-1:0] rdata_row;
  logic [MacroAddrW-1:0]               addr_low;
  logic [      RowW-1:0]               row;
  logic [      RowW-1:0]               row_q;

  assign wdata_pad = PadWidth'(wdata_i);
  assign addr_low  = MacroAddrW'(addr_i);

  if (Rows > 1) begin : gen_rows
    assign row = RowW'(addr_i >> MacroAddrW);
  end else begin : gen_one_row
    assign row = '0;
  end

  // Row select of the read data is a flop, because the macros register their
  // output and the row must match the address of the previous cycle.
  always_ff @(posedge clk_i) begin
    if (req_i) begin
      row_q <= row;
    end
  end

  for (genvar r = 0; r < Rows; r++) begin : gen_row
    logic row_req;

    assign row_req = req_i && (row == RowW'(r));

    for (genvar col = 0; col < Cols; col++) begin : gen_col
      fakeram7_256x32 u_macro (
          .rd_out (rdata_row[r][col*MacroWidth+:MacroWidth]),
          .addr_in(addr_low),
          .we_in  (we_i),
          .wd_in  (wdata_pad[col*MacroWidth+:MacroWidth]),
          .clk    (clk_i),
          .ce_in  (row_req)
      );
    end
  end

  assign rdata_o = Width'(rdata_row[row_q]);

`ifndef SYNTHESIS
  initial begin
    assert (AddrW > 0 && Depth <= Rows * MacroDepth)
    else $fatal(1, "%m: unsupported RAM shape");
  end
`endif

endmodule
