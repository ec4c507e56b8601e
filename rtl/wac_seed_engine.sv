// One seeding engine: anchor walk, range and chunk reads, seed tests.

module wac_seed_engine
  import wac_pkg::*;
#(
    parameter int unsigned Pairs       = 2,  // seed pairs walked together
    parameter int unsigned FirstPair   = 0,
    parameter int unsigned AnchorLayer = 5
) (
    input  logic                                                          clk_i,
    // The sub-modules' assertions sample rst_ni as well, which Verilator
    // reports as a synchronous use of an asynchronous reset.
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

  // Cycles from the start strobe to the first range answer and to the first
  // item in the item FIFO.
  localparam int unsigned RangeArrive = QuadLatency + 1 + RangeLatency;
  localparam int unsigned ItemArrive = RangeArrive + QuadLatency + 2;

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
  logic                            anchor_take;
  logic                            walk_issue;
  logic                            walk_bank;
  buf_t                            walk_buffer;
  hit_addr_t                       walk_addr;
  src_e                            walk_side;
  hit_addr_t                       walk_position;
  logic                            walk_final;
  logic      [Pairs-1:0]           walk_enable;
  logic      [Pairs-1:0][  PhiW:0] walk_lo_offset;
  logic      [Pairs-1:0][PhiW-1:0] walk_hi_offset;

  wac_seed_walk #(
      .Pairs      (Pairs),
      .FirstPair  (FirstPair),
      .AnchorLayer(AnchorLayer)
  ) u_walk (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (start_i),
      .params_i        (params_i),
      .run_i           (run_i),
      .take_ignored_i  (take_ignored),
      .anchor_take_i   (anchor_take),
      .anchor_req_o    (anchor_req_o),
      .walk_issue_o    (walk_issue),
      .walk_bank_o     (walk_bank),
      .walk_buffer_o   (walk_buffer),
      .walk_addr_o     (walk_addr),
      .walk_side_o     (walk_side),
      .walk_position_o (walk_position),
      .walk_final_o    (walk_final),
      .walk_enable_o   (walk_enable),
      .walk_lo_offset_o(walk_lo_offset),
      .walk_hi_offset_o(walk_hi_offset)
  );

  // ==========================================================================
  // RANGE AND CHUNK READS
  // ==========================================================================
  logic                  item_issue;
  logic                  issue_bank;
  buf_t                  issue_buffer;
  hit_t                  issue_anchor;
  hit_addr_t             issue_anchor_addr;
  src_e                  issue_side;
  hit_addr_t             issue_position;
  logic                  issue_anchor_done;
  logic                  issue_engine_done;
  logic      [Pairs-1:0] issue_chunk_valid;
  hit_addr_t [Pairs-1:0] issue_chunk_addr;
  hit_addr_t [Pairs-1:0] issue_stop;

  wac_seed_read #(
      .Pairs(Pairs)
  ) u_read (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .anchor_flush_i     (anchor_flush),
      .pop_ignored_i      (pop_ignored),
      .walk_issue_i       (walk_issue),
      .walk_bank_i        (walk_bank),
      .walk_buffer_i      (walk_buffer),
      .walk_addr_i        (walk_addr),
      .walk_side_i        (walk_side),
      .walk_position_i    (walk_position),
      .walk_final_i       (walk_final),
      .walk_enable_i      (walk_enable),
      .walk_lo_offset_i   (walk_lo_offset),
      .walk_hi_offset_i   (walk_hi_offset),
      .anchor_take_o      (anchor_take),
      .anchor_rsp_i       (anchor_rsp_i),
      .range_req_o        (range_req_o),
      .range_rsp_i        (range_rsp_i),
      .chunk_req_o        (chunk_req_o),
      .item_issue_o       (item_issue),
      .issue_bank_o       (issue_bank),
      .issue_buffer_o     (issue_buffer),
      .issue_anchor_o     (issue_anchor),
      .issue_anchor_addr_o(issue_anchor_addr),
      .issue_side_o       (issue_side),
      .issue_position_o   (issue_position),
      .issue_anchor_done_o(issue_anchor_done),
      .issue_engine_done_o(issue_engine_done),
      .issue_chunk_valid_o(issue_chunk_valid),
      .issue_chunk_addr_o (issue_chunk_addr),
      .issue_stop_o       (issue_stop),
      .item_pop_i         (item_pop_i)
  );

  // ==========================================================================
  // SEED TESTS AND ITEM FIFO
  // ==========================================================================
  wac_seed_form #(
      .Pairs      (Pairs),
      .FirstPair  (FirstPair),
      .AnchorLayer(AnchorLayer)
  ) u_form (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .item_flush_i          (item_flush),
      .params_i              (params_i),
      .seedc_i               (seedc_i),
      .rz_i                  (rz_i),
      .run_i                 (run_i),
      .home_lead_i           (home_lead_i),
      .item_issue_i          (item_issue),
      .issue_bank_i          (issue_bank),
      .issue_buffer_i        (issue_buffer),
      .issue_anchor_i        (issue_anchor),
      .issue_anchor_addr_i   (issue_anchor_addr),
      .issue_side_i          (issue_side),
      .issue_position_i      (issue_position),
      .issue_anchor_done_i   (issue_anchor_done),
      .issue_engine_done_i   (issue_engine_done),
      .issue_chunk_valid_i   (issue_chunk_valid),
      .issue_chunk_addr_i    (issue_chunk_addr),
      .issue_stop_i          (issue_stop),
      .chunk_rsp_i           (chunk_rsp_i),
      .item_valid_o          (item_valid_o),
      .item_seed_o           (item_seed_o),
      .item_found_o          (item_found_o),
      .item_no_cot_o         (item_no_cot_o),
      .item_anchor_position_o(item_anchor_position_o),
      .item_anchor_done_o    (item_anchor_done_o),
      .item_engine_done_o    (item_engine_done_o),
      .item_pop_i            (item_pop_i)
  );

endmodule
