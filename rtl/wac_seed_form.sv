// Seed tests and item FIFO of one seeding engine, from chunk to item.
`include "wac_assert.svh"

module wac_seed_form
  import wac_pkg::*;
#(
    parameter int unsigned Pairs       = 2,  // seed pairs walked together
    parameter int unsigned FirstPair   = 0,
    parameter int unsigned AnchorLayer = 5
) (
    input  logic                                                         clk_i,
    // The assertions sample rst_ni as well, which Verilator reports as a
    // synchronous use of an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                         item_flush_i,
    input  params_t    [    NumBanksCfg-1:0]                             params_i,
    input  const_t     [    NumBanksCfg-1:0][ NumPairs-1:0][NumGrid-1:0] seedc_i,
    input  const_t     [    NumBanksCfg-1:0][NumLayers-1:0][NumGrid-1:0] rz_i,
    input  run_t       [        NumBufs-1:0][NumLayers-1:0]              run_i,
    input  home_lead_t [        NumBufs-1:0][          1:0]              home_lead_i,
    // item token, issued with the chunk reads
    input  logic                                                         item_issue_i,
    input  logic                                                         issue_bank_i,
    input  buf_t                                                         issue_buffer_i,
    input  hit_t                                                         issue_anchor_i,
    input  hit_addr_t                                                    issue_anchor_addr_i,
    input  src_e                                                         issue_side_i,
    input  hit_addr_t                                                    issue_position_i,
    input  logic                                                         issue_anchor_done_i,
    input  logic                                                         issue_engine_done_i,
    input  logic       [          Pairs-1:0]                             issue_chunk_valid_i,
    input  hit_addr_t  [          Pairs-1:0]                             issue_chunk_addr_i,
    input  hit_addr_t  [          Pairs-1:0]                             issue_stop_i,
    input  quad_t      [          Pairs-1:0]                             chunk_rsp_i,
    output logic                                                         item_valid_o,
    output seed_t      [Pairs*QuadReads-1:0]                             item_seed_o,
    output logic       [Pairs*QuadReads-1:0]                             item_found_o,
    output logic       [        CntIncW-1:0]                             item_no_cot_o,
    output hit_addr_t                                                    item_anchor_position_o,
    output logic                                                         item_anchor_done_o,
    output logic                                                         item_engine_done_o,
    input  logic                                                         item_pop_i
);

  localparam int unsigned Slots = Pairs * QuadReads;

  // latencies and credits as in wac_seed_read
  localparam int unsigned RangeArrive = QuadLatency + 1 + RangeLatency;
  localparam int unsigned ItemArrive = RangeArrive + QuadLatency + 2;
  localparam int unsigned AnchorCredits = RangeArrive + 1;
  localparam int unsigned ItemCredits = ItemArrive - RangeArrive + 1;
  localparam int unsigned ItemPtrW = $clog2(ItemCredits);
  localparam int unsigned CreditW = $clog2(AnchorCredits + ItemCredits + 1);
  localparam int unsigned DiffW = ZW + 1;

  typedef logic signed [DiffW-1:0] diff_t;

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

  item_token_t item_token;

  always_comb begin
    item_token.bank        = issue_bank_i;
    item_token.buffer      = issue_buffer_i;
    item_token.anchor      = issue_anchor_i;
    item_token.anchor_addr = issue_anchor_addr_i;
    item_token.side        = issue_side_i;
    item_token.position    = issue_position_i;
    item_token.anchor_done = issue_anchor_done_i;
    item_token.engine_done = issue_engine_done_i;
    item_token.chunk_valid = issue_chunk_valid_i;
    item_token.chunk_addr  = issue_chunk_addr_i;
    item_token.stop        = issue_stop_i;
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
      item_pipe_valid_q  <= {item_pipe_valid_q[QuadLatency-2:0], item_issue_i};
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
    end else if (item_flush_i) begin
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
  `WAC_ASSERT_NEVER(
      item_fifo_overflow,
      item_write && !item_pop_i && !item_flush_i && (item_count_q == CreditW'(ItemCredits)))
  `WAC_ASSERT_NEVER(item_pop_empty, item_pop_i && !item_valid_o)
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
