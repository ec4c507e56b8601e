// Track classes by charge and pT level, top eight per class, and the output order.
`include "wac_assert.svh"

module wac_select
  import wac_pkg::*;
#(
    parameter int unsigned NumTracks = MaxTracks,  // classed tracks per event
    parameter int unsigned Keep      = 8           // reported tracks per class, a power of two
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           in_valid_i,
    input  fit_out_t                       in_i,
    input  params_t      [NumBanksCfg-1:0] params_i,
    output logic                           track_valid_o,
    output track_t                         track_o,
    input  logic                           track_ready_i,
    output sel_summary_t                   summary_o,
    output flag_report_t                   flag_o,
    output cnt_inc_t                       cnt_inc_o
);

  localparam int unsigned NumLevels = 4;
  localparam int unsigned LevelW = $clog2(NumLevels);
  localparam int unsigned ClassW = $clog2(NumClasses);
  localparam int unsigned RankW = $clog2(Keep) + 1;  // saturates at Keep
  localparam int unsigned CountW = 6;
  localparam int unsigned IndexW = $clog2(NumTracks);
  localparam int unsigned TotalW = IndexW + 1;
  localparam int unsigned RamDepth = 2 * NumTracks;

  typedef logic [FitW-1:0] key_t;  // |rho|
  typedef logic [ClassW-1:0] class_t;
  typedef logic [RankW-1:0] rank_t;
  typedef logic [$clog2(Keep)-1:0] place_t;  // rank of a kept track
  typedef logic [CountW-1:0] count_t;
  typedef logic [TotalW-1:0] total_t;
  typedef logic [IndexW-1:0] index_t;  // fit index of a classed track

  // track beat without kind, class and reserved bits
  typedef struct packed {
    fit_t                 rho;
    fit_t                 phi0;
    fit_t                 cot;
    fit_t                 z0;
    logic [15:0]          chi2;
    logic [NumLayers-1:0] mask;
    grid_t                rphi_lane;
    grid_t                rz_lane;
  } payload_t;

  // Output position p holds level 3 - p / 2 of side p mod 2, so the class is
  // {p[0], ~p[2:1]} and the position of class c is {~c[1:0], c[2]}.
  function automatic class_t position_class(class_t position);
    return {position[0], ~position[ClassW-1:1]};
  endfunction

  function automatic class_t class_position(class_t cls);
    return {~cls[LevelW-1:0], cls[ClassW-1]};
  endfunction

  function automatic key_t magnitude(fit_t rho);
    return rho[FitW-1] ? key_t'(-rho) : key_t'(rho);
  endfunction

  function automatic logic [TotalW:0] count_ones(logic [MaxTracks-1:0] bits);
    logic [15:0][1:0] pairs;
    logic [ 7:0][2:0] quads;
    logic [ 3:0][3:0] octets;
    logic [ 1:0][4:0] halves;
    for (int k = 0; k < 16; k++) pairs[k] = 2'(bits[2*k]) + 2'(bits[2*k+1]);
    for (int k = 0; k < 8; k++) quads[k] = 3'(pairs[2*k]) + 3'(pairs[2*k+1]);
    for (int k = 0; k < 4; k++) octets[k] = 4'(quads[2*k]) + 4'(quads[2*k+1]);
    for (int k = 0; k < 2; k++) halves[k] = 5'(octets[2*k]) + 5'(octets[2*k+1]);
    return (TotalW + 1)'(halves[0]) + (TotalW + 1)'(halves[1]);
  endfunction

  function automatic index_t encode(logic [NumTracks-1:0] onehot);
    index_t index;
    index = '0;
    for (int unsigned i = 0; i < NumTracks; i++) begin
      if (onehot[i]) begin
        index |= index_t'(i);
      end
    end
    return index;
  endfunction

  // ==========================================================================
  // CLASSIFY
  // ==========================================================================
  logic                 in_track;
  logic                 in_side;
  key_t                 in_key;
  logic [NumLevels-1:0] in_within;
  logic [   LevelW-1:0] in_level;
  logic                 in_below;

  always_comb begin
    in_track = in_valid_i && !in_i.empty;
    in_side  = !in_i.beat.rho[FitW-1];
    in_key   = magnitude(in_i.beat.rho);
    for (int unsigned level = 0; level < NumLevels; level++) begin
      in_within[level] = in_key <= params_i[in_i.bank].pt_limit[in_side][level];
    end

    in_level = '0;
    for (int unsigned level = 0; level < NumLevels; level++) begin
      if (in_within[level]) begin
        in_level = LevelW'(level);
      end
    end
    in_below = !(|in_within);
  end

  // ==========================================================================
  // PAYLOAD STORE
  // ==========================================================================
  // Payloads are written on arrival at the event's fit index among its
  // classed tracks. Events alternate between the two halves of the RAM, so
  // one event is read out while the next one arrives.
  total_t   in_index_q;
  logic     in_bank_q;
  logic     ram_ren;
  index_t   ram_rslot;
  logic     read_bank_q;
  payload_t ram_wdata;
  payload_t ram_rdata;

  assign ram_wdata = '{
          rho: in_i.beat.rho,
          phi0: in_i.beat.phi0,
          cot: in_i.beat.cot,
          z0: in_i.beat.z0,
          chi2: in_i.beat.chi2,
          mask: in_i.beat.mask,
          rphi_lane: in_i.beat.rphi_lane,
          rz_lane: in_i.beat.rz_lane
      };

  wac_ram_1r1w #(
      .Depth(RamDepth),
      .Width($bits(payload_t))
  ) u_payload_ram (
      .clk_i  (clk_i),
      .wen_i  (in_track),
      .waddr_i({in_bank_q, in_index_q[IndexW-1:0]}),
      .wdata_i(ram_wdata),
      .ren_i  (ram_ren),
      .raddr_i({read_bank_q, ram_rslot}),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_index_q <= '0;
      in_bank_q  <= 1'b0;
    end else if (in_valid_i) begin
      if (in_i.last) begin
        in_index_q <= '0;
        in_bank_q  <= !in_bank_q;
      end else if (in_track && !in_below) begin
        in_index_q <= in_index_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // RANK STAGE REGISTERS
  // ==========================================================================
  logic   beat_valid_q;
  logic   beat_last_q;
  logic   beat_insert_q;
  logic   beat_below_q;
  class_t beat_class_q;
  key_t   beat_key_q;
  seq_t   beat_seq_q;
  total_t beat_index_q;
  logic   beat_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q  <= 1'b0;
      beat_last_q   <= 1'b0;
      beat_insert_q <= 1'b0;
      beat_below_q  <= 1'b0;
    end else begin
      beat_valid_q  <= in_valid_i;
      beat_last_q   <= in_valid_i && in_i.last;
      beat_insert_q <= in_track && !in_below;
      beat_below_q  <= in_track && in_below;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      beat_class_q <= {in_side, in_level};
      beat_key_q   <= in_key;
      beat_seq_q   <= in_i.seq;
      beat_index_q <= in_index_q;
      beat_bank_q  <= in_bank_q;
    end
  end

  // ==========================================================================
  // RANK BY COUNTING
  // ==========================================================================
  // A new track ranks behind every earlier track of its class with a key at
  // or below its own, and every later-ranked one moves down by one. Ranks
  // saturate at Keep, which marks a track beyond the eighth.
  class_t [ NumTracks-1:0] table_class_q;
  key_t   [ NumTracks-1:0] table_key_q;
  rank_t  [ NumTracks-1:0] table_rank_q;
  count_t [NumClasses-1:0] class_count_q;
  total_t                  table_total_q;  // classed tracks of the event
  logic                    table_bank_q;
  seq_t                    table_seq_q;
  logic                    table_end_q;  // event complete, waiting for readout

  logic   [ NumTracks-1:0] same_class;
  logic   [ NumTracks-1:0] ahead;
  logic   [ NumTracks-1:0] behind;
  logic   [      TotalW:0] ahead_count;
  rank_t                   new_rank;
  index_t                  new_slot;
  class_t [ NumTracks-1:0] class_next;
  rank_t  [ NumTracks-1:0] rank_next;
  count_t [NumClasses-1:0] count_next;
  total_t                  total_next;
  seq_t                    seq_next;
  logic                    end_next;
  logic                    class_full;

  always_comb begin
    for (int unsigned i = 0; i < NumTracks; i++) begin
      same_class[i] = total_t'(i) < table_total_q && table_class_q[i] == beat_class_q;
      ahead[i] = same_class[i] && table_key_q[i] <= beat_key_q;
      behind[i] = same_class[i] && !ahead[i];
    end

    ahead_count = count_ones(MaxTracks'(ahead));
    new_rank    = (ahead_count >= (TotalW + 1)'(Keep)) ? rank_t'(Keep) : rank_t'(ahead_count);
    new_slot    = table_total_q[IndexW-1:0];

    class_next  = table_class_q;
    rank_next   = table_rank_q;
    for (int unsigned i = 0; i < NumTracks; i++) begin
      if (beat_insert_q && behind[i] && table_rank_q[i] != rank_t'(Keep)) begin
        rank_next[i] = table_rank_q[i] + 1'b1;
      end
    end
    if (beat_insert_q) begin
      class_next[new_slot] = beat_class_q;
      rank_next[new_slot]  = new_rank;
    end

    count_next = class_count_q;
    if (beat_insert_q) begin
      count_next[beat_class_q] = class_count_q[beat_class_q] + 1'b1;
    end
    class_full = class_count_q[beat_class_q] >= count_t'(Keep);

    total_next = table_total_q + total_t'(beat_insert_q);
    seq_next   = beat_valid_q ? beat_seq_q : table_seq_q;
    end_next   = table_end_q || beat_last_q;
  end

  always_ff @(posedge clk_i) begin
    if (beat_insert_q) begin
      table_class_q[new_slot] <= beat_class_q;
      table_key_q[new_slot]   <= beat_key_q;
    end
    table_rank_q <= rank_next;
  end

  // ==========================================================================
  // HANDOVER TO READOUT
  // ==========================================================================
  // The ranked event moves to the readout table in the cycle its last beat is
  // ranked, or, when the previous event is still being read, once that
  // event's summary leaves. The rank table is then free for the next event.
  typedef enum logic [1:0] {
    ReadIdle,
    ReadTracks,
    ReadFlush,
    ReadSummary
  } read_state_e;

  read_state_e                  read_state_q;
  class_t      [ NumTracks-1:0] read_class_q;
  place_t      [ NumTracks-1:0] read_rank_q;
  logic        [ NumTracks-1:0] read_kept_q;
  count_t      [NumClasses-1:0] read_count_q;
  seq_t                         read_seq_q;
  class_t                       read_position_q;
  place_t                       read_place_q;

  logic                         read_free;
  logic                         handover;
  logic        [NumClasses-1:0] next_nonempty;
  class_t                       next_first;

  assign read_free = read_state_q == ReadIdle || read_state_q == ReadSummary;
  assign handover  = end_next && read_free;

  always_comb begin
    for (int unsigned position = 0; position < NumClasses; position++) begin
      next_nonempty[position] = count_next[position_class(class_t'(position))] != '0;
    end
    next_first = '0;
    for (int position = NumClasses - 1; position >= 0; position--) begin
      if (next_nonempty[position]) begin
        next_first = class_t'(position);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      class_count_q <= '0;
      table_total_q <= '0;
      table_bank_q  <= 1'b0;
      table_seq_q   <= '0;
      table_end_q   <= 1'b0;
    end else begin
      table_seq_q <= seq_next;
      if (handover) begin
        class_count_q <= '0;
        table_total_q <= '0;
        table_bank_q  <= !table_bank_q;
        table_end_q   <= 1'b0;
      end else begin
        class_count_q <= count_next;
        table_total_q <= total_next;
        table_end_q   <= end_next;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (handover) begin
      read_class_q <= class_next;
      for (int unsigned i = 0; i < NumTracks; i++) begin
        read_rank_q[i] <= rank_next[i][RankW-2:0];
        read_kept_q[i] <= total_t'(i) < total_next && !rank_next[i][RankW-1];
      end
    end
  end

  // ==========================================================================
  // READOUT
  // ==========================================================================
  // One track per cycle, by output position and rank. The match over the
  // readout table is one-hot and gives the fit index of the payload.
  logic   [ NumTracks-1:0] match;
  logic                    issue;
  class_t                  read_class;
  count_t                  read_class_count;
  logic                    class_done;
  logic   [NumClasses-1:0] later_nonempty;
  class_t                  later_first;

  always_comb begin
    read_class = position_class(read_position_q);
    for (int unsigned i = 0; i < NumTracks; i++) begin
      match[i] = read_kept_q[i] && read_class_q[i] == read_class && read_rank_q[i] == read_place_q;
    end

    read_class_count = read_count_q[read_class];
    class_done = read_class_count >= count_t'(Keep) ? read_place_q == place_t'(Keep - 1)
                                                    : count_t'(read_place_q) + 1'b1 == read_class_count;

    for (int unsigned position = 0; position < NumClasses; position++) begin
      later_nonempty[position] = class_t'(position) > read_position_q
                              && read_count_q[position_class(class_t'(position))] != '0;
    end
    later_first = '0;
    for (int position = NumClasses - 1; position >= 0; position--) begin
      if (later_nonempty[position]) begin
        later_first = class_t'(position);
      end
    end
  end

  assign issue     = read_state_q == ReadTracks;
  assign ram_ren   = issue;
  assign ram_rslot = encode(match);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_state_q    <= ReadIdle;
      read_count_q    <= '0;
      read_seq_q      <= '0;
      read_bank_q     <= 1'b0;
      read_position_q <= '0;
      read_place_q    <= '0;
    end else if (handover) begin
      read_state_q    <= |next_nonempty ? ReadTracks : ReadSummary;
      read_count_q    <= count_next;
      read_seq_q      <= seq_next;
      read_bank_q     <= table_bank_q;
      read_position_q <= next_first;
      read_place_q    <= '0;
    end else begin
      unique case (read_state_q)
        ReadTracks: begin
          if (!class_done) begin
            read_place_q <= read_place_q + 1'b1;
          end else if (|later_nonempty) begin
            read_position_q <= later_first;
            read_place_q    <= '0;
          end else begin
            read_state_q <= ReadFlush;
          end
        end
        ReadFlush:   read_state_q <= ReadSummary;
        ReadSummary: read_state_q <= ReadIdle;
        default:     read_state_q <= ReadIdle;
      endcase
    end
  end

  // ==========================================================================
  // OUTPUTS
  // ==========================================================================
  // The beat comes straight from the RAM output, which the macro registers.
  logic   out_valid_q;
  class_t out_class_q;
  logic   sel_cut;
  logic   drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      drop_q      <= 1'b0;
    end else begin
      out_valid_q <= issue;
      drop_q      <= beat_insert_q && class_full;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      out_class_q <= read_class;
    end
  end

  always_comb begin
    sel_cut = 1'b0;
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      sel_cut |= read_count_q[cls] > count_t'(Keep);
    end
  end

  assign track_valid_o = out_valid_q;
  assign track_o = '{
          seq: read_seq_q,
          beat: '{
              kind: BeatTrack,
              rho: ram_rdata.rho,
              phi0: ram_rdata.phi0,
              cot: ram_rdata.cot,
              z0: ram_rdata.z0,
              chi2: ram_rdata.chi2,
              mask: ram_rdata.mask,
              cls: out_class_q,
              rphi_lane: ram_rdata.rphi_lane,
              rz_lane: ram_rdata.rz_lane,
              reserved: '0
          }
      };

  always_comb begin
    summary_o              = '0;
    summary_o.valid        = read_state_q == ReadSummary;
    summary_o.seq          = read_seq_q;
    summary_o.class_count  = read_count_q;

    flag_o                 = '0;
    flag_o.valid           = summary_o.valid && sel_cut;
    flag_o.seq             = read_seq_q;
    flag_o.flags.sel_cut   = 1'b1;

    cnt_inc_o              = '0;
    cnt_inc_o[CntSelDrop]  = CntIncW'(drop_q);
    cnt_inc_o[CntSelBelow] = CntIncW'(beat_below_q);
  end

  // fixed fields of the fitter's beat
  logic unused_inputs;
  assign unused_inputs = ^{in_i.beat.kind, in_i.beat.cls, in_i.beat.reserved};

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  /* verilator lint_off SYNCASYNCNET */
  logic   in_open_q;  // a beat of the event arrived before its last
  slot_t  in_order_q;
  seq_t   in_seq_q;
  index_t out_slot_q;
  logic   out_seen_q;  // a track of the current readout left
  class_t out_position_q;
  key_t   out_key_q;
  index_t out_prev_slot_q;
  seq_t   out_seq_q;
  logic   summary_seen_q;
  seq_t   summary_seq_q;
  total_t sent_q;
  total_t reported;
  class_t out_position;
  key_t   out_key;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_open_q       <= 1'b0;
      in_order_q      <= '0;
      in_seq_q        <= '0;
      out_slot_q      <= '0;
      out_seen_q      <= 1'b0;
      out_position_q  <= '0;
      out_key_q       <= '0;
      out_prev_slot_q <= '0;
      out_seq_q       <= '0;
      summary_seen_q  <= 1'b0;
      summary_seq_q   <= '0;
      sent_q          <= '0;
    end else begin
      if (in_valid_i) begin
        in_open_q <= !in_i.last;
        in_seq_q  <= in_i.seq;
        if (!in_i.empty) begin
          in_order_q <= in_i.order;
        end
      end

      if (issue) begin
        out_slot_q <= ram_rslot;
      end
      if (track_valid_o) begin
        out_seen_q      <= 1'b1;
        out_position_q  <= out_position;
        out_key_q       <= out_key;
        out_prev_slot_q <= out_slot_q;
        out_seq_q       <= track_o.seq;
        sent_q          <= sent_q + 1'b1;
      end
      if (summary_o.valid) begin
        out_seen_q     <= 1'b0;
        summary_seen_q <= 1'b1;
        summary_seq_q  <= summary_o.seq;
        sent_q         <= '0;
      end
    end
  end

  always_comb begin
    reported = '0;
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      reported += read_count_q[cls] > count_t'(Keep) ? total_t'(Keep) : total_t'(read_count_q[cls]);
    end
    out_position = class_position(track_o.beat.cls);
    out_key      = magnitude(track_o.beat.rho);
  end

  // verilog_format: off
  // input stream
  `WAC_ASSERT_KNOWN(InValidKnown, in_valid_i)
  `WAC_ASSERT_KNOWN(InBeatKnown, in_valid_i ? in_i : '0)
  `WAC_ASSERT(EmptyIsLast, in_valid_i && in_i.empty |-> in_i.last)
  `WAC_ASSERT(OneSeqPerEvent, in_valid_i && in_open_q |-> in_i.seq == in_seq_q)
  `WAC_ASSERT(FitOrderRises, in_valid_i && !in_i.empty && in_open_q |-> in_i.order > in_order_q)
  `WAC_ASSERT(AtMostMaxTracks, in_track |-> in_index_q < total_t'(NumTracks))
  `WAC_ASSERT_NEVER(BeatWhileHeld, beat_valid_q && table_end_q)
  `WAC_ASSERT(SlotIsTotal, beat_insert_q |-> beat_index_q == table_total_q)
  `WAC_ASSERT(BankFollows, beat_insert_q |-> beat_bank_q == table_bank_q)
  `WAC_ASSERT_NEVER(WriteIntoReadBank, in_track && read_state_q != ReadIdle && in_bank_q == read_bank_q)

  // readout
  `WAC_ASSERT(TrackReady, track_ready_i)
  `WAC_ASSERT(IssueOneHot, issue |-> $onehot(match))
  `WAC_ASSERT_KNOWN(TrackValidKnown, track_valid_o)
  `WAC_ASSERT_KNOWN(TrackKnown, track_valid_o ? track_o : '0)
  `WAC_ASSERT_KNOWN(SummaryKnown, summary_o)
  `WAC_ASSERT_NEVER(TrackWithSummary, track_valid_o && summary_o.valid)

  // output order: position never falls, |rho| never falls within a class,
  // and equal |rho| leaves in fit order
  `WAC_ASSERT(PositionRises,
              track_valid_o && out_seen_q |-> out_position >= out_position_q)
  `WAC_ASSERT(KeyRises,
              track_valid_o && out_seen_q && out_position == out_position_q |-> out_key >= out_key_q)
  `WAC_ASSERT(TieInFitOrder,
              track_valid_o && out_seen_q && out_position == out_position_q && out_key == out_key_q
                |-> out_slot_q > out_prev_slot_q)
  `WAC_ASSERT(OneEventPerReadout, track_valid_o && out_seen_q |-> track_o.seq == out_seq_q)

  // one summary per event, after its tracks
  `WAC_ASSERT_NEVER(TrackAfterSummary,
                    track_valid_o && summary_seen_q && track_o.seq == summary_seq_q)
  `WAC_ASSERT(SummaryInSeqOrder,
              summary_o.valid && summary_seen_q |-> summary_o.seq == summary_seq_q + 1'b1)
  `WAC_ASSERT(SummaryAfterAll, summary_o.valid |-> sent_q == reported)

  `WAC_COVER(EventHeld, table_end_q && !read_free)
  `WAC_COVER(HandoverAtSummary, handover && read_state_q == ReadSummary)
  `WAC_COVER(FullReadout, summary_o.valid && sent_q == total_t'(NumTracks))
  `WAC_COVER(ClassCut, flag_o.valid)
  `WAC_COVER(EmptyEvent, summary_o.valid && summary_o.class_count == '0)
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */

endmodule
