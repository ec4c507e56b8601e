// Class counts, top-N choice and readout order of the selector.
`include "wac_formal.svh"

module wac_select_props
  import wac_pkg::*;
#(
    parameter int unsigned NumTracks = MaxTracks,
    parameter int unsigned Keep      = 8
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           in_valid_i,
    input fit_out_t                       in_i,
    input params_t      [NumBanksCfg-1:0] params_i,
    input logic                           track_valid_o,
    input track_t                         track_o,
    input logic                           track_ready_i,
    input sel_summary_t                   summary_o,
    input logic                           beat_valid_q,
    input logic                           table_end_q
);

  localparam int unsigned NumLevels = 4;
  localparam int unsigned ClassW = $clog2(NumClasses);
  localparam int unsigned CountW = 6;

  typedef logic [FitW-1:0] key_t;  // |rho|, lower is higher pT
  typedef logic [ClassW-1:0] class_t;
  typedef logic [CountW-1:0] count_t;

  // fields that leave the selector as they came, rho included
  typedef struct packed {
    fit_t                 rho;
    fit_t                 phi0;
    fit_t                 cot;
    fit_t                 z0;
    logic [15:0]          chi2;
    logic [NumLayers-1:0] mask;
    grid_t                rphi_lane;
    grid_t                rz_lane;
  } payload_t;

  function automatic key_t magnitude(fit_t rho);
    return rho[FitW-1] ? key_t'(-rho) : key_t'(rho);
  endfunction

  function automatic payload_t payload(track_beat_t beat);
    return
    '{
        rho: beat.rho,
        phi0: beat.phi0,
        cot: beat.cot,
        z0: beat.z0,
        chi2: beat.chi2,
        mask: beat.mask,
        rphi_lane: beat.rphi_lane,
        rz_lane: beat.rz_lane
    }
    ;
  endfunction

  // Classes go out from level 3 down to level 0, side 0 before side 1.
  function automatic class_t position(class_t cls);
    return class_t'(2 * (NumLevels - 1 - int'(cls[1:0])) + int'(cls[ClassW-1]));
  endfunction

  `WAC_FORMAL_RESET

  // ==========================================================================
  // CLASS OF AN INPUT TRACK
  // ==========================================================================
  logic   in_track;
  logic   in_classed;
  key_t   in_key;
  class_t in_class;

  always_comb begin
    logic side;
    logic below;
    side     = !in_i.beat.rho[FitW-1];
    in_key   = magnitude(in_i.beat.rho);
    below    = 1'b1;
    in_class = '0;
    for (int level = 0; level < NumLevels; level++) begin
      if (in_key <= params_i[in_i.bank].pt_limit[side][level]) begin
        below    = 1'b0;
        in_class = class_t'(NumLevels * int'(side) + level);
      end
    end
    in_track   = in_valid_i && !in_i.empty;
    in_classed = in_track && !below;
  end

  // ==========================================================================
  // INPUT EVENTS
  // ==========================================================================
  logic   in_open_q;  // the arriving event has had a beat and not its last
  logic   seq_seen_q;
  seq_t   seq_q;
  count_t arriving_q;  // classed tracks of the arriving event
  logic   event_start;

  assign event_start = in_valid_i && !in_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_open_q  <= 1'b0;
      seq_seen_q <= 1'b0;
      seq_q      <= '0;
      arriving_q <= '0;
    end else if (in_valid_i) begin
      in_open_q  <= !in_i.last;
      seq_seen_q <= 1'b1;
      seq_q      <= in_i.seq;
      if (in_i.last) begin
        arriving_q <= '0;
      end else begin
        arriving_q <= (event_start ? '0 : arriving_q) + count_t'(in_classed);
      end
    end
  end

  // ==========================================================================
  // FOLLOWED EVENT AND CHOSEN TRACK
  // ==========================================================================
  // One event at a time is followed from its first beat to its summary. One
  // track of it is chosen by its class and |rho|, and ahead_q counts the
  // tracks of that class that rank before it: a lower |rho|, or the same
  // |rho| and an earlier fit order. The solver picks the event, the class,
  // the |rho| and which of the tracks with that |rho| is chosen. Simulation
  // follows the next event whenever none is followed and chooses its first
  // track.
  logic   arm_event;
  logic   arm_track;
  class_t start_class;
  key_t   start_key;

`ifdef FORMAL
  (* anyseq *)logic   formal_arm_event;
  (* anyseq *)logic   formal_arm_track;
  (* anyseq *)class_t formal_class;
  (* anyseq *)key_t   formal_key;
  assign arm_event   = formal_arm_event;
  assign arm_track   = formal_arm_track;
  assign start_class = formal_class;
  assign start_key   = formal_key;
`else
  assign arm_event   = 1'b1;
  assign arm_track   = 1'b1;
  assign start_class = in_class;
  assign start_key   = in_key;
`endif

  logic                      following_q;
  logic                      feeding_q;  // the followed event is still arriving
  seq_t                      followed_seq_q;
  class_t                    target_class_q;
  key_t                      target_key_q;
  logic                      chosen_q;
  payload_t                  chosen_payload_q;
  count_t                    ahead_q;
  count_t   [NumClasses-1:0] entered_q;

  logic                      follow;
  logic                      fed;
  class_t                    target_class;
  key_t                      target_key;
  logic                      target_track;
  logic                      choose;
  logic                      ranks_ahead;

  assign follow = event_start && !following_q && arm_event;
  assign fed = in_classed && (follow || feeding_q);
  assign target_class = follow ? start_class : target_class_q;
  assign target_key = follow ? start_key : target_key_q;
  assign target_track = fed && in_class == target_class;
  assign choose = target_track && !chosen_q && in_key == target_key && arm_track;
  assign ranks_ahead = target_track && !choose
                     && (in_key < target_key || (in_key == target_key && !chosen_q));

  // ==========================================================================
  // FOLLOWED READOUT
  // ==========================================================================
  logic                    out_followed;
  logic                    summary_followed;
  class_t                  out_class;
  class_t                  out_position;
  key_t                    out_key;
  logic                    out_chosen;
  logic                    out_seen_q;
  class_t                  last_position_q;
  key_t                    last_key_q;
  logic                    chosen_out_q;
  count_t [NumClasses-1:0] reported_q;

  assign out_class = track_o.beat.cls;
  assign out_position = position(out_class);
  assign out_key = magnitude(track_o.beat.rho);
  assign out_followed = track_valid_o && following_q && track_o.seq == followed_seq_q;
  assign summary_followed = summary_o.valid && following_q && summary_o.seq == followed_seq_q;
  assign out_chosen = out_followed && chosen_q && payload(track_o.beat) == chosen_payload_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      following_q  <= 1'b0;
      feeding_q    <= 1'b0;
      chosen_q     <= 1'b0;
      ahead_q      <= '0;
      entered_q    <= '0;
      out_seen_q   <= 1'b0;
      chosen_out_q <= 1'b0;
      reported_q   <= '0;
    end else if (summary_followed) begin
      following_q  <= 1'b0;
      chosen_q     <= 1'b0;
      ahead_q      <= '0;
      entered_q    <= '0;
      out_seen_q   <= 1'b0;
      chosen_out_q <= 1'b0;
      reported_q   <= '0;
    end else begin
      if (follow) begin
        following_q <= 1'b1;
      end
      if (follow || feeding_q) begin
        feeding_q <= !(in_valid_i && in_i.last);
      end
      if (fed) begin
        entered_q[in_class] <= entered_q[in_class] + 1'b1;
      end
      if (choose) begin
        chosen_q <= 1'b1;
      end
      if (ranks_ahead) begin
        ahead_q <= ahead_q + 1'b1;
      end
      if (out_followed) begin
        out_seen_q            <= 1'b1;
        reported_q[out_class] <= reported_q[out_class] + 1'b1;
      end
      if (out_chosen) begin
        chosen_out_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (follow) begin
      followed_seq_q <= in_i.seq;
      target_class_q <= start_class;
      target_key_q   <= start_key;
    end
    if (choose) begin
      chosen_payload_q <= payload(in_i.beat);
    end
    if (out_followed) begin
      last_position_q <= out_position;
      last_key_q      <= out_key;
    end
  end

  // ==========================================================================
  // ENVIRONMENT
  // ==========================================================================
  // The fitter numbers events in order, ends each with a last beat, sends
  // at most NumTracks classed tracks per event, and holds the next event
  // while the rank table still waits for readout. The selector has no
  // back-pressure.
  // verilog_format: off
  `WAC_REQUIRE(SelEmptyIsLast, in_valid_i && in_i.empty -> in_i.last)
  `WAC_REQUIRE(SelOneSeq, in_valid_i && in_open_q -> in_i.seq == seq_q)
  `WAC_REQUIRE(SelNextSeq, event_start && seq_seen_q -> in_i.seq == seq_q + 1'b1)
  `WAC_REQUIRE(SelTrackRoom, in_track -> (event_start ? '0 : arriving_q) < count_t'(NumTracks))
  `WAC_REQUIRE(SelNoBeatWhileHeld, !(beat_valid_q && table_end_q))
  `WAC_REQUIRE(SelReady, track_ready_i)
  // verilog_format: on

  // The chosen track carries a one in phi0 and every other track a zero, so
  // it can be told apart at the output. The selector never reads phi0. The
  // other payload fields are held at zero, and |rho| and the limits are kept
  // below 8 with the limits fixed, so that the solver works on a few bits of
  // each word.
`ifdef FORMAL
  `WAC_REQUIRE(SelMarker, in_track -> in_i.beat.phi0 == fit_t'(choose))
  `WAC_REQUIRE(SelSmallRho, in_track -> in_i.beat.rho >= -fit_t'(7) && in_i.beat.rho <= fit_t'(7))
  `WAC_REQUIRE(
      SelQuietPayload,
      in_track -> {in_i.beat.cot, in_i.beat.z0, in_i.beat.chi2, in_i.beat.mask, in_i.beat.rphi_lane, in_i.beat.rz_lane} == '0)
  `WAC_REQUIRE(SelFixedLimits, $past(rst_ni) -> params_i == $past(params_i))

  for (genvar bank = 0; bank < NumBanksCfg; bank++) begin : gen_bank
    for (genvar side = 0; side < 2; side++) begin : gen_side
      for (genvar level = 0; level < NumLevels; level++) begin : gen_level
        `WAC_REQUIRE(SelSmallLimit, params_i[bank].pt_limit[side][level] < 18'd8)
      end
    end
  end
`endif

  // ==========================================================================
  // PROPERTIES
  // ==========================================================================
  // verilog_format: off
  `WAC_PROVE(SelAtMostKeep, out_followed -> reported_q[out_class] < count_t'(Keep))
  `WAC_PROVE(SelClassOrder, out_followed && out_seen_q -> out_position >= last_position_q)
  `WAC_PROVE(SelPtOrder,
             out_followed && out_seen_q && out_position == last_position_q -> out_key >= last_key_q)
  `WAC_PROVE(SelChosenAtRank,
             out_chosen -> !chosen_out_q && out_class == target_class_q && ahead_q < count_t'(Keep)
                           && reported_q[target_class_q] == ahead_q)
  `WAC_PROVE(SelChosenReported,
             summary_followed && chosen_q && ahead_q < count_t'(Keep) -> chosen_out_q)
  `WAC_PROVE(SelCountsEntered, summary_followed -> summary_o.class_count == entered_q)

  for (genvar c = 0; c < NumClasses; c++) begin : gen_class
    `WAC_PROVE(SelReportedCount,
               summary_followed
                 -> reported_q[c] == (entered_q[c] < count_t'(Keep) ? entered_q[c] : count_t'(Keep)))
  end

  // The bounded proof must reach the summary of a followed event that held
  // NumTracks tracks and had its chosen track dropped.
  SelReachFull :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  summary_followed && chosen_q && !chosen_out_q
                  && int'(entered_q[0]) + int'(entered_q[1]) + int'(entered_q[2]) + int'(entered_q[3])
                     + int'(entered_q[4]) + int'(entered_q[5]) + int'(entered_q[6])
                     + int'(entered_q[7]) == NumTracks);
  // verilog_format: on

endmodule

`ifndef WAC_GATE
bind wac_select wac_select_props #(
    .NumTracks(NumTracks),
    .Keep     (Keep)
) u_select_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .in_valid_i   (in_valid_i),
    .in_i         (in_i),
    .params_i     (params_i),
    .track_valid_o(track_valid_o),
    .track_o      (track_o),
    .track_ready_i(track_ready_i),
    .summary_o    (summary_o),
    .beat_valid_q (beat_valid_q),
    .table_end_q  (table_end_q)
);
`endif
