// One read copy of a store, eight banks wide.
module wac_hit_copy
  import wac_pkg::*;
#(
    parameter int unsigned RamAddrW = $clog2(NumBufs * BankDepthDisk),
    parameter int unsigned NumReads = RoadReads,
    parameter int unsigned BufDepth = BankDepthDisk,
    parameter bit          DiskRuns = 1'b1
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
    input  hit_t      [NumBanks-1:0]               wr_last_i,    // write of the previous cycle
    input  logic                                   rd_valid_i,
    input  buf_t                                   rd_buf_i,
    // A copy without disk runs never reads mirrored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                   rd_mirror_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hit_addr_t                              rd_addr_i,
    input  hit_addr_t                              rd_stop_i,
    output logic      [NumReads-1:0]               valid_o,
    output hit_addr_t                              base_o,
    output hit_t      [NumReads-1:0]               hits_o
);

  `include "wac_assert.svh"

  // Rows from NumBufs * BufDepth up are unused. A read past the run's stop
  // lands in an unused row or in the next buffer, and its valid bit is low.
  localparam int unsigned RamDepth = 1 << RamAddrW;
  localparam int unsigned BankW = $clog2(NumBanks);
  localparam int unsigned RowW = HitAddrW - BankW;
  localparam int unsigned AddrMax = DiskRuns ? DiskBase + RunMax : RunMax;
  localparam int unsigned FourW = (NumReads + 3 < NumBanks) ? NumReads + 3 : NumBanks;
  localparam int unsigned TwoW = (NumReads + 1 < NumBanks) ? NumReads + 1 : NumBanks;

  typedef logic [BankW-1:0] bank_t;
  typedef logic [RowW-1:0] row_t;

  localparam row_t MirrorRow = row_t'(MirrorSum >> BankW);

  logic                                   mirror;
  logic      [RamAddrW-1:0]               buf_base;
  logic      [NumBanks-1:0]               bank_read;
  logic      [NumBanks-1:0][RamAddrW-1:0] rd_ram_addr;
  hit_t      [NumBanks-1:0]               rd_data;
  logic      [NumBanks-1:0]               forward;
  logic      [NumBanks-1:0]               forward_q;
  hit_t      [NumBanks-1:0]               rd_word;
  logic                                   rd_valid_q;
  logic                                   mirror_q;
  buf_t                                   rd_buf_q;
  hit_addr_t                              rd_addr_q;
  hit_addr_t                              rd_stop_q;
  logic      [NumReads-1:0]               valid_d;
  hit_t      [NumBanks-1:0]               by_lane;
  hit_t      [   FourW-1:0]               by_four;
  hit_t      [    TwoW-1:0]               by_two;
  hit_t      [NumReads-1:0]               by_one;
  logic      [NumReads-1:0]               valid_q;
  hit_addr_t                              base_q;
  hit_t      [NumReads-1:0]               hits_q;

  // ==========================================================================
  // BANKS
  // ==========================================================================
  assign mirror   = DiskRuns && rd_mirror_i;
  assign buf_base = RamAddrW'(rd_buf_i) * RamAddrW'(BufDepth);

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
    bank_t lane;
    bank_t offset;
    row_t  run_row;
    row_t  row;

    // A mirrored run keeps run address a at store address 247 - a, which is
    // bank ~a[2:0] in row 30 - a[7:3]. Lanes below the first address's lane
    // serve the next run row, and a narrow copy leaves the banks outside its
    // window idle.
    assign lane = mirror ? ~bank_t'(bank) : bank_t'(bank);
    assign offset = lane - rd_addr_i[BankW-1:0];
    assign bank_read[bank] = rd_valid_i && (int'(offset) < NumReads);
    assign run_row = rd_addr_i[HitAddrW-1:BankW] + row_t'(int'(lane) < int'(rd_addr_i[BankW-1:0]));
    assign row = mirror ? MirrorRow - run_row : run_row;
    assign rd_ram_addr[bank] = buf_base + RamAddrW'(row);

    wac_ram_1r1w #(
        .Depth(RamDepth),
        .Width($bits(hit_t))
    ) u_ram (
        .clk_i  (clk_i),
        .wen_i  (wr_en_i[bank]),
        .waddr_i(wr_addr_i[bank]),
        .wdata_i(wr_data_i[bank]),
        .ren_i  (bank_read[bank]),
        .raddr_i(rd_ram_addr[bank]),
        .rdata_o(rd_data[bank])
    );
  end

  // ==========================================================================
  // WRITE FORWARD
  // ==========================================================================
  // The macro returns the old word when a read meets a write of the same
  // address. A write chosen just before the index is ready lands in the
  // first ready cycle, so a read in that cycle takes the written word from
  // the store's register of the last write instead.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_q <= '0;
    end else begin
      forward_q <= forward;
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_forward
    assign forward[bank] = bank_read[bank] && wr_en_i[bank]
                        && (wr_addr_i[bank] == rd_ram_addr[bank]);

    assign rd_word[bank] = forward_q[bank] ? wr_last_i[bank] : rd_data[bank];
  end

  // ==========================================================================
  // ROTATION
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= rd_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_buf_q  <= rd_buf_i;
    mirror_q  <= mirror;
    rd_addr_q <= rd_addr_i;
    rd_stop_q <= rd_stop_i;
  end

  // Three rotate stages instead of one wide multiplexer per output. The
  // largest step goes first, so that a narrow copy builds only the entries
  // its outputs need.
  always_comb begin
    for (int unsigned k = 0; k < NumBanks; k++) begin
      by_lane[k] = (DiskRuns && mirror_q) ? rd_word[NumBanks-1-k] : rd_word[k];
    end
    for (int unsigned k = 0; k < FourW; k++) begin
      by_four[k] = rd_addr_q[2] ? by_lane[(k+4)%NumBanks] : by_lane[k];
    end
    for (int unsigned k = 0; k < TwoW; k++) begin
      by_two[k] = rd_addr_q[1] ? by_four[(k+2)%NumBanks] : by_four[k];
    end
    for (int unsigned k = 0; k < NumReads; k++) begin
      by_one[k] = rd_addr_q[0] ? by_two[(k+1)%NumBanks] : by_two[k];
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < NumReads; k++) begin
      valid_d[k] = rd_valid_q && ({1'b0, rd_addr_q} + (HitAddrW + 1)'(k) < {1'b0, rd_stop_q});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    base_q <= rd_addr_q;
    hits_q <= by_one;
  end

  assign valid_o = valid_q;
  assign base_o  = base_q;
  assign hits_o  = hits_q;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_check
    // A write meets a read of its buffer only in the first cycle of reads.
    `WAC_ASSERT_NEVER(ReadWriteSameBuffer,
                      rd_valid_i && rd_valid_q && (rd_buf_q == rd_buf_i) && wr_en_i[bank]
                      && (wr_addr_i[bank] >= buf_base)
                      && (wr_addr_i[bank] < buf_base + RamAddrW'(BufDepth)))
    `WAC_ASSERT_NEVER(WriteOutsideBuffers,
                      wr_en_i[bank] && (wr_addr_i[bank] >= RamAddrW'(NumBufs * BufDepth)))
  end
  `WAC_COVER(WriteForwarded, |forward)
  `WAC_ASSERT_NEVER(ReadBufferRange, rd_valid_i && (rd_buf_i >= buf_t'(NumBufs)))
  `WAC_ASSERT_NEVER(ReadStopOverRun, rd_valid_i && (rd_stop_i > hit_addr_t'(AddrMax)))
  `WAC_ASSERT_NEVER(ReadAddrOverRun, rd_valid_i && (rd_addr_i > hit_addr_t'(AddrMax)))
  `WAC_ASSERT_NEVER(MirrorWithoutDisk, rd_valid_i && rd_mirror_i && !DiskRuns)
  `WAC_ASSERT_NEVER(MirrorBelowDisk, rd_valid_i && mirror && (rd_addr_i < hit_addr_t'(DiskBase)))

`ifndef SYNTHESIS
  initial begin
    assert (NumBanks == 8 && NumReads <= NumBanks && NumBufs * BufDepth <= RamDepth)
    else $fatal(1, "%m: copy shape does not match the rotate stages");
  end
`endif

endmodule
