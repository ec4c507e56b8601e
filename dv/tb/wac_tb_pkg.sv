package wac_tb_pkg;
  timeunit 1ns;
  timeprecision 100fs;

  import wac_pkg::*;
  import wac_model_pkg::*;
  import wac_detector_pkg::*;

  localparam realtime SettleTime = 0.1ns;  // after the falling edge, before sampling

  localparam int NumTables = 16;  // tables 0 to 15, file names below
  localparam int ArmCycles = 4;  // longest wait for TREADY and PREADY after release
  localparam int ModelHyps = 2;  // hypotheses kept per r-phi stage

  // ==========================================================================
  // TABLE IMAGES
  // ==========================================================================
  class wac_table_set;
    bit [31:0] words[NumTables][$];

    static string file_name[NumTables] = '{
        "param.hex", "geom.hex", "rphi.hex", "seed.hex", "rz.hex", "fit.hex", "aux.hex", "nbr.hex",
        "disk_geom.hex", "disk_nbr.hex", "disk_rphi.hex", "disk_rz.hex", "disk_range.hex",
        "family.hex", "egrid.hex", "disk_fit.hex"
    };

    function bit load(string dir, output string reason);
      for (int id = 0; id < NumTables; id++) begin
        int fd;
        string path = {dir, "/", file_name[id]};
        words[id].delete();
        fd = $fopen(path, "r");
        if (fd == 0) begin
          reason = {"cannot open ", path};
          return 0;
        end
        while (!$feof(fd)) begin
          bit [31:0] word;
          if ($fscanf(fd, "%h\n", word) == 1) words[id].push_back(word);
        end
        $fclose(fd);
        if (words[id].size() == 0) begin
          reason = {path, " is empty"};
          return 0;
        end
      end
      return 1;
    endfunction

    function wac_table_set copy();
      wac_table_set twin = new();
      twin.words = words;
      return twin;
    endfunction

    function int param_field(int index, int msb, int lsb);
      return int'((words[TblParam][index] >> lsb) & ((32'h1 << (msb - lsb + 1)) - 1));
    endfunction

    function int win_in();
      int value = param_field(ParWin, 6, 0);
      return (value > WinMax) ? WinMax : value;
    endfunction

    function int tol(int layer);
      return param_field(ParTol0 + layer, 11, 0);
    endfunction

    function int ztol(int layer);
      return param_field(ParTol0 + layer, 23, 16);
    endfunction

    function int sector_width();
      return param_field(ParSector, 15, 0);
    endfunction

    function int rphi(int layer, int grid);
      return int'($signed(words[TblRphi][32 * layer + grid][15:0]));
    endfunction

    function int rz(int layer, int grid);
      return int'($signed(words[TblRz][32 * layer + grid][15:0]));
    endfunction

    function int z0_min();
      return int'($signed(words[TblParam][ParZ0Min][11:0]));
    endfunction

    function int z0_max();
      return int'($signed(words[TblParam][ParZ0Max][11:0]));
    endfunction

    function int hits_needed(int grid);
      int half = param_field(ParHitThresh, 12, 8);
      return (16 - half <= grid && grid <= 15 + half) ? param_field(ParHitThresh, 2, 0) :
                                                        param_field(ParHitThresh, 6, 4);
    endfunction

    function int pt_limit(int side, int level);
      return param_field(ParPtThresh0 + 4 * side + level, 17, 0);
    endfunction

    function void set_pt_limit(int side, int level, int value);
      words[TblParam][ParPtThresh0+4*side+level] = 32'(value & 32'h3ffff);
    endfunction

    // selector class of a fitted rho, -1 below the lowest threshold
    function int class_of(int rho);
      int side = (rho < 0) ? 0 : 1;
      int magnitude = (rho < 0) ? -rho : rho;
      int level = -1;
      for (int j = 0; j < 4; j++) if (magnitude <= pt_limit(side, j)) level = j;
      return (level < 0) ? -1 : 4 * side + level;
    endfunction

    function int z_origin(int layer, int module_id);
      return int'($signed(words[TblGeom][2*(8*layer+module_id)+1][19:8]));
    endfunction

    function void set_z_origin(int layer, int module_id, int value);
      words[TblGeom][2*(8*layer+module_id)+1][19:8] = 12'(value);
    endfunction

    function void set_phi_origin(int layer, int module_id, int value);
      int entry = 8 * layer + module_id;
      words[TblGeom][2*entry][15:0] = 16'(value);
    endfunction

    function int phi_origin(int layer, int module_id);
      return int'(words[TblGeom][2*(8*layer+module_id)][15:0]);
    endfunction

    // side 0 is the left neighbor
    function int neighbor_origin(int side, int layer, int module_id);
      return int'(words[TblNbr][48*side+8*layer+module_id][15:0]);
    endfunction

    // DISKS
    function int disk_tol(int disk);
      return param_field(ParDiskTol0 + disk, 11, 0);
    endfunction

    function int disk_phi_origin(int disk, int module_id);
      return int'(words[TblDiskGeom][2*(8*disk+module_id)][15:0]);
    endfunction

    function void set_disk_phi_origin(int disk, int module_id, int value);
      words[TblDiskGeom][2*(8*disk+module_id)][15:0] = 16'(value);
    endfunction

    // side 0 is the left neighbor
    function int disk_neighbor_origin(int side, int disk, int module_id);
      return int'(words[TblDiskNbr][40*side+8*disk+module_id][15:0]);
    endfunction

    // Leading and trailing edge of one cluster word, before tolerance. A word
    // of a neighbor link takes its phi origin from table 7.
    function void edges(bit [63:0] word, output int lead, output int trail, input int link = 0);
      int layer = int'(word[53:51]);
      int module_id = int'(word[50:45]);
      int entry = 8 * layer + module_id;
      bit [31:0] g0 = words[TblGeom][2*entry];
      bit [31:0] g1 = words[TblGeom][2*entry+1];
      int pitch = int'(g0[31:16]);
      int origin = int'(g0[15:0]);
      if (link == LinkLeft) origin = neighbor_origin(0, layer, module_id);
      if (link == LinkRight) origin = neighbor_origin(1, layer, module_id);
      lead = origin + (word[44] ? int'(g1[7:0]) : 0) + ((int'(word[43:32]) * pitch) >>> 8);
      lead = lead & 32'hffff;
      trail = (lead + (((int'(word[31:28]) + 1) * pitch) >>> 8)) & 32'hffff;
    endfunction

    // z extent of one cluster word, 12-bit signed and wrapping
    function void z_extent(bit [63:0] word, output int z_lo, output int z_hi);
      int entry = 8 * int'(word[53:51]) + int'(word[50:45]);
      bit [31:0] g1 = words[TblGeom][2*entry+1];
      bit [11:0] low = 12'(int'($signed(g1[19:8])) + int'(word[27:22]) * int'(g1[27:20]));
      bit [11:0] high = 12'(int'($signed(low)) + int'(g1[27:20]));
      z_lo = int'($signed(low));
      z_hi = int'($signed(high));
    endfunction

    // hits of one link share after row merge and tolerance, in emission order
    function void share_hits(bit [63:0] share[$], int link, ref int lead[$], ref int trail[$],
                             ref int layer[$]);
      int z_lo[$], z_hi[$];
      share_points(share, link, lead, trail, z_lo, z_hi, layer);
    endfunction

    // as share_hits, with the z extent of each hit after the z tolerance (that of the earlier
    // word of a merged pair)
    function void share_points(bit [63:0] share[$], int link, ref int lead[$], ref int trail[$],
                               ref int z_lo[$], ref int z_hi[$], ref int layer[$]);
      bit have_pending = 0;
      bit [63:0] pending;
      int pending_lead, pending_trail;
      int offset = (link == LinkLeft) ? -sector_width() : (link == LinkRight) ? sector_width() : 0;
      lead.delete();
      trail.delete();
      z_lo.delete();
      z_hi.delete();
      layer.delete();
      foreach (share[i]) begin
        int l, t;
        bit [63:0] word = share[i];
        if (word[55]) continue;
        edges(word, l, t, link);
        if (have_pending && pending[53:51] == word[53:51] && pending[50:45] == word[50:45] &&
            pending[27:22] == word[27:22] && pending[44] != word[44] &&
            ((pending_lead > l) ? pending_lead : l) < ((pending_trail < t) ? pending_trail : t)) begin
          push_hit(lead, trail, z_lo, z_hi, layer, (pending_lead > l) ? pending_lead : l,
                   (pending_trail < t) ? pending_trail : t, pending, offset);
          have_pending = 0;
        end else begin
          if (have_pending) push_hit(lead, trail, z_lo, z_hi, layer, pending_lead, pending_trail,
                                     pending, offset);
          have_pending = 1;
          pending = word;
          pending_lead = l;
          pending_trail = t;
        end
      end
      if (have_pending)
        push_hit(lead, trail, z_lo, z_hi, layer, pending_lead, pending_trail, pending, offset);
    endfunction

    function void push_hit(ref int lead[$], ref int trail[$], ref int z_lo[$], ref int z_hi[$],
                           ref int layer[$], input int l, input int t, input bit [63:0] word,
                           input int offset);
      int hit_layer = int'(word[53:51]);
      int low, high;
      bit [11:0] wrapped;
      z_extent(word, low, high);
      lead.push_back((l - tol(hit_layer) + offset) & 32'hffff);
      trail.push_back((t + tol(hit_layer) + offset) & 32'hffff);
      wrapped = 12'(low - ztol(hit_layer));
      z_lo.push_back(int'($signed(wrapped)));
      wrapped = 12'(high + ztol(hit_layer));
      z_hi.push_back(int'($signed(wrapped)));
      layer.push_back(hit_layer);
    endfunction

    // ------------------------------------------------------------------------
    // R-Z STAGE OF ONE CANDIDATE
    // ------------------------------------------------------------------------
    // Lane pick from the seed hits and the luminous window, then the layers of
    // apply in order 0 to 5. A layer that would end every lane is left out of
    // kept. Returns 0 when none of the eight lanes starts live.
    function bit rz_lanes(int inner, int anchor, bit [5:0] apply, int z_lo[6], int z_hi[6],
                          output int base, output int mx[8], output int mn[8],
                          output bit [7:0] live, output bit [5:0] kept);
      int lo[NumGrid], hi[NumGrid];
      int first = -1;
      int last = -1;
      kept = '0;
      base = 0;
      live = '0;
      for (int t = 0; t < NumGrid; t++) begin
        lo[t] = z0_min();
        hi[t] = z0_max();
        if (z_lo[inner] - rz(inner, t) > lo[t]) lo[t] = z_lo[inner] - rz(inner, t);
        if (z_lo[anchor] - rz(anchor, t) > lo[t]) lo[t] = z_lo[anchor] - rz(anchor, t);
        if (z_hi[inner] - rz(inner, t) < hi[t]) hi[t] = z_hi[inner] - rz(inner, t);
        if (z_hi[anchor] - rz(anchor, t) < hi[t]) hi[t] = z_hi[anchor] - rz(anchor, t);
        if (hi[t] - lo[t] >= 0) begin
          if (first < 0) first = t;
          last = t;
        end
      end
      if (first < 0) return 0;
      if (last - first + 1 <= NumLanes) base = (first < NumGrid - NumLanes) ? first : NumGrid - NumLanes;
      else base = first + ((last - first + 1 - NumLanes) >> 1);
      for (int k = 0; k < NumLanes; k++) begin
        mx[k] = lo[base+k];
        mn[k] = hi[base+k];
        live[k] = hi[base+k] - lo[base+k] >= 0;
      end
      if (live == '0) return 0;
      for (int layer = 0; layer < NumLayers; layer++) begin
        int next_mx[8], next_mn[8];
        bit [7:0] next_live;
        if (!apply[layer] || layer == inner || layer == anchor) continue;
        for (int k = 0; k < NumLanes; k++) begin
          int shift = rz(layer, base + k);
          next_mx[k] = (z_lo[layer] - shift > mx[k]) ? z_lo[layer] - shift : mx[k];
          next_mn[k] = (z_hi[layer] - shift < mn[k]) ? z_hi[layer] - shift : mn[k];
          next_live[k] = live[k] && next_mn[k] - next_mx[k] >= 0;
        end
        if (next_live == '0) continue;
        mx = next_mx;
        mn = next_mn;
        live = next_live;
        kept[layer] = 1;
      end
      kept[inner] = 1;
      kept[anchor] = 1;
      return 1;
    endfunction

    // Final mask of a candidate with r-phi lane c, zero when it is dropped,
    // and the reported r-z lane.
    function bit [5:0] rz_result(int inner, int anchor, bit [5:0] mask, int z_lo[6], int z_hi[6],
                                 int c, output int cot_lane);
      int base, mx[8], mn[8], best = -1;
      bit [7:0] live;
      bit [5:0] kept;
      cot_lane = -1;
      if (!rz_lanes(inner, anchor, mask, z_lo, z_hi, base, mx, mn, live, kept)) return '0;
      if ($countones(kept) < hits_needed(c)) return '0;
      for (int k = 0; k < NumLanes; k++)
        if (live[k] && (best < 0 || mn[k] - mx[k] > mn[best] - mx[best])) best = k;
      cot_lane = base + best;
      return kept;
    endfunction
  endclass

  // uniform 0 to high as a signed int, so that an offset below zero stays signed
  function automatic int draw(int high);
    return int'($urandom_range(high));
  endfunction

  // ==========================================================================
  // TRACK BEAT FIELDS
  // ==========================================================================
  function automatic int beat_rho(bit [127:0] beat);
    return int'($signed(beat[123:106]));
  endfunction

  function automatic int beat_phi0(bit [127:0] beat);
    return int'($signed(beat[105:88]));
  endfunction

  function automatic int beat_cot(bit [127:0] beat);
    return int'($signed(beat[87:70]));
  endfunction

  function automatic int beat_z0(bit [127:0] beat);
    return int'($signed(beat[69:52]));
  endfunction

  function automatic int beat_chi2(bit [127:0] beat);
    return int'(beat[51:36]);
  endfunction

  function automatic bit [5:0] beat_mask(bit [127:0] beat);
    return beat[35:30];
  endfunction

  function automatic int beat_cls(bit [127:0] beat);
    return int'(beat[29:27]);
  endfunction

  function automatic int beat_rphi_lane(bit [127:0] beat);
    return int'(beat[26:22]);
  endfunction

  function automatic int beat_rz_lane(bit [127:0] beat);
    return int'(beat[21:17]);
  endfunction

  function automatic bit is_track(bit [127:0] beat);
    return beat[127:124] == BeatTrack;
  endfunction

  // ==========================================================================
  // LINK WORDS
  // ==========================================================================
  function automatic bit [63:0] empty_word(bit [7:0] tag, int layer);
    bit [63:0] word = '0;
    word[63:56] = tag;
    word[55]    = 1'b1;
    word[53:51] = 3'(layer);
    return word;
  endfunction

  // home share in contract order: module, then leading edge
  function automatic void sort_home_share(wac_table_set tables, ref bit [63:0] share[$]);
    int key[$];
    bit [63:0] sorted[$];
    foreach (share[i]) begin
      int lead, trail;
      tables.edges(share[i], lead, trail);
      key.push_back(int'(share[i][50:45]) * 65536 + lead);
    end
    while (share.size() > 0) begin
      int best = 0;
      foreach (share[i]) if (key[i] < key[best]) best = i;
      sorted.push_back(share[best]);
      share.delete(best);
      key.delete(best);
    end
    share = sorted;
  endfunction

  // ==========================================================================
  // LINK DRIVER
  // ==========================================================================
  class wac_link_share;
    bit [63:0] words[$];
    longint    earliest;        // first cycle the first word may be presented
    int        stall_pct;       // chance of TVALID low in a cycle
    int        stall_budget;    // stalls left in this share, negative for no limit
    bit        hold_tlast;      // the last word goes without TLAST
    longint    first_cycle = -1;
    longint    last_cycle = -1;
  endclass

  class wac_link_driver;
    int               link;
    virtual wac_tb_if vif;
    wac_link_share    queue[$];
    wac_link_share    current;
    int               index;
    int               taken;  // words taken on this link since the start

    function new(int link, virtual wac_tb_if vif);
      this.link = link;
      this.vif  = vif;
    endfunction

    function bit idle();
      return current == null && queue.size() == 0;
    endfunction

    function void flush();
      queue.delete();
      current = null;
    endfunction

    function void drive(longint cycle);
      bit valid = 0;
      // A share without words leaves the link idle, as on a link that a
      // barrel-only test does not use.
      while (current == null && queue.size() > 0 && cycle >= queue[0].earliest) begin
        current = queue.pop_front();
        index = 0;
        if (current.words.size() == 0) current = null;
      end
      if (current != null) begin
        valid = 1;
        if (current.stall_budget != 0 && current.stall_pct > 0 &&
            $urandom_range(99) < current.stall_pct) begin
          valid = 0;
          if (current.stall_budget > 0) current.stall_budget--;
        end
      end
      vif.link_tvalid[link] = valid;
      if (valid) begin
        vif.link_tdata[link] = current.words[index];
        vif.link_tlast[link] = (index == current.words.size() - 1) && !current.hold_tlast;
      end else begin
        vif.link_tdata[link] = {$urandom, $urandom};
        vif.link_tlast[link] = 1'($urandom);
      end
    endfunction

    function bit sample(longint cycle);
      if (!(vif.link_tvalid[link] && vif.link_tready[link])) return 0;
      taken++;
      if (index == 0) current.first_cycle = cycle;
      index++;
      if (index == current.words.size()) begin
        current.last_cycle = cycle;
        current = null;
      end
      return 1;
    endfunction
  endclass

  // ==========================================================================
  // APB HOST
  // ==========================================================================
  class wac_apb_op;
    bit          write;
    bit [11:0]   addr;
    bit [31:0]   data;
    bit [3:0]    strb = 4'hf;
    bit [31:0]   rdata;
    bit          slverr;
    bit          done;
    longint      cycle;
  endclass

  class wac_apb_host;
    virtual wac_tb_if vif;
    wac_apb_op        queue[$];
    wac_apb_op        current;
    bit               access;

    function new(virtual wac_tb_if vif);
      this.vif = vif;
    endfunction

    function bit idle();
      return current == null && queue.size() == 0;
    endfunction

    function void flush();
      queue.delete();
      current = null;
      access  = 0;
    endfunction

    function void drive(longint cycle);
      if (current != null) begin
        access = 1;
      end else if (queue.size() > 0) begin
        current = queue.pop_front();
        access  = 0;
      end
      vif.pprot = 3'($urandom);
      if (current == null) begin
        vif.psel    = 0;
        vif.penable = 0;
        vif.pwrite  = 1'($urandom);
        vif.paddr   = 12'($urandom);
        vif.pwdata  = $urandom;
        vif.pstrb   = 4'($urandom);
        return;
      end
      vif.psel    = 1;
      vif.penable = access;
      vif.pwrite  = current.write;
      vif.paddr   = current.addr;
      vif.pwdata  = current.write ? current.data : $urandom;
      vif.pstrb   = current.write ? current.strb : 4'h0;
    endfunction

    // returns the op completed in this cycle, if any
    function wac_apb_op sample(longint cycle);
      wac_apb_op op;
      if (current == null || !access || !vif.pready) return null;
      op        = current;
      op.rdata  = vif.prdata;
      op.slverr = vif.pslverr;
      op.done   = 1;
      op.cycle  = cycle;
      current   = null;
      access    = 0;
      return op;
    endfunction
  endclass

  // ==========================================================================
  // TRIGGER RECEIVER
  // ==========================================================================
  class wac_rx_event;
    longint     present_cycle;  // first cycle the header was presented
    bit [127:0] header;
    bit         taken_in_slot;
    bit [127:0] beats[$];       // beats after the header
    longint     last_cycle = -1;

    function int tag();
      return int'(header[123:116]);
    endfunction

    function int ntracks();
      return int'(header[99:94]);
    endfunction

    function int lost();
      return int'(header[107:100]);
    endfunction

    function bit [21:0] flags();
      return header[45:24];
    endfunction

    // disk_trunc[4:0] in bits 5:1, disk_nbr_trunc in bit 0
    function bit [5:0] disk_flags();
      return header[23:18];
    endfunction

    function int class_count(int cls);
      return int'(header[46+6*cls+:6]);
    endfunction

    function bit closed_lost();
      return beats.size() == 1 && beats[0][127:124] == BeatLost;
    endfunction
  endclass

  typedef enum int {
    ReadyAlways,
    ReadyRandom
  } ready_mode_e;

  class wac_trigger_rx;
    virtual wac_tb_if vif;
    ready_mode_e      mode = ReadyAlways;
    int               ready_pct = 70;
    longint           low_from[$];    // forced low, inclusive cycle ranges
    longint           low_to[$];
    wac_rx_event      events[$];
    wac_rx_event      current;
    int               errors;
    string            first_error;

    bit               prev_valid;
    bit               prev_ready;
    bit [127:0]       prev_data;
    bit               prev_last;

    function new(virtual wac_tb_if vif);
      this.vif = vif;
    endfunction

    function void error(string text);
      $display("ERROR rx: %s", text);
      if (errors == 0) first_error = text;
      errors++;
    endfunction

    function void hold_low(longint from, longint to);
      low_from.push_back(from);
      low_to.push_back(to);
    endfunction

    function void drive(longint cycle);
      bit ready = (mode == ReadyAlways) ? 1'b1 : ($urandom_range(99) < ready_pct);
      foreach (low_from[i]) if (cycle >= low_from[i] && cycle <= low_to[i]) ready = 0;
      vif.out_tready = ready;
    endfunction

    function void reset();
      prev_valid = 0;
      current    = null;
    endfunction

    function void sample(longint cycle);
      bit         valid = vif.out_tvalid;
      bit         ready = vif.out_tready;
      bit [127:0] data = vif.out_tdata;
      bit         last = vif.out_tlast;

      if (prev_valid && !prev_ready) begin
        if (!valid) error($sformatf("cycle %0d: TVALID dropped while a beat waited", cycle));
        else if (data != prev_data || last != prev_last)
          error($sformatf("cycle %0d: beat changed while waiting", cycle));
      end

      if (valid && data[127:124] == BeatHeader && !(prev_valid && !prev_ready)) begin
        if (current != null) error($sformatf("cycle %0d: header before the previous TLAST", cycle));
        current = new();
        current.present_cycle = cycle;
        current.header = data;
        current.taken_in_slot = ready;
        events.push_back(current);
        if (last) error($sformatf("cycle %0d: header carries TLAST", cycle));
      end

      if (valid && ready && data[127:124] != BeatHeader) begin
        if (current == null) begin
          error($sformatf("cycle %0d: beat of kind %0d outside an event", cycle, data[127:124]));
        end else begin
          current.beats.push_back(data);
          if (last) begin
            current.last_cycle = cycle;
            current = null;
          end
        end
      end

      prev_valid = valid;
      prev_ready = ready;
      prev_data  = data;
      prev_last  = last;
    endfunction

    function wac_rx_event find(int tag, longint after = 0);
      foreach (events[i]) if (events[i].tag() == tag && events[i].present_cycle >= after) return events[i];
      return null;
    endfunction
  endclass

  // ==========================================================================
  // TRAFFIC SHAPE
  // ==========================================================================
  class wac_traffic;
    int stall_pct;            // random TVALID low inside shares
    int start_lag_max;        // random extra lag of each share start, cycles
    int stall_budget[NumLinks] = '{default: -1};  // stalls per share, negative for no limit
    int lag[NumLinks];        // fixed lag per link, cycles
  endclass

  class wac_sent_event;
    wac_gen_event  ev;
    longint        start;
    longint        t0 = -1;      // first word taken on any link
    wac_link_share shares[NumLinks];

    // first word of the event taken on any link
    function longint first_word();
      longint first = -1;
      foreach (shares[link]) begin
        if (shares[link].first_cycle >= 0 && (first < 0 || shares[link].first_cycle < first))
          first = shares[link].first_cycle;
      end
      return first;
    endfunction

    // every share of the event started after the given cycle, links left
    // idle aside
    function bit taken_after(longint cycle);
      foreach (shares[link])
        if (shares[link].words.size() > 0 && shares[link].first_cycle <= cycle) return 0;
      return 1;
    endfunction
  endclass

  // ==========================================================================
  // ENVIRONMENT
  // ==========================================================================
  class wac_env;
    virtual wac_tb_if vif;
    wac_model         model;
    wac_scoreboard    scoreboard;
    wac_detector      detector;
    wac_table_set     tables[2];
    wac_link_driver   links[NumLinks];
    wac_apb_host      apb;
    wac_trigger_rx    rx;

    string            test_name;
    longint           cycle;
    longint           max_cycles = 200000;
    int               errors;
    string            first_error;
    bit               in_reset;
    longint           reset_assert = -1;   // first cycle with the pin low
    longint           reset_release = -1;
    longint           out_of_reset = -1;
    longint           tready_up = -1;
    longint           pready_up = -1;
    int               reset_link_offers;   // link words presented to the logic in reset
    int               reset_apb_offers;    // APB access cycles presented to the logic in reset
    bit [NumDiskLinks-1:0] link_en;        // LINK_EN as last written without PSLVERR
    bit               store_view;          // the store view is handed to the scoreboard
    bit               store_barrel;        // with the barrel links' hits

    wac_sent_event    sent[$];
    longint           last_word_of_tag[int];
    int               cut_words;
    int               retired_errors;
    int               retired_checked;

    function new(virtual wac_tb_if vif, int unsigned seed);
      this.vif = vif;
      model = new(ModelHyps);
      scoreboard = new(model);
      detector = new(seed);
      foreach (links[link]) links[link] = new(link, vif);
      apb = new(vif);
      rx  = new(vif);
    endfunction

    function void error(string text);
      $display("ERROR tb: cycle %0d: %s", cycle, text);
      if (errors == 0) first_error = text;
      errors++;
    endfunction

    // ------------------------------------------------------------------------
    // CLOCK
    // ------------------------------------------------------------------------
    // Inputs change just after the falling edge and everything is sampled
    // once they settle, so each sample holds what the next rising edge sees,
    // comb APB read data included.
    task tick();
      @(negedge vif.clk);
      cycle++;
      vif.cycle = cycle;
      if (cycle > max_cycles) begin
        $display("FAIL %s: watchdog at cycle %0d", test_name, cycle);
        $finish;
      end

      foreach (links[link]) links[link].drive(cycle);
      apb.drive(cycle);
      rx.drive(cycle);

      #(SettleTime);
      sample();
    endtask

    task wait_cycles(longint count);
      repeat (count) tick();
    endtask

    task wait_until(longint target);
      while (cycle < target) tick();
    endtask

    function void sample();
      wac_apb_op op;
      bit        held = !vif.rst_ni || (in_reset && cycle < reset_release + 2);

      // RESET MONITOR
      // The logic stays in reset for two cycles after the pin rises, and
      // every port must stay closed until then.
      if (held) begin
        if (vif.link_tready != '0)
          error($sformatf("link TREADY 0x%02h in reset", vif.link_tready));
        if (vif.psel && vif.penable && vif.pready)
          error($sformatf("APB access completed in reset, PSLVERR %0b", vif.pslverr));
        else if (vif.pready) error("PREADY high in reset");
        if (vif.out_tvalid) error("output TVALID high in reset");
        reset_link_offers += $countones(vif.link_tvalid);
        reset_apb_offers += int'(vif.psel && vif.penable);
      end else if (reset_assert >= 0 && vif.out_tvalid &&
                   (in_reset || cycle < out_of_reset + Latency)) begin
        // no event taken since the reset can be due yet
        error($sformatf("output beat %032h %0d cycles after reset, before any new event is due",
                        vif.out_tdata, cycle - reset_assert));
      end

      if (!held && in_reset) begin
        if (vif.link_tready == '1 && tready_up < 0) tready_up = cycle;
        if (vif.pready && pready_up < 0) pready_up = cycle;
        if (tready_up >= 0 && pready_up >= 0) begin
          in_reset = 0;
          out_of_reset = (tready_up > pready_up) ? tready_up : pready_up;
          if (tready_up != reset_release + 2 || pready_up != reset_release + 2)
            error($sformatf("TREADY high %0d and PREADY high %0d cycles after the release edge",
                            tready_up - reset_release, pready_up - reset_release));
        end else if (cycle - reset_release > ArmCycles) begin
          error("TREADY or PREADY still low after reset release");
          in_reset = 0;
        end
      end else if (!held) begin
        if (vif.link_tready != '1) error("link TREADY low out of reset");
        if (!vif.pready) error("PREADY low out of reset");
      end

      // link words, link order within the cycle
      for (int link = 0; link < NumLinks; link++) begin
        bit [63:0] word;
        if (!links[link].sample(cycle)) continue;
        word = vif.link_tdata[link];
        model.link_word(cycle, link, word, vif.link_tlast[link]);
        note_word(link, word);
      end

      op = apb.sample(cycle);
      if (op != null && op.write && op.addr[11:2] == RegCtrl[11:2] && op.strb == 4'hf)
        model.ctrl_write(cycle, op.data);
      if (op != null && op.write && op.addr[11:2] == RegLinkEn[11:2] && !op.slverr) begin
        model.link_en_write(cycle, op.data);
        link_en = op.data[NumDiskLinks-1:0];
      end

      model.end_cycle(cycle);
      if (store_view && !held) store_sample();

      rx.sample(cycle);
      scoreboard.out_cycle(cycle, vif.out_tvalid, vif.out_tready, vif.out_tdata, vif.out_tlast);
    endfunction

    // The store view goes to the scoreboard after the cycle's link words.
    function void store_sample();
      ef_out_t ef_out[NumLinks];
      run_t    disk_run[NumBufs][NumDisks][NumEnds];
      foreach (ef_out[link]) ef_out[link] = vif.ef_out[link];
      foreach (disk_run[buffer, disk, side])
        disk_run[buffer][disk][side] = vif.disk_run[buffer][disk][side];
      scoreboard.store_cycle(cycle, ef_out, disk_run);
    endfunction

    // store view check from now on, also for the model after a reset
    function void watch_store(bit barrel_links = 1);
      store_view = 1;
      store_barrel = barrel_links;
      scoreboard.check_store(barrel_links);
    endfunction

    function void note_word(int link, bit [63:0] word);
      int tag = int'(word[63:56]);
      if (word[54]) cut_words++;
      if (!last_word_of_tag.exists(tag) || cycle - last_word_of_tag[tag] > 2 * Latency) begin
        foreach (sent[i]) begin
          if (sent[i].ev.tag == tag && sent[i].t0 < 0) begin
            sent[i].t0 = cycle;
            break;
          end
        end
      end
      last_word_of_tag[tag] = cycle;
    endfunction

    // ------------------------------------------------------------------------
    // RESET
    // ------------------------------------------------------------------------
    // The pin changes away from the clock edges. Traffic queued after the
    // assertion is presented while the logic is in reset.
    task assert_reset();
      #(0.3ns);
      vif.rst_ni = 0;
      in_reset = 1;
      reset_assert = cycle + 1;
      tready_up = -1;
      pready_up = -1;
      reset_link_offers = 0;
      reset_apb_offers = 0;
      link_en = '0;
      foreach (links[link]) links[link].flush();
      apb.flush();
      rx.reset();
    endtask

    task release_reset();
      #(0.5ns);
      vif.rst_ni = 1;
      reset_release = cycle;  // first rising clock edge that sees the pin high
      while (in_reset) tick();
    endtask

    task reset(int cycles);
      assert_reset();
      wait_cycles(cycles);
      release_reset();
    endtask

    // fresh model and scoreboard, for a reset in mid-traffic
    function void restart_model();
      retired_errors  += scoreboard.errors;
      retired_checked += scoreboard.events_checked;
      model = new(ModelHyps);
      scoreboard = new(model);
      if (store_view) scoreboard.check_store(store_barrel);
    endfunction

    // ------------------------------------------------------------------------
    // APB
    // ------------------------------------------------------------------------
    function wac_apb_op post(bit write, bit [11:0] addr, bit [31:0] data = 0, bit [3:0] strb = 4'hf);
      wac_apb_op op = new();
      op.write = write;
      op.addr  = addr;
      op.data  = data;
      op.strb  = strb;
      apb.queue.push_back(op);
      return op;
    endfunction

    task wait_op(wac_apb_op op);
      while (!op.done) tick();
    endtask

    task write(bit [11:0] addr, bit [31:0] data, bit expect_err = 0);
      wac_apb_op op = post(1, addr, data);
      wait_op(op);
      if (op.slverr != expect_err)
        error($sformatf("write 0x%03h = 0x%08h: PSLVERR %0b, expected %0b", addr, data, op.slverr,
                        expect_err));
    endtask

    task read(bit [11:0] addr, output bit [31:0] data, input bit expect_err = 0);
      wac_apb_op op = post(0, addr);
      wait_op(op);
      data = op.rdata;
      if (op.slverr != expect_err)
        error($sformatf("read 0x%03h: PSLVERR %0b, expected %0b", addr, op.slverr, expect_err));
    endtask

    task read_counter(int index, output bit [31:0] value);
      read(RegCount0 + 12'(4 * index), value);
    endtask

    task read_counters(output int unsigned values[]);
      wac_apb_op ops[$];
      values = new[NumCounters];
      for (int index = 0; index < NumCounters; index++)
        ops.push_back(post(0, RegCount0 + 12'(4 * index)));
      wait_op(ops[$]);
      foreach (ops[index]) begin
        values[index] = ops[index].rdata;
        if (ops[index].slverr) error($sformatf("COUNT[%0d] read with PSLVERR", index));
      end
    endtask

    // The run script defines WAC_CHECK_COUNTERS unless the counter
    // comparison is switched off.
    task check_counters();
      int unsigned values[];
      read_counters(values);
`ifdef WAC_CHECK_COUNTERS
      scoreboard.check_counters(values);
`else
      $display("INFO counters read but not compared: %p", values);
`endif
    endtask

    // Table words from addr on, written over APB and handed to the model.
    task write_table(bit bank, int id, int addr, bit [31:0] values[$], bit expect_err = 0);
      wac_apb_op ops[$];
      void'(post(1, RegTblSel, {23'd0, bank, 4'd0, 4'(id)}));
      void'(post(1, RegTblAddr, 32'(addr)));
      foreach (values[i]) ops.push_back(post(1, RegTblData, values[i]));
      wait_op(ops[$]);
      foreach (ops[i]) begin
        if (ops[i].slverr != expect_err) begin
          error($sformatf("table %0d bank %0d word %0d: PSLVERR %0b, expected %0b", id, bank,
                          addr + i, ops[i].slverr, expect_err));
          return;
        end
      end
      if (expect_err) return;
      foreach (values[i]) tables[bank].words[id][addr+i] = values[i];
      model.load_table(bank, id, tables[bank].words[id]);
    endtask

    // The model's result for an event run alone under a table set.
    function wac_result probe(wac_table_set set, bit [63:0] words[NumLinks][$]);
      wac_model       twin = new(ModelHyps);
      wac_event_words event_words = new();
      wac_result      result = new();
      for (int id = 0; id < NumTables; id++) twin.load_table(0, id, set.words[id]);
      foreach (words[link]) event_words.words[link] = words[link];
      twin.run_event(0, event_words, result);
      return result;
    endfunction

    task load_bank(bit bank, wac_table_set set, bit readback = 0);
      for (int id = 0; id < NumTables; id++) begin
        wac_apb_op ops[$];
        bit [31:0] written[$];
        void'(post(1, RegTblSel, {23'd0, bank, 4'd0, 4'(id)}));
        void'(post(1, RegTblAddr, 0));
        foreach (set.words[id][i]) ops.push_back(post(1, RegTblData, set.words[id][i]));
        wait_op(ops[$]);
        foreach (ops[i]) begin
          if (ops[i].slverr) begin
            error($sformatf("table %0d bank %0d word %0d: PSLVERR on load", id, bank, i));
            break;
          end
        end
        written = set.words[id];
        model.load_table(bank, id, written);
        if (readback) begin
          ops.delete();
          void'(post(1, RegTblAddr, 0));
          foreach (set.words[id][i]) ops.push_back(post(0, RegTblData));
          wait_op(ops[$]);
          foreach (ops[i]) begin
            if (ops[i].slverr || ops[i].rdata != set.words[id][i]) begin
              error($sformatf("table %0d bank %0d word %0d: read 0x%08h, wrote 0x%08h", id, bank,
                              i, ops[i].rdata, set.words[id][i]));
              break;
            end
          end
        end
      end
    endtask

    // ------------------------------------------------------------------------
    // EVENTS
    // ------------------------------------------------------------------------
    function wac_gen_event new_event(bit [7:0] tag);
      wac_gen_event ev = new();
      ev.tag = tag;
      detector.make_event(ev);
      return ev;
    endfunction

    function wac_sent_event send(wac_gen_event ev, longint start, wac_traffic traffic);
      wac_sent_event record = new();
      record.ev = ev;
      record.start = start;
      for (int link = 0; link < NumLinks; link++) begin
        wac_link_share share = new();
        share.words = ev.words[link];
        share.earliest = start + traffic.lag[link];
        if (traffic.start_lag_max > 0) share.earliest += $urandom_range(traffic.start_lag_max, 0);
        share.stall_pct = traffic.stall_pct;
        share.stall_budget = traffic.stall_budget[link];
        links[link].queue.push_back(share);
        record.shares[link] = share;
      end
      sent.push_back(record);
      return record;
    endfunction

    // empty shares on every enabled link, so that every link arms after enable
    function wac_sent_event send_empty(bit [7:0] tag, longint start);
      wac_gen_event ev = new();
      wac_traffic   plain = new();
      ev.tag = tag;
      for (int link = 0; link < NumLinks; link++) begin
        if (link >= NumBarrelLinks && !link_en[link-NumBarrelLinks]) continue;
        ev.words[link].push_back(empty_word(tag, (link < NumHome) ? link :
                                                 (link >= LinkDisk0 && link < LinkDiskLeft) ?
                                                 link - LinkDisk0 : 0));
      end
      return send(ev, start, plain);
    endfunction

    function bit links_idle();
      foreach (links[link]) if (!links[link].idle()) return 0;
      return 1;
    endfunction

    task drain(longint extra = 80);
      longint last_t0 = 0;
      while (!links_idle()) tick();
      foreach (sent[i]) if (sent[i].t0 > last_t0) last_t0 = sent[i].t0;
      wait_until(last_t0 + Latency + extra);
      while (!apb.idle()) tick();
    endtask

    task wait_t0(wac_sent_event record);
      while (record.t0 < 0) tick();
    endtask
  endclass

endpackage
