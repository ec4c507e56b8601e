// Event lifetime, release order and hit-store buffer hand-out of the event timer.
`include "wac_formal.svh"

module wac_event_order_props
  import wac_pkg::*;
#(
    parameter int unsigned EntryW = $clog2(MaxInFlight)
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input time_t                                     time_i,
    input logic                                      alloc_i,
    input logic                                      alloc_bank_i,
    input seq_t                                      open_seq_o,
    input buf_t                                      open_buf_o,
    input logic        [     EntryW-1:0]             open_entry_o,
    input logic        [MaxInFlight-1:0]             entry_valid,
    input seq_t        [MaxInFlight-1:0]             entry_seq,
    input time_t       [MaxInFlight-1:0]             entry_t0,
    input time_t       [MaxInFlight-1:0]             entry_s,
    input logic        [MaxInFlight-1:0]             entry_bank,
    input buf_t        [MaxInFlight-1:0]             entry_buffer,
    input time_t       [MaxInFlight-1:0]             entry_release_at,
    input logic        [    NumBufs-1:0]             owner_valid,
    input time_t       [    NumBufs-1:0]             owner_free_at,
    input logic        [    NumBufs-1:0][EntryW-1:0] owner_entry,
    input logic        [NumBanksCfg-1:0]             bank_busy_o,
    input buf_strobe_t                               index_o,
    input evt_strobe_t                               release_o
);

  // Hit-store reads of an event end 80 cycles after its S_SEED.
  localparam time_t ReadsEnd = time_t'(SeedOffset + 80);

  `WAC_FORMAL_RESET

  time_t now;  // link cycle at the ports, one after time_i

  assign now = time_i + 1'b1;

  // ==========================================================================
  // EVENT WINDOWS
  // ==========================================================================
  logic [MaxInFlight-1:0] reads_done;  // hit-store reads ended
  logic                   release_due;  // an event in flight matches its release time now
  logic                   index_owner;  // the index strobe is at s + 88 of its buffer's event

  always_comb begin
    index_owner = 1'b0;
    release_due = 1'b0;
    for (int unsigned e = 0; e < MaxInFlight; e++) begin
      release_due |= entry_valid[e] && entry_release_at[e] == time_i;
      reads_done[e] = $signed(time_i - (entry_s[e] + ReadsEnd)) >= 0;
      index_owner |= entry_valid[e] && entry_buffer[e] == index_o.buffer
                  && now - entry_s[e] == time_t'(IndexOffset);
    end
  end

  // ==========================================================================
  // PROPERTIES
  // ==========================================================================
  // verilog_format: off
  `WAC_PROVE(ReleaseGap, !(release_o.valid && release_due))
  `WAC_PROVE(ReleaseOneCycle, !(release_o.valid && $past(rst_ni) && $past(release_o.valid)))
  `WAC_PROVE(SeqCounts, $past(rst_ni) -> open_seq_o == $past(open_seq_o) + seq_t'($past(alloc_i)))
  `WAC_PROVE(IndexOfOwner, index_o.valid -> index_owner)
  `WAC_PROVE(OpenBufRange, open_buf_o < buf_t'(NumBufs))

  for (genvar e = 0; e < MaxInFlight; e++) begin : gen_entry
    `WAC_PROVE(EntryOpened,
               $past(rst_ni) && $past(alloc_i) && $past(open_entry_o) == EntryW'(e)
                 -> entry_valid[e] && entry_seq[e] == $past(open_seq_o) && entry_t0[e] == $past(time_i)
                    && entry_bank[e] == $past(alloc_bank_i) && entry_buffer[e] == $past(open_buf_o))
    `WAC_PROVE(EntryKept,
               $past(rst_ni) && $past(entry_valid[e]) && entry_valid[e]
                 -> entry_seq[e] == $past(entry_seq[e]) && entry_t0[e] == $past(entry_t0[e])
                    && entry_s[e] == $past(entry_s[e]) && entry_bank[e] == $past(entry_bank[e])
                    && entry_buffer[e] == $past(entry_buffer[e]))
    `WAC_PROVE(EntryReleased,
               $past(rst_ni) && $past(entry_valid[e] && entry_release_at[e] == time_i)
                 -> release_o.valid && !entry_valid[e] && release_o.desc.seq == $past(entry_seq[e])
                    && release_o.desc.t0 == $past(entry_t0[e]))
    `WAC_PROVE(EntryBankBusy, entry_valid[e] -> bank_busy_o[entry_bank[e]])
    `WAC_PROVE(EntryBufRange, entry_valid[e] -> entry_buffer[e] < buf_t'(NumBufs))
    `WAC_PROVE(OpenAfterReads, alloc_i && entry_valid[e] && entry_buffer[e] == open_buf_o -> reads_done[e])
  end

  for (genvar b = 0; b < NumBufs; b++) begin : gen_buffer
    `WAC_PROVE(OwnerRecord,
               owner_valid[b] -> owner_entry[b] < EntryW'(MaxInFlight) && entry_valid[owner_entry[b]]
                                 && entry_buffer[owner_entry[b]] == buf_t'(b)
                                 && owner_free_at[b] == entry_s[owner_entry[b]] + ReadsEnd)

    for (genvar e = 0; e < MaxInFlight; e++) begin : gen_entry
      `WAC_PROVE(OwnerNewest,
                 entry_valid[e] && entry_buffer[e] == buf_t'(b) && !reads_done[e]
                   -> owner_valid[b] && owner_entry[b] == EntryW'(e))
    end
  end
  // verilog_format: on

endmodule

`ifndef WAC_GATE
bind wac_event_timer wac_event_order_props u_event_order_props (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .time_i(time_i),
    .alloc_i(alloc_i),
    .alloc_bank_i(alloc_bank_i),
    .open_seq_o(open_seq_o),
    .open_buf_o(open_buf_o),
    .open_entry_o(open_entry_o),
    .entry_valid(entry_valid_o),
    .entry_seq({
      entry_q[6].desc.seq,
      entry_q[5].desc.seq,
      entry_q[4].desc.seq,
      entry_q[3].desc.seq,
      entry_q[2].desc.seq,
      entry_q[1].desc.seq,
      entry_q[0].desc.seq
    }),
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
    .entry_bank({
      entry_q[6].desc.bank,
      entry_q[5].desc.bank,
      entry_q[4].desc.bank,
      entry_q[3].desc.bank,
      entry_q[2].desc.bank,
      entry_q[1].desc.bank,
      entry_q[0].desc.bank
    }),
    .entry_buffer({
      entry_q[6].desc.buffer,
      entry_q[5].desc.buffer,
      entry_q[4].desc.buffer,
      entry_q[3].desc.buffer,
      entry_q[2].desc.buffer,
      entry_q[1].desc.buffer,
      entry_q[0].desc.buffer
    }),
    .entry_release_at({
      entry_q[6].release_at,
      entry_q[5].release_at,
      entry_q[4].release_at,
      entry_q[3].release_at,
      entry_q[2].release_at,
      entry_q[1].release_at,
      entry_q[0].release_at
    }),
    .owner_valid({buffer_q[2].valid, buffer_q[1].valid, buffer_q[0].valid}),
    .owner_free_at({buffer_q[2].free_at, buffer_q[1].free_at, buffer_q[0].free_at}),
    .owner_entry({buffer_q[2].entry, buffer_q[1].entry, buffer_q[0].entry}),
    .bank_busy_o(bank_busy_o),
    .index_o(index_o),
    .release_o(release_o)
);
`endif
