// Result buffers and the fixed-latency release of events onto the track output.
`include "wac_assert.svh"

module wac_out_sched
  import wac_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // tracks in arrival order
    input  logic   track_valid_i,
    input  track_t track_i,
    output logic   track_ready_o,

    // class counts of an event, after its tracks
    input sel_summary_t summary_i,

    // flag reports of select, dedupe, rz, rphi, seed and store, high to low
    input flag_report_t [5:0] flag_i,

    // release strobe, ReleaseLead cycles before the slot
    input evt_strobe_t release_i,

    // track output
    output logic            out_tvalid_o,
    input  logic            out_tready_i,
    output logic [OutW-1:0] out_tdata_o,
    output logic            out_tlast_o,

    output cnt_inc_t cnt_inc_o
);

  localparam int unsigned NumFlagSrc = 6;
  localparam int unsigned ReqTrack = 0;
  localparam int unsigned ReqSummary = 1;
  localparam int unsigned ReqFlag0 = 2;
  localparam int unsigned NumReq = ReqFlag0 + NumFlagSrc;
  localparam int unsigned BufW = $clog2(NumResultBufs);
  localparam int unsigned TrackIdxW = $clog2(MaxTracks);
  localparam int unsigned CountW = TrackIdxW + 1;
  localparam int unsigned KindW = $bits(beat_e);
  localparam int unsigned TrackRsvdW = 17;  // track beat bits 16:0
  localparam int unsigned PayloadW = OutW - KindW - TrackRsvdW;
  localparam int unsigned RamDepth = NumResultBufs * MaxTracks;
  localparam int unsigned DeniedDepth = 16;
  localparam int unsigned DeniedW = $clog2(DeniedDepth);
  localparam int unsigned LostW = 8;

  typedef logic [NumResultBufs-1:0] buf_mask_t;
  typedef logic [BufW-1:0] buf_idx_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [PayloadW-1:0] payload_t;
  typedef logic [NumClasses-1:0][5:0] class_count_t;

  function automatic buf_idx_t encode(buf_mask_t onehot);
    buf_idx_t index;
    index = '0;
    for (int unsigned b = 0; b < NumResultBufs; b++) begin
      if (onehot[b]) begin
        index |= BufW'(b);
      end
    end
    return index;
  endfunction

  // ==========================================================================
  // RESULT BUFFER TABLE
  // ==========================================================================
  // At most seven events are in flight, so seq mod 16 is enough to name an
  // event in the record of events that were refused a buffer.
  buf_mask_t                        free_q;
  buf_mask_t                        entry_valid_q;
  seq_t         [NumResultBufs-1:0] entry_seq_q;
  count_t       [NumResultBufs-1:0] entry_count_q;
  evt_flags_t   [NumResultBufs-1:0] entry_flags_q;
  class_count_t [NumResultBufs-1:0] entry_class_q;
  logic         [  DeniedDepth-1:0] denied_q;  // events refused a buffer, by seq mod 16
  logic                             released_q;  // a release was seen since reset
  seq_t                             last_seq_q;  // seq of the latest release strobe

  // ==========================================================================
  // REQUESTS
  // ==========================================================================
  // Tracks, class counts and flag reports of an event are taken up to and
  // including the cycle of its release strobe. Later ones would allocate a buffer that no
  // release ever frees, so any seq at or behind the latest release is dropped.
  logic         [       NumReq-1:0] req_valid;
  seq_t         [       NumReq-1:0] req_seq;
  evt_flags_t   [       NumReq-1:0] req_flags;
  logic         [       NumReq-1:0] req_live;
  logic         [       NumReq-1:0] req_active;
  buf_mask_t    [       NumReq-1:0] req_hit;
  logic         [       NumReq-1:0] req_new;
  logic         [       NumReq-1:0] req_leader;
  buf_mask_t    [       NumReq-1:0] req_alloc;
  buf_mask_t    [       NumReq-1:0] req_target;
  logic         [       NumReq-1:0] req_denied;

  assign req_valid[ReqTrack]   = track_valid_i && track_ready_o;
  assign req_seq[ReqTrack]     = track_i.seq;
  assign req_flags[ReqTrack]   = '0;
  assign req_valid[ReqSummary] = summary_i.valid;
  assign req_seq[ReqSummary]   = summary_i.seq;
  assign req_flags[ReqSummary] = '0;

  for (genvar src = 0; src < NumFlagSrc; src++) begin : gen_flag_req
    // a report without any flag set needs no buffer
    assign req_valid[ReqFlag0+src] = flag_i[src].valid && |flag_i[src].flags;
    assign req_seq[ReqFlag0+src]   = flag_i[src].seq;
    assign req_flags[ReqFlag0+src] = flag_i[src].flags;
  end

  for (genvar req = 0; req < NumReq; req++) begin : gen_req
    seq_t ahead;

    assign ahead = req_seq[req] - last_seq_q;
    assign req_live[req] = !released_q || (ahead != '0 && !ahead[SeqW-1]);
    assign req_active[req] = req_valid[req] && req_live[req]
                          && !denied_q[req_seq[req][DeniedW-1:0]];

    for (genvar b = 0; b < NumResultBufs; b++) begin : gen_hit
      assign req_hit[req][b] = entry_valid_q[b] && entry_seq_q[b] == req_seq[req];
    end

    assign req_new[req] = req_active[req] && !(|req_hit[req]);
  end

  // ==========================================================================
  // ALLOCATION
  // ==========================================================================
  // Every new seq of this cycle has one leader, its lowest request. Leaders
  // take the lowest free buffers in request order, and the other requests of
  // the same seq follow their leader. The n-th leader takes the n-th free
  // buffer, which is found from the free list alone, so the request decode
  // does not pass through a chain of eight picks.
  buf_mask_t [NumResultBufs-1:0] free_nth;
  buf_idx_t                      leaders_before;
  buf_mask_t                     alloc_any;

  always_comb begin
    for (int unsigned b = 0; b < NumResultBufs; b++) begin
      logic [BufW:0] free_below;
      free_below = '0;
      for (int unsigned lower = 0; lower < b; lower++) begin
        free_below += (BufW + 1)'(free_q[lower]);
      end
      for (int unsigned nth = 0; nth < NumResultBufs; nth++) begin
        free_nth[nth][b] = free_q[b] && free_below == (BufW + 1)'(nth);
      end
    end

    leaders_before = '0;
    for (int unsigned req = 0; req < NumReq; req++) begin
      req_leader[req] = req_new[req];
      for (int unsigned prior = 0; prior < req; prior++) begin
        if (req_new[prior] && req_seq[prior] == req_seq[req]) begin
          req_leader[req] = 1'b0;
        end
      end

      req_alloc[req] = '0;
      if (req_leader[req]) begin
        req_alloc[req] = free_nth[leaders_before];
      end
      req_denied[req] = req_leader[req] && req_alloc[req] == '0;
      leaders_before += buf_idx_t'(req_leader[req]);
    end

    alloc_any = '0;
    for (int unsigned req = 0; req < NumReq; req++) begin
      alloc_any |= req_alloc[req];
    end

    for (int unsigned req = 0; req < NumReq; req++) begin
      req_target[req] = req_active[req] ? req_hit[req] : '0;
      for (int unsigned leader = 0; leader <= req; leader++) begin
        if (req_new[req] && req_leader[leader] && req_seq[leader] == req_seq[req]) begin
          req_target[req] |= req_alloc[leader];
        end
      end
    end
  end

  // ==========================================================================
  // TRACK WRITE
  // ==========================================================================
  // The track is the first request, so when its seq has no buffer it leads
  // and takes the lowest free one with index 0. The RAM address is built from
  // the hit and the free list alone, which keeps the other requests off this
  // path.
  logic                            track_hit;
  count_t                          track_index;
  buf_idx_t                        track_buf;
  logic                            track_write;
  logic     [$clog2(RamDepth)-1:0] ram_waddr;
  payload_t                        track_payload;

  always_comb begin
    track_index = '0;
    for (int unsigned b = 0; b < NumResultBufs; b++) begin
      if (req_hit[ReqTrack][b]) begin
        track_index |= entry_count_q[b];
      end
    end
  end

  // tracks past MaxTracks are dropped without a flag
  assign track_hit = |req_hit[ReqTrack];
  assign track_buf = track_hit ? encode(req_hit[ReqTrack]) : encode(free_nth[0]);
  assign track_write   = req_active[ReqTrack] && (track_hit || |free_q)
                      && track_index < count_t'(MaxTracks);
  assign ram_waddr = {track_buf, track_index[TrackIdxW-1:0]};
  assign track_payload = track_i.beat[OutW-KindW-1:TrackRsvdW];

  // ==========================================================================
  // RELEASE LOOKUP
  // ==========================================================================
  evt_strobe_t  release_q;
  buf_mask_t    rel_hit;
  logic         rel_denied;
  count_t       rel_count;
  evt_flags_t   rel_flags;
  class_count_t rel_class;
  logic         out_valid_q;
  logic         out_last_q;
  logic         out_free;
  logic         header_load;
  logic         release_lost;

  always_comb begin
    rel_count = '0;
    rel_flags = '0;
    rel_class = '0;
    for (int unsigned b = 0; b < NumResultBufs; b++) begin
      rel_hit[b] = entry_valid_q[b] && entry_seq_q[b] == release_q.desc.seq;
      if (rel_hit[b]) begin
        rel_count |= entry_count_q[b];
        rel_flags |= entry_flags_q[b];
        rel_class |= entry_class_q[b];
      end
    end
  end

  // The output is free for the header when it is idle or its last beat is
  // taken in this cycle, so the header reaches the port exactly at the slot.
  assign rel_denied   = denied_q[release_q.desc.seq[DeniedW-1:0]];
  assign out_free     = !out_valid_q || (out_tready_i && out_last_q);
  assign header_load  = release_q.valid && !rel_denied && out_free;
  assign release_lost = release_q.valid && !header_load;

  // ==========================================================================
  // TABLE UPDATE
  // ==========================================================================
  logic                           out_done;
  logic                           out_has_buf_q;
  buf_idx_t                       out_buf_q;
  buf_mask_t                      buf_freed;
  evt_flags_t [NumResultBufs-1:0] flags_in;

  always_comb begin
    for (int unsigned b = 0; b < NumResultBufs; b++) begin
      flags_in[b] = '0;
      for (int unsigned req = 0; req < NumReq; req++) begin
        if (req_target[req][b]) begin
          flags_in[b] |= req_flags[req];
        end
      end
    end
  end

  assign out_done = out_valid_q && out_tready_i && out_last_q;
  assign buf_freed = (release_lost ? rel_hit : '0)
                   | ((out_done && out_has_buf_q) ? NumResultBufs'(1) << out_buf_q : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q        <= '1;
      entry_valid_q <= '0;
      entry_seq_q   <= '0;
      entry_count_q <= '0;
      entry_flags_q <= '0;
      denied_q      <= '0;
      released_q    <= 1'b0;
      last_seq_q    <= '0;
      release_q     <= '0;
    end else begin
      free_q <= (free_q & ~alloc_any) | buf_freed;

      for (int unsigned b = 0; b < NumResultBufs; b++) begin
        if (alloc_any[b]) begin
          entry_valid_q[b] <= 1'b1;
          for (int unsigned req = 0; req < NumReq; req++) begin
            if (req_alloc[req][b]) begin
              entry_seq_q[b] <= req_seq[req];
            end
          end
        end else if (release_q.valid && rel_hit[b]) begin
          entry_valid_q[b] <= 1'b0;
        end

        if (req_target[ReqTrack][b] && track_write) begin
          entry_count_q[b] <= track_index + 1'b1;
        end else if (alloc_any[b]) begin
          entry_count_q[b] <= '0;
        end

        if (alloc_any[b] || |flags_in[b]) begin
          entry_flags_q[b] <= (alloc_any[b] ? '0 : entry_flags_q[b]) | flags_in[b];
        end
      end

      if (release_q.valid) begin
        denied_q[release_q.desc.seq[DeniedW-1:0]] <= 1'b0;
      end
      for (int unsigned req = 0; req < NumReq; req++) begin
        if (req_denied[req]) begin
          denied_q[req_seq[req][DeniedW-1:0]] <= 1'b1;
        end
      end

      if (release_i.valid) begin
        released_q <= 1'b1;
        last_seq_q <= release_i.desc.seq;
      end
      release_q <= release_i;
    end
  end

  // class counts are cleared when their buffer is taken, so they need no reset
  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < NumResultBufs; b++) begin
      if (req_target[ReqSummary][b]) begin
        entry_class_q[b] <= summary_i.class_count;
      end else if (alloc_any[b]) begin
        entry_class_q[b] <= '0;
      end
    end
  end

  // ==========================================================================
  // TRACK STORE
  // ==========================================================================
  // Eight buffers of 32 tracks. Only the 107 field bits of a track beat are
  // kept, and the kind and reserved bits are rebuilt on the way out. The read
  // data holds while ren is low, which the beat sequencing relies on.
  logic                            ram_ren;
  logic     [$clog2(RamDepth)-1:0] ram_raddr;
  payload_t                        ram_rdata;

  wac_ram_1r1w #(
      .Depth(RamDepth),
      .Width(PayloadW)
  ) u_track_ram (
      .clk_i  (clk_i),
      .wen_i  (track_write),
      .waddr_i(ram_waddr),
      .wdata_i(track_payload),
      .ren_i  (ram_ren),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  // ==========================================================================
  // OUTPUT BEATS
  // ==========================================================================
  logic                     out_header_q;  // the beat in the register is a header
  logic                     out_slot_q;  // first cycle of the header, the slot
  logic                     out_lost_q;  // header was not taken in its slot
  count_t                   out_ntracks_q;
  count_t                   out_next_q;  // index of the track waiting in ram_rdata
  tag_t                     out_tag_q;
  seq_t                     out_seq_q;
  logic         [ OutW-1:0] out_data_q;
  logic         [LostW-1:0] lost_count_q;

  logic                     out_take;
  logic                     lost_at_slot;
  logic                     load_close;
  logic                     load_track;
  logic                     track_last;
  count_t                   next_index;
  header_beat_t             header;
  track_beat_t              track_beat;
  close_beat_t              close_beat;
  logic         [      1:0] lost_events;
  logic         [  LostW:0] lost_sum;

  assign out_take     = out_valid_q && out_tready_i;
  assign lost_at_slot = out_slot_q && !out_tready_i;
  assign load_close   = out_take && out_header_q && (out_lost_q || out_ntracks_q == '0);
  assign load_track   = out_take && !out_last_q && !load_close;
  assign next_index   = out_next_q + 1'b1;
  assign track_last   = next_index == out_ntracks_q;

  always_comb begin
    header             = '0;
    header.kind        = BeatHeader;
    header.tag         = release_q.desc.tag;
    header.seq         = release_q.desc.seq;
    header.lost        = lost_count_q;
    header.ntracks     = rel_count;
    header.class_count = rel_class;
    header.flags       = release_q.desc.flags | rel_flags;

    track_beat         = track_beat_t'({BeatTrack, ram_rdata, TrackRsvdW'(0)});

    close_beat         = '0;
    close_beat.kind    = out_lost_q ? BeatLost : BeatTrailer;
    close_beat.tag     = out_tag_q;
    close_beat.seq     = out_seq_q;
  end

  // read the first track with the header, then each next one as a track leaves
  always_comb begin
    ram_ren   = 1'b0;
    ram_raddr = '0;
    if (header_load) begin
      ram_ren   = rel_count != '0;
      ram_raddr = {encode(rel_hit), TrackIdxW'(0)};
    end else if (load_track && !track_last) begin
      ram_ren   = 1'b1;
      ram_raddr = {out_buf_q, next_index[TrackIdxW-1:0]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q   <= 1'b0;
      out_last_q    <= 1'b0;
      out_header_q  <= 1'b0;
      out_slot_q    <= 1'b0;
      out_lost_q    <= 1'b0;
      out_ntracks_q <= '0;
      out_next_q    <= '0;
      out_has_buf_q <= 1'b0;
      out_buf_q     <= '0;
      out_tag_q     <= '0;
      out_seq_q     <= '0;
    end else begin
      out_slot_q <= 1'b0;
      if (lost_at_slot) begin
        out_lost_q <= 1'b1;
      end

      if (header_load) begin
        out_valid_q   <= 1'b1;
        out_last_q    <= 1'b0;
        out_header_q  <= 1'b1;
        out_slot_q    <= 1'b1;
        out_lost_q    <= 1'b0;
        out_ntracks_q <= rel_count;
        out_next_q    <= '0;
        out_has_buf_q <= |rel_hit;
        out_buf_q     <= encode(rel_hit);
        out_tag_q     <= release_q.desc.tag;
        out_seq_q     <= release_q.desc.seq;
      end else if (out_done) begin
        out_valid_q   <= 1'b0;
        out_last_q    <= 1'b0;
        out_has_buf_q <= 1'b0;
      end else if (load_close) begin
        out_header_q <= 1'b0;
        out_last_q   <= 1'b1;
      end else if (load_track) begin
        out_header_q <= 1'b0;
        out_last_q   <= track_last;
        out_next_q   <= next_index;
      end
    end
  end

  // the beat changes only when the register is empty or its beat is taken
  always_ff @(posedge clk_i) begin
    if (header_load) begin
      out_data_q <= header;
    end else if (load_close) begin
      out_data_q <= close_beat;
    end else if (load_track) begin
      out_data_q <= track_beat;
    end
  end

  assign out_tvalid_o = out_valid_q;
  assign out_tdata_o  = out_data_q;
  assign out_tlast_o  = out_last_q;

  // ==========================================================================
  // LOST EVENTS
  // ==========================================================================
  assign lost_events = 2'(release_lost) + 2'(lost_at_slot);
  assign lost_sum    = (header_load ? '0 : (LostW + 1)'(lost_count_q)) + (LostW + 1)'(lost_events);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_count_q <= '0;
    end else if (lost_sum[LostW]) begin
      lost_count_q <= '1;
    end else begin
      lost_count_q <= lost_sum[LostW-1:0];
    end
  end

  always_comb begin
    cnt_inc_o          = '0;
    cnt_inc_o[CntLost] = CntIncW'(lost_events);
  end

  // ==========================================================================
  // TRACK HANDSHAKE
  // ==========================================================================
  // ready follows the synchronized reset, so tracks are taken from the first
  // cycle out of reset
  assign track_ready_o = rst_ni;

  // descriptor fields that belong to other units, and the fixed bits of a track
  logic unused_inputs;
  assign unused_inputs = ^{release_q.desc.buffer, release_q.desc.t0, release_q.desc.s,
                           release_q.desc.bank, track_i.beat.kind, track_i.beat.reserved};

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  // The disable iff of the assertion macros samples rst_ni on the clock,
  // which Verilator reports as a synchronous use of an asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  beat_e     out_kind;
  seq_t      out_seq;
  logic      out_stall;
  logic      slot_header;
  buf_mask_t out_buf_mask;
  buf_mask_t entry_seq_clash;

  assign out_kind     = beat_e'(out_data_q[OutW-1-:KindW]);
  assign out_seq      = out_data_q[OutW-KindW-TagW-1-:SeqW];
  assign out_stall    = out_tvalid_o && !out_tready_i;
  assign slot_header  = out_tvalid_o && out_slot_q && out_kind == BeatHeader;
  assign out_buf_mask = out_has_buf_q ? NumResultBufs'(1) << out_buf_q : '0;

  always_comb begin
    entry_seq_clash = '0;
    for (int unsigned b = 0; b < NumResultBufs; b++) begin
      for (int unsigned other = b + 1; other < NumResultBufs; other++) begin
        if (entry_valid_q[b] && entry_valid_q[other] && entry_seq_q[b] == entry_seq_q[other]) begin
          entry_seq_clash[b] = 1'b1;
        end
      end
    end
  end

  // verilog_format: off
  // AXI4-Stream rules
  `WAC_ASSERT_KNOWN(OutValidKnown, out_tvalid_o)
  `WAC_ASSERT_KNOWN(OutBeatKnown, out_tvalid_o ? {out_tdata_o, out_tlast_o} : '0)
  `WAC_ASSERT(OutValidHeld, out_stall |=> out_tvalid_o)
  `WAC_ASSERT(OutBeatStable, out_stall |=> $stable({out_tdata_o, out_tlast_o}))
  `WAC_ASSERT_NEVER(HeaderWithLast, out_tvalid_o && out_kind == BeatHeader && out_tlast_o)

  // free list and result table
  `WAC_ASSERT_NEVER(FreeBufInUse, |(free_q & (entry_valid_q | out_buf_mask)))
  `WAC_ASSERT(BufsConserved,
              $countones(free_q) + $countones(entry_valid_q) + 32'(out_has_buf_q) == NumResultBufs)
  `WAC_ASSERT_NEVER(SeqInTwoBufs, |entry_seq_clash)
  `WAC_ASSERT(TrackReady, track_ready_o)
  `WAC_ASSERT_KNOWN(SummaryValidKnown, summary_i.valid)
  `WAC_ASSERT(TrackWriteTarget,
              track_write |-> req_target[ReqTrack] == NumResultBufs'(1) << track_buf)

  // the budget ends an event's tracks and class counts before its release
  `WAC_ASSERT(TrackBeforeRelease, req_valid[ReqTrack] |-> req_live[ReqTrack])
  `WAC_ASSERT(SummaryBeforeRelease, req_valid[ReqSummary] |-> req_live[ReqSummary])

  // fixed latency
  `WAC_ASSERT(HeaderAtSlot,
              release_i.valid ##(ReleaseLead - 1) !release_lost
                |=> slot_header && out_seq == $past(release_i.desc.seq, ReleaseLead))
  `WAC_ASSERT(SlotHasRelease, out_slot_q |-> $past(release_i.valid, ReleaseLead))

  `WAC_COVER(LostAtSlot, lost_at_slot)
  `WAC_COVER(LostBusy, release_lost && !rel_denied)
  `WAC_COVER(LostNoBuffer, release_lost && rel_denied)
  `WAC_COVER(FullEvent, header_load && rel_count == count_t'(MaxTracks))
  `WAC_COVER(HeaderAfterLast, header_load && out_done)
  `WAC_COVER(ThreeNewSeqs, $countones(req_leader) >= 3)
  `WAC_COVER(SummaryTakesBuffer, req_leader[ReqSummary] && !req_denied[ReqSummary])
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */

endmodule
