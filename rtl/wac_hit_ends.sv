// Both end runs of one disk in its store: order checks, run bounds, write queues and indexes.
module wac_hit_ends
  import wac_pkg::*;
#(
    parameter  layer_t      Disk     = '0,
    localparam int unsigned EntryW   = $clog2(RunMax + 1),
    localparam type         index_t  = logic              [NumBins-1:0][EntryW-1:0],
    localparam int unsigned NumKinds = 3
) (
    input  logic                                     clk_i,
    // The assertions sample rst_ni as well, which Verilator reports as a
    // synchronous use of an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // The ownership bits of a beat belong to the barrel home links.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ef_out_t                                  home_i,
    input  ef_out_t                                  left_i,
    input  ef_out_t                                  right_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  buf_strobe_t                              open_i,
    input  logic        [NumKinds-1:0]               open_en_i,    // links of the opening event
    input  buf_strobe_t                              index_i,
    // write requests per kind (home, left, right) and bank, at store addresses
    output logic        [NumKinds-1:0][NumBanks-1:0] want_o,
    output buf_t        [NumKinds-1:0][NumBanks-1:0] want_buf_o,
    output hit_addr_t   [NumKinds-1:0][NumBanks-1:0] want_addr_o,
    output hit_t        [NumKinds-1:0][NumBanks-1:0] want_hit_o,
    input  logic        [NumKinds-1:0][NumBanks-1:0] grant_i,
    output run_t        [ NumBufs-1:0][ NumEnds-1:0] run_o,
    output index_t      [ NumEnds-1:0][ NumBufs-1:0] idx_o,
    output logic        [ NumBufs-1:0]               sealed_o,
    output logic        [ NumBufs-1:0]               ready_o,
    output logic        [NumKinds-1:0]               keep_o,
    output buf_t        [NumKinds-1:0]               keep_buf_o,
    output logic        [NumKinds-1:0]               drop_o,
    output seq_t        [NumKinds-1:0]               drop_seq_o,
    output buf_t        [NumKinds-1:0]               drop_buf_o
);

  `include "wac_assert.svh"

  localparam int unsigned KindHome = 0;
  localparam int unsigned KindLeft = 1;
  localparam int unsigned KindRight = 2;
  localparam int unsigned EndMinus = 0;
  localparam int unsigned EndPlus = 1;
  localparam int unsigned HomeDepth = 3;  // an end and an event change can meet in a bank
  localparam int unsigned LeftDepth = 2;
  localparam int unsigned RightSlots = 2;  // two events, because right hits wait for the home share
  localparam int unsigned NbrIndexW = $clog2(MaxNbr);
  localparam int unsigned BankW = $clog2(NumBanks);
  localparam int unsigned RowW = HitAddrW - BankW;
  localparam int unsigned SumW = HitAddrW + 1;

  typedef logic [RowW-1:0] row_t;
  typedef logic [NbrIndexW:0] count_t;

  // a hit whose bank is its queue's
  typedef struct packed {
    buf_t buffer;
    row_t row;
    hit_t hit;
  } placed_t;

  // a right hit, placed once the home share of its disk has ended
  typedef struct packed {
    buf_t                 buffer;
    logic                 plus;
    logic [NbrIndexW-1:0] index;   // j within its end
    hit_t                 hit;
  } waiting_t;

  // The positive end keeps run address a at store address 247 - a.
  function automatic hit_addr_t store_addr(hit_addr_t run_addr, logic plus);
    return plus ? hit_addr_t'(MirrorSum) - run_addr : run_addr;
  endfunction

  // ==========================================================================
  // STREAMS
  // ==========================================================================
  buf_t                                   home_buf;
  buf_t                                   left_buf;
  buf_t                                   right_buf;
  logic                                   home_plus;
  logic                                   left_plus;
  logic                                   right_plus;
  logic                                   left_valid;
  logic                                   right_valid;
  logic                                   home_first;  // first hit of its end
  logic                                   left_first;
  logic                                   right_first;
  logic                                   home_late;  // positive after negative
  logic                                   left_late;
  logic                                   right_late;
  logic                                   home_keep;
  logic                                   left_keep;
  logic                                   right_keep;
  hit_addr_t                              home_addr;  // store address
  hit_addr_t                              left_addr;
  logic      [NbrIndexW-1:0]              right_index;  // j within its end
  logic      [NbrIndexW-1:0]              right_ordinal;  // place over both ends

  hit_addr_t [  NumBufs-1:0][NumEnds-1:0] start_q;
  hit_addr_t [  NumBufs-1:0][NumEnds-1:0] start_d;
  hit_addr_t [  NumBufs-1:0][NumEnds-1:0] home_end_q;
  hit_addr_t [  NumBufs-1:0][NumEnds-1:0] home_end_d;
  hit_addr_t [  NumBufs-1:0][NumEnds-1:0] stop_q;
  hit_addr_t [  NumBufs-1:0][NumEnds-1:0] stop_d;
  count_t    [  NumBufs-1:0][NumEnds-1:0] right_count_q;
  count_t    [  NumBufs-1:0][NumEnds-1:0] right_count_d;
  logic      [  NumBufs-1:0]              home_done_q;
  logic      [  NumBufs-1:0]              home_done_d;
  logic      [  NumBufs-1:0][NumEnds-1:0] cut_left_q;
  logic      [  NumBufs-1:0][NumEnds-1:0] cut_left_d;
  logic      [  NumBufs-1:0][NumEnds-1:0] cut_right_q;
  logic      [  NumBufs-1:0][NumEnds-1:0] cut_right_d;
  phi_t      [  NumBufs-1:0]              home_lead_q;
  phi_t      [  NumBufs-1:0]              left_lead_q;
  phi_t      [  NumBufs-1:0]              right_lead_q;

  assign home_buf = home_i.data.buffer;
  assign left_buf = left_i.data.buffer;
  assign right_buf = right_i.data.buffer;
  assign home_plus = !home_i.data.end_minus;
  assign left_plus = !left_i.data.end_minus;
  assign right_plus = !right_i.data.end_minus;
  assign left_valid = left_i.valid && (left_i.data.layer == Disk);
  assign right_valid = right_i.valid && (right_i.data.layer == Disk);

  // A share sends its positive end first, so a positive hit after a kept
  // negative one of the same stream is out of order. Within an end the first
  // hit is kept, so one lead register serves both ends. The leads are kept
  // per buffer, because a link can interleave the shares of two open events.
  assign home_first = home_end_q[home_buf][home_plus] == hit_addr_t'(DiskHomeBase);
  assign left_first = start_q[left_buf][left_plus] == hit_addr_t'(DiskHomeBase);
  assign right_first = right_count_q[right_buf][right_plus] == '0;
  assign home_late = home_plus && (home_end_q[home_buf][EndMinus] != hit_addr_t'(DiskHomeBase));
  assign left_late = left_plus && (start_q[left_buf][EndMinus] != hit_addr_t'(DiskHomeBase));
  assign right_late = right_plus && (right_count_q[right_buf][EndMinus] != '0);

  assign home_keep = home_i.valid && !home_late
                  && (home_first || (home_i.data.hit.lead >= home_lead_q[home_buf]));
  assign left_keep = left_valid && !left_late
                  && (left_first || (left_i.data.hit.lead <= left_lead_q[left_buf]));
  assign right_keep = right_valid && !right_late
                   && (right_first || (right_i.data.hit.lead >= right_lead_q[right_buf]));

  assign home_addr = store_addr(home_end_q[home_buf][home_plus], home_plus);
  assign left_addr = store_addr(start_q[left_buf][left_plus] - 1'b1, left_plus);
  assign right_index = right_count_q[right_buf][right_plus][NbrIndexW-1:0];
  assign right_ordinal = right_count_q[right_buf][EndMinus][NbrIndexW-1:0]
                       + right_count_q[right_buf][EndPlus][NbrIndexW-1:0];

  assign keep_o = {right_keep, left_keep, home_keep};
  assign keep_buf_o = {right_buf, left_buf, home_buf};
  assign drop_o = {
    right_valid && !right_keep, left_valid && !left_keep, home_i.valid && !home_keep
  };
  assign drop_seq_o = {right_i.data.seq, left_i.data.seq, home_i.data.seq};
  assign drop_buf_o = {right_buf, left_buf, home_buf};

  // ==========================================================================
  // RUN BOUNDS
  // ==========================================================================
  // A neighbor list covers both ends of its disk, so a cut marks both runs.
  // The share of a masked link ends when its buffer opens, because the ingest
  // sends no end for it.
  always_comb begin
    start_d       = start_q;
    home_end_d    = home_end_q;
    stop_d        = stop_q;
    right_count_d = right_count_q;
    home_done_d   = home_done_q;
    cut_left_d    = cut_left_q;
    cut_right_d   = cut_right_q;

    if (home_keep) begin
      home_end_d[home_buf][home_plus] = home_end_q[home_buf][home_plus] + 1'b1;
      stop_d[home_buf][home_plus]     = stop_d[home_buf][home_plus] + 1'b1;
    end
    if (home_i.last) begin
      home_done_d[home_buf] = 1'b1;
    end

    if (left_keep) begin
      start_d[left_buf][left_plus] = start_q[left_buf][left_plus] - 1'b1;
    end
    if (left_valid && left_i.cut) begin
      cut_left_d[left_buf] = '1;
    end

    if (right_keep) begin
      right_count_d[right_buf][right_plus] = right_count_q[right_buf][right_plus] + 1'b1;
      stop_d[right_buf][right_plus]        = stop_d[right_buf][right_plus] + 1'b1;
    end
    if (right_valid && right_i.cut) begin
      cut_right_d[right_buf] = '1;
    end

    if (open_i.valid) begin
      start_d[open_i.buffer]       = {NumEnds{hit_addr_t'(DiskHomeBase)}};
      home_end_d[open_i.buffer]    = {NumEnds{hit_addr_t'(DiskHomeBase)}};
      stop_d[open_i.buffer]        = {NumEnds{hit_addr_t'(DiskHomeBase)}};
      right_count_d[open_i.buffer] = '0;
      home_done_d[open_i.buffer]   = !open_en_i[KindHome];
      cut_left_d[open_i.buffer]    = '0;
      cut_right_d[open_i.buffer]   = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q       <= {(NumBufs * NumEnds) {hit_addr_t'(DiskHomeBase)}};
      home_end_q    <= {(NumBufs * NumEnds) {hit_addr_t'(DiskHomeBase)}};
      stop_q        <= {(NumBufs * NumEnds) {hit_addr_t'(DiskHomeBase)}};
      right_count_q <= '0;
      home_done_q   <= '0;
      cut_left_q    <= '0;
      cut_right_q   <= '0;
    end else begin
      start_q       <= start_d;
      home_end_q    <= home_end_d;
      stop_q        <= stop_d;
      right_count_q <= right_count_d;
      home_done_q   <= home_done_d;
      cut_left_q    <= cut_left_d;
      cut_right_q   <= cut_right_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (home_keep) begin
      home_lead_q[home_buf] <= home_i.data.hit.lead;
    end
    if (left_keep) begin
      left_lead_q[left_buf] <= left_i.data.hit.lead;
    end
    if (right_keep) begin
      right_lead_q[right_buf] <= right_i.data.hit.lead;
    end
  end

  for (genvar buffer = 0; buffer < NumBufs; buffer++) begin : gen_run
    for (genvar side = 0; side < NumEnds; side++) begin : gen_end
      assign run_o[buffer][side] = '{
              start: start_q[buffer][side],
              stop: stop_q[buffer][side],
              home_end: home_end_q[buffer][side],
              cut_left: cut_left_q[buffer][side],
              cut_right: cut_right_q[buffer][side]
          };
    end
  end

  // ==========================================================================
  // WRITE QUEUES
  // ==========================================================================
  // Home and left hits queue by bank with their row. Right hits wait by their
  // place in the share over both ends, which is below eight, and take their
  // address when the home share has ended.
  placed_t                                                  home_entry;
  placed_t                                                  left_entry;
  waiting_t                                                 right_entry;
  logic      [NumBanks-1:0]                                 home_push;
  logic      [NumBanks-1:0]                                 home_empty;
  logic      [NumBanks-1:0]                                 home_full;
  placed_t   [NumBanks-1:0]                                 home_head;
  logic      [NumBanks-1:0]                                 left_push;
  logic      [NumBanks-1:0]                                 left_empty;
  logic      [NumBanks-1:0]                                 left_full;
  placed_t   [NumBanks-1:0]                                 left_head;
  logic      [NumBanks-1:0]                                 right_push;
  logic      [NumBanks-1:0][RightSlots-1:0]                 right_slot_push;
  logic      [NumBanks-1:0][RightSlots-1:0]                 right_pop;
  logic      [NumBanks-1:0][RightSlots-1:0]                 right_live_q;
  logic      [NumBanks-1:0][RightSlots-1:0]                 right_ready_q;
  waiting_t  [NumBanks-1:0][RightSlots-1:0]                 right_slot_q;
  hit_addr_t [NumBanks-1:0][RightSlots-1:0]                 right_addr_q;  // store address
  logic      [NumBanks-1:0][  NumBanks-1:0][RightSlots-1:0] right_choice;  // [bank][queue][slot]

  assign home_entry = '{
          buffer: home_buf,
          row: home_addr[HitAddrW-1:BankW],
          hit: home_i.data.hit
      };
  assign left_entry = '{
          buffer: left_buf,
          row: left_addr[HitAddrW-1:BankW],
          hit: left_i.data.hit
      };
  assign right_entry = '{
          buffer: right_buf,
          plus: right_plus,
          index: right_index,
          hit: right_i.data.hit
      };

  for (genvar queue = 0; queue < NumBanks; queue++) begin : gen_queue
    assign home_push[queue]  = home_keep && (home_addr[BankW-1:0] == BankW'(queue));
    assign left_push[queue]  = left_keep && (left_addr[BankW-1:0] == BankW'(queue));
    assign right_push[queue] = right_keep && (right_ordinal == NbrIndexW'(queue));

    wac_fifo #(
        .Depth (HomeDepth),
        .data_t(placed_t)
    ) u_home_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (home_push[queue]),
        .data_i (home_entry),
        .pop_i  (grant_i[KindHome][queue]),
        .data_o (home_head[queue]),
        .empty_o(home_empty[queue]),
        .full_o (home_full[queue])
    );

    wac_fifo #(
        .Depth (LeftDepth),
        .data_t(placed_t)
    ) u_left_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (left_push[queue]),
        .data_i (left_entry),
        .pop_i  (grant_i[KindLeft][queue]),
        .data_o (left_head[queue]),
        .empty_o(left_empty[queue]),
        .full_o (left_full[queue])
    );
  end

  // ==========================================================================
  // RIGHT SLOTS
  // ==========================================================================
  // The two slots of a place are taken and chosen independently rather than
  // in arrival order, as for the barrel right hits. The link can send the
  // newer event's hit before the older event's, and an older hit held behind
  // one that waits for a later home share would miss its own index. A slot
  // forms its store address in a register, so that the add and the mirror
  // stay off the write choice, and is ready one cycle after both its push and
  // the end of its home share.
  always_comb begin
    for (int unsigned queue = 0; queue < NumBanks; queue++) begin
      logic free_seen;
      free_seen = 1'b0;
      for (int unsigned slot = 0; slot < RightSlots; slot++) begin
        right_slot_push[queue][slot] = right_push[queue] && !right_live_q[queue][slot] && !free_seen;
        free_seen = free_seen || !right_live_q[queue][slot];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      right_live_q  <= '0;
      right_ready_q <= '0;
    end else begin
      right_live_q <= (right_live_q & ~right_pop) | right_slot_push;
      for (int unsigned queue = 0; queue < NumBanks; queue++) begin
        for (int unsigned slot = 0; slot < RightSlots; slot++) begin
          right_ready_q[queue][slot] <= right_live_q[queue][slot] && !right_pop[queue][slot]
                                     && home_done_q[right_slot_q[queue][slot].buffer];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned queue = 0; queue < NumBanks; queue++) begin
      for (int unsigned slot = 0; slot < RightSlots; slot++) begin
        if (right_slot_push[queue][slot]) begin
          right_slot_q[queue][slot] <= right_entry;
        end
        right_addr_q[queue][slot] <= store_addr(
            home_end_q[right_slot_q[queue][slot].buffer][right_slot_q[queue][slot].plus]
            + hit_addr_t'(right_slot_q[queue][slot].index),
            right_slot_q[queue][slot].plus
        );
      end
    end
  end

  // ==========================================================================
  // WRITE REQUESTS
  // ==========================================================================
  // One request per kind and bank. Of the right slots whose hit lands in a
  // bank, the lowest place and then the lowest slot asks, taking first those
  // of a sealed buffer, as the bank writes do.
  logic [NumBufs-1:0] urgent;

  assign urgent = sealed_o;

  always_comb begin
    want_o       = '0;
    want_buf_o   = '0;
    want_addr_o  = '0;
    want_hit_o   = '0;
    right_choice = '0;

    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      want_o[KindHome][bank]      = !home_empty[bank];
      want_buf_o[KindHome][bank]  = home_head[bank].buffer;
      want_addr_o[KindHome][bank] = {home_head[bank].row, BankW'(bank)};
      want_hit_o[KindHome][bank]  = home_head[bank].hit;

      want_o[KindLeft][bank]      = !left_empty[bank];
      want_buf_o[KindLeft][bank]  = left_head[bank].buffer;
      want_addr_o[KindLeft][bank] = {left_head[bank].row, BankW'(bank)};
      want_hit_o[KindLeft][bank]  = left_head[bank].hit;

      for (int unsigned pass = 0; pass < 2; pass++) begin
        for (int unsigned queue = 0; queue < NumBanks; queue++) begin
          for (int unsigned slot = 0; slot < RightSlots; slot++) begin
            if (!want_o[KindRight][bank] && right_ready_q[queue][slot]
                && (right_addr_q[queue][slot][BankW-1:0] == BankW'(bank))
                && ((pass == 1) || urgent[right_slot_q[queue][slot].buffer])) begin
              want_o[KindRight][bank]         = 1'b1;
              want_buf_o[KindRight][bank]     = right_slot_q[queue][slot].buffer;
              want_addr_o[KindRight][bank]    = right_addr_q[queue][slot];
              want_hit_o[KindRight][bank]     = right_slot_q[queue][slot].hit;
              right_choice[bank][queue][slot] = 1'b1;
            end
          end
        end
      end
    end
  end

  always_comb begin
    right_pop = '0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (grant_i[KindRight][bank]) begin
        right_pop = right_pop | right_choice[bank];
      end
    end
  end

  // ==========================================================================
  // BIN INDEXES
  // ==========================================================================
  logic [NumEnds-1:0][NumBufs-1:0] sealed;
  logic [NumEnds-1:0][NumBufs-1:0] ready;

  for (genvar side = 0; side < NumEnds; side++) begin : gen_index
    logic [NumKinds-1:0]             inc_valid;
    bin_t [NumKinds-1:0]             inc_bin;
    logic [ NumBufs-1:0][EntryW-1:0] start;

    assign inc_valid = keep_o & {
      right_plus == 1'(side), left_plus == 1'(side), home_plus == 1'(side)
    };
    assign inc_bin = {
      right_i.data.hit.lead[PhiW-1:BinShift],
      left_i.data.hit.lead[PhiW-1:BinShift],
      home_i.data.hit.lead[PhiW-1:BinShift]
    };

    for (genvar buffer = 0; buffer < NumBufs; buffer++) begin : gen_start
      assign start[buffer] = EntryW'(start_q[buffer][side] - hit_addr_t'(DiskBase));
    end

    wac_bin_index #(
        .NumInc(NumKinds),
        .EntryW(EntryW)
    ) u_bin_index (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .open_i     (open_i),
        .inc_valid_i(inc_valid),
        .inc_buf_i  (keep_buf_o),
        .inc_bin_i  (inc_bin),
        .index_i    (index_i),
        .start_i    (start),
        .idx_o      (idx_o[side]),
        .sealed_o   (sealed[side]),
        .ready_o    (ready[side])
    );
  end

  assign sealed_o = sealed[EndMinus];
  assign ready_o  = ready[EndMinus];

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  // hits kept so far over both ends, against the caps
  logic [SumW-1:0] home_taken;
  logic [SumW-1:0] left_taken;
  logic [SumW-1:0] right_taken;

  assign home_taken = SumW'(home_end_q[home_buf][EndMinus]) + SumW'(home_end_q[home_buf][EndPlus])
                    - SumW'(2 * DiskHomeBase);
  assign left_taken = SumW'(2 * DiskHomeBase) - SumW'(start_q[left_buf][EndMinus])
                    - SumW'(start_q[left_buf][EndPlus]);
  assign right_taken = SumW'(right_count_q[right_buf][EndMinus])
                     + SumW'(right_count_q[right_buf][EndPlus]);

  `WAC_ASSERT_NEVER(HomeWrongDisk,
                    home_i.valid && ((home_i.data.layer != Disk) || !home_i.data.disk))
  `WAC_ASSERT_NEVER(HomeCut, (home_i.valid || home_i.last) && home_i.cut)
  `WAC_ASSERT_NEVER(LeftNotDisk, left_valid && !left_i.data.disk)
  `WAC_ASSERT_NEVER(RightNotDisk, right_valid && !right_i.data.disk)
  `WAC_ASSERT_NEVER(HomeOverCap, home_keep && (home_taken >= SumW'(MaxHome)))
  `WAC_ASSERT_NEVER(LeftOverCap, left_keep && (left_taken >= SumW'(MaxNbr)))
  `WAC_ASSERT_NEVER(RightOverCap, right_keep && (right_taken >= SumW'(MaxNbr)))
  `WAC_ASSERT_NEVER(IndexesOutOfStep, (sealed[EndPlus] != sealed_o) || (ready[EndPlus] != ready_o))
  `WAC_ASSERT_NEVER(PopUnwanted, |(grant_i & ~want_o))
  `WAC_COVER(HomeQueueFull, |home_full)
  `WAC_COVER(LeftQueueFull, |left_full)
  `WAC_COVER(PlusAfterMinus, home_i.valid && home_late)
  `WAC_COVER(RightWaitsForHome, |(right_live_q & ~right_ready_q))

  for (genvar queue = 0; queue < NumBanks; queue++) begin : gen_slot_check
    `WAC_ASSERT_NEVER(RightOverflow, right_push[queue] && (&right_live_q[queue]))
    `WAC_ASSERT_NEVER(RightPopNotReady, |(right_pop[queue] & ~right_ready_q[queue]))
    `WAC_ASSERT_NEVER(
        RightSlotsOneBuffer,
        (&right_live_q[queue]) && (right_slot_q[queue][0].buffer == right_slot_q[queue][1].buffer))
    `WAC_COVER(RightQueueFull, &right_live_q[queue])
    for (genvar slot = 0; slot < RightSlots; slot++) begin : gen_slot
      `WAC_ASSERT_NEVER(
          RightReadyTooSoon,
          right_ready_q[queue][slot] && !home_done_q[right_slot_q[queue][slot].buffer])
    end
  end

  // The negative run fills upward from 80 and the positive one downward from
  // 167, and the two must never meet.
  for (genvar buffer = 0; buffer < NumBufs; buffer++) begin : gen_region_check
    `WAC_ASSERT_NEVER(
        EndRunsMeet,
        (SumW'(stop_q[buffer][EndMinus]) + SumW'(stop_q[buffer][EndPlus])) > SumW'(MirrorSum + 1))
    `WAC_ASSERT_NEVER(EndRunBelowRegion,
                      (start_q[buffer][EndMinus] < hit_addr_t'(DiskBase))
                      || (start_q[buffer][EndPlus] < hit_addr_t'(DiskBase)))
  end

  for (genvar kind = 0; kind < NumKinds; kind++) begin : gen_kind_check
    `WAC_ASSERT_NEVER(HitInOpenCycle,
                      open_i.valid && keep_o[kind] && (keep_buf_o[kind] == open_i.buffer))
  end

`ifndef SYNTHESIS
  // Every share of the disk has ended by the index strobe.
  logic [NumBufs-1:0] left_done_q;
  logic [NumBufs-1:0] right_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_done_q  <= '0;
      right_done_q <= '0;
    end else begin
      if (left_i.last) begin
        left_done_q[left_buf] <= 1'b1;
      end
      if (right_i.last) begin
        right_done_q[right_buf] <= 1'b1;
      end
      if (open_i.valid) begin
        left_done_q[open_i.buffer]  <= !open_en_i[KindLeft];
        right_done_q[open_i.buffer] <= !open_en_i[KindRight];
      end
    end
  end

  for (genvar buffer = 0; buffer < NumBufs; buffer++) begin : gen_buffer_check
    `WAC_ASSERT_NEVER(
        SealedBeforeSharesEnd,
        sealed_o[buffer] && !(home_done_q[buffer] && left_done_q[buffer] && right_done_q[buffer]))
  end

  initial begin
    assert (DiskBase % NumBanks == 0 && MirrorSum % NumBanks == NumBanks - 1 && MaxNbr == NumBanks)
    else $fatal(1, "%m: end runs do not match the banks");
  end
`endif

endmodule
