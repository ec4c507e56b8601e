// Choice of hits A and B of one layer from an eight-hit road read.
`include "wac_assert.svh"

module wac_rphi_select
  import wac_pkg::*;
  import wac_rphi_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        enable_i,  // this layer's road was read
    input  window_t                     window_i,
    input  zwin_t                       zwin_i,
    input  hit_addr_t                   stop_i,
    input  road_rsp_t                   road_i,
    output road_hit_t [NumRoadHits-1:0] hit_o,
    output logic                        third_o
);

  function automatic logic meets_z(zwin_t limits, z_t z_lo, z_t z_hi);
    z0_t lo;
    z0_t hi;
    lo = {{(Z0W - ZW) {z_lo[ZW-1]}}, z_lo};
    hi = {{(Z0W - ZW) {z_hi[ZW-1]}}, z_hi};
    return (hi >= limits.lo) && (lo <= limits.hi);
  endfunction

  // OVERLAP AND Z TESTS
  logic      [NumReads-1:0] present;
  logic      [NumReads-1:0] overlap;
  logic      [NumReads-1:0] usable;
  hit_addr_t [NumReads-1:0] addr;

  always_comb begin
    for (int read = 0; read < NumReads; read++) begin
      logic [HitAddrW:0] wide_addr;
      wide_addr = (HitAddrW + 1)'(road_i.base) + (HitAddrW + 1)'(read);
      addr[read] = hit_addr_t'(wide_addr);
      present[read] = enable_i && road_i.valid[read] && (wide_addr < (HitAddrW + 1)'(stop_i));
      overlap[read] = present[read] && (edge_phi0(road_i.hits[read].lead) <= window_i.hi) &&
          (edge_phi0(road_i.hits[read].trail) >= window_i.lo);
      usable[read] = overlap[read] &&
          meets_z(zwin_i, road_i.hits[read].z_lo, road_i.hits[read].z_hi);
    end
  end

  // FIRST TWO USABLE IN ADDRESS ORDER
  road_hit_t [NumRoadHits-1:0] hit_d;
  logic                        third_d;

  always_comb begin
    int unsigned found;

    hit_d = '0;
    found = 0;

    for (int read = 0; read < NumReads; read++) begin
      if (usable[read]) begin
        if (found < NumRoadHits) begin
          hit_d[found].valid = 1'b1;
          hit_d[found].addr  = addr[read];
          hit_d[found].lead  = road_i.hits[read].lead;
          hit_d[found].trail = road_i.hits[read].trail;
          hit_d[found].z_lo  = road_i.hits[read].z_lo;
          hit_d[found].z_hi  = road_i.hits[read].z_hi;
        end
        found++;
      end
    end

    third_d = (found > NumRoadHits);
  end

  // OUTPUT REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_o   <= '0;
      third_o <= 1'b0;
    end else begin
      hit_o   <= hit_d;
      third_o <= third_d;
    end
  end

  // ASSERTIONS
  `WAC_ASSERT_NEVER(SelectSecondWithoutFirst, hit_o[1].valid && !hit_o[0].valid)
  `WAC_ASSERT_NEVER(SelectThirdWithoutTwo, third_o && !hit_o[1].valid)
  `WAC_ASSERT(SelectFirstUsable, hit_d[0].valid |-> meets_z(zwin_i, hit_d[0].z_lo, hit_d[0].z_hi))
  `WAC_ASSERT(SelectSecondUsable, hit_d[1].valid |-> meets_z(zwin_i, hit_d[1].z_lo, hit_d[1].z_hi))

endmodule
