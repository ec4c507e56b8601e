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
    input  logic       [NumLinks-1:0] enabled_i,  // links that take part, masked ones do not
    output logic       [NumLinks-1:0] pass_o,     // word goes through every framing step
    output logic                      armed_o
);

  localparam int unsigned NumTags = 2 ** TagW;
  localparam int unsigned RecordLife = 4096;  // cycles from the arming TLAST
  localparam int unsigned LifeW = $clog2(RecordLife);

  function automatic logic [NumLinks-1:0] below(int unsigned link);
    return NumLinks'((1 << link) - 1);
  endfunction

  // ==========================================================================
  // STATE
  // ==========================================================================
  logic [ NumTags-1:0] record_q;  // one bit per tag
  logic [ NumTags-1:0] record_d;
  logic [   LifeW-1:0] life_q;  // cycles left in which the record applies
  logic [   LifeW-1:0] life_d;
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
  logic                record_on;

  // The record applies from enable through the arming cycle, and then while
  // cycles of its life are left.
  assign record_on = !armed_q || (life_q != '0);

  always_comb begin
    tlast_seen = valid_i & last_i;
    for (int k = 0; k < NumLinks; k++) begin
      armed_at[k]  = enable_i && (armed_q || &(pending_q | ~enabled_i | (tlast_seen & below(k))));
      recorded[k]  = valid_i[k] && enable_i && !armed_at[k];

      in_record[k] = record_q[word_i[k].tag];
      for (int j = 0; j < k; j++) begin
        in_record[k] |= recorded[j] && (word_i[j].tag == word_i[k].tag);
      end

      pass_o[k] = valid_i[k] && armed_at[k] && !(record_on && in_record[k]);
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

  // Loaded in the arming cycle with the life less that cycle, so that the
  // last word checked is taken RecordLife - 1 cycles after the arming TLAST.
  always_comb begin
    life_d = life_q;
    if (!enable_i) begin
      life_d = '0;
    end else if (armed_d && !armed_q) begin
      life_d = LifeW'(RecordLife - 1);
    end else if (life_q != '0) begin
      life_d = life_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q  <= '0;
      life_q    <= '0;
      pending_q <= '0;
      armed_q   <= 1'b0;
    end else begin
      record_q  <= record_d;
      life_q    <= life_d;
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
  `WAC_ASSERT_NEVER(PassRecordedTag, record_on && |(pass_o & in_record))
  `WAC_ASSERT_NEVER(RecordWhileArmed, armed_q && |recorded)
  `WAC_ASSERT_NEVER(RecordDropsTag, enable_i && |(record_q & ~record_d))
  `WAC_ASSERT_NEVER(RecordWhileDisabled, !$past(enable_i) && |record_q)
  `WAC_ASSERT_NEVER(LifeBeforeArmed, !armed_q && (life_q != '0))
  `WAC_ASSERT(LifeFromArming, armed_q && !$past(armed_q) |-> life_q == LifeW'(RecordLife - 1))
  `WAC_ASSERT(ArmedUntilDisable, armed_q && enable_i |=> armed_q)
  `WAC_ASSERT(ArmedOnlyEnabled, armed_q |-> $past(enable_i))
  `WAC_ASSERT_NEVER(MaskedWord, |(valid_i & ~enabled_i))
  `WAC_ASSERT_NEVER(MaskedPending, |(pending_q & ~$past(enabled_i)))
  `WAC_COVER(RecordedTagHeld, armed_q && record_on && |(valid_i & in_record))
  `WAC_COVER(RecordExpires, armed_q && (life_q == LifeW'(1)))

endmodule
