// APB register file with the banked tables and the event counters.
`include "wac_assert.svh"

module wac_config
  import wac_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [        31:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic [        31:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,

    // control and status
    output logic                   enable_o,
    output logic                   active_bank_o,
    input  logic                   armed_i,
    input  logic [NumBanksCfg-1:0] bank_busy_i,
    input  logic [            3:0] in_flight_i,

    // disk links
    output logic    [NumDiskLinks-1:0] link_en_o,
    output disk_z_t [    NumDisks-1:0] disk_z_o,

    // tables
    output params_t    [NumBanksCfg-1:0]                                   params_o,
    output geom_t      [NumBanksCfg-1:0][   NumLayers-1:0][NumModules-1:0] geom_o,
    output const_t     [NumBanksCfg-1:0][   NumLayers-1:0][   NumGrid-1:0] rphi_o,
    output const_t     [NumBanksCfg-1:0][    NumPairs-1:0][   NumGrid-1:0] seedc_o,
    output const_t     [NumBanksCfg-1:0][   NumLayers-1:0][   NumGrid-1:0] rz_o,
    output fit_aux_t   [NumBanksCfg-1:0]                                   aux_o,
    output phi_t       [NumBanksCfg-1:0][    NbrWords-1:0]                 nbr_o,
    output disk_geom_t [NumBanksCfg-1:0][    NumDisks-1:0][NumModules-1:0] disk_geom_o,
    output phi_t       [NumBanksCfg-1:0][DiskNbrWords-1:0]                 disk_nbr_o,
    input  fitc_req_t                                                      fitc_req_i,
    output logic       [    FitRamW-1:0]                                   fitc_data_o,

    // counters
    input cnt_inc_t cnt_inc_i
);

  localparam int unsigned WordAddrW = ApbAddrW - 2;
  localparam int unsigned CountW = 32;
  localparam int unsigned CountIdxW = $clog2(NumCounters);
  localparam int unsigned InFlightW = 3;  // STATUS[10:8]
  localparam int unsigned FitSlots = FitRamW / 32;  // table words per RAM word
  localparam int unsigned FitSlotW = $clog2(FitSlots);
  localparam int unsigned FitRowW = TblAddrW - FitSlotW + 1;  // RAM word of any TBL_ADDR
  localparam int unsigned FitcAddrW = $bits(fitc_addr_t);
  localparam int unsigned RecipW = 18;  // table 15 reciprocal seeds, bits 17:0
  localparam int unsigned RecipAddrW = $clog2(NumRecip);
  localparam int unsigned DiskIdxW = $clog2(NumDisks);

  localparam logic [WordAddrW-1:0] CountBase = RegCount0[ApbAddrW-1:2];
  localparam logic [WordAddrW-1:0] DiskZBase = RegDiskZ0[ApbAddrW-1:2];

  typedef logic [TblAddrW-1:0] tbl_addr_t;
  typedef logic [FitSlotW-1:0] fit_slot_t;
  typedef logic [FitRowW-1:0] fit_row_t;

  // ==========================================================================
  // APB DECODE
  // ==========================================================================
  logic                 setup;
  logic                 access;
  logic                 write_access;
  logic                 strobe_ok;
  logic [WordAddrW-1:0] word_addr;
  logic [WordAddrW-1:0] count_offset;
  logic [CountIdxW-1:0] count_idx;
  logic [WordAddrW-1:0] disk_z_offset;
  logic [ DiskIdxW-1:0] disk_idx;
  logic                 sel_id;
  logic                 sel_ctrl;
  logic                 sel_status;
  logic                 sel_tbl_sel;
  logic                 sel_tbl_addr;
  logic                 sel_tbl_data;
  logic                 sel_link_en;
  logic                 sel_disk_z;
  logic                 sel_count;
  logic                 mapped;
  logic                 reg_write;  // write with every byte strobe set
  logic                 switch_write;

  // PREADY is the synchronized reset itself. A flop set after reset would be
  // one cycle late for an access in the first cycle out of reset.
  assign pready_o = rst_ni;

  assign setup = psel_i && !penable_i;
  assign access = psel_i && penable_i && pready_o;
  assign write_access = access && pwrite_i;
  assign strobe_ok = pstrb_i == 4'hf;
  assign word_addr = paddr_i[ApbAddrW-1:2];
  assign count_offset = word_addr - CountBase;
  assign count_idx = count_offset[CountIdxW-1:0];
  assign disk_z_offset = word_addr - DiskZBase;
  assign disk_idx = disk_z_offset[DiskIdxW-1:0];

  assign sel_id = word_addr == RegId[ApbAddrW-1:2];
  assign sel_ctrl = word_addr == RegCtrl[ApbAddrW-1:2];
  assign sel_status = word_addr == RegStatus[ApbAddrW-1:2];
  assign sel_tbl_sel = word_addr == RegTblSel[ApbAddrW-1:2];
  assign sel_tbl_addr = word_addr == RegTblAddr[ApbAddrW-1:2];
  assign sel_tbl_data = word_addr == RegTblData[ApbAddrW-1:2];
  assign sel_link_en = word_addr == RegLinkEn[ApbAddrW-1:2];
  assign sel_disk_z = word_addr >= DiskZBase && disk_z_offset < WordAddrW'(NumDisks);
  assign sel_count = word_addr >= CountBase && count_offset < WordAddrW'(NumCounters);

  assign mapped = sel_id || sel_ctrl || sel_status || sel_tbl_sel || sel_tbl_addr
               || sel_tbl_data || sel_link_en || sel_disk_z || sel_count;

  assign reg_write = write_access && strobe_ok;
  assign switch_write = reg_write && sel_ctrl && pwdata_i[1];

  // ==========================================================================
  // CONTROL REGISTERS
  // ==========================================================================
  logic      enable_q;
  logic      active_bank_q;
  table_e    tbl_table_q;
  logic      tbl_bank_q;
  tbl_addr_t tbl_addr_q;
  fit_row_t  fit_row_q;  // TBL_ADDR / 6
  fit_slot_t fit_slot_q;  // TBL_ADDR mod 6
  fit_row_t  addr_row;
  fit_slot_t addr_slot;

  // TBL_ADDR split into RAM word and slot, by a multiply that is exact for
  // every 11-bit address, so that the RAM address of a table 5 access is a flop.
  assign addr_row  = FitRowW'((22'(pwdata_i[TblAddrW-1:0]) * 22'd683) >> 12);
  assign addr_slot = FitSlotW'(pwdata_i[TblAddrW-1:0] - TblAddrW'(addr_row * FitSlots));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q      <= 1'b0;
      active_bank_q <= 1'b0;
      tbl_table_q   <= TblParam;
      tbl_bank_q    <= 1'b0;
      tbl_addr_q    <= '0;
      fit_row_q     <= '0;
      fit_slot_q    <= '0;
    end else begin
      if (reg_write && sel_ctrl) begin
        enable_q <= pwdata_i[0];
      end
      if (switch_write) begin
        active_bank_q <= !active_bank_q;
      end

      if (reg_write && sel_tbl_sel) begin
        tbl_table_q <= table_e'(pwdata_i[3:0]);
        tbl_bank_q  <= pwdata_i[8];
      end

      // Every TBL_DATA access moves on, refused ones included.
      if (access && sel_tbl_data) begin
        tbl_addr_q <= tbl_addr_q + 1'b1;
        if (tbl_addr_q == '1) begin
          fit_row_q  <= '0;
          fit_slot_q <= '0;
        end else if (fit_slot_q == FitSlotW'(FitSlots - 1)) begin
          fit_row_q  <= fit_row_q + 1'b1;
          fit_slot_q <= '0;
        end else begin
          fit_slot_q <= fit_slot_q + 1'b1;
        end
      end else if (reg_write && sel_tbl_addr) begin
        tbl_addr_q <= pwdata_i[TblAddrW-1:0];
        fit_row_q  <= addr_row;
        fit_slot_q <= addr_slot;
      end
    end
  end

  assign enable_o      = enable_q;
  assign active_bank_o = active_bank_q;

  // ==========================================================================
  // DISK LINK REGISTERS
  // ==========================================================================
  // LINK_EN and DISK_Z must not change under a framed event, so writes are
  // refused while the block is enabled or any event is in flight.
  logic                       disk_regs_locked;
  logic    [NumDiskLinks-1:0] link_en_q;
  disk_z_t [    NumDisks-1:0] disk_z_q;

  assign disk_regs_locked = enable_q || (in_flight_i != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_en_q <= '0;
      disk_z_q  <= '0;
    end else if (reg_write && !disk_regs_locked) begin
      if (sel_link_en) begin
        link_en_q <= pwdata_i[NumDiskLinks-1:0];
      end
      if (sel_disk_z) begin
        disk_z_q[disk_idx] <= pwdata_i[DiskZW-1:0];
      end
    end
  end

  assign link_en_o = link_en_q;
  assign disk_z_o  = disk_z_q;

  // ==========================================================================
  // TABLE ACCESS CHECKS
  // ==========================================================================
  tbl_addr_t tbl_size;
  logic      tbl_in_range;
  logic      tbl_fit;
  logic      tbl_recip;  // reciprocal seeds of table 15, in RAM
  logic      bank_locked;
  logic      tbl_write;

  always_comb begin
    unique case (tbl_table_q)
      TblParam: tbl_size = tbl_addr_t'(ParamWords);
      TblGeom:  tbl_size = tbl_addr_t'(GeomWords);
      TblRphi:  tbl_size = tbl_addr_t'(RphiWords);
      TblSeed:  tbl_size = tbl_addr_t'(SeedWords);
      TblRz:    tbl_size = tbl_addr_t'(RzWords);
      TblFit:   tbl_size = tbl_addr_t'(FitWords);
      TblAux:   tbl_size = tbl_addr_t'(AuxWords);
      TblNbr:   tbl_size = tbl_addr_t'(NbrWords);
      TblDiskGeom: tbl_size = tbl_addr_t'(DiskGeomWords);
      TblDiskNbr: tbl_size = tbl_addr_t'(DiskNbrWords);
      TblDiskRphi: tbl_size = tbl_addr_t'(DiskRphiWords);
      TblDiskRz: tbl_size = tbl_addr_t'(DiskRzWords);
      TblDiskRange: tbl_size = tbl_addr_t'(DiskRangeWords);
      TblFamily: tbl_size = tbl_addr_t'(FamilyWords);
      TblEgrid: tbl_size = tbl_addr_t'(EgridWords);
      TblDiskFit: tbl_size = tbl_addr_t'(DiskFitWords);
    endcase
  end

  assign tbl_in_range = tbl_addr_q < tbl_size;
  assign tbl_fit      = tbl_table_q == TblFit;
  assign tbl_recip    = tbl_table_q == TblDiskFit && tbl_addr_q >= tbl_addr_t'(DiskFitRecip0);
  assign bank_locked  = (enable_q && tbl_bank_q == active_bank_q) || bank_busy_i[tbl_bank_q];
  assign tbl_write    = reg_write && sel_tbl_data && tbl_in_range && !bank_locked;

  // ==========================================================================
  // FLOP TABLES
  // ==========================================================================
  logic [31:0] tbl_word;

  wac_config_tables u_tables (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .write_i    (tbl_write && !tbl_fit && !tbl_recip),
      .table_i    (tbl_table_q),
      .bank_i     (tbl_bank_q),
      .addr_i     (tbl_addr_q),
      .wdata_i    (pwdata_i),
      .rdata_o    (tbl_word),
      .params_o   (params_o),
      .geom_o     (geom_o),
      .rphi_o     (rphi_o),
      .seedc_o    (seedc_o),
      .rz_o       (rz_o),
      .aux_o      (aux_o),
      .nbr_o      (nbr_o),
      .disk_geom_o(disk_geom_o),
      .disk_nbr_o (disk_nbr_o)
  );

  // ==========================================================================
  // FIT-CONSTANT RAMS
  // ==========================================================================
  // A table 5 read starts in the setup phase, so that the RAM word is there
  // in the access phase without a wait state. The bank is checked in the
  // access phase, because it can become free in between. The fitter's read
  // wins the port, and it only reads a bank that stays locked for both phases.
  logic                                      fit_read;
  logic                                      fit_read_q;
  logic                                      fit_store;
  logic       [   FitSlots-2:0][       31:0] stage_q;
  logic       [    FitRamW-1:0]              store_data;
  logic                                      fitc_bank_q;
  logic       [NumBanksCfg-1:0][FitRamW-1:0] ram_rdata;
  logic       [NumBanksCfg-1:0]              fitc_read;
  logic       [NumBanksCfg-1:0]              ram_req;
  logic       [NumBanksCfg-1:0]              ram_we;
  fitc_addr_t [NumBanksCfg-1:0]              ram_addr;

  assign fit_read   = setup && !pwrite_i && sel_tbl_data && tbl_fit && tbl_in_range;
  assign fit_store  = tbl_write && tbl_fit && fit_slot_q == FitSlotW'(FitSlots - 1);
  assign store_data = {pwdata_i, stage_q};

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < FitSlots - 1; slot++) begin
      if (tbl_write && tbl_fit && fit_slot_q == FitSlotW'(slot)) begin
        stage_q[slot] <= pwdata_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fit_read_q  <= 1'b0;
      fitc_bank_q <= 1'b0;
    end else begin
      fit_read_q <= fit_read && !fitc_read[tbl_bank_q];
      if (fitc_req_i.valid) begin
        fitc_bank_q <= fitc_req_i.bank;
      end
    end
  end

  for (genvar bank = 0; bank < NumBanksCfg; bank++) begin : gen_fit_ram
    logic apb_bank;

    assign apb_bank = tbl_bank_q == 1'(bank);
    assign fitc_read[bank] = fitc_req_i.valid && fitc_req_i.bank == 1'(bank);
    assign ram_req[bank] = fitc_read[bank] || (apb_bank && (fit_read || fit_store));
    assign ram_we[bank] = apb_bank && fit_store && !fitc_read[bank];
    assign ram_addr[bank] = fitc_read[bank] ? fitc_req_i.addr : FitcAddrW'(fit_row_q);

    wac_ram_1rw #(
        .Depth(FitRamWords),
        .Width(FitRamW)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req[bank]),
        .we_i   (ram_we[bank]),
        .addr_i (ram_addr[bank]),
        .wdata_i(store_data),
        .rdata_o(ram_rdata[bank])
    );
  end

  assign fitc_data_o = ram_rdata[fitc_bank_q];

  // ==========================================================================
  // RECIPROCAL RAMS
  // ==========================================================================
  // Words 128 to 383 of table 15 take one RAM word each and follow the
  // table 5 rules. The APB is the only user of the port until the disk fit
  // reads them.
  logic                               recip_read;
  logic                               recip_read_q;
  logic                               recip_store;
  logic [ RecipAddrW-1:0]             recip_addr;
  logic [NumBanksCfg-1:0][RecipW-1:0] recip_rdata;

  assign recip_read  = setup && !pwrite_i && sel_tbl_data && tbl_recip && tbl_in_range;
  assign recip_store = tbl_write && tbl_recip;
  assign recip_addr  = RecipAddrW'(tbl_addr_q - tbl_addr_t'(DiskFitRecip0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recip_read_q <= 1'b0;
    end else begin
      recip_read_q <= recip_read;
    end
  end

  for (genvar bank = 0; bank < NumBanksCfg; bank++) begin : gen_recip_ram
    logic apb_bank;

    assign apb_bank = tbl_bank_q == 1'(bank);

    wac_ram_1rw #(
        .Depth(NumRecip),
        .Width(RecipW)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (apb_bank && (recip_read || recip_store)),
        .we_i   (apb_bank && recip_store),
        .addr_i (recip_addr),
        .wdata_i(pwdata_i[RecipW-1:0]),
        .rdata_o(recip_rdata[bank])
    );
  end

  // ==========================================================================
  // COUNTERS
  // ==========================================================================
  logic [NumCounters-1:0][CountW-1:0] count_q;

  for (genvar counter = 0; counter < NumCounters; counter++) begin : gen_counter
    logic            clear;
    logic [CountW:0] sum;

    assign clear = reg_write && sel_count && count_idx == CountIdxW'(counter);
    assign sum   = {1'b0, count_q[counter]} + (CountW + 1)'(cnt_inc_i[counter]);

    // a clear wins over the increment of the same cycle
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[counter] <= '0;
      end else if (clear) begin
        count_q[counter] <= '0;
      end else if (sum[CountW]) begin
        count_q[counter] <= '1;
      end else begin
        count_q[counter] <= sum[CountW-1:0];
      end
    end
  end

  // ==========================================================================
  // READ DATA AND RESPONSE
  // ==========================================================================
  logic [InFlightW-1:0] in_flight;
  logic                 switch_pending;
  logic [         31:0] fit_word;
  logic [         31:0] recip_word;
  logic [         31:0] rdata;
  logic                 error;

  assign in_flight      = (in_flight_i > 4'(MaxInFlight)) ? InFlightW'(MaxInFlight)
                                                          : in_flight_i[InFlightW-1:0];
  assign switch_pending = bank_busy_i[!active_bank_q];

  // A bank that turned busy between the phases reads zero, like any refused read.
  assign fit_word = (fit_read_q && !bank_locked) ? ram_rdata[tbl_bank_q][32*fit_slot_q+:32] : '0;
  assign recip_word = (recip_read_q && !bank_locked) ? 32'(recip_rdata[tbl_bank_q]) : '0;

  always_comb begin
    rdata = '0;
    if (sel_id) begin
      rdata = BlockId;
    end
    if (sel_ctrl) begin
      rdata[0] = enable_q;
    end
    if (sel_status) begin
      rdata[0]    = armed_i;
      rdata[1]    = active_bank_q;
      rdata[2]    = switch_pending;
      rdata[10:8] = in_flight;
    end
    if (sel_tbl_sel) begin
      rdata[3:0] = tbl_table_q;
      rdata[8]   = tbl_bank_q;
    end
    if (sel_tbl_addr) begin
      rdata[TblAddrW-1:0] = tbl_addr_q;
    end
    if (sel_tbl_data) begin
      if (tbl_fit) begin
        rdata = fit_word;
      end else if (tbl_recip) begin
        rdata = recip_word;
      end else if (tbl_in_range) begin
        rdata = tbl_word;
      end
    end
    if (sel_link_en) begin
      rdata[NumDiskLinks-1:0] = link_en_q;
    end
    if (sel_disk_z) begin
      rdata[DiskZW-1:0] = disk_z_q[disk_idx];
    end
    if (sel_count) begin
      rdata = count_q[count_idx];
    end
  end

  assign error = !mapped
              || (pwrite_i && !strobe_ok)
              || (sel_tbl_data && !tbl_in_range)
              || (sel_tbl_data && (pwrite_i || tbl_fit || tbl_recip) && bank_locked)
              || ((sel_link_en || sel_disk_z) && pwrite_i && disk_regs_locked);

  assign prdata_o = rdata;
  assign pslverr_o = access && error;

  // pprot_i and the byte offset of paddr_i are ignored
  logic unused_apb;
  assign unused_apb = ^{pprot_i, paddr_i[1:0]};

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  // The disable iff of the assertion macros samples rst_ni on the clock,
  // which Verilator reports as a synchronous use of an asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  // verilog_format: off
  `WAC_ASSERT_KNOWN(PreadyKnown, pready_o)
  `WAC_ASSERT_KNOWN(PslverrKnown, pslverr_o)
  `WAC_ASSERT_KNOWN(ControlKnown, {enable_o, active_bank_o})
  `WAC_ASSERT_KNOWN(FitcValidKnown, fitc_req_i.valid)
  `WAC_ASSERT(PenableNeedsPsel, penable_i |-> psel_i)
  `WAC_ASSERT(AccessAfterSetup, access |-> $past(setup || (psel_i && penable_i && !pready_o)))
  `WAC_ASSERT(InFlightRange, in_flight_i <= 4'(MaxInFlight))
  `WAC_ASSERT_NEVER(ActiveBankWrite, tbl_write && enable_q && tbl_bank_q == active_bank_q)
  `WAC_ASSERT_NEVER(BusyBankWrite, tbl_write && bank_busy_i[tbl_bank_q])
  `WAC_ASSERT_NEVER(ErrorWrites, tbl_write && pslverr_o)
  `WAC_ASSERT(TblAddrAdvance, access && sel_tbl_data |=> tbl_addr_q == $past(tbl_addr_q) + 1'b1)
  `WAC_ASSERT(FitSplit, TblAddrW'(fit_row_q * FitSlots) + TblAddrW'(fit_slot_q) == tbl_addr_q
                        && fit_slot_q < FitSlotW'(FitSlots))
  `WAC_ASSERT(BankSwitch, switch_write |=> active_bank_q != $past(active_bank_q))
  `WAC_ASSERT(FitcBankBusy, fitc_req_i.valid |-> bank_busy_i[fitc_req_i.bank])
  `WAC_ASSERT(FitcAddrRange, fitc_req_i.valid |-> fitc_req_i.addr < FitcAddrW'(FitRamWords))
  `WAC_ASSERT_NEVER(FitcMeetsStore, fit_store && fitc_read[tbl_bank_q])
  `WAC_ASSERT(FitcReadLocked, fit_read && fitc_read[tbl_bank_q] |=> bank_locked)
  `WAC_ASSERT(FitReadStarted, access && !pwrite_i && sel_tbl_data && tbl_fit && tbl_in_range
                              && !bank_locked |-> fit_read_q)
  `WAC_ASSERT_NEVER(DiskRegsLockedWrite, reg_write && (sel_link_en || sel_disk_z)
                                         && disk_regs_locked && !pslverr_o)
  `WAC_ASSERT(RecipReadStarted, access && !pwrite_i && sel_tbl_data && tbl_recip && tbl_in_range
                                && !bank_locked |-> recip_read_q)
  `WAC_ASSERT_KNOWN(LinkEnKnown, link_en_o)
  `WAC_COVER(TableWrite, tbl_write)
  `WAC_COVER(FitStore, fit_store)
  `WAC_COVER(FitRead, access && fit_read_q && !pslverr_o)
  `WAC_COVER(RecipRead, access && recip_read_q && !pslverr_o)
  `WAC_COVER(RefusedDiskRegWrite, write_access && (sel_link_en || sel_disk_z) && disk_regs_locked)
  `WAC_COVER(RefusedBusyWrite, write_access && sel_tbl_data && bank_busy_i[tbl_bank_q])
  `WAC_COVER(CounterSaturates, count_q[CntLost] == '1)
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */

endmodule
