// One read copy of a layer store, four banks wide.
module wac_hit_copy
  import wac_pkg::*;
#(
    parameter int unsigned RamAddrW = $clog2(NumBufs * BankDepth)
) (
    input  logic                                   clk_i,
    // The assertions sample rst_ni as well, which Verilator reports as a
    // synchronous use of an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic      [NumBanks-1:0]               wr_en_i,
    input  logic      [NumBanks-1:0][RamAddrW-1:0] wr_addr_i,
    input  hit_t      [NumBanks-1:0]               wr_data_i,
    input  logic                                   rd_valid_i,
    input  buf_t                                   rd_buf_i,
    input  hit_addr_t                              rd_addr_i,
    input  hit_addr_t                              rd_stop_i,
    output quad_t                                  quad_o
);

  `include "wac_assert.svh"

  // Rows 60 to 63 of each macro are unused. A read past address 79 lands
  // there or in the next buffer, and its valid bit is low.
  localparam int unsigned RamDepth = 1 << RamAddrW;
  localparam int unsigned RowW = HitAddrW - 2;

  logic      [RamAddrW-1:0]               rd_base;
  logic      [NumBanks-1:0][RamAddrW-1:0] rd_ram_addr;
  hit_t      [NumBanks-1:0]               rd_data;
  logic                                   rd_valid_q;
  hit_addr_t                              rd_addr_q;
  hit_addr_t                              rd_stop_q;
  quad_t                                  quad_d;
  logic      [NumBanks-1:0]               quad_valid_q;
  hit_addr_t                              quad_base_q;
  hit_t      [NumBanks-1:0]               quad_hits_q;

  // ==========================================================================
  // BANKS
  // ==========================================================================
  assign rd_base = RamAddrW'(rd_buf_i) * RamAddrW'(BankDepth);

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
    logic [RowW-1:0] row;

    // Banks below the first address's bank serve the next row.
    assign row = rd_addr_i[HitAddrW-1:2] + RowW'(bank < rd_addr_i[1:0]);
    assign rd_ram_addr[bank] = rd_base + RamAddrW'(row);

    wac_ram_1r1w #(
        .Depth(RamDepth),
        .Width($bits(hit_t))
    ) u_ram (
        .clk_i  (clk_i),
        .wen_i  (wr_en_i[bank]),
        .waddr_i(wr_addr_i[bank]),
        .wdata_i(wr_data_i[bank]),
        .ren_i  (rd_valid_i),
        .raddr_i(rd_ram_addr[bank]),
        .rdata_o(rd_data[bank])
    );
  end

  // ==========================================================================
  // QUAD
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= rd_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_addr_q <= rd_addr_i;
    rd_stop_q <= rd_stop_i;
  end

  always_comb begin
    quad_d      = '0;
    quad_d.base = rd_addr_q;
    for (int unsigned k = 0; k < NumBanks; k++) begin
      quad_d.hits[k]  = rd_data[rd_addr_q[1:0]+2'(k)];
      quad_d.valid[k] = rd_valid_q && ({1'b0, rd_addr_q} + 8'(k) < {1'b0, rd_stop_q});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quad_valid_q <= '0;
    end else begin
      quad_valid_q <= quad_d.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    quad_base_q <= quad_d.base;
    quad_hits_q <= quad_d.hits;
  end

  assign quad_o = '{valid: quad_valid_q, base: quad_base_q, hits: quad_hits_q};

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_check
    `WAC_ASSERT_NEVER(ReadWriteSameBuffer,
                      rd_valid_i && wr_en_i[bank] && (wr_addr_i[bank] >= rd_base)
                      && (wr_addr_i[bank] < rd_base + RamAddrW'(BankDepth)))
    `WAC_ASSERT_NEVER(WriteOutsideBuffers,
                      wr_en_i[bank] && (wr_addr_i[bank] >= RamAddrW'(NumBufs * BankDepth)))
  end
  `WAC_ASSERT_NEVER(ReadBufferRange, rd_valid_i && (rd_buf_i >= buf_t'(NumBufs)))
  `WAC_ASSERT_NEVER(ReadStopOverRun, rd_valid_i && (rd_stop_i > hit_addr_t'(RunMax)))
  `WAC_ASSERT_NEVER(ReadAddrOverRun, rd_valid_i && (rd_addr_i > hit_addr_t'(RunMax)))

endmodule
