// Tag framing of one cycle of link words over two event slots.
module wac_ingest_framer
  import wac_pkg::*;
#(
    localparam int unsigned NumSlots = 2,
    localparam int unsigned EntryW = $clog2(MaxInFlight),
    localparam int unsigned NumShareEnds = 2 * NumSlots + 2
) (
    input logic clk_i,
    // The disable iff of the assertion macros counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // registered link words
    input logic       [NumLinks-1:0] valid_i,
    input link_word_t [NumLinks-1:0] word_i,
    input logic       [NumLinks-1:0] last_i,
    input logic       [NumLinks-1:0] enabled_i,       // takes part in framing, masked links do not
    input logic       [NumLinks-1:0] enabled_next_i,  // the same for the next cycle
    input logic                      enable_i,
    input logic                      bank_i,
    input logic       [         6:0] window_i,        // W_IN, 1 to 80
    input tag_t       [NumLinks-1:0] next_tag_i,      // tags of the words at the ports

    // state of the event timer
    input logic                   early_i,
    input logic                   overrun_i,
    input seq_t                   open_seq_i,
    input buf_t                   open_buf_i,
    input logic [     EntryW-1:0] open_entry_i,
    input logic [MaxInFlight-1:0] entry_valid_i,
    input tag_t [MaxInFlight-1:0] entry_tag_i,
    input logic [MaxInFlight-1:0] entry_release_i,  // released in this cycle
    input logic                   next_held_i,      // released tag in the next cycle
    input tag_t                   next_held_tag_i,

    // requests to the event timer
    output logic                                  alloc_o,
    output tag_t                                  alloc_tag_o,
    output evt_flags_t                            alloc_flags_o,
    output evt_flags_t                            open_flags_o,
    output logic       [NumSlots-1:0]             flag_valid_o,
    output logic       [NumSlots-1:0][EntryW-1:0] flag_entry_o,
    output evt_flags_t [NumSlots-1:0]             flag_bits_o,
    output logic                                  late_o,

    // per link outcome, the last end applies after the word and the others before it
    output logic     [NumLinks-1:0]                   fwd_valid_o,
    output seq_t     [NumLinks-1:0]                   fwd_seq_o,
    output buf_t     [NumLinks-1:0]                   fwd_buf_o,
    output logic     [NumLinks-1:0]                   fwd_bank_o,
    output logic     [NumLinks-1:0][NumShareEnds-1:0] end_valid_o,
    output seq_t     [NumLinks-1:0][NumShareEnds-1:0] end_seq_o,
    output buf_t     [NumLinks-1:0][NumShareEnds-1:0] end_buf_o,
    output cnt_inc_t                                  cnt_inc_o
);

  localparam int unsigned HomeCountW = $clog2(MaxHome + 1);
  localparam int unsigned NbrCountW = $clog2(MaxNbr + 1);
  localparam int unsigned HistoryDepth = 4;
  localparam int unsigned LastLink = NumLinks - 1;
  localparam int unsigned NumPreEnds = NumShareEnds - 1;
  localparam int unsigned NumOpens = 3;  // first, second and reopened event

  // kept cluster words of an event's shares, disks over both ends
  typedef struct packed {
    logic [NumHome-1:0][HomeCountW-1:0]                home;
    logic [NumSides-1:0][NumLayers-1:0][NbrCountW-1:0] nbr;
    logic [NumDisks-1:0][HomeCountW-1:0]               disk;
    logic [NumSides-1:0][NumDisks-1:0][NbrCountW-1:0]  disk_nbr;
  } counts_t;

  typedef struct packed {
    logic                open;
    logic                accepted;
    logic                disabled;  // opened while the block was disabled
    logic [6:0]          left;      // window cycles still to come
    tag_t                tag;
    logic [EntryW-1:0]   entry;
    seq_t                seq;
    buf_t                buffer;
    logic                bank;
    logic [NumLinks-1:0] ended;
    counts_t             count;
  } slot_t;

  function automatic logic [NumLinks-1:0] below(int unsigned link);
    return NumLinks'((1 << link) - 1);
  endfunction

  function automatic logic [NumLinks-1:0] through(int unsigned link);
    return NumLinks'((2 << link) - 1);
  endfunction

  function automatic logic [HistoryDepth-1:0] kept(int unsigned pushes);
    return HistoryDepth'((1 << (HistoryDepth - pushes)) - 1);
  endfunction

  // home links, barrel and disk, cap the whole share
  function automatic logic home_link(int unsigned link);
    return (link < NumHome) || (link >= LinkDisk0 && link < LinkDiskLeft);
  endfunction

  // whether the count of a link's word is full, per layer or disk on a neighbor link
  function automatic logic at_cap(counts_t count, int unsigned link, layer_t layer);
    if (link < NumHome) begin
      return count.home[link] == HomeCountW'(MaxHome);
    end else if (link < NumBarrelLinks) begin
      return count.nbr[link-LinkLeft][layer] == NbrCountW'(MaxNbr);
    end else if (link < LinkDiskLeft) begin
      return count.disk[link-LinkDisk0] == HomeCountW'(MaxHome);
    end else begin
      return count.disk_nbr[link-LinkDiskLeft][layer] == NbrCountW'(MaxNbr);
    end
  endfunction

  function automatic counts_t counted(counts_t count, int unsigned link, layer_t layer);
    counts_t next;
    next = count;
    if (link < NumHome) begin
      next.home[link] = count.home[link] + 1'b1;
    end else if (link < NumBarrelLinks) begin
      next.nbr[link-LinkLeft][layer] = count.nbr[link-LinkLeft][layer] + 1'b1;
    end else if (link < LinkDiskLeft) begin
      next.disk[link-LinkDisk0] = count.disk[link-LinkDisk0] + 1'b1;
    end else begin
      next.disk_nbr[link-LinkDiskLeft][layer] = count.disk_nbr[link-LinkDiskLeft][layer] + 1'b1;
    end
    return next;
  endfunction

  // ==========================================================================
  // STATE
  // ==========================================================================
  slot_t [    NumSlots-1:0]                   slot_q;
  slot_t [    NumSlots-1:0]                   slot_d;
  logic                                       older_q;  // older of two open slots
  logic                                       older_d;
  tag_t  [HistoryDepth-1:0]                   history_q;  // last framed tags, newest first
  tag_t  [HistoryDepth-1:0]                   history_d;
  logic  [HistoryDepth-1:0]                   history_valid_q;
  logic  [HistoryDepth-1:0]                   history_valid_d;
  logic                                       early_pending_q;
  logic                                       early_pending_d;
  logic                                       overrun_pending_q;
  logic                                       overrun_pending_d;
  logic  [    NumSlots-1:0]                   live_q;  // open, window left or held behind the older
  logic  [    NumSlots-1:0]                   live_d;
  logic  [    NumSlots-1:0]                   wait_q;  // newer slot held open behind the older
  logic  [    NumSlots-1:0]                   wait_d;

  // ==========================================================================
  // STEP 1 LOOKUP
  // ==========================================================================
  // The tags of the next cycle's words are looked up a cycle early, among the
  // events that stay in flight and the history as it stands. The framing
  // cycle then adds the events that opened in between, which are the newest
  // tags of the history, the accepted one among them. This keeps the compares
  // against the in-flight table off the opening decision.
  logic  [    NumLinks-1:0]                   in_flight_d;
  logic  [    NumLinks-1:0]                   in_flight_q;  // apart from the last opened events
  logic  [    NumLinks-1:0][HistoryDepth-1:0] framed_d;
  logic  [    NumLinks-1:0][HistoryDepth-1:0] framed_q;  // against the history a cycle back
  logic  [             1:0]                   pushes_d;
  logic  [             1:0]                   pushes_q;  // events opened in the cycle before
  logic  [    NumOpens-1:0]                   accepted_at_d;
  logic  [    NumOpens-1:0]                   accepted_at_q;  // history place of the accepted one

  always_comb begin
    for (int k = 0; k < NumLinks; k++) begin
      in_flight_d[k] = next_held_i && (next_tag_i[k] == next_held_tag_i);
      for (int e = 0; e < MaxInFlight; e++) begin
        in_flight_d[k] |= entry_valid_i[e] && !entry_release_i[e]
                        && (next_tag_i[k] == entry_tag_i[e]);
      end
      for (int h = 0; h < HistoryDepth; h++) begin
        framed_d[k][h] = history_valid_q[h] && (next_tag_i[k] == history_q[h]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    in_flight_q <= in_flight_d;
    framed_q    <= framed_d;
  end

  // ==========================================================================
  // WORD AND TAG MATCHES
  // ==========================================================================
  logic [NumSlots-1:0]                   slot_wait;
  logic [NumSlots-1:0]                   slot_live;
  logic [NumSlots-1:0]                   slot_expire;
  logic [NumSlots-1:0][    NumLinks-1:0] unfinished;  // share of a live slot not yet ended
  logic [NumLinks-1:0][    NumLinks-1:0] same_tag;
  logic [NumLinks-1:0][    NumSlots-1:0] slot_match;  // tag of a slot open at cycle start
  logic [NumLinks-1:0][    NumSlots-1:0] slot_join;  // step 3 into such a slot
  logic [NumLinks-1:0]                   any_join;
  logic [NumLinks-1:0]                   any_match;
  logic [NumLinks-1:0]                   known;  // open or in flight
  logic [NumLinks-1:0][    NumOpens-1:0] fresh;  // newest history tags, pushed a cycle back
  logic [NumLinks-1:0][HistoryDepth-1:0] framed;
  logic [NumOpens-1:0]                   pushed_mask;
  logic [NumLinks-1:0][    NumOpens-1:0] cand;  // opens at step 5 after n openings
  logic [NumLinks-1:0]                   step2;  // before any opening in this cycle
  logic [NumLinks-1:0]                   cluster;
  logic [NumLinks-1:0]                   malformed;

  assign pushed_mask = NumOpens'((1 << pushes_q) - 1);

  always_comb begin
    // Events close in t0 order. A newer slot whose window has run out, or
    // whose shares have all ended, stays open until the cycle after the older
    // slot closes, so no share end can overtake an older share on its link.
    for (int s = 0; s < NumSlots; s++) begin
      slot_wait[s]   = wait_q[s];
      slot_live[s]   = live_q[s];
      slot_expire[s] = slot_q[s].open && !live_q[s];
      unfinished[s]  = {NumLinks{live_q[s]}} & ~slot_q[s].ended;
    end

    for (int k = 0; k < NumLinks; k++) begin
      for (int j = 0; j < NumLinks; j++) begin
        same_tag[j][k] = valid_i[j] && valid_i[k] && (word_i[j].tag == word_i[k].tag);
      end

      for (int s = 0; s < NumSlots; s++) begin
        slot_match[k][s] = valid_i[k] && slot_live[s] && (word_i[k].tag == slot_q[s].tag);
        slot_join[k][s]  = slot_match[k][s] && !slot_q[s].ended[k];
      end
      any_join[k]  = |slot_join[k];
      any_match[k] = |slot_match[k];

      for (int h = 0; h < NumOpens; h++) begin
        fresh[k][h] = word_i[k].tag == history_q[h];
      end
      known[k]  = |slot_match[k] || in_flight_q[k] || |(fresh[k] & accepted_at_q);
      framed[k] = (framed_q[k] << pushes_q) | HistoryDepth'(fresh[k] & pushed_mask);

      // Every opening in this cycle pushes the oldest framed tag out of the
      // history for the links above it.
      for (int n = 0; n < NumOpens; n++) begin
        cand[k][n] = valid_i[k] && !known[k] && !(|(framed[k] & kept(n)));
      end

      // Step 1 leaves a word of a framed or in-flight tag out of step 2.
      // A word of a slot that lower links close in this cycle is late as
      // well, but the only share it could end is the newer slot's, which the
      // held ends below spare anyway.
      step2[k]   = any_match[k] || cand[k][0];

      cluster[k] = !word_i[k].empty;
      if (k < NumHome) begin
        malformed[k] = (word_i[k].layer != layer_t'(k)) || (word_i[k].module_id >= 6'(NumModules));
      end else if (k < NumBarrelLinks) begin
        malformed[k] = (word_i[k].layer >= layer_t'(NumLayers))
                     || (word_i[k].module_id >= 6'(NumModules));
      end else begin
        malformed[k] = !word_i[k].disk || (word_i[k].module_id >= 6'(NumModules))
                     || (word_i[k].zseg >= ZSegW'(NumRSeg));
        if (k < LinkDiskLeft) begin
          malformed[k] |= word_i[k].layer != layer_t'(k - LinkDisk0);
        end else begin
          malformed[k] |= word_i[k].layer >= layer_t'(NumDisks);
        end
      end
    end
  end

  // The highest enabled link is the last to see an event opened by link 0,
  // so only it can reopen the slot that event frees.
  logic [NumLinks-1:0] last_link;
  tag_t                last_tag;

  always_comb begin
    last_tag = '0;
    for (int k = 0; k < NumLinks; k++) begin
      last_link[k] = enabled_i[k] && !(|(enabled_i & ~through(k)));
      last_tag |= {TagW{last_link[k]}} & word_i[k].tag;
    end
  end

  // ==========================================================================
  // FORCED ENDS IN OPEN SLOTS
  // ==========================================================================
  // Both slots are first taken as the older one, which needs no age. The
  // newer slot then holds the shares of links whose word has the older slot's
  // tag. This keeps the age select off the free-slot search.
  logic [NumLinks-1:0][NumSlots-1:0] forced_base;
  logic [NumSlots-1:0][NumLinks-1:0] end_base;
  logic [NumSlots-1:0][NumLinks-1:0] held;
  logic [NumSlots-1:0][NumLinks-1:0] pushed_end;  // once an opening below pushes the tag out

  always_comb begin
    for (int k = 0; k < NumLinks; k++) begin
      for (int s = 0; s < NumSlots; s++) begin
        forced_base[k][s] = step2[k] && unfinished[s][k] && !slot_match[k][s];
        end_base[s][k] = forced_base[k][s] || (slot_join[k][s] && last_i[k]);
        held[s][k] = forced_base[k][s] && (older_q != 1'(s)) && slot_match[k][1-s];
        pushed_end[s][k] = cand[k][1] && !cand[k][0] && unfinished[s][k];
      end
    end
  end

  // ==========================================================================
  // OPENINGS
  // ==========================================================================
  // A slot is free for an opener once every share has ended, counting the
  // ends made below it and its own forced end, and no older slot is open. A
  // slot that is not live has no unfinished share.
  logic [NumLinks-1:0][NumSlots-1:0] free;
  logic [NumLinks-1:0][NumLinks-1:0] free_second;  // other slot, after opener i
  tag_t [NumLinks-1:0]               tag;
  logic                              first_found;
  logic                              first_slot;
  tag_t                              first_tag;
  logic [NumLinks-1:0]               after_first;
  logic [NumLinks-1:0]               after_second;
  logic [NumLinks-1:0]               in_first;
  logic [NumLinks-1:0]               forced_first;
  logic                              first_closes;
  logic                              second_found;
  tag_t                              second_tag;
  logic [NumLinks-1:0]               in_second;
  logic [NumLinks-1:0]               forced_second;
  logic                              reopen;
  logic                              idle;  // no slot open at cycle start

  always_comb begin
    idle = !slot_q[0].open && !slot_q[1].open;
    for (int k = 0; k < NumLinks; k++) begin
      tag[k] = word_i[k].tag;
      for (int s = 0; s < NumSlots; s++) begin
        free[k][s] = !slot_wait[s] && &(~unfinished[s] | (end_base[s] & through(k))) &&
            !(|(held[s] & through(k)));
      end
    end

    // The second event opens in the slot that the first opener left. For
    // that search the links above the first opener also end the shares of
    // words whose tag the opening pushed out of the history.
    for (int i = 0; i < NumLinks; i++) begin
      for (int k = 0; k < NumLinks; k++) begin
        logic [NumSlots-1:0] free_after;

        for (int s = 0; s < NumSlots; s++) begin
          free_after[s] = !slot_wait[s]
              && &(~unfinished[s] | ((end_base[s] | (pushed_end[s] & ~through(i))) & through(k))) &&
              !(|(held[s] & through(k)));
        end
        free_second[i][k] = free[i][0] ? free_after[1] : free_after[0];
      end
    end
  end

  wac_ingest_opener u_opener (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enabled_i      (enabled_i),
      .last_link_i    (last_link),
      .tag_i          (tag),
      .last_i         (last_i),
      .same_tag_i     (same_tag),
      .cand_i         (cand),
      .free_i         (free),
      .free_second_i  (free_second),
      .idle_i         (idle),
      .first_found_o  (first_found),
      .first_slot_o   (first_slot),
      .first_tag_o    (first_tag),
      .after_first_o  (after_first),
      .in_first_o     (in_first),
      .forced_first_o (forced_first),
      .first_closes_o (first_closes),
      .second_found_o (second_found),
      .second_tag_o   (second_tag),
      .after_second_o (after_second),
      .in_second_o    (in_second),
      .forced_second_o(forced_second),
      .reopen_o       (reopen)
  );

  // ==========================================================================
  // LINK OUTCOME
  // ==========================================================================
  logic                accept_first;
  logic                early_first;
  logic                overrun_first;
  logic                early_second;
  logic                overrun_second;
  logic                early_reopen;
  logic                overrun_reopen;
  logic [NumLinks-1:0] in_reopen;
  logic [NumLinks-1:0] unplaced;  // late by framing, in any state of the block
  logic [NumLinks-1:0] late;
  logic [NumLinks-1:0] absorbed;  // by an event opened while disabled
  logic [NumLinks-1:0] dropped;  // disabled drop

  // Events opened while the block is disabled are neither accepted nor
  // early. Events opened after the first one in a cycle share its verdict,
  // so they are early when it is accepted.
  assign accept_first   = first_found && enable_i && !early_i && !overrun_i;
  assign early_first    = first_found && enable_i && early_i;
  assign overrun_first  = first_found && enable_i && !early_i && overrun_i;
  assign early_second   = second_found && enable_i && (early_i || !overrun_i);
  assign overrun_second = second_found && enable_i && !early_i && overrun_i;
  assign early_reopen   = reopen && enable_i && (early_i || !overrun_i);
  assign overrun_reopen = reopen && enable_i && !early_i && overrun_i;
  assign in_reopen      = last_link & {NumLinks{reopen}};

  always_comb begin
    for (int k = 0; k < NumLinks; k++) begin
      absorbed[k] = 1'b0;
      for (int s = 0; s < NumSlots; s++) begin
        absorbed[k] |= slot_join[k][s] && slot_q[s].disabled;
      end
      unplaced[k] = valid_i[k] && !any_join[k] && !in_first[k] && !in_second[k] && !in_reopen[k];
      late[k] = enable_i && unplaced[k];
      dropped[k] = absorbed[k] || (!enable_i && valid_i[k] && !any_join[k]);
    end
  end

  // step 2 after the openings
  // A word whose tag only an opening below pushed out of the history takes
  // step 2 as a new tag. It matches no slot, so none of its ends is held.
  logic [NumLinks-1:0]               pushed;
  logic [NumLinks-1:0][NumSlots-1:0] forced;
  logic [NumSlots-1:0][NumLinks-1:0] end_exist;

  always_comb begin
    for (int k = 0; k < NumLinks; k++) begin
      pushed[k] = !step2[k] && ((cand[k][1] && after_first[k]) || (cand[k][2] && after_second[k]));
      for (int s = 0; s < NumSlots; s++) begin
        forced[k][s] = (forced_base[k][s] && !held[s][k]) || (pushed[k] && unfinished[s][k]);
        end_exist[s][k] = forced[k][s] || (slot_join[k][s] && last_i[k]);
      end
    end
  end

  // ==========================================================================
  // CHECKS AND CAPS
  // ==========================================================================
  logic [NumLinks-1:0]               order_err;
  logic [NumLinks-1:0]               home_trunc;  // barrel or disk home link
  logic [NumLinks-1:0]               nbr_trunc;  // barrel or disk neighbor link
  logic [NumLinks-1:0][NumSlots-1:0] keep_join;

  always_comb begin
    for (int k = 0; k < NumLinks; k++) begin
      logic accepted_word;
      logic full;

      accepted_word = in_first[k] && accept_first;
      full          = 1'b0;
      for (int s = 0; s < NumSlots; s++) begin
        if (slot_join[k][s]) begin
          accepted_word = slot_q[s].accepted;
          full          = at_cap(slot_q[s].count, k, word_i[k].layer);
        end
      end

      order_err[k]   = accepted_word && cluster[k] && malformed[k];
      home_trunc[k]  = accepted_word && cluster[k] && !malformed[k] && full && home_link(k);
      nbr_trunc[k]   = accepted_word && cluster[k] && !malformed[k] && full && !home_link(k);
      fwd_valid_o[k] = accepted_word && cluster[k] && !malformed[k] && !full;
      for (int s = 0; s < NumSlots; s++) begin
        keep_join[k][s] = slot_join[k][s] && cluster[k] && !malformed[k] && !full;
      end

      fwd_seq_o[k]  = open_seq_i;
      fwd_buf_o[k]  = open_buf_i;
      fwd_bank_o[k] = bank_i;
      for (int s = 0; s < NumSlots; s++) begin
        if (slot_join[k][s]) begin
          fwd_seq_o[k]  = slot_q[s].seq;
          fwd_buf_o[k]  = slot_q[s].buffer;
          fwd_bank_o[k] = slot_q[s].bank;
        end
      end
    end
  end

  // ==========================================================================
  // ENDS AND FLAGS
  // ==========================================================================
  // Ends before the word come from the window close and from step 2 in the
  // slots open at cycle start, older first, then from step 2 in the event
  // opened below. At most two of all ends belong to accepted events.
  logic [NumSlots-1:0] slot_by_age;  // older slot first

  assign slot_by_age = {!older_q, older_q};

  always_comb begin
    for (int k = 0; k < NumLinks; k++) begin
      for (int a = 0; a < NumSlots; a++) begin
        end_valid_o[k][a] = slot_expire[slot_by_age[a]] && slot_q[slot_by_age[a]].accepted
                          && !slot_q[slot_by_age[a]].ended[k];
        end_valid_o[k][NumSlots+a] = forced[k][slot_by_age[a]] && slot_q[slot_by_age[a]].accepted;
        end_seq_o[k][a] = slot_q[slot_by_age[a]].seq;
        end_buf_o[k][a] = slot_q[slot_by_age[a]].buffer;
        end_seq_o[k][NumSlots+a] = slot_q[slot_by_age[a]].seq;
        end_buf_o[k][NumSlots+a] = slot_q[slot_by_age[a]].buffer;
      end
      end_valid_o[k][NumPreEnds-1]   = forced_first[k] && accept_first;
      end_seq_o[k][NumPreEnds-1]     = open_seq_i;
      end_buf_o[k][NumPreEnds-1]     = open_buf_i;

      end_valid_o[k][NumShareEnds-1] = last_i[k] && in_first[k] && accept_first;
      end_seq_o[k][NumShareEnds-1]   = open_seq_i;
      end_buf_o[k][NumShareEnds-1]   = open_buf_i;
      for (int s = 0; s < NumSlots; s++) begin
        if (slot_join[k][s]) begin
          end_valid_o[k][NumShareEnds-1] = last_i[k] && slot_q[s].accepted;
          end_seq_o[k][NumShareEnds-1]   = slot_q[s].seq;
          end_buf_o[k][NumShareEnds-1]   = slot_q[s].buffer;
        end
      end
    end
  end

  logic [NumSlots-1:0] no_tlast;

  // Event flags of the open slots. They are worked out from the joins alone,
  // apart from the new event's outcome, and sent in every cycle of an
  // accepted slot, because ORing no flag changes nothing.
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      flag_bits_o[s] = '0;
      for (int k = 0; k < NumLinks; k++) begin
        if (slot_join[k][s] && cluster[k]) begin
          if (malformed[k]) begin
            flag_bits_o[s].order_err = 1'b1;
          end else if (at_cap(slot_q[s].count, k, word_i[k].layer)) begin
            if (k < NumHome) begin
              flag_bits_o[s].trunc[k] = 1'b1;
            end else if (k < NumBarrelLinks) begin
              flag_bits_o[s].nbr_trunc = 1'b1;
            end else if (k < LinkDiskLeft) begin
              flag_bits_o[s].disk_trunc[k-LinkDisk0] = 1'b1;
            end else begin
              flag_bits_o[s].disk_nbr_trunc = 1'b1;
            end
          end
        end
        flag_bits_o[s].no_tlast |= forced[k][s];
      end
      flag_valid_o[s] = slot_q[s].open && slot_q[s].accepted;
      no_tlast[s]     = flag_bits_o[s].no_tlast;
      flag_entry_o[s] = slot_q[s].entry;
    end

    alloc_o                    = accept_first;
    alloc_tag_o                = first_tag;
    alloc_flags_o              = '0;
    alloc_flags_o.early_prev   = early_pending_q;
    alloc_flags_o.overrun_prev = overrun_pending_q;

    // Flags of the new event raised in its first cycle go a cycle later, to
    // keep the descriptor write short.
    open_flags_o               = '0;
    open_flags_o.order_err     = |(order_err & in_first);
    open_flags_o.late_word     = |(late & after_first);
    open_flags_o.no_tlast      = |forced_first;

    late_o                     = |(late & ~(after_first &{NumLinks{accept_first}}));
  end

  // ==========================================================================
  // COUNTERS
  // ==========================================================================
  // The outcome bits are registered and summed a cycle later, because the sums
  // would otherwise sit behind the whole framing decision.
  typedef struct packed {
    logic [NumLinks-1:0]               home_trunc;
    logic [NumLinks-1:0]               nbr_trunc;
    logic [NumLinks-1:0]               late;
    logic [NumLinks-1:0]               order_err;
    logic [NumLinks-1:0]               dropped;
    logic [NumLinks-1:0][NumSlots-1:0] forced;
    logic [NumLinks-1:0]               forced_first;
    logic [NumLinks-1:0]               forced_second;
    logic [NumOpens-1:0]               early;
    logic [NumOpens-1:0]               overrun;
    logic                              accepted;
  } tally_t;

  tally_t                              tally_q;
  logic   [NumLinks-1:0][NumSlots-1:0] forced_counted;

  // A forced end of a share of an event opened while disabled counts nowhere.
  always_comb begin
    for (int k = 0; k < NumLinks; k++) begin
      for (int s = 0; s < NumSlots; s++) begin
        forced_counted[k][s] = forced[k][s] && !slot_q[s].disabled;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tally_q <= '0;
    end else begin
      tally_q <= '{
          home_trunc: home_trunc,
          nbr_trunc : nbr_trunc,
          late      : late,
          order_err : order_err,
          dropped   : dropped,
          forced    : forced_counted,
          forced_first: forced_first & {NumLinks{enable_i}},
          forced_second: forced_second & {NumLinks{enable_i}},
          early     : {early_reopen, early_second, early_first},
          overrun   : {overrun_reopen, overrun_second, overrun_first},
          accepted  : accept_first
      };
    end
  end

  always_comb begin
    cnt_inc_o = '0;
    for (int k = 0; k < NumLinks; k++) begin
      if (k < NumBarrelLinks) begin
        cnt_inc_o[CntClusterTrunc] += CntIncW'(tally_q.home_trunc[k]);
        cnt_inc_o[CntNbrTrunc] += CntIncW'(tally_q.nbr_trunc[k]);
      end else begin
        cnt_inc_o[CntDiskTrunc] += CntIncW'(tally_q.home_trunc[k]);
        cnt_inc_o[CntDiskNbrTrunc] += CntIncW'(tally_q.nbr_trunc[k]);
      end
      cnt_inc_o[CntLateWord] += CntIncW'(tally_q.late[k]);
      cnt_inc_o[CntOrderErr] += CntIncW'(tally_q.order_err[k]);
      cnt_inc_o[CntDisabledDrop] += CntIncW'(tally_q.dropped[k]);
      for (int s = 0; s < NumSlots; s++) begin
        cnt_inc_o[CntNoTlast] += CntIncW'(tally_q.forced[k][s]);
      end
      cnt_inc_o[CntNoTlast] += CntIncW'(tally_q.forced_first[k]);
      cnt_inc_o[CntNoTlast] += CntIncW'(tally_q.forced_second[k]);
    end
    for (int i = 0; i < NumOpens; i++) begin
      cnt_inc_o[CntEarly] += CntIncW'(tally_q.early[i]);
      cnt_inc_o[CntOverrun] += CntIncW'(tally_q.overrun[i]);
    end
    cnt_inc_o[CntEvents] = CntIncW'(tally_q.accepted);
  end

  // ==========================================================================
  // NEXT STATE
  // ==========================================================================
  logic [6:0] window_left;

  assign window_left = window_i - 7'd1;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      logic [NumLinks-1:0] members;
      logic [NumLinks-1:0] forced_here;
      logic                opened;
      logic                vacant;

      slot_d[s] = slot_q[s];

      // These fields are the same for every event opened in this cycle, so a
      // vacant slot takes them without waiting for the opening search. Only
      // an accepted event reads its counts, and that is the first one.
      vacant = !slot_wait[s] && &(~unfinished[s] | end_exist[s]);
      if (vacant) begin
        slot_d[s].left   = window_left;
        slot_d[s].entry  = open_entry_i;
        slot_d[s].seq    = open_seq_i;
        slot_d[s].buffer = open_buf_i;
        slot_d[s].bank   = bank_i;
        slot_d[s].count  = '0;
        for (int k = 0; k < NumLinks; k++) begin
          if (in_first[k] && cluster[k] && !malformed[k]) begin
            slot_d[s].count = counted(slot_d[s].count, k, word_i[k].layer);
          end
        end
      end else begin
        if (slot_q[s].left != '0) begin
          slot_d[s].left = slot_q[s].left - 7'd1;
        end
        for (int k = 0; k < NumLinks; k++) begin
          if (keep_join[k][s]) begin
            slot_d[s].count = counted(slot_d[s].count, k, word_i[k].layer);
          end
        end
      end
      slot_d[s].ended = slot_q[s].ended | end_exist[s];
      slot_d[s].open  = slot_live[s] && !vacant;

      // new event in this slot, the reopened one replacing the first
      opened          = 1'b0;
      members         = '0;
      forced_here     = '0;
      if (first_found && first_slot == 1'(s)) begin
        opened             = 1'b1;
        members            = in_first;
        forced_here        = forced_first;
        slot_d[s].accepted = accept_first;
        slot_d[s].disabled = !enable_i;
        slot_d[s].tag      = first_tag;
      end
      if (second_found && first_slot != 1'(s)) begin
        opened             = 1'b1;
        members            = in_second;
        forced_here        = forced_second;
        slot_d[s].accepted = 1'b0;
        slot_d[s].disabled = !enable_i;
        slot_d[s].tag      = second_tag;
      end
      if (reopen && first_slot == 1'(s)) begin
        members            = in_reopen;
        forced_here        = '0;
        slot_d[s].accepted = 1'b0;
        slot_d[s].disabled = !enable_i;
        slot_d[s].tag      = last_tag;
      end
      if (opened) begin
        slot_d[s].ended = (members & last_i) | forced_here | ~enabled_i;
        slot_d[s].open  = !(first_closes && first_slot == 1'(s) && !reopen);
      end

      // A LINK_EN write can only meet an event opened while disabled. A
      // newly masked share ends as the write takes effect, and a newly
      // enabled one stays ended from the open.
      slot_d[s].ended |= ~enabled_next_i;
    end

    // age of the slots
    older_d = older_q;
    if (first_found) begin
      older_d = (second_found && !reopen) ? first_slot : !first_slot;
    end

    // The live and wait states are registered, to keep the window count off
    // the tag matches. A vacant slot takes a new window.
    for (int s = 0; s < NumSlots; s++) begin
      logic vacant;
      logic left_after;

      vacant     = !slot_wait[s] && &(~unfinished[s] | end_exist[s]);
      left_after = vacant ? (window_i != 7'd1) : (slot_q[s].left > 7'd1);
      wait_d[s]  = slot_d[s].open && slot_d[1-s].open && (older_d != 1'(s));
      live_d[s]  = slot_d[s].open && (left_after || wait_d[s]);
    end

    // framed tags, in framing order
    history_d       = history_q;
    history_valid_d = history_valid_q;
    if (first_found) begin
      history_d       = {history_d[HistoryDepth-2:0], first_tag};
      history_valid_d = {history_valid_d[HistoryDepth-2:0], 1'b1};
    end
    if (second_found) begin
      history_d       = {history_d[HistoryDepth-2:0], second_tag};
      history_valid_d = {history_valid_d[HistoryDepth-2:0], 1'b1};
    end
    if (reopen) begin
      history_d       = {history_d[HistoryDepth-2:0], last_tag};
      history_valid_d = {history_valid_d[HistoryDepth-2:0], 1'b1};
    end

    // openings for the step 1 lookup, the accepted one pushed first
    pushes_d = 2'(first_found) + 2'(second_found) + 2'(reopen);
    accepted_at_d = accept_first ? NumOpens'(1 << (2'(second_found) + 2'(reopen))) : '0;

    // dropped-event flags for the next accepted header
    early_pending_d = (early_pending_q && !accept_first) || early_first || early_second
                    || early_reopen;
    overrun_pending_d = (overrun_pending_q && !accept_first) || overrun_first || overrun_second
                      || overrun_reopen;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q            <= '0;
      older_q           <= 1'b0;
      history_q         <= '0;
      history_valid_q   <= '0;
      early_pending_q   <= 1'b0;
      overrun_pending_q <= 1'b0;
      pushes_q          <= '0;
      accepted_at_q     <= '0;
      live_q            <= '0;
      wait_q            <= '0;
    end else begin
      slot_q            <= slot_d;
      older_q           <= older_d;
      history_q         <= history_d;
      history_valid_q   <= history_valid_d;
      early_pending_q   <= early_pending_d;
      overrun_pending_q <= overrun_pending_d;
      pushes_q          <= pushes_d;
      accepted_at_q     <= accepted_at_d;
      live_q            <= live_d;
      wait_q            <= wait_d;
    end
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  `include "wac_assert.svh"

  `WAC_ASSERT_NEVER(SecondAccepted, second_found && accept_first && !early_second)
  `WAC_ASSERT_NEVER(ReopenAccepted, reopen && accept_first && !early_reopen)
  `WAC_ASSERT_NEVER(SlotsShareTag,
                    slot_q[0].open && slot_q[1].open && slot_q[0].tag == slot_q[1].tag)
  `WAC_ASSERT_NEVER(ForwardUnaccepted, |(fwd_valid_o & (in_second | in_reopen | dropped | late)))
  `WAC_ASSERT_NEVER(AcceptedWhileDisabled, !enable_i && alloc_o)
  `WAC_ASSERT_NEVER(EarlyWhileDisabled, !enable_i && |{early_first, early_second, early_reopen})
  `WAC_ASSERT_NEVER(OverrunWhileDisabled,
                    !enable_i && |{overrun_first, overrun_second, overrun_reopen})
  `WAC_ASSERT_NEVER(DisabledEventKept,
                    |((fwd_valid_o | order_err | home_trunc | nbr_trunc) & absorbed))
  `WAC_ASSERT_NEVER(FirstClosesBehindOlder, first_closes && !idle)
  `WAC_COVER(ForcedInNewEvent, |forced_first)
  `WAC_COVER(DisabledEventJoined, enable_i && |absorbed)
  `WAC_COVER(OpenWhileDisabled, !enable_i && first_found)
  `WAC_COVER(ForcedWhileDisabled, !enable_i && |(flag_valid_o & no_tlast))
  `WAC_COVER(KeptWhileDisabled, !enable_i && |fwd_valid_o)
  `WAC_COVER(PushedTagOpens, |(pushed & (in_first | in_second | in_reopen)))
  `WAC_COVER(DiskReopen, reopen && !last_link[LinkRight])
  `WAC_COVER(DiskTrunc, |home_trunc[NumLinks-1:NumBarrelLinks])
  `WAC_COVER(DiskNbrTrunc, |nbr_trunc[NumLinks-1:NumBarrelLinks])
  `WAC_ASSERT(NoTlastFits, $countones(tally_q.forced) + $countones(tally_q.forced_first)
              + $countones(tally_q.forced_second) < (1 << CntIncW))

  for (genvar s = 0; s < NumSlots; s++) begin : gen_slot_assert
    // an ended event stays open only behind an older one
    `WAC_ASSERT(EndedSlotHeld, slot_q[s].open && &slot_q[s].ended |-> $past(!idle))
    `WAC_ASSERT_NEVER(WindowTooLong, slot_q[s].open && slot_q[s].left >= 7'(WinMax))
    `WAC_ASSERT_NEVER(CloseBeforeOlder, slot_wait[s] && (slot_expire[s] || free[LastLink][s]))
    `WAC_COVER(CloseHeld, slot_q[s].left == '0 && slot_wait[s])
    `WAC_ASSERT(WaitTracked,
                slot_wait[s] == (slot_q[s].open && slot_q[1-s].open && (older_q != 1'(s))))
    `WAC_ASSERT(LiveTracked,
                slot_live[s] == (slot_q[s].open && (slot_q[s].left != '0 || slot_wait[s])))
    // a masked link's share is ended from the open, which holds while LINK_EN is fixed
    `WAC_ASSERT(MaskedShareEnded, slot_q[s].open |-> &(slot_q[s].ended | enabled_i))
    for (genvar h = 0; h < NumHome; h++) begin : gen_home_cap
      `WAC_ASSERT(HomeCap, slot_q[s].count.home[h] <= HomeCountW'(MaxHome))
    end
    for (genvar d = 0; d < NumDisks; d++) begin : gen_disk_cap
      `WAC_ASSERT(DiskCap, slot_q[s].count.disk[d] <= HomeCountW'(MaxHome))
    end
    for (genvar side = 0; side < NumSides; side++) begin : gen_side_cap
      for (genvar l = 0; l < NumLayers; l++) begin : gen_layer
        `WAC_ASSERT(NbrCap, slot_q[s].count.nbr[side][l] <= NbrCountW'(MaxNbr))
      end
      for (genvar d = 0; d < NumDisks; d++) begin : gen_disk
        `WAC_ASSERT(DiskNbrCap, slot_q[s].count.disk_nbr[side][d] <= NbrCountW'(MaxNbr))
      end
    end
  end

  for (genvar k = 0; k < NumLinks; k++) begin : gen_link_assert
    `WAC_ASSERT(OutcomeExclusive, $onehot0(
                {unplaced[k], in_first[k], in_second[k], in_reopen[k], any_join[k]}))
    `WAC_ASSERT(OutcomeComplete,
                valid_i[k] |-> |{unplaced[k], in_first[k], in_second[k], in_reopen[k], any_join[k]})
    `WAC_ASSERT_NEVER(CountedTwice, $countones({dropped[k], late[k], fwd_valid_o[k]}) > 1)
    // step 1, a word of a framed or in-flight tag outside the open slots ends no share
    `WAC_ASSERT_NEVER(StaleWordEnds,
                      valid_i[k] && !any_match[k] && !cand[k][NumOpens-1]
                      && (|forced[k] || forced_first[k] || forced_second[k]))
    `WAC_COVER(StaleTailSpared,
               valid_i[k] && !any_match[k] && !cand[k][NumOpens-1]
               && ((slot_live[0] && !slot_q[0].ended[k]) || (slot_live[1] && !slot_q[1].ended[k])))
    `WAC_ASSERT(AtMostTwoEnds, $countones(end_valid_o[k]) <= 2)
    `WAC_ASSERT(MaskedSilent,
                !enabled_i[k] |-> !(|{valid_i[k], in_first[k], in_second[k],
                in_reopen[k], any_join[k], fwd_valid_o[k], end_valid_o[k], forced_first[k],
                forced_second[k], forced[k]}))
    `WAC_ASSERT_NEVER(ForcedEndedShare,
                      (forced[k][0] && slot_q[0].ended[k]) || (forced[k][1] && slot_q[1].ended[k]))
    `WAC_ASSERT_NEVER(JoinAndForceOneSlot, |(slot_join[k] & forced[k]))
    // a word of the older event never ends a share of the newer one
    `WAC_ASSERT_NEVER(NewerSpared,
                      (slot_join[k][0] && forced[k][1] && !older_q)
                      || (slot_join[k][1] && forced[k][0] && older_q))
  end

endmodule
