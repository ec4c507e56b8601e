// Ingest of the cluster links, event framing and the event timer.
module wac_ingest
  import wac_pkg::*;
(
    input logic clk_i,
    // The disable iff of the assertion macros counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // cluster links
    input  logic [NumLinks-1:0]            link_tvalid_i,
    output logic [NumLinks-1:0]            link_tready_o,
    input  logic [NumLinks-1:0][LinkW-1:0] link_tdata_i,
    input  logic [NumLinks-1:0]            link_tlast_i,

    // configuration
    input  logic                       enable_i,
    input  logic                       active_bank_i,
    input  logic    [NumDiskLinks-1:0] link_en_i,      // bit 0 is link LinkDisk0
    input  params_t [ NumBanksCfg-1:0] params_i,
    output logic                       armed_o,
    output logic    [ NumBanksCfg-1:0] bank_busy_o,
    output logic    [             3:0] in_flight_o,

    // words towards the edge formers
    output logic       [NumLinks-1:0] word_valid_o,
    output link_word_t [NumLinks-1:0] word_o,
    output logic       [NumLinks-1:0] word_end_o,
    output seq_t       [NumLinks-1:0] word_end_seq_o,
    output buf_t       [NumLinks-1:0] word_end_buf_o,
    output seq_t       [NumLinks-1:0] word_seq_o,
    output buf_t       [NumLinks-1:0] word_buf_o,
    output logic       [NumLinks-1:0] word_bank_o,

    // event strobes
    output buf_strobe_t                    evt_open_o,
    output logic        [NumDiskLinks-1:0] open_link_en_o,  // disk links of the opening event
    output buf_strobe_t                    index_o,
    output evt_strobe_t                    seed_start_o,
    output evt_strobe_t                    fit_start_o,
    output evt_strobe_t                    release_o,
    output cnt_inc_t                       cnt_inc_o
);

  localparam int unsigned NumSlots = 2;
  localparam int unsigned EntryW = $clog2(MaxInFlight);
  localparam int unsigned NumShareEnds = 2 * NumSlots + 2;  // share ends per link and cycle

  // ==========================================================================
  // INPUT REGISTER
  // ==========================================================================
  // A word of a masked link is dropped here, so the framer never sees it. It
  // only counts.
  logic       [    NumLinks-1:0] link_on;
  logic       [    NumLinks-1:0] port_valid;
  logic       [    NumLinks-1:0] in_valid_q;
  link_word_t [    NumLinks-1:0] in_word_q;
  logic       [    NumLinks-1:0] in_last_q;
  logic                          in_enable_q;
  logic                          in_bank_q;
  logic       [NumDiskLinks-1:0] in_link_en_q;
  logic       [NumDiskLinks-1:0] in_masked_q;
  logic                          armed_q;
  time_t                         time_q;  // input cycle of the words held here

  assign link_on    = {link_en_i, {NumBarrelLinks{1'b1}}};
  assign port_valid = link_tvalid_i & link_on;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q   <= '0;
      in_last_q    <= '0;
      in_enable_q  <= 1'b0;
      in_bank_q    <= 1'b0;
      in_link_en_q <= '0;
      in_masked_q  <= '0;
      armed_q      <= 1'b0;
      time_q       <= '0;
    end else begin
      in_valid_q   <= port_valid;
      in_last_q    <= link_tlast_i;
      in_enable_q  <= enable_i;
      in_bank_q    <= active_bank_i;
      in_link_en_q <= link_en_i;
      in_masked_q  <= link_tvalid_i[NumLinks-1:NumBarrelLinks] & ~link_en_i;
      armed_q      <= in_enable_q;
      time_q       <= time_q + 1'b1;
    end
  end

  logic [NumLinks-1:0] in_link_on;

  assign in_link_on = {in_link_en_q, {NumBarrelLinks{1'b1}}};

  always_ff @(posedge clk_i) begin
    in_word_q <= link_tdata_i;
  end

  // TREADY is the released reset itself, so a word is taken in the first cycle
  // out of reset, as PREADY allows an access there.
  assign link_tready_o = {NumLinks{rst_ni}};
  assign armed_o       = armed_q;

  // ==========================================================================
  // WINDOW
  // ==========================================================================
  // W_IN of zero is taken as one so that the opening word belongs to its event.
  logic [6:0] win_in;
  logic [6:0] window;

  assign win_in = params_i[in_bank_q].win_in;
  assign window = (win_in > 7'(WinMax)) ? 7'(WinMax) : (win_in == '0) ? 7'd1 : win_in;

  // ==========================================================================
  // FRAMER AND EVENT TIMER
  // ==========================================================================
  logic                                           early;
  logic                                           overrun;
  seq_t                                           open_seq;
  buf_t                                           open_buf;
  logic       [     EntryW-1:0]                   open_entry;
  tag_t       [   NumLinks-1:0]                   next_tag;
  logic       [MaxInFlight-1:0]                   entry_valid;
  tag_t       [MaxInFlight-1:0]                   entry_tag;
  logic       [MaxInFlight-1:0]                   entry_release;
  logic                                           next_held;
  tag_t                                           next_held_tag;
  logic                                           alloc;
  tag_t                                           alloc_tag;
  evt_flags_t                                     alloc_flags;
  evt_flags_t                                     open_flags;
  logic       [   NumSlots-1:0]                   flag_valid;
  logic       [   NumSlots-1:0][      EntryW-1:0] flag_entry;
  evt_flags_t [   NumSlots-1:0]                   flag_bits;
  logic                                           late;
  logic       [   NumLinks-1:0]                   fwd_valid;
  seq_t       [   NumLinks-1:0]                   fwd_seq;
  buf_t       [   NumLinks-1:0]                   fwd_buf;
  logic       [   NumLinks-1:0]                   fwd_bank;
  logic       [   NumLinks-1:0][NumShareEnds-1:0] end_valid;
  seq_t       [   NumLinks-1:0][NumShareEnds-1:0] end_seq;
  buf_t       [   NumLinks-1:0][NumShareEnds-1:0] end_buf;
  cnt_inc_t                                       cnt_inc;

  // tag field of the port words, for the framer's step 1 lookup
  always_comb begin
    for (int k = 0; k < NumLinks; k++) begin
      next_tag[k] = link_tdata_i[k][LinkW-1-:TagW];
    end
  end

  wac_ingest_framer u_framer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (in_valid_q),
      .word_i         (in_word_q),
      .last_i         (in_last_q),
      .enable_i       (in_enable_q),
      .enabled_i      (in_link_on),
      .enabled_next_i (link_on),
      .bank_i         (in_bank_q),
      .window_i       (window),
      .next_tag_i     (next_tag),
      .early_i        (early),
      .overrun_i      (overrun),
      .open_seq_i     (open_seq),
      .open_buf_i     (open_buf),
      .open_entry_i   (open_entry),
      .entry_valid_i  (entry_valid),
      .entry_tag_i    (entry_tag),
      .entry_release_i(entry_release),
      .next_held_i    (next_held),
      .next_held_tag_i(next_held_tag),
      .alloc_o        (alloc),
      .alloc_tag_o    (alloc_tag),
      .alloc_flags_o  (alloc_flags),
      .open_flags_o   (open_flags),
      .flag_valid_o   (flag_valid),
      .flag_entry_o   (flag_entry),
      .flag_bits_o    (flag_bits),
      .late_o         (late),
      .fwd_valid_o    (fwd_valid),
      .fwd_seq_o      (fwd_seq),
      .fwd_buf_o      (fwd_buf),
      .fwd_bank_o     (fwd_bank),
      .end_valid_o    (end_valid),
      .end_seq_o      (end_seq),
      .end_buf_o      (end_buf),
      .cnt_inc_o      (cnt_inc)
  );

  wac_event_timer u_timer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .time_i         (time_q),
      .early_o        (early),
      .overrun_o      (overrun),
      .open_seq_o     (open_seq),
      .open_buf_o     (open_buf),
      .open_entry_o   (open_entry),
      .alloc_i        (alloc),
      .alloc_tag_i    (alloc_tag),
      .alloc_bank_i   (in_bank_q),
      .alloc_flags_i  (alloc_flags),
      .open_flags_i   (open_flags),
      .flag_valid_i   (flag_valid),
      .flag_entry_i   (flag_entry),
      .flag_bits_i    (flag_bits),
      .late_i         (late),
      .entry_valid_o  (entry_valid),
      .entry_tag_o    (entry_tag),
      .entry_release_o(entry_release),
      .next_held_o    (next_held),
      .next_held_tag_o(next_held_tag),
      .bank_busy_o    (bank_busy_o),
      .in_flight_o    (in_flight_o),
      .index_o        (index_o),
      .seed_start_o   (seed_start_o),
      .fit_start_o    (fit_start_o),
      .release_o      (release_o)
  );

  // ==========================================================================
  // OUTPUT REGISTERS
  // ==========================================================================
  // An end that finds the port taken waits one cycle in a deferred register.
  // It is needed when two accepted events end on one link in one cycle, and
  // the next accepted event cannot start on that link for 30 cycles or more.
  logic        [    NumLinks-1:0]                 word_valid_q;
  link_word_t  [    NumLinks-1:0]                 word_q;
  seq_t        [    NumLinks-1:0]                 word_seq_q;
  buf_t        [    NumLinks-1:0]                 word_buf_q;
  logic        [    NumLinks-1:0]                 word_bank_q;
  logic        [    NumLinks-1:0]                 end_q;
  seq_t        [    NumLinks-1:0]                 end_seq_q;
  buf_t        [    NumLinks-1:0]                 end_buf_q;
  logic        [    NumLinks-1:0]                 defer_q;
  seq_t        [    NumLinks-1:0]                 defer_seq_q;
  buf_t        [    NumLinks-1:0]                 defer_buf_q;
  logic        [    NumLinks-1:0]                 end_d;
  seq_t        [    NumLinks-1:0]                 end_seq_d;
  buf_t        [    NumLinks-1:0]                 end_buf_d;
  logic        [    NumLinks-1:0]                 defer_d;
  seq_t        [    NumLinks-1:0]                 defer_seq_d;
  buf_t        [    NumLinks-1:0]                 defer_buf_d;
  logic        [    NumLinks-1:0][NumShareEnds:0] queued;  // deferred end, then this cycle's
  buf_strobe_t                                    evt_open_q;
  logic        [NumDiskLinks-1:0]                 open_link_en_q;
  logic        [NumDiskLinks-1:0]                 masked_q;  // in step with the framer's tally
  cnt_inc_t                                       cnt_total;
  cnt_inc_t                                       cnt_inc_q;

  always_comb begin
    cnt_total                = cnt_inc;
    cnt_total[CntMaskedDrop] = CntIncW'($countones(masked_q));
  end

  function automatic logic [NumShareEnds:0] below_end(int unsigned index);
    return (NumShareEnds + 1)'((1 << index) - 1);
  endfunction

  always_comb begin
    for (int k = 0; k < NumLinks; k++) begin
      seq_t [NumShareEnds:0] queued_seq;
      buf_t [NumShareEnds:0] queued_buf;
      logic [NumShareEnds:0] first_end;
      logic [NumShareEnds:0] second_end;

      queued[k]  = {end_valid[k], defer_q[k]};
      queued_seq = {end_seq[k], defer_seq_q[k]};
      queued_buf = {end_buf[k], defer_buf_q[k]};

      // The first two queued ends are found from the ends below each one
      // rather than by a borrow chain, because the ends of the new event
      // come late in the cycle.
      for (int q = 0; q <= NumShareEnds; q++) begin
        first_end[q] = queued[k][q] && ((queued[k] & below_end(q)) == '0);
      end
      for (int q = 0; q <= NumShareEnds; q++) begin
        second_end[q] = queued[k][q] && ((queued[k] & below_end(q)) != '0) &&
            ((queued[k] & ~first_end & below_end(q)) == '0);
      end

      end_d[k]       = |first_end;
      defer_d[k]     = |second_end;
      end_seq_d[k]   = '0;
      end_buf_d[k]   = '0;
      defer_seq_d[k] = '0;
      defer_buf_d[k] = '0;
      for (int q = 0; q <= NumShareEnds; q++) begin
        end_seq_d[k] |= first_end[q] ? queued_seq[q] : '0;
        end_buf_d[k] |= first_end[q] ? queued_buf[q] : '0;
        defer_seq_d[k] |= second_end[q] ? queued_seq[q] : '0;
        defer_buf_d[k] |= second_end[q] ? queued_buf[q] : '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q   <= '0;
      end_q          <= '0;
      defer_q        <= '0;
      evt_open_q     <= '0;
      open_link_en_q <= '0;
      masked_q       <= '0;
      cnt_inc_q      <= '0;
    end else begin
      word_valid_q   <= fwd_valid;
      end_q          <= end_d;
      defer_q        <= defer_d;
      evt_open_q     <= '{valid: alloc, buffer: open_buf};
      open_link_en_q <= in_link_en_q;
      masked_q       <= in_masked_q;
      cnt_inc_q      <= cnt_total;
    end
  end

  always_ff @(posedge clk_i) begin
    word_q      <= in_word_q;
    word_seq_q  <= fwd_seq;
    word_buf_q  <= fwd_buf;
    word_bank_q <= fwd_bank;
    end_seq_q   <= end_seq_d;
    end_buf_q   <= end_buf_d;
    defer_seq_q <= defer_seq_d;
    defer_buf_q <= defer_buf_d;
  end

  assign word_valid_o   = word_valid_q;
  assign word_o         = word_q;
  assign word_seq_o     = word_seq_q;
  assign word_buf_o     = word_buf_q;
  assign word_bank_o    = word_bank_q;
  assign word_end_o     = end_q;
  assign word_end_seq_o = end_seq_q;
  assign word_end_buf_o = end_buf_q;
  assign evt_open_o     = evt_open_q;
  assign open_link_en_o = open_link_en_q;
  assign cnt_inc_o      = cnt_inc_q;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  `include "wac_assert.svh"

  for (genvar k = 0; k < NumLinks; k++) begin : gen_link_assert
    `WAC_ASSERT(EndNotLost, $countones(queued[k]) <= 2)
    // an end that belongs before the word must not wait behind it
    `WAC_ASSERT_NEVER(EndBehindWord, fwd_valid[k] && $countones(queued[k][NumShareEnds-1:0]) > 1)
  end
  `WAC_ASSERT(TreadyHigh, $past(rst_ni) |-> link_tready_o == '1)
  `WAC_ASSERT_NEVER(MaskedWordForwarded, |(fwd_valid & ~in_link_on))
  `WAC_ASSERT_NEVER(MaskedShareEnded, |(end_d & ~in_link_on))
  // the configuration refuses a LINK_EN write while enabled or with events in flight
  `WAC_ASSERT(LinkEnHeld, enable_i || in_flight_o != '0 |=> $stable(link_en_i))
  `WAC_ASSERT_KNOWN(WordValidKnown, word_valid_o)
  `WAC_ASSERT_KNOWN(WordEndKnown, word_end_o)
  `WAC_ASSERT(OpenStrobeOneCycle, evt_open_o.valid |=> !evt_open_o.valid)

endmodule
