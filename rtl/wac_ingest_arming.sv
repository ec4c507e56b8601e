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

  localparam int unsigned RecordDepth = 4;
  localparam int unsigned RecordElems = NumLinks + RecordDepth;

  function automatic logic [NumLinks-1:0] below(int unsigned link);
    return NumLinks'((1 << link) - 1);
  endfunction

  // ==========================================================================
  // STATE
  // ==========================================================================
  tag_t [RecordDepth-1:0] record_q;  // tags seen while arming, newest first
  tag_t [RecordDepth-1:0] record_d;
  logic [RecordDepth-1:0] record_valid_q;
  logic [RecordDepth-1:0] record_valid_d;
  logic [   NumLinks-1:0] pending_q;
  logic [   NumLinks-1:0] pending_d;
  logic                   armed_q;
  logic                   armed_d;

  // ==========================================================================
  // STEP 1
  // ==========================================================================
  logic [   NumLinks-1:0] tlast_seen;
  logic [   NumLinks-1:0] armed_at;
  logic [   NumLinks-1:0] recorded;
  logic [   NumLinks-1:0] in_record;
  logic [   NumLinks-1:0] new_tag;  // armed word whose tag is not recorded

  always_comb begin
    tlast_seen = valid_i & last_i;
    for (int k = 0; k < NumLinks; k++) begin
      armed_at[k]  = enable_i && (armed_q || &(pending_q | ~enabled_i | (tlast_seen & below(k))));
      recorded[k]  = valid_i[k] && enable_i && !armed_at[k];

      in_record[k] = 1'b0;
      for (int r = 0; r < RecordDepth; r++) begin
        in_record[k] |= record_valid_q[r] && (word_i[k].tag == record_q[r]);
      end
      for (int j = 0; j < k; j++) begin
        in_record[k] |= recorded[j] && (word_i[j].tag == word_i[k].tag);
      end

      new_tag[k] = valid_i[k] && armed_at[k] && !in_record[k];
    end

    // The first armed word with a tag outside the record clears it, so every
    // armed word after it in the same cycle passes as well.
    for (int k = 0; k < NumLinks; k++) begin
      pass_o[k] = new_tag[k] || (valid_i[k] && armed_at[k] && |(new_tag & below(k)));
    end
  end

  // ==========================================================================
  // NEXT STATE
  // ==========================================================================
  assign pending_d = enable_i ? (pending_q | tlast_seen) : '0;
  assign armed_d   = enable_i && (armed_q || &(pending_d | ~enabled_i));

  // The record keeps the last four distinct tags seen by unarmed links, by
  // their latest occurrence, with this cycle's words ahead of the stored ones.
  always_comb begin
    tag_t        [RecordElems-1:0] elem_tag;
    logic        [RecordElems-1:0] elem_valid;
    logic        [RecordElems-1:0] elem_first;
    int unsigned                   ahead;

    for (int k = 0; k < NumLinks; k++) begin
      elem_tag[k]   = word_i[NumLinks-1-k].tag;
      elem_valid[k] = recorded[NumLinks-1-k];
    end
    for (int r = 0; r < RecordDepth; r++) begin
      elem_tag[NumLinks+r]   = record_q[r];
      elem_valid[NumLinks+r] = record_valid_q[r];
    end
    for (int a = 0; a < RecordElems; a++) begin
      elem_first[a] = elem_valid[a];
      for (int b = 0; b < a; b++) begin
        if (elem_valid[b] && elem_tag[b] == elem_tag[a]) begin
          elem_first[a] = 1'b0;
        end
      end
    end

    // Every element's place is counted on its own rather than along the list,
    // which keeps this off one long chain.
    record_d       = '0;
    record_valid_d = '0;
    for (int a = 0; a < RecordElems; a++) begin
      ahead = $countones(elem_first & RecordElems'((1 << a) - 1));
      for (int r = 0; r < RecordDepth; r++) begin
        if (elem_first[a] && ahead == r) begin
          record_d[r] |= elem_tag[a];
          record_valid_d[r] = 1'b1;
        end
      end
    end
    if (!enable_i || |new_tag) begin
      record_valid_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q       <= '0;
      record_valid_q <= '0;
      pending_q      <= '0;
      armed_q        <= 1'b0;
    end else begin
      record_q       <= record_d;
      record_valid_q <= record_valid_d;
      pending_q      <= pending_d;
      armed_q        <= armed_d;
    end
  end

  assign armed_o = armed_q;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  `include "wac_assert.svh"

  `WAC_ASSERT_NEVER(PassWhileDisabled, !enable_i && |pass_o)
  `WAC_ASSERT_NEVER(PassWithoutWord, |(pass_o & ~valid_i))
  `WAC_ASSERT_NEVER(RecordWhileArmed, armed_q && |recorded)
  `WAC_ASSERT(ArmedUntilDisable, armed_q && enable_i |=> armed_q)
  `WAC_ASSERT(ArmedOnlyEnabled, armed_q |-> $past(enable_i))
  `WAC_ASSERT_NEVER(MaskedWord, |(valid_i & ~enabled_i))
  `WAC_ASSERT_NEVER(MaskedPending, |(pending_q & ~$past(enabled_i)))

endmodule
