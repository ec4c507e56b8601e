// Duplicate removal of r-z candidates into the kept lists of the three event buffers.
`include "wac_assert.svh"

module wac_dedupe
  import wac_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          in_valid_i,
    input  rz_cand_t                                      in_i,
    input  params_t      [NumBanksCfg-1:0]                params_i,
    output logic         [    NumBufs-1:0][MaxTracks-1:0] kept_o,
    input  evt_strobe_t                                   fit_start_i,
    input  buf_strobe_t                                   clear_i,
    input  kept_req_t                                     req_i,
    output kept_t                                         payload_o,
    output flag_report_t                                  flag_o,
    output cnt_inc_t                                      cnt_inc_o
);

  localparam int unsigned CountW = 3;  // layers in a mask, 0 to 6
  localparam int unsigned IntervalW = Phi0W + 1;  // exact phi0_min - phi0_max
  localparam int unsigned RankW = CountW + IntervalW;
  localparam int unsigned RamDepth = NumBufs * MaxTracks;
  localparam int unsigned RamAddrW = $clog2(RamDepth);

  typedef logic [CountW-1:0] count_t;
  typedef logic [RankW-1:0] rank_t;
  typedef logic [MaxTracks-1:0] slots_t;
  typedef logic [NbrListSize-1:0] nbr_slots_t;
  typedef logic signed [IntervalW-1:0] interval_t;

  // layers and hit addresses of one kept track or candidate
  typedef struct packed {
    logic [NumLayers-1:0]      mask;
    hit_addr_t [NumLayers-1:0] addr;
  } hits_t;

  // compare fields
  typedef struct packed {
    hits_t hits;
    rank_t rank;          // a larger key ranks higher
    logic  right_copied;  // the right neighbor holds every hit
  } entry_t;

  // compare fields of a neighbor candidate
  typedef struct packed {
    hits_t hits;
    logic  left;  // else the right neighbor's
  } nbr_entry_t;

  function automatic count_t count_layers(logic [NumLayers-1:0] mask);
    count_t count;
    count = '0;
    for (int layer = 0; layer < NumLayers; layer++) begin
      count += count_t'(mask[layer]);
    end
    return count;
  endfunction

  // More layers rank first, then the narrower interval. The interval goes in
  // with its magnitude bits inverted, so one unsigned compare orders both.
  function automatic rank_t rank_key(count_t count, interval_t interval);
    return {count, interval[IntervalW-1], ~interval[IntervalW-2:0]};
  endfunction

  function automatic logic is_duplicate(hits_t a, hits_t b, count_t threshold);
    count_t shared;
    shared = '0;
    for (int layer = 0; layer < NumLayers; layer++) begin
      shared += count_t'(a.mask[layer] && b.mask[layer] && (a.addr[layer] == b.addr[layer]));
    end
    return shared >= threshold;
  endfunction

  function automatic slots_t lowest_one(slots_t bits);
    slots_t below;
    below = bits << 1;
    for (int span = 1; span < MaxTracks; span *= 2) begin
      below |= below << span;
    end
    return bits & ~below;
  endfunction

  function automatic slot_t encode_slot(slots_t onehot);
    slot_t slot;
    slot = '0;
    for (int index = 0; index < MaxTracks; index++) begin
      if (onehot[index]) begin
        slot |= slot_t'(index);
      end
    end
    return slot;
  endfunction

  // ==========================================================================
  // LATE CANDIDATES
  // ==========================================================================
  // The fitter takes a list in the S_FIT cycle, and a candidate changes the
  // list two cycles after it arrives. A candidate that arrives in the cycle
  // before S_FIT or later is therefore dropped. For the cycle before, the
  // strobe is only seen at commit.
  logic [NumBufs-1:0] taken_valid_q;  // the list of taken_seq_q went to the fitter
  seq_t [NumBufs-1:0] taken_seq_q;
  logic               late_d;

  always_comb begin
    late_d = fit_start_i.valid && (fit_start_i.desc.buffer == in_i.buffer)
          && (fit_start_i.desc.seq == in_i.seq);
    for (int unsigned buffer = 0; buffer < NumBufs; buffer++) begin
      late_d |= taken_valid_q[buffer] && (in_i.buffer == buf_t'(buffer))
             && (taken_seq_q[buffer] == in_i.seq);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_valid_q <= '0;
      taken_seq_q   <= '0;
    end else begin
      for (int unsigned buffer = 0; buffer < NumBufs; buffer++) begin
        if (fit_start_i.valid && (fit_start_i.desc.buffer == buf_t'(buffer))) begin
          taken_valid_q[buffer] <= 1'b1;
          taken_seq_q[buffer]   <= fit_start_i.desc.seq;
        end
      end
    end
  end

  // only the event's name is used
  logic unused_desc;
  assign unused_desc = ^{fit_start_i.desc.tag, fit_start_i.desc.t0, fit_start_i.desc.s,
                         fit_start_i.desc.bank, fit_start_i.desc.flags};

  // ==========================================================================
  // COMPARE
  // ==========================================================================
  logic   active_q;  // a list is being built
  seq_t   active_seq_q;
  buf_t   active_buffer_q;
  logic   first_d;
  count_t threshold_d;
  entry_t cand_d;
  kept_t  payload_d;

  always_comb begin
    logic [2:0] n_shared;
    interval_t interval;
    logic signed [Phi0W:0] phi0_sum;

    first_d = !active_q || (in_i.seq != active_seq_q);

    // A threshold of 7 is never reached, so it stands for an N_SHARED of 0.
    n_shared = params_i[in_i.bank].n_shared;
    threshold_d = (n_shared == '0) ? '1 : count_t'(n_shared);

    interval = {in_i.phi0_min[Phi0W-1], in_i.phi0_min} - {in_i.phi0_max[Phi0W-1], in_i.phi0_max};
    cand_d.hits.mask = in_i.mask;
    cand_d.hits.addr = in_i.addr;
    cand_d.rank = rank_key(count_layers(in_i.mask), interval);
    cand_d.right_copied = in_i.copied[1];

    // PAYLOAD
    phi0_sum = {in_i.phi0_max[Phi0W-1], in_i.phi0_max} + {in_i.phi0_min[Phi0W-1], in_i.phi0_min};
    payload_d.mask = in_i.mask;
    for (int layer = 0; layer < NumLayers; layer++) begin
      payload_d.centre[layer] = in_i.point[layer].centre;
      payload_d.z_sum[layer] = {in_i.point[layer].z_lo[ZW-1], in_i.point[layer].z_lo}
                             + {in_i.point[layer].z_hi[ZW-1], in_i.point[layer].z_hi};
    end
    payload_d.lane     = in_i.lane;
    payload_d.phi0_est = phi0_t'(phi0_sum >>> 1);
    payload_d.cot_lane = in_i.cot_lane;
    payload_d.z0_sum   = {in_i.z0_max[Z0W-1], in_i.z0_max} + {in_i.z0_min[Z0W-1], in_i.z0_min};
  end

  // the pair plays no part here
  logic unused_pair;
  assign unused_pair = ^in_i.pair;

  // A home track always yields to a copy of its left neighbor, so the left
  // copy bit is not needed here.
  logic unused_left_copy;
  assign unused_left_copy = in_i.copied[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q        <= 1'b0;
      active_seq_q    <= '0;
      active_buffer_q <= '0;
    end else if (in_valid_i && !late_d) begin
      active_q        <= 1'b1;
      active_seq_q    <= in_i.seq;
      active_buffer_q <= in_i.buffer;
    end else if (clear_i.valid && (clear_i.buffer == active_buffer_q)) begin
      // The fitter took the list, so the next candidate starts a new one
      // even if its seq has come round again.
      active_q <= 1'b0;
    end
  end

  // The candidate is compared with every slot as the flops hold them and with
  // the candidate in the commit stage, whose write lands one cycle later. The
  // commit stage takes the pending result for the slot that write used.
  entry_t     [  MaxTracks-1:0] entry_q;
  nbr_entry_t [NbrListSize-1:0] nbr_q;
  logic                         valid_q1;
  entry_t                       cand_q1;
  src_e                         owner_q1;
  slots_t                       dup_d;
  slots_t                       beats_d;
  logic                         pend_dup_d;
  logic                         pend_beats_d;
  nbr_slots_t                   nbr_dup_d;  // a home candidate yields to the entry
  logic                         pend_nbr_dup_d;

  always_comb begin
    for (int slot = 0; slot < MaxTracks; slot++) begin
      dup_d[slot]   = is_duplicate(cand_d.hits, entry_q[slot].hits, threshold_d);
      beats_d[slot] = cand_d.rank > entry_q[slot].rank;
    end
    pend_dup_d   = is_duplicate(cand_d.hits, cand_q1.hits, threshold_d);
    pend_beats_d = cand_d.rank > cand_q1.rank;

    // NEIGHBOR LIST
    for (int index = 0; index < NbrListSize; index++) begin
      nbr_dup_d[index] = is_duplicate(cand_d.hits, nbr_q[index].hits, threshold_d) &&
          (nbr_q[index].left || !cand_d.right_copied);
    end
    pend_nbr_dup_d = pend_dup_d && ((owner_q1 == SrcLeft) || !cand_d.right_copied);
  end

  logic       first_q1;
  logic       late_q1;
  seq_t       seq_q1;
  buf_t       buffer_q1;
  count_t     threshold_q1;
  kept_t      payload_q1;
  slots_t     dup_q1;
  slots_t     beats_q1;
  logic       pend_dup_q1;
  logic       pend_beats_q1;
  nbr_slots_t nbr_dup_q1;
  logic       pend_nbr_dup_q1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q1 <= 1'b0;
    end else begin
      valid_q1 <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      first_q1        <= first_d;
      late_q1         <= late_d;
      seq_q1          <= in_i.seq;
      buffer_q1       <= in_i.buffer;
      threshold_q1    <= threshold_d;
      cand_q1         <= cand_d;
      payload_q1      <= payload_d;
      dup_q1          <= dup_d;
      beats_q1        <= beats_d;
      pend_dup_q1     <= pend_dup_d;
      pend_beats_q1   <= pend_beats_d;
      owner_q1        <= in_i.owner;
      nbr_dup_q1      <= nbr_dup_d;
      pend_nbr_dup_q1 <= pend_nbr_dup_d;
    end
  end

  // ==========================================================================
  // COMMIT
  // ==========================================================================
  logic       [        NumBufs-1:0][MaxTracks-1:0] kept_q;
  slots_t                                          wrote_q;  // written by the previous commit
  slots_t                                          list;
  slots_t                                          dup;
  slots_t                                          beats;
  slots_t                                          yields;
  slots_t                                          gone;
  slots_t                                          slot_onehot;
  slots_t                                          list_next;
  slot_t                                           slot;
  logic                                            late;
  logic                                            commit;
  logic                                            home;
  logic                                            blocked;
  logic                                            any_dup;
  logic                                            full;
  logic                                            keep;
  logic                                            kept_cut;
  logic       [$clog2(MaxTracks):0]                removed;
  nbr_slots_t                                      nbr_valid_q;
  nbr_slots_t                                      nbr_wrote_q;  // written by the previous commit
  nbr_slots_t                                      nbr_live;
  nbr_slots_t                                      nbr_dup;
  nbr_slots_t                                      nbr_onehot;
  logic                                            yielded;
  logic                                            nbr_commit;
  logic                                            nbr_add;
  logic                                            nbr_cut;

  always_comb begin
    late = valid_q1 && (late_q1 || (fit_start_i.valid && (fit_start_i.desc.buffer == buffer_q1)
                                    && (fit_start_i.desc.seq == seq_q1)));

    list = '0;
    for (int unsigned buffer = 0; buffer < NumBufs; buffer++) begin
      if (!first_q1 && (buffer_q1 == buf_t'(buffer))) begin
        list = kept_q[buffer];
      end
    end

    for (int slot_index = 0; slot_index < MaxTracks; slot_index++) begin
      if (wrote_q[slot_index]) begin
        dup[slot_index]   = pend_dup_q1;
        beats[slot_index] = pend_beats_q1;
      end else begin
        dup[slot_index]   = dup_q1[slot_index];
        beats[slot_index] = beats_q1[slot_index];
      end
    end
    dup      = dup & list;
    commit   = valid_q1 && !late;
    home     = owner_q1 == SrcHome;

    // NEIGHBOR LIST
    nbr_live = first_q1 ? '0 : nbr_valid_q;
    for (int index = 0; index < NbrListSize; index++) begin
      nbr_dup[index] = nbr_wrote_q[index] ? pend_nbr_dup_q1 : nbr_dup_q1[index];
    end
    nbr_dup     = nbr_dup & nbr_live;
    yielded     = commit && home && |nbr_dup;
    nbr_commit  = commit && !home;
    nbr_onehot  = {nbr_live[NbrListSize-2:0], 1'b1} & ~nbr_live;
    nbr_add     = nbr_commit && !nbr_live[NbrListSize-1];
    nbr_cut     = nbr_commit && nbr_live[NbrListSize-1];

    // KEPT LIST
    blocked     = |(dup & ~beats);
    any_dup     = |dup;
    full        = &list;
    keep        = commit && home && !yielded && !blocked && (any_dup || !full);
    kept_cut    = commit && home && !yielded && !any_dup && full;

    // Both picks are made before any_dup is known, to keep the OR tree out of
    // the path to the slot.
    slot_onehot = any_dup ? lowest_one(dup) : lowest_one(~list);
    slot        = encode_slot(slot_onehot);

    // kept tracks that yield to a neighbor candidate
    for (int slot_index = 0; slot_index < MaxTracks; slot_index++) begin
      yields[slot_index] = (owner_q1 == SrcLeft) || !entry_q[slot_index].right_copied;
    end
    gone = home ? dup : (dup & yields);
    if (keep) begin
      list_next = (list & ~dup) | slot_onehot;
    end else if (nbr_commit) begin
      list_next = list & ~gone;
    end else begin
      list_next = list;
    end

    removed = '0;
    for (int slot_index = 0; slot_index < MaxTracks; slot_index++) begin
      removed += ($clog2(MaxTracks) + 1)'(gone[slot_index]);
    end
  end

  // KEPT LISTS
  logic [NumBufs-1:0][MaxTracks-1:0] kept_d;

  always_comb begin
    kept_d = kept_q;
    for (int unsigned buffer = 0; buffer < NumBufs; buffer++) begin
      if (commit && (buffer_q1 == buf_t'(buffer))) begin
        kept_d[buffer] = list_next;
      end
      if (clear_i.valid && (clear_i.buffer == buf_t'(buffer))) begin
        kept_d[buffer] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q  <= '0;
      wrote_q <= '0;
    end else begin
      kept_q  <= kept_d;
      wrote_q <= keep ? slot_onehot : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot_index = 0; slot_index < MaxTracks; slot_index++) begin
      if (keep && slot_onehot[slot_index]) begin
        entry_q[slot_index] <= cand_q1;
      end
    end
  end

  assign kept_o = kept_q;

  // NEIGHBOR LIST
  // One list serves the three buffers. It starts empty with the first
  // candidate of an event, as the kept list's compare fields do, and nothing
  // reads it once the event's candidates have passed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nbr_valid_q <= '0;
      nbr_wrote_q <= '0;
    end else begin
      if (commit) begin
        nbr_valid_q <= nbr_add ? (nbr_live | nbr_onehot) : nbr_live;
      end
      nbr_wrote_q <= nbr_add ? nbr_onehot : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int index = 0; index < NbrListSize; index++) begin
      if (nbr_add && nbr_onehot[index]) begin
        nbr_q[index].hits <= cand_q1.hits;
        nbr_q[index].left <= owner_q1 == SrcLeft;
      end
    end
  end

  // PAYLOAD RAM
  wac_ram_1r1w #(
      .Depth(RamDepth),
      .Width($bits(kept_t))
  ) u_payload (
      .clk_i  (clk_i),
      .wen_i  (keep),
      .waddr_i(RamAddrW'({buffer_q1, slot})),
      .wdata_i(payload_q1),
      .ren_i  (req_i.valid),
      .raddr_i(RamAddrW'({req_i.buffer, req_i.slot})),
      .rdata_o(payload_o)
  );

  // ==========================================================================
  // FLAGS AND COUNTERS
  // ==========================================================================
  flag_report_t flag_d;
  cnt_inc_t     cnt_inc_d;
  logic         xsec;

  always_comb begin
    xsec                   = yielded || (nbr_commit && ((removed != '0) || nbr_cut));

    flag_d                 = '0;
    flag_d.valid           = kept_cut || late || xsec;
    flag_d.seq             = seq_q1;
    flag_d.flags.kept_cut  = kept_cut;
    flag_d.flags.late_cand = late;
    flag_d.flags.xsec_drop = xsec;

    cnt_inc_d              = '0;
    if (commit && home && !yielded) begin
      cnt_inc_d[CntDupDrop] = blocked ? CntIncW'(1) : CntIncW'(removed);
    end
    if (nbr_commit) begin
      cnt_inc_d[CntXsecDrop] = CntIncW'(removed) + CntIncW'(nbr_cut);
    end else begin
      cnt_inc_d[CntXsecDrop] = CntIncW'(yielded);
    end
    cnt_inc_d[CntKeptDrop] = CntIncW'(kept_cut);
    cnt_inc_d[CntLateCand] = CntIncW'(late);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_o    <= '0;
      cnt_inc_o <= '0;
    end else begin
      flag_o    <= flag_d;
      cnt_inc_o <= cnt_inc_d;
    end
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  `WAC_ASSERT_KNOWN(DedupeInValidKnown, in_valid_i)
  `WAC_ASSERT_KNOWN(DedupeClearValidKnown, clear_i.valid)
  `WAC_ASSERT_KNOWN(DedupeReqValidKnown, req_i.valid)
  `WAC_ASSERT_KNOWN(DedupeKeptKnown, kept_o)
  `WAC_ASSERT_KNOWN(DedupeFlagValidKnown, flag_o.valid)
  `WAC_ASSERT_KNOWN(DedupeCountKnown, cnt_inc_o)
  `WAC_ASSERT(DedupeInBuffer, in_valid_i |-> in_i.buffer < buf_t'(NumBufs))
  `WAC_ASSERT(DedupeClearBuffer, clear_i.valid |-> clear_i.buffer < buf_t'(NumBufs))
  `WAC_ASSERT(DedupeReqBuffer, req_i.valid |-> req_i.buffer < buf_t'(NumBufs))
  `WAC_ASSERT_NEVER(DedupeEventChangesBuffer,
                    in_valid_i && !first_d && (in_i.buffer != active_buffer_q))

  // The fitter takes the list of the event three earlier before this buffer
  // gets its next event, and a candidate after the take is late.
  `WAC_ASSERT_NEVER(DedupeBufferNotTaken, commit && first_q1 && (kept_q[buffer_q1] != '0))
  `WAC_ASSERT_NEVER(
      DedupeCandAfterTake,
      in_valid_i && !late_d && !first_d && clear_i.valid && (clear_i.buffer == in_i.buffer))
  `WAC_ASSERT_NEVER(DedupeClearWhileWriting,
                    commit && clear_i.valid && (clear_i.buffer == buffer_q1))
  `WAC_ASSERT_NEVER(DedupeReadWhileWriting, keep && req_i.valid && (req_i.buffer == buffer_q1))

  `WAC_ASSERT(DedupeSlotOneHot, keep |-> $onehot(slot_onehot))
  `WAC_ASSERT(DedupeFirstKept, commit && first_q1 && home |-> keep && (slot == '0))
  `WAC_ASSERT(DedupeRemovedFits, valid_q1 |-> removed < ($clog2(MaxTracks) + 1)'(2 ** CntIncW - 1))
  `WAC_ASSERT(DedupeOneFlag,
              flag_o.valid |-> $onehot(flag_o.flags)
              && (flag_o.flags.kept_cut || flag_o.flags.late_cand || flag_o.flags.xsec_drop))

  // NEIGHBOR CANDIDATES
  `WAC_ASSERT(DedupeInOwner, in_valid_i |-> in_i.owner inside {SrcHome, SrcLeft, SrcRight})
  `WAC_ASSERT(DedupeNbrNotCopied, in_valid_i && (in_i.owner != SrcHome) |-> in_i.copied == '0)
  `WAC_ASSERT(DedupeNbrListInOrder, (nbr_valid_q & (nbr_valid_q + 1'b1)) == '0)
  `WAC_ASSERT(DedupeNbrAddOneHot, nbr_add |-> $onehot(nbr_onehot))
  `WAC_ASSERT_NEVER(DedupeNbrKept, keep && !home)

  `WAC_COVER(DedupeCoverForward, valid_q1 && |(wrote_q & list) && pend_dup_q1)
  `WAC_COVER(DedupeCoverReplace, keep && any_dup)
  `WAC_COVER(DedupeCoverBlocked, valid_q1 && blocked)
  `WAC_COVER(DedupeCoverCut, kept_cut)
  `WAC_COVER(DedupeCoverLate, late)
  `WAC_COVER(DedupeCoverNbrRemove, nbr_commit && (removed != '0))
  `WAC_COVER(DedupeCoverNbrSpares, nbr_commit && (owner_q1 == SrcRight) && |(dup & ~yields))
  `WAC_COVER(DedupeCoverNbrYield, yielded)
  `WAC_COVER(DedupeCoverNbrForward,
             valid_q1 && home && |(nbr_wrote_q & nbr_live) && pend_nbr_dup_q1)
  `WAC_COVER(DedupeCoverNbrCut, nbr_cut)

`ifndef SYNTHESIS
  // Reference compare of the committing candidate with the list as the flops
  // hold it now, which checks the forwarding of the previous commit.
  slots_t check_dup;
  slots_t check_beats;
  logic   list_live_q;
  buf_t   list_buffer_q;
  count_t list_threshold_q;
  logic   list_has_duplicate;

  always_comb begin
    for (int slot_index = 0; slot_index < MaxTracks; slot_index++) begin
      check_dup[slot_index] = list[slot_index] &&
          is_duplicate(cand_q1.hits, entry_q[slot_index].hits, threshold_q1);
      check_beats[slot_index] = cand_q1.rank > entry_q[slot_index].rank;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_live_q      <= 1'b0;
      list_buffer_q    <= '0;
      list_threshold_q <= '0;
    end else if (commit) begin
      list_live_q      <= 1'b1;
      list_buffer_q    <= buffer_q1;
      list_threshold_q <= threshold_q1;
    end
  end

  always_comb begin
    slots_t live;
    live               = list_live_q ? kept_q[list_buffer_q] : '0;
    list_has_duplicate = 1'b0;
    for (int first = 0; first < MaxTracks; first++) begin
      for (int second = first + 1; second < MaxTracks; second++) begin
        list_has_duplicate |= live[first] && live[second] &&
            is_duplicate(entry_q[first].hits, entry_q[second].hits, list_threshold_q);
      end
    end
  end

  // the same for the neighbor list
  nbr_slots_t check_nbr_dup;

  always_comb begin
    for (int index = 0; index < NbrListSize; index++) begin
      check_nbr_dup[index] = nbr_live[index] &&
          is_duplicate(cand_q1.hits, nbr_q[index].hits, threshold_q1) &&
          (nbr_q[index].left || !cand_q1.right_copied);
    end
  end

  `WAC_ASSERT(DedupeForwardDup, valid_q1 |-> dup == check_dup)
  `WAC_ASSERT(DedupeForwardNbr, valid_q1 |-> nbr_dup == check_nbr_dup)
  `WAC_ASSERT(DedupeForwardRank, valid_q1 |-> ((beats ^ check_beats) & dup) == '0)
  `WAC_ASSERT_NEVER(DedupeKeptDuplicates, list_has_duplicate)
`endif

endmodule
