// Write side of one store: order checks, run bounds, bank writes and bin indexes.
module wac_hit_layer
  import wac_pkg::*;
#(
    parameter  layer_t      Layer      = '0,
    parameter  int unsigned RamAddrW   = $clog2(NumBufs * BankDepthDisk),
    localparam int unsigned EntryW     = $clog2(RunMax + 1),
    localparam type         index_t    = logic                           [NumBins-1:0][EntryW-1:0],
    localparam int unsigned NumRuns    = 3,
    localparam int unsigned NumStreams = 6
) (
    input logic clk_i,
    // The assertions sample rst_ni as well, which Verilator reports as a
    // synchronous use of an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // The ownership bits of a home beat are kept by wac_hit_sure.
    /* verilator lint_off UNUSEDSIGNAL */
    input ef_out_t home_i,
    input ef_out_t left_i,
    input ef_out_t right_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Store 0 holds no disk, and its disk inputs are tied off.
    /* verilator lint_off UNUSEDSIGNAL */
    input ef_out_t disk_home_i,
    input ef_out_t disk_left_i,
    input ef_out_t disk_right_i,
    input logic [2:0] disk_en_i,  // home, left, right links
    /* verilator lint_on UNUSEDSIGNAL */
    input buf_strobe_t open_i,
    input buf_strobe_t index_i,
    output logic [NumBanks-1:0] wr_en_o,
    output logic [NumBanks-1:0][RamAddrW-1:0] wr_addr_o,
    output hit_t [NumBanks-1:0] wr_data_o,
    output hit_t [NumBanks-1:0] wr_last_o,  // data written in the previous cycle
    output run_t [NumBufs-1:0] run_o,
    output run_t [NumBufs-1:0][NumEnds-1:0] disk_run_o,
    output index_t [NumRuns-1:0][NumBufs-1:0] idx_o,
    output logic [NumBufs-1:0] ready_o,
    output logic [NumStreams-1:0] drop_o,
    output seq_t [NumStreams-1:0] drop_seq_o,
    output buf_t [NumStreams-1:0] drop_buf_o
);

  `include "wac_assert.svh"

  localparam bit HasDisk = Layer != layer_t'(0);
  localparam layer_t Disk = layer_t'(NumLayers - 1 - int'(Layer));
  localparam int unsigned BufDepth = HasDisk ? BankDepthDisk : BankDepth;
  localparam int unsigned AddrMax = HasDisk ? StoreMax : RunMax;
  localparam int unsigned StreamHome = 0;
  localparam int unsigned StreamLeft = 1;
  localparam int unsigned StreamRight = 2;
  localparam int unsigned StreamDiskHome = 3;
  localparam int unsigned NumBarrelStreams = 3;
  localparam int unsigned LeftDepth = 2;  // two events meet on a bank at a list boundary
  localparam int unsigned RightSlots = 2;  // two events, because right hits wait for the home share
  localparam int unsigned NbrIndexW = $clog2(MaxNbr);
  localparam int unsigned BankW = $clog2(NumBanks);

  typedef logic [NbrIndexW:0] count_t;

  typedef struct packed {
    buf_t      buffer;
    hit_addr_t addr;    // store address
    hit_t      hit;
  } write_t;

  typedef struct packed {
    buf_t buffer;
    hit_t hit;
  } queued_t;

  // ==========================================================================
  // BARREL STREAMS
  // ==========================================================================
  buf_t                      home_buf;
  buf_t                      left_buf;
  buf_t                      right_buf;
  logic                      left_valid;
  logic                      right_valid;
  logic                      home_keep;
  logic                      left_keep;
  logic                      right_keep;
  hit_addr_t                 left_addr;
  logic      [NbrIndexW-1:0] right_index;

  hit_addr_t [  NumBufs-1:0] start_q;
  hit_addr_t [  NumBufs-1:0] start_d;
  hit_addr_t [  NumBufs-1:0] home_end_q;
  hit_addr_t [  NumBufs-1:0] home_end_d;
  hit_addr_t [  NumBufs-1:0] stop_q;
  hit_addr_t [  NumBufs-1:0] stop_d;
  count_t    [  NumBufs-1:0] right_count_q;
  count_t    [  NumBufs-1:0] right_count_d;
  logic      [  NumBufs-1:0] home_done_q;
  logic      [  NumBufs-1:0] home_done_d;
  logic      [  NumBufs-1:0] cut_left_q;
  logic      [  NumBufs-1:0] cut_left_d;
  logic      [  NumBufs-1:0] cut_right_q;
  logic      [  NumBufs-1:0] cut_right_d;
  phi_t      [  NumBufs-1:0] home_lead_q;
  phi_t      [  NumBufs-1:0] left_lead_q;
  phi_t      [  NumBufs-1:0] right_lead_q;

  assign home_buf = home_i.data.buffer;
  assign left_buf = left_i.data.buffer;
  assign right_buf = right_i.data.buffer;
  assign left_valid = left_i.valid && (left_i.data.layer == Layer);
  assign right_valid = right_i.valid && (right_i.data.layer == Layer);

  // Each stream is checked against its own last kept hit of the same event,
  // and the first hit of an event is always kept. A link can interleave the
  // shares of two open events, so every last lead is kept per buffer.
  assign home_keep  = home_i.valid
                   && ((home_end_q[home_buf] == hit_addr_t'(HomeBase))
                   || (home_i.data.hit.lead >= home_lead_q[home_buf]));
  assign left_keep  = left_valid
                   && ((start_q[left_buf] == hit_addr_t'(HomeBase))
                   || (left_i.data.hit.lead <= left_lead_q[left_buf]));
  assign right_keep = right_valid
                   && ((right_count_q[right_buf] == '0)
                   || (right_i.data.hit.lead >= right_lead_q[right_buf]));

  assign left_addr = start_q[left_buf] - 1'b1;
  assign right_index = right_count_q[right_buf][NbrIndexW-1:0];

  assign drop_o[StreamHome] = home_i.valid && !home_keep;
  assign drop_o[StreamLeft] = left_valid && !left_keep;
  assign drop_o[StreamRight] = right_valid && !right_keep;
  assign drop_seq_o[StreamHome] = home_i.data.seq;
  assign drop_seq_o[StreamLeft] = left_i.data.seq;
  assign drop_seq_o[StreamRight] = right_i.data.seq;
  assign drop_buf_o[StreamHome] = home_buf;
  assign drop_buf_o[StreamLeft] = left_buf;
  assign drop_buf_o[StreamRight] = right_buf;

  // ==========================================================================
  // BARREL RUN BOUNDS
  // ==========================================================================
  always_comb begin
    start_d       = start_q;
    home_end_d    = home_end_q;
    stop_d        = stop_q;
    right_count_d = right_count_q;
    home_done_d   = home_done_q;
    cut_left_d    = cut_left_q;
    cut_right_d   = cut_right_q;

    if (home_keep) begin
      home_end_d[home_buf] = home_end_q[home_buf] + 1'b1;
      stop_d[home_buf]     = stop_d[home_buf] + 1'b1;
    end
    if (home_i.last) begin
      home_done_d[home_buf] = 1'b1;
    end

    if (left_keep) begin
      start_d[left_buf] = left_addr;
    end
    if (left_valid && left_i.cut) begin
      cut_left_d[left_buf] = 1'b1;
    end

    if (right_keep) begin
      right_count_d[right_buf] = right_count_q[right_buf] + 1'b1;
      stop_d[right_buf]        = stop_d[right_buf] + 1'b1;
    end
    if (right_valid && right_i.cut) begin
      cut_right_d[right_buf] = 1'b1;
    end

    if (open_i.valid) begin
      start_d[open_i.buffer]       = hit_addr_t'(HomeBase);
      home_end_d[open_i.buffer]    = hit_addr_t'(HomeBase);
      stop_d[open_i.buffer]        = hit_addr_t'(HomeBase);
      right_count_d[open_i.buffer] = '0;
      home_done_d[open_i.buffer]   = 1'b0;
      cut_left_d[open_i.buffer]    = 1'b0;
      cut_right_d[open_i.buffer]   = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q       <= {NumBufs{hit_addr_t'(HomeBase)}};
      home_end_q    <= {NumBufs{hit_addr_t'(HomeBase)}};
      stop_q        <= {NumBufs{hit_addr_t'(HomeBase)}};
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
    assign run_o[buffer] = '{
            start: start_q[buffer],
            stop: stop_q[buffer],
            home_end: home_end_q[buffer],
            cut_left: cut_left_q[buffer],
            cut_right: cut_right_q[buffer]
        };
  end

  // ==========================================================================
  // BARREL WRITE QUEUES
  // ==========================================================================
  // Home hits are written the cycle after they arrive. Left hits queue by
  // bank, and their addresses all lie in row 0. Right hits wait by j in one
  // of two slots, and right hit j lands at home_end + j.
  logic                                     home_wr_valid_q;
  write_t                                   home_wr_q;
  logic      [NumBanks-1:0]                 left_push;
  logic      [NumBanks-1:0]                 left_pop;
  logic      [NumBanks-1:0]                 left_empty;
  logic      [NumBanks-1:0]                 left_full;
  queued_t   [NumBanks-1:0]                 left_head;
  logic      [NumBanks-1:0]                 right_push;
  logic      [NumBanks-1:0][RightSlots-1:0] right_slot_push;
  logic      [NumBanks-1:0][RightSlots-1:0] right_pop;
  logic      [NumBanks-1:0][RightSlots-1:0] right_live_q;
  logic      [NumBanks-1:0][RightSlots-1:0] right_ready_q;
  queued_t   [NumBanks-1:0][RightSlots-1:0] right_slot_q;
  hit_addr_t [NumBanks-1:0][RightSlots-1:0] right_addr_q;  // home_end + j

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      home_wr_valid_q <= 1'b0;
    end else begin
      home_wr_valid_q <= home_keep;
    end
  end

  always_ff @(posedge clk_i) begin
    home_wr_q <= '{buffer: home_buf, addr: home_end_q[home_buf], hit: home_i.data.hit};
  end

  for (genvar queue = 0; queue < NumBanks; queue++) begin : gen_queue
    assign left_push[queue]  = left_keep && (left_addr[BankW-1:0] == BankW'(queue));
    assign right_push[queue] = right_keep && (right_index == NbrIndexW'(queue));

    wac_fifo #(
        .Depth (LeftDepth),
        .data_t(queued_t)
    ) u_left_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (left_push[queue]),
        .data_i ('{buffer: left_buf, hit: left_i.data.hit}),
        .pop_i  (left_pop[queue]),
        .data_o (left_head[queue]),
        .empty_o(left_empty[queue]),
        .full_o (left_full[queue])
    );
  end

  // ==========================================================================
  // RIGHT SLOTS
  // ==========================================================================
  // The slots of a j are taken and chosen independently rather than in
  // arrival order. The right link can send the newer event's hit j before
  // the older event's, and an older hit held behind one that waits for a
  // later home share would miss its own index. A slot forms its address in a
  // register and is ready one cycle after both its push and the end of its
  // home share, so the add stays off the write choice.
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
          right_slot_q[queue][slot] <= '{buffer: right_buf, hit: right_i.data.hit};
        end
        right_addr_q[queue][slot] <= home_end_q[right_slot_q[queue][slot].buffer]
                                   + hit_addr_t'(queue);
      end
    end
  end

  // ==========================================================================
  // DISK RUNS
  // ==========================================================================
  localparam int unsigned KindHome = 0;
  localparam int unsigned KindLeft = 1;
  localparam int unsigned NumKinds = 3;

  logic      [NumKinds-1:0][NumBanks-1:0] disk_want;
  buf_t      [NumKinds-1:0][NumBanks-1:0] disk_want_buf;
  hit_addr_t [NumKinds-1:0][NumBanks-1:0] disk_want_addr;
  hit_t      [NumKinds-1:0][NumBanks-1:0] disk_want_hit;
  // Store 0 has no disk queue to pop.
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [NumKinds-1:0][NumBanks-1:0] disk_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [NumKinds-1:0]               disk_keep;
  buf_t      [NumKinds-1:0]               disk_keep_buf;

  if (HasDisk) begin : gen_disk
    // The indexes of the ends take the strobes of the barrel index.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [NumBufs-1:0] end_sealed;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [NumBufs-1:0] end_ready;

    wac_hit_ends #(
        .Disk(Disk)
    ) u_ends (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .home_i     (disk_home_i),
        .left_i     (disk_left_i),
        .right_i    (disk_right_i),
        .open_i     (open_i),
        .open_en_i  (disk_en_i),
        .index_i    (index_i),
        .want_o     (disk_want),
        .want_buf_o (disk_want_buf),
        .want_addr_o(disk_want_addr),
        .want_hit_o (disk_want_hit),
        .grant_i    (disk_grant),
        .run_o      (disk_run_o),
        .idx_o      (idx_o[NumRuns-1:1]),
        .sealed_o   (end_sealed),
        .ready_o    (end_ready),
        .keep_o     (disk_keep),
        .keep_buf_o (disk_keep_buf),
        .drop_o     (drop_o[NumStreams-1:StreamDiskHome]),
        .drop_seq_o (drop_seq_o[NumStreams-1:StreamDiskHome]),
        .drop_buf_o (drop_buf_o[NumStreams-1:StreamDiskHome])
    );

    `WAC_ASSERT_NEVER(EndsOutOfStep, end_ready != ready_o)
  end else begin : gen_no_disk
    assign disk_want                               = '0;
    assign disk_want_buf                           = '0;
    assign disk_want_addr                          = '0;
    assign disk_want_hit                           = '0;
    assign disk_keep                               = '0;
    assign disk_keep_buf                           = '0;
    assign disk_run_o                              = '0;
    assign idx_o[NumRuns-1:1]                      = '0;
    assign drop_o[NumStreams-1:StreamDiskHome]     = '0;
    assign drop_seq_o[NumStreams-1:StreamDiskHome] = '0;
    assign drop_buf_o[NumStreams-1:StreamDiskHome] = '0;
  end

  // ==========================================================================
  // BANK WRITES
  // ==========================================================================
  // One write per bank and cycle. The barrel home hit goes first, because it
  // has no queue. From the cycle after its index strobe, the queued hits of a
  // buffer go ahead of those of later events, so that a later event's hits
  // cannot hold them past the build. The registered seal is used rather than
  // the strobe, which arrives late from the event timer. Within each group
  // the order is disk home, barrel left, barrel right, disk left, disk right.
  // Barrel right slots go by j, then by slot.
  // A write lands in the cycle after its choice, from the write stage below.
  logic   [NumBanks-1:0] write_en;
  write_t [NumBanks-1:0] bank_write;
  logic   [ NumBufs-1:0] sealed;  // barrel index strobe seen
  logic   [ NumBufs-1:0] urgent;

  assign urgent = sealed;

  always_comb begin
    write_en   = '0;
    bank_write = '0;
    left_pop   = '0;
    right_pop  = '0;
    disk_grant = '0;

    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (home_wr_valid_q && (home_wr_q.addr[BankW-1:0] == BankW'(bank))) begin
        write_en[bank]   = 1'b1;
        bank_write[bank] = home_wr_q;
      end

      for (int unsigned pass = 0; pass < 2; pass++) begin
        if (!write_en[bank] && disk_want[KindHome][bank]
            && ((pass == 1) || urgent[disk_want_buf[KindHome][bank]])) begin
          write_en[bank] = 1'b1;
          bank_write[bank] = '{
              buffer: disk_want_buf[KindHome][bank],
              addr: disk_want_addr[KindHome][bank],
              hit: disk_want_hit[KindHome][bank]
          };
          disk_grant[KindHome][bank] = 1'b1;
        end
        if (!write_en[bank] && !left_empty[bank]
            && ((pass == 1) || urgent[left_head[bank].buffer])) begin
          write_en[bank] = 1'b1;
          bank_write[bank] = '{
              buffer: left_head[bank].buffer,
              addr: hit_addr_t'(bank),
              hit: left_head[bank].hit
          };
          left_pop[bank] = 1'b1;
        end
        for (int unsigned queue = 0; queue < NumBanks; queue++) begin
          for (int unsigned slot = 0; slot < RightSlots; slot++) begin
            if (!write_en[bank] && right_ready_q[queue][slot]
                && (right_addr_q[queue][slot][BankW-1:0] == BankW'(bank))
                && ((pass == 1) || urgent[right_slot_q[queue][slot].buffer])) begin
              write_en[bank] = 1'b1;
              bank_write[bank] = '{
                  buffer: right_slot_q[queue][slot].buffer,
                  addr: right_addr_q[queue][slot],
                  hit: right_slot_q[queue][slot].hit
              };
              right_pop[queue][slot] = 1'b1;
            end
          end
        end
        for (int unsigned kind = KindLeft; kind < NumKinds; kind++) begin
          if (!write_en[bank] && disk_want[kind][bank]
              && ((pass == 1) || urgent[disk_want_buf[kind][bank]])) begin
            write_en[bank] = 1'b1;
            bank_write[bank] = '{
                buffer: disk_want_buf[kind][bank],
                addr: disk_want_addr[kind][bank],
                hit: disk_want_hit[kind][bank]
            };
            disk_grant[kind][bank] = 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // WRITE STAGE
  // ==========================================================================
  // The chosen writes are registered before they leave for the read copies,
  // because the choice takes most of the cycle. The macro word is formed
  // after the register, which keeps its add off the choice path. A write
  // chosen in the last cycle before the index is ready lands in the first
  // ready cycle, and the copies forward it to a read of the same word.
  logic   [NumBanks-1:0] wr_en_q;
  write_t [NumBanks-1:0] wr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en_q <= '0;
    end else begin
      wr_en_q <= write_en;
    end
  end

  always_ff @(posedge clk_i) begin
    wr_q <= bank_write;
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_write
    assign wr_addr_o[bank] = RamAddrW'(wr_q[bank].buffer) * RamAddrW'(BufDepth)
                           + RamAddrW'(wr_q[bank].addr[HitAddrW-1:BankW]);
    assign wr_data_o[bank] = wr_q[bank].hit;
  end

  assign wr_en_o = wr_en_q;

  // One register of the last write per bank serves the forward of every read
  // copy of the store.
  hit_t [NumBanks-1:0] wr_last_q;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_last
    always_ff @(posedge clk_i) begin
      if (wr_en_q[bank]) begin
        wr_last_q[bank] <= wr_q[bank].hit;
      end
    end
  end

  assign wr_last_o = wr_last_q;

  // ==========================================================================
  // BARREL BIN INDEX
  // ==========================================================================
  logic [NumBarrelStreams-1:0]             inc_valid;
  buf_t [NumBarrelStreams-1:0]             inc_buf;
  bin_t [NumBarrelStreams-1:0]             inc_bin;
  logic [         NumBufs-1:0][EntryW-1:0] start_entry;

  assign inc_valid = {right_keep, left_keep, home_keep};
  assign inc_buf = {right_buf, left_buf, home_buf};
  assign inc_bin = {
    right_i.data.hit.lead[PhiW-1:BinShift],
    left_i.data.hit.lead[PhiW-1:BinShift],
    home_i.data.hit.lead[PhiW-1:BinShift]
  };

  for (genvar buffer = 0; buffer < NumBufs; buffer++) begin : gen_start
    assign start_entry[buffer] = EntryW'(start_q[buffer]);
  end

  wac_bin_index #(
      .NumInc(NumBarrelStreams),
      .EntryW(EntryW)
  ) u_bin_index (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .open_i     (open_i),
      .inc_valid_i(inc_valid),
      .inc_buf_i  (inc_buf),
      .inc_bin_i  (inc_bin),
      .index_i    (index_i),
      .start_i    (start_entry),
      .idx_o      (idx_o[RunBarrel]),
      .sealed_o   (sealed),
      .ready_o    (ready_o)
  );

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  `WAC_ASSERT_NEVER(HomeWrongLayer, home_i.valid && (home_i.data.layer != Layer))
  `WAC_ASSERT_NEVER(HomeCut, (home_i.valid || home_i.last) && home_i.cut)
  `WAC_ASSERT_NEVER(HomeOverCap,
                    home_keep && (home_end_q[home_buf] >= hit_addr_t'(HomeBase + MaxHome)))
  `WAC_ASSERT_NEVER(LeftOverCap, left_keep && (start_q[left_buf] <= hit_addr_t'(HomeBase - MaxNbr)))
  `WAC_ASSERT_NEVER(RightOverCap,
                    right_keep && (right_count_q[right_buf] >= (NbrIndexW + 1)'(MaxNbr)))
  `WAC_COVER(LeftQueueFull, |left_full)
  `WAC_COVER(RightWaitsForHome, |(right_live_q & ~right_ready_q))

  for (genvar queue = 0; queue < NumBanks; queue++) begin : gen_slot_check
    `WAC_ASSERT_NEVER(RightOverflow, right_push[queue] && (&right_live_q[queue]))
    `WAC_ASSERT_NEVER(RightPopNotReady, |(right_pop[queue] & ~right_ready_q[queue]))
    `WAC_ASSERT_NEVER(
        RightSlotsOneBuffer,
        (&right_live_q[queue]) && (right_slot_q[queue][0].buffer == right_slot_q[queue][1].buffer))
    `WAC_COVER(RightQueueFull, &right_live_q[queue])
  end

  for (genvar stream = 0; stream < NumBarrelStreams; stream++) begin : gen_stream_check
    `WAC_ASSERT_NEVER(HitInOpenCycle,
                      open_i.valid && inc_valid[stream] && (inc_buf[stream] == open_i.buffer))
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_write_check
    `WAC_ASSERT_NEVER(WriteAddrOverRun,
                      write_en[bank] && (bank_write[bank].addr >= hit_addr_t'(AddrMax)))
    `WAC_ASSERT_NEVER(WriteBank,
                      write_en[bank] && (bank_write[bank].addr[BankW-1:0] != BankW'(bank)))
    `WAC_ASSERT_NEVER(WriteAfterSeal, write_en[bank] && ready_o[bank_write[bank].buffer])
  end

`ifndef SYNTHESIS
  // Every kept hit is written exactly once, and before the index is ready.
  logic [ NumBufs-1:0][HitAddrW-1:0] unwritten_q;
  logic [ NumBufs-1:0][HitAddrW-1:0] unwritten_d;
  logic [ NumBufs-1:0]               left_done_q;
  logic [ NumBufs-1:0]               right_done_q;
  logic [NumBanks-1:0]               right_earlier_q;  // slot pushed first while both are live

  always_comb begin
    unwritten_d = unwritten_q;
    for (int unsigned stream = 0; stream < NumBarrelStreams; stream++) begin
      if (inc_valid[stream]) begin
        unwritten_d[inc_buf[stream]] = unwritten_d[inc_buf[stream]] + 1'b1;
      end
      if (disk_keep[stream]) begin
        unwritten_d[disk_keep_buf[stream]] = unwritten_d[disk_keep_buf[stream]] + 1'b1;
      end
    end
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (write_en[bank]) begin
        unwritten_d[bank_write[bank].buffer] = unwritten_d[bank_write[bank].buffer] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unwritten_q     <= '0;
      left_done_q     <= '0;
      right_done_q    <= '0;
      right_earlier_q <= '0;
    end else begin
      unwritten_q <= unwritten_d;
      for (int unsigned queue = 0; queue < NumBanks; queue++) begin
        if (right_slot_push[queue][0]) begin
          right_earlier_q[queue] <= 1'b1;
        end
        if (right_slot_push[queue][1]) begin
          right_earlier_q[queue] <= 1'b0;
        end
      end
      if (left_i.last) begin
        left_done_q[left_buf] <= 1'b1;
      end
      if (right_i.last) begin
        right_done_q[right_buf] <= 1'b1;
      end
      if (open_i.valid) begin
        left_done_q[open_i.buffer]  <= 1'b0;
        right_done_q[open_i.buffer] <= 1'b0;
      end
    end
  end

  for (genvar buffer = 0; buffer < NumBufs; buffer++) begin : gen_buffer_check
    `WAC_ASSERT_NEVER(UnwrittenAtRead, ready_o[buffer] && (unwritten_q[buffer] != '0))
    `WAC_ASSERT_NEVER(
        UnwrittenAtOpen,
        open_i.valid && (open_i.buffer == buf_t'(buffer)) && (unwritten_q[buffer] != '0))
    `WAC_ASSERT_NEVER(
        SealedBeforeSharesEnd,
        sealed[buffer] && !(home_done_q[buffer] && left_done_q[buffer] && right_done_q[buffer]))
  end

  // A right hit is written while the hit of the same j that arrived before it
  // still waits.
  for (genvar queue = 0; queue < NumBanks; queue++) begin : gen_slot_cover
    `WAC_COVER(RightPassesEarlier,
               (&right_live_q[queue]) && right_pop[queue][!right_earlier_q[queue]]
               && !right_pop[queue][right_earlier_q[queue]])
  end

  // Left queues hold no address and right queues hold no j.
  initial begin
    assert (HomeBase == NumBanks && MaxNbr == NumBanks && DiskBase % NumBanks == 0
            && MirrorSum % NumBanks == NumBanks - 1)
    else $fatal(1, "%m: neighbor slots do not match the banks");
  end
`endif

endmodule
