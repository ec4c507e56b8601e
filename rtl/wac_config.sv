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

    // tables
    output params_t [NumBanksCfg-1:0]                                params_o,
    output geom_t   [NumBanksCfg-1:0][NumLayers-1:0][NumModules-1:0] geom_o,
    output const_t  [NumBanksCfg-1:0][NumLayers-1:0][   NumGrid-1:0] rphi_o,
    output const_t  [NumBanksCfg-1:0][ NumPairs-1:0][   NumGrid-1:0] seedc_o,

    // counters
    input cnt_inc_t cnt_inc_i
);

  localparam int unsigned WordAddrW = ApbAddrW - 2;
  localparam int unsigned TblAddrW = 10;
  localparam int unsigned CountW = 32;
  localparam int unsigned CountIdxW = $clog2(NumCounters);
  localparam int unsigned GeomHalfW = $bits(geom_t) - 32;  // bits kept of the odd geometry word
  localparam int unsigned InFlightW = 3;  // STATUS[10:8]

  localparam logic [WordAddrW-1:0] CountBase = RegCount0[ApbAddrW-1:2];

  typedef logic [TblAddrW-1:0] tbl_addr_t;

  // Field bits of each parameter word. Other bits are never stored, so they
  // read back as zero.
  function automatic logic [31:0] param_mask(int unsigned word);
    if (word == ParPairEnable) return 32'h0000_0007;
    if (word >= ParSeedWin0 && word < ParSeedWin0 + NumPairs) return 32'h0000_ffff;
    if (word == ParWin) return 32'h0000_007f;
    if (word == ParHitThresh) return 32'h0000_1f77;
    if (word == ParShared) return 32'h0000_0007;
    if (word == ParZ0Min || word == ParZ0Max) return 32'h0000_0fff;
    if (word >= ParSector && word <= ParHomeHi) return 32'h0000_ffff;
    if (word >= ParTol0 && word < ParPtThresh0) return 32'h0000_0fff;
    return 32'h0003_ffff;
  endfunction

  // ==========================================================================
  // APB DECODE
  // ==========================================================================
  logic                 access;
  logic                 write_access;
  logic                 strobe_ok;
  logic [WordAddrW-1:0] word_addr;
  logic [WordAddrW-1:0] count_offset;
  logic [CountIdxW-1:0] count_idx;
  logic                 sel_id;
  logic                 sel_ctrl;
  logic                 sel_status;
  logic                 sel_tbl_sel;
  logic                 sel_tbl_addr;
  logic                 sel_tbl_data;
  logic                 sel_count;
  logic                 mapped;
  logic                 reg_write;  // write with every byte strobe set
  logic                 switch_write;

  // PREADY is the synchronized reset itself. A flop set after reset would be
  // one cycle late for an access in the first cycle out of reset.
  assign pready_o = rst_ni;

  assign access = psel_i && penable_i && pready_o;
  assign write_access = access && pwrite_i;
  assign strobe_ok = pstrb_i == 4'hf;
  assign word_addr = paddr_i[ApbAddrW-1:2];
  assign count_offset = word_addr - CountBase;
  assign count_idx = count_offset[CountIdxW-1:0];

  assign sel_id = word_addr == RegId[ApbAddrW-1:2];
  assign sel_ctrl = word_addr == RegCtrl[ApbAddrW-1:2];
  assign sel_status = word_addr == RegStatus[ApbAddrW-1:2];
  assign sel_tbl_sel = word_addr == RegTblSel[ApbAddrW-1:2];
  assign sel_tbl_addr = word_addr == RegTblAddr[ApbAddrW-1:2];
  assign sel_tbl_data = word_addr == RegTblData[ApbAddrW-1:2];
  assign sel_count = word_addr >= CountBase && count_offset < WordAddrW'(NumCounters);

  assign mapped = sel_id || sel_ctrl || sel_status || sel_tbl_sel || sel_tbl_addr
               || sel_tbl_data || sel_count;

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q      <= 1'b0;
      active_bank_q <= 1'b0;
      tbl_table_q   <= TblParam;
      tbl_bank_q    <= 1'b0;
      tbl_addr_q    <= '0;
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
      end else if (reg_write && sel_tbl_addr) begin
        tbl_addr_q <= pwdata_i[TblAddrW-1:0];
      end
    end
  end

  assign enable_o      = enable_q;
  assign active_bank_o = active_bank_q;

  // ==========================================================================
  // TABLE ACCESS CHECKS
  // ==========================================================================
  tbl_addr_t tbl_size;
  logic      tbl_in_range;
  logic      bank_locked;
  logic      tbl_write;

  always_comb begin
    unique case (tbl_table_q)
      TblParam: tbl_size = tbl_addr_t'(ParamWords);
      TblGeom:  tbl_size = tbl_addr_t'(GeomWords);
      TblRphi:  tbl_size = tbl_addr_t'(RphiWords);
      TblSeed:  tbl_size = tbl_addr_t'(SeedWords);
      default:  tbl_size = '0;
    endcase
  end

  assign tbl_in_range = tbl_addr_q < tbl_size;
  assign bank_locked  = (enable_q && tbl_bank_q == active_bank_q) || bank_busy_i[tbl_bank_q];
  assign tbl_write    = reg_write && sel_tbl_data && tbl_in_range && !bank_locked;

  // ==========================================================================
  // TABLE STORAGE
  // ==========================================================================
  // All tables are flops because every unit reads them in parallel. Word
  // enables come from a shift decoder so that no memory is inferred.
  logic [NumBanksCfg-1:0][ParamWords-1:0][31:0] param_q;
  geom_t [NumBanksCfg-1:0][NumLayers-1:0][NumModules-1:0] geom_q;
  const_t [NumBanksCfg-1:0][NumLayers-1:0][NumGrid-1:0]   rphi_q;
  const_t [NumBanksCfg-1:0][NumPairs-1:0][NumGrid-1:0]    seedc_q;

  logic [NumBanksCfg-1:0] bank_we;
  logic [ParamWords-1:0]  param_we;
  logic [GeomWords-1:0]   geom_we;
  logic [RphiWords-1:0]   rphi_we;
  logic [SeedWords-1:0]   seedc_we;

  assign bank_we  = tbl_write ? NumBanksCfg'(1) << tbl_bank_q : '0;
  assign param_we = (tbl_table_q == TblParam) ? ParamWords'(1) << tbl_addr_q : '0;
  assign geom_we  = (tbl_table_q == TblGeom) ? GeomWords'(1) << tbl_addr_q : '0;
  assign rphi_we  = (tbl_table_q == TblRphi) ? RphiWords'(1) << tbl_addr_q : '0;
  assign seedc_we = (tbl_table_q == TblSeed) ? SeedWords'(1) << tbl_addr_q : '0;

  for (genvar bank = 0; bank < NumBanksCfg; bank++) begin : gen_bank
    for (genvar word = 0; word < ParamWords; word++) begin : gen_param
      always_ff @(posedge clk_i) begin
        if (bank_we[bank] && param_we[word]) begin
          param_q[bank][word] <= pwdata_i & param_mask(word);
        end
      end
    end

    for (genvar layer = 0; layer < NumLayers; layer++) begin : gen_layer
      for (genvar module_id = 0; module_id < NumModules; module_id++) begin : gen_geom
        localparam int unsigned Entry = layer * NumModules + module_id;

        always_ff @(posedge clk_i) begin
          if (bank_we[bank] && geom_we[2*Entry]) begin
            geom_q[bank][layer][module_id][31:0] <= pwdata_i;
          end
          if (bank_we[bank] && geom_we[2*Entry+1]) begin
            geom_q[bank][layer][module_id][$bits(geom_t)-1:32] <= pwdata_i[GeomHalfW-1:0];
          end
        end
      end

      for (genvar grid = 0; grid < NumGrid; grid++) begin : gen_rphi
        always_ff @(posedge clk_i) begin
          if (bank_we[bank] && rphi_we[layer*NumGrid+grid]) begin
            rphi_q[bank][layer][grid] <= pwdata_i[ConstW-1:0];
          end
        end
      end
    end

    for (genvar pair = 0; pair < NumPairs; pair++) begin : gen_pair
      for (genvar grid = 0; grid < NumGrid; grid++) begin : gen_seedc
        always_ff @(posedge clk_i) begin
          if (bank_we[bank] && seedc_we[pair*NumGrid+grid]) begin
            seedc_q[bank][pair][grid] <= pwdata_i[ConstW-1:0];
          end
        end
      end
    end
  end

  // ==========================================================================
  // TABLE READ
  // ==========================================================================
  // The table word is read into a flop in every cycle. TBL_ADDR and TBL_SEL
  // settle at least one cycle before the next access phase, so the flop
  // always holds the addressed word when TBL_DATA is read.
  logic  [     31:0] tbl_word;
  logic  [     31:0] tbl_word_q;
  logic  [      2:0] geom_layer;
  logic  [      2:0] geom_module;
  geom_t             geom_entry;
  logic  [      2:0] rphi_layer;
  logic  [      1:0] seedc_pair;
  logic  [GridW-1:0] grid;

  assign geom_layer  = tbl_addr_q[6:4];
  assign geom_module = tbl_addr_q[3:1];
  assign geom_entry  = geom_q[tbl_bank_q][geom_layer][geom_module];
  assign rphi_layer  = tbl_addr_q[7:5];
  assign seedc_pair  = tbl_addr_q[6:5];
  assign grid        = tbl_addr_q[GridW-1:0];

  always_comb begin
    tbl_word = '0;
    if (tbl_in_range) begin
      unique case (tbl_table_q)
        TblParam: tbl_word = param_q[tbl_bank_q][tbl_addr_q[4:0]];
        TblGeom: begin
          if (tbl_addr_q[0]) begin
            tbl_word = 32'(geom_entry[$bits(geom_t)-1:32]);
          end else begin
            tbl_word = geom_entry[31:0];
          end
        end
        TblRphi:  tbl_word = 32'(unsigned'(rphi_q[tbl_bank_q][rphi_layer][grid]));
        TblSeed:  tbl_word = 32'(unsigned'(seedc_q[tbl_bank_q][seedc_pair][grid]));
        default:  tbl_word = '0;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    tbl_word_q <= tbl_word;
  end

  // ==========================================================================
  // PARAMETER DECODE
  // ==========================================================================
  for (genvar bank = 0; bank < NumBanksCfg; bank++) begin : gen_params
    logic [ParamWords-1:0][31:0] word;
    logic [           6:0]       win_raw;

    assign word    = param_q[bank];
    assign win_raw = word[ParWin][6:0];

    always_comb begin
      params_o[bank].pair_enable = word[ParPairEnable][NumPairs-1:0];
      for (int unsigned pair = 0; pair < NumPairs; pair++) begin
        params_o[bank].seed_win[pair] = word[ParSeedWin0+pair][15:0];
      end

      // W_IN above the specified maximum acts as the maximum
      params_o[bank].win_in        = (win_raw > 7'(WinMax)) ? 7'(WinMax) : win_raw;

      params_o[bank].nhit_high     = word[ParHitThresh][2:0];
      params_o[bank].nhit_low      = word[ParHitThresh][6:4];
      params_o[bank].pt_half_width = word[ParHitThresh][12:8];
      params_o[bank].n_shared      = word[ParShared][2:0];
      params_o[bank].z0_min        = word[ParZ0Min][ZW-1:0];
      params_o[bank].z0_max        = word[ParZ0Max][ZW-1:0];
      params_o[bank].sector_width  = word[ParSector][PhiW-1:0];
      params_o[bank].home_lo       = word[ParHomeLo][PhiW-1:0];
      params_o[bank].home_hi       = word[ParHomeHi][PhiW-1:0];
      for (int unsigned layer = 0; layer < NumLayers; layer++) begin
        params_o[bank].tol[layer]       = word[ParTol0+layer][TolW-1:0];
        params_o[bank].max_width[layer] = word[ParMaxW0+layer][TolW-1:0];
      end
    end
  end

  assign geom_o  = geom_q;
  assign rphi_o  = rphi_q;
  assign seedc_o = seedc_q;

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
  logic [         31:0] rdata;
  logic                 error;

  assign in_flight      = (in_flight_i > 4'(MaxInFlight)) ? InFlightW'(MaxInFlight)
                                                          : in_flight_i[InFlightW-1:0];
  assign switch_pending = bank_busy_i[!active_bank_q];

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
      rdata = tbl_word_q;
    end
    if (sel_count) begin
      rdata = count_q[count_idx];
    end
  end

  assign error = !mapped
              || (pwrite_i && !strobe_ok)
              || (sel_tbl_data && !tbl_in_range)
              || (sel_tbl_data && pwrite_i && bank_locked);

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
  `WAC_ASSERT(PenableNeedsPsel, penable_i |-> psel_i)
  `WAC_ASSERT(InFlightRange, in_flight_i <= 4'(MaxInFlight))
  `WAC_ASSERT_NEVER(ActiveBankWrite, tbl_write && enable_q && tbl_bank_q == active_bank_q)
  `WAC_ASSERT_NEVER(BusyBankWrite, tbl_write && bank_busy_i[tbl_bank_q])
  `WAC_ASSERT_NEVER(ErrorWrites, tbl_write && pslverr_o)
  `WAC_ASSERT(TblAddrAdvance, access && sel_tbl_data |=> tbl_addr_q == $past(tbl_addr_q) + 1'b1)
  `WAC_ASSERT(BankSwitch, switch_write |=> active_bank_q != $past(active_bank_q))
  `WAC_COVER(TableWrite, tbl_write)
  `WAC_COVER(RefusedBusyWrite, write_access && sel_tbl_data && bank_busy_i[tbl_bank_q])
  `WAC_COVER(CounterSaturates, count_q[CntLost] == '1)
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */

endmodule
