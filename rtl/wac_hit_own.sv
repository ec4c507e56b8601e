// Flop copy of the store fields that the ownership rule reads, taken from the bank writes.
module wac_hit_own
  import wac_pkg::*;
#(
    parameter layer_t      Layer    = '0,
    parameter int unsigned RamAddrW = $clog2(NumBufs * BankDepthDisk),
    parameter int unsigned BufDepth = BankDepthDisk
) (
    input  logic                                     clk_i,
    // The assertions sample rst_ni as well, which Verilator reports as a
    // synchronous use of an asynchronous reset. The leads have no valid bits,
    // so a lead copy uses neither the reset nor the open strobe. Only the
    // edges and z extents are kept, and the run bounds other than home_end
    // serve the assertions.
    /* verilator lint_off SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                     rst_ni,
    input  buf_strobe_t                              open_i,
    input  hit_t        [NumBanks-1:0]               wr_data_i,
    input  run_t        [ NumBufs-1:0]               run_i,
    input  logic        [ NumBufs-1:0]               ready_i,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_on SYNCASYNCNET */
    input  logic        [NumBanks-1:0]               wr_en_i,
    input  logic        [NumBanks-1:0][RamAddrW-1:0] wr_addr_i,
    output nbr_list_t   [ NumBufs-1:0]               list_o,     // store 5 only
    output home_lead_t  [ NumBufs-1:0]               lead_o      // stores 0 and 1 only
);

  `include "wac_assert.svh"

  localparam int unsigned BankW = $clog2(NumBanks);
  localparam int unsigned RowW = HitAddrW - BankW;
  localparam int unsigned BarrelRows = RunMax / NumBanks;
  localparam hit_addr_t NearLeft = hit_addr_t'(HomeBase + NumBanks - 1);  // eighth home hit

  typedef logic [RowW-1:0] row_t;

  typedef struct packed {
    phi_t lead;
    phi_t trail;
    z_t   z_lo;
    z_t   z_hi;
  } edges_t;

  // ==========================================================================
  // WRITE DECODE
  // ==========================================================================
  // The macro word is buffer * BufDepth + row. Disk rows lie past the barrel
  // rows and are not kept.
  logic      [NumBanks-1:0][NumBufs-1:0] barrel;
  hit_addr_t [NumBanks-1:0][NumBufs-1:0] addr;  // run address of the write

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      for (int unsigned buffer = 0; buffer < NumBufs; buffer++) begin
        logic [RamAddrW:0] row;
        row = {1'b0, wr_addr_i[bank]} - (RamAddrW + 1)'(buffer * BufDepth);
        barrel[bank][buffer] = wr_en_i[bank] && !row[RamAddrW] &&
            (row < (RamAddrW + 1)'(BarrelRows));
        addr[bank][buffer] = {row_t'(row), BankW'(bank)};
      end
    end
  end

  // ==========================================================================
  // NEIGHBOR LISTS
  // ==========================================================================
  if (Layer == layer_t'(NumLayers - 1)) begin : gen_list
    logic   [NumBufs-1:0][NumSides-1:0][NumBanks-1:0] take;
    logic   [NumBufs-1:0][NumSides-1:0][NumBanks-1:0] valid_d;
    logic   [NumBufs-1:0][NumSides-1:0][NumBanks-1:0] valid_q;
    edges_t [NumBufs-1:0][NumSides-1:0][NumBanks-1:0] edges_q;

    // Left hits fill row 0. Right hits are written after the last home hit
    // of their buffer, so home_end is final by then.
    always_comb begin
      for (int unsigned buffer = 0; buffer < NumBufs; buffer++) begin
        for (int unsigned bank = 0; bank < NumBanks; bank++) begin
          take[buffer][0][bank] = barrel[bank][buffer] &&
              (addr[bank][buffer] < hit_addr_t'(HomeBase));
          take[buffer][1][bank] = barrel[bank][buffer] &&
              (addr[bank][buffer] >= run_i[buffer].home_end);
        end
      end
      valid_d = valid_q | take;
      if (open_i.valid) begin
        valid_d[open_i.buffer] = '0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= '0;
      end else begin
        valid_q <= valid_d;
      end
    end

    for (genvar buffer = 0; buffer < NumBufs; buffer++) begin : gen_buffer
      for (genvar side = 0; side < NumSides; side++) begin : gen_side
        for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
          always_ff @(posedge clk_i) begin
            if (take[buffer][side][bank]) begin
              edges_q[buffer][side][bank] <= '{
                  lead: wr_data_i[bank].lead,
                  trail: wr_data_i[bank].trail,
                  z_lo: wr_data_i[bank].z_lo,
                  z_hi: wr_data_i[bank].z_hi
              };
            end
          end

          assign list_o[buffer][side][bank] = '{
                  valid: valid_q[buffer][side][bank],
                  lead: edges_q[buffer][side][bank].lead,
                  trail: edges_q[buffer][side][bank].trail,
                  z_lo: edges_q[buffer][side][bank].z_lo,
                  z_hi: edges_q[buffer][side][bank].z_hi
              };
        end

        `WAC_ASSERT_NEVER(ListTakeAtOpen,
                          open_i.valid && (open_i.buffer == buf_t'(buffer)) && |take[buffer][side])
      end

      // Once the buffer is ready, the copy holds exactly the run's neighbor
      // regions, start to 7 and home_end to stop - 1.
      for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_check
        logic [BankW-1:0] offset;
        logic             left_in_run;
        logic             right_in_run;

        assign offset = BankW'(bank) - run_i[buffer].home_end[BankW-1:0];
        assign left_in_run = hit_addr_t'(bank) >= run_i[buffer].start;
        assign right_in_run = ({1'b0, run_i[buffer].home_end} + (HitAddrW + 1)'(offset)) <
            {1'b0, run_i[buffer].stop};

        `WAC_ASSERT_NEVER(ListLeftMatchesRun,
                          ready_i[buffer] && (valid_q[buffer][0][bank] != left_in_run))
        `WAC_ASSERT_NEVER(ListRightMatchesRun,
                          ready_i[buffer] && (valid_q[buffer][1][bank] != right_in_run))
      end
    end

    assign lead_o = '0;
  end

  // ==========================================================================
  // HOME LEADS
  // ==========================================================================
  // The hit at home_end - 8 is the last home write of bank home_end mod 8,
  // because home hits are written in address order.
  if (Layer <= layer_t'(1)) begin : gen_lead
    phi_t [NumBufs-1:0]               left_q;
    phi_t [NumBufs-1:0][NumBanks-1:0] ring_q;
    logic [NumBufs-1:0][NumBanks-1:0] home;

    always_comb begin
      for (int unsigned buffer = 0; buffer < NumBufs; buffer++) begin
        for (int unsigned bank = 0; bank < NumBanks; bank++) begin
          home[buffer][bank] = barrel[bank][buffer] &&
              (addr[bank][buffer] >= hit_addr_t'(HomeBase)) &&
              (addr[bank][buffer] < run_i[buffer].home_end);
        end
      end
    end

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

    assign list_o = '0;
  end

  if ((Layer > layer_t'(1)) && (Layer != layer_t'(NumLayers - 1))) begin : gen_bad_layer
    $error("no ownership copy for layer %0d", Layer);
  end

endmodule
