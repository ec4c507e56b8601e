package tb_fit_pkg;
  import wac_pkg::*;
  import wac_model_pkg::*;

  // Tables of both banks, track stimulus and the conversions to the fitter's ports
  class fit_env;
    int unsigned rng_state;
    wac_tables tables[NumBanksCfg];

    function new(int unsigned seed_value);
      rng_state = seed_value | 1;
      for (int i = 0; i < 8; i++) void'(rand32());
      foreach (tables[bank]) tables[bank] = new();
    endfunction

    // ========================================================================
    // RANDOM NUMBERS
    // ========================================================================
    // A private xorshift generator keeps the tests identical across simulators.
    function int unsigned rand32();
      rng_state = rng_state ^ (rng_state << 13);
      rng_state = rng_state ^ (rng_state >> 17);
      rng_state = rng_state ^ (rng_state << 5);
      return rng_state;
    endfunction

    function int rand_range(int low, int high);
      return low + int'(rand32() % unsigned'(high - low + 1));
    endfunction

    // the low end, the high end or a value in between
    function int at_limits(int low, int high);
      case (rand32() % 3)
        0:       return low;
        1:       return high;
        default: return rand_range(low, high);
      endcase
    endfunction

    // ========================================================================
    // TABLES
    // ========================================================================
    function bit load_file(int bank, int table_id, string path);
      bit [31:0] words[$];
      int fd = $fopen(path, "r");
      if (fd == 0) return 1'b0;
      while (!$feof(
          fd
      )) begin
        bit [31:0] word;
        if ($fscanf(fd, "%h\n", word) == 1) words.push_back(word);
      end
      $fclose(fd);
      tables[bank].load(table_id, words);
      return words.size() > 0;
    endfunction

    // the images of tools/wac_tables.py
    function bit load_reference(int bank, string dir);
      return load_file(bank, TblRphi, {dir, "/rphi.hex"}) &&
          load_file(bank, TblRz, {dir, "/rz.hex"}) && load_file(bank, TblFit, {dir, "/fit.hex"}) &&
          load_file(bank, TblAux, {dir, "/aux.hex"});
    endfunction

    // Full-range constants and shifts from 0 to 31, so that every clamp is reached
    function void load_random(int bank);
      bit [31:0] words[$];
      for (int i = 0; i < RphiWords; i++) words.push_back(rand32());
      tables[bank].load(TblRphi, words);
      words.delete();
      for (int i = 0; i < RzWords; i++) words.push_back(rand32());
      tables[bank].load(TblRz, words);
      words.delete();
      for (int i = 0; i < FitWords; i++) words.push_back(rand32());
      tables[bank].load(TblFit, words);
      words.delete();
      for (int i = 0; i < AuxWords; i++) words.push_back(rand32());
      words[AuxShift] = {
        3'd0,
        5'(rand_range(0, 31)),
        3'd0,
        5'(rand_range(0, 31)),
        3'd0,
        5'(rand_range(0, 31)),
        3'd0,
        5'(rand_range(0, 31))
      };
      if (rand32() % 2 == 0) words[AuxShift] = {3'd0, 5'd0, 3'd0, 5'd31, 3'd0, 5'd0, 3'd0, 5'd31};
      tables[bank].load(TblAux, words);
    endfunction

    function void lane_ports(output const_t [NumBanksCfg-1:0][NumLayers-1:0][NumGrid-1:0] rphi,
                             output const_t [NumBanksCfg-1:0][NumLayers-1:0][NumGrid-1:0] rz);
      for (int bank = 0; bank < NumBanksCfg; bank++) begin
        for (int layer = 0; layer < NumLayers; layer++) begin
          for (int grid = 0; grid < NumGrid; grid++) begin
            rphi[bank][layer][grid] = const_t'(tables[bank].rphi_const(layer, grid));
            rz[bank][layer][grid]   = const_t'(tables[bank].rz_const(layer, grid));
          end
        end
      end
    endfunction

    function fit_aux_t aux_of(int bank);
      fit_aux_t  value;
      wac_tables t = tables[bank];
      for (int grid = 0; grid < NumGrid; grid++) begin
        value.rho[grid] = fit_t'(t.rho_grid(grid));
        value.cot[grid] = fit_t'(t.cot_grid(grid));
      end
      for (int layer = 0; layer < NumLayers; layer++) begin
        value.lever_rphi[layer] = 16'(t.lever_rphi(layer));
        value.lever_rz[layer]   = 16'(t.lever_rz(layer));
        for (int region = 0; region < NumRegions; region++) begin
          value.weight_rphi[region][layer] = 16'(t.weight_rphi(region, layer));
          value.weight_rz[region][layer]   = 16'(t.weight_rz(region, layer));
        end
      end
      value.shift_rho  = ShiftW'(t.shift_rho());
      value.shift_phi0 = ShiftW'(t.shift_phi0());
      value.shift_cot  = ShiftW'(t.shift_cot());
      value.shift_z0   = ShiftW'(t.shift_z0());
      return value;
    endfunction

    // ========================================================================
    // TRACKS
    // ========================================================================
    // A track as the fitter sees it. phi0_est, z0_max + z0_min and every
    // z_lo + z_hi are set through the pairs behind them.
    function wac_track make_track(int bank, bit [NumLayers-1:0] mask, bit limits, int spread);
      wac_track track = new();
      int phi0_est;
      int z0_sum;
      track.mask = mask;
      track.lane = rand_range(0, NumGrid - 1);
      track.cot_lane = rand_range(0, NumGrid - 1);
      phi0_est = limits ? at_limits(-32768, 98303) : rand_range(0, 65535);
      z0_sum = limits ? at_limits(-4096, 4094) : rand_range(-300, 300);
      track.mx = phi0_est;
      track.mn = phi0_est;
      track.z0_max = z0_sum >>> 1;
      track.z0_min = z0_sum - track.z0_max;
      for (int layer = 0; layer < NumLayers; layer++) begin
        int z_sum;
        if (limits) begin
          track.centre[layer] = at_limits(0, 65535);
          z_sum = at_limits(-4096, 4095);
        end else begin
          track.centre[layer] = (phi0_est + tables[bank].rphi_const(layer, track.lane) +
                                 rand_range(-spread, spread)) & 16'hffff;
          z_sum = 2 * tables[bank].rz_const(layer, track.cot_lane) + z0_sum +
              rand_range(-spread, spread);
          z_sum = int'(signed'(13'(z_sum)));
        end
        track.z_lo[layer] = z_sum >>> 1;
        track.z_hi[layer] = z_sum - track.z_lo[layer];
      end
      return track;
    endfunction

    function bit [NumLayers-1:0] random_mask(int min_layers, int max_layers);
      bit [NumLayers-1:0] mask;
      do
      mask = NumLayers'(rand32());
      while (count_ones(
          mask
      ) < min_layers || count_ones(
          mask
      ) > max_layers);
      return mask;
    endfunction

    // Layers outside the mask carry junk, which the fitter must not use.
    function kept_t payload_of(wac_track track);
      kept_t value;
      for (int bit_index = 0; bit_index < $bits(kept_t); bit_index += 32)
      value[bit_index+:32] = rand32();
      value.mask     = track.mask;
      value.lane     = grid_t'(track.lane);
      value.phi0_est = phi0_t'(track.phi0_est());
      value.cot_lane = grid_t'(track.cot_lane);
      value.z0_sum   = (Z0W + 1)'(track.z0_sum());
      for (int layer = 0; layer < NumLayers; layer++) begin
        if (!track.mask[layer]) continue;
        value.centre[layer] = phi_t'(track.centre[layer]);
        value.z_sum[layer]  = 13'(track.z_sum(layer));
      end
      return value;
    endfunction
  endclass

endpackage
