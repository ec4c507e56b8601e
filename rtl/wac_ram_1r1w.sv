// One-read one-write RAM built from ASAP7 register-file macros.
module wac_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64
) (
    input  logic                     clk_i,
    input  logic                     wen_i,
    input  logic [$clog2(Depth)-1:0] waddr_i,
    input  logic [        Width-1:0] wdata_i,
    input  logic                     ren_i,
    input  logic [$clog2(Depth)-1:0] raddr_i,
    output logic [        Width-1:0] rdata_o
);

  // MACRO CHOICE
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned MacroDepth = (Depth <= 64) ? 64 : 128;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PadWidth = Cols * MacroWidth;

  logic [  PadWidth-1:0]               wdata_pad;
  logic [      Rows-1:0][PadWidth-1:0] rdata_row;
  logic [MacroAddrW-1:0]               waddr_low;
  logic [MacroAddrW-1:0]               raddr_low;
  logic [      RowW-1:0]               wrow;
  logic [      RowW-1:0]               rrow;
  logic [      RowW-1:0]               rrow_q;

  assign wdata_pad = PadWidth'(wdata_i);
  assign waddr_low = MacroAddrW'(waddr_i);
  assign raddr_low = MacroAddrW'(raddr_i);

  if (Rows > 1) begin : gen_rows
    assign wrow = RowW'(waddr_i >> MacroAddrW);
    assign rrow = RowW'(raddr_i >> MacroAddrW);
  end else begin : gen_one_row
    assign wrow = '0;
    assign rrow = '0;
  end

  // Row select of the read data is a flop, because the macros register their
  // output and the row must match the address of the previous cycle.
  always_ff @(posedge clk_i) begin
    if (ren_i) begin
      rrow_q <= rrow;
    end
  end

  for (genvar row = 0; row < Rows; row++) begin : gen_row
    for (genvar col = 0; col < Cols; col++) begin : gen_col
      logic row_wen;
      logic row_ren;

      assign row_wen = wen_i && (wrow == RowW'(row));
      assign row_ren = ren_i && (rrow == RowW'(row));

      if (MacroDepth == 64) begin : gen_64
        fakeregfile_64x64 u_macro (
            .rdata_out(rdata_row[row][col*MacroWidth+:MacroWidth]),
            .raddr_in (raddr_low),
            .ren_in   (row_ren),
            .rclk     (clk_i),
            .waddr_in (waddr_low),
            .wdata_in (wdata_pad[col*MacroWidth+:MacroWidth]),
            .wen_in   (row_wen),
            .wmask_in ({MacroWidth{1'b1}}),
            .wclk     (clk_i)
        );
      end else begin : gen_128
        fakeregfile_128x64 u_macro (
            .rdata_out(rdata_row[row][col*MacroWidth+:MacroWidth]),
            .raddr_in (raddr_low),
            .ren_in   (row_ren),
            .rclk     (clk_i),
            .waddr_in (waddr_low),
            .wdata_in (wdata_pad[col*MacroWidth+:MacroWidth]),
            .wen_in   (row_wen),
            .wmask_in ({MacroWidth{1'b1}}),
            .wclk     (clk_i)
        );
      end
    end
  end

  assign rdata_o = Width'(rdata_row[rrow_q]);

`ifndef SYNTHESIS
  initial begin
    assert (AddrW > 0 && Depth <= Rows * MacroDepth)
    else $fatal(1, "%m: unsupported RAM shape");
  end
`endif

endmodule
