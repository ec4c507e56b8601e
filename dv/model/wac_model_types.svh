// ============================================================================
// HEADER FIELDS
// ============================================================================
localparam int HeaderFlagsLsb = 18;  // flags occupy header bits 45:18
localparam int NumFlags = 28;

// flag bits, counted from header bit 18, as in evt_flags_t
localparam int FlagTrunc0 = 22;  // trunc[5:0] in 27:22
localparam int FlagNbrTrunc = 21;
localparam int FlagLateWord = 20;
localparam int FlagOrderErr = 19;
localparam int FlagEarlyPrev = 18;
localparam int FlagOverrunPrev = 17;
localparam int FlagNoTlast = 16;
localparam int FlagSeedCut = 15;
localparam int FlagSeedWide = 14;
localparam int FlagThirdHit = 13;
localparam int FlagCandCut = 12;
localparam int FlagHypDrop = 11;
localparam int FlagXsecDrop = 10;
localparam int FlagRzDrop = 9;
localparam int FlagKeptCut = 8;
localparam int FlagSelCut = 7;
localparam int FlagLateCand = 6;
localparam int FlagDiskTrunc0 = 1;  // disk_trunc[4:0] in 5:1
localparam int FlagDiskNbrTrunc = 0;

localparam int HitReadSpan = 80;  // hit reads of an event end at S_SEED + 80
localparam int NbrListMax = 16;  // neighbor candidates an event keeps for duplicate removal

typedef bit [NumFlags-1:0] model_flags_t;
typedef bit [OutW-1:0] beat_t;

// ============================================================================
// BEAT BUILDERS
// ============================================================================
// Beats are built from explicit bit positions and not from the packed structs
// of wac_pkg, so a format slip in either one shows up as a mismatch.
function automatic beat_t make_header(bit [7:0] tag, bit [7:0] seq, bit [7:0] lost, int ntracks,
                                      model_flags_t flags, bit [6*NumClasses-1:0] class_count = '0);
  beat_t beat = '0;
  beat[127:124] = BeatHeader;
  beat[123:116] = tag;
  beat[115:108] = seq;
  beat[107:100] = lost;
  beat[99:94] = 6'(ntracks);
  beat[93:46] = class_count;
  beat[HeaderFlagsLsb+:NumFlags] = flags;
  return beat;
endfunction

function automatic beat_t make_close(beat_e kind, bit [7:0] tag, bit [7:0] seq);
  beat_t beat = '0;
  beat[127:124] = kind;
  beat[123:116] = tag;
  beat[115:108] = seq;
  return beat;
endfunction

// ============================================================================
// ARITHMETIC
// ============================================================================
function automatic int sat16(int value);
  if (value < 0) return 0;
  if (value > 65535) return 65535;
  return value;
endfunction

function automatic int wrap16(int value);
  return value & 32'hffff;
endfunction

function automatic int bin_of(int phi);
  return phi >> BinShift;
endfunction

function automatic int max_int(int a, int b);
  return (a > b) ? a : b;
endfunction

function automatic int min_int(int a, int b);
  return (a < b) ? a : b;
endfunction

function automatic int count_ones(bit [NumLayers-1:0] mask);
  int ones = 0;
  for (int i = 0; i < NumLayers; i++) ones += int'(mask[i]);
  return ones;
endfunction

// ============================================================================
// CONTRACT CLASSES
// ============================================================================
typedef class wac_tables;
typedef class wac_track;

class wac_expected;
  longint t0;
  longint release_cycle;
  bit [7:0] tag;
  bit [7:0] seq;
  bit [127:0] header;  // lost field zero
  bit [127:0] tracks[$];
  wac_track track_data[$];  // the model's track behind each beat
  wac_tables tables;  // the event's bank
  int result_buffer = -1;  // -1 until taken, -2 when refused
endclass

class wac_event_words;
  bit [63:0] words[NumLinks][$];
  bit split[NumLinks][$];  // a cluster of another event came on the link before this word
  bit [NumLinks-1:0] tlast_with_word = '1;  // the share's TLAST end left the ingest with its word
endclass

class wac_track_info;
  bit [127:0] beat;
  bit has_hit[NumLayers];
  bit [63:0] hit_word[NumLayers];  // earlier word of a merged pair
  int link[NumLayers];
  int pair;
endclass

class wac_result;
  wac_track_info tracks[$];
  int num_seeds;
  int num_cands;  // candidates past redundancy and the cap, neighbor candidates included
  model_flags_t flags;  // header flags, bit 0 is header bit 18
  int class_count[NumClasses];
endclass

// ============================================================================
// EVENT DATA
// ============================================================================
class wac_hit;
  int lead;
  int trail;
  int z_lo;
  int z_hi;
  src_e src;
  int link;
  bit [63:0] word;
  int layer;  // disk number on a disk link
  int module_id;
  int zseg;  // r segment on a disk link
  bit row;
  bit disk;
  bit end_minus;
  int first_word;  // share position of the first word, home barrel hits
  bit paired;  // formed by the row merge from two words
  bit alone;  // no word next to it in its share could change how it is formed

  function wac_hit copy();
    wac_hit twin = new();
    twin.lead = lead;
    twin.trail = trail;
    twin.z_lo = z_lo;
    twin.z_hi = z_hi;
    twin.src = src;
    twin.link = link;
    twin.word = word;
    twin.layer = layer;
    twin.module_id = module_id;
    twin.zseg = zseg;
    twin.row = row;
    twin.disk = disk;
    twin.end_minus = end_minus;
    twin.first_word = first_word;
    twin.paired = paired;
    twin.alone = alone;
    return twin;
  endfunction
endclass

typedef class wac_road;

class wac_seed;
  int pair;
  int inner_layer;
  int anchor_layer;
  int inner_addr;
  int anchor_addr;
  int base;
  bit [NumLanes-1:0] live;
  bit wide;
  int step;
  int slot;
  wac_road road;  // null when the seed ended at entry
  src_e side = SrcHome;  // neighbor whose anchor the seed is on
endclass

// one anchor's share of an engine's work, offered to the seed steps
class wac_seed_item;
  int anchor_addr;
  int anchor_index;  // position of the anchor in its engine's walk
  wac_seed seeds[$];
  int no_cot;  // pairs refused for want of a cot(theta) point
endclass

// road windows and lookups of one seed, fixed at pipeline entry
class wac_road;
  int cot_base;
  int cot_lo[NumLanes];  // z0 interval of each cot(theta) lane, from the seed hits
  int cot_hi[NumLanes];
  bit [NumLanes-1:0] cot_live;
  bit read[NumLayers];
  int win_lo[NumLayers];
  int win_hi[NumLayers];
  int zwin_lo[NumLayers];
  int zwin_hi[NumLayers];
  int first_addr[NumLayers];  // first of the road reads
  int hit_a[NumLayers];  // -1 when absent
  int hit_b[NumLayers];
  bit third[NumLayers];
  int overlap[NumLayers][$];  // read hits that overlap in phi, usable in z or not
  int usable[NumLayers][$];  // read hits that overlap in phi and meet the z window
endclass

class wac_hyp;
  int mx[NumLanes];
  int mn[NumLanes];
  bit [NumLanes-1:0] live;
  bit [NumLayers-1:0] mask;
  int addr[NumLayers];
  int taken_addr;  // hit taken at the current stage, -1 for a skip

  function wac_hyp copy();
    wac_hyp twin = new();
    twin.mx = mx;
    twin.mn = mn;
    twin.live = live;
    twin.mask = mask;
    twin.addr = addr;
    twin.taken_addr = taken_addr;
    return twin;
  endfunction

  function int num_live();
    int lanes = 0;
    for (int k = 0; k < NumLanes; k++) lanes += int'(live[k]);
    return lanes;
  endfunction

  // widest lane among the allowed live lanes, lowest k on a tie, -1 if none
  function int best_lane(bit [NumLanes-1:0] allowed);
    int best = -1;
    for (int k = 0; k < NumLanes; k++) begin
      if (!(live[k] && allowed[k])) continue;
      if (best < 0 || mn[k] - mx[k] > mn[best] - mx[best]) best = k;
    end
    return best;
  endfunction
endclass

class wac_cand;
  wac_seed seed;
  wac_road road;
  int pair;
  bit [NumLayers-1:0] mask;
  int addr[NumLayers];
  int lane;  // grid point of the best lane
  int mx;
  int mn;
  int centre[NumLayers];
  int z_lo[NumLayers];
  int z_hi[NumLayers];
  bit [1:0] copied;  // [0] the left neighbor holds every hit for certain, [1] the right
endclass
