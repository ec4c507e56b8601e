package tb_hit_store_pkg;
  import wac_pkg::*;
  import wac_model_pkg::*;

  localparam int NumStores = NumLayers;
  localparam int NumRuns = 3;  // run_e: barrel, negative end, positive end
  localparam int ReadyDelay = 8;  // index strobe to the first read
  localparam int HomeLo = 16'h4000;  // home range of the generated leads
  localparam int HomeHi = 16'hc000;
  localparam int PerBinMax = RoadReads;  // so that a road read per bin reads every hit

  // disk d sits in store 5 - d
  function automatic int disk_of_store(int store);
    return NumDisks - store;
  endfunction

  // end index of the model and of disk_run_o, the end_minus of the run
  function automatic int end_of_run(run_e run);
    return int'(run == RunMinus);
  endfunction

  // ==========================================================================
  // ONE BEAT OF AN EDGE FORMER
  // ==========================================================================
  class store_beat;
    longint cycle;
    longint index_cycle;  // of the beat's event
    ef_out_t out;
  endclass

  // ==========================================================================
  // ONE EVENT
  // ==========================================================================
  class store_event;
    int seq;
    int buffer;
    longint t0;
    longint s;
    longint open_cycle;
    longint index_cycle;
    longint read_end;  // the buffer's next open, or the end of the test
    bit late;  // every link ends its share in the cycle before the index strobe
    bit full_reads;  // a road read at every bin of every run
    bit [NumDiskLinks-1:0] link_en = '1;  // a masked disk link sends nothing, not even a share end

    wac_hit hits[NumLinks][$];  // in emission order
    bit last_alone[NumLinks];  // the share ends with a beat that carries no hit
    bit cut_layer[NumLinks][NumLayers];  // cut set on the beats of this layer or disk
    store_beat beats[NumLinks][$];
    wac_event_proc model;

    bit read_mark[NumStores][NumRuns][StoreMax];
    int reads_done;
    bit sure_checked[NumStores];

    // Words of each home barrel share, by hit in emission order and by word
    // (algorithm note, "Candidates that a neighbor copies"). above[k] and
    // pairs[k] compare word k with word k - 1. inside_left and inside_right
    // stand for the margin tests that the edge former folds in.
    int words[NumHome][$];
    int first[NumHome][$];
    bit inside_left[NumHome][$];
    bit inside_right[NumHome][$];
    bit above[NumHome][$];
    bit pairs[NumHome][$];
    bit share_clean[NumHome];

    function int share_words(int link);
      return words[link].size() == 0 ? 0 : first[link][$] + words[link][$];
    endfunction

    function bit above_at(int link, int k);
      return (k <= 0 || k >= share_words(link)) ? 1'b1 : above[link][k];
    endfunction

    function bit pairs_at(int link, int k);
      return (k <= 0 || k >= share_words(link)) ? 1'b0 : pairs[link][k];
    endfunction

    // the terms of the note that the words up to hit i's last word decide
    function bit alone_early(int link, int i);
      int f = first[link][i];
      int l = f + words[link][i] - 1;
      return above_at(link, f - 1) && above_at(link, f) && !pairs_at(link, f) && above_at(link, l);
    endfunction

    function bit alone(int link, int i);
      int l = first[link][i] + words[link][i] - 1;
      return alone_early(link, i) && above_at(link, l + 1) && !pairs_at(link, l + 1)
          && above_at(link, l + 2);
    endfunction

    function bit held_left(int link, int i);
      return share_clean[link] && alone(link, i) && inside_left[link][i]
          && first[link][i] + words[link][i] <= int'(MaxNbr);
    endfunction

    function bit held_right(int link, int i);
      return share_clean[link] && alone(link, i) && inside_right[link][i]
          && share_words(link) - first[link][i] <= int'(MaxNbr);
    endfunction

    // hit whose words hold word k, or the number of hits past the end
    function int hit_of_word(int link, int k);
      foreach (first[link][i]) if (k < first[link][i] + words[link][i]) return i;
      return words[link].size();
    endfunction

    // The terms of hit i that a later word decides, as far as the words of
    // hit j decide them. The edge former sends them as a spoil with hit j.
    function bit later_terms(int link, int i, int j);
      int l = first[link][i] + words[link][i] - 1;
      bit terms = 1'b1;
      if (i < 0 || j >= words[link].size()) return 1'b1;
      if (hit_of_word(link, l + 1) == j) terms &= above_at(link, l + 1) && !pairs_at(link, l + 1);
      if (hit_of_word(link, l + 2) == j) terms &= above_at(link, l + 2);
      return terms;
    endfunction

    // What the home edge former sends with beat j of a share: the hit's
    // bits so far, spoils of the two hits before it and, on the last beat,
    // the clean bit and the tail count.
    function ef_own_t own_beat(int link, int j, bit last);
      ef_own_t own = '0;
      own.spoil_buf = buf_t'(buffer);
      if (j < words[link].size()) begin
        own.left  = alone_early(link, j) && inside_left[link][j]
                 && first[link][j] + words[link][j] <= int'(MaxNbr);
        own.right = alone_early(link, j) && inside_right[link][j];
        own.spoil[0] = !later_terms(link, j - 1, j);
        own.spoil[1] = !later_terms(link, j - 2, j);
      end
      if (last) begin
        int tail = 0;
        foreach (first[link][i]) tail += int'(first[link][i] >= share_words(link) - int'(MaxNbr));
        own.clean = share_clean[link];
        own.tail  = 4'(tail);
      end
      return own;
    endfunction

    function bit masked(int link);
      return link >= int'(LinkDisk0) && !link_en[link-int'(LinkDisk0)];
    endfunction

    // A masked link's hits and cut marks are taken out, since no beat
    // carries them.
    function void mask_links(bit [NumDiskLinks-1:0] enables);
      link_en = enables;
      for (int link = int'(LinkDisk0); link < NumLinks; link++) begin
        if (!masked(link)) continue;
        hits[link].delete();
        foreach (cut_layer[link][layer]) cut_layer[link][layer] = 1'b0;
      end
    endfunction

    // The model runs on the emitted hits, in the order of each link.
    function void run_model();
      wac_tables tables = new();
      model = new(tables, 1);
      for (int link = 0; link < NumLinks; link++) foreach (hits[link][i]) model.take(hits[link][i]);
      model.build_store();
      model.build_index();
      model.build_disk_runs();
    endfunction

    function int num_beats(int link);
      return hits[link].size() + int'(last_alone[link]);
    endfunction

    // BOUNDS AND CONTENTS OF A RUN, IN RUN ADDRESSES
    function int run_start(int store, run_e run);
      if (run == RunBarrel) return model.run_start[store];
      return model.disk_start[disk_of_store(store)][end_of_run(run)];
    endfunction

    function int run_stop(int store, run_e run);
      if (run == RunBarrel) return model.run_stop[store];
      return model.disk_stop[disk_of_store(store)][end_of_run(run)];
    endfunction

    function int run_home_end(int store, run_e run);
      if (run == RunBarrel) return model.home_end[store];
      return model.disk_home_end[disk_of_store(store)][end_of_run(run)];
    endfunction

    function int run_index(int store, run_e run, int bin);
      if (run == RunBarrel) return model.index[store][bin];
      return model.disk_index[disk_of_store(store)][end_of_run(run)][bin];
    endfunction

    function wac_hit run_hit(int store, run_e run, int addr);
      if (run == RunBarrel) return (addr < int'(RunMax)) ? model.store[store][addr] : null;
      if (addr >= int'(StoreMax)) return null;
      return model.disk_store[disk_of_store(store)][end_of_run(run)][addr];
    endfunction

    // A disk neighbor's cut marks both end runs of its disk.
    function bit cut_of(int store, run_e run, src_e side);
      if (run == RunBarrel) return cut_layer[(side == SrcLeft) ? LinkLeft : LinkRight][store];
      return cut_layer[(side == SrcLeft) ? LinkDiskLeft : LinkDiskRight][disk_of_store(store)];
    endfunction

    function bit expect_order_err();
      return model.counts[CntOrderErr] != 0;
    endfunction
  endclass

  // ==========================================================================
  // STIMULUS
  // ==========================================================================
  class store_env;
    int unsigned rng_state;
    int pair_percent = 30;  // home hits of two words
    int tie_percent = 10;  // words that lie on the word before them
    int partner_percent = 10;  // words that could pair with the word before them
    int unclean_percent = 10;  // shares with a falling lead
    int per_bin[NumStores][NumRuns][NumBins];  // generated leads of the event being built

    function new(int unsigned seed_value);
      rng_state = seed_value | 1;
      for (int i = 0; i < 8; i++) void'(rand32());
    endfunction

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

    function bit chance(int percent);
      return rand_range(0, 99) < percent;
    endfunction

    // STORE AND RUN OF A LINK'S HIT
    function int store_of(int link, int layer);
      return (link >= int'(LinkDisk0)) ? int'(NumDisks) - layer : layer;
    endfunction

    function int run_of(int link, bit end_minus);
      if (link < int'(LinkDisk0)) return int'(RunBarrel);
      return end_minus ? int'(RunMinus) : int'(RunPlus);
    endfunction

    // A lead near the wanted value whose bin still has room in the run,
    // searched in the direction of the stream.
    function int free_lead(int store, int run, int want, bit falling);
      int lead = want & 16'hffff;
      for (int tries = 0; tries < 4096; tries++) begin
        if (per_bin[store][run][lead >> BinShift] < PerBinMax) break;
        lead = (falling ? lead - 1 - rand_range(0, 600) : lead + 1 + rand_range(0, 600)) & 16'hffff;
      end
      per_bin[store][run][lead >> BinShift]++;
      return lead;
    endfunction

    // One stream of n hits into one run, in the order of its source: rising
    // leads for home and right, falling for left. A broken hit is put out of
    // that order on purpose.
    function void add_stream(store_event ev, int link, int layer, bit end_minus, src_e src, int n,
                             int spread, int error_percent);
      int store = store_of(link, layer);
      int run = run_of(link, end_minus);
      int lead;
      int step = (n > 0) ? spread / n : spread;

      case (src)
        SrcLeft:  lead = HomeLo + rand_range(0, 3000);
        SrcRight: lead = HomeHi - rand_range(0, 3000);
        default:  lead = HomeLo + rand_range(0, 2000);
      endcase

      for (int i = 0; i < n; i++) begin
        wac_hit hit = new();
        int move = rand_range(0, 2 * step);
        bit broken = i > 0 && chance(error_percent);
        if (src == SrcLeft) move = -move;
        if (broken) move = (src == SrcLeft) ? rand_range(1, 900) : -rand_range(1, 900);
        hit.lead = free_lead(store, run, lead + move, src == SrcLeft);
        // a broken hit leaves the stream's lead where it was
        if (!broken) lead = hit.lead;
        hit.trail = (hit.lead + rand_range(0, 700)) & 16'hffff;
        hit.src = src;
        hit.link = link;
        hit.layer = layer;
        hit.disk = link >= int'(LinkDisk0);
        hit.end_minus = hit.disk && end_minus;
        if (hit.disk) begin
          hit.z_lo = rand_range(0, NumRSeg - 1);
          hit.z_hi = hit.z_lo + 1;
        end else begin
          hit.z_lo = rand_range(-2048, 2047);
          hit.z_hi = rand_range(-2048, 2047);
        end
        ev.hits[link].push_back(hit);
      end
    endfunction

    // Hit counts of one event. The disk home share's 64 hits are split
    // between the ends, and so are a disk neighbor's 8 per disk.
    function void fill_event(store_event ev, int home_max, int nbr_max, int spread,
                             int error_percent, int end_error_percent, bit caps);
      foreach (per_bin[store, run, bin]) per_bin[store][run][bin] = 0;

      for (int layer = 0; layer < NumLayers; layer++) begin
        int n = caps ? home_max : rand_range(0, home_max);
        add_stream(ev, layer, layer, 1'b0, SrcHome, n, spread, error_percent);
      end
      for (int side = 0; side < 2; side++) begin
        int link = (side == 0) ? LinkLeft : LinkRight;
        for (int layer = 0; layer < NumLayers; layer++) begin
          int n = caps ? nbr_max : rand_range(0, nbr_max);
          add_stream(ev, link, layer, 1'b0, side ? SrcRight : SrcLeft, n, 3000, error_percent);
          ev.cut_layer[link][layer] = n > 0 && chance(30);
        end
      end

      for (int disk = 0; disk < NumDisks; disk++) begin
        int link = LinkDisk0 + disk;
        int n = caps ? home_max : rand_range(0, home_max);
        int n_minus = split(n);
        add_stream(ev, link, disk, 1'b0, SrcHome, n - n_minus, spread, error_percent);
        add_stream(ev, link, disk, 1'b1, SrcHome, n_minus, spread, error_percent);
        if (n_minus > 0 && n < home_max && chance(end_error_percent))
          add_stream(ev, link, disk, 1'b0, SrcHome, 1, spread, 0);
      end
      for (int side = 0; side < 2; side++) begin
        int link = (side == 0) ? LinkDiskLeft : LinkDiskRight;
        for (int disk = 0; disk < NumDisks; disk++) begin
          int n = caps ? nbr_max : rand_range(0, nbr_max);
          int n_minus = split(n);
          add_stream(ev, link, disk, 1'b0, side ? SrcRight : SrcLeft, n - n_minus, 3000,
                     error_percent);
          add_stream(ev, link, disk, 1'b1, side ? SrcRight : SrcLeft, n_minus, 3000,
                     error_percent);
          if (n_minus > 0 && n < nbr_max && chance(end_error_percent))
            add_stream(ev, link, disk, 1'b0, side ? SrcRight : SrcLeft, 1, 3000, 0);
          ev.cut_layer[link][disk] = n > 0 && chance(30);
        end
      end
    endfunction

    // Disk shares at their caps with the two ends as full as they can be: the
    // 64 home hits at one end, one neighbor's 8 at the same end and the
    // other neighbor's 8 at the other end, so that the runs touch.
    function void fill_ends_at_caps(store_event ev, int spread);
      foreach (per_bin[store, run, bin]) per_bin[store][run][bin] = 0;
      for (int disk = 0; disk < NumDisks; disk++) begin
        bit home_minus = chance(50);
        bit right_with_home = chance(50);
        bit left_minus = right_with_home ? !home_minus : home_minus;
        bit right_minus = right_with_home ? home_minus : !home_minus;
        add_stream(ev, LinkDisk0 + disk, disk, home_minus, SrcHome, MaxHome, spread, 0);
        add_stream(ev, LinkDiskLeft, disk, left_minus, SrcLeft, MaxNbr, 3000, 0);
        add_stream(ev, LinkDiskRight, disk, right_minus, SrcRight, MaxNbr, 3000, 0);
        ev.cut_layer[LinkDiskLeft][disk] = 1'b1;
        ev.cut_layer[LinkDiskRight][disk] = 1'b1;
      end
      for (int layer = 0; layer < NumLayers; layer++) begin
        add_stream(ev, layer, layer, 1'b0, SrcHome, MaxHome, spread, 0);
        add_stream(ev, LinkLeft, layer, 1'b0, SrcLeft, MaxNbr, 3000, 0);
        add_stream(ev, LinkRight, layer, 1'b0, SrcRight, MaxNbr, 3000, 0);
      end
    endfunction

    // Negative-end count of a share, all at one end in a third of the cases.
    function int split(int n);
      case (rand_range(0, 5))
        0: return 0;
        1: return n;
        default: return rand_range(0, n);
      endcase
    endfunction

    // Words of a home barrel share, for the ownership bits of its beats.
    function void plan_words(store_event ev, int link);
      int k = 0;
      ev.words[link].delete();
      ev.first[link].delete();
      ev.inside_left[link].delete();
      ev.inside_right[link].delete();
      ev.above[link].delete();
      ev.pairs[link].delete();
      foreach (ev.hits[link][i]) begin
        int w = chance(pair_percent) ? 2 : 1;
        ev.words[link].push_back(w);
        ev.first[link].push_back(k);
        ev.inside_left[link].push_back(chance(70));
        ev.inside_right[link].push_back(chance(70));
        for (int word = 0; word < w; word++) begin
          ev.above[link].push_back(!chance(tie_percent));
          ev.pairs[link].push_back(word == 1 || chance(partner_percent));
        end
        k += w;
      end
      ev.share_clean[link] = !chance(unclean_percent);
    endfunction

    // ========================================================================
    // BEAT TIMES
    // ========================================================================
    // A link's share takes cycles first to last, with the hits spread at
    // random over the cycles in between. Knuth's selection sampling picks
    // which cycles.
    function void place_beats(store_event ev, int link, longint first, longint last);
      int n = ev.num_beats(link);
      int hit_index = 0;
      int need = n - 1;

      if (link < int'(NumHome)) plan_words(ev, link);
      if (n == 0) return;
      for (longint cycle = first; cycle < last && need > 0; cycle++) begin
        if (longint'(rand32() % 1000) * (last - cycle) < longint'(need) * 1000) begin
          add_beat(ev, link, cycle, hit_index, 1'b0);
          hit_index++;
          need--;
        end
      end
      add_beat(ev, link, last, hit_index, 1'b1);
    endfunction

    function void add_beat(store_event ev, int link, longint cycle, int hit_index, bit last);
      store_beat beat = new();
      ef_out_t out = ef_out_t'({rand32(), rand32(), rand32()});
      int layer;

      beat.cycle = cycle;
      beat.index_cycle = ev.index_cycle;
      out.valid = hit_index < ev.hits[link].size();
      out.last = last;
      out.data.seq = seq_t'(ev.seq);
      out.data.buffer = buf_t'(ev.buffer);
      if (out.valid) begin
        wac_hit hit = ev.hits[link][hit_index];
        layer = hit.layer;
        out.data.disk = hit.disk;
        out.data.end_minus = hit.end_minus;
        out.data.layer = layer_t'(hit.layer);
        out.data.hit.lead = phi_t'(hit.lead);
        out.data.hit.trail = phi_t'(hit.trail);
        out.data.hit.z_lo = z_t'(hit.z_lo);
        out.data.hit.z_hi = z_t'(hit.z_hi);
        out.data.hit.src = hit.src;
        out.data.hit.spare = '0;
        out.cut = ev.cut_layer[link][layer];
      end else begin
        // a share end without a hit names the link's own layer or disk
        out.data.disk = link >= int'(LinkDisk0);
        out.data.layer = layer_t'((link < int'(NumHome)) ? link :
                                  (link >= int'(LinkDisk0) && link < int'(LinkDiskLeft)) ?
                                  link - int'(LinkDisk0) : 0);
        out.cut = 1'b0;
      end
      out.own = (link < int'(NumHome)) ? ev.own_beat(link, hit_index, last) : '0;
      beat.out = out;
      ev.beats[link].push_back(beat);
    endfunction
  endclass

endpackage
