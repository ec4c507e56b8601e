// Range lookups and chunk reads of one seeding engine, from anchor to item.
`include "wac_assert.svh"

module wac_seed_read
  import wac_pkg::*;
#(
    parameter int unsigned Pairs = 2  // seed pairs walked together
) (
    input  logic                             clk_i,
    // The assertions sample rst_ni as well, which Verilator reports as a
    // synchronous use of an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                             anchor_flush_i,
    input  logic                             pop_ignored_i,
    // anchor token from the walk
    input  logic                             walk_issue_i,
    input  logic                             walk_bank_i,
    input  buf_t                             walk_buffer_i,
    input  hit_addr_t                        walk_addr_i,
    input  src_e                             walk_side_i,
    input  hit_addr_t                        walk_position_i,
    input  logic                             walk_final_i,
    input  logic       [Pairs-1:0]           walk_enable_i,
    input  logic       [Pairs-1:0][  PhiW:0] walk_lo_offset_i,
    input  logic       [Pairs-1:0][PhiW-1:0] walk_hi_offset_i,
    output logic                             anchor_take_o,
    input  quad_t                            anchor_rsp_i,
    output range_req_t [Pairs-1:0]           range_req_o,
    input  range_rsp_t [Pairs-1:0]           range_rsp_i,
    output quad_req_t  [Pairs-1:0]           chunk_req_o,
    // item token, issued with the chunk reads
    output logic                             item_issue_o,
    output logic                             issue_bank_o,
    output buf_t                             issue_buffer_o,
    output hit_t                             issue_anchor_o,
    output hit_addr_t                        issue_anchor_addr_o,
    output src_e                             issue_side_o,
    output hit_addr_t                        issue_position_o,
    output logic                             issue_anchor_done_o,
    output logic                             issue_engine_done_o,
    output logic       [Pairs-1:0]           issue_chunk_valid_o,
    output hit_addr_t  [Pairs-1:0]           issue_chunk_addr_o,
    output hit_addr_t  [Pairs-1:0]           issue_stop_o,
    input  logic                             item_pop_i
);

  // Cycles from the start strobe to the first range answer and to the first
  // item in the item FIFO, as in wac_seed_engine. Each FIFO gets one credit
  // more than its issue-to-use latency, the least that keeps one entry per
  // cycle flowing after the consumer has held its head.
  localparam int unsigned RangeArrive = QuadLatency + 1 + RangeLatency;
  localparam int unsigned ItemArrive = RangeArrive + QuadLatency + 2;
  localparam int unsigned AnchorCredits = RangeArrive + 1;
  localparam int unsigned ItemCredits = ItemArrive - RangeArrive + 1;
  localparam int unsigned AnchorPtrW = $clog2(AnchorCredits);
  localparam int unsigned CreditW = $clog2(AnchorCredits + ItemCredits + 1);
  localparam int unsigned OffsetW = PhiW + 1;
  localparam int unsigned SumW = PhiW + 2;
  localparam int unsigned ChunkStep = QuadReads;

  typedef logic signed [SumW-1:0] sum_t;

  // anchor on its way to the range lookup
  typedef struct packed {
    logic                          bank;
    buf_t                          buffer;
    hit_addr_t                     addr;
    src_e                          side;
    hit_addr_t                     position;      // place in the walk, from HomeBase
    logic                          final_anchor;  // last anchor of the walk
    logic [Pairs-1:0]              enable;
    logic [Pairs-1:0][OffsetW-1:0] lo_offset;     // seed window plus largest inner width
    logic [Pairs-1:0][PhiW-1:0]    hi_offset;
  } anchor_token_t;

  typedef struct packed {
    logic             bank;
    buf_t             buffer;
    hit_addr_t        addr;
    src_e             side;
    hit_addr_t        position;
    logic             final_anchor;
    logic [Pairs-1:0] enable;
    hit_t             hit;
  } anchor_hit_t;

  typedef struct packed {
    logic                  bank;
    buf_t                  buffer;
    hit_addr_t             addr;
    src_e                  side;
    hit_addr_t             position;
    logic                  final_anchor;
    logic [Pairs-1:0]      enable;
    hit_t                  hit;
    hit_addr_t [Pairs-1:0] start;
    hit_addr_t [Pairs-1:0] stop;
  } anchor_rec_t;

  anchor_token_t walk_token;
  logic          anchor_take;

  always_comb begin
    walk_token.bank         = walk_bank_i;
    walk_token.buffer       = walk_buffer_i;
    walk_token.addr         = walk_addr_i;
    walk_token.side         = walk_side_i;
    walk_token.position     = walk_position_i;
    walk_token.final_anchor = walk_final_i;
    walk_token.enable       = walk_enable_i;
    walk_token.lo_offset    = walk_lo_offset_i;
    walk_token.hi_offset    = walk_hi_offset_i;
  end

  // ==========================================================================
  // RANGE LOOKUP
  // ==========================================================================
  logic          [QuadLatency-1:0] anchor_valid_q;
  anchor_token_t [QuadLatency-1:0] anchor_pipe_q;
  logic                            anchor_arrived_valid;
  anchor_token_t                   anchor_arrived;
  logic          [      Pairs-1:0] range_valid_q;
  buf_t          [      Pairs-1:0] range_buffer_q;
  phi_t          [      Pairs-1:0] range_lo_q;
  phi_t          [      Pairs-1:0] range_hi_q;
  logic          [ RangeLatency:0] range_pipe_valid_q;
  anchor_hit_t   [ RangeLatency:0] range_pipe_q;  // stage 0 travels with the request
  logic                            range_arrived_valid;
  anchor_hit_t                     range_arrived;
  anchor_rec_t                     incoming;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      anchor_valid_q     <= '0;
      range_valid_q      <= '0;
      range_pipe_valid_q <= '0;
    end else begin
      anchor_valid_q <= {anchor_valid_q[QuadLatency-2:0], walk_issue_i};
      for (int unsigned pair = 0; pair < Pairs; pair++) begin
        range_valid_q[pair] <= anchor_arrived_valid && anchor_arrived.enable[pair];
      end
      range_pipe_valid_q <= {range_pipe_valid_q[RangeLatency-1:0], anchor_arrived_valid};
    end
  end

  always_ff @(posedge clk_i) begin
    anchor_pipe_q[0] <= walk_token;
    for (int unsigned stage = 1; stage < QuadLatency; stage++) begin
      anchor_pipe_q[stage] <= anchor_pipe_q[stage-1];
    end
  end

  assign anchor_arrived_valid = anchor_valid_q[QuadLatency-1];
  assign anchor_arrived       = anchor_pipe_q[QuadLatency-1];

  always_ff @(posedge clk_i) begin
    for (int unsigned pair = 0; pair < Pairs; pair++) begin
      sum_t low;
      sum_t high;
      low  = sum_t'(anchor_rsp_i.hits[0].lead) - sum_t'(anchor_arrived.lo_offset[pair]);
      high = sum_t'(anchor_rsp_i.hits[0].trail) + sum_t'(anchor_arrived.hi_offset[pair]);
      range_buffer_q[pair] <= anchor_arrived.buffer;
      range_lo_q[pair]     <= (low < 0) ? '0 : phi_t'(low);
      range_hi_q[pair]     <= (high > sum_t'({PhiW{1'b1}})) ? '1 : phi_t'(high);
    end
    range_pipe_q[0].bank         <= anchor_arrived.bank;
    range_pipe_q[0].buffer       <= anchor_arrived.buffer;
    range_pipe_q[0].addr         <= anchor_arrived.addr;
    range_pipe_q[0].side         <= anchor_arrived.side;
    range_pipe_q[0].position     <= anchor_arrived.position;
    range_pipe_q[0].final_anchor <= anchor_arrived.final_anchor;
    range_pipe_q[0].enable       <= anchor_arrived.enable;
    range_pipe_q[0].hit          <= anchor_rsp_i.hits[0];
    for (int unsigned stage = 1; stage <= RangeLatency; stage++) begin
      range_pipe_q[stage] <= range_pipe_q[stage-1];
    end
  end

  always_comb begin
    for (int unsigned pair = 0; pair < Pairs; pair++) begin
      range_req_o[pair].valid  = range_valid_q[pair];
      range_req_o[pair].buffer = range_buffer_q[pair];
      range_req_o[pair].run    = RunBarrel;
      range_req_o[pair].lo     = range_lo_q[pair];
      range_req_o[pair].hi     = range_hi_q[pair];
    end
  end

  assign range_arrived_valid = range_pipe_valid_q[RangeLatency];
  assign range_arrived       = range_pipe_q[RangeLatency];

  always_comb begin
    incoming.bank         = range_arrived.bank;
    incoming.buffer       = range_arrived.buffer;
    incoming.addr         = range_arrived.addr;
    incoming.side         = range_arrived.side;
    incoming.position     = range_arrived.position;
    incoming.final_anchor = range_arrived.final_anchor;
    incoming.enable       = range_arrived.enable;
    incoming.hit          = range_arrived.hit;
    for (int unsigned pair = 0; pair < Pairs; pair++) begin
      incoming.start[pair] = range_rsp_i[pair].start;
      incoming.stop[pair]  = range_rsp_i[pair].stop;
    end
  end

  // ==========================================================================
  // ANCHOR FIFO
  // ==========================================================================
  anchor_rec_t [AnchorCredits-1:0] anchor_fifo_q;
  logic        [   AnchorPtrW-1:0] anchor_rd_q;
  logic        [   AnchorPtrW-1:0] anchor_wr_q;
  logic        [      CreditW-1:0] anchor_count_q;
  logic                            anchor_ready;  // anchor FIFO holds an entry
  logic                            anchor_bypass;
  logic                            anchor_write;
  logic                            anchor_pop;

  function automatic logic [AnchorPtrW-1:0] anchor_next(logic [AnchorPtrW-1:0] ptr);
    return (ptr == AnchorPtrW'(AnchorCredits - 1)) ? '0 : ptr + AnchorPtrW'(1);
  endfunction

  assign anchor_ready = anchor_count_q != '0;
  assign anchor_write = range_arrived_valid && !anchor_bypass && !anchor_flush_i;
  assign anchor_pop   = anchor_take && anchor_ready;

  always_ff @(posedge clk_i) begin
    if (anchor_write) begin
      anchor_fifo_q[anchor_wr_q] <= incoming;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      anchor_rd_q    <= '0;
      anchor_wr_q    <= '0;
      anchor_count_q <= '0;
    end else if (anchor_flush_i) begin
      anchor_rd_q    <= '0;
      anchor_wr_q    <= '0;
      anchor_count_q <= '0;
    end else begin
      if (anchor_write) begin
        anchor_wr_q <= anchor_next(anchor_wr_q);
      end
      if (anchor_pop) begin
        anchor_rd_q <= anchor_next(anchor_rd_q);
      end
      anchor_count_q <= anchor_count_q + CreditW'(anchor_write) - CreditW'(anchor_pop);
    end
  end

  // ==========================================================================
  // ITEM ISSUE
  // ==========================================================================
  logic                      current_valid_q;
  anchor_rec_t               current_q;
  hit_addr_t   [  Pairs-1:0] current_addr_q;
  logic        [CreditW-1:0] item_credit_q;  // items issued and not yet popped

  logic                      head_valid;
  anchor_rec_t               head;
  hit_addr_t   [  Pairs-1:0] head_addr;
  logic                      item_issue;
  logic        [  Pairs-1:0] chunk_valid;
  logic        [  Pairs-1:0] chunk_more;
  logic                      item_last;

  always_comb begin
    if (current_valid_q) begin
      head      = current_q;
      head_addr = current_addr_q;
    end else if (anchor_ready) begin
      head      = anchor_fifo_q[anchor_rd_q];
      head_addr = head.start;
    end else begin
      head      = incoming;
      head_addr = incoming.start;
    end
    head_valid = current_valid_q || anchor_ready || range_arrived_valid;
    item_issue = head_valid && (item_credit_q < CreditW'(ItemCredits));

    for (int unsigned pair = 0; pair < Pairs; pair++) begin
      logic [HitAddrW:0] next_addr;
      next_addr         = {1'b0, head_addr[pair]} + (HitAddrW + 1)'(ChunkStep);
      chunk_valid[pair] = head.enable[pair] && (head_addr[pair] < head.stop[pair]);
      chunk_more[pair]  = head.enable[pair] && (next_addr < {1'b0, head.stop[pair]});
    end
    item_last = ~|chunk_more;
  end

  assign anchor_take   = item_issue && !current_valid_q;
  assign anchor_bypass = anchor_take && !anchor_ready;
  assign anchor_take_o = anchor_take;

  always_comb begin
    item_issue_o        = item_issue;
    issue_bank_o        = head.bank;
    issue_buffer_o      = head.buffer;
    issue_anchor_o      = head.hit;
    issue_anchor_addr_o = head.addr;
    issue_side_o        = head.side;
    issue_position_o    = head.position;
    issue_anchor_done_o = item_last;
    issue_engine_done_o = item_last && head.final_anchor;
    issue_chunk_valid_o = chunk_valid;
    issue_chunk_addr_o  = head_addr;
    issue_stop_o        = head.stop;
  end

  for (genvar pair = 0; pair < Pairs; pair++) begin : gen_chunk_req
    assign chunk_req_o[pair].valid  = item_issue && chunk_valid[pair];
    assign chunk_req_o[pair].buffer = head.buffer;
    assign chunk_req_o[pair].run    = RunBarrel;
    assign chunk_req_o[pair].addr   = head_addr[pair];
  end

  always_ff @(posedge clk_i) begin
    if (item_issue) begin
      current_q <= head;
      for (int unsigned pair = 0; pair < Pairs; pair++) begin
        current_addr_q[pair] <= head_addr[pair] + hit_addr_t'(ChunkStep);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_valid_q <= 1'b0;
      item_credit_q   <= '0;
    end else if (anchor_flush_i) begin
      current_valid_q <= 1'b0;
      item_credit_q   <= '0;
    end else begin
      if (item_issue) begin
        current_valid_q <= !item_last;
      end
      item_credit_q <= item_credit_q + CreditW'(item_issue) - CreditW'(item_pop_i && !pop_ignored_i);
    end
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  `WAC_ASSERT_NEVER(anchor_fifo_overflow,
                    anchor_write && !anchor_pop && (anchor_count_q == CreditW'(AnchorCredits)))
  `WAC_ASSERT(item_credit_bound, item_credit_q <= CreditW'(ItemCredits))
  `WAC_ASSERT_NEVER(anchor_bypass_blocked, anchor_bypass && !range_arrived_valid)
  `WAC_ASSERT(
      anchor_read_valid,
      anchor_arrived_valid |-> anchor_rsp_i.valid[0] && anchor_rsp_i.base == anchor_arrived.addr)

endmodule
