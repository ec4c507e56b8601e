// Order, count and progress properties of the candidate FIFO.
`include "wac_formal.svh"

module wac_cand_fifo_props
  import wac_pkg::*;
#(
    parameter int unsigned Depth = 128
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic  [                1:0] push_i,
    input cand_t [                1:0] data_i,
    input logic                        valid_o,
    input cand_t                       data_o,
    input logic                        ready_i,
    input logic  [$clog2(Depth+1)-1:0] count_q,
    input logic  [                1:0] out_count_q,
    input logic                        in_flight_q
);

  localparam int unsigned HeldW = $clog2(Depth + 1) + 1;

  typedef logic [HeldW-1:0] held_t;

  `WAC_FORMAL_RESET

  logic  [1:0] push_count;
  logic        pop;
  held_t       held_q;  // pushed and not yet popped
  logic        tracking_q;
  held_t       ahead_q;  // entries to leave before the tracked one
  cand_t       tracked_q;
  logic        lane;
  logic        track_start;
  held_t       track_ahead;
  logic        tracked_pop;
  logic        arm;
  logic        pick;
  logic  [3:0] pushes_q;  // saturating, for the reach cover
  logic  [3:0] start_pushes_q;  // pushes before the tracked one
  held_t       start_ahead_q;

  // ==========================================================================
  // TRACKED ENTRY CHOICE
  // ==========================================================================
  // The solver picks the tracked candidate. Simulation tracks the next push
  // after the previous tracked one has left and takes the lane of a double
  // push from the low bit of the count.
`ifdef FORMAL
  (* anyseq *)logic formal_arm;
  (* anyseq *)logic formal_pick;
  assign arm  = formal_arm;
  assign pick = formal_pick;
`else
  assign arm  = 1'b1;
  assign pick = held_q[0];
`endif

  // ==========================================================================
  // SCOREBOARD
  // ==========================================================================
  assign push_count  = 2'(push_i[0]) + 2'(push_i[1]);
  assign pop         = valid_o && ready_i;
  assign lane        = (push_i == 2'b11) ? pick : push_i[1];
  assign track_start = !tracking_q && arm && (push_i != 2'b00);
  assign track_ahead = held_q - held_t'(pop) + held_t'(lane && push_i[0]);
  assign tracked_pop = tracking_q && pop && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q     <= '0;
      tracking_q <= 1'b0;
      ahead_q    <= '0;
    end else begin
      held_q <= held_q + held_t'(push_count) - held_t'(pop);
      if (track_start) begin
        tracking_q <= 1'b1;
        ahead_q    <= track_ahead;
      end else if (tracked_pop) begin
        tracking_q <= 1'b0;
      end else if (tracking_q && pop) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (track_start) begin
      tracked_q      <= data_i[lane];
      start_ahead_q  <= track_ahead;
      start_pushes_q <= pushes_q + 4'(lane && push_i[0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushes_q <= '0;
    end else if (pushes_q < 4'd14) begin
      pushes_q <= pushes_q + 4'(push_count);
    end
  end

  // ==========================================================================
  // ENVIRONMENT
  // ==========================================================================
  // The FIFO has no full output. Upstream never holds more than Depth
  // candidates in it, counting the output buffer.
  `WAC_REQUIRE(
      FifoRoom,
      (HeldW + 1)'(held_q) + (HeldW + 1)'(push_count) <= (HeldW + 1)'(Depth) + (HeldW + 1)'(pop))

  // The solver sees a one in bit 0 of the tracked push and zeros elsewhere,
  // which keeps the RAM words easy to solve. A lost, repeated or reordered
  // entry still shows at the tracked position, whichever entry is tracked.
`ifdef FORMAL
  for (genvar k = 0; k < 2; k++) begin : gen_marker
    `WAC_REQUIRE(FifoMarker, data_i[k] == cand_t'(track_start && lane == k[0]))
  end
`endif

  // ==========================================================================
  // PROPERTIES
  // ==========================================================================
  // verilog_format: off
  `WAC_PROVE(FifoHeldCount, held_t'(count_q) + held_t'(out_count_q) + held_t'(in_flight_q) == held_q)
  `WAC_PROVE(FifoNoOverflow, HeldW'(count_q) <= HeldW'(Depth))
  `WAC_PROVE(FifoValidHeld, valid_o -> held_q != '0)
  `WAC_PROVE(FifoInOrder, tracked_pop -> data_o == tracked_q)
  `WAC_PROVE(FifoOutputWithinTwo,
             $past(rst_ni) && $past(rst_ni, 2) && $past(held_q != '0 && !valid_o, 2) && $past(!valid_o)
               -> valid_o)

  // The bounded order proof must reach a tracked entry that follows four
  // pushes, a wrap of the write pointer at Depth 4, with three entries still
  // ahead of it.
  FifoReachDeep :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  tracked_pop && start_ahead_q == HeldW'(3) && start_pushes_q >= 4'd4);
  // verilog_format: on

endmodule

`ifndef WAC_GATE
bind wac_cand_fifo wac_cand_fifo_props #(
    .Depth(Depth)
) u_cand_fifo_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (push_i),
    .data_i     (data_i),
    .valid_o    (valid_o),
    .data_o     (data_o),
    .ready_i    (ready_i),
    .count_q    (count_q),
    .out_count_q(out_count_q),
    .in_flight_q(in_flight_q)
);
`endif
