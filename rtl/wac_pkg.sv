// Shared widths, limits, formats and tables of the track finder.
package wac_pkg;

  // ==========================================================================
  // EVENT TIMING
  // ==========================================================================
  localparam int unsigned EventPeriod = 64;  // nominal cycles between events
  localparam int unsigned StartJitter = 8;  // J, allowed lag of t0 behind s_prev + 64
  localparam int unsigned Latency = 384;  // release at t0 + Latency
  localparam int unsigned WinMax = 80;  // largest ingest window W_IN
  localparam int unsigned SeedOffset = 96;  // S_SEED - s
  localparam int unsigned FitOffset = 252;  // S_FIT - s
  localparam int unsigned SeedBudget = 64;  // seed arbiter steps per event
  localparam int unsigned TimeW = 12;  // free-running cycle counter
  localparam int unsigned MaxInFlight = 7;

  typedef logic [TimeW-1:0] time_t;

  // ==========================================================================
  // LINKS AND EVENTS
  // ==========================================================================
  localparam int unsigned NumLayers = 6;  // barrel layers, and slots of a family
  localparam int unsigned NumHome = 6;
  localparam int unsigned NumDisks = 5;  // disks per end
  localparam int unsigned NumEnds = 2;
  localparam int unsigned NumBarrelLinks = 8;
  localparam int unsigned NumDiskLinks = NumDisks + 2;
  localparam int unsigned NumLinks = NumBarrelLinks + NumDiskLinks;  // 15
  localparam int unsigned LinkLeft = 6;
  localparam int unsigned LinkRight = 7;
  localparam int unsigned LinkDisk0 = 8;  // 8..12, disks D0..D4
  localparam int unsigned LinkDiskLeft = 13;
  localparam int unsigned LinkDiskRight = 14;
  localparam int unsigned LinkW = 64;
  localparam int unsigned OutW = 128;
  localparam int unsigned TagW = 8;
  localparam int unsigned SeqW = 8;
  localparam int unsigned NumModules = 8;  // modules per layer per sector
  localparam int unsigned StripW = 12;
  localparam int unsigned WidthW = 4;
  localparam int unsigned ZSegW = 6;

  localparam int unsigned MaxHome = 64;  // home clusters per layer, or per disk over both ends
  localparam int unsigned MaxNbr = 8;  // overlap clusters per layer, or disk, per neighbor
  localparam int unsigned MaxSeeds = 128;
  localparam int unsigned MaxCands = 64;
  localparam int unsigned MaxTracks = 32;

  typedef logic [TagW-1:0] tag_t;
  typedef logic [SeqW-1:0] seq_t;
  typedef logic [2:0] layer_t;

  // link word, 64 bits, identical on every link
  typedef struct packed {
    tag_t              tag;        // [63:56]
    logic              empty;      // [55] frame with no cluster
    logic              cut;        // [54] neighbor list of this layer or disk was cut
    layer_t            layer;      // [53:51] layer, or disk on a disk link
    logic [5:0]        module_id;  // [50:45]
    logic              row;        // [44]
    logic [StripW-1:0] strip;      // [43:32] first strip of the cluster
    logic [WidthW-1:0] width;      // [31:28] strips minus one
    logic [ZSegW-1:0]  zseg;       // [27:22] z segment, or r segment on a disk link
    logic              disk;       // [21] disk surface, disk links only
    logic              end_minus;  // [20] disk at negative z, disk links only
    logic [19:0]       reserved;   // [19:0] ignored
  } link_word_t;

  // ==========================================================================
  // COORDINATES
  // ==========================================================================
  localparam int unsigned PhiW = 16;  // sector-local phi, 2^-16 rad, sector centre 0x8000
  localparam int unsigned Phi0W = 18;  // signed phi0 values inside minmax
  localparam int unsigned ZW = 12;  // signed z, 1 mm
  localparam int unsigned TolW = 12;
  localparam int unsigned ZTolW = 8;  // z tolerance, mm
  localparam int unsigned ConstW = 16;  // signed table constants

  localparam int unsigned DiskZW = 12;  // unsigned |z| of a disk, 1 mm

  typedef logic [PhiW-1:0] phi_t;
  typedef logic [DiskZW-1:0] disk_z_t;
  typedef logic signed [Phi0W-1:0] phi0_t;
  typedef logic signed [ZW-1:0] z_t;
  typedef logic signed [ConstW-1:0] const_t;

  typedef enum logic [1:0] {
    SrcHome  = 2'd0,
    SrcLeft  = 2'd1,
    SrcRight = 2'd2
  } src_e;

  // one hit as stored, 64 bits
  typedef struct packed {
    phi_t       lead;
    phi_t       trail;
    z_t         z_lo;
    z_t         z_hi;
    src_e       src;
    logic [5:0] spare;
  } hit_t;

  // ==========================================================================
  // HIT STORE
  // ==========================================================================
  localparam int unsigned HitAddrW = 8;  // address within a store, 0..167
  localparam int unsigned HomeBase = 8;  // first home address
  localparam int unsigned RunMax = 80;  // barrel run, addresses 0..79
  localparam int unsigned DiskBase = 80;  // disk region, addresses 80..167
  localparam int unsigned DiskRegion = 88;
  localparam int unsigned DiskHomeBase = DiskBase + HomeBase;  // first home run address of an end
  localparam int unsigned StoreMax = DiskBase + DiskRegion;  // 168
  localparam int unsigned MirrorSum = DiskBase + StoreMax - 1;  // 247, address of the + end is 247 - run address
  localparam int unsigned NumBanks = 8;  // banked by address mod 8
  localparam int unsigned BankDepth = 10;  // words per bank per event buffer, barrel run
  localparam int unsigned BankDepthDisk = StoreMax / NumBanks;  // 21, stores 1..5
  localparam int unsigned QuadReads = 4;  // consecutive hits per seed-generator read
  localparam int unsigned RoadReads = 8;  // consecutive hits per road read
  localparam int unsigned NumBufs = 3;  // event buffers, in turn per accepted event
  localparam int unsigned BinShift = 9;
  localparam int unsigned NumBins = 1 << (PhiW - BinShift);  // 128
  localparam int unsigned BinW = PhiW - BinShift;

  typedef logic [HitAddrW-1:0] hit_addr_t;
  typedef logic [1:0] buf_t;
  typedef logic [BinW-1:0] bin_t;

  // Store j holds the barrel run of layer j and, for j = 1..5, the two end
  // runs of disk 5 - j. Run addresses of the + end are mirrored.
  typedef enum logic [1:0] {
    RunBarrel = 2'd0,
    RunMinus  = 2'd1,
    RunPlus   = 2'd2
  } run_e;

  // edge former output towards the hit store. A disk hit has disk set, its
  // disk number in layer and its boundaries b and b + 1 in hit.z_lo and z_hi.
  typedef struct packed {
    seq_t   seq;
    buf_t   buffer;
    logic   disk;
    logic   end_minus;
    layer_t layer;
    hit_t   hit;
  } ef_hit_t;

  // bounds of one layer run of one event buffer
  typedef struct packed {
    hit_addr_t start;      // lowest address in use
    hit_addr_t stop;       // one past the highest address in use
    hit_addr_t home_end;   // one past the last home hit
    logic      cut_left;   // left neighbor's list of this layer was cut
    logic      cut_right;
  } run_t;

  // layer-5 hit of a neighbor's list as the ownership rule reads it
  typedef struct packed {
    logic valid;
    phi_t lead;
    phi_t trail;
    z_t   z_lo;
    z_t   z_hi;
  } nbr_hit_t;

  // The left list takes run addresses 0 to 7 and the right list the
  // addresses from home_end on, each hit in the slot of its bank.
  typedef nbr_hit_t [1:0][NumBanks-1:0] nbr_list_t;  // [0] left neighbor, [1] right

  // leads of the home hits nearest each boundary that decide what a neighbor receives
  typedef struct packed {
    phi_t left;   // home hit at run address 15
    phi_t right;  // home hit at run address home_end - 8
  } home_lead_t;

  // four consecutive hits from one seed-generator read
  typedef struct packed {
    logic [QuadReads-1:0] valid;
    hit_addr_t            base;
    hit_t [QuadReads-1:0] hits;   // hits[k] at base + k
  } quad_t;

  // eight consecutive hits from one road read
  typedef struct packed {
    logic [RoadReads-1:0] valid;
    hit_addr_t            base;
    hit_t [RoadReads-1:0] hits;   // hits[k] at base + k
  } road_rsp_t;

  // ==========================================================================
  // TABLES AND PARAMETERS
  // ==========================================================================
  localparam int unsigned NumGrid = 32;  // curvature and cot(theta) grid points
  localparam int unsigned NumLanes = 8;
  localparam int unsigned GridW = 5;
  localparam int unsigned NumPairs = 3;
  localparam int unsigned NumBanksCfg = 2;

  typedef logic [GridW-1:0] grid_t;

  // Overlap margins of the reference geometry, which both neighbors send by.
  // They are fixed, like the layer radii, and not loaded. A function rather
  // than a packed array parameter, because Icarus reads this package too.
  function automatic logic [PhiW-1:0] overlap_margin(int unsigned layer);
    case (layer)
      0:       return PhiW'(5015);
      1:       return PhiW'(4202);
      2:       return PhiW'(3322);
      3:       return PhiW'(2316);
      4:       return PhiW'(1235);
      default: return PhiW'(1273);
    endcase
  endfunction
  localparam int unsigned NbrListSize = 16;  // neighbor candidates per event in duplicate removal

  typedef enum logic [3:0] {
    TblParam     = 4'd0,
    TblGeom      = 4'd1,
    TblRphi      = 4'd2,
    TblSeed      = 4'd3,
    TblRz        = 4'd4,
    TblFit       = 4'd5,
    TblAux       = 4'd6,
    TblNbr       = 4'd7,
    TblDiskGeom  = 4'd8,
    TblDiskNbr   = 4'd9,
    TblDiskRphi  = 4'd10,
    TblDiskRz    = 4'd11,
    TblDiskRange = 4'd12,
    TblFamily    = 4'd13,
    TblEgrid     = 4'd14,
    TblDiskFit   = 4'd15
  } table_e;

  // word counts per table (32-bit words)
  localparam int unsigned ParamWords = 48;
  localparam int unsigned GeomWords = NumLayers * NumModules * 2;  // 96
  localparam int unsigned RphiWords = NumLayers * NumGrid;  // 192
  localparam int unsigned SeedWords = NumPairs * NumGrid;  // 96
  localparam int unsigned RzWords = NumLayers * NumGrid;  // 192
  localparam int unsigned NumRegions = 4;  // fit z regions, by r-z lane
  localparam int unsigned NumFitMasks = 22;  // layer masks with at least four layers
  localparam int unsigned FitEntryWords = 12;
  localparam int unsigned FitWords = NumRegions * NumFitMasks * FitEntryWords;  // 1056
  localparam int unsigned FitRamWords = 2 * NumRegions * NumFitMasks;  // 176
  localparam int unsigned FitRamW = 6 * 32;
  localparam int unsigned AuxWords = 96;
  localparam int unsigned NumSides = 2;  // neighbor links: 0 left, 1 right
  localparam int unsigned NbrWords = NumSides * NumLayers * NumModules;  // 96
  localparam int unsigned NumRSeg = 28;  // r segments of the common boundary grid
  localparam int unsigned NumBounds = NumRSeg + 1;  // boundaries r_0..r_28
  localparam int unsigned RSegW = 6;
  localparam int unsigned NumFamilySlots = 4;  // slots 1..4 can be barrel or disk
  localparam int unsigned DiskGeomWords = NumDisks * NumModules * 2;  // 80
  localparam int unsigned DiskNbrWords = NumSides * NumDisks * NumModules;  // 80
  localparam int unsigned DiskRphiWords = NumBounds * NumGrid;  // 928
  localparam int unsigned DiskRzWords = NumBounds * NumGrid;  // 928
  localparam int unsigned DiskRangeWords = NumDisks * NumGrid;  // 160
  localparam int unsigned FamilyWords = NumFamilySlots * NumGrid;  // 128
  localparam int unsigned EgridWords = (NumLayers - 1) * NumGrid;  // 160, layers 0..4
  localparam int unsigned NumDiskFamilies = 5;  // F0..F4
  localparam int unsigned DiskFitWeightWords = NumDiskFamilies * NumRegions * NumLayers;  // 120
  localparam int unsigned DiskFitRecip0 = 128;  // first reciprocal word
  localparam int unsigned NumRecip = 256;
  localparam int unsigned DiskFitWords = DiskFitRecip0 + NumRecip;  // 384
  localparam int unsigned TblAddrW = 11;

  // parameter table word addresses
  localparam int unsigned ParPairEnable = 0;  // [2:0]
  localparam int unsigned ParSeedWin0 = 1;  // 1..3, [15:0] per pair
  localparam int unsigned ParWin = 4;  // [6:0] W_IN
  localparam int unsigned ParHitThresh = 5;  // [2:0] high pT, [6:4] low pT, [12:8] half width
  localparam int unsigned ParShared = 6;  // [2:0] N_SHARED
  localparam int unsigned ParZ0Min = 7;  // [11:0]
  localparam int unsigned ParZ0Max = 8;  // [11:0]
  localparam int unsigned ParSector = 9;  // [15:0] sector width in phi units
  localparam int unsigned ParHomeLo = 10;  // [15:0]
  localparam int unsigned ParHomeHi = 11;  // [15:0]
  localparam int unsigned ParTol0 = 12;  // 12..17, [11:0] phi and [23:16] z tolerance per layer
  localparam int unsigned ParMaxW0 = 18;  // 18..23, [11:0] largest hit width per layer
  localparam int unsigned ParPtThresh0 = 24;  // 24..31, selector |rho| limits
  localparam int unsigned ParDiskTol0 = 32;  // 32..36, [11:0] phi tolerance per disk
  localparam int unsigned ParDiskMaxW0 = 37;  // 37..41, [11:0] largest hit width per disk

  // fit auxiliary table word addresses
  localparam int unsigned AuxRho0 = 0;  // 0..31, [17:0] rho of grid point c
  localparam int unsigned AuxCot0 = 32;  // 32..63, [17:0] cot(theta) of grid point t
  localparam int unsigned AuxLever0 = 64;  // 64..69, [15:0] r-phi, [31:16] r-z lever arm
  localparam int unsigned AuxWeight0 = 70;  // 70..93, [15:0] r-phi, [31:16] r-z weight
  localparam int unsigned AuxShift = 94;  // [4:0] rho, [12:8] phi0, [20:16] cot, [28:24] z0

  // disk geometry entry, two words, one entry for both ends of a disk
  typedef struct packed {
    logic [RSegW-1:0] b_origin;    // word 1 [13:8], boundary of r segment 0
    logic [7:0]       row_offset;  // word 1 [7:0], phi units
    logic [15:0]      pitch;       // word 0 [31:16], phi units per strip, 8 fraction bits
    phi_t             phi_origin;  // word 0 [15:0]
  } disk_geom_t;

  // geometry entry, two words
  typedef struct packed {
    logic [7:0]  seg_len;     // word 1 [27:20], mm
    z_t          z_origin;    // word 1 [19:8], mm
    logic [7:0]  row_offset;  // word 1 [7:0], phi units
    logic [15:0] pitch;       // word 0 [31:16], phi units per strip, 8 fraction bits
    phi_t        phi_origin;  // word 0 [15:0]
  } geom_t;

  // event-processing parameters of one bank
  typedef struct packed {
    logic [NumPairs-1:0]             pair_enable;
    logic [NumPairs-1:0][15:0]       seed_win;
    logic [6:0]                      win_in;
    logic [2:0]                      nhit_high;
    logic [2:0]                      nhit_low;
    logic [4:0]                      pt_half_width;
    logic [2:0]                      n_shared;
    z_t                              z0_min;
    z_t                              z0_max;
    phi_t                            sector_width;
    phi_t                            home_lo;
    phi_t                            home_hi;
    logic [NumLayers-1:0][TolW-1:0]  tol;
    logic [NumLayers-1:0][ZTolW-1:0] ztol;
    logic [NumLayers-1:0][TolW-1:0]  max_width;
    logic [1:0][3:0][17:0]           pt_limit;        // [charge][level], |rho| limits
    logic [NumDisks-1:0][TolW-1:0]   disk_tol;
    logic [NumDisks-1:0][TolW-1:0]   disk_max_width;
  } params_t;

  // ==========================================================================
  // FIT TABLES
  // ==========================================================================
  localparam int unsigned FitW = 18;
  localparam int unsigned ShiftW = 5;

  typedef logic signed [FitW-1:0] fit_t;
  typedef logic [$clog2(FitRamWords)-1:0] fitc_addr_t;

  // fit auxiliary table of one bank
  typedef struct packed {
    fit_t [NumGrid-1:0]                         rho;          // 2^-20 per m
    fit_t [NumGrid-1:0]                         cot;          // 2^-16
    logic [NumLayers-1:0][15:0]                 lever_rphi;
    logic [NumLayers-1:0][15:0]                 lever_rz;
    logic [NumRegions-1:0][NumLayers-1:0][15:0] weight_rphi;
    logic [NumRegions-1:0][NumLayers-1:0][15:0] weight_rz;
    logic [ShiftW-1:0]                          shift_rho;
    logic [ShiftW-1:0]                          shift_phi0;
    logic [ShiftW-1:0]                          shift_cot;
    logic [ShiftW-1:0]                          shift_z0;
  } fit_aux_t;

  // fit-constant RAM read, data one cycle later
  typedef struct packed {
    logic       valid;
    logic       bank;
    fitc_addr_t addr;
  } fitc_req_t;

  // ==========================================================================
  // EVENT DESCRIPTOR AND FLAGS
  // ==========================================================================
  typedef struct packed {
    logic [NumLayers-1:0] trunc;           // home layer over 64 clusters
    logic                 nbr_trunc;       // neighbor layer over 8 clusters
    logic                 late_word;
    logic                 order_err;
    logic                 early_prev;      // an early event was dropped since the last header
    logic                 overrun_prev;    // an overrun event was dropped since the last header
    logic                 no_tlast;        // a link started a new tag without TLAST
    logic                 seed_cut;        // seed budget ended with anchors not examined
    logic                 seed_wide;       // a seed range wider than 8 grid points
    logic                 third_hit;       // a third hit overlapped a road window
    logic                 cand_cut;        // candidates over the cap of 64
    logic                 hyp_drop;        // live hypotheses dropped
    logic                 xsec_drop;       // candidates dropped by the ownership rule
    logic                 rz_drop;         // a candidate or a hit dropped in r-z
    logic                 kept_cut;        // a distinct track over the kept-list size
    logic                 sel_cut;         // a track beyond eight in its class
    logic                 late_cand;       // a candidate too late for its list
    logic [NumDisks-1:0]  disk_trunc;      // disk over 64 clusters over both ends
    logic                 disk_nbr_trunc;  // a neighbor disk over 8 clusters
  } evt_flags_t;

  typedef struct packed {
    seq_t       seq;
    buf_t       buffer;  // hit-store buffer, advances mod 3 per accepted event
    tag_t       tag;
    time_t      t0;
    time_t      s;
    logic       bank;
    evt_flags_t flags;
  } evt_desc_t;

  // event strobe, one cycle, at S_SEED, S_FIT or release
  typedef struct packed {
    logic      valid;
    evt_desc_t desc;
  } evt_strobe_t;

  // late flag report from a processing unit, ORed into the event's header
  typedef struct packed {
    logic       valid;
    seq_t       seq;
    evt_flags_t flags;
  } flag_report_t;

  // ==========================================================================
  // SEEDS AND CANDIDATES
  // ==========================================================================
  typedef enum logic [1:0] {
    PairP0 = 2'd0,  // inner 0, anchor 5
    PairP1 = 2'd1,  // inner 1, anchor 5
    PairP2 = 2'd2   // inner 0, anchor 4
  } pair_e;

  typedef struct packed {
    seq_t                 seq;
    buf_t                 buffer;
    logic                 bank;
    pair_e                pair;
    src_e                 owner;        // home, or the neighbor whose anchor it is
    hit_addr_t            inner_addr;
    hit_addr_t            anchor_addr;
    hit_t                 inner;
    hit_t                 anchor;
    grid_t                base;         // first of the 8 lanes
    logic [NumLanes-1:0]  live;         // lanes compatible with the two hits
    logic                 wide;
    logic [NumLayers-1:0] home_drop;    // home layers that may have lost a word
  } seed_t;

  typedef struct packed {
    phi_t centre;  // (lead + trail) / 2
    z_t   z_lo;
    z_t   z_hi;
  } cand_point_t;

  typedef struct packed {
    seq_t                        seq;
    buf_t                        buffer;
    logic                        bank;
    pair_e                       pair;
    src_e                        owner;
    logic [1:0]                  copied;    // [0] the left neighbor holds every hit, [1] the right
    logic [NumLayers-1:0]        mask;
    hit_addr_t [NumLayers-1:0]   addr;
    cand_point_t [NumLayers-1:0] point;
    grid_t                       lane;      // best grid point
    phi0_t                       phi0_max;  // best lane interval
    phi0_t                       phi0_min;
    grid_t                       base;
    logic [NumLanes-1:0]         live;
  } cand_t;

  // ==========================================================================
  // R-Z, KEPT LIST AND FIT
  // ==========================================================================
  localparam int unsigned Z0W = 17;  // signed z0 values inside r-z, mm
  localparam int unsigned SlotW = $clog2(MaxTracks);

  typedef logic signed [Z0W-1:0] z0_t;
  typedef logic [SlotW-1:0] slot_t;

  // Each r-z step has one layer, or a second one for one pair: P0 (0, 5)
  // takes 0 5 1 2 3 4, P1 (1, 5) takes 1 5 0 2 3 4 and P2 (0, 4) takes 0 4 1 2 3 5.
  // A step without a second layer gives its main layer again.
  function automatic layer_t rz_main_layer(int unsigned step);
    case (step)
      0:       return layer_t'(0);
      1:       return layer_t'(5);
      2:       return layer_t'(1);
      3:       return layer_t'(2);
      4:       return layer_t'(3);
      default: return layer_t'(4);
    endcase
  endfunction

  function automatic layer_t rz_alt_layer(int unsigned step);
    case (step)
      0:       return layer_t'(1);
      1:       return layer_t'(4);
      2:       return layer_t'(0);
      3:       return layer_t'(2);
      4:       return layer_t'(3);
      default: return layer_t'(5);
    endcase
  endfunction

  function automatic pair_e rz_alt_pair(int unsigned step);
    case (step)
      1, 5:    return PairP2;
      default: return PairP1;
    endcase
  endfunction

  // r-z table rows read by a step, the main layer and then the other
  function automatic int unsigned rz_step_rows(int unsigned step);
    return (rz_main_layer(step) == rz_alt_layer(step)) ? 1 : 2;
  endfunction

  // candidate after r-z, mask without the hits dropped there
  typedef struct packed {
    seq_t                        seq;
    buf_t                        buffer;
    logic                        bank;
    pair_e                       pair;
    src_e                        owner;
    logic [1:0]                  copied;
    logic [NumLayers-1:0]        mask;
    hit_addr_t [NumLayers-1:0]   addr;
    cand_point_t [NumLayers-1:0] point;
    grid_t                       lane;
    phi0_t                       phi0_max;
    phi0_t                       phi0_min;
    grid_t                       cot_lane;  // best r-z grid point
    z0_t                         z0_max;    // best r-z lane interval
    z0_t                         z0_min;
  } rz_cand_t;

  // kept-list payload, what the fitter reads of a track
  typedef struct packed {
    logic [NumLayers-1:0]              mask;
    phi_t [NumLayers-1:0]              centre;
    logic signed [NumLayers-1:0][12:0] z_sum;     // z_lo + z_hi
    grid_t                             lane;
    phi0_t                             phi0_est;  // floor((max + min) / 2)
    grid_t                             cot_lane;
    logic signed [Z0W:0]               z0_sum;    // z0_max + z0_min
  } kept_t;

  typedef struct packed {
    logic  valid;
    buf_t  buffer;
    slot_t slot;
  } kept_req_t;

  localparam int unsigned KeptLatency = 1;  // payload read request to data

  // ==========================================================================
  // OUTPUT BEATS
  // ==========================================================================
  typedef enum logic [3:0] {
    BeatHeader  = 4'h1,
    BeatTrack   = 4'h2,
    BeatTrailer = 4'h3,
    BeatLost    = 4'h4
  } beat_e;

  localparam int unsigned NumClasses = 8;

  typedef struct packed {
    beat_e                      kind;         // [127:124]
    tag_t                       tag;          // [123:116]
    seq_t                       seq;          // [115:108]
    logic [7:0]                 lost;         // [107:100] events lost since last header
    logic [5:0]                 ntracks;      // [99:94]
    logic [NumClasses-1:0][5:0] class_count;  // [93:46]
    evt_flags_t                 flags;        // [45:18]
    logic [17:0]                reserved;
  } header_beat_t;

  typedef struct packed {
    beat_e                  kind;       // [127:124]
    logic signed [FitW-1:0] rho;        // [123:106] curvature, 2^-20 per m
    logic signed [FitW-1:0] phi0;       // [105:88] 2^-16 rad
    logic signed [FitW-1:0] cot;        // [87:70] 2^-16
    logic signed [FitW-1:0] z0;         // [69:52] 2^-6 mm
    logic [15:0]            chi2;       // [51:36] 2^-4, saturating
    logic [NumLayers-1:0]   mask;       // [35:30]
    logic [2:0]             cls;        // [29:27]
    grid_t                  rphi_lane;  // [26:22]
    grid_t                  rz_lane;    // [21:17]
    logic [16:0]            reserved;
  } track_beat_t;

  typedef struct packed {
    beat_e        kind;      // [127:124]
    tag_t         tag;       // [123:116]
    seq_t         seq;       // [115:108]
    logic [107:0] reserved;
  } close_beat_t;

  // ==========================================================================
  // REGISTERS
  // ==========================================================================
  localparam int unsigned ApbAddrW = 12;
  localparam logic [31:0] BlockId = 32'h5741_0108;

  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegCtrl = 12'h004;
  localparam logic [ApbAddrW-1:0] RegStatus = 12'h008;
  localparam logic [ApbAddrW-1:0] RegTblSel = 12'h00C;
  localparam logic [ApbAddrW-1:0] RegTblAddr = 12'h010;
  localparam logic [ApbAddrW-1:0] RegTblData = 12'h014;
  localparam logic [ApbAddrW-1:0] RegLinkEn = 12'h018;
  localparam logic [ApbAddrW-1:0] RegDiskZ0 = 12'h020;  // 0x020..0x030, one per disk
  localparam logic [ApbAddrW-1:0] RegCount0 = 12'h100;

  typedef enum logic [4:0] {
    CntClusterTrunc = 5'd0,
    CntNbrTrunc     = 5'd1,
    CntLateWord     = 5'd2,
    CntOrderErr     = 5'd3,
    CntEarly        = 5'd4,
    CntOverrun      = 5'd5,
    CntDisabledDrop = 5'd6,
    CntNoTlast      = 5'd7,
    CntSeedDrop     = 5'd8,
    CntSeedWide     = 5'd9,
    CntThirdHit     = 5'd10,
    CntHypDrop      = 5'd11,
    CntCandDrop     = 5'd12,
    CntXsecDrop     = 5'd13,
    CntRzDrop       = 5'd14,
    CntKeptDrop     = 5'd15,
    CntSelDrop      = 5'd16,
    CntLost         = 5'd17,
    CntEvents       = 5'd18,
    CntRzHitDrop    = 5'd19,
    CntDupDrop      = 5'd20,
    CntSelBelow     = 5'd21,
    CntSeedNoCot    = 5'd22,
    CntLateCand     = 5'd23,
    CntDiskTrunc    = 5'd24,
    CntDiskNbrTrunc = 5'd25,
    CntMaskedDrop   = 5'd26
  } counter_e;

  localparam int unsigned NumCounters = 27;
  localparam int unsigned CntIncW = 5;

  typedef logic [NumCounters-1:0][CntIncW-1:0] cnt_inc_t;

  // ==========================================================================
  // UNIT INTERFACES
  // ==========================================================================
  localparam int unsigned RoadLatency = 3;  // road request to quad response
  localparam int unsigned RangeLatency = 1;  // range request to response
  localparam int unsigned QuadLatency = 2;  // quad request to response
  localparam int unsigned IndexOffset = 88;  // index build strobe at s + 88
  localparam int unsigned NumSgQuads = 5;  // seed-generator read copies
  localparam int unsigned NumRanges = 3;  // seed-generator range lookups
  localparam int unsigned NumResultBufs = 8;
  localparam int unsigned ReleaseLead = 2;  // release strobe at t0 + 384 - ReleaseLead
  localparam int unsigned SeedLatency = 9;  // S_SEED to the seeds of step 0

  // seed-generator copy numbers
  localparam int unsigned SgCopyP0Inner = 0;  // layer 0
  localparam int unsigned SgCopyP2Inner = 1;  // layer 0
  localparam int unsigned SgCopyP1Inner = 2;  // layer 1
  localparam int unsigned SgCopyAnchorB = 3;  // layer 4
  localparam int unsigned SgCopyAnchorA = 4;  // layer 5

  // What a home barrel link adds for the ownership rule. A spoil refers to
  // the hits of its buffer's share that reached the store before this beat,
  // and is applied ahead of the beat's own hit.
  typedef struct packed {
    logic       left;       // with a hit: held for certain by the left neighbor unless spoiled
    logic       right;      // with a hit: the same for the right neighbor, before the tail count
    logic [1:0] spoil;      // [0] the share's latest hit no longer stands alone, [1] the one before
    buf_t       spoil_buf;
    logic       clean;      // with last: leads non-decreasing, TLAST on a word
    logic [3:0] tail;       // with last: hits whose first word is among the share's last eight
  } ef_own_t;

  // edge former to hit store; end marks the close of this link's share
  typedef struct packed {
    logic    valid;  // data holds a hit
    logic    last;   // this link's share of the event ended, with or without a hit
    logic    cut;    // neighbor list of data.layer was cut
    ef_own_t own;
    ef_hit_t data;
  } ef_out_t;

  // Home hits of one layer that each neighbor holds for certain: left[k]
  // for run address 8 + k, right[k] for the one of the last eight home
  // addresses in bank k.
  typedef struct packed {
    logic [NumBanks-1:0] left;
    logic [NumBanks-1:0] right;
  } sure_t;

  // limits of one bank and layer against which a home word's stored edges
  // decide whether a neighbor receives it
  localparam int unsigned OwnLimitW = PhiW + 2;

  typedef logic signed [OwnLimitW-1:0] own_limit_t;

  typedef struct packed {
    own_limit_t pair;   // home_hi - margin - tol + maxw, at or below a pair's trail
    own_limit_t right;  // home_hi - margin - tol, at or below a single hit's lead
    own_limit_t left;   // home_lo + margin - tol, above the lead
  } own_limits_t;

  // verilator lint_off UNUSEDSIGNAL
  function automatic own_limits_t own_limits(params_t params, int unsigned layer);
    own_limit_t tol;
    own_limit_t width;
    own_limits_t limit;
    logic [NumLayers-1:0][TolW-1:0] tols;
    logic [NumLayers-1:0][TolW-1:0] widths;
    // Icarus reads this package and takes no variable index on a struct member.
    tols = params.tol;
    widths = params.max_width;
    tol = own_limit_t'({1'b0, tols[layer]});
    width = own_limit_t'({1'b0, widths[layer]});
    limit.left =
        own_limit_t'({2'b00, params.home_lo}) + own_limit_t'({2'b00, overlap_margin(layer)}) - tol;
    limit.right =
        own_limit_t'({2'b00, params.home_hi}) - own_limit_t'({2'b00, overlap_margin(layer)}) - tol;
    limit.pair = limit.right + width;
    return limit;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  typedef struct packed {
    logic valid;
    buf_t buffer;
  } buf_strobe_t;

  typedef struct packed {
    logic valid;
    buf_t buffer;
    run_e run;
    phi_t phi;
  } road_req_t;

  typedef struct packed {
    logic valid;
    buf_t buffer;
    run_e run;
    phi_t lo;
    phi_t hi;
  } range_req_t;

  typedef struct packed {
    hit_addr_t start;
    hit_addr_t stop;
  } range_rsp_t;

  typedef struct packed {
    logic      valid;
    buf_t      buffer;
    run_e      run;
    hit_addr_t addr;    // run address
  } quad_req_t;

  typedef struct packed {
    seq_t        seq;
    track_beat_t beat;
  } track_t;

  // fitter to selector, one track or one end-of-event marker per beat
  typedef struct packed {
    seq_t        seq;
    logic        bank;
    logic        last;   // last beat of the event
    logic        empty;  // end marker without a track
    slot_t       order;  // fit order within the event
    track_beat_t beat;   // cls zero
  } fit_out_t;

  // class counts of an event, after its last track
  typedef struct packed {
    logic                       valid;
    seq_t                       seq;
    logic [NumClasses-1:0][5:0] class_count;
  } sel_summary_t;

  // ==========================================================================
  // LANE PICK
  // ==========================================================================
  // eight lanes over the compatible grid points of a seed
  typedef struct packed {
    grid_t base;
    logic  wide;  // lowest to highest compatible point spans more than eight
  } lane_pick_t;

  // A wide pick is centred on its span. A narrow one starts at its lowest
  // point, held back to 24 so that all eight lanes stay on the grid.
  function automatic lane_pick_t pick_lanes(logic [NumGrid-1:0] compat);
    localparam int unsigned CountW = GridW + 1;
    localparam int unsigned MaxBase = NumGrid - NumLanes;
    grid_t                   lowest;
    grid_t                   highest;
    logic       [CountW-1:0] span;
    lane_pick_t              pick;

    lowest  = '0;
    highest = '0;
    for (int point = NumGrid - 1; point >= 0; point--) begin
      if (compat[point]) begin
        lowest = grid_t'(point);
      end
    end
    for (int point = 0; point < NumGrid; point++) begin
      if (compat[point]) begin
        highest = grid_t'(point);
      end
    end

    span      = CountW'(highest) - CountW'(lowest) + CountW'(1);
    pick.wide = span > CountW'(NumLanes);
    if (pick.wide) begin
      pick.base = lowest + grid_t'((span - CountW'(NumLanes)) >> 1);
    end else if (lowest > grid_t'(MaxBase)) begin
      pick.base = grid_t'(MaxBase);
    end else begin
      pick.base = lowest;
    end
    return pick;
  endfunction

endpackage
