// Descriptors of the accepted events in flight and their fixed-time strobes.
module wac_event_timer
  import wac_pkg::*;
#(
    localparam int unsigned NumSlots = 2,
    localparam int unsigned EntryW   = $clog2(MaxInFlight)
) (
    input logic clk_i,
    // The disable iff of the assertion macros counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // input cycle of the registered link words
    input time_t time_i,

    // verdict for an event opening in this cycle
    output logic              early_o,
    output logic              overrun_o,
    output seq_t              open_seq_o,
    output buf_t              open_buf_o,
    output logic [EntryW-1:0] open_entry_o,

    // requests from the framer
    input logic                                  alloc_i,
    input tag_t                                  alloc_tag_i,
    input logic                                  alloc_bank_i,
    input evt_flags_t                            alloc_flags_i,
    input evt_flags_t                            open_flags_i,
    input logic       [NumSlots-1:0]             flag_valid_i,
    input logic       [NumSlots-1:0][EntryW-1:0] flag_entry_i,
    input evt_flags_t [NumSlots-1:0]             flag_bits_i,
    input logic                                  late_i,

    // events in flight, and the released tag held in the next cycle
    output logic [MaxInFlight-1:0] entry_valid_o,
    output tag_t [MaxInFlight-1:0] entry_tag_o,
    output logic [MaxInFlight-1:0] entry_release_o,  // released in this cycle
    output logic                   next_held_o,
    output tag_t                   next_held_tag_o,
    output logic [NumBanksCfg-1:0] bank_busy_o,
    output logic [            3:0] in_flight_o,

    // strobes
    output buf_strobe_t index_o,
    output evt_strobe_t seed_start_o,
    output evt_strobe_t fit_start_o,
    output evt_strobe_t release_o
);

  // A strobe is compared against the time of the words in the input register
  // and then registered, so it shows at the ports two cycles after the match.
  localparam int unsigned StrobeLead = 2;
  localparam int unsigned SeedReadSpan = 80;  // hit reads end this long after S_SEED
  localparam int unsigned EarlyGap = EventPeriod - StartJitter;

  localparam time_t IndexDelay = time_t'(IndexOffset - StrobeLead);
  localparam time_t SeedDelay = time_t'(SeedOffset - StrobeLead);
  localparam time_t FitDelay = time_t'(FitOffset - StrobeLead);
  localparam time_t ReleaseDelay = time_t'(Latency - ReleaseLead - StrobeLead);
  localparam time_t BufferHold = time_t'(SeedOffset + SeedReadSpan);
  localparam int unsigned ReleasedHold = ReleaseLead + StrobeLead - 1;

  typedef struct packed {
    logic      valid;
    evt_desc_t desc;
    time_t     index_at;
    time_t     seed_at;
    time_t     fit_at;
    time_t     release_at;
  } entry_t;

  typedef struct packed {
    logic              valid;
    time_t             free_at;  // S_SEED + 80 of the last event in this buffer
    logic [EntryW-1:0] entry;
  } buffer_use_t;

  // ==========================================================================
  // STATE
  // ==========================================================================
  entry_t      [MaxInFlight-1:0]             entry_q;
  entry_t      [MaxInFlight-1:0]             entry_d;
  buffer_use_t [    NumBufs-1:0]             buffer_q;
  buffer_use_t [    NumBufs-1:0]             buffer_d;
  seq_t                                      seq_q;
  seq_t                                      seq_d;
  seq_t                                      seq_next_q;  // seq_q + 1, a cycle late after a step
  buf_t                                      buf_q;
  buf_t                                      buf_d;
  time_t                                     prev_s_q;
  time_t                                     prev_s_d;
  logic                                      prev_valid_q;
  logic                                      prev_valid_d;
  logic        [     EntryW-1:0]             prev_entry_q;
  logic        [     EntryW-1:0]             prev_entry_d;
  logic                                      newest_valid_q;
  logic                                      newest_valid_d;
  logic        [     EntryW-1:0]             newest_q;
  logic        [     EntryW-1:0]             newest_d;
  logic        [            1:0]             released_left_q;  // word cycles still in flight
  logic        [            1:0]             released_left_d;
  tag_t                                      released_tag_q;
  tag_t                                      released_tag_d;
  buf_strobe_t                               index_q;
  evt_strobe_t                               seed_q;
  evt_strobe_t                               fit_q;
  evt_strobe_t                               release_q;

  // Flag updates are applied one cycle late, to keep the framing decision off
  // the strobe registers. The late-word target is taken when the word is, and
  // a late word in the release cycle of the newest event flags nothing. The
  // flags of an event's first cycle go to the newest entry.
  logic        [   NumSlots-1:0]             flag_valid_q;
  logic        [   NumSlots-1:0][EntryW-1:0] flag_entry_q;
  evt_flags_t  [   NumSlots-1:0]             flag_bits_q;
  logic                                      late_q;
  logic        [     EntryW-1:0]             late_entry_q;
  logic                                      open_q;
  evt_flags_t                                open_flags_q;

  // ==========================================================================
  // OPENING VERDICT
  // ==========================================================================
  time_t                                     since_prev;
  time_t                                     after_slot;
  time_t                                     start;
  logic                                      table_full;
  logic                                      buffer_busy;
  time_t                                     buffer_wait;
  logic        [     EntryW-1:0]             free_entry;

  assign since_prev = time_i - prev_s_q;
  assign after_slot = since_prev - time_t'(EventPeriod);
  assign early_o = prev_valid_q && ($signed(since_prev) < $signed(time_t'(EarlyGap)));
  assign start = (prev_valid_q && $signed(
      after_slot
  ) < 0) ? prev_s_q + time_t'(EventPeriod) : time_i;

  assign buffer_wait = time_i - buffer_q[buf_q].free_at;
  assign buffer_busy = buffer_q[buf_q].valid && ($signed(buffer_wait) < 0);

  always_comb begin
    table_full = 1'b1;
    free_entry = '0;
    for (int e = MaxInFlight - 1; e >= 0; e--) begin
      if (!entry_q[e].valid) begin
        table_full = 1'b0;
        free_entry = EntryW'(e);
      end
    end
  end

  // A full table cannot take the event, so it is dropped like an overrun.
  assign overrun_o    = buffer_busy || table_full;
  assign open_seq_o   = seq_q;
  assign open_buf_o   = buf_q;
  assign open_entry_o = free_entry;

  // ==========================================================================
  // FLAGS AND STROBE MATCHES
  // ==========================================================================
  evt_flags_t  [MaxInFlight-1:0] flags_next;
  logic        [MaxInFlight-1:0] index_hit;
  logic        [MaxInFlight-1:0] seed_hit;
  logic        [MaxInFlight-1:0] fit_hit;
  logic        [MaxInFlight-1:0] release_hit;
  evt_flags_t                    late_flag;
  buf_strobe_t                   index_next;
  evt_strobe_t                   seed_next;
  evt_strobe_t                   fit_next;
  evt_strobe_t                   release_next;

  always_comb begin
    late_flag           = '0;
    late_flag.late_word = 1'b1;
    for (int e = 0; e < MaxInFlight; e++) begin
      flags_next[e] = entry_q[e].desc.flags;
      for (int s = 0; s < NumSlots; s++) begin
        if (flag_valid_q[s] && flag_entry_q[s] == EntryW'(e)) begin
          flags_next[e] |= flag_bits_q[s];
        end
      end
      if (late_q && late_entry_q == EntryW'(e)) begin
        flags_next[e] |= late_flag;
      end
      if (open_q && newest_q == EntryW'(e)) begin
        flags_next[e] |= open_flags_q;
      end
      index_hit[e]   = entry_q[e].valid && entry_q[e].index_at == time_i;
      seed_hit[e]    = entry_q[e].valid && entry_q[e].seed_at == time_i;
      fit_hit[e]     = entry_q[e].valid && entry_q[e].fit_at == time_i;
      release_hit[e] = entry_q[e].valid && entry_q[e].release_at == time_i;
    end
  end

  // ==========================================================================
  // NEXT STATE
  // ==========================================================================
  always_comb begin
    entry_d         = entry_q;
    buffer_d        = buffer_q;
    seq_d           = seq_q;
    buf_d           = buf_q;
    prev_s_d        = prev_s_q;
    prev_valid_d    = prev_valid_q;
    prev_entry_d    = prev_entry_q;
    newest_valid_d  = newest_valid_q;
    newest_d        = newest_q;
    released_left_d = (released_left_q != '0) ? released_left_q - 1'b1 : '0;
    released_tag_d  = released_tag_q;
    index_next      = '0;
    seed_next       = '0;
    fit_next        = '0;
    release_next    = '0;

    for (int e = MaxInFlight - 1; e >= 0; e--) begin
      entry_d[e].desc.flags = flags_next[e];
      if (index_hit[e]) begin
        index_next.valid  = 1'b1;
        index_next.buffer = entry_q[e].desc.buffer;
      end
      if (seed_hit[e]) begin
        seed_next.valid      = 1'b1;
        seed_next.desc       = entry_q[e].desc;
        seed_next.desc.flags = flags_next[e];
      end
      if (fit_hit[e]) begin
        fit_next.valid      = 1'b1;
        fit_next.desc       = entry_q[e].desc;
        fit_next.desc.flags = flags_next[e];
      end
      if (release_hit[e]) begin
        release_next.valid      = 1'b1;
        release_next.desc       = entry_q[e].desc;
        release_next.desc.flags = flags_next[e];
      end
    end

    // retire released events
    for (int e = 0; e < MaxInFlight; e++) begin
      if (release_hit[e]) begin
        entry_d[e].valid = 1'b0;
        released_left_d  = 2'(ReleasedHold);
        released_tag_d   = entry_q[e].desc.tag;

        // Only reset forgets s_prev. Dropping it at the release keeps the
        // wrapping compares valid and changes nothing, because every later
        // t0 is far past s_prev + 64 by then.
        if (prev_entry_q == EntryW'(e)) begin
          prev_valid_d = 1'b0;
        end
        if (newest_q == EntryW'(e)) begin
          newest_valid_d = 1'b0;
        end
        for (int b = 0; b < NumBufs; b++) begin
          if (buffer_q[b].entry == EntryW'(e)) begin
            buffer_d[b].valid = 1'b0;
          end
        end
      end
    end

    // A free entry takes the descriptor of a possible new event in every
    // cycle, so that only its valid bit waits for the framing decision.
    if (!table_full) begin
      entry_d[free_entry].desc.seq    = seq_q;
      entry_d[free_entry].desc.buffer = buf_q;
      entry_d[free_entry].desc.tag    = alloc_tag_i;
      entry_d[free_entry].desc.t0     = time_i;
      entry_d[free_entry].desc.s      = start;
      entry_d[free_entry].desc.bank   = alloc_bank_i;
      entry_d[free_entry].desc.flags  = alloc_flags_i;
      entry_d[free_entry].index_at    = start + IndexDelay;
      entry_d[free_entry].seed_at     = start + SeedDelay;
      entry_d[free_entry].fit_at      = start + FitDelay;
      entry_d[free_entry].release_at  = time_i + ReleaseDelay;
    end

    // new accepted event
    if (alloc_i) begin
      entry_d[free_entry].valid = 1'b1;
      buffer_d[buf_q].valid     = 1'b1;
      buffer_d[buf_q].free_at   = start + BufferHold;
      buffer_d[buf_q].entry     = free_entry;

      seq_d                     = seq_next_q;
      buf_d                     = (buf_q == buf_t'(NumBufs - 1)) ? '0 : buf_q + 1'b1;
      prev_s_d                  = start;
      prev_valid_d              = 1'b1;
      prev_entry_d              = free_entry;
      newest_valid_d            = 1'b1;
      newest_d                  = free_entry;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q         <= '0;
      buffer_q        <= '0;
      seq_q           <= '0;
      seq_next_q      <= seq_t'(1);
      buf_q           <= '0;
      prev_s_q        <= '0;
      prev_valid_q    <= 1'b0;
      prev_entry_q    <= '0;
      newest_valid_q  <= 1'b0;
      newest_q        <= '0;
      index_q         <= '0;
      seed_q          <= '0;
      fit_q           <= '0;
      release_q       <= '0;
      flag_valid_q    <= '0;
      flag_entry_q    <= '0;
      flag_bits_q     <= '0;
      late_q          <= 1'b0;
      late_entry_q    <= '0;
      open_q          <= 1'b0;
      open_flags_q    <= '0;
      released_left_q <= '0;
      released_tag_q  <= '0;
    end else begin
      entry_q         <= entry_d;
      buffer_q        <= buffer_d;
      seq_q           <= seq_d;
      seq_next_q      <= seq_q + 1'b1;
      buf_q           <= buf_d;
      prev_s_q        <= prev_s_d;
      prev_valid_q    <= prev_valid_d;
      prev_entry_q    <= prev_entry_d;
      newest_valid_q  <= newest_valid_d;
      newest_q        <= newest_d;
      index_q         <= index_next;
      seed_q          <= seed_next;
      fit_q           <= fit_next;
      release_q       <= release_next;
      flag_valid_q    <= flag_valid_i;
      flag_entry_q    <= flag_entry_i;
      flag_bits_q     <= flag_bits_i;
      late_q          <= late_i && newest_valid_q && !release_hit[newest_q];
      late_entry_q    <= newest_q;
      open_q          <= alloc_i;
      open_flags_q    <= open_flags_i;
      released_left_q <= released_left_d;
      released_tag_q  <= released_tag_d;
    end
  end

  // ==========================================================================
  // OUTPUTS
  // ==========================================================================
  always_comb begin
    bank_busy_o = '0;
    in_flight_o = '0;
    for (int e = 0; e < MaxInFlight; e++) begin
      entry_valid_o[e] = entry_q[e].valid;
      entry_tag_o[e]   = entry_q[e].desc.tag;
      if (entry_q[e].valid) begin
        bank_busy_o[entry_q[e].desc.bank] = 1'b1;
        in_flight_o                       = in_flight_o + 1'b1;
      end
    end
  end

  assign entry_release_o = release_hit;
  assign next_held_o     = released_left_d != '0;
  assign next_held_tag_o = released_tag_d;

  assign index_o         = index_q;
  assign seed_start_o    = seed_q;
  assign fit_start_o     = fit_q;
  assign release_o       = release_q;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  `include "wac_assert.svh"

  `WAC_ASSERT_NEVER(AllocWhenFull, alloc_i && table_full)
  `WAC_ASSERT_NEVER(AllocEarly, alloc_i && (early_o || overrun_o))
  `WAC_ASSERT(InFlightBound, in_flight_o <= 4'(MaxInFlight))
  `WAC_ASSERT(OneIndexMatch, $onehot0(index_hit))
  `WAC_ASSERT(OneSeedMatch, $onehot0(seed_hit))
  `WAC_ASSERT(OneFitMatch, $onehot0(fit_hit))
  `WAC_ASSERT(FitStrobeOneCycle, fit_start_o.valid |=> !fit_start_o.valid)
  `WAC_ASSERT(OneReleaseMatch, $onehot0(release_hit))
  `WAC_ASSERT(IndexStrobeOneCycle, index_o.valid |=> !index_o.valid)
  `WAC_ASSERT(SeedStrobeOneCycle, seed_start_o.valid |=> !seed_start_o.valid)
  `WAC_ASSERT(ReleaseStrobeOneCycle, release_o.valid |=> !release_o.valid)
  `WAC_ASSERT_KNOWN(ReleaseKnown, release_o.valid)
  `WAC_ASSERT(ReleaseSpacing, release_o.valid |=> !release_o.valid [* EarlyGap - 1])
  `WAC_ASSERT(LateTargetInFlight, late_q |-> entry_q[late_entry_q].valid)
  `WAC_ASSERT(BufferSteps, alloc_i |=> buf_q == (($past(buf_q) == buf_t'(NumBufs - 1)) ? '0 : $past
                           (buf_q) + 1'b1))
  `WAC_ASSERT(BufferHeld, !alloc_i |=> $stable(buf_q))
  // The next sequence number is registered, so that the opening decision
  // only selects it. It is stale in the cycle after a step, which never
  // accepts an event.
  `WAC_ASSERT(SeqNextReady, alloc_i |-> seq_next_q == seq_q + 1'b1)

  // With a previous start, accepted events are at least EarlyGap cycles apart,
  // which bounds the release spacing and the number in flight.
  `WAC_ASSERT(AcceptedSpacing, alloc_i && prev_valid_q |-> $signed(since_prev) >= $signed
                               (time_t'(EarlyGap)))

endmodule
