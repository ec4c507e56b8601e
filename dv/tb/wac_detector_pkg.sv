// Barrel, disk and neighbor-sector models that turn helices into link words.
package wac_detector_pkg;
  import wac_pkg::*;

  // ==========================================================================
  // REFERENCE GEOMETRY
  // ==========================================================================
  localparam real Pi = 3.141592653589793;
  localparam real FieldT = 2.0;
  localparam real SectorRad = 2.0 * Pi / 16.0;
  localparam real PhiScale = 65536.0;
  localparam int HomeLo = 19900;
  localparam int HomeHi = 45636;
  localparam int PhiCentre = 32768;
  localparam int Strips = 1024;
  localparam real ChargeShare  = 0.2;      // crossing this close to a strip edge also fires the next strip
  localparam int ZOriginMm = -1024;
  localparam int SegLenMm = 32;
  localparam int NumZSegs = 64;
  localparam real BeamXMm = 0.20;
  localparam real BeamYMm = 0.10;
  localparam real BeamSigmaXy = 0.015;
  localparam real BeamSigmaZ = 50.0;
  localparam real Z0MaxMm = 150.0;
  localparam real PtThreshold = 3.0;
  localparam real RhoMax = 0.3 * FieldT / (2.0 * PtThreshold);  // per metre
  localparam real GridSpacing = 2.0 * RhoMax / 31.0;
  localparam real RRefMm = 625.0;
  localparam int TolExtra = 8;
  localparam real CotMax = 1.2;
  localparam int MinSector = -2;  // sectors with tables in the model
  localparam int MaxSector = 2;
  localparam int NumModelSectors = MaxSector - MinSector + 1;
  localparam real DiskROriginMm = 224.0;  // r_0, inner edge of r segment 0
  localparam real DiskRSegMm = 32.0;
  localparam real DiskMidMm = 672.0;  // radius of the beam-spot correction in the disk origins
  localparam int NumDiskSectors = 3;  // sectors -1 to +1 send disk words to this block
  localparam int NumDiskRSegKeys = 32;  // r segment field of a disk strip key

  typedef bit [LinkW-1:0] word_queue_t[$];

  function automatic real radius_mm(int layer);
    case (layer)
      0: return 250.0;
      1: return 370.0;
      2: return 500.0;
      3: return 650.0;
      4: return 820.0;
      default: return 1000.0;
    endcase
  endfunction

  function automatic int modules_of(int layer);
    case (layer)
      0: return 2;
      1: return 3;
      2: return 4;
      3: return 5;
      4: return 6;
      default: return 8;
    endcase
  endfunction

  function automatic real disk_z_mm(int disk);
    case (disk)
      0: return 1100.0;
      1: return 1340.0;
      2: return 1650.0;
      3: return 2100.0;
      default: return 2700.0;
    endcase
  endfunction

  // overlap margin of the sending sector, phi units, as the geometry note gives it
  function automatic int disk_overlap_margin(int disk);
    case (disk)
      0: return 2098;
      1: return 1606;
      2: return 2820;
      3: return 3895;
      default: return 4738;
    endcase
  endfunction

  function automatic real disk_pitch_rad();
    return SectorRad / real'(NumModules) / real'(Strips);
  endfunction

  function automatic int round_half_up(real x);
    return $rtoi($floor(x + 0.5));
  endfunction

  function automatic int floor_div(int a, int b);
    return (a >= 0) ? a / b : -((-a + b - 1) / b);
  endfunction

  function automatic real pitch_rad(int layer);
    return SectorRad / real'(modules_of(layer)) / real'(Strips);
  endfunction

  // ==========================================================================
  // EXACT CROSSING
  // ==========================================================================
  // Circle from (x0, y0) with direction phi0 and signed rho = 1 / (2 R), in
  // mm and per metre. Returns the global phi and the transverse arc length.
  function automatic void crossing(input real r_mm, input real x0, input real y0, input real phi0,
                                   input real rho, output real phi, output real arc_mm);
    real radius, cx, cy, distance, along, across, ux, uy, best_turn;
    radius    = 500.0 / rho;
    cx        = x0 - radius * $sin(phi0);
    cy        = y0 + radius * $cos(phi0);
    distance  = $hypot(cx, cy);
    along     = (r_mm * r_mm - radius * radius + distance * distance) / (2.0 * distance);
    across    = r_mm * r_mm - along * along;
    across    = (across > 0.0) ? $sqrt(across) : 0.0;
    ux        = cx / distance;
    uy        = cy / distance;
    best_turn = 1.0e300;
    phi       = 0.0;
    for (int side = 0; side < 2; side++) begin
      real sign, px, py, start_x, start_y, end_x, end_y, turn;
      sign    = (side == 0) ? 1.0 : -1.0;
      px      = along * ux - sign * across * uy;
      py      = along * uy + sign * across * ux;
      start_x = x0 - cx;
      start_y = y0 - cy;
      end_x   = px - cx;
      end_y   = py - cy;
      turn    = $atan2(start_x * end_y - start_y * end_x, start_x * end_x + start_y * end_y);
      if (radius < 0.0) turn = -turn;
      if (turn < 0.0) turn = turn + 2.0 * Pi;
      if (turn < best_turn) begin
        best_turn = turn;
        phi       = $atan2(py, px);
      end
    end
    arc_mm = best_turn * ((radius < 0.0) ? -radius : radius);
  endfunction

  // Crossing with the plane z = z_plane of the helix that starts at (x0, y0,
  // z0). Returns 0 when the helix moves away from the plane or curls back
  // before it. The point is returned as global phi and radius.
  function automatic bit plane_crossing(input real z_plane, input real x0, input real y0,
                                        input real phi0, input real rho, input real z0,
                                        input real cot_theta, output real phi, output real r_mm);
    real arc, radius, turn, cx, cy, x, y;
    phi  = 0.0;
    r_mm = 0.0;
    if (cot_theta == 0.0) return 0;
    arc = (z_plane - z0) / cot_theta;
    if (arc <= 0.0) return 0;
    radius = 500.0 / rho;
    turn   = arc / radius;
    if (turn > Pi || turn < -Pi) return 0;
    cx   = x0 - radius * $sin(phi0);
    cy   = y0 + radius * $cos(phi0);
    x    = cx + radius * $sin(phi0 + turn);
    y    = cy - radius * $cos(phi0 + turn);
    phi  = $atan2(y, x);
    r_mm = $hypot(x, y);
    return 1;
  endfunction

  // ==========================================================================
  // EVENT CONTENTS
  // ==========================================================================
  // The linter does not follow members used through a handle and reports them
  // as unused. The classes share the package file.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off DECLFILENAME */
  class wac_truth;
    real pt_gev;
    int charge;
    real phi0_rad;  // home-sector frame, from the sector centre
    real z0_mm;
    real cot_theta;
    int sector_of_hit[NumLayers];
    bit [LinkW-1:0] word_of_hit[NumLayers];
    bit has_hit[NumLayers];
    real x0_mm;  // production point
    real y0_mm;
    real phi_units[NumLayers];  // exact crossing, home-sector phi units
    real z_mm[NumLayers];
    longint strip_key[NumLayers][2];  // fired strip of each row, -1 when none
    bit has_disk_hit[NumDisks][NumEnds];  // by disk and end, end 1 at negative z
    int sector_of_disk_hit[NumDisks][NumEnds];
    int rseg_of_disk_hit[NumDisks][NumEnds];
    real disk_phi_units[NumDisks][NumEnds];
    real disk_r_mm[NumDisks][NumEnds];
    bit [LinkW-1:0] word_of_disk_hit[NumDisks][NumEnds];
    longint disk_strip_key[NumDisks][NumEnds][2];
  endclass

  class wac_cluster;
    int             sector;
    int             layer;
    int             module_id;
    int             row;
    int             strip;
    int             width;  // strips minus one
    int             zseg;  // r segment on a disk
    bit             disk;  // layer holds the disk number
    bit             end_minus;
    int             lead;  // edge conversion of the sending sector
    bit [LinkW-1:0] home_word;
    int             home_pos;  // position in its sector's home share
  endclass

  class wac_gen_event;
    bit [TagW-1:0] tag;
    bit [LinkW-1:0] words[NumLinks][$];
    bit [LinkW-1:0] left_words[NumLinks][$];
    bit [LinkW-1:0] right_words[NumLinks][$];
    wac_truth truth[$];
    int fired[longint];  // strip key to cluster index
    wac_cluster raw[$];  // placed by add_cluster
    wac_cluster clusters[$];
    int disk_fired[longint];  // disk strip key to index in disk_clusters
    wac_cluster disk_raw[$];  // placed by add_disk_cluster
    wac_cluster disk_clusters[$];
  endclass
  /* verilator lint_on DECLFILENAME */

  // ==========================================================================
  // DETECTOR
  // ==========================================================================
  class wac_detector;
    int num_tracks;
    real pt_min_gev;
    real pt_max_gev;
    real noise_per_layer;  // mean noise clusters per layer and sector
    real ineff[NumLayers];
    bit both_charges;
    real phi0_margin_rad;  // phi0 range past each home-sector edge
    int nbr_list_max;  // above 8 only to overflow the chip's neighbor cap
    bit neighbor_noise;  // noise in the two neighbor sectors as well

    // disks, off unless a test turns them on
    bit disks;
    int num_forward_tracks;  // tracks steep enough for the disks, on top of num_tracks
    real cot_disk_min;  // |cot(theta)| range of those tracks
    real cot_disk_max;
    real noise_per_disk;  // mean noise clusters per disk, end and sector
    real disk_ineff[NumDisks];
    int disk_nbr_list_max;  // above 8 only to overflow the chip's disk neighbor cap

    int origin[NumModelSectors][NumLayers][NumModules];
    int pitch[NumLayers];  // 8 fraction bits
    int row_offset[NumLayers];
    int tol[NumLayers];
    int margin[NumLayers];
    int disk_origin[NumDiskSectors][NumDisks][NumModules];
    int disk_pitch;  // 8 fraction bits
    int disk_row_offset;
    int disk_margin[NumDisks];

    longint unsigned state;

    function new(int unsigned seed);
      num_tracks      = 4;
      pt_min_gev      = PtThreshold;
      pt_max_gev      = 20.0;
      noise_per_layer = 2.0;
      foreach (ineff[layer]) ineff[layer] = 0.0;
      both_charges    = 1;
      phi0_margin_rad = $asin(RhoMax);
      nbr_list_max    = MaxNbr;
      neighbor_noise  = 1;
      disks           = 0;
      num_forward_tracks = 0;
      cot_disk_min    = 1.0;
      cot_disk_max    = 3.4;
      noise_per_disk  = 2.0;
      foreach (disk_ineff[disk]) disk_ineff[disk] = 0.0;
      disk_nbr_list_max = MaxNbr;
      foreach (disk_margin[disk]) disk_margin[disk] = disk_overlap_margin(disk);
      state           = {32'h5741_7466, seed};
      build_geometry();
      build_disk_geometry();
    endfunction

    // TABLES
    function void build_geometry();
      for (int layer = 0; layer < NumLayers; layer++) begin
        real need, largest;
        pitch[layer] = round_half_up(pitch_rad(layer) * PhiScale * 256.0);
        row_offset[layer] = round_half_up(pitch_rad(layer) * PhiScale / 2.0);
        need = ((radius_mm(layer) > RRefMm) ? radius_mm(layer) - RRefMm :
                RRefMm - radius_mm(layer)) / 1000.0 * GridSpacing / 2.0 * PhiScale;
        tol[layer] = $rtoi($ceil(need)) + TolExtra;
        largest = 0.0;
        for (int anchor = 4; anchor < NumLayers; anchor++) begin
          real bend = $asin(
              radius_mm(anchor) / 1000.0 * RhoMax
          ) - $asin(
              radius_mm(layer) / 1000.0 * RhoMax
          );
          if (bend < 0.0) bend = -bend;
          if (bend > largest) largest = bend;
        end
        margin[layer] = $rtoi($ceil(largest * PhiScale)) + tol[layer];
        for (int sector = MinSector; sector <= MaxSector; sector++) begin
          for (int module_id = 0; module_id < NumModules; module_id++) begin
            origin[sector-MinSector][layer][module_id] = (module_id < modules_of(layer)) ?
                table_origin(sector, layer, module_id) : 0;
          end
        end
      end
    endfunction

    function int table_origin(int sector, int layer, int module_id);
      real width, local_lo, centre, shift;
      width    = SectorRad / real'(modules_of(layer));
      local_lo = -SectorRad / 2.0 + real'(module_id) * width;
      centre   = real'(sector) * SectorRad + local_lo + width / 2.0;
      shift    = $asin((BeamYMm * $cos(centre) - BeamXMm * $sin(centre)) / radius_mm(layer));
      return round_half_up(real'(PhiCentre) + (local_lo - shift) * PhiScale) & 32'hffff;
    endfunction

    // The origins of all disks are the same wedges as layer 5, corrected for
    // the beam spot at the mid radius.
    function void build_disk_geometry();
      disk_pitch = round_half_up(disk_pitch_rad() * PhiScale * 256.0);
      disk_row_offset = round_half_up(disk_pitch_rad() * PhiScale / 2.0);
      for (int sector = -1; sector <= 1; sector++) begin
        for (int module_id = 0; module_id < NumModules; module_id++) begin
          real width, local_lo, centre, shift;
          width    = SectorRad / real'(NumModules);
          local_lo = -SectorRad / 2.0 + real'(module_id) * width;
          centre   = real'(sector) * SectorRad + local_lo + width / 2.0;
          shift    = $asin((BeamYMm * $cos(centre) - BeamXMm * $sin(centre)) / DiskMidMm);
          for (int disk = 0; disk < NumDisks; disk++)
            disk_origin[sector+1][disk][module_id] =
                round_half_up(real'(PhiCentre) + (local_lo - shift) * PhiScale) & 32'hffff;
        end
      end
    endfunction

    // Disk geometry table word (table 8) of one sector, in table word order.
    function bit [31:0] disk_geom_word(int sector, int index);
      int entry = index / 2;
      int disk = entry / NumModules;
      int module_id = entry % NumModules;
      if (disk >= NumDisks) return '0;
      if (index % 2 == 0) return {16'(disk_pitch), 16'(disk_origin[sector+1][disk][module_id])};
      return {18'h0, 6'(0), 8'(disk_row_offset)};
    endfunction

    // Leading edge of a disk cluster as the chip of its own sector converts it.
    function int disk_edge_lead(int sector, int disk, int module_id, int row, int strip);
      int base = (sector >= -1 && sector <= 1 && module_id < NumModules) ?
          disk_origin[sector+1][disk][module_id] : 0;
      return (base + (row != 0 ? disk_row_offset : 0) + ((strip * disk_pitch) >>> 8)) & 32'hffff;
    endfunction

    // Geometry table word of one sector, in table word order.
    function bit [31:0] geom_word(int sector, int index);
      int entry = index / 2;
      int layer = entry / NumModules;
      int module_id = entry % NumModules;
      if (layer >= NumLayers || module_id >= modules_of(layer)) return '0;
      if (index % 2 == 0)
        return {16'(pitch[layer]), 16'(origin[sector-MinSector][layer][module_id])};
      return {4'h0, 8'(SegLenMm), 12'(ZOriginMm), 8'(row_offset[layer])};
    endfunction

    // Leading edge of a cluster as the chip of its own sector converts it.
    function int edge_lead(int sector, int layer, int module_id, int row, int strip);
      int base = (sector >= MinSector && sector <= MaxSector && module_id < NumModules) ?
          origin[sector-MinSector][layer][module_id] : 0;
      return (base + (row != 0 ? row_offset[layer] : 0) + ((strip * pitch[layer]) >>> 8)) & 32'hffff;
    endfunction

    // RANDOM NUMBERS
    // splitmix64, so the stream depends on the seed alone and not on the simulator.
    function longint unsigned next64();
      longint unsigned z;
      state = state + 64'h9e37_79b9_7f4a_7c15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
      return z ^ (z >> 31);
    endfunction

    function real uniform();
      return real'(longint'(next64() >> 11)) / 9007199254740992.0;
    endfunction

    function int pick(int n);
      return int'(next64() % longint'(n));
    endfunction

    function real gauss();
      real magnitude = $sqrt(-2.0 * $ln(1.0 - uniform()));
      return magnitude * $cos(2.0 * Pi * uniform());
    endfunction

    function int poisson(real mean);
      real limit = $exp(-mean);
      real product = uniform();
      int  count = 0;
      while (product > limit) begin
        product = product * uniform();
        count++;
      end
      return count;
    endfunction

    // STRIP MAP
    function longint strip_key(int sector, int layer, int module_id, int row, int zseg, int strip);
      longint key = longint'(sector) + 64'sd4;
      key = key * 8 + longint'(layer);
      key = key * 8 + longint'(module_id);
      key = key * 2 + longint'(row);
      key = key * NumZSegs + longint'(zseg);
      return key * Strips + longint'(strip);
    endfunction

    function void fire(wac_gen_event ev, int sector, int layer, int module_id, int row, int zseg,
                       int strip);
      longint key = strip_key(sector, layer, module_id, row, zseg, strip);
      if (!ev.fired.exists(key)) ev.fired[key] = -1;
    endfunction

    // Fires the strips of one row and returns the key of the crossed strip.
    function longint fire_row(input wac_gen_event ev, input int layer, input real phi,
                              input int row, input int zseg, output int sector);
      real position, frac;
      int global_strip, per_sector, in_sector, module_id, strip;
      position     = (phi + SectorRad / 2.0) / pitch_rad(layer) - 0.5 * real'(row);
      global_strip = $rtoi($floor(position));
      frac         = position - real'(global_strip);
      per_sector   = modules_of(layer) * Strips;
      sector       = floor_div(global_strip, per_sector);
      in_sector    = global_strip - sector * per_sector;
      module_id    = in_sector / Strips;
      strip        = in_sector % Strips;
      fire(ev, sector, layer, module_id, row, zseg, strip);
      if (frac < ChargeShare && strip != 0)
        fire(ev, sector, layer, module_id, row, zseg, strip - 1);
      if (frac > 1.0 - ChargeShare && strip != Strips - 1)
        fire(ev, sector, layer, module_id, row, zseg, strip + 1);
      return strip_key(sector, layer, module_id, row, zseg, strip);
    endfunction

    // DISK STRIP MAP
    function longint disk_strip_key(int sector, int end_minus, int disk, int module_id, int row,
                                    int rseg, int strip);
      longint key = longint'(sector) + 64'sd4;
      key = key * 2 + longint'(end_minus);
      key = key * 8 + longint'(disk);
      key = key * 8 + longint'(module_id);
      key = key * 2 + longint'(row);
      key = key * NumDiskRSegKeys + longint'(rseg);
      return key * Strips + longint'(strip);
    endfunction

    function void fire_disk(wac_gen_event ev, int sector, int end_minus, int disk, int module_id,
                            int row, int rseg, int strip);
      longint key = disk_strip_key(sector, end_minus, disk, module_id, row, rseg, strip);
      if (!ev.disk_fired.exists(key)) ev.disk_fired[key] = -1;
    endfunction

    // The strips of a disk row are radial, so the strip follows phi alone, by
    // the barrel rule with the pitch of layer 5.
    function longint fire_disk_row(input wac_gen_event ev, input int end_minus, input int disk,
                                   input real phi, input int row, input int rseg,
                                   output int sector);
      real position, frac;
      int global_strip, per_sector, in_sector, module_id, strip;
      position     = (phi + SectorRad / 2.0) / disk_pitch_rad() - 0.5 * real'(row);
      global_strip = $rtoi($floor(position));
      frac         = position - real'(global_strip);
      per_sector   = NumModules * Strips;
      sector       = floor_div(global_strip, per_sector);
      in_sector    = global_strip - sector * per_sector;
      module_id    = in_sector / Strips;
      strip        = in_sector % Strips;
      fire_disk(ev, sector, end_minus, disk, module_id, row, rseg, strip);
      if (frac < ChargeShare && strip != 0)
        fire_disk(ev, sector, end_minus, disk, module_id, row, rseg, strip - 1);
      if (frac > 1.0 - ChargeShare && strip != Strips - 1)
        fire_disk(ev, sector, end_minus, disk, module_id, row, rseg, strip + 1);
      return disk_strip_key(sector, end_minus, disk, module_id, row, rseg, strip);
    endfunction

    // Both ends of every disk, with the exact crossing of the disk plane.
    function void add_disk_hits(wac_gen_event ev, wac_truth truth, real rho);
      for (int disk = 0; disk < NumDisks; disk++) begin
        for (int end_minus = 0; end_minus < NumEnds; end_minus++) begin
          real phi, r_mm, z_plane;
          int rseg;
          truth.has_disk_hit[disk][end_minus]       = 0;
          truth.sector_of_disk_hit[disk][end_minus] = 0;
          truth.rseg_of_disk_hit[disk][end_minus]   = -1;
          truth.word_of_disk_hit[disk][end_minus]   = '0;
          truth.disk_strip_key[disk][end_minus][0]  = -1;
          truth.disk_strip_key[disk][end_minus][1]  = -1;
          truth.disk_phi_units[disk][end_minus]     = 0.0;
          truth.disk_r_mm[disk][end_minus]          = 0.0;
          z_plane = (end_minus != 0) ? -disk_z_mm(disk) : disk_z_mm(disk);
          if (!plane_crossing(z_plane, truth.x0_mm, truth.y0_mm, truth.phi0_rad, rho, truth.z0_mm,
                              truth.cot_theta, phi, r_mm))
            continue;
          truth.disk_phi_units[disk][end_minus] = real'(PhiCentre) + phi * PhiScale;
          truth.disk_r_mm[disk][end_minus] = r_mm;
          rseg = $rtoi($floor((r_mm - DiskROriginMm) / DiskRSegMm));
          if (rseg < 0 || rseg >= NumRSeg || uniform() < disk_ineff[disk]) continue;
          truth.has_disk_hit[disk][end_minus] = 1;
          truth.rseg_of_disk_hit[disk][end_minus] = rseg;
          for (int row = 0; row < 2; row++) begin
            int sector;
            truth.disk_strip_key[disk][end_minus][row] =
                fire_disk_row(ev, end_minus, disk, phi, row, rseg, sector);
            if (row == 0) truth.sector_of_disk_hit[disk][end_minus] = sector;
          end
        end
      end
    endfunction

    // TRACKS
    function void add_helix(wac_gen_event ev, real pt_gev, int charge, real phi0_rad, real z0_mm,
                            real cot_theta, real x0_mm, real y0_mm);
      wac_truth truth = new();
      real      rho = -real'(charge) * 0.3 * FieldT / (2.0 * pt_gev);
      truth.pt_gev    = pt_gev;
      truth.charge    = charge;
      truth.phi0_rad  = phi0_rad;
      truth.z0_mm     = z0_mm;
      truth.cot_theta = cot_theta;
      truth.x0_mm     = x0_mm;
      truth.y0_mm     = y0_mm;

      for (int layer = 0; layer < NumLayers; layer++) begin
        real phi, arc_mm, z_mm;
        int zseg;
        crossing(radius_mm(layer), x0_mm, y0_mm, phi0_rad, rho, phi, arc_mm);
        z_mm                       = z0_mm + cot_theta * arc_mm;
        truth.phi_units[layer]     = real'(PhiCentre) + phi * PhiScale;
        truth.z_mm[layer]          = z_mm;
        truth.sector_of_hit[layer] = 0;
        truth.word_of_hit[layer]   = '0;
        truth.has_hit[layer]       = 0;
        truth.strip_key[layer][0]  = -1;
        truth.strip_key[layer][1]  = -1;
        zseg                       = $rtoi($floor((z_mm - real'(ZOriginMm)) / real'(SegLenMm)));
        if (zseg < 0 || zseg >= NumZSegs || uniform() < ineff[layer]) continue;

        truth.has_hit[layer] = 1;
        for (int row = 0; row < 2; row++) begin
          int sector;
          truth.strip_key[layer][row] = fire_row(ev, layer, phi, row, zseg, sector);
          if (row == 0) truth.sector_of_hit[layer] = sector;
        end
      end
      if (disks) add_disk_hits(ev, truth, rho);
      ev.truth.push_back(truth);
    endfunction

    function void add_track(wac_gen_event ev, real pt_gev, int charge, real phi0_rad, real z0_mm,
                            real cot_theta);
      add_helix(ev, pt_gev, charge, phi0_rad, z0_mm, cot_theta, BeamXMm, BeamYMm);
    endfunction

    // Places one cluster word as given; width is the link field (strips minus one).
    function void add_cluster(wac_gen_event ev, int sector, int layer, int module_id, int row,
                              int strip, int width, int zseg);
      wac_cluster cluster = new();
      cluster.sector    = sector;
      cluster.layer     = layer;
      cluster.module_id = module_id;
      cluster.row       = row;
      cluster.strip     = strip;
      cluster.width     = width;
      cluster.zseg      = zseg;
      ev.raw.push_back(cluster);
    endfunction

    // Places one disk cluster word as given; zseg is the r segment.
    function void add_disk_cluster(wac_gen_event ev, int sector, int end_minus, int disk,
                                   int module_id, int row, int strip, int width, int rseg);
      wac_cluster cluster = new();
      cluster.sector    = sector;
      cluster.layer     = disk;
      cluster.module_id = module_id;
      cluster.row       = row;
      cluster.strip     = strip;
      cluster.width     = width;
      cluster.zseg      = rseg;
      cluster.disk      = 1;
      cluster.end_minus = end_minus[0];
      ev.disk_raw.push_back(cluster);
    endfunction

    function void random_track(wac_gen_event ev);
      real pt_gev, phi0_rad, z0_mm, cot_lo, cot_hi, cot_theta, x0_mm, y0_mm;
      int charge;
      pt_gev   = pt_min_gev + (pt_max_gev - pt_min_gev) * uniform();
      charge   = (both_charges && uniform() < 0.5) ? -1 : 1;
      phi0_rad = (uniform() - 0.5) * (SectorRad + 2.0 * phi0_margin_rad);
      do z0_mm = BeamSigmaZ * gauss(); while (z0_mm < -Z0MaxMm || z0_mm > Z0MaxMm);

      // keep the outermost crossing inside the barrel
      cot_lo = (real'(ZOriginMm) + 8.0 - z0_mm) / 1002.0;
      cot_hi = (-real'(ZOriginMm) - 8.0 - z0_mm) / 1002.0;
      if (cot_lo < -CotMax) cot_lo = -CotMax;
      if (cot_hi > CotMax) cot_hi = CotMax;
      cot_theta = cot_lo + (cot_hi - cot_lo) * uniform();
      x0_mm     = BeamXMm + BeamSigmaXy * gauss();
      y0_mm     = BeamYMm + BeamSigmaXy * gauss();
      add_helix(ev, pt_gev, charge, phi0_rad, z0_mm, cot_theta, x0_mm, y0_mm);
    endfunction

    // A track towards one end, with |cot(theta)| drawn over the disk range.
    function void random_forward_track(wac_gen_event ev);
      real pt_gev, phi0_rad, z0_mm, cot_theta, x0_mm, y0_mm;
      int charge;
      pt_gev    = pt_min_gev + (pt_max_gev - pt_min_gev) * uniform();
      charge    = (both_charges && uniform() < 0.5) ? -1 : 1;
      phi0_rad  = (uniform() - 0.5) * (SectorRad + 2.0 * phi0_margin_rad);
      do z0_mm = BeamSigmaZ * gauss(); while (z0_mm < -Z0MaxMm || z0_mm > Z0MaxMm);
      cot_theta = cot_disk_min + (cot_disk_max - cot_disk_min) * uniform();
      if (uniform() < 0.5) cot_theta = -cot_theta;
      x0_mm     = BeamXMm + BeamSigmaXy * gauss();
      y0_mm     = BeamYMm + BeamSigmaXy * gauss();
      add_helix(ev, pt_gev, charge, phi0_rad, z0_mm, cot_theta, x0_mm, y0_mm);
    endfunction

    function void make_event(wac_gen_event ev);
      for (int track = 0; track < num_tracks; track++) random_track(ev);
      for (int track = 0; track < num_forward_tracks; track++) random_forward_track(ev);
      finish_event(ev);
    endfunction

    // NOISE AND CLUSTERS
    function void add_noise(wac_gen_event ev);
      for (int sector = -1; sector <= 1; sector++) begin
        if (sector != 0 && !neighbor_noise) continue;
        for (int layer = 0; layer < NumLayers; layer++) begin
          int count = poisson(noise_per_layer);
          for (int n = 0; n < count; n++) begin
            int module_id = pick(modules_of(layer));
            int row = pick(2);
            int zseg = pick(NumZSegs);
            int size = 1 + pick(4);
            int strip = pick(Strips - size + 1);
            for (int k = 0; k < size; k++) fire(ev, sector, layer, module_id, row, zseg, strip + k);
          end
        end
      end
    endfunction

    function void add_disk_noise(wac_gen_event ev);
      for (int sector = -1; sector <= 1; sector++) begin
        if (sector != 0 && !neighbor_noise) continue;
        for (int disk = 0; disk < NumDisks; disk++) begin
          for (int end_minus = 0; end_minus < NumEnds; end_minus++) begin
            int count = poisson(noise_per_disk);
            for (int n = 0; n < count; n++) begin
              int module_id = pick(NumModules);
              int row = pick(2);
              int rseg = pick(NumRSeg);
              int size = 1 + pick(4);
              int strip = pick(Strips - size + 1);
              for (int k = 0; k < size; k++)
                fire_disk(ev, sector, end_minus, disk, module_id, row, rseg, strip + k);
            end
          end
        end
      end
    endfunction

    // Disk strips become clusters by the barrel rule.
    function void form_disk_clusters(wac_gen_event ev);
      longint     key;
      longint     previous = -2;
      wac_cluster cluster = null;
      ev.disk_clusters.delete();
      if (ev.disk_fired.first(key) != 0) begin
        do begin
          int strip = int'(key % longint'(Strips));
          if (cluster == null || key != previous + 1 || strip == 0 || cluster.width == 15) begin
            longint rest = key / longint'(Strips);
            cluster           = new();
            cluster.zseg      = int'(rest % longint'(NumDiskRSegKeys));
            rest              = rest / longint'(NumDiskRSegKeys);
            cluster.row       = int'(rest % 2);
            rest              = rest / 2;
            cluster.module_id = int'(rest % 8);
            rest              = rest / 8;
            cluster.layer     = int'(rest % 8);
            rest              = rest / 8;
            cluster.end_minus = rest[0];
            cluster.sector    = int'(rest / 2) - 4;
            cluster.disk      = 1;
            cluster.strip     = strip;
            cluster.width     = 0;
            ev.disk_clusters.push_back(cluster);
          end else begin
            cluster.width++;
          end
          ev.disk_fired[key] = ev.disk_clusters.size() - 1;
          previous = key;
        end while (ev.disk_fired.next(
            key
        ) != 0);
      end
      foreach (ev.disk_raw[i]) ev.disk_clusters.push_back(ev.disk_raw[i]);
      foreach (ev.disk_clusters[i]) begin
        wac_cluster c = ev.disk_clusters[i];
        c.lead     = disk_edge_lead(c.sector, c.layer, c.module_id, c.row, c.strip);
        c.home_pos = -1;
      end
    endfunction

    // Runs of fired strips become clusters of at most 16 strips.
    function void form_clusters(wac_gen_event ev);
      longint     key;
      longint     previous = -2;
      wac_cluster cluster = null;
      ev.clusters.delete();
      if (ev.fired.first(key) != 0) begin
        do begin
          int strip = int'(key % longint'(Strips));
          if (cluster == null || key != previous + 1 || strip == 0 || cluster.width == 15) begin
            longint rest = key / longint'(Strips);
            cluster           = new();
            cluster.zseg      = int'(rest % longint'(NumZSegs));
            rest              = rest / longint'(NumZSegs);
            cluster.row       = int'(rest % 2);
            rest              = rest / 2;
            cluster.module_id = int'(rest % 8);
            rest              = rest / 8;
            cluster.layer     = int'(rest % 8);
            cluster.sector    = int'(rest / 8) - 4;
            cluster.strip     = strip;
            cluster.width     = 0;
            ev.clusters.push_back(cluster);
          end else begin
            cluster.width++;
          end
          ev.fired[key] = ev.clusters.size() - 1;
          previous = key;
        end while (ev.fired.next(
            key
        ) != 0);
      end
      foreach (ev.raw[i]) ev.clusters.push_back(ev.raw[i]);
      foreach (ev.clusters[i]) begin
        wac_cluster c = ev.clusters[i];
        c.lead     = edge_lead(c.sector, c.layer, c.module_id, c.row, c.strip);
        c.home_pos = -1;
      end
    endfunction

    // LINK SHARES
    function bit [LinkW-1:0] cluster_word(bit [TagW-1:0] tag, wac_cluster c, bit cut);
      link_word_t word = '0;
      word.tag       = tag;
      word.cut       = cut;
      word.layer     = layer_t'(c.layer);
      word.module_id = 6'(c.module_id);
      word.row       = c.row[0];
      word.strip     = StripW'(c.strip);
      word.width     = WidthW'(c.width);
      word.zseg      = ZSegW'(c.zseg);
      word.disk      = c.disk;
      word.end_minus = c.end_minus;
      return word;
    endfunction

    function bit [LinkW-1:0] empty_word(bit [TagW-1:0] tag, int layer);
      link_word_t word = '0;
      word.tag   = tag;
      word.empty = 1'b1;
      word.layer = layer_t'(layer);
      return word;
    endfunction

    // Sorts by module, then leading edge; the index rides in the low bits.
    function longint unsigned order_key(wac_cluster c, int index);
      return {6'h0, 6'(c.module_id), 16'(c.lead), 1'(c.row), 6'(c.zseg), 12'(c.strip), 17'(index)};
    endfunction

    function int key_index(longint unsigned key);
      return int'(key[16:0]);
    endfunction

    function word_queue_t home_share(wac_gen_event ev, int sector, int layer);
      word_queue_t     share;
      longint unsigned keys  [$];
      foreach (ev.clusters[i]) begin
        if (ev.clusters[i].sector == sector && ev.clusters[i].layer == layer)
          keys.push_back(order_key(ev.clusters[i], i));
      end
      keys.sort();
      foreach (keys[k]) begin
        wac_cluster c = ev.clusters[key_index(keys[k])];
        c.home_word = cluster_word(ev.tag, c, 1'b0);
        c.home_pos  = share.size();
        share.push_back(c.home_word);
      end
      if (share.size() == 0) share.push_back(empty_word(ev.tag, layer));
      return share;
    endfunction

    // Overlap list that sector sends to the neighbor on its left (to_left)
    // or right, nearest the shared boundary first.
    function word_queue_t neighbor_share(wac_gen_event ev, int sector, bit to_left);
      word_queue_t share;
      for (int layer = 0; layer < NumLayers; layer++) begin
        longint unsigned keys[$];
        bit              cut;
        foreach (ev.clusters[i]) begin
          wac_cluster c = ev.clusters[i];
          if (c.sector != sector || c.layer != layer) continue;
          if (to_left ? (c.lead < HomeLo + margin[layer]) : (c.lead >= HomeHi - margin[layer]))
            keys.push_back(order_key(c, i));
        end
        if (to_left) keys.sort();
        else keys.rsort();
        cut = keys.size() > MaxNbr;
        foreach (keys[k]) begin
          if (k >= nbr_list_max) break;
          share.push_back(cluster_word(ev.tag, ev.clusters[key_index(keys[k])], cut));
        end
      end
      if (share.size() == 0) share.push_back(empty_word(ev.tag, 0));
      return share;
    endfunction

    // Disk home share: the positive end first, then by module and leading edge.
    function word_queue_t disk_home_share(wac_gen_event ev, int sector, int disk);
      word_queue_t     share;
      longint unsigned keys  [$];
      foreach (ev.disk_clusters[i]) begin
        wac_cluster c = ev.disk_clusters[i];
        if (c.sector == sector && c.layer == disk)
          keys.push_back({1'(c.end_minus), 63'(order_key(c, i))});
      end
      keys.sort();
      foreach (keys[k]) begin
        wac_cluster c = ev.disk_clusters[key_index(keys[k])];
        c.home_word = cluster_word(ev.tag, c, 1'b0);
        c.home_pos  = share.size();
        share.push_back(c.home_word);
      end
      if (share.size() == 0) share.push_back(empty_word(ev.tag, disk));
      return share;
    endfunction

    // Disk overlap list that sector sends to its left or right neighbor. Per
    // disk the positive end comes first, each end nearest the boundary first,
    // and the first entries of the joined list are sent.
    function word_queue_t disk_neighbor_share(wac_gen_event ev, int sector, bit to_left);
      word_queue_t share;
      for (int disk = 0; disk < NumDisks; disk++) begin
        longint unsigned keys[NumEnds][$];
        int              listed;
        int              sent;
        listed = 0;
        sent = 0;
        foreach (keys[side]) keys[side].delete();
        foreach (ev.disk_clusters[i]) begin
          wac_cluster c = ev.disk_clusters[i];
          if (c.sector != sector || c.layer != disk) continue;
          if (to_left ? (c.lead < HomeLo + disk_margin[disk]) :
                        (c.lead >= HomeHi - disk_margin[disk]))
            keys[c.end_minus].push_back(order_key(c, i));
        end
        foreach (keys[side]) begin
          if (to_left) keys[side].sort();
          else keys[side].rsort();
          listed += keys[side].size();
        end
        foreach (keys[side]) begin
          foreach (keys[side][k]) begin
            if (sent >= disk_nbr_list_max) break;
            share.push_back(cluster_word(ev.tag, ev.disk_clusters[key_index(keys[side][k])],
                                         listed > MaxNbr));
            sent++;
          end
        end
      end
      if (share.size() == 0) share.push_back(empty_word(ev.tag, 0));
      return share;
    endfunction

    // With the disks off the disk links get no share at all.
    function void sector_links(wac_gen_event ev, int sector, output word_queue_t links[NumLinks]);
      for (int layer = 0; layer < NumLayers; layer++) links[layer] = home_share(ev, sector, layer);
      links[LinkLeft]  = neighbor_share(ev, sector - 1, 1'b0);
      links[LinkRight] = neighbor_share(ev, sector + 1, 1'b1);
      if (!disks) return;
      for (int disk = 0; disk < NumDisks; disk++)
        links[LinkDisk0+disk] = disk_home_share(ev, sector, disk);
      links[LinkDiskLeft]  = disk_neighbor_share(ev, sector - 1, 1'b0);
      links[LinkDiskRight] = disk_neighbor_share(ev, sector + 1, 1'b1);
    endfunction

    // TRUTH
    function void truth_words(wac_gen_event ev);
      foreach (ev.truth[t]) begin
        wac_truth truth = ev.truth[t];
        for (int layer = 0; layer < NumLayers; layer++) begin
          int best = -1;
          if (!truth.has_hit[layer]) continue;
          for (int row = 0; row < 2; row++) begin
            wac_cluster c;
            if (!ev.fired.exists(truth.strip_key[layer][row])) continue;
            c = ev.clusters[ev.fired[truth.strip_key[layer][row]]];
            if (c.sector != truth.sector_of_hit[layer] || c.home_pos < 0) continue;
            if (best < 0 || c.home_pos < best) begin
              best = c.home_pos;
              truth.word_of_hit[layer] = c.home_word;
            end
          end
        end
        for (int disk = 0; disk < NumDisks; disk++) begin
          for (int end_minus = 0; end_minus < NumEnds; end_minus++) begin
            int best = -1;
            if (!truth.has_disk_hit[disk][end_minus]) continue;
            for (int row = 0; row < 2; row++) begin
              wac_cluster c;
              longint key = truth.disk_strip_key[disk][end_minus][row];
              if (!ev.disk_fired.exists(key)) continue;
              c = ev.disk_clusters[ev.disk_fired[key]];
              if (c.sector != truth.sector_of_disk_hit[disk][end_minus] || c.home_pos < 0) continue;
              if (best < 0 || c.home_pos < best) begin
                best = c.home_pos;
                truth.word_of_disk_hit[disk][end_minus] = c.home_word;
              end
            end
          end
        end
      end
    endfunction

    function void finish_event(wac_gen_event ev);
      word_queue_t links[NumLinks];
      add_noise(ev);
      form_clusters(ev);
      if (disks) begin
        add_disk_noise(ev);
        form_disk_clusters(ev);
      end
      for (int sector = -1; sector <= 1; sector++) begin
        sector_links(ev, sector, links);
        for (int link = 0; link < NumLinks; link++) begin
          case (sector)
            -1: ev.left_words[link] = links[link];
            0: ev.words[link] = links[link];
            default: ev.right_words[link] = links[link];
          endcase
        end
      end
      truth_words(ev);
    endfunction
  endclass
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
