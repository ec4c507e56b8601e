// Links that open events in one cycle and the shares those events lose at once.
module wac_ingest_opener
  import wac_pkg::*;
#(
    localparam int unsigned NumSlots = 2,
    localparam int unsigned NumOpens = 3
) (
    input logic clk_i,
    // The disable iff of the assertion macros counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // per link, after the slots open at cycle start
    input logic [NumLinks-1:0]               enabled_i,      // masked links take no part
    input logic [NumLinks-1:0]               last_link_i,    // highest enabled link
    input tag_t [NumLinks-1:0]               tag_i,
    input logic [NumLinks-1:0]               last_i,
    input logic [NumLinks-1:0][NumLinks-1:0] same_tag_i,
    input logic [NumLinks-1:0][NumOpens-1:0] cand_i,         // opens after n openings below
    input logic [NumLinks-1:0][NumSlots-1:0] free_i,
    input logic [NumLinks-1:0][NumLinks-1:0] free_second_i,  // other slot, after opener i
    input logic                              idle_i,         // no slot open at cycle start

    // events opened
    output logic                first_found_o,
    output logic                first_slot_o,
    output tag_t                first_tag_o,
    output logic [NumLinks-1:0] after_first_o,
    output logic [NumLinks-1:0] in_first_o,
    output logic [NumLinks-1:0] forced_first_o,
    output logic                first_closes_o,
    output logic                second_found_o,
    output tag_t                second_tag_o,
    output logic [NumLinks-1:0] after_second_o,
    output logic [NumLinks-1:0] in_second_o,
    output logic [NumLinks-1:0] forced_second_o,
    output logic                reopen_o
);

  function automatic logic [NumLinks-1:0] below(int unsigned link);
    return NumLinks'((1 << link) - 1);
  endfunction

  // ==========================================================================
  // FIRST OPENING
  // ==========================================================================
  logic [NumLinks-1:0] openable;
  logic [NumLinks-1:0] first_hot;

  always_comb begin
    for (int k = 0; k < NumLinks; k++) begin
      openable[k] = cand_i[k][0] && |free_i[k];
    end
    first_hot     = openable & ~(openable - 1'b1);
    first_found_o = |openable;
  end

  // ==========================================================================
  // SECOND OPENING
  // ==========================================================================
  // Worked out for every possible first opener in parallel and selected once
  // the first is known, to keep the two searches off one serial path.
  logic [NumLinks-1:0][NumLinks-1:0] second_open_br;
  logic [NumLinks-1:0][NumLinks-1:0] second_hot_br;

  always_comb begin
    for (int i = 0; i < NumLinks; i++) begin
      for (int k = 0; k < NumLinks; k++) begin
        second_open_br[i][k] = (k > i) && cand_i[k][1] && !same_tag_i[i][k] && free_second_i[i][k];
      end
      second_hot_br[i] = second_open_br[i] & ~(second_open_br[i] - 1'b1);
    end
  end

  logic [NumLinks-1:0] second_hot;
  logic [NumLinks-1:0] same_as_first;
  logic [NumLinks-1:0] same_as_second;

  always_comb begin
    second_hot   = '0;
    first_slot_o = 1'b0;
    first_tag_o  = '0;
    for (int i = 0; i < NumLinks; i++) begin
      second_hot |= {NumLinks{first_hot[i]}} & second_hot_br[i];
      first_slot_o |= first_hot[i] && !free_i[i][0];
      first_tag_o |= {TagW{first_hot[i]}} & tag_i[i];
    end
    second_found_o = |second_hot;

    same_as_first  = '0;
    same_as_second = '0;
    second_tag_o   = '0;
    for (int j = 0; j < NumLinks; j++) begin
      same_as_first |= {NumLinks{first_hot[j]}} & same_tag_i[j];
      same_as_second |= {NumLinks{second_hot[j]}} & same_tag_i[j];
      second_tag_o |= {TagW{second_hot[j]}} & tag_i[j];
    end

    for (int k = 0; k < NumLinks; k++) begin
      after_first_o[k] = |(first_hot & below(k));
      after_second_o[k] = |(second_hot & below(k));
      in_first_o[k] = first_hot[k] || (after_first_o[k] && same_as_first[k]);
      in_second_o[k] = second_hot[k] || (after_second_o[k] && same_as_second[k]);
    end
  end

  // ==========================================================================
  // FORCED ENDS IN NEW EVENTS
  // ==========================================================================
  // A share of an event opened in this cycle is unfinished on every higher
  // link, so a word of a newer tag ends it. A word of a framed or in-flight
  // tag is late and ends nothing, and a tag that the openings below pushed
  // out of the history counts as new. Worked out for every opener and
  // selected, as in the second search.
  logic [NumLinks-1:0][NumLinks-1:0] forced_br;
  logic [NumLinks-1:0][NumLinks-1:0] forced_second_br;

  always_comb begin
    for (int i = 0; i < NumLinks; i++) begin
      for (int k = 0; k < NumLinks; k++) begin
        forced_br[i][k] = (k > i) && !same_tag_i[i][k] &&
            (cand_i[k][1] || (cand_i[k][2] && |(second_hot_br[i] & below(k))));
        forced_second_br[i][k] = (k > i) && !same_tag_i[i][k] && cand_i[k][2];
      end
    end
    forced_first_o  = '0;
    forced_second_o = '0;
    for (int i = 0; i < NumLinks; i++) begin
      forced_first_o |= {NumLinks{first_hot[i]}} & forced_br[i];
      forced_second_o |= {NumLinks{second_hot[i]}} & forced_second_br[i];
    end
    forced_second_o &= ~same_as_first;
  end

  // ==========================================================================
  // REOPENED SLOT
  // ==========================================================================
  // An event opened by link 0 can lose its last share to the forced end of
  // the highest enabled link, which then opens a new event in the freed slot.
  // Link 0 opens without the first search, so this is worked out from its
  // branch, for every link that can be the highest. The event may close in
  // its first cycle only when no older event is open. A masked link's share
  // counts as ended.
  logic [NumLinks-1:0] zero_end;  // ends of an event opened by link 0
  logic [NumLinks-1:0] zero_second;  // joins the second event after link 0 opened
  logic [NumLinks-1:0] reopen_at;
  logic [         1:0] opened_below;  // events opened below the highest link

  always_comb begin
    zero_end[0] = last_i[0];
    for (int k = 1; k < NumLinks; k++) begin
      zero_end[k] = forced_br[0][k] || (same_tag_i[0][k] && last_i[k]) || !enabled_i[k];
    end
    first_closes_o = openable[0] && &zero_end && idle_i;

    zero_second = '0;
    for (int j = 0; j < NumLinks; j++) begin
      zero_second |= {NumLinks{second_hot_br[0][j]}} & same_tag_i[j];
    end

    // barrel link 7 is never masked, so the highest link is 7 or above
    opened_below = (|second_hot_br[0]) ? 2 : 1;
    reopen_at    = '0;
    for (int k = NumBarrelLinks - 1; k < NumLinks; k++) begin
      reopen_at[k] = &(zero_end | ~below(k)) && !same_tag_i[0][k] && !zero_second[k] &&
          cand_i[k][opened_below] && !second_hot_br[0][k];
    end
    reopen_o = openable[0] && idle_i && |(reopen_at & last_link_i);
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  `include "wac_assert.svh"

  `WAC_ASSERT(OneFirst, $onehot0(first_hot))
  `WAC_ASSERT(OneSecond, $onehot0(second_hot))
  `WAC_ASSERT_NEVER(SecondWithoutFirst, second_found_o && !first_found_o)
  `WAC_ASSERT_NEVER(SecondBelowFirst, |(second_hot & (first_hot - 1'b1)))
  `WAC_ASSERT_NEVER(ReopenWithoutLinkZero, reopen_o && !first_hot[0])
  `WAC_ASSERT_NEVER(ReopenWithoutClose, reopen_o && !first_closes_o)
  `WAC_ASSERT_NEVER(ForcedAndJoined, |(forced_first_o & in_first_o))
  `WAC_ASSERT(OneLastLink, $onehot(last_link_i))
  `WAC_ASSERT_NEVER(LastLinkMasked, |(last_link_i & ~enabled_i))
  `WAC_ASSERT_NEVER(MaskedOpens, |((first_hot | second_hot) & ~enabled_i))
  `WAC_COVER(SecondOpened, second_found_o)
  `WAC_COVER(Reopened, reopen_o)

endmodule
