// Link arming after enable and the record of tags seen while arming.
module wac_ingest_arming
  import wac_pkg::*;
(
    input logic clk_i,
    // The disable iff of the assertion macros counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic       [NumLinks-1:0] valid_i,
    input  link_word_t [NumLinks-1:0] word_i,
    input  logic       [NumLinks-1:0] last_i,
    input  logic                      enable_i,
    input  logic       [NumLinks-1:0] enabled_i,      // links that take part, masked ones do not
    input  logic       [NumLinks-1:0] armed_event_i,  // last word in an event opened since arming
    output logic       [NumLinks-1:0] pass_o,         // word goes through every framing step
    output logic                      armed_o
);

  localparam int unsigned NumTags = 2 ** TagW;

  function automatic logic [NumLinks-1:0] below(int unsigned link);
    return NumLinks'((1 << link) - 1);
  endfunction

  // ==========================================================================
  // STATE
  // ==========================================================================
  logic [ NumTags-1:0] record_q;  // one bit per tag
  logic [ NumTags-1:0] record_d;
  logic [NumLinks-1:0] stale_q;  // record applies to the link's words
  logic [NumLinks-1:0] stale_d;
  logic [NumLinks-1:0] pending_q;
  logic [NumLinks-1:0] pending_d;
  logic                armed_q;
  logic                armed_d;

  // ==========================================================================
  // WORDS
  // ==========================================================================
  logic [NumLinks-1:0] tlast_seen;
  logic [NumLinks-1:0] armed_at;
  logic [NumLinks-1:0] recorded;
  logic [NumLinks-1:0] in_record;
  logic [NumLinks-1:0] stale;

  // The framer takes a word a cycle after the port, so its outcome ends the
  // record in time for the link's next word.
  assign stale = stale_q & ~armed_event_i;

  always_comb begin
    tlast_seen = valid_i & last_i;
    for (int k = 0; k < NumLinks; k++) begin
      armed_at[k]  = enable_i && (armed_q || &(pending_q | ~enabled_i | (tlast_seen & below(k))));
      recorded[k]  = valid_i[k] && enable_i && !armed_at[k];

      in_record[k] = record_q[word_i[k].tag];
      for (int j = 0; j < k; j++) begin
        in_record[k] |= recorded[j] && (word_i[j].tag == word_i[k].tag);
      end

      pass_o[k] = valid_i[k] && armed_at[k] && !(stale[k] && in_record[k]);
    end
  end

  // ==========================================================================
  // NEXT STATE
  // ==========================================================================
  assign pending_d = enable_i ? (pending_q | tlast_seen) : '0;
  assign armed_d   = enable_i && (armed_q || &(pending_d | ~enabled_i));

  always_comb begin
    record_d = record_q;
    for (int k = 0; k < NumLinks; k++) begin
      if (recorded[k]) begin
        record_d[word_i[k].tag] = 1'b1;
      end
    end
    if (!enable_i) begin
      record_d = '0;
    end
  end

  assign stale_d = enable_i ? stale : '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q  <= '0;
      stale_q   <= '1;
      pending_q <= '0;
      armed_q   <= 1'b0;
    end else begin
      record_q  <= record_d;
      stale_q   <= stale_d;
      pending_q <= pending_d;
      armed_q   <= armed_d;
    end
  end

  assign armed_o = armed_q;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  `include "wac_assert.svh"

  `WAC_ASSERT_NEVER(PassWhileDisabled, !enable_i && |pass_o)
  `WAC_ASSERT_NEVER(PassWithoutWord, |(pass_o & ~valid_i))
  `WAC_ASSERT_NEVER(PassRecordedTag, |(pass_o & in_record & stale))
  `WAC_ASSERT_NEVER(RecordWhileArmed, armed_q && |recorded)
  `WAC_ASSERT_NEVER(RecordDropsTag, enable_i && |(record_q & ~record_d))
  `WAC_ASSERT_NEVER(RecordWhileDisabled, !$past(enable_i) && |record_q)
  `WAC_ASSERT_NEVER(RecordEndsUnarmed, !armed_q && !(&stale_q))
  `WAC_ASSERT_NEVER(RecordEndsUnpassed, |(armed_event_i & ~$past(pass_o)))
  `WAC_ASSERT(ArmedUntilDisable, armed_q && enable_i |=> armed_q)
  `WAC_ASSERT(ArmedOnlyEnabled, armed_q |-> $past(enable_i))
  `WAC_ASSERT_NEVER(MaskedWord, |(valid_i & ~enabled_i))
  `WAC_ASSERT_NEVER(MaskedPending, |(pending_q & ~$past(enabled_i)))
  `WAC_COVER(RecordedTagHeld, armed_q && |(valid_i & in_record & stale))
  `WAC_COVER(RecordEnds, enable_i && |(stale_q & armed_event_i))
  `WAC_COVER(RecordedTagPassed, |(pass_o & in_record))

endmodule
