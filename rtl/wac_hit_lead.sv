// Leads of the home hits nearest each boundary, taken from the bank writes of one store.
module wac_hit_lead
  import wac_pkg::*;
#(
    parameter int unsigned RamAddrW = $clog2(NumBufs * BankDepthDisk),
    parameter int unsigned BufDepth = BankDepthDisk
) (
    input  logic                                    clk_i,
    // The reset serves the assertions alone, and only the lead of a write
    // and home_end of a run are kept.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                    rst_ni,
    input  hit_t       [NumBanks-1:0]               wr_data_i,
    input  run_t       [ NumBufs-1:0]               run_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [NumBanks-1:0]               wr_en_i,
    input  logic       [NumBanks-1:0][RamAddrW-1:0] wr_addr_i,
    output home_lead_t [ NumBufs-1:0]               lead_o
);

  `include "wac_assert.svh"

  localparam int unsigned BankW = $clog2(NumBanks);
  localparam int unsigned RowW = HitAddrW - BankW;
  localparam int unsigned BarrelRows = RunMax / NumBanks;
  localparam hit_addr_t NearLeft = hit_addr_t'(HomeBase + NumBanks - 1);  // eighth home hit

  typedef logic [RowW-1:0] row_t;

  // ==========================================================================
  // WRITE DECODE
  // ==========================================================================
  // The macro word is buffer * BufDepth + row. Disk rows lie past the barrel
  // rows and are not kept.
  logic      [NumBanks-1:0][ NumBufs-1:0] barrel;
  hit_addr_t [NumBanks-1:0][ NumBufs-1:0] addr;  // run address of the write
  logic      [ NumBufs-1:0][NumBanks-1:0] home;

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      for (int unsigned buffer = 0; buffer < NumBufs; buffer++) begin
        logic [RamAddrW:0] row;
        row = {1'b0, wr_addr_i[bank]} - (RamAddrW + 1)'(buffer * BufDepth);
        barrel[bank][buffer] = wr_en_i[bank] && !row[RamAddrW] &&
            (row < (RamAddrW + 1)'(BarrelRows));
        addr[bank][buffer] = {row_t'(row), BankW'(bank)};
        home[buffer][bank] = barrel[bank][buffer] &&
            (addr[bank][buffer] >= hit_addr_t'(HomeBase)) &&
            (addr[bank][buffer] < run_i[buffer].home_end);
      end
    end
  end

  // ==========================================================================
  // HOME LEADS
  // ==========================================================================
  // The hit at home_end - 8 is the last home write of bank home_end mod 8,
  // because home hits are written in address order.
  phi_t [NumBufs-1:0]               left_q;
  phi_t [NumBufs-1:0][NumBanks-1:0] ring_q;

  for (genvar buffer = 0; buffer < NumBufs; buffer++) begin : gen_buffer
    always_ff @(posedge clk_i) begin
      if (home[buffer][NumBanks-1] && (addr[NumBanks-1][buffer] == NearLeft)) begin
        left_q[buffer] <= wr_data_i[NumBanks-1].lead;
      end
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (home[buffer][bank]) begin
          ring_q[buffer][bank] <= wr_data_i[bank].lead;
        end
      end
    end

    assign lead_o[buffer].left  = left_q[buffer];
    assign lead_o[buffer].right = ring_q[buffer][run_i[buffer].home_end[BankW-1:0]];
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_check
    `WAC_ASSERT(LeadOneBuffer, $onehot0(barrel[bank]))
  end

endmodule
