// Anchor walk, range lookups and chunk reads of one seeding engine.
`include "wac_assert.svh"

module wac_seed_engine
  import wac_pkg::*;
#(
    parameter int unsigned Pairs       = 2,  // seed pairs walked together
    parameter int unsigned FirstPair   = 0,
    parameter int unsigned AnchorLayer = 5
) (
    input  logic                                                          clk_i,
    // The assertions sample rst_ni as well, which Verilator reports as a
    // synchronous use of an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  evt_strobe_t                                                   start_i,
    input  params_t     [    NumBanksCfg-1:0]                             params_i,
    input  const_t      [    NumBanksCfg-1:0][ NumPairs-1:0][NumGrid-1:0] seedc_i,
    input  const_t      [    NumBanksCfg-1:0][NumLayers-1:0][NumGrid-1:0] rz_i,
    input  run_t        [        NumBufs-1:0][NumLayers-1:0]              run_i,
    input  home_lead_t  [        NumBufs-1:0][          1:0]              home_lead_i,
    output quad_req_t                                                     anchor_req_o,
    input  quad_t                                                         anchor_rsp_i,
    output range_req_t  [          Pairs-1:0]                             range_req_o,
    input  range_rsp_t  [          Pairs-1:0]                             range_rsp_i,
    output quad_req_t   [          Pairs-1:0]                             chunk_req_o,
    input  quad_t       [          Pairs-1:0]                             chunk_rsp_i,
    output logic                                                          item_valid_o,
    output seed_t       [Pairs*QuadReads-1:0]                             item_seed_o,
    output logic        [Pairs*QuadReads-1:0]                             item_found_o,
    output logic        [        CntIncW-1:0]                             item_no_cot_o,
    output hit_addr_t                                                     item_anchor_position_o,
    output logic                                                          item_anchor_done_o,
    output logic                                                          item_engine_done_o,
    input  logic                                                          item_pop_i
);

  localparam int unsigned Slots = Pairs * QuadReads;

  // Cycles from the start strobe to the first range answer and to the first
  // item in the item FIFO. Each FIFO gets one credit more than its issue-to-use
  // latency, the least that keeps one entry per cycle flowing after the
  // consumer has held its head.
  localparam int unsigned RangeArrive = QuadLatency + 1 + RangeLatency;
  localparam int unsigned ItemArrive = RangeArrive + QuadLatency + 2;
  localparam int unsigned AnchorCredits = RangeArrive + 1;
  localparam int unsigned ItemCredits = ItemArrive - RangeArrive + 1;
  localparam int unsigned AnchorPtrW = $clog2(AnchorCredits);
  localparam int unsigned ItemPtrW = $clog2(ItemCredits);
  localparam int unsigned CreditW = $clog2(AnchorCredits + ItemCredits + 1);
  localparam int unsigned OffsetW = PhiW + 1;
  localparam int unsigned SumW = PhiW + 2;
  localparam int unsigned ChunkStep = QuadReads;
  localparam int unsigned DiffW = ZW + 1;

  typedef logic signed [SumW-1:0] sum_t;
  typedef logic signed [DiffW-1:0] diff_t;

  // run bounds of the anchor layer
  typedef struct packed {
    hit_addr_t start;
    hit_addr_t home_end;
    hit_addr_t stop;
  } bounds_t;

  typedef struct packed {
    src_e      side;  // region of the run
    hit_addr_t addr;
  } walk_point_t;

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

  typedef struct packed {
    logic                  bank;
    buf_t                  buffer;
    hit_t                  anchor;
    hit_addr_t             anchor_addr;
    src_e                  side;
    hit_addr_t             position;
    logic                  anchor_done;
    logic                  engine_done;
    logic [Pairs-1:0]      chunk_valid;
    hit_addr_t [Pairs-1:0] chunk_addr;
    hit_addr_t [Pairs-1:0] stop;
  } item_token_t;

  typedef struct packed {
    logic                  bank;
    buf_t                  buffer;
    hit_t                  anchor;
    hit_addr_t             anchor_addr;
    src_e                  side;
    hit_addr_t             position;
    logic                  anchor_done;
    logic                  engine_done;
    hit_addr_t [Pairs-1:0] chunk_addr;
  } item_bound_t;

  typedef struct packed {
    hit_t                inner;
    hit_addr_t           addr;
    grid_t               base;
    logic [NumLanes-1:0] live;
    logic                wide;
  } found_seed_t;

  typedef struct packed {
    logic                    bank;
    buf_t                    buffer;
    hit_t                    anchor;
    hit_addr_t               anchor_addr;
    src_e                    side;
    hit_addr_t               position;
    logic                    anchor_done;
    logic                    engine_done;
    logic [Slots-1:0]        found;
    logic [CntIncW-1:0]      no_cot;
    found_seed_t [Slots-1:0] seeds;
  } item_t;

  // Sign bits are repeated by hand, see wac_seed_cot.
  function automatic diff_t extend_z(z_t value);
    return {value[ZW-1], value};
  endfunction

  function automatic const_t const_of_diff(diff_t value);
    return {{(ConstW - DiffW) {value[DiffW-1]}}, value};
  endfunction

  // ==========================================================================
  // EVENT PHASES
  // ==========================================================================
  // phase_q[d-1] is the start strobe delayed by d cycles. The stages switch to
  // the new event one after another, each when its first token arrives.
  logic [ItemArrive-1:0] phase_q;
  logic                  anchor_flush;  // anchor FIFO and item issue move to the new event
  logic                  item_flush;  // old items leave the item FIFO
  logic                  take_ignored;  // takes still belong to the old event
  logic                  pop_ignored;  // pops still belong to the old event

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= {phase_q[ItemArrive-2:0], start_i.valid};
    end
  end

  assign anchor_flush = phase_q[RangeArrive-2];
  assign item_flush   = phase_q[ItemArrive-2];
  assign take_ignored = |phase_q[RangeArrive-2:0];
  assign pop_ignored  = |phase_q[ItemArrive-2:RangeArrive-1];

  // ==========================================================================
  // ANCHOR WALK
  // ==========================================================================
  // The left region is walked from address 7 down to start, the right region
  // from home_end up, and then the home anchors, so that a budget cut takes
  // home anchors before neighbor ones. Positions count from HomeBase, so a
  // run without neighbor hits has each anchor's position equal to its address.
  function automatic walk_point_t right_or_home(hit_addr_t home_end, hit_addr_t stop);
    walk_point_t point;
    point.side = SrcHome;
    point.addr = hit_addr_t'(HomeBase);
    if (stop != home_end) begin
      point.side = SrcRight;
      point.addr = home_end;
    end
    return point;
  endfunction

  function automatic walk_point_t walk_first(bounds_t bounds);
    walk_point_t point;
    point.side = SrcLeft;
    point.addr = hit_addr_t'(HomeBase - 1);
    if (bounds.start == hit_addr_t'(HomeBase)) begin
      point = right_or_home(bounds.home_end, bounds.stop);
    end
    return point;
  endfunction

  function automatic walk_point_t walk_next(bounds_t bounds, walk_point_t point);
    walk_point_t next;
    next.side = point.side;
    next.addr = point.addr + hit_addr_t'(1);
    case (point.side)
      SrcLeft: begin
        next.addr = point.addr - hit_addr_t'(1);
        if (point.addr == bounds.start) begin
          next = right_or_home(bounds.home_end, bounds.stop);
        end
      end
      SrcRight: begin
        if (next.addr == bounds.stop) begin
          next.side = SrcHome;
          next.addr = hit_addr_t'(HomeBase);
        end
      end
      default: ;
    endcase
    return next;
  endfunction

  logic                                     walk_active_q;
  walk_point_t                              walk_point_q;
  hit_addr_t                                walk_position_q;
  hit_addr_t                                walk_end_q;  // one past the last position
  bounds_t                                  walk_bounds_q;
  logic                                     walk_bank_q;
  buf_t                                     walk_buffer_q;
  logic          [  Pairs-1:0]              walk_enable_q;
  logic          [CreditW-1:0]              anchor_credit_q;  // anchors issued and not yet taken
  logic                                     anchor_take;

  bounds_t                                  start_bounds;
  logic                                     start_work;
  logic          [  Pairs-1:0]              start_enable;
  hit_addr_t                                start_end;
  logic                                     walk_now;
  logic                                     walk_issue;
  walk_point_t                              walk_point;
  hit_addr_t                                walk_position;
  hit_addr_t                                walk_end;
  bounds_t                                  walk_bounds;
  logic                                     walk_bank;
  buf_t                                     walk_buffer;
  logic          [  Pairs-1:0]              walk_enable;
  anchor_token_t                            walk_token;
  logic          [  Pairs-1:0][OffsetW-1:0] walk_lo_offset;
  logic          [  Pairs-1:0][   PhiW-1:0] walk_hi_offset;

  always_comb begin
    start_bounds.start    = run_i[start_i.desc.buffer][AnchorLayer].start;
    start_bounds.home_end = run_i[start_i.desc.buffer][AnchorLayer].home_end;
    start_bounds.stop     = run_i[start_i.desc.buffer][AnchorLayer].stop;
  end

  // The first anchor and the end of each buffer's walk are kept in flops, so
  // that the first anchor read, which leaves in the start cycle, sees no
  // arithmetic on the run. A run is final once its bin index is built, which
  // is before its event starts seeding.
  walk_point_t [NumBufs-1:0] plan_first_q;
  hit_addr_t   [NumBufs-1:0] plan_end_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned buffer = 0; buffer < NumBufs; buffer++) begin
      bounds_t bounds;
      bounds.start    = run_i[buffer][AnchorLayer].start;
      bounds.home_end = run_i[buffer][AnchorLayer].home_end;
      bounds.stop     = run_i[buffer][AnchorLayer].stop;
      plan_first_q[buffer] <= walk_first(bounds);
      plan_end_q[buffer]   <= hit_addr_t'(HomeBase) + bounds.stop - bounds.start;
    end
  end

  assign start_enable = params_i[start_i.desc.bank].pair_enable[FirstPair+:Pairs];
  assign start_end    = plan_end_q[start_i.desc.buffer];
  assign start_work   = (|start_enable) && (start_end > hit_addr_t'(HomeBase));

  // The first anchor read leaves in the start cycle itself.
  always_comb begin
    if (start_i.valid) begin
      walk_now      = start_work;
      walk_issue    = start_work;
      walk_point    = plan_first_q[start_i.desc.buffer];
      walk_position = hit_addr_t'(HomeBase);
      walk_end      = start_end;
      walk_bounds   = start_bounds;
      walk_bank     = start_i.desc.bank;
      walk_buffer   = start_i.desc.buffer;
      walk_enable   = start_enable;
    end else begin
      walk_now      = walk_active_q;
      walk_issue    = walk_active_q && (anchor_credit_q < CreditW'(AnchorCredits));
      walk_point    = walk_point_q;
      walk_position = walk_position_q;
      walk_end      = walk_end_q;
      walk_bounds   = walk_bounds_q;
      walk_bank     = walk_bank_q;
      walk_buffer   = walk_buffer_q;
      walk_enable   = walk_enable_q;
    end
  end

  always_comb begin
    walk_token.bank         = walk_bank;
    walk_token.buffer       = walk_buffer;
    walk_token.addr         = walk_point.addr;
    walk_token.side         = walk_point.side;
    walk_token.position     = walk_position;
    walk_token.final_anchor = (walk_position + hit_addr_t'(1)) == walk_end;
    walk_token.enable       = walk_enable;
    walk_token.lo_offset    = walk_lo_offset;
    walk_token.hi_offset    = walk_hi_offset;
  end

  for (genvar pair = 0; pair < Pairs; pair++) begin : gen_offset
    localparam int unsigned Pair = FirstPair + pair;
    localparam int unsigned InnerLayer = (Pair == int'(PairP1)) ? 1 : 0;

    phi_t            window;
    logic [TolW-1:0] inner_width;

    assign window               = params_i[walk_bank].seed_win[Pair];
    assign inner_width          = params_i[walk_bank].max_width[InnerLayer];
    assign walk_hi_offset[pair] = window;
    assign walk_lo_offset[pair] = OffsetW'(window) + OffsetW'(inner_width);
  end

  assign anchor_req_o.valid  = walk_issue;
  assign anchor_req_o.buffer = walk_buffer;
  assign anchor_req_o.run    = RunBarrel;
  assign anchor_req_o.addr   = walk_point.addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_active_q   <= 1'b0;
      walk_point_q    <= '0;
      walk_position_q <= '0;
      walk_end_q      <= '0;
      walk_bounds_q   <= '0;
      walk_bank_q     <= 1'b0;
      walk_buffer_q   <= '0;
      walk_enable_q   <= '0;
      anchor_credit_q <= '0;
    end else begin
      walk_active_q   <= walk_now && !(walk_issue && (walk_position + hit_addr_t'(1) >= walk_end));
      walk_point_q    <= walk_issue ? walk_next(walk_bounds, walk_point) : walk_point;
      walk_position_q <= walk_position + hit_addr_t'(walk_issue);
      walk_end_q      <= walk_end;
      walk_bounds_q   <= walk_bounds;
      walk_bank_q     <= walk_bank;
      walk_buffer_q   <= walk_buffer;
      walk_enable_q   <= walk_enable;
      if (start_i.valid) begin
        anchor_credit_q <= CreditW'(walk_issue);
      end else begin
        anchor_credit_q <= anchor_credit_q + CreditW'(walk_issue)
                         - CreditW'(anchor_take && !take_ignored);
      end
    end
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
      anchor_valid_q <= {anchor_valid_q[QuadLatency-2:0], walk_issue};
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
  assign anchor_write = range_arrived_valid && !anchor_bypass && !anchor_flush;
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
    end else if (anchor_flush) begin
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
  item_token_t               item_token;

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

  always_comb begin
    item_token.bank        = head.bank;
    item_token.buffer      = head.buffer;
    item_token.anchor      = head.hit;
    item_token.anchor_addr = head.addr;
    item_token.side        = head.side;
    item_token.position    = head.position;
    item_token.anchor_done = item_last;
    item_token.engine_done = item_last && head.final_anchor;
    item_token.chunk_valid = chunk_valid;
    item_token.chunk_addr  = head_addr;
    item_token.stop        = head.stop;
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
    end else if (anchor_flush) begin
      current_valid_q <= 1'b0;
      item_credit_q   <= '0;
    end else begin
      if (item_issue) begin
        current_valid_q <= !item_last;
      end
      item_credit_q <= item_credit_q + CreditW'(item_issue) - CreditW'(item_pop_i && !pop_ignored);
    end
  end

  // ==========================================================================
  // CHUNK READ
  // ==========================================================================
  logic        [QuadLatency-1:0]                              item_pipe_valid_q;
  item_token_t [QuadLatency-1:0]                              item_pipe_q;
  logic                                                       item_arrived_valid;
  item_token_t                                                item_arrived;
  logic                                                       item_bound_valid_q;
  item_bound_t                                                item_bound_q;
  hit_t        [      Pairs-1:0][QuadReads-1:0]               inner_q;
  logic        [      Pairs-1:0][QuadReads-1:0]               inner_valid;
  logic        [      Pairs-1:0][QuadReads-1:0]               found;
  grid_t       [      Pairs-1:0][QuadReads-1:0]               base;
  logic        [      Pairs-1:0][QuadReads-1:0][NumLanes-1:0] live;
  logic        [      Pairs-1:0][QuadReads-1:0]               wide;
  logic        [      Pairs-1:0][QuadReads-1:0]               cot_found;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_pipe_valid_q  <= '0;
      item_bound_valid_q <= 1'b0;
    end else begin
      item_pipe_valid_q  <= {item_pipe_valid_q[QuadLatency-2:0], item_issue};
      item_bound_valid_q <= item_arrived_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    item_pipe_q[0] <= item_token;
    for (int unsigned stage = 1; stage < QuadLatency; stage++) begin
      item_pipe_q[stage] <= item_pipe_q[stage-1];
    end
    item_bound_q.bank        <= item_arrived.bank;
    item_bound_q.buffer      <= item_arrived.buffer;
    item_bound_q.anchor      <= item_arrived.anchor;
    item_bound_q.anchor_addr <= item_arrived.anchor_addr;
    item_bound_q.side        <= item_arrived.side;
    item_bound_q.position    <= item_arrived.position;
    item_bound_q.anchor_done <= item_arrived.anchor_done;
    item_bound_q.engine_done <= item_arrived.engine_done;
    item_bound_q.chunk_addr  <= item_arrived.chunk_addr;
  end

  assign item_arrived_valid = item_pipe_valid_q[QuadLatency-1];
  assign item_arrived       = item_pipe_q[QuadLatency-1];

  always_comb begin
    for (int unsigned pair = 0; pair < Pairs; pair++) begin
      for (int unsigned hit = 0; hit < QuadReads; hit++) begin
        logic [HitAddrW:0] addr;
        addr = {1'b0, item_arrived.chunk_addr[pair]} + (HitAddrW + 1)'(hit);
        inner_valid[pair][hit] = item_arrived.chunk_valid[pair] && chunk_rsp_i[pair].valid[hit]
                               && (addr < {1'b0, item_arrived.stop[pair]});
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned pair = 0; pair < Pairs; pair++) begin
      inner_q[pair] <= chunk_rsp_i[pair].hits;
    end
  end

  // ==========================================================================
  // ANCHOR WINDOW
  // ==========================================================================
  // The anchor's side of the cot(theta) test depends only on the item, so it
  // is formed while the chunk is read, once for both pairs of the engine.
  logic               ahead_bank;
  z_t                 ahead_lo;
  z_t                 ahead_hi;
  logic [NumGrid-1:0] anchor_window_d;
  logic [NumGrid-1:0] anchor_window_q;

  assign ahead_bank = item_pipe_q[QuadLatency-2].bank;
  assign ahead_lo   = item_pipe_q[QuadLatency-2].anchor.z_lo;
  assign ahead_hi   = item_pipe_q[QuadLatency-2].anchor.z_hi;

  always_comb begin
    z_t    z0_min;
    z_t    z0_max;
    diff_t upper;
    diff_t lower;
    logic  ordered;

    z0_min  = params_i[ahead_bank].z0_min;
    z0_max  = params_i[ahead_bank].z0_max;
    upper   = extend_z(ahead_hi) - extend_z(z0_min);
    lower   = extend_z(ahead_lo) - extend_z(z0_max);
    ordered = (extend_z(z0_min) <= extend_z(z0_max)) && (extend_z(ahead_lo) <= extend_z(ahead_hi));

    for (int unsigned point = 0; point < NumGrid; point++) begin
      const_t anchor_const;
      anchor_const = rz_i[ahead_bank][AnchorLayer][point];
      anchor_window_d[point] = ordered && (anchor_const <= const_of_diff(upper)) &&
          (anchor_const >= const_of_diff(lower));
    end
  end

  always_ff @(posedge clk_i) begin
    anchor_window_q <= anchor_window_d;
  end

  // ==========================================================================
  // NEIGHBOR INNER HITS
  // ==========================================================================
  // A seed on a neighbor anchor takes only the inner hits that the neighbor
  // holds, so an item's owner and addresses go to the test a cycle ahead of
  // its chunk, like the anchor window.
  buf_t                                 ahead_buffer;
  src_e                                 ahead_side;
  hit_addr_t [Pairs-1:0]                ahead_chunk;
  logic      [Pairs-1:0][QuadReads-1:0] offer_q;  // the anchor's side holds the inner hit

  assign ahead_buffer = item_pipe_q[QuadLatency-2].buffer;
  assign ahead_side   = item_pipe_q[QuadLatency-2].side;
  assign ahead_chunk  = item_pipe_q[QuadLatency-2].chunk_addr;

  // ==========================================================================
  // BOUND AND COT(THETA) TEST
  // ==========================================================================
  for (genvar pair = 0; pair < Pairs; pair++) begin : gen_bound
    localparam int unsigned InnerLayer = (FirstPair + pair == int'(PairP1)) ? 1 : 0;

    phi_t [QuadReads-1:0] inner_lead;
    phi_t [QuadReads-1:0] inner_trail;
    z_t   [QuadReads-1:0] inner_z_lo;
    z_t   [QuadReads-1:0] inner_z_hi;

    for (genvar hit = 0; hit < QuadReads; hit++) begin : gen_edges
      assign inner_lead[hit]  = chunk_rsp_i[pair].hits[hit].lead;
      assign inner_trail[hit] = chunk_rsp_i[pair].hits[hit].trail;
      assign inner_z_lo[hit]  = chunk_rsp_i[pair].hits[hit].z_lo;
      assign inner_z_hi[hit]  = chunk_rsp_i[pair].hits[hit].z_hi;
    end

    // r-z rows of the pair's two layers
    const_t [NumBanksCfg-1:0][NumGrid-1:0] rz_inner;
    const_t [NumBanksCfg-1:0][NumGrid-1:0] rz_anchor;

    for (genvar bank = 0; bank < NumBanksCfg; bank++) begin : gen_rz_rows
      assign rz_inner[bank]  = rz_i[bank][InnerLayer];
      assign rz_anchor[bank] = rz_i[bank][AnchorLayer];
    end

    wac_seed_bound u_seed_bound (
        .clk_i         (clk_i),
        .anchor_lead_i (item_arrived.anchor.lead),
        .anchor_trail_i(item_arrived.anchor.trail),
        .inner_lead_i  (inner_lead),
        .inner_trail_i (inner_trail),
        .inner_valid_i (inner_valid[pair]),
        .const_i       (seedc_i[item_arrived.bank][FirstPair+pair]),
        .found_o       (found[pair]),
        .base_o        (base[pair]),
        .live_o        (live[pair]),
        .wide_o        (wide[pair])
    );

    wac_seed_held u_seed_held (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .side_i       (ahead_side),
        .chunk_addr_i (ahead_chunk[pair]),
        .home_end_i   (run_i[ahead_buffer][InnerLayer].home_end),
        .lead_i       (home_lead_i[ahead_buffer][InnerLayer]),
        .width_i      (params_i[ahead_bank].max_width[InnerLayer]),
        .inner_lead_i (inner_lead),
        .inner_trail_i(inner_trail),
        .offer_o      (offer_q[pair])
    );

    wac_seed_cot u_seed_cot (
        .clk_i          (clk_i),
        .rz_inner_i     (rz_inner),
        .rz_anchor_i    (rz_anchor),
        .bank_i         (item_arrived.bank),
        .z0_min_i       (params_i[item_arrived.bank].z0_min),
        .z0_max_i       (params_i[item_arrived.bank].z0_max),
        .anchor_lo_i    (item_arrived.anchor.z_lo),
        .anchor_hi_i    (item_arrived.anchor.z_hi),
        .anchor_window_i(anchor_window_q),
        .inner_lo_i     (inner_z_lo),
        .inner_hi_i     (inner_z_hi),
        .found_o        (cot_found[pair])
    );
  end

  // ==========================================================================
  // ITEM FIFO
  // ==========================================================================
  item_t [ItemCredits-1:0] item_fifo_q;
  logic  [   ItemPtrW-1:0] item_rd_q;
  logic  [   ItemPtrW-1:0] item_wr_q;
  logic  [    CreditW-1:0] item_count_q;
  item_t                   item_in;
  item_t                   item_head;
  logic                    item_write;

  function automatic logic [ItemPtrW-1:0] item_next(logic [ItemPtrW-1:0] ptr);
    return (ptr == ItemPtrW'(ItemCredits - 1)) ? '0 : ptr + ItemPtrW'(1);
  endfunction

  always_comb begin
    item_in.bank        = item_bound_q.bank;
    item_in.buffer      = item_bound_q.buffer;
    item_in.anchor      = item_bound_q.anchor;
    item_in.anchor_addr = item_bound_q.anchor_addr;
    item_in.side        = item_bound_q.side;
    item_in.position    = item_bound_q.position;
    item_in.anchor_done = item_bound_q.anchor_done;
    item_in.engine_done = item_bound_q.engine_done;
    item_in.no_cot      = '0;
    for (int unsigned pair = 0; pair < Pairs; pair++) begin
      for (int unsigned hit = 0; hit < QuadReads; hit++) begin
        int unsigned slot;
        slot = pair * QuadReads + hit;
        item_in.found[slot] = offer_q[pair][hit] && found[pair][hit] && cot_found[pair][hit];
        item_in.no_cot = item_in.no_cot
            + CntIncW'(offer_q[pair][hit] && found[pair][hit] && !cot_found[pair][hit]);
        item_in.seeds[slot].inner = inner_q[pair][hit];
        item_in.seeds[slot].addr = item_bound_q.chunk_addr[pair] + hit_addr_t'(hit);
        item_in.seeds[slot].base = base[pair][hit];
        item_in.seeds[slot].live = live[pair][hit];
        item_in.seeds[slot].wide = wide[pair][hit];
      end
    end
  end

  assign item_write = item_bound_valid_q;

  always_ff @(posedge clk_i) begin
    if (item_write) begin
      item_fifo_q[item_wr_q] <= item_in;
    end
  end

  // The flush keeps only the entry written in the flush cycle, which is the
  // first item of the new event.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_rd_q    <= '0;
      item_wr_q    <= '0;
      item_count_q <= '0;
    end else if (item_flush) begin
      item_rd_q    <= item_wr_q;
      item_wr_q    <= item_write ? item_next(item_wr_q) : item_wr_q;
      item_count_q <= CreditW'(item_write);
    end else begin
      if (item_write) begin
        item_wr_q <= item_next(item_wr_q);
      end
      if (item_pop_i) begin
        item_rd_q <= item_next(item_rd_q);
      end
      item_count_q <= item_count_q + CreditW'(item_write) - CreditW'(item_pop_i);
    end
  end

  assign item_head              = item_fifo_q[item_rd_q];
  assign item_valid_o           = item_count_q != '0;
  assign item_anchor_position_o = item_head.position;
  assign item_anchor_done_o     = item_head.anchor_done;
  assign item_engine_done_o     = item_head.engine_done;
  assign item_found_o           = item_head.found;
  assign item_no_cot_o          = item_head.no_cot;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      item_seed_o[slot].seq         = '0;
      item_seed_o[slot].buffer      = item_head.buffer;
      item_seed_o[slot].bank        = item_head.bank;
      item_seed_o[slot].pair        = pair_e'(FirstPair + slot / QuadReads);
      item_seed_o[slot].owner       = item_head.side;
      item_seed_o[slot].inner_addr  = item_head.seeds[slot].addr;
      item_seed_o[slot].anchor_addr = item_head.anchor_addr;
      item_seed_o[slot].inner       = item_head.seeds[slot].inner;
      item_seed_o[slot].anchor      = item_head.anchor;
      item_seed_o[slot].base        = item_head.seeds[slot].base;
      item_seed_o[slot].live        = item_head.seeds[slot].live;
      item_seed_o[slot].wide        = item_head.seeds[slot].wide;
    end
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  // The walk ends on the last home anchor, or on the last anchor of the
  // right region, or on the left region's start.
  function automatic hit_addr_t last_anchor(bounds_t bounds);
    hit_addr_t addr;
    addr = bounds.start;
    if (bounds.home_end != hit_addr_t'(HomeBase)) begin
      addr = bounds.home_end - hit_addr_t'(1);
    end else if (bounds.stop != bounds.home_end) begin
      addr = bounds.stop - hit_addr_t'(1);
    end
    return addr;
  endfunction

  `WAC_ASSERT_NEVER(anchor_fifo_overflow,
                    anchor_write && !anchor_pop && (anchor_count_q == CreditW'(AnchorCredits)))
  `WAC_ASSERT_NEVER(
      item_fifo_overflow,
      item_write && !item_pop_i && !item_flush && (item_count_q == CreditW'(ItemCredits)))
  `WAC_ASSERT_NEVER(item_pop_empty, item_pop_i && !item_valid_o)
  `WAC_ASSERT(anchor_credit_bound, anchor_credit_q <= CreditW'(AnchorCredits))
  `WAC_ASSERT(item_credit_bound, item_credit_q <= CreditW'(ItemCredits))
  `WAC_ASSERT_NEVER(anchor_bypass_blocked, anchor_bypass && !range_arrived_valid)
  `WAC_ASSERT(start_buffer_legal, start_i.valid |-> start_i.desc.buffer < buf_t'(NumBufs))
  `WAC_ASSERT(
      anchor_read_valid,
      anchor_arrived_valid |-> anchor_rsp_i.valid[0] && anchor_rsp_i.base == anchor_arrived.addr)
  `WAC_ASSERT(start_plan_first, start_i.valid |-> walk_point == walk_first(start_bounds))
  `WAC_ASSERT(
      start_plan_end,
      start_i.valid |-> walk_end == hit_addr_t'(HomeBase) + start_bounds.stop - start_bounds.start)
  `WAC_ASSERT(
      walk_in_run,
      walk_issue |-> (walk_point.addr >= walk_bounds.start) && (walk_point.addr < walk_bounds.stop))
  `WAC_ASSERT(
      walk_left_region,
      walk_issue |-> (walk_point.side == SrcLeft) == (walk_point.addr < hit_addr_t'(HomeBase)))
  `WAC_ASSERT(
      walk_right_region,
      walk_issue |-> (walk_point.side == SrcRight) == (walk_point.addr >= walk_bounds.home_end))
  `WAC_ASSERT(walk_ends_on_last_anchor,
              walk_issue && walk_token.final_anchor |-> walk_point.addr == last_anchor(walk_bounds))
  `WAC_ASSERT_KNOWN(anchor_req_known, anchor_req_o.valid)
  `WAC_ASSERT_KNOWN(item_valid_known, item_valid_o)

  if (QuadLatency < 2) begin : gen_window_timing
    $error("the anchor window needs a chunk read of at least two cycles");
  end

  for (genvar pair = 0; pair < Pairs; pair++) begin : gen_chunk_check
    `WAC_ASSERT(chunk_read_base,
                item_arrived_valid && item_arrived.chunk_valid[pair]
                                 |-> chunk_rsp_i[pair].base == item_arrived.chunk_addr[pair])
  end

endmodule
