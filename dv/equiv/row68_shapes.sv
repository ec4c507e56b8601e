// Depths of wac_ram_1r1w in the design that fit one macro row. The row select
// does not depend on the width, so the data stay narrow but for one shape two
// macros wide.
module row68_shapes (
    input  logic        clk_i,
    input  logic [ 3:0] wen_i,
    input  logic [ 3:0] ren_i,
    input  logic [ 6:0] waddr_i   [4],
    input  logic [ 6:0] raddr_i   [4],
    input  logic [71:0] wdata_i,
    output logic [ 7:0] rdata_32,
    output logic [ 7:0] rdata_64,
    output logic [ 7:0] rdata_96,
    output logic [71:0] rdata_wide
);

  wac_ram_1r1w #(
      .Depth(32),
      .Width(8)
  ) u_depth_32 (
      .clk_i  (clk_i),
      .wen_i  (wen_i[0]),
      .waddr_i(waddr_i[0][4:0]),
      .wdata_i(wdata_i[7:0]),
      .ren_i  (ren_i[0]),
      .raddr_i(raddr_i[0][4:0]),
      .rdata_o(rdata_32)
  );

  wac_ram_1r1w #(
      .Depth(64),
      .Width(8)
  ) u_depth_64 (
      .clk_i  (clk_i),
      .wen_i  (wen_i[1]),
      .waddr_i(waddr_i[1][5:0]),
      .wdata_i(wdata_i[7:0]),
      .ren_i  (ren_i[1]),
      .raddr_i(raddr_i[1][5:0]),
      .rdata_o(rdata_64)
  );

  wac_ram_1r1w #(
      .Depth(96),
      .Width(8)
  ) u_depth_96 (
      .clk_i  (clk_i),
      .wen_i  (wen_i[2]),
      .waddr_i(waddr_i[2]),
      .wdata_i(wdata_i[7:0]),
      .ren_i  (ren_i[2]),
      .raddr_i(raddr_i[2]),
      .rdata_o(rdata_96)
  );

  wac_ram_1r1w #(
      .Depth(64),
      .Width(72)
  ) u_wide (
      .clk_i  (clk_i),
      .wen_i  (wen_i[3]),
      .waddr_i(waddr_i[3][5:0]),
      .wdata_i(wdata_i),
      .ren_i  (ren_i[3]),
      .raddr_i(raddr_i[3][5:0]),
      .rdata_o(rdata_wide)
  );

endmodule
