// Hit writes of one layer store reach a buffer only while it is open for its event.
`include "wac_formal.svh"

module wac_hit_writes_props
  import wac_pkg::*;
#(
    parameter int unsigned QueueDepth = 2,
    parameter int unsigned SinceW     = 7
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       home_valid,
    input buf_t                                       home_buf,
    input logic                                       home_last,
    input logic                                       left_valid,
    input buf_t                                       left_buf,
    input logic                                       left_last,
    input buf_t                                       left_last_buf,
    input logic                                       right_valid,
    input buf_t                                       right_buf,
    input logic                                       right_last,
    input buf_t                                       right_last_buf,
    input logic                                       left_keep,
    input logic                                       right_keep,
    input hit_addr_t   [ NumBufs-1:0]                 start_q,
    input logic        [ NumBufs-1:0][           3:0] right_taken_q,
    input buf_strobe_t                                open_i,
    input buf_strobe_t                                index_i,
    input logic        [NumBanks-1:0]                 write_en,
    input buf_t        [NumBanks-1:0]                 wr_buf,
    input logic        [         2:0]                 inc_valid,
    input buf_t        [         2:0]                 inc_buf,
    input logic        [ NumBufs-1:0]                 sealed,
    input logic        [ NumBufs-1:0]                 ready_o,
    input logic        [ NumBufs-1:0][           1:0] phase_q,
    input logic        [ NumBufs-1:0][    SinceW-1:0] since_index_q,
    input logic        [ NumBufs-1:0]                 home_done_q,
    input logic                                       home_wr_valid_q,
    input buf_t                                       home_wr_buf_q,
    input logic        [NumBanks-1:0][           1:0] left_count_q,
    input logic        [NumBanks-1:0]                 left_read_ptr_q,
    input logic        [NumBanks-1:0]                 left_write_ptr_q,
    input buf_t        [NumBanks-1:0][QueueDepth-1:0] left_mem_buf_q,
    input logic        [NumBanks-1:0][QueueDepth-1:0] right_live_q,
    input logic        [NumBanks-1:0][QueueDepth-1:0] right_ready_q,
    input buf_t        [NumBanks-1:0][QueueDepth-1:0] right_slot_buf_q,
    input hit_addr_t   [NumBanks-1:0][QueueDepth-1:0] right_addr_q,
    input hit_addr_t   [ NumBufs-1:0]                 home_end_q
);

  localparam int unsigned OpenGap = 16;  // the timer keeps 32
  localparam logic [1:0] BufFilling = 2'd1;
  localparam logic [1:0] BufIndexed = 2'd2;

  typedef logic [SinceW-1:0] since_t;

  localparam int unsigned DrainMax = 7;  // index strobe to the last choice, before ready

  `WAC_FORMAL_RESET

  // ==========================================================================
  // BUFFER PHASES
  // ==========================================================================
  // The top bit stands for buffer number 3, which is never used, and stays low.
  logic [  NumBufs:0] filling;
  logic [  NumBufs:0] opening;
  logic [  NumBufs:0] indexing;
  logic [NumBufs-1:0] recent;  // filling, or indexed less than OpenGap cycles ago
  logic [        1:0] other_recent;

  always_comb begin
    other_recent = '0;
    filling = '0;
    opening = '0;
    indexing = '0;
    for (int unsigned b = 0; b < NumBufs; b++) begin
      filling[b] = phase_q[b] == BufFilling;
      opening[b] = open_i.valid && open_i.buffer == buf_t'(b);
      indexing[b] = index_i.valid && index_i.buffer == buf_t'(b);
      recent[b] = filling[b] || (phase_q[b] == BufIndexed && since_index_q[b] < since_t'(OpenGap));
      other_recent += 2'(recent[b] && !opening[b]);
    end
  end

  // ==========================================================================
  // EVENT ORDER
  // ==========================================================================
  buf_t               next_open_q;
  buf_t               next_index_q;  // oldest open buffer
  logic [NumBufs-1:0] left_ended_q;
  logic [NumBufs-1:0] right_ended_q;

  function automatic buf_t next_buffer(buf_t buffer);
    return (buffer == buf_t'(NumBufs - 1)) ? '0 : buffer + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_open_q   <= '0;
      next_index_q  <= '0;
      left_ended_q  <= '0;
      right_ended_q <= '0;
    end else begin
      if (open_i.valid) begin
        next_open_q <= next_buffer(open_i.buffer);
      end
      if (index_i.valid) begin
        next_index_q <= next_buffer(index_i.buffer);
      end
      if (left_last) begin
        left_ended_q[left_last_buf] <= 1'b1;
      end
      if (right_last) begin
        right_ended_q[right_last_buf] <= 1'b1;
      end
      if (open_i.valid) begin
        left_ended_q[open_i.buffer]  <= 1'b0;
        right_ended_q[open_i.buffer] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // QUEUED WRITES
  // ==========================================================================
  logic [NumBanks-1:0][QueueDepth-1:0] left_live;

  always_comb begin
    for (int unsigned q = 0; q < NumBanks; q++) begin
      for (int unsigned e = 0; e < QueueDepth; e++) begin
        left_live[q][e] = left_count_q[q] == 2'd2 || (left_count_q[q] == 2'd1 && left_read_ptr_q[q] == e);
      end
    end
  end

  // ==========================================================================
  // ENVIRONMENT
  // ==========================================================================
  // verilog_format: off
  `WAC_REQUIRE(OpenInTurn, open_i.valid -> open_i.buffer == next_open_q)
  `WAC_REQUIRE(IndexInTurn, index_i.valid -> index_i.buffer == next_index_q)
  `WAC_REQUIRE(HomeBeforeLast, home_valid -> !home_done_q[home_buf])
  `WAC_REQUIRE(LeftBeforeLast, left_valid -> !left_ended_q[left_buf])
  `WAC_REQUIRE(RightBeforeLast, right_valid -> !right_ended_q[right_buf])
  `WAC_REQUIRE(OpenNotFilling, open_i.valid -> !filling[open_i.buffer])
  `WAC_REQUIRE(OpenOneRecent, open_i.valid -> other_recent <= 2'd1)
  `WAC_REQUIRE(HomeWhileFilling, home_valid -> filling[home_buf] && !indexing[home_buf])
  `WAC_REQUIRE(LeftWhileFilling, left_valid -> filling[left_buf] && !indexing[left_buf])
  `WAC_REQUIRE(RightWhileFilling, right_valid -> filling[right_buf] && !indexing[right_buf])
  `WAC_REQUIRE(LeftCap, !(left_keep && start_q[left_buf] <= hit_addr_t'(HomeBase - MaxNbr)))
  `WAC_REQUIRE(RightCap, !(right_keep && right_taken_q[right_buf] >= 4'(MaxNbr)))
  `WAC_REQUIRE(HomeLastByIndex,
               index_i.valid -> home_done_q[index_i.buffer] || (home_last && home_buf == index_i.buffer))

  // ==========================================================================
  // PROPERTIES
  // ==========================================================================
  // A write counts in the cycle of its choice, one cycle before the write
  // stage hands it to the copies, which forward it to a read in that cycle.
  logic [NumBufs-1:0] written;
  logic [NumBufs-1:0] counted;
  logic [NumBufs:0] draining;  // indexed at most DrainMax cycles ago

  always_comb begin
    written = '0;
    counted = '0;
    draining = '0;
    for (int unsigned b = 0; b < NumBufs; b++) begin
      draining[b] = phase_q[b] == BufIndexed && since_index_q[b] <= since_t'(DrainMax);
      for (int unsigned k = 0; k < NumBanks; k++) begin
        written[b] |= write_en[k] && wr_buf[k] == buf_t'(b);
      end
      for (int unsigned s = 0; s < 3; s++) begin
        counted[b] |= inc_valid[s] && inc_buf[s] == buf_t'(b);
      end
    end
  end

  for (genvar b = 0; b < NumBufs; b++) begin : gen_buffer
    `WAC_PROVE(CountWhileFilling, counted[b] -> filling[b] && !indexing[b])
    `WAC_PROVE(WriteBeforeDrainEnd, written[b] -> filling[b] || draining[b])
    `WAC_PROVE(WriteBeforeReady, written[b] -> !ready_o[b])
    `WAC_PROVE(IndexedHomeDone, phase_q[b] == BufIndexed -> home_done_q[b])
  end

`ifndef FORMAL
  // Sequence forms of the count and drain rules. The cover shows whether a
  // drain past the strobe happens in the top-level tests.
  for (genvar b = 0; b < NumBufs; b++) begin : gen_sequence
    CountSealed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     indexing[b] |-> (!counted[b] until opening[b]));

    WriteDrained :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     indexing[b] ##(DrainMax + 1) 1'b1 |-> (!written[b] until opening[b]));

    WriteWhileSealed :
    cover property (@(posedge clk_i) disable iff (!rst_ni) written[b] && sealed[b]);
  end
`endif

  // ==========================================================================
  // INDUCTION INVARIANTS
  // ==========================================================================
  // The left queues hold no address, so their order and their place below
  // the run bounds are stated here for the induction step. The right slots
  // are in no order, so only their buffers and registered addresses are.
  logic [1:0]                open_count;  // buffers opened and not yet indexed
  buf_t [NumBanks-1:0]       left_head;
  buf_t [NumBanks-1:0]       left_tail;

  always_comb begin
    open_count = (next_open_q >= next_index_q) ? 2'(next_open_q - next_index_q)
                                               : 2'(next_open_q + 2'(NumBufs) - next_index_q);
    for (int unsigned q = 0; q < NumBanks; q++) begin
      left_head[q]  = left_mem_buf_q[q][left_read_ptr_q[q]];
      left_tail[q]  = left_mem_buf_q[q][!left_read_ptr_q[q]];
    end
  end

  for (genvar b = 0; b < NumBufs; b++) begin : gen_run
    `WAC_PROVE(StartInRange, filling[b] -> start_q[b] <= hit_addr_t'(HomeBase))
    `WAC_PROVE(TakenInRange, filling[b] -> right_taken_q[b] <= 4'(MaxNbr))
  end
  `WAC_PROVE(TurnsInRange, next_open_q < buf_t'(NumBufs) && next_index_q < buf_t'(NumBufs))
  for (genvar b = 0; b < NumBufs; b++) begin : gen_turn
    `WAC_PROVE(FillingInTurn,
               filling[b] == ((open_count != 2'd0 && buf_t'(b) == next_index_q)
                              || (open_count == 2'd2 && buf_t'(b) == next_buffer(next_index_q))))
  end

  `WAC_PROVE(HomeWriteFilling, home_wr_valid_q -> filling[home_wr_buf_q])
  for (genvar q = 0; q < NumBanks; q++) begin : gen_queue
    `WAC_PROVE(LeftCount, left_count_q[q] <= 2'(QueueDepth))
    `WAC_PROVE(LeftPointers, left_write_ptr_q[q] == (left_read_ptr_q[q] ^ left_count_q[q][0]))
    `WAC_PROVE(LeftTwoBuffers, left_count_q[q] == 2'd2 -> left_head[q] != left_tail[q])
    `WAC_PROVE(RightTwoBuffers, &right_live_q[q] -> right_slot_buf_q[q][0] != right_slot_buf_q[q][1])
    for (genvar e = 0; e < QueueDepth; e++) begin : gen_entry
      `WAC_PROVE(LeftEntryOpen,
                 left_live[q][e] -> filling[left_mem_buf_q[q][e]] || draining[left_mem_buf_q[q][e]])
      `WAC_PROVE(LeftBelowStart,
                 left_live[q][e] && filling[left_mem_buf_q[q][e]]
                   -> start_q[left_mem_buf_q[q][e]] <= hit_addr_t'(q))
      `WAC_PROVE(RightBelowTaken,
                 right_live_q[q][e] && filling[right_slot_buf_q[q][e]]
                   -> right_taken_q[right_slot_buf_q[q][e]] > 4'(q))
      `WAC_PROVE(RightEntryOpen,
                 right_live_q[q][e] -> filling[right_slot_buf_q[q][e]] || draining[right_slot_buf_q[q][e]])
      `WAC_PROVE(RightReadyHomeDone,
                 right_ready_q[q][e]
                   -> right_live_q[q][e] && home_done_q[right_slot_buf_q[q][e]]
                      && right_addr_q[q][e] == home_end_q[right_slot_buf_q[q][e]] + hit_addr_t'(q))
      `WAC_PROVE(RightReadyOnceIndexed,
                 right_live_q[q][e] && phase_q[right_slot_buf_q[q][e]] == BufIndexed
                   && since_index_q[right_slot_buf_q[q][e]] >= since_t'(2)
                   -> right_ready_q[q][e])
    end
  end
  // verilog_format: on

endmodule

`ifndef WAC_GATE
bind wac_hit_layer wac_hit_writes_props u_hit_writes_props (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .home_valid(home_i.valid),
    .home_buf(home_buf),
    .home_last(home_i.last),
    .left_valid(left_valid),
    .left_buf(left_buf),
    .left_last(left_i.last),
    .left_last_buf(left_i.data.buffer),
    .right_valid(right_valid),
    .right_buf(right_buf),
    .right_last(right_i.last),
    .right_last_buf(right_i.data.buffer),
    .left_keep(left_keep),
    .right_keep(right_keep),
    .start_q(start_q),
    .right_taken_q(right_count_q),
    .open_i(open_i),
    .index_i(index_i),
    .write_en(write_en),
    .wr_buf({
      bank_write[7].buffer,
      bank_write[6].buffer,
      bank_write[5].buffer,
      bank_write[4].buffer,
      bank_write[3].buffer,
      bank_write[2].buffer,
      bank_write[1].buffer,
      bank_write[0].buffer
    }),
    .inc_valid(inc_valid),
    .inc_buf(inc_buf),
    .sealed(sealed),
    .ready_o(ready_o),
    .phase_q(u_bin_index.u_hit_buffers_props.phase_q),
    .since_index_q(u_bin_index.u_hit_buffers_props.since_index_q),
    .home_done_q(home_done_q),
    .home_wr_valid_q(home_wr_valid_q),
    .home_wr_buf_q(home_wr_q.buffer),
    .left_count_q({
      gen_queue[7].u_left_fifo.count_q,
      gen_queue[6].u_left_fifo.count_q,
      gen_queue[5].u_left_fifo.count_q,
      gen_queue[4].u_left_fifo.count_q,
      gen_queue[3].u_left_fifo.count_q,
      gen_queue[2].u_left_fifo.count_q,
      gen_queue[1].u_left_fifo.count_q,
      gen_queue[0].u_left_fifo.count_q
    }),
    .left_read_ptr_q({
      gen_queue[7].u_left_fifo.read_ptr_q,
      gen_queue[6].u_left_fifo.read_ptr_q,
      gen_queue[5].u_left_fifo.read_ptr_q,
      gen_queue[4].u_left_fifo.read_ptr_q,
      gen_queue[3].u_left_fifo.read_ptr_q,
      gen_queue[2].u_left_fifo.read_ptr_q,
      gen_queue[1].u_left_fifo.read_ptr_q,
      gen_queue[0].u_left_fifo.read_ptr_q
    }),
    .left_write_ptr_q({
      gen_queue[7].u_left_fifo.write_ptr_q,
      gen_queue[6].u_left_fifo.write_ptr_q,
      gen_queue[5].u_left_fifo.write_ptr_q,
      gen_queue[4].u_left_fifo.write_ptr_q,
      gen_queue[3].u_left_fifo.write_ptr_q,
      gen_queue[2].u_left_fifo.write_ptr_q,
      gen_queue[1].u_left_fifo.write_ptr_q,
      gen_queue[0].u_left_fifo.write_ptr_q
    }),
    .left_mem_buf_q({
      {gen_queue[7].u_left_fifo.mem_q[1].buffer, gen_queue[7].u_left_fifo.mem_q[0].buffer},
      {gen_queue[6].u_left_fifo.mem_q[1].buffer, gen_queue[6].u_left_fifo.mem_q[0].buffer},
      {gen_queue[5].u_left_fifo.mem_q[1].buffer, gen_queue[5].u_left_fifo.mem_q[0].buffer},
      {gen_queue[4].u_left_fifo.mem_q[1].buffer, gen_queue[4].u_left_fifo.mem_q[0].buffer},
      {gen_queue[3].u_left_fifo.mem_q[1].buffer, gen_queue[3].u_left_fifo.mem_q[0].buffer},
      {gen_queue[2].u_left_fifo.mem_q[1].buffer, gen_queue[2].u_left_fifo.mem_q[0].buffer},
      {gen_queue[1].u_left_fifo.mem_q[1].buffer, gen_queue[1].u_left_fifo.mem_q[0].buffer},
      {gen_queue[0].u_left_fifo.mem_q[1].buffer, gen_queue[0].u_left_fifo.mem_q[0].buffer}
    }),
    .right_live_q(right_live_q),
    .right_ready_q(right_ready_q),
    .right_slot_buf_q({
      {right_slot_q[7][1].buffer, right_slot_q[7][0].buffer},
      {right_slot_q[6][1].buffer, right_slot_q[6][0].buffer},
      {right_slot_q[5][1].buffer, right_slot_q[5][0].buffer},
      {right_slot_q[4][1].buffer, right_slot_q[4][0].buffer},
      {right_slot_q[3][1].buffer, right_slot_q[3][0].buffer},
      {right_slot_q[2][1].buffer, right_slot_q[2][0].buffer},
      {right_slot_q[1][1].buffer, right_slot_q[1][0].buffer},
      {right_slot_q[0][1].buffer, right_slot_q[0][0].buffer}
    }),
    .right_addr_q(right_addr_q),
    .home_end_q(home_end_q)
);
`endif
