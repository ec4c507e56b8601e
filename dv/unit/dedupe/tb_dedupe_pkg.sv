package tb_dedupe_pkg;
  import wac_pkg::*;
  import wac_model_pkg::*;

  // Candidates after r-z, the tables of both banks and the expected kept lists
  class dedupe_env;
    int unsigned rng_state;
    wac_tables   tables     [NumBanksCfg];
    int          next_track;

    function new(int unsigned seed_value);
      rng_state = seed_value | 1;
      for (int i = 0; i < 8; i++) void'(rand32());
      foreach (tables[bank]) begin
        tables[bank] = new();
        foreach (tables[bank].param[i]) tables[bank].param[i] = rand32();
      end
      set_shared(0, 3);
      set_shared(1, 3);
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

    // z_hi = z_lo + seg_len, 12-bit signed and wrapping
    function int wrap12(int value);
      return int'(signed'(12'(value)));
    endfunction

    // ========================================================================
    // TABLES
    // ========================================================================
    function void set_shared(int bank, int n_shared);
      tables[bank].param[ParShared] = {rand32() & 32'hffff_fff8, 3'(n_shared)};
    endfunction

    function params_t params_of(int bank);
      params_t   value;
      wac_tables t = tables[bank];
      value.pair_enable = t.param[ParPairEnable][2:0];
      for (int pair = 0; pair < NumPairs; pair++) value.seed_win[pair] = 16'(t.seed_window(pair));
      value.win_in        = t.param[ParWin][6:0];
      value.nhit_high     = t.param[ParHitThresh][2:0];
      value.nhit_low      = t.param[ParHitThresh][6:4];
      value.pt_half_width = t.param[ParHitThresh][12:8];
      value.n_shared      = t.param[ParShared][2:0];
      value.z0_min        = t.param[ParZ0Min][ZW-1:0];
      value.z0_max        = t.param[ParZ0Max][ZW-1:0];
      value.sector_width  = t.param[ParSector][15:0];
      value.home_lo       = t.param[ParHomeLo][15:0];
      value.home_hi       = t.param[ParHomeHi][15:0];
      for (int layer = 0; layer < NumLayers; layer++) begin
        value.tol[layer]       = TolW'(t.tolerance(layer));
        value.ztol[layer]      = ZTolW'(t.z_tolerance(layer));
        value.max_width[layer] = TolW'(t.max_width(layer));
      end
      for (int side = 0; side < 2; side++)
      for (int level = 0; level < 4; level++)
      value.pt_limit[side][level] = 18'(t.pt_limit(side, level));
      return value;
    endfunction

    // ========================================================================
    // TRACKS
    // ========================================================================
    // Track k takes address 7 k + 3 layer mod 80, so that no two of 80
    // tracks share a hit unless a test copies one on purpose.
    function wac_track make_track(bit [NumLayers-1:0] mask, int width);
      wac_track track = new();
      track.pair = rand_range(0, 2);
      track.mask = mask;
      track.rphi_mask = mask;
      for (int layer = 0; layer < NumLayers; layer++) begin
        track.addr[layer]   = (7 * next_track + 3 * layer) % RunMax;
        track.centre[layer] = rand_range(0, 65535);
        track.z_lo[layer]   = rand_range(-2048, 2047);
        track.z_hi[layer]   = wrap12(track.z_lo[layer] + rand_range(0, 255));
      end
      track.lane = rand_range(0, NumGrid - 1);
      track.mx = rand_range(-32768, 98303 - width);
      track.mn = track.mx + width;
      track.cot_lane = rand_range(0, NumGrid - 1);
      track.z0_max = rand_range(-2048, 2047);
      track.z0_min = rand_range(track.z0_max, 2047);
      next_track++;
      return track;
    endfunction

    // a new track that shares exactly the layers of same with base
    function wac_track sharing(wac_track base, bit [NumLayers-1:0] mask, bit [NumLayers-1:0] same,
                               int width);
      wac_track track = make_track(mask, width);
      for (int layer = 0; layer < NumLayers; layer++) begin
        if (same[layer]) track.addr[layer] = base.addr[layer];
        else if (track.addr[layer] == base.addr[layer])
          track.addr[layer] = (base.addr[layer] + 1) % RunMax;
      end
      return track;
    endfunction

    function rz_cand_t to_rz(wac_track track, int seq, int buffer, int bank, src_e owner = SrcHome,
                             bit [1:0] copied = 2'b00);
      rz_cand_t value;
      for (int bit_index = 0; bit_index < $bits(rz_cand_t); bit_index += 32)
      value[bit_index+:32] = rand32();
      value.seq    = seq_t'(seq);
      value.buffer = buf_t'(buffer);
      value.bank   = 1'(bank);
      value.pair   = pair_e'(track.pair);
      value.owner  = owner;
      value.copied = copied;
      value.mask   = track.mask;
      for (int layer = 0; layer < NumLayers; layer++) begin
        value.addr[layer]         = hit_addr_t'(track.addr[layer]);
        value.point[layer].centre = phi_t'(track.centre[layer]);
        value.point[layer].z_lo   = z_t'(track.z_lo[layer]);
        value.point[layer].z_hi   = z_t'(track.z_hi[layer]);
      end
      value.lane     = grid_t'(track.lane);
      value.phi0_max = phi0_t'(track.mx);
      value.phi0_min = phi0_t'(track.mn);
      value.cot_lane = grid_t'(track.cot_lane);
      value.z0_max   = z0_t'(track.z0_max);
      value.z0_min   = z0_t'(track.z0_min);
      return value;
    endfunction

    // fields the fitter reads, layers outside the mask left zero
    function kept_t payload_of(wac_track track);
      kept_t value = '0;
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

    // bits of the payload that the fitter uses
    function kept_t payload_mask(bit [NumLayers-1:0] mask);
      kept_t value = '1;
      for (int layer = 0; layer < NumLayers; layer++) begin
        if (mask[layer]) continue;
        value.centre[layer] = '0;
        value.z_sum[layer]  = '0;
      end
      return value;
    endfunction
  endclass

endpackage
