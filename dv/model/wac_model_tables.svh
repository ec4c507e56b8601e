// ============================================================================
// TABLES OF ONE BANK
// ============================================================================
class wac_tables;
  bit [31:0] param[ParamWords];
  bit [31:0] geom[GeomWords];
  bit [31:0] rphi[RphiWords];
  bit [31:0] seed[SeedWords];
  bit [31:0] rz[RzWords];
  bit [31:0] fit[FitWords];
  bit [31:0] aux[AuxWords];
  bit [31:0] nbr[NbrWords];
  bit [31:0] disk_geom[DiskGeomWords];
  bit [31:0] disk_nbr[DiskNbrWords];

  // Words past a table's size are refused by the block, so they are ignored
  // here as well. The words are those written from address 0 on. A half
  // entry of table 5 is stored only when all six of its words were written.
  function void load(int table_id, bit [31:0] words[$]);
    for (int i = 0; i < words.size(); i++) begin
      case (table_id)
        int'(TblParam): if (i < ParamWords) param[i] = words[i];
        int'(TblGeom):  if (i < GeomWords) geom[i] = words[i];
        int'(TblRphi):  if (i < RphiWords) rphi[i] = words[i];
        int'(TblSeed):  if (i < SeedWords) seed[i] = words[i];
        int'(TblRz):    if (i < RzWords) rz[i] = words[i];
        int'(TblFit):   if (i < FitWords && (i / 6 + 1) * 6 <= words.size()) fit[i] = words[i];
        int'(TblAux):  if (i < AuxWords) aux[i] = words[i];
        int'(TblNbr):   if (i < NbrWords) nbr[i] = words[i];
        int'(TblDiskGeom): if (i < DiskGeomWords) disk_geom[i] = words[i];
        int'(TblDiskNbr):  if (i < DiskNbrWords) disk_nbr[i] = words[i];
        default:  ;
      endcase
    end
  endfunction

  // PARAMETERS
  function bit pair_enabled(int pair);
    return param[ParPairEnable][pair];
  endfunction

  function int seed_window(int pair);
    return int'(param[int'(ParSeedWin0)+pair][15:0]);
  endfunction

  function int window_cycles();
    return min_int(int'(param[ParWin][6:0]), int'(WinMax));
  endfunction

  function int hits_high();
    return int'(param[ParHitThresh][2:0]);
  endfunction

  function int hits_low();
    return int'(param[ParHitThresh][6:4]);
  endfunction

  function int high_pt_half_width();
    return int'(param[ParHitThresh][12:8]);
  endfunction

  function int hits_needed(int grid);
    int half = high_pt_half_width();
    return (16 - half <= grid && grid <= 15 + half) ? hits_high() : hits_low();
  endfunction

  function int sector_width();
    return int'(param[ParSector][15:0]);
  endfunction

  function int home_lo();
    return int'(param[ParHomeLo][15:0]);
  endfunction

  function int home_hi();
    return int'(param[ParHomeHi][15:0]);
  endfunction

  function int tolerance(int layer);
    return int'(param[int'(ParTol0)+layer][TolW-1:0]);
  endfunction

  function int z_tolerance(int layer);
    return int'(param[int'(ParTol0)+layer][16+:ZTolW]);
  endfunction

  function int max_width(int layer);
    return int'(param[int'(ParMaxW0)+layer][TolW-1:0]);
  endfunction

  function int n_shared();
    return int'(param[ParShared][2:0]);
  endfunction

  function int z0_min();
    return int'(signed'(param[ParZ0Min][ZW-1:0]));
  endfunction

  function int z0_max();
    return int'(signed'(param[ParZ0Max][ZW-1:0]));
  endfunction

  // side 0 for rho < 0, level 0 to 3
  function int pt_limit(int side, int level);
    return int'(param[int'(ParPtThresh0)+4*side+level][17:0]);
  endfunction

  // GEOMETRY
  function int phi_origin(int layer, int module_id);
    return int'(geom[2*(NumModules*layer+module_id)][15:0]);
  endfunction

  function int pitch(int layer, int module_id);
    return int'(geom[2*(NumModules*layer+module_id)][31:16]);
  endfunction

  function int row_offset(int layer, int module_id);
    return int'(geom[2*(NumModules*layer+module_id)+1][7:0]);
  endfunction

  function int z_origin(int layer, int module_id);
    return int'(signed'(geom[2*(NumModules*layer+module_id)+1][19:8]));
  endfunction

  function int seg_len(int layer, int module_id);
    return int'(geom[2*(NumModules*layer+module_id)+1][27:20]);
  endfunction

  // side 0 is the left neighbor
  function int neighbor_origin(int side, int layer, int module_id);
    return int'(nbr[NumLayers*NumModules*side+NumModules*layer+module_id][15:0]);
  endfunction

  // DISK GEOMETRY
  // One entry serves both ends of a disk.
  function int disk_phi_origin(int disk, int module_id);
    return int'(disk_geom[2*(NumModules*disk+module_id)][15:0]);
  endfunction

  function int disk_pitch(int disk, int module_id);
    return int'(disk_geom[2*(NumModules*disk+module_id)][31:16]);
  endfunction

  function int disk_row_offset(int disk, int module_id);
    return int'(disk_geom[2*(NumModules*disk+module_id)+1][7:0]);
  endfunction

  function int disk_b_origin(int disk, int module_id);
    return int'(disk_geom[2*(NumModules*disk+module_id)+1][13:8]);
  endfunction

  function int disk_neighbor_origin(int side, int disk, int module_id);
    return int'(disk_nbr[NumDisks*NumModules*side+NumModules*disk+module_id][15:0]);
  endfunction

  function int disk_tolerance(int disk);
    return int'(param[int'(ParDiskTol0)+disk][TolW-1:0]);
  endfunction

  function int disk_max_width(int disk);
    return int'(param[int'(ParDiskMaxW0)+disk][TolW-1:0]);
  endfunction

  // LANE AND SEED CONSTANTS
  function int rphi_const(int layer, int grid);
    return int'(signed'(rphi[NumGrid*layer+grid][15:0]));
  endfunction

  function int seed_const(int pair, int grid);
    return int'(signed'(seed[NumGrid*pair+grid][15:0]));
  endfunction

  function int rz_const(int layer, int grid);
    return int'(signed'(rz[NumGrid*layer+grid][15:0]));
  endfunction

  // FIT CONSTANTS
  // kind 0 to 3 are the phi0, rho, z0 and cot(theta) coefficients
  function int fit_coef(int kind, int entry, int layer);
    bit [31:0] word = fit[FitEntryWords*entry+3*kind+layer/2];
    return (layer % 2 == 0) ? int'(signed'(word[15:0])) : int'(signed'(word[31:16]));
  endfunction

  // RAM word addr holds table words 6 addr to 6 addr + 5, word j in bits 32 j + 31 to 32 j
  function bit [FitRamW-1:0] fit_ram_word(int addr);
    bit [FitRamW-1:0] data;
    for (int j = 0; j < 6; j++) data[32*j+:32] = fit[6*addr+j];
    return data;
  endfunction

  // FIT AUXILIARY
  function int rho_grid(int grid);
    return int'(signed'(aux[int'(AuxRho0)+grid][FitW-1:0]));
  endfunction

  function int cot_grid(int grid);
    return int'(signed'(aux[int'(AuxCot0)+grid][FitW-1:0]));
  endfunction

  function int lever_rphi(int layer);
    return int'(signed'(aux[int'(AuxLever0)+layer][15:0]));
  endfunction

  function int lever_rz(int layer);
    return int'(signed'(aux[int'(AuxLever0)+layer][31:16]));
  endfunction

  function int weight_rphi(int region, int layer);
    return int'(signed'(aux[int'(AuxWeight0)+NumLayers*region+layer][15:0]));
  endfunction

  function int weight_rz(int region, int layer);
    return int'(signed'(aux[int'(AuxWeight0)+NumLayers*region+layer][31:16]));
  endfunction

  function int shift_rho();
    return int'(aux[AuxShift][4:0]);
  endfunction

  function int shift_phi0();
    return int'(aux[AuxShift][12:8]);
  endfunction

  function int shift_cot();
    return int'(aux[AuxShift][20:16]);
  endfunction

  function int shift_z0();
    return int'(aux[AuxShift][28:24]);
  endfunction
endclass
