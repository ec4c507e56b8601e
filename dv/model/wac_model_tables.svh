// ============================================================================
// TABLES OF ONE BANK
// ============================================================================
class wac_tables;
  bit [31:0] param[ParamWords];
  bit [31:0] geom[GeomWords];
  bit [31:0] rphi[RphiWords];
  bit [31:0] seed[SeedWords];
  bit [31:0] rz[RzWords];

  // Words past a table's size are refused by the block, so they are ignored
  // here as well. Tables not built yet are accepted and not kept.
  function void load(int table_id, bit [31:0] words[$]);
    for (int i = 0; i < words.size(); i++) begin
      case (table_id)
        int'(TblParam): if (i < ParamWords) param[i] = words[i];
        int'(TblGeom):  if (i < GeomWords) geom[i] = words[i];
        int'(TblRphi):  if (i < RphiWords) rphi[i] = words[i];
        int'(TblSeed):  if (i < SeedWords) seed[i] = words[i];
        int'(TblRz):    if (i < RzWords) rz[i] = words[i];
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

  function int max_width(int layer);
    return int'(param[int'(ParMaxW0)+layer][TolW-1:0]);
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

  // LANE AND SEED CONSTANTS
  function int rphi_const(int layer, int grid);
    return int'(signed'(rphi[NumGrid*layer+grid][15:0]));
  endfunction

  function int seed_const(int pair, int grid);
    return int'(signed'(seed[NumGrid*pair+grid][15:0]));
  endfunction
endclass
