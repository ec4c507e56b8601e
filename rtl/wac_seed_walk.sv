// Anchor walk of one seeding engine over the regions of its anchor layer.
`include "wac_assert.svh"

module wac_seed_walk
  import wac_pkg::*;
#(
    parameter int unsigned Pairs       = 2,  // seed pairs walked together
    parameter int unsigned FirstPair   = 0,
    parameter int unsigned AnchorLayer = 5
) (
    input  logic                                         clk_i,
    // The assertions sample rst_ni as well, which Verilator reports as a
    // synchronous use of an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  evt_strobe_t                                  start_i,
    input  params_t     [NumBanksCfg-1:0]                params_i,
    input  run_t        [    NumBufs-1:0][NumLayers-1:0] run_i,
    input  logic                                         take_ignored_i,
    input  logic                                         anchor_take_i,
    output quad_req_t                                    anchor_req_o,
    // anchor token, issued with the anchor read
    output logic                                         walk_issue_o,
    output logic                                         walk_bank_o,
    output buf_t                                         walk_buffer_o,
    output hit_addr_t                                    walk_addr_o,
    output src_e                                         walk_side_o,
    output hit_addr_t                                    walk_position_o,
    output logic                                         walk_final_o,
    output logic        [      Pairs-1:0]                walk_enable_o,
    output logic        [      Pairs-1:0][       PhiW:0] walk_lo_offset_o,
    output logic        [      Pairs-1:0][     PhiW-1:0] walk_hi_offset_o
);

  // latencies and credits as in wac_seed_read
  localparam int unsigned RangeArrive = QuadLatency + 1 + RangeLatency;
  localparam int unsigned ItemArrive = RangeArrive + QuadLatency + 2;
  localparam int unsigned AnchorCredits = RangeArrive + 1;
  localparam int unsigned ItemCredits = ItemArrive - RangeArrive + 1;
  localparam int unsigned CreditW = $clog2(AnchorCredits + ItemCredits + 1);
  localparam int unsigned OffsetW = PhiW + 1;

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

  logic                                   walk_active_q;
  walk_point_t                            walk_point_q;
  hit_addr_t                              walk_position_q;
  hit_addr_t                              walk_end_q;  // one past the last position
  bounds_t                                walk_bounds_q;
  logic                                   walk_bank_q;
  buf_t                                   walk_buffer_q;
  logic        [  Pairs-1:0]              walk_enable_q;
  logic        [CreditW-1:0]              anchor_credit_q;  // anchors issued and not yet taken

  bounds_t                                start_bounds;
  logic                                   start_work;
  logic        [  Pairs-1:0]              start_enable;
  hit_addr_t                              start_end;
  logic                                   walk_now;
  logic                                   walk_issue;
  walk_point_t                            walk_point;
  hit_addr_t                              walk_position;
  hit_addr_t                              walk_end;
  bounds_t                                walk_bounds;
  logic                                   walk_bank;
  buf_t                                   walk_buffer;
  logic        [  Pairs-1:0]              walk_enable;
  logic        [  Pairs-1:0][OffsetW-1:0] walk_lo_offset;
  logic        [  Pairs-1:0][   PhiW-1:0] walk_hi_offset;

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

  assign walk_issue_o     = walk_issue;
  assign walk_bank_o      = walk_bank;
  assign walk_buffer_o    = walk_buffer;
  assign walk_addr_o      = walk_point.addr;
  assign walk_side_o      = walk_point.side;
  assign walk_position_o  = walk_position;
  assign walk_final_o     = (walk_position + hit_addr_t'(1)) == walk_end;
  assign walk_enable_o    = walk_enable;
  assign walk_lo_offset_o = walk_lo_offset;
  assign walk_hi_offset_o = walk_hi_offset;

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
                         - CreditW'(anchor_take_i && !take_ignored_i);
      end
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

  `WAC_ASSERT(anchor_credit_bound, anchor_credit_q <= CreditW'(AnchorCredits))
  `WAC_ASSERT(start_buffer_legal, start_i.valid |-> start_i.desc.buffer < buf_t'(NumBufs))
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
              walk_issue && walk_final_o |-> walk_point.addr == last_anchor(walk_bounds))
  `WAC_ASSERT_KNOWN(anchor_req_known, anchor_req_o.valid)

endmodule
