// ============================================================================
// FRAMED EVENT
// ============================================================================
class wac_frame;
  bit [7:0] tag;
  longint number;  // framing order
  longint t0;
  longint s;
  bit bank;
  int window;
  bit accepted;
  bit unaccepted;  // opened while the block was disabled
  bit [7:0] seq;
  int buffer;  // hit-store buffer of an accepted event
  bit closed;
  bit due;  // its own close came while an older event was open
  wac_event_words words;
  bit [NumLinks-1:0] ended;  // by TLAST, a new tag or the close
  bit [NumLinks-1:0] links;  // links enabled when it opened
  int home_words[NumLinks];  // well-formed cluster words so far, for the row merge
  int nbr_words[NumLinks][NumLayers];
  model_flags_t flags;
  wac_expected expected;
  wac_event_proc proc;

  function new();
    words = new();
  endfunction

  function longint release_cycle();
    return t0 + longint'(Latency);
  endfunction

  // Flags may still arrive after processing, so the header is rebuilt.
  function void update_header();
    if (expected == null || proc == null) return;
    expected.header = make_header(tag, seq, 8'd0, proc.num_tracks(), flags | proc.flags,
                                  proc.class_counts());
  endfunction
endclass

// ============================================================================
// REFERENCE MODEL
// ============================================================================
class wac_model;
  int hyp_limit;  // NumHyp
  wac_tables tables[NumBanksCfg];
  longint unsigned counts[NumCounters];

  // control
  longint ctrl_cycle[$];
  bit [31:0] ctrl_value[$];
  bit ctrl_link_en[$];  // the write went to LINK_EN, not to CTRL
  bit enabled;
  bit active_bank;
  bit [NumDiskLinks-1:0] link_en;

  // framing
  wac_frame slot[2];
  longint last_close;  // cycle in which the latest close took effect
  longint frames_opened;
  bit [7:0] framed_tags[$];  // last four framed events
  wac_frame last_cluster[NumLinks];  // event of the latest converted cluster on each link
  wac_frame in_flight[$];  // accepted, not yet released
  wac_frame in_order[$];  // accepted, not yet handed to the scoreboard
  bit has_s_prev;
  longint s_prev;
  bit [7:0] next_seq;
  int next_buffer;  // hit-store buffer of the next accepted event
  longint buffer_free[NumBufs];  // first cycle each hit-store buffer is free
  bit early_pending;
  bit overrun_pending;

  // share ends queued in the ingest, per link
  longint queue_cycle[NumLinks];  // latest cycle with a queued end
  int queue_count[NumLinks];  // ends queued in that cycle
  bit queue_held[NumLinks];  // an end of the cycle before was held into it

  wac_expected expected_queue[$];
  wac_expected accepted_queue[$];  // accepted events from their t0, for the result buffers

  // accepted events from their t0, for the store view check, when watch_store is set
  bit watch_store;
  wac_frame store_frames[$];

  // processed events handed to a test that measures them, when keep_closed is set
  bit keep_closed;
  wac_frame closed_frames[$];

  function new(int num_hyp = 2);
    hyp_limit = num_hyp;
    foreach (tables[bank]) tables[bank] = new();
    reset();
  endfunction

  // Reset leaves the table contents unknown, and the model keeps the old
  // ones because software reloads them before any event.
  function void reset();
    foreach (counts[i]) counts[i] = 0;
    ctrl_cycle.delete();
    ctrl_value.delete();
    ctrl_link_en.delete();
    enabled = 1'b0;
    active_bank = 1'b0;
    link_en = '0;
    slot[0] = null;
    slot[1] = null;
    last_close = -1;
    frames_opened = 0;
    framed_tags.delete();
    foreach (last_cluster[link]) last_cluster[link] = null;
    in_flight.delete();
    in_order.delete();
    has_s_prev = 1'b0;
    s_prev = 0;
    next_seq = '0;
    next_buffer = 0;
    foreach (buffer_free[i]) buffer_free[i] = 0;
    early_pending = 1'b0;
    overrun_pending = 1'b0;
    foreach (queue_cycle[link]) queue_cycle[link] = -2;
    foreach (queue_count[link]) queue_count[link] = 0;
    foreach (queue_held[link]) queue_held[link] = 1'b0;
    expected_queue.delete();
    accepted_queue.delete();
    store_frames.delete();
  endfunction

  function void count(counter_e counter, longint unsigned amount = 1);
    counts[counter] += amount;
  endfunction

  // ==========================================================================
  // TABLES AND CONTROL
  // ==========================================================================
  function void load_table(bit bank, int table_id, bit [31:0] words[$]);
    tables[bank].load(table_id, words);
  endfunction

  function void ctrl_write(longint cycle, bit [31:0] value);
    ctrl_cycle.push_back(cycle);
    ctrl_value.push_back(value);
    ctrl_link_en.push_back(1'b0);
  endfunction

  // A LINK_EN write that the block took, one without PSLVERR.
  function void link_en_write(longint cycle, bit [31:0] value);
    ctrl_cycle.push_back(cycle);
    ctrl_value.push_back(value);
    ctrl_link_en.push_back(1'b1);
  endfunction

  function bit [NumLinks-1:0] enabled_links();
    return {link_en, {NumBarrelLinks{1'b1}}};
  endfunction

  function bit link_enabled(int link);
    return enabled_links()[link];
  endfunction

  // A CTRL write takes effect at the end of its access, so it is applied to
  // words of later cycles only. This also makes the model independent of
  // the order in which a testbench reports a write and a word of one cycle.
  function void apply_ctrl(longint last_cycle);
    while (ctrl_cycle.size() > 0 && ctrl_cycle[0] <= last_cycle) begin
      longint    cycle = ctrl_cycle.pop_front();
      bit [31:0] value = ctrl_value.pop_front();
      if (ctrl_link_en.pop_front()) begin
        apply_link_en(value[NumDiskLinks-1:0], cycle);
        continue;
      end
      enabled = value[0];
      if (value[1]) active_bank = !active_bank;
    end
  endfunction

  // A LINK_EN write is taken only while disabled, so only an unaccepted
  // event can be open. A newly masked link's share ends at once, without a
  // flag, and a newly enabled link's share counts as ended from the opening.
  function void apply_link_en(bit [NumDiskLinks-1:0] value, longint cycle);
    bit [NumLinks-1:0] previous = enabled_links();
    bit [NumLinks-1:0] masked;
    link_en = value;
    masked = previous & ~enabled_links();
    foreach (slot[i]) begin
      wac_frame frame = slot[i];
      if (frame == null) continue;
      frame.ended |= enabled_links() & ~previous;
      for (int link = 0; link < NumLinks; link++)
        if (masked[link] && !frame.ended[link]) end_share(frame, link, cycle + 1);
    end
  endfunction

  // ==========================================================================
  // LINK WORDS
  // ==========================================================================
  function void link_word(longint cycle, int link, bit [63:0] data, bit last);
    bit [7:0] tag = data[63:56];

    apply_ctrl(cycle - 1);

    // A masked link takes no part in framing, in any state of the block.
    if (!link_enabled(link)) begin
      count(CntMaskedDrop);
      return;
    end
    void'(frame_word(cycle, link, tag, data, last));
  endfunction

  function wac_frame open_slot(bit [7:0] tag);
    foreach (slot[i]) if (slot[i] != null && slot[i].tag == tag) return slot[i];
    return null;
  endfunction

  // Framing is the same whether the block is enabled or not. Returns the
  // event that took the word, or null for a late word.
  function wac_frame frame_word(longint cycle, int link, bit [7:0] tag, bit [63:0] data,
                                bit last);
    wac_frame frame = open_slot(tag);
    int free_slot = -1;

    // step 1, word of a closed event
    if (frame == null && is_framed_tag(tag, cycle)) begin
      late_word(cycle);
      return null;
    end

    // step 2, forced end of older shares
    // A share is unfinished from t0, so a link that skipped an open event is
    // ended here as well. A forced end of an unaccepted event counts nowhere,
    // and only an event with a header can carry the flag. Ending a share can
    // close its event and free the slot for step 5.
    foreach (slot[i]) begin
      if (slot[i] == null || slot[i] == frame || slot[i].ended[link]) continue;
      if (frame != null && slot[i].number > frame.number) continue;
      if (!slot[i].unaccepted) begin
        slot[i].flags[FlagNoTlast] = 1'b1;
        count(CntNoTlast);
      end
      end_share(slot[i], link, cycle);
    end

    // step 3, word of an open share
    if (frame != null && !frame.ended[link]) begin
      add_word(frame, link, data, last, cycle);
      return frame;
    end

    // step 4, share already ended
    if (frame != null) begin
      late_word(cycle);
      return null;
    end

    // step 5, a new event
    foreach (slot[i]) begin
      if (slot[i] == null) begin
        free_slot = i;
        break;
      end
    end
    if (free_slot < 0) begin
      late_word(cycle);
      return null;
    end
    frame = open_event(cycle, tag);
    slot[free_slot] = frame;
    add_word(frame, link, data, last, cycle);
    return frame;
  endfunction

  // An event is in flight from t0 up to the cycle before its release.
  function bit is_framed_tag(bit [7:0] tag, longint cycle);
    foreach (in_flight[i])
      if (in_flight[i].closed && in_flight[i].tag == tag && in_flight[i].release_cycle() > cycle)
        return 1'b1;
    return tag inside {framed_tags};
  endfunction

  // A late word flags the newest accepted event whose header is not yet
  // built (cycle below t0 + 380), and otherwise keeps only its count. While
  // disabled it is a disabled drop.
  function void late_word(longint cycle);
    if (!enabled) begin
      count(CntDisabledDrop);
      return;
    end
    count(CntLateWord);
    for (int i = in_flight.size() - 1; i >= 0; i--) begin
      if (cycle < in_flight[i].release_cycle() - 4) begin
        in_flight[i].flags[FlagLateWord] = 1'b1;
        in_flight[i].update_header();
        return;
      end
    end
  endfunction

  // The words of an unaccepted event are dropped, but a TLAST among them
  // still ends its share. A word taken while disabled that joins an event
  // opened while enabled is kept or absorbed as if the block were enabled.
  function void add_word(wac_frame frame, int link, bit [63:0] data, bit last, longint cycle);
    if (frame.unaccepted) begin
      count(CntDisabledDrop);
      if (last) end_share(frame, link, cycle);
      return;
    end
    frame.words.words[link].push_back(data);
    frame.words.split[link].push_back(1'b0);
    if (converts(frame, link, data)) begin
      if (last_cluster[link] != frame) frame.words.split[link][$] = 1'b1;
      last_cluster[link] = frame;
    end
    if (last) end_share(frame, link, cycle, 1'b1);
  endfunction

  // A cluster of the other open event in between ends the row merge's pending
  // cluster, so the framer marks the word after it. The test repeats the
  // checks and caps of ingest. Early and overrun events convert nothing.
  function bit converts(wac_frame frame, int link, bit [63:0] data);
    link_word_t word = link_word_t'(data);
    int layer = int'(word.layer);

    if (!frame.accepted || word.empty || !wac_event_proc::well_formed(link, word)) return 1'b0;
    if (wac_event_proc::is_home_link(link)) return ++frame.home_words[link] <= int'(MaxHome);
    return ++frame.nbr_words[link][layer] <= int'(MaxNbr);
  endfunction

  function void end_share(wac_frame frame, int link, longint cycle, bit tlast = 1'b0);
    if (frame.accepted) begin
      int ahead = queue_end(link, cycle);
      if (tlast) frame.words.tlast_with_word[link] = ahead == 0;
    end
    frame.ended[link] = 1'b1;
    if (frame.ended == '1) close_in(frame, cycle);
  endfunction

  // The ingest passes on one share end per link and cycle and holds the
  // second for a cycle. It queues the ends of accepted events only, and
  // those of a cycle come in the order of the model's calls, with a TLAST
  // end last. Returns the number of ends ahead of this one.
  function int queue_end(int link, longint cycle);
    int ahead;
    if (cycle != queue_cycle[link]) begin
      queue_held[link] = (cycle == queue_cycle[link] + 1) &&
                         (int'(queue_held[link]) + queue_count[link] >= 2);
      queue_cycle[link] = cycle;
      queue_count[link] = 0;
    end
    ahead = int'(queue_held[link]) + queue_count[link];
    queue_count[link]++;
    return ahead;
  endfunction

  // ==========================================================================
  // EVENT START
  // ==========================================================================
  function wac_frame open_event(longint cycle, bit [7:0] tag);
    wac_frame frame = new();
    int buffer;

    frame.tag = tag;
    frame.number = frames_opened++;
    frame.t0 = cycle;
    frame.words.tlast_with_word = '0;
    frame.bank = active_bank;
    frame.links = enabled_links();
    frame.ended = ~frame.links;  // a masked link's share counts as ended
    frame.window = tables[frame.bank].window_cycles();
    framed_tags.push_back(tag);
    if (framed_tags.size() > 4) void'(framed_tags.pop_front());

    // An event opened while disabled leaves s_prev and every count alone.
    if (!enabled) begin
      frame.unaccepted = 1'b1;
      return frame;
    end

    if (has_s_prev && cycle < s_prev + longint'(EventPeriod) - longint'(StartJitter)) begin
      early_pending = 1'b1;
      count(CntEarly);
      return frame;
    end

    frame.s = has_s_prev ? ((cycle > s_prev + longint'(EventPeriod)) ?
                            cycle : s_prev + longint'(EventPeriod)) : cycle;
    buffer = next_buffer;
    // Early and overrun events leave s_prev, the sequence number and the
    // buffer count alone.
    if (cycle < buffer_free[buffer]) begin
      overrun_pending = 1'b1;
      count(CntOverrun);
      return frame;
    end

    frame.accepted = 1'b1;
    frame.seq = next_seq;
    frame.buffer = buffer;
    next_seq++;
    next_buffer = (next_buffer + 1) % NumBufs;
    s_prev = frame.s;
    has_s_prev = 1'b1;
    buffer_free[buffer] = frame.s + longint'(SeedOffset) + longint'(HitReadSpan);
    frame.flags[FlagEarlyPrev] = early_pending;
    frame.flags[FlagOverrunPrev] = overrun_pending;
    early_pending = 1'b0;
    overrun_pending = 1'b0;
    count(CntEvents);

    frame.expected = new();
    frame.expected.t0 = cycle;
    frame.expected.release_cycle = frame.release_cycle();
    frame.expected.tag = tag;
    frame.expected.seq = frame.seq;
    in_flight.push_back(frame);
    in_order.push_back(frame);
    accepted_queue.push_back(frame.expected);
    if (watch_store) store_frames.push_back(frame);
    return frame;
  endfunction

  // ==========================================================================
  // EVENT CLOSE
  // ==========================================================================
  // Events close in t0 order. One whose own close comes while an older event
  // is open, or in the cycle in which an older one closed, stays in its slot
  // and keeps taking words until the cycle after that close.
  function void close_in(wac_frame frame, longint cycle);
    foreach (slot[i]) begin
      if (slot[i] != null && slot[i].number < frame.number) begin
        frame.due = 1'b1;
        return;
      end
    end
    if (cycle <= last_close) begin
      frame.due = 1'b1;
      return;
    end
    close(frame, cycle);
  endfunction

  // The close ends every share still open, without a flag.
  function void close(wac_frame frame, longint cycle);
    last_close = cycle;
    frame.closed = 1'b1;
    if (frame.accepted)
      for (int link = 0; link < NumLinks; link++) if (!frame.ended[link]) void'(queue_end(link, cycle));
    frame.ended = '1;
    foreach (slot[i]) if (slot[i] == frame) slot[i] = null;
    if (!frame.accepted) return;

    frame.proc = new(tables[frame.bank], hyp_limit);
    frame.proc.run(frame.words);
    foreach (counts[i]) counts[i] += frame.proc.counts[i];
    frame.expected.tables = tables[frame.bank];
    foreach (frame.proc.back.reported[i]) begin
      frame.expected.tracks.push_back(frame.proc.track_beat(i));
      frame.expected.track_data.push_back(frame.proc.back.reported[i]);
    end
    frame.update_header();
    if (keep_closed) closed_frames.push_back(frame);

    while (in_order.size() > 0 && in_order[0].closed)
      expected_queue.push_back(in_order.pop_front().expected);
  endfunction

  // The window holds W_IN cycles, t0 to t0 + W_IN - 1, and a word in cycle
  // t0 + W_IN is late. The older slot goes first.
  function void end_cycle(longint cycle);
    wac_frame open[$];

    apply_ctrl(cycle);
    foreach (slot[i]) if (slot[i] != null) open.push_back(slot[i]);
    if (open.size() == 2 && open[1].number < open[0].number) open.reverse();
    foreach (open[i])
      if (open[i].due || cycle >= open[i].t0 + longint'(open[i].window) - 1) close_in(open[i], cycle + 1);
    while (in_flight.size() > 0 && in_flight[0].release_cycle() <= cycle) void'(in_flight.pop_front());
  endfunction

  // ==========================================================================
  // EXPECTED EVENTS
  // ==========================================================================
  function int num_expected();
    return expected_queue.size();
  endfunction

  function wac_expected pop_expected();
    return expected_queue.pop_front();
  endfunction

  function wac_expected peek_expected();
    return expected_queue[0];
  endfunction

  // accepted events not yet handed out, open ones included
  function int num_unfinished();
    return in_order.size();
  endfunction

  // ==========================================================================
  // ONE EVENT WITHOUT FRAMING
  // ==========================================================================
  function void run_event(bit bank, wac_event_words ev, wac_result res);
    wac_event_proc proc = new(tables[bank], hyp_limit);
    proc.run(ev);
    proc.fill_result(res);
  endfunction
endclass
