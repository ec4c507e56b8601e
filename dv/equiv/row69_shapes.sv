// Depth of wac_ram_1rw in the configuration unit and the full macro depth, the
// second two macros wide.
module row69_shapes (
    input  logic        clk_i,
    input  logic [ 1:0] req_i,
    input  logic [ 1:0] we_i,
    input  logic [ 7:0] addr_i   [2],
    input  logic [39:0] wdata_i,
    output logic [ 7:0] rdata_176,
    output logic [39:0] rdata_256
);

  wac_ram_1rw #(
      .Depth(176),
      .Width(8)
  ) u_depth_176 (
      .clk_i  (clk_i),
      .req_i  (req_i[0]),
      .we_i   (we_i[0]),
      .addr_i (addr_i[0]),
      .wdata_i(wdata_i[7:0]),
      .rdata_o(rdata_176)
  );

  wac_ram_1rw #(
      .Depth(256),
      .Width(40)
  ) u_depth_256 (
      .clk_i  (clk_i),
      .req_i  (req_i[1]),
      .we_i   (we_i[1]),
      .addr_i (addr_i[1]),
      .wdata_i(wdata_i),
      .rdata_o(rdata_256)
  );

endmodule
