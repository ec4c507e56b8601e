// Banked flop tables of the configuration unit, with their write decode and read port.
`include "wac_assert.svh"

module wac_config_tables
  import wac_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // table port, write checked by the register file
    input  logic                  write_i,
    input  table_e                table_i,
    input  logic                  bank_i,
    input  logic   [TblAddrW-1:0] addr_i,
    input  logic   [        31:0] wdata_i,
    output logic   [        31:0] rdata_o,  // word at addr_i of the previous cycle

    // tables
    output params_t  [NumBanksCfg-1:0]                                params_o,
    output geom_t    [NumBanksCfg-1:0][NumLayers-1:0][NumModules-1:0] geom_o,
    output const_t   [NumBanksCfg-1:0][NumLayers-1:0][   NumGrid-1:0] rphi_o,
    output const_t   [NumBanksCfg-1:0][ NumPairs-1:0][   NumGrid-1:0] seedc_o,
    output const_t   [NumBanksCfg-1:0][NumLayers-1:0][   NumGrid-1:0] rz_o,
    output fit_aux_t [NumBanksCfg-1:0]                                aux_o,
    output phi_t     [NumBanksCfg-1:0][ NbrWords-1:0]                 nbr_o,

    // disk tables read outside
    output disk_geom_t [NumBanksCfg-1:0][NumDisks-1:0][NumModules-1:0] disk_geom_o,
    output phi_t [NumBanksCfg-1:0][DiskNbrWords-1:0] disk_nbr_o
);

  localparam int unsigned GeomHalfW = $bits(geom_t) - 32;  // bits kept of the odd geometry word
  localparam int unsigned DiskGeomHalfW = $bits(disk_geom_t) - 32;
  localparam int unsigned NumEgridLayers = NumLayers - 1;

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
    if (word >= ParTol0 && word < ParMaxW0) return 32'h00ff_0fff;
    if (word >= ParMaxW0 && word < ParPtThresh0) return 32'h0000_0fff;
    if (word >= ParPtThresh0 && word < ParDiskTol0) return 32'h0003_ffff;
    if (word >= ParDiskTol0 && word < ParDiskMaxW0 + NumDisks) return 32'h0000_0fff;
    return '0;
  endfunction

  // ==========================================================================
  // WRITE DECODE
  // ==========================================================================
  // All tables are flops because every unit reads them in parallel. Word
  // enables come from a shift decoder so that no memory is inferred.
  logic [NumBanksCfg-1:0] bank_we;
  logic [ ParamWords-1:0] param_we;
  logic [  GeomWords-1:0] geom_we;
  logic [  RphiWords-1:0] rphi_we;
  logic [  SeedWords-1:0] seedc_we;
  logic [    RzWords-1:0] rz_we;
  logic [   AuxWords-1:0] aux_we;
  logic [   NbrWords-1:0] nbr_we;

  assign bank_we  = write_i ? NumBanksCfg'(1) << bank_i : '0;
  assign param_we = (table_i == TblParam) ? ParamWords'(1) << addr_i : '0;
  assign geom_we  = (table_i == TblGeom) ? GeomWords'(1) << addr_i : '0;
  assign rphi_we  = (table_i == TblRphi) ? RphiWords'(1) << addr_i : '0;
  assign seedc_we = (table_i == TblSeed) ? SeedWords'(1) << addr_i : '0;
  assign rz_we    = (table_i == TblRz) ? RzWords'(1) << addr_i : '0;
  assign aux_we   = (table_i == TblAux) ? AuxWords'(1) << addr_i : '0;
  assign nbr_we   = (table_i == TblNbr) ? NbrWords'(1) << addr_i : '0;

  // ==========================================================================
  // STORAGE
  // ==========================================================================
  logic     [NumBanksCfg-1:0][ParamWords-1:0][          31:0] param_q;
  geom_t    [NumBanksCfg-1:0][ NumLayers-1:0][NumModules-1:0] geom_q;
  const_t   [NumBanksCfg-1:0][ NumLayers-1:0][   NumGrid-1:0] rphi_q;
  const_t   [NumBanksCfg-1:0][  NumPairs-1:0][   NumGrid-1:0] seedc_q;
  const_t   [NumBanksCfg-1:0][ NumLayers-1:0][   NumGrid-1:0] rz_q;
  fit_aux_t [NumBanksCfg-1:0]                                 aux_q;
  phi_t     [NumBanksCfg-1:0][  NbrWords-1:0]                 nbr_q;

  for (genvar bank = 0; bank < NumBanksCfg; bank++) begin : gen_bank
    for (genvar word = 0; word < ParamWords; word++) begin : gen_param
      always_ff @(posedge clk_i) begin
        if (bank_we[bank] && param_we[word]) begin
          param_q[bank][word] <= wdata_i & param_mask(word);
        end
      end
    end

    for (genvar layer = 0; layer < NumLayers; layer++) begin : gen_layer
      for (genvar module_id = 0; module_id < NumModules; module_id++) begin : gen_geom
        localparam int unsigned Entry = layer * NumModules + module_id;

        always_ff @(posedge clk_i) begin
          if (bank_we[bank] && geom_we[2*Entry]) begin
            geom_q[bank][layer][module_id][31:0] <= wdata_i;
          end
          if (bank_we[bank] && geom_we[2*Entry+1]) begin
            geom_q[bank][layer][module_id][$bits(geom_t)-1:32] <= wdata_i[GeomHalfW-1:0];
          end
        end
      end

      for (genvar grid = 0; grid < NumGrid; grid++) begin : gen_grid
        always_ff @(posedge clk_i) begin
          if (bank_we[bank] && rphi_we[layer*NumGrid+grid]) begin
            rphi_q[bank][layer][grid] <= wdata_i[ConstW-1:0];
          end
          if (bank_we[bank] && rz_we[layer*NumGrid+grid]) begin
            rz_q[bank][layer][grid] <= wdata_i[ConstW-1:0];
          end
        end
      end

      always_ff @(posedge clk_i) begin
        if (bank_we[bank] && aux_we[AuxLever0+layer]) begin
          aux_q[bank].lever_rphi[layer] <= wdata_i[15:0];
          aux_q[bank].lever_rz[layer]   <= wdata_i[31:16];
        end
      end

      for (genvar region = 0; region < NumRegions; region++) begin : gen_weight
        localparam int unsigned Word = AuxWeight0 + region * NumLayers + layer;

        always_ff @(posedge clk_i) begin
          if (bank_we[bank] && aux_we[Word]) begin
            aux_q[bank].weight_rphi[region][layer] <= wdata_i[15:0];
            aux_q[bank].weight_rz[region][layer]   <= wdata_i[31:16];
          end
        end
      end
    end

    for (genvar pair = 0; pair < NumPairs; pair++) begin : gen_pair
      for (genvar grid = 0; grid < NumGrid; grid++) begin : gen_seedc
        always_ff @(posedge clk_i) begin
          if (bank_we[bank] && seedc_we[pair*NumGrid+grid]) begin
            seedc_q[bank][pair][grid] <= wdata_i[ConstW-1:0];
          end
        end
      end
    end

    for (genvar grid = 0; grid < NumGrid; grid++) begin : gen_aux_grid
      always_ff @(posedge clk_i) begin
        if (bank_we[bank] && aux_we[AuxRho0+grid]) begin
          aux_q[bank].rho[grid] <= wdata_i[FitW-1:0];
        end
        if (bank_we[bank] && aux_we[AuxCot0+grid]) begin
          aux_q[bank].cot[grid] <= wdata_i[FitW-1:0];
        end
      end
    end

    for (genvar word = 0; word < NbrWords; word++) begin : gen_nbr
      always_ff @(posedge clk_i) begin
        if (bank_we[bank] && nbr_we[word]) begin
          nbr_q[bank][word] <= wdata_i[PhiW-1:0];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (bank_we[bank] && aux_we[AuxShift]) begin
        aux_q[bank].shift_rho  <= wdata_i[ShiftW-1:0];
        aux_q[bank].shift_phi0 <= wdata_i[8+:ShiftW];
        aux_q[bank].shift_cot  <= wdata_i[16+:ShiftW];
        aux_q[bank].shift_z0   <= wdata_i[24+:ShiftW];
      end
    end
  end

  // ==========================================================================
  // DISK TABLES
  // ==========================================================================
  // Table 15 keeps its weights here. Its reciprocal seeds are in RAM.
  logic [DiskGeomWords-1:0] disk_geom_we;
  logic [DiskNbrWords-1:0] disk_nbr_we;
  logic [DiskRphiWords-1:0] disk_rphi_we;
  logic [DiskRzWords-1:0] disk_rz_we;
  logic [DiskRangeWords-1:0] range_we;
  logic [FamilyWords-1:0] family_we;
  logic [EgridWords-1:0] egrid_we;
  logic [DiskFitWeightWords-1:0] weight_we;

  assign disk_geom_we = (table_i == TblDiskGeom) ? DiskGeomWords'(1) << addr_i : '0;
  assign disk_nbr_we  = (table_i == TblDiskNbr) ? DiskNbrWords'(1) << addr_i : '0;
  assign disk_rphi_we = (table_i == TblDiskRphi) ? DiskRphiWords'(1) << addr_i : '0;
  assign disk_rz_we   = (table_i == TblDiskRz) ? DiskRzWords'(1) << addr_i : '0;
  assign range_we     = (table_i == TblDiskRange) ? DiskRangeWords'(1) << addr_i : '0;
  assign family_we    = (table_i == TblFamily) ? FamilyWords'(1) << addr_i : '0;
  assign egrid_we     = (table_i == TblEgrid) ? EgridWords'(1) << addr_i : '0;
  assign weight_we    = (table_i == TblDiskFit) ? DiskFitWeightWords'(1) << addr_i : '0;

  disk_geom_t [NumBanksCfg-1:0][NumDisks-1:0][NumModules-1:0] disk_geom_q;
  phi_t [NumBanksCfg-1:0][DiskNbrWords-1:0] disk_nbr_q;
  const_t [NumBanksCfg-1:0][NumBounds-1:0][NumGrid-1:0] disk_rphi_q;
  const_t [NumBanksCfg-1:0][NumBounds-1:0][NumGrid-1:0] disk_rz_q;
  logic [NumBanksCfg-1:0][NumDisks-1:0][NumGrid-1:0][RSegW-1:0] range_lo_q;
  logic [NumBanksCfg-1:0][NumDisks-1:0][NumGrid-1:0][RSegW-1:0] range_hi_q;
  z_t [NumBanksCfg-1:0][NumFamilySlots-1:0][NumGrid-1:0] family_q;
  const_t [NumBanksCfg-1:0][NumEgridLayers-1:0][NumGrid-1:0] egrid_q;
  logic [NumBanksCfg-1:0][DiskFitWeightWords-1:0][31:0] weight_q;  // r-z in 31:16, r-phi in 15:0

  for (genvar bank = 0; bank < NumBanksCfg; bank++) begin : gen_disk_bank
    for (genvar disk = 0; disk < NumDisks; disk++) begin : gen_disk
      for (genvar module_id = 0; module_id < NumModules; module_id++) begin : gen_geom
        localparam int unsigned Entry = disk * NumModules + module_id;

        always_ff @(posedge clk_i) begin
          if (bank_we[bank] && disk_geom_we[2*Entry]) begin
            disk_geom_q[bank][disk][module_id][31:0] <= wdata_i;
          end
          if (bank_we[bank] && disk_geom_we[2*Entry+1]) begin
            disk_geom_q[bank][disk][module_id][$bits(disk_geom_t)-1:32] <=
                wdata_i[DiskGeomHalfW-1:0];
          end
        end
      end

      for (genvar grid = 0; grid < NumGrid; grid++) begin : gen_range
        always_ff @(posedge clk_i) begin
          if (bank_we[bank] && range_we[disk*NumGrid+grid]) begin
            range_lo_q[bank][disk][grid] <= wdata_i[RSegW-1:0];
            range_hi_q[bank][disk][grid] <= wdata_i[8+:RSegW];
          end
        end
      end
    end

    for (genvar word = 0; word < DiskNbrWords; word++) begin : gen_nbr
      always_ff @(posedge clk_i) begin
        if (bank_we[bank] && disk_nbr_we[word]) begin
          disk_nbr_q[bank][word] <= wdata_i[PhiW-1:0];
        end
      end
    end

    for (genvar bound = 0; bound < NumBounds; bound++) begin : gen_bound
      for (genvar grid = 0; grid < NumGrid; grid++) begin : gen_grid
        always_ff @(posedge clk_i) begin
          if (bank_we[bank] && disk_rphi_we[bound*NumGrid+grid]) begin
            disk_rphi_q[bank][bound][grid] <= wdata_i[ConstW-1:0];
          end
          if (bank_we[bank] && disk_rz_we[bound*NumGrid+grid]) begin
            disk_rz_q[bank][bound][grid] <= wdata_i[ConstW-1:0];
          end
        end
      end
    end

    for (genvar grid = 0; grid < NumGrid; grid++) begin : gen_grid
      for (genvar slot = 0; slot < NumFamilySlots; slot++) begin : gen_family
        always_ff @(posedge clk_i) begin
          if (bank_we[bank] && family_we[slot*NumGrid+grid]) begin
            family_q[bank][slot][grid] <= wdata_i[ZW-1:0];
          end
        end
      end

      for (genvar layer = 0; layer < NumEgridLayers; layer++) begin : gen_egrid
        always_ff @(posedge clk_i) begin
          if (bank_we[bank] && egrid_we[layer*NumGrid+grid]) begin
            egrid_q[bank][layer][grid] <= wdata_i[ConstW-1:0];
          end
        end
      end
    end

    for (genvar word = 0; word < DiskFitWeightWords; word++) begin : gen_weight
      always_ff @(posedge clk_i) begin
        if (bank_we[bank] && weight_we[word]) begin
          weight_q[bank][word] <= wdata_i;
        end
      end
    end
  end

  // ==========================================================================
  // READ PORT
  // ==========================================================================
  // The table word is read into a flop in every cycle. TBL_ADDR and TBL_SEL
  // settle at least one cycle before the next access phase, so the flop
  // always holds the addressed word when TBL_DATA is read.
  fit_aux_t                      aux_sel;
  logic     [AuxWords-1:0][31:0] aux_view;
  geom_t                         geom_entry;
  logic     [         2:0]       layer_sel;
  logic     [         1:0]       pair_sel;
  logic     [   GridW-1:0]       grid_sel;
  logic     [        31:0]       word;
  logic     [        31:0]       word_q;

  assign aux_sel    = aux_q[bank_i];
  assign geom_entry = geom_q[bank_i][addr_i[6:4]][addr_i[3:1]];
  assign layer_sel  = addr_i[7:5];
  assign pair_sel   = addr_i[6:5];
  assign grid_sel   = addr_i[GridW-1:0];

  disk_geom_t             disk_geom_entry;
  logic       [      1:0] slot_sel;
  logic       [RSegW-1:0] bound_sel;
  logic                   weight_kept;  // words 120 to 127 read zero

  assign disk_geom_entry = disk_geom_q[bank_i][addr_i[6:4]][addr_i[3:1]];
  assign slot_sel        = addr_i[6:5];
  assign bound_sel       = addr_i[GridW+:RSegW];
  assign weight_kept     = addr_i < TblAddrW'(DiskFitWeightWords);

  // auxiliary words as loaded, zero where no field is kept
  always_comb begin
    aux_view = '0;
    for (int unsigned grid = 0; grid < NumGrid; grid++) begin
      aux_view[AuxRho0+grid][FitW-1:0] = aux_sel.rho[grid];
      aux_view[AuxCot0+grid][FitW-1:0] = aux_sel.cot[grid];
    end
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      aux_view[AuxLever0+layer] = {aux_sel.lever_rz[layer], aux_sel.lever_rphi[layer]};
      for (int unsigned region = 0; region < NumRegions; region++) begin
        aux_view[AuxWeight0+region*NumLayers+layer] = {
          aux_sel.weight_rz[region][layer], aux_sel.weight_rphi[region][layer]
        };
      end
    end
    aux_view[AuxShift][ShiftW-1:0] = aux_sel.shift_rho;
    aux_view[AuxShift][8+:ShiftW]  = aux_sel.shift_phi0;
    aux_view[AuxShift][16+:ShiftW] = aux_sel.shift_cot;
    aux_view[AuxShift][24+:ShiftW] = aux_sel.shift_z0;
  end

  always_comb begin
    word = '0;
    unique case (table_i)
      TblParam: word = param_q[bank_i][addr_i[5:0]];
      TblGeom: begin
        if (addr_i[0]) begin
          word = 32'(geom_entry[$bits(geom_t)-1:32]);
        end else begin
          word = geom_entry[31:0];
        end
      end
      TblRphi: word = 32'(unsigned'(rphi_q[bank_i][layer_sel][grid_sel]));
      TblSeed: word = 32'(unsigned'(seedc_q[bank_i][pair_sel][grid_sel]));
      TblRz: word = 32'(unsigned'(rz_q[bank_i][layer_sel][grid_sel]));
      TblAux: word = aux_view[addr_i[6:0]];
      TblNbr: word = 32'(nbr_q[bank_i][addr_i[6:0]]);
      TblDiskGeom: begin
        if (addr_i[0]) begin
          word = 32'(disk_geom_entry[$bits(disk_geom_t)-1:32]);
        end else begin
          word = disk_geom_entry[31:0];
        end
      end
      TblDiskNbr: word = 32'(disk_nbr_q[bank_i][addr_i[6:0]]);
      TblDiskRphi: word = 32'(unsigned'(disk_rphi_q[bank_i][bound_sel][grid_sel]));
      TblDiskRz: word = 32'(unsigned'(disk_rz_q[bank_i][bound_sel][grid_sel]));
      TblDiskRange: begin
        word[RSegW-1:0] = range_lo_q[bank_i][layer_sel][grid_sel];
        word[8+:RSegW]  = range_hi_q[bank_i][layer_sel][grid_sel];
      end
      TblFamily: word = 32'(unsigned'(family_q[bank_i][slot_sel][grid_sel]));
      TblEgrid: word = 32'(unsigned'(egrid_q[bank_i][layer_sel][grid_sel]));
      TblDiskFit: word = weight_kept ? weight_q[bank_i][addr_i[6:0]] : '0;
      default: word = '0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    word_q <= word;
  end

  assign rdata_o = word_q;

  // ==========================================================================
  // PARAMETER DECODE
  // ==========================================================================
  for (genvar bank = 0; bank < NumBanksCfg; bank++) begin : gen_params
    logic [ParamWords-1:0][31:0] param;
    logic [           6:0]       win_raw;

    assign param   = param_q[bank];
    assign win_raw = param[ParWin][6:0];

    always_comb begin
      params_o[bank].pair_enable = param[ParPairEnable][NumPairs-1:0];
      for (int unsigned pair = 0; pair < NumPairs; pair++) begin
        params_o[bank].seed_win[pair] = param[ParSeedWin0+pair][15:0];
      end

      // W_IN above the specified maximum acts as the maximum
      params_o[bank].win_in        = (win_raw > 7'(WinMax)) ? 7'(WinMax) : win_raw;

      params_o[bank].nhit_high     = param[ParHitThresh][2:0];
      params_o[bank].nhit_low      = param[ParHitThresh][6:4];
      params_o[bank].pt_half_width = param[ParHitThresh][12:8];
      params_o[bank].n_shared      = param[ParShared][2:0];
      params_o[bank].z0_min        = param[ParZ0Min][ZW-1:0];
      params_o[bank].z0_max        = param[ParZ0Max][ZW-1:0];
      params_o[bank].sector_width  = param[ParSector][PhiW-1:0];
      params_o[bank].home_lo       = param[ParHomeLo][PhiW-1:0];
      params_o[bank].home_hi       = param[ParHomeHi][PhiW-1:0];
      for (int unsigned layer = 0; layer < NumLayers; layer++) begin
        params_o[bank].tol[layer]       = param[ParTol0+layer][TolW-1:0];
        params_o[bank].ztol[layer]      = param[ParTol0+layer][16+:ZTolW];
        params_o[bank].max_width[layer] = param[ParMaxW0+layer][TolW-1:0];
      end
      for (int unsigned disk = 0; disk < NumDisks; disk++) begin
        params_o[bank].disk_tol[disk]       = param[ParDiskTol0+disk][TolW-1:0];
        params_o[bank].disk_max_width[disk] = param[ParDiskMaxW0+disk][TolW-1:0];
      end
      for (int unsigned side = 0; side < 2; side++) begin
        for (int unsigned level = 0; level < 4; level++) begin
          params_o[bank].pt_limit[side][level] = param[ParPtThresh0+4*side+level][17:0];
        end
      end
    end
  end

  assign geom_o  = geom_q;
  assign rphi_o  = rphi_q;
  assign seedc_o = seedc_q;
  assign rz_o    = rz_q;
  assign aux_o   = aux_q;
  assign nbr_o   = nbr_q;

  assign disk_geom_o = disk_geom_q;
  assign disk_nbr_o  = disk_nbr_q;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  // verilog_format: off
  `WAC_ASSERT_KNOWN(WriteKnown, write_i)
  `WAC_ASSERT_KNOWN(WriteAddrKnown, write_i ? {table_i, bank_i, addr_i} : '0)
  // verilog_format: on

endmodule
