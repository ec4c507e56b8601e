// Result buffer ownership and slot accounting of the output scheduler.
`include "wac_formal.svh"

module wac_out_sched_props
  import wac_pkg::*;
#(
    parameter int unsigned NumReq = 8
) (
    input logic                                                       clk_i,
    input logic                                                       rst_ni,
    input evt_strobe_t                                                release_i,
    input logic                                                       out_tvalid_o,
    input logic                                                       out_tready_i,
    input logic        [                 OutW-1:0]                    out_tdata_o,
    input cnt_inc_t                                                   cnt_inc_o,
    input logic        [        NumResultBufs-1:0]                    free_q,
    input logic        [        NumResultBufs-1:0]                    entry_valid_q,
    input seq_t        [        NumResultBufs-1:0]                    entry_seq_q,
    input logic                                                       out_has_buf_q,
    input logic        [$clog2(NumResultBufs)-1:0]                    out_buf_q,
    input logic        [        NumResultBufs-1:0]                    alloc_any,
    input logic        [        NumResultBufs-1:0]                    buf_freed,
    input logic        [               NumReq-1:0][NumResultBufs-1:0] req_alloc
);

  typedef logic [NumResultBufs-1:0] buf_mask_t;

  `WAC_FORMAL_RESET

  // ==========================================================================
  // OWNERSHIP
  // ==========================================================================
  buf_mask_t out_mask;
  buf_mask_t owned;
  logic      alloc_clash;
  logic      seq_clash;

  assign out_mask = out_has_buf_q ? buf_mask_t'(1) << out_buf_q : '0;
  assign owned    = entry_valid_q | out_mask;

  always_comb begin
    alloc_clash = 1'b0;
    for (int unsigned req = 0; req < NumReq; req++) begin
      for (int unsigned other = req + 1; other < NumReq; other++) begin
        alloc_clash |= |(req_alloc[req] & req_alloc[other]);
      end
    end

    seq_clash = 1'b0;
    for (int unsigned b = 0; b < NumResultBufs; b++) begin
      for (int unsigned other = b + 1; other < NumResultBufs; other++) begin
        seq_clash |= entry_valid_q[b] && entry_valid_q[other]
                   && entry_seq_q[b] == entry_seq_q[other];
      end
    end
  end

  // ==========================================================================
  // SLOT OUTCOME
  // ==========================================================================
  // A header is in its slot when the beat before it has left, so a header
  // that waited is never counted as started.
  header_beat_t       beat;
  logic               fresh_q;  // the beat of the previous cycle left, or there was none
  logic               header_taken;
  logic         [2:0] lost_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b1;
    end else begin
      fresh_q <= !out_tvalid_o || out_tready_i;
    end
  end

  assign beat         = header_beat_t'(out_tdata_o);
  assign header_taken = out_tvalid_o && out_tready_i && fresh_q && beat.kind == BeatHeader;
  assign lost_now     = 3'(cnt_inc_o[CntLost]);

  // ==========================================================================
  // ENVIRONMENT
  // ==========================================================================
  // The timer spaces releases by at least 56 cycles. Two are enough to keep
  // the slot windows of neighbouring releases apart, and the weaker
  // assumption covers more traffic.
  `WAC_REQUIRE(ReleasesApart, !(release_i.valid && $past(rst_ni) && $past(release_i.valid)))

  // ==========================================================================
  // PROPERTIES
  // ==========================================================================
  // verilog_format: off
  `WAC_PROVE(BufFreeNotOwned, (free_q & owned) == '0)
  `WAC_PROVE(BufOneOwner, (entry_valid_q & out_mask) == '0)
  `WAC_PROVE(BufOutPresented, out_has_buf_q -> out_tvalid_o)
  `WAC_PROVE(BufConserved,
             $countones(free_q) + $countones(entry_valid_q) + 32'(out_has_buf_q) == NumResultBufs)
  `WAC_PROVE(BufTakenFromFree, (alloc_any & ~free_q) == '0)
  `WAC_PROVE(BufTakenOnce, !alloc_clash)
  `WAC_PROVE(BufFreedFromOwner, (buf_freed & ~owned) == '0)
  `WAC_PROVE(BufSeqUnique, !seq_clash)

  // an event starts at its slot or is counted lost, exactly once
  `WAC_PROVE(SlotStartOrLost,
             $past(rst_ni) && $past(rst_ni, 2) && $past(release_i.valid, 2)
               -> 3'(header_taken && beat.seq == $past(release_i.desc.seq, 2)) + lost_now
                  + $past(lost_now) == 3'd1)
  `WAC_PROVE(LostOnlyNearSlot,
             lost_now != '0
               -> $past(rst_ni) && ($past(release_i.valid) || $past(rst_ni, 2) && $past(release_i.valid, 2)))
  // verilog_format: on

endmodule

`ifndef WAC_GATE
bind wac_out_sched wac_out_sched_props #(
    .NumReq(NumReq)
) u_out_sched_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .release_i    (release_i),
    .out_tvalid_o (out_tvalid_o),
    .out_tready_i (out_tready_i),
    .out_tdata_o  (out_tdata_o),
    .cnt_inc_o    (cnt_inc_o),
    .free_q       (free_q),
    .entry_valid_q(entry_valid_q),
    .entry_seq_q  (entry_seq_q),
    .out_has_buf_q(out_has_buf_q),
    .out_buf_q    (out_buf_q),
    .alloc_any    (alloc_any),
    .buf_freed    (buf_freed),
    .req_alloc    (req_alloc)
);
`endif
