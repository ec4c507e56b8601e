// Tag framing of one cycle of link words over two event slots.
module wac_ingest_framer
  import wac_pkg::*;
#(
    localparam int unsigned NumSlots = 2,
    localparam int unsigned EntryW   = $clog2(MaxInFlight),
    localparam int unsigned NumEnds  = 3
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
    input logic                      enable_i,
    input logic                      bank_i,
    input logic       [         6:0] window_i,  // W_IN, 1 to 80

    // event timer
    input  logic                                     early_i,
    input  logic                                     overrun_i,
    input  seq_t                                     open_seq_i,
    input  buf_t                                     open_buf_i,
    input  logic       [     EntryW-1:0]             open_entry_i,
    input  logic       [MaxInFlight-1:0]             entry_valid_i,
    input  tag_t       [MaxInFlight-1:0]             entry_tag_i,
    output logic                                     alloc_o,
    output tag_t                                     alloc_tag_o,
    output evt_flags_t                               alloc_flags_o,
    output logic       [   NumSlots-1:0]             flag_valid_o,
    output logic       [   NumSlots-1:0][EntryW-1:0] flag_entry_o,
    output evt_flags_t [   NumSlots-1:0]             flag_bits_o,
    output logic                                     late_o,
    output logic                                     restart_o,
    output logic                                     armed_o,

    // per link outcome, ends 0 and 1 apply before the word and end 2 after it
    output logic     [NumLinks-1:0]              fwd_valid_o,
    output seq_t     [NumLinks-1:0]              fwd_seq_o,
    output buf_t     [NumLinks-1:0]              fwd_buf_o,
    output logic     [NumLinks-1:0]              fwd_bank_o,
    output logic     [NumLinks-1:0][NumEnds-1:0] end_valid_o,
    output seq_t     [NumLinks-1:0][NumEnds-1:0] end_seq_o,
    output buf_t     [NumLinks-1:0][NumEnds-1:0] end_buf_o,
    output cnt_inc_t                             cnt_inc_o
);

  localparam int unsigned NumNbr = NumLinks - NumHome;
  localparam int unsigned HomeCountW = $clog2(MaxHome + 1);
  localparam int unsigned NbrCountW = $clog2(MaxNbr + 1);
  localparam int unsigned RecordDepth = 4;
  localparam int unsigned HistoryDepth = 4;
  localparam int unsigned RecordElems = NumLinks + RecordDepth;

  typedef struct packed {
    logic                                            open;
    logic                                            accepted;
    logic [6:0]                                      left;        // window cycles still to come
    tag_t                                            tag;
    logic [EntryW-1:0]                               entry;
    seq_t                                            seq;
    buf_t                                            buffer;
    logic                                            bank;
    logic [NumLinks-1:0]                             started;
    logic [NumLinks-1:0]                             ended;
    logic [NumHome-1:0][HomeCountW-1:0]              home_count;
    logic [NumNbr-1:0][NumLayers-1:0][NbrCountW-1:0] nbr_count;
  } slot_t;

  function automatic logic [NumLinks-1:0] below(int unsigned link);
    return NumLinks'((1 << link) - 1);
  endfunction

  // ==========================================================================
  // STATE
  // ==========================================================================
  slot_t [    NumSlots-1:0]               slot_q;
  slot_t [    NumSlots-1:0]               slot_d;
  logic                                   older_q;  // older of two open slots
  logic                                   older_d;
  tag_t  [HistoryDepth-1:0]               history_q;  // last framed tags, newest first
  tag_t  [HistoryDepth-1:0]               history_d;
  logic  [HistoryDepth-1:0]               history_valid_q;
  logic  [HistoryDepth-1:0]               history_valid_d;
  tag_t  [ RecordDepth-1:0]               record_q;  // tags seen while arming, newest first
  tag_t  [ RecordDepth-1:0]               record_d;
  logic  [ RecordDepth-1:0]               record_valid_q;
  logic  [ RecordDepth-1:0]               record_valid_d;
  logic  [    NumLinks-1:0]               pending_q;
  logic  [    NumLinks-1:0]               pending_d;
  logic                                   armed_q;
  logic                                   armed_d;
  logic                                   enable_q;
  logic                                   early_pending_q;
  logic                                   early_pending_d;
  logic                                   overrun_pending_q;
  logic                                   overrun_pending_d;

  // ==========================================================================
  // WORD AND TAG MATCHES
  // ==========================================================================
  logic  [    NumLinks-1:0][NumLinks-1:0] same_tag;
  logic  [    NumSlots-1:0]               slot_live;
  logic  [    NumSlots-1:0]               slot_expire;
  logic  [    NumLinks-1:0][NumSlots-1:0] slot_join;  // step 2 into a slot open at cycle start
  logic  [    NumLinks-1:0][NumSlots-1:0] unfinished;
  logic  [    NumLinks-1:0]               any_join;
  logic  [    NumLinks-1:0]               known;
  logic  [    NumLinks-1:0]               fresh;
  logic  [    NumLinks-1:0]               cluster;
  logic  [    NumLinks-1:0]               malformed;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      slot_expire[s] = slot_q[s].open && (slot_q[s].left == '0);
      slot_live[s]   = slot_q[s].open && (slot_q[s].left != '0);
    end

    for (int k = 0; k < NumLinks; k++) begin
      for (int j = 0; j < NumLinks; j++) begin
        same_tag[j][k] = valid_i[j] && valid_i[k] && (word_i[j].tag == word_i[k].tag);
      end

      known[k] = 1'b0;
      for (int s = 0; s < NumSlots; s++) begin
        slot_join[k][s]  = valid_i[k] && slot_live[s] && (word_i[k].tag == slot_q[s].tag)
                         && !slot_q[s].ended[k];
        unfinished[k][s] = slot_live[s] && slot_q[s].started[k] && !slot_q[s].ended[k];
        known[k] |= slot_live[s] && (word_i[k].tag == slot_q[s].tag);
      end
      for (int e = 0; e < MaxInFlight; e++) begin
        known[k] |= entry_valid_i[e] && (word_i[k].tag == entry_tag_i[e]);
      end
      for (int h = 0; h < HistoryDepth; h++) begin
        known[k] |= history_valid_q[h] && (word_i[k].tag == history_q[h]);
      end
      any_join[k] = |slot_join[k];
      fresh[k]    = !any_join[k] && !known[k];

      cluster[k] = !word_i[k].empty;
      if (k < NumHome) begin
        malformed[k] = (word_i[k].layer != layer_t'(k)) || (word_i[k].module_id >= 6'(NumModules));
      end else begin
        malformed[k] = (word_i[k].layer >= layer_t'(NumLayers))
                     || (word_i[k].module_id >= 6'(NumModules));
      end
    end
  end

  // ==========================================================================
  // ARMING
  // ==========================================================================
  logic [NumLinks-1:0] armed_at;
  logic [NumLinks-1:0] recorded;
  logic [NumLinks-1:0] in_record;
  logic [NumLinks-1:0] filtered;
  logic [NumLinks-1:0] pass_pre;  // through step 1 before the first opening
  logic [NumLinks-1:0] pass_post;  // through step 1 after it, record cleared
  logic [NumLinks-1:0] join_ok_pre;
  logic [NumLinks-1:0] join_ok_post;
  logic [NumLinks-1:0] tlast_seen;

  always_comb begin
    tlast_seen = valid_i & last_i;
    for (int k = 0; k < NumLinks; k++) begin
      armed_at[k]  = enable_i && (armed_q || &(pending_q | (tlast_seen & below(k))));
      recorded[k]  = valid_i[k] && enable_i && !armed_at[k];

      in_record[k] = 1'b0;
      for (int r = 0; r < RecordDepth; r++) begin
        in_record[k] |= record_valid_q[r] && (word_i[k].tag == record_q[r]);
      end
      for (int j = 0; j < k; j++) begin
        in_record[k] |= recorded[j] && same_tag[j][k];
      end

      filtered[k] = armed_at[k] && in_record[k];
      pass_post[k] = valid_i[k] && armed_at[k];
      pass_pre[k] = pass_post[k] && !filtered[k];

      // Words of open events keep being framed while the block is disabled.
      join_ok_pre[k] = enable_i ? pass_pre[k] : valid_i[k];
      join_ok_post[k] = enable_i ? pass_post[k] : valid_i[k];
    end
  end

  // ==========================================================================
  // FIRST OPENING
  // ==========================================================================
  // A slot whose last share ends at a lower link is free for a higher link in
  // the same cycle, so the free test runs on the ends made below each link.
  logic [NumLinks-1:0][NumSlots-1:0] forced_pre;
  logic [NumSlots-1:0][NumLinks-1:0] end_pre;
  logic [NumLinks-1:0][NumSlots-1:0] free_pre;
  logic [NumLinks-1:0]               cand_pre;
  logic [NumLinks-1:0]               openable;
  logic                              first_found;
  logic [NumLinks-1:0]               first_hot;

  always_comb begin
    for (int k = 0; k < NumLinks; k++) begin
      for (int s = 0; s < NumSlots; s++) begin
        forced_pre[k][s] = pass_pre[k] && !any_join[k] && unfinished[k][s];
        end_pre[s][k]    = (join_ok_pre[k] && slot_join[k][s] && last_i[k]) || forced_pre[k][s];
      end
      cand_pre[k] = pass_pre[k] && fresh[k];
    end

    for (int k = 0; k < NumLinks; k++) begin
      for (int s = 0; s < NumSlots; s++) begin
        free_pre[k][s] = !slot_live[s] || &(slot_q[s].ended | (end_pre[s] & below(k)));
      end
    end

    for (int k = 0; k < NumLinks; k++) begin
      openable[k] = cand_pre[k] && |free_pre[k];
    end
    first_hot   = openable & ~(openable - 1'b1);
    first_found = |openable;
  end

  // ==========================================================================
  // SECOND OPENING
  // ==========================================================================
  // Worked out for every possible first opener in parallel and selected once
  // the first is known, to keep the two searches off one serial path.
  logic [NumLinks-1:0]                             branch_slot;
  logic [NumLinks-1:0][NumSlots-1:0][NumLinks-1:0] end_branch;
  logic [NumLinks-1:0][NumLinks-1:0]               free_other;
  logic [NumLinks-1:0][NumLinks-1:0]               second_open_br;
  logic [NumLinks-1:0][NumLinks-1:0]               second_hot_br;

  always_comb begin
    for (int i = 0; i < NumLinks; i++) begin
      branch_slot[i] = !free_pre[i][0];

      for (int s = 0; s < NumSlots; s++) begin
        for (int k = 0; k < NumLinks; k++) begin
          if (k <= i) begin
            end_branch[i][s][k] = end_pre[s][k];
          end else begin
            end_branch[i][s][k] = (join_ok_post[k] && slot_join[k][s] && last_i[k])
                                || (pass_post[k] && !any_join[k] && !same_tag[i][k]
                                    && unfinished[k][s]);
          end
        end
      end

      for (int k = 0; k < NumLinks; k++) begin
        free_other[i][k] = !slot_live[!branch_slot[i]]
                         || &(slot_q[!branch_slot[i]].ended
                              | (end_branch[i][!branch_slot[i]] & below(k)));
      end

      for (int k = 0; k < NumLinks; k++) begin
        second_open_br[i][k] = (k > i) && pass_post[k] && fresh[k] && !same_tag[i][k]
                             && free_other[i][k];
      end
      second_hot_br[i] = second_open_br[i] & ~(second_open_br[i] - 1'b1);
    end
  end

  logic                              second_found;
  logic [NumLinks-1:0]               second_hot;
  logic                              first_slot;
  logic [NumSlots-1:0][NumLinks-1:0] end_final;
  logic [NumLinks-1:0]               same_as_first;
  logic [NumLinks-1:0]               same_as_second;
  tag_t                              first_tag;
  tag_t                              second_tag;

  always_comb begin
    second_hot = '0;
    first_slot = 1'b0;
    end_final  = first_found ? '0 : end_pre;
    first_tag  = '0;
    for (int i = 0; i < NumLinks; i++) begin
      second_hot |= {NumLinks{first_hot[i]}} & second_hot_br[i];
      first_slot |= first_hot[i] && branch_slot[i];
      end_final |= {NumSlots * NumLinks{first_hot[i]}} & end_branch[i];
      first_tag |= {TagW{first_hot[i]}} & word_i[i].tag;
    end
    second_found   = |second_hot;

    same_as_first  = '0;
    same_as_second = '0;
    second_tag     = '0;
    for (int j = 0; j < NumLinks; j++) begin
      same_as_first |= {NumLinks{first_hot[j]}} & same_tag[j];
      same_as_second |= {NumLinks{second_hot[j]}} & same_tag[j];
      second_tag |= {TagW{second_hot[j]}} & word_i[j].tag;
    end
  end

  // ==========================================================================
  // LINK OUTCOME
  // ==========================================================================
  logic                              accept_first;
  logic                              early_first;
  logic                              overrun_first;
  logic                              early_second;
  logic                              overrun_second;
  logic [NumLinks-1:0]               after_first;
  logic [NumLinks-1:0]               is_first;
  logic [NumLinks-1:0]               is_second;
  logic [NumLinks-1:0]               join_first;
  logic [NumLinks-1:0]               join_second;
  logic [NumLinks-1:0][NumSlots-1:0] join_start;
  logic [NumLinks-1:0][NumSlots-1:0] forced;
  logic [NumLinks-1:0]               late;
  logic [NumLinks-1:0]               dropped;
  logic [NumLinks-1:0]               in_first;
  logic [NumLinks-1:0]               in_second;

  assign accept_first   = first_found && !early_i && !overrun_i;
  assign early_first    = first_found && early_i;
  assign overrun_first  = first_found && !early_i && overrun_i;
  assign early_second   = second_found && (early_i || !overrun_i);
  assign overrun_second = second_found && !early_i && overrun_i;

  always_comb begin
    for (int k = 0; k < NumLinks; k++) begin
      after_first[k] = |(first_hot & below(k));
      is_first[k]    = first_hot[k];
      is_second[k]   = second_hot[k];
      join_first[k]  = after_first[k] && pass_post[k] && same_as_first[k];
      join_second[k] = |(second_hot & below(k)) && pass_post[k] && same_as_second[k];

      for (int s = 0; s < NumSlots; s++) begin
        join_start[k][s] = (after_first[k] ? join_ok_post[k] : join_ok_pre[k]) && slot_join[k][s];
        forced[k][s]     = after_first[k]
                         ? (pass_post[k] && !any_join[k] && !same_as_first[k]
                            && unfinished[k][s])
                         : forced_pre[k][s];
      end

      if (after_first[k]) begin
        late[k] = pass_post[k] && !any_join[k] && !join_first[k] && !join_second[k]
                && !is_second[k];
      end else begin
        late[k] = pass_pre[k] && !any_join[k] && !is_first[k];
      end

      in_first[k]  = is_first[k] || join_first[k];
      in_second[k] = is_second[k] || join_second[k];
      dropped[k]   = valid_i[k] && !(|join_start[k]) && !in_first[k] && !in_second[k] && !late[k];
    end
  end

  // ==========================================================================
  // WORDS, ENDS AND FLAGS
  // ==========================================================================
  logic [NumLinks-1:0]                 order_err;
  logic [NumLinks-1:0]                 home_trunc;
  logic [NumLinks-1:0]                 nbr_trunc;
  logic [NumLinks-1:0][  NumSlots-1:0] keep_start;
  logic [NumSlots-1:0]                 slot_by_age;  // older slot first
  logic [NumLinks-1:0][2*NumSlots-1:0] pre_end_valid;

  assign slot_by_age = {!older_q, older_q};

  always_comb begin
    for (int k = 0; k < NumLinks; k++) begin
      logic accepted_word;
      logic full;

      accepted_word = in_first[k] ? accept_first : 1'b0;
      full          = 1'b0;
      for (int s = 0; s < NumSlots; s++) begin
        if (join_start[k][s]) begin
          accepted_word = slot_q[s].accepted;
          if (k < NumHome) begin
            full = slot_q[s].home_count[k] == HomeCountW'(MaxHome);
          end else begin
            full = slot_q[s].nbr_count[k-NumHome][word_i[k].layer] == NbrCountW'(MaxNbr);
          end
        end
      end

      order_err[k]   = accepted_word && cluster[k] && malformed[k];
      home_trunc[k]  = accepted_word && cluster[k] && !malformed[k] && full && (k < NumHome);
      nbr_trunc[k]   = accepted_word && cluster[k] && !malformed[k] && full && (k >= NumHome);
      fwd_valid_o[k] = accepted_word && cluster[k] && !malformed[k] && !full;
      for (int s = 0; s < NumSlots; s++) begin
        keep_start[k][s] = join_start[k][s] && cluster[k] && !malformed[k] && !full;
      end

      fwd_seq_o[k]  = open_seq_i;
      fwd_buf_o[k]  = open_buf_i;
      fwd_bank_o[k] = bank_i;
      for (int s = 0; s < NumSlots; s++) begin
        if (join_start[k][s]) begin
          fwd_seq_o[k]  = slot_q[s].seq;
          fwd_buf_o[k]  = slot_q[s].buffer;
          fwd_bank_o[k] = slot_q[s].bank;
        end
      end
    end
  end

  // Ends before the word come from the window close and from step 3, older
  // slot first. Only two slots exist, so there are never more than two.
  always_comb begin
    for (int k = 0; k < NumLinks; k++) begin
      seq_t        [2*NumSlots-1:0] pre_seq;
      buf_t        [2*NumSlots-1:0] pre_buf;
      int unsigned                  used;

      for (int a = 0; a < NumSlots; a++) begin
        pre_end_valid[k][a]          = slot_expire[slot_by_age[a]] && slot_q[slot_by_age[a]].accepted
                              && !slot_q[slot_by_age[a]].ended[k];
        pre_end_valid[k][NumSlots+a] = forced[k][slot_by_age[a]] && slot_q[slot_by_age[a]].accepted;
        pre_seq[a] = slot_q[slot_by_age[a]].seq;
        pre_buf[a] = slot_q[slot_by_age[a]].buffer;
        pre_seq[NumSlots+a] = slot_q[slot_by_age[a]].seq;
        pre_buf[NumSlots+a] = slot_q[slot_by_age[a]].buffer;
      end

      end_valid_o[k] = '0;
      end_seq_o[k]   = '0;
      end_buf_o[k]   = '0;
      used           = 0;
      for (int p = 0; p < 2 * NumSlots; p++) begin
        if (pre_end_valid[k][p] && used < NumEnds - 1) begin
          end_valid_o[k][used] = 1'b1;
          end_seq_o[k][used]   = pre_seq[p];
          end_buf_o[k][used]   = pre_buf[p];
          used++;
        end
      end

      end_valid_o[k][NumEnds-1] = last_i[k] && in_first[k] && accept_first;
      end_seq_o[k][NumEnds-1]   = open_seq_i;
      end_buf_o[k][NumEnds-1]   = open_buf_i;
      for (int s = 0; s < NumSlots; s++) begin
        if (join_start[k][s]) begin
          end_valid_o[k][NumEnds-1] = last_i[k] && slot_q[s].accepted;
          end_seq_o[k][NumEnds-1]   = slot_q[s].seq;
          end_buf_o[k][NumEnds-1]   = slot_q[s].buffer;
        end
      end
    end
  end

  // event flags of the open slots
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      flag_bits_o[s] = '0;
      for (int k = 0; k < NumLinks; k++) begin
        if (join_start[k][s]) begin
          if (k < NumHome) begin
            flag_bits_o[s].trunc[k] = home_trunc[k];
          end
          flag_bits_o[s].nbr_trunc |= nbr_trunc[k];
          flag_bits_o[s].order_err |= order_err[k];
        end
        flag_bits_o[s].no_tlast |= forced[k][s];
      end
      flag_valid_o[s] = slot_q[s].open && slot_q[s].accepted && (flag_bits_o[s] != '0);
      flag_entry_o[s] = slot_q[s].entry;
    end

    alloc_o                    = accept_first;
    alloc_tag_o                = first_tag;
    alloc_flags_o              = '0;
    alloc_flags_o.early_prev   = early_pending_q;
    alloc_flags_o.overrun_prev = overrun_pending_q;
    alloc_flags_o.order_err    = |(order_err & in_first);
    alloc_flags_o.late_word    = |(late & after_first);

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
    logic [1:0]                        early;
    logic [1:0]                        overrun;
    logic                              accepted;
  } tally_t;

  tally_t tally_q;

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
          forced    : forced,
          early     : {early_second, early_first},
          overrun   : {overrun_second, overrun_first},
          accepted  : accept_first
      };
    end
  end

  always_comb begin
    cnt_inc_o = '0;
    for (int k = 0; k < NumLinks; k++) begin
      cnt_inc_o[CntClusterTrunc] += CntIncW'(tally_q.home_trunc[k]);
      cnt_inc_o[CntNbrTrunc] += CntIncW'(tally_q.nbr_trunc[k]);
      cnt_inc_o[CntLateWord] += CntIncW'(tally_q.late[k]);
      cnt_inc_o[CntOrderErr] += CntIncW'(tally_q.order_err[k]);
      cnt_inc_o[CntDisabledDrop] += CntIncW'(tally_q.dropped[k]);
      for (int s = 0; s < NumSlots; s++) begin
        cnt_inc_o[CntNoTlast] += CntIncW'(tally_q.forced[k][s]);
      end
    end
    cnt_inc_o[CntEarly]   = CntIncW'(tally_q.early[0]) + CntIncW'(tally_q.early[1]);
    cnt_inc_o[CntOverrun] = CntIncW'(tally_q.overrun[0]) + CntIncW'(tally_q.overrun[1]);
    cnt_inc_o[CntEvents]  = CntIncW'(tally_q.accepted);
  end

  // ==========================================================================
  // NEXT STATE
  // ==========================================================================
  logic [6:0] window_left;

  assign window_left = window_i - 7'd1;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      logic [NumLinks-1:0] members;

      slot_d[s] = slot_q[s];
      members   = '0;

      if (slot_live[s]) begin
        slot_d[s].left = slot_q[s].left - 7'd1;
        for (int k = 0; k < NumLinks; k++) begin
          if (join_start[k][s]) begin
            slot_d[s].started[k] = 1'b1;
          end
          if (keep_start[k][s]) begin
            if (k < NumHome) begin
              slot_d[s].home_count[k] = slot_q[s].home_count[k] + 1'b1;
            end else begin
              slot_d[s].nbr_count[k-NumHome][word_i[k].layer] =
                  slot_q[s].nbr_count[k-NumHome][word_i[k].layer] + 1'b1;
            end
          end
        end
        slot_d[s].ended = slot_q[s].ended | end_final[s];
        slot_d[s].open  = !(&slot_d[s].ended);
      end else begin
        slot_d[s].open = 1'b0;
      end

      // new event in this slot
      if ((first_found && first_slot == 1'(s)) || (second_found && first_slot != 1'(s))) begin
        members              = (first_slot == 1'(s)) ? in_first : in_second;
        slot_d[s].accepted   = (first_slot == 1'(s)) && accept_first;
        slot_d[s].tag        = (first_slot == 1'(s)) ? first_tag : second_tag;
        slot_d[s].left       = window_left;
        slot_d[s].entry      = open_entry_i;
        slot_d[s].seq        = open_seq_i;
        slot_d[s].buffer     = open_buf_i;
        slot_d[s].bank       = bank_i;
        slot_d[s].started    = members;
        slot_d[s].ended      = members & last_i;
        slot_d[s].open       = !(&slot_d[s].ended);
        slot_d[s].home_count = '0;
        slot_d[s].nbr_count  = '0;
        for (int k = 0; k < NumLinks; k++) begin
          if (members[k] && cluster[k] && !malformed[k]) begin
            if (k < NumHome) begin
              slot_d[s].home_count[k] = HomeCountW'(1);
            end else begin
              slot_d[s].nbr_count[k-NumHome][word_i[k].layer] =
                  slot_d[s].nbr_count[k-NumHome][word_i[k].layer] + 1'b1;
            end
          end
        end
      end
    end

    // age of the slots
    older_d = older_q;
    if (first_found && second_found) begin
      older_d = first_slot;
    end else if (first_found) begin
      older_d = !first_slot;
    end

    // framed tags
    history_d       = history_q;
    history_valid_d = history_valid_q;
    if (first_found) begin
      history_d       = {history_q[HistoryDepth-2:0], first_tag};
      history_valid_d = {history_valid_q[HistoryDepth-2:0], 1'b1};
      if (second_found) begin
        history_d       = {history_q[HistoryDepth-3:0], first_tag, second_tag};
        history_valid_d = {history_valid_q[HistoryDepth-3:0], 2'b11};
      end
    end

    // dropped-event flags for the next accepted header
    early_pending_d = (early_pending_q && !accept_first) || early_first || early_second;
    overrun_pending_d = (overrun_pending_q && !accept_first) || overrun_first || overrun_second;

    // arming
    pending_d = enable_i ? (pending_q | tlast_seen) : '0;
    armed_d = enable_i && (armed_q || &pending_d);
  end

  // The record keeps the last four distinct tags seen by unarmed links, by
  // their latest occurrence, with this cycle's words ahead of the stored ones.
  always_comb begin
    tag_t        [RecordElems-1:0] elem_tag;
    logic        [RecordElems-1:0] elem_valid;
    logic        [RecordElems-1:0] elem_first;
    int unsigned                   rank;

    for (int k = 0; k < NumLinks; k++) begin
      elem_tag[k]   = word_i[NumLinks-1-k].tag;
      elem_valid[k] = recorded[NumLinks-1-k];
    end
    for (int r = 0; r < RecordDepth; r++) begin
      elem_tag[NumLinks+r]   = record_q[r];
      elem_valid[NumLinks+r] = record_valid_q[r];
    end
    for (int a = 0; a < RecordElems; a++) begin
      elem_first[a] = elem_valid[a];
      for (int b = 0; b < a; b++) begin
        if (elem_valid[b] && elem_tag[b] == elem_tag[a]) begin
          elem_first[a] = 1'b0;
        end
      end
    end

    record_d       = '0;
    record_valid_d = '0;
    rank           = 0;
    for (int a = 0; a < RecordElems; a++) begin
      if (elem_first[a] && rank < RecordDepth) begin
        record_d[rank]       = elem_tag[a];
        record_valid_d[rank] = 1'b1;
        rank++;
      end
    end
    if (!enable_i || first_found) begin
      record_valid_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q            <= '0;
      older_q           <= 1'b0;
      history_q         <= '0;
      history_valid_q   <= '0;
      record_q          <= '0;
      record_valid_q    <= '0;
      pending_q         <= '0;
      armed_q           <= 1'b0;
      enable_q          <= 1'b0;
      early_pending_q   <= 1'b0;
      overrun_pending_q <= 1'b0;
    end else begin
      slot_q            <= slot_d;
      older_q           <= older_d;
      history_q         <= history_d;
      history_valid_q   <= history_valid_d;
      record_q          <= record_d;
      record_valid_q    <= record_valid_d;
      pending_q         <= pending_d;
      armed_q           <= armed_d;
      enable_q          <= enable_i;
      early_pending_q   <= early_pending_d;
      overrun_pending_q <= overrun_pending_d;
    end
  end

  assign restart_o = enable_i && !enable_q;
  assign armed_o   = armed_q;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  `include "wac_assert.svh"

  `WAC_ASSERT_NEVER(SecondAccepted, second_found && accept_first && !early_second)
  `WAC_ASSERT_NEVER(SecondWithoutFirst, second_found && !first_found)
  `WAC_ASSERT(OneFirst, $onehot0(first_hot))
  `WAC_ASSERT(OneSecond, $onehot0(second_hot))
  `WAC_ASSERT_NEVER(SlotsShareTag,
                    slot_q[0].open && slot_q[1].open && slot_q[0].tag == slot_q[1].tag)
  `WAC_ASSERT_NEVER(OpenSlotAllEnded, slot_q[0].open && &slot_q[0].ended)
  `WAC_ASSERT_NEVER(WindowTooLong, slot_q[0].open && slot_q[0].left >= 7'(WinMax))
  `WAC_ASSERT_NEVER(ForwardUnaccepted, |(fwd_valid_o & (in_second | dropped | late)))
  `WAC_ASSERT_NEVER(ArmedWhileDisabled, armed_q && !enable_q)

  for (genvar k = 0; k < NumLinks; k++) begin : gen_link_assert
    `WAC_ASSERT(OutcomeExclusive, $onehot0(
                {dropped[k], late[k], in_first[k], in_second[k], join_start[k]}))
    `WAC_ASSERT(OutcomeComplete,
                valid_i[k] |-> |{dropped[k], late[k], in_first[k], in_second[k], join_start[k]})
    `WAC_ASSERT(AtMostTwoEndsBefore, $countones(pre_end_valid[k]) <= 2)
  end

endmodule
