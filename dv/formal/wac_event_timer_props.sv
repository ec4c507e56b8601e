// Start, spacing and strobe timing properties of the event timer.
`include "wac_formal.svh"

module wac_event_timer_props
  import wac_pkg::*;
#(
    parameter int unsigned EntryW = $clog2(MaxInFlight)
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input time_t                              time_i,
    input logic                               alloc_i,
    input logic                               early_o,
    input logic                               overrun_o,
    input time_t                              start,
    input logic                               prev_valid_q,
    input time_t                              prev_s_q,
    input logic        [     EntryW-1:0]      prev_entry_q,
    input logic        [MaxInFlight-1:0]      entry_valid,
    input time_t       [MaxInFlight-1:0]      entry_t0,
    input time_t       [MaxInFlight-1:0]      entry_s,
    input time_t       [MaxInFlight-1:0][3:0] entry_at,      // index, seed, fit, release
    input evt_strobe_t                        seed_start_o,
    input evt_strobe_t                        fit_start_o,
    input evt_strobe_t                        release_o
);

  // Offsets of the stored match times. A strobe is matched against the time
  // of the input register and shows one cycle later at the ports, when the
  // link pins carry cycle time_i + 1.
  localparam time_t IndexDelay = time_t'(IndexOffset - 2);
  localparam time_t SeedDelay = time_t'(SeedOffset - 2);
  localparam time_t FitDelay = time_t'(FitOffset - 2);
  localparam time_t ReleaseDelay = time_t'(Latency - ReleaseLead - 2);
  localparam int unsigned AtIndex = 0;
  localparam int unsigned AtSeed = 1;
  localparam int unsigned AtFit = 2;
  localparam int unsigned AtRelease = 3;

  `WAC_FORMAL_RESET

  time_t now;

  assign now = time_i + 1'b1;

  // ==========================================================================
  // ENVIRONMENT
  // ==========================================================================
  `WAC_REQUIRE(TimeSteps, $past(rst_ni) -> time_i == $past(time_i) + 1'b1)
  `WAC_REQUIRE(AllocOnVerdict, alloc_i -> !early_o && !overrun_o)

  // ==========================================================================
  // ACCEPTED EVENTS
  // ==========================================================================
  // verilog_format: off
  `WAC_PROVE(StartWithinJitter, alloc_i -> start - time_i <= time_t'(StartJitter))
  `WAC_PROVE(StartAfterPrevious,
             alloc_i && prev_valid_q -> $signed(start - prev_s_q) >= $signed(time_t'(EventPeriod)))
  `WAC_PROVE(PrevIsNewest,
             prev_valid_q -> prev_entry_q < EntryW'(MaxInFlight) && entry_valid[prev_entry_q]
                             && entry_s[prev_entry_q] == prev_s_q)
  `WAC_PROVE(NoEntryWithoutPrev, !prev_valid_q -> entry_valid == '0)

  for (genvar e = 0; e < MaxInFlight; e++) begin : gen_entry
    `WAC_PROVE(EntryJitter, entry_valid[e] -> entry_s[e] - entry_t0[e] <= time_t'(StartJitter))
    `WAC_PROVE(EntryTimes,
               entry_valid[e] -> entry_at[e][AtIndex] == entry_s[e] + IndexDelay
                                 && entry_at[e][AtSeed] == entry_s[e] + SeedDelay
                                 && entry_at[e][AtFit] == entry_s[e] + FitDelay
                                 && entry_at[e][AtRelease] == entry_t0[e] + ReleaseDelay)
    `WAC_PROVE(EntryRetiresInTime, entry_valid[e] -> entry_at[e][AtRelease] - time_i < ReleaseDelay)
    `WAC_PROVE(EntryHeldToRelease,
               $past(rst_ni) && $past(entry_valid[e]) && $past(entry_at[e][AtRelease] != time_i)
                 -> entry_valid[e])
    `WAC_PROVE(EntryBehindPrev,
               entry_valid[e] && prev_entry_q != EntryW'(e)
                 -> $signed(prev_s_q - entry_s[e]) >= $signed(time_t'(EventPeriod)))

    for (genvar f = e + 1; f < MaxInFlight; f++) begin : gen_pair
      `WAC_PROVE(StartsApart,
                 entry_valid[e] && entry_valid[f]
                   -> $signed(entry_s[e] - entry_s[f]) >= $signed(time_t'(EventPeriod))
                      || $signed(entry_s[f] - entry_s[e]) >= $signed(time_t'(EventPeriod)))
    end
  end

  // ==========================================================================
  // STROBES
  // ==========================================================================
  `WAC_PROVE(SeedAtOffset, seed_start_o.valid -> now == seed_start_o.desc.s + time_t'(SeedOffset))
  `WAC_PROVE(FitAtOffset, fit_start_o.valid -> now == fit_start_o.desc.s + time_t'(FitOffset))
  `WAC_PROVE(ReleaseAtOffset,
             release_o.valid -> now == release_o.desc.t0 + time_t'(Latency - ReleaseLead))
  // verilog_format: on

endmodule

`ifndef WAC_GATE
bind wac_event_timer wac_event_timer_props u_event_timer_props (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .time_i(time_i),
    .alloc_i(alloc_i),
    .early_o(early_o),
    .overrun_o(overrun_o),
    .start(start),
    .prev_valid_q(prev_valid_q),
    .prev_s_q(prev_s_q),
    .prev_entry_q(prev_entry_q),
    .entry_valid(entry_valid_o),
    .entry_t0({
      entry_q[6].desc.t0,
      entry_q[5].desc.t0,
      entry_q[4].desc.t0,
      entry_q[3].desc.t0,
      entry_q[2].desc.t0,
      entry_q[1].desc.t0,
      entry_q[0].desc.t0
    }),
    .entry_s({
      entry_q[6].desc.s,
      entry_q[5].desc.s,
      entry_q[4].desc.s,
      entry_q[3].desc.s,
      entry_q[2].desc.s,
      entry_q[1].desc.s,
      entry_q[0].desc.s
    }),
    .entry_at({
      entry_q[6].release_at,
      entry_q[6].fit_at,
      entry_q[6].seed_at,
      entry_q[6].index_at,
      entry_q[5].release_at,
      entry_q[5].fit_at,
      entry_q[5].seed_at,
      entry_q[5].index_at,
      entry_q[4].release_at,
      entry_q[4].fit_at,
      entry_q[4].seed_at,
      entry_q[4].index_at,
      entry_q[3].release_at,
      entry_q[3].fit_at,
      entry_q[3].seed_at,
      entry_q[3].index_at,
      entry_q[2].release_at,
      entry_q[2].fit_at,
      entry_q[2].seed_at,
      entry_q[2].index_at,
      entry_q[1].release_at,
      entry_q[1].fit_at,
      entry_q[1].seed_at,
      entry_q[1].index_at,
      entry_q[0].release_at,
      entry_q[0].fit_at,
      entry_q[0].seed_at,
      entry_q[0].index_at
    }),
    .seed_start_o(seed_start_o),
    .fit_start_o(fit_start_o),
    .release_o(release_o)
);
`endif
